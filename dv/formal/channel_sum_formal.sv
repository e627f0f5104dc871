// Formal harness: the channel sum of the proof build under free lane outputs
// and slot tags, so its accumulators see every input order.
module channel_sum_formal
  import ubf_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic signed   [UBF_PROOF.lanes-1:0][LANE_OUT_W-1:0] lane_out_i,
    input logic          [UBF_PROOF.lanes-1:0]                 window_error_i,
    input ubf_slot_tag_t                                       slot_tag_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;

  logic signed [beam_sum_w(Cfg)-1:0] beam_sum;
  ubf_beam_tag_t beam_tag;

  ubf_channel_sum #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_out_i    (lane_out_i),
      .window_error_i(window_error_i),
      .slot_tag_i    (slot_tag_i),
      .beam_sum_o    (beam_sum),
      .beam_tag_o    (beam_tag)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

endmodule
