// One build of the channel sum against a plain integer sum of its lane outputs.
module channel_sum_harness
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned Seed = 1,
    parameter string Name = "large",
    parameter int unsigned Steps = 3000
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int Lanes = Cfg.lanes;
  localparam int Beams = Cfg.beams;
  localparam int ChannelsPerLane = channels_per_lane(Cfg);
  localparam int Pairs = ChannelsPerLane * Beams;
  localparam int BeamSumW = beam_sum_w(Cfg);
  localparam int LaneMax = (1 << (LANE_OUT_W - 1)) - 1;
  localparam int LaneMin = -(1 << (LANE_OUT_W - 1));

  logic rst_n = 1'b0;
  logic signed [Lanes-1:0][LANE_OUT_W-1:0] lane_out = '0;
  logic [Lanes-1:0] window_error = '0;
  ubf_slot_tag_t slot_tag = '0;
  logic signed [BeamSumW-1:0] beam_sum;
  ubf_beam_tag_t beam_tag;

  ubf_channel_sum #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_out_i    (lane_out),
      .window_error_i(window_error),
      .slot_tag_i    (slot_tag),
      .beam_sum_o    (beam_sum),
      .beam_tag_o    (beam_tag)
  );

  typedef struct {
    longint sum;
    int beam;
    bit first;
    bit last;
    int index;
    int ctx;
    bit window_error;
  } expected_t;

  // Cycles from the slot tag of a beam's last channel offset to its sum
  function automatic int latency();
    int terms = (Lanes < 2) ? 2 : Lanes;
    int levels = 0;
    while (terms > 2) begin
      terms = (terms / 3) * 2 + terms % 3;
      levels++;
    end
    return 3 + (levels + 3) / 4;
  endfunction

  expected_t expected[$];
  time due[$];
  int failures = 0;
  int checked = 0;
  int resets = 0;
  bit extremes_seen[2];

  function automatic void fail(string message);
    failures++;
    if (failures <= 10) $display("MISMATCH %s: %s", Name, message);
  endfunction

  function automatic int lane_value(int mode);
    case (mode)
      0: return int'($urandom_range(LaneMax - LaneMin)) + LaneMin;
      1: return LaneMax;
      2: return LaneMin;
      3: return ($urandom_range(1) == 1) ? LaneMax : LaneMin;
      default: return int'($urandom_range(64)) - 32;
    endcase
  endfunction

  // Checker
  always @(negedge clk) begin
    if (rst_n && beam_tag.valid) begin
      if (due.size() == 0 || due.pop_front() != $time)
        fail($sformatf("beam sum not %0d cycles after its last slot", latency()));
    end
    if (rst_n && beam_tag.valid) begin
      if (expected.size() == 0) begin
        fail("output with nothing expected");
      end else begin
        expected_t item;
        item = expected.pop_front();
        if (longint'(beam_sum) != item.sum)
          fail($sformatf(
               "beam %0d index %0d sum %0d, expected %0d", item.beam, item.index, beam_sum, item.sum
               ));
        if (beam_tag.beam != 3'(item.beam) || beam_tag.first != item.first ||
            beam_tag.last != item.last || beam_tag.index != COUNT_W'(item.index) ||
            beam_tag.ctx != CONTEXT_INDEX_W'(item.ctx) ||
            beam_tag.window_error != item.window_error)
          fail($sformatf(
               "tag beam %0d index %0d first %b last %b ctx %0d werr %b, expected %p",
               beam_tag.beam,
               beam_tag.index,
               beam_tag.first,
               beam_tag.last,
               beam_tag.ctx,
               beam_tag.window_error,
               item
               ));
        if (item.sum == longint'(LaneMax) * Lanes * ChannelsPerLane) extremes_seen[0] = 1'b1;
        if (item.sum == longint'(LaneMin) * Lanes * ChannelsPerLane) extremes_seen[1] = 1'b1;
        checked++;
      end
    end
  end

  // One step: every active slot in order, then the expected beam sums
  // A reset_slot of 0 to 15 resets the unit in that slot of the step
  task automatic drive_step(int index, bit first, bit last, int ctx, int reset_slot);
    int mode;
    expected_t sums[Beams];
    mode = int'($urandom_range(5));
    for (int beam = 0; beam < Beams; beam++) begin
      sums[beam].sum = 0;
      sums[beam].beam = beam;
      sums[beam].first = first;
      sums[beam].last = last;
      sums[beam].index = index;
      sums[beam].ctx = ctx;
      sums[beam].window_error = 1'b0;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      @(negedge clk);
      if (slot == reset_slot) begin
        rst_n = 1'b0;
        expected.delete();
        due.delete();
        resets++;
      end
      slot_tag = '0;
      lane_out = 'x;
      window_error = '0;
      if (slot < Pairs) begin
        int beam = slot % Beams;
        slot_tag.valid = 1'b1;
        slot_tag.slot  = SLOT_W'(slot);
        slot_tag.first = first;
        slot_tag.last  = last;
        slot_tag.index = COUNT_W'(index);
        slot_tag.ctx   = CONTEXT_INDEX_W'(ctx);
        for (int lane = 0; lane < Lanes; lane++) begin
          int value = lane_value(mode);
          lane_out[lane] = LANE_OUT_W'(value);
          sums[beam].sum = sums[beam].sum + value;
          if ($urandom_range(199) == 0) begin
            window_error[lane] = 1'b1;
            sums[beam].window_error = 1'b1;
          end
        end
        if (slot / Beams == ChannelsPerLane - 1 && rst_n) begin
          expected.push_back(sums[beam]);
          due.push_back($time + 2 * latency());
        end
      end
    end
    if (!rst_n) begin
      @(negedge clk);
      slot_tag = '0;
      rst_n = 1'b1;
    end
  endtask

  task automatic idle_period();
    repeat (SLOTS) begin
      @(negedge clk);
      slot_tag = '0;
      lane_out = 'x;
      window_error = $urandom;
    end
  endtask

  initial begin
    done_o = 1'b0;
    void'($urandom(Seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int step = 0; step < Steps; step++) begin
      int count = int'($urandom_range(1, 40));
      for (int index = 0; index < count && step < Steps; index++, step++) begin
        drive_step(index, index == 0, index == count - 1, step % CONTEXTS, ($urandom_range(499
                   ) == 0) ? int'($urandom_range(SLOTS - 1)) : -1);
        if ($urandom_range(3) == 0) idle_period();
      end
    end
    idle_period();
    idle_period();
    if (expected.size() != 0) fail($sformatf("%0d sums never came out", expected.size()));
    if (!extremes_seen[0] || !extremes_seen[1]) fail("extreme sums not reached");
    if (resets == 0) fail("no reset in mid-step");
    $display("%s: %0d beam sums checked across %0d resets", Name, checked, resets);
    errors_o = failures;
    checks_o = checked;
    done_o   = 1'b1;
  end

endmodule
