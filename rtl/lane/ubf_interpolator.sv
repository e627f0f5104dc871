// Four-tap, sixteen-phase fractional-delay interpolator.
//
// The coefficient table holds every coefficient as radix-4 Booth digits, so a
// tap adds one row per digit, and the taps enter in offset binary, so every
// row is a plain 13-bit pattern. The sign and offset corrections of a phase
// fold into one constant row, which the table holds as well. The first stage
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

  // Three rows into two per level, until two are left
  function automatic logic [1:0][SumW-1:0] carry_save(input rows_t inputs);
    rows_t level = inputs;
    int unsigned count = Rows;
    while (count > 2) begin
      rows_t next = '0;
      int unsigned groups = count / 3;
      for (int unsigned group = 0; group < groups; group++) begin
        row_t a = level[3*group];
        row_t b = level[3*group+1];
        row_t c = level[3*group+2];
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

  // One digit times a tap: the multiple of u, complemented for a negative digit
  function automatic logic [RowW-1:0] digit_row(input digit_t digit, input logic [SAMPLE_W-1:0] u);
    logic [RowW-1:0] multiple;
    multiple = ({RowW{digit.once}} & {1'b0, u}) | ({RowW{digit.twice}} & {u, 1'b0});
    return multiple ^ {RowW{digit.negative}};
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

  always_comb begin
    for (int tap = 0; tap < Taps; tap++) offset[tap] = taps_i[tap] ^ SAMPLE_W'(OffsetBinary);
    for (int digit = 0; digit < OuterDigits; digit++) begin
      rows[digit] = row_t'(digit_row(digits_m1[digit], offset[0])) << (2 * digit);
      rows[OuterDigits+digit] = row_t'(digit_row(digits_p2[digit], offset[3])) << (2 * digit);
    end
    for (int digit = 0; digit < InnerDigits; digit++) begin
      rows[2*OuterDigits+digit] = row_t'(digit_row(digits_0[digit], offset[1])) << (2 * digit);
      rows[2*OuterDigits+InnerDigits+digit] =
          row_t'(digit_row(digits_p1[digit], offset[2])) << (2 * digit);
    end
    rows[Rows-1] = constant_row;
  end

  // Stage 1: carry-save reduction
  row_t sum_q;
  row_t carry_q;

  always_ff @(posedge clk) begin
    {carry_q, sum_q} <= carry_save(rows);
  end

  // Stage 2: carry-propagate add. The bits below the output only carry into it.
  /* verilator lint_off UNUSEDSIGNAL */
  row_t total;
  /* verilator lint_on UNUSEDSIGNAL */

  assign total = sum_q + carry_q;

  always_ff @(posedge clk) begin
    sample_o <= total[SumW-1:Shift];
  end

endmodule
