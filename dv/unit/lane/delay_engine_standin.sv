// Stand-in for the delay engine in the lane test: the tap position rides in the
// low bits of the delay broadcast and comes out DELAY_LATENCY cycles later.
module ubf_delay_engine
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                        [lane_w(Cfg)-1:0] lane_index_i,
    input  ubf_lane_ctx_t                                 lane_ctx_i,
    input  ubf_delay_pkg::delay_bcast_t                   delay_bcast_i,
    input  ubf_delay_pkg::delay_load_t                    delay_load_i,
    output ubf_tap_t                                      tap_o
);

  localparam int unsigned Latency = ubf_delay_pkg::DELAY_LATENCY;

  ubf_tap_t tap_q[Latency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Latency; stage++) tap_q[stage] <= '0;
    end else begin
      tap_q[0] <= ubf_tap_t'(delay_bcast_i);
      for (int stage = 1; stage < Latency; stage++) tap_q[stage] <= tap_q[stage-1];
    end
  end

  assign tap_o = tap_q[Latency-1];

endmodule
