// IQ demodulator and decimator, time-shared across the beams of a step.
//
// Each beam takes two operations, I then Q: mix with the step's NCO value, one
// output of the 16-tap symmetric FIR, gain shift, rounding and saturation, or
// the beam sum itself in RF mode. Every operation keeps its filter history in
// one register-file word, read a cycle ahead of the mixer output and written
// back shifted by one sample. The last output depth of a line is held back to
// the line's last step when decimation leaves steps after it.
module ubf_iq_demod
  import ubf_pkg::*;
#(
    parameter ubf_pkg::ubf_cfg_t Cfg = ubf_pkg::UBF_LARGE
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic signed     [beam_sum_w(Cfg)-1:0] beam_sum_i,
    input  ubf_beam_tag_t                         beam_tag_i,
    input  ubf_line_ctx_t   [       CONTEXTS-1:0] line_ctx_i,
    output ubf_out_sample_t                       sample_o
);

  localparam int unsigned Beams = Cfg.beams;
  localparam int unsigned BeamW = beam_w(Cfg);
  localparam int unsigned Ops = 2 * Beams;
  localparam int unsigned OpW = $clog2(Ops);
  localparam int unsigned BeamSumW = beam_sum_w(Cfg);
  localparam int unsigned CosW = 16;
  localparam int unsigned MixFrac = 15;
  localparam int unsigned MixW = BeamSumW;
  localparam int unsigned PreW = MixW + 1;
  localparam int unsigned AccW = PreW + FILTER_COEF_W + $clog2(FILTER_COEFS);
  localparam int unsigned DepthW = 16;
  localparam int unsigned History = FILTER_TAPS - 1;
  localparam int unsigned HistoryW = History * MixW;
  localparam int unsigned HistoryDepth = 128;
  localparam int unsigned HistoryAddrW = $clog2(HistoryDepth);

  typedef logic signed [MixW-1:0] mix_t;
  typedef logic signed [PreW-1:0] pre_t;

  typedef struct packed {
    logic                       valid;
    logic [BeamW-1:0]           beam;
    logic                       q_op;
    logic                       first;
    logic                       emit;
    logic                       hold;
    logic                       release_held;
    logic                       out_last;
    logic                       rf;
    logic [CONTEXT_INDEX_W-1:0] ctx;
  } op_t;

  // ---------------------------------------------------------------------------
  // Arrival
  // ---------------------------------------------------------------------------

  logic signed [BeamSumW-1:0] input_sum_q[Beams];
  logic [BeamW-1:0] arrival_beam;
  logic line_window_q;
  logic line_window_next;
  logic final_window_q;

  assign arrival_beam = BeamW'(beam_tag_i.beam);

  always_ff @(posedge clk) begin
    if (beam_tag_i.valid) input_sum_q[arrival_beam] <= beam_sum_i;
  end

  assign line_window_next = (beam_tag_i.first && arrival_beam == '0) ? beam_tag_i.window_error :
      line_window_q || beam_tag_i.window_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_window_q  <= 1'b0;
      final_window_q <= 1'b0;
    end else if (beam_tag_i.valid) begin
      line_window_q <= line_window_next;
      if (beam_tag_i.last && arrival_beam == BeamW'(Beams - 1)) final_window_q <= line_window_next;
    end
  end

  // ---------------------------------------------------------------------------
  // NCO, one phase per step
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                       valid;
    logic                       first;
    logic                       last;
    logic [COUNT_W-1:0]         index;
    logic [CONTEXT_INDEX_W-1:0] ctx;
  } step_t;

  step_t [6:1] nco_step_q;
  step_t step_q;
  logic [DepthW-1:0] depth_q;
  logic [NCO_W-1:0] increment_q;
  logic [NCO_W-1:0] partial_low_q;
  logic [NCO_W-9:0] partial_high_q;
  logic [10:0] phase_q;
  logic [9:0] phase_index_q;
  logic [8:0] sin_address;
  logic [8:0] cos_address;
  logic [8:0] table_address;
  logic [14:0] table_magnitude;
  logic signed [CosW-1:0] table_value;
  logic signed [CosW-1:0] cos_q;
  logic signed [CosW-1:0] minus_sin_q;
  logic signed [CosW-1:0] step_cos_q;
  logic signed [CosW-1:0] step_minus_sin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_step_q <= '0;
    end else begin
      nco_step_q[1] <= '0;
      if (beam_tag_i.valid && arrival_beam == '0) begin
        nco_step_q[1] <= '{
            valid: 1'b1,
            first: beam_tag_i.first,
            last: beam_tag_i.last,
            index: beam_tag_i.index,
            ctx: beam_tag_i.ctx
        };
      end
      nco_step_q[6:2] <= nco_step_q[5:1];
    end
  end

  // Depth index and increment
  always_ff @(posedge clk) begin
    if (beam_tag_i.valid && arrival_beam == '0) begin
      depth_q <= DepthW'(line_ctx_i[beam_tag_i.ctx].start_depth) + DepthW'(beam_tag_i.index);
      increment_q <= line_ctx_i[beam_tag_i.ctx].settings.nco_step;
    end
  end

  // Phase product, modulo 2^32, split by depth byte
  always_ff @(posedge clk) begin
    partial_low_q  <= NCO_W'(depth_q[7:0] * increment_q);
    partial_high_q <= (NCO_W - 8)'(depth_q[15:8] * increment_q[NCO_W-9:0]);
  end

  always_ff @(posedge clk) begin
    phase_q <= 11'((partial_low_q + {partial_high_q, 8'b0}) >> 21);
  end

  // Phase rounded half up to 1024 points per turn
  always_ff @(posedge clk) begin
    phase_index_q <= 10'((phase_q + 11'd1) >> 1);
  end

  // Quarter-wave lookup, cos(k) = sin(k + 256). One table serves both, minus
  // sine in the first cycle after the phase and cosine in the second.
  assign sin_address = phase_index_q[8] ? 9'd256 - 9'(phase_index_q[7:0]) : 9'(phase_index_q[7:0]);
  assign cos_address = phase_index_q[8] ? 9'(phase_index_q[7:0]) : 9'd256 - 9'(phase_index_q[7:0]);
  assign table_address = nco_step_q[5].valid ? cos_address : sin_address;

  ubf_sine_table u_sine_table (
      .address_i(table_address),
      .value_o  (table_magnitude)
  );

  always_comb begin
    if (nco_step_q[5].valid) begin
      table_value = (phase_index_q[9] ^ phase_index_q[8]) ? -CosW'(table_magnitude) :
          CosW'(table_magnitude);
    end else begin
      table_value = phase_index_q[9] ? CosW'(table_magnitude) : -CosW'(table_magnitude);
    end
  end

  always_ff @(posedge clk) begin
    if (nco_step_q[4].valid) minus_sin_q <= table_value;
    if (nco_step_q[5].valid) cos_q <= table_value;
  end

  // Held with the step record, because the next step's lookup lands one cycle
  // before the last operation of this step is issued.
  always_ff @(posedge clk) begin
    if (nco_step_q[6].valid) begin
      step_cos_q <= cos_q;
      step_minus_sin_q <= minus_sin_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Issue, two operations per beam
  // ---------------------------------------------------------------------------

  logic issuing_q;
  logic [OpW-1:0] op_index_q;
  logic [BeamW-1:0] issue_beam;
  logic issue_valid;
  logic issue_rf;
  logic [DECIM_W-1:0] issue_decimation;
  logic [COUNT_W-1:0] issue_count;
  logic [DepthW-1:0] decimation;
  logic output_depth;
  logic last_output;
  op_t issue_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q  <= 1'b0;
      op_index_q <= '0;
      step_q     <= '0;
    end else begin
      if (nco_step_q[6].valid) begin
        step_q <= nco_step_q[6];
        issuing_q <= 1'b1;
        op_index_q <= '0;
      end else if (issuing_q) begin
        op_index_q <= op_index_q + OpW'(1);
        if (op_index_q == OpW'(Ops - 1)) issuing_q <= 1'b0;
      end
    end
  end

  assign issue_valid = issuing_q;
  assign issue_beam = BeamW'(op_index_q >> 1);
  assign issue_rf = line_ctx_i[step_q.ctx].settings.rf_mode;
  assign issue_decimation = line_ctx_i[step_q.ctx].settings.decimation;
  assign issue_count = line_ctx_i[step_q.ctx].sample_count;
  assign decimation = DepthW'(1) << issue_decimation;

  // Output depths are j = k * D, and the last one may come before the last step.
  assign output_depth = issue_rf || ((DepthW'(step_q.index) & (decimation - DepthW'(1))) == '0);
  assign last_output = issue_rf ? step_q.last :
      output_depth && (DepthW'(step_q.index) + decimation >= DepthW'(issue_count));

  always_comb begin
    issue_op = '0;
    issue_op.valid = issue_valid;
    issue_op.beam = issue_beam;
    issue_op.q_op = op_index_q[0];
    issue_op.first = step_q.first;
    issue_op.emit = output_depth && (!last_output || step_q.last);
    issue_op.hold = last_output && !step_q.last;
    issue_op.release_held = step_q.last && !output_depth;
    issue_op.out_last = last_output;
    issue_op.rf = issue_rf;
    issue_op.ctx = step_q.ctx;
  end

  // ---------------------------------------------------------------------------
  // Mixer
  // ---------------------------------------------------------------------------

  localparam int unsigned Stages = 12;

  op_t [Stages:0] op_q;
  localparam int unsigned RfDelay = 6;

  logic signed [BeamSumW-1:0] rf_q[RfDelay];
  logic signed [BeamSumW-1:0] mixer_x_q;
  logic signed [CosW-1:0] mixer_c_q;
  logic signed [BeamSumW+CosW-1:0] mixer_product;
  mix_t mix_q;

  assign op_q[0] = issue_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q[Stages:1] <= '0;
    end else begin
      op_q[Stages:1] <= op_q[Stages-1:0];
    end
  end

  always_ff @(posedge clk) begin
    mixer_x_q <= input_sum_q[issue_beam];
    mixer_c_q <= op_index_q[0] ? step_minus_sin_q : step_cos_q;
  end

  always_ff @(posedge clk) begin
    rf_q[0] <= mixer_x_q;
    for (int stage = 1; stage < RfDelay; stage++) rf_q[stage] <= rf_q[stage-1];
  end

  ubf_mult #(
      .AW(BeamSumW),
      .BW(CosW)
  ) u_mixer (
      .clk      (clk),
      .a_i      (mixer_x_q),
      .b_i      (mixer_c_q),
      .product_o(mixer_product)
  );

  logic signed [BeamSumW+CosW-1:0] mixer_rounded;

  assign mixer_rounded = (mixer_product + (BeamSumW + CosW)'(1 << (MixFrac - 1))) >>> MixFrac;

  always_ff @(posedge clk) begin
    mix_q <= MixW'(mixer_rounded);
  end

  // ---------------------------------------------------------------------------
  // Filter history, one register-file word per operation
  // ---------------------------------------------------------------------------

  // Word o holds the last History mixer outputs of operation o, newest first.
  // The wrapper only maps full-depth macros, so the file is declared at the
  // macro depth and the words past 2 * beams stay unused.
  mix_t window[FILTER_TAPS];
  logic [HistoryAddrW-1:0] read_address;
  logic [HistoryAddrW-1:0] write_address;
  logic [HistoryW-1:0] history_read;
  logic [HistoryW-1:0] history_write;
  pre_t [FILTER_COEFS-1:0] pre_sum_q;
  logic signed [FILTER_COEFS-1:0][FILTER_COEF_W-1:0] coef_q;

  assign read_address = HistoryAddrW'({op_q[3].beam, op_q[3].q_op});
  assign write_address = HistoryAddrW'({op_q[4].beam, op_q[4].q_op});

  ubf_ram_1r1w #(
      .Depth(HistoryDepth),
      .Width(HistoryW)
  ) u_history (
      .clk    (clk),
      .we_i   (op_q[4].valid),
      .waddr_i(write_address),
      .wdata_i(history_write),
      .wmask_i('1),
      .re_i   (op_q[3].valid),
      .raddr_i(read_address),
      .rdata_o(history_read)
  );

  // A line's first step starts from an empty history
  always_comb begin
    window[0] = mix_q;
    for (int tap = 1; tap < FILTER_TAPS; tap++) begin
      window[tap] = op_q[4].first ? '0 : history_read[(tap-1)*MixW+:MixW];
    end
  end

  always_comb begin
    for (int tap = 0; tap < History; tap++) history_write[tap*MixW+:MixW] = window[tap];
  end

  // Symmetric pairs share one coefficient
  always_ff @(posedge clk) begin
    for (int pair = 0; pair < FILTER_COEFS; pair++) begin
      pre_sum_q[pair] <= PreW'(window[pair]) + PreW'(window[FILTER_TAPS-1-pair]);
      coef_q[pair] <= line_ctx_i[op_q[4].ctx].settings.filter_coef[pair];
    end
  end

  // ---------------------------------------------------------------------------
  // Coefficient multiplies and sum
  // ---------------------------------------------------------------------------

  logic signed [AccW-1:0] filter_sum;
  logic signed [AccW-1:0] acc_q;

  ubf_dot_product #(
      .Terms(FILTER_COEFS),
      .AW   (PreW),
      .BW   (FILTER_COEF_W)
  ) u_filter (
      .clk  (clk),
      .a_i  (pre_sum_q),
      .b_i  (coef_q),
      .sum_o(filter_sum)
  );

  // RF mode takes the beam sum at the filter's scale
  always_ff @(posedge clk) begin
    if (op_q[7].rf) acc_q <= AccW'(rf_q[RfDelay-1]) <<< MixFrac;
    else acc_q <= filter_sum;
  end

  // ---------------------------------------------------------------------------
  // Gain shift, rounding half up, saturation
  // ---------------------------------------------------------------------------

  logic [GAIN_SHIFT_W-1:0] acc_gain_q;
  logic [AccW:0] round_bit_q;
  logic [GAIN_SHIFT_W-1:0] gain_shift_q;
  logic signed [AccW:0] rounded_q;
  logic signed [AccW:0] shifted;
  logic signed [OUT_SAMPLE_W-1:0] result;
  logic signed [OUT_SAMPLE_W-1:0] result_q;
  logic signed [1:0][OUT_SAMPLE_W-1:0] result_delay_q;

  // The rounding bit is decoded a stage early to keep the wide add alone
  always_ff @(posedge clk) begin
    acc_gain_q <= line_ctx_i[op_q[7].ctx].settings.gain_shift;
    round_bit_q <= (AccW + 1)'(1) << (MixFrac - 1 + 32'(line_ctx_i[op_q[7].ctx].settings.gain_shift));
  end

  always_ff @(posedge clk) begin
    gain_shift_q <= acc_gain_q;
    rounded_q <= (AccW + 1)'(acc_q) + $signed(round_bit_q);
  end

  assign shifted = rounded_q >>> (MixFrac + 32'(gain_shift_q));

  localparam logic signed [AccW:0] OutMax = (AccW + 1)'((1 << (OUT_SAMPLE_W - 1)) - 1);
  localparam logic signed [AccW:0] OutMin = -(AccW + 1)'(1 << (OUT_SAMPLE_W - 1));

  always_comb begin
    if (shifted > OutMax) result = OUT_SAMPLE_W'(OutMax);
    else if (shifted < OutMin) result = OUT_SAMPLE_W'(OutMin);
    else result = OUT_SAMPLE_W'(shifted);
  end

  // Two spare stages keep the output timing of the multiplier-per-tap pipeline
  always_ff @(posedge clk) begin
    result_delay_q[0] <= result;
    result_delay_q[1] <= result_delay_q[0];
    result_q <= result_delay_q[1];
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  op_t out_op;
  logic [OUT_SAMPLE_W-1:0] i_value_q;
  logic [2*OUT_SAMPLE_W-1:0] pair_data;
  logic [2*OUT_SAMPLE_W-1:0] held_data_q[Beams];
  logic [Beams-1:0] held_first_q;
  ubf_out_sample_t sample_q;

  assign out_op = op_q[Stages];
  assign pair_data = out_op.rf ? {OUT_SAMPLE_W'(0), i_value_q} : {result_q, i_value_q};

  always_ff @(posedge clk) begin
    if (out_op.valid && !out_op.q_op) i_value_q <= result_q;
    if (out_op.valid && out_op.q_op && out_op.hold) held_data_q[out_op.beam] <= pair_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_first_q <= '0;
      sample_q <= '0;
    end else begin
      sample_q <= '0;
      if (out_op.valid && out_op.q_op) begin
        if (out_op.hold) held_first_q[out_op.beam] <= out_op.first;
        sample_q.beam <= 3'(out_op.beam);
        sample_q.ctx  <= out_op.ctx;
        if (out_op.emit) begin
          sample_q.valid <= 1'b1;
          sample_q.first <= out_op.first;
          sample_q.last <= out_op.out_last;
          sample_q.window_error <= out_op.out_last && final_window_q;
          sample_q.data <= pair_data;
        end else if (out_op.release_held) begin
          sample_q.valid <= 1'b1;
          sample_q.first <= held_first_q[out_op.beam];
          sample_q.last <= 1'b1;
          sample_q.window_error <= final_window_q;
          sample_q.data <= held_data_q[out_op.beam];
        end
      end
    end
  end

  assign sample_o = sample_q;

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  logic [BeamW-1:0] expected_beam_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expected_beam_q <= '0;
    else if (beam_tag_i.valid)
      expected_beam_q <= (arrival_beam == BeamW'(Beams - 1)) ? '0 : arrival_beam + BeamW'(1);
  end

  beams_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      beam_tag_i.valid |-> arrival_beam == expected_beam_q);

  beams_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      beam_tag_i.valid && arrival_beam != BeamW'(Beams - 1) |=> beam_tag_i.valid);

  // The table values stay below 2^15, so the mixer output fits the beam sum width
  mixer_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_q[3].valid |-> mixer_rounded == (BeamSumW + CosW)'(mix_t'(mixer_rounded)));

  step_held_while_issuing :
  assert property (@(posedge clk) disable iff (!rst_n) issuing_q |-> step_q.valid);

  step_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      nco_step_q[6].valid |-> !issuing_q || op_index_q == OpW'(Ops - 1));

  // A step must leave room for the last beam's operations before the next
  // step's beams overwrite the input buffer.
  localparam int unsigned StepSpacing = (2 * Beams > Beams + 7) ? 2 * Beams : Beams + 7;
  logic [4:0] since_step_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_step_q <= '1;
    else if (beam_tag_i.valid && arrival_beam == '0) since_step_q <= 5'd1;
    else if (since_step_q != '1) since_step_q <= since_step_q + 5'd1;
  end

  steps_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      beam_tag_i.valid && arrival_beam == '0 |-> 32'(since_step_q) >= StepSpacing);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
