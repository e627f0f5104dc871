// Unau-BF build configuration, bus structs and the types passed between units.
package ubf_pkg;

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned channels;
    int unsigned beams;
    int unsigned lanes;
    int unsigned ring_depth;
    int unsigned descriptors;
    int unsigned fifo_beats;
    // Longest write burst of a capture line, in beats (at most 256)
    int unsigned capture_burst_beats;
    // Write bursts outstanding at the AXI master (AW issued, B not yet taken)
    int unsigned write_bursts;
  } ubf_cfg_t;

  localparam ubf_cfg_t UBF_LARGE = '{
      channels: 128,
      beams: 8,
      lanes: 64,
      ring_depth: 512,
      descriptors: 1024,
      fifo_beats: 768,
      capture_burst_beats: 256,
      write_bursts: 16
  };

  localparam ubf_cfg_t UBF_SMALL = '{
      channels: 64,
      beams: 4,
      lanes: 16,
      ring_depth: 512,
      descriptors: 1024,
      fifo_beats: 768,
      capture_burst_beats: 256,
      write_bursts: 16
  };

  // Sixteen slots are kept so the delay loop is the shipped one; 12 slots idle.
  localparam ubf_cfg_t UBF_PROOF = '{
      channels: 4,
      beams: 2,
      lanes: 2,
      ring_depth: 32,
      descriptors: 4,
      fifo_beats: 32,
      capture_burst_beats: 4,
      write_bursts: 2
  };

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned PHASE_W = 4;
  // Absolute sample index, compared modulo 2**SAMPLE_INDEX_W.
  localparam int unsigned SAMPLE_INDEX_W = 16;
  localparam int unsigned FIRING_INDEX_W = 10;

  // Geometry formats (distances in sample units c / fs)
  localparam int unsigned POS_W = 20;  // signed Q11.8
  localparam int unsigned POS_FRAC = 8;
  localparam int unsigned PITCH_W = 30;  // unsigned Q4.26
  localparam int unsigned PITCH_FRAC = 26;
  localparam int unsigned SIN_W = 14;  // signed Q1.12
  localparam int unsigned SIN_FRAC = 12;
  localparam int unsigned RANGE_STEP_W = 9;  // unsigned Q1.8
  localparam int unsigned RANGE_STEP_FRAC = 8;
  // Transmit terms, sized from the error budget of the Delay generator specification
  localparam int unsigned TX_T0_W = 33;  // signed Q13.19
  localparam int unsigned TX_T0_FRAC = 19;
  localparam int unsigned TX_DT0_W = 29;  // signed Q6.22
  localparam int unsigned TX_DT0_FRAC = 22;
  localparam int unsigned TX_T1_W = 34;  // signed Q1.32
  localparam int unsigned TX_T1_FRAC = 32;
  localparam int unsigned DEPTH_W = 14;
  localparam int unsigned DEPTH_MAX = 1 << DEPTH_W;
  localparam int unsigned COUNT_W = 15;
  localparam int unsigned WAIT_W = 16;
  localparam int unsigned RATE_W = 16;  // unsigned Q1.15
  localparam int unsigned RATE_ONE = 1 << (RATE_W - 1);
  localparam int unsigned ANGLE_W = 4;
  localparam int unsigned LINE_SLOT_W = 10;
  localparam int unsigned FRAME_W = 16;

  // Apodization formats
  localparam int unsigned WINDOW_ENTRIES = 64;
  localparam int unsigned WINDOW_INDEX_W = 6;
  localparam int unsigned WEIGHT_W = 16;  // unsigned Q1.15, register format
  localparam int unsigned LANE_WEIGHT_W = 11;  // unsigned Q1.10, as the lanes apply it
  localparam int unsigned LANE_WEIGHT_FRAC = 10;
  // Window words carried to the lanes, four weights each
  localparam int unsigned WINDOW_WORD_WEIGHTS = 4;
  localparam int unsigned WINDOW_WORDS = WINDOW_ENTRIES / WINDOW_WORD_WEIGHTS;
  localparam int unsigned WINDOW_WORD_INDEX_W = 4;
  localparam int unsigned APERTURE_SLOPE_W = 16;  // unsigned Q0.16, 1 / (2 F#)
  localparam int unsigned APERTURE_MIN_W = 16;  // unsigned Q12.4
  localparam int unsigned APOD_GAIN_MANT_W = 12;  // unsigned Q1.11, normalized
  localparam int unsigned APOD_GAIN_SHIFT_W = 5;
  // Element or centre position times gain_mant, signed, exact
  localparam int unsigned APOD_PRODUCT_W = POS_W + APOD_GAIN_MANT_W;
  localparam int unsigned APOD_PRODUCT_LOW_W = 16;
  // Cycles from a slot tag to the high part of its centre product and its gain shift
  localparam int unsigned APOD_INDEX_DELAY = 8;

  // Datapath widths
  localparam int unsigned LANE_OUT_W = 18;  // signed, 4 fraction bits below the sample LSB
  localparam int unsigned OUT_SAMPLE_W = 16;
  localparam int unsigned FILTER_TAPS = 16;
  localparam int unsigned FILTER_COEFS = FILTER_TAPS / 2;
  localparam int unsigned FILTER_COEF_W = 16;  // signed Q1.15
  localparam int unsigned NCO_W = 32;
  localparam int unsigned GAIN_SHIFT_W = 4;
  localparam int unsigned DECIM_W = 2;  // log2 of the decimation factor

  localparam int unsigned MAX_CHANNELS = 128;
  // Dead-mask bits that travel with each window word
  localparam int unsigned WINDOW_DEAD_W = MAX_CHANNELS / WINDOW_WORDS;
  localparam int unsigned SAT_COUNT_W = 16;
  localparam int unsigned DC_SHIFT_W = 4;

  // Ingress test pattern
  localparam int unsigned TEST_MODE_W = 3;
  localparam int unsigned TEST_INTERVAL_W = 16;

  typedef enum logic [TEST_MODE_W-1:0] {
    TEST_AFE      = 3'd0,
    TEST_CONSTANT = 3'd1,
    TEST_RAMP     = 3'd2,
    TEST_PRBS     = 3'd3,
    TEST_IMPULSE  = 3'd4
  } ubf_test_mode_e;

  typedef struct packed {
    logic [TEST_MODE_W-1:0]     mode;
    logic [SAMPLE_W-1:0]        value;
    logic [TEST_INTERVAL_W-1:0] interval;
  } ubf_test_pattern_t;

  localparam int unsigned CONTEXTS = 4;
  localparam int unsigned CONTEXT_INDEX_W = 2;

  // Raw channel capture: blocks of eight samples per channel, 96 bits each
  localparam int unsigned CAPTURE_BLOCK_SAMPLES = 8;
  localparam int unsigned CAPTURE_POSITION_W = 3;
  localparam int unsigned CAPTURE_CHANNEL_BITS = CAPTURE_BLOCK_SAMPLES * SAMPLE_W;
  localparam int unsigned CAPTURE_BLOCKS_W = 13;
  localparam int unsigned CAPTURE_BEATS_W = 20;

  // Doppler ensemble: up to 16 members, a wall filter of 2 to 4 taps in signed Q3.13,
  // and a filtered block base that holds address bits 31:12
  localparam int unsigned WALL_TAPS_MAX = 4;
  localparam int unsigned WALL_TAPS_W = 3;
  localparam int unsigned WALL_COEF_W = 16;
  localparam int unsigned WALL_COEF_FRAC = 13;
  localparam int unsigned DOPPLER_BASE_LOW = 12;

  // Buses
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;

  // ---------------------------------------------------------------------------
  // Derived sizes
  // ---------------------------------------------------------------------------

  function automatic int unsigned clog2_min1(input int unsigned value);
    return (value <= 2) ? 1 : $clog2(value);
  endfunction

  function automatic int unsigned channels_per_lane(input ubf_cfg_t cfg);
    return cfg.channels / cfg.lanes;
  endfunction

  function automatic int unsigned pairs_per_lane(input ubf_cfg_t cfg);
    return channels_per_lane(cfg) * cfg.beams;
  endfunction

  function automatic int unsigned channel_w(input ubf_cfg_t cfg);
    return clog2_min1(cfg.channels);
  endfunction

  function automatic int unsigned beam_w(input ubf_cfg_t cfg);
    return clog2_min1(cfg.beams);
  endfunction

  function automatic int unsigned lane_w(input ubf_cfg_t cfg);
    return clog2_min1(cfg.lanes);
  endfunction

  function automatic int unsigned ring_index_w(input ubf_cfg_t cfg);
    return $clog2(cfg.ring_depth);
  endfunction

  function automatic int unsigned descriptor_index_w(input ubf_cfg_t cfg);
    return clog2_min1(cfg.descriptors);
  endfunction

  // Sum of every channel of one beam, wide enough that it cannot overflow.
  function automatic int unsigned beam_sum_w(input ubf_cfg_t cfg);
    return LANE_OUT_W + $clog2(cfg.channels);
  endfunction

  // Beats of one capture block of every channel: four channel blocks fill three beats
  function automatic int unsigned capture_block_beats(input ubf_cfg_t cfg);
    return cfg.channels * 3 / 4;
  endfunction

  function automatic bit cfg_is_legal(input ubf_cfg_t cfg);
    return (cfg.lanes * channels_per_lane(cfg) == cfg.channels) &&
        (pairs_per_lane(cfg) <= SLOTS) && (cfg.ring_depth % 8 == 0) &&
        (cfg.beams >= 1) && (cfg.beams <= 8) && (cfg.channels % 4 == 0) &&
        (cfg.capture_burst_beats >= 1) && (cfg.capture_burst_beats <= 256) &&
        (cfg.write_bursts >= 1) && (cfg.fifo_beats >= capture_block_beats(cfg));
  endfunction

  // ---------------------------------------------------------------------------
  // Slot map
  // ---------------------------------------------------------------------------

  function automatic bit slot_active(input ubf_cfg_t cfg, input int unsigned slot);
    return slot < pairs_per_lane(cfg);
  endfunction

  function automatic int unsigned slot_channel(input ubf_cfg_t cfg, input int unsigned lane,
                                               input int unsigned slot);
    return lane * channels_per_lane(cfg) + slot / cfg.beams;
  endfunction

  function automatic int unsigned slot_beam(input ubf_cfg_t cfg, input int unsigned slot);
    return slot % cfg.beams;
  endfunction

  // ---------------------------------------------------------------------------
  // APB4
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [APB_ADDR_W-1:0] paddr;
    logic [2:0]            pprot;
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0]            pstrb;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_resp_t;

  // ---------------------------------------------------------------------------
  // AXI4
  // ---------------------------------------------------------------------------

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } axi_b_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_resp_t;

  // ---------------------------------------------------------------------------
  // Firing descriptor, 256 bits in eight 32-bit words, word 0 in bits 31:0
  // ---------------------------------------------------------------------------

  localparam int unsigned DESC_W = 256;
  localparam int unsigned DESC_WORDS = DESC_W / 32;

  typedef struct packed {
    // word 7
    logic [RATE_W-1:0]                    step_rate;
    logic [15-COUNT_W:0]                  reserved_7;
    logic [COUNT_W-1:0]                   sample_count;
    // word 6
    logic [WAIT_W-1:0]                    output_lag;
    logic [WAIT_W-1:0]                    capture_delay;
    // word 5
    logic [ANGLE_W-1:0]                   angle;
    logic [SIN_W-1:0]                     sin_theta;
    logic [DEPTH_W-1:0]                   start_depth;
    // word 4
    logic                                 capture;
    logic                                 hold_commit;
    logic                                 doppler;
    logic [RANGE_STEP_W-1:0]              range_step;
    logic [POS_W-1:0]                     beam_spacing;
    // word 3
    logic                                 frame_end;
    logic                                 accumulate;
    logic [LINE_SLOT_W-1:0]               line_slot;
    logic [POS_W-1:0]                     beam_origin;
    // word 2
    logic [TX_T1_W-33:0]                  tx_slope_high;
    logic [TX_T0_W-33:0]                  tx_offset_high;
    logic [TX_DT0_W-1:0]                  tx_beam_offset;
    // word 1
    logic [31:0]                          tx_slope_low;
    // word 0
    logic [31:0]                          tx_offset_low;
  } ubf_desc_t;

  // Each accessor reads only its own split field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TX_T0_W-1:0] desc_tx_offset(input ubf_desc_t desc);
    return {desc.tx_offset_high, desc.tx_offset_low};
  endfunction

  function automatic logic [TX_T1_W-1:0] desc_tx_slope(input ubf_desc_t desc);
    return {desc.tx_slope_high, desc.tx_slope_low};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Shadowed settings, copied from the live set at trigger acceptance
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [PITCH_W-1:0]          element_pitch;
    logic [APERTURE_SLOPE_W-1:0] aperture_slope;
    logic [APERTURE_MIN_W-1:0]   aperture_min;
    logic [MAX_CHANNELS-1:0]     dead_mask;
    logic [WINDOW_ENTRIES-1:0][WEIGHT_W-1:0] window;
  } ubf_lane_settings_t;

  // The lane settings that travel in the firing contexts. The window table goes
  // to the lanes by its own stream.
  typedef struct packed {
    logic [PITCH_W-1:0]          element_pitch;
    logic [APERTURE_SLOPE_W-1:0] aperture_slope;
    logic [APERTURE_MIN_W-1:0]   aperture_min;
    logic [MAX_CHANNELS-1:0]     dead_mask;
  } ubf_lane_shadow_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]    output_base;
    logic [AXI_ADDR_W-1:0]    output_stride;
    logic                     rf_mode;
    logic [DECIM_W-1:0]       decimation;
    logic [GAIN_SHIFT_W-1:0]  gain_shift;
    logic [NCO_W-1:0]         nco_step;
    logic [FILTER_COEFS-1:0][FILTER_COEF_W-1:0] filter_coef;
    logic [AXI_ADDR_W-1:DOPPLER_BASE_LOW]       doppler_base;
    logic [WALL_TAPS_W-1:0]                     wall_taps;
    logic [WALL_TAPS_MAX-1:0][WALL_COEF_W-1:0]  wall_coef;
  } ubf_line_settings_t;

  // The register file's side of a Doppler acceptance check: a SHADOW_COMMIT is
  // pending, and the live and the shadow set each suit a Doppler member
  typedef struct packed {
    logic pending;
    logic live_doppler_ok;
    logic shadow_doppler_ok;
  } ubf_commit_state_t;

  // One word of a firing's window table and dead mask on its way to the lanes.
  // Weight k of word w is window entry 4 w + k, and dead bit k is channel 8 w + k.
  typedef struct packed {
    logic                                               valid;
    logic                                               bank;
    logic [WINDOW_WORD_INDEX_W-1:0]                     word;
    logic [WINDOW_DEAD_W-1:0]                           dead;
    logic [WINDOW_WORD_WEIGHTS-1:0][LANE_WEIGHT_W-1:0] weight;
  } ubf_window_load_t;

  // The word of the shadow window table and dead mask to stream in this cycle,
  // and the lane bank it goes to
  typedef struct packed {
    logic                           valid;
    logic                           bank;
    logic [WINDOW_WORD_INDEX_W-1:0] word;
  } ubf_window_read_t;

  // ---------------------------------------------------------------------------
  // Firing contexts
  // ---------------------------------------------------------------------------

  // What the delay initialization reads of the firing being initialized
  typedef struct packed {
    logic [POS_W-1:0]        beam_origin;
    logic [POS_W-1:0]        beam_spacing;
    logic [SIN_W-1:0]        sin_theta;
    logic [TX_T0_W-1:0]      tx_offset;
    logic [TX_DT0_W-1:0]     tx_beam_offset;
    logic [TX_T1_W-1:0]      tx_slope;
    logic [RANGE_STEP_W-1:0] range_step;
    logic [DEPTH_W-1:0]      start_depth;
    logic [PITCH_W-1:0]      element_pitch;
  } ubf_init_ctx_t;

  // What the beam geometry reads of the firing that steps
  typedef struct packed {
    logic [POS_W-1:0]            beam_origin;
    logic [POS_W-1:0]            beam_spacing;
    logic [SIN_W-1:0]            sin_theta;
    logic [TX_T0_W-1:0]          tx_offset;
    logic [TX_DT0_W-1:0]         tx_beam_offset;
    logic [TX_T1_W-1:0]          tx_slope;
    logic [RANGE_STEP_W-1:0]     range_step;
    logic [DEPTH_W-1:0]          start_depth;
    logic [APERTURE_SLOPE_W-1:0] aperture_slope;
    logic [APERTURE_MIN_W-1:0]   aperture_min;
  } ubf_geometry_ctx_t;

  // What the lanes read of the firing that steps
  typedef struct packed {
    logic [SAMPLE_INDEX_W-1:0] capture_index;
    logic [TX_T1_W-1:0]        tx_slope;
    // Lane copy of the window table and dead mask that the firing uses, and the stream that fills it
    logic                      window_bank;
    ubf_window_load_t          window_load;
  } ubf_lane_ctx_t;

  // The sequencer's part of the lane context, without the window stream
  typedef struct packed {
    logic [SAMPLE_INDEX_W-1:0] capture_index;
    logic [TX_T1_W-1:0]        tx_slope;
    logic                      window_bank;
  } ubf_lane_firing_t;

  // Everything the IQ demodulator and the output writer use for one line.
  typedef struct packed {
    logic [FIRING_INDEX_W-1:0] firing_index;
    logic [FRAME_W-1:0]        frame;
    // The frame number has advanced 2^FRAME_W times or more since the previous
    // accepted firing, that firing's own frame end included, so it cannot tell
    // this line's frame from that firing's
    logic                      frame_gap;
    // The acceptance applied a SHADOW_COMMIT, so the line starts a run of its own
    logic                      commit;
    // Angle index, or the ensemble index e of a Doppler line
    logic [ANGLE_W-1:0]        angle;
    logic                      accumulate;
    logic                      frame_end;
    logic [LINE_SLOT_W-1:0]    line_slot;
    logic [DEPTH_W-1:0]        start_depth;
    logic [COUNT_W-1:0]        sample_count;
    // Raw channel capture, and the position of m = 0 in its first block
    logic                      capture;
    logic [CAPTURE_POSITION_W-1:0] capture_position;
    logic                      doppler;
    ubf_line_settings_t        settings;
  } ubf_line_ctx_t;

  // A Doppler member whose ensemble index reaches back over all its taps also
  // writes a filtered block, formed from the T - 1 members before it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic line_filtered(input ubf_line_ctx_t ctx);
    return ctx.doppler && !ctx.accumulate && !ctx.capture &&
        ctx.settings.wall_taps >= WALL_TAPS_W'(2) &&
        ctx.settings.wall_taps <= WALL_TAPS_W'(WALL_TAPS_MAX) &&
        {1'b0, ctx.angle} >= (ANGLE_W + 1)'(ctx.settings.wall_taps) - 1'b1;
  endfunction

  // The compounding engine reads ahead the block of an accumulating line and
  // the history blocks of a filtered Doppler member
  function automatic logic line_reads(input ubf_line_ctx_t ctx);
    return ctx.accumulate || line_filtered(ctx);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Timebase
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                      running;
    logic [SLOT_W-1:0]         slot;
    logic                      period_start;
    logic [SAMPLE_INDEX_W-1:0] period;
  } ubf_time_t;

  // ---------------------------------------------------------------------------
  // Step pacing, issued by the sequencer once per sample period
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                       init_start;
    logic                       step;
    logic                       first;
    logic                       last;
    logic [COUNT_W-1:0]         index;
    logic [CONTEXT_INDEX_W-1:0] ctx;
  } ubf_step_t;

  // Tag carried alongside one slot's data through the lanes and the sum.
  typedef struct packed {
    logic                       valid;
    logic [SLOT_W-1:0]          slot;
    logic                       first;
    logic                       last;
    logic [COUNT_W-1:0]         index;
    logic [CONTEXT_INDEX_W-1:0] ctx;
  } ubf_slot_tag_t;

  // One beam's sum for one output step.
  typedef struct packed {
    logic                       valid;
    logic [2:0]                 beam;
    logic                       first;
    logic                       last;
    logic [COUNT_W-1:0]         index;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic                       window_error;
  } ubf_beam_tag_t;

  // One beam's output value: {Q, I} in IQ mode, RF in the low half in RF mode.
  typedef struct packed {
    logic                       valid;
    logic [2:0]                 beam;
    logic                       first;
    logic                       last;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic                       window_error;
    logic [2*OUT_SAMPLE_W-1:0]  data;
  } ubf_out_sample_t;

  // Read position of one pair: taps index - 1 to index + 2 at the given phase.
  typedef struct packed {
    logic                      valid;
    logic [SAMPLE_INDEX_W-1:0] index;
    logic [PHASE_W-1:0]        phase;
  } ubf_tap_t;

  // ---------------------------------------------------------------------------
  // Apodization terms broadcast by the beam geometry for each slot
  // ---------------------------------------------------------------------------

  // gain_mant belongs to the slot tag of the same cycle and holds for the whole
  // step. The centre product centre * gain_mant comes later in two parts, the
  // low bits for the slot tag of APOD_INDEX_DELAY - 1 cycles earlier, and the
  // high bits and the shift for the tag of APOD_INDEX_DELAY cycles earlier.
  typedef struct packed {
    logic [APOD_GAIN_MANT_W-1:0]                  gain_mant;
    logic [APOD_PRODUCT_LOW_W-1:0]                centre_gain_low;
    logic [APOD_PRODUCT_W-APOD_PRODUCT_LOW_W-1:0] centre_gain_high;
    logic [APOD_GAIN_SHIFT_W-1:0]                 gain_shift;
  } ubf_apod_bcast_t;

  // ---------------------------------------------------------------------------
  // Register access from the APB bridge, in the clk domain
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [APB_ADDR_W-1:0] addr;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0]            strb;
  } ubf_reg_req_t;

  typedef struct packed {
    logic                  ready;
    logic [APB_DATA_W-1:0] rdata;
    logic                  error;
  } ubf_reg_rsp_t;

  // Descriptor table access from the register file to the sequencer
  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [12:0]           word;
    logic [APB_DATA_W-1:0] wdata;
  } ubf_desc_req_t;

  typedef struct packed {
    logic                  ready;
    logic [APB_DATA_W-1:0] rdata;
  } ubf_desc_rsp_t;

  // ---------------------------------------------------------------------------
  // Output writer to AXI master
  // ---------------------------------------------------------------------------

  // The low FIRING_INDEX_W bits of a write tag hold the firing index.
  localparam int unsigned WR_TAG_W = 16;

  // len is the AXI burst length minus one: up to 16 beats for beamformed lines,
  // up to capture_burst_beats for capture lines
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [WR_TAG_W-1:0]   tag;
  } ubf_wr_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  last;
  } ubf_wr_data_t;

  typedef struct packed {
    logic                error;
    logic [WR_TAG_W-1:0] tag;
  } ubf_wr_resp_t;

  // ---------------------------------------------------------------------------
  // Output writer to compounding engine, compounding engine to AXI master reads
  // ---------------------------------------------------------------------------

  localparam int unsigned LINE_BEATS_W = 16;
  localparam int unsigned READ_BUFFER_BEATS = 256;

  // The proof build keeps the read buffer as small as its output FIFO.
  function automatic int unsigned read_buffer_beats(input ubf_cfg_t cfg);
    return (cfg.fifo_beats < READ_BUFFER_BEATS) ? cfg.fifo_beats : READ_BUFFER_BEATS;
  endfunction

  // A line that reads n blocks keeps n buffer entries for each of its data
  // beats. The reader issues a group of g data beats of each block only when
  // all n * g entries are free, so while it waits it holds at least
  // floor(B / n) - g + 1 beats that the writer has not yet sent. A write burst
  // of t beats therefore always comes ready when t + g <= floor(B / n) + 1.
  // The two functions split that sum, and from 32 up each side keeps 16.
  function automatic int unsigned read_group_beats(input ubf_cfg_t cfg, input int unsigned terms);
    int unsigned shared;
    shared = read_buffer_beats(cfg) / terms + 1;
    return (shared >= 32) ? 16 : shared / 2;
  endfunction

  function automatic int unsigned read_line_burst_beats(input ubf_cfg_t cfg,
                                                        input int unsigned terms);
    int unsigned shared;
    shared = read_buffer_beats(cfg) / terms + 1;
    return (shared >= 32) ? 16 : shared - shared / 2;
  endfunction

  typedef struct packed {
    logic                       valid;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [AXI_ADDR_W-1:0]      address;
    logic [LINE_BEATS_W-1:0]    beats;
  } ubf_line_open_t;

  typedef struct packed {
    logic                       valid;
    logic [CONTEXT_INDEX_W-1:0] ctx;
  } ubf_line_end_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [3:0]            len;
    logic [WR_TAG_W-1:0]   tag;
  } ubf_rd_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic                  error;
    logic                  last;
    logic [WR_TAG_W-1:0]   tag;
  } ubf_rd_data_t;

  // ---------------------------------------------------------------------------
  // Raw channel capture
  // ---------------------------------------------------------------------------

  // Sequencer to capture reader, one cycle at the acceptance of a capture firing.
  // capture_index is m0, the global index of the frame of period T + W.
  typedef struct packed {
    logic                       valid;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [SAMPLE_INDEX_W-1:0]  capture_index;
    logic [COUNT_W-1:0]         sample_count;
    logic [MAX_CHANNELS-1:0]    dead_mask;
  } ubf_capture_start_t;

  // Capture reader to output writer: room for one more block of the line
  typedef struct packed {
    logic                       valid;
    logic [CONTEXT_INDEX_W-1:0] ctx;
  } ubf_capture_request_t;

  // Capture reader to output writer after the line's last beat: the whole
  // blocks written and whether the reader stopped before its last block
  typedef struct packed {
    logic                        valid;
    logic [CONTEXT_INDEX_W-1:0]  ctx;
    logic                        overflow;
    logic [CAPTURE_BLOCKS_W-1:0] blocks;
  } ubf_capture_end_t;

  // ---------------------------------------------------------------------------
  // Events and status towards the register file
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic trigger_overrun;
    logic trigger_disabled;
    logic descriptor_error;
    logic context_full;
    logic window_error;
    logic overflow;
    logic write_error;
    logic read_error;
    logic angle_sequence;
    logic ensemble_sequence;
    logic line_done;
  } ubf_events_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0]     address;
    logic [FIRING_INDEX_W-1:0] firing_index;
  } ubf_error_capture_t;

  // ---------------------------------------------------------------------------
  // Adders of the lane datapath
  // ---------------------------------------------------------------------------

  // The multipliers of the lane share these two functions. Operands are
  // extended to the widest use, and synthesis removes the bits that a caller
  // leaves unused.
  localparam int unsigned ADDER_W = 32;
  localparam int unsigned ADDER_ROWS = 24;

  typedef logic [ADDER_W-1:0] ubf_adder_row_t;
  typedef logic [ADDER_ROWS-1:0][ADDER_W-1:0] ubf_adder_rows_t;

  // Rows 0 to rows - 1 into a sum and a carry row, three rows into two per
  // level. The sums are modulo 2^ADDER_W.
  function automatic logic [1:0][ADDER_W-1:0] ubf_carry_save(input ubf_adder_rows_t inputs,
                                                             input int unsigned rows);
    ubf_adder_rows_t level = inputs;
    int unsigned count = rows;
    while (count > 2) begin
      ubf_adder_rows_t next = '0;
      int unsigned groups = count / 3;
      for (int unsigned group = 0; group < groups; group++) begin
        ubf_adder_row_t a = level[3*group];
        ubf_adder_row_t b = level[3*group+1];
        ubf_adder_row_t c = level[3*group+2];
        next[2*group] = a ^ b ^ c;
        next[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int unsigned rest = 0; rest < count % 3; rest++) begin
        next[2*groups+rest] = level[3*groups+rest];
      end
      level = next;
      count = 2 * groups + count % 3;
    end
    return {level[1], level[0]};
  endfunction

  // Ripple-carry sum. We use it where an add has ample slack, because a ripple
  // chain takes far fewer cells than the flow's parallel-prefix adder.
  function automatic ubf_adder_row_t ubf_ripple(input ubf_adder_row_t a, input ubf_adder_row_t b,
                                                input logic carry_in);
    ubf_adder_row_t sum;
    logic carry;
    carry = carry_in;
    for (int i = 0; i < ADDER_W; i++) begin
      sum[i] = a[i] ^ b[i] ^ carry;
      carry  = (a[i] & b[i]) | (a[i] & carry) | (b[i] & carry);
    end
    return sum;
  endfunction

endpackage
