// Proof harness: the shadow settings move only at an acceptance that applies a pending commit.
module ubf_formal_regs
  import ubf_pkg::*;
#(
    // Also compare SHADOW_COMMIT with its reference
    parameter bit CheckPending = 1'b1
) (
    input logic                                                         clk,
    input logic                                                         rst_n,
    // Free accesses, held by the harness until answered
    input ubf_reg_req_t                                                 reg_req_i,
    input logic                                                         desc_ready_i,
    input logic               [        APB_DATA_W-1:0]                  desc_rdata_i,
    // Free status sources
    input logic                                                         accept_i,
    input logic                                                         accept_hold_i,
    input logic                                                         doppler_check_i,
    input ubf_events_t                                                  events_i,
    input ubf_error_capture_t                                           write_error_capture_i,
    input ubf_error_capture_t                                           read_error_capture_i,
    input logic               [UBF_PROOF.channels-1:0]                  align_error_i,
    input logic               [UBF_PROOF.channels-1:0][SAT_COUNT_W-1:0] sat_count_i,
    input logic                                                         idle_i,
    input logic                                                         busy_i,
    input logic                                                         timebase_running_i,
    input logic               [           FRAME_W-1:0]                  frame_i,
    input logic               [    FIRING_INDEX_W-1:0]                  last_firing_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam logic [APB_ADDR_W-3:0] CtrlWord = (APB_ADDR_W - 2)'('h008 >> 2);

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Access source
  // ---------------------------------------------------------------------------

  // A request is held until its ready pulse and is followed by at least one
  // idle cycle, as the APB bridge does it.
  ubf_reg_req_t  reg_req_q;
  ubf_reg_rsp_t  reg_rsp;
  ubf_desc_req_t desc_req;
  ubf_desc_rsp_t desc_rsp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_req_q <= '0;
    end else if (reg_req_q.valid) begin
      if (reg_rsp.ready) reg_req_q.valid <= 1'b0;
    end else if (!reg_rsp.ready) begin
      reg_req_q <= reg_req_i;
    end
  end

  always_comb begin
    desc_rsp.ready = desc_ready_i && desc_req.valid;
    desc_rsp.rdata = desc_rdata_i;
  end

  ubf_lane_settings_t lane_settings;
  ubf_line_settings_t line_settings;
  logic enable;
  logic [DC_SHIFT_W-1:0] dc_shift;
  logic sat_req;
  logic [clog2_min1(Cfg.channels)-1:0] sat_req_channel;
  logic irq;
  ubf_commit_state_t commit_state;

  ubf_regs #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_req_i            (reg_req_q),
      .reg_rsp_o            (reg_rsp),
      .desc_req_o           (desc_req),
      .desc_rsp_i           (desc_rsp),
      .enable_o             (enable),
      .dc_shift_o           (dc_shift),
      .test_pattern_o       (),
      .lane_settings_o      (lane_settings),
      .line_settings_o      (line_settings),
      .accept_i             (accept_i),
      .accept_hold_i        (accept_hold_i),
      .doppler_check_i      (doppler_check_i),
      .commit_state_o       (commit_state),
      .events_i             (events_i),
      .write_error_capture_i(write_error_capture_i),
      .read_error_capture_i (read_error_capture_i),
      .align_error_i        (align_error_i),
      // Counts are answered in the first cycle of their request
      .sat_req_o            (sat_req),
      .sat_req_channel_o    (sat_req_channel),
      .sat_req_clear_o      (),
      .sat_ack_i            (sat_req),
      .sat_count_i          (sat_count_i[sat_req_channel]),
      .idle_i               (idle_i),
      .busy_i               (busy_i),
      .timebase_running_i   (timebase_running_i),
      .frame_i              (frame_i),
      .last_firing_i        (last_firing_i),
      .irq_o                (irq)
  );

  // ---------------------------------------------------------------------------
  // Reference of the commit handshake
  // ---------------------------------------------------------------------------

  // A SHADOW_COMMIT write counts from its ready pulse. The write was taken one
  // cycle earlier, so an acceptance in the ready cycle already sees it pending.
  // An acceptance that holds the commit leaves it requested.
  logic commit_written;
  logic commit_requested_q;
  logic commit_requested;

  assign commit_written = reg_rsp.ready && reg_req_q.write &&
      reg_req_q.addr[APB_ADDR_W-1:2] == CtrlWord && reg_req_q.strb[0] && reg_req_q.wdata[1];
  assign commit_requested = commit_requested_q || commit_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) commit_requested_q <= 1'b0;
    else if (accept_i && !accept_hold_i) commit_requested_q <= 1'b0;
    else commit_requested_q <= commit_requested;
  end

  // Previous cycle
  logic out_of_reset_q;
  logic was_accept_q;
  logic was_commit_q;
  logic was_hold_q;
  logic was_held_commit_q;
  logic was_check_q;
  logic was_pending_q;
  ubf_lane_settings_t lane_settings_q;
  ubf_line_settings_t line_settings_q;
  ubf_lane_settings_t lane_live_q;
  ubf_line_settings_t line_live_q;
  logic shadow_stable;
  logic live_stable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
      was_accept_q   <= 1'b0;
      was_commit_q   <= 1'b0;
      was_hold_q <= 1'b0;
      was_held_commit_q <= 1'b0;
      was_check_q <= 1'b0;
      was_pending_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      was_accept_q   <= accept_i;
      was_commit_q   <= accept_i && !accept_hold_i && commit_requested;
      was_hold_q <= accept_i && accept_hold_i;
      was_held_commit_q <= accept_i && accept_hold_i && u_dut.commit_pending_q;
      was_check_q <= doppler_check_i;
      was_pending_q <= u_dut.commit_pending_q;
    end
  end

  always_ff @(posedge clk) begin
    lane_settings_q <= lane_settings;
    line_settings_q <= line_settings;
    lane_live_q <= u_dut.lane_live_q;
    line_live_q <= u_dut.line_live_q;
  end

  assign shadow_stable = lane_settings == lane_settings_q && line_settings == line_settings_q;
  // Dead-mask bits at or above the build's channels are never written and are
  // left out, because the proof build keeps no flip-flop for them
  assign live_stable = u_dut.line_live_q == line_live_q &&
      u_dut.lane_live_q.element_pitch == lane_live_q.element_pitch &&
      u_dut.lane_live_q.aperture_slope == lane_live_q.aperture_slope &&
      u_dut.lane_live_q.aperture_min == lane_live_q.aperture_min &&
      u_dut.lane_live_q.window == lane_live_q.window &&
      u_dut.lane_live_q.dead_mask[Cfg.channels-1:0] == lane_live_q.dead_mask[Cfg.channels-1:0];

  // A descriptor access, a count wait or a ready pulse belongs to the held
  // request, which lets induction close on the pending flag. State 0 is the
  // idle state and state 3 the wait for a saturation count.
  logic access_consistent;

  assign access_consistent = (u_dut.access_state_q == '0 ||
                              (reg_req_q.valid && (reg_req_q.addr[APB_ADDR_W-1] ||
                                                   u_dut.access_state_q == 2'd3))) &&
      (!reg_rsp.ready || reg_req_q.valid);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n && out_of_reset_q) begin
      shadow_only_after_accept : assert (was_accept_q || shadow_stable);
      shadow_only_on_commit : assert (was_commit_q || shadow_stable);
      commit_pending_requested : assert (!u_dut.commit_pending_q || commit_requested);
      hold_keeps_shadow : assert (!was_hold_q || shadow_stable);
      hold_keeps_commit : assert (!was_held_commit_q || u_dut.commit_pending_q);
      check_keeps_live : assert (!was_check_q || live_stable);
      check_adds_no_commit : assert (!was_check_q || was_pending_q || !u_dut.commit_pending_q);
      commit_state_pending : assert (commit_state.pending == u_dut.commit_pending_q);
      if (CheckPending) begin
        commit_pending_matches : assert (u_dut.commit_pending_q == commit_requested);
        access_linked : assert (access_consistent);
      end
    end
  end

`ifndef FORMAL
  shadow_only_after_accept_sva :
  assert property (@(posedge clk) disable iff (!rst_n) !accept_i |=> $stable(
      lane_settings
  ) && $stable(
      line_settings
  ));

  shadow_only_on_commit_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(accept_i && !accept_hold_i && commit_requested) |=> $stable(
      lane_settings
  ) && $stable(
      line_settings
  ));

  hold_keeps_shadow_sva :
  assert property (@(posedge clk) disable iff (!rst_n) accept_i && accept_hold_i |=> $stable(
      lane_settings
  ) && $stable(
      line_settings
  ));

  hold_keeps_commit_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_i && accept_hold_i && u_dut.commit_pending_q |=> u_dut.commit_pending_q);

  check_keeps_live_sva :
  assert property (@(posedge clk) disable iff (!rst_n) doppler_check_i |=> $stable(
      u_dut.lane_live_q
  ) && $stable(
      u_dut.line_live_q
  ));

  check_adds_no_commit_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      doppler_check_i && !u_dut.commit_pending_q |=> !u_dut.commit_pending_q);

  commit_state_pending_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_state.pending == u_dut.commit_pending_q);

  commit_pending_requested_sva :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.commit_pending_q |-> commit_requested);

  if (CheckPending) begin : g_pending_twin
    commit_pending_matches_sva :
    assert property (@(posedge clk) disable iff (!rst_n) u_dut.commit_pending_q == commit_requested);

    // The expression is repeated because Verilator 5.052 drops the named net from the sampled values
    access_linked_sva :
    assert property (@(posedge clk) disable iff (!rst_n)
        (u_dut.access_state_q == '0 || (reg_req_q.valid && (reg_req_q.addr[APB_ADDR_W-1] ||
                                                             u_dut.access_state_q == 2'd3))) &&
        (!reg_rsp.ready || reg_req_q.valid));
  end
`endif

endmodule
