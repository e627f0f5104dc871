// Unau-BF receive beamformer top level.
//
// Samples enter through the ingress and are written into the lane rings every
// period. The sequencer accepts a trigger, the delay initialization loads every
// pair, and from step 0 the lanes delay, interpolate and weight one pair per slot.
// The channel sum, IQ demodulator, output writer and compounding engine carry
// each line to AXI.
module ubf_top
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter type apb_req_t = ubf_pkg::apb_req_t,
    parameter type apb_resp_t = ubf_pkg::apb_resp_t,
    parameter type axi_req_t = ubf_pkg::axi_req_t,
    parameter type axi_resp_t = ubf_pkg::axi_resp_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         pclk,
    input  logic                                         presetn,
    // APB4 slave
    input  apb_req_t                                     apb_req_i,
    output apb_resp_t                                    apb_resp_o,
    // AXI4 master
    output axi_req_t                                     axi_req_o,
    input  axi_resp_t                                    axi_resp_i,
    // AFE deserializers
    input  logic      [  Cfg.channels-1:0][SAMPLE_W-1:0] afe_sample_i,
    input  logic      [  Cfg.channels-1:0]               afe_valid_i,
    // Transmit controller
    input  logic                                         trigger_i,
    input  logic      [FIRING_INDEX_W-1:0]               trigger_index_i,
    output logic                                         irq_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned LaneW = lane_w(Cfg);
  localparam int unsigned ChannelW = clog2_min1(Cfg.channels);
  localparam int unsigned BeamSumW = beam_sum_w(Cfg);
  localparam int unsigned GroupLanes = (Lanes < 8) ? Lanes : 8;
  localparam int unsigned LaneGroups = Lanes / GroupLanes;
  localparam int unsigned GroupLaneW = clog2_min1(GroupLanes);
  localparam int unsigned LaneChannelW = clog2_min1(ChannelsPerLane);
  localparam int unsigned RingRowW = $clog2(Cfg.ring_depth / CAPTURE_BLOCK_SAMPLES);
  localparam logic [2:0] LastBeam = 3'(Cfg.beams - 1);

  // Register access
  ubf_desc_req_t desc_req;
  ubf_desc_rsp_t desc_rsp;

  // Settings and status
  logic enable;
  logic [DC_SHIFT_W-1:0] dc_shift;
  ubf_test_pattern_t test_pattern;
  ubf_lane_shadow_t lane_settings;
  ubf_line_settings_t line_settings;
  logic accept;
  logic accept_hold;
  logic doppler_check;
  ubf_commit_state_t commit_state;
  ubf_events_t sequencer_events;
  ubf_events_t lane_events;
  ubf_events_t writer_events;
  ubf_events_t compound_events;
  ubf_events_t axi_events;
  ubf_events_t events;
  ubf_error_capture_t write_error_capture;
  ubf_error_capture_t read_error_capture;
  logic [Cfg.channels-1:0] align_error;
  logic sat_req;
  logic [ChannelW-1:0] sat_req_channel;
  logic sat_req_clear;
  logic sat_ack;
  logic [SAT_COUNT_W-1:0] sat_count;
  logic sequencer_busy;
  logic writer_busy;
  logic compound_busy;
  logic axi_busy;
  logic idle;
  logic last_step_taken;
  logic line_end_sample;
  logic [CONTEXTS-1:0] line_in_flight_q;
  logic [FRAME_W-1:0] frame;
  logic [FIRING_INDEX_W-1:0] last_firing;

  // Timebase and samples
  ubf_time_t time_now;
  logic strobe_seen;
  logic frame_valid;
  logic [SAMPLE_INDEX_W-1:0] frame_index;
  logic [Cfg.channels-1:0][SAMPLE_W-1:0] frame_sample;

  // Firing control
  ubf_step_t step;
  ubf_init_ctx_t init_ctx;
  ubf_geometry_ctx_t geometry_ctx;
  ubf_lane_firing_t lane_firing;
  ubf_window_read_t window_read;
  ubf_window_load_t window_load;
  ubf_lane_ctx_t lane_ctx;
  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx;
  logic ctx_release;
  logic [CONTEXT_INDEX_W-1:0] ctx_release_index;

  // Lane broadcast
  ubf_delay_pkg::delay_bcast_t delay_bcast;
  ubf_delay_pkg::delay_load_t delay_load;
  ubf_apod_bcast_t apod_bcast;
  ubf_slot_tag_t slot_tag;
  logic init_busy;

  // Lane inputs, one copy per group of lanes
  ubf_time_t [LaneGroups-1:0] group_time;
  logic [LaneGroups-1:0] group_frame_valid;
  logic [LaneGroups-1:0][SAMPLE_INDEX_W-1:0] group_frame_index;
  logic [Cfg.channels-1:0][SAMPLE_W-1:0] lane_sample;
  ubf_lane_ctx_t [LaneGroups-1:0] group_lane_ctx;
  ubf_delay_pkg::delay_bcast_t [LaneGroups-1:0] group_delay_bcast;
  ubf_delay_pkg::delay_load_t [LaneGroups-1:0] group_delay_load;
  ubf_apod_bcast_t [LaneGroups-1:0] group_apod_bcast;
  ubf_slot_tag_t [LaneGroups-1:0] group_slot_tag;

  // Lane outputs
  logic signed [Lanes-1:0][LANE_OUT_W-1:0] lane_out;
  logic [Lanes-1:0] lane_window_error;
  // The lanes run in lockstep, so only lane 0's copy of the tag is read
  /* verilator lint_off UNUSEDSIGNAL */
  ubf_slot_tag_t [Lanes-1:0] lane_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Summation and line path
  logic signed [BeamSumW-1:0] beam_sum;
  ubf_beam_tag_t beam_tag;
  ubf_out_sample_t out_sample;

  // Writer to compounding engine
  ubf_line_open_t line_open;
  ubf_line_end_t line_end;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] sums_ready;
  logic [CONTEXTS-1:0] sums_done;
  logic line_cmd_valid;
  logic line_cmd_ready;
  ubf_wr_cmd_t line_cmd;
  logic line_data_valid;
  logic line_data_ready;
  ubf_wr_data_t line_data;
  logic line_resp_valid;
  ubf_wr_resp_t line_resp;

  // Compounding engine to AXI master
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  ubf_wr_cmd_t wr_cmd;
  logic wr_data_valid;
  logic wr_data_ready;
  ubf_wr_data_t wr_data;
  logic wr_resp_valid;
  ubf_wr_resp_t wr_resp;
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  ubf_rd_cmd_t rd_cmd;
  logic rd_data_valid;
  ubf_rd_data_t rd_data;

  // Raw channel capture
  ubf_capture_start_t capture_start;
  logic capture_busy;
  ubf_capture_request_t capture_request;
  logic capture_grant;
  logic capture_beat_valid;
  logic [AXI_DATA_W-1:0] capture_beat;
  ubf_capture_end_t capture_end;
  logic reader_busy;

  // Capture reads of the lanes and the blocks they return
  logic [LaneGroups-1:0] capture_read;
  logic [GroupLaneW-1:0] capture_read_lane;
  logic [LaneChannelW-1:0] capture_read_channel;
  logic [RingRowW-1:0] capture_read_row;
  logic [LaneGroups-1:0][CAPTURE_BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] capture_group_block;
  logic [Lanes-1:0] lane_capture_read;
  logic [LaneGroups-1:0][LaneChannelW-1:0] group_capture_channel;
  logic [LaneGroups-1:0][RingRowW-1:0] group_capture_row;
  logic [Lanes-1:0][CAPTURE_BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] lane_capture_block;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  ubf_register_block #(
      .Cfg       (Cfg),
      .apb_req_t (apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_register_block (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pclk                 (pclk),
      .presetn              (presetn),
      .apb_req_i            (apb_req_i),
      .apb_resp_o           (apb_resp_o),
      .desc_req_o           (desc_req),
      .desc_rsp_i           (desc_rsp),
      .enable_o             (enable),
      .dc_shift_o           (dc_shift),
      .test_pattern_o       (test_pattern),
      .lane_settings_o      (lane_settings),
      .line_settings_o      (line_settings),
      .accept_i             (accept),
      .accept_hold_i        (accept_hold),
      .doppler_check_i      (doppler_check),
      .commit_state_o       (commit_state),
      .window_read_i        (window_read),
      .window_load_o        (window_load),
      .events_i             (events),
      .write_error_capture_i(write_error_capture),
      .read_error_capture_i (read_error_capture),
      .align_error_i        (align_error),
      .sat_req_o            (sat_req),
      .sat_req_channel_o    (sat_req_channel),
      .sat_req_clear_o      (sat_req_clear),
      .sat_ack_i            (sat_ack),
      .sat_count_i          (sat_count),
      .idle_i               (idle),
      .busy_i               (sequencer_busy),
      .timebase_running_i   (time_now.running),
      .frame_i              (frame),
      .last_firing_i        (last_firing),
      .irq_o                (irq_o)
  );

  // ---------------------------------------------------------------------------
  // Timebase and ingress
  // ---------------------------------------------------------------------------

  ubf_timebase u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .strobe_seen_i(strobe_seen),
      .time_o       (time_now)
  );

  ubf_ingress #(
      .Cfg(Cfg)
  ) u_ingress (
      .clk           (clk),
      .rst_n         (rst_n),
      .afe_sample_i  (afe_sample_i),
      .afe_valid_i   (afe_valid_i),
      .time_i        (time_now),
      .dc_shift_i    (dc_shift),
      .test_pattern_i(test_pattern),
      .strobe_seen_o (strobe_seen),
      .frame_valid_o (frame_valid),
      .frame_index_o (frame_index),
      .frame_sample_o(frame_sample),
      .align_error_o    (align_error),
      .sat_req_i        (sat_req),
      .sat_req_channel_i(sat_req_channel),
      .sat_req_clear_i  (sat_req_clear),
      .sat_ack_o        (sat_ack),
      .sat_count_o      (sat_count)
  );

  // ---------------------------------------------------------------------------
  // Firing control
  // ---------------------------------------------------------------------------

  ubf_sequencer #(
      .Cfg(Cfg)
  ) u_sequencer (
      .clk                (clk),
      .rst_n              (rst_n),
      .time_i             (time_now),
      .trigger_i          (trigger_i),
      .trigger_index_i    (trigger_index_i),
      .enable_i           (enable),
      .desc_req_i         (desc_req),
      .desc_rsp_o         (desc_rsp),
      .accept_o           (accept),
      .accept_hold_o      (accept_hold),
      .doppler_check_o    (doppler_check),
      .commit_state_i     (commit_state),
      .lane_settings_i    (lane_settings),
      .line_settings_i    (line_settings),
      .step_o             (step),
      .init_ctx_o         (init_ctx),
      .geometry_ctx_o     (geometry_ctx),
      .lane_ctx_o         (lane_firing),
      .window_read_o      (window_read),
      .line_ctx_o         (line_ctx),
      .ctx_release_i      (ctx_release),
      .ctx_release_index_i(ctx_release_index),
      .events_o           (sequencer_events),
      .busy_o             (sequencer_busy),
      .frame_o            (frame),
      .last_firing_o      (last_firing),
      .capture_start_o    (capture_start),
      .capture_busy_i     (capture_busy)
  );

  // The window stream joins the sequencer's part of the lane context
  always_comb begin
    lane_ctx.capture_index = lane_firing.capture_index;
    lane_ctx.tx_slope = lane_firing.tx_slope;
    lane_ctx.window_bank = lane_firing.window_bank;
    lane_ctx.window_load = window_load;
  end

  ubf_delay_init #(
      .Cfg(Cfg)
  ) u_delay_init (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_i    (time_now),
      .step_i    (step),
      .init_ctx_i(init_ctx),
      .load_o    (delay_load),
      .busy_o    (init_busy)
  );

  ubf_beam_geometry #(
      .Cfg(Cfg)
  ) u_beam_geometry (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_i        (time_now),
      .step_i        (step),
      .geometry_ctx_i(geometry_ctx),
      .delay_bcast_o (delay_bcast),
      .apod_bcast_o  (apod_bcast),
      .slot_tag_o    (slot_tag)
  );

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------

  // Every lane input passes one register stage, so the lane outputs and their
  // tags come one cycle later than the broadcast. The channel sum follows the
  // tags and needs no change.
  ubf_lane_fanout #(
      .Cfg       (Cfg),
      .GroupLanes(GroupLanes)
  ) u_lane_fanout (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (time_now),
      .frame_valid_i    (frame_valid),
      .frame_index_i    (frame_index),
      .frame_sample_i   (frame_sample),
      .lane_ctx_i       (lane_ctx),
      .delay_bcast_i    (delay_bcast),
      .delay_load_i     (delay_load),
      .apod_bcast_i     (apod_bcast),
      .slot_tag_i       (slot_tag),
      .capture_read_i   (capture_read),
      .capture_lane_i   (capture_read_lane),
      .capture_channel_i(capture_read_channel),
      .capture_row_i    (capture_read_row),
      .lane_block_i     (lane_capture_block),
      .time_o           (group_time),
      .frame_valid_o    (group_frame_valid),
      .frame_index_o    (group_frame_index),
      .frame_sample_o   (lane_sample),
      .lane_ctx_o       (group_lane_ctx),
      .delay_bcast_o    (group_delay_bcast),
      .delay_load_o     (group_delay_load),
      .apod_bcast_o     (group_apod_bcast),
      .slot_tag_o       (group_slot_tag),
      .capture_read_o   (lane_capture_read),
      .capture_channel_o(group_capture_channel),
      .capture_row_o    (group_capture_row),
      .group_block_o    (capture_group_block)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned Group = lane / GroupLanes;

    ubf_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .lane_index_i     (LaneW'(lane)),
        .time_i           (group_time[Group]),
        .frame_valid_i    (group_frame_valid[Group]),
        .frame_index_i    (group_frame_index[Group]),
        .frame_sample_i   (lane_sample[lane*ChannelsPerLane+:ChannelsPerLane]),
        .lane_ctx_i       (group_lane_ctx[Group]),
        .delay_bcast_i    (group_delay_bcast[Group]),
        .delay_load_i     (group_delay_load[Group]),
        .apod_bcast_i     (group_apod_bcast[Group]),
        .slot_tag_i       (group_slot_tag[Group]),
        .capture_read_i   (lane_capture_read[lane]),
        .capture_channel_i(group_capture_channel[Group]),
        .capture_row_i    (group_capture_row[Group]),
        .capture_block_o  (lane_capture_block[lane]),
        .lane_out_o       (lane_out[lane]),
        .window_error_o   (lane_window_error[lane]),
        .slot_tag_o       (lane_tag[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Raw channel capture
  // ---------------------------------------------------------------------------

  // The reader sees the frames as the lanes do, from group 0's copy
  ubf_capture #(
      .Cfg       (Cfg),
      .GroupLanes(GroupLanes)
  ) u_capture (
      .clk                 (clk),
      .rst_n               (rst_n),
      .capture_start_i     (capture_start),
      .capture_busy_o      (capture_busy),
      .line_in_flight_i    (|line_in_flight_q),
      .frame_valid_i       (group_frame_valid[0]),
      .frame_index_i       (group_frame_index[0]),
      .read_valid_o        (capture_read),
      .read_lane_o         (capture_read_lane),
      .read_channel_o      (capture_read_channel),
      .read_row_o          (capture_read_row),
      .group_block_i       (capture_group_block),
      .capture_request_o   (capture_request),
      .capture_grant_i     (capture_grant),
      .capture_beat_valid_o(capture_beat_valid),
      .capture_beat_o      (capture_beat),
      .capture_end_o       (capture_end),
      .reader_busy_o       (reader_busy)
  );

  // ---------------------------------------------------------------------------
  // Summation, demodulation and output
  // ---------------------------------------------------------------------------

  ubf_channel_sum #(
      .Cfg(Cfg)
  ) u_channel_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_out_i    (lane_out),
      .window_error_i(lane_window_error),
      .slot_tag_i    (lane_tag[0]),
      .beam_sum_o    (beam_sum),
      .beam_tag_o    (beam_tag)
  );

  ubf_iq_demod #(
      .Cfg(Cfg)
  ) u_iq_demod (
      .clk       (clk),
      .rst_n     (rst_n),
      .beam_sum_i(beam_sum),
      .beam_tag_i(beam_tag),
      .line_ctx_i(line_ctx),
      .sample_o  (out_sample)
  );

  ubf_output_writer #(
      .Cfg(Cfg)
  ) u_output_writer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sample_i            (out_sample),
      .line_ctx_i          (line_ctx),
      .ctx_release_o       (ctx_release),
      .ctx_release_index_o (ctx_release_index),
      .line_open_o         (line_open),
      .line_end_o          (line_end),
      .sums_ready_i        (sums_ready),
      .sums_done_i         (sums_done),
      .capture_request_i   (capture_request),
      .capture_grant_o     (capture_grant),
      .capture_beat_valid_i(capture_beat_valid),
      .capture_beat_i      (capture_beat),
      .capture_end_i       (capture_end),
      .line_in_flight_i    (|line_in_flight_q),
      .wr_cmd_valid_o      (line_cmd_valid),
      .wr_cmd_ready_i      (line_cmd_ready),
      .wr_cmd_o            (line_cmd),
      .wr_data_valid_o     (line_data_valid),
      .wr_data_ready_i     (line_data_ready),
      .wr_data_o           (line_data),
      .wr_resp_valid_i     (line_resp_valid),
      .wr_resp_i           (line_resp),
      .events_o            (writer_events),
      .busy_o              (writer_busy)
  );

  ubf_compound #(
      .Cfg(Cfg)
  ) u_compound (
      .clk            (clk),
      .rst_n          (rst_n),
      .line_ctx_i     (line_ctx),
      .line_open_i    (line_open),
      .line_end_i     (line_end),
      .sums_ready_o   (sums_ready),
      .sums_done_o    (sums_done),
      .wr_cmd_valid_i (line_cmd_valid),
      .wr_cmd_ready_o (line_cmd_ready),
      .wr_cmd_i       (line_cmd),
      .wr_data_valid_i(line_data_valid),
      .wr_data_ready_o(line_data_ready),
      .wr_data_i      (line_data),
      .wr_resp_valid_o(line_resp_valid),
      .wr_resp_o      (line_resp),
      .wr_cmd_valid_o (wr_cmd_valid),
      .wr_cmd_ready_i (wr_cmd_ready),
      .wr_cmd_o       (wr_cmd),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .wr_resp_valid_i(wr_resp_valid),
      .wr_resp_i      (wr_resp),
      .rd_cmd_valid_o (rd_cmd_valid),
      .rd_cmd_ready_i (rd_cmd_ready),
      .rd_cmd_o       (rd_cmd),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i      (rd_data),
      .events_o       (compound_events),
      .busy_o         (compound_busy)
  );

  ubf_axi_master #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_axi_master (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wr_cmd_valid_i       (wr_cmd_valid),
      .wr_cmd_ready_o       (wr_cmd_ready),
      .wr_cmd_i             (wr_cmd),
      .wr_data_valid_i      (wr_data_valid),
      .wr_data_ready_o      (wr_data_ready),
      .wr_data_i            (wr_data),
      .wr_resp_valid_o      (wr_resp_valid),
      .wr_resp_o            (wr_resp),
      .rd_cmd_valid_i       (rd_cmd_valid),
      .rd_cmd_ready_o       (rd_cmd_ready),
      .rd_cmd_i             (rd_cmd),
      .rd_data_valid_o      (rd_data_valid),
      .rd_data_o            (rd_data),
      .axi_req_o            (axi_req_o),
      .axi_resp_i           (axi_resp_i),
      .events_o             (axi_events),
      .write_error_capture_o(write_error_capture),
      .read_error_capture_o (read_error_capture),
      .busy_o               (axi_busy)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  always_comb begin
    lane_events = '0;
    lane_events.window_error = |lane_window_error;
  end

  assign events = sequencer_events | lane_events | writer_events | compound_events | axi_events;

  // Lines past their last step. The firing stops being busy on the slot-15 edge
  // that ends its last step's period, the same edge on which the beam geometry
  // takes that step, but the line's samples still have the lanes, the channel
  // sum and the IQ demodulator ahead of them. We hold a flag per context from
  // that edge until the line's last sample reaches the output writer, whose
  // busy takes over in the next cycle.
  assign last_step_taken = time_now.running && time_now.slot == SLOT_W'(SLOTS - 1) &&
      step.step && step.last;
  assign line_end_sample = out_sample.valid && out_sample.last && out_sample.beam == LastBeam;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_in_flight_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (last_step_taken && step.ctx == CONTEXT_INDEX_W'(ctx)) begin
          line_in_flight_q[ctx] <= 1'b1;
        end else if (line_end_sample && out_sample.ctx == CONTEXT_INDEX_W'(ctx)) begin
          line_in_flight_q[ctx] <= 1'b0;
        end
      end
    end
  end

  assign idle = !sequencer_busy && !init_busy && !(|line_in_flight_q) && !reader_busy &&
      !writer_busy && !compound_busy && !axi_busy;

`ifndef SYNTHESIS
  for (genvar lane = 1; lane < Lanes; lane++) begin : g_lockstep
    lanes_in_lockstep :
    assert property (@(posedge clk) disable iff (!rst_n) lane_tag[lane] == lane_tag[0]);
  end

  // A context is not reused before the writer releases it, so a line's flag is
  // clear at its last step and still set when its last sample arrives
  last_step_on_clear_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_step_taken |-> !line_in_flight_q[step.ctx]);

  line_end_after_last_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_end_sample |-> line_in_flight_q[out_sample.ctx]);

  // The minimum W + L leaves the delay initialization done before step 0
  init_done_before_step0 :
  assert property (@(posedge clk) disable iff (!rst_n) step.step && step.first |-> !init_busy);

  idle_means_no_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !slot_tag.valid && !lane_tag[0].valid && !beam_tag.valid && !out_sample.valid);

  idle_means_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.ar_valid);

  irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq_o));
`endif

endmodule
