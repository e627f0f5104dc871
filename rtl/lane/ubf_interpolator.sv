// Four-tap, sixteen-phase fractional-delay interpolator.
//
// The coefficient table holds every coefficient as radix-4 digits from -2 to
// 2, so a tap adds one row per digit, and the taps enter in offset binary, so
// every row is a plain 13-bit pattern. The sign and offset corrections of a
// phase fold into one constant row, which the table holds as well. The first stage
// reduces the rows to a sum and a carry row, and the second adds them and keeps
// four fraction bits below the sample LSB, rounded half up.
module ubf_interpolator
  import ubf_pkg::*;
#(
    localparam int unsigned OutW = SAMPLE_W + 5
) (
    input  logic                                    clk,
    input  logic        [        3:0][SAMPLE_W-1:0] taps_i,
    input  logic        [PHASE_W-1:0]               phase_i,
    output logic signed [   OutW-1:0]               sample_o
);

  localparam int unsigned Taps = 4;
  localparam int unsigned CoefFrac = 10;
  localparam int unsigned OutFrac = 4;
  localparam int unsigned Shift = CoefFrac - OutFrac;
  localparam int unsigned OuterDigits = 4;
  localparam int unsigned InnerDigits = 6;
  localparam int unsigned RowW = SAMPLE_W + 1;
  localparam int unsigned SumW = OutW + Shift;
  localparam int unsigned Rows = 2 * OuterDigits + 2 * InnerDigits + 1;
  localparam int unsigned OffsetBinary = 1 << (SAMPLE_W - 1);

  typedef logic [SumW-1:0] row_t;
  typedef logic [Rows-1:0][SumW-1:0] rows_t;
  typedef struct packed {
    logic negative;
    logic twice;
    logic once;
  } digit_t;

  // Digit positions whose sign is the same in every phase. The table sets the
  // negative flag of a zero digit at a negative position as well, and the
  // rows there take the complement from these constants, because the flags
  // of the table cannot be folded across its module boundary.
  localparam logic [OuterDigits-1:0] OuterFixed = 4'b1000;
  localparam logic [OuterDigits-1:0] OuterNegative = 4'b1000;
  localparam logic [InnerDigits-1:0] InnerFixed = 6'b100010;
  localparam logic [InnerDigits-1:0] InnerNegative = 6'b000010;

  // One digit times a tap: the multiple of u, complemented for a negative digit
  function automatic logic [RowW-1:0] digit_row(input digit_t digit, input logic fixed,
                                                input logic fixed_negative,
                                                input logic [SAMPLE_W-1:0] u);
    logic [RowW-1:0] multiple;
    logic negative;
    multiple = ({RowW{digit.once}} & {1'b0, u}) | ({RowW{digit.twice}} & {u, 1'b0});
    negative = fixed ? fixed_negative : digit.negative;
    return multiple ^ {RowW{negative}};
  endfunction

  digit_t [OuterDigits-1:0] digits_m1;
  digit_t [InnerDigits-1:0] digits_0;
  digit_t [InnerDigits-1:0] digits_p1;
  digit_t [OuterDigits-1:0] digits_p2;
  row_t constant_row;

  ubf_interp_coef u_coef (
      .phase_i    (phase_i),
      .digits_m1_o(digits_m1),
      .digits_0_o (digits_0),
      .digits_p1_o(digits_p1),
      .digits_p2_o(digits_p2),
      .offset_o   (constant_row)
  );

  // Rows of the four taps
  logic [Taps-1:0][SAMPLE_W-1:0] offset;
  rows_t rows;

  // The rows go to the reduction by digit, so that rows of equal weight meet
  // in the same full adders
  always_comb begin
    automatic int unsigned row = 0;
    for (int tap = 0; tap < Taps; tap++) offset[tap] = taps_i[tap] ^ SAMPLE_W'(OffsetBinary);
    for (int digit = 0; digit < InnerDigits; digit++) begin
      if (digit < OuterDigits) begin
        rows[row] = row_t'(digit_row(digits_m1[digit], OuterFixed[digit], OuterNegative[digit],
                                     offset[0])) << (2 * digit);
        row++;
      end
      rows[row] = row_t'(digit_row(digits_0[digit], InnerFixed[digit], InnerNegative[digit],
                                   offset[1])) << (2 * digit);
      row++;
      rows[row] = row_t'(digit_row(digits_p1[digit], InnerFixed[digit], InnerNegative[digit],
                                   offset[2])) << (2 * digit);
      row++;
      if (digit < OuterDigits) begin
        rows[row] = row_t'(digit_row(digits_p2[digit], OuterFixed[digit], OuterNegative[digit],
                                     offset[3])) << (2 * digit);
        row++;
      end
    end
    rows[Rows-1] = constant_row;
  end

  // Stage 1: carry-save reduction. The bits below the output only carry into
  // it, so their sum is formed here and only its carry is kept.
  //
  // The rows are held in complement. The adder cells of the library drive
  // inverted outputs, so the complement reaches the registers without an
  // inverter, and the ripple add of the complements gives the complement of
  // the sum with one inverter per carry.
  row_t sum;
  row_t carry;
  // Only the carry of the low sum is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Shift:0] low_sum_n;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OutW-1:0] sum_n_q;
  logic [OutW-1:0] carry_n_q;
  logic low_carry_n_q;

  logic [1:0][ADDER_W-1:0] reduced;
  ubf_adder_rows_t reduce_inputs;

  always_comb begin
    reduce_inputs = '0;
    for (int row = 0; row < Rows; row++) reduce_inputs[row] = ADDER_W'(rows[row]);
  end

  assign reduced = ubf_carry_save(reduce_inputs, Rows);
  assign sum = SumW'(reduced[0]);
  assign carry = SumW'(reduced[1]);
  assign low_sum_n = (Shift + 1)'(ubf_ripple(ADDER_W'(Shift'(~sum[Shift-1:0])),
                                             ADDER_W'(Shift'(~carry[Shift-1:0])), 1'b1));

  always_ff @(posedge clk) begin
    sum_n_q <= ~sum[SumW-1:Shift];
    carry_n_q <= ~carry[SumW-1:Shift];
    low_carry_n_q <= low_sum_n[Shift];
  end

  // Stage 2: carry-propagate add
  always_ff @(posedge clk) begin
    sample_o <= ~OutW'(ubf_ripple(ADDER_W'(sum_n_q), ADDER_W'(carry_n_q), low_carry_n_q));
  end

`ifndef SYNTHESIS
  // The rows of a fixed-sign position take their sign from the constants above,
  // so the table must give that sign in every phase
  for (genvar digit = 0; digit < InnerDigits; digit++) begin : g_fixed_sign
    if (InnerFixed[digit]) begin : g_inner
      inner_sign_fixed :
      assert property (@(posedge clk) digits_0[digit].negative == InnerNegative[digit] &&
                                      digits_p1[digit].negative == InnerNegative[digit]);
    end
    if (digit < OuterDigits) begin : g_outer_digit
      if (OuterFixed[digit]) begin : g_outer
        outer_sign_fixed :
        assert property (@(posedge clk) digits_m1[digit].negative == OuterNegative[digit] &&
                                        digits_p2[digit].negative == OuterNegative[digit]);
      end
    end
  end
`endif

endmodule
