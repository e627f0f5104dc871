// Window table and dead mask of the shadow set, one word per cycle to the lanes.
//
// The sequencer names the word and the lane bank of each cycle of a firing's
// stream, and we send that word of the shadow set with the weights rounded to
// the lanes' format. The shadow set changes only on an acceptance, and the
// sequencer accepts no trigger before the stream is over, so every word comes
// from the set that the firing captured.
module ubf_window_stream
  import ubf_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  ubf_window_read_t   window_read_i,
    // The shadow's other lane settings travel in the firing contexts.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_lane_settings_t lane_settings_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubf_window_load_t   window_load_o
);

  localparam int unsigned WeightDrop = WEIGHT_W - 1 - LANE_WEIGHT_FRAC;
  localparam int unsigned LaneWeightMax = (1 << LANE_WEIGHT_W) - 1;

  function automatic logic [LANE_WEIGHT_W-1:0] lane_weight(input logic [WEIGHT_W-1:0] code);
    logic [WEIGHT_W:0] rounded;
    rounded = ({1'b0, code} + (WEIGHT_W + 1)'(1 << (WeightDrop - 1))) >> WeightDrop;
    return (rounded > (WEIGHT_W + 1)'(LaneWeightMax)) ? LANE_WEIGHT_W'(LaneWeightMax) :
        LANE_WEIGHT_W'(rounded);
  endfunction

  ubf_window_load_t window_load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_load_q <= '0;
    end else begin
      window_load_q <= '0;
      if (window_read_i.valid) begin
        window_load_q.valid <= 1'b1;
        window_load_q.bank <= window_read_i.bank;
        window_load_q.word <= window_read_i.word;
        window_load_q.dead <=
            lane_settings_i.dead_mask[window_read_i.word*WINDOW_DEAD_W+:WINDOW_DEAD_W];
        for (int k = 0; k < WINDOW_WORD_WEIGHTS; k++) begin
          window_load_q.weight[k] <=
              lane_weight(lane_settings_i.window[window_read_i.word*WINDOW_WORD_WEIGHTS+k]);
        end
      end
    end
  end

  assign window_load_o = window_load_q;

`ifndef SYNTHESIS
  // The shadow set holds still from one word of a stream to the next
  shadow_stable_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_read_i.valid && window_read_i.word != '0 |-> $stable(
      lane_settings_i
  ));

  words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      window_read_i.valid && window_read_i.word != '0 |->
      $past(
      window_read_i.valid
  ) && window_read_i.word == $past(
      window_read_i.word
  ) + 1'b1);
`endif

endmodule
