// Register map, descriptor packing and result helpers for the top-level testbench.
package tb_top_pkg;
  import ubf_pkg::*;

  // Register addresses
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_CONFIG = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h010;
  localparam logic [15:0] REG_STATE = 16'h014;
  localparam logic [15:0] REG_TRIGGER_OVERRUN_COUNT = 16'h018;
  localparam logic [15:0] REG_TRIGGER_DISABLED_COUNT = 16'h01C;
  localparam logic [15:0] REG_DESCRIPTOR_ERROR_COUNT = 16'h020;
  localparam logic [15:0] REG_WINDOW_ERROR_COUNT = 16'h024;
  localparam logic [15:0] REG_OVERFLOW_COUNT = 16'h028;
  localparam logic [15:0] REG_LAST_FIRING = 16'h02C;
  localparam logic [15:0] REG_WRITE_ERROR_ADDR = 16'h030;
  localparam logic [15:0] REG_WRITE_ERROR_FIRING = 16'h034;
  localparam logic [15:0] REG_READ_ERROR_ADDR = 16'h038;
  localparam logic [15:0] REG_READ_ERROR_FIRING = 16'h03C;
  localparam logic [15:0] REG_OUTPUT_BASE = 16'h040;
  localparam logic [15:0] REG_OUTPUT_STRIDE = 16'h044;
  localparam logic [15:0] REG_OUTPUT_MODE = 16'h048;
  localparam logic [15:0] REG_NCO_STEP = 16'h04C;
  localparam logic [15:0] REG_ELEMENT_PITCH = 16'h050;
  localparam logic [15:0] REG_APERTURE_SLOPE = 16'h054;
  localparam logic [15:0] REG_APERTURE_MIN = 16'h058;
  localparam logic [15:0] REG_DC_CONTROL = 16'h05C;
  localparam logic [15:0] REG_DEAD_MASK0 = 16'h060;
  localparam logic [15:0] REG_FILTER_COEF0 = 16'h080;
  localparam logic [15:0] REG_ALIGN_ERROR0 = 16'h0C0;
  localparam logic [15:0] REG_DOPPLER_BASE = 16'h0E8;
  localparam logic [15:0] REG_DOPPLER_TAPS = 16'h0EC;
  localparam logic [15:0] REG_DOPPLER_COEF0 = 16'h0F0;
  localparam logic [15:0] REG_WINDOW0 = 16'h100;
  localparam logic [15:0] REG_SATURATION_COUNT0 = 16'h200;
  localparam logic [15:0] REG_DESCRIPTOR0 = 16'h8000;

  localparam logic [31:0] ID_VALUE = 32'h5542_4601;

  // CTRL, STATUS and STATE bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SHADOW_COMMIT = 1;

  localparam int unsigned ST_TRIGGER_OVERRUN = 0;
  localparam int unsigned ST_TRIGGER_DISABLED = 1;
  localparam int unsigned ST_DESCRIPTOR_ERROR = 2;
  localparam int unsigned ST_CONTEXT_FULL = 3;
  localparam int unsigned ST_WINDOW_ERROR = 4;
  localparam int unsigned ST_ALIGN_ERROR = 5;
  localparam int unsigned ST_OVERFLOW = 6;
  localparam int unsigned ST_WRITE_ERROR = 7;
  localparam int unsigned ST_READ_ERROR = 8;
  localparam int unsigned ST_ANGLE_SEQUENCE = 9;
  localparam int unsigned ST_LINE_DONE = 10;
  localparam int unsigned ST_ENSEMBLE_SEQUENCE = 11;
  localparam logic [31:0] STATUS_ALL = 32'h0000_0FFF;

  localparam int unsigned STATE_IDLE = 0;
  localparam int unsigned STATE_FIRING = 1;
  localparam int unsigned STATE_TIMEBASE_RUNNING = 2;
  localparam int unsigned STATE_COMMIT_PENDING = 3;

  // Header flags, word 2
  localparam int unsigned HF_OVERFLOW = 0;
  localparam int unsigned HF_WRITE_ERROR = 1;
  localparam int unsigned HF_READ_ERROR = 2;
  localparam int unsigned HF_WINDOW_ERROR = 3;
  localparam int unsigned HF_ANGLE_SEQUENCE = 4;
  localparam int unsigned HF_SATURATED = 5;

  // A burst that the memory model answered: its response cycle and, for a write, the
  // cycles of its first and last W handshake
  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    logic [1:0]            resp;
    longint unsigned       cycle;
    longint unsigned       first_beat;
    longint unsigned       last_beat;
  } axi_done_t;

  localparam int unsigned CYCLES_PER_PERIOD = SLOTS;
  localparam real CLK_HZ = 600.0e6;

  function automatic logic [15:0] descriptor_address(input int unsigned index,
                                                     input int unsigned word);
    return 16'(REG_DESCRIPTOR0 + 32 * index + 4 * word);
  endfunction

  function automatic logic [31:0] descriptor_word(input ubf_desc_t desc, input int unsigned word);
    logic [DESC_W-1:0] flat;
    flat = desc;
    return flat[32*word+:32];
  endfunction

  // A plain descriptor for the directed tests: every element at the beam
  // origin (pitch 0 is set separately), so the delay is the range plus the
  // transmit term. The largest legal range step (3/4) and a transmit slope of
  // 1/4 move the delay by one sample per step, in step with the ring.
  function automatic ubf_desc_t plain_descriptor(
      input int unsigned line_slot, input int unsigned start_depth, input int unsigned sample_count,
      input int unsigned capture_delay, input int unsigned output_lag);
    ubf_desc_t desc;
    desc = '0;
    desc.line_slot = LINE_SLOT_W'(line_slot);
    desc.start_depth = DEPTH_W'(start_depth);
    desc.sample_count = COUNT_W'(sample_count);
    desc.capture_delay = WAIT_W'(capture_delay);
    desc.output_lag = WAIT_W'(output_lag);
    desc.step_rate = RATE_W'(RATE_ONE);
    desc.range_step = RANGE_STEP_W'(3 << (RANGE_STEP_FRAC - 2));
    {desc.tx_slope_high, desc.tx_slope_low} = TX_T1_W'(1) << (TX_T1_FRAC - 2);
    return desc;
  endfunction

  // Output samples per beam: one per step in RF mode, one per 2**decimation in IQ mode.
  function automatic int unsigned line_outputs(input int unsigned sample_count, input bit rf_mode,
                                               input int unsigned decimation);
    if (rf_mode) return sample_count;
    return (sample_count + (1 << decimation) - 1) >> decimation;
  endfunction

  function automatic int unsigned line_beats(input int unsigned sample_count, input bit rf_mode,
                                             input int unsigned decimation,
                                             input int unsigned beams);
    int unsigned bytes;
    bytes = line_outputs(sample_count, rf_mode, decimation) * beams * (rf_mode ? 2 : 4);
    return (bytes + AXI_BEAT_BYTES - 1) / AXI_BEAT_BYTES;
  endfunction

  function automatic void fail(input string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, "%s", reason);
  endfunction

endpackage
