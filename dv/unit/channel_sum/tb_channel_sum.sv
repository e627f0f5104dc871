// Channel sum in the large, small and proof builds.
module tb_channel_sum;
  import ubf_pkg::*;

  localparam int unsigned Builds = 3;
  localparam int unsigned WatchdogCycles = 400_000;

  logic clk = 1'b0;
  always #1 clk = !clk;

  logic [Builds-1:0] done;
  int errors[Builds];
  int checks[Builds];

  channel_sum_harness #(
      .Cfg (UBF_LARGE),
      .Seed(3),
      .Name("large")
  ) u_large (
      .clk     (clk),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  channel_sum_harness #(
      .Cfg (UBF_SMALL),
      .Seed(5),
      .Name("small")
  ) u_small (
      .clk     (clk),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  channel_sum_harness #(
      .Cfg (UBF_PROOF),
      .Seed(7),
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
