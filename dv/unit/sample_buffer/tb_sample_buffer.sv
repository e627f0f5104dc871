// Sample buffer unit test on the large, small and proof builds.
module tb_sample_buffer;
  import ubf_pkg::*;

  localparam int unsigned Builds = 3;
  localparam int unsigned WatchdogCycles = 200_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [Builds-1:0] done;
  int errors[Builds];
  int checks[Builds];

  sample_buffer_bench #(
      .Cfg       (UBF_LARGE),
      .Seed      (11),
      .FramePhase(5)
  ) u_large (
      .clk     (clk),
      .done_o  (done[0]),
      .errors_o(errors[0]),
      .checks_o(checks[0])
  );

  sample_buffer_bench #(
      .Cfg       (UBF_SMALL),
      .Seed      (23),
      .FramePhase(14)
  ) u_small (
      .clk     (clk),
      .done_o  (done[1]),
      .errors_o(errors[1]),
      .checks_o(checks[1])
  );

  sample_buffer_bench #(
      .Cfg       (UBF_PROOF),
      .Seed      (37),
      .FramePhase(0)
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
