// The proof build of Unau-BF, for elaboration and the gate-level test.
module ubf_top_proof
  import ubf_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    pclk,
    input  logic                                    presetn,
    input  apb_req_t                                apb_req_i,
    output apb_resp_t                               apb_resp_o,
    output axi_req_t                                axi_req_o,
    input  axi_resp_t                               axi_resp_i,
    input  logic [UBF_PROOF.channels-1:0][SAMPLE_W-1:0] afe_sample_i,
    input  logic [UBF_PROOF.channels-1:0]               afe_valid_i,
    input  logic                                    trigger_i,
    input  logic [FIRING_INDEX_W-1:0]               trigger_index_i,
    output logic                                    irq_o
);

  ubf_top #(
      .Cfg       (UBF_PROOF),
      .apb_req_t (apb_req_t),
      .apb_resp_t(apb_resp_t),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .apb_req_i      (apb_req_i),
      .apb_resp_o     (apb_resp_o),
      .axi_req_o      (axi_req_o),
      .axi_resp_i     (axi_resp_i),
      .afe_sample_i   (afe_sample_i),
      .afe_valid_i    (afe_valid_i),
      .trigger_i      (trigger_i),
      .trigger_index_i(trigger_index_i),
      .irq_o          (irq_o)
  );

endmodule
