// Start-depth state of every pair for the delay engines.
//
// After init_start the firing constants settle in a few multiplies, and the pairs
// are then issued lane by lane, one per cycle, timed so that each load leaves in
// the cycle that broadcasts its slot. Each pair forms Q = 2^28 d^2 exactly, takes
// its integer square root in a thirty-stage pipeline and rounds it to D with the
// midpoint term g = Q - D^2 + D - 1. The per-channel difference term is stepped
// by one addition per channel.
module ubf_delay_init
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the slot counter, init_start and the geometry of the context are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_time_t                  time_i,
    input  ubf_step_t                  step_i,
    input  ubf_lane_ctx_t              init_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubf_delay_pkg::delay_load_t load_o,
    output logic                       busy_o
);

  import ubf_delay_pkg::*;

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = lane_w(Cfg);
  localparam int unsigned HalfChannels = Cfg.channels / 2;
  localparam int unsigned KW = RANGE_STEP_W + 1;
  localparam int unsigned DepthW = DEPTH_W + 1;
  localparam int unsigned PitchW = PITCH_W + 1;
  localparam int unsigned RangeW = DepthW + KW;
  localparam int unsigned KSinW = KW + SIN_W;
  localparam int unsigned RangeSinW = RangeW + SIN_W;
  localparam int unsigned SpanW = 24;  // element to beam offset a, Q15.8
  localparam int unsigned WideW = 62;
  localparam int unsigned HalfW = 31;
  localparam int unsigned RootW = DIST_W;
  localparam int unsigned Digits = SQUARE_W / 2;
  localparam int unsigned IssueSlot = (BCAST_SLOT_OFFSET + 8 * SLOTS - INIT_LATENCY) % SLOTS;

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StWait,
    StIssue,
    StDrain
  } state_e;

  // ---------------------------------------------------------------------------
  // Firing constants
  // ---------------------------------------------------------------------------

  logic signed [KW-1:0] range_step;
  logic signed [DepthW-1:0] start_depth;
  logic signed [PitchW-1:0] pitch;

  assign range_step = KW'(init_ctx_i.range_step);
  assign start_depth = DepthW'(init_ctx_i.start_depth);
  assign pitch = PitchW'(init_ctx_i.settings.element_pitch);

  logic signed [RangeW-1:0] range;
  logic signed [KSinW-1:0] step_sin;
  logic signed [2*RangeW-1:0] range_square;
  logic signed [RangeSinW-1:0] range_sin;
  logic signed [KSinW+PitchW-1:0] sin_pitch;

  ubf_mult #(
      .AW(DepthW),
      .BW(KW)
  ) u_range (
      .clk(clk),
      .a_i(start_depth),
      .b_i(range_step),
      .product_o(range)
  );

  ubf_mult #(
      .AW(KW),
      .BW(SIN_W)
  ) u_step_sin (
      .clk(clk),
      .a_i(range_step),
      .b_i(init_ctx_i.sin_theta),
      .product_o(step_sin)
  );

  ubf_mult #(
      .AW(RangeW),
      .BW(RangeW)
  ) u_range_square (
      .clk(clk),
      .a_i(range),
      .b_i(range),
      .product_o(range_square)
  );

  ubf_mult #(
      .AW(RangeW),
      .BW(SIN_W)
  ) u_range_sin (
      .clk(clk),
      .a_i(range),
      .b_i(init_ctx_i.sin_theta),
      .product_o(range_sin)
  );

  ubf_mult #(
      .AW(KSinW),
      .BW(PitchW)
  ) u_sin_pitch (
      .clk(clk),
      .a_i(step_sin),
      .b_i(pitch),
      .product_o(sin_pitch)
  );

  // ---------------------------------------------------------------------------
  // Issue control
  // ---------------------------------------------------------------------------

  state_e state_q;
  logic start_q;
  logic start;
  logic [5:0] count_q;
  logic [SLOT_W-1:0] issue_slot_q;
  logic [LaneW-1:0] issue_lane_q;
  logic issue;
  logic issue_last;

  assign issue = (state_q == StIssue);
  assign issue_last = issue && issue_slot_q == SLOT_W'(SLOTS - 1) &&
      issue_lane_q == LaneW'(Lanes - 1);

  // init_start may be a pulse or held for a whole period, so only its rising edge counts
  assign start = step_i.init_start && !start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_q <= 1'b0;
    else start_q <= step_i.init_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      count_q <= '0;
      issue_slot_q <= '0;
      issue_lane_q <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          if (start) begin
            state_q <= StSetup;
            count_q <= '0;
          end
        end
        StSetup: begin
          count_q <= count_q + 6'd1;
          if (count_q == 6'(INIT_SETUP - 1)) state_q <= StWait;
        end
        StWait: begin
          if (time_i.running && time_i.slot == SLOT_W'((IssueSlot + SLOTS - 1) % SLOTS)) begin
            state_q <= StIssue;
            issue_slot_q <= '0;
            issue_lane_q <= '0;
          end
        end
        StIssue: begin
          issue_slot_q <= issue_slot_q + SLOT_W'(1);
          if (issue_slot_q == SLOT_W'(SLOTS - 1)) issue_lane_q <= issue_lane_q + LaneW'(1);
          if (issue_last) begin
            state_q <= StDrain;
            count_q <= '0;
          end
        end
        StDrain: begin
          count_q <= count_q + 6'd1;
          if (count_q == 6'(INIT_LATENCY - 1)) state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o = (state_q != StIdle) || start;

  // ---------------------------------------------------------------------------
  // Element and beam positions of the issued pair
  // ---------------------------------------------------------------------------

  typedef logic [SLOTS-1:0] slot_mask_t;

  function automatic slot_mask_t last_beam_table();
    slot_mask_t table_value;
    for (int slot = 0; slot < SLOTS; slot++) begin
      table_value[slot] = (slot_beam(Cfg, slot) == Cfg.beams - 1);
    end
    return table_value;
  endfunction

  localparam slot_mask_t LastBeamOfSlot = last_beam_table();

  logic issue_active;
  logic issue_last_beam;

  assign issue_active = slot_active(Cfg, 32'(issue_slot_q));
  assign issue_last_beam = LastBeamOfSlot[issue_slot_q];

  logic signed [SpanW-1:0] element_q;
  logic signed [SpanW-1:0] beam_q;

  always_ff @(posedge clk) begin
    if (state_q == StWait) begin
      element_q <= -SpanW'(pitch * HalfChannels);
      beam_q <= SpanW'(signed'(init_ctx_i.beam_origin));
    end else if (issue && issue_active) begin
      if (issue_last_beam) begin
        element_q <= element_q + SpanW'(pitch);
        beam_q <= SpanW'(signed'(init_ctx_i.beam_origin));
      end else begin
        beam_q <= beam_q + SpanW'(signed'(init_ctx_i.beam_spacing));
      end
    end
  end

  // Pair tag along the pipeline
  typedef struct packed {
    logic              valid;
    logic              last_beam;
    logic [6:0]        lane;
    logic [SLOT_W-1:0] slot;
  } pair_tag_t;

  localparam int unsigned FrontStages = 5;

  pair_tag_t [FrontStages-1:0] front_tag_q;
  logic signed [SpanW-1:0] span_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_tag_q <= '0;
    end else begin
      front_tag_q[0].valid <= issue && issue_active;
      front_tag_q[0].last_beam <= issue_last_beam;
      front_tag_q[0].lane <= 7'(issue_lane_q);
      front_tag_q[0].slot <= issue_slot_q;
      for (int stage = 1; stage < FrontStages; stage++) begin
        front_tag_q[stage] <= front_tag_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) span_q <= element_q - beam_q;

  // ---------------------------------------------------------------------------
  // Q = 2^12 (R^2 + a^2) - 2 R S a, with R = n0 k and a in 1/256 sample
  // ---------------------------------------------------------------------------

  logic signed [2*SpanW-1:0] span_square;
  // The cross term is used modulo 2^62, where Q is exact.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [RangeSinW+SpanW-1:0] cross_term;
  /* verilator lint_on UNUSEDSIGNAL */

  ubf_mult #(
      .AW(SpanW),
      .BW(SpanW)
  ) u_span_square (
      .clk(clk),
      .a_i(span_q),
      .b_i(span_q),
      .product_o(span_square)
  );

  ubf_mult #(
      .AW(SpanW),
      .BW(RangeSinW)
  ) u_cross (
      .clk(clk),
      .a_i(span_q),
      .b_i(range_sin),
      .product_o(cross_term)
  );

  // The wide sum is split into two 31-bit halves over two cycles
  logic [WideW-1:HalfW] high_sum_q;
  logic [WideW-1:HalfW] high_carry_q;
  logic [HalfW-1:0] low_q;
  logic low_carry_q;
  logic [SQUARE_W-1:0] square_q;

  always_ff @(posedge clk) begin
    logic [WideW-1:0] op_a, op_b, op_c, sum, carry;
    logic [HalfW:0] low;
    op_a  = WideW'(range_square) << 12;
    op_b  = WideW'(span_square) << 12;
    op_c  = ~(WideW'(cross_term) << 1);
    sum   = op_a ^ op_b ^ op_c;
    carry = ((op_a & op_b) | (op_a & op_c) | (op_b & op_c)) << 1;
    low   = {1'b0, sum[HalfW-1:0]} + {1'b0, carry[HalfW-1:0]} + (HalfW + 1)'(1);
    high_sum_q <= sum[WideW-1:HalfW];
    high_carry_q <= carry[WideW-1:HalfW];
    low_q <= low[HalfW-1:0];
    low_carry_q <= low[HalfW];
  end

  always_ff @(posedge clk) begin
    logic [WideW-HalfW-1:0] high;
    high = high_sum_q + high_carry_q + (WideW - HalfW)'(low_carry_q);
    square_q <= SQUARE_W'({high, low_q});
  end

  // ---------------------------------------------------------------------------
  // Integer square root, two bits of Q per stage
  // ---------------------------------------------------------------------------

  for (genvar m = 0; m < Digits; m++) begin : g_root
    localparam int unsigned Rest = 2 * (Digits - 1 - m);
    localparam int unsigned RemW = m + 3;
    localparam int unsigned InRemW = (m == 0) ? 1 : m + 2;
    localparam int unsigned InRootW = (m == 0) ? 1 : m;
    localparam int unsigned InRestW = Rest + 2;

    logic [InRemW-1:0] remainder_in;
    logic [InRootW-1:0] root_in;
    logic [InRestW-1:0] rest_in;
    pair_tag_t tag_in;

    if (m == 0) begin : g_first
      assign remainder_in = '0;
      assign root_in = '0;
      assign rest_in = square_q;
      assign tag_in = front_tag_q[FrontStages-1];
    end else begin : g_next
      assign remainder_in = g_root[m-1].remainder_q;
      assign root_in = g_root[m-1].root_q;
      assign rest_in = g_root[m-1].g_rest.rest_q;
      assign tag_in = g_root[m-1].tag_q;
    end

    logic [RemW-1:0] shifted;
    logic [RemW-1:0] trial;
    logic [RemW-1:0] remainder_q;
    logic [m:0] root_q;
    pair_tag_t tag_q;

    assign shifted = RemW'({remainder_in, rest_in[InRestW-1-:2]});
    assign trial   = RemW'({root_in, 2'b01});

    always_ff @(posedge clk) begin
      if (shifted >= trial) begin
        remainder_q <= shifted - trial;
        root_q <= (m + 1)'({root_in, 1'b1});
      end else begin
        remainder_q <= shifted;
        root_q <= (m + 1)'({root_in, 1'b0});
      end
    end

    if (Rest > 0) begin : g_rest
      logic [Rest-1:0] rest_q;
      always_ff @(posedge clk) rest_q <= rest_in[Rest-1:0];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) tag_q <= '0;
      else tag_q <= tag_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding to the nearest D and the midpoint term
  // ---------------------------------------------------------------------------

  localparam int unsigned LastRemW = Digits + 2;

  logic [RootW-1:0] root;
  logic [LastRemW-1:0] root_remainder;

  assign root = g_root[Digits-1].root_q;
  assign root_remainder = g_root[Digits-1].remainder_q;

  logic [RootW-1:0] floor_q;
  logic [RootW-1:0] ceil_q;
  logic signed [TERM_W-1:0] above_q;
  logic signed [TERM_W-1:0] below_q;
  pair_tag_t round_tag_q;

  always_ff @(posedge clk) begin
    floor_q <= root;
    ceil_q  <= root + RootW'(1);
    above_q <= TERM_W'(root_remainder) - TERM_W'(root) - TERM_W'(1);
    below_q <= TERM_W'(root_remainder) + TERM_W'(root) - TERM_W'(1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) round_tag_q <= '0;
    else round_tag_q <= g_root[Digits-1].tag_q;
  end

  // Per-channel term -2 k S A_e, stepped once per channel
  logic signed [CHANNEL_TERM_W-1:0] channel_term_q;

  always_ff @(posedge clk) begin
    if (state_q == StWait) begin
      channel_term_q <= CHANNEL_TERM_W'(sin_pitch) * CHANNEL_TERM_W'(Cfg.channels);
    end else if (round_tag_q.valid && round_tag_q.last_beam) begin
      channel_term_q <= channel_term_q - (CHANNEL_TERM_W'(sin_pitch) <<< 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_o <= '0;
    end else begin
      load_o.valid <= round_tag_q.valid;
      load_o.lane <= round_tag_q.lane;
      load_o.slot <= round_tag_q.slot;
      load_o.channel_term <= channel_term_q;
      if (!above_q[TERM_W-1]) begin
        load_o.distance <= ceil_q;
        load_o.term <= above_q;
      end else begin
        load_o.distance <= floor_q;
        load_o.term <= below_q;
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == StIdle);
  // verilator lint_on SYNCASYNCNET

`endif

endmodule
