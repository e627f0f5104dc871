// One build of the timebase and ingress against a cycle model of alignment, test
// pattern, DC removal and saturation counting.
module ingress_harness
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned Seed = 1,
    parameter string Name = "large"
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int Channels = Cfg.channels;

  // Pin slots of the window and the lead-in of the timebase, as specified
  localparam int WindowFirst = 4;
  localparam int WindowLast = 12;
  localparam int LeadIn = 8;

  logic rst_n = 1'b0;
  logic [Channels-1:0][SAMPLE_W-1:0] afe_sample;
  logic [Channels-1:0] afe_valid;
  logic [DC_SHIFT_W-1:0] dc_shift;
  ubf_test_pattern_t test_pattern;
  localparam int ChannelW = clog2_min1(Channels);
  localparam int GroupSize = (Channels < 16) ? 1 : Channels / 16;

  logic sat_req;
  logic [ChannelW-1:0] sat_req_channel;
  logic sat_req_clear;
  logic sat_ack;
  logic [SAT_COUNT_W-1:0] sat_count;
  ubf_time_t time_now;
  logic strobe_seen;
  logic frame_valid;
  logic [SAMPLE_INDEX_W-1:0] frame_index;
  logic [Channels-1:0][SAMPLE_W-1:0] frame_sample;
  logic [Channels-1:0] align_error;

  ubf_timebase u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .strobe_seen_i(strobe_seen),
      .time_o       (time_now)
  );

  ubf_ingress #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .afe_sample_i  (afe_sample),
      .afe_valid_i   (afe_valid),
      .time_i        (time_now),
      .dc_shift_i    (dc_shift),
      .test_pattern_i(test_pattern),
      .strobe_seen_o (strobe_seen),
      .frame_valid_o (frame_valid),
      .frame_index_o (frame_index),
      .frame_sample_o(frame_sample),
      .align_error_o    (align_error),
      .sat_req_i        (sat_req),
      .sat_req_channel_i(sat_req_channel),
      .sat_req_clear_i  (sat_req_clear),
      .sat_ack_o        (sat_ack),
      .sat_count_o      (sat_count)
  );

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  int failures = 0;
  int checked_frames = 0;
  int checked_errors = 0;

  function automatic void fail(string message);
    failures++;
    if (failures <= 20) $display("MISMATCH %s in cycle %0d: %s", Name, cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Model state, advanced once per cycle at the falling edge
  // ---------------------------------------------------------------------------

  typedef struct {
    int index;
    longint cycle;
    int sample[Channels];
  } frame_t;

  longint cycle = 0;
  longint reference = -1;  // cycle of the first strobe after reset
  bit got[Channels];
  int accepted[Channels];
  bit counting[Channels];  // full-scale sample of the frame, counted in count_cycle
  longint count_cycle[Channels];
  int frames_seen = 0;
  int shift_of_frame = 0;
  int shift_ahead = 0;
  ubf_test_pattern_t pattern_of_frame;  // taken two periods ahead
  ubf_test_pattern_t pattern_ahead;
  int prbs[Channels];
  longint mean[Channels];
  int count[Channels];
  bit error_expected[longint][int];
  frame_t frames[$];
  int clear_percent = 5;
  int request_percent = 10;
  logic [DC_SHIFT_W-1:0] shift_request = '0;
  ubf_test_pattern_t pattern_request = '0;
  int pattern_frames = 0;

  function automatic int saturate12(longint value);
    if (value > 2047) return 2047;
    if (value < -2048) return -2048;
    return int'(value);
  endfunction

  function automatic int to_signed12(logic [SAMPLE_W-1:0] value);
    return int'($signed(value));
  endfunction

  // Test pattern as the Ingress specification defines it
  function automatic int prbs_step12(int state);
    int bits = state;
    for (int step = 0; step < 12; step++)
      bits = ((bits << 1) & 'hFFF) | (((bits >> 11) ^ (bits >> 5) ^ (bits >> 3) ^ bits) & 1);
    return bits;
  endfunction

  function automatic int pattern_sample(ubf_test_pattern_t setting, int channel, int frame);
    int interval;
    int raw;
    interval = (setting.interval == 0) ? 65536 : int'(setting.interval);
    case (setting.mode)
      3'd1: raw = int'(setting.value);
      3'd2: raw = (frame + channel) & 'hFFF;
      3'd3: raw = prbs[channel];
      3'd4: raw = (frame % interval == 0) ? int'(setting.value) : 0;
      default: raw = 0;
    endcase
    return to_signed12(SAMPLE_W'(raw));
  endfunction

  task automatic model_reset();
    reference = -1;
    frames.delete();
    error_expected.delete();
    frames_seen = 0;
    pattern_of_frame = '0;
    pattern_ahead = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      got[channel] = 1'b0;
      mean[channel] = 0;
      count[channel] = 0;
      count_cycle[channel] = -1;
      counting[channel] = 1'b0;
    end
  endtask

  // Counters at the end of this cycle. Group g of frame k is counted in slot 14 + g.
  task automatic model_counters();
    for (int channel = 0; channel < Channels; channel++) begin
      if (cycle == count_cycle[channel] && counting[channel] && count[channel] < 65535)
        count[channel]++;
    end
  endtask

  // Strobes of this cycle, classified against the window of the reference
  task automatic model_strobes();
    longint relative;
    int slot;
    if (reference < 0 && |afe_valid) reference = cycle;
    if (reference < 0) return;
    relative = cycle - reference - LeadIn;
    if (relative < 0) return;
    slot = int'(relative % 16);
    for (int channel = 0; channel < Channels; channel++) begin
      if (!afe_valid[channel]) continue;
      if (slot >= WindowFirst && slot <= WindowLast && !got[channel]) begin
        got[channel] = 1'b1;
        accepted[channel] = to_signed12(afe_sample[channel]);
      end else begin
        error_expected[cycle+2][channel] = 1'b1;
      end
    end
  endtask

  // Frame k is complete in slot 13 of period k, counted in slot 14 and leaves in slot 15.
  // The shift of frame k is taken in slot 13 of period k - 1 (of period 0 for frame 0),
  // the pattern setting in slot 13 of period k - 2.
  task automatic model_load();
    longint relative;
    frame_t frame;
    int frame16;
    if (reference < 0) return;
    relative = cycle - reference - LeadIn;
    if (relative < 0 || relative % 16 != 13) return;
    frame.index = int'(relative / 16);
    frame.cycle = cycle + 2;
    frame16 = frame.index % 65536;
    if (frames_seen == 0) shift_of_frame = int'(dc_shift);
    else shift_of_frame = shift_ahead;
    shift_ahead = int'(dc_shift);
    for (int channel = 0; channel < Channels; channel++) begin
      if (frame16 == 0) prbs[channel] = 'h800 + channel;
      else prbs[channel] = prbs_step12(prbs[channel]);
    end
    if (pattern_of_frame.mode inside {3'd1, 3'd2, 3'd3, 3'd4}) pattern_frames++;
    for (int channel = 0; channel < Channels; channel++) begin
      longint x;
      if (!got[channel]) x = 0;
      else if (pattern_of_frame.mode inside {3'd1, 3'd2, 3'd3, 3'd4})
        x = pattern_sample(pattern_of_frame, channel, frame16);
      else x = accepted[channel];
      if (!got[channel]) error_expected[cycle+1][channel] = 1'b1;
      counting[channel] = (x == 2047 || x == -2048);
      if (shift_of_frame == 0) begin
        frame.sample[channel] = int'(x);
        mean[channel] = 0;
      end else begin
        frame.sample[channel] = saturate12(x - ((mean[channel] + (1 << 14)) >>> 15));
        mean[channel] = mean[channel] + (((x <<< 15) - mean[channel]) >>> shift_of_frame);
      end
      got[channel] = 1'b0;
    end
    for (int channel = 0; channel < Channels; channel++)
      count_cycle[channel] = cycle + 1 + channel / GroupSize;
    pattern_of_frame = pattern_ahead;
    pattern_ahead = test_pattern;
    frames_seen++;
    frames.push_back(frame);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus: one strobe per channel per period with a fixed skew
  // ---------------------------------------------------------------------------

  int base_phase = 5;
  int skew[Channels];
  int dc_offset[Channels];
  int drop_percent = 0;
  int extra_permille = 0;
  int fullscale_percent = 0;
  bit clean_run = 1'b1;
  int run_errors = 0;

  function automatic logic [SAMPLE_W-1:0] random_sample(int channel);
    int value;
    if ($urandom_range(99) < fullscale_percent) return ($urandom_range(1) == 1) ? 12'h7FF : 12'h800;
    value = dc_offset[channel] + int'($urandom_range(400)) - 200;
    return SAMPLE_W'(saturate12(value));
  endfunction

  task automatic drive_cycle();
    afe_valid = '0;
    for (int channel = 0; channel < Channels; channel++) begin
      afe_sample[channel] = SAMPLE_W'($urandom);
      if ((cycle - base_phase - skew[channel]) % 16 == 0) begin
        if ($urandom_range(99) >= drop_percent) begin
          afe_valid[channel]  = 1'b1;
          afe_sample[channel] = random_sample(channel);
        end
      end else if ($urandom_range(999) < extra_permille) begin
        afe_valid[channel]  = 1'b1;
        afe_sample[channel] = random_sample(channel);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // One cycle: check its outputs, drive its inputs, advance the model
  // ---------------------------------------------------------------------------

  // Count requests: one at a time, held until the acknowledge, which comes in the cycle
  // after the channel's group passes stage 2 (slot 14 + g), or at once before the first
  // pass (slot 13 of period 0).
  bit req_open = 1'b0;
  bit req_release = 1'b0;
  longint req_hit = -1;
  int req_value = 0;
  int checked_requests = 0;
  int checked_clears = 0;
  int saturated_reads = 0;

  function automatic longint predict_hit(int channel);
    longint hit;
    if (reference < 0 || cycle <= reference + LeadIn + 13) return cycle;
    hit = cycle;
    while ((hit - reference - LeadIn) % 16 != (14 + channel / GroupSize) % 16) hit++;
    return hit;
  endfunction

  task automatic check_request();
    if (sat_ack) begin
      if (!req_open || req_hit != cycle - 1) begin
        fail("unexpected sat_ack");
      end else begin
        if (sat_count !== SAT_COUNT_W'(req_value))
          fail($sformatf(
               "sat_count channel %0d is %0d, expected %0d", sat_req_channel, sat_count, req_value
               ));
        checked_requests++;
        if (sat_req_clear) checked_clears++;
        if (req_value == 65535) saturated_reads++;
      end
      req_release = 1'b1;
    end else if (req_open && req_hit == cycle - 1) begin
      fail($sformatf("no sat_ack for channel %0d", sat_req_channel));
    end
  endtask

  task automatic drive_request();
    if (!req_open && !req_release && $urandom_range(99) < request_percent) begin
      sat_req = 1'b1;
      sat_req_channel = ChannelW'($urandom_range(Channels - 1));
      sat_req_clear = $urandom_range(99) < clear_percent;
      req_open = 1'b1;
      req_hit = predict_hit(int'(sat_req_channel));
    end
  endtask

  // The clear wins over the count of the same pass.
  task automatic model_request();
    if (req_open && cycle == req_hit) begin
      if (sat_req_clear) count[sat_req_channel] = 0;
      req_value = count[sat_req_channel];
    end
  endtask

  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      afe_valid = '0;
      sat_req = 1'b0;
      req_open = 1'b0;
      req_release = 1'b0;
    end else begin
      if (reference >= 0 && cycle == reference + LeadIn) begin
        if (!time_now.running || time_now.slot != 0 || !time_now.period_start)
          fail("timebase did not start 8 cycles after the first strobe");
      end
      if ((reference < 0 || cycle < reference + LeadIn) && time_now.running)
        fail("timebase running early");

      for (int channel = 0; channel < Channels; channel++) begin
        bit expected;
        expected = error_expected.exists(cycle) && error_expected[cycle].exists(channel);
        if (align_error[channel] !== expected)
          fail($sformatf(
               "align_error channel %0d is %b, expected %b", channel, align_error[channel], expected
               ));
        if (expected) checked_errors++;
        if (align_error[channel]) run_errors++;
      end
      error_expected.delete(cycle);

      // A request stays up in the cycle of its acknowledge and drops after it.
      if (req_release) begin
        sat_req = 1'b0;
        req_open = 1'b0;
        req_release = 1'b0;
        if (sat_ack) fail("sat_ack longer than one cycle");
      end else begin
        check_request();
      end

      // The frame is only valid in the cycle of frame_valid.
      if (frames.size() > 0 && frames[0].cycle < cycle) begin
        fail($sformatf("frame %0d missing", frames[0].index));
        void'(frames.pop_front());
      end
      if (frame_valid) begin
        if (frames.size() == 0 || frames[0].cycle != cycle) begin
          fail("unexpected frame_valid");
        end else begin
          if (frame_index !== SAMPLE_INDEX_W'(frames[0].index))
            fail($sformatf("frame index %0d, expected %0d", frame_index, frames[0].index));
          for (int channel = 0; channel < Channels; channel++) begin
            if (to_signed12(frame_sample[channel]) != frames[0].sample[channel])
              fail($sformatf(
                   "frame %0d channel %0d sample %0d, expected %0d",
                   frames[0].index,
                   channel,
                   to_signed12(
                       frame_sample[channel]
                   ),
                   frames[0].sample[channel]
                   ));
          end
          checked_frames++;
          void'(frames.pop_front());
        end
      end

      drive_cycle();
      drive_request();
      dc_shift = shift_request;
      test_pattern = pattern_request;

      model_counters();
      model_request();
      model_strobes();
      model_load();
    end
  end

  // ---------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------

  task automatic reset_at_phase(input int phase);
    @(negedge clk);
    rst_n = 1'b0;
    afe_valid = '0;
    repeat (5) @(negedge clk);
    while ((cycle + 1 - base_phase) % 16 != phase) @(negedge clk);
    model_reset();
    #0.5 rst_n = 1'b1;
  endtask

  task automatic run(input int phase, input int max_skew, input int shift, input int periods);
    for (int channel = 0; channel < Channels; channel++) begin
      skew[channel] = int'($urandom_range(max_skew));
      dc_offset[channel] = int'($urandom_range(1200)) - 600;
    end
    skew[0] = 0;
    skew[1] = max_skew;
    shift_request = DC_SHIFT_W'(shift);
    run_errors = 0;
    reset_at_phase(phase);
    repeat (16 * periods) @(negedge clk);
    if (clean_run && run_errors != 0)
      fail($sformatf(
           "clean run at phase %0d skew %0d raised %0d align errors", phase, max_skew, run_errors));
    $display("%s: run phase %0d skew %0d shift %0d: %0d frames checked so far", Name, phase,
             max_skew, shift, checked_frames);
  endtask

  initial begin
    done_o = 1'b0;
    void'($urandom(Seed));
    afe_valid  = '0;
    afe_sample = '0;
    sat_req = 1'b0;
    sat_req_channel = '0;
    sat_req_clear = 1'b0;
    dc_shift   = '0;
    test_pattern = '0;

    // Skews of 2 and 4 cycles at several reset phases, no anomalies
    for (int phase = 0; phase < 16; phase += 3) run(phase, 2, 0, 30);
    run(4, 4, 0, 30);
    run(0, 4, 5, 30);
    run(15, 4, 5, 30);

    // Missing, double and stray strobes, DC removal with changing shift
    clean_run = 1'b0;
    fullscale_percent = 5;
    run(7, 3, 4, 4);
    drop_percent   = 3;
    extra_permille = 20;
    repeat (16 * 200) @(negedge clk);
    shift_request = 2;
    repeat (16 * 100) @(negedge clk);
    shift_request = 0;
    repeat (16 * 20) @(negedge clk);
    shift_request = 15;
    repeat (16 * 100) @(negedge clk);

    // Back-to-back count requests, half of them clears
    request_percent = 100;
    clear_percent = 50;
    repeat (16 * 60) @(negedge clk);
    request_percent = 10;
    clear_percent = 5;

    // Every pattern, changed at random cycles, with the anomalies still on
    for (int change = 0; change < 300; change++) begin
      ubf_test_pattern_t setting;
      setting.mode = TEST_MODE_W'($urandom_range(7));
      setting.value = SAMPLE_W'($urandom);
      if (change % 5 == 0) setting.value = ($urandom_range(1) == 1) ? 12'h7FF : 12'h800;
      case ($urandom_range(4))
        0: setting.interval = 16'd1;
        1: setting.interval = 16'd0;
        2: setting.interval = TEST_INTERVAL_W'($urandom_range(2, 9));
        default: setting.interval = TEST_INTERVAL_W'($urandom_range(10, 70));
      endcase
      pattern_request = setting;
      shift_request = (change % 3 == 0) ? 4'd0 : DC_SHIFT_W'($urandom_range(1, 15));
      repeat ($urandom_range(5, 16 * 12)) @(negedge clk);
    end
    pattern_request = '0;
    shift_request = 0;
    repeat (16 * 4) @(negedge clk);

    // Counter saturation with every channel at full scale
    clear_percent = 0;
    drop_percent = 0;
    extra_permille = 0;
    fullscale_percent = 100;
    repeat (16 * 65540) @(negedge clk);

    // The pseudo-random pattern after the frame index has wrapped
    fullscale_percent = 5;
    pattern_request = '{mode: TEST_MODE_W'(3), value: '0, interval: '0};
    repeat (16 * 120) @(negedge clk);
    pattern_request = '0;

    for (int channel = 0; channel < Channels; channel++)
      if (count[channel] != 65535) fail($sformatf("counter %0d did not saturate", channel));
    if (saturated_reads < 100) fail($sformatf("only %0d reads of a saturated counter", saturated_reads));
    if (checked_clears < 100) fail($sformatf("only %0d count clears checked", checked_clears));
    if (pattern_frames < 1000) fail($sformatf("only %0d pattern frames checked", pattern_frames));
    if (checked_frames < 1000) fail($sformatf("only %0d frames checked", checked_frames));
    if (checked_errors < 5 * Channels || checked_errors > 1000 * Channels)
      fail($sformatf("%0d align errors is far from the injected rate", checked_errors));
    $display("%s: %0d frames (%0d with a pattern), %0d align errors and %0d count requests (%0d clears) checked",
             Name, checked_frames, pattern_frames, checked_errors, checked_requests, checked_clears);
    errors_o = failures;
    checks_o = checked_frames;
    done_o   = 1'b1;
  end

endmodule
