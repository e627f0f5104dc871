// Sequencer unit test: acceptance, pacing to the period, contexts, frames, table races, captures
// and Doppler members.
module tb_sequencer;
  import ubf_pkg::*;

  localparam ubf_cfg_t Cfg = UBF_SMALL;
  localparam int unsigned InitPeriods = ubf_delay_pkg::init_periods(Cfg);
  localparam int unsigned WatchdogCycles = 5_000_000;
  localparam logic [MAX_CHANNELS-1:0] ChannelMask = {MAX_CHANNELS{1'b1}} >> (MAX_CHANNELS - Cfg.channels);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  ubf_time_t time_now;
  logic trigger = 1'b0;
  logic [FIRING_INDEX_W-1:0] trigger_index = '0;
  logic enable = 1'b0;
  ubf_desc_req_t desc_req = '0;
  ubf_desc_rsp_t desc_rsp;
  logic accept;
  logic accept_hold;
  logic doppler_check;
  ubf_commit_state_t commit_state = '0;
  ubf_lane_settings_t lane_settings = '0;
  ubf_lane_shadow_t lane_shadow;
  // The register block's shadow window, held from one acceptance to the next
  ubf_lane_settings_t window_shadow = '0;
  ubf_window_read_t window_read;
  ubf_window_load_t window_load;
  ubf_line_settings_t line_settings = '0;
  ubf_step_t step;
  ubf_init_ctx_t init_ctx;
  ubf_geometry_ctx_t geometry_ctx;
  ubf_lane_firing_t lane_ctx;
  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx;
  logic ctx_release = 1'b0;
  logic [CONTEXT_INDEX_W-1:0] ctx_release_index = '0;
  ubf_events_t events;
  logic busy;
  logic [FRAME_W-1:0] frame;
  logic [FIRING_INDEX_W-1:0] last_firing;
  ubf_capture_start_t capture_start;
  logic capture_busy;

  always #5 clk = !clk;

  ubf_sequencer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .time_i             (time_now),
      .trigger_i          (trigger),
      .trigger_index_i    (trigger_index),
      .enable_i           (enable),
      .desc_req_i         (desc_req),
      .desc_rsp_o         (desc_rsp),
      .accept_o           (accept),
      .accept_hold_o      (accept_hold),
      .doppler_check_o    (doppler_check),
      .commit_state_i     (commit_state),
      .lane_settings_i    (lane_shadow),
      .line_settings_i    (line_settings),
      .step_o             (step),
      .init_ctx_o         (init_ctx),
      .geometry_ctx_o     (geometry_ctx),
      .lane_ctx_o         (lane_ctx),
      .window_read_o      (window_read),
      .line_ctx_o         (line_ctx),
      .ctx_release_i      (ctx_release),
      .ctx_release_index_i(ctx_release_index),
      .events_o           (events),
      .busy_o             (busy),
      .frame_o            (frame),
      .last_firing_o      (last_firing),
      .capture_start_o    (capture_start),
      .capture_busy_i     (capture_busy)
  );

  always_comb begin
    lane_shadow.element_pitch = lane_settings.element_pitch;
    lane_shadow.aperture_slope = lane_settings.aperture_slope;
    lane_shadow.aperture_min = lane_settings.aperture_min;
    lane_shadow.dead_mask = lane_settings.dead_mask;
  end

  ubf_window_stream u_window_stream (
      .clk            (clk),
      .rst_n          (rst_n),
      .window_read_i  (window_read),
      .lane_settings_i(window_shadow),
      .window_load_o  (window_load)
  );

  // ---------------------------------------------------------------------------
  // Timebase model and monitors
  // ---------------------------------------------------------------------------

  int unsigned cycle = 0;
  int unsigned errors = 0;
  logic running = 1'b0;
  logic [SLOT_W-1:0] slot = '0;
  logic [SAMPLE_INDEX_W-1:0] period = 16'hFFE0;

  always_comb begin
    time_now.running = running;
    time_now.slot = slot;
    time_now.period_start = running && slot == '0;
    time_now.period = period;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 400) running <= 1'b1;
    if (running) begin
      slot <= slot + 1'b1;
      if (slot == SLOT_W'(SLOTS - 1)) period <= period + 1'b1;
    end
  end

  typedef struct {
    int unsigned period;
    int unsigned index;
    bit first;
    bit last;
    int unsigned ctx;
  } step_record_t;

  step_record_t step_log[$];
  int unsigned init_periods_seen[$];
  int unsigned accept_count = 0;
  int unsigned event_count[4] = '{0, 0, 0, 0};
  int unsigned last_accept_cycle = 0;
  int unsigned init_high_cycles = 0;
  int unsigned doppler_check_log[$];
  int unsigned doppler_check_total = 0;
  int unsigned fire_cycle;

  function automatic void fail(input string message);
    $display("TEST FAILED: %s (cycle %0d, period %0d)", message, cycle, period);
    errors++;
    $fatal(1, message);
  endfunction

  // Sampled at the falling edge, half a cycle after the DUT outputs move.
  always @(negedge clk) begin
    if (rst_n) begin
      if (slot == '0 && running && step.step) begin
        step_log.push_back('{period, step.index, step.first, step.last, step.ctx});
      end
      if (slot == '0 && running && step.init_start) init_periods_seen.push_back(period);
      if (step.init_start) init_high_cycles++;
      if (accept) begin
        accept_count++;
        last_accept_cycle = cycle;
      end
      if (events.trigger_overrun) event_count[0]++;
      if (events.trigger_disabled) event_count[1]++;
      if (events.descriptor_error) event_count[2]++;
      if (events.context_full) event_count[3]++;
      if (events.window_error || events.overflow || events.line_done) fail("foreign event");
      if (accept_hold && !accept) fail("accept_hold_o without accept_o");
      if (doppler_check) begin
        doppler_check_log.push_back(cycle);
        doppler_check_total++;
      end
    end
  end

  // Commit state of the register file. While commit_drive is set, the state of
  // check_state is given in cycle t + 4 only and its inverse in every other
  // cycle, except that the pending flag of cycle t + 5 is commit_pending5. So a
  // check or a commit bit taken from any other cycle shows.
  bit commit_drive = 1'b0;
  ubf_commit_state_t check_state = '0;
  bit commit_pending5 = 1'b0;
  // Expected line_ctx.commit of the next firings checked
  bit commit_expected = 1'b0;

  always @(negedge clk) begin
    #1;
    if (commit_drive) begin
      if (cycle == fire_cycle + 4) begin
        commit_state = check_state;
      end else begin
        commit_state = ~check_state;
        if (cycle == fire_cycle + 5) commit_state.pending = commit_pending5;
      end
    end
  end

  // Capture reader model: busy from the cycle after the start pulse for
  // reader_cycles cycles, and on for as long as reader_stall is set.
  int unsigned reader_cycles = 40;
  logic reader_stall = 1'b0;
  int unsigned reader_left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_busy <= 1'b0;
      reader_left  <= 0;
    end else if (capture_start.valid) begin
      capture_busy <= 1'b1;
      reader_left  <= reader_cycles;
    end else if (capture_busy) begin
      if (reader_left != 0) reader_left <= reader_left - 1;
      else if (!reader_stall) capture_busy <= 1'b0;
    end
  end

  typedef struct {
    int unsigned cycle;
    ubf_capture_start_t start;
  } start_record_t;

  start_record_t start_log[$];
  int unsigned capture_busy_falls[$];
  int unsigned busy_falls[$];
  bit capture_expected = 1'b0;
  logic capture_busy_before = 1'b0;
  logic busy_before = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (capture_start.valid) begin
        if (!capture_expected) fail("capture start without a capture firing");
        start_log.push_back('{cycle, capture_start});
      end
      if (capture_expected && window_load.valid) fail("window load in a capture");
      if (capture_busy_before && !capture_busy) capture_busy_falls.push_back(cycle);
      if (busy_before && !busy) busy_falls.push_back(cycle);
    end
    capture_busy_before = capture_busy;
    busy_before = busy;
  end

  // Window stream: its words in order in consecutive cycles, the first one three
  // cycles after accept_o
  int unsigned window_word_next = 0;
  logic [WINDOW_WORD_WEIGHTS-1:0][LANE_WEIGHT_W-1:0] window_word1;

  always @(negedge clk) begin
    if (!rst_n) begin
      window_word_next = 0;
    end else if (window_load.valid) begin
      if (window_load.word == WINDOW_WORD_INDEX_W'(1)) begin
        window_word1 = window_load.weight;
      end
      if (window_word_next == 0 && cycle != last_accept_cycle + 3) begin
        fail("window stream without an accepted firing");
      end
      if (window_load.word != WINDOW_WORD_INDEX_W'(window_word_next)) begin
        fail($sformatf(
             "window word %0d streamed, expected %0d", window_load.word, window_word_next
             ));
      end
      window_word_next = (window_word_next + 1) % WINDOW_WORDS;
    end else if (window_word_next != 0) begin
      fail($sformatf("window stream stopped after %0d words", window_word_next));
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog");
  end

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  int unsigned last_ready_cycle;

  // The register file clears only valid and write of its descriptor request at a core
  // reset, and keeps word and data until its next access.
  always @(negedge rst_n) begin
    desc_req.valid = 1'b0;
    desc_req.write = 1'b0;
  end

  task automatic desc_access(input bit write, input int unsigned index, input int unsigned word,
                             input logic [31:0] wdata, output logic [31:0] rdata);
    @(negedge clk);
    desc_req.valid = 1'b1;
    desc_req.write = write;
    desc_req.word  = 13'(index * DESC_WORDS + word);
    desc_req.wdata = wdata;
    while (!desc_rsp.ready) @(negedge clk);
    rdata = desc_rsp.rdata;
    last_ready_cycle = cycle;
    @(negedge clk);
    desc_req.valid = 1'b0;
    desc_req.write = 1'b0;
  endtask

  task automatic write_desc(input int unsigned index, input ubf_desc_t desc);
    logic [31:0] unused;
    for (int word = 0; word < DESC_WORDS; word++) begin
      desc_access(1'b1, index, word, desc[word*32+:32], unused);
    end
  endtask

  function automatic ubf_desc_t make_desc(input int unsigned wait_w, input int unsigned lag,
                                          input int unsigned count, input int unsigned rate,
                                          input int unsigned depth, input int unsigned slot_index,
                                          input bit frame_end);
    ubf_desc_t desc = '0;
    desc.beam_origin = POS_W'(32'h12345 + slot_index);
    desc.angle = ANGLE_W'(slot_index);
    desc.accumulate = slot_index[0];
    desc.frame_end = frame_end;
    desc.beam_spacing = POS_W'(32'h00180);
    desc.line_slot = LINE_SLOT_W'(slot_index * 3 + 1);
    {desc.tx_offset_high, desc.tx_offset_low} = TX_T0_W'(33'h1_DEAD_0001 + slot_index);
    desc.tx_beam_offset = TX_DT0_W'(29'h100A_BCDE);
    {desc.tx_slope_high, desc.tx_slope_low} = TX_T1_W'(34'h2_1234_5678);
    desc.range_step = RANGE_STEP_W'(128);
    desc.start_depth = DEPTH_W'(depth);
    desc.sample_count = COUNT_W'(count);
    desc.capture_delay = WAIT_W'(wait_w);
    desc.output_lag = WAIT_W'(lag);
    desc.sin_theta = SIN_W'(14'h0456);
    desc.step_rate = RATE_W'(rate);
    return desc;
  endfunction

  // Pulses the trigger in the cycle whose slot is given and returns its period.
  task automatic fire(input int unsigned index, input int unsigned at_slot, output int unsigned t);
    @(negedge clk);
    while (slot != SLOT_W'(at_slot)) @(negedge clk);
    trigger = 1'b1;
    trigger_index = FIRING_INDEX_W'(index);
    t = period;
    fire_cycle = cycle;
    @(negedge clk);
    trigger = 1'b0;
  endtask

  task automatic release_ctx(input int unsigned ctx);
    @(negedge clk);
    ctx_release = 1'b1;
    ctx_release_index = CONTEXT_INDEX_W'(ctx);
    @(negedge clk);
    ctx_release = 1'b0;
  endtask

  task automatic wait_period(input int unsigned target);
    @(negedge clk);
    while (!(period == SAMPLE_INDEX_W'(target) && slot == '0)) @(negedge clk);
  endtask

  // Holds the trigger high for the given number of cycles with ENABLE clear, so
  // each cycle is one disabled trigger on a descriptor that ends a frame.
  task automatic advance_frames(input int unsigned count);
    int unsigned frame_start;
    int unsigned disabled_start;
    enable = 1'b0;
    frame_start = frame;
    disabled_start = event_count[1];
    @(negedge clk);
    trigger = 1'b1;
    trigger_index = 10'd80;
    repeat (count) @(negedge clk);
    trigger = 1'b0;
    repeat (8) @(negedge clk);
    enable = 1'b1;
    if (frame != FRAME_W'(frame_start + count) || event_count[1] - disabled_start != count) begin
      fail($sformatf("%0d frame advances, frame %0d", count, frame));
    end
    // The next trigger must fall into a later period, or it is an overrun
    wait_period(period + 1);
  endtask

  // Counts events after a trigger and checks that exactly the expected one fired.
  task automatic expect_outcome(input int unsigned prior_accept, input int unsigned prior[4],
                                input int expected, input string what);
    int unsigned seen[5];
    repeat (8) @(negedge clk);
    for (int k = 0; k < 4; k++) seen[k] = event_count[k] - prior[k];
    seen[4] = accept_count - prior_accept;
    for (int k = 0; k < 5; k++) begin
      if (seen[k] != ((k == expected) ? 1 : 0)) begin
        fail($sformatf(
             "%s: outcome %0d seen %0d times, expected outcome %0d", what, k, seen[k], expected));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference pacing model
  // ---------------------------------------------------------------------------

  // Register weight to lane weight, rounded to Q1.10 and held at its largest code
  function automatic logic [LANE_WEIGHT_W-1:0] lane_weight_model(input logic [WEIGHT_W-1:0] code);
    int unsigned rounded = (int'(code) + 16) / 32;
    return LANE_WEIGHT_W'((rounded > 2047) ? 2047 : rounded);
  endfunction

  function automatic void expected_steps(input int unsigned t, input int unsigned wait_total,
                                         input int unsigned count, input int unsigned rate,
                                         input int unsigned ctx, ref step_record_t steps[$]);
    int unsigned accumulator = 0;
    int unsigned p = t + wait_total;
    steps.delete();
    while (steps.size() < count) begin
      accumulator += rate;
      if (accumulator >= RATE_ONE) begin
        accumulator -= RATE_ONE;
        steps.push_back('{p % 65536, steps.size(), steps.size() == 0, steps.size() == count - 1, ctx
                        });
      end
      p++;
    end
  endfunction

  // One accepted firing checked to the period, then its context is released.
  task automatic accepted_firing(input int unsigned index, input int unsigned at_slot,
                                 input ubf_desc_t desc, input int unsigned expected_ctx,
                                 input bit release_after);
    int unsigned t;
    int unsigned prior[4];
    int unsigned prior_accept;
    int unsigned wait_total;
    int unsigned end_period;
    step_record_t expected[$];
    ubf_lane_settings_t lane_probe;
    ubf_line_settings_t line_probe;

    wait_total = desc.capture_delay + desc.output_lag;
    prior = event_count;
    prior_accept = accept_count;
    step_log.delete();
    init_periods_seen.delete();
    init_high_cycles = 0;
    lane_probe = '0;
    lane_probe.element_pitch = PITCH_W'(index * 7 + at_slot);
    lane_probe.aperture_slope = APERTURE_SLOPE_W'(index * 11 + at_slot);
    lane_probe.aperture_min = APERTURE_MIN_W'(index * 13 + at_slot);
    lane_probe.window[5] = 16'(index + 99);
    line_probe = '0;
    line_probe.nco_step = 32'(index * 1000 + at_slot);
    lane_settings = '0;
    line_settings = '0;

    fire(index, at_slot, t);
    $display("firing %0d from slot %0d in period %0d, wait %0d, count %0d, rate %0d", index,
             at_slot, t, wait_total, desc.sample_count, desc.step_rate);

    // Settings are presented one cycle after accept_o, as the register file does.
    @(negedge clk);
    for (int waited = 0; !accept && waited < 8; waited++) @(negedge clk);
    if (!accept) fail("trigger not accepted");
    if (cycle != fire_cycle + 5) fail("accept_o not five cycles after the trigger");
    if (!busy) fail("busy_o low with accept_o");
    if (accept_hold != desc.hold_commit) fail("accept_hold_o differs from hold_commit");
    @(negedge clk);
    lane_settings = lane_probe;
    window_shadow = lane_probe;
    line_settings = line_probe;
    @(negedge clk);
    lane_settings = '0;
    line_settings = '0;
    expect_outcome(prior_accept, prior, 4, $sformatf("firing %0d slot %0d", index, at_slot));

    if (!busy) fail("busy_o low after acceptance");
    if (init_ctx.element_pitch != lane_probe.element_pitch) fail("lane settings not captured");
    if (init_ctx.beam_origin != desc.beam_origin || init_ctx.tx_offset != desc_tx_offset(
            desc
        ) || init_ctx.tx_slope != desc_tx_slope(
            desc
        ) || init_ctx.sin_theta != desc.sin_theta || init_ctx.range_step != desc.range_step ||
            init_ctx.start_depth != desc.start_depth || init_ctx.beam_spacing !=
            desc.beam_spacing || init_ctx.tx_beam_offset != desc.tx_beam_offset) begin
      fail("init context fields");
    end
    if (line_ctx[expected_ctx].settings != line_probe) fail("line settings not captured");
    if (line_ctx[expected_ctx].firing_index != FIRING_INDEX_W'(index) ||
        line_ctx[expected_ctx].sample_count != desc.sample_count ||
        line_ctx[expected_ctx].start_depth != desc.start_depth ||
        line_ctx[expected_ctx].line_slot != desc.line_slot ||
        line_ctx[expected_ctx].angle != desc.angle ||
        line_ctx[expected_ctx].accumulate != desc.accumulate ||
        line_ctx[expected_ctx].frame_end != desc.frame_end ||
        line_ctx[expected_ctx].capture || line_ctx[expected_ctx].capture_position != '0 ||
        line_ctx[expected_ctx].doppler != desc.doppler) begin
      fail($sformatf("line context %0d fields", expected_ctx));
    end
    if (line_ctx[expected_ctx].commit != commit_expected) begin
      fail($sformatf("line context %0d commit %0d", expected_ctx, line_ctx[expected_ctx].commit));
    end
    if (last_firing != FIRING_INDEX_W'(index)) fail("last_firing_o");

    expected_steps(t, wait_total, desc.sample_count, desc.step_rate, expected_ctx, expected);
    end_period = expected[$].period;
    wait_period(SAMPLE_INDEX_W'(end_period));
    if (!busy) fail("busy_o low during the last step period");
    if (geometry_ctx.beam_origin != init_ctx.beam_origin ||
        geometry_ctx.beam_spacing != init_ctx.beam_spacing ||
        geometry_ctx.sin_theta != init_ctx.sin_theta || geometry_ctx.tx_offset != init_ctx.tx_offset ||
        geometry_ctx.tx_beam_offset != init_ctx.tx_beam_offset ||
        geometry_ctx.tx_slope != init_ctx.tx_slope || geometry_ctx.range_step != init_ctx.range_step ||
        geometry_ctx.start_depth != init_ctx.start_depth ||
        geometry_ctx.aperture_slope != lane_probe.aperture_slope ||
        geometry_ctx.aperture_min != lane_probe.aperture_min) begin
      fail("geometry context differs from the firing context");
    end
    if (lane_ctx.tx_slope != init_ctx.tx_slope) fail("lane context differs from the firing context");
    if (lane_ctx.capture_index != SAMPLE_INDEX_W'(t + desc.capture_delay)) begin
      fail($sformatf(
           "capture_index %0d, expected %0d",
           lane_ctx.capture_index,
           SAMPLE_INDEX_W'(t + desc.capture_delay)
           ));
    end
    if (window_word1[1] != lane_weight_model(16'(index + 99))) fail("window weight not streamed");
    wait_period(SAMPLE_INDEX_W'(end_period + 1));
    if (busy) fail("busy_o high after the last step period");

    if (init_periods_seen.size() != 1 || init_periods_seen[0] != (t + 2) % 65536) begin
      fail($sformatf("init_start period, expected %0d", (t + 2) % 65536));
    end
    if (init_high_cycles != SLOTS) fail("init_start not exactly one period long");
    if (step_log.size() != expected.size()) begin
      fail($sformatf("%0d steps, expected %0d", step_log.size(), expected.size()));
    end
    foreach (expected[k]) begin
      if (step_log[k].period != expected[k].period || step_log[k].index != expected[k].index ||
          step_log[k].first != expected[k].first || step_log[k].last != expected[k].last ||
          step_log[k].ctx != expected[k].ctx) begin
        fail($sformatf(
             "step %0d in period %0d index %0d, expected period %0d",
             k,
             step_log[k].period,
             step_log[k].index,
             expected[k].period
             ));
      end
    end
    if (release_after) release_ctx(expected_ctx);
  endtask

  // ---------------------------------------------------------------------------
  // Capture firings
  // ---------------------------------------------------------------------------

  ubf_lane_firing_t lane_before_capture;
  ubf_geometry_ctx_t geometry_before_capture;

  function automatic ubf_line_settings_t capture_line_probe(input int unsigned index,
                                                            input int unsigned at_slot);
    ubf_line_settings_t probe = '0;
    probe.output_base = 32'h4000_0000 + 32'(index * 256 + at_slot * 16);
    probe.output_stride = 32'h0010_0000 + 32'(at_slot * 16);
    probe.nco_step = 32'(index * 3000 + at_slot);
    return probe;
  endfunction

  // A capture trigger checked up to its start pulse and line context. The reader
  // model then runs on, or holds its busy while reader_stall is set.
  task automatic capture_firing(input int unsigned index, input int unsigned at_slot,
                                input ubf_desc_t desc, input int unsigned expected_ctx,
                                input logic [MAX_CHANNELS-1:0] dead_mask, input bit stall,
                                output int unsigned t);
    int unsigned prior[4];
    int unsigned prior_accept;
    int unsigned frame_before;
    logic [SAMPLE_INDEX_W-1:0] m0;
    ubf_lane_settings_t lane_probe;
    ubf_line_settings_t line_probe;

    // One edge first, so that the monitors have logged the edge the caller woke on
    @(negedge clk);
    prior = event_count;
    prior_accept = accept_count;
    frame_before = frame;
    step_log.delete();
    init_periods_seen.delete();
    init_high_cycles = 0;
    start_log.delete();
    capture_busy_falls.delete();
    busy_falls.delete();
    lane_probe = '0;
    lane_probe.dead_mask = dead_mask;
    lane_probe.element_pitch = PITCH_W'(index * 5 + at_slot);
    lane_probe.window[9] = 16'(index + 7);
    line_probe = capture_line_probe(index, at_slot);
    lane_settings = '0;
    line_settings = '0;
    lane_before_capture = lane_ctx;
    geometry_before_capture = geometry_ctx;
    reader_stall = stall;
    capture_expected = 1'b1;

    fire(index, at_slot, t);
    m0 = SAMPLE_INDEX_W'(t + desc.capture_delay);
    $display("capture %0d from slot %0d in period %0d, W %0d, N %0d, m0 %0d", index, at_slot, t,
             desc.capture_delay, desc.sample_count, m0);

    @(negedge clk);
    for (int waited = 0; !accept && waited < 8; waited++) @(negedge clk);
    if (!accept) fail("capture trigger not accepted");
    if (cycle != fire_cycle + 5) fail("capture accept_o not five cycles after the trigger");
    if (!busy) fail("busy_o low with the capture's accept_o");
    if (accept_hold != desc.hold_commit) fail("capture accept_hold_o differs from hold_commit");
    @(negedge clk);
    lane_settings = lane_probe;
    window_shadow = lane_probe;
    line_settings = line_probe;
    @(negedge clk);
    lane_settings = '0;
    line_settings = '0;
    expect_outcome(prior_accept, prior, 4, $sformatf("capture %0d slot %0d", index, at_slot));

    if (start_log.size() != 1) fail($sformatf("%0d capture start cycles", start_log.size()));
    if (start_log[0].cycle != fire_cycle + 7) begin
      fail($sformatf("capture start in cycle t + %0d", start_log[0].cycle - fire_cycle));
    end
    if (start_log[0].start.ctx != CONTEXT_INDEX_W'(expected_ctx) ||
        start_log[0].start.capture_index != m0 ||
        start_log[0].start.sample_count != desc.sample_count ||
        start_log[0].start.dead_mask != (dead_mask & ChannelMask)) begin
      fail($sformatf(
           "capture start ctx %0d index %0d count %0d",
           start_log[0].start.ctx,
           start_log[0].start.capture_index,
           start_log[0].start.sample_count
           ));
    end
    if (!line_ctx[expected_ctx].capture ||
        line_ctx[expected_ctx].capture_position != CAPTURE_POSITION_W'(m0 % 8) ||
        line_ctx[expected_ctx].settings != line_probe ||
        line_ctx[expected_ctx].firing_index != FIRING_INDEX_W'(index) ||
        line_ctx[expected_ctx].sample_count != desc.sample_count ||
        line_ctx[expected_ctx].line_slot != desc.line_slot ||
        line_ctx[expected_ctx].angle != desc.angle ||
        line_ctx[expected_ctx].accumulate ||
        line_ctx[expected_ctx].frame_end != desc.frame_end ||
        line_ctx[expected_ctx].frame != FRAME_W'(frame_before) ||
        line_ctx[expected_ctx].doppler || line_ctx[expected_ctx].commit != commit_expected) begin
      fail($sformatf("capture line context %0d fields", expected_ctx));
    end
    if (frame != FRAME_W'(frame_before + (desc.frame_end ? 1 : 0))) fail("frame after a capture");
    if (last_firing != FIRING_INDEX_W'(index)) fail("last_firing_o after a capture");
  endtask

  // Waits for the capture's end and checks that it stepped nothing and held
  // busy_o to the cycle after the reader's busy fell.
  task automatic finish_capture(input string what);
    for (int waited = 0; busy && waited < 100_000; waited++) @(negedge clk);
    if (busy) fail($sformatf("%s: busy_o never fell", what));
    @(negedge clk);
    if (capture_busy_falls.size() != 1 || busy_falls.size() != 1 ||
        busy_falls[0] != capture_busy_falls[0] + 1) begin
      fail($sformatf("%s: busy_o not held to the cycle after capture_busy fell", what));
    end
    if (init_high_cycles != 0 || step_log.size() != 0) fail($sformatf("%s: init or step", what));
    if (lane_ctx != lane_before_capture || geometry_ctx != geometry_before_capture) begin
      fail($sformatf("%s: lane context switched", what));
    end
    capture_expected = 1'b0;
  endtask

  // Ends the reader's stall at this negedge, so capture_busy falls at the next
  // edge, and returns in the first cycle with capture_busy low.
  task automatic release_reader(output int unsigned fall_cycle);
    if (!capture_busy || reader_left != 0) fail("reader not stalled");
    reader_stall = 1'b0;
    @(negedge clk);
    if (capture_busy) fail("capture_busy still high");
    if (!busy) fail("busy_o low in the cycle capture_busy falls");
    fall_cycle = cycle;
  endtask

  // A Doppler trigger that is rejected, in a period of its own
  task automatic doppler_rejected(input int unsigned index, input int unsigned at_slot,
                                  input string what);
    int unsigned t;
    int unsigned prior[4];
    int unsigned prior_accept;
    wait_period(period + 1);
    prior = event_count;
    prior_accept = accept_count;
    doppler_check_log.delete();
    fire(index, at_slot, t);
    expect_outcome(prior_accept, prior, 2, what);
    if (busy) fail($sformatf("%s: busy", what));
    if (doppler_check_log.size() != 1 || doppler_check_log[0] != fire_cycle + 4) begin
      fail($sformatf("%s: doppler_check_o not in exactly cycle t + 4", what));
    end
  endtask

  task automatic pulse_trigger(input int unsigned index);
    trigger = 1'b1;
    trigger_index = FIRING_INDEX_W'(index);
    fire_cycle = cycle;
    @(negedge clk);
    trigger = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Core reset at a descriptor write edge
  // ---------------------------------------------------------------------------

  // rst_n falls 1 ps after an edge, inside its hold window, so each flop that rst_n
  // clears may reach the RAM's inputs at that edge as cleared or not, on its own path.
  // We sample the RAM's inputs before the edge as they are and with random subsets of
  // those flops forced to their reset value. Where the samples disagree and one of them
  // writes, the RAM takes every input bit from a sample of its own at that edge.
  localparam int unsigned TableIndexW = descriptor_index_w(Cfg);
  localparam int unsigned ResetTrials = 400;
  localparam int unsigned ResetSamples = 7;
  localparam int unsigned RequestCycle = 3;

  typedef struct packed {
    logic                   req;
    logic                   we;
    logic [TableIndexW-1:0] addr;
    logic [DESC_W-1:0]      wdata;
  } ram_inputs_t;

  logic [DESC_W-1:0] table_copy[Cfg.descriptors];
  int unsigned reset_writing = 0;
  int unsigned reset_differing = 0;
  int unsigned reset_undefined = 0;
  int unsigned reset_overlapped = 0;
  int unsigned reset_found_new = 0;

  function automatic ram_inputs_t ram_inputs();
    ram_inputs_t inputs;
    inputs.req = u_dut.u_desc_table.u_ram.req_i;
    inputs.we = u_dut.u_desc_table.u_ram.we_i;
    inputs.addr = u_dut.u_desc_table.u_ram.addr_i;
    inputs.wdata = u_dut.u_desc_table.u_ram.wdata_i;
    return inputs;
  endfunction

  function automatic bit ram_writes(input ram_inputs_t inputs);
    return inputs.req && inputs.we;
  endfunction

  // Inputs that the operation does not use are left out
  function automatic bit same_operation(input ram_inputs_t a, input ram_inputs_t b);
    if (a.req != b.req) return 1'b0;
    if (!a.req) return 1'b1;
    if (a.we != b.we || a.addr != b.addr) return 1'b0;
    return !a.we || a.wdata == b.wdata;
  endfunction

  function automatic string ram_inputs_text(input ram_inputs_t inputs, input int unsigned word);
    return $sformatf("req %0d we %0d addr %0d word %0d data %h", inputs.req, inputs.we,
                     inputs.addr, word, inputs.wdata[word*32+:32]);
  endfunction

  // Called 2 ps after an edge. Takes one sample per ps and leaves every flop and the
  // request as they were 1 ps before the next edge.
  task automatic sample_ram_inputs(output ram_inputs_t samples[ResetSamples]);
    logic [7:0] state_saved;
    logic [63:0] trigger_saved;
    logic valid_saved;
    logic write_saved;
    logic [7:0] state_clear;
    logic [63:0] trigger_clear;
    logic [1:0] request_clear;
    ram_inputs_t restored;

    state_saved = 8'(u_dut.u_desc_table.state_q);
    trigger_saved = 64'(u_dut.trigger0_q);
    valid_saved = desc_req.valid;
    write_saved = desc_req.write;
    samples[0] = ram_inputs();

    // Cleared subsets of the table state, the fetch stage and the request bits
    for (int k = 1; k < ResetSamples; k++) begin
      state_clear = 8'($urandom());
      trigger_clear = {$urandom(), $urandom()};
      request_clear = 2'($urandom());
      force u_dut.u_desc_table.state_q =
          type(u_dut.u_desc_table.state_q)'(state_saved & ~state_clear);
      force u_dut.trigger0_q = type(u_dut.trigger0_q)'(trigger_saved & ~trigger_clear);
      desc_req.valid = valid_saved && !request_clear[0];
      desc_req.write = write_saved && !request_clear[1];
      #1;
      samples[k] = ram_inputs();
    end

    // A released variable keeps its forced value until its next load, so the saved
    // value is forced back before the release.
    force u_dut.u_desc_table.state_q = type(u_dut.u_desc_table.state_q)'(state_saved);
    force u_dut.trigger0_q = type(u_dut.trigger0_q)'(trigger_saved);
    release u_dut.u_desc_table.state_q;
    release u_dut.trigger0_q;
    desc_req.valid = valid_saved;
    desc_req.write = write_saved;
    #1;
    restored = ram_inputs();
    if (restored != samples[0]) fail("RAM inputs not restored after sampling");
  endtask

  // One full-word write with an optional trigger around it and rst_n falling 1 ps after
  // an edge near the write. The request is up from cycle RequestCycle. The edge is the
  // first one at which a sample writes, or a set number of edges after the request.
  task automatic reset_at_write_trial(input int unsigned trial);
    int unsigned index;
    int unsigned word;
    logic [31:0] wdata;
    logic [DESC_W-1:0] old_entry;
    logic [DESC_W-1:0] new_entry;
    logic [DESC_W-1:0] read_entry;
    logic [DESC_W-1:0] overwritten;
    bit fetch;
    int fetch_offset;
    int unsigned fetch_index;
    bit first_write;
    int unsigned edge_offset;
    int unsigned hold;
    int unsigned reset_edge;
    ram_inputs_t samples[ResetSamples];
    ram_inputs_t picked;
    bit ready;
    bit writing;
    bit differing;
    bit overlapped;
    int unsigned source;
    string report;
    logic [31:0] rdata;

    index = $urandom_range(0, Cfg.descriptors - 1);
    word = $urandom_range(0, DESC_WORDS - 1);
    old_entry = table_copy[index];
    do wdata = $urandom(); while (wdata == old_entry[word*32+:32]);
    new_entry = old_entry;
    new_entry[word*32+:32] = wdata;
    fetch = $urandom_range(0, 5) != 0;
    fetch_offset = $urandom_range(0, 4) - 1;
    fetch_index = ($urandom_range(0, 7) == 0) ? index : $urandom_range(0, Cfg.descriptors - 1);
    first_write = $urandom_range(0, 1) == 1;
    edge_offset = $urandom_range(1, 6);
    hold = $urandom_range(2, 6);
    ready = 1'b0;
    overlapped = 1'b0;

    // Request and trigger move 1 ps after each edge, like the flops that drive them
    @(posedge clk);
    #1;
    for (int n = 0; ; n++) begin
      if (n == RequestCycle) begin
        desc_req.valid = 1'b1;
        desc_req.write = 1'b1;
        desc_req.word  = 13'(index * DESC_WORDS + word);
        desc_req.wdata = wdata;
      end else if (ready) begin
        desc_req.valid = 1'b0;
        desc_req.write = 1'b0;
      end
      trigger = fetch && n + 1 == RequestCycle + fetch_offset;
      trigger_index = FIRING_INDEX_W'(fetch_index);
      #1;
      sample_ram_inputs(samples);
      ready = desc_req.valid && desc_rsp.ready;
      if (desc_req.valid && desc_req.write && u_dut.u_desc_table.fetch_i) overlapped = 1'b1;
      writing = 1'b0;
      foreach (samples[k]) if (ram_writes(samples[k])) writing = 1'b1;
      reset_edge = n + 1;
      if (first_write ? (n >= RequestCycle && writing) || n == RequestCycle + 12 :
          n + 1 == RequestCycle + edge_offset) begin
        break;
      end
      #2;
    end

    differing = 1'b0;
    foreach (samples[k]) if (!same_operation(samples[k], samples[0])) differing = 1'b1;
    if (ram_writes(samples[0])) begin
      overwritten = u_dut.u_desc_table.u_ram.g_behavioural.mem[samples[0].addr];
    end
    report = $sformatf("trial %0d: entry %0d word %0d, request from cycle %0d", trial, index,
                       word, RequestCycle);
    report = {report, $sformatf(", fetch %0s%0d of entry %0d", fetch ? "in cycle " : "none, ",
                                int'(RequestCycle) + fetch_offset, fetch_index)};
    report = {report, $sformatf(", reset at edge %0d (%0s)", reset_edge,
                                first_write ? "first edge with a write" : "set edge")};
    foreach (samples[k]) begin
      report = {report, $sformatf("\n  sample %0d: %s", k, ram_inputs_text(samples[k], word))};
    end

    // rst_n falls 1 ps after the edge. If the samples disagree, the RAM takes at that
    // edge what the picked bits give instead of what it was driven with.
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    trigger = 1'b0;
    if (writing) reset_writing++;
    if (differing) reset_differing++;
    if (overlapped) reset_overlapped++;
    if (differing && writing) begin
      reset_undefined++;
      source = $urandom_range(0, ResetSamples - 1);
      picked.req = samples[source].req;
      report = {report, $sformatf("\n  picked: req from sample %0d", source)};
      source = $urandom_range(0, ResetSamples - 1);
      picked.we = samples[source].we;
      report = {report, $sformatf(", we from sample %0d, addr bits from samples", source)};
      for (int b = TableIndexW - 1; b >= 0; b--) begin
        source = $urandom_range(0, ResetSamples - 1);
        picked.addr[b] = samples[source].addr[b];
        report = {report, $sformatf(" %0d", source)};
      end
      for (int b = 0; b < DESC_W; b++) begin
        picked.wdata[b] = samples[$urandom_range(0, ResetSamples - 1)].wdata[b];
      end
      report = {report, $sformatf("\n  RAM takes %s", ram_inputs_text(picked, word))};
      if (ram_writes(samples[0])) begin
        u_dut.u_desc_table.u_ram.g_behavioural.mem[samples[0].addr] = overwritten;
      end
      if (ram_writes(picked)) begin
        u_dut.u_desc_table.u_ram.g_behavioural.mem[picked.addr] = picked.wdata;
      end
    end
    repeat (hold) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // The entry holds the old word or the new one, and no other entry has changed
    for (int w = 0; w < DESC_WORDS; w++) begin
      desc_access(1'b0, index, w, '0, rdata);
      read_entry[w*32+:32] = rdata;
    end
    if (read_entry != old_entry && read_entry != new_entry) begin
      $display("%s", report);
      fail($sformatf("entry %0d found with word %0d in part: %h, old %h, written %h", index, word,
                     read_entry[word*32+:32], old_entry[word*32+:32], wdata));
    end
    if (read_entry == new_entry) reset_found_new++;
    table_copy[index] = read_entry;
    for (int e = 0; e < Cfg.descriptors; e++) begin
      if (u_dut.u_desc_table.u_ram.g_behavioural.mem[e] != table_copy[e]) begin
        $display("%s", report);
        fail($sformatf("entry %0d changed by a write to entry %0d", e, index));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  initial begin
    ubf_desc_t desc;
    ubf_desc_t base_desc;
    int unsigned t;
    int unsigned prior[4];
    int unsigned prior_accept;
    int unsigned rates[6] = '{RATE_ONE, RATE_ONE / 2, 24576, 9830, 32767, 17000};
    logic [31:0] rdata;
    int unsigned frame_before;
    int unsigned first_period;
    int unsigned reset_cycle;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    // Range-step bound of the delay search, dr <= 3/4
    if (!ubf_delay_pkg::range_step_ok(
            RANGE_STEP_W'(192)
        ) || ubf_delay_pkg::range_step_ok(
            RANGE_STEP_W'(193)
        ) || ubf_delay_pkg::range_step_ok(
            RANGE_STEP_W'(511)
        )) begin
      fail("range-step bound");
    end

    // Steering bound of the error budget, abs(sin(theta)) <= 4088 / 4096
    if (!ubf_delay_pkg::sin_theta_ok(
            SIN_W'(4088)
        ) || !ubf_delay_pkg::sin_theta_ok(
            SIN_W'(-4088)
        ) || !ubf_delay_pkg::sin_theta_ok(
            '0
        ) || ubf_delay_pkg::sin_theta_ok(
            SIN_W'(4089)
        ) || ubf_delay_pkg::sin_theta_ok(
            SIN_W'(-4089)
        ) || ubf_delay_pkg::sin_theta_ok(
            SIN_W'(8191)
        ) || ubf_delay_pkg::sin_theta_ok(
            SIN_W'(-8192)
        )) begin
      fail("steering bound");
    end

    // Timebase not yet running
    write_desc(0, make_desc(InitPeriods, 0, 4, RATE_ONE, 0, 0, 1'b0));
    enable = 1'b1;
    prior = event_count;
    prior_accept = accept_count;
    if (running) fail("timebase already running");
    fire(0, 0, t);
    expect_outcome(prior_accept, prior, 1, "trigger before the timebase runs");
    enable = 1'b0;
    while (!running) @(negedge clk);
    repeat (60) @(posedge clk);

    // Table contents and word isolation
    base_desc = make_desc(InitPeriods - 10, 10, 12, RATE_ONE, 100, 0, 1'b0);
    for (int index = 0; index < 16; index++) begin
      desc = make_desc(InitPeriods - 10 + index, 10, 5 + index, RATE_ONE, 100 + index, index, 1'b0);
      write_desc(index, desc);
    end
    for (int index = 0; index < 16; index++) begin
      desc = make_desc(InitPeriods - 10 + index, 10, 5 + index, RATE_ONE, 100 + index, index, 1'b0);
      for (int word = 0; word < DESC_WORDS; word++) begin
        desc_access(1'b0, index, word, '0, rdata);
        if (rdata != desc[word*32+:32]) fail("descriptor read back");
      end
    end

    // Disabled
    prior = event_count;
    prior_accept = accept_count;
    fire(0, 3, t);
    expect_outcome(prior_accept, prior, 1, "disabled trigger");
    enable = 1'b1;

    // Capture opening and pacing from every trigger slot
    for (int s = 0; s < SLOTS; s++) begin
      desc = make_desc(InitPeriods - 12 + s, 12 + (s % 3), 6 + s, rates[s%6], 50 * s, s, 1'b0);
      write_desc(20, desc);
      accepted_firing(20, s, desc, 0, 1'b1);
    end

    // Slow pacing: the smallest legal rate still carries once per 32768 periods.
    desc = make_desc(InitPeriods, 0, 2, 16384 + 8192, 0, 2, 1'b0);
    write_desc(21, desc);
    accepted_firing(21, 7, desc, 0, 1'b1);

    // Overrun: during the firing, in the last step period, then accepted the period after
    desc = make_desc(InitPeriods, 0, 4, RATE_ONE, 0, 3, 1'b0);
    write_desc(22, desc);
    prior = event_count;
    prior_accept = accept_count;
    fire(22, 2, first_period);
    repeat (8) @(negedge clk);
    release_ctx(0);
    fire(22, 5, t);
    expect_outcome(prior_accept + 1, prior, 0, "trigger while busy");
    wait_period(first_period + InitPeriods + 3);
    prior = event_count;
    prior_accept = accept_count;
    fire(22, 8, t);
    repeat (6) @(negedge clk);
    if (event_count[0] != prior[0] + 1 || accept_count != prior_accept) begin
      fail("trigger in the last step period");
    end
    accepted_firing(22, 0, desc, 0, 1'b1);

    // Triggers in consecutive cycles across a period edge: one accepted, three overruns
    prior = event_count;
    prior_accept = accept_count;
    @(negedge clk);
    while (slot != 4'd14) @(negedge clk);
    first_period = period;
    trigger = 1'b1;
    trigger_index = 10'd22;
    repeat (4) @(negedge clk);
    trigger = 1'b0;
    repeat (10) @(negedge clk);
    if (accept_count != prior_accept + 1 || event_count[0] != prior[0] + 3 ||
        event_count[1] != prior[1] || event_count[2] != prior[2] || event_count[3] != prior[3]) begin
      fail("triggers in consecutive cycles");
    end
    wait_period(first_period + InitPeriods + 4);
    release_ctx(0);

    // A trigger in the decision cycle of an accepted one, in the next period
    prior = event_count;
    prior_accept = accept_count;
    @(negedge clk);
    while (slot != 4'd14) @(negedge clk);
    first_period = period;
    trigger = 1'b1;
    trigger_index = 10'd22;
    @(negedge clk);
    trigger = 1'b0;
    repeat (3) @(negedge clk);
    trigger = 1'b1;
    @(negedge clk);
    trigger = 1'b0;
    repeat (10) @(negedge clk);
    if (accept_count != prior_accept + 1 || event_count[0] != prior[0] + 1) begin
      fail("trigger in the decision cycle of an accepted one");
    end
    wait_period(first_period + InitPeriods + 4);
    release_ctx(0);

    // Second trigger in one period after an ignored first one
    enable = 1'b0;
    prior = event_count;
    prior_accept = accept_count;
    fire(22, 4, t);
    enable = 1'b1;
    fire(22, 6, t);
    repeat (8) @(negedge clk);
    if (event_count[1] - prior[1] != 1 || event_count[0] - prior[0] != 1 ||
        accept_count != prior_accept) begin
      fail("second trigger in one period");
    end
    wait_period(t + 2);

    // Each rejected field, then its legal neighbour
    begin
      ubf_desc_t bad [$];
      ubf_desc_t good[$];
      bad.push_back(make_desc(InitPeriods, 0, 0, RATE_ONE, 0, 1, 1'b0));
      good.push_back(make_desc(InitPeriods, 0, 1, RATE_ONE, 0, 1, 1'b0));
      bad.push_back(make_desc(InitPeriods, 0, 385, RATE_ONE, 16000, 1, 1'b0));
      good.push_back(make_desc(InitPeriods, 0, 384, RATE_ONE, 16000, 1, 1'b0));
      bad.push_back(make_desc(InitPeriods - 5, 4, 3, RATE_ONE, 0, 1, 1'b0));
      good.push_back(make_desc(InitPeriods - 5, 5, 3, RATE_ONE, 0, 1, 1'b0));
      bad.push_back(make_desc(InitPeriods, 0, 3, 0, 0, 1, 1'b0));
      good.push_back(make_desc(InitPeriods, 0, 3, 1, 0, 1, 1'b0));
      bad.push_back(make_desc(InitPeriods, 0, 3, RATE_ONE + 1, 0, 1, 1'b0));
      good.push_back(make_desc(InitPeriods, 0, 3, RATE_ONE, 0, 1, 1'b0));
      desc = make_desc(InitPeriods, 0, 3, RATE_ONE, 0, 1, 1'b0);
      desc.range_step = '0;
      bad.push_back(desc);
      desc.range_step = RANGE_STEP_W'(1);
      good.push_back(desc);
      desc.range_step = RANGE_STEP_W'(257);
      bad.push_back(desc);
      desc.range_step = RANGE_STEP_W'(192);
      good.push_back(desc);
      desc.range_step = RANGE_STEP_W'(193);
      bad.push_back(desc);
      desc.range_step = RANGE_STEP_W'(192);
      good.push_back(desc);
      // The range-step bound is the whole bound: dr = 3/4 with the largest |T1| of
      // either sign is accepted.
      {desc.tx_slope_high, desc.tx_slope_low} = TX_T1_W'(34'h2_0000_0000);
      desc.range_step = RANGE_STEP_W'(193);
      bad.push_back(desc);
      desc.range_step = RANGE_STEP_W'(192);
      good.push_back(desc);
      {desc.tx_slope_high, desc.tx_slope_low} = TX_T1_W'(34'h1_FFFF_FFFF);
      desc.range_step = RANGE_STEP_W'(193);
      bad.push_back(desc);
      desc.range_step = RANGE_STEP_W'(192);
      good.push_back(desc);
      desc = make_desc(InitPeriods, 0, 3, RATE_ONE, 0, 1, 1'b0);
      desc.sin_theta = SIN_W'(4089);
      bad.push_back(desc);
      desc.sin_theta = SIN_W'(4088);
      good.push_back(desc);
      desc.sin_theta = SIN_W'(-4089);
      bad.push_back(desc);
      desc.sin_theta = SIN_W'(-4088);
      good.push_back(desc);
      desc.sin_theta = SIN_W'(8191);
      bad.push_back(desc);
      desc.sin_theta = '0;
      good.push_back(desc);
      desc.sin_theta = SIN_W'(-8192);
      bad.push_back(desc);
      desc.sin_theta = SIN_W'(-4088);
      good.push_back(desc);
      desc = make_desc(65535, 65535, 1, RATE_ONE, 0, 1, 1'b0);
      good.push_back(desc);
      bad.push_back(make_desc(0, 0, 3, RATE_ONE, 0, 1, 1'b0));
      foreach (bad[k]) begin
        write_desc(30, bad[k]);
        prior = event_count;
        prior_accept = accept_count;
        fire(30, k % SLOTS, t);
        expect_outcome(prior_accept, prior, 2, $sformatf("rejected descriptor %0d", k));
        if (busy) fail("busy after a rejected descriptor");
        if (good[k].step_rate == 1 || good[k].capture_delay == 65535) continue;
        write_desc(31, good[k]);
        accepted_firing(31, (k * 5) % SLOTS, good[k], 0, 1'b1);
      end
      // W + L of 131070 periods runs across the 16-bit period counter twice.
      prior = event_count;
      prior_accept = accept_count;
      write_desc(31, good[good.size()-1]);
      fire(31, 9, t);
      expect_outcome(prior_accept, prior, 4, "longest wait");
      step_log.delete();
      repeat (131068 * SLOTS) @(negedge clk);
      if (step_log.size() != 0) fail("step ahead of T + W + L");
      wait_period((t + 131070) % 65536);
      repeat (2) @(negedge clk);
      if (step_log.size() != 1 || step_log[0].period != (t + 131070) % 65536) begin
        fail("step of the longest wait");
      end
      wait_period((t + 131071) % 65536);
      release_ctx(0);
    end

    // Four contexts, then CONTEXT_FULL, then the released one is reused
    desc = make_desc(InitPeriods, 0, 2, RATE_ONE, 0, 4, 1'b0);
    write_desc(40, desc);
    for (int k = 0; k < CONTEXTS; k++) accepted_firing(40, 1 + k, desc, k, 1'b0);
    prior = event_count;
    prior_accept = accept_count;
    fire(40, 8, t);
    expect_outcome(prior_accept, prior, 3, "no free context");
    release_ctx(2);
    repeat (2) @(negedge clk);
    accepted_firing(40, 11, desc, 2, 1'b0);
    release_ctx(0);
    release_ctx(1);
    release_ctx(3);
    release_ctx(2);
    repeat (2) @(negedge clk);
    accepted_firing(40, 12, desc, 0, 1'b1);

    // Frame counting over accepted, ignored and rejected triggers
    desc = make_desc(InitPeriods, 0, 2, RATE_ONE, 0, 5, 1'b1);
    write_desc(50, desc);
    desc.sample_count = '0;
    write_desc(51, desc);
    desc = make_desc(InitPeriods, 0, 2, RATE_ONE, 0, 5, 1'b0);
    write_desc(52, desc);
    frame_before = frame;
    accepted_firing(52, 0, desc, 0, 1'b1);
    if (frame != frame_before || line_ctx[0].frame != FRAME_W'(frame_before)) begin
      fail("frame moved without frame_end");
    end
    desc = make_desc(InitPeriods, 0, 2, RATE_ONE, 0, 5, 1'b1);
    accepted_firing(50, 0, desc, 0, 1'b1);
    if (line_ctx[0].frame != FRAME_W'(frame_before)) fail("frame captured after its own end");
    if (frame != FRAME_W'(frame_before + 1)) fail("frame after frame_end");
    enable = 1'b0;
    fire(50, 3, t);
    enable = 1'b1;
    fire(51, 3, t);
    repeat (10) @(negedge clk);
    if (frame != FRAME_W'(frame_before + 3)) fail("frame after ignored and rejected triggers");
    desc = make_desc(InitPeriods, 0, 2, RATE_ONE, 0, 5, 1'b0);
    accepted_firing(52, 0, desc, 0, 1'b1);
    if (line_ctx[0].frame != FRAME_W'(frame_before + 3)) fail("frame in the line context");

    // APB word writes racing the trigger's fetch, at every offset
    for (int offset = -4; offset <= 4; offset++) begin
      int unsigned trigger_cycle;
      ubf_desc_t old_desc;
      ubf_desc_t new_desc;
      bit expect_new;
      logic [31:0] unused;
      old_desc = make_desc(InitPeriods, 0, 3, RATE_ONE, 7, 6, 1'b0);
      new_desc = old_desc;
      new_desc.sample_count = COUNT_W'(9);
      write_desc(60, old_desc);
      prior = event_count;
      prior_accept = accept_count;
      @(negedge clk);
      while (slot != 4'd2) @(negedge clk);
      fork
        begin
          repeat (4 + offset) @(negedge clk);
          desc_access(1'b1, 60, 7, new_desc[7*32+:32], unused);
        end
        begin
          repeat (4) @(negedge clk);
          trigger = 1'b1;
          trigger_index = 10'd60;
          trigger_cycle = cycle;
          t = period;
          @(negedge clk);
          trigger = 1'b0;
        end
      join
      expect_new = last_ready_cycle <= trigger_cycle;
      repeat (8) @(negedge clk);
      if (accept_count != prior_accept + 1) fail("racing trigger not accepted");
      if (line_ctx[0].sample_count != (expect_new ? COUNT_W'(9) : COUNT_W'(3))) begin
        fail($sformatf(
             "race offset %0d: sample_count %0d, write ready in cycle %0d, trigger %0d",
             offset,
             line_ctx[0].sample_count,
             last_ready_cycle,
             trigger_cycle
             ));
      end
      if (line_ctx[0].line_slot != old_desc.line_slot || line_ctx[0].start_depth != 7) begin
        fail("racing write disturbed other words");
      end
      for (int word = 0; word < DESC_WORDS; word++) begin
        desc_access(1'b0, 60, word, '0, rdata);
        if (rdata != new_desc[word*32+:32]) fail("descriptor after racing write");
      end
      wait_period(t + InitPeriods + (expect_new ? 9 : 3));
      release_ctx(0);
    end

    // Frame gap: set on an accepted firing after 65,536 or more frame advances
    // since the last accepted one. Each case names the advances in between.
    begin
      ubf_desc_t   plain_desc;
      ubf_desc_t   ending_desc;
      int unsigned line_frame;
      write_desc(80, make_desc(InitPeriods, 0, 2, RATE_ONE, 0, 9, 1'b1));
      plain_desc = make_desc(InitPeriods, 0, 2, RATE_ONE, 0, 8, 1'b0);
      write_desc(81, plain_desc);
      ending_desc = make_desc(InitPeriods, 0, 2, RATE_ONE, 0, 8, 1'b1);
      write_desc(82, ending_desc);
      desc = ending_desc;
      desc.sample_count = '0;
      write_desc(83, desc);

      // Start from a count of zero
      accepted_firing(81, 4, plain_desc, 0, 1'b1);
      line_frame = line_ctx[0].frame;

      advance_frames(65535);
      accepted_firing(81, 4, plain_desc, 0, 1'b1);
      if (line_ctx[0].frame != FRAME_W'(line_frame + 65535)) fail("frame after 65,535 advances");
      if (line_ctx[0].frame_gap) fail("frame gap after 65,535 advances");

      // A count left at 65,535 would reach the threshold here
      advance_frames(1);
      accepted_firing(81, 4, plain_desc, 0, 1'b1);
      if (line_ctx[0].frame_gap) fail("frame gap not cleared by an accepted firing");
      line_frame = line_ctx[0].frame;

      // The frame number comes back to the previous line's value
      advance_frames(65536);
      accepted_firing(81, 4, plain_desc, 0, 1'b1);
      if (line_ctx[0].frame != FRAME_W'(line_frame)) fail("frame after 65,536 advances");
      if (!line_ctx[0].frame_gap) fail("no frame gap after 65,536 advances");

      accepted_firing(81, 4, plain_desc, 0, 1'b1);
      if (line_ctx[0].frame_gap) fail("frame gap with no advance");

      advance_frames(65537);
      accepted_firing(81, 4, plain_desc, 0, 1'b1);
      if (!line_ctx[0].frame_gap) fail("no frame gap after 65,537 advances");

      // A 17-bit count that wrapped would read zero here
      advance_frames(131072);
      accepted_firing(81, 4, plain_desc, 0, 1'b1);
      if (!line_ctx[0].frame_gap) fail("no frame gap after 131,072 advances");

      // The accepted firing's own frame end counts towards the next one
      accepted_firing(82, 4, ending_desc, 0, 1'b1);
      if (line_ctx[0].frame_gap) fail("frame gap on the firing after a gap");
      advance_frames(65535);
      accepted_firing(81, 4, plain_desc, 0, 1'b1);
      if (!line_ctx[0].frame_gap) fail("own frame end not counted");

      // A rejected trigger advances the frame and counts as well
      advance_frames(65535);
      prior = event_count;
      prior_accept = accept_count;
      fire(83, 4, t);
      expect_outcome(prior_accept, prior, 2, "rejected frame end");
      wait_period(period + 1);
      accepted_firing(81, 4, plain_desc, 0, 1'b1);
      if (!line_ctx[0].frame_gap) fail("rejected frame end not counted");
    end

    // Capture firings
    begin
      ubf_desc_t capture_desc;
      ubf_desc_t beam_desc;
      ubf_desc_t other_desc;
      ubf_lane_firing_t first_lane_ctx;
      ubf_geometry_ctx_t first_geometry_ctx;
      logic [MAX_CHANNELS-1:0] dead;
      int unsigned capture_waits[4] = '{0, 5, 13, 65519};
      int unsigned fall_cycle;
      int unsigned capture_period;
      int unsigned capture_slot;

      // Accepted with every beamforming check failing: W + L, n0 + N, S, dr, sin(theta)
      for (int k = 0; k < 4; k++) begin
        capture_desc = make_desc(capture_waits[k], 0, 100 + k, 0, 16383, 2 * k, k == 3);
        capture_desc.capture = 1'b1;
        capture_desc.range_step = '0;
        capture_desc.sin_theta = SIN_W'(8191);
        write_desc(90, capture_desc);
        dead = {64'hA5A5_0000_0000_0001 << k, 64'h8000_0000_0000_0003 << k};
        capture_firing(90, (k * 7) % SLOTS, capture_desc, 0, dead, 1'b0, t);
        finish_capture($sformatf("capture at W = %0d", capture_waits[k]));
        release_ctx(0);
      end

      // Rejected for N = 0 and for accumulate, the neighbours accepted
      capture_desc = make_desc(InitPeriods, 0, 0, RATE_ONE, 0, 2, 1'b0);
      capture_desc.capture = 1'b1;
      write_desc(91, capture_desc);
      prior = event_count;
      prior_accept = accept_count;
      fire(91, 4, t);
      expect_outcome(prior_accept, prior, 2, "capture with N = 0");
      if (busy) fail("busy after a rejected capture");
      capture_desc.sample_count = COUNT_W'(5);
      capture_desc.accumulate   = 1'b1;
      write_desc(91, capture_desc);
      prior = event_count;
      prior_accept = accept_count;
      fire(91, 4, t);
      expect_outcome(prior_accept, prior, 2, "accumulating capture");
      if (busy) fail("busy after a rejected capture");
      capture_desc.accumulate    = 1'b0;
      capture_desc.capture_delay = WAIT_W'(65520);
      write_desc(91, capture_desc);
      prior = event_count;
      prior_accept = accept_count;
      fire(91, 4, t);
      expect_outcome(prior_accept, prior, 2, "capture with W = 65520");
      if (busy) fail("busy after a rejected capture");
      capture_desc.capture_delay = WAIT_W'(InitPeriods);
      capture_desc.sample_count = COUNT_W'(1);
      write_desc(91, capture_desc);
      capture_firing(91, 6, capture_desc, 0, '1, 1'b0, t);
      finish_capture("capture with N = 1");
      release_ctx(0);
      capture_desc.sample_count = COUNT_W'(32767);
      write_desc(91, capture_desc);
      capture_firing(91, 10, capture_desc, 0, '0, 1'b0, t);
      finish_capture("capture with N = 32767");
      release_ctx(0);

      // Held while the reader drains after a stall: every trigger is an overrun,
      // the one in the cycle capture_busy falls as well
      capture_desc = make_desc(20, 0, 50, RATE_ONE, 0, 4, 1'b0);
      capture_desc.capture = 1'b1;
      write_desc(92, capture_desc);
      beam_desc = make_desc(InitPeriods, 0, 3, RATE_ONE, 20, 6, 1'b0);
      write_desc(93, beam_desc);
      capture_firing(92, 9, capture_desc, 0, {4{32'h0F0F_1234}}, 1'b1, capture_period);
      prior = event_count;
      prior_accept = accept_count;
      fire(93, 14, t);
      for (int k = 0; k < 3; k++) begin
        wait_period(period + 1);
        fire((k == 1) ? 92 : 93, 3 + 5 * k, t);
      end
      wait_period(period + 6);
      if (!busy || !capture_busy) fail("capture not held through the stall");
      wait_period(period + 1);
      release_reader(fall_cycle);
      pulse_trigger(93);
      repeat (8) @(negedge clk);
      if (event_count[0] != prior[0] + 5 || accept_count != prior_accept) begin
        fail($sformatf("%0d overruns during the capture, expected 5", event_count[0] - prior[0]));
      end
      finish_capture("stalled capture");
      if (fire_cycle != fall_cycle || busy_falls[0] != fall_cycle + 1) begin
        fail("trigger not in the cycle capture_busy fell");
      end
      release_ctx(0);

      // The next trigger is accepted in the first cycle after busy_o falls. The
      // capture keeps context 0, so the beamforming firing takes context 1.
      wait_period(period + 1);
      capture_firing(92, 1, capture_desc, 0, '0, 1'b1, capture_period);
      wait_period(period + 3);
      @(negedge clk);
      while (slot != 4'd4) @(negedge clk);
      release_reader(fall_cycle);
      if (busy_falls.size() != 0) fail("busy_o fell before capture_busy");
      if (init_high_cycles != 0 || step_log.size() != 0) fail("init or step in a capture");
      if (lane_ctx != lane_before_capture || geometry_ctx != geometry_before_capture) begin
        fail("lane context switched by a capture");
      end
      capture_expected = 1'b0;
      accepted_firing(93, 6, beam_desc, 1, 1'b1);
      if (fire_cycle != fall_cycle + 1 || busy_falls[0] != fire_cycle) begin
        fail("trigger right after the capture not in the first cycle with busy_o low");
      end
      release_ctx(0);

      // Between two beamforming firings with their own settings
      other_desc = make_desc(InitPeriods + 3, 2, 5, RATE_ONE / 2, 40, 8, 1'b0);
      write_desc(94, other_desc);
      capture_desc = make_desc(7, 0, 30, RATE_ONE, 0, 10, 1'b1);
      capture_desc.capture = 1'b1;
      write_desc(95, capture_desc);
      accepted_firing(93, 2, beam_desc, 0, 1'b0);
      first_lane_ctx = lane_ctx;
      first_geometry_ctx = geometry_ctx;
      capture_slot   = 11;
      capture_firing(95, capture_slot, capture_desc, 1, {2{64'h0123_4567_89AB_CDEF}}, 1'b0,
                     capture_period);
      finish_capture("capture between two firings");
      if (lane_ctx != first_lane_ctx || geometry_ctx != first_geometry_ctx) begin
        fail("lane context moved by the capture");
      end
      accepted_firing(94, 8, other_desc, 2, 1'b0);
      if (lane_ctx.window_bank == first_lane_ctx.window_bank) fail("window bank not switched");
      if (line_ctx[0].capture || line_ctx[0].settings.nco_step != 32'(93 * 1000 + 2) ||
          line_ctx[0].firing_index != 10'd93) begin
        fail("first beamforming context after the capture");
      end
      if (!line_ctx[1].capture ||
          line_ctx[1].capture_position != CAPTURE_POSITION_W'((capture_period + 7) % 8) ||
          line_ctx[1].settings != capture_line_probe(
              95, capture_slot
          ) || line_ctx[1].firing_index != 10'd95 || line_ctx[1].frame_end != 1'b1) begin
        fail("capture context between two firings");
      end
      if (line_ctx[2].capture || line_ctx[2].capture_position != '0 ||
          line_ctx[2].settings.nco_step != 32'(94 * 1000 + 8) ||
          line_ctx[2].firing_index != 10'd94 || line_ctx[2].frame != line_ctx[1].frame + 1'b1) begin
        fail("second beamforming context after the capture");
      end
      release_ctx(0);
      release_ctx(1);
      release_ctx(2);
    end

    // Doppler members: their own checks, the set the firing would take, the
    // commit bit and HOLD_COMMIT. Each row of the register file's commit state is
    // given in the decision cycle only (commit_drive).
    begin
      ubf_desc_t member;
      ubf_desc_t plain;
      ubf_desc_t capture_desc;
      int unsigned doppler_triggers;
      int unsigned unused_period;

      doppler_triggers = 0;
      member = make_desc(InitPeriods, 0, 4, RATE_ONE, 30, 2, 1'b0);
      member.doppler = 1'b1;
      member.angle = ANGLE_W'(5);
      commit_drive = 1'b1;

      // Rejected whatever the settings: with accumulate, with capture
      check_state = '{pending: 1'b1, live_doppler_ok: 1'b1, shadow_doppler_ok: 1'b1};
      desc = member;
      desc.accumulate = 1'b1;
      write_desc(100, desc);
      doppler_rejected(100, 3, "Doppler member with accumulate");
      desc.hold_commit = 1'b1;
      write_desc(100, desc);
      doppler_rejected(100, 4, "Doppler member with accumulate and hold");
      desc = member;
      desc.capture = 1'b1;
      write_desc(100, desc);
      doppler_rejected(100, 5, "Doppler member with capture");
      desc.hold_commit = 1'b1;
      write_desc(100, desc);
      doppler_rejected(100, 6, "Doppler member with capture and hold");
      doppler_triggers += 4;

      // The set the firing would take is the live one when it applies a pending
      // commit, else the shadow one. The other set is always the opposite.
      for (int pending = 0; pending < 2; pending++) begin
        for (int hold = 0; hold < 2; hold++) begin
          for (int legal = 0; legal < 2; legal++) begin
            bit uses_live;
            string what;
            uses_live = pending == 1 && hold == 0;
            what = $sformatf("Doppler member, commit pending %0d, hold %0d, %0s set legal %0d",
                             pending, hold, uses_live ? "live" : "shadow", legal);
            check_state.pending = pending[0];
            check_state.live_doppler_ok = uses_live ? legal[0] : !legal[0];
            check_state.shadow_doppler_ok = uses_live ? !legal[0] : legal[0];
            commit_pending5 = pending[0];
            desc = member;
            desc.hold_commit = hold[0];
            desc.angle = ANGLE_W'(pending * 4 + hold * 2 + legal);
            write_desc(101, desc);
            if (legal == 0) begin
              // No accept_o, so the register file keeps the commit pending
              doppler_rejected(101, 7 + hold, what);
            end else begin
              $display("%s", what);
              commit_expected = pending == 1 && hold == 0;
              wait_period(period + 1);
              doppler_check_log.delete();
              accepted_firing(101, 9 + 2 * hold, desc, 0, 1'b1);
              if (doppler_check_log.size() != 1 || doppler_check_log[0] != fire_cycle + 4) begin
                fail($sformatf("%s: doppler_check_o not in exactly cycle t + 4", what));
              end
            end
            doppler_triggers++;
          end
        end
      end

      // HOLD_COMMIT and the commit bit on a plain firing. The bit is the pending
      // flag of the acceptance cycle t + 5, not of the decision cycle.
      plain = make_desc(InitPeriods, 0, 3, RATE_ONE, 0, 4, 1'b0);
      plain.hold_commit = 1'b1;
      write_desc(102, plain);
      check_state = '{pending: 1'b1, live_doppler_ok: 1'b0, shadow_doppler_ok: 1'b0};
      commit_pending5 = 1'b1;
      commit_expected = 1'b0;
      wait_period(period + 1);
      doppler_check_log.delete();
      accepted_firing(102, 2, plain, 0, 1'b1);
      plain.hold_commit = 1'b0;
      write_desc(102, plain);
      check_state.pending = 1'b0;
      commit_expected = 1'b1;
      wait_period(period + 1);
      accepted_firing(102, 12, plain, 0, 1'b1);
      check_state.pending = 1'b1;
      commit_pending5 = 1'b0;
      commit_expected = 1'b0;
      wait_period(period + 1);
      accepted_firing(102, 0, plain, 0, 1'b1);
      if (doppler_check_log.size() != 0) fail("doppler_check_o for a plain firing");

      // The same on a capture
      capture_desc = make_desc(9, 0, 20, RATE_ONE, 0, 2, 1'b0);
      capture_desc.capture = 1'b1;
      capture_desc.hold_commit = 1'b1;
      write_desc(103, capture_desc);
      commit_pending5 = 1'b1;
      commit_expected = 1'b0;
      wait_period(period + 1);
      capture_firing(103, 5, capture_desc, 0, '0, 1'b0, unused_period);
      finish_capture("capture holding the commit");
      release_ctx(0);
      capture_desc.hold_commit = 1'b0;
      write_desc(103, capture_desc);
      commit_expected = 1'b1;
      wait_period(period + 1);
      capture_firing(103, 13, capture_desc, 0, '0, 1'b0, unused_period);
      finish_capture("capture applying the commit");
      release_ctx(0);
      if (doppler_check_log.size() != 0) fail("doppler_check_o for a capture");

      commit_drive = 1'b0;
      commit_state = '0;
      commit_expected = 1'b0;
      if (doppler_check_total != doppler_triggers) begin
        fail($sformatf("doppler_check_o in %0d cycles for %0d Doppler triggers",
                       doppler_check_total, doppler_triggers));
      end
      wait_period(period + 1);
    end

    // Core reset while a firing paces, then a trigger in the first cycle after it.
    // The descriptor table keeps its contents over the reset.
    desc = make_desc(InitPeriods, 0, 6, RATE_ONE, 0, 7, 1'b0);
    write_desc(70, desc);
    fire(70, 5, t);
    wait_period(t + InitPeriods + 2);
    if (!busy) fail("firing before the reset not busy");
    repeat (3) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    reset_cycle = cycle;
    if (busy || step != '0 || accept) fail("outputs not at their reset values");
    accepted_firing(70, slot, desc, 0, 1'b1);
    if (fire_cycle != reset_cycle) fail("trigger not in the first cycle after the reset");

    // Core reset in mid-capture ends it, and both kinds of firing follow
    begin
      ubf_desc_t capture_desc;
      capture_desc = make_desc(3, 0, 200, RATE_ONE, 0, 12, 1'b0);
      capture_desc.capture = 1'b1;
      write_desc(96, capture_desc);
      wait_period(period + 2);
      capture_firing(96, 12, capture_desc, 0, '1, 1'b1, t);
      wait_period(t + 4);
      if (!busy || !capture_busy) fail("capture before the reset not busy");
      rst_n = 1'b0;
      repeat (3) @(posedge clk);
      #1;
      rst_n = 1'b1;
      reader_stall = 1'b0;
      capture_expected = 1'b0;
      if (busy || capture_start.valid || step != '0) fail("outputs not at their reset values");
      accepted_firing(70, slot, desc, 0, 1'b1);
      wait_period(period + 1);
      capture_firing(96, 0, capture_desc, 0, '1, 1'b0, t);
      finish_capture("capture after the reset");
      release_ctx(0);
    end

    // Core reset at the edges around descriptor word writes, with and without a fetch.
    // Enable is clear, so no fetched entry is accepted.
    enable = 1'b0;
    table_copy = u_dut.u_desc_table.u_ram.g_behavioural.mem;
    for (int trial = 0; trial < ResetTrials; trial++) reset_at_write_trial(trial);
    $display("reset at a descriptor write: %0d trials, %0d with a write at the reset edge",
             ResetTrials, reset_writing);
    $display("  %0d with differing samples there, %0d of them with a write", reset_differing,
             reset_undefined);
    $display("  %0d with a fetch during the write, %0d found the new word", reset_overlapped,
             reset_found_new);
    if (reset_writing < ResetTrials / 8 || reset_differing < ResetTrials / 8 ||
        reset_overlapped < ResetTrials / 8) begin
      fail("reset edges did not reach the descriptor write often enough");
    end

    if (event_count[0] + event_count[1] + event_count[2] + event_count[3] == 0) fail("no events");
    $display("accepted %0d, overrun %0d, disabled %0d, rejected %0d, context full %0d",
             accept_count, event_count[0], event_count[1], event_count[2], event_count[3]);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
