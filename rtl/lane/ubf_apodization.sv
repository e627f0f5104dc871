// Window index, weight lookup and weight multiply of one lane.
//
// Once per period a serial Booth multiplier forms x_e * gain_mant for each
// channel of the lane. The beam geometry sends centre * gain_mant of every slot
// APOD_INDEX_DELAY cycles after its tag, so a pair only subtracts, shifts and
// takes the window index by sign and magnitude. The index waits for the
// interpolated sample, reads the lane's copy of the window table, and the
// weighted sample leaves two cycles after the sample came in.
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
    // Slot of this cycle's tag, and the pair of the tag APOD_INDEX_DELAY - 1 cycles earlier
    input  logic                       [     SLOT_W-1:0] slot_i,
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

  localparam int unsigned ProductW = APOD_PRODUCT_W;
  localparam int unsigned DiffW = ProductW + 1;
  localparam int unsigned IndexShift = 14;
  localparam int unsigned HighW = DiffW - IndexShift;
  localparam int unsigned MagnitudeW = WINDOW_INDEX_W - 1;
  localparam int unsigned IndexDelay = APOD_INDEX_DELAY;
  localparam int unsigned ReadCycle = SampleDelay - 2;
  localparam int unsigned IndexWait = ReadCycle - IndexDelay - 2;
  localparam int unsigned MantDigits = APOD_GAIN_MANT_W / 2 + 1;
  // One Booth digit per cycle where the channels of a lane leave time for it
  localparam int unsigned DigitsPerCycle =
      (ChannelsPerLane * MantDigits <= (ChannelsPerLane - 1) * Cfg.beams + IndexDelay - 1) ? 1 : 2;
  localparam int unsigned ProductCycles = (MantDigits + DigitsPerCycle - 1) / DigitsPerCycle;
  localparam int unsigned ProductCountW = clog2_min1(ProductCycles);
  localparam int unsigned MantBitsW = 2 * DigitsPerCycle * ProductCycles + 1;
  localparam int unsigned AccW = POS_W + 2 * DigitsPerCycle + 1;
  localparam int unsigned DroppedW = 2 * DigitsPerCycle * (ProductCycles - 1);
  localparam int unsigned WeightDigits = (LANE_WEIGHT_W + 2) / 2;
  localparam int unsigned WeightRowW = SampleW + 1;
  localparam int unsigned WeightRows = WeightDigits + 1;
  localparam int unsigned WeightSumW = SampleW + LANE_WEIGHT_W;
  localparam int unsigned WordSelectW = $clog2(WINDOW_WORD_WEIGHTS);
  localparam int unsigned RamAddrW = WINDOW_WORD_INDEX_W + 1;
  localparam int unsigned RamW = WINDOW_WORD_WEIGHTS * LANE_WEIGHT_W;
  localparam int unsigned MaskIndexW = $clog2(MAX_CHANNELS);
  localparam int unsigned BeamShift = $clog2(Cfg.beams);
  localparam int unsigned DeadSelectW = $clog2(WINDOW_DEAD_W);

  typedef logic [WeightSumW-1:0] weight_row_t;
  typedef logic [WeightRows-1:0][WeightSumW-1:0] weight_rows_t;
  typedef struct packed {
    logic negative;
    logic twice;
    logic once;
  } digit_t;

  // Radix-4 Booth digit of an unsigned multiplier from bits 2i + 1, 2i and 2i - 1
  function automatic digit_t booth_digit(input logic [2:0] bits);
    digit_t digit;
    digit.once = bits[1] ^ bits[0];
    digit.twice = (bits[2] && !bits[1] && !bits[0]) || (!bits[2] && bits[1] && bits[0]);
    digit.negative = bits[2] && !(bits[1] && bits[0]);
    return digit;
  endfunction

  if (ReadCycle < IndexDelay + 2) begin : g_delay_check
    $fatal(1, "ubf_apodization: SampleDelay must be at least %0d", IndexDelay + 4);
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

  // The dead flags are firing settings like the window table, so a reset keeps them
  always_ff @(posedge clk) begin
    if (load.valid) begin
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
  // Element products x_e * gain_mant, one channel after the other from slot 0
  // ---------------------------------------------------------------------------

  // Product c runs for ProductCycles cycles from cycle ProductStart + c * ProductSpacing
  // after the tag of slot 0. Where a channel's pairs leave time for it, the
  // products are spaced a channel block apart and each one is finished just
  // before its channel's first pair, so that one held product serves the lane.
  // Otherwise they run back to back from slot 0 into a register per channel.
  localparam bit HeldProduct = ProductCycles < Cfg.beams && ProductCycles < IndexDelay &&
      (ChannelsPerLane - 1) * Cfg.beams + IndexDelay <= SLOTS;
  localparam int unsigned ProductSpacing = HeldProduct ? Cfg.beams : ProductCycles;
  localparam int unsigned ProductStart = HeldProduct ? IndexDelay - 1 - ProductCycles : 0;
  localparam int unsigned SpacingW = clog2_min1(ProductSpacing);

  if ((1 << SpacingW) != ProductSpacing) begin : g_spacing_check
    $fatal(1, "ubf_apodization: element products must be a power of two cycles apart");
  end

  // The slot advances by one every cycle, so the slot of this cycle's tag is
  // known a cycle ahead and the schedule runs from a register.
  logic [SLOT_W-1:0] phase_q;
  logic [SLOT_W:0] product_offset;
  logic [ChannelW-1:0] product_channel;
  logic [ProductCountW-1:0] product_count;
  logic product_active;
  logic product_last;

  assign product_offset = {1'b0, phase_q} - (SLOT_W + 1)'(ProductStart);
  assign product_channel = ChannelW'(product_offset >> SpacingW);
  assign product_count = ProductCountW'(product_offset[SpacingW-1:0]);
  assign product_active = !product_offset[SLOT_W] &&
      32'(product_offset) < ChannelsPerLane * ProductSpacing &&
      32'(product_offset[SpacingW-1:0]) < ProductCycles;
  assign product_last = product_active && product_count == ProductCountW'(ProductCycles - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= slot_i + 1'b1;
    end
  end

  // Booth digits of gain_mant, least significant first. The running sum keeps
  // its high part, and the bits that drop out at the bottom collect in dropped_q.
  logic [MantBitsW-1:0] mant_bits;
  logic signed [AccW-1:0] acc_q;
  logic [DroppedW-1:0] dropped_q;
  logic signed [AccW-1:0] acc_in;
  logic signed [AccW-1:0] acc_sum;
  logic signed [POS_W-1:0] multiplicand;

  assign mant_bits = MantBitsW'({apod_bcast_i.gain_mant, 1'b0});
  assign acc_in = (product_count == '0) ? '0 : acc_q;
  assign multiplicand = element_pos_q[product_channel];

  // The carry-in of a negative digit rides below the LSB of a one-bit wider add
  if (DigitsPerCycle == 1) begin : g_one_digit
    digit_t code;
    logic [AccW-1:0] multiple;
    // Bit 0 only passes the carry-in.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [AccW:0] wide_sum;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      code = booth_digit(mant_bits[2*product_count+:3]);
      multiple = ({AccW{code.once}} & AccW'(multiplicand)) |
          ({AccW{code.twice}} & (AccW'(multiplicand) << 1));
      wide_sum = {acc_in, 1'b1} + {multiple ^ {AccW{code.negative}}, code.negative};
      acc_sum = wide_sum[AccW:1];
    end
  end else begin : g_digits
    // One row per digit, complemented for a negative digit, whose missing
    // ones go into a row of their own
    logic [1:0][ADDER_W-1:0] reduced;
    ubf_adder_rows_t rows;

    always_comb begin
      rows = '0;
      rows[0] = ADDER_W'(signed'(acc_in));
      for (int digit = 0; digit < DigitsPerCycle; digit++) begin
        digit_t code;
        logic [AccW-1:0] multiple;
        code = booth_digit(mant_bits[2*(DigitsPerCycle*product_count+digit)+:3]);
        multiple = ({AccW{code.once}} & AccW'(multiplicand)) |
            ({AccW{code.twice}} & (AccW'(multiplicand) << 1));
        rows[digit+1] = ADDER_W'(signed'(multiple ^ {AccW{code.negative}})) << (2 * digit);
        rows[DigitsPerCycle+1][2*digit] = code.negative;
      end
    end

    assign reduced = ubf_carry_save(rows, DigitsPerCycle + 2);
    assign acc_sum = AccW'(reduced[0] + reduced[1]);
  end

  // The running sum steps in every cycle, and only the finished products are kept
  always_ff @(posedge clk) begin
    acc_q <= acc_sum >>> (2 * DigitsPerCycle);
    dropped_q <= {acc_sum[2*DigitsPerCycle-1:0], dropped_q[DroppedW-1:2*DigitsPerCycle]};
  end

  // The low part of a product is read a cycle before its high part, by the
  // pair on the channel input and by the same pair a cycle later.
  localparam int unsigned LowW = APOD_PRODUCT_LOW_W;

  logic [LowW-1:0] early_gain_n;
  logic [ProductW-LowW-1:0] pair_gain_n;

  if (HeldProduct) begin : g_held_product
    // The low half is taken from the last step, and the high half a cycle
    // later from the running sum, which then still holds the product shifted
    // by one step.
    localparam int unsigned HighFrom = LowW - 2 * DigitsPerCycle;
    logic [LowW-1:0] held_low_n_q;
    logic [ProductW-LowW-1:0] held_high_n_q;
    logic high_due_q;
    // Only the top of the shifted product is copied.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [AccW+DroppedW-1:0] shifted_product;
    /* verilator lint_on UNUSEDSIGNAL */

    assign shifted_product = {acc_q, dropped_q};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        high_due_q <= 1'b0;
      end else begin
        high_due_q <= product_last;
      end
    end

    always_ff @(posedge clk) begin
      if (product_last) held_low_n_q <= ~LowW'({acc_sum, dropped_q});
      if (high_due_q) held_high_n_q <= ~shifted_product[HighFrom+:ProductW-LowW];
    end

    assign early_gain_n = held_low_n_q;
    assign pair_gain_n  = held_high_n_q;
  end else begin : g_channel_products
    logic [ChannelsPerLane-1:0][ProductW-1:0] element_gain_q;
    logic [ChannelW-1:0] pair_channel_q;

    always_ff @(posedge clk) begin
      pair_channel_q <= channel_i;
    end

    // Every product must be ready for the first pair of its channel, and must
    // not replace the previous step's product before that step's last pair of
    // the channel has used it.
    if (ProductCycles > IndexDelay - 1 ||
        ChannelsPerLane * ProductCycles > (ChannelsPerLane - 1) * Cfg.beams + IndexDelay - 1 ||
        int'(ChannelsPerLane * ProductCycles) + int'(SLOTS) <
        int'(ChannelsPerLane * Cfg.beams + IndexDelay)) begin : g_product_check
      $fatal(1, "ubf_apodization: element products do not fit the slot order");
    end

    always_ff @(posedge clk) begin
      for (int c = 0; c < ChannelsPerLane; c++) begin
        if (product_last && 32'(product_channel) == c) begin
          element_gain_q[c] <= ProductW'({acc_sum, dropped_q});
        end
      end
    end

    assign early_gain_n = ~element_gain_q[channel_i][LowW-1:0];
    assign pair_gain_n  = ~element_gain_q[pair_channel_q][ProductW-1:LowW];
  end

  // ---------------------------------------------------------------------------
  // Window index
  // ---------------------------------------------------------------------------

  // The pair arrives with the low part of its centre product
  logic pair_live;
  logic pair_live_q;

  assign pair_live = pair_valid_i && !dead_q[lane_ctx_i.window_bank][channel_i];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_live_q <= 1'b0;
    end else begin
      pair_live_q <= pair_live;
    end
  end

  // v = (x_e - centre) * gain_mant, in two ripple adds a cycle apart. The low
  // bits below 2^14 are never part of the index, so only whether they are all
  // zero is kept.
  //
  // The product registers hold the complement of x_e * gain_mant, and the adds
  // take it with the centre product as it comes, which gives the complement of
  // the difference and of every carry. The adder cells of the library drive
  // inverted outputs, so the chain needs no inverter on the sum bits or on the
  // broadcast inputs. The inverter must not sit between a register and the
  // chain either, because the adder extraction then takes the register as its
  // input and puts the inverters back on the other operands.
  localparam int unsigned HighSumW = ProductW - LowW + 1;

  // Only the carry and the top bits of the low sum are used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LowW:0] low_sum_n;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HighSumW-1:0] high_sum_n;
  logic low_carry_n_q;
  logic low_zero_q;
  logic [LowW-IndexShift-1:0] low_top_q;
  logic diff_live_q;
  logic [HighW-1:0] diff_high_q;
  logic diff_low_zero_q;
  logic [APOD_GAIN_SHIFT_W-1:0] shift_q;

  assign low_sum_n = (LowW + 1)'(ubf_ripple(ADDER_W'(early_gain_n),
                                             ADDER_W'(apod_bcast_i.centre_gain_low), 1'b0));
  assign high_sum_n = HighSumW'(ubf_ripple(ADDER_W'(signed'(pair_gain_n)),
                                           ADDER_W'(signed'(apod_bcast_i.centre_gain_high)),
                                           low_carry_n_q));

  always_ff @(posedge clk) begin
    low_carry_n_q <= low_sum_n[LowW];
    low_top_q <= ~low_sum_n[LowW-1:IndexShift];
    low_zero_q <= early_gain_n[IndexShift-1:0] == ~apod_bcast_i.centre_gain_low[IndexShift-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_live_q <= 1'b0;
    end else begin
      diff_live_q <= pair_live_q;
    end
  end

  always_ff @(posedge clk) begin
    diff_high_q <= {~high_sum_n, low_top_q};
    diff_low_zero_q <= low_zero_q;
    shift_q <= apod_bcast_i.gain_shift;
  end

  // Index by sign and magnitude. With a = floor(v / 2^s), the magnitude
  // floor(|v| / 2^s) is a for v >= 0 and ~a, plus one when v is a multiple of
  // 2^s, for v < 0.
  logic [HighW-1:0] scaled;
  logic [HighW-1:0] below_mask;
  logic negative;
  logic exact;
  logic [HighW-1:0] folded;
  logic round_up;
  logic [MagnitudeW-1:0] magnitude;
  logic in_window;
  logic [WINDOW_INDEX_W-1:0] index_q;
  logic live_q;

  assign scaled = $signed(diff_high_q) >>> shift_q;
  assign below_mask = ~({HighW{1'b1}} << shift_q);
  assign negative = diff_high_q[HighW-1];
  assign exact = diff_low_zero_q && (diff_high_q & below_mask) == '0;
  assign folded = scaled ^ {HighW{negative}};
  assign round_up = negative && exact;
  assign magnitude = folded[MagnitudeW-1:0] + MagnitudeW'(round_up);
  assign in_window = folded[HighW-1:MagnitudeW] == '0 && !(round_up && &folded[MagnitudeW-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= diff_live_q && in_window;
    end
  end

  always_ff @(posedge clk) begin
    index_q <= negative ? {1'b0, ~magnitude} : {1'b1, magnitude};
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

  // One row per Booth digit of the weight. A row is the signed multiple of the
  // sample, complemented for a negative digit and with its sign bit inverted.
  // Twice the sample and its complement fit in one bit more than the sample,
  // because the complement is one short of the negated multiple.
  // The missing one of a negative digit goes into the free low bits of the
  // next row, and the top digit is never negative because the weight is
  // unsigned. A constant row takes the inverted sign bits back out and adds
  // half an output LSB.
  localparam weight_row_t WeightConstant = weight_row_t'(
      (64'd1 << (LANE_WEIGHT_FRAC - 1)) -
      (((64'd1 << (2 * WeightDigits)) - 64'd1) / 64'd3 << (WeightRowW - 1))
  );

  logic [2*WeightDigits:0] weight_bits;
  weight_rows_t weight_rows;

  // Taps outside the ring come out of the sample buffer undefined, and the
  // weight of their pair is forced to zero here.
  assign weight_bits = {(2 * WeightDigits - LANE_WEIGHT_W)'(0), sample_ok_i ? weight_q : '0, 1'b0};

  always_comb begin
    digit_t code;
    logic [WeightDigits-1:0] negative_digit;
    logic [WeightRowW-1:0] multiple;
    for (int digit = 0; digit < WeightDigits; digit++) begin
      code = booth_digit(weight_bits[2*digit+:3]);
      multiple = ({WeightRowW{code.once}} & WeightRowW'(sample_i)) |
          ({WeightRowW{code.twice}} & (WeightRowW'(sample_i) << 1));
      multiple = multiple ^ {WeightRowW{code.negative}};
      multiple[WeightRowW-1] = !multiple[WeightRowW-1];
      weight_rows[digit] = weight_row_t'(multiple) << (2 * digit);
      negative_digit[digit] = code.negative;
    end
    for (int digit = 1; digit < WeightDigits; digit++) begin
      weight_rows[digit][2*digit-2] = negative_digit[digit-1];
    end
    weight_rows[WeightDigits] = WeightConstant;
  end

  // The bits below the output only carry into it. The two rows are held in
  // complement, for the same reason as the difference above, and the ripple
  // add of the complements gives the complement of the weighted sum.
  weight_row_t weight_sum;
  weight_row_t weight_carry;
  // Only the carry of the low sum is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ADDER_W-1:0] weight_low_n;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LANE_OUT_W-1:0] weight_sum_n_q;
  logic [LANE_OUT_W-1:0] weight_carry_n_q;
  logic weight_low_carry_n_q;

  logic [1:0][ADDER_W-1:0] weight_reduced;
  ubf_adder_rows_t weight_inputs;

  always_comb begin
    weight_inputs = '0;
    for (int row = 0; row < WeightRows; row++) weight_inputs[row] = ADDER_W'(weight_rows[row]);
  end

  assign weight_reduced = ubf_carry_save(weight_inputs, WeightRows);
  assign weight_sum = WeightSumW'(weight_reduced[0]);
  assign weight_carry = WeightSumW'(weight_reduced[1]);
  assign weight_low_n = ubf_ripple(
      ADDER_W'(LANE_WEIGHT_FRAC'(~weight_sum[LANE_WEIGHT_FRAC-1:0])),
      ADDER_W'(LANE_WEIGHT_FRAC'(~weight_carry[LANE_WEIGHT_FRAC-1:0])),
      1'b1
  );

  always_ff @(posedge clk) begin
    weight_sum_n_q <= ~weight_sum[WeightSumW-1:LANE_WEIGHT_FRAC];
    weight_carry_n_q <= ~weight_carry[WeightSumW-1:LANE_WEIGHT_FRAC];
    weight_low_carry_n_q <= weight_low_n[LANE_WEIGHT_FRAC];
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

  logic [LANE_OUT_W-1:0] lane_sum;

  assign lane_sum = ~LANE_OUT_W'(ubf_ripple(ADDER_W'(weight_sum_n_q), ADDER_W'(weight_carry_n_q),
                                            weight_low_carry_n_q));

  // A slot without a pair has weight zero, so it leaves as zero
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_out_o <= '0;
    end else begin
      lane_out_o <= lane_sum;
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
