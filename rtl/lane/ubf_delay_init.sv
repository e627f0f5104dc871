// Start-depth state of every pair for the delay engines.
//
// After init_start one shared multiplier forms the firing constants of a
// difference walk over the pairs, which then steps Q = 2^52 d^2 exactly with
// additions, one pair per cycle, lane by lane. A twenty-stage integer square
// root of the integer part of 256 d^2 gives s = floor(16 d), and the tap
// position K = s + floor(16 T + 1/2) is correct or one low, which the first
// search of the engine repairs. The midpoint term h = 256 d^2 - Y^2 is formed
// exactly for that K from the root's remainder and one multiply, and the pair
// term P = c K + D_e from a second use of the shared multiplier.
module ubf_delay_init
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Only the slot counter, init_start and part of the transmit slope are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_time_t                  time_i,
    input  ubf_step_t                  step_i,
    input  ubf_init_ctx_t              init_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubf_delay_pkg::delay_load_t load_o,
    output logic                       busy_o
);

  import ubf_delay_pkg::*;

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned LaneW = lane_w(Cfg);
  localparam int unsigned Beams = Cfg.beams;
  localparam int unsigned HalfShift = $clog2(Cfg.channels / 2);

  // Q = 2^52 d^2 with d < 2^16, so 84 bits; 256 d^2 has 44 fraction bits in it
  localparam int unsigned WalkW = 84;
  localparam int unsigned QFrac = 44;
  localparam int unsigned RadicandW = WalkW - QFrac;
  localparam int unsigned Digits = RadicandW / 2;
  localparam int unsigned RootW = Digits;
  // Bits of 256 d^2 below 2^-36 never change the rounding of h to 2^-27
  localparam int unsigned FracW = 36;
  localparam int unsigned FracDrop = QFrac - FracW;

  localparam int unsigned MulAW = 37;
  localparam int unsigned MulBW = 24;
  localparam int unsigned MulPW = MulAW + MulBW;

  // 16 T + 1/2 in 2^-18 sample
  localparam int unsigned TxFrac = 18;
  localparam int unsigned TxW = TX_T0_W + 4;
  localparam int unsigned KW = 22;
  localparam int unsigned HalfW = RootW + 2 + FracW;  // remainder and fraction of 256 d^2
  localparam int unsigned ElemW = PITCH_W + HalfShift + 2;
  localparam int unsigned ChannelW = 2 * PITCH_W + 2;

  localparam int unsigned IssueSlot =
      (BCAST_SLOT_OFFSET + LOAD_LAG + 8 * SLOTS - INIT_LATENCY) % SLOTS;

  typedef enum logic [2:0] {
    StIdle,
    StSetup,
    StWait,
    StIssue,
    StDrain
  } state_e;

  // ---------------------------------------------------------------------------
  // Issue control
  // ---------------------------------------------------------------------------

  state_e state_q;
  logic start_q;
  logic start;
  logic [5:0] count_q;
  logic [SLOT_W-1:0] issue_slot_q;
  logic [LaneW-1:0] issue_lane_q;
  logic issue;
  logic issue_last;

  assign issue = (state_q == StIssue);
  assign issue_last = issue && issue_slot_q == SLOT_W'(SLOTS - 1) &&
      issue_lane_q == LaneW'(Lanes - 1);

  // init_start may be a pulse or held for a whole period, so only its rising edge counts
  assign start = step_i.init_start && !start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) start_q <= 1'b0;
    else start_q <= step_i.init_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= StIdle;
      count_q <= '0;
      issue_slot_q <= '0;
      issue_lane_q <= '0;
    end else begin
      case (state_q)
        StIdle: begin
          if (start) begin
            state_q <= StSetup;
            count_q <= '0;
          end
        end
        StSetup: begin
          count_q <= count_q + 6'd1;
          if (count_q == 6'(INIT_SETUP - 1)) state_q <= StWait;
        end
        StWait: begin
          if (time_i.running && time_i.slot == SLOT_W'((IssueSlot + SLOTS - 1) % SLOTS)) begin
            state_q <= StIssue;
            issue_slot_q <= '0;
            issue_lane_q <= '0;
          end
        end
        StIssue: begin
          issue_slot_q <= issue_slot_q + SLOT_W'(1);
          if (issue_slot_q == SLOT_W'(SLOTS - 1)) issue_lane_q <= issue_lane_q + LaneW'(1);
          if (issue_last) begin
            state_q <= StDrain;
            count_q <= '0;
          end
        end
        StDrain: begin
          count_q <= count_q + 6'd1;
          if (count_q == 6'(INIT_LATENCY - 1)) state_q <= StIdle;
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign busy_o = (state_q != StIdle) || start;

  logic setup;
  assign setup = (state_q == StSetup);

  // The setup products land three cycles after their issue. The result index is
  // registered, so the decode that selects a product's walk register does not
  // follow the count's own subtraction.
  logic [5:0] result_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) result_step_q <= '1;
    else if (state_q == StSetup) result_step_q <= count_q - 6'd2;
    else result_step_q <= 6'd61;
  end

  // ---------------------------------------------------------------------------
  // Shared multiplier: firing constants during setup, c K during issue
  // ---------------------------------------------------------------------------

  logic signed [CENTRE_SLOPE_W-1:0] slope;
  logic signed [PITCH_W:0] pitch;
  logic signed [POS_W-1:0] origin;
  logic signed [POS_W-1:0] spacing;

  assign slope = centre_slope(init_ctx_i.tx_slope);
  assign pitch = {1'b0, init_ctx_i.element_pitch};
  assign origin = signed'(init_ctx_i.beam_origin);
  assign spacing = signed'(init_ctx_i.beam_spacing);

  logic signed [MulAW-1:0] mul_a_q;
  logic signed [MulBW-1:0] mul_b_q;
  logic signed [MulPW-1:0] product;
  logic signed [MulAW-1:0] mul_a;
  logic signed [MulBW-1:0] mul_b;

  ubf_mult #(
      .AW(MulAW),
      .BW(MulBW)
  ) u_mult (
      .clk(clk),
      .a_i(mul_a_q),
      .b_i(mul_b_q),
      .product_o(product)
  );

  // Products taken from the multiplier during setup
  logic signed [DEPTH_W+RANGE_STEP_W:0] range_q;  // n0 k
  logic signed [RANGE_STEP_W+SIN_W:0] step_sin_q;  // k S
  logic signed [MulAW-1:0] range_sin_q;  // n0 k S
  logic signed [KW-1:0] back_tap;

  // The pitch enters the multiplier as b in two 15-bit halves
  localparam int unsigned HalfPitchW = PITCH_W / 2;

  logic signed [MulBW-1:0] pitch_low;
  logic signed [MulBW-1:0] pitch_high;

  assign pitch_low  = MulBW'(init_ctx_i.element_pitch[HalfPitchW-1:0]);
  assign pitch_high = MulBW'(init_ctx_i.element_pitch[PITCH_W-1:HalfPitchW]);

  // Operands of setup cycle i; the product arrives in cycle i + 3
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    if (setup) begin
      case (count_q)
        6'd0: begin
          mul_a = MulAW'(signed'({1'b0, init_ctx_i.start_depth}));
          mul_b = MulBW'(signed'({1'b0, init_ctx_i.range_step}));
        end
        6'd1: begin
          mul_a = MulAW'(signed'({1'b0, init_ctx_i.range_step}));
          mul_b = MulBW'(signed'(init_ctx_i.sin_theta));
        end
        6'd2, 6'd3: begin
          mul_a = MulAW'(pitch);
          mul_b = pitch_low;
        end
        6'd4: begin
          mul_a = MulAW'(range_q);
          mul_b = MulBW'(signed'(init_ctx_i.sin_theta));
        end
        6'd5: begin
          mul_a = MulAW'(range_q);
          mul_b = MulBW'(range_q);
        end
        6'd6: begin
          mul_a = MulAW'(pitch);
          mul_b = MulBW'(step_sin_q);
        end
        6'd7: begin
          mul_a = MulAW'(pitch);
          mul_b = MulBW'(origin);
        end
        6'd8: begin
          mul_a = range_sin_q;
          mul_b = pitch_low;
        end
        6'd9: begin
          mul_a = range_sin_q;
          mul_b = MulBW'(origin);
        end
        6'd10: begin
          mul_a = range_sin_q;
          mul_b = MulBW'(spacing);
        end
        6'd11: begin
          mul_a = MulAW'(pitch);
          mul_b = MulBW'(spacing);
        end
        6'd12: begin
          mul_a = MulAW'(origin);
          mul_b = MulBW'(origin);
        end
        6'd13: begin
          mul_a = MulAW'(origin);
          mul_b = MulBW'(spacing);
        end
        6'd14: begin
          mul_a = MulAW'(spacing);
          mul_b = MulBW'(spacing);
        end
        6'd15, 6'd16: begin
          mul_a = MulAW'(pitch);
          mul_b = pitch_high;
        end
        6'd17: begin
          mul_a = range_sin_q;
          mul_b = pitch_high;
        end
        default: ;
      endcase
    end else begin
      mul_a = MulAW'(slope);
      mul_b = MulBW'(back_tap);
    end
  end

  always_ff @(posedge clk) begin
    mul_a_q <= mul_a;
    mul_b_q <= mul_b;
  end

  // Result of setup cycle count_q - 3
  logic [5:0] result_step;
  logic signed [WalkW-1:0] wide_product;

  assign result_step  = result_step_q;
  assign wide_product = WalkW'(product);

  always_ff @(posedge clk) begin
    if (setup && result_step == 6'd0) range_q <= $bits(range_q)'(product);
    if (setup && result_step == 6'd1) step_sin_q <= $bits(step_sin_q)'(product);
    if (setup && result_step == 6'd4) range_sin_q <= MulAW'(product);
  end

  // ---------------------------------------------------------------------------
  // Difference walk of Q over the pairs
  // ---------------------------------------------------------------------------

  // With A = m P - 2^18 (X0 + b DX) (m = e - C/2) and R0 = n0 k,
  // Q = 2^36 R0^2 - 2^7 R0 S A + A^2. Within a channel Q steps by G, which steps by
  // 2^37 DX^2. From channel to channel the first pair steps by E, which steps by
  // 2 P^2, and the first G steps by -2^19 P DX. G is a multiple of 2^19.
  localparam int unsigned StepLow = 19;
  localparam int unsigned StepW = WalkW - StepLow;
  localparam int unsigned SquareW = 2 * POS_W - 1;
  localparam int unsigned CrossW = PITCH_W + POS_W + 1;
  localparam int unsigned PitchSquareW = 2 * PITCH_W + 2;

  logic [WalkW-1:0] pair_q;  // Q of the pair issued now
  logic [StepW-1:0] pair_step_q;  // G / 2^19
  logic [WalkW-1:0] row_q;  // Q of beam 0 of the channel
  logic [StepW-1:0] row_step_q;  // G of beam 0
  logic [WalkW-1:0] channel_step_q;  // E
  logic [SquareW-1:0] spacing_square_q;  // DX^2
  logic [PitchSquareW-1:0] channel_second_q;  // 2 P^2
  logic [CrossW-1:0] row_cross_q;  // P DX

  // Setup contributions, one per register and cycle
  logic [WalkW-1:0] row_add;
  logic [StepW-1:0] row_step_add;
  logic [WalkW-1:0] channel_step_add;
  logic channel_step_sub;

  always_comb begin
    row_add = '0;
    row_step_add = '0;
    channel_step_add = '0;
    channel_step_sub = 1'b0;
    case (result_step)
      6'd2: begin
        row_add = wide_product << (2 * HalfShift);
        channel_step_add = wide_product;
      end
      6'd3: begin
        channel_step_add = wide_product << (HalfShift + 1);
        channel_step_sub = 1'b1;
      end
      6'd5: row_add = wide_product << 36;
      6'd7: begin
        row_add = wide_product << (19 + HalfShift);
        channel_step_add = wide_product << 19;
        channel_step_sub = 1'b1;
      end
      6'd8: begin
        row_add = wide_product << (7 + HalfShift);
        channel_step_add = wide_product << 7;
        channel_step_sub = 1'b1;
      end
      6'd9: row_add = wide_product << 25;
      6'd10: row_step_add = StepW'(wide_product << (25 - StepLow));
      6'd11: row_step_add = StepW'(wide_product << HalfShift);
      6'd12: row_add = wide_product << 36;
      6'd13: row_step_add = StepW'(wide_product << (37 - StepLow));
      6'd14: row_step_add = StepW'(wide_product << (36 - StepLow));
      6'd15: begin
        row_add = wide_product << (2 * HalfShift + HalfPitchW);
        channel_step_add = wide_product << HalfPitchW;
      end
      6'd16: begin
        channel_step_add = wide_product << (HalfShift + 1 + HalfPitchW);
        channel_step_sub = 1'b1;
      end
      6'd17: begin
        row_add = wide_product << (7 + HalfShift + HalfPitchW);
        channel_step_add = wide_product << (7 + HalfPitchW);
        channel_step_sub = 1'b1;
      end
      default: ;
    endcase
  end

  logic issue_active;
  logic issue_last_beam;
  logic walk_channel;
  logic [WalkW-1:0] next_row;
  logic [StepW-1:0] next_row_step;

  typedef logic [SLOTS-1:0] slot_mask_t;

  function automatic slot_mask_t beam_table(input int unsigned beam);
    slot_mask_t table_value;
    for (int slot = 0; slot < SLOTS; slot++) begin
      table_value[slot] = (slot_beam(Cfg, slot) == beam);
    end
    return table_value;
  endfunction

  localparam slot_mask_t LastBeamOfSlot = beam_table(Beams - 1);
  localparam slot_mask_t FirstBeamOfSlot = beam_table(0);

  assign issue_active = slot_active(Cfg, 32'(issue_slot_q));
  assign issue_last_beam = LastBeamOfSlot[issue_slot_q];
  assign walk_channel = issue && issue_active && issue_last_beam;

  assign next_row = row_q + (setup ? row_add : channel_step_q);
  assign next_row_step = row_step_q + (setup ? row_step_add : ~StepW'(signed'(row_cross_q))) +
      StepW'(!setup);

  always_ff @(posedge clk) begin
    if (start) begin
      row_q <= '0;
      row_step_q <= '0;
      channel_step_q <= '0;
    end else if (setup) begin
      row_q <= next_row;
      row_step_q <= next_row_step;
      pair_q <= next_row;
      pair_step_q <= next_row_step;
      channel_step_q <= channel_step_q +
          (channel_step_sub ? ~channel_step_add : channel_step_add) + WalkW'(channel_step_sub);
      if (result_step == 6'd2) channel_second_q <= PitchSquareW'(product) << 1;
      if (result_step == 6'd15) begin
        channel_second_q <= channel_second_q + (PitchSquareW'(product) << (HalfPitchW + 1));
      end
      if (result_step == 6'd11) row_cross_q <= CrossW'(product);
      if (result_step == 6'd14) spacing_square_q <= SquareW'(product);
    end else if (walk_channel) begin
      row_q <= next_row;
      row_step_q <= next_row_step;
      pair_q <= next_row;
      pair_step_q <= next_row_step;
      channel_step_q <= channel_step_q + WalkW'(channel_second_q);
    end else if (issue && issue_active) begin
      pair_q <= pair_q + {pair_step_q, StepLow'(0)};
      pair_step_q <= pair_step_q + (StepW'(spacing_square_q) << (37 - StepLow));
    end
  end

  // ---------------------------------------------------------------------------
  // Square root of the integer part of 256 d^2, two bits per stage
  // ---------------------------------------------------------------------------

  // Only the issue strobe and the fraction travel with the root; the back end
  // counts the slots itself, because they come out in issue order.
  logic front_valid_q;
  logic [FracW-1:0] front_fraction_q;
  logic [RadicandW-1:0] radicand_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) front_valid_q <= 1'b0;
    else front_valid_q <= issue;
  end

  always_ff @(posedge clk) begin
    front_fraction_q <= pair_q[FracDrop+:FracW];
    radicand_q <= pair_q[WalkW-1-:RadicandW];
  end

  for (genvar m = 0; m < Digits; m++) begin : g_root
    localparam int unsigned Rest = 2 * (Digits - 1 - m);
    localparam int unsigned RemW = m + 3;
    localparam int unsigned InRemW = (m == 0) ? 1 : m + 2;
    localparam int unsigned InRootW = (m == 0) ? 1 : m;
    localparam int unsigned InRestW = Rest + 2;

    logic [InRemW-1:0] remainder_in;
    logic [InRootW-1:0] root_in;
    logic [InRestW-1:0] rest_in;
    logic valid_in;
    logic [FracW-1:0] fraction_in;

    if (m == 0) begin : g_first
      assign remainder_in = '0;
      assign root_in = '0;
      assign rest_in = radicand_q;
      assign valid_in = front_valid_q;
      assign fraction_in = front_fraction_q;
    end else begin : g_next
      assign remainder_in = g_root[m-1].remainder_q;
      assign root_in = g_root[m-1].root_q;
      assign rest_in = g_root[m-1].g_rest.rest_q;
      assign valid_in = g_root[m-1].valid_q;
      assign fraction_in = g_root[m-1].fraction_q;
    end

    logic [RemW-1:0] shifted;
    logic [RemW-1:0] trial;
    logic [RemW-1:0] remainder_q;
    logic [m:0] root_q;
    logic valid_q;
    logic [FracW-1:0] fraction_q;

    assign shifted = RemW'({remainder_in, rest_in[InRestW-1-:2]});
    assign trial   = RemW'({root_in, 2'b01});

    always_ff @(posedge clk) begin
      if (shifted >= trial) begin
        remainder_q <= shifted - trial;
        root_q <= (m + 1)'({root_in, 1'b1});
      end else begin
        remainder_q <= shifted;
        root_q <= (m + 1)'({root_in, 1'b0});
      end
      fraction_q <= fraction_in;
    end

    if (Rest > 0) begin : g_rest
      logic [Rest-1:0] rest_q;
      always_ff @(posedge clk) rest_q <= rest_in[Rest-1:0];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_q <= 1'b0;
      else valid_q <= valid_in;
    end
  end

  localparam int unsigned LastRemW = Digits + 2;

  logic [RootW-1:0] root;
  logic [LastRemW-1:0] root_remainder;
  logic root_valid;
  logic [FracW-1:0] root_fraction;

  assign root = g_root[Digits-1].root_q;
  assign root_remainder = g_root[Digits-1].remainder_q;
  assign root_valid = g_root[Digits-1].valid_q;
  assign root_fraction = g_root[Digits-1].fraction_q;

  // ---------------------------------------------------------------------------
  // Slot of the pair leaving the root, and the transmit term of its beam at
  // step 0, t = 16 T + 1/2 in 2^-18 sample
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic              last_beam;
    logic [6:0]        lane;
    logic [SLOT_W-1:0] slot;
  } pair_tag_t;

  logic [SLOT_W-1:0] back_slot_q;
  logic [LaneW-1:0] back_lane_q;
  logic root_active;
  pair_tag_t root_tag;

  assign root_active = slot_active(Cfg, 32'(back_slot_q));
  assign root_tag.last_beam = LastBeamOfSlot[back_slot_q];
  assign root_tag.lane = 7'(back_lane_q);
  assign root_tag.slot = back_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_slot_q <= '0;
      back_lane_q <= '0;
    end else if (start) begin
      back_slot_q <= '0;
      back_lane_q <= '0;
    end else if (root_valid) begin
      back_slot_q <= back_slot_q + SLOT_W'(1);
      if (back_slot_q == SLOT_W'(SLOTS - 1)) back_lane_q <= back_lane_q + LaneW'(1);
    end
  end

  // During setup the same walk steps through the beams once for the table of phi^2
  logic signed [TxW-1:0] tx_base;
  logic signed [TxW-1:0] tx_q;
  logic signed [TxW-1:0] tx_now;
  logic tx_restart;

  assign tx_base = (TxW'(signed'(init_ctx_i.tx_offset)) <<< 3) + TxW'(1 << (TxFrac - 1));
  assign tx_restart = setup ? count_q == '0 : FirstBeamOfSlot[back_slot_q];
  assign tx_now = tx_restart ? tx_base : tx_q + TxW'(signed'(init_ctx_i.tx_beam_offset));

  logic [RootW-1:0] root0_q;
  logic [LastRemW-1:0] remainder0_q;
  logic [FracW-1:0] fraction0_q;
  logic tag0_valid_q;
  pair_tag_t tag0_q;

  always_ff @(posedge clk) begin
    if (setup || (root_valid && root_active)) tx_q <= tx_now;
    root0_q <= root;
    remainder0_q <= root_remainder;
    fraction0_q <= root_fraction;
    tag0_q <= root_tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag0_valid_q <= 1'b0;
    else tag0_valid_q <= root_valid && root_active;
  end

  // ---------------------------------------------------------------------------
  // K = s + floor(t) and Y = s - phi, so that
  // h = (N - s^2) + frac(256 d^2) + 2 s phi - phi^2
  // ---------------------------------------------------------------------------

  logic [TxFrac-1:0] phi;
  logic [TxFrac-1:0] setup_phi;

  assign phi = tx_q[TxFrac-1:0];
  assign setup_phi = tx_now[TxFrac-1:0];
  assign back_tap = KW'(root0_q) + KW'(tx_q >>> TxFrac);

  // Second multiplier: phi_b^2 for each beam during setup, s phi during issue
  logic signed [RootW:0] root_phi_a_q;
  logic signed [TxFrac:0] root_phi_b_q;
  logic signed [RootW+TxFrac+1:0] root_phi;

  always_ff @(posedge clk) begin
    root_phi_a_q <= setup ? (RootW + 1)'(setup_phi) : (RootW + 1)'(root0_q);
    root_phi_b_q <= {1'b0, setup ? setup_phi : phi};
  end

  ubf_mult #(
      .AW(RootW + 1),
      .BW(TxFrac + 1)
  ) u_root_phi (
      .clk(clk),
      .a_i(root_phi_a_q),
      .b_i(root_phi_b_q),
      .product_o(root_phi)
  );

  localparam int unsigned PhiSquareW = 2 * TxFrac;

  logic [Beams-1:0][PhiSquareW-1:0] phi_square_q;

  always_ff @(posedge clk) begin
    for (int beam = 0; beam < Beams; beam++) begin
      if (setup && result_step == 6'(beam)) phi_square_q[beam] <= PhiSquareW'(root_phi);
    end
  end

  logic [2:0][KW-1:0] tap_q;
  logic [2:0][HalfW-1:0] half_q;
  logic [2:0] back_valid_q;
  pair_tag_t [2:0] tag_q;

  always_ff @(posedge clk) begin
    tap_q <= {tap_q[1:0], back_tap};
    half_q[0] <= {remainder0_q, fraction0_q};
    half_q[1] <= half_q[0] + HalfW'(1 << (FracW - TERM_FRAC - 1)) -
        HalfW'(phi_square_q[slot_beam(Cfg, 32'(tag_q[0].slot))]);
    half_q[2] <= half_q[1];
    tag_q <= {tag_q[1:0], tag0_q};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) back_valid_q <= '0;
    else back_valid_q <= {back_valid_q[1:0], tag0_valid_q};
  end

  // Rounded to 2^-27 at 2^-36 resolution, which is exact
  localparam int unsigned SumW = HalfW + 2;
  logic signed [SumW-1:0] midpoint_sum;

  assign midpoint_sum = SumW'(signed'(half_q[2])) + (SumW'(root_phi) <<< (TxFrac + 1));

  // ---------------------------------------------------------------------------
  // Per-channel terms: D_e = -512 dr sin(theta) x_e and the element position
  // ---------------------------------------------------------------------------

  logic load_valid;
  pair_tag_t load_tag;

  assign load_valid = back_valid_q[2];
  assign load_tag = tag_q[2];

  logic signed [ChannelW-1:0] step_sin_pitch_q;
  logic signed [ChannelW-1:0] channel_term_q;
  logic signed [ElemW-1:0] element_q;

  always_ff @(posedge clk) begin
    if (setup && result_step == 6'd6) begin
      step_sin_pitch_q <= ChannelW'(product);
      channel_term_q <= (ChannelW'(product) <<< HalfShift) + ChannelW'(1 << 12);
    end else if (load_valid && load_tag.last_beam) begin
      channel_term_q <= channel_term_q - step_sin_pitch_q;
    end
    if (start) begin
      element_q <= ElemW'(1 << 17) - (ElemW'(pitch) <<< HalfShift);
    end else if (load_valid && load_tag.last_beam) begin
      element_q <= element_q + ElemW'(pitch);
    end
  end

  // ---------------------------------------------------------------------------
  // Load
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_o <= '0;
    end else begin
      load_o.valid <= load_valid;
      load_o.lane <= load_tag.lane;
      load_o.slot <= load_tag.slot;
      load_o.tap <= TAP_POS_W'(tap_q[2]);
      load_o.term <= TERM_W'(midpoint_sum >>> (FracW - TERM_FRAC));
      load_o.pair_term <= PAIR_TERM_W'(product) +
          (PAIR_TERM_W'(channel_term_q >>> 13) << (TERM_FRAC - CHANNEL_TERM_FRAC));
      load_o.element_pos <= POS_W'(element_q >>> 18);
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  start_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_q == StIdle);

  // The remainder of the square root is at most twice the root
  root_remainder_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      root_valid |-> root_remainder <= LastRemW'({root, 1'b0}));

  // The back end counts the slots in the order they were issued
  no_root_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !root_valid);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
