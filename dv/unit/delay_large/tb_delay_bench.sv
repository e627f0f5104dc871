// Delay generator testbench body shared by the three builds.
module tb_delay_bench
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    // Steps of the longest line this build runs
    parameter int LongLine = 2000
) ();

  timeunit 1ns; timeprecision 100ps;

  import ubf_delay_pkg::*;

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = lane_w(Cfg);
  localparam int unsigned Beams = Cfg.beams;
  localparam int HalfChannels = Cfg.channels / 2;
  localparam int Pairs = Cfg.channels * Cfg.beams;
  localparam real Pi = 3.14159265358979;
  localparam real SampleRate = 37.5e6;
  localparam int TapW = SAMPLE_INDEX_W + PHASE_W;

  typedef logic signed [127:0] wide_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1 clk = ~clk;

  // An edge on rst_n resets the flip-flops before the first clock edge
  initial #0.2 rst_n = 1'b0;

  // ---------------------------------------------------------------------------
  // Timebase and sequencer model
  // ---------------------------------------------------------------------------

  // A firing as the sequencer holds it, split below into the context of each unit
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
  } firing_ctx_t;

  ubf_time_t time_now;
  ubf_step_t step;
  firing_ctx_t lane_ctx;
  firing_ctx_t init_ctx;
  ubf_init_ctx_t init_port;
  ubf_geometry_ctx_t geometry_port;
  ubf_lane_ctx_t lane_port;

  always_comb begin
    init_port.beam_origin = init_ctx.beam_origin;
    init_port.beam_spacing = init_ctx.beam_spacing;
    init_port.sin_theta = init_ctx.sin_theta;
    init_port.tx_offset = init_ctx.tx_offset;
    init_port.tx_beam_offset = init_ctx.tx_beam_offset;
    init_port.tx_slope = init_ctx.tx_slope;
    init_port.range_step = init_ctx.range_step;
    init_port.start_depth = init_ctx.start_depth;
    init_port.element_pitch = init_ctx.settings.element_pitch;

    geometry_port.beam_origin = lane_ctx.beam_origin;
    geometry_port.beam_spacing = lane_ctx.beam_spacing;
    geometry_port.sin_theta = lane_ctx.sin_theta;
    geometry_port.tx_offset = lane_ctx.tx_offset;
    geometry_port.tx_beam_offset = lane_ctx.tx_beam_offset;
    geometry_port.tx_slope = lane_ctx.tx_slope;
    geometry_port.range_step = lane_ctx.range_step;
    geometry_port.start_depth = lane_ctx.start_depth;
    geometry_port.aperture_slope = lane_ctx.settings.aperture_slope;
    geometry_port.aperture_min = lane_ctx.settings.aperture_min;

    lane_port = '0;
    lane_port.capture_index = lane_ctx.capture_index;
    lane_port.tx_slope = lane_ctx.tx_slope;
  end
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

  ubf_delay_init #(
      .Cfg(Cfg)
  ) u_delay_init (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_i    (time_now),
      .step_i    (step),
      .init_ctx_i(init_port),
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
      .geometry_ctx_i(geometry_port),
      .delay_bcast_o (delay_bcast),
      .apod_bcast_o  (apod_bcast),
      .slot_tag_o    (slot_tag)
  );

  // Defining DELAY_BENCH_NO_ENGINE builds the bench around the initialization and
  // the beam geometry alone; the tap checks then fail for want of taps.
`ifdef DELAY_BENCH_NO_ENGINE
  assign tap = '0;
`else
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_engine
    ubf_delay_engine #(
        .Cfg(Cfg)
    ) u_delay_engine (
        .clk          (clk),
        .rst_n        (rst_n),
        .lane_index_i (LaneW'(lane)),
        .lane_ctx_i   (lane_port),
        .delay_bcast_i(delay_bcast),
        .delay_load_i (delay_load),
        .tap_o        (tap[lane])
    );
  end
`endif

  // ---------------------------------------------------------------------------
  // Geometry cases, from physical values
  // ---------------------------------------------------------------------------

  typedef struct {
    string name;
    real   pitch_mm;     // probe pitch
    real   sound;        // speed of sound, m/s
    real   origin;       // x0 in pitches from the array centre
    int    origin_lsb;   // LSBs added to the rounded x0
    real   spacing;      // dx in pitches
    real   steer_deg;    // receive steering
    real   range_step;   // dr in samples
    int    start_depth;  // n0
    int    steps;        // N
    bit    plane;        // plane wave, otherwise focused
    real   tx_deg;       // plane-wave angle
    real   focus_mm;     // transmit focus depth
    real   tx_lag;       // transmit time offset in samples, may be negative
    real   slope_sign;   // 1, or -1 for a transmit term that falls with depth
    real   rate;         // step rate S
    real   slope;        // 1 / (2 F#)
    real   min_half;     // h_min in samples
    int    reset_at;     // steps before a reset, -1 for a reset during initialization
    int    reach;        // change of K beside m_c the line must reach, 0 for any
  } geometry_t;

  // Physical transmit and probe of one firing, for the reference
  typedef struct {
    real pitch;
    real t0;
    real dt0;
    real t1;
  } physical_t;

  geometry_t cases[$];

  function automatic longint round_field(input real value, input int frac_bits);
    return longint'($floor(value * (2.0 ** frac_bits) + 0.5));
  endfunction

  function automatic longint sext(input longint value, input int width);
    return (value <<< (64 - width)) >>> (64 - width);
  endfunction

  function automatic real prog_sin(input firing_ctx_t ctx);
    return real'(sext(longint'(ctx.sin_theta), SIN_W)) / 4096.0;
  endfunction

  function automatic real prog_origin(input firing_ctx_t ctx);
    return real'(sext(longint'(ctx.beam_origin), POS_W)) / 256.0;
  endfunction

  function automatic real prog_spacing(input firing_ctx_t ctx);
    return real'(sext(longint'(ctx.beam_spacing), POS_W)) / 256.0;
  endfunction

  // Fields as software rounds them, and the physical values behind them
  function automatic void make_ctx(input geometry_t g, input int unsigned capture,
                                   output firing_ctx_t ctx, output physical_t phys);
    real pitch, sin_rx, cos_rx, sin_tx, cos_tx, along, x0, dx, dr, spread, arrival, focus;
    longint t0, dt0, t1;
    ctx = '0;
    pitch = g.pitch_mm * 1.0e-3 * SampleRate / g.sound;
    ctx.beam_origin = POS_W'(round_field(g.origin * pitch, 8) + longint'(g.origin_lsb));
    ctx.beam_spacing = POS_W'(round_field(g.spacing * pitch, 8));
    ctx.sin_theta = SIN_W'(round_field($sin(g.steer_deg * Pi / 180.0), 12));
    ctx.range_step = RANGE_STEP_W'(round_field(g.range_step, 8));
    ctx.start_depth = DEPTH_W'(g.start_depth);
    ctx.capture_index = SAMPLE_INDEX_W'(capture);
    ctx.settings.element_pitch = PITCH_W'(round_field(pitch, PITCH_FRAC));
    ctx.settings.aperture_slope = APERTURE_SLOPE_W'(round_field(g.slope, 16));
    ctx.settings.aperture_min = APERTURE_MIN_W'(round_field(g.min_half, 4));

    // The transmit arrives at the programmed grid points
    x0 = prog_origin(ctx);
    dx = prog_spacing(ctx);
    dr = real'(ctx.range_step) / 256.0;
    sin_rx = prog_sin(ctx);
    cos_rx = $sqrt(1.0 - sin_rx * sin_rx);
    phys.pitch = pitch;
    if (g.plane) begin
      sin_tx = $sin(g.tx_deg * Pi / 180.0);
      cos_tx = $cos(g.tx_deg * Pi / 180.0);
      along = sin_rx * sin_tx + cos_rx * cos_tx;
      arrival = x0 * sin_tx + real'(g.start_depth) * dr * along;
      phys.dt0 = dx * sin_tx;
      phys.t1 = g.slope_sign * dr * along;
    end else begin
      // Focused on the axis of the beam group; the beams beside it lead by the
      // slope of the focal law at their offset
      spread = dx * (Beams - 1) / 2.0;
      focus = g.focus_mm * 1.0e-3 * SampleRate / g.sound;
      arrival = real'(g.start_depth) * dr * cos_rx - spread * spread / focus;
      phys.dt0 = dx * spread / focus;
      phys.t1 = g.slope_sign * dr * cos_rx;
    end
    // Capture opens at a multiple of 64 samples, so the offset stays small
    phys.t0 = g.tx_lag + arrival - 64.0 * $floor(arrival / 64.0);
    t0  = round_field(phys.t0, TX_T0_FRAC);
    dt0 = round_field(phys.dt0, TX_DT0_FRAC);
    t1  = round_field(phys.t1, TX_T1_FRAC);
    ctx.tx_offset = TX_T0_W'(t0);
    ctx.tx_beam_offset = TX_DT0_W'(dt0);
    ctx.tx_slope = TX_T1_W'(t1);
    if (!range_step_ok(ctx.range_step)) begin
      $display("ERROR: %s is outside the range-step bound", g.name);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Reference and exact integer models
  // ---------------------------------------------------------------------------

  // Double-precision delay of the programmed grid with the physical probe and transmit
  function automatic real reference_delay(input firing_ctx_t ctx, input physical_t phys,
                                          input int channel, input int beam, input int index);
    real x_e, x_b, r, s, a;
    x_e = (channel - HalfChannels) * phys.pitch;
    x_b = prog_origin(ctx) + beam * prog_spacing(ctx);
    r = (real'(ctx.start_depth) + index) * real'(ctx.range_step) / 256.0;
    s = prog_sin(ctx);
    a = x_e - x_b;
    return phys.t0 + beam * phys.dt0 + index * phys.t1 + $sqrt(r * r - 2.0 * r * a * s + a * a);
  endfunction

  // Q = 2^52 d^2 of the programmed fields, exact
  function automatic wide_t field_square(input firing_ctx_t ctx, input int channel,
                                         input int beam, input int index);
    wide_t n, k, s, span;
    n = wide_t'(ctx.start_depth) + wide_t'(index);
    k = wide_t'(ctx.range_step);
    s = wide_t'(sext(longint'(ctx.sin_theta), SIN_W));
    span = wide_t'(channel - HalfChannels) * wide_t'(ctx.settings.element_pitch) -
        (wide_t'(sext(longint'(ctx.beam_origin), POS_W)) +
         wide_t'(beam) * wide_t'(sext(longint'(ctx.beam_spacing), POS_W))) * (wide_t'(1) <<< 18);
    return ((n * n * k * k) <<< 36) - ((n * k * span * s) <<< 7) + span * span;
  endfunction

  // 2^32 T of the programmed fields
  function automatic wide_t field_transmit(input firing_ctx_t ctx, input int beam,
                                           input int index);
    return (wide_t'(sext(longint'(ctx.tx_offset), TX_T0_W)) <<< 13) +
        ((wide_t'(beam) * wide_t'(sext(longint'(ctx.tx_beam_offset), TX_DT0_W))) <<< 10) +
        wide_t'(index) * wide_t'(sext(longint'(ctx.tx_slope), TX_T1_W));
  endfunction

  // Y <= 16 d < Y + 1 with Y = K - 1/2 - 16 T, through squares: Y 2^29 against sqrt(2^14 Q)
  function automatic bit tap_exact(input wide_t square, input wide_t transmit, input longint tap);
    wide_t low, high, scaled;
    low = (wide_t'(tap) <<< 29) - (wide_t'(1) <<< 28) - (transmit <<< 1);
    high = low + (wide_t'(1) <<< 29);
    scaled = square <<< 14;
    if (high <= 0) return 1'b0;
    if (low > 0 && low * low > scaled) return 1'b0;
    return high * high > scaled;
  endfunction

  function automatic real field_delay(input wide_t square, input wide_t transmit);
    return real'(transmit) / (2.0 ** 32) + $sqrt(real'(square)) / (2.0 ** 26);
  endfunction

  function automatic longint isqrt(input longint value);
    longint root;
    root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  function automatic longint wrap(input wide_t value, input int width);
    wide_t masked;
    masked = value & ((wide_t'(1) <<< width) - 1);
    return longint'(masked);
  endfunction

  // Expected load of one pair, as the Initialization section defines it
  typedef struct {
    longint tap;
    longint term;
    longint pair_term;
    longint element_pos;
  } load_model_t;

  // Centre move m_c = round(16 T1), ties up, and c = 32 T1 - 2 m_c in 2^-27
  function automatic longint field_centre_move(input firing_ctx_t ctx);
    wide_t slope;
    slope = wide_t'(sext(longint'(ctx.tx_slope), TX_T1_W));
    return longint'((slope + (wide_t'(1) <<< 27)) >>> 28);
  endfunction

  function automatic wide_t field_centre_slope(input firing_ctx_t ctx);
    return wide_t'(sext(longint'(ctx.tx_slope), TX_T1_W)) -
        (wide_t'(field_centre_move(ctx)) <<< 28);
  endfunction

  function automatic load_model_t expected_load(input firing_ctx_t ctx, input int channel,
                                                input int beam);
    load_model_t model;
    wide_t square, transmit, y, term, m, pitch, step_sin, channel_term;
    longint root, tap;
    square = field_square(ctx, channel, beam, 0);
    root = isqrt(longint'(square >>> 44));
    transmit = (wide_t'(sext(longint'(ctx.tx_offset), TX_T0_W)) <<< 3) + (wide_t'(1) <<< 17) +
        wide_t'(beam) * wide_t'(sext(longint'(ctx.tx_beam_offset), TX_DT0_W));
    tap = root + longint'(transmit >>> 18);
    y = (wide_t'(tap) <<< 18) - transmit;
    term = (square - ((y * y) <<< 8) + (wide_t'(1) <<< 16)) >>> 17;
    m = wide_t'(channel - HalfChannels);
    pitch = wide_t'(ctx.settings.element_pitch);
    step_sin = wide_t'(ctx.range_step) * wide_t'(sext(longint'(ctx.sin_theta), SIN_W));
    model.tap = wrap(wide_t'(tap), TAP_POS_W);
    model.term = wrap(term, TERM_W);
    channel_term = ((-step_sin * m * pitch) + (wide_t'(1) <<< 12)) >>> 13;
    model.pair_term = wrap(wide_t'(tap) * field_centre_slope(ctx) + (channel_term <<< 3),
                           PAIR_TERM_W);
    model.element_pos = wrap((m * pitch + (wide_t'(1) <<< 17)) >>> 18, POS_W);
    return model;
  endfunction

  // Broadcast update term of step j and beam b, rounded to 2^-24: the first
  // difference of 256 d^2 without its channel part, minus c (16 T(j - 1) + 1/2)
  // and c^2 / 4, in 2^-56 before the rounding
  function automatic longint expected_beam_term(input firing_ctx_t ctx, input int beam,
                                                input int index);
    wide_t k, n, sin_k, origin, slope, value;
    k = wide_t'(ctx.range_step);
    n = wide_t'(ctx.start_depth) + wide_t'(index);
    sin_k = k * wide_t'(sext(longint'(ctx.sin_theta), SIN_W));
    origin = wide_t'(sext(longint'(ctx.beam_origin), POS_W)) +
        wide_t'(beam) * wide_t'(sext(longint'(ctx.beam_spacing), POS_W));
    slope = field_centre_slope(ctx);
    value = ((k * k * (2 * n - 1)) <<< 48) + ((sin_k * origin) <<< 37) -
        ((slope * (field_transmit(ctx, beam, index - 1) + (wide_t'(1) <<< 27))) <<< 1) -
        slope * slope;
    return wrap((value + (wide_t'(1) <<< 31)) >>> 32, BEAM_TERM_W);
  endfunction

  // Apodization terms as the specification defines them
  function automatic void reference_apod(input firing_ctx_t ctx, input int beam, input int index,
                                         output longint centre, output int mant, output int shift);
    longint n, k, c, origin, half, scaled;
    int zeros;
    n = longint'(ctx.start_depth) + index;
    k = longint'(ctx.range_step);
    c = n * k * sext(longint'(ctx.sin_theta), SIN_W);
    origin = sext(longint'(ctx.beam_origin), POS_W) + beam * sext(longint'(ctx.beam_spacing), POS_W);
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

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  physical_t phys_now;

  ubf_slot_tag_t [DELAY_LATENCY-1:0] tag_delay;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_delay <= '0;
    else tag_delay <= {tag_delay[DELAY_LATENCY-2:0], slot_tag};
  end

  // Broadcast slot and step flag of the last LOAD_LAG cycles
  logic [LOAD_LAG-1:0][SLOT_W:0] bcast_history;
  always_ff @(posedge clk) begin
    bcast_history[0] <= {delay_bcast.valid && delay_bcast.step, delay_bcast.slot};
    for (int age = 1; age < LOAD_LAG; age++) bcast_history[age] <= bcast_history[age-1];
  end

  longint unsigned checked = 0;
  longint unsigned within_half = 0;
  longint unsigned off_rounded = 0;
  longint unsigned case_checked = 0;
  longint unsigned loads_checked = 0;
  longint unsigned bcast_checked = 0;
  longint unsigned exact_misses = 0;
  real worst_error = 0.0;
  real worst_field_error = 0.0;
  real case_worst = 0.0;
  real case_field_worst = 0.0;
  int errors = 0;
  int apod_checked = 0;
  // Change of K beside the centre move, per pair from one step to the next
  longint last_tap[Lanes][SLOTS];
  int last_index[Lanes][SLOTS];
  int case_offset_high = 0;
  longint unsigned case_off_rounded = 0;
  int case_offset_low = 0;
  int offset_high = 0;
  int offset_low = 0;
  int case_loads = 0;

  task automatic fail(input string reason);
    errors++;
    if (errors <= 12) $display("ERROR at cycle %0d: %s", cycle, reason);
  endtask

  // Taps
`ifndef DELAY_BENCH_NO_ENGINE
  always @(negedge clk) begin
    if (rst_n) begin
      ubf_slot_tag_t tag;
      tag = tag_delay[DELAY_LATENCY-1];
      for (int lane = 0; lane < Lanes; lane++) begin
        if (tap[lane].valid !== tag.valid) begin
          fail($sformatf("lane %0d tap valid %b, tag valid %b", lane, tap[lane].valid, tag.valid));
        end else if (tag.valid) begin
          int channel, beam, index;
          real expected, actual, error, field_error, exact_delay;
          wide_t square, transmit;
          longint estimate, tap_pos, delta;
          channel = int'(slot_channel(Cfg, lane, 32'(tag.slot)));
          beam = int'(slot_beam(Cfg, 32'(tag.slot)));
          index = int'(tag.index);
          expected = reference_delay(lane_ctx, phys_now, channel, beam, index);
          square = field_square(lane_ctx, channel, beam, index);
          transmit = field_transmit(lane_ctx, beam, index);
          exact_delay = field_delay(square, transmit);

          // The tap position modulo 2^20 as index and phase, unwrapped next to the exact delay
          estimate = longint'($floor(16.0 * exact_delay + 0.5));
          tap_pos = 16 * longint'(16'(tap[lane].index - lane_ctx.capture_index)) +
              longint'(tap[lane].phase);
          delta = sext((tap_pos - estimate) & ((64'd1 << TapW) - 1), TapW);
          tap_pos = estimate + delta;
          actual = real'(tap_pos) / 16.0;

          error = actual - expected;
          if (error < 0.0) error = -error;
          field_error = exact_delay - expected;
          if (field_error < 0.0) field_error = -field_error;
          checked++;
          case_checked++;
          if (last_index[lane][tag.slot] == index - 1) begin
            int offset;
            offset = int'(tap_pos - last_tap[lane][tag.slot] - field_centre_move(lane_ctx));
            if (offset > case_offset_high) case_offset_high = offset;
            if (offset < case_offset_low) case_offset_low = offset;
            if (offset > offset_high) offset_high = offset;
            if (offset < offset_low) offset_low = offset;
          end
          last_tap[lane][tag.slot] = tap_pos;
          last_index[lane][tag.slot] = index;
          if (error <= 1.0 / 32.0) within_half++;
          if (tap_pos != longint'($floor(16.0 * expected + 0.5))) begin
            off_rounded++;
            case_off_rounded++;
          end
          if (error > worst_error) worst_error = error;
          if (error > case_worst) case_worst = error;
          if (field_error > worst_field_error) worst_field_error = field_error;
          if (field_error > case_field_worst) case_field_worst = field_error;
          if (!tap_exact(square, transmit, tap_pos)) begin
            exact_misses++;
            if (exact_misses <= 5) begin
              fail($sformatf(
                   "lane %0d channel %0d beam %0d step %0d: K %0d, exact delay %.6f",
                   lane,
                   channel,
                   beam,
                   index,
                   tap_pos,
                   exact_delay
                   ));
            end
          end
          if (error > 1.0 / 16.0) begin
            fail($sformatf(
                 "lane %0d channel %0d beam %0d step %0d: delay %f, reference %f",
                 lane,
                 channel,
                 beam,
                 index,
                 actual,
                 expected
                 ));
          end
        end
      end
    end
  end

`endif

  // Broadcasts. The slot fields describe the slot of the cycle, and the other
  // fields the slot as many cycles earlier as the engine stage that uses them.
  typedef struct {
    bit     valid;
    int     beam;
    int     index;
    longint base;
    longint fraction;
    longint term;
  } bcast_model_t;

  localparam int BcastAges = FINAL_BASE_LAG + 1;
  bcast_model_t bcast_models[BcastAges];

  always @(negedge clk) begin
    bcast_model_t now;
    now.valid = 1'b0;
    if (rst_n && slot_tag.valid) begin
      wide_t transmit;
      now.valid = 1'b1;
      now.beam = int'(slot_beam(Cfg, 32'(slot_tag.slot)));
      now.index = int'(slot_tag.index);
      transmit = field_transmit(lane_ctx, now.beam, now.index) + (wide_t'(1) <<< 27);
      now.base = wrap(transmit >>> 28, TAP_POS_W);
      now.fraction = wrap(transmit, FRACTION_W);
      now.term = expected_beam_term(lane_ctx, now.beam, now.index);
    end
    for (int age = BcastAges - 1; age > 0; age--) bcast_models[age] = bcast_models[age-1];
    bcast_models[0] = now;
    if (!rst_n) begin
      for (int age = 0; age < BcastAges; age++) bcast_models[age].valid = 1'b0;
    end else begin
      bcast_model_t late;
      late = bcast_models[1];
      if (late.valid) begin
        bcast_checked++;
        if (longint'(delay_bcast.base) != late.base ||
            longint'(delay_bcast.centre_term) !=
            wrap(field_centre_slope(lane_ctx) * wide_t'(field_centre_move(lane_ctx)),
                 CENTRE_TERM_W)) begin
          fail($sformatf("step %0d beam %0d: base %h centre %h, expected %h", late.index,
                         late.beam, delay_bcast.base, delay_bcast.centre_term, late.base));
        end
      end
      late = bcast_models[2];
      if (late.valid && longint'(delay_bcast.beam_term) != late.term) begin
        fail($sformatf("step %0d beam %0d: beam term %h, expected %h", late.index, late.beam,
                       delay_bcast.beam_term, late.term));
      end
      for (int stage = 0; stage < FRACTION_STAGES; stage++) begin
        late = bcast_models[FRACTION_LAG+stage];
        if (late.valid && longint'(delay_bcast.fraction[stage]) != late.fraction) begin
          fail($sformatf("step %0d beam %0d: fraction %0d is %h, expected %h", late.index,
                         late.beam, stage, delay_bcast.fraction[stage], late.fraction));
        end
      end
      late = bcast_models[FINAL_BASE_LAG];
      if (late.valid && longint'(delay_bcast.final_base) != late.base) begin
        fail($sformatf("step %0d beam %0d: final base %h, expected %h", late.index, late.beam,
                       delay_bcast.final_base, late.base));
      end
    end
  end

  // Centre products in flight, by the cycles since their slot tag. The low part
  // leaves one cycle before the high part and the shift.
  typedef struct {
    bit     valid;
    longint product;
    int     shift;
  } apod_expect_t;
  apod_expect_t apod_line[APOD_INDEX_DELAY+1];

  always @(negedge clk) begin
    for (int age = APOD_INDEX_DELAY; age > 0; age--) apod_line[age] = apod_line[age-1];
    apod_line[0] = '{valid: 1'b0, product: 0, shift: 0};

    if (rst_n && apod_line[APOD_INDEX_DELAY-1].valid && apod_bcast.centre_gain_low !=
        APOD_PRODUCT_LOW_W'(apod_line[APOD_INDEX_DELAY-1].product)) begin
      fail("centre product, low part");
    end
    if (rst_n && apod_line[APOD_INDEX_DELAY].valid &&
        ({apod_bcast.centre_gain_high, apod_bcast.gain_shift} !=
         {(APOD_PRODUCT_W - APOD_PRODUCT_LOW_W)'(apod_line[APOD_INDEX_DELAY].product >>> APOD_PRODUCT_LOW_W),
          APOD_GAIN_SHIFT_W'(apod_line[APOD_INDEX_DELAY].shift)})) begin
      fail("centre product, high part or gain shift");
    end

    if (rst_n && slot_tag.valid) begin
      longint centre;
      int mant, shift, beam, index;
      beam = int'(slot_beam(Cfg, 32'(slot_tag.slot)));
      index = int'(slot_tag.index);
      if (delay_bcast.first !== slot_tag.first) fail("broadcast first flag");

      reference_apod(lane_ctx, beam, index, centre, mant, shift);
      apod_checked++;
      if (apod_bcast.gain_mant != mant) begin
        fail($sformatf("step %0d beam %0d: mant %0d, expected %0d", index, beam, apod_bcast.gain_mant, mant));
      end
      apod_line[0] = '{valid: 1'b1, product: centre * mant, shift: shift};
    end
  end

  // Loads: content, slot timing and the initialization window
  logic loads_open = 1'b0;
  always @(negedge clk) begin
    if (rst_n && delay_load.valid) begin
      int channel, beam;
      load_model_t model;
      if (!loads_open) fail("load outside the initialization window");
      if (!init_busy) fail("load after busy_o fell");
      if (!delay_bcast.valid || delay_bcast.slot != 4'(delay_load.slot + LOAD_LAG)) begin
        fail($sformatf("load of slot %0d beside the broadcast of slot %0d", delay_load.slot,
                       delay_bcast.slot));
      end
      if (bcast_history[LOAD_LAG-1][SLOT_W-1:0] != delay_load.slot ||
          bcast_history[LOAD_LAG-1][SLOT_W]) begin
        fail($sformatf("load of slot %0d not after a broadcast of it without a step",
                       delay_load.slot));
      end
      if (!slot_active(Cfg, 32'(delay_load.slot)) || int'(delay_load.lane) >= int'(Lanes)) begin
        fail("load of an idle slot or a missing lane");
      end else begin
        channel = int'(slot_channel(Cfg, 32'(delay_load.lane), 32'(delay_load.slot)));
        beam = int'(slot_beam(Cfg, 32'(delay_load.slot)));
        model = expected_load(init_ctx, channel, beam);
        loads_checked++;
        case_loads++;
        if (longint'(delay_load.tap) != model.tap || longint'(delay_load.term) != model.term ||
            longint'(delay_load.pair_term) != model.pair_term ||
            longint'(delay_load.element_pos) != model.element_pos) begin
          fail($sformatf(
               "load channel %0d beam %0d: K %h h %h P %h pos %h, expected %h %h %h %h",
               channel,
               beam,
               delay_load.tap,
               delay_load.term,
               delay_load.pair_term,
               delay_load.element_pos,
               model.tap,
               model.term,
               model.pair_term,
               model.element_pos
               ));
        end
      end
    end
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
    $display("%-32s reset after %0d loads and %0d taps", name, case_loads, case_checked);
  endtask

  // Start modes 0 to 15 give a one-cycle init_start in that slot of the trigger
  // period T. Modes 16 and 17 hold init_start for the whole period T + 2 or T + 3.
  task automatic run_case(input geometry_t g, input int start_mode);
    firing_ctx_t ctx;
    physical_t phys;
    int unsigned rate;
    int unsigned pacing;
    int issued;
    int lateness;
    make_ctx(g, $urandom_range(0, 65535), ctx, phys);
    rate = int'(g.rate * 32768.0);
    case_checked = 0;
    case_loads = 0;
    case_worst = 0.0;
    case_field_worst = 0.0;
    case_offset_high = 0;
    case_offset_low = 0;
    case_off_rounded = 0;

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

    // Reset when half of the pairs are loaded
    if (g.reset_at < 0) begin
      wait (case_loads >= Pairs / 2);
      @(posedge clk);
      pulse_reset(g.name);
      return;
    end

    // Capture delay plus output lag at the smallest legal value
    for (int period = lateness + 1; period < int'(init_periods(Cfg)); period++) begin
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
        if (case_loads != Pairs) fail($sformatf("%0d loads for %0d pairs", case_loads, Pairs));
        lane_ctx   = ctx;
        phys_now   = phys;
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
    $display("%-36s %5d steps %8d taps, error %.7f before, %.5f after rounding, %0d off it, K - m_c %0d to %0d",
             g.name, g.steps, case_checked, case_field_worst, case_worst, case_off_rounded,
             case_offset_low, case_offset_high);
    if (g.reach != 0 && case_offset_high != g.reach) begin
      fail($sformatf("%s: K moved at most %0d beside m_c, expected %0d", g.name, case_offset_high,
                     g.reach));
    end
  endtask

  function automatic geometry_t geometry(input string name, input real origin, input real spacing,
                                         input real steer_deg, input real range_step,
                                         input int start_depth, input int steps);
    geometry_t g;
    g.name = name;
    g.pitch_mm = 0.3;
    g.sound = 1540.0;
    g.origin = origin;
    g.origin_lsb = 0;
    g.spacing = spacing;
    g.steer_deg = steer_deg;
    g.range_step = range_step;
    g.start_depth = start_depth;
    g.steps = steps;
    g.plane = 1'b0;
    g.tx_deg = 0.0;
    g.focus_mm = 40.0;
    g.tx_lag = 2.5;
    g.slope_sign = 1.0;
    g.rate = 1.0;
    g.slope = 0.25;
    g.min_half = 2.0;
    g.reset_at = 0;
    g.reach = 0;
    return g;
  endfunction

  function automatic geometry_t plane(input string name, input real tx_deg, input real steer_deg,
                                      input real range_step, input int start_depth,
                                      input int steps);
    geometry_t g;
    g = geometry(name, -2.0, 0.5, steer_deg, range_step, start_depth, steps);
    g.plane = 1'b1;
    g.tx_deg = tx_deg;
    g.tx_lag = -3.25;
    return g;
  endfunction

  initial begin
    geometry_t g;
    real spread;
    int short_line;
    void'($urandom(32'h5eed_0002));
    spread = 1.0 / Beams;
    short_line = (LongLine < 400) ? LongLine : 400;

    // Focused lines
    cases.push_back(geometry("focused n0 0", -spread * (Beams - 1) / 2.0, spread, 0.0, 0.5, 0,
                             short_line));
    cases.push_back(geometry("focused n0 40 pitch 0.2", 3.3, spread, 0.0, 0.5, 40, short_line));
    cases[$].pitch_mm = 0.2;
    cases.push_back(geometry("focused n0 3000 c 1480", -9.7, spread, 0.0, 0.5, 3000, short_line));
    cases[$].sound = 1480.0;
    // Deepest line a descriptor allows (n0 + N = 16384) at the widest range step
    g = geometry("largest depth dr max", 1.1, spread, 0.0, 0.75, 16384 - short_line, short_line);
    g.slope_sign = 0.94;
    cases.push_back(g);
    // Transmit slope of zero, and falling with depth
    g = geometry("T1 zero", -0.4, spread, 10.0, 0.5, 200, short_line);
    g.slope_sign = 0.0;
    cases.push_back(g);
    g = geometry("T1 negative", 0.9, spread, -5.0, 0.625, 1500, short_line);
    g.slope_sign = -0.8;
    cases.push_back(g);
    // Receive steering
    cases.push_back(geometry("steered +20", -6.0, spread, 20.0, 0.75, 100, short_line));
    cases.push_back(geometry("steered -20", 6.0, spread, -20.0, 0.75, 600, short_line));
    cases.push_back(geometry("steered +45 dr 3/4", -20.0, spread, 45.0, 0.75, 50, short_line));
    cases.push_back(geometry("steered -45 dr 1/256", 20.0, 1.5 * spread, -45.0, 1.0 / 256.0, 2,
                             short_line));
    // Plane waves with matched range step and step rate
    g = plane("plane 0", 0.0, 0.0, 0.75, 0, short_line);
    cases.push_back(g);
    g = plane("plane +30", 30.0, 0.0, 0.54, 64, LongLine);
    g.rate = 1.0 / (0.54 * (1.0 + $cos(Pi / 6.0)));
    cases.push_back(g);
    g = plane("plane +30 dr 3/4", 30.0, 0.0, 0.75, 0, LongLine);
    g.rate = 1.0 / (0.75 * (1.0 + $cos(Pi / 6.0)));
    cases.push_back(g);
    g = plane("plane -30 steer -20", -30.0, -20.0, 0.55, 2000, short_line);
    g.rate = 0.95;
    cases.push_back(g);
    g = plane("plane +45", 45.0, 0.0, 0.6, 10, short_line);
    g.rate = 1.0 / (0.6 * (1.0 + $cos(Pi / 4.0)));
    cases.push_back(g);
    g = plane("plane -45 steer +45", -45.0, 45.0, 0.5, 300, short_line);
    g.rate = 0.5;
    cases.push_back(g);
    // Transmit slope near the ends of its range, which the search no longer bounds
    g = plane("slope +1.875 dr 3/4", 0.0, 0.0, 0.75, 500, short_line);
    g.slope_sign = 2.5;
    g.tx_lag = -40.0;
    cases.push_back(g);
    g = plane("slope -1.875 dr 3/4", 0.0, 0.0, 0.75, 8000, short_line);
    g.slope_sign = -2.5;
    g.tx_lag = 200.0;
    cases.push_back(g);
    // Skin line: beams on elements (pitch 7.3125 samples), and a few LSBs beside them
    // (plane wave at 0 degrees without lag, so K = 0, Y = -1/2 and h = -1/4 at step 0)
    g = geometry("beams on elements n0 0", -1.0, 1.0, 0.0, 0.5, 0, short_line);
    g.pitch_mm = 7.3125 * 1540.0 / SampleRate * 1.0e3;
    g.plane = 1'b1;
    g.tx_lag = 0.0;
    cases.push_back(g);
    g.name = "beams 3 LSB beside elements";
    g.origin_lsb = 3;
    cases.push_back(g);
    g.name = "beams 2 LSB beside, 45 deg, dr 1/256";
    g.origin_lsb = -2;
    g.steer_deg = 45.0;
    g.range_step = 1.0 / 256.0;
    cases.push_back(g);
    // Range step at its bound with a beam on an element from depth 0, where d
    // grows by the whole range step; then 16 T1 just below a rounding tie, so that
    // K moves 13 beside m_c, the most the bound allows
    g = geometry("dr 3/4 beside the focal point", -1.0, 1.0, 0.0, 0.75, 0, short_line);
    g.pitch_mm = 7.3125 * 1540.0 / SampleRate * 1.0e3;
    g.plane = 1'b1;
    g.tx_lag = 0.0;
    cases.push_back(g);
    g.name = "largest offset from m_c";
    g.slope_sign = 0.4873 / 16.0 / 0.75;
    g.reach = 13;
    cases.push_back(g);
    // Resets during initialization and in the middle of a line, each followed by a clean line
    g = geometry("reset in initialization", 0.0, spread, 10.0, 0.5, 300, 100);
    g.reset_at = -1;
    cases.push_back(g);
    cases.push_back(geometry("after reset", 2.0, spread, -15.0, 0.5, 20, 150));
    g = geometry("reset in a line", -1.0, spread, 25.0, 0.75, 100, 200);
    g.reset_at = 60;
    g.rate = 0.8;
    cases.push_back(g);
    cases.push_back(geometry("after reset again", 0.5, spread, 5.0, 0.5, 0, 150));
    // Idle periods between steps
    g = geometry("paced S 0.3", 0.7, spread, -10.0, 0.75, 800, 150);
    g.rate = 0.3;
    cases.push_back(g);
    // Random lines on a fixed seed
    for (int index = 0; index < 3; index++) begin
      g = geometry($sformatf("random %0d", index), real'($urandom_range(0, 400)) / 10.0 - 20.0,
                   real'($urandom_range(0, 16)) / 16.0 - 0.5, real'($urandom_range(0, 90)) - 45.0,
                   real'($urandom_range(26, 256)) / 256.0, $urandom_range(0, 16000), 200);
      g.plane = 1'($urandom_range(0, 1));
      g.tx_deg = real'($urandom_range(0, 60)) - 30.0;
      g.tx_lag = real'($urandom_range(0, 400)) / 10.0 - 20.0;
      g.rate = real'($urandom_range(16384, 32768)) / 32768.0;
      g.slope = real'($urandom_range(1000, 40000)) / 65536.0;
      g.min_half = real'($urandom_range(0, 400)) / 16.0;
      cases.push_back(g);
    end

    foreach (last_index[lane, slot]) last_index[lane][slot] = -2;
    step = '0;
    init_ctx = '0;
    lane_ctx = '0;
    repeat (5) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (40) @(posedge clk);

    for (int index = 0; index < cases.size(); index++) begin
      run_case(cases[index], index % 3 == 2 ? 16 + (index / 3) % 2 : (index * 7) % 16);
    end

    $display("%0d taps compared, %0d loads and %0d broadcasts checked", checked, loads_checked,
             bcast_checked);
    $display("largest error %.7f sample before and %.5f after the 1/16 rounding", worst_field_error,
             worst_error);
    $display("%.4f %% within 1/32, %.4f %% differ from the rounded reference, %0d inexact K",
             100.0 * real'(within_half) / real'(checked), 100.0 * real'(off_rounded) / real'(checked),
             exact_misses);
    if (checked == 0) fail("no tap compared");
    if (exact_misses != 0) fail($sformatf("%0d tap positions differ from the exact K", exact_misses));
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

  // Watchdog well beyond the periods the cases need
  initial begin
    longint limit;
    #1;
    limit = 0;
    for (int index = 0; index < cases.size(); index++) begin
      limit += 16 * (longint'(init_periods(Cfg)) + 8 +
                     longint'(real'(cases[index].steps) / cases[index].rate) + 2);
    end
    limit = 2 * limit + 100000;
    #(2 * limit);
    $display("TEST FAILED: watchdog after %0d cycles", limit);
    $fatal(1);
  end

endmodule
