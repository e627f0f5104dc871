// Output writer and AXI master in the large, small and proof builds.
module tb_output_path;
  import ubf_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;

  logic clk = 1'b0;
  logic [2:0] done;
  int failures[3];

  always #1 clk = !clk;

  output_path_harness #(
      .Cfg      (UBF_LARGE),
      .Seed     (11),
      .Name     ("large"),
      .RunSizing(1'b1)
  ) u_large (
      .clk       (clk),
      .done_o    (done[0]),
      .failures_o(failures[0])
  );

  output_path_harness #(
      .Cfg      (UBF_SMALL),
      .Seed     (23),
      .Name     ("small"),
      .RunSizing(1'b1)
  ) u_small (
      .clk       (clk),
      .done_o    (done[1]),
      .failures_o(failures[1])
  );

  // The proof build's 32-beat FIFO is far below the sizing case
  output_path_harness #(
      .Cfg      (UBF_PROOF),
      .Seed     (37),
      .Name     ("proof"),
      .RunSizing(1'b0)
  ) u_proof (
      .clk       (clk),
      .done_o    (done[2]),
      .failures_o(failures[2])
  );

  initial begin
    int cycles;
    cycles = 0;
    while (done != '1 && cycles < WatchdogCycles) begin
      @(posedge clk);
      cycles++;
    end
    if (done != '1) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
    if (failures[0] + failures[1] + failures[2] != 0) begin
      $display("TEST FAILED: %0d check(s) failed", failures[0] + failures[1] + failures[2]);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
