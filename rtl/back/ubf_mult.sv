// Signed multiply in two stages: two half-width partial products, then their sum.
module ubf_mult #(
    parameter  int unsigned AW = 26,
    parameter  int unsigned BW = 16,
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a_i,
    input  logic signed [BW-1:0] b_i,
    output logic signed [PW-1:0] product_o
);

  localparam int unsigned LowW = AW / 2;
  localparam int unsigned HighW = AW - LowW;

  logic signed [LowW+BW:0] low_q;
  logic signed [HighW+BW-1:0] high_q;
  logic signed [PW-1:0] product_q;

  // Partial products
  always_ff @(posedge clk) begin
    low_q  <= $signed({1'b0, a_i[LowW-1:0]}) * b_i;
    high_q <= $signed(a_i[AW-1:LowW]) * b_i;
  end

  // Sum
  always_ff @(posedge clk) begin
    product_q <= (PW'(high_q) <<< LowW) + PW'(low_q);
  end

  assign product_o = product_q;

endmodule
