// Focus delay engine of one lane.
//
// Each pair keeps its tap position K, the midpoint variable h = 256 d^2 - Z^2 with
// Z = 16 T + 1/2 - K, and the pair term P = c K + D_e in two register files. In its
// slot a step adds P and the beam term to h, which lands h on K + m_c, and four
// non-restoring moves of 8 down to 1 and a final correction find the largest K
// with Z >= 0 or h >= 0. P takes the move of the previous step at the start of
// the next pass, so it is written back early and the rest at the end.
module ubf_delay_engine
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    // The reach check holds for the terms of a legal firing only, so a harness
    // that drives free broadcasts turns it off.
    parameter bit CheckReach = 1'b1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                        [lane_w(Cfg)-1:0] lane_index_i,
    // Only the capture index and the transmit slope are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_lane_ctx_t                                 lane_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ubf_delay_pkg::delay_bcast_t                   delay_bcast_i,
    // The element position is kept by the apodization.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_delay_pkg::delay_load_t                    delay_load_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubf_tap_t                                      tap_o
);

  import ubf_delay_pkg::*;

  localparam int unsigned Pairs = pairs_per_lane(Cfg);
  localparam int unsigned AddrW = (Pairs <= 2) ? 1 : $clog2(Pairs);
  localparam int unsigned Moves = SEARCH_MOVES;

  localparam int unsigned KW = TAP_POS_W;
  localparam int unsigned HW = TERM_W;
  localparam int unsigned PW = PAIR_TERM_W;
  localparam int unsigned OW = OFFSET_W;
  // Offset limit for the test Z >= 0, one bit wider than the offsets
  localparam int unsigned LW = OW + 1;

  // P is split so that its low part fills one word of 46 bits, written early
  localparam int unsigned PEarlyW = 46;
  localparam int unsigned PLateW = PW - PEarlyW;
  localparam int unsigned StateW = PLateW + 1 + OW + HW + KW;

  // Pass stages: c0 read, c1 load and update of P, c2 step, c3 to c6 moves,
  // c7 correction, c8 write-back
  localparam int unsigned MoveStage = 3;
  localparam int unsigned CorrectStage = MoveStage + Moves;
  localparam int unsigned WriteStage = CorrectStage + 1;

  typedef logic [HW-1:0] term_t;

  if (DELAY_LATENCY != WriteStage + 1 || FINAL_BASE_LAG != CorrectStage ||
      FRACTION_LAG != MoveStage || FRACTION_STAGES != Moves + 1 ||
      TERM_FRAC != CENTRE_SLOPE_W - 1)
  begin : g_timing_check
    $error("ubf_delay_engine: pipeline or formats do not match ubf_delay_pkg");
  end

  // Three-operand sum for a c that is zero below bit TERM_FRAC, the integer grid
  // of h. The carry-save layer covers only the bits from there up, b takes the
  // empty carry row below, and cin enters the carry chain of the add.
  localparam term_t UpperMask = {HW{1'b1}} << TERM_FRAC;

  function automatic term_t add3(input term_t a, input term_t b, input term_t c, input logic cin);
    term_t sum;
    term_t carry;
    sum = ((a ^ b ^ c) & UpperMask) | (a & ~UpperMask);
    carry = ((((a & b) | (a & c) | (b & c)) & UpperMask) << 1) | (b & ~UpperMask);
    return sum + carry + term_t'(cin);
  endfunction

  // Control of one pass
  typedef struct packed {
    logic              access;
    logic              search;
    logic              stepping;
    logic [SLOT_W-1:0] slot;
  } pass_t;

  pass_t pass_q[WriteStage];

  // ---------------------------------------------------------------------------
  // c0: state read
  // ---------------------------------------------------------------------------

  logic state_re;
  logic [StateW-1:0] state_rdata;
  logic state_we;
  logic [StateW-1:0] state_wdata;
  logic pair_re;
  logic [PEarlyW-1:0] pair_rdata;
  logic pair_we;
  logic [PEarlyW-1:0] pair_wdata;

  // The file enables are held off while rst_n is low, before the pass registers
  // have been reset.
  assign state_re = delay_bcast_i.valid && delay_bcast_i.active && rst_n;
  assign pair_re = state_re;

  ubf_ram_1r1w #(
      .Depth(Pairs),
      .Width(StateW)
  ) u_state_ram (
      .clk    (clk),
      .we_i   (state_we),
      .waddr_i(AddrW'(pass_q[WriteStage-1].slot)),
      .wdata_i(state_wdata),
      .wmask_i('1),
      .re_i   (state_re),
      .raddr_i(AddrW'(delay_bcast_i.slot)),
      .rdata_o(state_rdata)
  );

  ubf_ram_1r1w #(
      .Depth(Pairs),
      .Width(PEarlyW)
  ) u_pair_ram (
      .clk    (clk),
      .we_i   (pair_we),
      .waddr_i(AddrW'(pass_q[1].slot)),
      .wdata_i(pair_wdata),
      .wmask_i('1),
      .re_i   (pair_re),
      .raddr_i(AddrW'(delay_bcast_i.slot)),
      .rdata_o(pair_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q[0] <= '0;
    end else begin
      pass_q[0].access <= state_re;
      pass_q[0].search <= state_re && delay_bcast_i.step;
      pass_q[0].stepping <= state_re && delay_bcast_i.step && !delay_bcast_i.first;
      pass_q[0].slot <= delay_bcast_i.slot;
    end
  end

  for (genvar stage = 1; stage < WriteStage; stage++) begin : g_pass
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) pass_q[stage] <= '0;
      else pass_q[stage] <= pass_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // c1: the load in place of the read, Z at the landing, and P plus the move of
  // the previous step
  // ---------------------------------------------------------------------------

  logic load_hit;
  logic [KW-1:0] read_tap;
  term_t read_term;
  logic [PW-1:0] stored_pair;

  assign load_hit = delay_load_i.valid && (7'(lane_index_i) == delay_load_i.lane);

  always_comb begin
    if (load_hit) begin
      read_tap = delay_load_i.tap;
      read_term = delay_load_i.term;
    end else begin
      read_tap = state_rdata[KW-1:0];
      read_term = state_rdata[KW+:HW];
    end
  end

  assign stored_pair = {state_rdata[StateW-1-:PLateW], pair_rdata};

  // Integer part of Z at the landing K + m_c. In passes without a search the
  // base is taken as zero at both ends, so K passes through whatever the
  // broadcast carries.
  logic signed [CENTRE_SLOPE_W-1:0] slope;
  logic signed [CENTRE_MOVE_W-1:0] centre;
  logic signed [KW-1:0] z_int;
  logic [KW-1:0] base;
  logic [KW-1:0] landing_move;

  assign slope = centre_slope(lane_ctx_i.tx_slope);
  assign centre = centre_move(lane_ctx_i.tx_slope);
  assign base = pass_q[0].search ? delay_bcast_i.base : '0;
  assign landing_move = pass_q[0].stepping ? KW'(centre) : '0;

  assign z_int = base - read_tap - landing_move;

  // The previous step moved K by m_c (unless it was step 0) plus its offset o, so
  // P takes delta = c m_c + c o. Every pass applies this and clears o, so a pass
  // without a step writes back the same state in this form.
  localparam int unsigned Digits = (OW + 1) / 2;

  typedef logic [PW-1:0] pair_t;

  if (Digits != 3) begin : g_digit_check
    $error("ubf_delay_engine: the move term is built for three offset digits");
  end

  // Radix-4 digits of o from -2 to 2, so c o takes three rows
  logic signed [OW-1:0] stored_offset;
  logic stored_moved;
  logic [Digits-1:0] digit_neg;
  logic [Digits-1:0] digit_one;
  logic [Digits-1:0] digit_two;

  assign stored_offset = state_rdata[KW+HW+:OW];
  assign stored_moved  = state_rdata[KW+HW+OW];

  always_comb begin
    logic [2*Digits:0] bits;
    bits = {{(2 * Digits - OW) {stored_offset[OW-1]}}, stored_offset, 1'b0};
    for (int digit = 0; digit < Digits; digit++) begin
      digit_neg[digit] = bits[2*digit+2];
      digit_one[digit] = bits[2*digit+1] ^ bits[2*digit];
      digit_two[digit] = bits[2*digit+2-:3] == 3'b100 || bits[2*digit+2-:3] == 3'b011;
    end
  end

  // Each signed row has its sign bit flipped and no extension, and the constant
  // that this takes out of the sum sits above the row of digit 0, which is
  // widened to make room for it. A negative digit inverts its row, and its +1
  // enters at bit 0 of a carry row.
  function automatic int unsigned digit_width(input int unsigned digit);
    return CENTRE_SLOPE_W + 1 + 2 * ((digit == 0) ? 1 : digit);
  endfunction

  function automatic pair_t sign_constant();
    pair_t total;
    total = -(pair_t'(1) << (CENTRE_TERM_W - 1));
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      total = total - (pair_t'(1) << (digit_width(digit) - 1));
    end
    return total;
  endfunction

  localparam pair_t SignConstant = sign_constant();

  if (SignConstant[digit_width(0)-1:0] != '0) begin : g_constant_check
    $error("ubf_delay_engine: the sign constant overlaps the row of digit 0");
  end

  pair_t move_row[Digits+1];

  always_comb begin
    move_row[0] = stored_moved ? pair_t'(delay_bcast_i.centre_term) : '0;
    move_row[0][CENTRE_TERM_W-1] = !move_row[0][CENTRE_TERM_W-1];
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      pair_t magnitude;
      pair_t row;
      magnitude = '0;
      if (digit_one[digit]) magnitude = pair_t'(slope);
      if (digit_two[digit]) magnitude = pair_t'(slope) << 1;
      row = ((magnitude << (2 * digit)) ^
             {PW{digit_neg[digit]}}) & ~({PW{1'b1}} << digit_width(digit));
      row[digit_width(digit)-1] = !row[digit_width(digit)-1];
      move_row[digit+1] = row;
    end
    move_row[1] = move_row[1] | SignConstant;
  end

  // P and the move term in three carry-save layers and one add. The rows join
  // in the order their digits settle, and the pair term of a load is selected
  // after the add, which keeps the late load select off the whole tree.
  pair_t pair_sum  [Digits];
  pair_t pair_carry[Digits];

  always_comb begin
    pair_t sum;
    pair_t carry;
    sum   = stored_pair;
    carry = move_row[0];
    for (int unsigned digit = 0; digit < Digits; digit++) begin
      pair_t row;
      row = move_row[digit+1];
      pair_sum[digit] = sum ^ carry ^ row;
      pair_carry[digit] = (((sum & carry) | (sum & row) | (carry & row)) << 1) |
          pair_t'(digit_neg[digit]);
      sum = pair_sum[digit];
      carry = pair_carry[digit];
    end
  end

  term_t read_term_q;
  pair_t pair_next_q;
  logic signed [KW-1:0] landing_z_q;

  always_ff @(posedge clk) begin
    read_term_q <= read_term;
    pair_next_q <= load_hit ? delay_load_i.pair_term : pair_sum[Digits-1] + pair_carry[Digits-1];
    landing_z_q <= z_int;
  end

  // ---------------------------------------------------------------------------
  // c2: P written back, and the step h + P + beam term
  // ---------------------------------------------------------------------------

  assign pair_we = pass_q[1].access && rst_n;
  assign pair_wdata = pair_next_q[PEarlyW-1:0];

  // Offsets are compared with floor(Z0) held to the reach of the search
  logic signed [LW-1:0] limit;

  localparam logic signed [KW-1:0] LimitMax = KW'(1 << Moves);

  always_comb begin
    if (landing_z_q > LimitMax) limit = LW'(LimitMax);
    else if (landing_z_q < -LimitMax) limit = -LW'(LimitMax);
    else limit = LW'(landing_z_q);
  end

  // Passes without a step keep h, selected after the add rather than by
  // clearing the operands ahead of it
  logic  stepping;
  term_t pair_step;
  term_t beam_step;
  term_t step_sum;
  term_t step_carry;

  assign stepping = pass_q[1].stepping;
  assign pair_step = term_t'(signed'(pair_next_q));
  assign beam_step = term_t'(signed'(delay_bcast_i.beam_term)) << (TERM_FRAC - BEAM_TERM_FRAC);
  assign step_sum = pair_step ^ beam_step ^ read_term_q;
  assign step_carry = ((pair_step & beam_step) | (pair_step & read_term_q) |
                       (beam_step & read_term_q)) << 1;

  // Search registers, index k holds the state before the move of 2^(Moves-1-k)
  term_t search_term_q[Moves+1];
  logic signed [KW-1:0] search_z_q[Moves+1];
  logic signed [OW-1:0] search_offset_q[Moves+1];
  logic signed [LW-1:0] search_limit_q[Moves+1];
  logic search_z_nonneg_q[Moves+1];
  logic [PLateW-1:0] search_pair_q[Moves+1];

  always_ff @(posedge clk) begin
    search_term_q[0] <= stepping ? step_sum + step_carry : read_term_q;
    search_z_q[0] <= landing_z_q;
    search_offset_q[0] <= '0;
    search_limit_q[0] <= limit;
    search_z_nonneg_q[0] <= landing_z_q >= 0;
    search_pair_q[0] <= pair_next_q[PW-1:PEarlyW];
  end

  // ---------------------------------------------------------------------------
  // c3 to c6: non-restoring moves
  // ---------------------------------------------------------------------------

  // At K + offset, Z = Z0 - offset, and a move by delta adds
  // 2 delta Z0 - delta (2 offset + delta) to h. Z0 joins its integer part, which
  // travels with the pair, to the fraction, which the broadcast carries for the
  // slot of each stage. Z >= 0 exactly when offset <= floor(Z0).
  for (genvar k = 0; k < Moves; k++) begin : g_move
    localparam int unsigned Shift = Moves - 1 - k;

    logic search;
    logic up;
    term_t z_operand;
    term_t constant_operand;
    logic signed [OW-1:0] offset_next;
    logic signed [LW:0] margin;

    assign search = pass_q[MoveStage+k-1].search;

    // The position passes when Z >= 0 or h >= 0, and then the search moves up
    assign up = search_z_nonneg_q[k] || !search_term_q[k][HW-1];

    always_comb begin
      logic signed [2*Moves+2:0] offset_term;

      z_operand = term_t'(signed'({search_z_q[k], delay_bcast_i.fraction[k]})) << Shift;
      offset_term = (2 * Moves + 3)'(search_offset_q[k]) <<< (Shift + 1);
      if (up) offset_term = -offset_term;
      else z_operand = ~z_operand;
      offset_term = offset_term - (2 * Moves + 3)'(1 << (2 * Shift));
      constant_operand = term_t'(offset_term) << TERM_FRAC;
      if (!search) begin
        z_operand = '0;
        constant_operand = '0;
      end

      offset_next = search_offset_q[k];
      if (search) begin
        offset_next = up ? search_offset_q[k] + OW'(1 << Shift) :
            search_offset_q[k] - OW'(1 << Shift);
      end
      margin = (LW + 1)'(search_limit_q[k]) - (LW + 1)'(offset_next);
    end

    always_ff @(posedge clk) begin
      search_term_q[k+1] <= add3(search_term_q[k], z_operand, constant_operand, search && !up);
      search_z_q[k+1] <= search_z_q[k];
      search_offset_q[k+1] <= offset_next;
      search_limit_q[k+1] <= search_limit_q[k];
      search_z_nonneg_q[k+1] <= margin >= 0;
      search_pair_q[k+1] <= search_pair_q[k];
    end
  end

  // ---------------------------------------------------------------------------
  // c7: correction, K recovered from the integer part of Z
  // ---------------------------------------------------------------------------

  // After the moves the answer is the position reached or the one below it
  logic final_search;
  logic correct;
  logic signed [OW-1:0] final_offset;
  logic [KW-1:0] final_base;
  term_t correct_z;
  term_t correct_constant;
  logic signed [OW:0] correct_offset;

  assign final_search = pass_q[CorrectStage-1].search;
  assign correct = final_search && !search_z_nonneg_q[Moves] && search_term_q[Moves][HW-1];
  assign final_offset = search_offset_q[Moves] - OW'(correct);
  assign final_base = final_search ? delay_bcast_i.final_base : '0;

  // One move down adds 2 offset - 1 - 2 Z0 to h
  assign correct_offset = ((OW + 1)'(search_offset_q[Moves]) <<< 1) - (OW + 1)'(1);

  always_comb begin
    correct_z = '0;
    correct_constant = '0;
    if (correct) begin
      correct_z = ~term_t'(signed'({search_z_q[Moves], delay_bcast_i.fraction[Moves]}));
      correct_constant = term_t'(correct_offset) << TERM_FRAC;
    end
  end

  // K = base - Z0 + offset, so the final K is base + ~Z0 + offset + 1 - correct
  term_t write_term_q;
  logic [KW-1:0] write_tap_q;
  logic signed [OW-1:0] write_offset_q;
  logic [PLateW-1:0] write_pair_q;

  always_ff @(posedge clk) begin
    write_term_q <= add3(search_term_q[Moves], correct_z, correct_constant, correct);
    write_tap_q <= final_base + ~search_z_q[Moves] + KW'(search_offset_q[Moves]) + KW'(!correct);
    write_offset_q <= final_offset;
    write_pair_q <= search_pair_q[Moves];
  end

  // ---------------------------------------------------------------------------
  // c8: write-back and tap position
  // ---------------------------------------------------------------------------

  pass_t write_pass;

  assign write_pass = pass_q[WriteStage-1];
  assign state_we = write_pass.access && rst_n;
  assign state_wdata = {
    write_pair_q, write_pass.stepping, write_offset_q, write_term_q, write_tap_q
  };

  localparam int unsigned TapSumW = SAMPLE_INDEX_W + PHASE_W;

  logic [TapSumW-1:0] tap_sum;

  assign tap_sum = TapSumW'(write_tap_q) + (TapSumW'(lane_ctx_i.capture_index) << PHASE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_o <= '0;
    end else begin
      tap_o.valid <= write_pass.search;
      tap_o.index <= tap_sum[PHASE_W+:SAMPLE_INDEX_W];
      tap_o.phase <= tap_sum[PHASE_W-1:0];
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  logic [DELAY_LATENCY-1:0] bcast_search_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcast_search_q <= '0;
    else begin
      bcast_search_q <= {
        bcast_search_q[DELAY_LATENCY-2:0],
        delay_bcast_i.valid && delay_bcast_i.step && delay_bcast_i.active
      };
    end
  end

  tap_at_delay_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_o.valid == bcast_search_q[DELAY_LATENCY-1]);

  // Loads arrive the cycle after the broadcast of their slot, in a pass without a step
  load_after_own_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_hit |-> pass_q[0].access && !pass_q[0].search && (pass_q[0].slot == delay_load_i.slot));

  broadcast_active_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_bcast_i.valid && delay_bcast_i.active |-> slot_active(
      Cfg, 32'(delay_bcast_i.slot)
  ));

  // A search that ends at either edge of its reach (-16 or +15) has probably
  // missed the tap position, because the range-step bound keeps every answer
  // within 13 of the centre move.
  search_within_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
      CheckReach && final_search |->
      final_offset != OW'(1 << Moves) && final_offset != OW'((1 << Moves) - 1))
  else $error("ubf_delay_engine: search of slot %0d ended at offset %0d, the edge of its reach",
              pass_q[CorrectStage-1].slot, final_offset);

  // One writer: every read returns the last write-back of its slot, which is the
  // loop's own result with the load in place of a read, and the write-back came
  // one period earlier.
  logic [StateW-1:0] state_shadow[Pairs];
  logic [PEarlyW-1:0] pair_shadow[Pairs];
  logic [Pairs-1:0] state_valid;
  logic [Pairs-1:0] pair_valid;
  logic [Pairs-1:0][3:0] state_age;
  logic state_expect_valid_q;
  logic [StateW-1:0] state_expect_q;
  logic pair_expect_valid_q;
  logic [PEarlyW-1:0] pair_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_valid <= '0;
      pair_valid <= '0;
      state_age <= '0;
      state_expect_valid_q <= 1'b0;
      pair_expect_valid_q <= 1'b0;
    end else begin
      for (int pair = 0; pair < Pairs; pair++) begin
        if (state_age[pair] != 4'hf) state_age[pair] <= state_age[pair] + 1'b1;
      end
      if (state_we) begin
        state_shadow[AddrW'(write_pass.slot)] <= state_wdata;
        state_valid[AddrW'(write_pass.slot)] <= 1'b1;
        state_age[AddrW'(write_pass.slot)] <= '0;
      end
      if (pair_we) begin
        pair_shadow[AddrW'(pass_q[1].slot)] <= pair_wdata;
        pair_valid[AddrW'(pass_q[1].slot)] <= 1'b1;
      end
      state_expect_valid_q <= state_re && state_valid[AddrW'(delay_bcast_i.slot)];
      state_expect_q <= state_shadow[AddrW'(delay_bcast_i.slot)];
      pair_expect_valid_q <= pair_re && pair_valid[AddrW'(delay_bcast_i.slot)];
      pair_expect_q <= pair_shadow[AddrW'(delay_bcast_i.slot)];
    end
  end

  state_read_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_expect_valid_q |-> state_rdata == state_expect_q);

  pair_read_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_expect_valid_q |-> pair_rdata == pair_expect_q);

  state_written_one_period_before :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_re && state_valid[AddrW'(delay_bcast_i.slot)] |->
      state_age[AddrW'(delay_bcast_i.slot)] == 4'(SLOTS - WriteStage - 1));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
