// Waits for every bench of a unit test under a cycle watchdog and prints the verdict.
module tb_bench_verdict #(
    parameter int unsigned Benches = 1,
    parameter int unsigned WatchdogCycles = 100_000
) (
    input logic               clk,
    input logic [Benches-1:0] done_i,
    input int                 errors_i[Benches],
    input int                 checks_i[Benches]
);

  initial begin
    int total_errors;
    fork
      wait (&done_i);
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
        $fatal(1);
      end
    join_any

    // A bench may bump its counts in the step that sets done, and the ports can
    // settle after this process wakes, so the counts are read one cycle later.
    @(posedge clk);

    // A bench that checked nothing counts as a failure
    total_errors = 0;
    for (int bench = 0; bench < Benches; bench++) begin
      total_errors += errors_i[bench];
      if (checks_i[bench] == 0) total_errors++;
    end
    if (total_errors != 0) begin
      $display("TEST FAILED: %0d mismatches or missed cases", total_errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
