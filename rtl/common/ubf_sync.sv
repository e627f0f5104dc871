// Multi-flop synchronizer for a level signal entering the clk domain.
module ubf_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] chain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain_q <= {Stages{ResetValue}};
    else chain_q <= {chain_q[Stages-2:0], d_i};
  end

  assign q_o = chain_q[Stages-1];

endmodule
