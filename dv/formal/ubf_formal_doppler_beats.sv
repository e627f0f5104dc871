// Formal harness: the beats of the compounding engine's Doppler path. The
// beats of every burst of a filtered member leave on W twice, raw and then
// filtered in the burst's copy, and those of every other burst once, each in
// its place and none lost or duplicated. The harness drives
// ubf_compound_doppler as the engine's output queue and line table do.
module ubf_formal_doppler_beats
  import ubf_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    // Free line source
    input logic                                    open_i,
    input logic                                    open_doppler_i,
    input logic [                     ANGLE_W-1:0] open_angle_i,
    input logic [                             1:0] open_taps_i,
    input logic                                    open_beats_i,
    // Free bursts, as the engine's output queue passes them on
    input logic                                    burst_i,
    input logic [             CONTEXT_INDEX_W-1:0] burst_ctx_i,
    input logic                                    burst_header_i,
    input logic                                    burst_len_i,
    input logic                                    beat_i,
    input logic                                    mark_i,
    input logic [                             2:0] mark_halfword_i,
    // Free read state of the engine, taken for a line when it opens: only the
    // filtered header's flags and the history addresses follow it
    input logic [                CONTEXTS-1:0][2:0] counted_i,
    input logic [                CONTEXTS-1:0]      unmatched_i,
    input logic [CONTEXTS-1:0][LINE_BEATS_W-1:0]    history_valid_i,
    input logic [                CONTEXTS-1:0][1:0] carried_i,
    input logic [                CONTEXTS-1:0]      read_error_i,
    input logic [          CONTEXTS-1:0][4:0]       line_base_i,
    input logic [                  AXI_DATA_W-1:0] history_data_i,
    // Free AXI side
    input logic                                    w_ready_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam logic [OUT_SAMPLE_W-1:0] Marker = 16'hA5C3;
  localparam int unsigned Halfwords = AXI_DATA_W / OUT_SAMPLE_W;
  localparam int unsigned ExpectDepth = 8;
  localparam int unsigned ExpectW = 3;

  typedef struct packed {
    logic [2:0]                 reserved;
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [FIRING_INDEX_W-1:0]  firing_index;
  } tag_t;

  // A burst on W, in order: each burst as the engine passes it on and, for a
  // filtered member, its copy right after it
  typedef struct packed {
    logic [1:0] len;
    logic       copy;
    logic       pair;
  } expect_t;

  // Design under test
  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx;
  logic [CONTEXTS-1:0] filtered;
  logic [CONTEXTS-1:0][1:0] terms;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] line_beats;
  logic beat_valid;
  logic beat_ready;
  ubf_wr_data_t beat;
  logic [CONTEXT_INDEX_W-1:0] beat_ctx;
  logic beat_header;
  logic wr_data_valid;
  ubf_wr_data_t wr_data;
  // The engine's read state of each line, settled before its beats pass
  logic [CONTEXTS-1:0][2:0] counted_q;
  logic [CONTEXTS-1:0] unmatched_q;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] history_valid_q;
  logic [CONTEXTS-1:0][1:0] carried_q;
  logic [CONTEXTS-1:0] read_error_q;
  logic [CONTEXTS-1:0][4:0] line_base_q;

  ubf_compound_doppler #(
      .Cfg  (Cfg),
      .tag_t(tag_t)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .line_ctx_i         (line_ctx),
      .filtered_i         (filtered),
      .terms_i            (terms),
      .beats_i            (line_beats),
      .padding_i          ('0),
      .counted_i          (counted_q),
      .unmatched_i        (unmatched_q),
      .history_valid_i    (history_valid_q),
      .carried_i          (carried_q),
      .read_error_i       (read_error_q),
      .line_base_i        (line_base_q),
      .history_read_o     (),
      .history_address_o  (),
      .history_data_i     (history_data_i),
      .history_done_o     (),
      .history_free_o     (),
      .history_free_ctx_o (),
      .command_push_i     (1'b0),
      .command_i          ('0),
      .copy_valid_o       (),
      .copy_ready_i       (1'b0),
      .copy_o             (),
      .beat_valid_i       (beat_valid),
      .beat_ready_o       (beat_ready),
      .beat_i             (beat),
      .beat_ctx_i         (beat_ctx),
      .beat_header_i      (beat_header),
      .resp_valid_o       (),
      .resp_o             (),
      .wr_data_valid_o    (wr_data_valid),
      .wr_data_ready_i    (w_ready_i),
      .wr_data_o          (wr_data),
      .wr_resp_valid_i    (1'b0),
      .wr_resp_i          ('0),
      .ensemble_sequence_o(),
      .busy_o             ()
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

`ifdef FORMAL
  reset_first_cycle :
  assume property (@(posedge clk) rst_n == started_q);
`endif

  function automatic logic [3:0] markers_in(input logic [AXI_DATA_W-1:0] data);
    logic [3:0] count;
    count = '0;
    for (int halfword = 0; halfword < Halfwords; halfword++) begin
      count = count + 4'(data[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W] == Marker);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Lines: a context is opened on a free context and stays until its header
  // has passed. Lines are plain or Doppler members, filtered or not, with
  // T = 2 to 4 and one or two data beats. The engine's line table gives the
  // filtered flag, the terms and the expected beats from the context.
  // ---------------------------------------------------------------------------

  // W side, filled further down
  logic w_taken;
  expect_t w_expect;
  logic [CONTEXTS-1:0] line_done;
  logic [1:0] raw_marks_q;
  logic [1:0] copy_marks_q;
  logic w_marked;
  logic w_raw_place;
  logic w_copy_place;
  logic mark_passed;
  logic [CONTEXTS-1:0] header_left_q;
  logic [ExpectDepth-1:0][CONTEXT_INDEX_W-1:0] expect_ctx_q;
  logic [ExpectDepth-1:0] expect_header_q;
  logic [CONTEXTS-1:0] header_w;

  logic [CONTEXTS-1:0] live_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] older_q;
  logic [CONTEXTS-1:0] header_given_q;
  logic [CONTEXTS-1:0] data_closed_q;
  logic [CONTEXTS-1:0][2:0] sent_q;
  logic [CONTEXTS-1:0][2:0] beats_q;
  logic [CONTEXT_INDEX_W-1:0] next_ctx_q;
  logic opens;

  assign opens = open_i && !live_q[next_ctx_q];

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      filtered[ctx] = line_filtered(line_ctx[ctx]);
      terms[ctx] = filtered[ctx] ? 2'(line_ctx[ctx].settings.wall_taps - 1'b1) : 2'd1;
      line_beats[ctx] = LINE_BEATS_W'(beats_q[ctx]);
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts, as the engine's order queue, launch and output queue pass them:
  // data bursts of one or two beats of a line in line order up to its
  // expected beats, its header last and headers in line order, each burst's
  // beats one after the other
  // with last on its last beat. Every beat is zero but one, chosen freely,
  // that carries the marker in a free halfword, and a header carries it in a
  // halfword that the filtered header keeps as it is (not 3 or 4).
  // ---------------------------------------------------------------------------

  expect_t [ExpectDepth-1:0] expect_q;
  logic [ExpectW-1:0] expect_tail_q;
  logic [ExpectW-1:0] w_ptr_q;
  logic [1:0] w_beat_q;
  logic burst_open_q;
  logic [CONTEXT_INDEX_W-1:0] burst_ctx_q;
  logic burst_header_q;
  logic [1:0] burst_len_q;
  logic [1:0] burst_beat_q;
  logic [ExpectW-1:0] burst_expect_q;
  logic burst_legal;
  logic [3:0] sent_after;
  logic beat_taken;
  logic beat_load;
  logic beat_next;
  logic marks;
  logic mark_given_q;
  logic [ExpectW-1:0] mark_expect_q;
  logic [1:0] mark_index_q;
  logic mark_pair_q;
  logic mark_header_q;
  logic [WALL_TAPS_W-1:0] mark_taps_q;
  logic [AXI_DATA_W-1:0] mark_beat;

  assign sent_after = 4'(sent_q[burst_ctx_i]) + 4'(burst_len_i) + 1'b1;
  assign burst_legal = burst_i && !burst_open_q &&
      32'(ExpectW'(expect_tail_q - w_ptr_q)) <= ExpectDepth - 4 &&
      live_q[burst_ctx_i] && !header_given_q[burst_ctx_i] &&
      (burst_header_i ? (older_q[burst_ctx_i] & live_q & ~header_given_q) == '0 :
                        !data_closed_q[burst_ctx_i] && sent_after <= 4'(beats_q[burst_ctx_i]));

  assign beat_taken = beat_valid && beat_ready;
  assign beat_load = !beat_valid || beat_taken;
  assign beat_next = beat_load && burst_open_q && beat_i;
  assign marks = beat_next && mark_i && !mark_given_q &&
      !(burst_header_q && (mark_halfword_i == 3'd3 || mark_halfword_i == 3'd4));

  always_comb begin
    mark_beat = '0;
    mark_beat[OUT_SAMPLE_W*mark_halfword_i+:OUT_SAMPLE_W] = Marker;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      older_q <= '0;
      header_given_q <= '0;
      data_closed_q <= '0;
      sent_q <= '0;
      beats_q <= '0;
      next_ctx_q <= '0;
      line_ctx <= '0;
      counted_q <= '0;
      unmatched_q <= '0;
      history_valid_q <= '0;
      carried_q <= '0;
      read_error_q <= '0;
      line_base_q <= '0;
      expect_tail_q <= '0;
      burst_open_q <= 1'b0;
      burst_ctx_q <= '0;
      burst_header_q <= 1'b0;
      burst_len_q <= '0;
      burst_beat_q <= '0;
      burst_expect_q <= '0;
      beat_valid <= 1'b0;
      beat <= '0;
      beat_ctx <= '0;
      beat_header <= 1'b0;
      mark_given_q <= 1'b0;
      mark_expect_q <= '0;
      mark_index_q <= '0;
      mark_pair_q <= 1'b0;
      mark_header_q <= 1'b0;
      mark_taps_q <= '0;
    end else begin
      if (opens) begin
        live_q[next_ctx_q] <= 1'b1;
        older_q[next_ctx_q] <= live_q;
        header_given_q[next_ctx_q] <= 1'b0;
        data_closed_q[next_ctx_q] <= 1'b0;
        sent_q[next_ctx_q] <= '0;
        beats_q[next_ctx_q] <= 3'(open_beats_i) + 1'b1;
        next_ctx_q <= next_ctx_q + 1'b1;
        counted_q[next_ctx_q] <= counted_i[next_ctx_q];
        unmatched_q[next_ctx_q] <= unmatched_i[next_ctx_q];
        history_valid_q[next_ctx_q] <= history_valid_i[next_ctx_q];
        carried_q[next_ctx_q] <= carried_i[next_ctx_q];
        read_error_q[next_ctx_q] <= read_error_i[next_ctx_q];
        line_base_q[next_ctx_q] <= line_base_i[next_ctx_q];
        line_ctx[next_ctx_q] <= '0;
        line_ctx[next_ctx_q].angle <= open_angle_i;
        line_ctx[next_ctx_q].doppler <= open_doppler_i;
        line_ctx[next_ctx_q].settings.decimation <= DECIM_W'(2);
        line_ctx[next_ctx_q].settings.wall_taps <= (open_taps_i == 2'd0) ? WALL_TAPS_W'(4) :
            WALL_TAPS_W'(open_taps_i) + 1'b1;
        // h = [1, 0, 0, 0]
        line_ctx[next_ctx_q].settings.wall_coef <= {48'd0, 16'h2000};
      end

      // A burst opens and is written into the scoreboard, with its copy
      if (burst_legal) begin
        burst_open_q <= 1'b1;
        burst_ctx_q <= burst_ctx_i;
        burst_header_q <= burst_header_i;
        burst_len_q <= burst_header_i ? 2'd0 : burst_len_i;
        burst_beat_q <= '0;
        burst_expect_q <= expect_tail_q;
        expect_q[expect_tail_q] <= '{len: burst_header_i ? 2'd0 : burst_len_i, copy: 1'b0,
                                    pair: filtered[burst_ctx_i]};
        if (filtered[burst_ctx_i]) begin
          expect_q[expect_tail_q+1'b1] <= '{len: burst_header_i ? 2'd0 : burst_len_i,
                                            copy: 1'b1, pair: 1'b1};
        end
        expect_tail_q <= expect_tail_q + (filtered[burst_ctx_i] ? ExpectW'(2) : ExpectW'(1));
        if (burst_header_i) header_given_q[burst_ctx_i] <= 1'b1;
        else begin
          sent_q[burst_ctx_i] <= 3'(sent_after);
          data_closed_q <= data_closed_q | older_q[burst_ctx_i];
        end
      end

      // Beats of the open burst, one at a time, held until taken
      if (beat_load) begin
        beat_valid <= beat_next;
        beat.data <= marks ? mark_beat : '0;
        beat.last <= burst_beat_q == burst_len_q;
        beat_ctx <= burst_ctx_q;
        beat_header <= burst_header_q;
      end
      if (beat_next) begin
        burst_beat_q <= burst_beat_q + 1'b1;
        if (burst_beat_q == burst_len_q) burst_open_q <= 1'b0;
      end
      if (marks) begin
        mark_given_q <= 1'b1;
        mark_expect_q <= burst_expect_q;
        mark_index_q <= burst_beat_q;
        mark_pair_q <= filtered[burst_ctx_q];
        mark_header_q <= burst_header_q;
        mark_taps_q <= line_ctx[burst_ctx_q].settings.wall_taps;
      end

      // The context is released once its header has left on W, raw and
      // filtered, as the header responses come after W
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (line_done[ctx]) begin
          live_q[ctx] <= 1'b0;
          for (int other = 0; other < CONTEXTS; other++) older_q[other][ctx] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wall filter data. With h = [1, 0, 0, 0] every filtered halfword is its raw
  // halfword, unclipped, whatever the history holds (Interface specification,
  // section Filter arithmetic). The filter's data outputs are cut in the .sby
  // and given that value here for the beats it takes, in order. Its
  // handshakes are the unit's own. The unit test wall_filter checks the
  // arithmetic.
  // ---------------------------------------------------------------------------

  logic [1:0][AXI_DATA_W-1:0] filter_data_q;
  logic filter_head_q;
  logic filter_tail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filter_head_q <= 1'b0;
      filter_tail_q <= 1'b0;
    end else begin
      if (u_dut.filter_take) filter_tail_q <= !filter_tail_q;
      if (u_dut.filtered_valid) filter_head_q <= !filter_head_q;
    end
  end

  always_ff @(posedge clk) begin
    if (u_dut.filter_take) filter_data_q[filter_tail_q] <= u_dut.beat_q.data;
  end

`ifdef FORMAL
  filter_identity :
  assume property (@(posedge clk)
      u_dut.filtered == filter_data_q[filter_head_q] && !u_dut.filtered_saturated);
`endif

  // ---------------------------------------------------------------------------
  // W
  // ---------------------------------------------------------------------------


  assign w_taken = wr_data_valid && w_ready_i;
  assign w_expect = expect_q[w_ptr_q];
  assign w_marked = w_taken && markers_in(wr_data.data) != '0;
  assign w_raw_place = w_ptr_q == mark_expect_q && w_beat_q == mark_index_q;
  assign w_copy_place = w_ptr_q == mark_expect_q + 1'b1 && w_beat_q == mark_index_q;
  // W has passed the marked beat's bursts
  assign mark_passed = ExpectW'(w_ptr_q - mark_expect_q) > ExpectW'(mark_pair_q) &&
      ExpectW'(expect_tail_q - mark_expect_q) >= ExpectW'(w_ptr_q - mark_expect_q);

  // A line is done once the last burst of its header has left on W

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) line_done[ctx] = header_left_q[ctx];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_ptr_q <= '0;
      w_beat_q <= '0;
      raw_marks_q <= '0;
      copy_marks_q <= '0;
      header_left_q <= '0;
    end else begin
      header_left_q <= '0;
      if (w_taken) begin
        w_beat_q <= wr_data.last ? '0 : w_beat_q + 1'b1;
        if (wr_data.last) w_ptr_q <= w_ptr_q + 1'b1;
      end
      if (w_marked && !(mark_pair_q && w_copy_place)) raw_marks_q <= raw_marks_q + 1'b1;
      if (w_marked && mark_pair_q && w_copy_place) copy_marks_q <= copy_marks_q + 1'b1;
      // The header's last burst: its copy for a pair, else itself
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (w_taken && wr_data.last && header_w[ctx] && (!w_expect.pair || w_expect.copy)) begin
          header_left_q[ctx] <= 1'b1;
        end
      end
    end
  end

  // Which line each burst on W belongs to, and whether it is its header

  always_ff @(posedge clk) begin
    if (burst_legal) begin
      expect_ctx_q[expect_tail_q] <= burst_ctx_i;
      expect_header_q[expect_tail_q] <= burst_header_i;
      expect_ctx_q[expect_tail_q+1'b1] <= burst_ctx_i;
      expect_header_q[expect_tail_q+1'b1] <= burst_header_i;
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      header_w[ctx] = expect_header_q[w_ptr_q] && expect_ctx_q[w_ptr_q] == CONTEXT_INDEX_W'(ctx);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      // The beats of each burst in order, last on its last beat only, and for
      // a filtered member the copy right after the raw burst
      w_in_order :
      assert (!w_taken || (w_ptr_q != expect_tail_q && wr_data.last == (w_beat_q == w_expect.len)));

      // The marked beat leaves once in its raw burst and, for a filtered
      // member, once in the copy, each at its place in the burst, and no
      // other beat carries the marker
      marker_caused : assert (!w_marked || (mark_given_q && markers_in(wr_data.data) == 4'd1));
      marker_in_place : assert (!w_marked || w_raw_place || (mark_pair_q && w_copy_place));
      marker_once : assert (raw_marks_q <= 2'd1 && copy_marks_q <= 2'd1);
      marker_delivered :
      assert (!(mark_given_q && mark_passed) ||
          (raw_marks_q == 2'd1 && copy_marks_q == 2'(mark_pair_q)));
    end
  end

`ifndef FORMAL
  w_in_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && w_taken |-> w_ptr_q != expect_tail_q &&
      wr_data.last == (w_beat_q == w_expect.len));

  marker_caused_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && w_marked |-> mark_given_q && markers_in(wr_data.data) == 4'd1);

  marker_in_place_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && w_marked |-> w_raw_place || (mark_pair_q && w_copy_place));

  marker_once_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> raw_marks_q <= 2'd1 && copy_marks_q <= 2'd1);

  marker_delivered_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && mark_given_q && mark_passed |->
      raw_marks_q == 2'd1 && copy_marks_q == 2'(mark_pair_q));
`endif

  // The marked data beat of a filtered member on W in both blocks, through
  // the wall filter, for each T, and a marked header in both blocks
  for (genvar taps = 2; taps <= 4; taps++) begin : g_cover
    marked_pair_delivered :
    cover property (@(posedge clk) disable iff (!rst_n)
        mark_given_q && mark_pair_q && copy_marks_q == 2'd1 && !mark_header_q &&
        mark_taps_q == WALL_TAPS_W'(taps));
  end

  marked_header_delivered :
  cover property (@(posedge clk) disable iff (!rst_n)
      mark_given_q && mark_pair_q && copy_marks_q == 2'd1 && mark_header_q);

endmodule
