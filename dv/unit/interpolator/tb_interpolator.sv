// Interpolator against the coefficient table and against cubic Lagrange in double precision.
module tb_interpolator;
  import ubf_pkg::*;

  localparam int unsigned Phases = 16;
  localparam int unsigned Taps = 4;
  localparam int unsigned OutW = SAMPLE_W + 5;
  localparam int unsigned RandomPerPhase = 4000;
  localparam int unsigned Latency = 2;
  localparam int unsigned WatchdogCycles = 200_000;
  localparam real CoefScale = 1024.0;
  localparam int CoefOne = 1024;
  localparam real OutScale = 16.0;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic [3:0][SAMPLE_W-1:0] taps;
  logic [PHASE_W-1:0] phase;
  logic signed [OutW-1:0] sample;

  ubf_interpolator u_dut (
      .clk     (clk),
      .taps_i  (taps),
      .phase_i (phase),
      .sample_o(sample)
  );

  int table_coef[Phases][Taps];
  real expected_queue[$];
  real ideal_queue[$];
  int errors = 0;
  int checks = 0;
  real worst_ideal_error = 0.0;
  // Largest sum over the taps of a phase of |table - Lagrange|, in coefficient LSB
  real worst_deviation = 0.0;

  function automatic real lagrange(input int tap, input real mu);
    real weight = 1.0;
    for (int other = 0; other < Taps; other++) begin
      if (other != tap) weight *= (mu - real'(other - 1)) / real'(tap - other);
    end
    return weight;
  endfunction

  task automatic read_table();
    int file;
    int count;
    string header;
    file = $fopen("interp_coef.txt", "r");
    if (file == 0) begin
      $display("TEST FAILED: interp_coef.txt not found");
      $fatal(1);
    end
    void'($fgets(header, file));
    for (int p = 0; p < Phases; p++) begin
      count = $fscanf(
          file,
          "%d %d %d %d",
          table_coef[p][0],
          table_coef[p][1],
          table_coef[p][2],
          table_coef[p][3]
      );
      if (count != Taps) begin
        $display("TEST FAILED: interp_coef.txt row %0d unreadable", p);
        $fatal(1);
      end
    end
    $fclose(file);
  endtask

  // The table itself: Lagrange within half an LSB, unit DC gain, phase 0 exact,
  // 12-bit codes with taps q-1 and q+2 never positive and q, q+1 never negative
  task automatic check_table();
    for (int p = 0; p < Phases; p++) begin
      int sum = 0;
      real deviation = 0.0;
      for (int tap = 0; tap < Taps; tap++) begin
        real ideal = lagrange(tap, real'(p) / Phases) * CoefScale;
        sum += table_coef[p][tap];
        deviation += (real'(table_coef[p][tap]) > ideal) ? real'(table_coef[p][tap]) - ideal :
            ideal - real'(table_coef[p][tap]);
        if (table_coef[p][tap] < -2048 || table_coef[p][tap] > 2047 ||
            ((tap == 0 || tap == 3) && table_coef[p][tap] > 0) ||
            ((tap == 1 || tap == 2) && table_coef[p][tap] < 0)) begin
          $display("table phase %0d tap %0d: %0d outside its range or sign", p, tap,
                   table_coef[p][tap]);
          errors++;
        end
        if ((real'(table_coef[p][tap]) - ideal) > 0.5 || (ideal - real'(table_coef[p][tap])) > 0.5)
        begin
          $display("table phase %0d tap %0d: %0d against Lagrange %f", p, tap, table_coef[p][tap],
                   ideal);
          errors++;
        end
      end
      if (sum != CoefOne) begin
        $display("table phase %0d sums to %0d", p, sum);
        errors++;
      end
      if (deviation > worst_deviation) worst_deviation = deviation;
    end
    if (table_coef[0][0] != 0 || table_coef[0][1] != CoefOne || table_coef[0][2] != 0 ||
        table_coef[0][3] != 0) begin
      $display("table phase 0 is not the plain sample");
      errors++;
    end
  endtask

  task automatic apply(input logic [3:0][SAMPLE_W-1:0] value, input int p);
    real exact = 0.0;
    real ideal = 0.0;
    taps  = value;
    phase = PHASE_W'(p);
    for (int tap = 0; tap < Taps; tap++) begin
      real x = real'($signed(value[tap]));
      exact += x * real'(table_coef[p][tap]);
      ideal += x * lagrange(tap, real'(p) / Phases);
    end
    // Rounded half up to 1/16 of the sample LSB
    expected_queue.push_back($floor(exact / 64.0 + 0.5));
    ideal_queue.push_back(ideal);
  endtask

  task automatic check(input int cycle);
    real expected;
    real ideal;
    real difference;
    if (cycle < Latency) return;
    expected = expected_queue.pop_front();
    ideal = ideal_queue.pop_front();
    checks++;
    if (real'(sample) != expected) begin
      errors++;
      if (errors < 10) $display("cycle %0d: sample %0d, expected %0.0f", cycle, sample, expected);
    end
    difference = real'(sample) / OutScale - ideal;
    if (difference < 0.0) difference = -difference;
    if (difference > worst_ideal_error) worst_ideal_error = difference;
  endtask

  initial begin
    int cycle = 0;
    int unused_seed;
    logic [3:0][SAMPLE_W-1:0] value;
    logic [SAMPLE_W-1:0] extreme[4] = '{12'h800, 12'h7ff, 12'h000, 12'hfff};
    unused_seed = $urandom(5);
    read_table();
    check_table();

    taps  = '0;
    phase = '0;
    @(negedge clk);

    for (int p = 0; p < Phases; p++) begin
      // Every combination of extreme tap values
      for (int pattern = 0; pattern < 256; pattern++) begin
        for (int tap = 0; tap < Taps; tap++) value[tap] = extreme[(pattern>>(2*tap))&3];
        apply(value, p);
        check(cycle);
        @(negedge clk);
        cycle++;
      end
      // Random taps
      for (int n = 0; n < RandomPerPhase; n++) begin
        for (int tap = 0; tap < Taps; tap++) value[tap] = SAMPLE_W'($urandom);
        apply(value, p);
        check(cycle);
        @(negedge clk);
        cycle++;
      end
    end
    repeat (Latency) begin
      check(cycle);
      @(negedge clk);
      cycle++;
    end

    $display("interpolator: %0d samples checked, %0d errors, largest error against Lagrange %f LSB (bound %f)",
             checks, errors, worst_ideal_error, 2048.0 * worst_deviation / CoefScale + 1.0 / 32.0);
    // Coefficient rounding at full-scale taps plus the output rounding to 1/16 LSB
    // bound the distance to the ideal filter
    if (worst_ideal_error > 2048.0 * worst_deviation / CoefScale + 1.0 / 32.0 + 1.0e-9) begin
      $display("interpolator: error against Lagrange above %f LSB",
               2048.0 * worst_deviation / CoefScale + 1.0 / 32.0);
      errors++;
    end
    if (errors != 0 || checks == 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1);
  end

endmodule
