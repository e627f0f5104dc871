// Proof harness: capture reads find whole blocks in the rings, and the reader stops as the overflow rule says.
module ubf_formal_capture_ring
  import ubf_pkg::*;
#(
    localparam int unsigned Channels = UBF_PROOF.channels
) (
    input logic                              clk,
    input logic                              rst_n,
    // Frame source
    input logic [        SLOT_W-1:0]         frame_phase_i,
    input logic                              frame_go_i,
    // Capture firings, grants and the earlier line
    input logic                              start_go_i,
    input logic [CONTEXT_INDEX_W-1:0]        start_ctx_i,
    input logic [SAMPLE_INDEX_W-1:0]         start_index_i,
    input logic [       COUNT_W-1:0]         start_count_i,
    input logic [      Channels-1:0]         start_dead_i,
    input logic                              grant_go_i,
    input logic                              line_in_flight_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned ChannelW = clog2_min1(ChannelsPerLane);
  localparam int unsigned LaneW = clog2_min1(Lanes);
  localparam int unsigned RingDepth = Cfg.ring_depth;
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned RowW = $clog2(RingDepth / CAPTURE_BLOCK_SAMPLES);
  localparam int unsigned CountW = RingW + 1;
  localparam int unsigned Banks = 2;
  localparam int unsigned BankAddrW = $clog2(ChannelsPerLane * RingDepth / 8);
  localparam int unsigned WordW = 4 * SAMPLE_W;
  localparam int unsigned ChannelIndexW = $clog2(Channels);
  localparam int unsigned BlocksW = CAPTURE_BLOCKS_W;
  localparam int unsigned LagW = SAMPLE_INDEX_W + 1;
  // F - B_k of a block that can be read, and of one about to be overtaken
  localparam int signed ReadableLag = CAPTURE_BLOCK_SAMPLES - 1;
  localparam int signed OverflowLag = RingDepth - CAPTURE_BLOCK_SAMPLES;
  localparam int unsigned AheadMax = (1 << SAMPLE_INDEX_W) - 17;
  localparam int signed LagMin = -int'(AheadMax) - 1;

  typedef logic [SAMPLE_INDEX_W-1:0] index_t;

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

`ifdef FORMAL
  always_comb begin
    if (!started_q) assume (!rst_n);
  end
`endif

  logic [SLOT_W-1:0] frame_phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) frame_phase_q <= frame_phase_i;
  end

  // ---------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------

  // One frame per period at a fixed slot, with gaps allowed, into the lane
  // fan-out as the ingress does. The indices are consecutive and start at 0,
  // because the timebase restarts its period count at a reset.
  logic [SLOT_W-1:0] slot_q;
  logic source_seen_q;
  index_t source_index_q;
  logic frame_valid;
  index_t frame_index;

  assign frame_valid = rst_n && frame_go_i && slot_q == frame_phase_q;
  assign frame_index = source_seen_q ? source_index_q + 1'b1 : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      source_seen_q <= 1'b0;
      source_index_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
      if (frame_valid) begin
        source_seen_q  <= 1'b1;
        source_index_q <= frame_index;
      end
    end
  end

  // The lanes take a frame a cycle after the fan-out, and hold its index from
  // the next cycle. F is the newest frame that the lanes took at least three
  // cycles ago, the cycle after channel c of every lane had its nominal write,
  // c + 1 cycles after the lanes took the frame.
  logic lane_valid_q;
  logic [1:0] settle_q;
  logic held_seen_q;
  index_t held_q;
  logic f_seen_q;
  index_t f_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_q <= 1'b0;
      settle_q <= '0;
      held_seen_q <= 1'b0;
      held_q <= '0;
      f_seen_q <= 1'b0;
      f_q <= '0;
    end else begin
      lane_valid_q <= frame_valid;
      settle_q <= {settle_q[0], lane_valid_q};
      if (lane_valid_q) begin
        held_seen_q <= 1'b1;
        held_q <= source_index_q;
      end
      if (settle_q[1]) begin
        f_seen_q <= 1'b1;
        f_q <= held_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reader, fan-out and lanes
  // ---------------------------------------------------------------------------

  ubf_capture_start_t capture_start;
  ubf_capture_request_t capture_request;
  logic capture_grant;
  logic grant_decide;
  logic capture_grant_q;
  logic request_open_q;
  logic capture_busy;
  logic capture_beat_valid;
  logic [AXI_DATA_W-1:0] capture_beat;
  ubf_capture_end_t capture_end;
  logic reader_busy;

  logic [0:0] read_valid;
  logic [LaneW-1:0] read_lane;
  logic [ChannelW-1:0] read_channel;
  logic [RowW-1:0] read_row;
  logic [0:0][CAPTURE_BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] group_block;

  // A start comes only while the reader is idle, because the sequencer holds
  // the firing until then, and never with N = 0, which the sequencer rejects.
  // The earlier line's flag can fall at any time but rise only while the
  // reader is idle.
  logic start;
  logic line_in_flight;
  logic line_in_flight_q;
  index_t newest;
  index_t ahead;

  // A 16-bit m0 cannot tell a block 2^16 frames ahead from one behind F, so
  // m0 is kept within AheadMax frames ahead of the newest frame.
  assign newest = source_seen_q ? source_index_q : '0;
  assign ahead = start_index_i - newest;

  assign start = start_go_i && !reader_busy && start_count_i != '0 && 32'(ahead) <= AheadMax;
  assign line_in_flight = line_in_flight_i && (line_in_flight_q || !reader_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) line_in_flight_q <= 1'b0;
    else line_in_flight_q <= line_in_flight;
  end

  always_comb begin
    capture_start = '0;
    capture_start.valid = start;
    capture_start.ctx = start_ctx_i;
    capture_start.capture_index = start_index_i;
    capture_start.sample_count = start_count_i;
    capture_start.dead_mask = MAX_CHANNELS'(start_dead_i);
  end

  // The writer decides on the request of a cycle and grants in the next, and
  // takes no decision while its grant is out
  assign grant_decide = grant_go_i && capture_request.valid && !capture_grant_q;
  assign capture_grant = capture_grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_grant_q <= 1'b0;
      request_open_q  <= 1'b0;
    end else begin
      capture_grant_q <= grant_decide;
      request_open_q  <= capture_request.valid && !capture_grant;
    end
  end

  ubf_time_t [0:0] group_time;
  logic [0:0] group_frame_valid;
  logic [0:0][SAMPLE_INDEX_W-1:0] group_frame_index;
  logic [Channels-1:0][SAMPLE_W-1:0] lane_sample;
  ubf_lane_ctx_t [0:0] group_lane_ctx;
  ubf_delay_pkg::delay_bcast_t [0:0] group_delay_bcast;
  ubf_delay_pkg::delay_load_t [0:0] group_delay_load;
  ubf_apod_bcast_t [0:0] group_apod_bcast;
  ubf_slot_tag_t [0:0] group_slot_tag;
  logic [Lanes-1:0] lane_read;
  logic [0:0][ChannelW-1:0] group_read_channel;
  logic [0:0][RowW-1:0] group_read_row;
  logic [Lanes-1:0][CAPTURE_BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] lane_block;

  // The delay engines are held idle, so no pair reads the rings. The
  // timebase runs from the first cycle after reset.
  ubf_time_t timebase_running;

  always_comb begin
    timebase_running = '0;
    timebase_running.running = 1'b1;
  end

  ubf_lane_fanout #(
      .Cfg       (Cfg),
      .GroupLanes(Lanes)
  ) u_lane_fanout (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (timebase_running),
      .frame_valid_i    (frame_valid),
      .frame_index_i    (frame_index),
      .frame_sample_i   ('0),
      .lane_ctx_i       ('0),
      .delay_bcast_i    ('0),
      .delay_load_i     ('0),
      .apod_bcast_i     ('0),
      .slot_tag_i       ('0),
      .capture_read_i   (read_valid),
      .capture_lane_i   (read_lane),
      .capture_channel_i(read_channel),
      .capture_row_i    (read_row),
      .lane_block_i     (lane_block),
      .time_o           (group_time),
      .frame_valid_o    (group_frame_valid),
      .frame_index_o    (group_frame_index),
      .frame_sample_o   (lane_sample),
      .lane_ctx_o       (group_lane_ctx),
      .delay_bcast_o    (group_delay_bcast),
      .delay_load_o     (group_delay_load),
      .apod_bcast_o     (group_apod_bcast),
      .slot_tag_o       (group_slot_tag),
      .capture_read_o   (lane_read),
      .capture_channel_o(group_read_channel),
      .capture_row_o    (group_read_row),
      .group_block_o    (group_block)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    // Outputs of the beamforming path, not looked at
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [LANE_OUT_W-1:0] lane_out;
    logic window_error;
    ubf_slot_tag_t slot_tag;
    /* verilator lint_on UNUSEDSIGNAL */

    ubf_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .lane_index_i     (lane_w(Cfg)'(lane)),
        .time_i           (group_time[0]),
        .frame_valid_i    (group_frame_valid[0]),
        .frame_index_i    (group_frame_index[0]),
        .frame_sample_i   (lane_sample[lane*ChannelsPerLane+:ChannelsPerLane]),
        .lane_ctx_i       (group_lane_ctx[0]),
        .delay_bcast_i    (group_delay_bcast[0]),
        .delay_load_i     (group_delay_load[0]),
        .apod_bcast_i     (group_apod_bcast[0]),
        .slot_tag_i       (group_slot_tag[0]),
        .capture_read_i   (lane_read[lane]),
        .capture_channel_i(group_read_channel[0]),
        .capture_row_i    (group_read_row[0]),
        .capture_block_o  (lane_block[lane]),
        .lane_out_o       (lane_out),
        .window_error_o   (window_error),
        .slot_tag_o       (slot_tag)
    );
  end

  ubf_capture #(
      .Cfg       (Cfg),
      .GroupLanes(Lanes)
  ) u_capture (
      .clk                 (clk),
      .rst_n               (rst_n),
      .capture_start_i     (capture_start),
      .capture_busy_o      (capture_busy),
      .line_in_flight_i    (line_in_flight),
      .frame_valid_i       (group_frame_valid[0]),
      .frame_index_i       (group_frame_index[0]),
      .read_valid_o        (read_valid),
      .read_lane_o         (read_lane),
      .read_channel_o      (read_channel),
      .read_row_o          (read_row),
      .group_block_i       (group_block),
      .capture_request_o   (capture_request),
      .capture_grant_i     (capture_grant),
      .capture_beat_valid_o(capture_beat_valid),
      .capture_beat_o      (capture_beat),
      .capture_end_o       (capture_end),
      .reader_busy_o       (reader_busy)
  );

  // ---------------------------------------------------------------------------
  // Ring contents seen at the RAM write ports
  // ---------------------------------------------------------------------------

  // The bank address is {channel, row}, and the mask selects the field
  logic [Lanes-1:0][Banks-1:0] bank_we;
  logic [Lanes-1:0][Banks-1:0][BankAddrW-1:0] bank_waddr;
  logic [Lanes-1:0][Banks-1:0][WordW-1:0] bank_wmask;
  logic [Lanes-1:0][Banks-1:0] bank_re;
  logic [Lanes-1:0][Banks-1:0][BankAddrW-1:0] bank_raddr;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_ports
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      assign bank_we[lane][bank] = g_lane[lane].u_lane.u_sample_buffer.g_bank[bank].u_ram.we_i;
      assign bank_waddr[lane][bank] = g_lane[lane].u_lane.u_sample_buffer.g_bank[bank].u_ram.waddr_i;
      assign bank_wmask[lane][bank] = g_lane[lane].u_lane.u_sample_buffer.g_bank[bank].u_ram.wmask_i;
      assign bank_re[lane][bank] = g_lane[lane].u_lane.u_sample_buffer.g_bank[bank].u_ram.re_i;
      assign bank_raddr[lane][bank] = g_lane[lane].u_lane.u_sample_buffer.g_bank[bank].u_ram.raddr_i;
    end
  end

  // Newest frame written and number of frames written, per lane and channel
  logic [Lanes-1:0] write_seen;
  logic [Lanes-1:0][ChannelW-1:0] write_channel;
  logic [Lanes-1:0] write_in_place;
  logic [Lanes-1:0][ChannelsPerLane-1:0][SAMPLE_INDEX_W-1:0] written_index_q;
  logic [Lanes-1:0][ChannelsPerLane-1:0][CountW-1:0] written_count_q;
  logic [Lanes-1:0][Banks-1:0] ram_collision;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_ring
    logic write_bank;
    logic [BankAddrW-1:0] write_address;
    logic [WordW-1:0] write_mask;
    logic [WordW-1:0] expected_mask;

    always_comb begin
      write_seen[lane] = |bank_we[lane];
      write_bank = bank_we[lane][1];
      write_address = bank_waddr[lane][write_bank];
      write_mask = bank_wmask[lane][write_bank];
      write_channel[lane] = write_address[BankAddrW-1-:ChannelW];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        written_index_q[lane] <= '0;
        written_count_q[lane] <= '0;
      end else if (write_seen[lane]) begin
        written_index_q[lane][write_channel[lane]] <= held_q;
        if (written_count_q[lane][write_channel[lane]] != CountW'(RingDepth)) begin
          written_count_q[lane][write_channel[lane]] <=
              written_count_q[lane][write_channel[lane]] + 1'b1;
        end
      end
    end

    // Every write stores the held frame of its channel once, in one bank, at
    // the row and field of the frame's ring position
    assign expected_mask = WordW'({SAMPLE_W{1'b1}}) << (SAMPLE_W * 32'(held_q[1:0]));
    assign write_in_place[lane] = held_seen_q && bank_we[lane] != '1 &&
        (written_count_q[lane][write_channel[lane]] == '0 ||
         written_index_q[lane][write_channel[lane]] == held_q - 1'b1) &&
        write_bank == held_q[2] &&
        write_address[BankAddrW-1-ChannelW:0] == held_q[RingW-1:3] &&
        write_mask == expected_mask;

    for (genvar bank = 0; bank < Banks; bank++) begin : g_collision
      assign ram_collision[lane][bank] = bank_we[lane][bank] && bank_re[lane][bank] &&
          bank_waddr[lane][bank] == bank_raddr[lane][bank];
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        write_of_held_frame : assert (!write_seen[lane] || write_in_place[lane]);
        ram_read_write_apart : assert (ram_collision[lane] == '0);
      end
    end

`ifndef FORMAL
    write_of_held_frame_sva :
    assert property (@(posedge clk) disable iff (!rst_n) write_seen[lane] |-> write_in_place[lane]);

    ram_read_write_apart_sva :
    assert property (@(posedge clk) disable iff (!rst_n) ram_collision[lane] == '0);
`endif
  end

  // ---------------------------------------------------------------------------
  // The capture as the harness sees it
  // ---------------------------------------------------------------------------

  // Blocks begun are counted at the grants, and block k holds samples B_k to
  // B_k + 7 with B_k = m0 - p + 8k. Positions and channels are the same with a
  // single lane group, and each channel that is not dead is read once per
  // block, in block order. The lag F - B_k is kept as a signed count from the
  // start on: m0 is never behind the newest frame that the fan-out has taken,
  // and F is that frame or the one before it.
  logic open_q;
  logic [CONTEXT_INDEX_W-1:0] ctx_q;
  index_t base_q;
  logic [BlocksW-1:0] blocks_q;
  logic [Channels-1:0] dead_q;
  logic [BlocksW-1:0] grants_q;
  logic [Channels-1:0][BlocksW-1:0] reads_q;
  logic signed [LagW-1:0] lag_q;
  logic overrun_q;

  index_t next_block;
  logic [CAPTURE_POSITION_W-1:0] start_position;
  logic [BlocksW-1:0] start_blocks;
  logic signed [LagW-1:0] start_lag;
  logic blocks_left;
  logic overrun;

  assign start_position = start_index_i[CAPTURE_POSITION_W-1:0];

  // K = floor((p + N - 1) / 8) + 1
  assign start_blocks = BlocksW'(((32'(start_position) + 32'(start_count_i) - 1) / 8) + 1);
  // F as it stands after this cycle, which is the lag's first cycle
  logic f_seen_next;
  index_t f_next;

  assign f_seen_next = f_seen_q || settle_q[1];
  assign f_next = settle_q[1] ? held_q : f_q;
  assign start_lag = LagW'(start_position) - LagW'(ahead) - LagW'(f_seen_next && f_next != newest);

  assign next_block = base_q + {grants_q, CAPTURE_POSITION_W'(0)};
  assign blocks_left = grants_q != blocks_q;
  // A request left open in the cycle before can still be granted in this one
  assign overrun = open_q && f_seen_q && blocks_left && lag_q >= LagW'(OverflowLag) &&
      !request_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      ctx_q <= '0;
      base_q <= '0;
      blocks_q <= '0;
      dead_q <= '0;
      grants_q <= '0;
      lag_q <= '0;
      overrun_q <= 1'b0;
    end else if (start) begin
      open_q <= 1'b1;
      ctx_q <= start_ctx_i;
      base_q <= {start_index_i[SAMPLE_INDEX_W-1:CAPTURE_POSITION_W], CAPTURE_POSITION_W'(0)};
      blocks_q <= start_blocks;
      dead_q <= start_dead_i;
      grants_q <= '0;
      lag_q <= start_lag;
      overrun_q <= 1'b0;
    end else begin
      if (capture_end.valid) open_q <= 1'b0;
      grants_q <= grants_q + BlocksW'(capture_grant);
      lag_q <= lag_q + LagW'(settle_q[1] && f_seen_q) -
          (capture_grant ? LagW'(CAPTURE_BLOCK_SAMPLES) : '0);
      if (overrun) overrun_q <= 1'b1;
    end
  end

  // Reads at the lanes
  logic [LaneW-1:0] lane_of_read;
  logic [ChannelIndexW-1:0] read_index;
  index_t read_block;

  always_comb begin
    lane_of_read = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane_read[lane]) lane_of_read = LaneW'(lane);
    end
  end

  assign read_index = {lane_of_read, group_read_channel[0]};
  assign read_block = base_q + {reads_q[read_index], CAPTURE_POSITION_W'(0)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
    end else if (start) begin
      reads_q <= '0;
    end else if (lane_read != '0) begin
      reads_q[read_index] <= reads_q[read_index] + 1'b1;
    end
  end

  // The eight samples are in the ring when B + 7 is not newer than the newest
  // frame written to the channel and B is among the frames written since reset
  // and not yet overwritten.
  index_t read_age;
  logic read_in_capture;
  logic read_of_block;
  logic read_in_ring;

  assign read_age = written_index_q[lane_of_read][group_read_channel[0]] - read_block;
  assign read_in_capture = open_q && !dead_q[read_index] && reads_q[read_index] < grants_q;
  assign read_of_block = group_read_row[0] == read_block[RingW-1:CAPTURE_POSITION_W];
  assign read_in_ring = read_age >= index_t'(ReadableLag) &&
      32'(read_age) < 32'(written_count_q[lane_of_read][group_read_channel[0]]);

  logic every_block_read;

  always_comb begin
    every_block_read = 1'b1;
    for (int channel = 0; channel < Channels; channel++) begin
      if (reads_q[channel] != (dead_q[channel] ? '0 : grants_q)) every_block_read = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers: the units' state against the harness
  // ---------------------------------------------------------------------------

  // Names inside the units that the helpers read
  logic group_frame_valid_q;
  index_t group_frame_index_q;
  logic group_read_valid_q;
  logic [LaneW-1:0] group_read_lane_q;
  logic [ChannelW-1:0] group_read_channel_q;
  logic [RowW-1:0] group_read_row_q;
  logic reader_frame_seen_q;
  logic [1:0] reader_frame_delay_q;
  index_t reader_frame_index_q;
  logic reader_active_q;
  logic reader_end_q;
  logic [CONTEXT_INDEX_W-1:0] reader_ctx_q;
  logic [SAMPLE_INDEX_W-CAPTURE_POSITION_W-1:0] reader_base_q;
  logic [BlocksW-1:0] reader_blocks_q;
  logic [BlocksW-1:0] reader_granted_q;
  logic [Channels-1:0] reader_dead_q;
  logic reader_lag_valid_q;
  logic signed [LagW-1:0] reader_lag_q;
  logic reader_request_q;
  logic reader_overflow_q;
  logic [1:0] reader_pending_q;
  logic [ChannelIndexW-1:0] reader_position_q;
  logic [RowW-1:0] reader_row_q;
  logic [3:0] reader_tag_valid;
  logic [3:0][1:0] reader_tag_quarter;
  logic reader_read_valid_q;
  logic [ChannelIndexW-1:0] reader_read_index_q;
  logic [RowW-1:0] reader_read_row_q;

  assign group_frame_valid_q = u_lane_fanout.g_group[0].u_group.frame_valid_q;
  assign group_frame_index_q = u_lane_fanout.g_group[0].u_group.frame_index_q;
  assign group_read_valid_q = u_lane_fanout.g_group[0].u_group.capture_valid_q;
  assign group_read_lane_q = u_lane_fanout.g_group[0].u_group.capture_lane_q;
  assign group_read_channel_q = u_lane_fanout.g_group[0].u_group.capture_channel_q;
  assign group_read_row_q = u_lane_fanout.g_group[0].u_group.capture_row_q;
  assign reader_frame_seen_q = u_capture.frame_seen_q;
  assign reader_frame_delay_q = u_capture.frame_delay_q;
  assign reader_frame_index_q = u_capture.frame_index_q;
  assign reader_active_q = u_capture.active_q;
  assign reader_end_q = u_capture.end_q;
  assign reader_ctx_q = u_capture.ctx_q;
  assign reader_base_q = u_capture.base_q;
  assign reader_blocks_q = u_capture.block_count_q;
  assign reader_granted_q = u_capture.granted_q;
  assign reader_dead_q = u_capture.dead_q;
  assign reader_lag_valid_q = u_capture.lag_valid_q;
  assign reader_lag_q = u_capture.lag_q;
  assign reader_request_q = u_capture.request_q;
  assign reader_overflow_q = u_capture.overflow_q;
  assign reader_pending_q = u_capture.pending_q;
  assign reader_position_q = u_capture.position_q;
  assign reader_row_q = u_capture.row_q;
  assign reader_read_valid_q = u_capture.read_valid_q;
  assign reader_read_index_q = {u_capture.read_lane_q, u_capture.read_channel_q};
  assign reader_read_row_q = u_capture.read_row_q;

  for (genvar stage = 0; stage < 4; stage++) begin : g_tag
    assign reader_tag_valid[stage] = u_capture.tag_q[stage].valid;
    assign reader_tag_quarter[stage] = u_capture.tag_q[stage].quarter;
  end

  // Frames: the harness's pipeline, the fan-out, the reader and the rings.
  // Frames come 16 cycles apart, so at most one is on its way.
  localparam int unsigned FramesW = $clog2(RingDepth + 2);

  logic start_seen_q;
  logic f_first_q;
  logic [FramesW-1:0] lane_frames_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q <= 1'b0;
      f_first_q <= 1'b0;
      lane_frames_q <= '0;
    end else begin
      start_seen_q <= start;
      f_first_q <= settle_q[1] && !f_seen_q;
      if (lane_valid_q && lane_frames_q != FramesW'(RingDepth + 1)) begin
        lane_frames_q <= lane_frames_q + 1'b1;
      end
    end
  end

  logic frames_linked;

  always_comb begin
    frames_linked =
        (!lane_valid_q || slot_q == frame_phase_q + SLOT_W'(1)) &&
        (!settle_q[0] || slot_q == frame_phase_q + SLOT_W'(2)) &&
        (!settle_q[1] || slot_q == frame_phase_q + SLOT_W'(3)) &&
        (source_seen_q || (!lane_valid_q && !held_seen_q && source_index_q == '0)) &&
        (!lane_valid_q || (held_seen_q ? held_q == source_index_q - 1'b1 : source_index_q == '0)) &&
        (lane_valid_q || !source_seen_q || (held_seen_q && held_q == source_index_q)) &&
        (held_seen_q || (!f_seen_q && settle_q == '0)) &&
        (settle_q == '0 || (f_seen_q ? f_q == held_q - 1'b1 : held_q == '0)) &&
        (settle_q != '0 || !held_seen_q || (f_seen_q && f_q == held_q)) &&
        group_frame_valid_q == lane_valid_q &&
        (!lane_valid_q || group_frame_index_q == source_index_q) &&
        reader_frame_delay_q == settle_q && reader_frame_seen_q == f_seen_q &&
        (!held_seen_q || reader_frame_index_q == held_q);
  end

  // Rings of each lane, as in the sample buffer proof. The frame count of the
  // lane saturates at the ring depth plus one, and a channel whose write is
  // still pending has one frame fewer in its ring. A write is pending for at
  // most three cycles after the lanes take the frame. Until the rings are
  // full, the frames since reset are 0 to the held one.

  logic [Lanes-1:0] rings_linked;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_ring_link
    always_comb begin
      logic [SLOT_W-1:0] since;
      since = slot_q - frame_phase_q - SLOT_W'(2);
      rings_linked[lane] =
          g_lane[lane].u_lane.u_sample_buffer.frame_seen_q == held_seen_q &&
          (!held_seen_q || g_lane[lane].u_lane.u_sample_buffer.hold_index_q == held_q) &&
          (!held_seen_q || g_lane[lane].u_lane.u_sample_buffer.field_select_q ==
           4'(1) << held_q[1:0]) &&
          g_lane[lane].u_lane.u_sample_buffer.frames_q == lane_frames_q &&
          lane_frames_q <= FramesW'(RingDepth + 1) && (lane_frames_q == '0) == !held_seen_q &&
          (lane_frames_q == '0 || lane_frames_q > FramesW'(RingDepth) ||
           32'(held_q) + 1 == 32'(lane_frames_q)) &&
          (g_lane[lane].u_lane.u_sample_buffer.since_frame_q == '1 ||
           (held_seen_q && g_lane[lane].u_lane.u_sample_buffer.since_frame_q == since));
      for (int channel = 0; channel < ChannelsPerLane; channel++) begin
        logic [FramesW-1:0] frames;
        logic [CountW-1:0] unit_written;
        frames = g_lane[lane].u_lane.u_sample_buffer.frames_q -
            FramesW'(g_lane[lane].u_lane.u_sample_buffer.pending_q[channel]);
        unit_written = (frames > FramesW'(RingDepth)) ? CountW'(RingDepth) : CountW'(frames);
        if (written_count_q[lane][channel] > CountW'(RingDepth) ||
            (!held_seen_q && written_count_q[lane][channel] != '0) ||
            (written_count_q[lane][channel] != '0 &&
             written_index_q[lane][channel] != held_q &&
             written_index_q[lane][channel] != held_q - 1'b1) ||
            (written_count_q[lane][channel] != CountW'(RingDepth) &&
             written_count_q[lane][channel] != '0 &&
             32'(written_index_q[lane][channel]) + 1 != 32'(written_count_q[lane][channel])) ||
            g_lane[lane].u_lane.u_sample_buffer.pending_q[channel] !=
            (held_seen_q && (written_count_q[lane][channel] == '0 ||
                             written_index_q[lane][channel] != held_q)) ||
            (g_lane[lane].u_lane.u_sample_buffer.pending_q[channel] &&
             g_lane[lane].u_lane.u_sample_buffer.since_frame_q > SLOT_W'(2) &&
             g_lane[lane].u_lane.u_sample_buffer.since_frame_q != '1) ||
            unit_written != written_count_q[lane][channel]) begin
          rings_linked[lane] = 1'b0;
        end
      end
    end
  end

  // Capture: the reader's settings, counts, lag and overflow against the
  // harness. The reader loads its lag in the cycle after the start, or once
  // the first frame has reached the rings.
  logic signed [LagW+1:0] f_signed;
  logic [Channels-1:0][BlocksW-1:0] in_flight;
  logic [Channels-1:0][BlocksW-1:0] issued;
  logic [BlocksW-1:0] blocks_issued;
  logic capture_linked;
  logic issue_linked;

  assign f_signed = f_seen_q ? (LagW + 2)'(f_q) : '0;
  assign blocks_issued = grants_q - BlocksW'(reader_pending_q);

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      in_flight[channel] =
          BlocksW'(group_read_valid_q && {group_read_lane_q, group_read_channel_q} ==
                   ChannelIndexW'(channel)) +
          BlocksW'(reader_read_valid_q && reader_read_index_q == ChannelIndexW'(channel));
      issued[channel] = blocks_issued +
          BlocksW'(reader_pending_q != '0 && reader_position_q > ChannelIndexW'(channel));
    end
  end

  logic [12:0] capture_terms;

  always_comb begin
    capture_terms[0] = reader_active_q == (open_q && !reader_end_q);
    capture_terms[1] = (!reader_end_q || open_q);
    capture_terms[2] = (!open_q || (reader_ctx_q == ctx_q &&
                     {reader_base_q, CAPTURE_POSITION_W'(0)} == base_q &&
                     reader_blocks_q == blocks_q && reader_granted_q == grants_q &&
                     reader_dead_q == dead_q && blocks_q != '0 &&
                     blocks_q <= BlocksW'(((1 << COUNT_W) + 14) / 8) &&
                     grants_q <= blocks_q));
    capture_terms[3] = lag_q[SAMPLE_INDEX_W-1:0] == (f_seen_q ? f_q : '0) - next_block;
    capture_terms[4] = (!open_q || lane_frames_q > FramesW'(RingDepth) ||
         (LagW + 2)'(lag_q) + $signed((LagW + 2)'({grants_q, CAPTURE_POSITION_W'(0)})) <= f_signed);
    capture_terms[5] = (!reader_active_q || reader_lag_valid_q || start_seen_q || !f_seen_q || f_first_q);
    capture_terms[6] = (!reader_active_q || reader_lag_valid_q ||
         (grants_q == '0 && !reader_request_q && lag_q >= LagW'(LagMin) &&
          lag_q <= LagW'(ReadableLag)));
    capture_terms[7] = (!reader_active_q || !reader_lag_valid_q || reader_lag_q == lag_q);
    capture_terms[10] = !reader_lag_valid_q || f_seen_q;
    capture_terms[8] = (!open_q || reader_overflow_q == (overrun_q || overrun));
    capture_terms[9] = (!reader_request_q || (reader_active_q && reader_lag_valid_q && !reader_overflow_q &&
                               blocks_left && reader_pending_q <= 2'd1 &&
                               lag_q >= LagW'(ReadableLag) && lag_q < LagW'(OverflowLag)));
    capture_terms[11] = (!capture_grant || (request_open_q && open_q && reader_active_q &&
                               reader_lag_valid_q && !reader_overflow_q && !overrun_q &&
                               blocks_left && reader_pending_q <= 2'd1 &&
                               lag_q >= LagW'(ReadableLag) && lag_q <= LagW'(OverflowLag) &&
                               (reader_request_q || lag_q == LagW'(OverflowLag))));
    capture_terms[12] = (!request_open_q || (open_q && reader_active_q && reader_lag_valid_q &&
                               !reader_overflow_q && !overrun_q && blocks_left &&
                               reader_pending_q <= 2'd1 && lag_q >= LagW'(ReadableLag) &&
                               lag_q <= LagW'(OverflowLag) &&
                               (reader_request_q || lag_q == LagW'(OverflowLag))));
    capture_linked = &capture_terms;
  end

  always_comb begin
    index_t issue_block;
    index_t reader_block;
    index_t stage_block;
    issue_block = base_q + {blocks_issued, CAPTURE_POSITION_W'(0)};
    reader_block = base_q + {reads_q[reader_read_index_q], CAPTURE_POSITION_W'(0)};
    stage_block = base_q + {reads_q[{group_read_lane_q, group_read_channel_q}],
                            CAPTURE_POSITION_W'(0)};
    issue_linked =
        reader_pending_q <= 2'd2 && BlocksW'(reader_pending_q) <= grants_q &&
        (reader_pending_q != '0 || reader_position_q == '0) &&
        (!open_q || reader_row_q == issue_block[RingW-1:CAPTURE_POSITION_W]) &&
        (!reader_tag_valid[0] || reader_position_q == ChannelIndexW'(reader_tag_quarter[0] + 1'b1)) &&
        (!reader_tag_valid[0] || reader_read_index_q == ChannelIndexW'(reader_tag_quarter[0])) &&
        reader_read_valid_q == (reader_tag_valid[0] && !dead_q[reader_tag_quarter[0]]) &&
        (!reader_tag_valid[1] ||
         {group_read_lane_q, group_read_channel_q} == ChannelIndexW'(reader_tag_quarter[1])) &&
        group_read_valid_q == (reader_tag_valid[1] && !dead_q[reader_tag_quarter[1]]) &&
        (!reader_read_valid_q || reader_read_row_q == reader_block[RingW-1:CAPTURE_POSITION_W]) &&
        (!group_read_valid_q || group_read_row_q == stage_block[RingW-1:CAPTURE_POSITION_W]);
    for (int stage = 0; stage < 4; stage++) begin
      if (reader_tag_valid[stage] && !(reader_active_q && open_q)) issue_linked = 1'b0;
      if (stage < 3 && reader_tag_valid[stage] && reader_tag_valid[stage+1] &&
          reader_tag_quarter[stage] != reader_tag_quarter[stage+1] + 1'b1) begin
        issue_linked = 1'b0;
      end
    end
    if (reader_pending_q != '0 && !(reader_active_q && open_q)) issue_linked = 1'b0;
    for (int channel = 0; channel < Channels; channel++) begin
      if (open_q && reads_q[channel] + in_flight[channel] !=
          (dead_q[channel] ? '0 : issued[channel])) begin
        issue_linked = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (lane_read != '0) begin
        capture_read_in_capture : assert (read_in_capture);
        capture_read_of_block : assert (read_of_block);
        capture_read_in_ring : assert (read_in_ring);
      end
      if (grant_decide) begin
        begin_inside_window :
        assert (open_q && f_seen_q && !overrun_q && blocks_left && lag_q >= LagW'(ReadableLag) &&
                lag_q < LagW'(OverflowLag));
      end
      if (capture_grant) begin
        grant_after_window_request :
        assert (open_q && f_seen_q && !overrun_q && blocks_left && lag_q >= LagW'(ReadableLag) &&
                lag_q <= LagW'(OverflowLag));
      end
      frames_link : assert (frames_linked);
      rings_link : assert (rings_linked == '1);
      capture_link : assert (capture_linked);
      issue_link : assert (issue_linked);
      if (capture_end.valid) begin
        overflow_as_rule : assert (capture_end.overflow == (overrun_q || overrun));
        end_after_blocks :
        assert (open_q && capture_end.ctx == ctx_q && capture_end.blocks == grants_q &&
                (capture_end.overflow || grants_q == blocks_q));
        every_block_read_once : assert (every_block_read);
      end
    end
  end

`ifndef FORMAL
  capture_read_in_capture_sva :
  assert property (@(posedge clk) disable iff (!rst_n) lane_read != '0 |-> read_in_capture);

  capture_read_of_block_sva :
  assert property (@(posedge clk) disable iff (!rst_n) lane_read != '0 |-> read_of_block);

  capture_read_in_ring_sva :
  assert property (@(posedge clk) disable iff (!rst_n) lane_read != '0 |-> read_in_ring);

  begin_inside_window_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_decide |-> open_q && f_seen_q && !overrun_q && blocks_left &&
      lag_q >= LagW'(ReadableLag) && lag_q < LagW'(OverflowLag));

  grant_after_window_request_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_grant |-> open_q && f_seen_q && !overrun_q && blocks_left &&
      lag_q >= LagW'(ReadableLag) && lag_q <= LagW'(OverflowLag));

  overflow_as_rule_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_end.valid |-> capture_end.overflow == (overrun_q || overrun));

  end_after_blocks_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_end.valid |-> open_q && capture_end.ctx == ctx_q && capture_end.blocks == grants_q &&
      (capture_end.overflow || grants_q == blocks_q));

  every_block_read_once_sva :
  assert property (@(posedge clk) disable iff (!rst_n) capture_end.valid |-> every_block_read);
`endif

endmodule
