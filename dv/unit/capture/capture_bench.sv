// Capture reader with the lane fan-out and every lane of a build, against a
// model of the rings and of the output writer.
module capture_bench
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned Seed = 1,
    parameter int unsigned Captures = 40,
    parameter int unsigned LongSamples = 3000,
    parameter int unsigned FramePhase = 5
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned GroupLanes = (Lanes < 8) ? Lanes : 8;
  localparam int unsigned Groups = Lanes / GroupLanes;
  localparam int unsigned GroupLaneW = clog2_min1(GroupLanes);
  localparam int unsigned ChannelW = clog2_min1(ChannelsPerLane);
  localparam int unsigned RowW = $clog2(Cfg.ring_depth / CAPTURE_BLOCK_SAMPLES);
  localparam int unsigned LaneW = lane_w(Cfg);
  localparam int unsigned Pairs = pairs_per_lane(Cfg);
  localparam longint RingDepth = longint'(Cfg.ring_depth);
  localparam int unsigned BlockBeats = capture_block_beats(Cfg);
  localparam int unsigned BlockBits = Channels * CAPTURE_CHANNEL_BITS;
  // A frame at the fan-out input counts for the reader's request this many
  // cycles later (Capture reader specification, section Frames and the lag)
  localparam longint FrameDelay = longint'(ChannelsPerLane) + 2;
  // Cycles of reads of one block
  localparam longint IssueCycles = (Groups > 1) ? longint'(BlockBeats) : longint'(Channels);
  // Capture busy falls this many cycles after the last block could first be
  // requested, when nothing holds the reader back and the writer decides in
  // the cycle of the request
  localparam longint FreeBusyCycles = IssueCycles + 3;
  localparam longint LateRequestCycles = longint'(Channels) + 8;
  localparam int unsigned HistoryDepth = 4 * Cfg.ring_depth;
  localparam longint IndexModulus = 64'd1 << SAMPLE_INDEX_W;
  // Start close to the index wrap so that it is crossed during the run
  localparam longint FirstIndex = IndexModulus - 3 * RingDepth;
  localparam int unsigned ResetCapture = Captures / 2;
  localparam int unsigned Modes = 5;

  typedef enum int {
    ModeFree,
    ModeRandom,
    ModeBoundary,
    ModeStall,
    ModeLineWait
  } mode_e;

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------

  logic rst_n;
  ubf_time_t time_now;
  logic frame_valid;
  logic [SAMPLE_INDEX_W-1:0] frame_index;
  logic [Channels-1:0][SAMPLE_W-1:0] frame_sample;
  ubf_delay_pkg::delay_bcast_t delay_bcast;
  ubf_apod_bcast_t apod_bcast;
  ubf_slot_tag_t slot_tag;

  ubf_time_t [Groups-1:0] group_time;
  logic [Groups-1:0] group_frame_valid;
  logic [Groups-1:0][SAMPLE_INDEX_W-1:0] group_frame_index;
  logic [Channels-1:0][SAMPLE_W-1:0] lane_sample;
  ubf_lane_ctx_t [Groups-1:0] group_lane_ctx;
  ubf_delay_pkg::delay_bcast_t [Groups-1:0] group_delay_bcast;
  ubf_delay_pkg::delay_load_t [Groups-1:0] group_delay_load;
  ubf_apod_bcast_t [Groups-1:0] group_apod_bcast;
  ubf_slot_tag_t [Groups-1:0] group_slot_tag;
  logic [Lanes-1:0] lane_capture_read;
  logic [Groups-1:0][ChannelW-1:0] group_capture_channel;
  logic [Groups-1:0][RowW-1:0] group_capture_row;
  logic [Lanes-1:0][CAPTURE_BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] lane_block;
  logic [Groups-1:0][CAPTURE_BLOCK_SAMPLES-1:0][SAMPLE_W-1:0] group_block;

  ubf_capture_start_t capture_start;
  logic capture_busy;
  logic line_in_flight;
  logic [Groups-1:0] read_valid;
  logic [GroupLaneW-1:0] read_lane;
  logic [ChannelW-1:0] read_channel;
  logic [RowW-1:0] read_row;
  ubf_capture_request_t capture_request;
  logic capture_grant;
  // The writer model decides on the request of this cycle and grants in the next
  logic grant_decided;
  logic capture_beat_valid;
  logic [AXI_DATA_W-1:0] capture_beat;
  ubf_capture_end_t capture_end;
  logic reader_busy;

  ubf_lane_fanout #(
      .Cfg       (Cfg),
      .GroupLanes(GroupLanes)
  ) u_fanout (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_i           (time_now),
      .frame_valid_i    (frame_valid),
      .frame_index_i    (frame_index),
      .frame_sample_i   (frame_sample),
      .lane_ctx_i       ('0),
      .delay_bcast_i    (delay_bcast),
      .delay_load_i     ('0),
      .apod_bcast_i     (apod_bcast),
      .slot_tag_i       (slot_tag),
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
      .capture_read_o   (lane_capture_read),
      .capture_channel_o(group_capture_channel),
      .capture_row_o    (group_capture_row),
      .group_block_o    (group_block)
  );

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    localparam int unsigned Group = lane / GroupLanes;

    ubf_lane #(
        .Cfg(Cfg)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .lane_index_i     (LaneW'(lane)),
        .time_i           (group_time[Group]),
        .frame_valid_i    (group_frame_valid[Group]),
        .frame_index_i    (group_frame_index[Group]),
        .frame_sample_i   (lane_sample[lane*ChannelsPerLane+:ChannelsPerLane]),
        .lane_ctx_i       (group_lane_ctx[Group]),
        .delay_bcast_i    (group_delay_bcast[Group]),
        .delay_load_i     (group_delay_load[Group]),
        .apod_bcast_i     (group_apod_bcast[Group]),
        .slot_tag_i       (group_slot_tag[Group]),
        .capture_read_i   (lane_capture_read[lane]),
        .capture_channel_i(group_capture_channel[Group]),
        .capture_row_i    (group_capture_row[Group]),
        .capture_block_o  (lane_block[lane]),
        .lane_out_o       (),
        .window_error_o   (),
        .slot_tag_o       ()
    );
  end

  ubf_capture #(
      .Cfg       (Cfg),
      .GroupLanes(GroupLanes)
  ) u_dut (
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
  // Rings and frames
  // ---------------------------------------------------------------------------

  longint cycle;
  longint next_frame;
  longint frame_cycle[HistoryDepth];
  logic [Channels-1:0][SAMPLE_W-1:0] history[HistoryDepth];
  // Newest frame that the reader's request can count in this cycle
  longint model_frame;

  function automatic int unsigned position_channel(input int unsigned position);
    return (position % Groups) * (Channels / Groups) + position / Groups;
  endfunction

  task automatic drive_frame();
    frame_valid = 1'b0;
    if ((cycle + 16 - FramePhase) % 16 == 0) begin
      frame_valid = 1'b1;
      frame_index = SAMPLE_INDEX_W'(next_frame);
      for (int c = 0; c < Channels; c++) frame_sample[c] = SAMPLE_W'($urandom);
      history[next_frame%HistoryDepth] = frame_sample;
      frame_cycle[next_frame%HistoryDepth] = cycle;
      next_frame++;
    end
  endtask

  function automatic bit frame_counts(input longint frame, input longint at_cycle);
    return frame < next_frame && frame_cycle[frame%HistoryDepth] + FrameDelay <= at_cycle;
  endfunction

  // ---------------------------------------------------------------------------
  // The previous line: pair reads in the lanes while its flag is set
  // ---------------------------------------------------------------------------

  bit pair_reads;

  task automatic drive_tags();
    ubf_tap_t tap;
    slot_tag = '0;
    slot_tag.slot = SLOT_W'(cycle);
    slot_tag.valid = pair_reads && int'(cycle % 16) < int'(Pairs);
    tap = '0;
    tap.valid = slot_tag.valid;
    tap.index = SAMPLE_INDEX_W'($urandom);
    tap.phase = PHASE_W'($urandom);
    delay_bcast = ubf_delay_pkg::delay_bcast_t'(tap);
  endtask

  // ---------------------------------------------------------------------------
  // Writer model and checks
  // ---------------------------------------------------------------------------

  bit capture_open;
  mode_e mode;
  longint start_cycle;
  longint block_base;
  int block_count;
  int grants;
  int stall_block;
  bit overflow_seen;
  bit busy_fell;
  longint busy_fall_cycle;
  longint last_beat_cycle;
  longint last_frame_cycle;
  longint late_count;
  bit request_before;
  bit grant_before;
  bit dead[Channels];
  logic [CONTEXT_INDEX_W-1:0] capture_ctx;
  logic [AXI_DATA_W-1:0] expected_beats[$];
  int beats;

  // Figures of the run
  int blocks_total;
  int beats_total;
  int overflows;
  int boundary_grants;
  int two_read_cycles;
  int line_wait_cycles;
  int position_seen[CAPTURE_BLOCK_SAMPLES];
  int mode_seen[Modes];
  longint free_busy_worst;
  int zero_block_ends;
  int resets_in_capture;
  int index_now;
  int longest_blocks;

  task automatic error(input string message);
    errors_o++;
    if (errors_o <= 12) $display("capture %0d/%0d: cycle %0d: %s", Channels, Lanes, cycle, message);
  endtask

  function automatic longint lag();
    return model_frame - (block_base + 8 * longint'(grants));
  endfunction

  // Beats of block k as the writer must receive them
  task automatic push_block(input int block);
    logic [BlockBits-1:0] bits;
    longint first = block_base + 8 * longint'(block);
    for (int position = 0; position < Channels; position++) begin
      int unsigned channel = position_channel(position);
      for (int k = 0; k < CAPTURE_BLOCK_SAMPLES; k++) begin
        logic [SAMPLE_W-1:0] sample = history[(first+k)%HistoryDepth][channel];
        if (first + k >= next_frame || first + k < next_frame - HistoryDepth) begin
          error($sformatf(
                "block %0d needs frame %0d, which the model does not hold", block, first + k));
        end
        bits[position*CAPTURE_CHANNEL_BITS+k*SAMPLE_W+:SAMPLE_W] = dead[channel] ? '0 : sample;
      end
    end
    for (int beat = 0; beat < BlockBeats; beat++) begin
      expected_beats.push_back(bits[beat*AXI_DATA_W+:AXI_DATA_W]);
    end
  endtask

  function automatic bit decide_grant();
    case (mode)
      ModeFree, ModeLineWait: return 1'b1;
      ModeBoundary: begin
        // Block stall_block waits for its last chance: the lag is one below the
        // overflow limit and the next frame counts in the next cycle
        if (grants == stall_block) begin
          return lag() == RingDepth - 9 && frame_counts(model_frame + 1, cycle + 1);
        end
        return $urandom_range(3, 0) == 0;
      end
      ModeStall: return grants < stall_block && $urandom_range(3, 0) == 0;
      default: return $urandom_range(3, 0) == 0;
    endcase
  endfunction

  // Everything the reader shows in this cycle, with the writer's decision
  // already made. The model counts a block at the decision, so its lag is the
  // reader's less eight in the cycle of the grant.
  task automatic monitor();
    if (!rst_n) return;
    checks_o++;
    if ($countones(read_valid) == 2) two_read_cycles++;
    if (read_valid != '0 && line_in_flight) error("ring read while the previous line is in flight");
    if ($countones(read_valid) > ((Groups > 1) ? 2 : 1)) error("too many reads in one cycle");

    if (!capture_open) begin
      if (capture_request.valid || capture_beat_valid || capture_end.valid || capture_busy ||
          reader_busy) begin
        error("reader active outside a capture");
      end
      return;
    end

    if (cycle == start_cycle + 1 && (!capture_busy || !reader_busy)) error("busy did not rise");
    if (!reader_busy && cycle > start_cycle) error("reader_busy low inside a capture");
    if (capture_busy && busy_fell) error("capture_busy rose again");
    if (!capture_busy && !busy_fell && cycle > start_cycle) begin
      busy_fell = 1'b1;
      busy_fall_cycle = cycle;
    end

    // Request rules
    if (grants < block_count && lag() >= RingDepth - 8 && cycle >= start_cycle + 2)
      overflow_seen = 1'b1;
    if (capture_request.valid) begin
      if (capture_request.ctx !== capture_ctx) error("request with the wrong context");
    end
    if (capture_grant && !request_before) error("grant without a request");
    if (capture_request.valid && !capture_grant) begin
      if (lag() < 7 || lag() > RingDepth - 9) begin
        error($sformatf("request for block %0d at lag %0d", grants, lag()));
      end
      if (grants >= block_count) error("request past the last block");
      if (line_in_flight) error("request while the previous line is in flight");
      if (busy_fell) error("request after capture_busy fell");
    end
    if (request_before && !grant_before && !capture_request.valid && lag() < RingDepth - 8) begin
      error($sformatf("request for block %0d dropped at lag %0d", grants, lag()));
    end
    if (!capture_request.valid && grants < block_count && !overflow_seen && !line_in_flight &&
        lag() >= 7 && lag() <= RingDepth - 9) begin
      late_count++;
      if (late_count == LateRequestCycles)
        error($sformatf("block %0d readable but not requested", grants));
    end else begin
      late_count = 0;
    end
    if (line_in_flight && lag() >= 7) line_wait_cycles++;
    if (mode == ModeBoundary && grants == stall_block && lag() == RingDepth - 9 && frame_counts(
            model_frame + 1, cycle + 1
        ) && !capture_request.valid) begin
      error($sformatf("no request for block %0d at its last chance", grants));
    end

    if (grant_decided) begin
      push_block(grants);
      if (grants == stall_block && mode == ModeBoundary) boundary_grants++;
      grants++;
      if (grants == block_count) begin
        last_frame_cycle = frame_cycle[(block_base+8*longint'(grants)-1)%HistoryDepth];
      end
    end
    request_before = capture_request.valid;
    grant_before   = grant_decided || capture_grant;

    // Beats in line order
    if (capture_beat_valid) begin
      if (expected_beats.size() == 0) begin
        error("beat without room");
      end else begin
        logic [AXI_DATA_W-1:0] expected = expected_beats.pop_front();
        if (capture_beat !== expected) begin
          error($sformatf("beat %0d is %h, expected %h", beats, capture_beat, expected));
        end
      end
      beats++;
      last_beat_cycle = cycle;
    end

    if (capture_end.valid) begin
      bit expect_overflow = overflow_seen && grants < block_count;
      if (capture_end.ctx !== capture_ctx) error("end with the wrong context");
      if (int'(capture_end.blocks) != grants) begin
        error($sformatf("end with %0d blocks after %0d grants", capture_end.blocks, grants));
      end
      if (capture_end.overflow !== expect_overflow) begin
        error($sformatf(
              "end with overflow %0b, expected %0b (block %0d of %0d, lag %0d)",
              capture_end.overflow,
              expect_overflow,
              grants,
              block_count,
              lag()
              ));
      end
      if (!capture_end.overflow && grants != block_count) error("end before the last block");
      if (expected_beats.size() != 0 || beats != grants * int'(BlockBeats)) begin
        error($sformatf("end after %0d beats of %0d blocks", beats, grants));
      end
      if (beats != 0 && cycle <= last_beat_cycle) error("end with the last beat");
      if (!busy_fell) error("end before capture_busy fell");
      if (mode == ModeStall && stall_block < block_count &&
          (!capture_end.overflow || grants != stall_block)) begin
        error("a stall did not end in overflow at its block");
      end
      if (mode == ModeFree && !capture_end.overflow && grants == block_count) begin
        longint first_request = last_frame_cycle + FrameDelay;
        longint busy_cycles;
        if (first_request < start_cycle + 3) first_request = start_cycle + 3;
        busy_cycles = busy_fall_cycle - first_request;
        if (busy_cycles > free_busy_worst) free_busy_worst = busy_cycles;
        if (busy_cycles > FreeBusyCycles) begin
          error($sformatf(
                "capture_busy fell %0d cycles after the last block was readable", busy_cycles));
        end
      end
      if (index_now == 1 && !capture_end.overflow) longest_blocks = grants;
      blocks_total += grants;
      beats_total += beats;
      overflows += int'(capture_end.overflow);
      zero_block_ends += int'(grants == 0);
      capture_open = 1'b0;
    end
  endtask

  task automatic step();
    drive_frame();
    drive_tags();
    while (frame_counts(model_frame + 1, cycle)) model_frame++;
    capture_grant = grant_decided;
    grant_decided = capture_open && rst_n && capture_request.valid && !capture_grant &&
        decide_grant();
    monitor();
    @(posedge clk);
    cycle++;
    @(negedge clk);
    capture_start = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Captures
  // ---------------------------------------------------------------------------

  task automatic run_capture(input int index);
    // The long capture starts at p = 7, which gives the most blocks for its N
    int position = (index == 1) ? CAPTURE_BLOCK_SAMPLES - 1 : index % CAPTURE_BLOCK_SAMPLES;
    longint wait_periods;
    longint m0;
    int samples;
    int line_cycles;

    index_now = index;
    mode = mode_e'((index < 2 * Modes) ? index % Modes : $urandom_range(Modes - 1, 0));
    if (index == Captures - 1) mode = ModeFree;
    if (index == ResetCapture) mode = ModeRandom;
    mode_seen[mode]++;
    case ($urandom_range(
        4, 0
    ))
      0: samples = 1;
      1: samples = $urandom_range(200, 41);
      default: samples = $urandom_range(40, 1);
    endcase
    if (index == 0) samples = 1;
    if (index == 1) samples = LongSamples;
    if (index == Captures - 1 || index == ResetCapture) samples = 300;
    case ($urandom_range(
        4, 0
    ))
      0: wait_periods = 0;
      1: wait_periods = $urandom_range(int'(RingDepth) + 40, 0);
      default: wait_periods = $urandom_range(12, 0);
    endcase

    // m0 is the frame of period T + W, and the newest frame at the start is
    // that of T - 1 or T
    m0 = next_frame - 1 + longint'($urandom_range(1, 0)) + wait_periods;
    m0 = m0 - (m0 % CAPTURE_BLOCK_SAMPLES) + position;
    if (m0 < next_frame - 1) m0 += CAPTURE_BLOCK_SAMPLES;
    position_seen[position]++;

    capture_ctx = CONTEXT_INDEX_W'($urandom);
    block_base  = m0 - position;
    block_count = (position + samples - 1) / CAPTURE_BLOCK_SAMPLES + 1;
    stall_block = $urandom_range(block_count > 3 ? 3 : block_count, 0);
    if (mode == ModeBoundary && stall_block >= block_count) stall_block = block_count - 1;
    case ($urandom_range(
        3, 0
    ))
      0: for (int c = 0; c < Channels; c++) dead[c] = 1'b0;
      1: for (int c = 0; c < Channels; c++) dead[c] = ($urandom_range(1, 0) == 0);
      default: for (int c = 0; c < Channels; c++) dead[c] = ($urandom_range(7, 0) == 0);
    endcase
    if (index == 3) for (int c = 0; c < Channels; c++) dead[c] = 1'b1;

    // The previous line still reads the rings when the capture is accepted
    line_cycles = 0;
    if (mode == ModeLineWait) begin
      line_cycles = (index % 2 == 0) ? $urandom_range(60, 20) :
          $urandom_range(int'(RingDepth) * 16 + 200, 40);
      line_in_flight = 1'b1;
      pair_reads = 1'b1;
      repeat ($urandom_range(40, 16)) step();
    end

    capture_start = '0;
    capture_start.valid = 1'b1;
    capture_start.ctx = capture_ctx;
    capture_start.capture_index = SAMPLE_INDEX_W'(m0);
    capture_start.sample_count = COUNT_W'(samples);
    for (int c = 0; c < Channels; c++) capture_start.dead_mask[c] = dead[c];
    start_cycle = cycle;
    capture_open = 1'b1;
    grants = 0;
    beats = 0;
    overflow_seen = 1'b0;
    busy_fell = 1'b0;
    late_count = 0;
    request_before = 1'b0;
    grant_before = 1'b0;
    expected_beats.delete();

    if (mode == ModeLineWait) begin
      repeat (4) step();
      pair_reads = 1'b0;
      repeat (line_cycles) step();
      line_in_flight = 1'b0;
    end

    // A reset in mid-capture, once beats flow
    if (index == ResetCapture) begin
      while (beats < 5 && capture_open) step();
      resets_in_capture += int'(capture_open);
      rst_n = 1'b0;
      capture_open = 1'b0;
      expected_beats.delete();
      repeat (3) step();
      rst_n = 1'b1;
      step();
      if (capture_busy || reader_busy || capture_request.valid || capture_beat_valid) begin
        error("reader not idle after reset");
      end
      repeat (16 * 20) step();
      return;
    end

    while (capture_open) step();
    repeat ($urandom_range(30, 1)) step();
  endtask

  initial begin
    int unused_seed;
    unused_seed = $urandom(Seed);
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    cycle = 0;
    next_frame = FirstIndex;
    model_frame = FirstIndex - 1;
    rst_n = 1'b0;
    time_now = '0;
    time_now.running = 1'b1;
    frame_valid = 1'b0;
    frame_index = '0;
    frame_sample = '0;
    apod_bcast = '0;
    apod_bcast.gain_mant = APOD_GAIN_MANT_W'(1) << (APOD_GAIN_MANT_W - 1);
    delay_bcast = '0;
    slot_tag = '0;
    pair_reads = 1'b0;
    line_in_flight = 1'b0;
    capture_start = '0;
    capture_grant = 1'b0;
    grant_decided = 1'b0;
    capture_open = 1'b0;
    blocks_total = 0;
    beats_total = 0;
    overflows = 0;
    boundary_grants = 0;
    two_read_cycles = 0;
    line_wait_cycles = 0;
    free_busy_worst = 0;
    zero_block_ends = 0;
    resets_in_capture = 0;
    longest_blocks = 0;
    for (int p = 0; p < CAPTURE_BLOCK_SAMPLES; p++) position_seen[p] = 0;
    for (int m = 0; m < Modes; m++) mode_seen[m] = 0;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (16 * 20) step();

    for (int index = 0; index < Captures; index++) run_capture(index);
    repeat (20) step();

    $display(
        "capture %0d channels, %0d lanes: %0d cycles, %0d captures, %0d blocks (%0d in the long one), %0d beats, %0d overflows (%0d with no block), %0d boundary grants",
        Channels, Lanes, cycle, Captures, blocks_total, longest_blocks, beats_total, overflows,
        zero_block_ends, boundary_grants);
    $display(
        "capture %0d channels: %0d cycles with two reads, %0d cycles waiting on the previous line, busy fell at most %0d cycles after the last block could be requested (bound %0d)",
        Channels, two_read_cycles, line_wait_cycles, free_busy_worst, FreeBusyCycles);

    // Every case must have been reached
    for (int p = 0; p < CAPTURE_BLOCK_SAMPLES; p++)
    if (position_seen[p] == 0) error("position not covered");
    for (int m = 0; m < Modes; m++) if (mode_seen[m] == 0) error("writer mode not covered");
    if (overflows == 0 || zero_block_ends == 0 || boundary_grants == 0 || line_wait_cycles == 0 ||
        free_busy_worst == 0 || resets_in_capture == 0) begin
      error("a case was not reached");
    end
    if (Groups > 1 && two_read_cycles == 0) error("no cycle with two reads");
    if (longest_blocks != (CAPTURE_BLOCK_SAMPLES - 1 + LongSamples - 1) / CAPTURE_BLOCK_SAMPLES + 1) begin
      error($sformatf("the long capture wrote %0d blocks", longest_blocks));
    end
    done_o = 1'b1;
  end

endmodule
