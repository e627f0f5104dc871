// Test-pattern source of the ingress: per-frame settings, impulse timing and the samples
// of one channel group.
//
// The settings of frame k are taken in slot 13 of period k - 2 and passed on in slot 13 of
// period k - 1, which leaves one period to find k mod N with a bit-serial divider. The
// ingress asks for one group of frame k per cycle from slot 14 of period k - 1 on and gives
// back each channel's generator state of frame k - 1, which it keeps in its register file.
module ubf_test_pattern
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    localparam int unsigned Groups = (Cfg.channels < SLOTS) ? Cfg.channels : SLOTS,
    localparam int unsigned GroupSize = Cfg.channels / Groups,
    localparam int unsigned GroupW = clog2_min1(Groups)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  ubf_time_t                                    time_i,
    input  ubf_test_pattern_t                            test_pattern_i,
    output logic                                         active_o,
    input  logic              [        GroupW-1:0]       group_i,
    input  logic              [SAMPLE_INDEX_W-1:0]       frame_i,
    input  logic                                         restart_i,
    input  logic              [     GroupSize-1:0][SAMPLE_W-1:0] state_i,
    output logic              [     GroupSize-1:0][SAMPLE_W-1:0] state_o,
    output logic              [     GroupSize-1:0][SAMPLE_W-1:0] sample_o
);

  localparam logic [SLOT_W-1:0] SettingSlot = SLOT_W'(13);
  localparam logic [SLOT_W-1:0] DivideSlot = SLOT_W'(14);
  localparam int unsigned RemainderW = TEST_INTERVAL_W + 1;
  localparam logic [SAMPLE_W-1:0] SeedBase = SAMPLE_W'(12'h800);

  // x^12 + x^6 + x^4 + x + 1, twelve steps per frame
  function automatic logic [SAMPLE_W-1:0] prbs_advance(input logic [SAMPLE_W-1:0] state);
    logic [SAMPLE_W-1:0] bits;
    bits = state;
    for (int step = 0; step < SAMPLE_W; step++) begin
      bits = {bits[SAMPLE_W-2:0], bits[11] ^ bits[5] ^ bits[3] ^ bits[0]};
    end
    return bits;
  endfunction

  // The settings are taken from the slot count, so period_start goes unused.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_period_start;
  assign unused_period_start = time_i.period_start;
  // verilator lint_on UNUSEDSIGNAL

  logic take;
  assign take = time_i.running && time_i.slot == SettingSlot;

  // Settings two frames ahead, and those of the frame being generated
  ubf_test_pattern_t ahead_q;
  ubf_test_mode_e mode_q;
  logic [SAMPLE_W-1:0] value_q;
  logic impulse_q;

  // Divider: bit i of the frame index enters in slot 14 + i, MSB first
  logic [SAMPLE_INDEX_W-1:0] dividend_q;
  logic [TEST_INTERVAL_W-1:0] remainder_q;
  logic [SLOT_W-1:0] divide_step;
  logic [SLOT_W-1:0] dividend_bit;
  logic [RemainderW-1:0] divisor;
  logic [RemainderW-1:0] partial;
  logic [RemainderW-1:0] reduced;

  assign divide_step = SLOT_W'(time_i.slot - DivideSlot);
  assign dividend_bit = SLOT_W'(SAMPLE_INDEX_W - 1) - divide_step;
  assign divisor = (ahead_q.interval == '0) ? RemainderW'(1 << TEST_INTERVAL_W) :
      RemainderW'(ahead_q.interval);

  always_comb begin
    partial = {(time_i.slot == DivideSlot) ? '0 : remainder_q,
               dividend_q[dividend_bit]};
    reduced = (partial >= divisor) ? partial - divisor : partial;
  end

  // The last step falls in the setting slot and reads bit 0. Its partial remainder is below
  // twice the divisor, so we find a zero remainder by two compares instead of the subtract.
  logic [RemainderW-1:0] last_partial;
  logic last_divides;

  assign last_partial = {remainder_q, dividend_q[0]};
  assign last_divides = (last_partial == '0) || (last_partial == divisor);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '0;
      mode_q <= TEST_AFE;
      value_q <= '0;
      impulse_q <= 1'b0;
      dividend_q <= '0;
      remainder_q <= '0;
    end else if (time_i.running) begin
      remainder_q <= TEST_INTERVAL_W'(reduced);
      if (take) begin
        ahead_q <= test_pattern_i;
        dividend_q <= time_i.period + SAMPLE_INDEX_W'(2);
        value_q <= ahead_q.value;
        impulse_q <= last_divides;
        unique case (ahead_q.mode)
          TEST_CONSTANT, TEST_RAMP, TEST_PRBS, TEST_IMPULSE: mode_q <= ubf_test_mode_e'(ahead_q.mode);
          default: mode_q <= TEST_AFE;
        endcase
      end
    end
  end

  assign active_o = (mode_q != TEST_AFE);

  // Samples and generator states of one group
  always_comb begin
    for (int member = 0; member < GroupSize; member++) begin
      logic [SAMPLE_W-1:0] channel;
      logic [SAMPLE_W-1:0] seed;
      channel = SAMPLE_W'(group_i) * SAMPLE_W'(GroupSize) + SAMPLE_W'(member);
      seed = SeedBase + channel;
      state_o[member] = (frame_i == '0) ? seed :
          prbs_advance(restart_i ? seed : state_i[member]);

      unique case (mode_q)
        TEST_CONSTANT: sample_o[member] = value_q;
        TEST_RAMP: sample_o[member] = SAMPLE_W'(frame_i) + channel;
        TEST_PRBS: sample_o[member] = state_o[member];
        TEST_IMPULSE: sample_o[member] = impulse_q ? value_q : '0;
        default: sample_o[member] = '0;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  remainder_below_divisor :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_i.running |-> RemainderW'(remainder_q) < divisor || $past(
      take
  ));

  last_step_matches_divider :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> last_divides == (reduced == '0));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
