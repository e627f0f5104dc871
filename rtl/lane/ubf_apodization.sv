// Window index, weight lookup and weight multiply of one lane.
//
// The window index of a pair is formed from the registered element position
// and the broadcast aperture terms while the delay engine and the sample buffer
// are still busy with the same pair, then waits in a short delay line. It reads
// the lane's copy of the window table, which the firing context streams into a
// small register file, and the weighted sample leaves two cycles after the
// interpolated sample came in.
module ubf_apodization
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    // Cycles from the pair's broadcast to its interpolated sample
    parameter int unsigned SampleDelay = 13,
    localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg),
    localparam int unsigned ChannelW = clog2_min1(ChannelsPerLane),
    localparam int unsigned SampleW = SAMPLE_W + 5
) (
    input  logic                                           clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                           rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       [lane_w(Cfg)-1:0] lane_index_i,
    // Only the window bank and the window stream are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_lane_ctx_t                                  lane_ctx_i,
    // Only the element positions of the lane's own pair loads are used here.
    input  ubf_delay_pkg::delay_load_t                     delay_load_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Pair broadcast
    input  logic                                           pair_valid_i,
    input  logic                       [   ChannelW-1:0] channel_i,
    input  ubf_apod_bcast_t                                apod_bcast_i,
    // Interpolated sample, SampleDelay cycles later
    input  logic signed                [    SampleW-1:0] sample_i,
    input  logic                                           sample_ok_i,
    // Weighted sample, two cycles after the sample
    output logic signed                [ LANE_OUT_W-1:0] lane_out_o,
    output logic                                           window_error_o
);

  localparam int unsigned DiffW = POS_W + 1;
  localparam int unsigned IndexSumW = DiffW + APOD_GAIN_MANT_W;
  localparam int unsigned IndexShift = 14;
  localparam int unsigned IndexDigits = APOD_GAIN_MANT_W / 2 + 1;
  localparam int unsigned IndexRowW = DiffW + 2;
  localparam int unsigned IndexRows = IndexDigits + 2;
  localparam int unsigned IndexHighW = IndexSumW - IndexShift;
  localparam int unsigned IndexLatency = 3;
  localparam int unsigned ReadCycle = SampleDelay - 2;
  localparam int unsigned IndexWait = ReadCycle - IndexLatency;
  localparam int unsigned WeightDigits = (LANE_WEIGHT_W + 2) / 2;
  localparam int unsigned WeightRowW = SampleW + 2;
  localparam int unsigned WeightRows = WeightDigits + 2;
  localparam int unsigned WeightSumW = SampleW + LANE_WEIGHT_W;
  localparam int unsigned WordSelectW = $clog2(WINDOW_WORD_WEIGHTS);
  localparam int unsigned RamAddrW = WINDOW_WORD_INDEX_W + 1;
  localparam int unsigned RamW = WINDOW_WORD_WEIGHTS * LANE_WEIGHT_W;
  localparam int unsigned MaskIndexW = $clog2(MAX_CHANNELS);
  localparam int unsigned BeamShift = $clog2(Cfg.beams);
  localparam int unsigned DeadSelectW = $clog2(WINDOW_DEAD_W);

  typedef logic [IndexSumW-1:0] index_row_t;
  typedef logic [WeightSumW-1:0] weight_row_t;
  typedef logic [IndexRows-1:0][IndexSumW-1:0] index_rows_t;
  typedef logic [WeightRows-1:0][WeightSumW-1:0] weight_rows_t;
  typedef struct packed {
    logic negative;
    logic twice;
    logic once;
  } digit_t;

  // Ripple-carry sum modulo 2^Width. The adders here have ample slack, and a
  // ripple chain takes far fewer cells than the flow's parallel-prefix adder.
  function automatic logic [IndexSumW-1:0] ripple(input logic [IndexSumW-1:0] a,
                                                  input logic [IndexSumW-1:0] b,
                                                  input logic carry_in);
    logic [IndexSumW-1:0] sum;
    logic carry;
    carry = carry_in;
    for (int i = 0; i < IndexSumW; i++) begin
      sum[i] = a[i] ^ b[i] ^ carry;
      carry  = (a[i] & b[i]) | (a[i] & carry) | (b[i] & carry);
    end
    return sum;
  endfunction

  // Radix-4 Booth digit of an unsigned multiplier from bits 2i + 1, 2i and 2i - 1
  function automatic digit_t booth_digit(input logic [2:0] bits);
    digit_t digit;
    digit.once = bits[1] ^ bits[0];
    digit.twice = (bits[2] && !bits[1] && !bits[0]) || (!bits[2] && bits[1] && bits[0]);
    digit.negative = bits[2] && !(bits[1] && bits[0]);
    return digit;
  endfunction

  // Three rows into two per level, until two are left
  function automatic logic [1:0][IndexSumW-1:0] index_carry_save(input index_rows_t inputs);
    index_rows_t level = inputs;
    int unsigned count = IndexRows;
    while (count > 2) begin
      index_rows_t next = '0;
      int unsigned groups = count / 3;
      for (int unsigned group = 0; group < groups; group++) begin
        index_row_t a = level[3*group];
        index_row_t b = level[3*group+1];
        index_row_t c = level[3*group+2];
        next[2*group] = a ^ b ^ c;
        next[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int unsigned rest = 0; rest < count % 3; rest++) begin
        next[2*groups+rest] = level[3*groups+rest];
      end
      level = next;
      count = 2 * groups + count % 3;
    end
    return {level[1], level[0]};
  endfunction

  function automatic logic [1:0][WeightSumW-1:0] weight_carry_save(input weight_rows_t inputs);
    weight_rows_t level = inputs;
    int unsigned count = WeightRows;
    while (count > 2) begin
      weight_rows_t next = '0;
      int unsigned groups = count / 3;
      for (int unsigned group = 0; group < groups; group++) begin
        weight_row_t a = level[3*group];
        weight_row_t b = level[3*group+1];
        weight_row_t c = level[3*group+2];
        next[2*group] = a ^ b ^ c;
        next[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end
      for (int unsigned rest = 0; rest < count % 3; rest++) begin
        next[2*groups+rest] = level[3*groups+rest];
      end
      level = next;
      count = 2 * groups + count % 3;
    end
    return {level[1], level[0]};
  endfunction

  if (SampleDelay < IndexLatency + 2) begin : g_delay_check
    $fatal(1, "ubf_apodization: SampleDelay must be at least %0d", IndexLatency + 2);
  end

  // ---------------------------------------------------------------------------
  // Element positions, loaded with the pair loads of the initialization
  // ---------------------------------------------------------------------------

  logic [ChannelsPerLane-1:0][POS_W-1:0] element_pos_q;
  logic load_here;

  assign load_here = delay_load_i.valid && 32'(delay_load_i.lane) == 32'(lane_index_i);

  always_ff @(posedge clk) begin
    for (int c = 0; c < ChannelsPerLane; c++) begin
      if (load_here && 32'(delay_load_i.slot >> BeamShift) == c) begin
        element_pos_q[c] <= delay_load_i.element_pos;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window table and dead flags, two copies selected by the firing context
  // ---------------------------------------------------------------------------

  ubf_window_load_t load;
  logic [1:0][ChannelsPerLane-1:0] dead_q;

  assign load = lane_ctx_i.window_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dead_q <= '0;
    end else if (load.valid) begin
      for (int c = 0; c < ChannelsPerLane; c++) begin
        automatic logic [MaskIndexW-1:0] element = MaskIndexW'(32'(lane_index_i) * ChannelsPerLane + c);
        if (element[MaskIndexW-1:DeadSelectW] == load.word) begin
          dead_q[load.bank][c] <= load.dead[element[DeadSelectW-1:0]];
        end
      end
    end
  end

  logic read_enable;
  logic [RamAddrW-1:0] read_address;
  logic [RamW-1:0] read_word;

  ubf_ram_1r1w #(
      .Depth(2 * WINDOW_WORDS),
      .Width(RamW)
  ) u_window (
      .clk    (clk),
      .we_i   (load.valid),
      .waddr_i({load.bank, load.word}),
      .wdata_i(load.weight),
      .wmask_i('1),
      .re_i   (read_enable),
      .raddr_i(read_address),
      .rdata_o(read_word)
  );

  // ---------------------------------------------------------------------------
  // Window index
  // ---------------------------------------------------------------------------

  logic [IndexLatency-2:0] index_live_q;
  logic signed [DiffW-1:0] diff_q;
  logic [APOD_GAIN_MANT_W-1:0] mant_q;
  logic [1:0][APOD_GAIN_SHIFT_W-1:0] shift_q;
  logic in_window;
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_live_q <= '0;
      live_q <= 1'b0;
    end else begin
      index_live_q <= {
        index_live_q[IndexLatency-3:0], pair_valid_i && !dead_q[lane_ctx_i.window_bank][channel_i]
      };
      live_q <= index_live_q[IndexLatency-2] && in_window;
    end
  end

  // Element distance from the aperture centre
  always_ff @(posedge clk) begin
    diff_q <= DiffW'(ripple(IndexSumW'($signed(element_pos_q[channel_i])),
                             ~IndexSumW'($signed(apod_bcast_i.centre)), 1'b1));
    mant_q  <= apod_bcast_i.gain_mant;
    shift_q <= {shift_q[0], apod_bcast_i.gain_shift};
  end

  // Distance times gain in carry-save form, one row per Booth digit of the
  // gain. A digit row is the signed multiple of the distance, complemented for
  // a negative digit and with its sign bit inverted. The negative digits add
  // their missing ones in a row of their own, and a constant row takes the
  // inverted sign bits back out.
  localparam index_row_t IndexConstant = index_row_t'(
      -(((64'd1 << (2 * IndexDigits)) - 64'd1) / 64'd3 << (IndexRowW - 1))
  );

  logic [APOD_GAIN_MANT_W+2:0] mant_bits;
  index_rows_t index_rows;

  assign mant_bits = {2'b00, mant_q, 1'b0};

  always_comb begin
    index_row_t negative_row;
    digit_t code;
    logic [IndexRowW-1:0] multiple;
    negative_row = '0;
    for (int digit = 0; digit < IndexDigits; digit++) begin
      code = booth_digit(mant_bits[2*digit+:3]);
      multiple = ({IndexRowW{code.once}} & IndexRowW'(diff_q)) |
          ({IndexRowW{code.twice}} & (IndexRowW'(diff_q) << 1));
      multiple = multiple ^ {IndexRowW{code.negative}};
      multiple[IndexRowW-1] = !multiple[IndexRowW-1];
      index_rows[digit] = index_row_t'(multiple) << (2 * digit);
      negative_row[2*digit] = code.negative;
    end
    index_rows[IndexDigits] = negative_row;
    index_rows[IndexDigits+1] = IndexConstant;
  end

  // The bits below 2^14 are never part of the index, so only their carry is kept
  index_row_t index_sum;
  index_row_t index_carry;
  logic [IndexShift:0] index_low;
  logic [IndexHighW-1:0] index_sum_q;
  logic [IndexHighW-1:0] index_carry_q;
  logic index_low_carry_q;

  assign {index_carry, index_sum} = index_carry_save(index_rows);
  assign index_low = (IndexShift + 1)'(index_sum[IndexShift-1:0]) +
      (IndexShift + 1)'(index_carry[IndexShift-1:0]);

  always_ff @(posedge clk) begin
    index_sum_q <= index_sum[IndexSumW-1:IndexShift];
    index_carry_q <= index_carry[IndexSumW-1:IndexShift];
    index_low_carry_q <= index_low[IndexShift];
  end

  // Scale to window units, 32 entries per half-width. The floor is the
  // arithmetic shift of the exact product.
  logic [IndexHighW-1:0] product;
  logic [IndexHighW-1:0] scaled;
  logic [WINDOW_INDEX_W-1:0] index_q;

  assign product = IndexHighW'(ripple(IndexSumW'(index_sum_q), IndexSumW'(index_carry_q),
                                      index_low_carry_q));
  assign scaled = $signed(product) >>> shift_q[1];
  assign in_window = &scaled[IndexHighW-1:WINDOW_INDEX_W-1] ||
      ~|scaled[IndexHighW-1:WINDOW_INDEX_W-1];

  always_ff @(posedge clk) begin
    index_q <= {~scaled[WINDOW_INDEX_W-1], scaled[WINDOW_INDEX_W-2:0]};
  end

  // ---------------------------------------------------------------------------
  // Wait for the sample, then read the window
  // ---------------------------------------------------------------------------

  logic wait_live;
  logic [WINDOW_INDEX_W-1:0] wait_index;

  if (IndexWait == 0) begin : g_no_wait
    assign wait_live  = live_q;
    assign wait_index = index_q;
  end else begin : g_wait
    logic [IndexWait-1:0] live_wait_q;
    logic [IndexWait-1:0][WINDOW_INDEX_W-1:0] index_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_wait_q <= '0;
      end else begin
        live_wait_q[0] <= live_q;
        for (int stage = 1; stage < IndexWait; stage++) live_wait_q[stage] <= live_wait_q[stage-1];
      end
    end

    always_ff @(posedge clk) begin
      index_wait_q[0] <= index_q;
      for (int stage = 1; stage < IndexWait; stage++) begin
        index_wait_q[stage] <= index_wait_q[stage-1];
      end
    end

    assign wait_live  = live_wait_q[IndexWait-1];
    assign wait_index = index_wait_q[IndexWait-1];
  end

  assign read_enable = wait_live;
  assign read_address = {lane_ctx_i.window_bank, wait_index[WINDOW_INDEX_W-1:WordSelectW]};

  // Pairs outside the aperture, on a dead element or without a pair get weight zero
  logic read_live_q;
  logic [WordSelectW-1:0] read_select_q;
  logic [LANE_WEIGHT_W-1:0] weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_live_q <= 1'b0;
      weight_q <= '0;
    end else begin
      read_live_q <= wait_live;
      weight_q <= read_live_q ? read_word[32'(read_select_q)*LANE_WEIGHT_W+:LANE_WEIGHT_W] : '0;
    end
  end

  always_ff @(posedge clk) begin
    read_select_q <= wait_index[WordSelectW-1:0];
  end

  // ---------------------------------------------------------------------------
  // Weight multiply, in carry-save form, then the sum rounded half up
  // ---------------------------------------------------------------------------

  // Same scheme as the index, with half an output LSB in the constant row
  localparam weight_row_t WeightConstant = weight_row_t'(
      (64'd1 << (LANE_WEIGHT_FRAC - 1)) -
      (((64'd1 << (2 * WeightDigits)) - 64'd1) / 64'd3 << (WeightRowW - 1))
  );

  logic [2*WeightDigits:0] weight_bits;
  weight_rows_t weight_rows;

  assign weight_bits = {(2 * WeightDigits - LANE_WEIGHT_W)'(0), weight_q, 1'b0};

  always_comb begin
    weight_row_t negative_row;
    digit_t code;
    logic [WeightRowW-1:0] multiple;
    negative_row = '0;
    for (int digit = 0; digit < WeightDigits; digit++) begin
      code = booth_digit(weight_bits[2*digit+:3]);
      multiple = ({WeightRowW{code.once}} & WeightRowW'(sample_i)) |
          ({WeightRowW{code.twice}} & (WeightRowW'(sample_i) << 1));
      multiple = multiple ^ {WeightRowW{code.negative}};
      multiple[WeightRowW-1] = !multiple[WeightRowW-1];
      weight_rows[digit] = weight_row_t'(multiple) << (2 * digit);
      negative_row[2*digit] = code.negative;
    end
    weight_rows[WeightDigits] = negative_row;
    weight_rows[WeightDigits+1] = WeightConstant;
  end

  // The bits below the output only carry into it
  weight_row_t weight_sum;
  weight_row_t weight_carry;
  logic [LANE_WEIGHT_FRAC:0] weight_low;
  logic [LANE_OUT_W-1:0] weight_sum_q;
  logic [LANE_OUT_W-1:0] weight_carry_q;
  logic weight_low_carry_q;

  assign {weight_carry, weight_sum} = weight_carry_save(weight_rows);
  assign weight_low = (LANE_WEIGHT_FRAC + 1)'(weight_sum[LANE_WEIGHT_FRAC-1:0]) +
      (LANE_WEIGHT_FRAC + 1)'(weight_carry[LANE_WEIGHT_FRAC-1:0]);

  always_ff @(posedge clk) begin
    weight_sum_q <= weight_sum[WeightSumW-1:LANE_WEIGHT_FRAC];
    weight_carry_q <= weight_carry[WeightSumW-1:LANE_WEIGHT_FRAC];
    weight_low_carry_q <= weight_low[LANE_WEIGHT_FRAC];
  end

  logic window_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_error_q <= 1'b0;
      window_error_o <= 1'b0;
    end else begin
      window_error_q <= !sample_ok_i && weight_q != '0;
      window_error_o <= window_error_q;
    end
  end

  // A slot without a pair has weight zero, so it leaves as zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_out_o <= '0;
    end else begin
      lane_out_o <= LANE_OUT_W'(ripple(IndexSumW'(weight_sum_q), IndexSumW'(weight_carry_q),
                                        weight_low_carry_q));
    end
  end

`ifndef SYNTHESIS
  no_error_without_weight :
  assert property (@(posedge clk) disable iff (!rst_n) window_error_o |-> lane_out_o == '0);

  gain_is_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid_i |-> apod_bcast_i.gain_mant[APOD_GAIN_MANT_W-1]);
`endif

endmodule
