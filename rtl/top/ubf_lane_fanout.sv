// Registered distribution of the frames, loads, broadcasts and context to the lanes.
//
// A bus that reaches every lane has hundreds of loads, which costs about 3 ns
// in the large build. We register it once per group of lanes, so each source
// drives one flip-flop per group and each copy drives the lanes of its group.
// Every lane input is delayed by the same cycle, so the lanes see the same
// relationships as before and only their outputs move one cycle later. The
// samples of a lane's own channels are registered once, in its group. The
// capture reader's requests go out to the groups the same way, and each group
// registers the block of its addressed lane on the way back.
module ubf_lane_fanout
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned GroupLanes = 8,
    localparam int unsigned Groups = Cfg.lanes / GroupLanes,
    localparam int unsigned GroupLaneW = clog2_min1(GroupLanes),
    localparam int unsigned ChannelW = clog2_min1(channels_per_lane(Cfg)),
    localparam int unsigned RowW = $clog2(Cfg.ring_depth / CAPTURE_BLOCK_SAMPLES)
) (
    input logic clk,
    input logic rst_n,
    input ubf_time_t time_i,
    input logic frame_valid_i,
    input logic [SAMPLE_INDEX_W-1:0] frame_index_i,
    input logic [Cfg.channels-1:0][SAMPLE_W-1:0] frame_sample_i,
    input ubf_lane_ctx_t lane_ctx_i,
    input ubf_delay_pkg::delay_bcast_t delay_bcast_i,
    input ubf_delay_pkg::delay_load_t delay_load_i,
    input ubf_apod_bcast_t apod_bcast_i,
    input ubf_slot_tag_t slot_tag_i,
    // Capture reads, one per group, and the blocks of every lane
    input logic [Groups-1:0] capture_read_i,
    input logic [GroupLaneW-1:0] capture_lane_i,
    input logic [ChannelW-1:0] capture_channel_i,
    input logic [RowW-1:0] capture_row_i,
    input logic [Cfg.lanes-1:0][CAPTURE_BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] lane_block_i,
    // One copy per group, the samples once per channel
    output ubf_time_t [Groups-1:0] time_o,
    output logic [Groups-1:0] frame_valid_o,
    output logic [Groups-1:0][SAMPLE_INDEX_W-1:0] frame_index_o,
    output logic [Cfg.channels-1:0][SAMPLE_W-1:0] frame_sample_o,
    output ubf_lane_ctx_t [Groups-1:0] lane_ctx_o,
    output ubf_delay_pkg::delay_bcast_t [Groups-1:0] delay_bcast_o,
    output ubf_delay_pkg::delay_load_t [Groups-1:0] delay_load_o,
    output ubf_apod_bcast_t [Groups-1:0] apod_bcast_o,
    output ubf_slot_tag_t [Groups-1:0] slot_tag_o,
    // Capture read of each lane, its channel and row per group, and each group's block
    output logic [Cfg.lanes-1:0] capture_read_o,
    output logic [Groups-1:0][ChannelW-1:0] capture_channel_o,
    output logic [Groups-1:0][RowW-1:0] capture_row_o,
    output logic [Groups-1:0][CAPTURE_BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] group_block_o
);

  localparam int unsigned GroupChannels = GroupLanes * channels_per_lane(Cfg);

  if (Groups * GroupLanes != Cfg.lanes) begin : g_bad_group
    $error("ubf_lane_fanout: %0d lanes do not split into groups of %0d", Cfg.lanes, GroupLanes);
  end

  for (genvar group = 0; group < Groups; group++) begin : g_group
    logic running;
    logic [SAMPLE_INDEX_W-1:0] capture_index;
    logic [TX_T1_W-1:0] tx_slope;
    logic window_bank;
    ubf_window_load_t window_load;

    ubf_lane_fanout_group #(
        .Cfg  (Cfg),
        .Lanes(GroupLanes)
    ) u_group (
        .clk              (clk),
        .rst_n            (rst_n),
        .time_i           (time_i),
        .frame_valid_i    (frame_valid_i),
        .frame_index_i    (frame_index_i),
        .frame_sample_i   (frame_sample_i[group*GroupChannels+:GroupChannels]),
        .lane_ctx_i       (lane_ctx_i),
        .delay_bcast_i    (delay_bcast_i),
        .delay_load_i     (delay_load_i),
        .apod_bcast_i     (apod_bcast_i),
        .slot_tag_i       (slot_tag_i),
        .capture_read_i   (capture_read_i[group]),
        .capture_lane_i   (capture_lane_i),
        .capture_channel_i(capture_channel_i),
        .capture_row_i    (capture_row_i),
        .lane_block_i     (lane_block_i[group*GroupLanes+:GroupLanes]),
        .running_o        (running),
        .frame_valid_o    (frame_valid_o[group]),
        .frame_index_o    (frame_index_o[group]),
        .frame_sample_o   (frame_sample_o[group*GroupChannels+:GroupChannels]),
        .capture_index_o  (capture_index),
        .tx_slope_o       (tx_slope),
        .window_bank_o    (window_bank),
        .window_load_o    (window_load),
        .delay_bcast_o    (delay_bcast_o[group]),
        .delay_load_o     (delay_load_o[group]),
        .apod_bcast_o     (apod_bcast_o[group]),
        .slot_tag_o       (slot_tag_o[group]),
        .capture_read_o   (capture_read_o[group*GroupLanes+:GroupLanes]),
        .capture_channel_o(capture_channel_o[group]),
        .capture_row_o    (capture_row_o[group]),
        .capture_block_o  (group_block_o[group])
    );

    // Fields of the time that the lanes never read are tied to zero
    always_comb begin
      time_o[group] = '0;
      time_o[group].running = running;

      lane_ctx_o[group].capture_index = capture_index;
      lane_ctx_o[group].tx_slope = tx_slope;
      lane_ctx_o[group].window_bank = window_bank;
      lane_ctx_o[group].window_load = window_load;
    end
  end

`ifndef SYNTHESIS
  for (genvar group = 1; group < Groups; group++) begin : g_same_copy
    groups_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_tag_o[group] == slot_tag_o[0] && frame_valid_o[group] == frame_valid_o[0]);
  end
`endif

endmodule
