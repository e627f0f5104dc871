// Signed dot product of Terms pairs in two pipeline stages.
//
// The first stage splits every b into SliceW-bit slices and, for each group of
// GroupTerms pairs and each slice, reduces all partial products of the group in
// one carry-save tree with a single carry-propagate add. The second stage adds
// the shifted group sums. Sharing one tree per group and slice keeps the adders
// that separate multipliers would each end in out of the datapath.
module ubf_dot_product #(
    parameter int unsigned Terms = 8,
    parameter int unsigned AW = 16,
    parameter int unsigned BW = 16,
    parameter int unsigned GroupTerms = 4,
    parameter int unsigned SliceW = 8,
    localparam int unsigned SumW = AW + BW + $clog2(Terms)
) (
    input  logic                           clk,
    input  logic signed [Terms-1:0][AW-1:0] a_i,
    input  logic signed [Terms-1:0][BW-1:0] b_i,
    output logic signed [    SumW-1:0]      sum_o
);

  localparam int unsigned Groups = Terms / GroupTerms;
  localparam int unsigned Slices = (BW + SliceW - 1) / SliceW;
  localparam int unsigned TopW = BW - (Slices - 1) * SliceW;
  localparam int unsigned PartW = AW + SliceW + 1 + $clog2(GroupTerms);

  logic signed [Groups-1:0][Slices-1:0][PartW-1:0] part_q;

  // Group sums per slice, the low slices unsigned and the top one signed
  for (genvar group = 0; group < Groups; group++) begin : g_group
    for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
      always_ff @(posedge clk) begin
        logic signed [AW+SliceW:0] product;
        logic signed [PartW-1:0] part;
        part = '0;
        for (int term = group * GroupTerms; term < (group + 1) * GroupTerms; term++) begin
          if (slice == Slices - 1) product = $signed(a_i[term]) * $signed(b_i[term][BW-1-:TopW]);
          else product = $signed(a_i[term]) * $signed({1'b0, b_i[term][slice*SliceW+:SliceW]});
          part += PartW'(product);
        end
        part_q[group][slice] <= part;
      end
    end
  end

  // Sum of the shifted group sums
  always_ff @(posedge clk) begin
    logic signed [SumW-1:0] sum;
    sum = '0;
    for (int group = 0; group < Groups; group++) begin
      for (int slice = 0; slice < Slices; slice++) begin
        sum += SumW'($signed(part_q[group][slice])) <<< (slice * SliceW);
      end
    end
    sum_o <= sum;
  end

endmodule
