// Random stimulus for the output path proof harness, so that its properties also run in Verilator.
module tb_output_formal;
  import ubf_pkg::*;

  localparam int unsigned Copies = 8;
  localparam int unsigned Cycles = 30000;
  localparam logic [OUT_SAMPLE_W-1:0] Marker = 16'hA5C3;

  logic clk = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  logic [Copies-1:0] marker_delivered;

  always @(posedge clk) cycle <= cycle + 1;

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    logic rst_n = 1'b0;
    logic open;
    logic valid;
    logic [2*OUT_SAMPLE_W-1:0] data;
    logic rf_mode;
    logic [1:0] depths;
    logic [AXI_ADDR_W-1:0] base;
    logic [AXI_ADDR_W-1:0] stride;
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [1:0] b_resp;
    int unsigned state = 32'h1234_5679 * (copy + 1);
    int unsigned marker_cycle;
    bit marker_given = 0;

    function automatic int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    assign marker_delivered[copy] = (u_harness.marker_seen_q == 2'd1);

    ubf_formal_output_path u_harness (
        .clk       (clk),
        .rst_n     (rst_n),
        .open_i    (open),
        .valid_i   (valid),
        .data_i    (data),
        .rf_mode_i (rf_mode),
        .depths_i  (depths),
        .base_i    (base),
        .stride_i  (stride),
        .slot_i    ('0),
        .aw_ready_i(aw_ready),
        .w_ready_i (w_ready),
        .b_valid_i (b_valid),
        .b_resp_i  (b_resp)
    );

    // Reset ends with the first edge, as the harness assumes
    always @(posedge clk) rst_n <= 1'b1;

    // Inputs change on the falling edge and respect the harness assumptions
    initial begin
      int unsigned ready_percent;
      {open, valid, data, rf_mode, depths, base, stride} = '0;
      {aw_ready, w_ready, b_valid, b_resp} = '0;
      marker_cycle = 50 + next() % (Cycles / 2);
      ready_percent = 20 + 10 * copy;
      forever begin
        @(negedge clk);
        open = (next() % 4) == 0;
        valid = (next() % 3) != 0;
        rf_mode = next() % 2;
        depths = 2'(next());
        base = next() & 32'hFFFF_FFF0;
        stride = next();
        aw_ready = (next() % 100) < ready_percent;
        w_ready = (next() % 100) < ready_percent;
        b_valid = u_harness.addresses_taken_q != '0 && u_harness.bursts_done_q != '0 &&
            (next() % 4) == 0;
        b_resp = ((next() % 10) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        data = '0;
        if (!marker_given && cycle >= marker_cycle && u_harness.line_open_q && valid) begin
          data = {{OUT_SAMPLE_W{1'b0}}, Marker};
          marker_given = 1;
        end
      end
    end
  end

  initial begin
    int delivered;
    repeat (Cycles) @(posedge clk);
    delivered = $countones(marker_delivered);
    if (delivered != Copies) begin
      $display("TEST FAILED: marker delivered in %0d of %0d runs", delivered, Copies);
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
