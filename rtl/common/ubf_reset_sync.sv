// Reset synchronizer: asserts asynchronously and releases on the clock.
module ubf_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  // The last stage is its own variable, so the net used as a reset is never read as data
  logic [Stages-2:0] chain_q;
  logic release_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_q   <= '0;
      release_q <= 1'b0;
    end else begin
      chain_q[0] <= 1'b1;
      for (int stage = 1; stage < Stages - 1; stage++) chain_q[stage] <= chain_q[stage-1];
      release_q <= chain_q[Stages-2];
    end
  end

  assign rst_no = release_q;

endmodule
