// Per-slot beam terms for the delay engines and the apodization.
//
// In the period of step 0 one shared multiplier forms the firing constants,
// and every later step only adds. The per-beam update term of the delay
// engines is kept exact at 2^-56 and rounded once per broadcast, and the
// transmit term is sent again, delayed, for each stage of the engines' search. Each step
// period also runs one reciprocal of the aperture half-width on a shift-subtract
// divider. The values of the step issued in period p are broadcast slot by slot
// from time slot 8 of period p + 1, with the per-beam offsets added as the slots
// walk through the beams.
module ubf_beam_geometry
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // The slot counter, the step fields and the geometry of the context are used,
    // the rest of these structs belongs to other units.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_time_t                   time_i,
    input  ubf_step_t                   step_i,
    input  ubf_geometry_ctx_t           geometry_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubf_delay_pkg::delay_bcast_t delay_bcast_o,
    output ubf_apod_bcast_t             apod_bcast_o,
    output ubf_slot_tag_t               slot_tag_o
);

  import ubf_delay_pkg::*;

  localparam int unsigned KW = RANGE_STEP_W + 1;  // range step as a signed operand
  localparam int unsigned KSinW = KW + SIN_W;
  localparam int unsigned KSlopeW = KW + APERTURE_SLOPE_W + 1;
  localparam int unsigned DepthW = DEPTH_W + 1;
  localparam int unsigned CentreW = KSinW + DepthW + 1;  // n * k * S plus the rounding half
  localparam int unsigned ApertureW = KSlopeW + DepthW;
  localparam int unsigned WideCentreW = POS_W + 6;
  localparam int unsigned HalfWidthW = 20;  // UQ16.4 samples
  localparam int unsigned ShiftW = 4;
  localparam int unsigned DivideSteps = APOD_GAIN_MANT_W - 1;

  // Update term in 2^-56, kept modulo 2^(BEAM_TERM_W + 32); the low 32 bits only carry
  localparam int unsigned TermFrac = 56;
  localparam int unsigned TermLowW = TermFrac - BEAM_TERM_FRAC;
  localparam int unsigned TermW = TermLowW + BEAM_TERM_W;

  localparam int unsigned MulAW = TX_T1_W + 1;
  localparam int unsigned MulBW = 21;
  localparam int unsigned MulPW = MulAW + MulBW;
  localparam int unsigned SplitW = 17;

  // The products of a new lane context settle by slot 4 of the next period.
  // Step values advance in slot 8 of the period after a step, after both copies.
  localparam int unsigned SetupCycles = 20;
  localparam int unsigned AdvanceSlot = 8;
  localparam int unsigned LaunchSlot = 11;
  localparam int unsigned DelayCopySlot = BCAST_SLOT_OFFSET - 2;
  localparam logic [HalfWidthW-1:0] MinHalfWidth = HalfWidthW'(16);

  typedef logic [SLOTS-1:0][2:0] beam_table_t;

  function automatic beam_table_t beam_table();
    beam_table_t table_value;
    for (int index = 0; index < SLOTS; index++) table_value[index] = 3'(slot_beam(Cfg, index));
    return table_value;
  endfunction

  localparam beam_table_t BeamOfSlot = beam_table();

  logic running;
  logic [SLOT_W-1:0] slot;
  logic step_period;

  assign running = time_i.running;
  assign slot = time_i.slot;
  assign step_period = running && step_i.step;

  // ---------------------------------------------------------------------------
  // Firing constants, one product per cycle from slot 0 of step 0
  // ---------------------------------------------------------------------------

  logic setup_q;
  logic [4:0] setup_count_q;
  logic [4:0] result_cycle_q;
  logic setup_start;

  assign setup_start = step_period && step_i.first && slot == '0;

  // The result index trails the count by three and has its own register, so
  // the decode that steers a product does not follow a subtraction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= 1'b0;
      setup_count_q <= '0;
      result_cycle_q <= 5'd29;
    end else if (setup_start) begin
      setup_q <= 1'b1;
      setup_count_q <= 5'd1;
      result_cycle_q <= 5'd30;
    end else if (setup_q) begin
      setup_count_q <= setup_count_q + 5'd1;
      result_cycle_q <= setup_count_q - 5'd2;
      if (setup_count_q == 5'(SetupCycles - 1)) setup_q <= 1'b0;
    end
  end

  logic [4:0] setup_cycle;
  logic [4:0] result_cycle;

  assign setup_cycle  = setup_start ? 5'd0 : setup_count_q;
  assign result_cycle = result_cycle_q;

  logic signed [KW-1:0] range_step;
  logic signed [TX_T1_W-1:0] tx_slope;
  logic signed [CENTRE_SLOPE_W-1:0] centre_slope_value;
  logic signed [CENTRE_MOVE_W-1:0] centre_move_value;
  logic signed [TX_T0_W-1:0] tx_offset;
  logic signed [TX_DT0_W-1:0] tx_beam_offset;

  assign range_step = KW'(geometry_ctx_i.range_step);
  assign tx_slope = signed'(geometry_ctx_i.tx_slope);
  assign centre_slope_value = centre_slope(geometry_ctx_i.tx_slope);
  assign centre_move_value = centre_move(geometry_ctx_i.tx_slope);
  assign tx_offset = signed'(geometry_ctx_i.tx_offset);
  assign tx_beam_offset = signed'(geometry_ctx_i.tx_beam_offset);

  logic signed [MulAW-1:0] mul_a;
  logic signed [MulBW-1:0] mul_b;
  logic signed [MulAW-1:0] mul_a_q;
  logic signed [MulBW-1:0] mul_b_q;
  logic signed [MulPW-1:0] product;
  logic signed [KSinW-1:0] step_sin_q;
  logic signed [KSlopeW-1:0] step_slope_q;

  // From cycle 8 on, c = 32 T1 - 2 m_c times T0, dT0, T1 and c in two halves each,
  // and times m_c
  always_comb begin
    mul_a = MulAW'(centre_slope_value);
    mul_b = '0;
    case (setup_cycle)
      5'd0: begin
        mul_a = MulAW'(range_step);
        mul_b = MulBW'(range_step);
      end
      5'd1: begin
        mul_a = MulAW'(range_step);
        mul_b = MulBW'(signed'({1'b0, geometry_ctx_i.aperture_slope}));
      end
      5'd2: begin
        mul_a = MulAW'(range_step);
        mul_b = MulBW'(signed'(geometry_ctx_i.sin_theta));
      end
      5'd3: begin
        mul_a = MulAW'(product);
        mul_b = MulBW'(signed'({1'b0, geometry_ctx_i.start_depth, 1'b0})) - MulBW'(1);
      end
      5'd4, 5'd5: begin
        mul_a = MulAW'(product);
        mul_b = MulBW'(signed'({1'b0, geometry_ctx_i.start_depth}));
      end
      5'd6: begin
        mul_a = MulAW'(step_sin_q);
        mul_b = MulBW'(signed'(geometry_ctx_i.beam_origin));
      end
      5'd7: begin
        mul_a = MulAW'(step_sin_q);
        mul_b = MulBW'(signed'(geometry_ctx_i.beam_spacing));
      end
      5'd8: mul_b = MulBW'(signed'({1'b0, tx_offset[SplitW-1:0]}));
      5'd9: mul_b = MulBW'(tx_offset >>> SplitW);
      5'd10: mul_b = MulBW'(signed'({1'b0, tx_beam_offset[SplitW-1:0]}));
      5'd11: mul_b = MulBW'(tx_beam_offset >>> SplitW);
      5'd12: mul_b = MulBW'(signed'({1'b0, tx_slope[SplitW-1:0]}));
      5'd13: mul_b = MulBW'(tx_slope >>> SplitW);
      5'd14: mul_b = MulBW'(signed'({1'b0, centre_slope_value[SplitW-1:0]}));
      5'd15: mul_b = MulBW'(centre_slope_value >>> SplitW);
      5'd16: mul_b = MulBW'(centre_move_value);
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
  end

  ubf_mult #(
      .AW(MulAW),
      .BW(MulBW)
  ) u_mult (
      .clk(clk),
      .a_i(mul_a_q),
      .b_i(mul_b_q),
      .product_o(product)
  );

  // ---------------------------------------------------------------------------
  // Step values of the current step: update term V = D_b - B_b of beam 0 plus
  // the rounding half, transmit term 16 T + 1/2 of beam 0, centre and aperture
  // ---------------------------------------------------------------------------

  logic [TermW-1:0] wide_product;
  logic [TermW-1:0] term_q;  // V + 2^31 in 2^-56
  logic [TermW-1:0] term_step_q;  // 2^49 k^2 - 2 c T1
  logic [TermW-1:0] term_beam_q;  // 2^37 k S DX - 2^11 c dT0
  logic [TX16_W-1:0] tx_q;  // 2^32 T + 2^27
  logic [CENTRE_TERM_W-1:0] centre_term_q;  // c m_c
  logic signed [CentreW-1:0] centre_acc_q;
  logic [ApertureW-1:0] aperture_acc_q;
  logic advance;
  logic pending_step_q;

  assign wide_product = TermW'(product);
  assign advance = running && slot == SLOT_W'(AdvanceSlot) && pending_step_q;

  // One adder per register: the setup products arrive shifted, and subtracted
  // ones are inverted with a carry in
  logic [TermW-1:0] term_operand;
  logic term_negate;
  logic [TermW-1:0] term_sum;
  logic [TermW-1:0] term_step_operand;
  logic [TermW-1:0] term_beam_operand;

  always_comb begin
    term_operand = '0;
    term_negate = 1'b0;
    term_step_operand = '0;
    term_beam_operand = '0;
    if (setup_q) begin
      case (result_cycle)
        5'd3: term_operand = wide_product << 48;
        5'd6: term_operand = wide_product << 37;
        5'd8: begin
          term_operand = wide_product << 14;
          term_negate  = 1'b1;
        end
        5'd9: begin
          term_operand = wide_product << 31;
          term_negate  = 1'b1;
        end
        5'd10: term_beam_operand = wide_product << 11;
        5'd11: term_beam_operand = wide_product << 28;
        5'd12: begin
          term_operand = wide_product << 1;
          term_step_operand = wide_product << 1;
        end
        5'd13: begin
          term_operand = wide_product << 18;
          term_step_operand = wide_product << 18;
        end
        5'd14: begin
          term_operand = wide_product;
          term_negate  = 1'b1;
        end
        5'd15: begin
          term_operand = wide_product << 17;
          term_negate  = 1'b1;
        end
        default: ;
      endcase
    end else begin
      term_operand = term_step_q;
    end
  end

  assign term_sum = term_q + (term_negate ? ~term_operand : term_operand) + TermW'(term_negate);

  always_ff @(posedge clk) begin
    if (setup_start) begin
      term_q <= TermW'(1 << (TermLowW - 1)) - (TermW'(centre_slope_value) << 28);
      tx_q <= (TX16_W'(tx_offset) << 13) + TX16_W'(1 << (TX16_FRAC - 1));
    end else if (setup_q) begin
      term_q <= term_sum;
      term_step_q <= (result_cycle == 5'd0) ? wide_product << 49 : term_step_q - term_step_operand;
      term_beam_q <= (result_cycle == 5'd7) ? wide_product << 37 : term_beam_q - term_beam_operand;
      if (result_cycle == 5'd1) step_slope_q <= KSlopeW'(product);
      if (result_cycle == 5'd2) step_sin_q <= KSinW'(product);
      if (result_cycle == 5'd4) aperture_acc_q <= ApertureW'(product);
      if (result_cycle == 5'd5) centre_acc_q <= CentreW'(product) + CentreW'(1 << 11);
      if (result_cycle == 5'd16) centre_term_q <= CENTRE_TERM_W'(product);
    end else if (advance) begin
      term_q <= term_sum;
      tx_q <= tx_q + TX16_W'(tx_slope);
      centre_acc_q <= centre_acc_q + CentreW'(step_sin_q);
      aperture_acc_q <= aperture_acc_q + ApertureW'(step_slope_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Reciprocal of the aperture half-width
  // ---------------------------------------------------------------------------

  logic [ApertureW-21:0] aperture_raw;
  logic [HalfWidthW-1:0] half_width;
  logic [HalfWidthW-1:0] half_width_q;

  assign aperture_raw = aperture_acc_q[ApertureW-1:20];

  always_comb begin
    half_width = (aperture_raw >= (1 << HalfWidthW)) ? '1 : HalfWidthW'(aperture_raw);
    if (half_width < HalfWidthW'(geometry_ctx_i.aperture_min)) begin
      half_width = HalfWidthW'(geometry_ctx_i.aperture_min);
    end
    if (half_width < MinHalfWidth) half_width = MinHalfWidth;
  end

  logic [HalfWidthW-1:0] divisor_q;
  logic [ShiftW-1:0] divisor_shift_q;

  always_ff @(posedge clk) begin
    logic [ShiftW-1:0] zeros;
    half_width_q <= half_width;
    zeros = '0;
    for (int bit_index = 15; bit_index >= 0; bit_index--) begin
      if (half_width_q[HalfWidthW-1-bit_index]) zeros = ShiftW'(bit_index);
    end
    divisor_q <= half_width_q << zeros;
    divisor_shift_q <= zeros;
  end

  // Quotient of (2^31 - 1) / divisor, whose first bit is always one
  logic divide_busy_q;
  logic [3:0] divide_count_q;
  logic [HalfWidthW-1:0] remainder_q;
  logic [APOD_GAIN_MANT_W-2:0] quotient_q;
  logic [HalfWidthW-1:0] divide_divisor_q;
  logic [APOD_GAIN_SHIFT_W-1:0] divide_shift_q;
  logic [APOD_GAIN_MANT_W-1:0] gain_mant_q;
  logic [APOD_GAIN_SHIFT_W-1:0] gain_shift_q;
  logic [HalfWidthW:0] shifted;
  logic fits;
  logic divide_done;

  assign shifted = {remainder_q, 1'b1};
  assign fits = (shifted >= {1'b0, divide_divisor_q});
  assign divide_done = divide_busy_q && divide_count_q == 4'(DivideSteps - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_busy_q  <= 1'b0;
      divide_count_q <= '0;
    end else if (step_period && slot == SLOT_W'(LaunchSlot)) begin
      divide_busy_q  <= 1'b1;
      divide_count_q <= '0;
    end else if (divide_busy_q) begin
      divide_busy_q  <= !divide_done;
      divide_count_q <= divide_count_q + 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (step_period && slot == SLOT_W'(LaunchSlot)) begin
      remainder_q <= '1 - divisor_q;
      quotient_q <= (APOD_GAIN_MANT_W - 1)'(1);
      divide_divisor_q <= divisor_q;
      divide_shift_q <= APOD_GAIN_SHIFT_W'(16) - APOD_GAIN_SHIFT_W'(divisor_shift_q);
    end else if (divide_busy_q) begin
      remainder_q <= fits ? HalfWidthW'(shifted - {1'b0, divide_divisor_q}) : HalfWidthW'(shifted);
      quotient_q  <= {quotient_q[APOD_GAIN_MANT_W-3:0], fits};
    end
  end

  always_ff @(posedge clk) begin
    if (divide_done) begin
      gain_mant_q  <= {quotient_q, fits};
      gain_shift_q <= divide_shift_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Copies for the broadcast
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                       first;
    logic                       last;
    logic [COUNT_W-1:0]         index;
    logic [CONTEXT_INDEX_W-1:0] ctx;
  } step_tag_t;

  typedef struct packed {
    logic                         step;
    step_tag_t                    tag;
    logic [WideCentreW-1:0]       centre;
    logic [APOD_GAIN_MANT_W-1:0]  gain_mant;
    logic [APOD_GAIN_SHIFT_W-1:0] gain_shift;
  } broadcast_values_t;

  step_tag_t pending_q;
  broadcast_values_t current_q;
  logic current_step_q;
  broadcast_values_t source;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_step_q <= 1'b0;
      current_step_q <= 1'b0;
    end else if (running) begin
      if (slot == SLOT_W'(SLOTS - 1)) pending_step_q <= step_i.step;
      if (slot == SLOT_W'(BCAST_SLOT_OFFSET - 1)) current_step_q <= pending_step_q;
    end
  end

  always_ff @(posedge clk) begin
    if (running && slot == SLOT_W'(SLOTS - 1)) begin
      pending_q.first <= step_i.first;
      pending_q.last <= step_i.last;
      pending_q.index <= step_i.index;
      pending_q.ctx <= step_i.ctx;
    end
    if (running && slot == SLOT_W'(BCAST_SLOT_OFFSET - 1)) current_q <= source;
  end

  // The first slot of a broadcast takes the pending step, the others the held copy
  always_comb begin
    if (slot == SLOT_W'(BCAST_SLOT_OFFSET - 1)) begin
      source.step = pending_step_q;
      source.tag = pending_q;
      source.centre = WideCentreW'(signed'(geometry_ctx_i.beam_origin)) +
          WideCentreW'(centre_acc_q >>> 12);
      source.gain_mant = gain_mant_q;
      source.gain_shift = gain_shift_q;
    end else begin
      source = current_q;
      source.step = current_step_q;
    end
  end

  // The delay terms are copied one cycle earlier, because the low part of the
  // update term walks one cycle ahead of the rest.
  logic [TermW-1:0] term_copy_q;
  logic [TX16_W-1:0] tx_copy_q;
  logic [TermLowW-1:0] term_low_source;

  always_ff @(posedge clk) begin
    if (running && slot == SLOT_W'(DelayCopySlot)) begin
      term_copy_q <= term_q;
      tx_copy_q <= tx_q;
    end
  end

  assign term_low_source = (slot == SLOT_W'(DelayCopySlot)) ? term_q[TermLowW-1:0] :
      term_copy_q[TermLowW-1:0];

  // ---------------------------------------------------------------------------
  // Slot walk
  // ---------------------------------------------------------------------------

  logic [SLOT_W-1:0] next_slot;
  logic [SLOT_W-1:0] early_slot;
  logic next_active;
  logic next_first_beam;
  logic early_first_beam;

  assign next_slot = slot - SLOT_W'(BCAST_SLOT_OFFSET - 1);
  assign early_slot = slot - SLOT_W'(DelayCopySlot);
  assign next_active = slot_active(Cfg, 32'(next_slot));
  assign next_first_beam = (BeamOfSlot[next_slot] == 3'd0);
  assign early_first_beam = (BeamOfSlot[early_slot] == 3'd0);

  // Low part of the update term, one slot ahead, with its carry kept for the high part
  logic [TermLowW-1:0] term_low_q;
  logic term_carry_q;

  always_ff @(posedge clk) begin
    logic [TermLowW:0] low_sum;
    low_sum = {1'b0, term_low_q} + {1'b0, term_beam_q[TermLowW-1:0]};
    if (early_first_beam) begin
      term_low_q   <= term_low_source;
      term_carry_q <= 1'b0;
    end else begin
      term_low_q   <= low_sum[TermLowW-1:0];
      term_carry_q <= low_sum[TermLowW];
    end
  end

  logic [BEAM_TERM_W-1:0] term_high_q;
  logic [TX16_W-1:0] tx_walk_q;
  logic signed [WideCentreW-1:0] centre_walk_q;
  logic [BEAM_TERM_W-1:0] term_high;
  logic [TX16_W-1:0] tx_walk;
  logic signed [WideCentreW-1:0] centre_walk;
  logic signed [POS_W-1:0] centre_saturated;

  always_comb begin
    if (next_first_beam) begin
      term_high = term_copy_q[TermW-1:TermLowW];
      tx_walk = tx_copy_q;
      centre_walk = source.centre;
    end else begin
      term_high = term_high_q + term_beam_q[TermW-1:TermLowW] + BEAM_TERM_W'(term_carry_q);
      tx_walk = tx_walk_q + (TX16_W'(tx_beam_offset) << 10);
      centre_walk = centre_walk_q + WideCentreW'(signed'(geometry_ctx_i.beam_spacing));
    end

    // Centres beyond the Q11.8 range are held at its ends
    if (centre_walk > WideCentreW'((1 << (POS_W - 1)) - 1)) begin
      centre_saturated = POS_W'((1 << (POS_W - 1)) - 1);
    end else if (centre_walk < -WideCentreW'(1 << (POS_W - 1))) begin
      centre_saturated = POS_W'(1 << (POS_W - 1));
    end else begin
      centre_saturated = POS_W'(centre_walk);
    end
  end

  always_ff @(posedge clk) begin
    term_high_q <= term_high;
    tx_walk_q <= tx_walk;
    centre_walk_q <= centre_walk;
  end

  // Update term and transmit term of the slots that the engines' later stages
  // work on. They hold data only and need no reset. The base of entry a of the
  // history belongs to the slot broadcast a + 1 cycles before the current one.
  localparam int unsigned BaseDepth = FINAL_BASE_LAG;

  logic [BaseDepth-1:0][TAP_POS_W-1:0] base_history_q;
  logic [BEAM_TERM_W-1:0] term_late_q;
  logic [BEAM_TERM_W-1:0] term_out_q;
  logic [FRACTION_W-1:0] fraction_early_q;
  logic [FRACTION_W-1:0] fraction_late_q;
  logic [FRACTION_STAGES-1:0][FRACTION_W-1:0] fraction_out_q;

  always_ff @(posedge clk) begin
    base_history_q[0] <= tx_walk_q[TX16_W-1:TX16_FRAC];
    for (int age = 1; age < BaseDepth; age++) base_history_q[age] <= base_history_q[age-1];
    term_late_q <= term_high_q;
    term_out_q <= term_late_q;
    fraction_early_q <= tx_walk_q[FRACTION_W-1:0];
    fraction_late_q <= fraction_early_q;
    fraction_out_q[0] <= fraction_late_q;
    for (int stage = 1; stage < FRACTION_STAGES; stage++) begin
      fraction_out_q[stage] <= fraction_out_q[stage-1];
    end
  end

  // Centre times gain for the lanes, and the shift that goes with it. The
  // multiplier starts from registers, and its product leaves two cycles after
  // the slot tag, so it waits the rest of APOD_INDEX_DELAY in a delay line.
  // The low part leaves a cycle early, so that the lanes can split their
  // subtraction over two cycles.
  localparam int unsigned CentreGainStages = APOD_INDEX_DELAY - 3;

  // A 12-bit unsigned gain keeps the product within APOD_PRODUCT_W bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [APOD_PRODUCT_W:0] centre_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CentreGainStages-1:0][APOD_PRODUCT_W-1:0] centre_gain_q;
  logic [APOD_INDEX_DELAY-1:0][APOD_GAIN_SHIFT_W-1:0] shift_delay_q;
  logic signed [POS_W-1:0] centre_q;
  logic signed [APOD_GAIN_MANT_W:0] centre_mant_q;

  ubf_mult #(
      .AW(POS_W),
      .BW(APOD_GAIN_MANT_W + 1)
  ) u_centre_gain (
      .clk      (clk),
      .a_i      (centre_q),
      .b_i      (centre_mant_q),
      .product_o(centre_product)
  );

  always_ff @(posedge clk) begin
    centre_q <= centre_saturated;
    centre_mant_q <= {1'b0, source.gain_mant};
    centre_gain_q[0] <= APOD_PRODUCT_W'(centre_product);
    for (int stage = 1; stage < CentreGainStages; stage++) begin
      centre_gain_q[stage] <= centre_gain_q[stage-1];
    end
    shift_delay_q[0] <= source.gain_shift;
    for (int stage = 1; stage < APOD_INDEX_DELAY; stage++) begin
      shift_delay_q[stage] <= shift_delay_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  logic bcast_valid_q;
  logic bcast_step_q;
  logic bcast_first_q;
  logic bcast_active_q;
  logic [SLOT_W-1:0] bcast_slot_q;

  always_comb begin
    delay_bcast_o = '0;
    delay_bcast_o.valid = bcast_valid_q;
    delay_bcast_o.step = bcast_step_q;
    delay_bcast_o.first = bcast_first_q;
    delay_bcast_o.active = bcast_active_q;
    delay_bcast_o.slot = bcast_slot_q;
    delay_bcast_o.base = base_history_q[0];
    delay_bcast_o.beam_term = term_out_q;
    delay_bcast_o.centre_term = centre_term_q;
    delay_bcast_o.fraction = fraction_out_q;
    delay_bcast_o.final_base = base_history_q[FINAL_BASE_LAG-1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bcast_valid_q <= 1'b0;
      bcast_step_q <= 1'b0;
      bcast_first_q <= 1'b0;
      bcast_active_q <= 1'b0;
      bcast_slot_q <= '0;
      apod_bcast_o <= '0;
      slot_tag_o <= '0;
    end else begin
      bcast_valid_q <= running;
      bcast_step_q <= running && source.step;
      bcast_first_q <= running && source.step && source.tag.first;
      bcast_active_q <= next_active;
      bcast_slot_q <= next_slot;

      apod_bcast_o.gain_mant <= source.gain_mant;
      apod_bcast_o.centre_gain_low <= centre_gain_q[CentreGainStages-2][APOD_PRODUCT_LOW_W-1:0];
      apod_bcast_o.centre_gain_high <= centre_gain_q[CentreGainStages-1][APOD_PRODUCT_W-1:APOD_PRODUCT_LOW_W];
      apod_bcast_o.gain_shift <= shift_delay_q[APOD_INDEX_DELAY-1];

      slot_tag_o.valid <= running && source.step && next_active;
      slot_tag_o.slot <= next_slot;
      slot_tag_o.first <= source.tag.first;
      slot_tag_o.last <= source.tag.last;
      slot_tag_o.index <= source.tag.index;
      slot_tag_o.ctx <= source.tag.ctx;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET

  // The divider finishes before the broadcast of its step takes the gain
  gain_ready_for_broadcast :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && slot == SLOT_W'(BCAST_SLOT_OFFSET - 1) |-> !divide_busy_q);

  first_step_has_range_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_period && step_i.first |-> geometry_ctx_i.range_step != '0);

  // Steps of the last two periods, taken from step_i in each slot-15 cycle. Slot s
  // of the step issued in period p leaves in time slot (s + 8) mod 16, of period
  // p + 1 for slots 0 to 7 and of period p + 2 for the others.
  logic running_q;
  ubf_step_t step_previous_q;
  ubf_step_t step_before_q;
  // init_start belongs to the initialization
  // verilator lint_off UNUSEDSIGNAL
  ubf_step_t step_expected;
  // verilator lint_on UNUSEDSIGNAL
  logic [SLOT_W-1:0] slot_expected;
  logic active_expected;
  logic tag_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      step_previous_q <= '0;
      step_before_q <= '0;
    end else begin
      running_q <= running;
      if (running && slot == SLOT_W'(SLOTS - 1)) begin
        step_previous_q <= step_i;
        step_before_q   <= step_previous_q;
      end
    end
  end

  assign slot_expected = slot - SLOT_W'(BCAST_SLOT_OFFSET);
  assign step_expected = (slot >= SLOT_W'(BCAST_SLOT_OFFSET)) ? step_previous_q : step_before_q;
  assign active_expected = slot_active(Cfg, 32'(slot_expected));
  assign tag_expected = step_expected.step && active_expected;

  broadcast_on_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q |-> delay_bcast_o.valid && delay_bcast_o.slot == slot_expected &&
      delay_bcast_o.step == step_expected.step &&
      delay_bcast_o.first == (step_expected.step && step_expected.first) &&
      delay_bcast_o.active == active_expected);

  slot_tag_on_schedule :
  assert property (@(posedge clk) disable iff (!rst_n)
      running_q |-> slot_tag_o.valid == tag_expected && (!tag_expected ||
      slot_tag_o.slot == slot_expected && slot_tag_o.first == step_expected.first &&
      slot_tag_o.last == step_expected.last && slot_tag_o.index == step_expected.index &&
      slot_tag_o.ctx == step_expected.ctx));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
