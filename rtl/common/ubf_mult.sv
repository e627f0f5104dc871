// Signed multiplier in two pipeline stages, partial products by 12-bit slices of b.
module ubf_mult #(
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 16,
    parameter int unsigned ChunkW = 12,
    localparam int unsigned PW = AW + BW
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a_i,
    input  logic signed [BW-1:0] b_i,
    output logic signed [PW-1:0] product_o
);

  localparam int unsigned Chunks = (BW + ChunkW - 1) / ChunkW;
  localparam int unsigned TopW = BW - (Chunks - 1) * ChunkW;

  logic signed [Chunks-1:0][PW-1:0] partial_q;

  // Partial products
  for (genvar k = 0; k < Chunks; k++) begin : g_partial
    if (k == Chunks - 1) begin : g_top
      logic signed [TopW-1:0] slice;
      logic signed [AW+TopW-1:0] product;
      assign slice   = b_i[BW-1-:TopW];
      assign product = a_i * slice;
      always_ff @(posedge clk) partial_q[k] <= PW'(product) <<< (k * ChunkW);
    end else begin : g_low
      logic signed [ChunkW:0] slice;
      logic signed [AW+ChunkW:0] product;
      assign slice   = {1'b0, b_i[k*ChunkW+:ChunkW]};
      assign product = a_i * slice;
      always_ff @(posedge clk) partial_q[k] <= PW'(product) <<< (k * ChunkW);
    end
  end

  // Sum
  always_ff @(posedge clk) begin
    logic signed [PW-1:0] sum;
    sum = '0;
    for (int k = 0; k < Chunks; k++) sum += partial_q[k];
    product_o <= sum;
  end

endmodule
