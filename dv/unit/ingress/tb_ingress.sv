// Timebase and ingress in the large, small and proof builds.
module tb_ingress;
  import ubf_pkg::*;

  localparam int unsigned WatchdogCycles = 1_400_000;

  logic clk = 1'b0;
  logic [2:0] done;
  int failures[3];

  always #1 clk = !clk;

  ingress_harness #(
      .Cfg (UBF_LARGE),
      .Seed(20261),
      .Name("large")
  ) u_large (
      .clk       (clk),
      .done_o    (done[0]),
      .failures_o(failures[0])
  );

  ingress_harness #(
      .Cfg (UBF_PROOF),
      .Seed(4093),
      .Name("proof")
  ) u_proof (
      .clk       (clk),
      .done_o    (done[1]),
      .failures_o(failures[1])
  );

  ingress_harness #(
      .Cfg (UBF_SMALL),
      .Seed(7717),
      .Name("small")
  ) u_small (
      .clk       (clk),
      .done_o    (done[2]),
      .failures_o(failures[2])
  );

  initial begin
    wait (&done);
    if (failures.sum() == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %0d mismatches", failures.sum());
      $fatal(1);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1);
  end

endmodule
