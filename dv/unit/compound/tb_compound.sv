// Output writer, compounding engine and AXI master in the large, small and proof builds.
module tb_compound;
  import ubf_pkg::*;

  localparam int unsigned Benches = 3;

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

  // The proof build's output FIFO, write bursts and capture bursts are too
  // small for the compounding phases and the Doppler load, which overflow
  // it, so its bench runs the other Doppler phases only. Its read buffer of
  // 32 beats splits a member's history into groups of 5 beats at T = 4 and 8
  // at T = 3. The bench's clock stops once it is done, because it finishes
  // long before the others.
  logic proof_clk;

  assign proof_clk = clk && !done[2];

  compound_harness #(
      .Cfg        (UBF_PROOF),
      .Seed       (29),
      .Name       ("proof"),
      .RunSizing  (1'b0),
      .DopplerOnly(1'b1)
  ) u_proof (
      .clk       (proof_clk),
      .done_o    (done[2]),
      .failures_o(failures[2]),
      .checks_o  (checks[2])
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
