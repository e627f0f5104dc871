// One build of the IQ demodulator, driven from stimulus_NAME.txt and checked
// against expected_NAME.txt, both written by gen.py.
module iq_demod_harness
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter string Name = "large"
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int Beams = Cfg.beams;
  localparam int BeamSumW = beam_sum_w(Cfg);

  logic rst_n = 1'b0;
  logic signed [BeamSumW-1:0] beam_sum = '0;
  ubf_beam_tag_t beam_tag = '0;
  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx = '0;
  ubf_out_sample_t sample;

  ubf_iq_demod #(
      .Cfg(Cfg)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .beam_sum_i(beam_sum),
      .beam_tag_i(beam_tag),
      .line_ctx_i(line_ctx),
      .sample_o  (sample)
  );

  typedef struct {
    int beam;
    bit first;
    bit last;
    int ctx;
    bit window_error;
    logic [31:0] data;
  } expected_t;

  // Beam b of a step leaves this many cycles after the step's beam 0 arrives, plus 2 b
  localparam int Latency = 21;

  expected_t expected[$];
  bit step_times[time];
  int failures = 0;
  int checked = 0;
  int dropped = 0;
  int resets = 0;

  function automatic void fail(string message);
    failures++;
    if (failures <= 10) $display("MISMATCH %s: %s", Name, message);
  endfunction

  // Checker
  always @(negedge clk) begin
    if (rst_n && sample.valid && !step_times.exists($time - 2 * (Latency + 2 * sample.beam)))
      fail($sformatf(
           "output %0d of beam %0d not %0d cycles after its step",
           checked,
           sample.beam,
           Latency + 2 * sample.beam
           ));
    if (rst_n && sample.valid) begin
      if (expected.size() == 0 || expected[0].beam < 0) begin
        fail("output with nothing expected");
      end else begin
        expected_t item;
        item = expected.pop_front();
        if (sample.beam != 3'(item.beam) || sample.first != item.first ||
            sample.last != item.last || sample.ctx != CONTEXT_INDEX_W'(item.ctx) ||
            sample.window_error != item.window_error || sample.data !== item.data)
          fail($sformatf(
               "output %0d: beam %0d first %b last %b ctx %0d werr %b data %08x, expected %p",
               checked,
               sample.beam,
               sample.first,
               sample.last,
               sample.ctx,
               sample.window_error,
               sample.data,
               item
               ));
        checked++;
      end
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      beam_tag = '0;
      beam_sum = 'x;
    end
  endtask

  initial begin
    int stimulus;
    int expectation;
    string kind;
    int fields;
    done_o = 1'b0;

    expectation = $fopen($sformatf("expected_%s.txt", Name), "r");
    stimulus = $fopen($sformatf("stimulus_%s.txt", Name), "r");
    if (expectation == 0 || stimulus == 0) begin
      $display("TEST FAILED: %s input files missing", Name);
      $fatal(1);
    end
    while (!$feof(
        expectation
    )) begin
      expected_t item;
      string text;
      fields = $fgets(text, expectation);
      if (text.len() > 0 && text[0] == "X") begin
        item.beam = -1;
        expected.push_back(item);
      end else begin
        fields = $sscanf(
            text,
            "O %d %d %d %d %d %h",
            item.beam,
            item.first,
            item.last,
            item.ctx,
            item.window_error,
            item.data
        );
        if (fields == 6) expected.push_back(item);
      end
    end
    $fclose(expectation);
    $display("%s: %0d outputs expected", Name, expected.size());

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      fields = $fscanf(stimulus, "%s", kind);
      if (fields != 1 || kind == "E") break;
      if (kind == "L") begin
        int ctx, start, count, rf, decimation, gain;
        int unsigned nco;
        int unsigned coef[FILTER_COEFS];
        fields =
            $fscanf(stimulus, "%d %d %d %d %d %d %d", ctx, start, count, rf, decimation, gain, nco);
        for (int index = 0; index < FILTER_COEFS; index++)
        fields = $fscanf(stimulus, "%d", coef[index]);
        line_ctx[ctx] = '0;
        line_ctx[ctx].start_depth = DEPTH_W'(start);
        line_ctx[ctx].sample_count = COUNT_W'(count);
        line_ctx[ctx].settings.rf_mode = rf[0];
        line_ctx[ctx].settings.decimation = DECIM_W'(decimation);
        line_ctx[ctx].settings.gain_shift = GAIN_SHIFT_W'(gain);
        line_ctx[ctx].settings.nco_step = nco;
        for (int index = 0; index < FILTER_COEFS; index++)
        line_ctx[ctx].settings.filter_coef[index] = FILTER_COEF_W'(coef[index]);
      end else if (kind == "S") begin
        int index, first, last, ctx, gap, mask;
        int unsigned value[Beams];
        fields = $fscanf(stimulus, "%d %d %d %d %d %d", index, first, last, ctx, gap, mask);
        for (int beam = 0; beam < Beams; beam++) fields = $fscanf(stimulus, "%d", value[beam]);
        for (int beam = 0; beam < Beams; beam++) begin
          @(negedge clk);
          beam_tag = '0;
          beam_tag.valid = 1'b1;
          beam_tag.beam = 3'(beam);
          beam_tag.first = first[0];
          beam_tag.last = last[0];
          beam_tag.index = COUNT_W'(index);
          beam_tag.ctx = CONTEXT_INDEX_W'(ctx);
          beam_tag.window_error = mask[beam];
          beam_sum = BeamSumW'(value[beam]);
          if (beam == 0) step_times[$time] = 1'b1;
        end
        idle(SLOTS - Beams + SLOTS * gap);
      end else if (kind == "R") begin
        int wait_cycles;
        fields = $fscanf(stimulus, "%d", wait_cycles);
        idle(wait_cycles);
        rst_n = 1'b0;
        idle(3);
        rst_n = 1'b1;
        while (expected.size() > 0 && expected[0].beam >= 0) begin
          void'(expected.pop_front());
          dropped++;
        end
        if (expected.size() > 0) void'(expected.pop_front());
        resets++;
      end else if (kind == "G") begin
        int periods;
        fields = $fscanf(stimulus, "%d", periods);
        idle(SLOTS * periods);
      end else begin
        fail($sformatf("unknown stimulus record %s", kind));
        break;
      end
    end
    $fclose(stimulus);
    idle(200);
    if (expected.size() != 0) fail($sformatf("%0d outputs never came out", expected.size()));
    $display("%s: %0d outputs checked, %0d lost to %0d resets", Name, checked, dropped, resets);
    if (resets == 0) fail("no reset in mid-line");
    errors_o = failures;
    checks_o = checked;
    done_o   = 1'b1;
  end

endmodule
