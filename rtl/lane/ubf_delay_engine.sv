// Focus delay engine of one lane.
//
// Each pair keeps its tap position K, the midpoint variable h = 256 d^2 - Z^2 with
// Z = 16 T + 1/2 - K, and the pair term R = T1 K in a register file. In its slot a
// pair is read, h takes the step increment, six non-restoring moves of 32 down to 1
// and a final correction find the largest K with Z >= 0 or h >= 0, and R and the
// folded h + 32 R are written back within the period. Loads replace the write-back.
module ubf_delay_engine
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                        [lane_w(Cfg)-1:0] lane_index_i,
    // Only the capture index and the transmit slope are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_lane_ctx_t                                 lane_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ubf_delay_pkg::delay_bcast_t                   delay_bcast_i,
    // The element position is kept by the apodization.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_delay_pkg::delay_load_t                    delay_load_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubf_tap_t                                      tap_o
);

  import ubf_delay_pkg::*;

  localparam int unsigned Pairs = pairs_per_lane(Cfg);
  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned ChannelW = (ChannelsPerLane <= 1) ? 1 : $clog2(ChannelsPerLane);
  localparam int unsigned AddrW = (Pairs <= 2) ? 1 : $clog2(Pairs);
  localparam int unsigned Moves = SEARCH_MOVES;

  localparam int unsigned KW = TAP_POS_W;
  localparam int unsigned HW = TERM_W;
  localparam int unsigned ZW = TX16_W;
  localparam int unsigned ZFrac = TX16_FRAC;
  localparam int unsigned RW = PRODUCT_W;
  // Offset of the search from the K read, and the clamped integer part of Z
  localparam int unsigned OW = Moves + 2;
  // R is split so that its late part fills one word of 46 bits
  localparam int unsigned RLateW = 46;
  localparam int unsigned REarlyW = RW - RLateW;
  localparam int unsigned StateW = REarlyW + HW + KW;
  // Pass stages: c0 broadcast, c1 step, c2 to c7 moves, c8 correction,
  // c9 product, c10 fold, c11 write-back
  localparam int unsigned FoldStage = Moves + 4;
  localparam int unsigned WriteStage = Moves + 5;

  typedef logic [HW-1:0] term_t;

  if (WriteStage != LOAD_LAG || Moves + 3 != DELAY_LATENCY || TERM_FRAC + 5 != PRODUCT_FRAC)
  begin : g_timing_check
    $error("ubf_delay_engine: pipeline or formats do not match ubf_delay_pkg");
  end

  // Three-operand sum through one carry-save layer; the spare carry LSB takes cin
  function automatic term_t add3(input term_t a, input term_t b, input term_t c, input logic cin);
    term_t sum;
    term_t carry;
    sum = a ^ b ^ c;
    carry = (((a & b) | (a & c) | (b & c)) << 1) | term_t'(cin);
    return sum + carry;
  endfunction

  typedef logic [SLOTS-1:0][ChannelW-1:0] slot_table_t;

  function automatic slot_table_t channel_table();
    slot_table_t table_value;
    for (int slot = 0; slot < SLOTS; slot++) begin
      table_value[slot] = ChannelW'(slot_channel(Cfg, 0, slot) % ChannelsPerLane);
    end
    return table_value;
  endfunction

  localparam slot_table_t ChannelOfSlot = channel_table();

  // Control of one pass
  typedef struct packed {
    logic              access;
    logic              search;
    logic [SLOT_W-1:0] slot;
  } pass_t;

  // ---------------------------------------------------------------------------
  // Loads and per-channel terms
  // ---------------------------------------------------------------------------

  logic load_hit;
  logic signed [ChannelsPerLane-1:0][CHANNEL_TERM_W-1:0] channel_term_q;

  assign load_hit = delay_load_i.valid && (7'(lane_index_i) == delay_load_i.lane);

  always_ff @(posedge clk) begin
    if (load_hit) begin
      channel_term_q[ChannelOfSlot[delay_load_i.slot]] <= delay_load_i.channel_term;
    end
  end

  // ---------------------------------------------------------------------------
  // c0: broadcast, state read
  // ---------------------------------------------------------------------------

  pass_t pass_q[WriteStage];

  logic state_re;
  logic [StateW-1:0] state_rdata;
  logic state_we;
  logic [AddrW-1:0] state_waddr;
  logic [StateW-1:0] state_wdata;

  assign state_re = delay_bcast_i.valid && delay_bcast_i.active;

  ubf_ram_1r1w #(
      .Depth(Pairs),
      .Width(StateW)
  ) u_state_ram (
      .clk    (clk),
      .we_i   (state_we),
      .waddr_i(state_waddr),
      .wdata_i(state_wdata),
      .wmask_i('1),
      .re_i   (state_re),
      .raddr_i(AddrW'(delay_bcast_i.slot)),
      .rdata_o(state_rdata)
  );

  // Step increment operands, zero unless the pass steps beyond step 0
  logic step_update;
  logic update_q;
  term_t beam_step_q;
  logic [ZW-1:0] tx_q;

  assign step_update = delay_bcast_i.valid && delay_bcast_i.active && delay_bcast_i.step &&
      !delay_bcast_i.first;

  always_ff @(posedge clk) begin
    update_q <= step_update;
    beam_step_q <= '0;
    if (step_update) begin
      beam_step_q <= term_t'(delay_bcast_i.beam_term) << (TERM_FRAC - BEAM_TERM_FRAC);
    end
    tx_q <= delay_bcast_i.tx16;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q[0] <= '0;
    end else begin
      pass_q[0].access <= state_re;
      pass_q[0].search <= state_re && delay_bcast_i.step;
      pass_q[0].slot <= delay_bcast_i.slot;
    end
  end

  for (genvar stage = 1; stage < WriteStage; stage++) begin : g_pass
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) pass_q[stage] <= '0;
      else pass_q[stage] <= pass_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // c1: step increment and Z0 = 16 T + 1/2 - K of the K read
  // ---------------------------------------------------------------------------

  logic [KW-1:0] read_tap;
  term_t read_term;
  logic [REarlyW-1:0] read_product_early;

  assign {read_product_early, read_term, read_tap} = state_rdata;

  // Search registers, index k holds the state before the move of 2^(Moves-1-k)
  term_t search_term_q[Moves+1];
  logic [ZW-1:0] search_z_q[Moves+1];
  logic [KW-1:0] search_tap_q[Moves+1];
  logic signed [OW-1:0] search_offset_q[Moves+1];
  logic signed [OW-1:0] search_limit_q[Moves+1];
  logic search_z_nonneg_q[Moves+1];
  logic [REarlyW-1:0] search_product_q[Moves+1];

  term_t channel_step;
  logic signed [KW-1:0] z_int;
  logic signed [OW-1:0] limit;

  localparam logic signed [KW-1:0] LimitMax = KW'(1 << Moves);

  // Adding 1/2 to 16 T flips the half bit and carries it into the integer part.
  always_comb begin
    channel_step = '0;
    if (update_q) begin
      channel_step = term_t'(signed'(channel_term_q[ChannelOfSlot[pass_q[0].slot]])) <<
          (TERM_FRAC - CHANNEL_TERM_FRAC);
    end
    z_int = tx_q[ZW-1:ZFrac] + KW'(tx_q[ZFrac-1]) - read_tap;
    if (z_int > LimitMax) limit = OW'(LimitMax);
    else if (z_int < -LimitMax) limit = -OW'(LimitMax);
    else limit = OW'(z_int);
  end

  always_ff @(posedge clk) begin
    search_term_q[0] <= add3(read_term, channel_step, beam_step_q, 1'b0);
    search_z_q[0] <= {z_int, !tx_q[ZFrac-1], tx_q[ZFrac-2:0]};
    search_tap_q[0] <= read_tap;
    search_offset_q[0] <= '0;
    search_limit_q[0] <= limit;
    search_z_nonneg_q[0] <= limit >= 0;
    search_product_q[0] <= read_product_early;
  end

  // ---------------------------------------------------------------------------
  // c2 to c7: non-restoring moves
  // ---------------------------------------------------------------------------

  // At K + offset, Z = Z0 - offset, and a move by delta adds
  // 2 delta Z0 - delta (2 offset + delta) to h. Z >= 0 exactly when
  // offset <= floor(Z0), so the test uses floor(Z0) clamped to the reach of the
  // search.
  for (genvar k = 0; k < Moves; k++) begin : g_move
    localparam int unsigned Shift = Moves - 1 - k;

    logic search;
    logic up;
    term_t z_operand;
    term_t constant_operand;
    logic signed [OW-1:0] offset_next;
    logic signed [OW:0] margin;

    assign search = pass_q[k+1].search;

    // The position passes when Z >= 0 or h >= 0, and then the search moves up
    assign up = search_z_nonneg_q[k] || !search_term_q[k][HW-1];

    always_comb begin
      logic signed [2*Moves+2:0] offset_term;

      z_operand = term_t'(signed'(search_z_q[k])) << Shift;
      offset_term = (2 * Moves + 3)'(search_offset_q[k]) <<< (Shift + 1);
      if (up) offset_term = -offset_term;
      else z_operand = ~z_operand;
      offset_term = offset_term - (2 * Moves + 3)'(1 << (2 * Shift));
      constant_operand = term_t'(offset_term) << TERM_FRAC;
      if (!search) begin
        z_operand = '0;
        constant_operand = '0;
      end

      offset_next = search_offset_q[k];
      if (search) begin
        offset_next = up ? search_offset_q[k] + OW'(1 << Shift) :
            search_offset_q[k] - OW'(1 << Shift);
      end
      margin = (OW + 1)'(search_limit_q[k]) - (OW + 1)'(offset_next);
    end

    always_ff @(posedge clk) begin
      search_term_q[k+1] <= add3(search_term_q[k], z_operand, constant_operand, search && !up);
      search_z_q[k+1] <= search_z_q[k];
      search_tap_q[k+1] <= search_tap_q[k];
      search_offset_q[k+1] <= offset_next;
      search_limit_q[k+1] <= search_limit_q[k];
      search_z_nonneg_q[k+1] <= margin >= 0;
      search_product_q[k+1] <= search_product_q[k];
    end
  end

  // ---------------------------------------------------------------------------
  // c8: correction, tap position and carry-save sum of T1 times the change of K
  // ---------------------------------------------------------------------------

  // After the moves the answer is the position reached or the one below it
  logic final_search;
  logic correct;
  logic signed [OW-1:0] change;

  assign final_search = pass_q[Moves+1].search;
  assign correct = final_search && !search_z_nonneg_q[Moves] && search_term_q[Moves][HW-1];
  assign change = search_offset_q[Moves] - OW'(correct);

  localparam int unsigned TapSumW = SAMPLE_INDEX_W + PHASE_W;

  logic [KW-1:0] final_tap;
  logic [TapSumW-1:0] tap_sum;

  assign final_tap = search_tap_q[Moves] + KW'(change);
  assign tap_sum = TapSumW'(final_tap) + (TapSumW'(lane_ctx_i.capture_index) << PHASE_W);

  // Offsets are odd after the moves, offset = 2 B - (2^Moves - 1), so the change
  // of K is 2 B - 2^Moves + 1 - correct and B holds one bit per upward move.
  function automatic int unsigned rows_after(input int unsigned rows, input int unsigned levels);
    int unsigned count;
    count = rows;
    for (int unsigned level = 0; level < levels; level++) count = 2 * (count / 3) + count % 3;
    return count;
  endfunction

  function automatic int unsigned tree_levels(input int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count = rows;
    levels = 0;
    while (count > 2) begin
      count = 2 * (count / 3) + count % 3;
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned TreeRows = Moves + 2;
  localparam int unsigned TreeLevels = tree_levels(TreeRows);

  logic [Moves:0] up_moves;
  logic [RW-1:0] slope;
  logic [RW-1:0] partial[TreeRows];

  assign up_moves = (Moves + 1)'(search_offset_q[Moves] + OW'((1 << Moves) - 1)) >> 1;
  assign slope = RW'(signed'(lane_ctx_i.tx_slope));

  always_comb begin
    for (int bit_index = 0; bit_index < Moves; bit_index++) begin
      partial[bit_index] = (final_search && up_moves[bit_index]) ? slope << (bit_index + 1) : '0;
    end
    partial[Moves] = final_search ? ~(slope << Moves) : '0;
    partial[Moves+1] = (final_search && !correct) ? slope : '0;
  end

  // Carry-save tree over the partial terms
  for (genvar level = 0; level <= TreeLevels; level++) begin : g_tree
    localparam int unsigned Rows = rows_after(TreeRows, level);
    logic [RW-1:0] row[Rows];

    if (level == 0) begin : g_leaf
      for (genvar index = 0; index < Rows; index++) begin : g_row
        assign row[index] = partial[index];
      end
    end else begin : g_layer
      localparam int unsigned Above = rows_after(TreeRows, level - 1);

      for (genvar group = 0; group < Above / 3; group++) begin : g_group
        logic [RW-1:0] a, b, c;
        assign a = g_tree[level-1].row[3*group];
        assign b = g_tree[level-1].row[3*group+1];
        assign c = g_tree[level-1].row[3*group+2];
        assign row[2*group] = a ^ b ^ c;
        assign row[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar rest = 0; rest < Above % 3; rest++) begin : g_rest
        assign row[2*(Above/3)+rest] = g_tree[level-1].row[3*(Above/3)+rest];
      end
    end
  end

  term_t settled_term_q;
  logic [ZW-1:0] settled_z_q;
  logic signed [OW-1:0] settled_offset_q;
  logic settled_correct_q;
  logic [KW-1:0] settled_tap_q;
  logic [REarlyW-1:0] settled_product_q;
  logic [RW-1:0] product_sum_q;
  logic [RW-1:0] product_carry_q;
  logic product_cin_q;

  always_ff @(posedge clk) begin
    settled_term_q <= search_term_q[Moves];
    settled_z_q <= search_z_q[Moves];
    settled_offset_q <= search_offset_q[Moves];
    settled_correct_q <= correct;
    settled_tap_q <= final_tap;
    settled_product_q <= search_product_q[Moves];
    product_sum_q <= g_tree[TreeLevels].row[0];
    product_carry_q <= g_tree[TreeLevels].row[1];
    product_cin_q <= final_search;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_o <= '0;
    end else begin
      tap_o.valid <= final_search;
      tap_o.index <= tap_sum[PHASE_W+:SAMPLE_INDEX_W];
      tap_o.phase <= tap_sum[PHASE_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // c9: R + T1 times the change of K with the late part of R read in c8, and the
  // correction of h in carry-save form
  // ---------------------------------------------------------------------------

  logic product_re;
  logic [RLateW-1:0] product_rdata;
  logic product_we;
  logic [AddrW-1:0] product_waddr;
  logic [RLateW-1:0] product_wdata;

  // The file enables are held off while rst_n is low, before the pass registers
  // have been reset.
  assign product_re = pass_q[Moves+1].access && rst_n;

  ubf_ram_1r1w #(
      .Depth(Pairs),
      .Width(RLateW)
  ) u_product_ram (
      .clk    (clk),
      .we_i   (product_we),
      .waddr_i(product_waddr),
      .wdata_i(product_wdata),
      .wmask_i('1),
      .re_i   (product_re),
      .raddr_i(AddrW'(pass_q[Moves+1].slot)),
      .rdata_o(product_rdata)
  );

  logic [RW-1:0] product_read;
  term_t folded_term_d;
  logic [RW-1:0] product_q;
  term_t product_term_sum_q;
  term_t product_term_carry_q;
  logic [KW-1:0] product_tap_q;

  assign product_read = {product_rdata, settled_product_q};

  // One move down adds 2 offset - 1 - 2 Z0 to h
  logic signed [OW:0] correct_offset;

  assign correct_offset = ((OW + 1)'(settled_offset_q) <<< 1) - (OW + 1)'(1);

  always_ff @(posedge clk) begin
    term_t z_operand;
    term_t constant_operand;
    z_operand = '0;
    constant_operand = '0;
    if (settled_correct_q) begin
      z_operand = ~term_t'(signed'(settled_z_q));
      constant_operand = term_t'(correct_offset) << TERM_FRAC;
    end
    product_q <= add3(product_read, product_sum_q, product_carry_q, product_cin_q);
    product_term_sum_q <= settled_term_q ^ z_operand ^ constant_operand;
    product_term_carry_q <= (((settled_term_q & z_operand) | (settled_term_q & constant_operand) |
                              (z_operand & constant_operand)) << 1) | term_t'(settled_correct_q);
    product_tap_q <= settled_tap_q;
  end

  // ---------------------------------------------------------------------------
  // c10: fold 32 R into h for the next step
  // ---------------------------------------------------------------------------

  // With h in 2^-27 and R in 2^-32, 32 R has the same integer as R.
  logic [RW-1:0] write_product_q;
  term_t write_term_q;
  logic [KW-1:0] write_tap_q;

  assign folded_term_d = add3(product_term_sum_q, product_term_carry_q,
                             pass_q[FoldStage-1].search ? term_t'(product_q) : '0, 1'b0);

  always_ff @(posedge clk) begin
    write_term_q <= folded_term_d;
    write_product_q <= product_q;
    write_tap_q <= product_tap_q;
  end

  // ---------------------------------------------------------------------------
  // c11: write-back, or the load in its place
  // ---------------------------------------------------------------------------

  pass_t write_pass;

  assign write_pass = pass_q[WriteStage-1];
  assign state_we = write_pass.access && rst_n;
  assign state_waddr = AddrW'(write_pass.slot);
  assign product_we = state_we;
  assign product_waddr = state_waddr;

  always_comb begin
    if (load_hit) begin
      state_wdata = {delay_load_i.product[REarlyW-1:0], delay_load_i.term, delay_load_i.tap};
      product_wdata = delay_load_i.product[RW-1:REarlyW];
    end else begin
      state_wdata = {write_product_q[REarlyW-1:0], write_term_q, write_tap_q};
      product_wdata = write_product_q[RW-1:REarlyW];
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  logic [DELAY_LATENCY-1:0] bcast_search_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bcast_search_q <= '0;
    else begin
      bcast_search_q <= {
        bcast_search_q[DELAY_LATENCY-2:0],
        delay_bcast_i.valid && delay_bcast_i.step && delay_bcast_i.active
      };
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      tap_o.valid == bcast_search_q[DELAY_LATENCY-1]);

  // Loads arrive LOAD_LAG cycles after the broadcast of their slot, in a pass without a step
  assert property (@(posedge clk) disable iff (!rst_n)
      load_hit |-> write_pass.access && !write_pass.search &&
      (write_pass.slot == delay_load_i.slot));

  assert property (@(posedge clk) disable iff (!rst_n)
      delay_bcast_i.valid && delay_bcast_i.active |-> slot_active(
      Cfg, 32'(delay_bcast_i.slot)
  ));

  // One writer: every read returns the last write-back of its slot, which is the
  // loop's own result or a load, and the write-back came one period earlier.
  logic [StateW-1:0] state_shadow[Pairs];
  logic [RLateW-1:0] product_shadow[Pairs];
  logic [Pairs-1:0] shadow_valid;
  logic [Pairs-1:0][3:0] shadow_age;
  logic state_expect_valid_q;
  logic [StateW-1:0] state_expect_q;
  logic product_expect_valid_q;
  logic [RLateW-1:0] product_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid <= '0;
      shadow_age <= '0;
      state_expect_valid_q <= 1'b0;
      product_expect_valid_q <= 1'b0;
    end else begin
      for (int pair = 0; pair < Pairs; pair++) begin
        if (shadow_age[pair] != 4'hf) shadow_age[pair] <= shadow_age[pair] + 1'b1;
      end
      if (state_we) begin
        state_shadow[state_waddr] <= state_wdata;
        product_shadow[state_waddr] <= product_wdata;
        shadow_valid[state_waddr] <= 1'b1;
        shadow_age[state_waddr] <= '0;
      end
      state_expect_valid_q <= state_re && shadow_valid[AddrW'(delay_bcast_i.slot)];
      state_expect_q <= state_shadow[AddrW'(delay_bcast_i.slot)];
      product_expect_valid_q <= product_re && shadow_valid[AddrW'(pass_q[Moves+1].slot)];
      product_expect_q <= product_shadow[AddrW'(pass_q[Moves+1].slot)];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && state_expect_valid_q) begin
      assert (state_rdata == state_expect_q)
      else $error("ubf_delay_engine: state read differs from the last write-back of its slot");
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      state_expect_valid_q |-> state_rdata == state_expect_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      product_expect_valid_q |-> product_rdata == product_expect_q);

  assert property (@(posedge clk) disable iff (!rst_n)
      state_re && shadow_valid[AddrW'(delay_bcast_i.slot)] |->
      shadow_age[AddrW'(delay_bcast_i.slot)] == 4'(SLOTS - WriteStage - 1));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
