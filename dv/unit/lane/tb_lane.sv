// Lane unit test: sample buffer, interpolator and apodization behind a stand-in delay engine.
module tb_lane;
  import ubf_pkg::*;

  localparam int unsigned Benches = 3;
  localparam int unsigned WatchdogCycles = 400_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  int coef[16][4];
  logic coef_ready = 1'b0;
  logic [Benches-1:0] done;
  int errors[Benches];
  int checks[Benches];

  lane_bench #(
      .Cfg       (UBF_LARGE),
      .Lane      (21),
      .FramePhase(3),
      .TagPhase  (9),
      .Seed      (41)
  ) u_large (
      .clk       (clk),
      .coef      (coef),
      .coef_ready(coef_ready),
      .done_o    (done[0]),
      .errors_o  (errors[0]),
      .checks_o  (checks[0])
  );

  lane_bench #(
      .Cfg       (UBF_LARGE),
      .Lane      (40),
      .FramePhase(12),
      .TagPhase  (2),
      .Seed      (43)
  ) u_large_shifted (
      .clk       (clk),
      .coef      (coef),
      .coef_ready(coef_ready),
      .done_o    (done[1]),
      .errors_o  (errors[1]),
      .checks_o  (checks[1])
  );

  lane_bench #(
      .Cfg       (UBF_SMALL),
      .Lane      (6),
      .FramePhase(7),
      .TagPhase  (15),
      .Seed      (47)
  ) u_small (
      .clk       (clk),
      .coef      (coef),
      .coef_ready(coef_ready),
      .done_o    (done[2]),
      .errors_o  (errors[2]),
      .checks_o  (checks[2])
  );

  initial begin
    int file;
    int count;
    string header;
    file = $fopen("interp_coef.txt", "r");
    if (file == 0) begin
      $display("TEST FAILED: interp_coef.txt not found");
      $fatal(1);
    end
    void'($fgets(header, file));
    for (int p = 0; p < 16; p++) begin
      count = $fscanf(file, "%d %d %d %d", coef[p][0], coef[p][1], coef[p][2], coef[p][3]);
      if (count != 4) begin
        $display("TEST FAILED: interp_coef.txt row %0d unreadable", p);
        $fatal(1);
      end
    end
    $fclose(file);
    coef_ready = 1'b1;
  end

  initial begin
    if ($bits(ubf_delay_pkg::delay_bcast_t) < $bits(ubf_tap_t)) begin
      $display("TEST FAILED: the delay broadcast cannot carry a tap position");
      $fatal(1);
    end
  end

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
