// IQ demodulator in the large, small and proof builds against the model in gen.py.
module tb_iq_demod;
  import ubf_pkg::*;

  localparam int unsigned WatchdogCycles = 400_000;

  logic clk = 1'b0;
  logic [2:0] done;
  int failures[3];

  always #1 clk = !clk;

  iq_demod_harness #(
      .Cfg (UBF_LARGE),
      .Name("large")
  ) u_large (
      .clk       (clk),
      .done_o    (done[0]),
      .failures_o(failures[0])
  );

  iq_demod_harness #(
      .Cfg (UBF_SMALL),
      .Name("small")
  ) u_small (
      .clk       (clk),
      .done_o    (done[1]),
      .failures_o(failures[1])
  );

  iq_demod_harness #(
      .Cfg (UBF_PROOF),
      .Name("proof")
  ) u_proof (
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
