// Reset synchronizer: asserts asynchronously and releases on the clock.
module ubf_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] chain_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) chain_q <= '0;
    else chain_q <= {chain_q[Stages-2:0], 1'b1};
  end

  assign rst_no = chain_q[Stages-1];

endmodule
