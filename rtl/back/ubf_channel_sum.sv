// Adder tree over the lanes and per-beam accumulators over the slots of a step.
//
// Every cycle a carry-save tree reduces the lane outputs of one slot to two
// terms, registered every few levels, and a carry-propagate stage forms the
// slot's partial sum. The accumulator of the slot's beam adds the partial sums
// of that beam's channel offsets, and the beam's sum leaves at its last offset.
module ubf_channel_sum
  import ubf_pkg::*;
#(
    parameter ubf_pkg::ubf_cfg_t Cfg = ubf_pkg::UBF_LARGE
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic signed   [      Cfg.lanes-1:0][LANE_OUT_W-1:0] lane_out_i,
    input  logic          [      Cfg.lanes-1:0]                 window_error_i,
    input  ubf_slot_tag_t                                       slot_tag_i,
    output logic signed   [beam_sum_w(Cfg)-1:0]                 beam_sum_o,
    output ubf_beam_tag_t                                       beam_tag_o
);

  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Beams = Cfg.beams;
  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned BeamSumW = beam_sum_w(Cfg);
  localparam int unsigned TreeW = LANE_OUT_W + clog2_min1(Lanes);
  localparam int unsigned BeamW = beam_w(Cfg);
  localparam int unsigned OffsetW = clog2_min1(ChannelsPerLane);
  localparam int unsigned LevelsPerStage = 4;

  // Tree shape
  function automatic int unsigned terms_after(input int unsigned levels);
    int unsigned terms = (Lanes < 2) ? 2 : Lanes;
    for (int unsigned level = 0; level < levels; level++) begin
      if (terms > 2) terms = (terms / 3) * 2 + terms % 3;
    end
    return terms;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels = 0;
    while (terms_after(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned Levels = tree_levels();

  // Slot map as constant tables
  typedef logic [SLOTS-1:0][BeamW-1:0] beam_table_t;
  typedef logic [SLOTS-1:0][OffsetW-1:0] offset_table_t;

  function automatic beam_table_t beam_table();
    beam_table_t table_value = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      table_value[slot] = BeamW'(slot_beam(Cfg, slot));
    end
    return table_value;
  endfunction

  function automatic offset_table_t offset_table();
    offset_table_t table_value = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      table_value[slot] = OffsetW'(slot_channel(Cfg, 0, slot));
    end
    return table_value;
  endfunction

  localparam beam_table_t BeamOfSlot = beam_table();
  localparam offset_table_t OffsetOfSlot = offset_table();

  // Input register
  logic [terms_after(0)-1:0][TreeW-1:0] input_terms_q;
  ubf_slot_tag_t input_tag_q;
  logic input_window_error_q;

  always_ff @(posedge clk) begin
    input_terms_q <= '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      input_terms_q[lane] <= TreeW'($signed(lane_out_i[lane]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_tag_q <= '0;
      input_window_error_q <= 1'b0;
    end else begin
      input_tag_q <= slot_tag_i;
      input_window_error_q <= |window_error_i;
    end
  end

  // Carry-save levels, registered every LevelsPerStage levels and after the last
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Terms = terms_after(level);
    logic [Terms-1:0][TreeW-1:0] terms;
    ubf_slot_tag_t tag;
    logic window_error;

    if (level == 0) begin : g_input
      assign terms = input_terms_q;
      assign tag = input_tag_q;
      assign window_error = input_window_error_q;
    end else begin : g_reduce
      localparam int unsigned InTerms = terms_after(level - 1);
      localparam int unsigned Groups = InTerms / 3;
      localparam bit Registered = (level % LevelsPerStage == 0) || (level == Levels);
      logic [Terms-1:0][TreeW-1:0] reduced;

      for (genvar group = 0; group < Groups; group++) begin : g_compress
        logic [TreeW-1:0] a;
        logic [TreeW-1:0] b;
        logic [TreeW-1:0] c;
        logic [TreeW-2:0] majority;
        assign a = g_level[level-1].terms[3*group];
        assign b = g_level[level-1].terms[3*group+1];
        assign c = g_level[level-1].terms[3*group+2];
        assign reduced[2*group] = a ^ b ^ c;
        assign majority = (a[TreeW-2:0] & b[TreeW-2:0]) | (a[TreeW-2:0] & c[TreeW-2:0]) |
            (b[TreeW-2:0] & c[TreeW-2:0]);
        assign reduced[2*group+1] = {majority, 1'b0};
      end

      for (genvar rest = 0; rest < InTerms % 3; rest++) begin : g_pass
        assign reduced[2*Groups+rest] = g_level[level-1].terms[3*Groups+rest];
      end

      if (Registered) begin : g_stage
        ubf_slot_tag_t tag_q;
        logic window_error_q;
        logic [Terms-1:0][TreeW-1:0] terms_q;

        always_ff @(posedge clk) begin
          terms_q <= reduced;
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tag_q <= '0;
            window_error_q <= 1'b0;
          end else begin
            tag_q <= g_level[level-1].tag;
            window_error_q <= g_level[level-1].window_error;
          end
        end

        assign terms = terms_q;
        assign tag = tag_q;
        assign window_error = window_error_q;
      end else begin : g_wire
        assign terms = reduced;
        assign tag = g_level[level-1].tag;
        assign window_error = g_level[level-1].window_error;
      end
    end
  end

  // Carry-propagate stage
  logic signed [TreeW-1:0] partial_q;
  ubf_slot_tag_t partial_tag_q;
  logic partial_window_error_q;

  always_ff @(posedge clk) begin
    partial_q <= g_level[Levels].terms[0] + g_level[Levels].terms[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_tag_q <= '0;
      partial_window_error_q <= 1'b0;
    end else begin
      partial_tag_q <= g_level[Levels].tag;
      partial_window_error_q <= g_level[Levels].window_error;
    end
  end

  // Per-beam accumulators
  logic [BeamW-1:0] beam;
  logic [OffsetW-1:0] offset;
  logic last_offset;
  logic continues;
  logic signed [BeamSumW-1:0] acc_q[Beams];
  logic [Beams-1:0][OffsetW-1:0] expected_offset_q;
  logic [Beams-1:0] acc_window_error_q;
  logic signed [BeamSumW:0] sum_wide;
  logic signed [BeamSumW-1:0] sum;
  logic sum_window_error;

  assign beam = BeamOfSlot[partial_tag_q.slot];
  assign offset = OffsetOfSlot[partial_tag_q.slot];
  assign last_offset = (offset == OffsetW'(ChannelsPerLane - 1));

  // A slot only adds onto the beam's accumulator when it is the next offset in
  // order, so a broken tag sequence can never sum more than one step's channels.
  assign continues = (offset != '0) && (expected_offset_q[beam] == offset);

  always_comb begin
    sum_wide = (BeamSumW + 1)'(partial_q);
    sum_window_error = partial_window_error_q;
    if (continues) begin
      sum_wide = sum_wide + (BeamSumW + 1)'(acc_q[beam]);
      sum_window_error = sum_window_error | acc_window_error_q[beam];
    end
  end

  assign sum = sum_wide[BeamSumW-1:0];

  always_ff @(posedge clk) begin
    if (partial_tag_q.valid && !last_offset) acc_q[beam] <= sum;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_offset_q  <= '0;
      acc_window_error_q <= '0;
    end else if (partial_tag_q.valid) begin
      expected_offset_q[beam]  <= last_offset ? '0 : offset + OffsetW'(1);
      acc_window_error_q[beam] <= sum_window_error;
    end
  end

  // Output register
  logic signed [BeamSumW-1:0] beam_sum_q;
  ubf_beam_tag_t beam_tag_q;

  always_ff @(posedge clk) begin
    if (partial_tag_q.valid && last_offset) beam_sum_q <= sum;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beam_tag_q <= '0;
    end else begin
      beam_tag_q <= '0;
      if (partial_tag_q.valid && last_offset) begin
        beam_tag_q.valid <= 1'b1;
        beam_tag_q.beam <= 3'(beam);
        beam_tag_q.first <= partial_tag_q.first;
        beam_tag_q.last <= partial_tag_q.last;
        beam_tag_q.index <= partial_tag_q.index;
        beam_tag_q.ctx <= partial_tag_q.ctx;
        beam_tag_q.window_error <= sum_window_error;
      end
    end
  end

  assign beam_sum_o = beam_sum_q;
  assign beam_tag_o = beam_tag_q;

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  accumulator_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      partial_tag_q.valid |-> sum_wide[BeamSumW] == sum_wide[BeamSumW-1]);

  tag_on_active_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_tag_i.valid |-> slot_active(
      Cfg, 32'(slot_tag_i.slot)
  ));

  offsets_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      partial_tag_q.valid && offset != '0 |-> continues);
  // verilator lint_on SYNCASYNCNET
`endif

`ifdef FORMAL
  // Immediate twin of accumulator_no_overflow for the proof tools
  always_comb begin
    if (partial_tag_q.valid) begin
      accumulator_fits : assert (sum_wide[BeamSumW] == sum_wide[BeamSumW-1]);
    end
  end
`endif

endmodule
