// Wall filter against the beats and filtered beats of gen.py, with an engine model that
// answers history reads a cycle later, random gaps, backpressure and resets in mid-beat.
module tb_wall_filter;
  import ubf_pkg::*;

  localparam int unsigned WatchdogCycles = 200_000;
  localparam int unsigned HalfwordW = 16;
  localparam int unsigned ResetCycles = 3;
  localparam int unsigned IdleGap = 24;
  // Cycles from the first cycle of beat_valid_i to the first of filtered_valid_o on
  // an idle filter, and the least that the test must see of each measurement
  localparam int unsigned LatencyAfterTaps = 3;
  localparam int unsigned MinStreamChecks = 8;
  localparam int unsigned MinLatencyChecks = 4;
  localparam int unsigned MinResets = 6;

  typedef enum int {
    ModeRandom = 0,
    ModeStream = 1,
    ModeIdle   = 2,
    ModeReset  = 3
  } mode_e;

  typedef struct {
    mode_e mode;
    int taps;
    logic [WALL_TAPS_MAX-1:1] counts;
    logic [WALL_TAPS_MAX-1:0][WALL_COEF_W-1:0] coef;
    // Term 0 is the line's own beat, term j the history beat j
    logic [WALL_TAPS_MAX-1:0][AXI_DATA_W-1:0] data;
    logic [AXI_DATA_W-1:0] filtered;
    logic saturated;
  } beat_t;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic rst_n;
  logic beat_valid;
  logic beat_ready;
  logic [AXI_DATA_W-1:0] beat_data;
  logic [WALL_TAPS_W-1:0] taps;
  logic [WALL_TAPS_MAX-1:0][WALL_COEF_W-1:0] coef;
  logic [WALL_TAPS_MAX-1:1] term_counts;
  logic history_read;
  logic [1:0] history_term;
  logic [AXI_DATA_W-1:0] history_data;
  logic filtered_valid;
  logic filtered_ready;
  logic [AXI_DATA_W-1:0] filtered;
  logic saturated;

  ubf_wall_filter u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_valid_i    (beat_valid),
      .beat_ready_o    (beat_ready),
      .beat_i          (beat_data),
      .taps_i          (taps),
      .coef_i          (coef),
      .term_counts_i   (term_counts),
      .history_read_o  (history_read),
      .history_term_o  (history_term),
      .history_data_i  (history_data),
      .filtered_valid_o(filtered_valid),
      .filtered_ready_i(filtered_ready),
      .filtered_o      (filtered),
      .saturated_o     (saturated)
  );

  logic [0:0] done = 1'b0;
  int errors[1];
  int checks[1];

  tb_bench_verdict #(
      .Benches       (1),
      .WatchdogCycles(WatchdogCycles)
  ) u_verdict (
      .clk     (clk),
      .done_i  (done),
      .errors_i(errors),
      .checks_i(checks)
  );

  beat_t beats[$];
  int expected[$];
  int failures = 0;
  int checked = 0;

  // Measurements
  int stream_checks[WALL_TAPS_MAX+1];
  int output_stream_checks[WALL_TAPS_MAX+1];
  int reset_starts = 0;
  int held_beats = 0;
  int latency_checks = 0;
  int resets = 0;
  int dropped = 0;
  int stalled_cycles = 0;
  int saturated_beats = 0;

  function automatic void fail(string message);
    failures++;
    if (failures <= 20) $display("MISMATCH: %s", message);
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    logic [AXI_DATA_W-1:0] value;
    for (int word = 0; word < AXI_DATA_W / 32; word++) value[32*word+:32] = $urandom();
    return value;
  endfunction

  task automatic read_beats();
    int file;
    int fields;
    file = $fopen("beats.txt", "r");
    if (file == 0) begin
      $display("TEST FAILED: beats.txt not found");
      $fatal(1);
    end
    while (!$feof(
        file
    )) begin
      beat_t beat;
      int mode;
      int taps_value;
      int counts;
      logic [WALL_COEF_W-1:0] coef_value[WALL_TAPS_MAX];
      logic [AXI_DATA_W-1:0] data_value[WALL_TAPS_MAX];
      logic [AXI_DATA_W-1:0] filtered_value;
      int saturated_value;
      fields = $fscanf(
          file,
          "%d %d %d %h %h %h %h %h %h %h %h %h %d\n",
          mode,
          taps_value,
          counts,
          coef_value[0],
          coef_value[1],
          coef_value[2],
          coef_value[3],
          data_value[0],
          data_value[1],
          data_value[2],
          data_value[3],
          filtered_value,
          saturated_value
      );
      if (fields != 13) begin
        $display("TEST FAILED: beats.txt line %0d unreadable", beats.size() + 1);
        $fatal(1);
      end
      beat.mode   = mode_e'(mode);
      beat.taps   = taps_value;
      beat.counts = (WALL_TAPS_MAX - 1)'(counts);
      for (int term = 0; term < WALL_TAPS_MAX; term++) begin
        beat.coef[term] = coef_value[term];
        beat.data[term] = data_value[term];
      end
      beat.filtered  = filtered_value;
      beat.saturated = saturated_value[0];
      beats.push_back(beat);
    end
    $fclose(file);
  endtask

  // Engine inputs while no beat is offered, and history data that answers no read
  task automatic drive_idle_beat();
    beat_valid = 1'b0;
    beat_data = random_beat();
    taps = WALL_TAPS_W'($urandom());
    for (int term = 0; term < WALL_TAPS_MAX; term++) coef[term] = WALL_COEF_W'($urandom());
    term_counts = (WALL_TAPS_MAX - 1)'($urandom());
  endtask

  task automatic drive_beat(input beat_t beat);
    beat_valid = 1'b1;
    beat_data = beat.data[0];
    taps = WALL_TAPS_W'(beat.taps);
    coef = beat.coef;
    term_counts = beat.counts;
  endtask

  function automatic string halfwords(input logic [AXI_DATA_W-1:0] value);
    string text;
    text = "";
    for (int h = AXI_DATA_W / HalfwordW - 1; h >= 0; h--) begin
      text = {text, $sformatf(" %04x", value[HalfwordW*h+:HalfwordW])};
    end
    return text;
  endfunction

  // Everything happens at the falling edge: the registered outputs of the cycle are
  // read, the inputs of the cycle are driven, and the handshakes that the next rising
  // edge completes are decided.
  initial begin
    int next = 0;
    int gap = 0;
    int cycle = 0;
    int reset_at = -1;
    int reset_left = 0;
    bit after_reset = 1'b0;
    int stall_left = 0;
    bit presenting = 1'b0;
    bit present_now = 1'b0;
    bit read_pending = 1'b0;
    int read_beat = 0;
    int read_term = 0;
    int last_handshake = -1;
    int last_output = -1;
    int output_since = -1;
    int last_output_beat = -1;
    mode_e last_mode = ModeRandom;
    int handshake_cycle[int];
    int first_valid_cycle[int];

    errors[0] = 0;
    checks[0] = 0;
    read_beats();

    rst_n = 1'b0;
    filtered_ready = 1'b0;
    history_data = random_beat();
    drive_idle_beat();
    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;

    while (next < beats.size() || presenting || expected.size() != 0) begin
      mode_e mode;
      @(negedge clk);
      cycle++;
      mode = (next < beats.size()) ? beats[next].mode : ModeStream;

      // Reset in progress
      if (!rst_n) begin
        if (beat_ready || history_read || filtered_valid) fail("output raised during reset");
        reset_left--;
        if (reset_left != 0) continue;
        // The next beat is offered in the first cycle after reset
        rst_n = 1'b1;
        present_now = 1'b1;
      end

      // History data of the read made in the cycle before
      if (read_pending) begin
        history_data = beats[read_beat].counts[read_term] ? beats[read_beat].data[read_term] :
            random_beat();
      end else begin
        history_data = random_beat();
      end

      // Beat offered
      if (!presenting && next < beats.size()) begin
        if (present_now || gap == 0) begin
          presenting = 1'b1;
          after_reset = present_now;
          present_now = 1'b0;
          first_valid_cycle[next] = cycle;
          if (beats[next].mode == ModeReset) begin
            reset_at = cycle + $urandom_range(1, 4 * beats[next].taps - 2);
          end
        end else begin
          gap--;
        end
      end
      if (presenting) drive_beat(beats[next]);
      else drive_idle_beat();

      // Reset in mid-beat, before the beat's handshake can come
      if (presenting && beats[next].mode == ModeReset && cycle == reset_at) begin
        rst_n = 1'b0;
        reset_left = ResetCycles;
        resets++;
        dropped += expected.size() + 1;
        expected.delete();
        output_since = -1;
        presenting   = 1'b0;
        next++;
        read_pending = 1'b0;
        stall_left   = 0;
        drive_idle_beat();
        filtered_ready = 1'b0;
        continue;
      end

      // Backpressure
      if (mode == ModeRandom || mode == ModeReset) begin
        if (stall_left > 0) stall_left--;
        else if ($urandom_range(0, 59) == 0) stall_left = $urandom_range(8, 40);
        filtered_ready = stall_left == 0 && $urandom_range(0, 3) != 0;
      end else begin
        stall_left = 0;
        filtered_ready = 1'b1;
      end

      // History reads of this cycle, answered in the next
      read_pending = history_read;
      if (history_read) begin
        if (!presenting || history_term == 0 || int'(history_term) >= beats[next].taps) begin
          fail($sformatf("history read of term %0d outside a beat's terms", history_term));
          read_pending = 1'b0;
        end
        read_beat = next;
        read_term = history_term;
      end

      // Filtered beat, timed from the first cycle that it is offered
      if (filtered_valid && output_since < 0) output_since = cycle;
      if (filtered_valid && !filtered_ready) stalled_cycles++;
      if (filtered_valid && filtered_ready) begin
        if (expected.size() == 0) begin
          fail("filtered beat with none expected");
        end else begin
          int index;
          beat_t beat;
          index = expected.pop_front();
          beat  = beats[index];
          if (filtered !== beat.filtered || saturated !== beat.saturated) begin
            fail($sformatf(
                 "beat %0d (T = %0d, counts %b): filtered%s saturated %b, expected%s saturated %b",
                 index,
                 beat.taps,
                 beat.counts,
                 halfwords(
                     filtered
                 ),
                 saturated,
                 halfwords(
                     beat.filtered
                 ),
                 beat.saturated
                 ));
          end
          checked++;
          if (beat.saturated) saturated_beats++;

          // Latency from an idle filter
          if (beat.mode == ModeIdle) begin
            if (output_since - first_valid_cycle[index] != 4 * beat.taps + int'(LatencyAfterTaps))
            begin
              fail($sformatf(
                   "beat %0d: filtered %0d cycles after its first valid cycle, expected %0d",
                   index,
                   output_since - first_valid_cycle[index],
                   4 * beat.taps + LatencyAfterTaps
                   ));
            end
            latency_checks++;
          end

          // Back-to-back beats leave 4T cycles apart
          if (beat.mode == ModeStream && last_output_beat == index - 1 &&
              (beats[index-1].mode == ModeStream || beats[index-1].mode == ModeIdle)) begin
            if (output_since - last_output != 4 * beat.taps) begin
              fail($sformatf(
                   "beat %0d: filtered %0d cycles after the beat before, expected %0d",
                   index,
                   output_since - last_output,
                   4 * beat.taps
                   ));
            end
            output_stream_checks[beat.taps]++;
          end
          last_output = output_since;
          last_output_beat = index;
          output_since = -1;
        end
      end

      // Beat handshake
      if (beat_ready && !beat_valid) fail("beat_ready_o without beat_valid_i");
      if (presenting && beat_ready) begin
        mode_e previous;
        previous = last_mode;
        handshake_cycle[next] = cycle;
        if (beats[next].mode == ModeStream && next > 0 && handshake_cycle.exists(
                next - 1
            ) && (previous == ModeStream || previous == ModeIdle)) begin
          if (cycle - handshake_cycle[next-1] != 4 * beats[next].taps) begin
            fail($sformatf(
                 "beat %0d taken %0d cycles after the beat before, expected %0d",
                 next,
                 cycle - handshake_cycle[next-1],
                 4 * beats[next].taps
                 ));
          end
          stream_checks[beats[next].taps]++;
        end
        // A beat offered in the first cycle after reset is started at once
        if (after_reset) begin
          if (cycle - first_valid_cycle[next] != 4 * beats[next].taps - 1) begin
            fail($sformatf(
                 "beat %0d after reset taken %0d cycles after it was offered",
                 next,
                 cycle - first_valid_cycle[next]
                 ));
          end
          reset_starts++;
        end
        // A beat taken later than its 4T cycles waited for the output beat
        if (cycle - first_valid_cycle[next] > 4 * beats[next].taps - 1) held_beats++;
        expected.push_back(next);
        last_mode  = beats[next].mode;
        presenting = 1'b0;
        next++;
        if (next < beats.size()) begin
          case (beats[next].mode)
            ModeStream: gap = 0;
            ModeIdle: gap = IdleGap;
            default: gap = ($urandom_range(0, 2) == 0) ? $urandom_range(1, 6) : 0;
          endcase
        end
      end
    end

    // Every claimed case must have been reached
    for (int taps_value = 2; taps_value <= WALL_TAPS_MAX; taps_value++) begin
      if (stream_checks[taps_value] < MinStreamChecks ||
          output_stream_checks[taps_value] < MinStreamChecks) begin
        fail($sformatf(
             "only %0d and %0d throughput checks at T = %0d",
             stream_checks[taps_value],
             output_stream_checks[taps_value],
             taps_value
             ));
      end
    end
    if (latency_checks < MinLatencyChecks) fail("too few latency checks");
    if (held_beats == 0) fail("no beat waited for the output beat");
    if (resets < MinResets || reset_starts != resets) fail("too few resets in mid-beat");

    $display("beats checked %0d, saturated %0d, dropped by %0d resets %0d", checked,
             saturated_beats, resets, dropped);
    $display("throughput checks at T = 2, 3, 4: %0d, %0d, %0d accepted, %0d, %0d, %0d filtered",
             stream_checks[2], stream_checks[3], stream_checks[4], output_stream_checks[2],
             output_stream_checks[3], output_stream_checks[4]);
    $display("latency checks %0d, beats started in the first cycle after reset %0d",
             latency_checks, reset_starts);
    $display("cycles with a filtered beat held by backpressure %0d, beats held by it %0d",
             stalled_cycles, held_beats);
    $display("simulated cycles %0d", cycle);
    errors[0] = failures;
    checks[0] = checked;
    done[0]   = 1'b1;
  end

endmodule
