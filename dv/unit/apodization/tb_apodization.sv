// Apodization unit test on several builds, lanes and sample delays.
module tb_apodization;
  import ubf_pkg::*;

  localparam int unsigned Benches = 4;
  localparam int unsigned WatchdogCycles = 200_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [Benches-1:0] done;
  int errors[Benches];
  int checks[Benches];

  apodization_bench #(
      .Cfg        (UBF_LARGE),
      .Lane       (0),
      .SampleDelay(13),
      .Seed       (3)
  ) u_large_first (
      .clk     (clk),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  apodization_bench #(
      .Cfg        (UBF_LARGE),
      .Lane       (63),
      .SampleDelay(12),
      .Seed       (7)
  ) u_large_last (
      .clk     (clk),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  apodization_bench #(
      .Cfg        (UBF_SMALL),
      .Lane       (7),
      .SampleDelay(14),
      .Seed       (13)
  ) u_small (
      .clk     (clk),
      .done_o  (done[2]),
      .errors_o(errors[2]),
      .checks_o(checks[2])
  );

  apodization_bench #(
      .Cfg        (UBF_PROOF),
      .Lane       (1),
      .SampleDelay(12),
      .Seed       (17)
  ) u_proof (
      .clk     (clk),
      .done_o  (done[3]),
      .errors_o(errors[3]),
      .checks_o(checks[3])
  );

  tb_bench_verdict #(
      .Benches       (Benches),
      .WatchdogCycles(WatchdogCycles)
  ) u_verdict (
      .clk     (clk),
      .done_i  (done),
      .errors_i(errors),
      .checks_i(checks)
  );

endmodule
