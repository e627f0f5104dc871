// APB slave, register file and window stream, placed together as one block.
module ubf_register_block
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter type apb_req_t = ubf_pkg::apb_req_t,
    parameter type apb_resp_t = ubf_pkg::apb_resp_t,
    localparam int unsigned ChannelW = clog2_min1(Cfg.channels)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    pclk,
    input  logic                                    presetn,
    input  apb_req_t                                apb_req_i,
    output apb_resp_t                               apb_resp_o,
    output ubf_desc_req_t                           desc_req_o,
    input  ubf_desc_rsp_t                           desc_rsp_i,
    output logic                                    enable_o,
    output logic               [    DC_SHIFT_W-1:0] dc_shift_o,
    output ubf_test_pattern_t                       test_pattern_o,
    output ubf_lane_shadow_t                        lane_settings_o,
    output ubf_line_settings_t                      line_settings_o,
    input  logic                                    accept_i,
    input  logic                                    accept_hold_i,
    input  logic                                    doppler_check_i,
    output ubf_commit_state_t                       commit_state_o,
    input  ubf_window_read_t                        window_read_i,
    output ubf_window_load_t                        window_load_o,
    input  ubf_events_t                             events_i,
    input  ubf_error_capture_t                      write_error_capture_i,
    input  ubf_error_capture_t                      read_error_capture_i,
    input  logic               [  Cfg.channels-1:0] align_error_i,
    output logic                                    sat_req_o,
    output logic               [      ChannelW-1:0] sat_req_channel_o,
    output logic                                    sat_req_clear_o,
    input  logic                                    sat_ack_i,
    input  logic               [   SAT_COUNT_W-1:0] sat_count_i,
    input  logic                                    idle_i,
    input  logic                                    busy_i,
    input  logic                                    timebase_running_i,
    input  logic               [       FRAME_W-1:0] frame_i,
    input  logic               [FIRING_INDEX_W-1:0] last_firing_i,
    output logic                                    irq_o
);

  ubf_reg_req_t reg_req;
  ubf_reg_rsp_t reg_rsp;
  ubf_lane_settings_t lane_shadow;

  ubf_apb_bridge #(
      .apb_req_t (apb_req_t),
      .apb_resp_t(apb_resp_t)
  ) u_apb_bridge (
      .pclk      (pclk),
      .presetn   (presetn),
      .apb_req_i (apb_req_i),
      .apb_resp_o(apb_resp_o),
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req_o (reg_req),
      .reg_rsp_i (reg_rsp)
  );

  ubf_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_req_i            (reg_req),
      .reg_rsp_o            (reg_rsp),
      .desc_req_o           (desc_req_o),
      .desc_rsp_i           (desc_rsp_i),
      .enable_o             (enable_o),
      .dc_shift_o           (dc_shift_o),
      .test_pattern_o       (test_pattern_o),
      .lane_settings_o      (lane_shadow),
      .line_settings_o      (line_settings_o),
      .accept_i             (accept_i),
      .accept_hold_i        (accept_hold_i),
      .doppler_check_i      (doppler_check_i),
      .commit_state_o       (commit_state_o),
      .events_i             (events_i),
      .write_error_capture_i(write_error_capture_i),
      .read_error_capture_i (read_error_capture_i),
      .align_error_i        (align_error_i),
      .sat_req_o            (sat_req_o),
      .sat_req_channel_o    (sat_req_channel_o),
      .sat_req_clear_o      (sat_req_clear_o),
      .sat_ack_i            (sat_ack_i),
      .sat_count_i          (sat_count_i),
      .idle_i               (idle_i),
      .busy_i               (busy_i),
      .timebase_running_i   (timebase_running_i),
      .frame_i              (frame_i),
      .last_firing_i        (last_firing_i),
      .irq_o                (irq_o)
  );

  ubf_window_stream u_window_stream (
      .clk            (clk),
      .rst_n          (rst_n),
      .window_read_i  (window_read_i),
      .lane_settings_i(lane_shadow),
      .window_load_o  (window_load_o)
  );

  always_comb begin
    lane_settings_o.element_pitch = lane_shadow.element_pitch;
    lane_settings_o.aperture_slope = lane_shadow.aperture_slope;
    lane_settings_o.aperture_min = lane_shadow.aperture_min;
    lane_settings_o.dead_mask = lane_shadow.dead_mask;
  end

endmodule
