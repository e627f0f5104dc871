// Per-slot beam terms for the delay engines and the apodization.
//
// In the period of step 0 the start-depth values are formed with a few multiplies,
// and every later step only adds. Each step period also runs one reciprocal of
// the aperture half-width on a shift-subtract divider. The values of the step
// issued in period p are broadcast slot by slot from time slot 8 of period p + 1,
// with the per-beam offsets added as the slots walk through the beams.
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
    input  ubf_lane_ctx_t               lane_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubf_delay_pkg::delay_bcast_t delay_bcast_o,
    output ubf_apod_bcast_t             apod_bcast_o,
    output ubf_slot_tag_t               slot_tag_o
);

  import ubf_delay_pkg::*;

  localparam int unsigned KW = RANGE_STEP_W + 1;  // range step as a signed operand
  localparam int unsigned SquareW = 2 * KW;
  localparam int unsigned KSinW = KW + SIN_W;
  localparam int unsigned KSlopeW = KW + APERTURE_SLOPE_W + 1;
  localparam int unsigned DepthW = DEPTH_W + 1;
  localparam int unsigned CentreW = KSinW + DepthW + 1;  // n * k * S plus the rounding half
  localparam int unsigned ApertureW = KSlopeW + DepthW;
  localparam int unsigned WideCentreW = POS_W + 6;
  localparam int unsigned HalfWidthW = 20;  // UQ16.4 samples
  localparam int unsigned ShiftW = 4;
  localparam int unsigned DivideSteps = APOD_GAIN_MANT_W - 1;
  // The products of a new lane context settle by slot 4. The divider then ends
  // in slot 2 of the next period, before the broadcast copy is taken in slot 7.
  localparam int unsigned LaunchSlot = 7;
  localparam int unsigned LoadSlot = 4;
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
  // Firing constants, recomputed every cycle from the stable lane context
  // ---------------------------------------------------------------------------

  logic signed [KW-1:0] range_step;
  logic signed [DepthW-1:0] start_depth;
  logic signed [DepthW:0] odd_depth;
  logic signed [APERTURE_SLOPE_W:0] slope;

  assign range_step = KW'(lane_ctx_i.range_step);
  assign start_depth = DepthW'(lane_ctx_i.start_depth);
  assign odd_depth = {1'b0, lane_ctx_i.start_depth, 1'b1};
  assign slope = {1'b0, lane_ctx_i.settings.aperture_slope};

  logic signed [SquareW-1:0] step_square;
  logic signed [  KSinW-1:0] step_sin;
  logic signed [KSlopeW-1:0] step_slope;

  ubf_mult #(
      .AW(KW),
      .BW(KW)
  ) u_step_square (
      .clk(clk),
      .a_i(range_step),
      .b_i(range_step),
      .product_o(step_square)
  );

  ubf_mult #(
      .AW(KW),
      .BW(SIN_W)
  ) u_step_sin (
      .clk(clk),
      .a_i(range_step),
      .b_i(lane_ctx_i.sin_theta),
      .product_o(step_sin)
  );

  ubf_mult #(
      .AW(KW),
      .BW(APERTURE_SLOPE_W + 1)
  ) u_step_slope (
      .clk(clk),
      .a_i(range_step),
      .b_i(slope),
      .product_o(step_slope)
  );

  logic signed [SquareW+DepthW:0] square_depth;
  logic signed [KSinW+POS_W-1:0] sin_origin;
  logic signed [KSinW+POS_W-1:0] sin_spacing;
  logic signed [KSinW+DepthW-1:0] sin_depth;
  logic signed [ApertureW-1:0] slope_depth;

  ubf_mult #(
      .AW(SquareW),
      .BW(DepthW + 1)
  ) u_square_depth (
      .clk(clk),
      .a_i(step_square),
      .b_i(odd_depth),
      .product_o(square_depth)
  );

  ubf_mult #(
      .AW(KSinW),
      .BW(POS_W)
  ) u_sin_origin (
      .clk(clk),
      .a_i(step_sin),
      .b_i(lane_ctx_i.beam_origin),
      .product_o(sin_origin)
  );

  ubf_mult #(
      .AW(KSinW),
      .BW(POS_W)
  ) u_sin_spacing (
      .clk(clk),
      .a_i(step_sin),
      .b_i(lane_ctx_i.beam_spacing),
      .product_o(sin_spacing)
  );

  ubf_mult #(
      .AW(KSinW),
      .BW(DepthW)
  ) u_sin_depth (
      .clk(clk),
      .a_i(step_sin),
      .b_i(start_depth),
      .product_o(sin_depth)
  );

  ubf_mult #(
      .AW(KSlopeW),
      .BW(DepthW)
  ) u_slope_depth (
      .clk(clk),
      .a_i(step_slope),
      .b_i(start_depth),
      .product_o(slope_depth)
  );

  // Per-beam increments of the broadcast terms
  logic signed [DIFF_W-1:0] beam_diff_step;
  logic signed [TX_W-1:0] beam_tx_step;
  logic signed [WideCentreW-1:0] beam_centre_step;

  assign beam_diff_step = DIFF_W'(sin_spacing) <<< 1;
  assign beam_tx_step = TX_W'(signed'(lane_ctx_i.tx_beam_offset));
  assign beam_centre_step = WideCentreW'(signed'(lane_ctx_i.beam_spacing));

  // ---------------------------------------------------------------------------
  // Depth accumulators for the step of the current period
  // ---------------------------------------------------------------------------

  logic signed [DIFF_W-1:0] diff_acc_q;
  logic signed [TX_W-1:0] tx_acc_q;
  logic signed [CentreW-1:0] centre_acc_q;
  logic [ApertureW-1:0] aperture_acc_q;

  always_ff @(posedge clk) begin
    if (step_period && step_i.first && slot == SLOT_W'(LoadSlot)) begin
      diff_acc_q <= (DIFF_W'(square_depth) <<< 12) + (DIFF_W'(sin_origin) <<< 1);
      tx_acc_q <= TX_W'(signed'(lane_ctx_i.tx_offset));
      centre_acc_q <= CentreW'(sin_depth) + CentreW'(1 << 11);
      aperture_acc_q <= ApertureW'(slope_depth);
    end else if (step_period && slot == SLOT_W'(SLOTS - 1)) begin
      diff_acc_q <= diff_acc_q + (DIFF_W'(step_square) <<< 13);
      tx_acc_q <= tx_acc_q + TX_W'(signed'(lane_ctx_i.tx_slope));
      centre_acc_q <= centre_acc_q + CentreW'(step_sin);
      aperture_acc_q <= aperture_acc_q + ApertureW'(step_slope);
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
    if (half_width < HalfWidthW'(lane_ctx_i.settings.aperture_min)) begin
      half_width = HalfWidthW'(lane_ctx_i.settings.aperture_min);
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
  // Step values waiting for their broadcast
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                       first;
    logic                       last;
    logic [COUNT_W-1:0]         index;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [DIFF_W-1:0]          diff;
    logic [TX_W-1:0]            tx;
    logic [WideCentreW-1:0]     centre;
  } step_values_t;

  typedef struct packed {
    logic                         step;
    step_values_t                 values;
    logic [APOD_GAIN_MANT_W-1:0]  gain_mant;
    logic [APOD_GAIN_SHIFT_W-1:0] gain_shift;
  } broadcast_values_t;

  step_values_t pending_q;
  logic pending_step_q;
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
      pending_q.diff <= diff_acc_q;
      pending_q.tx <= tx_acc_q;
      pending_q.centre <= WideCentreW'(signed'(lane_ctx_i.beam_origin)) +
          WideCentreW'(centre_acc_q >>> 12);
    end
    if (running && slot == SLOT_W'(BCAST_SLOT_OFFSET - 1)) current_q <= source;
  end

  // The first slot of a broadcast takes the pending step, the others the held copy
  always_comb begin
    if (slot == SLOT_W'(BCAST_SLOT_OFFSET - 1)) begin
      source.step = pending_step_q;
      source.values = pending_q;
      source.gain_mant = gain_mant_q;
      source.gain_shift = gain_shift_q;
    end else begin
      source = current_q;
      source.step = current_step_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot walk
  // ---------------------------------------------------------------------------

  logic [SLOT_W-1:0] next_slot;
  logic next_active;
  logic next_first_beam;

  assign next_slot = slot - SLOT_W'(BCAST_SLOT_OFFSET - 1);
  assign next_active = slot_active(Cfg, 32'(next_slot));
  assign next_first_beam = (BeamOfSlot[next_slot] == 3'd0);

  logic signed [DIFF_W-1:0] diff_walk_q;
  logic signed [TX_W-1:0] tx_walk_q;
  logic signed [WideCentreW-1:0] centre_walk_q;
  logic signed [DIFF_W-1:0] diff_walk;
  logic signed [TX_W-1:0] tx_walk;
  logic signed [WideCentreW-1:0] centre_walk;
  logic signed [POS_W-1:0] centre_saturated;

  always_comb begin
    if (next_first_beam) begin
      diff_walk = source.values.diff;
      tx_walk = source.values.tx;
      centre_walk = source.values.centre;
    end else begin
      diff_walk = diff_walk_q + beam_diff_step;
      tx_walk = tx_walk_q + beam_tx_step;
      centre_walk = centre_walk_q + beam_centre_step;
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
    diff_walk_q <= diff_walk;
    tx_walk_q <= tx_walk;
    centre_walk_q <= centre_walk;
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_bcast_o <= '0;
      apod_bcast_o <= '0;
      slot_tag_o <= '0;
    end else begin
      delay_bcast_o.valid <= running;
      delay_bcast_o.step <= running && source.step;
      delay_bcast_o.active <= next_active;
      delay_bcast_o.slot <= next_slot;
      delay_bcast_o.beam_term <= diff_walk;
      delay_bcast_o.tx_term <= tx_walk;

      apod_bcast_o.centre <= centre_saturated;
      apod_bcast_o.gain_mant <= source.gain_mant;
      apod_bcast_o.gain_shift <= source.gain_shift;

      slot_tag_o.valid <= running && source.step && next_active;
      slot_tag_o.slot <= next_slot;
      slot_tag_o.first <= source.values.first;
      slot_tag_o.last <= source.values.last;
      slot_tag_o.index <= source.values.index;
      slot_tag_o.ctx <= source.values.ctx;
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET

  // The divider finishes before the broadcast of its step takes the gain
  assert property (@(posedge clk) disable iff (!rst_n)
      running && slot == SLOT_W'(BCAST_SLOT_OFFSET - 1) |-> !divide_busy_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      step_period && step_i.first |-> lane_ctx_i.range_step != '0);

  assert property (@(posedge clk) disable iff (!rst_n)
      slot_tag_o.valid |-> delay_bcast_o.valid && delay_bcast_o.step && delay_bcast_o.active);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
