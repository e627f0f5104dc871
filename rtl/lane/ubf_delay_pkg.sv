// Formats and timing shared by the beam geometry, the delay initialization and the delay engines.
package ubf_delay_pkg;

  // Tap position K in 1/16 sample, modulo 2^21
  localparam int unsigned TAP_POS_W = 21;

  // Transmit walk 2^32 T + 2^27 of the beam geometry, that is 16 T + 1/2 in 1/16
  // sample with 28 fraction bits, modulo 2^49
  localparam int unsigned TX16_W = 49;
  localparam int unsigned TX16_FRAC = 28;

  // Midpoint variable h in (1/16 sample)^2, taken modulo 2^55
  localparam int unsigned TERM_W = 55;
  localparam int unsigned TERM_FRAC = 27;

  // Pair term P = c K + D_e on the grid of h, exact; its true value fits 50 bits
  localparam int unsigned PAIR_TERM_W = 50;

  // Per-step broadcast increment of h, rounded to 2^-24, modulo 2^52
  localparam int unsigned BEAM_TERM_W = 52;
  localparam int unsigned BEAM_TERM_FRAC = 24;

  // Per-channel part of the step increment, rounded to 2^-24
  localparam int unsigned CHANNEL_TERM_FRAC = 24;

  // c m_c on the grid of h, exact: c is below 1 and m_c at most 32 in magnitude
  localparam int unsigned CENTRE_TERM_W = 34;

  // c = 32 T1 - 2 m_c on the grid of h
  localparam int unsigned CENTRE_SLOPE_W = 28;
  // m_c = round(16 T1)
  localparam int unsigned CENTRE_MOVE_W = 7;

  // Fraction of 16 T + 1/2, common to every pair of a beam
  localparam int unsigned FRACTION_W = 28;

  // Search moves per step, +-2^(SEARCH_MOVES-1) down to +-1, then the correction.
  // The search reaches offsets from -2^SEARCH_MOVES to 2^SEARCH_MOVES - 1.
  localparam int unsigned SEARCH_MOVES = 4;
  localparam int unsigned OFFSET_W = SEARCH_MOVES + 1;

  // Largest range step a descriptor may carry, dr = 3/4
  localparam int unsigned RANGE_STEP_MAX = 3 << (ubf_pkg::RANGE_STEP_FRAC - 2);

  // Largest abs(sin(theta)) a descriptor may carry, 4088 / 4096 = 0.998
  localparam int unsigned SIN_THETA_MAX = 4088;

  // Broadcast slot s of the step issued in period p leaves the beam geometry in
  // the cycle where time slot (s + BCAST_SLOT_OFFSET) mod 16 of period p + 1 runs.
  localparam int unsigned BCAST_SLOT_OFFSET = 8;

  // Cycles from a slot's broadcast to the tap position of its pair
  localparam int unsigned DELAY_LATENCY = SEARCH_MOVES + 5;

  // A load for slot s is taken in the cycle after a broadcast of slot s in a
  // period without a step, in place of the state read for it.
  localparam int unsigned LOAD_LAG = 1;

  // Broadcast fields follow the slot by the cycle of the engine that uses them
  localparam int unsigned FRACTION_STAGES = SEARCH_MOVES + 1;
  localparam int unsigned FRACTION_LAG = 3;
  localparam int unsigned FINAL_BASE_LAG = SEARCH_MOVES + 3;

  // Cycles from the issue of a pair in the initialization unit to its load
  localparam int unsigned INIT_LATENCY = 26;
  // Cycles from init_start to the first possible issue
  localparam int unsigned INIT_SETUP = 21;

  // Smallest legal capture delay plus output lag, in sample periods. The count
  // allows the rising edge of init_start as late as the first cycle of period
  // T + 3 after the trigger period T, up to one period of issue alignment and
  // every pair, and it ends with busy_o low before step 0's period begins.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the lane count of the configuration matters here.
  function automatic int unsigned init_periods(input ubf_pkg::ubf_cfg_t cfg);
    /* verilator lint_on UNUSEDSIGNAL */
    int unsigned cycles;
    cycles = 3 * ubf_pkg::SLOTS + INIT_SETUP + ubf_pkg::SLOTS + ubf_pkg::SLOTS * cfg.lanes +
        INIT_LATENCY + 1;
    return (cycles + ubf_pkg::SLOTS - 1) / ubf_pkg::SLOTS;
  endfunction

  // A step moves K by less than 16 dr + 3/2 beside the centre move, so with
  // dr <= 3/4 every step stays inside the reach of the search.
  function automatic bit range_step_ok(input logic [ubf_pkg::RANGE_STEP_W-1:0] range_step);
    return range_step <= ubf_pkg::RANGE_STEP_W'(RANGE_STEP_MAX);
  endfunction

  // The error budget needs cos(theta) of about 1/16 or more. Nearer endfire d
  // reaches 0 along the line, and past abs(sin(theta)) = 1 d^2 goes negative and
  // the initialization wraps.
  function automatic bit sin_theta_ok(input logic [ubf_pkg::SIN_W-1:0] sin_theta);
    logic signed [ubf_pkg::SIN_W-1:0] value;
    logic signed [ubf_pkg::SIN_W-1:0] limit;
    value = signed'(sin_theta);
    limit = ubf_pkg::SIN_W'(SIN_THETA_MAX);
    return value >= -limit && value <= limit;
  endfunction

  // The centre move m_c = round(16 T1), ties up, and c = 32 T1 - 2 m_c in 2^-27.
  // With T1 in 2^-32, c is the low 28 bits of T1 taken as a signed number.
  /* verilator lint_off UNUSEDSIGNAL */
  // The integer bits of T1 only set m_c.
  function automatic logic signed [CENTRE_SLOPE_W-1:0] centre_slope(
      input logic [ubf_pkg::TX_T1_W-1:0] tx_slope);
    /* verilator lint_on UNUSEDSIGNAL */
    return signed'(tx_slope[CENTRE_SLOPE_W-1:0]);
  endfunction

  function automatic logic signed [CENTRE_MOVE_W-1:0] centre_move(
      input logic [ubf_pkg::TX_T1_W-1:0] tx_slope);
    return CENTRE_MOVE_W'(signed'(tx_slope[ubf_pkg::TX_T1_W-1:CENTRE_SLOPE_W])) +
        CENTRE_MOVE_W'(tx_slope[CENTRE_SLOPE_W-1]);
  endfunction

  // Per-slot terms broadcast to every delay engine. The slot fields describe
  // the slot of this cycle, and the others the slot broadcast as many cycles
  // earlier as the engine stage that uses them.
  typedef struct packed {
    logic                                           valid;
    logic                                           step;
    logic                                           first;
    logic                                           active;
    logic [ubf_pkg::SLOT_W-1:0]                     slot;
    // one cycle late
    logic [TAP_POS_W-1:0]                           base;
    // two cycles late
    logic [BEAM_TERM_W-1:0]                         beam_term;
    // the same for every slot of a firing
    logic [CENTRE_TERM_W-1:0]                       centre_term;
    // FRACTION_LAG to FRACTION_LAG + SEARCH_MOVES cycles late, one entry per stage
    logic [FRACTION_STAGES-1:0][FRACTION_W-1:0]     fraction;
    // FINAL_BASE_LAG cycles late
    logic [TAP_POS_W-1:0]                           final_base;
  } delay_bcast_t;

  // State of one pair at the start depth, from the initialization unit
  typedef struct packed {
    logic                       valid;
    logic [6:0]                 lane;
    logic [ubf_pkg::SLOT_W-1:0] slot;
    logic [TAP_POS_W-1:0]       tap;
    logic [TERM_W-1:0]          term;
    logic [PAIR_TERM_W-1:0]     pair_term;
    logic [ubf_pkg::POS_W-1:0]  element_pos;
  } delay_load_t;

endpackage
