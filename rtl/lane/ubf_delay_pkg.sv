// Formats and timing shared by the beam geometry, the delay initialization and the delay engines.
package ubf_delay_pkg;

  // Tap position K in 1/16 sample, modulo 2^21
  localparam int unsigned TAP_POS_W = 21;

  // Transmit term 16 T in 1/16 sample, exact: tx16 = 2^32 T, modulo 2^49
  localparam int unsigned TX16_W = 49;
  localparam int unsigned TX16_FRAC = 28;

  // Midpoint variable h in (1/16 sample)^2, taken modulo 2^28
  localparam int unsigned TERM_W = 55;
  localparam int unsigned TERM_FRAC = 27;

  // Pair term R = T1 K in 1/16 sample, exact, taken modulo 2^23
  localparam int unsigned PRODUCT_W = 55;
  localparam int unsigned PRODUCT_FRAC = 32;

  // Step increments of h, rounded to 2^-24, the beam term modulo 2^28
  localparam int unsigned CHANNEL_TERM_W = 45;
  localparam int unsigned CHANNEL_TERM_FRAC = 24;
  localparam int unsigned BEAM_TERM_W = 52;
  localparam int unsigned BEAM_TERM_FRAC = 24;

  // Search moves per step, +-2^(SEARCH_MOVES-1) down to +-1
  localparam int unsigned SEARCH_MOVES = 6;

  // Broadcast slot s of the step issued in period p leaves the beam geometry in
  // the cycle where time slot (s + BCAST_SLOT_OFFSET) mod 16 of period p + 1 runs.
  localparam int unsigned BCAST_SLOT_OFFSET = 8;

  // Cycles from a slot's broadcast to the tap position of its pair
  localparam int unsigned DELAY_LATENCY = 9;

  // A load for slot s is taken in the cycle LOAD_LAG cycles after a broadcast of
  // slot s in a period without a step, which is the cycle that broadcasts slot
  // (s + LOAD_LAG) mod 16.
  localparam int unsigned LOAD_LAG = 11;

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

  // One step moves K by less than 16 (dr + |T1|) + 2 including the engine's own
  // rounding, and the search reaches 2^SEARCH_MOVES - 1 either way, so the
  // descriptor must keep 16 (dr + |T1|) <= 2^SEARCH_MOVES - 2. The sum is formed
  // in units of 2^-32 sample.
  function automatic bit search_bound_ok(input logic [ubf_pkg::RANGE_STEP_W-1:0] range_step,
                                         input logic [ubf_pkg::TX_T1_W-1:0] tx_slope);
    logic [ubf_pkg::TX_T1_W-1:0] slope_abs;
    logic [ubf_pkg::TX_T1_W+1:0] total;
    slope_abs = tx_slope[ubf_pkg::TX_T1_W-1] ? -tx_slope : tx_slope;
    total = (ubf_pkg::TX_T1_W + 2)'(range_step) << (ubf_pkg::TX_T1_FRAC - ubf_pkg::RANGE_STEP_FRAC);
    total = total + (ubf_pkg::TX_T1_W + 2)'(slope_abs);
    return total <= ((ubf_pkg::TX_T1_W + 2)'((1 << SEARCH_MOVES) - 2) << (ubf_pkg::TX_T1_FRAC - 4));
  endfunction

  // Per-slot terms broadcast to every delay engine
  typedef struct packed {
    logic                       valid;
    logic                       step;
    logic                       first;
    logic                       active;
    logic [ubf_pkg::SLOT_W-1:0] slot;
    logic [TX16_W-1:0]          tx16;
    logic [BEAM_TERM_W-1:0]     beam_term;
  } delay_bcast_t;

  // State of one pair at the start depth, from the initialization unit
  typedef struct packed {
    logic                       valid;
    logic [6:0]                 lane;
    logic [ubf_pkg::SLOT_W-1:0] slot;
    logic [TAP_POS_W-1:0]       tap;
    logic [TERM_W-1:0]          term;
    logic [PRODUCT_W-1:0]       product;
    logic [CHANNEL_TERM_W-1:0]  channel_term;
    logic [ubf_pkg::POS_W-1:0]  element_pos;
  } delay_load_t;

endpackage
