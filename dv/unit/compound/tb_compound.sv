// Output writer, compounding engine and AXI master in the large and small builds.
module tb_compound;
  import ubf_pkg::*;

  localparam int unsigned Benches = 2;

  logic clk = 1'b0;
  logic [Benches-1:0] done;
  int failures[Benches];
  int checks[Benches];

  always #1 clk = !clk;

  compound_harness #(
      .Cfg      (UBF_LARGE),
      .Seed     (5),
      .Name     ("large"),
      .RunSizing(1'b1)
  ) u_large (
      .clk       (clk),
      .done_o    (done[0]),
      .failures_o(failures[0]),
      .checks_o  (checks[0])
  );

  compound_harness #(
      .Cfg      (UBF_SMALL),
      .Seed     (17),
      .Name     ("small"),
      .RunSizing(1'b0)
  ) u_small (
      .clk       (clk),
      .done_o    (done[1]),
      .failures_o(failures[1]),
      .checks_o  (checks[1])
  );

  tb_bench_verdict #(
      .Benches       (Benches),
      .WatchdogCycles(6_000_000)
  ) u_verdict (
      .clk     (clk),
      .done_i  (done),
      .errors_i(failures),
      .checks_i(checks)
  );

endmodule
