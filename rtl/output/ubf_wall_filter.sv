// Wall filter of a Doppler member: an FIR of T taps across the ensemble, applied
// to every 16-bit halfword of a data beat. Two Booth multipliers work through the
// beat one halfword pair at a time, one cycle per term, so a beat takes 4T cycles.
// Each multiplier adds its product straight into the exact sum of its halfword,
// which starts from the rounding half and is saturated into the output beat once
// the pair's last term is in.
module ubf_wall_filter
  import ubf_pkg::*;
(
    input  logic                                      clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                      rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // The line's own beat (term 0) and its terms, held from valid until ready
    input  logic                                      beat_valid_i,
    output logic                                      beat_ready_o,
    input  logic [   AXI_DATA_W-1:0]                  beat_i,
    input  logic [  WALL_TAPS_W-1:0]                  taps_i,
    input  logic [WALL_TAPS_MAX-1:0][WALL_COEF_W-1:0] coef_i,
    input  logic [WALL_TAPS_MAX-1:1]                  term_counts_i,
    // History beat of term j (1 to T - 1) for the current beat, returned in the cycle after the read
    output logic                                      history_read_o,
    output logic [              1:0]                  history_term_o,
    input  logic [   AXI_DATA_W-1:0]                  history_data_i,
    // Filtered beat
    output logic                                      filtered_valid_o,
    input  logic                                      filtered_ready_i,
    output logic [   AXI_DATA_W-1:0]                  filtered_o,
    output logic                                      saturated_o
);

  localparam int unsigned HalfwordW = 16;
  localparam int unsigned Multipliers = 2;
  localparam int unsigned Pairs = AXI_DATA_W / (HalfwordW * Multipliers);
  localparam int unsigned PairW = $clog2(Pairs);
  localparam int unsigned TermW = $clog2(WALL_TAPS_MAX);
  localparam int unsigned SumW = HalfwordW + WALL_COEF_W + TermW;
  localparam int unsigned BoothDigits = WALL_COEF_W / 2;
  localparam int unsigned BoothRowW = HalfwordW + 2;
  // Bits of the tallest column: a row per digit, a constant or carry bit, the
  // rounding half and the sum so far, with some room
  localparam int unsigned ColumnBits = BoothDigits + 4;
  // Pairs below this one wait in the hold register, so the output beat is needed
  // only from this pair on.
  localparam int unsigned HeldPairs = 2;

  typedef logic [Multipliers-1:0][HalfwordW-1:0] pair_t;
  typedef logic [SumW-1:0] sum_row_t;
  typedef sum_row_t [1:0] sum_pair_t;
  typedef logic [ColumnBits-1:0] column_t;
  typedef column_t [SumW-1:0] columns_t;
  typedef int unsigned heights_t[SumW];

  // The constant bits that the rows carry must add up to the sign extension of
  // every row, which is minus the weight of each row's sign bit.
  function automatic sum_row_t sign_extension();
    sum_row_t total = '0;
    for (int digit = 0; digit < BoothDigits; digit++) begin
      total -= sum_row_t'(1) << (BoothRowW - 1 + 2 * digit);
    end
    return total;
  endfunction

  function automatic sum_row_t folded_constant();
    sum_row_t bits = '0;
    for (int digit = 0; digit < BoothDigits; digit++) bits[2*digit+BoothRowW] = 1'b1;
    bits[BoothRowW-1] = 1'b1;
    bits[SumW-1] = 1'b1;
    return bits;
  endfunction

  if (sign_extension() != folded_constant()) begin : g_constant_check
    $error("ubf_wall_filter: the folded constant is not the sign extension of the rows");
  end

  logic filtered_valid_q;
  logic output_free;

  // Issue
  logic [PairW-1:0] pair_q;
  logic [TermW-1:0] term_q;
  logic last_term_q;
  logic issue;

  assign output_free = !filtered_valid_q || filtered_ready_i;

  // A beat starts only when it is offered. The first pair that is not held waits
  // until the output beat is free, because from it on results go there directly.
  always_comb begin
    if (term_q != '0) issue = 1'b1;
    else if (pair_q == '0) issue = beat_valid_i;
    else if (pair_q == PairW'(HeldPairs)) issue = output_free;
    else issue = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= '0;
      term_q <= '0;
      last_term_q <= 1'b0;
    end else if (issue) begin
      if (last_term_q) begin
        pair_q <= pair_q + 1'b1;
        term_q <= '0;
        last_term_q <= 1'b0;
      end else begin
        term_q <= term_q + 1'b1;
        last_term_q <= WALL_TAPS_W'(term_q) + WALL_TAPS_W'(2) == taps_i;
      end
    end
  end

  // The beat is taken in the cycle that issues its last term. That term's history
  // read goes out in the same cycle, so the engine answers it from the beat that
  // it has just given up, and its coefficient is already on its way.
  assign beat_ready_o   = pair_q == PairW'(Pairs - 1) && last_term_q;
  assign history_read_o = term_q != '0;
  assign history_term_o = term_q;

  // Select stage
  // The term and the pair are decoded at issue, so the coefficient and the operand
  // are each taken with one AND-OR per bit rather than a tree of multiplexers.
  logic [WALL_TAPS_MAX-1:0] term_counts;
  logic [WALL_TAPS_MAX-1:0] coef_select;
  logic [WALL_COEF_W-1:0] coef;
  logic [WALL_COEF_W-1:0] select_coef_q;
  logic [Pairs-1:0] select_own_q;
  logic [Pairs-1:0] select_history_q;
  logic select_first_q;
  logic select_last_q;
  pair_t [Pairs-1:0] beat_pairs;
  pair_t [Pairs-1:0] history_pairs;
  pair_t selected;

  // A term that does not count gets a zero coefficient
  assign term_counts = {term_counts_i, 1'b1};

  always_comb begin
    coef = '0;
    for (int term = 0; term < WALL_TAPS_MAX; term++) begin
      coef_select[term] = term_q == TermW'(term) && term_counts[term];
      coef |= {WALL_COEF_W{coef_select[term]}} & coef_i[term];
    end
  end

  always_ff @(posedge clk) begin
    select_coef_q <= coef;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_own_q <= '0;
      select_history_q <= '0;
      select_first_q <= 1'b0;
      select_last_q <= 1'b0;
    end else begin
      for (int pair = 0; pair < Pairs; pair++) begin
        select_own_q[pair] <= pair_q == PairW'(pair) && term_q == '0;
        select_history_q[pair] <= pair_q == PairW'(pair) && term_q != '0;
      end
      select_first_q <= term_q == '0;
      select_last_q  <= last_term_q;
    end
  end

  assign beat_pairs = beat_i;
  assign history_pairs = history_data_i;

  always_comb begin
    selected = '0;
    for (int pair = 0; pair < Pairs; pair++) begin
      selected |= ({$bits(pair_t) {select_own_q[pair]}} & beat_pairs[pair]) |
          ({$bits(pair_t) {select_history_q[pair]}} & history_pairs[pair]);
    end
  end

  // Booth digits of the coefficient, shared by both multipliers
  logic [BoothDigits-1:0] booth_one_q;
  logic [BoothDigits-1:0] booth_two_q;
  logic [BoothDigits-1:0] booth_negative_q;
  pair_t operand_q;
  logic multiply_first_q;
  logic multiply_last_q;

  logic [BoothDigits-1:0] booth_one;
  logic [BoothDigits-1:0] booth_two;

  always_comb begin
    for (int digit = 0; digit < BoothDigits; digit++) begin
      logic high;
      logic middle;
      logic low;
      high = select_coef_q[2*digit+1];
      middle = select_coef_q[2*digit];
      low = (digit == 0) ? 1'b0 : select_coef_q[2*digit-1];
      booth_one[digit] = middle ^ low;
      booth_two[digit] = (high && !middle && !low) || (!high && middle && low);
    end
  end

  always_ff @(posedge clk) begin
    booth_one_q <= booth_one;
    booth_two_q <= booth_two;
    for (int digit = 0; digit < BoothDigits; digit++) begin
      booth_negative_q[digit] <= select_coef_q[2*digit+1];
    end
    operand_q <= selected;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiply_first_q <= 1'b0;
      multiply_last_q  <= 1'b0;
    end else begin
      multiply_first_q <= select_first_q;
      multiply_last_q  <= select_last_q;
    end
  end

  // Multiply and accumulate
  // Dadda reduction of the bit columns to two rows. The adder cells of the library
  // drive inverted outputs, so every stage works on the complement of the bits that
  // the stage before made, and we keep track of which bits are inverted. A bit
  // that skips a stage needs an inverter, so the newest bits of a column go into
  // the adders first.
  function automatic sum_pair_t compress(input columns_t columns, input heights_t heights);
    columns_t bits = columns;
    columns_t inverted = '0;
    heights_t height = heights;
    int unsigned tallest = 0;
    int unsigned target = 2;
    logic stage_inverted = 1'b0;
    sum_pair_t rows = '0;

    for (int column = 0; column < SumW; column++) begin
      if (height[column] > tallest) tallest = height[column];
    end
    while (target * 3 / 2 < tallest) target = target * 3 / 2;

    while (tallest > 2) begin
      columns_t next_bits = '0;
      columns_t next_inverted = '0;
      heights_t next_height = '{default: 0};
      for (int column = 0; column < SumW; column++) begin
        int unsigned taken = 0;
        while (height[column] - taken + next_height[column] > target &&
               height[column] - taken >= 2) begin
          logic a;
          logic b;
          logic c;
          logic sum;
          logic carry;
          logic outputs_inverted;
          a = bits[column][taken] ^ (inverted[column][taken] != stage_inverted);
          b = bits[column][taken+1] ^ (inverted[column][taken+1] != stage_inverted);
          if (height[column] - taken + next_height[column] - target >= 2 &&
              height[column] - taken >= 3) begin
            // Full adder on bits of the stage's polarity, outputs in the other
            c = bits[column][taken+2] ^ (inverted[column][taken+2] != stage_inverted);
            sum = !(a ^ b ^ c);
            carry = !((a && b) || (a && c) || (b && c));
            outputs_inverted = !stage_inverted;
            taken += 3;
          end else if (!stage_inverted) begin
            // Half adder
            sum = !(a ^ b);
            carry = !(a && b);
            outputs_inverted = 1'b1;
            taken += 2;
          end else begin
            sum = a ^ b;
            carry = !(a || b);
            outputs_inverted = 1'b0;
            taken += 2;
          end
          next_bits[column][next_height[column]] = sum;
          next_inverted[column][next_height[column]] = outputs_inverted;
          next_height[column]++;
          if (column + 1 < SumW) begin
            next_bits[column+1][next_height[column+1]] = carry;
            next_inverted[column+1][next_height[column+1]] = outputs_inverted;
            next_height[column+1]++;
          end
        end
        for (int unsigned rest = taken; rest < height[column]; rest++) begin
          next_bits[column][next_height[column]] = bits[column][rest];
          next_inverted[column][next_height[column]] = inverted[column][rest];
          next_height[column]++;
        end
      end
      bits = next_bits;
      inverted = next_inverted;
      height = next_height;
      tallest = target;
      target = (target * 2 + 2) / 3;
      stage_inverted = !stage_inverted;
    end

    for (int column = 0; column < SumW; column++) begin
      for (int unsigned row = 0; row < 2; row++) begin
        rows[row][column] = bits[column][row] ^ inverted[column][row];
      end
    end
    return rows;
  endfunction

  // The sums need neither a valid bit nor a reset. Garbage from idle cycles sits
  // in them only before a first term, which replaces it.
  logic signed [SumW-1:0] sum_q[Multipliers];
  logic sum_last_q;

  for (genvar lane = 0; lane < Multipliers; lane++) begin : g_lane
    logic [BoothRowW-1:0] multiplicand;
    sum_pair_t reduced;

    assign multiplicand = BoothRowW'($signed(operand_q[lane]));

    // Each row is a digit times the operand, with its sign bit inverted and the
    // sign extension of all rows folded into constant bits. The constant bits go
    // into free places above the rows, and the +1 of a negative digit into the
    // free place below the next row.
    always_comb begin
      columns_t columns;
      heights_t heights;
      columns = '0;
      heights = '{default: 0};
      for (int digit = 0; digit < BoothDigits; digit++) begin
        logic [BoothRowW-1:0] multiple;
        multiple = ({BoothRowW{booth_one_q[digit]}} & multiplicand) |
            ({BoothRowW{booth_two_q[digit]}} & {multiplicand[BoothRowW-2:0], 1'b0});
        multiple = multiple ^ {BoothRowW{booth_negative_q[digit]}};
        multiple[BoothRowW-1] = !multiple[BoothRowW-1];
        for (int position = 0; position < BoothRowW; position++) begin
          columns[2*digit+position][heights[2*digit+position]] = multiple[position];
          heights[2*digit+position]++;
        end
        columns[2*digit+BoothRowW][heights[2*digit+BoothRowW]] = 1'b1;
        heights[2*digit+BoothRowW]++;
        if (digit > 0) begin
          columns[2*digit-2][heights[2*digit-2]] = booth_negative_q[digit-1];
          heights[2*digit-2]++;
        end
      end
      columns[2*BoothDigits-2][heights[2*BoothDigits-2]] = booth_negative_q[BoothDigits-1];
      heights[2*BoothDigits-2]++;
      columns[BoothRowW-1][heights[BoothRowW-1]] = 1'b1;
      heights[BoothRowW-1]++;
      columns[SumW-1][heights[SumW-1]] = 1'b1;
      heights[SumW-1]++;

      // A first term starts from the rounding half instead of the sum
      columns[WALL_COEF_FRAC-1][heights[WALL_COEF_FRAC-1]] = multiply_first_q;
      heights[WALL_COEF_FRAC-1]++;
      for (int column = 0; column < SumW; column++) begin
        columns[column][heights[column]] = sum_q[lane][column] && !multiply_first_q;
        heights[column]++;
      end

      reduced = compress(columns, heights);
    end

    always_ff @(posedge clk) begin
      sum_q[lane] <= reduced[0] + reduced[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sum_last_q <= 1'b0;
    else sum_last_q <= multiply_last_q;
  end

  // Scale and saturate
  localparam int unsigned SignBits = SumW - WALL_COEF_FRAC - HalfwordW + 1;

  pair_t result;
  logic [Multipliers-1:0] clipped;

  always_comb begin
    for (int lane = 0; lane < Multipliers; lane++) begin
      logic [SignBits-1:0] sign_bits;
      sign_bits = sum_q[lane][SumW-1-:SignBits];
      clipped[lane] = !(&sign_bits || !(|sign_bits));
      if (!clipped[lane]) result[lane] = sum_q[lane][WALL_COEF_FRAC+:HalfwordW];
      else if (sum_q[lane][SumW-1]) result[lane] = {1'b1, {(HalfwordW - 1) {1'b0}}};
      else result[lane] = {1'b0, {(HalfwordW - 1) {1'b1}}};
    end
  end

  // Output beat
  logic [PairW-1:0] write_pair_q;
  logic final_write;
  pair_t [HeldPairs-1:0] hold_q;
  logic hold_saturated_q;
  pair_t [Pairs-1:0] filtered_q;
  logic saturated_q;

  assign final_write = sum_last_q && write_pair_q == PairW'(Pairs - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pair_q <= '0;
      filtered_valid_q <= 1'b0;
      hold_saturated_q <= 1'b0;
      saturated_q <= 1'b0;
    end else begin
      if (sum_last_q) write_pair_q <= write_pair_q + 1'b1;

      if (final_write) filtered_valid_q <= 1'b1;
      else if (filtered_ready_i) filtered_valid_q <= 1'b0;

      if (sum_last_q) begin
        if (write_pair_q == '0) hold_saturated_q <= |clipped;
        else if (write_pair_q < PairW'(HeldPairs)) hold_saturated_q <= hold_saturated_q || |clipped;
        else if (write_pair_q == PairW'(HeldPairs)) saturated_q <= hold_saturated_q || |clipped;
        else saturated_q <= saturated_q || |clipped;
      end
    end
  end

  // Write strobes, one per pair, decoded a cycle ahead. Each strobe has a
  // register of its own for the complement, so a written bit maps onto one
  // AND-OR cell instead of a multiplexer.
  logic [Pairs-1:0] write_q;
  logic [Pairs-1:0] keep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q <= '0;
      keep_q  <= '1;
    end else begin
      for (int pair = 0; pair < Pairs; pair++) begin
        write_q[pair] <= multiply_last_q && write_pair_q == PairW'(pair);
        keep_q[pair]  <= !(multiply_last_q && write_pair_q == PairW'(pair));
      end
    end
  end

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_pair
    if (pair < HeldPairs) begin : g_held
      always_ff @(posedge clk) begin
        hold_q[pair] <= ({$bits(
            pair_t
        ) {write_q[pair]}} & result) | ({$bits(
            pair_t
        ) {keep_q[pair]}} & hold_q[pair]);
        filtered_q[pair] <= ({$bits(
            pair_t
        ) {write_q[Pairs-1]}} & hold_q[pair]) | ({$bits(
            pair_t
        ) {keep_q[Pairs-1]}} & filtered_q[pair]);
      end
    end else begin : g_direct
      always_ff @(posedge clk) begin
        filtered_q[pair] <= ({$bits(pair_t) {write_q[pair]}} & result) |
            ({$bits(pair_t) {keep_q[pair]}} & filtered_q[pair]);
      end
    end
  end

  assign filtered_valid_o = filtered_valid_q;
  assign filtered_o = filtered_q;
  assign saturated_o = saturated_q;

`ifndef SYNTHESIS
  // Inputs held by the engine
  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ) && $stable(
      taps_i
  ) && $stable(
      coef_i
  ) && $stable(
      term_counts_i
  ));

  taps_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_i |-> taps_i >= WALL_TAPS_W'(2) && taps_i <= WALL_TAPS_W'(WALL_TAPS_MAX));

  // Beat handshake and history reads
  ready_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) beat_ready_o |-> beat_valid_i);

  read_within_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_read_o |-> beat_valid_i && WALL_TAPS_W'(history_term_o) < taps_i);

  // Output beat
  filtered_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      filtered_valid_o && !filtered_ready_i |=> filtered_valid_o && $stable(
      filtered_o
  ) && $stable(
      saturated_o
  ));

  strobe_matches_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_q == Pairs'(sum_last_q) << write_pair_q && keep_q == ~write_q);

  no_write_into_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_last_q && write_pair_q >= PairW'(HeldPairs) |-> !filtered_valid_q);
`endif

endmodule
