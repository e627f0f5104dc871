// Types passed between the beam geometry, the delay initialization and the delay engines.
package ubf_delay_pkg;

  // Cycles from a slot's broadcast to the tap position of its pair
  localparam int unsigned DELAY_LATENCY = 4;

  // Smallest legal capture delay plus output lag, in sample periods
  function automatic int unsigned init_periods(input ubf_pkg::ubf_cfg_t cfg);
    return cfg.lanes * ubf_pkg::SLOTS / ubf_pkg::SLOTS + 16;
  endfunction

  // Per-slot terms broadcast to every delay engine
  typedef struct packed {
    logic        valid;
    logic        step;
    logic [63:0] beam_term;
  } delay_bcast_t;

  // State of one pair written by the initialization unit
  typedef struct packed {
    logic        valid;
    logic [6:0]  lane;
    logic [3:0]  slot;
    logic [63:0] state;
  } delay_load_t;

endpackage
