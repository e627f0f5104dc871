// Focus delay engine of one lane.
//
// Each pair keeps its receive distance D = round(2^14 d) and the midpoint term
// g = Q - D^2 + D - 1, where Q = 2^28 d^2 grows by a per-channel plus a per-beam
// difference at every step. The sixteen pair states circulate through a ring of
// exactly sixteen registers: one stage adds the difference, and fifteen stages
// search the new D by non-restoring moves of 2^14 down to 1. The tap position is
// D plus the broadcast transmit term, rounded once to 1/16 sample.
module ubf_delay_engine
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                        [lane_w(Cfg)-1:0] lane_index_i,
    // Only the capture index of the lane context is used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_lane_ctx_t                                 lane_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ubf_delay_pkg::delay_bcast_t                   delay_bcast_i,
    input  ubf_delay_pkg::delay_load_t                    delay_load_i,
    output ubf_tap_t                                      tap_o
);

  import ubf_delay_pkg::*;

  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned HeadW = TERM_W + SEARCH_STEPS - 1;
  localparam int unsigned RoundBit = TX_FRAC - PHASE_W - 1;
  localparam int unsigned DistShift = TX_FRAC - DIST_FRAC;
  localparam int unsigned TapLow = TX_FRAC - PHASE_W;
  localparam int unsigned TapSumW = TX_FRAC + SAMPLE_INDEX_W;

  typedef logic [SLOTS-1:0][3:0] slot_table_t;

  function automatic slot_table_t channel_table();
    slot_table_t table_value;
    for (int slot = 0; slot < SLOTS; slot++) begin
      table_value[slot] = 4'(slot_channel(Cfg, 0, slot) % ChannelsPerLane);
    end
    return table_value;
  endfunction

  localparam slot_table_t ChannelOfSlot = channel_table();

  // ---------------------------------------------------------------------------
  // Per-channel terms and loads
  // ---------------------------------------------------------------------------

  logic signed [ChannelsPerLane-1:0][CHANNEL_TERM_W-1:0] channel_term_q;
  logic load_hit;

  assign load_hit = delay_load_i.valid && (7'(lane_index_i) == delay_load_i.lane);

  always_ff @(posedge clk) begin
    if (load_hit) begin
      channel_term_q[ChannelOfSlot[delay_load_i.slot]] <= delay_load_i.channel_term;
    end
  end

  logic load_valid_q;
  logic [DIST_W-1:0] load_distance_q;
  logic signed [TERM_W-1:0] load_term_q;
  logic load_nonpositive_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_valid_q <= 1'b0;
    else load_valid_q <= load_hit;
  end

  always_ff @(posedge clk) begin
    load_distance_q <= delay_load_i.distance;
    load_term_q <= delay_load_i.term;
    load_nonpositive_q <= (delay_load_i.distance == '0);
  end

  // ---------------------------------------------------------------------------
  // Difference of Q for this step, zero in periods without a step
  // ---------------------------------------------------------------------------

  logic signed [HeadW-1:0] diff_q;
  logic signed [CHANNEL_TERM_W-1:0] slot_channel_term;

  assign slot_channel_term = channel_term_q[ChannelOfSlot[delay_bcast_i.slot]];

  always_ff @(posedge clk) begin
    if (delay_bcast_i.valid && delay_bcast_i.step && delay_bcast_i.active) begin
      diff_q <= HeadW'(slot_channel_term) + HeadW'(delay_bcast_i.beam_term);
    end else begin
      diff_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Ring stage 0: correction of the last search and the new difference
  // ---------------------------------------------------------------------------

  // Ring boundary, written by the last search stage or by a load
  logic [DIST_W-1:0] tail_candidate_q;
  logic [DIST_W-1:0] tail_below_q;
  logic signed [TERM_W-1:0] tail_term_q;
  logic tail_nonpositive_q;
  logic signed [HeadW-1:0] tail_diff_q;
  logic signed [HeadW-1:0] tail_diff_below_q;

  // The candidate fails the midpoint test, so the distance is one below it
  logic correct;
  assign correct = !tail_nonpositive_q && tail_term_q[TERM_W-1];

  logic [DIST_W-1:0] stage0_distance_q;
  logic signed [HeadW-1:0] stage0_term_q;
  logic stage0_small_q;
  logic stage0_nonpositive_q;

  always_ff @(posedge clk) begin
    stage0_term_q <= HeadW'(tail_term_q) + (correct ? tail_diff_below_q : tail_diff_q);
    stage0_distance_q <= correct ? tail_below_q : tail_candidate_q;
    stage0_nonpositive_q <= correct ? (tail_candidate_q == DIST_W'(1)) : (tail_candidate_q == '0);
    stage0_small_q <= (tail_candidate_q[DIST_W-1:DIST_LOW_W] == '0) ||
        (correct && tail_candidate_q == DIST_W'(1 << DIST_LOW_W));
  end

  // ---------------------------------------------------------------------------
  // Search stages, move of 2^i for i = 14 down to 0
  // ---------------------------------------------------------------------------

  for (genvar k = 0; k < SEARCH_STEPS; k++) begin : g_search
    localparam int unsigned Move = SEARCH_STEPS - 1 - k;

    // Constants of the move. The +1 of the up move completes the negation of
    // the distance operand.
    localparam logic [TERM_W-1:0] UpFirst = TERM_W'(2) - (TERM_W'(1) << Move);
    localparam logic [TERM_W-1:0] DownFirst = -(TERM_W'(1) << Move) - TERM_W'(1);
    localparam logic [TERM_W-1:0] UpLow = (TERM_W'(3) << Move) + TERM_W'(2);
    localparam logic [TERM_W-1:0] DownLow = (TERM_W'(3) << Move) - TERM_W'(1);

    logic [DIST_W-1:0] distance_in;
    logic signed [TERM_W-1:0] scaled_in;
    logic [Move:0] low_in;
    logic small_in;
    logic nonpositive_in;
    logic [SEARCH_STEPS-1:0] moves_in;

    if (k == 0) begin : g_first
      assign distance_in = stage0_distance_q;
      assign scaled_in = TERM_W'(stage0_term_q >>> SEARCH_STEPS);
      assign low_in = stage0_term_q[SEARCH_STEPS-1:0];
      assign small_in = stage0_small_q;
      assign nonpositive_in = stage0_nonpositive_q;
      assign moves_in = '0;
    end else begin : g_next
      assign distance_in = g_search[k-1].g_carry.distance_q;
      assign scaled_in = g_search[k-1].g_carry.scaled_q;
      assign low_in = g_search[k-1].g_carry.low_q;
      assign small_in = g_search[k-1].g_carry.small_q;
      assign nonpositive_in = g_search[k-1].g_carry.nonpositive_q;
      assign moves_in = SEARCH_STEPS'(g_search[k-1].g_carry.moves_q) << (Move + 1);
    end

    // Move up while the candidate passes the midpoint test
    logic up;
    assign up = nonpositive_in || !scaled_in[TERM_W-1];

    logic signed [TERM_W-1:0] scaled_next;
    logic nonpositive_next;

    always_comb begin
      logic [TERM_W-1:0] op_a, op_b, op_c;
      // Sign extended by hand; the bits the right shift fills in leave again in
      // the left shift, so the shift kind does not matter
      logic signed [TERM_W-1:0] moves_wide;
      logic [TERM_W-1:0] sum_1, carry_1;
      logic [DIST_LOW_W-1:0] reach;
      logic [DIST_LOW_W-2:0] limit;

      // The move changes g by a multiple of 2^i, so g keeps its low i bits from
      // stage 0 and only g >> (i + 1) is carried. It doubles per stage and takes
      // the next low bit of g as a carry in.
      op_a = TERM_W'(scaled_in) << 1;
      op_b = TERM_W'(distance_in) << 1;
      if (up) op_b = ~op_b;

      // Offset and constant of the move in one operand. The offset of the
      // candidate from D is 2B - 2^15 + 2^(i+1), where B sums the upward moves so
      // far, so twice the offset needs no adder: the high bits are B with its top
      // bit inverted (up moves: the other bits inverted), and the low bits only
      // hold a constant.
      moves_wide = '0;
      if (k == 0) begin
        op_c = up ? UpFirst : DownFirst;
      end else if (up) begin
        moves_wide = {
          {(TERM_W - SEARCH_STEPS + 1) {moves_in[SEARCH_STEPS-1]}}, ~moves_in[SEARCH_STEPS-2:0]
        };
        op_c = ((moves_wide >> (Move + 1)) << (Move + 3)) | UpLow;
      end else begin
        moves_wide = {
          {(TERM_W - SEARCH_STEPS + 1) {~moves_in[SEARCH_STEPS-1]}}, moves_in[SEARCH_STEPS-2:0]
        };
        op_c = ((moves_wide >> (Move + 1)) << (Move + 3)) | DownLow;
      end

      sum_1 = op_a ^ op_b ^ op_c;
      carry_1 = (((op_a & op_b) | (op_a & op_c) | (op_b & op_c)) << 1) | TERM_W'(low_in[Move]);
      scaled_next = sum_1 + carry_1;

      // The next candidate is D + reach - 2^15, so it is not above zero exactly
      // when D <= 2^15 - reach, and the limit is reach negated bit by bit.
      reach = (DIST_LOW_W'(moves_in) << 1) | (DIST_LOW_W'(up) << (Move + 1)) |
          (DIST_LOW_W'(1) << Move);
      for (int bit_index = 0; bit_index < DIST_LOW_W - 1; bit_index++) begin
        if (bit_index > Move) limit[bit_index] = !reach[bit_index];
        else limit[bit_index] = (bit_index == Move);
      end
      nonpositive_next = small_in && !reach[DIST_LOW_W-1] &&
          (distance_in[DIST_LOW_W-1:0] <= {1'b0, limit});
    end

    // The last stage hands the final candidate and the one below it to the ring
    // boundary, with the difference of the next step for either. The correction
    // 2 (x - 1) is added here so that stage 0 only selects.
    if (Move == 0) begin : g_candidate
      logic signed [DIST_LOW_W-1:0] offset;
      logic signed [DIST_LOW_W-1:0] offset_below;
      logic [HeadW-1:0] op_a, op_b, op_c;

      assign offset = {!moves_in[SEARCH_STEPS-1], moves_in[SEARCH_STEPS-2:1], up, 1'b1};
      assign offset_below = {!moves_in[SEARCH_STEPS-1], moves_in[SEARCH_STEPS-2:1], up, 1'b0};
      assign op_a = diff_q;
      assign op_b = HeadW'(distance_in) << 1;
      assign op_c = HeadW'(offset_below) << 1;

      always_ff @(posedge clk) begin
        if (load_valid_q) begin
          tail_candidate_q <= load_distance_q;
          tail_term_q <= load_term_q;
          tail_nonpositive_q <= load_nonpositive_q;
        end else begin
          tail_candidate_q <= distance_in + DIST_W'(offset);
          tail_term_q <= scaled_next;
          tail_nonpositive_q <= nonpositive_next;
        end
        tail_below_q <= distance_in + DIST_W'(offset_below);
        tail_diff_q <= diff_q;
        tail_diff_below_q <= (op_a ^ op_b ^ op_c) +
            (((op_a & op_b) | (op_a & op_c) | (op_b & op_c)) << 1);
      end
    end else begin : g_carry
      logic [DIST_W-1:0] distance_q;
      logic signed [TERM_W-1:0] scaled_q;
      logic [Move-1:0] low_q;
      logic nonpositive_q;
      logic [k:0] moves_q;
      logic small_q;

      always_ff @(posedge clk) begin
        scaled_q <= scaled_next;
        low_q <= low_in[Move-1:0];
        nonpositive_q <= nonpositive_next;
        distance_q <= distance_in;
        moves_q <= (k + 1)'((moves_in | (SEARCH_STEPS'(up) << Move)) >> Move);
        small_q <= small_in;
      end
    end
  end


  // ---------------------------------------------------------------------------
  // Tap position
  // ---------------------------------------------------------------------------

  logic [2:0] tap_valid_q;
  logic signed [2:0][TX_W-1:0] tx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q <= '0;
    end else begin
      tap_valid_q <= {
        tap_valid_q[1:0], delay_bcast_i.valid && delay_bcast_i.step && delay_bcast_i.active
      };
    end
  end

  always_ff @(posedge clk) tx_q <= {tx_q[1:0], delay_bcast_i.tx_term};

  // Distance, transmit term, rounding half and capture index in one sum, in
  // 2^-16 sample. Bits above the 16-bit sample index wrap, so 32 bits suffice,
  // and the bits below the phase only feed the carries.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TapSumW-1:0] tap_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    logic [TapSumW-1:0] op_a, op_b, op_c, op_d;
    logic [TapSumW-1:0] sum_1, carry_1, sum_2, carry_2;

    op_a = TapSumW'(stage0_distance_q) << DistShift;
    op_b = TapSumW'(tx_q[2]);
    op_c = TapSumW'(1 << RoundBit);
    op_d = TapSumW'(lane_ctx_i.capture_index) << TX_FRAC;

    sum_1 = op_a ^ op_b ^ op_c;
    carry_1 = ((op_a & op_b) | (op_a & op_c) | (op_b & op_c)) << 1;
    sum_2 = sum_1 ^ carry_1 ^ op_d;
    carry_2 = ((sum_1 & carry_1) | (sum_1 & op_d) | (carry_1 & op_d)) << 1;
    tap_sum = sum_2 + carry_2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_o <= '0;
    end else begin
      tap_o.valid <= tap_valid_q[2];
      tap_o.index <= tap_sum[TX_FRAC+:SAMPLE_INDEX_W];
      tap_o.phase <= tap_sum[TapLow+:PHASE_W];
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  logic [DELAY_LATENCY-1:0] bcast_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcast_valid_q <= '0;
    else begin
      bcast_valid_q <= {
        bcast_valid_q[DELAY_LATENCY-2:0],
        delay_bcast_i.valid && delay_bcast_i.step && delay_bcast_i.active
      };
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      tap_o.valid == bcast_valid_q[DELAY_LATENCY-1]);

  // Loads come with the broadcast of their own slot
  assert property (@(posedge clk) disable iff (!rst_n)
      load_hit |-> delay_bcast_i.valid && (delay_bcast_i.slot == delay_load_i.slot));

  assert property (@(posedge clk) disable iff (!rst_n) load_hit |-> slot_active(
      Cfg, 32'(delay_load_i.slot)
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
      delay_bcast_i.valid && delay_bcast_i.active |-> slot_active(
      Cfg, 32'(delay_bcast_i.slot)
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
