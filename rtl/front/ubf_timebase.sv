// Slot and sample-period counters of the core clock.
//
// The counters hold slot 0 after reset until the ingress reports the first AFE
// strobe. We then count so that slot 0 falls 8 cycles after that strobe at the
// AFE pins, and run freely from there. Every output is a flop.
module ubf_timebase
  import ubf_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      strobe_seen_i,
    output ubf_time_t time_o
);

  // The ingress reports a pin strobe one cycle late, so slot 15 of the lead-in
  // falls 6 cycles after the report.
  localparam logic [SLOT_W-1:0] LeadInSlot = SLOT_W'(SLOTS - 6);

  typedef enum logic [1:0] {
    TB_WAIT,
    TB_LEAD_IN,
    TB_RUNNING
  } tb_state_e;

  tb_state_e state_q;
  tb_state_e state_d;
  logic [SLOT_W-1:0] count_q;
  logic [SLOT_W-1:0] count_d;
  ubf_time_t time_q;
  ubf_time_t time_d;

  // Lead-in and slot count
  always_comb begin
    state_d = state_q;
    count_d = count_q + SLOT_W'(1);
    unique case (state_q)
      TB_WAIT: begin
        count_d = '0;
        if (strobe_seen_i) begin
          state_d = TB_LEAD_IN;
          count_d = LeadInSlot;
        end
      end
      TB_LEAD_IN: begin
        if (count_q == SLOT_W'(SLOTS - 1)) state_d = TB_RUNNING;
      end
      TB_RUNNING: ;
      default: state_d = TB_WAIT;
    endcase
  end

  // Time outputs
  always_comb begin
    time_d = '0;
    time_d.running = (state_d == TB_RUNNING);
    if (time_d.running) begin
      time_d.slot = count_d;
      time_d.period_start = (count_d == '0);
      time_d.period = time_q.period;
      if (time_q.running && count_d == '0) time_d.period = time_q.period + SAMPLE_INDEX_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TB_WAIT;
      count_q <= '0;
      time_q  <= '0;
    end else begin
      state_q <= state_d;
      count_q <= count_d;
      time_q  <= time_d;
    end
  end

  assign time_o = time_q;

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  slot_held_until_running :
  assert property (@(posedge clk) disable iff (!rst_n) !time_o.running |-> time_o.slot == '0);

  period_start_on_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_o.period_start == (time_o.running && time_o.slot == '0));

  slot_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_o.running |=> time_o.running && time_o.slot == $past(
      time_o.slot
  ) + SLOT_W'(1));

  period_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      time_o.running && time_o.slot == SLOT_W'(SLOTS - 1) |=>
      time_o.period == $past(
      time_o.period
  ) + SAMPLE_INDEX_W'(1));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
