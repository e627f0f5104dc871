// Raw channel capture reader.
//
// A capture firing copies the rings to its line block in blocks of eight
// samples of every channel. For each block the reader first asks the output
// writer for room, then reads the channels from the lanes in line order, at
// most two lanes of different groups per cycle, and packs every four 96-bit
// channel blocks into three beats. It counts how far the newest frame at the
// rings is ahead of the next block, starts a block only once its last frame is
// written and stops with OVERFLOW before a block it has not begun can be
// overwritten.
module ubf_capture
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned GroupLanes = (Cfg.lanes < 8) ? Cfg.lanes : 8,
    localparam int unsigned Groups = Cfg.lanes / GroupLanes,
    localparam int unsigned GroupLaneW = clog2_min1(GroupLanes),
    localparam int unsigned ChannelW = clog2_min1(channels_per_lane(Cfg)),
    localparam int unsigned RowW = $clog2(Cfg.ring_depth / CAPTURE_BLOCK_SAMPLES)
) (
    input logic clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // Sequencer
    input ubf_capture_start_t capture_start_i,
    output logic capture_busy_o,
    input logic line_in_flight_i,
    // Frames as the lanes see them
    input logic frame_valid_i,
    input logic [SAMPLE_INDEX_W-1:0] frame_index_i,
    // One read request per lane group, and the blocks that the groups return
    output logic [Groups-1:0] read_valid_o,
    output logic [GroupLaneW-1:0] read_lane_o,
    output logic [ChannelW-1:0] read_channel_o,
    output logic [RowW-1:0] read_row_o,
    input logic [Groups-1:0][CAPTURE_BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] group_block_i,
    // Output writer
    output ubf_capture_request_t capture_request_o,
    input logic capture_grant_i,
    output logic capture_beat_valid_o,
    output logic [AXI_DATA_W-1:0] capture_beat_o,
    output ubf_capture_end_t capture_end_o,
    output logic reader_busy_o
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned RingDepth = Cfg.ring_depth;
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned BlockW = CAPTURE_CHANNEL_BITS;
  localparam int unsigned PositionW = $clog2(Channels);
  localparam int unsigned BaseW = SAMPLE_INDEX_W - CAPTURE_POSITION_W;
  localparam int unsigned BlockBeats = capture_block_beats(Cfg);
  // A frame counts as written into every ring this many cycles after the lanes
  // see it. A capture read can hold a channel's write back by a cycle.
  localparam int unsigned FrameSettle = ChannelsPerLane;
  // The lag F - B of the next block, signed. At the start a difference modulo
  // 2^16 above LagPositiveMax is a block still to come, so 65,536 comes off it.
  localparam int unsigned LagW = SAMPLE_INDEX_W + 1;
  localparam int unsigned LagPositiveMax = 15;
  localparam int signed ReadableLag = CAPTURE_BLOCK_SAMPLES - 1;
  localparam int signed OverflowLag = RingDepth - CAPTURE_BLOCK_SAMPLES;
  // The next block is requested once the current one has this many positions left
  localparam int unsigned RequestLead = 4;
  // Cycles from the read request at the ports to its blocks at group_block_i
  localparam int unsigned ReturnLatency = 3;

  typedef logic [PositionW-1:0] position_t;
  typedef logic [BlockW-1:0] block_t;

  // Position o of a block holds channel (o mod G) * (C / G) + floor(o / G), so
  // its group is o mod G and its lane and channel inside the group follow.
  function automatic int unsigned position_channel(input int unsigned position);
    return (position % Groups) * (Channels / Groups) + position / Groups;
  endfunction

  function automatic logic [GroupLaneW-1:0] position_lane(input position_t position);
    return GroupLaneW'((int'(position) / Groups) / ChannelsPerLane);
  endfunction

  function automatic logic [ChannelW-1:0] position_lane_channel(input position_t position);
    return ChannelW'((int'(position) / Groups) % ChannelsPerLane);
  endfunction

  // ---------------------------------------------------------------------------
  // Newest frame at the rings
  // ---------------------------------------------------------------------------

  logic [SAMPLE_INDEX_W-1:0] frame_index_q;
  logic [FrameSettle-1:0] frame_delay_q;
  logic frame_seen_q;
  logic frame_done;
  logic frame_settling;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_index_q <= '0;
      frame_delay_q <= '0;
      frame_seen_q  <= 1'b0;
    end else begin
      if (frame_valid_i) frame_index_q <= frame_index_i;
      frame_delay_q <= {frame_delay_q[FrameSettle-2:0], frame_valid_i};
      if (frame_done) frame_seen_q <= 1'b1;
    end
  end

  assign frame_done = frame_delay_q[FrameSettle-1];
  assign frame_settling = |frame_delay_q[FrameSettle-2:0];

  // ---------------------------------------------------------------------------
  // Capture state
  // ---------------------------------------------------------------------------

  logic active_q;
  logic [CONTEXT_INDEX_W-1:0] ctx_q;
  logic [BaseW-1:0] base_q;
  logic [CAPTURE_BLOCKS_W-1:0] block_count_q;
  logic [CAPTURE_BLOCKS_W-1:0] granted_q;
  logic [Channels-1:0] dead_q;
  logic lag_valid_q;
  logic signed [LagW-1:0] lag_q;
  logic request_q;
  logic overflow_q;
  logic busy_q;
  logic end_q;

  logic start;
  logic grant;
  logic [CAPTURE_BLOCKS_W-1:0] start_block_count;
  logic [SAMPLE_INDEX_W-1:0] lag_start_wrapped;
  logic signed [LagW-1:0] lag_start;
  logic lag_load;
  logic signed [LagW-1:0] lag_next;
  logic [CAPTURE_BLOCKS_W-1:0] granted_next;
  logic blocks_left;
  logic lag_readable;
  logic lag_overflow;
  logic room;
  logic reads_done;
  logic drained;

  assign start = capture_start_i.valid;
  // The writer's grant is a register and answers the request of the cycle
  // before, so it counts even when the request has just fallen at the
  // overflow limit.
  assign grant = capture_grant_i;

  // K = floor((p + N - 1) / 8) + 1 = floor((N + p + 7) / 8)
  assign start_block_count = CAPTURE_BLOCKS_W'((SAMPLE_INDEX_W'(capture_start_i.sample_count) +
                                                SAMPLE_INDEX_W'(capture_start_i.capture_index[CAPTURE_POSITION_W-1:0]) +
                                                SAMPLE_INDEX_W'(CAPTURE_BLOCK_SAMPLES - 1)) >> CAPTURE_POSITION_W);

  // The lag starts from the newest finished frame. A frame still settling is
  // already in frame_index_q, so it is taken back out.
  assign lag_start_wrapped = frame_index_q - {base_q, CAPTURE_POSITION_W'(0)} -
      SAMPLE_INDEX_W'(frame_settling);
  assign lag_start = {lag_start_wrapped > SAMPLE_INDEX_W'(LagPositiveMax), lag_start_wrapped};
  assign lag_load = active_q && !lag_valid_q && frame_seen_q;

  always_comb begin
    lag_next = lag_q;
    if (lag_load) begin
      lag_next = lag_start;
    end else begin
      if (frame_done) lag_next = lag_next + LagW'(1);
      if (grant) lag_next = lag_next - LagW'(CAPTURE_BLOCK_SAMPLES);
    end
  end

  assign granted_next = granted_q + CAPTURE_BLOCKS_W'(grant);
  assign blocks_left  = granted_next != block_count_q;
  assign lag_readable = lag_next >= $signed(LagW'(ReadableLag));
  assign lag_overflow = lag_next >= $signed(LagW'(OverflowLag));

  // Settings of the capture, loaded at its start
  always_ff @(posedge clk) begin
    if (start) begin
      ctx_q <= capture_start_i.ctx;
      base_q <= capture_start_i.capture_index[SAMPLE_INDEX_W-1:CAPTURE_POSITION_W];
      block_count_q <= start_block_count;
      for (int position = 0; position < Channels; position++) begin
        dead_q[position] <= capture_start_i.dead_mask[position_channel(position)];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      granted_q <= '0;
      lag_valid_q <= 1'b0;
      lag_q <= '0;
      request_q <= 1'b0;
      overflow_q <= 1'b0;
      busy_q <= 1'b0;
      end_q <= 1'b0;
    end else begin
      end_q <= 1'b0;
      if (start) begin
        active_q <= 1'b1;
        granted_q <= '0;
        lag_valid_q <= 1'b0;
        request_q <= 1'b0;
        overflow_q <= 1'b0;
        busy_q <= 1'b1;
      end else if (active_q) begin
        granted_q <= granted_next;
        lag_q <= lag_next;
        if (lag_load) lag_valid_q <= 1'b1;

        // The request is held until its grant and dropped only at the overflow
        // limit. The writer may have taken a request in the cycle it falls, so
        // the stop waits a cycle for that grant.
        request_q <= lag_valid_q && !overflow_q && !grant && blocks_left && room &&
            !line_in_flight_i && lag_readable && !lag_overflow;
        if (lag_valid_q && blocks_left && lag_overflow && !request_q) overflow_q <= 1'b1;

        if (reads_done) busy_q <= 1'b0;
        if (reads_done && drained) begin
          active_q <= 1'b0;
          end_q <= 1'b1;
        end
      end
    end
  end

  assign capture_request_o.valid = request_q;
  assign capture_request_o.ctx   = ctx_q;

  always_comb begin
    capture_end_o = '0;
    capture_end_o.valid = end_q;
    capture_end_o.ctx = ctx_q;
    capture_end_o.overflow = overflow_q;
    capture_end_o.blocks = granted_q;
  end

  assign capture_busy_o = busy_q;
  assign reader_busy_o  = active_q || end_q;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------

  // Blocks granted and not yet issued: the one being read and one behind it
  logic [1:0] pending_q;
  position_t position_q;
  logic [RowW-1:0] row_q;
  logic issue;
  logic pair;
  logic block_last;
  logic [Groups-1:0] read_valid;

  assign issue = pending_q != '0;

  // Groups of four positions fill three beats. With two groups or more the
  // first two positions of a four are in different groups and are read
  // together, and the last two one by one, so each read cycle makes one beat.
  if (Groups > 1) begin : g_pairs
    localparam int unsigned GroupW = $clog2(Groups);

    position_t even_position;
    logic [GroupW-1:0] even_group;
    logic take_even;
    logic take_odd;

    assign even_position = {position_q[PositionW-1:1], 1'b0};
    assign pair = position_q[1:0] == 2'd0;
    assign take_even = issue && position_q[1:0] != 2'd3 && !dead_q[even_position];
    assign take_odd = issue && position_q[1:0] != 2'd2 && !dead_q[even_position+1'b1];
    assign even_group = GroupW'(even_position);

    always_comb begin
      for (int group = 0; group < Groups; group++) begin
        read_valid[group] = (take_even && even_group == GroupW'(group)) ||
            (take_odd && even_group + 1'b1 == GroupW'(group));
      end
    end
  end else begin : g_single
    assign pair = 1'b0;
    assign read_valid = issue && !dead_q[position_q];
  end

  assign block_last = position_q == position_t'(Channels - 1);
  assign reads_done = pending_q == '0 && !request_q && !grant && (overflow_q || !blocks_left);

  // Request the next block once the current one is near its end
  assign room = pending_q == '0 || (pending_q == 2'd1 && 32'(position_q) + RequestLead >= Channels);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= '0;
      position_q <= '0;
      row_q      <= '0;
    end else if (start) begin
      pending_q  <= '0;
      position_q <= '0;
      row_q      <= capture_start_i.capture_index[RingW-1:CAPTURE_POSITION_W];
    end else begin
      pending_q <= pending_q + 2'(grant) - 2'(issue && block_last);
      if (issue) begin
        position_q <= block_last ? '0 : position_q + (pair ? position_t'(2) : position_t'(1));
        if (block_last) row_q <= row_q + 1'b1;
      end
    end
  end

  // Read request and the tags of the blocks on their way back
  typedef struct packed {
    logic       valid;
    logic       pair;
    logic [1:0] quarter;
  } tag_t;

  tag_t [ReturnLatency:0] tag_q;
  logic [Groups-1:0] read_valid_q;
  logic [GroupLaneW-1:0] read_lane_q;
  logic [ChannelW-1:0] read_channel_q;
  logic [RowW-1:0] read_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      tag_q <= '0;
    end else begin
      read_valid_q <= read_valid;
      tag_q[0] <= '{valid: issue, pair: pair, quarter: position_q[1:0]};
      for (int stage = 1; stage <= ReturnLatency; stage++) tag_q[stage] <= tag_q[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    read_lane_q <= position_lane(position_q);
    read_channel_q <= position_lane_channel(position_q);
    read_row_q <= row_q;
  end

  assign read_valid_o = read_valid_q;
  assign read_lane_o = read_lane_q;
  assign read_channel_o = read_channel_q;
  assign read_row_o = read_row_q;

  always_comb begin
    drained = 1'b1;
    for (int stage = 0; stage <= ReturnLatency; stage++) begin
      if (tag_q[stage].valid) drained = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Return and packing
  // ---------------------------------------------------------------------------

  // A group that was not read returns zero, and so does a dead channel, which
  // is never read. Even positions come from even groups and odd ones from odd
  // groups, so each slot is a plain OR of its groups. The groups' blocks are
  // registered once more, in the beat.
  logic beat_valid_q;
  logic [AXI_DATA_W-1:0] beat_q;
  logic beat_valid;
  logic [AXI_DATA_W-1:0] beat;
  // A single group never pairs reads, so the proof build leaves the flag unused
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tag = tag_q[ReturnLatency];

  if (Groups > 1) begin : g_pack_pairs
    block_t slot_even;
    block_t slot_odd;
    logic [1:0][AXI_DATA_W/4-1:0] hold_q;

    always_comb begin
      slot_even = '0;
      slot_odd  = '0;
      for (int group = 0; group < Groups; group += 2) begin
        slot_even = slot_even | group_block_i[group];
        slot_odd  = slot_odd | group_block_i[group+1];
      end
    end

    // Quarters 0 and 1 together, then 2 and 3 alone, leave 64 and 32 bits behind
    always_comb begin
      beat_valid = tag.valid;
      if (tag.pair) beat = {slot_odd[31:0], slot_even};
      else if (tag.quarter == 2'd2) beat = {slot_even[63:0], hold_q};
      else beat = {slot_odd, hold_q[0]};
    end

    always_ff @(posedge clk) begin
      if (tag.valid && tag.pair) hold_q <= slot_odd[95:32];
      else if (tag.valid && tag.quarter == 2'd2) hold_q[0] <= slot_even[95:64];
    end
  end else begin : g_pack_single
    block_t slot_even;
    logic [2:0][AXI_DATA_W/4-1:0] hold_q;

    assign slot_even = group_block_i[0];

    // Each quarter alone leaves 96, 64, 32 and 0 bits behind
    always_comb begin
      beat_valid = tag.valid && tag.quarter != 2'd0;
      case (tag.quarter)
        2'd1: beat = {slot_even[31:0], hold_q};
        2'd2: beat = {slot_even[63:0], hold_q[1:0]};
        default: beat = {slot_even, hold_q[0]};
      endcase
    end

    always_ff @(posedge clk) begin
      if (tag.valid) begin
        case (tag.quarter)
          2'd0: hold_q <= slot_even;
          2'd1: hold_q[1:0] <= slot_even[95:32];
          2'd2: hold_q[0] <= slot_even[95:64];
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid_q <= 1'b0;
    else beat_valid_q <= beat_valid;
  end

  always_ff @(posedge clk) begin
    beat_q <= beat;
  end

  assign capture_beat_valid_o = beat_valid_q;
  assign capture_beat_o = beat_q;

`ifndef SYNTHESIS
  if (Groups * GroupLanes != Cfg.lanes || (1 << $clog2(
          Groups
      )) != Groups || (1 << $clog2(
          ChannelsPerLane
      )) != ChannelsPerLane || FrameSettle < 2 || Channels < RequestLead) begin : g_bad_build
    $error(
        "ubf_capture: %0d lanes of %0d channels in groups of %0d are not supported",
        Cfg.lanes,
        ChannelsPerLane,
        GroupLanes
    );
  end

  // Block of the reads, frames and counts of the capture, kept apart from the
  // lag so that the checks below do not lean on it
  logic [SAMPLE_INDEX_W-1:0] issue_block_q;
  logic [SAMPLE_INDEX_W-1:0] read_age;
  int unsigned grants_q;
  int unsigned beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_block_q <= '0;
      grants_q <= 0;
      beats_q <= 0;
    end else if (start) begin
      issue_block_q <= {
        capture_start_i.capture_index[SAMPLE_INDEX_W-1:CAPTURE_POSITION_W], CAPTURE_POSITION_W'(0)
      };
      grants_q <= 0;
      beats_q <= 0;
    end else begin
      if (issue && block_last)
        issue_block_q <= issue_block_q + SAMPLE_INDEX_W'(CAPTURE_BLOCK_SAMPLES);
      grants_q <= grants_q + 32'(capture_grant_i);
      beats_q  <= beats_q + 32'(beat_valid_q);
    end
  end

  assign read_age = frame_index_q - issue_block_q;

  // Request of the cycle before, left without its grant
  logic request_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) request_open_q <= 1'b0;
    else request_open_q <= capture_request_o.valid && !capture_grant_i;
  end

  grant_only_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) capture_grant_i |-> request_open_q);

  request_held_until_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_request_o.valid && !capture_grant_i |=> capture_request_o.valid || capture_grant_i ||
      lag_q >= $signed(
      LagW'(OverflowLag)
  ));

  request_low_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n) capture_grant_i |=> !capture_request_o.valid);

  stop_after_unanswered_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q && request_open_q && !capture_request_o.valid && !capture_grant_i |=> overflow_q);

  request_only_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) capture_request_o.valid |-> lag_q >= $signed(
      LagW'(ReadableLag)
  ) && lag_q < $signed(
      LagW'(OverflowLag)
  ));

  beats_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_q |-> beats_q + 32'(beat_valid_q) <= grants_q * BlockBeats);

  end_after_every_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_end_o.valid |-> beats_q == grants_q * BlockBeats && 32'(capture_end_o.blocks) == grants_q);

  read_of_written_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> frame_seen_q && read_age >= SAMPLE_INDEX_W'(CAPTURE_BLOCK_SAMPLES - 1) &&
      read_age <= SAMPLE_INDEX_W'(RingDepth - 1));

  reads_after_previous_line :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_o != '0 |-> !line_in_flight_i);

  previous_line_flag_never_rises :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> !$rose(line_in_flight_i));

  reads_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      read_valid_o
  ) <= ((Groups > 1) ? 2 : 1));

  reads_only_in_capture :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> active_q);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) capture_start_i.valid |-> !reader_busy_o);

  busy_inside_reader_busy :
  assert property (@(posedge clk) disable iff (!rst_n) capture_busy_o |-> reader_busy_o);

  pending_blocks_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) pending_q <= 2'd2);

  c_capture_two_reads :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(read_valid_o) == 2);

  c_capture_line_wait :
  cover property (@(posedge clk) disable iff (!rst_n)
      active_q && lag_valid_q && line_in_flight_i && lag_q >= $signed(
      LagW'(ReadableLag)
  ));

  c_capture_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) capture_end_o.valid && capture_end_o.overflow);

  for (genvar position = 0; position < CAPTURE_BLOCK_SAMPLES; position++) begin : g_position
    c_capture_position :
    cover property (@(posedge clk) disable iff (!rst_n)
        capture_start_i.valid &&
        capture_start_i.capture_index[CAPTURE_POSITION_W-1:0] == CAPTURE_POSITION_W'(position));
  end
`endif

endmodule
