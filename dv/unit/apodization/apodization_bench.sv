// Window index, weight and weighted sample of one apodization unit against a real model.
module apodization_bench
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned Lane = 0,
    parameter int unsigned SampleDelay = 13,
    parameter int unsigned Seed = 1
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned PairsPerLane = pairs_per_lane(Cfg);
  localparam int unsigned LaneW = lane_w(Cfg);
  localparam int unsigned ChannelW = clog2_min1(ChannelsPerLane);
  localparam int unsigned SampleW = SAMPLE_W + 5;
  localparam int unsigned Segments = 12;
  localparam int unsigned StepsPerSegment = 250;
  localparam int unsigned Categories = 6;
  localparam int unsigned MirrorCategory = 5;
  localparam int unsigned Unit = 1024;

  logic rst_n;
  ubf_lane_ctx_t lane_ctx;
  ubf_delay_pkg::delay_load_t delay_load;
  logic pair_valid;
  logic [ChannelW-1:0] channel;
  logic [SLOT_W-1:0] tag_slot;
  ubf_apod_bcast_t apod_bcast;
  logic signed [SampleW-1:0] sample;
  logic sample_ok;
  logic signed [LANE_OUT_W-1:0] lane_out;
  logic window_error;

  ubf_apodization #(
      .Cfg        (Cfg),
      .SampleDelay(SampleDelay)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_index_i  (LaneW'(Lane)),
      .lane_ctx_i    (lane_ctx),
      .delay_load_i  (delay_load),
      .pair_valid_i  (pair_valid),
      .channel_i     (channel),
      .slot_i        (tag_slot),
      .apod_bcast_i  (apod_bcast),
      .sample_i      (sample),
      .sample_ok_i   (sample_ok),
      .lane_out_o    (lane_out),
      .window_error_o(window_error)
  );

  typedef struct {
    bit valid;
    int slot;
    longint centre;
    int mant;
    int shift;
    int index;
    int weight;
    longint sample;
    bit ok;
    int category;
    bit mirror;
  } pair_t;

  int index_hits[int];
  int category_count[Categories];
  int dead_in_window;
  int largest_weight_hits;
  int extreme_sample_hits;
  int mirror_checks;
  int edge_mirror_checks;
  bit symmetric_window;

  // Firing settings as the lane applies them: Q11.8 element positions, UQ1.10
  // weights, dead flags
  longint element_position[ChannelsPerLane];
  int window[WINDOW_ENTRIES];
  bit dead_mask[MAX_CHANNELS];

  // Step settings: gain, kind of pairs
  int step_mant;
  int step_shift;
  bit step_mirror;

  // Window index from the direct product u = (x_e - centre) * g, by sign and
  // magnitude. Outside the aperture it is -1 or 64. Every operand is a dyadic
  // rational well inside the 53-bit mantissa, so the real arithmetic is exact.
  function automatic int model_index(input longint x_e, input longint centre, input int mant,
                                     input int shift);
    real u = real'(x_e - centre) / 256.0 * real'(mant) / (2.0 ** (11 + shift));
    real magnitude = 32.0 * ((u < 0.0) ? -u : u);
    if (magnitude >= 32.0) return (u < 0.0) ? -1 : 64;
    return (u < 0.0) ? 31 - int'($floor(magnitude)) : 32 + int'($floor(magnitude));
  endfunction

  // Smallest distance in Q11.8 at which 32 |u| reaches bin
  function automatic longint bin_distance(input int bin, input int mant, input int shift);
    real scale = (2.0 ** (14 + shift)) / real'(mant);
    return longint'($ceil(real'(bin) * scale));
  endfunction

  // New settings: element positions through the pair loads, then the window
  // table and dead mask into the bank that the last firing did not use, then
  // the switch to that bank. Every other segment has a symmetric window.
  task automatic new_context(input bit symmetric);
    int largest = int'(Cfg.channels) / 2 * 4095;
    symmetric_window = symmetric;
    for (int c = 0; c < ChannelsPerLane; c++) begin
      case ($urandom_range(3, 0))
        0: element_position[c] = largest;
        1: element_position[c] = -largest;
        default: element_position[c] = longint'($urandom_range(2 * largest, 0)) - largest;
      endcase
    end
    for (int entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      window[entry] = $urandom_range((1 << LANE_WEIGHT_W) - 1, 0);
    end
    window[0] = (1 << LANE_WEIGHT_W) - 1;
    window[WINDOW_ENTRIES-1] = 1;
    window[$urandom_range(WINDOW_ENTRIES - 2, 1)] = 0;
    if (symmetric) begin
      for (int entry = 0; entry < WINDOW_ENTRIES / 2; entry++) begin
        window[WINDOW_ENTRIES-1-entry] = window[entry];
      end
    end
    for (int channel = 0; channel < MAX_CHANNELS; channel++) dead_mask[channel] = ($urandom_range(3, 0) == 0);

    // Loads of every pair slot, with loads for other lanes in between
    for (int slot = 0; slot < int'(PairsPerLane); slot++) begin
      delay_load = '0;
      delay_load.valid = 1'b1;
      delay_load.lane = 7'(Lane);
      delay_load.slot = SLOT_W'(slot);
      delay_load.element_pos = POS_W'(element_position[slot/int'(Cfg.beams)]);
      @(negedge clk);
      delay_load.lane = 7'(Lane + 1 + $urandom_range(5, 0));
      delay_load.element_pos = POS_W'($urandom);
      @(negedge clk);
    end
    delay_load = '0;

    for (int word = 0; word < WINDOW_WORDS; word++) begin
      lane_ctx.window_load = '0;
      lane_ctx.window_load.valid = 1'b1;
      lane_ctx.window_load.bank = !lane_ctx.window_bank;
      lane_ctx.window_load.word = WINDOW_WORD_INDEX_W'(word);
      for (int k = 0; k < WINDOW_DEAD_W; k++) begin
        lane_ctx.window_load.dead[k] = dead_mask[word*WINDOW_DEAD_W+k];
      end
      for (int k = 0; k < WINDOW_WORD_WEIGHTS; k++) begin
        lane_ctx.window_load.weight[k] = LANE_WEIGHT_W'(window[word*WINDOW_WORD_WEIGHTS+k]);
      end
      @(negedge clk);
    end
    lane_ctx.window_load = '0;
    lane_ctx.window_bank = !lane_ctx.window_bank;
  endtask

  // Gain of a new step. Mirror steps use gains whose bin edges fall on whole
  // Q11.8 distances (1.0 and 1.5).
  task automatic new_step();
    step_mirror = symmetric_window && ($urandom_range(2, 0) == 0);
    if (step_mirror) begin
      step_mant = $urandom_range(1, 0) ? 2048 : 3072;
      step_shift = $urandom_range(3, 0);
    end else begin
      step_mant = $urandom_range(4095, 2048);
      step_shift = ($urandom_range(4, 0) == 0) ? $urandom_range(31, 14) : $urandom_range(3, 0);
    end
  endtask

  // The pair of one slot tag. In a mirror step the slots of a channel come in
  // twos at +d and -d from the centre, with d on a bin edge.
  task automatic make_pair(input int slot, output pair_t pair);
    longint distance;
    longint position;
    int category;
    int c;
    bit active;
    active = slot < int'(PairsPerLane);
    c = active ? slot / int'(Cfg.beams) : 0;
    position = element_position[c];
    category = step_mirror ? int'(MirrorCategory) : $urandom_range(Categories - 2, 0);
    case (category)
      1: distance = bin_distance(32, step_mant, step_shift);
      2: distance = bin_distance(32, step_mant, step_shift) - 1;
      3: distance = bin_distance($urandom_range(31, 1), step_mant, step_shift);
      4: distance = $urandom_range(1, 0) ? $urandom_range(200000, 0) : -$urandom_range(200000, 0);
      MirrorCategory: begin
        distance = bin_distance((step_mant == 2048) ? $urandom_range(33, 1) :
                                3 * $urandom_range(10, 1), step_mant, step_shift);
      end
      default: begin
        distance = $urandom_range(2 * bin_distance(32, step_mant, step_shift), 0) -
            bin_distance(32, step_mant, step_shift);
      end
    endcase
    if (category inside {1, 2, 3} && $urandom_range(1, 0)) distance = -distance;

    pair.mirror = 1'b0;
    if (category == int'(MirrorCategory) && slot % 2 == 1) begin
      distance = -(position - in_flight_centre(slot - 1));
      pair.mirror = 1'b1;
    end

    pair.slot = slot;
    pair.centre = position - distance;
    if (pair.centre > 524287) pair.centre = 524287;
    if (pair.centre < -524288) pair.centre = -524288;
    pair.mant = step_mant;
    pair.shift = step_shift;
    pair.valid = active && (step_mirror || $urandom_range(9, 0) != 0);
    pair.category = category;
    pair.index = model_index(position, pair.centre, step_mant, step_shift);
    pair.weight = 0;
    if (pair.valid && pair.index >= 0 && pair.index < int'(WINDOW_ENTRIES)) begin
      if (dead_mask[Lane*ChannelsPerLane+c]) dead_in_window++;
      else pair.weight = window[pair.index];
      largest_weight_hits += int'(pair.weight == (1 << LANE_WEIGHT_W) - 1);
    end
    pair.ok = step_mirror || ($urandom_range(7, 0) != 0);
    if (step_mirror) pair.sample = Unit;
    else if ($urandom_range(9, 0) == 0) pair.sample = $urandom_range(1, 0) ? 65535 : -65536;
    else if ($urandom_range(9, 0) == 0) pair.sample = $urandom_range(1, 0) ? 40960 : -40960;
    else pair.sample = longint'($urandom_range(81920, 0)) - 40960;
    if (pair.valid) begin
      category_count[category]++;
      if (index_hits.exists(pair.index)) index_hits[pair.index]++;
      else index_hits[pair.index] = 1;
    end
  endtask

  pair_t in_flight[$];
  longint mirror_out;
  int mirror_index;

  function automatic longint in_flight_centre(input int slot);
    return in_flight[in_flight.size()-1].slot == slot ? in_flight[in_flight.size()-1].centre : 0;
  endfunction

  task automatic check_pair(input pair_t pair);
    longint expected_out;
    bit expected_error;
    // Weighted sample rounded half up to four fraction bits, zero for taps
    // outside the ring whatever the sample
    expected_out = 0;
    if (pair.ok) begin
      expected_out = longint'($floor(real'(pair.sample) * real'(pair.weight) / 1024.0 + 0.5));
    end
    extreme_sample_hits += int'(pair.ok && pair.weight == (1 << LANE_WEIGHT_W) - 1 &&
                                (pair.sample == 65535 || pair.sample == -65536));
    expected_error = pair.valid && !pair.ok && pair.weight != 0;
    checks_o++;
    if (longint'(lane_out) != expected_out || window_error !== expected_error) begin
      errors_o++;
      if (errors_o <= 10) begin
        $display(
            "apodization %0d/%0d lane %0d: index %0d weight %0d sample %0d: out %0d error %0b, expected %0d %0b",
            Cfg.channels, Cfg.beams, Lane, pair.index, pair.weight, pair.sample, lane_out,
            window_error, expected_out, expected_error);
      end
    end

    // Elements at +d and -d get mirrored entries, which weigh the same in a
    // symmetric window. The first of the two is kept from the design's output.
    if (pair.category == int'(MirrorCategory) && pair.valid) begin
      if (!pair.mirror) begin
        mirror_out   = longint'(lane_out);
        mirror_index = pair.index;
      end else begin
        mirror_checks++;
        if (pair.index >= 0 && pair.index < int'(WINDOW_ENTRIES) && pair.index != 32 &&
            pair.index != 31) begin
          edge_mirror_checks++;
        end
        if (longint'(lane_out) != mirror_out ||
            (mirror_index >= 0 && mirror_index < int'(WINDOW_ENTRIES) &&
             pair.index != int'(WINDOW_ENTRIES) - 1 - mirror_index)) begin
          errors_o++;
          if (errors_o <= 10) begin
            $display("apodization %0d/%0d lane %0d: mirror of index %0d is %0d, out %0d and %0d",
                     Cfg.channels, Cfg.beams, Lane, mirror_index, pair.index, mirror_out,
                     lane_out);
          end
        end
      end
    end
  endtask

  initial begin
    pair_t pair;
    pair_t delayed;
    int slot;
    int unused_seed;
    unused_seed = $urandom(Seed);
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    dead_in_window = 0;
    largest_weight_hits = 0;
    extreme_sample_hits = 0;
    mirror_checks = 0;
    edge_mirror_checks = 0;
    lane_ctx = '0;
    delay_load = '0;
    rst_n = 1'b0;
    pair_valid = 1'b0;
    channel = '0;
    // Slot 15 stands while the settings are loaded, so slot 0 follows it
    tag_slot = SLOT_W'(SLOTS - 1);
    apod_bcast = '0;
    sample = '0;
    sample_ok = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int segment = 0; segment < Segments; segment++) begin
      new_context(segment % 2 == 1);
      for (int n = 0; n < int'(StepsPerSegment * SLOTS + SampleDelay + 3); n++) begin
        slot = n % int'(SLOTS);
        // Tags run through every slot, pairs only in the steps of the segment
        if (slot == 0) new_step();
        if (n < int'(StepsPerSegment * SLOTS)) begin
          make_pair(slot, pair);
        end else begin
          pair = '{valid: 0, slot: slot, centre: 0, mant: step_mant, shift: step_shift, index: 0,
                   weight: 0, sample: 0, ok: 0, category: 0, mirror: 0};
        end
        in_flight.push_back(pair);
        tag_slot = SLOT_W'(slot);
        apod_bcast.gain_mant = APOD_GAIN_MANT_W'(step_mant);

        // The pair and the low part of its centre product come
        // APOD_INDEX_DELAY - 1 cycles after its tag, the high part and the
        // shift one cycle later
        pair_valid = 1'b0;
        channel = '0;
        apod_bcast.centre_gain_low = '0;
        apod_bcast.centre_gain_high = '0;
        apod_bcast.gain_shift = '0;
        if (in_flight.size() > APOD_INDEX_DELAY - 1) begin
          delayed = in_flight[in_flight.size()-APOD_INDEX_DELAY];
          pair_valid = delayed.valid;
          channel = ChannelW'(delayed.valid ? delayed.slot / int'(Cfg.beams) : 0);
          apod_bcast.centre_gain_low = APOD_PRODUCT_LOW_W'(delayed.centre * longint'(delayed.mant));
        end
        if (in_flight.size() > APOD_INDEX_DELAY) begin
          delayed = in_flight[in_flight.size()-1-APOD_INDEX_DELAY];
          apod_bcast.centre_gain_high = (APOD_PRODUCT_W - APOD_PRODUCT_LOW_W)'(
              (delayed.centre * longint'(delayed.mant)) >>> APOD_PRODUCT_LOW_W);
          apod_bcast.gain_shift = APOD_GAIN_SHIFT_W'(delayed.shift);
        end

        if (in_flight.size() > SampleDelay) begin
          sample = SampleW'(in_flight[in_flight.size()-1-SampleDelay].sample);
          sample_ok = in_flight[in_flight.size()-1-SampleDelay].ok;
        end
        if (in_flight.size() > SampleDelay + 2) begin
          check_pair(in_flight.pop_front());
        end
        @(negedge clk);
      end
      in_flight.delete();
      pair_valid = 1'b0;
      tag_slot = SLOT_W'(SLOTS - 1);
    end

    // Both sides of both aperture edges, every kind of pair and mirrored bin edges
    foreach (category_count[category]) begin
      if (category_count[category] == 0) errors_o++;
    end
    for (int index = -1; index <= int'(WINDOW_ENTRIES); index++) begin
      if (!index_hits.exists(index)) begin
        $display("apodization %0d/%0d lane %0d: window index %0d never hit", Cfg.channels,
                 Cfg.beams, Lane, index);
        errors_o++;
      end
    end
    if (dead_in_window == 0 || largest_weight_hits == 0 || extreme_sample_hits == 0 ||
        edge_mirror_checks == 0) begin
      $display(
          "apodization %0d/%0d lane %0d: a dead element, the largest product or a mirrored pair was missed",
          Cfg.channels, Cfg.beams, Lane);
      errors_o++;
    end else begin
      $display(
          "apodization %0d/%0d lane %0d: %0d pairs checked, %0d errors, edges hit %0d %0d %0d %0d, dead %0d, mirrored pairs %0d",
          Cfg.channels, Cfg.beams, Lane, checks_o, errors_o, index_hits[-1], index_hits[0],
          index_hits[63], index_hits[64], dead_in_window, mirror_checks);
    end
    done_o = 1'b1;
  end

endmodule
