// Formats and timing shared by the beam geometry, the delay initialization and the delay engines.
package ubf_delay_pkg;

  // Receive distance D = round(2^DIST_FRAC * d). Q = 2^28 * d^2 is an exact integer
  // because sin_theta has 12 fraction bits and positions and range 8.
  localparam int unsigned DIST_FRAC = 14;
  localparam int unsigned DIST_W = 30;  // unsigned, d < 65536 samples
  localparam int unsigned SQUARE_W = 60;  // Q, unsigned

  // Midpoint term g = Q - D^2 + D - 1 as stored between updates
  localparam int unsigned TERM_W = 33;
  // First difference of Q and its per-beam and per-channel parts
  localparam int unsigned DIFF_W = 48;
  localparam int unsigned CHANNEL_TERM_W = 44;

  // Search moves of 2^14 down to 1, so |delta D| <= 2^15 - 1
  localparam int unsigned SEARCH_STEPS = 15;
  localparam int unsigned DIST_LOW_W = 16;  // candidates reach zero only when D < 2^16

  // Transmit term, signed Q20.16 samples
  localparam int unsigned TX_W = 36;

  // Broadcast slot s of the step issued in period p leaves the beam geometry in
  // the cycle where time slot (s + BCAST_SLOT_OFFSET) mod 16 of period p + 1 runs.
  localparam int unsigned BCAST_SLOT_OFFSET = 8;

  // Cycles from a slot's broadcast to the tap position of its pair
  localparam int unsigned DELAY_LATENCY = 4;

  // Cycles from the issue of a pair in the initialization unit to its load
  localparam int unsigned INIT_LATENCY = 37;
  // Cycles from init_start to the first possible issue
  localparam int unsigned INIT_SETUP = 6;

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

  // Per-slot terms broadcast to every delay engine
  typedef struct packed {
    logic                       valid;
    logic                       step;
    logic                       active;
    logic [ubf_pkg::SLOT_W-1:0] slot;
    logic [DIFF_W-1:0]          beam_term;
    logic [TX_W-1:0]            tx_term;
  } delay_bcast_t;

  // State of one pair at the start depth, from the initialization unit
  typedef struct packed {
    logic                       valid;
    logic [6:0]                 lane;
    logic [ubf_pkg::SLOT_W-1:0] slot;
    logic [DIST_W-1:0]          distance;
    logic [TERM_W-1:0]          term;
    logic [CHANNEL_TERM_W-1:0]  channel_term;
  } delay_load_t;

endpackage
