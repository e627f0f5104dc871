// IQ demodulator in the large, small and proof builds against the model in gen.py.
module tb_iq_demod;
  import ubf_pkg::*;

  localparam int unsigned Builds = 3;
  localparam int unsigned WatchdogCycles = 400_000;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic [Builds-1:0] done;
  int errors[Builds];
  int checks[Builds];

  iq_demod_harness #(
      .Cfg (UBF_LARGE),
      .Name("large")
  ) u_large (
      .clk     (clk),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  iq_demod_harness #(
      .Cfg (UBF_SMALL),
      .Name("small")
  ) u_small (
      .clk     (clk),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  iq_demod_harness #(
      .Cfg (UBF_PROOF),
      .Name("proof")
  ) u_proof (
      .clk     (clk),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  tb_bench_verdict #(
      .Benches       (Builds),
      .WatchdogCycles(WatchdogCycles)
  ) u_verdict (
      .clk     (clk),
      .done_i  (done),
      .errors_i(errors),
      .checks_i(checks)
  );

endmodule
