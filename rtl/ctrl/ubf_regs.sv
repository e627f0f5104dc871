// Register file: live and shadow settings, status, counters and the descriptor window.
//
// Every access arrives from the APB bridge as a request held until we answer with a
// one-cycle ready, which local registers give in the next cycle. Descriptor words go
// on to the sequencer, and a write with partial strobes becomes a read and a merged
// write. The live set is copied into the shadow set when the sequencer accepts a
// trigger while SHADOW_COMMIT is pending, unless that firing holds the commit over.
module ubf_regs
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    localparam int unsigned ChannelW = clog2_min1(Cfg.channels)
) (
    input  logic                                                     clk,
    // The assertions read rst_n in disable iff, which Verilator counts as synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  ubf_reg_req_t                                             reg_req_i,
    output ubf_reg_rsp_t                                             reg_rsp_o,
    output ubf_desc_req_t                                            desc_req_o,
    input  ubf_desc_rsp_t                                            desc_rsp_i,
    output logic                                                     enable_o,
    output logic               [    DC_SHIFT_W-1:0]                  dc_shift_o,
    output ubf_test_pattern_t                                        test_pattern_o,
    output ubf_lane_settings_t                                       lane_settings_o,
    output ubf_line_settings_t                                       line_settings_o,
    input  logic                                                     accept_i,
    input  logic                                                     accept_hold_i,
    input  logic                                                     doppler_check_i,
    output ubf_commit_state_t                                        commit_state_o,
    input  ubf_events_t                                              events_i,
    input  ubf_error_capture_t                                       write_error_capture_i,
    input  ubf_error_capture_t                                       read_error_capture_i,
    input  logic               [  Cfg.channels-1:0]                  align_error_i,
    output logic                                                     sat_req_o,
    output logic               [      ChannelW-1:0]                  sat_req_channel_o,
    output logic                                                     sat_req_clear_o,
    input  logic                                                     sat_ack_i,
    input  logic               [   SAT_COUNT_W-1:0]                  sat_count_i,
    input  logic                                                     idle_i,
    input  logic                                                     busy_i,
    input  logic                                                     timebase_running_i,
    input  logic               [       FRAME_W-1:0]                  frame_i,
    input  logic               [FIRING_INDEX_W-1:0]                  last_firing_i,
    output logic                                                     irq_o
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned ChannelWords = (Channels + 31) / 32;
  localparam int unsigned StatusW = 12;
  localparam int unsigned CounterW = 32;
  localparam int unsigned Counters = 5;
  localparam int unsigned DescWordW = 13;
  localparam logic [31:0] IdValue = 32'h5542_4601;

  // Word addresses (byte address / 4)
  typedef logic [APB_ADDR_W-3:0] word_addr_t;
  localparam word_addr_t AddrId = word_addr_t'('h000 >> 2);
  localparam word_addr_t AddrConfig = word_addr_t'('h004 >> 2);
  localparam word_addr_t AddrCtrl = word_addr_t'('h008 >> 2);
  localparam word_addr_t AddrStatus = word_addr_t'('h00C >> 2);
  localparam word_addr_t AddrIrqEnable = word_addr_t'('h010 >> 2);
  localparam word_addr_t AddrState = word_addr_t'('h014 >> 2);
  localparam word_addr_t AddrCounterBase = word_addr_t'('h018 >> 2);
  localparam word_addr_t AddrLastFiring = word_addr_t'('h02C >> 2);
  localparam word_addr_t AddrWriteErrorAddr = word_addr_t'('h030 >> 2);
  localparam word_addr_t AddrWriteErrorFiring = word_addr_t'('h034 >> 2);
  localparam word_addr_t AddrReadErrorAddr = word_addr_t'('h038 >> 2);
  localparam word_addr_t AddrReadErrorFiring = word_addr_t'('h03C >> 2);
  localparam word_addr_t AddrOutputBase = word_addr_t'('h040 >> 2);
  localparam word_addr_t AddrOutputStride = word_addr_t'('h044 >> 2);
  localparam word_addr_t AddrOutputMode = word_addr_t'('h048 >> 2);
  localparam word_addr_t AddrNcoStep = word_addr_t'('h04C >> 2);
  localparam word_addr_t AddrElementPitch = word_addr_t'('h050 >> 2);
  localparam word_addr_t AddrApertureSlope = word_addr_t'('h054 >> 2);
  localparam word_addr_t AddrApertureMin = word_addr_t'('h058 >> 2);
  localparam word_addr_t AddrDcControl = word_addr_t'('h05C >> 2);
  localparam word_addr_t AddrTestPattern = word_addr_t'('h0E0 >> 2);
  localparam word_addr_t AddrTestInterval = word_addr_t'('h0E4 >> 2);
  localparam word_addr_t AddrDopplerBase = word_addr_t'('h0E8 >> 2);
  localparam word_addr_t AddrDopplerTaps = word_addr_t'('h0EC >> 2);
  localparam word_addr_t AddrDopplerCoefBase = word_addr_t'('h0F0 >> 2);
  localparam word_addr_t AddrDeadMaskBase = word_addr_t'('h060 >> 2);
  localparam word_addr_t AddrFilterBase = word_addr_t'('h080 >> 2);
  localparam word_addr_t AddrAlignBase = word_addr_t'('h0C0 >> 2);
  localparam word_addr_t AddrWindowBase = word_addr_t'('h100 >> 2);
  localparam word_addr_t AddrSaturationBase = word_addr_t'('h200 >> 2);
  localparam word_addr_t AddrFilterLast = word_addr_t'(('h080 >> 2) + FILTER_COEFS - 1);
  localparam word_addr_t AddrWindowLast = word_addr_t'(('h100 >> 2) + WINDOW_ENTRIES - 1);
  localparam word_addr_t AddrSaturationLast = word_addr_t'(('h200 >> 2) + MAX_CHANNELS - 1);
  localparam word_addr_t AddrDopplerCoefLast = word_addr_t'(('h0F0 >> 2) + WALL_TAPS_MAX - 1);

  // STATUS bits
  localparam int unsigned StTriggerOverrun = 0;
  localparam int unsigned StTriggerDisabled = 1;
  localparam int unsigned StDescriptorError = 2;
  localparam int unsigned StContextFull = 3;
  localparam int unsigned StWindowError = 4;
  localparam int unsigned StAlignError = 5;
  localparam int unsigned StOverflow = 6;
  localparam int unsigned StWriteError = 7;
  localparam int unsigned StReadError = 8;
  localparam int unsigned StAngleSequence = 9;
  localparam int unsigned StLineDone = 10;
  localparam int unsigned StEnsembleSequence = 11;

  typedef enum logic [1:0] {
    AccessIdle,
    AccessDesc,
    AccessMerge,
    AccessCount
  } access_state_e;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------

  word_addr_t word_addr;
  logic [31:0] byte_mask;
  logic take;
  logic is_desc;
  logic desc_in_range;
  logic write_strobed;

  logic hit_id;
  logic hit_config;
  logic hit_ctrl;
  logic hit_status;
  logic hit_irq_enable;
  logic hit_state;
  logic hit_counter;
  logic hit_last_firing;
  logic hit_capture;
  logic hit_output_base;
  logic hit_output_stride;
  logic hit_output_mode;
  logic hit_nco_step;
  logic hit_element_pitch;
  logic hit_aperture_slope;
  logic hit_aperture_min;
  logic hit_dc_control;
  logic hit_test_pattern;
  logic hit_test_interval;
  logic hit_doppler_base;
  logic hit_doppler_taps;
  logic hit_doppler_coef;
  logic hit_dead_mask;
  logic hit_filter;
  logic hit_align;
  logic hit_window;
  logic hit_saturation;
  logic hit_local;

  logic [2:0] counter_index;
  logic [1:0] channel_word;
  logic [2:0] filter_index;
  logic [1:0] doppler_coef_index;
  logic [WINDOW_INDEX_W-1:0] window_index;
  logic [6:0] saturation_index;

  access_state_e access_state_q;
  ubf_reg_rsp_t rsp_q;
  logic desc_valid_q;
  logic desc_write_q;
  logic [12:0] desc_word_q;
  logic [APB_DATA_W-1:0] desc_wdata_q;

  assign word_addr = reg_req_i.addr[APB_ADDR_W-1:2];
  assign byte_mask = {
    {8{reg_req_i.strb[3]}}, {8{reg_req_i.strb[2]}}, {8{reg_req_i.strb[1]}}, {8{reg_req_i.strb[0]}}
  };
  assign write_strobed = reg_req_i.write && (reg_req_i.strb != 4'b0000);
  // No access is taken while the sequencer checks a Doppler firing against the
  // live set, so the set it checks is the one that the acceptance copies
  assign take = reg_req_i.valid && !rsp_q.ready && (access_state_q == AccessIdle) &&
      !doppler_check_i;

  assign counter_index = 3'(word_addr - AddrCounterBase);
  assign channel_word = word_addr[1:0];
  assign filter_index = word_addr[2:0];
  assign doppler_coef_index = word_addr[1:0];
  assign window_index = word_addr[WINDOW_INDEX_W-1:0];
  assign saturation_index = word_addr[6:0];

  assign is_desc = reg_req_i.addr[APB_ADDR_W-1];
  assign desc_in_range = 32'(reg_req_i.addr[APB_ADDR_W-2:5]) < Cfg.descriptors;

  assign hit_id = (word_addr == AddrId);
  assign hit_config = (word_addr == AddrConfig);
  assign hit_ctrl = (word_addr == AddrCtrl);
  assign hit_status = (word_addr == AddrStatus);
  assign hit_irq_enable = (word_addr == AddrIrqEnable);
  assign hit_state = (word_addr == AddrState);
  assign hit_counter = (word_addr >= AddrCounterBase) && (word_addr < AddrLastFiring);
  assign hit_last_firing = (word_addr == AddrLastFiring);
  assign hit_capture = (word_addr >= AddrWriteErrorAddr) && (word_addr <= AddrReadErrorFiring);
  assign hit_output_base = (word_addr == AddrOutputBase);
  assign hit_output_stride = (word_addr == AddrOutputStride);
  assign hit_output_mode = (word_addr == AddrOutputMode);
  assign hit_nco_step = (word_addr == AddrNcoStep);
  assign hit_element_pitch = (word_addr == AddrElementPitch);
  assign hit_aperture_slope = (word_addr == AddrApertureSlope);
  assign hit_aperture_min = (word_addr == AddrApertureMin);
  assign hit_dc_control = (word_addr == AddrDcControl);
  assign hit_test_pattern = (word_addr == AddrTestPattern);
  assign hit_test_interval = (word_addr == AddrTestInterval);
  assign hit_doppler_base = (word_addr == AddrDopplerBase);
  assign hit_doppler_taps = (word_addr == AddrDopplerTaps);
  assign hit_doppler_coef = (word_addr >= AddrDopplerCoefBase) &&
      (word_addr <= AddrDopplerCoefLast);
  assign hit_dead_mask = (word_addr >= AddrDeadMaskBase) && (word_addr < AddrDeadMaskBase + 4) &&
      (32'(channel_word) < ChannelWords);
  assign hit_filter = (word_addr >= AddrFilterBase) && (word_addr <= AddrFilterLast);
  assign hit_align = (word_addr >= AddrAlignBase) && (word_addr < AddrAlignBase + 4) &&
      (32'(channel_word) < ChannelWords);
  assign hit_window = (word_addr >= AddrWindowBase) && (word_addr <= AddrWindowLast);
  assign hit_saturation = (word_addr >= AddrSaturationBase) &&
      (word_addr <= AddrSaturationLast) && (32'(saturation_index) < Channels);

  assign hit_local = !is_desc && (hit_id || hit_config || hit_ctrl || hit_status ||
      hit_irq_enable || hit_state || hit_counter || hit_last_firing || hit_capture ||
      hit_output_base || hit_output_stride || hit_output_mode || hit_nco_step ||
      hit_element_pitch || hit_aperture_slope || hit_aperture_min || hit_dc_control ||
      hit_test_pattern || hit_test_interval ||
      hit_doppler_base || hit_doppler_taps || hit_doppler_coef ||
      hit_dead_mask || hit_filter || hit_align || hit_window || hit_saturation);

  // ---------------------------------------------------------------------------
  // Local registers
  // ---------------------------------------------------------------------------

  logic enable_q;
  logic commit_pending_q;
  logic [StatusW-1:0] status_q;
  logic [StatusW-1:0] irq_enable_q;
  logic [Counters-1:0][CounterW-1:0] counter_q;
  ubf_error_capture_t write_capture_q;
  ubf_error_capture_t read_capture_q;
  logic [DC_SHIFT_W-1:0] dc_shift_q;
  ubf_test_pattern_t test_pattern_q;
  logic [Channels-1:0] align_q;
  logic irq_q;
  ubf_lane_settings_t lane_live_q;
  ubf_line_settings_t line_live_q;
  ubf_lane_settings_t lane_shadow_q;
  ubf_line_settings_t line_shadow_q;

  logic local_write;
  logic commit_now;
  logic [AXI_ADDR_W-1:DOPPLER_BASE_LOW] doppler_base_written;
  logic [StatusW-1:0] status_events;
  logic [StatusW-1:0] status_clear;
  logic [Counters-1:0] counter_increment;
  logic [Channels-1:0] align_clear;

  assign local_write = take && hit_local && write_strobed;
  assign commit_now = accept_i && !accept_hold_i && commit_pending_q;

  // IQ mode, decimation 4 or 8, and two to four wall filter taps
  function automatic logic doppler_ok(input logic rf_mode, input logic [DECIM_W-1:0] decimation,
                                      input logic [WALL_TAPS_W-1:0] taps);
    return !rf_mode && decimation >= DECIM_W'(2) && taps >= WALL_TAPS_W'(2) &&
        taps <= WALL_TAPS_W'(WALL_TAPS_MAX);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  assign doppler_base_written =
      (line_live_q.doppler_base & ~byte_mask[AXI_ADDR_W-1:DOPPLER_BASE_LOW]) |
      (reg_req_i.wdata[AXI_ADDR_W-1:DOPPLER_BASE_LOW] & byte_mask[AXI_ADDR_W-1:DOPPLER_BASE_LOW]);

  // Event sources
  always_comb begin
    status_events = '0;
    status_events[StTriggerOverrun] = events_i.trigger_overrun;
    status_events[StTriggerDisabled] = events_i.trigger_disabled;
    status_events[StDescriptorError] = events_i.descriptor_error;
    status_events[StContextFull] = events_i.context_full;
    status_events[StWindowError] = events_i.window_error;
    status_events[StAlignError] = |align_error_i;
    status_events[StOverflow] = events_i.overflow;
    status_events[StWriteError] = events_i.write_error;
    status_events[StReadError] = events_i.read_error;
    status_events[StAngleSequence] = events_i.angle_sequence;
    status_events[StLineDone] = events_i.line_done;
    status_events[StEnsembleSequence] = events_i.ensemble_sequence;

    counter_increment[0] = events_i.trigger_overrun;
    counter_increment[1] = events_i.trigger_disabled;
    counter_increment[2] = events_i.descriptor_error;
    counter_increment[3] = events_i.window_error;
    counter_increment[4] = events_i.overflow;
  end

  assign status_clear = (local_write && hit_status) ? StatusW'(reg_req_i.wdata & byte_mask) : '0;

  always_comb begin
    align_clear = '0;
    if (local_write && hit_align) begin
      for (int channel = 0; channel < Channels; channel++) begin
        if (channel / 32 == int'(channel_word)) begin
          align_clear[channel] = reg_req_i.wdata[channel%32] && byte_mask[channel%32];
        end
      end
    end
  end

  // Control, status and interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      commit_pending_q <= 1'b0;
      status_q <= '0;
      irq_enable_q <= '0;
      dc_shift_q <= '0;
      test_pattern_q <= '0;
      align_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (local_write && hit_ctrl && reg_req_i.strb[0]) enable_q <= reg_req_i.wdata[0];

      // A commit written in the acceptance cycle stays pending for the next acceptance
      if (local_write && hit_ctrl && reg_req_i.strb[0] && reg_req_i.wdata[1]) begin
        commit_pending_q <= 1'b1;
      end else if (commit_now) begin
        commit_pending_q <= 1'b0;
      end

      status_q <= (status_q & ~status_clear) | status_events;

      if (local_write && hit_irq_enable) begin
        irq_enable_q <= StatusW'(merge(32'(irq_enable_q), reg_req_i.wdata, byte_mask));
      end

      if (local_write && hit_dc_control && reg_req_i.strb[0]) begin
        dc_shift_q <= reg_req_i.wdata[DC_SHIFT_W-1:0];
      end

      // Test pattern: MODE [2:0], VALUE [27:16], INTERVAL [15:0]
      if (local_write && hit_test_pattern) begin
        if (reg_req_i.strb[0]) test_pattern_q.mode <= reg_req_i.wdata[TEST_MODE_W-1:0];
        if (reg_req_i.strb[2]) test_pattern_q.value[7:0] <= reg_req_i.wdata[23:16];
        if (reg_req_i.strb[3]) test_pattern_q.value[SAMPLE_W-1:8] <= reg_req_i.wdata[27:24];
      end
      if (local_write && hit_test_interval) begin
        test_pattern_q.interval <= TEST_INTERVAL_W'(
            merge(32'(test_pattern_q.interval), reg_req_i.wdata, byte_mask));
      end

      align_q <= (align_q & ~align_clear) | align_error_i;

      irq_q <= |(status_q & irq_enable_q);
    end
  end

  // Counters saturate at all ones, and any write clears the addressed one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int index = 0; index < Counters; index++) begin
        if (local_write && hit_counter && counter_index == 3'(index)) begin
          counter_q[index] <= '0;
        end else if (counter_increment[index] && counter_q[index] != '1) begin
          counter_q[index] <= counter_q[index] + 1'b1;
        end
      end
    end
  end

  // First error since the STATUS bit was cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_capture_q <= '0;
      read_capture_q  <= '0;
    end else begin
      if (events_i.write_error && (!status_q[StWriteError] || status_clear[StWriteError])) begin
        write_capture_q <= write_error_capture_i;
      end
      if (events_i.read_error && (!status_q[StReadError] || status_clear[StReadError])) begin
        read_capture_q <= read_error_capture_i;
      end
    end
  end

  // Live settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_live_q <= '0;
      line_live_q <= '0;
    end else if (local_write) begin
      if (hit_output_base) begin
        line_live_q.output_base <= merge(line_live_q.output_base, reg_req_i.wdata, byte_mask) &
            32'hFFFF_FFF0;
      end
      if (hit_output_stride) begin
        line_live_q.output_stride <= merge(line_live_q.output_stride, reg_req_i.wdata, byte_mask) &
            32'hFFFF_FFF0;
      end
      if (hit_output_mode) begin
        if (reg_req_i.strb[0]) begin
          line_live_q.rf_mode <= reg_req_i.wdata[0];
          line_live_q.decimation <= reg_req_i.wdata[5:4];
        end
        if (reg_req_i.strb[1]) line_live_q.gain_shift <= reg_req_i.wdata[11:8];
      end
      if (hit_nco_step) begin
        line_live_q.nco_step <= merge(line_live_q.nco_step, reg_req_i.wdata, byte_mask);
      end
      if (hit_filter) begin
        line_live_q.filter_coef[filter_index] <= FILTER_COEF_W
            '(merge(32'(line_live_q.filter_coef[filter_index]), reg_req_i.wdata, byte_mask));
      end
      if (hit_doppler_base) begin
        line_live_q.doppler_base <= doppler_base_written;
      end
      if (hit_doppler_taps && reg_req_i.strb[0]) begin
        line_live_q.wall_taps <= reg_req_i.wdata[WALL_TAPS_W-1:0];
      end
      if (hit_doppler_coef) begin
        line_live_q.wall_coef[doppler_coef_index] <= WALL_COEF_W'(merge(
            32'(line_live_q.wall_coef[doppler_coef_index]), reg_req_i.wdata, byte_mask));
      end
      if (hit_element_pitch) begin
        lane_live_q.element_pitch <=
            PITCH_W'(merge(32'(lane_live_q.element_pitch), reg_req_i.wdata, byte_mask));
      end
      if (hit_aperture_slope) begin
        lane_live_q.aperture_slope <=
            APERTURE_SLOPE_W'(merge(32'(lane_live_q.aperture_slope), reg_req_i.wdata, byte_mask));
      end
      if (hit_aperture_min) begin
        lane_live_q.aperture_min <=
            APERTURE_MIN_W'(merge(32'(lane_live_q.aperture_min), reg_req_i.wdata, byte_mask));
      end
      if (hit_dead_mask) begin
        for (int channel = 0; channel < Channels; channel++) begin
          if (channel / 32 == int'(channel_word) && byte_mask[channel%32]) begin
            lane_live_q.dead_mask[channel] <= reg_req_i.wdata[channel%32];
          end
        end
      end
      if (hit_window) begin
        lane_live_q.window[window_index] <=
            WEIGHT_W'(merge(32'(lane_live_q.window[window_index]), reg_req_i.wdata, byte_mask));
      end
    end
  end

  // Shadow set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_shadow_q <= '0;
      line_shadow_q <= '0;
    end else if (commit_now) begin
      lane_shadow_q <= lane_live_q;
      line_shadow_q <= line_live_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  logic [31:0] local_rdata;
  logic [3:0][31:0] dead_mask_words;
  logic [3:0][31:0] align_words;

  always_comb begin
    dead_mask_words = '0;
    align_words = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      dead_mask_words[channel/32][channel%32] = lane_live_q.dead_mask[channel];
      align_words[channel/32][channel%32] = align_q[channel];
    end
  end

  always_comb begin
    local_rdata = '0;
    if (hit_id) local_rdata = IdValue;
    if (hit_config) begin
      local_rdata[7:0]   = 8'(Channels);
      local_rdata[11:8]  = 4'(Cfg.beams);
      local_rdata[23:16] = 8'(Cfg.lanes);
    end
    if (hit_ctrl) local_rdata[1:0] = {commit_pending_q, enable_q};
    if (hit_status) local_rdata[StatusW-1:0] = status_q;
    if (hit_irq_enable) local_rdata[StatusW-1:0] = irq_enable_q;
    if (hit_state) begin
      local_rdata[3:0]   = {commit_pending_q, timebase_running_i, busy_i, idle_i};
      local_rdata[31:16] = frame_i;
    end
    if (hit_counter) local_rdata = counter_q[counter_index];
    if (hit_last_firing) local_rdata[FIRING_INDEX_W-1:0] = last_firing_i;
    if (word_addr == AddrWriteErrorAddr) local_rdata = write_capture_q.address;
    if (word_addr == AddrWriteErrorFiring) begin
      local_rdata[FIRING_INDEX_W-1:0] = write_capture_q.firing_index;
    end
    if (word_addr == AddrReadErrorAddr) local_rdata = read_capture_q.address;
    if (word_addr == AddrReadErrorFiring) begin
      local_rdata[FIRING_INDEX_W-1:0] = read_capture_q.firing_index;
    end
    if (hit_output_base) local_rdata = line_live_q.output_base;
    if (hit_output_stride) local_rdata = line_live_q.output_stride;
    if (hit_output_mode) begin
      local_rdata[0] = line_live_q.rf_mode;
      local_rdata[5:4] = line_live_q.decimation;
      local_rdata[11:8] = line_live_q.gain_shift;
    end
    if (hit_nco_step) local_rdata = line_live_q.nco_step;
    if (hit_element_pitch) local_rdata[PITCH_W-1:0] = lane_live_q.element_pitch;
    if (hit_aperture_slope) local_rdata[APERTURE_SLOPE_W-1:0] = lane_live_q.aperture_slope;
    if (hit_aperture_min) local_rdata[APERTURE_MIN_W-1:0] = lane_live_q.aperture_min;
    if (hit_dc_control) local_rdata[DC_SHIFT_W-1:0] = dc_shift_q;
    if (hit_test_pattern) begin
      local_rdata[TEST_MODE_W-1:0] = test_pattern_q.mode;
      local_rdata[27:16] = test_pattern_q.value;
    end
    if (hit_test_interval) local_rdata[TEST_INTERVAL_W-1:0] = test_pattern_q.interval;
    if (hit_doppler_base) local_rdata[AXI_ADDR_W-1:DOPPLER_BASE_LOW] = line_live_q.doppler_base;
    if (hit_doppler_taps) local_rdata[WALL_TAPS_W-1:0] = line_live_q.wall_taps;
    if (hit_doppler_coef) local_rdata[WALL_COEF_W-1:0] = line_live_q.wall_coef[doppler_coef_index];
    if (hit_dead_mask) local_rdata = dead_mask_words[channel_word];
    if (hit_filter) local_rdata[FILTER_COEF_W-1:0] = line_live_q.filter_coef[filter_index];
    if (hit_align) local_rdata = align_words[channel_word];
    if (hit_window) local_rdata[WEIGHT_W-1:0] = lane_live_q.window[window_index];
  end

  // ---------------------------------------------------------------------------
  // Access sequencing and descriptor path
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_state_q <= AccessIdle;
      rsp_q <= '0;
      desc_valid_q <= 1'b0;
      desc_write_q <= 1'b0;
    end else begin
      rsp_q.ready <= 1'b0;

      unique case (access_state_q)
        AccessIdle: begin
          if (take) begin
            if (is_desc && desc_in_range && !(reg_req_i.write && reg_req_i.strb == 4'b0000)) begin
              desc_valid_q <= 1'b1;
              desc_write_q <= reg_req_i.write && reg_req_i.strb == 4'b1111;
              access_state_q <= (reg_req_i.write && reg_req_i.strb != 4'b1111) ?
                  AccessMerge : AccessDesc;
            end else if (!is_desc && hit_saturation && (!reg_req_i.write || write_strobed)) begin
              // The count lives in the ingress, which answers within a sample period
              access_state_q <= AccessCount;
            end else begin
              rsp_q.ready <= 1'b1;
              rsp_q.error <= is_desc ? !desc_in_range : !hit_local;
              rsp_q.rdata <= (hit_local && !is_desc && !reg_req_i.write) ? local_rdata : '0;
            end
          end
        end
        AccessMerge: begin
          if (desc_rsp_i.ready) begin
            desc_write_q <= 1'b1;
            access_state_q   <= AccessDesc;
          end
        end
        AccessDesc: begin
          if (desc_rsp_i.ready) begin
            desc_valid_q <= 1'b0;
            rsp_q.ready <= 1'b1;
            rsp_q.error <= 1'b0;
            rsp_q.rdata <= reg_req_i.write ? '0 : desc_rsp_i.rdata;
            access_state_q <= AccessIdle;
          end
        end
        AccessCount: begin
          if (sat_ack_i) begin
            rsp_q.ready <= 1'b1;
            rsp_q.error <= 1'b0;
            rsp_q.rdata <= reg_req_i.write ? '0 : 32'(sat_count_i);
            access_state_q <= AccessIdle;
          end
        end
        default: access_state_q <= AccessIdle;
      endcase
    end
  end

  // Descriptor word and data, left out of the core reset. The table writes its RAM from
  // them, so an rst_n that falls at the edge of that write must not change them there.
  // They only load while no table write can follow in the next cycles.
  always_ff @(posedge clk) begin
    if (access_state_q == AccessIdle && take && is_desc) begin
      desc_word_q  <= DescWordW'(reg_req_i.addr[APB_ADDR_W-2:2]);
      desc_wdata_q <= reg_req_i.wdata;
    end else if (access_state_q == AccessMerge && desc_rsp_i.ready) begin
      desc_wdata_q <= merge(desc_rsp_i.rdata, reg_req_i.wdata, byte_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign reg_rsp_o = rsp_q;
  always_comb begin
    desc_req_o = '0;
    desc_req_o.valid = desc_valid_q;
    desc_req_o.write = desc_write_q;
    desc_req_o.word = desc_word_q;
    desc_req_o.wdata = desc_wdata_q;
  end
  assign enable_o = enable_q;
  assign dc_shift_o = dc_shift_q;
  assign test_pattern_o = test_pattern_q;
  assign lane_settings_o = lane_shadow_q;
  assign line_settings_o = line_shadow_q;
  assign commit_state_o.pending = commit_pending_q;
  assign commit_state_o.live_doppler_ok =
      doppler_ok(line_live_q.rf_mode, line_live_q.decimation, line_live_q.wall_taps);
  assign commit_state_o.shadow_doppler_ok =
      doppler_ok(line_shadow_q.rf_mode, line_shadow_q.decimation, line_shadow_q.wall_taps);
  // Any strobed write clears the count, and a read leaves it.
  assign sat_req_o = (access_state_q == AccessCount);
  assign sat_req_channel_o = ChannelW'(saturation_index);
  assign sat_req_clear_o = reg_req_i.write;
  assign irq_o = irq_q;

`ifndef SYNTHESIS
  // One answer per request, and only while it is held
  rsp_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |-> reg_req_i.valid);

  request_held_until_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req_i.valid && !reg_rsp_o.ready |=> reg_req_i.valid);

  rsp_is_a_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.ready |=> !reg_rsp_o.ready);

  // Descriptor requests held until ready
  desc_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_req_o.valid && !desc_rsp_i.ready |=> desc_req_o.valid && $stable(
      desc_req_o
  ));

  desc_rsp_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) desc_rsp_i.ready |-> desc_req_o.valid);

  // The shadow set changes only on an acceptance
  shadow_only_on_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      accept_i
  ) |-> $stable(
      lane_shadow_q
  ) && $stable(
      line_shadow_q
  ));

  // A firing that holds the commit leaves the shadow set and the commit alone
  hold_keeps_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_i && accept_hold_i |=> $stable(lane_shadow_q) && $stable(line_shadow_q));

  hold_keeps_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_i && accept_hold_i && commit_pending_q |=> commit_pending_q);

  // Nothing moves the live set or SHADOW_COMMIT under a Doppler check
  no_access_in_check :
  assert property (@(posedge clk) disable iff (!rst_n) doppler_check_i |-> !take);
`endif

endmodule
