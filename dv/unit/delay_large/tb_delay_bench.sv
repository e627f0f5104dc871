// Delay generator testbench body shared by the large and small builds.
module tb_delay_bench
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE
) ();

  timeunit 1ns; timeprecision 100ps;

  import ubf_delay_pkg::*;

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = lane_w(Cfg);
  localparam int unsigned Beams = Cfg.beams;
  localparam int unsigned Channels = Cfg.channels;
  localparam int HalfChannels = Cfg.channels / 2;
  localparam int unsigned WatchdogCycles = 400000;
  localparam real Pi = 3.14159265358979;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Timebase and sequencer model
  // ---------------------------------------------------------------------------

  ubf_time_t time_now;
  ubf_step_t step;
  ubf_lane_ctx_t lane_ctx;
  ubf_lane_ctx_t init_ctx;
  longint unsigned cycle = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_now <= '0;
    end else begin
      time_now.running <= 1'b1;
      if (time_now.running) begin
        time_now.slot <= time_now.slot + 4'd1;
        time_now.period_start <= (time_now.slot == 4'd15);
        if (time_now.slot == 4'd15) time_now.period <= time_now.period + 16'd1;
      end else begin
        time_now.period_start <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  delay_bcast_t delay_bcast;
  delay_load_t delay_load;
  ubf_apod_bcast_t apod_bcast;
  ubf_slot_tag_t slot_tag;
  logic init_busy;
  ubf_tap_t [Lanes-1:0] tap;
  logic [Lanes-1:0][DIST_W-1:0] tap_distance;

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
      .clk          (clk),
      .rst_n        (rst_n),
      .time_i       (time_now),
      .step_i       (step),
      .lane_ctx_i   (lane_ctx),
      .delay_bcast_o(delay_bcast),
      .apod_bcast_o (apod_bcast),
      .slot_tag_o   (slot_tag)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_engine
    ubf_delay_engine #(
        .Cfg(Cfg)
    ) u_delay_engine (
        .clk          (clk),
        .rst_n        (rst_n),
        .lane_index_i (LaneW'(lane)),
        .lane_ctx_i   (lane_ctx),
        .delay_bcast_i(delay_bcast),
        .delay_load_i (delay_load),
        .tap_o        (tap[lane])
    );

    // The distance behind each tap, read the cycle before the tap leaves
    logic [DIST_W-1:0] distance_q;
    always_ff @(posedge clk) distance_q <= u_delay_engine.stage0_distance_q;
    assign tap_distance[lane] = distance_q;
  end

  // ---------------------------------------------------------------------------
  // Geometry cases
  // ---------------------------------------------------------------------------

  typedef struct {
    string name;
    real   origin;       // x0 in samples
    real   spacing;      // dx in samples
    real   steer_deg;    // receive steering
    real   range_step;   // dr
    int    start_depth;  // n0
    int    steps;        // N
    real   tx_deg;       // plane-wave angle when focus is 0
    real   focus;        // transmit focus depth in samples, 0 for a plane wave
    real   rate;         // step rate S
    real   pitch;        // element pitch in samples
    real   slope;        // 1 / (2 F#)
    real   min_half;     // h_min in samples
    int    reset_at;     // steps before a reset, -1 for a reset during initialization
  } geometry_t;

  geometry_t cases[$];

  function automatic int to_fixed(real value, int frac_bits);
    return int'($floor(value * (2.0 ** frac_bits) + 0.5));
  endfunction

  // Transmit term of beam b at step j, fitted as T0 + b dT0 + j T1
  function automatic void tx_terms(input geometry_t g, output longint t0, output longint dt0,
                                   output longint t1);
    real sin_tx, cos_tx, sin_rx, cos_rx, r0;
    sin_tx = $sin(g.tx_deg * Pi / 180.0);
    cos_tx = $cos(g.tx_deg * Pi / 180.0);
    sin_rx = $sin(g.steer_deg * Pi / 180.0);
    cos_rx = $cos(g.steer_deg * Pi / 180.0);
    r0 = g.start_depth * g.range_step;
    if (g.focus > 0.0) begin
      // Focused transmit: the pulse reaches range r after r samples plus a fixed
      // lag of 2.5 samples, and the beams beside the axis get a small linear lag
      t0  = longint'(to_fixed(r0 + 2.5, 16));
      dt0 = longint'(to_fixed(g.spacing * 0.01, 16));
      t1  = longint'(to_fixed(g.range_step, 16));
    end else begin
      t0  = longint'(to_fixed(g.origin * sin_tx + r0 * (sin_rx * sin_tx + cos_rx * cos_tx), 16));
      dt0 = longint'(to_fixed(g.spacing * sin_tx, 16));
      t1  = longint'(to_fixed(g.range_step * (sin_rx * sin_tx + cos_rx * cos_tx), 16));
    end
  endfunction

  function automatic ubf_lane_ctx_t make_ctx(input geometry_t g, input int unsigned capture);
    ubf_lane_ctx_t ctx;
    longint t0, dt0, t1;
    ctx = '0;
    tx_terms(g, t0, dt0, t1);
    ctx.beam_origin = POS_W'(to_fixed(g.origin, 8));
    ctx.beam_spacing = POS_W'(to_fixed(g.spacing, 8));
    ctx.sin_theta = SIN_W'(to_fixed($sin(g.steer_deg * Pi / 180.0), 12));
    ctx.tx_offset = TX_T0_W'(t0);
    ctx.tx_beam_offset = TX_DT0_W'(dt0);
    ctx.tx_slope = TX_T1_W'(t1);
    ctx.range_step = RANGE_STEP_W'(to_fixed(g.range_step, 8));
    ctx.start_depth = DEPTH_W'(g.start_depth);
    ctx.capture_index = SAMPLE_INDEX_W'(capture);
    ctx.settings.element_pitch = PITCH_W'(to_fixed(g.pitch, 8));
    ctx.settings.aperture_slope = APERTURE_SLOPE_W'(to_fixed(g.slope, 16));
    ctx.settings.aperture_min = APERTURE_MIN_W'(to_fixed(g.min_half, 4));
    return ctx;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference delay from the programmed fixed-point parameters
  // ---------------------------------------------------------------------------

  function automatic real sext_real(input longint value, input int width);
    longint shifted;
    shifted = (value << (64 - width)) >>> (64 - width);
    return real'(shifted);
  endfunction

  // Exact D = round(2^14 d) from the integer form of d^2 in the specification
  function automatic longint reference_distance(input ubf_lane_ctx_t ctx, input int channel,
                                                input int beam, input int index);
    longint range, span, square, root;
    range = (longint'(ctx.start_depth) + index) * longint'(ctx.range_step);
    span = (longint'(channel) - HalfChannels) * longint'(ctx.settings.element_pitch) -
        longint'(sext_real(longint'(ctx.beam_origin), POS_W)) -
        beam * longint'(sext_real(longint'(ctx.beam_spacing), POS_W));
    square = 4096 * range * range -
        2 * range * span * longint'(sext_real(longint'(ctx.sin_theta), SIN_W)) + 4096 * span * span;
    root = longint'($floor($sqrt(real'(square))));
    while (root * root > square) root--;
    while ((root + 1) * (root + 1) <= square) root++;
    if (square - root * root > root) root++;
    return root;
  endfunction

  function automatic real reference_delay(input ubf_lane_ctx_t ctx, input int channel,
                                          input int beam, input int index);
    real pitch, x_e, x_b, r, s, a, d, tx;
    pitch = real'(ctx.settings.element_pitch) / 256.0;
    x_e = (channel - HalfChannels) * pitch;
    x_b = sext_real(longint'(ctx.beam_origin), POS_W) / 256.0 +
        beam * sext_real(longint'(ctx.beam_spacing), POS_W) / 256.0;
    r = (real'(ctx.start_depth) + index) * real'(ctx.range_step) / 256.0;
    s = sext_real(longint'(ctx.sin_theta), SIN_W) / 4096.0;
    a = x_e - x_b;
    d = $sqrt(r * r - 2.0 * r * a * s + a * a);
    tx = (sext_real(longint'(ctx.tx_offset), TX_T0_W) +
          beam * sext_real(longint'(ctx.tx_beam_offset), TX_DT0_W) +
          index * sext_real(longint'(ctx.tx_slope), TX_T1_W)) / 65536.0;
    return tx + d;
  endfunction

  // Apodization terms as the specification defines them
  function automatic void reference_apod(input ubf_lane_ctx_t ctx, input int beam, input int index,
                                         output longint centre, output int mant, output int shift);
    longint n, k, c, origin, half, scaled;
    int zeros;
    n = longint'(ctx.start_depth) + index;
    k = longint'(ctx.range_step);
    c = n * k * longint'(sext_real(longint'(ctx.sin_theta), SIN_W));
    origin = longint'(sext_real(longint'(ctx.beam_origin), POS_W)) +
        beam * longint'(sext_real(longint'(ctx.beam_spacing), POS_W));
    centre = origin + ((c + 2048) >>> 12);
    if (centre > 524287) centre = 524287;
    if (centre < -524288) centre = -524288;
    half = (n * k * longint'(ctx.settings.aperture_slope)) >>> 20;
    if (half > 1048575) half = 1048575;
    if (half < longint'(ctx.settings.aperture_min)) half = longint'(ctx.settings.aperture_min);
    if (half < 16) half = 16;
    zeros  = 0;
    scaled = half;
    while (scaled < (1 << 19)) begin
      scaled = scaled << 1;
      zeros++;
    end
    mant  = int'(((longint'(1) << 31) - 1) / scaled);
    shift = 16 - zeros;
  endfunction

  // The broadcast gain times the half-width must be one within 2^-10
  function automatic bit gain_close(input ubf_lane_ctx_t ctx, input int index, input int mant,
                                    input int shift);
    real r, half, gain;
    r = (real'(ctx.start_depth) + index) * real'(ctx.range_step) / 256.0;
    half = $floor(16.0 * r * real'(ctx.settings.aperture_slope) / 65536.0) / 16.0;
    if (half < real'(ctx.settings.aperture_min) / 16.0)
      half = real'(ctx.settings.aperture_min) / 16.0;
    if (half < 1.0) half = 1.0;
    gain = real'(mant) * (2.0 ** (-11 - shift));
    return (gain * half > 1.0 - 1.0 / 1024.0) && (gain * half <= 1.0);
  endfunction

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  ubf_slot_tag_t [DELAY_LATENCY-1:0] tag_delay;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_delay <= '0;
    else tag_delay <= {tag_delay[DELAY_LATENCY-2:0], slot_tag};
  end

  longint unsigned checked = 0;
  longint unsigned within_half = 0;
  longint unsigned case_checked = 0;
  real worst_error = 0.0;
  real case_worst = 0.0;
  int errors = 0;
  int apod_checked = 0;
  longint unsigned exact_misses = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, reason);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      ubf_slot_tag_t tag;
      tag = tag_delay[DELAY_LATENCY-1];
      for (int lane = 0; lane < Lanes; lane++) begin
        if (tap[lane].valid !== tag.valid) begin
          fail($sformatf("lane %0d tap valid %b, tag valid %b", lane, tap[lane].valid, tag.valid));
        end else if (tag.valid) begin
          int channel, beam;
          real expected, actual, error;
          channel = int'(slot_channel(Cfg, lane, 32'(tag.slot)));
          beam = int'(slot_beam(Cfg, 32'(tag.slot)));
          expected = reference_delay(lane_ctx, channel, beam, int'(tag.index));
          actual = real'($signed(16'(tap[lane].index - lane_ctx.capture_index))) +
              real'(tap[lane].phase) / 16.0;
          error = actual - expected;
          if (error < 0.0) error = -error;
          checked++;
          case_checked++;
          if (error <= 1.0 / 32.0) within_half++;
          if (error > worst_error) worst_error = error;
          if (error > case_worst) case_worst = error;
          if (longint'(tap_distance[lane]) != reference_distance(
                  lane_ctx, channel, beam, int'(tag.index)
              )) begin
            exact_misses++;
          end
          if (error > 1.0 / 16.0) begin
            fail($sformatf(
                 "lane %0d channel %0d beam %0d step %0d: delay %f, expected %f",
                 lane,
                 channel,
                 beam,
                 tag.index,
                 actual,
                 expected
                 ));
          end
        end
      end

      if (slot_tag.valid) begin
        longint centre;
        int mant, shift, beam;
        beam = int'(slot_beam(Cfg, 32'(slot_tag.slot)));
        reference_apod(lane_ctx, beam, int'(slot_tag.index), centre, mant, shift);
        apod_checked++;
        if (!gain_close(
                lane_ctx, int'(slot_tag.index), apod_bcast.gain_mant, apod_bcast.gain_shift
            )) begin
          fail($sformatf("step %0d: gain is not the reciprocal of the half-width", slot_tag.index));
        end
        if ($signed(
                apod_bcast.centre
            ) != centre || apod_bcast.gain_mant != mant || apod_bcast.gain_shift != shift) begin
          fail($sformatf(
               "step %0d beam %0d: centre %0d mant %0d shift %0d, expected %0d %0d %0d",
               slot_tag.index,
               beam,
               $signed(
                   apod_bcast.centre
               ),
               apod_bcast.gain_mant,
               apod_bcast.gain_shift,
               centre,
               mant,
               shift
               ));
        end
      end
    end
  end

  // Loads all land before the first broadcast of step 0
  logic loads_open = 1'b0;
  always @(negedge clk) begin
    if (rst_n && delay_load.valid && !loads_open) fail("load outside the initialization window");
    if (rst_n && step.step && step.first && init_busy) fail("step 0 period while busy");
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  task automatic wait_slot(input int slot);
    do @(posedge clk); while (time_now.slot != 4'(slot));
  endtask

  // Reset in the middle of a case, which is then abandoned
  task automatic pulse_reset(input string name);
    #0.1;
    rst_n = 1'b0;
    step = '0;
    loads_open = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    $display("%-28s reset after %0d delays", name, case_checked);
  endtask

  // Start modes 0 to 15 give a one-cycle init_start in that slot of the trigger
  // period T. Modes 16 and 17 hold init_start for the whole period T + 2 or T + 3.
  task automatic run_case(input geometry_t g, input int start_mode);
    ubf_lane_ctx_t ctx;
    int unsigned rate;
    int unsigned pacing;
    int issued;
    int lateness;
    ctx = make_ctx(g, $urandom_range(0, 65535));
    rate = int'(g.rate * 32768.0);
    case_checked = 0;
    case_worst = 0.0;

    wait_slot(15);
    #0.1;
    init_ctx   = ctx;
    loads_open = 1'b1;
    if (start_mode < 16) begin
      repeat (start_mode) @(posedge clk);
      #0.1;
      step.init_start = 1'b1;
      @(posedge clk);
      #0.1;
      step.init_start = 1'b0;
      lateness = 0;
    end else begin
      lateness = start_mode - 14;
      for (int period = 0; period < lateness; period++) wait_slot(15);
      #0.1;
      step.init_start = 1'b1;
    end
    wait_slot(15);
    #0.1;
    step.init_start = 1'b0;

    // Capture delay plus output lag at the smallest legal value
    for (int period = lateness + 1; period < int'(init_periods(Cfg)); period++) begin
      if (g.reset_at < 0 && period == lateness + 3) begin
        pulse_reset(g.name);
        return;
      end
      wait_slot(15);
    end

    // Step pacing; step_i changes on the edge after slot 15
    pacing = 0;
    issued = 0;
    while (issued < g.steps) begin
      logic carry;
      if (g.reset_at > 0 && issued == g.reset_at) begin
        pulse_reset(g.name);
        return;
      end
      pacing += rate;
      carry = pacing >= 32768;
      if (carry) pacing -= 32768;
      #0.1;
      step.step  = carry;
      step.first = carry && issued == 0;
      step.last  = carry && issued == g.steps - 1;
      step.index = COUNT_W'(issued);
      step.ctx   = 2'(issued % 4 == 0 ? 1 : 2);
      if (carry && issued == 0) begin
        lane_ctx   = ctx;
        loads_open = 1'b0;
      end
      if (carry) issued++;
      wait_slot(15);
    end
    #0.1;
    step.step  = 1'b0;
    step.first = 1'b0;
    step.last  = 1'b0;
    for (int period = 0; period < 4; period++) wait_slot(15);
    $display("%-28s %6d delays, largest error %.5f sample", g.name, case_checked, case_worst);
  endtask

  function automatic geometry_t geometry(input string name, input real origin, input real spacing,
                                         input real steer_deg, input real range_step,
                                         input int start_depth, input int steps, input real tx_deg,
                                         input real focus, input real rate);
    geometry_t g;
    g.name = name;
    g.origin = origin;
    g.spacing = spacing;
    g.steer_deg = steer_deg;
    g.range_step = range_step;
    g.start_depth = start_depth;
    g.steps = steps;
    g.tx_deg = tx_deg;
    g.focus = focus;
    g.rate = rate;
    g.pitch = 7.3125;
    g.slope = 0.25;
    g.min_half = 2.0;
    g.reset_at = 0;
    return g;
  endfunction

  initial begin
    real pitch, spread;
    geometry_t g;
    void'($urandom(32'h5eed_0001));
    pitch  = 7.3125;
    spread = pitch / Beams;

    // Focused lines at several depths
    cases.push_back(
        geometry(
        "focused n0 0", -spread * (Beams - 1) / 2.0, spread, 0.0, 0.5, 0, 400, 0.0, 2000.0, 1.0));
    cases.push_back(geometry("focused n0 40", 10.0, spread, 0.0, 0.5, 40, 300, 0.0, 2000.0, 1.0));
    cases.push_back(geometry("focused n0 3000", -40.0, spread, 0.0, 0.5, 3000, 300, 0.0, 2000.0, 1.0
                    ));
    cases.push_back(geometry("focused deep dr 1", 3.0, 2.0, 0.0, 1.0, 15000, 300, 0.0, 2000.0, 1.0
                    ));
    // Receive steering
    cases.push_back(geometry("steered +45", -20.0, spread, 45.0, 0.5, 100, 300, 45.0, 0.0, 1.0));
    cases.push_back(geometry("steered -45 dr 1", 60.0, 1.5, -45.0, 1.0, 0, 300, -45.0, 0.0, 1.0));
    cases.push_back(geometry("steered +20 fine dr", 0.0, spread, 20.0, 0.1, 500, 300, 0.0, 0.0, 1.0
                    ));
    // Plane waves with matched range step and pacing
    cases.push_back(
        geometry(
        "plane +30", -30.0, 4.0, 0.0, 0.6, 64, 300, 30.0, 0.0, 1.0 / (0.6 * (1.0 + $cos(Pi / 6.0)))
        ));
    cases.push_back(geometry(
                    "plane -30 steer -20", 30.0, 4.0, -20.0, 0.55, 2000, 300, -30.0, 0.0, 0.95));
    // Pairs on and beside their element
    g = geometry(
        "pairs on elements n0 0",
        (3.0 - HalfChannels) * pitch,
        pitch,
        0.0,
        0.5,
        0,
        200,
        0.0,
        2000.0,
        1.0
    );
    cases.push_back(g);
    g = geometry(
        "pairs near elements n0 1",
        (5.0 - HalfChannels) * pitch + 1.0 / 256.0,
        pitch,
        30.0,
        0.25,
        1,
        200,
        0.0,
        2000.0,
        0.5
    );
    cases.push_back(g);
    g = geometry(
        "pairs beside elements dr 1/256",
        (7.0 - HalfChannels) * pitch - 1.0 / 256.0,
        pitch,
        45.0,
        1.0 / 256.0,
        0,
        200,
        0.0,
        2000.0,
        1.0
    );
    cases.push_back(g);
    // Resets during initialization and in the middle of a line, each followed by a clean line
    g = geometry("reset in initialization", 0.0, spread, 10.0, 0.5, 300, 100, 0.0, 2000.0, 1.0);
    g.reset_at = -1;
    cases.push_back(g);
    cases.push_back(geometry("after reset", 12.0, spread, -15.0, 0.5, 20, 150, 0.0, 2000.0, 1.0));
    g = geometry("reset in a line", -8.0, spread, 25.0, 0.75, 100, 200, 0.0, 2000.0, 0.8);
    g.reset_at = 60;
    cases.push_back(g);
    cases.push_back(geometry("after reset again", 4.0, spread, 5.0, 0.5, 0, 150, 0.0, 2000.0, 1.0));
    // Step pacing with idle periods
    cases.push_back(geometry("paced S 0.3", 5.0, spread, -10.0, 0.75, 800, 150, 0.0, 2000.0, 0.3));
    // Random lines on a fixed seed
    for (int index = 0; index < 4; index++) begin
      real range_step;
      range_step = real'($urandom_range(26, 256)) / 256.0;
      g = geometry(
          $sformatf(
              "random %0d", index
          ),
          real'($urandom_range(
              0, 800
          )) / 4.0 - 100.0,
          real'($urandom_range(
              0, 64
          )) / 8.0 - 4.0,
          real'($urandom_range(
              0, 90
          )) - 45.0,
          range_step,
          $urandom_range(
              0, 16000
          ),
          200,
          real'($urandom_range(
              0, 60
          )) - 30.0,
          0.0,
          real'($urandom_range(
              16384, 32768)) / 32768.0
      );
      g.slope = real'($urandom_range(1000, 40000)) / 65536.0;
      g.min_half = real'($urandom_range(0, 400)) / 16.0;
      cases.push_back(g);
    end

    repeat (5) @(posedge clk);
    step = '0;
    init_ctx = '0;
    lane_ctx = '0;
    rst_n = 1'b1;
    repeat (40) @(posedge clk);

    for (int index = 0; index < cases.size(); index++) begin
      run_case(cases[index], index % 3 == 2 ? 16 + (index / 3) % 2 : (index * 7) % 16);
    end

    $display(
        "%0d delays checked, largest error %.5f sample, %.3f %% within 1/32, %0d apodization terms",
        checked, worst_error, 100.0 * real'(within_half) / real'(checked), apod_checked);
    $display("%0d distances differ from round(2^14 d)", exact_misses);
    if (checked == 0) fail("no delay checked");
    if (exact_misses != 0) fail($sformatf("%0d distances differ from round(2^14 d)", exact_misses));
    if (worst_error > 1.0 / 16.0) fail("a delay is more than 1/16 sample off");
    if (real'(within_half) < 0.99 * real'(checked)) fail("fewer than 99 % within 1/32 sample");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
  end

  initial begin
    #(2 * WatchdogCycles);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

endmodule
