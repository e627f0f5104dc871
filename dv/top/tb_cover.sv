// Cover points of the verification plan, on the top-level ports and a few DUT signals.

module tb_cover
  import ubf_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      pclk,
    input logic      presetn,
    input apb_req_t  apb_req,
    input apb_resp_t apb_resp,
    input axi_req_t  axi_req,
    input axi_resp_t axi_resp,
    input logic      irq
);

  // APB and AXI handshakes
  logic apb_done;
  logic write_response;
  logic write_address;
  logic [8:0] burst_end_beat;

  assign apb_done = apb_req.psel && apb_req.penable && apb_resp.pready;
  assign write_response = axi_resp.b_valid && axi_req.b_ready;
  assign write_address = axi_req.aw_valid && axi_resp.aw_ready;
  assign burst_end_beat = 9'(axi_req.aw.addr[11:4]) + 9'(axi_req.aw.len) + 9'd1;

  // Line settings of the sample leaving the IQ demodulator
  ubf_out_sample_t out_sample;
  ubf_line_settings_t out_settings;
  logic line_first_sample;

  assign out_sample = tb_top.u_dut.out_sample;
  assign out_settings = tb_top.u_dut.line_ctx[out_sample.ctx].settings;
  assign line_first_sample = out_sample.valid && out_sample.first && out_sample.beam == '0;

  // Compounding header checks
  logic header_returns;
  logic header_continues;
  logic [ANGLE_W-1:0] header_angle;

  assign header_returns = tb_top.u_dut.u_compound.u_reader.return_header;
  assign header_continues = header_returns && tb_top.u_dut.u_compound.u_reader.header_matches;
  assign header_angle = tb_top.u_dut.line_ctx[tb_top.u_dut.u_compound.u_reader.return_ctx].angle;

  // Doppler path of the compounding engine
  logic filtered_header;
  logic [CONTEXT_INDEX_W-1:0] filtered_ctx;
  logic [WALL_TAPS_W-1:0] filtered_taps;

  assign filtered_header = tb_top.u_dut.u_compound.u_doppler.derive;
  assign filtered_ctx = tb_top.u_dut.u_compound.u_doppler.beat_ctx_q;
  assign filtered_taps = tb_top.u_dut.line_ctx[filtered_ctx].settings.wall_taps;

  // History headers as the reader checks them. A term fails by the record when
  // the slot record or a failed header write rules it out, and by the header
  // when the stored header is not member e - j of the line's frame.
  logic history_header;
  logic [CONTEXT_INDEX_W-1:0] history_ctx;
  logic [1:0] history_offset;
  logic [AXI_DATA_W-1:0] history_data;
  ubf_line_ctx_t history_line;
  logic history_header_agrees;
  logic history_record_agrees;

  assign history_ctx = tb_top.u_dut.u_compound.u_reader.return_ctx;
  assign history_offset = tb_top.u_dut.u_compound.u_reader.return_offset;
  assign history_data = tb_top.u_dut.rd_data.data;
  assign history_line = tb_top.u_dut.line_ctx[history_ctx];
  assign history_header = header_returns && !tb_top.u_dut.rd_data.error &&
      tb_top.u_dut.u_compound.u_reader.filtered_i[history_ctx];
  assign history_header_agrees = history_data[62] && !history_data[63] &&
      history_data[16+:FRAME_W] == history_line.frame &&
      history_data[42+:ANGLE_W] == history_line.angle - ANGLE_W'(history_offset) - 1'b1;
  assign history_record_agrees =
      tb_top.u_dut.u_compound.u_reader.record_history_i[history_ctx][history_offset] &&
      !tb_top.u_dut.u_compound.u_reader.history_failed_i[history_ctx][history_offset];

  // Whether the record's current run was started by an applied commit alone,
  // in the frame of the run before it, and for each line whether its own
  // lookup fell in such a run. The scrub soon empties the entries of the run
  // before, so the stored header is the witness that the member was there.
  logic commit_starts_run;
  logic commit_run_q;
  logic [CONTEXTS-1:0] line_commit_run_q;

  assign commit_starts_run =
      tb_top.u_dut.line_ctx[tb_top.u_dut.u_compound.u_record.record_queue_ctx].commit &&
      !tb_top.u_dut.line_ctx[tb_top.u_dut.u_compound.u_record.record_queue_ctx].frame_gap &&
      tb_top.u_dut.u_compound.u_record.lookup_frame == tb_top.u_dut.u_compound.u_record.record_frame_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_run_q <= 1'b0;
      line_commit_run_q <= '0;
    end else if (tb_top.u_dut.u_compound.u_record.record_own_issue) begin
      if (tb_top.u_dut.u_compound.u_record.lookup_new_run) commit_run_q <= commit_starts_run;
      line_commit_run_q[tb_top.u_dut.u_compound.u_record.record_queue_ctx] <=
          tb_top.u_dut.u_compound.u_record.lookup_new_run ? commit_starts_run : commit_run_q;
    end
  end

  // Filtered-burst buffer: a burst's copy still owed while the next burst has
  // filtered beats in the other slot
  logic store_full;

  assign store_full = tb_top.u_dut.u_compound.u_doppler.copy_owed_q &&
      tb_top.u_dut.u_compound.u_doppler.beat_valid_q &&
      tb_top.u_dut.u_compound.u_doppler.filtered_i[filtered_ctx] &&
      tb_top.u_dut.u_compound.u_doppler.beat_slot_q !=
      tb_top.u_dut.u_compound.u_doppler.copy_slot_q &&
      tb_top.u_dut.u_compound.u_doppler.slot_filled_q[tb_top.u_dut.u_compound.u_doppler.beat_slot_q] != '0;

  // Second B response of a raw and filtered pair, where the two merge
  logic pair_merges;
  logic pair_raw_error;
  logic pair_copy_error;

  assign pair_merges = tb_top.u_dut.u_compound.u_doppler.wr_resp_valid_i &&
      tb_top.u_dut.u_compound.u_doppler.response_pair &&
      tb_top.u_dut.u_compound.u_doppler.response_copy_q;
  assign pair_raw_error = tb_top.u_dut.u_compound.u_doppler.response_error_q;
  assign pair_copy_error = tb_top.u_dut.u_compound.u_doppler.wr_resp_i.error;

  // The reset cover points count only resets after the end of the first one,
  // because the state before the power-on reset is random.
  logic core_entered = 1'b0;
  logic core_released = 1'b0;
  logic apb_entered = 1'b0;
  logic apb_released = 1'b0;

  always @(negedge rst_n) core_entered <= 1'b1;
  always @(posedge rst_n) core_released <= core_entered;
  always @(negedge presetn) apb_entered <= 1'b1;
  always @(posedge presetn) apb_released <= apb_entered;

  // An APB access whose setup phase comes within two pclk edges of a reset's end
  logic [1:0] core_reset_seen_q;
  logic [1:0] apb_reset_seen_q;

  always_ff @(posedge pclk) begin
    core_reset_seen_q <= {core_reset_seen_q[0], !rst_n};
    apb_reset_seen_q  <= {apb_reset_seen_q[0], !presetn};
  end

  // ---------------------------------------------------------------------------
  // Errors of the Interface specification
  // ---------------------------------------------------------------------------

  c_trigger_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.events.trigger_overrun);

  c_trigger_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.events.trigger_disabled);

  c_descriptor_error :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.events.descriptor_error);

  c_context_full :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.events.context_full);

  c_window_error :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.events.window_error);

  c_align_error :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.align_error != '0);

  c_input_saturation :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.sat_count != '0);

  c_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.events.overflow);

  c_write_slverr :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_response && axi_resp.b.resp == AXI_RESP_SLVERR);

  c_write_decerr :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_response && axi_resp.b.resp == AXI_RESP_DECERR);

  // The AXI master registers R beats, so a read error is seen where the compounding
  // engine takes the beat
  c_read_error_data :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_compound.u_reader.return_data && tb_top.u_dut.rd_data.error);

  c_read_error_header :
  cover property (@(posedge clk) disable iff (!rst_n) header_returns && tb_top.u_dut.rd_data.error);

  c_angle_sequence :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.events.angle_sequence);

  c_compound_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_compound.stage_valid_q && tb_top.u_dut.u_compound.stage_sums_q &&
      tb_top.u_dut.u_compound.halfword_saturated != '0);

  c_pslverr_unmapped :
  cover property (@(posedge pclk) apb_done && apb_resp.pslverr && rst_n);

  c_pslverr_core_reset :
  cover property (@(posedge pclk) apb_done && apb_resp.pslverr && !rst_n);

  // ---------------------------------------------------------------------------
  // Output modes and ingress settings
  // ---------------------------------------------------------------------------

  c_rf_mode :
  cover property (@(posedge clk) disable iff (!rst_n) line_first_sample && out_settings.rf_mode);

  c_iq_decimation_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_first_sample && !out_settings.rf_mode && out_settings.decimation == 2'd0);

  c_iq_decimation_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_first_sample && !out_settings.rf_mode && out_settings.decimation == 2'd1);

  c_iq_decimation_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_first_sample && !out_settings.rf_mode && out_settings.decimation == 2'd2);

  c_iq_decimation_8 :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_first_sample && !out_settings.rf_mode && out_settings.decimation == 2'd3);

  c_pattern_constant :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.frame_valid && tb_top.u_dut.test_pattern.mode == TEST_CONSTANT);

  c_pattern_ramp :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.frame_valid && tb_top.u_dut.test_pattern.mode == TEST_RAMP);

  c_pattern_prbs :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.frame_valid && tb_top.u_dut.test_pattern.mode == TEST_PRBS);

  c_pattern_impulse :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.frame_valid && tb_top.u_dut.test_pattern.mode == TEST_IMPULSE);

  c_dc_removal :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.frame_valid && tb_top.u_dut.dc_shift != '0);

  c_dead_element :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.step.step && tb_top.u_dut.lane_settings.dead_mask != '0);

  // ---------------------------------------------------------------------------
  // Firings and settings
  // ---------------------------------------------------------------------------

  c_shadow_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.accept && tb_top.u_dut.u_register_block.u_regs.commit_pending_q);

  c_accept_while_draining :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.accept && (tb_top.u_dut.writer_busy || tb_top.u_dut.axi_busy));

  c_descriptor_access_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_sequencer.u_desc_table.fetch_i &&
      tb_top.u_dut.u_sequencer.u_desc_table.desc_req_i.valid);

  c_irq :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));

  c_idle_after_disable :
  cover property (@(posedge clk) disable iff (!rst_n)
      $rose(tb_top.u_dut.idle) && !tb_top.u_dut.enable);

  // ---------------------------------------------------------------------------
  // Compounding
  // ---------------------------------------------------------------------------

  c_compound_continues :
  cover property (@(posedge clk) disable iff (!rst_n) header_continues);

  c_compound_angle_15 :
  cover property (@(posedge clk) disable iff (!rst_n) header_continues && header_angle == 4'd15);

  c_compound_read_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !tb_top.u_dut.u_compound.u_reader.read_queue_empty &&
      tb_top.u_dut.u_compound.hazard_q[tb_top.u_dut.u_compound.u_reader.read_queue_ctx] != '0);

  // ---------------------------------------------------------------------------
  // Doppler ensembles
  // ---------------------------------------------------------------------------

  c_doppler_taps_2 :
  cover property (@(posedge clk) disable iff (!rst_n) filtered_header && filtered_taps == 3'd2);

  c_doppler_taps_3 :
  cover property (@(posedge clk) disable iff (!rst_n) filtered_header && filtered_taps == 3'd3);

  c_doppler_taps_4 :
  cover property (@(posedge clk) disable iff (!rst_n) filtered_header && filtered_taps == 3'd4);

  c_ensemble_sequence_record :
  cover property (@(posedge clk) disable iff (!rst_n) history_header && !history_record_agrees);

  c_ensemble_sequence_header :
  cover property (@(posedge clk) disable iff (!rst_n) history_header && !history_header_agrees);

  c_ensemble_sequence_short :
  cover property (@(posedge clk) disable iff (!rst_n)
      filtered_header &&
      tb_top.u_dut.u_compound.u_doppler.history_valid_i[filtered_ctx] <
      tb_top.u_dut.u_compound.u_doppler.own_valid);

  c_ensemble_sequence_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      history_header && history_header_agrees && !history_record_agrees &&
      line_commit_run_q[history_ctx]);

  c_doppler_history_not_readable :
  cover property (@(posedge clk) disable iff (!rst_n)
      !tb_top.u_dut.u_compound.u_reader.read_queue_empty &&
      !tb_top.u_dut.u_compound.u_reader.issuer_loaded_q &&
      tb_top.u_dut.u_compound.u_reader.filtered_i[tb_top.u_dut.u_compound.u_reader.read_queue_ctx] &&
      tb_top.u_dut.u_compound.hazard_q[tb_top.u_dut.u_compound.u_reader.read_queue_ctx] != '0);

  c_doppler_history_no_room :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_compound.u_reader.issuer_ready &&
      tb_top.u_dut.u_compound.u_reader.group_start &&
      !tb_top.u_dut.u_compound.u_reader.issuer_cancel &&
      !tb_top.u_dut.u_compound.u_reader.buffer_room &&
      tb_top.u_dut.u_compound.u_reader.filtered_i[tb_top.u_dut.u_compound.u_reader.issuer_ctx_q] &&
      tb_top.u_dut.u_compound.u_reader.issuer_terms_q >= 2'd2);

  c_doppler_store_full :
  cover property (@(posedge clk) disable iff (!rst_n) store_full);

  c_doppler_response_raw_error :
  cover property (@(posedge clk) disable iff (!rst_n) pair_merges && pair_raw_error && !pair_copy_error);

  c_doppler_response_copy_error :
  cover property (@(posedge clk) disable iff (!rst_n) pair_merges && !pair_raw_error && pair_copy_error);

  // ---------------------------------------------------------------------------
  // Output FIFO and AXI
  // ---------------------------------------------------------------------------

  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) tb_top.u_dut.u_output_writer.fifo_full);

  c_writes_outstanding_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_axi_master.outstanding_full);

  c_reads_outstanding_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.u_dut.u_axi_master.read_outstanding_full);

  c_burst_split_4k :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_address && burst_end_beat == 9'd256 && axi_req.aw.len != 8'd15);

  // ---------------------------------------------------------------------------
  // Raw channel capture. A header counts once the testbench has compared it, and
  // its block, with the model.
  // ---------------------------------------------------------------------------

  c_capture_position_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_position_checks[0] != $past(tb_top.capture_position_checks[0]));

  c_capture_position_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_position_checks[1] != $past(tb_top.capture_position_checks[1]));

  c_capture_position_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_position_checks[2] != $past(tb_top.capture_position_checks[2]));

  c_capture_position_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_position_checks[3] != $past(tb_top.capture_position_checks[3]));

  c_capture_position_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_position_checks[4] != $past(tb_top.capture_position_checks[4]));

  c_capture_position_5 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_position_checks[5] != $past(tb_top.capture_position_checks[5]));

  c_capture_position_6 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_position_checks[6] != $past(tb_top.capture_position_checks[6]));

  c_capture_position_7 :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_position_checks[7] != $past(tb_top.capture_position_checks[7]));

  c_capture_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_overflow_checks != $past(tb_top.capture_overflow_checks));

  c_capture_behind_line :
  cover property (@(posedge clk) disable iff (!rst_n)
      tb_top.capture_behind_line_count != $past(tb_top.capture_behind_line_count));

  c_capture_burst_256 :
  cover property (@(posedge clk) disable iff (!rst_n) write_address && axi_req.aw.len == 8'd255);

  // ---------------------------------------------------------------------------
  // Resets in mid-traffic and the first access after them
  // ---------------------------------------------------------------------------

  c_core_reset_firing :
  cover property (@(negedge rst_n) core_released && tb_top.u_dut.sequencer_busy);

  c_core_reset_write_outstanding :
  cover property (@(negedge rst_n)
      core_released && !tb_top.u_dut.u_axi_master.outstanding_empty);

  c_core_reset_read_outstanding :
  cover property (@(negedge rst_n)
      core_released && !tb_top.u_dut.u_axi_master.read_outstanding_empty);

  c_core_reset_apb_access :
  cover property (@(negedge rst_n) core_released && apb_req.psel);

  c_apb_reset_mid_access :
  cover property (@(negedge presetn) apb_released && apb_req.psel);

  c_access_after_core_reset :
  cover property (@(posedge pclk) rst_n && apb_req.psel && !apb_req.penable && core_reset_seen_q != '0);

  c_access_after_apb_reset :
  cover property (@(posedge pclk) presetn && apb_req.psel && !apb_req.penable && apb_reset_seen_q != '0);

endmodule
