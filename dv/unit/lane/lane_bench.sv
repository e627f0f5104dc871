// One lane with a stand-in delay engine against a model of ring, filter and window.
module lane_bench
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned Lane = 0,
    parameter int unsigned FramePhase = 0,
    parameter int unsigned TagPhase = 0,
    parameter int unsigned Seed = 1
) (
    input logic clk,
    input int coef[16][4],
    input logic coef_ready,
    output logic done_o,
    output int errors_o,
    output int checks_o
);

  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned LaneW = lane_w(Cfg);
  localparam int unsigned Pairs = pairs_per_lane(Cfg);
  localparam int unsigned RingDepth = Cfg.ring_depth;
  localparam int unsigned LaneLatency = ubf_delay_pkg::DELAY_LATENCY + 6;
  localparam int unsigned ReadDelay = ubf_delay_pkg::DELAY_LATENCY;
  localparam int unsigned Periods = RingDepth / 16 * 20 + 100;
  localparam longint IndexModulus = 64'd1 << SAMPLE_INDEX_W;
  localparam longint FirstIndex = IndexModulus - 5000;
  localparam int unsigned ResetSlot = 5;
  localparam int unsigned ResetCycles = 3;

  logic rst_n;
  ubf_time_t time_now;
  logic frame_valid;
  logic [SAMPLE_INDEX_W-1:0] frame_index;
  logic [ChannelsPerLane-1:0][SAMPLE_W-1:0] frame_sample;
  ubf_lane_ctx_t lane_ctx;
  ubf_delay_pkg::delay_bcast_t delay_bcast;
  ubf_apod_bcast_t apod_bcast;
  ubf_slot_tag_t slot_tag;
  logic signed [LANE_OUT_W-1:0] lane_out;
  logic window_error;
  ubf_slot_tag_t tag_out;

  ubf_lane #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_index_i  (LaneW'(Lane)),
      .time_i        (time_now),
      .frame_valid_i (frame_valid),
      .frame_index_i (frame_index),
      .frame_sample_i(frame_sample),
      .lane_ctx_i    (lane_ctx),
      .delay_bcast_i (delay_bcast),
      .delay_load_i  ('0),
      .apod_bcast_i  (apod_bcast),
      .slot_tag_i    (slot_tag),
      .lane_out_o    (lane_out),
      .window_error_o(window_error),
      .slot_tag_o    (tag_out)
  );

  typedef struct {
    ubf_slot_tag_t tag;
    longint out;
    bit error;
  } expect_t;

  logic [SAMPLE_W-1:0] history[ChannelsPerLane][longint];
  longint frame_cycle[longint];
  longint first_frame;
  longint last_frame;
  longint cycle;
  expect_t expected[longint];
  longint reset_end;
  localparam expect_t Idle = '{tag: '0, out: 0, error: 1'b0};
  int edge_valid;
  int edge_invalid;
  int error_pairs;
  int nonzero_outputs;

  function automatic longint newest_seen(input int channel, input longint block_start);
    for (longint k = last_frame; k >= first_frame; k--) begin
      if (frame_cycle[k] + 1 + channel < block_start) return k;
    end
    return first_frame - 1;
  endfunction

  function automatic int window_index(input int channel, input int centre, input int mant,
                                      input int shift);
    int  element = Lane * ChannelsPerLane + channel;
    real x_e = real'(element - int'(Cfg.channels) / 2) * real'(lane_ctx.settings.element_pitch);
    real u = (x_e - real'(centre)) / 256.0 * real'(mant) / (2.0 ** (11 + shift));
    return int'($floor(32.0 * (u + 1.0)));
  endfunction

  task automatic new_context();
    lane_ctx = '0;
    lane_ctx.settings.element_pitch = PITCH_W'($urandom_range(1024, 64));
    for (int word = 0; word < MAX_CHANNELS / 32; word++) begin
      lane_ctx.settings.dead_mask[word*32+:32] = $urandom & $urandom & $urandom;
    end
    for (int entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      lane_ctx.settings.window[entry] = WEIGHT_W'($urandom_range(65535, 1));
    end
  endtask

  // One slot: tag, apodization terms, tap position, and the model's answer
  task automatic drive_slot(input bit step, input int slot, input int step_index);
    ubf_tap_t tap;
    expect_t entry;
    int channel;
    int category;
    int mant;
    int shift;
    int centre;
    int index;
    int weight;
    longint block_start;
    longint newest;
    longint q;
    bit taps_ok;
    real exact;
    longint interpolated;

    slot_tag = '0;
    slot_tag.valid = step && slot < int'(Pairs);
    slot_tag.slot = SLOT_W'(slot);
    slot_tag.index = COUNT_W'(step_index);
    slot_tag.first = (step_index == 0);
    slot_tag.ctx = CONTEXT_INDEX_W'(step_index);
    apod_bcast = '0;
    tap = '0;
    entry.tag = slot_tag;
    entry.out = 0;
    entry.error = 1'b0;

    if (slot_tag.valid) begin
      channel = slot / int'(Cfg.beams);
      block_start = cycle + ReadDelay - (slot - channel * int'(Cfg.beams));
      newest = newest_seen(channel, block_start);
      category = $urandom_range(7, 0);
      case (category)
        0: q = newest - 2;
        1: q = newest - 1;
        2: q = newest - longint'(RingDepth) + 2;
        3: q = newest - longint'(RingDepth) + 1;
        default: begin
          longint span = newest - first_frame - 2;
          if (span > longint'(RingDepth) - 4) span = longint'(RingDepth) - 4;
          if (span < 0) span = 0;
          q = newest - 2 - longint'($urandom_range(int'(span), 0));
        end
      endcase
      taps_ok = (q - 1 >= first_frame) && (q - 1 >= newest - RingDepth + 1) && (q + 2 <= newest);
      if (category == 0 || category == 2) edge_valid += int'(taps_ok);
      if (category == 1 || category == 3) edge_invalid += int'(!taps_ok);
      tap.valid = 1'b1;
      tap.index = SAMPLE_INDEX_W'(q);
      tap.phase = PHASE_W'($urandom);

      mant = $urandom_range(4095, 2048);
      shift = $urandom_range(2, 0);
      centre = int'(real'(Lane * ChannelsPerLane + channel - int'(Cfg.channels) / 2) *
                    real'(lane_ctx.settings.element_pitch)) +
          int'($urandom_range(3 << (7 + shift), 0)) - (3 << (6 + shift));
      apod_bcast.centre = POS_W'(centre);
      apod_bcast.gain_mant = APOD_GAIN_MANT_W'(mant);
      apod_bcast.gain_shift = APOD_GAIN_SHIFT_W'(shift);

      index = window_index(channel, centre, mant, shift);
      weight = 0;
      if (index >= 0 && index < int'(WINDOW_ENTRIES) &&
          !lane_ctx.settings.dead_mask[Lane*ChannelsPerLane+channel]) begin
        weight = int'(lane_ctx.settings.window[index]);
      end

      exact = 0.0;
      if (taps_ok) begin
        for (int k = 0; k < 4; k++) begin
          exact += real'($signed(history[channel][q-1+k])) * real'(coef[tap.phase][k]);
        end
      end
      interpolated = longint'($floor(exact / 1024.0 + 0.5));
      entry.out = longint'($floor(real'(interpolated) * real'(weight) / 32768.0 + 0.5));
      entry.error = !taps_ok && weight != 0;
      error_pairs += int'(entry.error);
    end
    delay_bcast = ubf_delay_pkg::delay_bcast_t'(tap);
    expected[cycle+LaneLatency] = entry;
  endtask

  task automatic drive_frame(inout longint frame_number);
    frame_valid = 1'b0;
    if ((cycle + 16 - FramePhase) % 16 == 0) begin
      frame_valid = 1'b1;
      frame_index = SAMPLE_INDEX_W'(frame_number);
      for (int c = 0; c < ChannelsPerLane; c++) begin
        frame_sample[c] = SAMPLE_W'($urandom);
        history[c][frame_number] = frame_sample[c];
      end
      frame_cycle[frame_number] = cycle;
      last_frame = frame_number;
      // A frame that arrives while the lane is in reset is never written
      if (!rst_n) first_frame = frame_number + 1;
      frame_number++;
    end
  endtask

  task automatic check_output();
    if (!expected.exists(cycle)) return;
    checks_o++;
    nonzero_outputs += int'(lane_out != 0);
    if (tag_out !== expected[cycle].tag || longint'(lane_out) != expected[cycle].out ||
        window_error !== expected[cycle].error) begin
      errors_o++;
      if (errors_o <= 10) begin
        $display("lane %0d/%0d: cycle %0d slot %0d valid %0b: out %0d error %0b, expected %0d %0b",
                 Cfg.channels, Cfg.beams, cycle, tag_out.slot, tag_out.valid, lane_out,
                 window_error, expected[cycle].out, expected[cycle].error);
      end
    end
    expected.delete(cycle);
  endtask

  initial begin
    longint frame_number;
    int step_index;
    int unused_seed;
    unused_seed = $urandom(Seed);
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    edge_valid = 0;
    edge_invalid = 0;
    error_pairs = 0;
    nonzero_outputs = 0;
    cycle = 0;
    frame_number = FirstIndex;
    first_frame = FirstIndex;
    last_frame = FirstIndex - 1;
    rst_n = 1'b0;
    time_now = '0;
    frame_valid = 1'b0;
    frame_index = '0;
    frame_sample = '0;
    slot_tag = '0;
    apod_bcast = '0;
    delay_bcast = '0;
    new_context();
    wait (coef_ready);
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    time_now.running = 1'b1;

    // Frames run from reset on, tags start at TagPhase
    while (cycle % 16 != TagPhase) begin
      drive_frame(frame_number);
      check_output();
      @(posedge clk);
      cycle++;
      @(negedge clk);
    end

    step_index = 0;
    for (int period = 0; period < Periods; period++) begin
      bit step;
      step = ($urandom_range(4, 0) != 0);
      for (int slot = 0; slot < 16; slot++) begin
        // Reset of the lane alone in mid-traffic, with its pipeline full
        if (period == Periods / 2 && slot == ResetSlot) begin
          rst_n = 1'b0;
          reset_end = cycle + ResetCycles;
          first_frame = frame_number;
          // This cycle's output is checked before the reset has reached the flops
          for (longint c = cycle + 1; c < cycle + LaneLatency; c++) expected[c] = Idle;
        end
        if (!rst_n && cycle == reset_end) rst_n = 1'b1;

        drive_frame(frame_number);
        drive_slot(step && rst_n, slot, step_index);
        if (!rst_n) expected[cycle+LaneLatency] = Idle;
        check_output();
        @(posedge clk);
        cycle++;
        @(negedge clk);
      end
      step_index += int'(step);
    end

    slot_tag = '0;
    delay_bcast = '0;
    repeat (LaneLatency + 2) begin
      drive_frame(frame_number);
      check_output();
      @(posedge clk);
      cycle++;
      @(negedge clk);
    end

    $display(
        "lane %0d/%0d lane %0d: %0d slots checked, %0d errors, %0d nonzero, %0d window errors, edges %0d valid %0d invalid",
        Cfg.channels, Cfg.beams, Lane, checks_o, errors_o, nonzero_outputs, error_pairs,
        edge_valid, edge_invalid);
    if (edge_valid == 0 || edge_invalid == 0 || error_pairs == 0 || nonzero_outputs == 0) begin
      errors_o++;
    end
    done_o = 1'b1;
  end

endmodule
