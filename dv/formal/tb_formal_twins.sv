// Random stimulus for the proof harnesses, so that their concurrent twins run in Verilator.
module tb_formal_twins;
  import ubf_pkg::*;

  // Also compare SHADOW_COMMIT with its reference
  parameter bit CheckPending = 1'b1;

  localparam int unsigned Cycles = 80000;
  localparam int unsigned ResetEvery = 5000;
  localparam int unsigned Seed = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Beam geometry
  // ---------------------------------------------------------------------------

  logic strobe_seen;
  ubf_step_t step;
  ubf_geometry_ctx_t geometry_ctx;
  ubf_lane_ctx_t lane_ctx;

  ubf_formal_beam_geometry u_beam_geometry (
      .clk           (clk),
      .rst_n         (rst_n),
      .strobe_seen_i (strobe_seen),
      .step_i        (step),
      .geometry_ctx_i(geometry_ctx)
  );

  // ---------------------------------------------------------------------------
  // Sample buffer
  // ---------------------------------------------------------------------------

  logic [SLOT_W-1:0] frame_phase;
  logic frame_go;
  logic [SAMPLE_INDEX_W-1:0] first_index;
  logic [1:0][SAMPLE_W-1:0] frame_sample;
  logic read_go;
  logic [SAMPLE_INDEX_W-1:0] read_index;
  logic watch_channel;
  logic [SAMPLE_INDEX_W-1:0] watch_index;

  ubf_formal_sample_buffer u_sample_buffer (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_phase_i  (frame_phase),
      .frame_go_i     (frame_go),
      .first_index_i  (first_index),
      .frame_sample_i (frame_sample),
      .read_go_i      (read_go),
      .read_index_i   (read_index),
      .watch_channel_i(watch_channel),
      .watch_index_i  (watch_index)
  );

  // ---------------------------------------------------------------------------
  // Delay engine state
  // ---------------------------------------------------------------------------

  logic delay_running;
  logic delay_step;
  logic delay_first;
  logic [ubf_delay_pkg::TAP_POS_W-1:0] delay_base;
  logic [ubf_delay_pkg::BEAM_TERM_W-1:0] delay_beam_term;
  logic [ubf_delay_pkg::CENTRE_TERM_W-1:0] delay_centre_term;
  logic [ubf_delay_pkg::FRACTION_STAGES-1:0][ubf_delay_pkg::FRACTION_W-1:0] delay_fraction;
  logic [ubf_delay_pkg::TAP_POS_W-1:0] delay_final_base;
  logic load_go;
  logic [6:0] load_lane;
  logic [SLOT_W-1:0] load_slot;
  logic [ubf_delay_pkg::TAP_POS_W-1:0] load_tap;
  logic [ubf_delay_pkg::TERM_W-1:0] load_term;
  logic [ubf_delay_pkg::PAIR_TERM_W-1:0] load_pair_term;
  logic [lane_w(UBF_PROOF)-1:0] delay_lane_index;
  logic [1:0] delay_watch_slot;

  ubf_formal_delay_state u_delay_state (
      .clk                (clk),
      .rst_n              (rst_n),
      .running_i          (delay_running),
      .step_i             (delay_step),
      .first_i            (delay_first),
      .base_i             (delay_base),
      .beam_term_i        (delay_beam_term),
      .centre_term_i      (delay_centre_term),
      .fraction_i         (delay_fraction),
      .final_base_i       (delay_final_base),
      .lane_ctx_i         (lane_ctx),
      .load_go_i          (load_go),
      .load_lane_i        (load_lane),
      .load_slot_i        (load_slot),
      .load_tap_i         (load_tap),
      .load_term_i        (load_term),
      .load_pair_term_i   (load_pair_term),
      .lane_index_i       (delay_lane_index),
      .watch_slot_i       (delay_watch_slot)
  );

  // ---------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------

  ubf_reg_req_t reg_req;
  logic desc_ready;
  logic [APB_DATA_W-1:0] desc_rdata;
  logic accept;
  logic accept_hold;
  logic doppler_check;
  ubf_events_t events;
  ubf_error_capture_t write_error_capture;
  ubf_error_capture_t read_error_capture;
  logic [UBF_PROOF.channels-1:0] align_error;
  logic [UBF_PROOF.channels-1:0][SAT_COUNT_W-1:0] sat_count;

  ubf_formal_regs #(
      .CheckPending(CheckPending)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_req_i            (reg_req),
      .desc_ready_i         (desc_ready),
      .desc_rdata_i         (desc_rdata),
      .accept_i             (accept),
      .accept_hold_i        (accept_hold),
      .doppler_check_i      (doppler_check),
      .events_i             (events),
      .write_error_capture_i(write_error_capture),
      .read_error_capture_i (read_error_capture),
      .align_error_i        (align_error),
      .sat_count_i          (sat_count),
      .idle_i               (1'b1),
      .busy_i               (1'b0),
      .timebase_running_i   (1'b1),
      .frame_i              ('0),
      .last_firing_i        ('0)
  );

  // ---------------------------------------------------------------------------
  // Compounding order
  // ---------------------------------------------------------------------------

  logic open_line;
  logic [LINE_SLOT_W-1:0] open_slot;
  logic open_accumulate;
  logic [FRAME_W-1:0] open_frame;
  logic open_frame_gap;
  logic open_commit;
  logic [ANGLE_W-1:0] open_angle;
  logic open_doppler;
  logic [1:0] open_taps;
  logic [AXI_ADDR_W-1:0] open_address;
  logic [AXI_ADDR_W-1:0] open_stride;
  logic [5:0] open_beats;
  logic end_line;
  logic [CONTEXT_INDEX_W-1:0] end_ctx;
  logic command;
  logic [CONTEXT_INDEX_W-1:0] command_ctx;
  logic command_header;
  logic [3:0] command_len;
  logic beat;
  logic [AXI_DATA_W-1:0] beat_data;
  logic compound_cmd_ready;
  logic compound_data_ready;
  logic response;
  logic [CONTEXT_INDEX_W-1:0] response_ctx;
  logic response_header;
  logic response_error;
  logic compound_rd_ready;
  logic rd_beat;
  logic rd_error;
  logic [AXI_DATA_W-1:0] rd_data;
  logic [CONTEXT_INDEX_W-1:0] watch_ctx;

  ubf_formal_compound u_compound (
      .clk              (clk),
      .rst_n            (rst_n),
      .open_i           (open_line),
      .open_slot_i      (open_slot),
      .open_accumulate_i(open_accumulate),
      .open_frame_i     (open_frame),
      .open_frame_gap_i (open_frame_gap),
      .open_commit_i    (open_commit),
      .open_angle_i     (open_angle),
      .open_doppler_i   (open_doppler),
      .open_taps_i      (open_taps),
      .open_address_i   (open_address),
      .open_stride_i    (open_stride),
      .open_beats_i     (open_beats),
      .end_i            (end_line),
      .end_ctx_i        (end_ctx),
      .command_i        (command),
      .command_ctx_i    (command_ctx),
      .command_header_i (command_header),
      .command_len_i    (command_len),
      .beat_i           (beat),
      .beat_data_i      (beat_data),
      .wr_cmd_ready_i   (compound_cmd_ready),
      .wr_data_ready_i  (compound_data_ready),
      .response_i       (response),
      .response_ctx_i   (response_ctx),
      .response_header_i(response_header),
      .response_error_i (response_error),
      .rd_cmd_ready_i   (compound_rd_ready),
      .rd_beat_i        (rd_beat),
      .rd_error_i       (rd_error),
      .rd_data_i        (rd_data),
      .watch_ctx_i      (watch_ctx)
  );

  // ---------------------------------------------------------------------------
  // Compounding engine with Doppler members: commands and responses, and the
  // beats of the Doppler path. Their stimulus comes from a generator of its
  // own.
  // ---------------------------------------------------------------------------

  logic od_open;
  logic od_open_doppler;
  logic [ANGLE_W-1:0] od_open_angle;
  logic [1:0] od_open_taps;
  logic [1:0] od_open_beats;
  logic [AXI_ADDR_W-1:0] od_open_base;
  logic [AXI_ADDR_W-1:12] od_open_doppler_base;
  logic od_command;
  logic [CONTEXT_INDEX_W-1:0] od_command_ctx;
  logic od_command_header;
  logic [1:0] od_command_len;
  logic [AXI_ADDR_W-1:4] od_command_addr;
  logic od_beat;
  logic od_aw_ready;
  logic od_w_ready;
  logic od_b_valid;
  logic od_b_error;
  logic od_rd_ready;
  logic od_rd_beat;
  logic od_rd_error;
  logic [AXI_DATA_W-1:0] od_rd_data;

  ubf_formal_output_doppler u_output_doppler (
      .clk                (clk),
      .rst_n              (rst_n),
      .open_i             (od_open),
      .open_doppler_i     (od_open_doppler),
      .open_angle_i       (od_open_angle),
      .open_taps_i        (od_open_taps),
      .open_beats_i       (od_open_beats),
      .open_base_i        (od_open_base),
      .open_doppler_base_i(od_open_doppler_base),
      .command_i          (od_command),
      .command_ctx_i      (od_command_ctx),
      .command_header_i   (od_command_header),
      .command_len_i      (od_command_len),
      .command_addr_i     (od_command_addr),
      .beat_i             (od_beat),
      .aw_ready_i         (od_aw_ready),
      .w_ready_i          (od_w_ready),
      .b_valid_i          (od_b_valid),
      .b_error_i          (od_b_error),
      .rd_cmd_ready_i     (od_rd_ready),
      .rd_beat_i          (od_rd_beat),
      .rd_error_i         (od_rd_error),
      .rd_data_i          (od_rd_data)
  );

  logic db_open;
  logic db_open_doppler;
  logic [ANGLE_W-1:0] db_open_angle;
  logic [1:0] db_open_taps;
  logic db_open_beats;
  logic db_burst;
  logic [CONTEXT_INDEX_W-1:0] db_burst_ctx;
  logic db_burst_header;
  logic db_burst_len;
  logic db_beat;
  logic db_mark;
  logic [2:0] db_mark_halfword;
  logic [CONTEXTS-1:0][2:0] db_counted;
  logic [CONTEXTS-1:0] db_unmatched;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] db_history_valid;
  logic [CONTEXTS-1:0][1:0] db_carried;
  logic [CONTEXTS-1:0] db_read_error;
  logic [CONTEXTS-1:0][4:0] db_line_base;
  logic [AXI_DATA_W-1:0] db_history_data;
  logic db_w_ready;

  ubf_formal_doppler_beats u_doppler_beats (
      .clk            (clk),
      .rst_n          (rst_n),
      .open_i         (db_open),
      .open_doppler_i (db_open_doppler),
      .open_angle_i   (db_open_angle),
      .open_taps_i    (db_open_taps),
      .open_beats_i   (db_open_beats),
      .burst_i        (db_burst),
      .burst_ctx_i    (db_burst_ctx),
      .burst_header_i (db_burst_header),
      .burst_len_i    (db_burst_len),
      .beat_i         (db_beat),
      .mark_i         (db_mark),
      .mark_halfword_i(db_mark_halfword),
      .counted_i      (db_counted),
      .unmatched_i    (db_unmatched),
      .history_valid_i(db_history_valid),
      .carried_i      (db_carried),
      .read_error_i   (db_read_error),
      .line_base_i    (db_line_base),
      .history_data_i (db_history_data),
      .w_ready_i      (db_w_ready)
  );

  // ---------------------------------------------------------------------------
  // Capture reader and rings
  // ---------------------------------------------------------------------------

  logic [SLOT_W-1:0] capture_frame_phase;
  logic capture_frame_go;
  logic capture_start_go;
  logic [CONTEXT_INDEX_W-1:0] capture_start_ctx;
  logic [SAMPLE_INDEX_W-1:0] capture_start_index;
  logic [COUNT_W-1:0] capture_start_count;
  logic [UBF_PROOF.channels-1:0] capture_start_dead;
  logic capture_grant_go;
  logic capture_line_in_flight;
  int unsigned capture_grant_odds;

  ubf_formal_capture_ring u_capture_ring (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_phase_i   (capture_frame_phase),
      .frame_go_i      (capture_frame_go),
      .start_go_i      (capture_start_go),
      .start_ctx_i     (capture_start_ctx),
      .start_index_i   (capture_start_index),
      .start_count_i   (capture_start_count),
      .start_dead_i    (capture_start_dead),
      .grant_go_i      (capture_grant_go),
      .line_in_flight_i(capture_line_in_flight)
  );

  // ---------------------------------------------------------------------------
  // Capture lines through the output writer
  // ---------------------------------------------------------------------------

  logic writer_start;
  logic [CONTEXT_INDEX_W-1:0] writer_start_ctx;
  logic [AXI_ADDR_W-1:0] writer_start_base;
  logic [CAPTURE_POSITION_W-1:0] writer_start_position;
  logic [COUNT_W-1:0] writer_start_count;
  logic [FRAME_W-1:0] writer_start_frame;
  logic [FIRING_INDEX_W-1:0] writer_start_firing;
  logic [ANGLE_W-1:0] writer_start_angle;
  logic writer_start_frame_end;
  logic [LINE_SLOT_W-1:0] writer_start_slot;
  logic writer_raise;
  logic writer_stop;
  logic writer_stop_overflow;
  logic writer_beat;
  logic [AXI_DATA_W-9:0] writer_beat_data;
  logic writer_end;
  logic writer_cmd_ready;
  logic writer_data_ready;
  logic writer_resp_valid;
  logic writer_resp_error;
  int unsigned writer_stall_odds;

  ubf_formal_capture_writer u_capture_writer (
      .clk              (clk),
      .rst_n            (rst_n),
      .start_i          (writer_start),
      .start_ctx_i      (writer_start_ctx),
      .start_base_i     (writer_start_base),
      .start_position_i (writer_start_position),
      .start_count_i    (writer_start_count),
      .start_frame_i    (writer_start_frame),
      .start_firing_i   (writer_start_firing),
      .start_angle_i    (writer_start_angle),
      .start_frame_end_i(writer_start_frame_end),
      .start_slot_i     (writer_start_slot),
      .raise_i          (writer_raise),
      .stop_i           (writer_stop),
      .stop_overflow_i  (writer_stop_overflow),
      .beat_i           (writer_beat),
      .beat_data_i      (writer_beat_data),
      .end_i            (writer_end),
      .wr_cmd_ready_i   (writer_cmd_ready),
      .wr_data_ready_i  (writer_data_ready),
      .resp_valid_i     (writer_resp_valid),
      .resp_error_i     (writer_resp_error)
  );

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  localparam logic [APB_ADDR_W-1:0] Addresses[8] = '{
      16'h0008,
      16'h0040,
      16'h0048,
      16'h0050,
      16'h0060,
      16'h0084,
      16'h0104,
      16'h8004
  };

  function automatic logic [SAMPLE_INDEX_W-1:0] near(input logic [SAMPLE_INDEX_W-1:0] index);
    return index - SAMPLE_INDEX_W'($urandom_range(36, 0));
  endfunction

  // Random firing fields, drawn in one vector so the draws after them stay the same
  typedef struct packed {
    logic [POS_W-1:0]          beam_origin;
    logic [POS_W-1:0]          beam_spacing;
    logic [SIN_W-1:0]          sin_theta;
    logic [TX_T0_W-1:0]        tx_offset;
    logic [TX_DT0_W-1:0]       tx_beam_offset;
    logic [TX_T1_W-1:0]        tx_slope;
    logic [RANGE_STEP_W-1:0]   range_step;
    logic [DEPTH_W-1:0]        start_depth;
    logic [SAMPLE_INDEX_W-1:0] capture_index;
    ubf_lane_settings_t        settings;
    logic                      window_bank;
    ubf_window_load_t          window_load;
  } firing_fields_t;

  logic [$bits(firing_fields_t)-1:0] firing_bits;
  firing_fields_t firing;

  // The writer's stimulus draws from its own generator, so the streams of the
  // other harnesses stay as they were
  logic [31:0] writer_seed = 32'h2545_F491;

  function automatic logic [31:0] writer_random();
    writer_seed ^= writer_seed << 13;
    writer_seed ^= writer_seed >> 17;
    writer_seed ^= writer_seed << 5;
    return writer_seed;
  endfunction

  function automatic int unsigned writer_range(input int unsigned high, input int unsigned low);
    return low + writer_random() % (high - low + 1);
  endfunction

  logic [31:0] compound_seed = 32'h6A09_E667;
  logic [LINE_SLOT_W-1:0] ensemble_slot = '0;
  logic [ANGLE_W-1:0] ensemble_angle = '0;
  logic [FRAME_W-1:0] ensemble_frame = '0;

  logic [LINE_SLOT_W-1:0] last_slot = '0;
  logic [ANGLE_W-1:0] last_angle = '0;
  logic [FRAME_W-1:0] last_frame = '0;
  logic last_doppler = 1'b0;

  // The last Doppler member reserved, and the last line of any kind
  always @(posedge clk) begin
    if (u_compound.opens && open_doppler) begin
      ensemble_slot <= open_slot;
      ensemble_angle <= open_angle;
      ensemble_frame <= open_frame;
    end
    if (u_compound.opens) begin
      last_slot <= open_slot;
      last_angle <= open_angle;
      last_frame <= open_frame;
      last_doppler <= open_doppler;
    end
  end

  function automatic logic [31:0] compound_random();
    compound_seed ^= compound_seed << 13;
    compound_seed ^= compound_seed >> 17;
    compound_seed ^= compound_seed << 5;
    return compound_seed;
  endfunction

  function automatic int unsigned compound_range(input int unsigned high, input int unsigned low);
    return low + compound_random() % (high - low + 1);
  endfunction

  logic [31:0] doppler_seed = 32'hBB67_AE85;

  function automatic logic [31:0] doppler_random();
    doppler_seed ^= doppler_seed << 13;
    doppler_seed ^= doppler_seed >> 17;
    doppler_seed ^= doppler_seed << 5;
    return doppler_seed;
  endfunction

  function automatic int unsigned doppler_range(input int unsigned high, input int unsigned low);
    return low + doppler_random() % (high - low + 1);
  endfunction

  task automatic drive_doppler();
    // Mostly filtered members, with ensemble indices past T - 1
    od_open = (doppler_range(3, 0) == 0);
    od_open_doppler = (doppler_range(3, 0) != 0);
    od_open_angle = ANGLE_W'(doppler_range(5, 0));
    od_open_taps = 2'(doppler_random());
    od_open_beats = 2'(doppler_random());
    od_open_base = doppler_random();
    od_open_doppler_base = 20'(doppler_random());
    od_command = (doppler_range(1, 0) == 0);
    od_command_ctx = CONTEXT_INDEX_W'(doppler_random());
    od_command_header = (doppler_range(3, 0) == 0);
    od_command_len = 2'(doppler_random());
    od_command_addr = 28'(doppler_random());
    od_beat = (doppler_range(3, 0) != 0);
    od_aw_ready = (doppler_range(3, 0) != 0);
    od_w_ready = (doppler_range(3, 0) != 0);
    od_b_valid = (doppler_range(2, 0) == 0);
    od_b_error = (doppler_range(7, 0) == 0);
    od_rd_ready = (doppler_range(3, 0) != 0);
    od_rd_beat = (doppler_range(3, 0) != 0);
    od_rd_error = (doppler_range(31, 0) == 0);
    od_rd_data = {doppler_random(), doppler_random(), doppler_random(), doppler_random()};
    db_open = (doppler_range(3, 0) == 0);
    db_open_doppler = (doppler_range(3, 0) != 0);
    db_open_angle = ANGLE_W'(doppler_range(9, 3));
    db_open_taps = 2'(doppler_random());
    db_open_beats = 1'(doppler_random());
    db_burst = (doppler_range(1, 0) == 0);
    db_burst_ctx = CONTEXT_INDEX_W'(doppler_random());
    db_burst_header = (doppler_range(3, 0) == 0);
    db_burst_len = 1'(doppler_random());
    db_beat = (doppler_range(3, 0) != 0);
    db_mark = (doppler_range(15, 0) == 0);
    db_mark_halfword = 3'(doppler_random());
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      db_counted[ctx] = 3'(doppler_random());
      db_unmatched[ctx] = 1'(doppler_random());
      db_history_valid[ctx] = LINE_BEATS_W'(doppler_random());
      db_carried[ctx] = 2'(doppler_random());
      db_read_error[ctx] = 1'(doppler_random());
      db_line_base[ctx] = 5'(doppler_random());
    end
    db_history_data = {doppler_random(), doppler_random(), doppler_random(), doppler_random()};
    db_w_ready = (doppler_range(3, 0) != 0);
  endtask

  task automatic drive();
    strobe_seen = ($urandom_range(99, 0) < 5);
    step = ubf_step_t'($bits(ubf_step_t)'({$urandom, $urandom}));
    step.step = ($urandom_range(2, 0) != 0);
    for (int word = 0; word < $bits(firing_fields_t) / 32 + 1; word++) begin
      firing_bits = {firing_bits, $urandom};
    end
    firing = firing_fields_t'(firing_bits);
    geometry_ctx.beam_origin = firing.beam_origin;
    geometry_ctx.beam_spacing = firing.beam_spacing;
    geometry_ctx.sin_theta = firing.sin_theta;
    geometry_ctx.tx_offset = firing.tx_offset;
    geometry_ctx.tx_beam_offset = firing.tx_beam_offset;
    geometry_ctx.tx_slope = firing.tx_slope;
    geometry_ctx.range_step = firing.range_step;
    geometry_ctx.start_depth = firing.start_depth;
    geometry_ctx.aperture_slope = firing.settings.aperture_slope;
    geometry_ctx.aperture_min = firing.settings.aperture_min;
    lane_ctx.capture_index = firing.capture_index;
    lane_ctx.tx_slope = firing.tx_slope;
    lane_ctx.window_bank = firing.window_bank;
    lane_ctx.window_load = firing.window_load;

    frame_go = ($urandom_range(9, 0) != 0);
    frame_sample = {SAMPLE_W'($urandom), SAMPLE_W'($urandom)};
    read_go = ($urandom_range(3, 0) != 0);
    read_index = near(u_sample_buffer.newest_q);
    if (!rst_n) begin
      frame_phase   = SLOT_W'($urandom);
      first_index   = SAMPLE_INDEX_W'($urandom);
      watch_channel = 1'($urandom);
      watch_index   = first_index + SAMPLE_INDEX_W'($urandom_range(40, 0));
    end

    delay_running = ($urandom_range(19, 0) == 0);
    delay_step = ($urandom_range(2, 0) != 0);
    delay_first = ($urandom_range(7, 0) == 0);
    delay_base = ubf_delay_pkg::TAP_POS_W'($urandom);
    delay_beam_term = ubf_delay_pkg::BEAM_TERM_W'({$urandom, $urandom});
    delay_centre_term = ubf_delay_pkg::CENTRE_TERM_W'({$urandom, $urandom});
    for (int stage = 0; stage < ubf_delay_pkg::FRACTION_STAGES; stage++) begin
      delay_fraction[stage] = ubf_delay_pkg::FRACTION_W'($urandom);
    end
    delay_final_base = ubf_delay_pkg::TAP_POS_W'($urandom);
    load_go = ($urandom_range(1, 0) == 0);
    load_lane = 7'($urandom_range(1, 0));
    load_slot = SLOT_W'($urandom);
    load_tap = ubf_delay_pkg::TAP_POS_W'($urandom);
    load_term = ubf_delay_pkg::TERM_W'({$urandom, $urandom});
    load_pair_term = ubf_delay_pkg::PAIR_TERM_W'({$urandom, $urandom});
    if (!rst_n) begin
      delay_lane_index = 1'($urandom);
      delay_watch_slot = 2'($urandom);
    end

    reg_req.valid = ($urandom_range(3, 0) == 0);
    reg_req.write = ($urandom_range(3, 0) != 0);
    reg_req.addr = Addresses[$urandom_range(7, 0)];
    reg_req.wdata = $urandom;
    reg_req.strb = reg_req.write ? 4'($urandom) : 4'b0000;
    desc_ready = ($urandom_range(1, 0) == 0);
    desc_rdata = $urandom;
    accept = ($urandom_range(19, 0) == 0);
    // Now and then accept a trigger just as a SHADOW_COMMIT write is taken
    if (u_regs.reg_req_q.valid && !u_regs.reg_rsp.ready && u_regs.u_dut.commit_pending_q &&
        u_regs.reg_req_q.addr == 16'h0008 && u_regs.reg_req_q.strb[0] &&
        u_regs.reg_req_q.wdata[1] && $urandom_range(
            3, 0
        ) == 0) begin
      accept = 1'b1;
    end
    // Half the acceptances hold the commit, and a hold without an acceptance does nothing
    accept_hold = ($urandom_range(1, 0) == 0);
    doppler_check = ($urandom_range(7, 0) == 0);
    events = ubf_events_t'($bits(ubf_events_t)'($urandom));
    write_error_capture = ubf_error_capture_t'($bits(ubf_error_capture_t)'({$urandom, $urandom}));
    read_error_capture = ubf_error_capture_t'($bits(ubf_error_capture_t)'({$urandom, $urandom}));
    align_error = UBF_PROOF.channels'($urandom);
    sat_count = {$urandom, $urandom};

    // Headers are answered often enough that lines keep turning over
    open_line = ($urandom_range(7, 0) == 0);
    // The draw of the earlier one-bit slot is kept, so the other harnesses
    // see the same stimulus. Slots come from the compounding generator below.
    void'($urandom_range(3, 0));
    open_accumulate = ($urandom_range(3, 0) != 0);
    open_frame = FRAME_W'($urandom_range(1, 0));
    open_frame_gap = ($urandom_range(15, 0) == 0);
    open_angle = ANGLE_W'($urandom_range(2, 0));
    open_address = $urandom;
    open_beats = 6'($urandom);
    // Doppler members from a generator of their own, so the other harnesses
    // see the same stimulus as before. Ensemble indices reach past T - 1 for
    // every T, and commits are rare.
    // Other lines share slots 0 and 1 as before, and Doppler members take slots
    // around the wrap from 1023 to 0, so that history slots meet. Most members
    // follow the member before them on the next slot with the next ensemble
    // index in its frame, as an ensemble does.
    open_slot = LINE_SLOT_W'(compound_range(3, 0) == 0);
    open_doppler = cycle >= Cycles / 2 && compound_range(2, 0) == 0;
    if (open_doppler) begin
      open_slot = LINE_SLOT_W'(compound_range(4, 0)) - LINE_SLOT_W'(2);
      if (compound_range(3, 0) != 0 && ensemble_angle != '1) begin
        open_slot = ensemble_slot + 1'b1;
        open_angle = ensemble_angle + 1'b1;
        open_frame = ensemble_frame;
      end else begin
        open_angle = ANGLE_W'(compound_range(5, 0));
      end
    end
    // Long Doppler members leave fewer accumulating lines in the second half,
    // so there a frame gap mostly falls on the next angle of the line before,
    // which the gap then stops from continuing
    if (cycle >= Cycles / 2 && open_frame_gap && !open_doppler && !last_doppler &&
        compound_range(3, 0) != 0) begin
      open_slot = last_slot;
      open_angle = last_angle + 1'b1;
      open_frame = last_frame;
    end
    open_taps = 2'(compound_random());
    open_commit = (compound_range(31, 0) == 0);
    open_stride = compound_random();
    end_line = ($urandom_range(15, 0) == 0);
    end_ctx = CONTEXT_INDEX_W'($urandom);
    // The last reset period runs one ensemble of long T = 4 members and
    // nothing else, and its filtered members run to their last beat, so that
    // the later groups of their history reads reach the wall filter with
    // terms that count
    if (cycle >= Cycles - ResetEvery) begin
      open_doppler = 1'b1;
      open_taps = 2'd0;
      open_commit = 1'b0;
      open_frame_gap = 1'b0;
      open_beats = 6'd10 + open_beats % 6'd54;
      open_slot = ensemble_slot + 1'b1;
      open_angle = ensemble_angle + 1'b1;
      open_frame = ensemble_frame;
      if (line_filtered(u_compound.line_ctx[end_ctx])) end_line = 1'b0;
    end
    command = ($urandom_range(3, 0) == 0);
    command_ctx = CONTEXT_INDEX_W'($urandom);
    command_header = ($urandom_range(3, 0) == 0);
    command_len = 4'($urandom);
    // In the second half most data bursts go to the oldest line still sending,
    // as the writer sends them, so a later line's data seldom cut a long
    // member short
    if (cycle >= Cycles / 2 && !command_header && compound_range(3, 0) != 0) begin
      for (int ctx = CONTEXTS - 1; ctx >= 0; ctx--) begin
        if (u_compound.live_q[ctx] && !u_compound.ended_q[ctx] &&
            !u_compound.data_closed_q[ctx] && !u_compound.header_sent_q[ctx] &&
            (u_compound.older_q[ctx] & u_compound.live_q & ~u_compound.ended_q &
             ~u_compound.data_closed_q & ~u_compound.header_sent_q) == '0) begin
          command_ctx = CONTEXT_INDEX_W'(ctx);
        end
      end
    end
    beat = ($urandom_range(1, 0) == 0);
    beat_data = {$urandom, $urandom, $urandom, $urandom};
    compound_cmd_ready = ($urandom_range(3, 0) != 0);
    compound_data_ready = ($urandom_range(3, 0) != 0);
    response = ($urandom_range(1, 0) == 0);
    response_ctx = CONTEXT_INDEX_W'($urandom);
    response_header = ($urandom_range(2, 0) == 0);
    response_error = ($urandom_range(15, 0) == 0);
    compound_rd_ready = ($urandom_range(3, 0) != 0);
    rd_beat = ($urandom_range(3, 0) != 0);
    rd_error = ($urandom_range(31, 0) == 0);
    rd_data = {$urandom, $urandom, $urandom, $urandom};
    if (!rst_n) watch_ctx = CONTEXT_INDEX_W'($urandom);

    // Captures mostly open within a few periods, some far ahead. Each reset
    // picks how often blocks are granted, so some captures stall into an
    // overflow.
    if (!rst_n) capture_frame_phase = SLOT_W'($urandom);
    if (cycle % 700 == 0) begin
      case ($urandom_range(3, 0))
        0: capture_grant_odds = 1;
        1: capture_grant_odds = 2;
        2: capture_grant_odds = 250;
        default: capture_grant_odds = 400;
      endcase
    end
    capture_frame_go = ($urandom_range(19, 0) != 0);
    capture_start_go = ($urandom_range(31, 0) == 0);
    capture_start_ctx = CONTEXT_INDEX_W'($urandom);
    capture_start_index = u_capture_ring.newest + SAMPLE_INDEX_W'(
        $urandom_range(15, 0) == 0 ? $urandom_range(300, 0) : $urandom_range(24, 0));
    capture_start_count = COUNT_W'($urandom_range(15, 0) == 0 ? $urandom_range(32767, 0) :
                                   $urandom_range(100, 0));
    capture_start_dead = ($urandom_range(3, 0) == 0) ? UBF_PROOF.channels'($urandom) : '0;
    capture_grant_go = ($urandom_range(capture_grant_odds - 1, 0) == 0);
    capture_line_in_flight = ($urandom_range(15, 0) == 0) ||
        (u_capture_ring.line_in_flight_q && $urandom_range(7, 0) != 0);

    // Capture lines of a few blocks, some near a 4 KB boundary, with AXI
    // stalls of changing length so the FIFO fills now and then
    if (cycle % 500 == 0) writer_stall_odds = writer_range(3, 0);
    writer_start = (writer_range(7, 0) == 0);
    writer_start_ctx = CONTEXT_INDEX_W'(writer_random());
    writer_start_base = (writer_range(1, 0) == 0) ?
        {20'(writer_random()), 8'(writer_range(255, 240)), 4'(writer_random())} : writer_random();
    writer_start_position = CAPTURE_POSITION_W'(writer_random());
    writer_start_count = COUNT_W'(writer_random());
    writer_start_frame = FRAME_W'(writer_random());
    writer_start_firing = FIRING_INDEX_W'(writer_random());
    writer_start_angle = ANGLE_W'(writer_random());
    writer_start_frame_end = 1'(writer_random());
    writer_start_slot = LINE_SLOT_W'(writer_random());
    writer_raise = (writer_range(3, 0) != 0);
    writer_stop = (writer_range(11, 0) == 0);
    writer_stop_overflow = (writer_range(3, 0) == 0);
    writer_beat = (writer_range(3, 0) != 0);
    writer_beat_data = {writer_random(), writer_random(), writer_random(), 24'(writer_random())};
    writer_end = (writer_range(1, 0) == 0);
    writer_cmd_ready = (writer_range(writer_stall_odds * 4, 0) == 0);
    writer_data_ready = (writer_range(writer_stall_odds * 4, 0) == 0);
    writer_resp_valid = (writer_range(writer_stall_odds * 2, 0) == 0);
    writer_resp_error = (writer_range(15, 0) == 0);
  endtask

  // Non-vacuity counts
  int unsigned windows_checked = 0;
  int unsigned taps_checked = 0;
  int unsigned watched_taps = 0;
  int unsigned shadow_moves = 0;
  int unsigned commit_meets_accept = 0;
  int unsigned held_commits = 0;
  int unsigned checked_writes = 0;
  int unsigned compound_reads = 0;
  int unsigned compound_held_reads = 0;
  int unsigned compound_history_reads[5] = '{default: 0};
  int unsigned compound_history_held = 0;
  int unsigned doppler_copies = 0;
  int unsigned doppler_pair_responses = 0;
  int unsigned doppler_pair_errors = 0;
  int unsigned doppler_marks_both = 0;
  int unsigned doppler_marked_headers = 0;
  int unsigned state_reads = 0;
  int unsigned idle_passes = 0;
  int unsigned loads_written = 0;
  int unsigned capture_reads = 0;
  int unsigned capture_late_grants = 0;
  int unsigned capture_ends = 0;
  int unsigned capture_overflows = 0;
  int unsigned writer_data_beats = 0;
  int unsigned writer_headers = 0;
  int unsigned writer_full_grants = 0;
  int unsigned writer_edge_bursts = 0;
  int unsigned writer_error_headers = 0;
  int unsigned writer_empty_headers = 0;
  int unsigned writer_stopped_grants = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_beam_geometry.window_last && u_beam_geometry.window_step_q.step) begin
        windows_checked++;
      end
      if (u_sample_buffer.taps_valid) taps_checked++;
      if (u_compound.read_taken) compound_reads++;
      if (u_compound.read_taken && u_compound.held_q[u_compound.read_tag.ctx] &&
          !u_compound.read_filtered) begin
        compound_held_reads++;
      end
      if (u_output_doppler.aw_taken && u_output_doppler.aw_expect.copy) doppler_copies++;
      if (u_output_doppler.line_resp_valid && u_output_doppler.b_expect.copy) begin
        doppler_pair_responses++;
        if (u_output_doppler.line_resp.error) doppler_pair_errors++;
      end
      if (u_doppler_beats.w_marked && u_doppler_beats.w_copy_place && u_doppler_beats.mark_pair_q) begin
        doppler_marks_both++;
        if (u_doppler_beats.mark_header_q) doppler_marked_headers++;
      end
      if (u_compound.read_taken && u_compound.read_filtered) begin
        compound_history_reads[u_compound.line_ctx[u_compound.read_tag.ctx].settings.wall_taps]++;
        if (u_compound.history_held_q[u_compound.read_tag.ctx]) compound_history_held++;
      end
      if (u_sample_buffer.taps_valid && u_sample_buffer.read_q[1].watch_hit) watched_taps++;
      if (u_regs.out_of_reset_q && !u_regs.shadow_stable) shadow_moves++;
      if (u_delay_state.watch_read && u_delay_state.written_q) state_reads++;
      if (u_delay_state.idle_pass) idle_passes++;
      if (u_delay_state.load_hit) loads_written++;
      if (u_capture_ring.lane_read != '0) capture_reads++;
      if (u_capture_ring.capture_grant && u_capture_ring.lag_q >= 17'sd20) capture_late_grants++;
      if (u_capture_ring.capture_end.valid) begin
        capture_ends++;
        if (u_capture_ring.capture_end.overflow) capture_overflows++;
      end
      if (u_capture_writer.data_out) writer_data_beats++;
      if (u_capture_writer.header_out) begin
        writer_headers++;
        if (u_capture_writer.wr_data.data[65]) writer_error_headers++;
        if (u_capture_writer.wr_data.data[108:96] == '0) writer_empty_headers++;
      end
      if (u_capture_writer.request_q && !u_capture_writer.capture_grant &&
          !u_capture_writer.u_dut.room_free_q) begin
        writer_full_grants++;
      end
      if (u_capture_writer.capture_grant && !u_capture_writer.request_q) writer_stopped_grants++;
      if (u_capture_writer.command_taken && !u_capture_writer.command_header &&
          u_capture_writer.command_beats == u_capture_writer.command_room &&
          32'(u_capture_writer.command_room) < UBF_PROOF.capture_burst_beats) begin
        writer_edge_bursts++;
      end
      if (accept && accept_hold && u_regs.u_dut.commit_pending_q) held_commits++;
      if (doppler_check && u_regs.reg_req_q.valid && u_regs.reg_req_q.write &&
          u_regs.u_dut.access_state_q == '0 && !u_regs.reg_rsp.ready) begin
        checked_writes++;
      end
      if (accept && u_regs.u_dut.commit_pending_q && u_regs.u_dut.local_write &&
          u_regs.u_dut.hit_ctrl && u_regs.reg_req_q.strb[0] && u_regs.reg_req_q.wdata[1]) begin
        commit_meets_accept++;
      end
    end
  end

  initial begin
    void'($urandom(Seed));
    drive();
    drive_doppler();
    repeat (Cycles) begin
      @(negedge clk);
      cycle++;
      rst_n = (cycle % ResetEvery) > 3;
      drive();
      drive_doppler();
    end

    $display("windows with a step: %0d, valid taps: %0d, watched taps: %0d, shadow moves: %0d",
             windows_checked, taps_checked, watched_taps, shadow_moves);
    $display("SHADOW_COMMIT writes taken in an acceptance with a commit pending: %0d",
             commit_meets_accept);
    $display("acceptances holding a pending commit: %0d, writes held by a Doppler check: %0d",
             held_commits, checked_writes);
    $display("compounding reads: %0d, of them after a hold on their slot: %0d", compound_reads,
             compound_held_reads);
    $display(
        "compounding lines continued from the slot record: %0d, refused after a frame gap: %0d",
        u_compound.record_continued, u_compound.gap_refused);
    $display(
        "history reads at T = 2, 3, 4: %0d, %0d, %0d, of them after a hold on a history slot: %0d, history terms counted by the record: %0d",
        compound_history_reads[2], compound_history_reads[3], compound_history_reads[4],
        compound_history_held, u_compound.history_counted);
    $display(
        "history beats checked at the filter: %0d, of them T = 4 beats from data beat %0d on: %0d",
        u_compound.history_checked, read_group_beats(UBF_PROOF, 3) + 1,
        u_compound.history_checked_split);
    $display(
        "Doppler copies on AW: %0d, pair responses: %0d (%0d with an error), marked beats in both blocks: %0d (%0d headers)",
        doppler_copies, doppler_pair_responses, doppler_pair_errors, doppler_marks_both,
        doppler_marked_headers);
    $display("delay state reads of the watched pair: %0d, idle passes: %0d, loads: %0d",
             state_reads, idle_passes, loads_written);
    $display("capture reads: %0d, grants at a lag of 20 or more: %0d, ends: %0d, with OVERFLOW: %0d",
             capture_reads, capture_late_grants, capture_ends, capture_overflows);
    $display(
        "capture beats written: %0d, capture headers: %0d, requests held for room: %0d, bursts cut at 4 KB: %0d",
        writer_data_beats, writer_headers, writer_full_grants, writer_edge_bursts);
    $display("capture headers with WRITE_ERROR: %0d, without a block: %0d, grants after a stop: %0d",
             writer_error_headers, writer_empty_headers, writer_stopped_grants);
    if (windows_checked < 100 || taps_checked < 1000 || watched_taps < 20 || shadow_moves < 10 ||
        held_commits < 20 || checked_writes < 100 ||
        compound_reads < 100 || compound_held_reads < 20 || u_compound.record_continued < 10 ||
        u_compound.gap_refused < 2 || compound_history_reads[2] < 20 ||
        compound_history_reads[3] < 20 || compound_history_reads[4] < 20 ||
        compound_history_held < 10 || u_compound.history_counted < 10 ||
        u_compound.history_checked < 300 || u_compound.history_checked_split < 200 ||
        doppler_copies < 200 || doppler_pair_responses < 100 || doppler_pair_errors < 10 ||
        doppler_marks_both < 5 || doppler_marked_headers < 1 ||
        state_reads < 1000 ||
        idle_passes < 200 || loads_written < 300 || capture_reads < 300 ||
        capture_late_grants < 3 || capture_ends < 15 || capture_overflows < 3 ||
        writer_data_beats < 2000 || writer_headers < 100 || writer_full_grants < 50 ||
        writer_edge_bursts < 10 || writer_error_headers < 20 || writer_empty_headers < 5 ||
        writer_stopped_grants < 3) begin
      $display("TEST FAILED: too few checked events");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
