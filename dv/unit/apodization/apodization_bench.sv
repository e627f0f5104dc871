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
  localparam int unsigned LaneW = lane_w(Cfg);
  localparam int unsigned ChannelW = clog2_min1(ChannelsPerLane);
  localparam int unsigned SampleW = SAMPLE_W + 5;
  localparam int unsigned Segments = 12;
  localparam int unsigned PairsPerSegment = 3000;
  localparam int unsigned Categories = 5;

  logic rst_n;
  ubf_lane_ctx_t lane_ctx;
  ubf_delay_pkg::delay_load_t delay_load;
  logic pair_valid;
  logic [ChannelW-1:0] channel;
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
      .apod_bcast_i  (apod_bcast),
      .sample_i      (sample),
      .sample_ok_i   (sample_ok),
      .lane_out_o    (lane_out),
      .window_error_o(window_error)
  );

  typedef struct {
    bit valid;
    int index;
    int weight;
    longint sample;
    bit ok;
    int category;
  } pair_t;

  int index_hits[int];
  int category_count[Categories];
  int dead_in_window;
  int largest_weight_hits;
  int extreme_sample_hits;

  // Firing settings as the lane applies them: Q11.8 element positions, UQ1.10
  // weights, dead flags
  int element_position[ChannelsPerLane];
  int window[WINDOW_ENTRIES];
  bit dead_mask[MAX_CHANNELS];

  function automatic real element_x(input int channel_in_lane);
    return real'(element_position[channel_in_lane]) / 256.0;
  endfunction

  // Window index from the normalized element position u = (x_e - centre) * g
  function automatic int model_index(input real x_e, input int centre, input int mant,
                                     input int shift);
    real g = real'(mant) / (2.0 ** (11 + shift));
    real u = (x_e - real'(centre) / 256.0) * g;
    return int'($floor(32.0 * (u + 1.0)));
  endfunction

  // Distance in Q11.8 at which the index steps to target
  function automatic int edge_distance(input int target, input int mant, input int shift);
    real scale = (2.0 ** (14 + shift)) / real'(mant);
    return int'($ceil(real'(target - 32) * scale));
  endfunction

  // New settings: element positions through the pair loads, then the window
  // table and dead mask into the bank that the last firing did not use, then
  // the switch to that bank.
  task automatic new_context();
    int largest = int'(Cfg.channels) / 2 * 4095;
    for (int c = 0; c < ChannelsPerLane; c++) begin
      case ($urandom_range(3, 0))
        0: element_position[c] = largest;
        1: element_position[c] = -largest;
        default: element_position[c] = int'($urandom_range(2 * largest, 0)) - largest;
      endcase
    end
    for (int entry = 0; entry < WINDOW_ENTRIES; entry++) begin
      window[entry] = $urandom_range((1 << LANE_WEIGHT_W) - 1, 0);
    end
    window[0] = (1 << LANE_WEIGHT_W) - 1;
    window[WINDOW_ENTRIES-1] = 1;
    window[$urandom_range(WINDOW_ENTRIES - 2, 1)] = 0;
    for (int channel = 0; channel < MAX_CHANNELS; channel++) dead_mask[channel] = ($urandom_range(3, 0) == 0);

    // Loads of every pair slot, with loads for other lanes in between
    for (int slot = 0; slot < int'(pairs_per_lane(Cfg)); slot++) begin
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

  task automatic drive_pair(output pair_t pair);
    int  mant;
    int  shift;
    int  centre;
    int  distance;
    int  position;
    int  category;
    int  c;
    real x_e;
    category = $urandom_range(Categories - 1, 0);
    c = $urandom_range(ChannelsPerLane - 1, 0);
    mant = $urandom_range(4095, 2048);
    shift = (category == 4) ? $urandom_range(31, 14) : $urandom_range(3, 0);
    x_e = element_x(c);
    position = element_position[c];
    case (category)
      1: distance = edge_distance($urandom_range(1, 0) ? 0 : 64, mant, shift);
      2: distance = edge_distance($urandom_range(1, 0) ? 0 : 64, mant, shift) - 1;
      3: distance = $urandom_range(1, 0) ? $urandom_range(200000, 0) : -$urandom_range(200000, 0);
      default:
      distance = $urandom_range(2 * edge_distance(64, mant, shift), 0) -
          edge_distance(64, mant, shift);
    endcase
    centre = position - distance;
    if (centre > 524287) centre = 524287;
    if (centre < -524288) centre = -524288;

    pair_valid = ($urandom_range(9, 0) != 0);
    channel = ChannelW'(c);
    apod_bcast.centre = POS_W'(centre);
    apod_bcast.gain_mant = APOD_GAIN_MANT_W'(mant);
    apod_bcast.gain_shift = APOD_GAIN_SHIFT_W'(shift);

    pair.valid = pair_valid;
    pair.category = category;
    pair.index = model_index(x_e, centre, mant, shift);
    pair.weight = 0;
    if (pair.valid && pair.index >= 0 && pair.index < int'(WINDOW_ENTRIES)) begin
      if (dead_mask[Lane*ChannelsPerLane+c]) dead_in_window++;
      else pair.weight = window[pair.index];
      largest_weight_hits += int'(pair.weight == (1 << LANE_WEIGHT_W) - 1);
    end
    pair.ok = ($urandom_range(7, 0) != 0);
    if (!pair.ok) pair.sample = 0;
    else if ($urandom_range(9, 0) == 0) pair.sample = $urandom_range(1, 0) ? 65535 : -65536;
    else if ($urandom_range(9, 0) == 0) pair.sample = $urandom_range(1, 0) ? 40960 : -40960;
    else pair.sample = longint'($urandom_range(81920, 0)) - 40960;
    if (pair.valid) begin
      category_count[category]++;
      if (index_hits.exists(pair.index)) index_hits[pair.index]++;
      else index_hits[pair.index] = 1;
    end
  endtask

  task automatic check_pair(input pair_t pair);
    longint expected_out;
    bit expected_error;
    // Weighted sample rounded half up to four fraction bits
    expected_out = longint'($floor(real'(pair.sample) * real'(pair.weight) / 1024.0 + 0.5));
    extreme_sample_hits += int'(pair.weight == (1 << LANE_WEIGHT_W) - 1 &&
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
  endtask

  initial begin
    pair_t pair;
    pair_t in_flight[$];
    int unused_seed;
    unused_seed = $urandom(Seed);
    done_o = 1'b0;
    errors_o = 0;
    checks_o = 0;
    dead_in_window = 0;
    largest_weight_hits = 0;
    extreme_sample_hits = 0;
    lane_ctx = '0;
    delay_load = '0;
    rst_n = 1'b0;
    pair_valid = 1'b0;
    channel = '0;
    apod_bcast = '0;
    sample = '0;
    sample_ok = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int segment = 0; segment < Segments; segment++) begin
      new_context();
      for (int n = 0; n < PairsPerSegment + SampleDelay + 2; n++) begin
        // New pair in, sample of an older pair in, result of an older one out
        if (n < PairsPerSegment) begin
          drive_pair(pair);
        end else begin
          pair = '{valid: 0, index: 0, weight: 0, sample : 0, ok: 0, category: 0};
          pair_valid = 1'b0;
        end
        in_flight.push_back(pair);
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
    end

    // Both sides of both aperture edges, and every kind of pair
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
    if (dead_in_window == 0 || largest_weight_hits == 0 || extreme_sample_hits == 0) begin
      $display("apodization %0d/%0d lane %0d: a dead element or the largest product was missed",
               Cfg.channels, Cfg.beams, Lane);
      errors_o++;
    end else begin
      $display(
          "apodization %0d/%0d lane %0d: %0d pairs checked, %0d errors, edges hit %0d %0d %0d %0d, dead %0d",
          Cfg.channels, Cfg.beams, Lane, checks_o, errors_o, index_hits[-1], index_hits[0],
          index_hits[63], index_hits[64], dead_in_window);
    end
    done_o = 1'b1;
  end

endmodule
