// Firing sequencer: trigger acceptance, descriptor checks, firing contexts and step pacing.
//
// Every trigger runs down a four-stage pipeline that fetches its descriptor, checks it
// and decides its outcome in order, so that ignored triggers still count frames. An
// accepted firing reserves a line context, captures its settings two cycles later and
// then counts sample periods on the slot-15 edges. From period T + W + L the pacing
// accumulator adds the step rate once per period and a step is issued on each carry.
// A capture firing takes a context the same way but has no delay initialization and
// no steps. It hands the capture reader a start pulse and holds busy_o until the
// reader's busy has risen and fallen again. A Doppler firing is checked once more in
// the decision cycle, against the settings that its acceptance will hand it.
module ubf_sequencer
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE
) (
    input  logic                                     clk,
    // The assertions read rst_n in disable iff, which Verilator counts as synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // period_start is not needed because slot 15 marks every period edge.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_time_t                                time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     trigger_i,
    input  logic               [ FIRING_INDEX_W-1:0] trigger_index_i,
    input  logic                                     enable_i,
    input  ubf_desc_req_t                            desc_req_i,
    output ubf_desc_rsp_t                            desc_rsp_o,
    output logic                                     accept_o,
    output logic                                     accept_hold_o,
    output logic                                     doppler_check_o,
    input  ubf_commit_state_t                        commit_state_i,
    input  ubf_lane_shadow_t                         lane_settings_i,
    input  ubf_line_settings_t                       line_settings_i,
    output ubf_step_t                                step_o,
    output ubf_init_ctx_t                            init_ctx_o,
    output ubf_geometry_ctx_t                        geometry_ctx_o,
    output ubf_lane_firing_t                         lane_ctx_o,
    output ubf_window_read_t                         window_read_o,
    output ubf_line_ctx_t      [       CONTEXTS-1:0] line_ctx_o,
    input  logic                                     ctx_release_i,
    input  logic               [CONTEXT_INDEX_W-1:0] ctx_release_index_i,
    output ubf_events_t                              events_o,
    output logic                                     busy_o,
    output logic               [        FRAME_W-1:0] frame_o,
    output logic               [ FIRING_INDEX_W-1:0] last_firing_o,
    output ubf_capture_start_t                       capture_start_o,
    input  logic                                     capture_busy_i
);

  localparam int unsigned IndexW = descriptor_index_w(Cfg);
  localparam int unsigned WaitSumW = WAIT_W + 1;
  localparam logic [WaitSumW-1:0] InitPeriods = WaitSumW'(ubf_delay_pkg::init_periods(Cfg));
  localparam logic [RANGE_STEP_W-1:0] RangeStepOne = RANGE_STEP_W'(1 << RANGE_STEP_FRAC);
  localparam logic [RATE_W-1:0] RateOne = RATE_W'(RATE_ONE);
  localparam int unsigned DepthSumW = COUNT_W + 1;
  localparam logic [DepthSumW-1:0] DepthMax = DepthSumW'(DEPTH_MAX);
  localparam int unsigned UnusedChannels = MAX_CHANNELS - Cfg.channels;
  localparam logic [MAX_CHANNELS-1:0] ChannelMask = {MAX_CHANNELS{1'b1}} >> UnusedChannels;
  // The capture reader places block 0 from m0 modulo 2^16, which needs m0 fewer
  // than 2^16 - 16 periods ahead of the trigger
  localparam logic [WAIT_W-1:0] CaptureDelayMax = WAIT_W'((1 << WAIT_W) - 17);

  typedef struct packed {
    logic                      valid;
    logic [FIRING_INDEX_W-1:0] index;
    logic [SAMPLE_INDEX_W-1:0] period;
    logic                      disabled;
    logic                      overrun;
    logic                      crossed;
  } trigger_t;

  typedef enum logic [1:0] {
    FiringIdle,
    FiringWait,
    FiringPace,
    FiringDrain
  } firing_state_e;

  logic slot15;
  logic accept_now;

  assign slot15 = time_i.running && (time_i.slot == SLOT_W'(SLOTS - 1));

  // ---------------------------------------------------------------------------
  // Trigger pipeline
  // ---------------------------------------------------------------------------

  logic busy_q;
  logic seen_in_period_q;
  trigger_t trigger0_q;
  trigger_t trigger1_q;
  trigger_t trigger2_q;
  ubf_desc_t fetched_desc;
  // The last stage no longer needs the trigger period, the reserved fields or the
  // fields that stage 2 has already reduced.
  /* verilator lint_off UNUSEDSIGNAL */
  trigger_t trigger3_q;
  ubf_desc_t desc3_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic invalid3_q;
  logic [WaitSumW-1:0] wait_total3_q;
  logic [SAMPLE_INDEX_W-1:0] capture_index3_q;
  logic [COUNT_W-1:0] last_index3_q;

  function automatic trigger_t advance(input trigger_t stage, input logic accepted,
                                       input logic boundary);
    trigger_t next = stage;
    next.overrun = stage.overrun || accepted;
    next.crossed = stage.crossed || boundary;
    return next;
  endfunction

  ubf_desc_table #(
      .Cfg(Cfg)
  ) u_desc_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .fetch_i      (trigger0_q.valid),
      .fetch_next_i (trigger_i),
      .fetch_index_i(IndexW'(trigger0_q.index)),
      .fetch_desc_o (fetched_desc),
      .desc_req_i   (desc_req_i),
      .desc_rsp_o   (desc_rsp_o)
  );

  // Descriptor checks
  logic zero_count;
  logic depth_over;
  logic [WaitSumW-1:0] wait_total;
  logic rate_bad;
  logic range_bad;
  logic search_bad;
  logic angle_bad;

  always_comb begin
    zero_count = fetched_desc.sample_count == '0;
    depth_over = (DepthSumW'(fetched_desc.start_depth) + DepthSumW'(fetched_desc.sample_count)) >
        DepthMax;
    wait_total = WaitSumW'(fetched_desc.capture_delay) + WaitSumW'(fetched_desc.output_lag);
    rate_bad = fetched_desc.step_rate == '0 || fetched_desc.step_rate > RateOne;
    range_bad = fetched_desc.range_step == '0 || fetched_desc.range_step > RangeStepOne;
    // A range step above 3/4 would carry the delay search out of its reach
    search_bad = !ubf_delay_pkg::range_step_ok(fetched_desc.range_step);
    angle_bad = !ubf_delay_pkg::sin_theta_ok(fetched_desc.sin_theta);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_in_period_q <= 1'b0;
      trigger0_q <= '0;
      trigger1_q <= '0;
      trigger2_q <= '0;
      trigger3_q <= '0;
      invalid3_q <= 1'b0;
      wait_total3_q <= '0;
      capture_index3_q <= '0;
      last_index3_q <= '0;
    end else begin
      // A trigger before the timebase runs is in no period, so it marks none
      seen_in_period_q <= time_i.running && !slot15 && (seen_in_period_q || trigger_i);

      trigger0_q.valid <= trigger_i;
      trigger0_q.index <= trigger_index_i;
      trigger0_q.period <= time_i.period;
      trigger0_q.disabled <= !enable_i || !time_i.running;
      trigger0_q.overrun <= busy_q || seen_in_period_q || accept_now;
      trigger0_q.crossed <= slot15;

      trigger1_q <= advance(trigger0_q, accept_now, slot15);
      trigger2_q <= advance(trigger1_q, accept_now, slot15);
      trigger3_q <= advance(trigger2_q, accept_now, slot15);

      // A capture has no geometry, lag or pacing to check
      if (fetched_desc.capture) begin
        invalid3_q <= zero_count || fetched_desc.accumulate ||
            fetched_desc.capture_delay > CaptureDelayMax || fetched_desc.doppler;
      end else begin
        invalid3_q <= zero_count || depth_over || wait_total < InitPeriods || rate_bad ||
            range_bad || search_bad || angle_bad ||
            (fetched_desc.doppler && fetched_desc.accumulate);
      end
      wait_total3_q <= wait_total;
      capture_index3_q <= trigger2_q.period + SAMPLE_INDEX_W'(fetched_desc.capture_delay);
      last_index3_q <= fetched_desc.sample_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    desc3_q <= fetched_desc;
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------

  logic [CONTEXTS-1:0] ctx_free_q;
  logic [CONTEXT_INDEX_W-1:0] free_index;
  logic ctx_available;
  logic crossed_total;
  logic outcome_disabled;
  logic outcome_overrun;
  logic outcome_invalid;
  logic outcome_full;
  logic doppler_settings_ok;
  logic invalid_now;
  logic accept_q;
  logic accept_hold_q;
  logic settings_q;
  ubf_events_t events_q;
  logic [FRAME_W-1:0] frame_q;
  logic frame_advance;
  logic [FRAME_W:0] frame_advances_q;
  logic [FIRING_INDEX_W-1:0] last_firing_q;

  always_comb begin
    free_index = '0;
    for (int index = CONTEXTS - 1; index >= 0; index--) begin
      if (ctx_free_q[index]) free_index = CONTEXT_INDEX_W'(index);
    end
  end

  assign ctx_available = |ctx_free_q;
  assign crossed_total = trigger3_q.crossed || slot15;
  assign frame_advance = trigger3_q.valid && desc3_q.frame_end;

  // A Doppler member takes the live set if its acceptance applies a pending
  // commit, else the shadow set. The register file takes no access while we
  // look, so neither set nor the commit moves before the copy.
  assign doppler_settings_ok = (commit_state_i.pending && !desc3_q.hold_commit) ?
      commit_state_i.live_doppler_ok : commit_state_i.shadow_doppler_ok;
  assign invalid_now = invalid3_q || (desc3_q.doppler && !doppler_settings_ok);

  always_comb begin
    outcome_disabled = trigger3_q.valid && trigger3_q.disabled;
    outcome_overrun = trigger3_q.valid && !trigger3_q.disabled && trigger3_q.overrun;
    outcome_invalid = trigger3_q.valid && !trigger3_q.disabled && !trigger3_q.overrun &&
        invalid_now;
    outcome_full = trigger3_q.valid && !trigger3_q.disabled && !trigger3_q.overrun &&
        !invalid_now && !ctx_available;
    accept_now = trigger3_q.valid && !trigger3_q.disabled && !trigger3_q.overrun &&
        !invalid_now && ctx_available;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
      accept_hold_q <= 1'b0;
      settings_q <= 1'b0;
      events_q <= '0;
      frame_q <= '0;
      frame_advances_q <= '0;
      last_firing_q <= '0;
      ctx_free_q <= '1;
    end else begin
      accept_q <= accept_now;
      accept_hold_q <= accept_now && desc3_q.hold_commit;
      settings_q <= accept_q;

      events_q <= '0;
      events_q.trigger_disabled <= outcome_disabled;
      events_q.trigger_overrun <= outcome_overrun;
      events_q.descriptor_error <= outcome_invalid;
      events_q.context_full <= outcome_full;

      if (frame_advance) frame_q <= frame_q + 1'b1;

      // Frame advances since the last accepted firing, held at 2^FRAME_W. An
      // accepted firing's own frame end counts towards the next firing.
      if (accept_now) begin
        frame_advances_q <= (FRAME_W + 1)'(frame_advance);
      end else if (frame_advance && !frame_advances_q[FRAME_W]) begin
        frame_advances_q <= frame_advances_q + 1'b1;
      end
      if (accept_now) last_firing_q <= trigger3_q.index;

      if (ctx_release_i) ctx_free_q[ctx_release_index_i] <= 1'b1;
      if (accept_now) ctx_free_q[free_index] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Firing contexts
  // ---------------------------------------------------------------------------

  // A firing's context, held once for the firing being initialized and once
  // for the firing that steps
  typedef struct packed {
    ubf_geometry_ctx_t         geometry;
    logic [PITCH_W-1:0]        element_pitch;
    logic [SAMPLE_INDEX_W-1:0] capture_index;
    logic                      window_bank;
  } firing_t;

  logic [CONTEXT_INDEX_W-1:0] firing_ctx_q;
  firing_t init_ctx_q;
  firing_t lane_ctx_q;
  logic [MAX_CHANNELS-1:0] dead_mask_q;
  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      firing_ctx_q <= '0;
      init_ctx_q   <= '0;
      dead_mask_q  <= '0;
      line_ctx_q   <= '0;
    end else begin
      if (accept_now) begin
        firing_ctx_q <= free_index;

        init_ctx_q.geometry.beam_origin <= desc3_q.beam_origin;
        init_ctx_q.geometry.beam_spacing <= desc3_q.beam_spacing;
        init_ctx_q.geometry.sin_theta <= desc3_q.sin_theta;
        init_ctx_q.geometry.tx_offset <= desc_tx_offset(desc3_q);
        init_ctx_q.geometry.tx_beam_offset <= desc3_q.tx_beam_offset;
        init_ctx_q.geometry.tx_slope <= desc_tx_slope(desc3_q);
        init_ctx_q.geometry.range_step <= desc3_q.range_step;
        init_ctx_q.geometry.start_depth <= desc3_q.start_depth;
        init_ctx_q.capture_index <= capture_index3_q;

        line_ctx_q[free_index].firing_index <= trigger3_q.index;
        line_ctx_q[free_index].frame <= frame_q;
        line_ctx_q[free_index].frame_gap <= frame_advances_q[FRAME_W];
        line_ctx_q[free_index].angle <= desc3_q.angle;
        line_ctx_q[free_index].accumulate <= desc3_q.accumulate;
        line_ctx_q[free_index].frame_end <= desc3_q.frame_end;
        line_ctx_q[free_index].line_slot <= desc3_q.line_slot;
        line_ctx_q[free_index].start_depth <= desc3_q.start_depth;
        line_ctx_q[free_index].sample_count <= desc3_q.sample_count;
        line_ctx_q[free_index].capture <= desc3_q.capture;
        line_ctx_q[free_index].capture_position <=
            desc3_q.capture ? capture_index3_q[CAPTURE_POSITION_W-1:0] : '0;
        line_ctx_q[free_index].doppler <= desc3_q.doppler;
      end

      // Whether the register file copies the live set, in the cycle of accept_o
      if (accept_q) begin
        line_ctx_q[firing_ctx_q].commit <= commit_state_i.pending && !accept_hold_q;
      end

      // Shadow settings, one cycle after accept_o
      if (settings_q) begin
        init_ctx_q.geometry.aperture_slope <= lane_settings_i.aperture_slope;
        init_ctx_q.geometry.aperture_min <= lane_settings_i.aperture_min;
        init_ctx_q.element_pitch <= lane_settings_i.element_pitch;
        init_ctx_q.window_bank <= !lane_ctx_q.window_bank;
        dead_mask_q <= lane_settings_i.dead_mask;
        line_ctx_q[firing_ctx_q].settings <= line_settings_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture firing
  // ---------------------------------------------------------------------------

  // The start pulse comes with the line context complete. Its capture index,
  // dead mask and count are read from the firing's contexts, which hold still
  // until the next acceptance.
  logic capture_firing_q;
  logic capture_seen_q;
  logic capture_start_q;
  logic capture_done;

  assign capture_done = capture_firing_q && capture_seen_q && !capture_busy_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_firing_q <= 1'b0;
      capture_seen_q   <= 1'b0;
      capture_start_q  <= 1'b0;
    end else begin
      capture_start_q <= settings_q && capture_firing_q;
      if (capture_firing_q && capture_busy_i) capture_seen_q <= 1'b1;
      if (capture_done) capture_firing_q <= 1'b0;
      if (accept_now) begin
        capture_firing_q <= desc3_q.capture;
        capture_seen_q   <= 1'b0;
      end
    end
  end

  always_comb begin
    capture_start_o.valid = capture_start_q;
    capture_start_o.ctx = firing_ctx_q;
    capture_start_o.capture_index = init_ctx_q.capture_index;
    capture_start_o.sample_count = line_ctx_q[firing_ctx_q].sample_count;
    capture_start_o.dead_mask = dead_mask_q & ChannelMask;
  end

  // ---------------------------------------------------------------------------
  // Window stream to the lanes
  // ---------------------------------------------------------------------------

  // The lanes hold two copies of the window table and dead mask. A new firing
  // takes the copy that the running firing does not use, its table goes there
  // one word per cycle right after its settings arrive, and its step 0 switches
  // the lanes over together with lane_ctx_q. A capture firing sends nothing. We
  // only name the words, and the register block sends them from its shadow set,
  // which holds still until the next acceptance.
  logic stream_q;
  logic [WINDOW_WORD_INDEX_W-1:0] stream_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q <= 1'b0;
      stream_word_q <= '0;
    end else begin
      if (settings_q && !capture_firing_q) begin
        stream_q <= 1'b1;
        stream_word_q <= '0;
      end else if (stream_q) begin
        stream_word_q <= stream_word_q + 1'b1;
        if (stream_word_q == WINDOW_WORD_INDEX_W'(WINDOW_WORDS - 1)) stream_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Period counting and step pacing
  // ---------------------------------------------------------------------------

  firing_state_e firing_state_q;
  logic [WaitSumW-1:0] countdown_q;
  logic [1:0] init_countdown_q;
  logic [RATE_W-1:0] rate_q;
  logic [RATE_W-2:0] pace_acc_q;
  logic [COUNT_W-1:0] last_index_q;
  logic [COUNT_W-1:0] step_count_q;
  ubf_step_t step_q;
  logic [RATE_W-1:0] pace_sum;
  logic pace_now;

  assign pace_sum = RATE_W'(pace_acc_q) + rate_q;
  assign pace_now = (firing_state_q == FiringPace) ||
      (firing_state_q == FiringWait && countdown_q == WaitSumW'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      firing_state_q <= FiringIdle;
      busy_q <= 1'b0;
      countdown_q <= '0;
      init_countdown_q <= '0;
      rate_q <= '0;
      pace_acc_q <= '0;
      last_index_q <= '0;
      step_count_q <= '0;
      step_q <= '0;
      lane_ctx_q <= '0;
    end else begin
      if (slot15) begin
        step_q.init_start <= 1'b0;
        step_q.step <= 1'b0;
        step_q.first <= 1'b0;
        step_q.last <= 1'b0;

        if (init_countdown_q == 2'd1) begin
          step_q.init_start <= 1'b1;
          step_q.ctx <= firing_ctx_q;
        end
        if (init_countdown_q != 2'd0) init_countdown_q <= init_countdown_q - 1'b1;

        if (firing_state_q == FiringWait && !pace_now) countdown_q <= countdown_q - 1'b1;

        if (pace_now) begin
          firing_state_q <= FiringPace;
          pace_acc_q <= pace_sum[RATE_W-2:0];
          if (pace_sum[RATE_W-1]) begin
            step_q.step  <= 1'b1;
            step_q.first <= step_count_q == '0;
            step_q.last  <= step_count_q == last_index_q;
            step_q.index <= step_count_q;
            step_q.ctx   <= firing_ctx_q;
            step_count_q <= step_count_q + 1'b1;
            if (step_count_q == '0) lane_ctx_q <= init_ctx_q;
            if (step_count_q == last_index_q) firing_state_q <= FiringDrain;
          end
        end

        // Last step period over
        if (firing_state_q == FiringDrain) begin
          firing_state_q <= FiringIdle;
          busy_q <= 1'b0;
        end
      end

      if (capture_done) busy_q <= 1'b0;

      // A capture stays idle here, so it never initializes or steps
      if (accept_now) begin
        busy_q <= 1'b1;
        if (!desc3_q.capture) begin
          firing_state_q   <= FiringWait;
          init_countdown_q <= 2'd2 - 2'(crossed_total);
        end
        countdown_q <= wait_total3_q - WaitSumW'(crossed_total);
        rate_q <= desc3_q.step_rate;
        pace_acc_q <= '0;
        last_index_q <= last_index3_q;
        step_count_q <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign accept_o = accept_q;
  assign accept_hold_o = accept_hold_q;
  assign doppler_check_o = trigger3_q.valid && desc3_q.doppler;
  assign step_o = step_q;
  assign geometry_ctx_o = lane_ctx_q.geometry;

  always_comb begin
    init_ctx_o.beam_origin = init_ctx_q.geometry.beam_origin;
    init_ctx_o.beam_spacing = init_ctx_q.geometry.beam_spacing;
    init_ctx_o.sin_theta = init_ctx_q.geometry.sin_theta;
    init_ctx_o.tx_offset = init_ctx_q.geometry.tx_offset;
    init_ctx_o.tx_beam_offset = init_ctx_q.geometry.tx_beam_offset;
    init_ctx_o.tx_slope = init_ctx_q.geometry.tx_slope;
    init_ctx_o.range_step = init_ctx_q.geometry.range_step;
    init_ctx_o.start_depth = init_ctx_q.geometry.start_depth;
    init_ctx_o.element_pitch = init_ctx_q.element_pitch;

    lane_ctx_o.capture_index = lane_ctx_q.capture_index;
    lane_ctx_o.tx_slope = lane_ctx_q.geometry.tx_slope;
    lane_ctx_o.window_bank = lane_ctx_q.window_bank;

    window_read_o.valid = stream_q;
    window_read_o.bank = init_ctx_q.window_bank;
    window_read_o.word = stream_word_q;
  end

  assign line_ctx_o = line_ctx_q;
  assign events_o = events_q;
  assign busy_o = busy_q;
  assign frame_o = frame_q;
  assign last_firing_o = last_firing_q;

`ifndef SYNTHESIS
  // step_o moves only on the edge that ends a period
  step_on_period_edge :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(slot15) |-> $stable(step_o));

  accept_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept_now |-> !busy_q);

  reserve_free_context :
  assert property (@(posedge clk) disable iff (!rst_n) accept_now |-> ctx_free_q[free_index]);

  release_reserved_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_release_i |-> !ctx_free_q[ctx_release_index_i]);

  frame_advances_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(frame_advances_q) <= (1 << FRAME_W));

  lane_ctx_fixed_in_firing :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      busy_q
  ) && $past(
      step_count_q
  ) != '0 |-> $stable(
      lane_ctx_q
  ));

  capture_busy_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) capture_start_q |=> capture_busy_i);

  capture_busy_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) capture_busy_i |-> capture_firing_q);

  capture_without_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_firing_q |-> !step_q.step && !step_q.init_start);

  capture_keeps_lane_ctx :
  assert property (@(posedge clk) disable iff (!rst_n) capture_firing_q |-> $stable(lane_ctx_q));

  capture_sends_no_window :
  assert property (@(posedge clk) disable iff (!rst_n) capture_firing_q |-> !stream_q);

  accept_hold_with_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept_hold_q |-> accept_q);

  doppler_accepted_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept_now && desc3_q.doppler |-> !desc3_q.accumulate && !desc3_q.capture);

  // The register block streams from its shadow set, so no acceptance may
  // change it before the last word
  stream_before_accept :
  assert property (@(posedge clk) disable iff (!rst_n) accept_now |-> !stream_q);
`endif

endmodule
