// Gate-level testbench of the proof build for Icarus, on the synthesized netlist.
`timescale 1ps / 1ps

module tb_gls;

  // Proof build sizes (Interface specification, Builds)
  localparam int Channels = 4;
  localparam int Beams = 2;
  localparam int Lanes = 2;
  localparam int SampleW = 12;

  // Port layouts of the APB4 and AXI4 structs, first field in the top bits
  localparam int ApbReqW = 58;
  localparam int ApbRespW = 34;
  localparam int AxiAxW = 61;
  localparam int AxiWW = 145;
  localparam int AxiReqW = 2 * AxiAxW + AxiWW + 5;
  localparam int AxiRespW = 146;

  // Register map (Register specification)
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegConfig = 16'h004;
  localparam logic [15:0] RegCtrl = 16'h008;
  localparam logic [15:0] RegStatus = 16'h00C;
  localparam logic [15:0] RegIrqEnable = 16'h010;
  localparam logic [15:0] RegState = 16'h014;
  localparam logic [15:0] RegTriggerOverrunCount = 16'h018;
  localparam logic [15:0] RegTriggerDisabledCount = 16'h01C;
  localparam logic [15:0] RegWindowErrorCount = 16'h024;
  localparam logic [15:0] RegLastFiring = 16'h02C;
  localparam logic [15:0] RegReadErrorAddr = 16'h038;
  localparam logic [15:0] RegReadErrorFiring = 16'h03C;
  localparam logic [15:0] RegOutputBase = 16'h040;
  localparam logic [15:0] RegOutputStride = 16'h044;
  localparam logic [15:0] RegOutputMode = 16'h048;
  localparam logic [15:0] RegNcoStep = 16'h04C;
  localparam logic [15:0] RegElementPitch = 16'h050;
  localparam logic [15:0] RegApertureSlope = 16'h054;
  localparam logic [15:0] RegApertureMin = 16'h058;
  localparam logic [15:0] RegDcControl = 16'h05C;
  localparam logic [15:0] RegDeadMask0 = 16'h060;
  localparam logic [15:0] RegDeadMask1 = 16'h064;
  localparam logic [15:0] RegFilterCoef0 = 16'h080;
  localparam logic [15:0] RegTestPattern = 16'h0E0;
  localparam logic [15:0] RegTestPatternInterval = 16'h0E4;
  localparam logic [15:0] RegWindow0 = 16'h100;
  localparam logic [15:0] RegSaturationCount0 = 16'h200;
  localparam logic [15:0] RegDescriptor0 = 16'h8000;

  localparam logic [31:0] IdValue = 32'h5542_4601;
  localparam int StatusTriggerDisabled = 1;
  localparam int StatusLineDone = 10;
  localparam int StateIdle = 0;
  localparam int StateFiring = 1;

  // pclk runs at the clk rate, 400 ps off every clk edge. Zero-delay cell models
  // resolve two clocks rising in the same time step in either order, while the RTL
  // does not, so we keep the edges apart to let both runs see the same crossings.
  localparam int ClkHalfPs = 833;
  localparam int PclkHalfPs = 833;
  localparam int PclkOffsetPs = 400;
  localparam int ApbTimeout = 200;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;

  always #(ClkHalfPs) clk = ~clk;
  initial begin
    #(PclkOffsetPs);
    forever #(PclkHalfPs) pclk = ~pclk;
  end

  // APB request fields
  logic [15:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  wire [ApbReqW-1:0] apb_req = {paddr, 3'b000, psel, penable, pwrite, pwdata, pstrb};

  wire [ApbRespW-1:0] apb_resp;
  wire pready = apb_resp[33];
  wire [31:0] prdata = apb_resp[32:1];
  wire pslverr = apb_resp[0];

  // AXI request fields
  wire [AxiReqW-1:0] axi_req;
  wire [AxiAxW-1:0] aw = axi_req[AxiReqW-1-:AxiAxW];
  wire aw_valid = axi_req[AxiReqW-AxiAxW-1];
  wire [AxiWW-1:0] w = axi_req[AxiAxW+4+:AxiWW];
  wire w_valid = axi_req[AxiAxW+3];
  wire b_ready = axi_req[AxiAxW+2];
  wire [AxiAxW-1:0] ar = axi_req[2+:AxiAxW];
  wire ar_valid = axi_req[1];
  wire r_ready = axi_req[0];
  wire [31:0] aw_addr = aw[56:25];
  wire [7:0] aw_len = aw[24:17];
  wire [2:0] aw_size = aw[16:14];
  wire [1:0] aw_burst = aw[13:12];
  wire [127:0] w_data = w[144:17];
  wire [15:0] w_strb = w[16:1];
  wire w_last = w[0];
  wire [31:0] ar_addr = ar[56:25];
  wire [7:0] ar_len = ar[24:17];
  wire [2:0] ar_size = ar[16:14];
  wire [1:0] ar_burst = ar[13:12];

  // AXI response fields, driven by the subordinate below
  logic aw_ready = 1'b1;
  logic w_ready = 1'b1;
  logic b_valid = 1'b0;
  logic ar_ready = 1'b1;
  logic r_valid = 1'b0;
  logic [127:0] r_data = '0;
  logic [1:0] r_resp = 2'b00;
  logic r_last = 1'b0;
  wire [AxiRespW-1:0] axi_resp = {
    aw_ready, w_ready, 4'h0, 2'b00, b_valid, ar_ready, 4'h0, r_data, r_resp, r_last, r_valid
  };

  logic [Channels*SampleW-1:0] afe_sample = '0;
  logic [Channels-1:0] afe_valid = '0;
  logic trigger = 1'b0;
  logic [9:0] trigger_index = '0;
  wire irq;

  ubf_top_proof u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .apb_req_i      (apb_req),
      .apb_resp_o     (apb_resp),
      .axi_req_o      (axi_req),
      .axi_resp_i     (axi_resp),
      .afe_sample_i   (afe_sample),
      .afe_valid_i    (afe_valid),
      .trigger_i      (trigger),
      .trigger_index_i(trigger_index),
      .irq_o          (irq)
  );

  int errors = 0;

  task automatic fail(input string message);
    $display("ERROR at %0t ps: %s", $time, message);
    errors++;
  endtask

  // Icarus 13 misreads $isunknown of a concatenation, so we use the reduction instead
  function automatic logic unknown(input logic [127:0] bits);
    return (^bits) === 1'bx;
  endfunction

  // Control outputs must be known on every edge once checking starts
  logic check_known = 1'b0;

  always @(posedge clk) begin
    if (check_known && unknown({2'b00, aw_valid, w_valid, b_ready, ar_valid, r_ready, irq}))
      fail($sformatf(
           "AXI valid or ready or irq unknown: aw %b w %b b %b ar %b r %b irq %b",
           aw_valid,
           w_valid,
           b_ready,
           ar_valid,
           r_ready,
           irq
           ));
  end

  always @(posedge clk) begin
    if (check_known && aw_valid === 1'b1 && unknown({aw_addr, aw_len, aw_size, aw_burst}))
      fail($sformatf(
           "AW fields unknown: addr %h len %h size %b burst %b", aw_addr, aw_len, aw_size, aw_burst
           ));
    if (check_known && w_valid === 1'b1 && unknown({w_strb, w_last}))
      fail($sformatf("WSTRB or WLAST unknown: %h %b", w_strb, w_last));
    if (check_known && ar_valid === 1'b1 && unknown({ar_addr, ar_len, ar_size, ar_burst}))
      fail($sformatf(
           "AR fields unknown: addr %h len %h size %b burst %b", ar_addr, ar_len, ar_size, ar_burst
           ));
  end

  always @(posedge pclk) begin
    if (check_known && unknown({6'b000000, pready, pslverr}))
      fail($sformatf("PREADY or PSLVERR unknown: %b %b", pready, pslverr));
  end

  // ---------------------------------------------------------------------------
  // AXI subordinate
  // ---------------------------------------------------------------------------

  localparam int MaxBeats = 64;
  localparam int MaxBursts = 16;

  // Memory behind the port, for the compounding reads
  localparam logic [31:0] MemoryBase = 32'h0004_0000;
  localparam int MemoryBeats = 256;

  logic [127:0] memory[MemoryBeats];

  initial for (int beat = 0; beat < MemoryBeats; beat++) memory[beat] = '0;

  function automatic int memory_index(input logic [31:0] addr);
    if (addr < MemoryBase || addr >= MemoryBase + 32'(16 * MemoryBeats)) return -1;
    return int'((addr - MemoryBase) >> 4);
  endfunction

  // With backpressure on, the ready and valid signals follow fixed patterns of the cycle
  // count, which is the same in both runs. A valid stays up until its handshake.
  logic backpressure = 1'b0;
  logic reads_expected = 1'b0;
  int   ticks = 0;

  always @(negedge clk) begin
    ticks <= ticks + 1;
    aw_ready <= !backpressure || ticks % 3 == 2;
    w_ready <= !backpressure || ticks % 7 == 1 || ticks % 7 == 2 || ticks % 7 == 4;
    ar_ready <= !backpressure || ticks % 4 == 3;
  end

  // A valid that meets a low ready must stay up, with its fields unchanged
  logic aw_waiting = 1'b0;
  logic w_waiting = 1'b0;
  logic ar_waiting = 1'b0;
  logic [AxiAxW-1:0] aw_held;
  logic [AxiWW-1:0] w_held;
  logic [AxiAxW-1:0] ar_held;
  int aw_waits = 0;
  int w_waits = 0;
  int ar_waits = 0;

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (aw_waiting && (aw_valid !== 1'b1 || aw !== aw_held))
        fail("AW changed before its handshake");
      if (w_waiting && (w_valid !== 1'b1 || w !== w_held)) fail("W changed before its handshake");
      if (ar_waiting && (ar_valid !== 1'b1 || ar !== ar_held))
        fail("AR changed before its handshake");
    end
    aw_waits <= aw_waits + (aw_waiting ? 1 : 0);
    w_waits <= w_waits + (w_waiting ? 1 : 0);
    ar_waits <= ar_waits + (ar_waiting ? 1 : 0);
    aw_waiting <= rst_n === 1'b1 && aw_valid === 1'b1 && !aw_ready;
    w_waiting <= rst_n === 1'b1 && w_valid === 1'b1 && !w_ready;
    ar_waiting <= rst_n === 1'b1 && ar_valid === 1'b1 && !ar_ready;
    aw_held <= aw;
    w_held <= w;
    ar_held <= ar;
  end

  logic [31:0] burst_addr[MaxBursts];
  int burst_beats[MaxBursts];
  int bursts_opened = 0;
  int bursts_filled = 0;
  int beats_in_burst = 0;
  int responses_owed = 0;

  logic [31:0] beat_addr[MaxBeats];
  logic [127:0] beat_data[MaxBeats];
  logic [15:0] beat_strb[MaxBeats];
  int beats = 0;

  wire aw_taken = aw_valid === 1'b1 && aw_ready;
  wire w_taken = w_valid === 1'b1 && w_ready;

  always @(posedge clk) begin
    logic [31:0] address;
    if (rst_n === 1'b1) begin
      if (aw_taken) begin
        if (bursts_opened - bursts_filled >= MaxBursts) fail("too many open bursts");
        if (aw_size !== 3'd4 || aw_burst !== 2'b01) fail("AW is not an INCR burst of 16 bytes");
        burst_addr[bursts_opened%MaxBursts] <= aw_addr;
        burst_beats[bursts_opened%MaxBursts] <= int'(aw_len) + 1;
        bursts_opened <= bursts_opened + 1;
      end

      if (w_taken) begin
        // A beat may come in the cycle of its own AW
        if (bursts_filled >= bursts_opened + aw_taken) fail("W beat ahead of its AW");
        else if (beats >= MaxBeats) fail("more beats than the test expects");
        else begin
          address = (bursts_filled < bursts_opened ? burst_addr[bursts_filled%MaxBursts] : aw_addr)
              + 32'(16 * beats_in_burst);
          beat_addr[beats] <= address;
          beat_data[beats] <= w_data;
          if (memory_index(address) >= 0) memory[memory_index(address)] <= w_data;
          beat_strb[beats] <= w_strb;
          beats <= beats + 1;
          if (w_strb !== 16'hFFFF) fail("W beat without every strobe");
          if (w_last !== ((beats_in_burst + 1 == (bursts_filled < bursts_opened
                             ? burst_beats[bursts_filled%MaxBursts] : int'(aw_len) + 1))))
            fail("WLAST does not match the burst length");
          if (w_last === 1'b1) begin
            beats_in_burst <= 0;
            bursts_filled  <= bursts_filled + 1;
          end else begin
            beats_in_burst <= beats_in_burst + 1;
          end
        end
      end
    end
  end

  // One B per filled burst, driven away from the clock edge
  logic b_taken = 1'b0;

  always @(posedge clk) begin
    b_taken <= b_valid && b_ready === 1'b1;
    if (rst_n !== 1'b1) responses_owed <= 0;
    else
      responses_owed <= responses_owed + (w_taken && w_last === 1'b1)
          - (b_valid && b_ready === 1'b1);
  end

  always @(negedge clk)
    b_valid <= (rst_n === 1'b1) && (responses_owed > 0)
        && (!backpressure || (b_valid && !b_taken) || ticks % 5 == 0);

  // Reads in AR order, with SLVERR on the one beat at read_error_addr
  logic [31:0] read_addr[MaxBursts];
  int read_beats[MaxBursts];
  int reads_opened = 0;
  int reads_done = 0;
  int beats_in_read = 0;
  int read_beats_total = 0;
  logic [31:0] read_error_addr = '1;
  logic read_error_sent = 1'b0;
  logic irq_at_read_error = 1'bx;
  logic r_taken = 1'b0;

  wire [31:0] r_addr = read_addr[reads_done%MaxBursts] + 32'(16 * beats_in_read);

  always @(posedge clk) begin
    r_taken <= r_valid && r_ready === 1'b1;
    if (rst_n !== 1'b1) begin
      reads_opened <= 0;
      reads_done <= 0;
      beats_in_read <= 0;
    end else begin
      if (ar_valid === 1'b1 && ar_ready) begin
        if (!reads_expected) fail("unexpected AXI read");
        if (reads_opened - reads_done >= MaxBursts) fail("too many open reads");
        if (ar_size !== 3'd4 || ar_burst !== 2'b01) fail("AR is not an INCR burst of 16 bytes");
        read_addr[reads_opened%MaxBursts] <= ar_addr;
        read_beats[reads_opened%MaxBursts] <= int'(ar_len) + 1;
        reads_opened <= reads_opened + 1;
      end

      if (r_valid && r_ready === 1'b1) begin
        read_beats_total <= read_beats_total + 1;
        if (r_resp != 2'b00) begin
          read_error_sent   <= 1'b1;
          irq_at_read_error <= irq;
        end
        if (r_last) begin
          beats_in_read <= 0;
          reads_done <= reads_done + 1;
        end else begin
          beats_in_read <= beats_in_read + 1;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n === 1'b1 && reads_done < reads_opened
        && (!backpressure || (r_valid && !r_taken) || ticks % 3 != 1)) begin
      r_valid <= 1'b1;
      r_data  <= memory_index(r_addr) >= 0 ? memory[memory_index(r_addr)] : '0;
      r_resp  <= r_addr == read_error_addr && !read_error_sent ? 2'b10 : 2'b00;
      r_last  <= beats_in_read + 1 == read_beats[reads_done%MaxBursts];
    end else begin
      r_valid <= 1'b0;
      r_data  <= '0;
      r_resp  <= 2'b00;
      r_last  <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // APB accesses
  // ---------------------------------------------------------------------------

  task automatic transfer(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strobe, output logic [31:0] rdata, output logic slverr);
    int waited;
    @(posedge pclk);
    paddr <= addr;
    pwrite <= write;
    pwdata <= write ? wdata : '0;
    pstrb <= write ? strobe : 4'h0;
    psel <= 1'b1;
    penable <= 1'b0;
    @(posedge pclk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge pclk);
      waited++;
    end while (pready !== 1'b1 && waited < ApbTimeout);
    if (pready !== 1'b1) fail($sformatf("no PREADY for %h", addr));
    rdata  = prdata;
    slverr = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data,
                       input logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    logic slverr;
    transfer(1'b1, addr, data, strobe, rdata, slverr);
    if (slverr !== 1'b0) fail($sformatf("write to %h answered PSLVERR %b", addr, slverr));
  endtask

  // Icarus 13 takes a default of '1 here as a single bit, so the mask is spelled out
  task automatic expect_read(input logic [15:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] rdata;
    logic slverr;
    transfer(1'b0, addr, '0, 4'h0, rdata, slverr);
    if (slverr !== 1'b0) fail($sformatf("read of %h answered PSLVERR %b", addr, slverr));
    if ((rdata & mask) !== (expected & mask))
      fail($sformatf("read of %h gave %h, expected %h under mask %h", addr, rdata, expected, mask));
  endtask

  task automatic expect_error(input logic write, input logic [15:0] addr);
    logic [31:0] rdata;
    logic slverr;
    transfer(write, addr, 32'hFFFF_FFFF, 4'hF, rdata, slverr);
    if (slverr !== 1'b1) fail($sformatf("access to %h answered PSLVERR %b", addr, slverr));
    if (!write && rdata !== 32'h0) fail($sformatf("error read of %h gave %h", addr, rdata));
  endtask

  task automatic write_read(input logic [15:0] addr, input logic [31:0] mask);
    logic [31:0] pattern;
    pattern = 32'hA5C3_5AF0 ^ {addr, addr};
    write(addr, pattern);
    expect_read(addr, pattern & mask);
    write(addr, ~pattern);
    expect_read(addr, ~pattern & mask);
  endtask

  // ---------------------------------------------------------------------------
  // Reset from X
  // ---------------------------------------------------------------------------

  // Both resets fall before the first clock edge, so the flip-flops are X up to then
  task automatic reset_from_x();
    #(ClkHalfPs / 4);
    rst_n   = 1'b0;
    presetn = 1'b0;
    repeat (3) @(posedge pclk);
    check_known = 1'b1;
    repeat (2) @(posedge pclk);
    @(negedge clk) rst_n = 1'b1;
    @(negedge pclk) presetn = 1'b1;
    repeat (40) @(posedge clk);
    $display("reset: control outputs known from reset on");
  endtask

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  task automatic register_map();
    // Reset values
    expect_read(RegId, IdValue);
    expect_read(RegConfig, {8'h0, 8'(Lanes), 4'h0, 4'(Beams), 8'(Channels)}, 32'h00FF_0FFF);
    expect_read(RegCtrl, 32'h0);
    expect_read(RegStatus, 32'h0);
    expect_read(RegIrqEnable, 32'h0);
    // The compounding record sweep holds STATE.IDLE low for 512 cycles after the reset
    expect_read(RegState, 32'h0, 32'h0000_000F);
    for (logic [15:0] a = RegTriggerOverrunCount; a <= RegReadErrorFiring; a += 4)
      expect_read(a, 32'h0);
    for (int c = 0; c < Channels; c++) expect_read(RegSaturationCount0 + 16'(4 * c), 32'h0);
    $display("register_map: reset values match");

    // Read-write fields
    write_read(RegIrqEnable, 32'h0000_0FFF);
    write_read(RegOutputBase, 32'hFFFF_FFF0);
    write_read(RegOutputStride, 32'hFFFF_FFF0);
    write_read(RegOutputMode, 32'h0000_0F31);
    write_read(RegNcoStep, 32'hFFFF_FFFF);
    write_read(RegElementPitch, 32'h3FFF_FFFF);
    write_read(RegApertureSlope, 32'h0000_FFFF);
    write_read(RegApertureMin, 32'h0000_FFFF);
    write_read(RegDcControl, 32'h0000_000F);
    write_read(RegDeadMask0, 32'h0000_000F);
    write_read(RegTestPattern, 32'h0FFF_0007);
    write_read(RegTestPatternInterval, 32'h0000_FFFF);
    for (int k = 0; k < 8; k++) write_read(RegFilterCoef0 + 16'(4 * k), 32'h0000_FFFF);
    for (int k = 0; k < 64; k += 9) write_read(RegWindow0 + 16'(4 * k), 32'h0000_FFFF);
    $display("register_map: read-write fields hold their bits");

    // Byte strobes and a descriptor word
    write(RegNcoStep, 32'h1122_3344);
    write(RegNcoStep, 32'hAABB_CCDD, 4'b0101);
    expect_read(RegNcoStep, 32'h11BB_33DD);
    write(RegDescriptor0 + 16'h28, 32'h0102_0304);
    write(RegDescriptor0 + 16'h28, 32'hF0E0_D0C0, 4'b1010);
    expect_read(RegDescriptor0 + 16'h28, 32'hF002_D004);

    // Addresses that do not exist in the proof build
    expect_error(1'b0, RegDeadMask1);
    expect_error(1'b0, 16'h00A0);
    expect_error(1'b0, RegSaturationCount0 + 16'(4 * Channels));
    expect_error(1'b1, RegDescriptor0 + 16'(32 * 4));
    $display("register_map: strobes, descriptor word and unmapped addresses match");

    expect_read(RegState, 32'h1 << StateIdle, 32'h0000_000F);
    $display("register_map: STATE.IDLE set after the record sweep");
  endtask

  // ---------------------------------------------------------------------------
  // A trigger with ENABLE clear and the timebase stopped
  // ---------------------------------------------------------------------------

  task automatic disabled_trigger();
    write(RegIrqEnable, 32'h1 << StatusTriggerDisabled);
    write(RegCtrl, 32'h0);
    expect_read(RegStatus, 32'h0);
    if (irq !== 1'b0) fail("irq set before the trigger");

    @(negedge clk);
    trigger = 1'b1;
    trigger_index = 10'd5;
    @(negedge clk);
    trigger = 1'b0;
    repeat (8) @(posedge clk);

    if (irq !== 1'b1) fail("irq not set after a disabled trigger");
    expect_read(RegStatus, 32'h1 << StatusTriggerDisabled);
    expect_read(RegTriggerDisabledCount, 32'd1);
    expect_read(RegState, 32'h1 << StateIdle, (32'h1 << StateIdle) | (32'h1 << StateFiring));
    write(RegStatus, 32'h1 << StatusTriggerDisabled);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("irq still set after STATUS was cleared");
    expect_read(RegStatus, 32'h0);
    $display("disabled_trigger: status, counter and irq match");
  endtask

  // ---------------------------------------------------------------------------
  // One firing written to memory
  // ---------------------------------------------------------------------------

  // AFE strobes of every channel in one cycle of each period, samples zero
  logic afe_running = 1'b0;
  int   afe_phase = 0;

  always @(negedge clk) begin
    afe_valid <= {Channels{afe_running && afe_phase == 0}};
    afe_phase <= afe_running ? (afe_phase + 1) % 16 : 0;
  end

  task automatic write_descriptor(input int index, input logic [255:0] descriptor);
    for (int word = 0; word < 8; word++)
      write(RegDescriptor0 + 16'(32 * index + 4 * word), descriptor[32*word+:32]);
  endtask

  // The samples and the window are zero, so every output sample is zero and the
  // test checks addresses, burst framing, the header and the status.
  task automatic firing();
    localparam logic [31:0] Base = 32'h0004_0000;
    localparam logic [31:0] Stride = 32'h0000_0100;
    localparam int Index = 1;
    localparam int Slot = 3;
    localparam int Angle = 2;
    localparam int StartDepth = 4;
    localparam int Count = 8;
    localparam int CaptureDelay = 4;
    localparam int OutputLag = 8;
    localparam int LineBeats = (Count * Beams * 2 + 15) / 16;
    localparam int StateTimebase = 2;
    logic [255:0] descriptor;
    logic [31:0] header[4];
    logic [31:0] block;
    int waited;

    // A core reset alone clears the settings of the register test
    @(negedge clk) rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
    repeat (10) @(posedge pclk);
    expect_read(RegTestPattern, 32'h0);
    expect_read(RegStatus, 32'h0);

    afe_running = 1'b1;

    descriptor = '0;
    descriptor[3*32+20+:10] = 10'(Slot);
    descriptor[3*32+31] = 1'b1;
    descriptor[4*32+20+:9] = 9'd128;
    descriptor[5*32+:14] = 14'(StartDepth);
    descriptor[5*32+28+:4] = 4'(Angle);
    descriptor[6*32+:16] = 16'(CaptureDelay);
    descriptor[6*32+16+:16] = 16'(OutputLag);
    descriptor[7*32+:15] = 15'(Count);
    descriptor[7*32+16+:16] = 16'h8000;
    write_descriptor(Index, descriptor);

    write(RegOutputBase, Base);
    write(RegOutputStride, Stride);
    write(RegOutputMode, 32'h1);
    write(RegIrqEnable, 32'h1 << StatusLineDone);
    write(RegCtrl, 32'h3);
    expect_read(RegState, 32'h1 << StateTimebase, 32'h1 << StateTimebase);

    @(negedge clk);
    trigger = 1'b1;
    trigger_index = 10'(Index);
    @(negedge clk);
    trigger = 1'b0;
    trigger_index = '0;

    waited = 0;
    while (irq !== 1'b1 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (irq !== 1'b1) fail("no LINE_DONE interrupt");
    repeat (20) @(posedge clk);
    expect_read(RegStatus, 32'h1 << StatusLineDone);
    expect_read(RegLastFiring, 32'(Index));
    expect_read(RegState, {16'd1, 16'h1 << StateIdle}, 32'hFFFF_0003);

    // Header fields (Interface specification, Line block in memory)
    header[0] = 32'(LineBeats);
    header[1] = 32'(Index) | (32'(Angle) << 10) | (32'h1 << 15) | (32'(Slot) << 16);
    header[2] = (32'h1 << 8) | (32'(Beams) << 12) | (32'(LineBeats) << 16);
    header[3] = 32'(StartDepth) | (32'(Count) << 16);
    block = Base + 32'(Slot) * Stride;

    if (beats != LineBeats + 1)
      fail($sformatf("%0d beats written, expected %0d", beats, LineBeats + 1));
    for (int beat = 0; beat < beats && beat < LineBeats; beat++) begin
      if (beat_addr[beat] !== block + 32'(16 * (beat + 1)) || beat_data[beat] !== '0)
        fail($sformatf("data beat %0d: %h at %h", beat, beat_data[beat], beat_addr[beat]));
    end
    if (beats == LineBeats + 1 && (beat_addr[LineBeats] !== block ||
        beat_data[LineBeats] !== {header[3], header[2], header[1], header[0]}))
      fail($sformatf(
           "header %h at %h, expected %h at %h",
           beat_data[LineBeats],
           beat_addr[LineBeats],
           {
             header[3], header[2], header[1], header[0]
           },
           block
           ));
    $display("firing: %0d beats at %h, header %h", beats, block, beat_data[LineBeats]);
  endtask

  // ---------------------------------------------------------------------------
  // Two lines of the pseudo-random test pattern, RF and then IQ
  // ---------------------------------------------------------------------------

  // The data beats are checked outside the testbench, against the same test on the
  // RTL and against the reference model, so here we check framing, the headers and
  // the status, and that the samples are known and mostly nonzero.
  //
  // Geometry: pitch 8 samples, so the elements sit at -16, -8, 0 and 8, beam 0 on
  // the axis and beam 1 at 4. T0 = 0, T1 = dr = 0.5 and n0 = 24 keep every delay
  // between 12 + j and 23.3 + j samples at step j, and L = 32 then leaves about
  // eight samples to each end of the 32-sample ring. APERTURE_MIN = 0xFFF gives
  // g = 2^-8, so the pairs use window entries 29 to 33.
  localparam logic [31:0] DataBase = 32'h0004_0000;
  localparam logic [31:0] DataStride = 32'h0000_0100;
  localparam int DataStartDepth = 24;
  localparam int DataCount = 32;
  localparam int DataCaptureDelay = 4;
  localparam int DataOutputLag = 32;
  localparam int DataLineBeats = 8;

  // AFE periods since the strobes started, for triggers a fixed number of periods apart
  int afe_periods = 0;

  always @(negedge clk) if (afe_running && afe_phase == 0) afe_periods <= afe_periods + 1;

  function automatic logic [255:0] data_descriptor(input int slot, input int angle);
    logic [255:0] descriptor;
    descriptor = '0;
    descriptor[1*32+:32] = 32'h8000_0000;
    descriptor[3*32+20+:10] = 10'(slot);
    descriptor[3*32+31] = 1'b1;
    descriptor[4*32+:20] = 20'd1024;
    descriptor[4*32+20+:9] = 9'd128;
    descriptor[5*32+:14] = 14'(DataStartDepth);
    descriptor[5*32+28+:4] = 4'(angle);
    descriptor[6*32+:16] = 16'(DataCaptureDelay);
    descriptor[6*32+16+:16] = 16'(DataOutputLag);
    descriptor[7*32+:15] = 15'(DataCount);
    descriptor[7*32+16+:16] = 16'h8000;
    return descriptor;
  endfunction

  // Trigger in slot 12 of the period, four cycles after the strobe. Strobe n of the
  // AFE lands in slot 8 of period n - 2 (Ingress specification, Timebase), and the
  // period goes to the log for the reference model.
  task automatic data_trigger(input string name, input int index);
    do @(negedge clk); while (afe_phase != 4);
    $display("%s: trigger of firing %0d in period %0d", name, index, afe_periods - 2);
    trigger = 1'b1;
    trigger_index = 10'(index);
    @(negedge clk);
    trigger = 1'b0;
    trigger_index = '0;
  endtask

  // Beats of one line block from beat index first on: every data beat at its
  // address and known, then the header. complete is 0 when beats are missing.
  task automatic check_block(input string name, input int first, input int line_beats,
                             input logic [31:0] block, input logic [127:0] header,
                             output logic complete);
    int last;
    last = first + line_beats;
    complete = beats > last;
    if (!complete) begin
      fail($sformatf("%s: %0d beats written, expected %0d", name, beats - first, line_beats + 1));
      return;
    end
    for (int beat = first; beat < last; beat++) begin
      if (beat_addr[beat] !== block + 32'(16 * (beat - first + 1)))
        fail($sformatf("%s: data beat %0d at %h", name, beat - first, beat_addr[beat]));
      if (unknown(beat_data[beat]))
        fail($sformatf("%s: data beat %0d unknown: %h", name, beat - first, beat_data[beat]));
    end
    if (beat_addr[last] !== block || beat_data[last] !== header)
      fail($sformatf(
           "%s: header %h at %h, expected %h at %h",
           name,
           beat_data[last],
           beat_addr[last],
           header,
           block
           ));
  endtask

  task automatic check_line(input string name, input int first, input int index, input int slot,
                            input int angle, input int frame, input logic rf, input int decimation);
    logic [31:0] header[4];
    logic [31:0] block;
    logic complete;
    int nonzero;
    int last;

    header[0] = 32'(DataLineBeats) | (32'(frame) << 16);
    header[1] = 32'(index) | (32'(angle) << 10) | (32'h1 << 15) | (32'(slot) << 16);
    header[2] = (32'(rf) << 8) | (32'(decimation) << 9) | (32'(Beams) << 12)
        | (32'(DataLineBeats) << 16);
    header[3] = 32'(DataStartDepth) | (32'(DataCount) << 16);
    block = DataBase + 32'(slot) * DataStride;
    last = first + DataLineBeats;

    check_block(name, first, DataLineBeats, block, {header[3], header[2], header[1], header[0]},
                complete);
    if (!complete) return;

    nonzero = 0;
    for (int beat = first; beat < last; beat++) begin
      for (int sample = 0; sample < 8; sample += 1) begin
        if (beat_data[beat][16*sample+:16] != 16'h0) nonzero++;
      end
    end
    if (nonzero < DataLineBeats * 4)
      fail($sformatf("%s: only %0d of %0d samples are nonzero", name, nonzero, DataLineBeats * 8));
    $display("%s: %0d beats at %h, %0d of %0d samples nonzero", name, DataLineBeats + 1, block,
             nonzero, DataLineBeats * 8);
  endtask

  // The IQ settings are written and committed while the RF line runs, which keeps
  // its own, and the IQ trigger comes two periods after the RF line's last step.
  task automatic data_firings();
    localparam int RfIndex = 2;
    localparam int IqIndex = 3;
    localparam int RfSlot = 5;
    localparam int IqSlot = 6;
    localparam int RfAngle = 7;
    localparam int IqAngle = 9;
    localparam int IqDecimation = 1;
    localparam int FirstFrame = 1;
    int first;
    int rf_period;
    int waited;

    first = beats;

    write(RegStatus, 32'h1 << StatusLineDone);
    write(RegTestPattern, 32'h3);
    write(RegElementPitch, 32'h2000_0000);
    write(RegApertureMin, 32'h0000_0FFF);
    write(RegOutputMode, 32'h0000_0301);
    for (int k = 26; k < 38; k++) write(RegWindow0 + 16'(4 * k), 32'h1800 + 32'(k - 26) * 32'h600);
    write_descriptor(RfIndex, data_descriptor(RfSlot, RfAngle));
    write_descriptor(IqIndex, data_descriptor(IqSlot, IqAngle));
    write(RegCtrl, 32'h3);
    expect_read(RegStatus, 32'h0);
    if (irq !== 1'b0) fail("irq set before the data firings");

    data_trigger("rf_line", RfIndex);
    rf_period = afe_periods;

    // IQ settings, after the RF trigger has been accepted
    repeat (32) @(posedge clk);
    expect_read(RegState, 32'h1 << StateFiring, (32'h1 << StateIdle) | (32'h1 << StateFiring));
    write(RegOutputMode, 32'h0000_0010 | 32'(IqDecimation) << 4);
    write(RegNcoStep, 32'h1400_0000);
    for (int k = 0; k < 8; k++) write(RegFilterCoef0 + 16'(4 * k), 32'h0200 + 32'(k) * 32'h0500);
    write(RegCtrl, 32'h3);

    while (afe_periods < rf_period + DataCaptureDelay + DataOutputLag + DataCount + 1)
      @(posedge clk);
    data_trigger("iq_line", IqIndex);

    waited = 0;
    while (beats < first + 2 * (DataLineBeats + 1) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (irq !== 1'b1) fail("no LINE_DONE interrupt for the data firings");
    expect_read(RegStatus, 32'h1 << StatusLineDone);
    expect_read(RegWindowErrorCount, 32'h0);
    expect_read(RegLastFiring, 32'(IqIndex));
    expect_read(RegState, {16'(FirstFrame + 2), 16'h1 << StateIdle}, 32'hFFFF_0003);

    if (beats != first + 2 * (DataLineBeats + 1))
      fail($sformatf("%0d beats written, expected %0d", beats - first, 2 * (DataLineBeats + 1)));
    check_line("rf_line", first, RfIndex, RfSlot, RfAngle, FirstFrame, 1'b1, 0);
    check_line("iq_line", first + DataLineBeats + 1, IqIndex, IqSlot, IqAngle, FirstFrame + 1, 1'b0,
               IqDecimation);
  endtask

  // ---------------------------------------------------------------------------
  // AFE samples, DC removal, a dead element, backpressure and a compounded line
  // ---------------------------------------------------------------------------

  // The AFE test drives its own samples, which the reference model rebuilds from the
  // same hash. Strobe n (from 0) carries frame n - 1, because the first strobe lands
  // in the period before period 0.
  logic afe_data = 1'b0;

  function automatic logic [SampleW-1:0] afe_value(input int channel, input int frame);
    logic [31:0] hash;
    int offset;
    hash = 32'(frame) * 32'h9E37_79B1 + 32'(channel) * 32'h85EB_CA77;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h2C1B_3C6D;
    hash = hash ^ (hash >> 12);
    case (channel)
      0: offset = 300;
      1: offset = -250;
      2: offset = 420;
      default: offset = 150;
    endcase

    // Full-scale samples for the saturation counters
    if (channel == 3 && (frame == 6 || frame == 11)) return 12'h7FF;
    if (channel == 3 && frame == 15) return 12'h800;
    if (channel == 2 && (frame == 44 || frame == 50)) return 12'h800;
    return SampleW'(offset + int'(hash[23:8] % 16'd1201) - 600);
  endfunction

  always @(negedge clk)
    if (afe_data && afe_running && afe_phase == 0)
      for (int channel = 0; channel < Channels; channel++)
        afe_sample[SampleW*channel+:SampleW] <= afe_value(channel, afe_periods - 1);

  localparam logic [31:0] AfeBase = 32'h0004_0000;
  localparam logic [31:0] AfeStride = 32'h0000_0100;
  localparam int AfeSlot = 3;
  localparam int AfeStartDepth = 8;
  localparam int AfeCount = 16;
  localparam int AfeCaptureDelay = 2;
  localparam int AfeOutputLag = 9;
  localparam int AfeLineBeats = 4;
  localparam int AfeDcShift = 2;
  localparam int AfeDeadChannel = 1;
  localparam int AfeGainShift = 2;
  localparam int AfeSinTheta = 410;
  // Data beat of the second angle whose partial sum is answered with SLVERR
  localparam int AfeErrorBeat = 1;
  localparam int StatusReadError = 8;

  // Pitch 2 samples, n0 = 8 and dr = T1 = 0.5 put the four taps of step j between
  // samples j + 2 and j + 8 of the capture, and with L = 9 the ring then holds up to
  // sample j + 9.
  function automatic logic [255:0] afe_descriptor(input int angle, input logic accumulate,
                                                  input logic frame_end, input int sin_theta);
    logic [255:0] descriptor;
    descriptor = '0;
    descriptor[1*32+:32] = 32'h8000_0000;
    descriptor[3*32+20+:10] = 10'(AfeSlot);
    descriptor[3*32+30] = accumulate;
    descriptor[3*32+31] = frame_end;
    descriptor[4*32+:20] = 20'd256;
    descriptor[4*32+20+:9] = 9'd128;
    descriptor[5*32+:14] = 14'(AfeStartDepth);
    descriptor[5*32+14+:14] = 14'(sin_theta);
    descriptor[5*32+28+:4] = 4'(angle);
    descriptor[6*32+:16] = 16'(AfeCaptureDelay);
    descriptor[6*32+16+:16] = 16'(AfeOutputLag);
    descriptor[7*32+:15] = 15'(AfeCount);
    descriptor[7*32+16+:16] = 16'h8000;
    return descriptor;
  endfunction

  task automatic check_afe_line(input string name, input int first, input int index,
                                input int angle, input logic accumulate, input logic frame_end,
                                input logic [31:0] flags);
    logic [31:0] header[4];
    logic [31:0] block;
    logic complete;
    int last;

    header[0] = 32'(AfeLineBeats);
    header[1] = 32'(index) | (32'(angle) << 10) | (32'(accumulate) << 14)
        | (32'(frame_end) << 15) | (32'(AfeSlot) << 16);
    header[2] = flags | (32'h1 << 8) | (32'(Beams) << 12) | (32'(AfeLineBeats) << 16);
    header[3] = 32'(AfeStartDepth) | (32'(AfeCount) << 16);
    block = AfeBase + 32'(AfeSlot) * AfeStride;
    last = first + AfeLineBeats;

    check_block(name, first, AfeLineBeats, block, {header[3], header[2], header[1], header[0]},
                complete);
    if (!complete) return;
    $display("%s: %0d beats at %h, header %h", name, AfeLineBeats + 1, block, beat_data[last]);
  endtask

  // Angle 0 is a plain line and angle 1 adds onto it, both with the same settings. The
  // memory answers the read of angle 1's data beat AfeErrorBeat with SLVERR, so that
  // beat keeps its own samples and the header, STATUS, the capture and irq_o report it.
  task automatic afe_firings();
    localparam int FirstIndex = 0;
    localparam int SecondIndex = 1;
    logic [31:0] block;
    int first_period;
    int waited;

    block = AfeBase + 32'(AfeSlot) * AfeStride;
    backpressure = 1'b1;
    reads_expected = 1'b1;
    read_error_addr = block + 32'(16 * (AfeErrorBeat + 1));

    // The shift must hold from frame 0, so it is written before the first strobe
    write(RegDcControl, 32'(AfeDcShift));
    afe_data = 1'b1;
    afe_running = 1'b1;

    write(RegOutputBase, AfeBase);
    write(RegOutputStride, AfeStride);
    write(RegOutputMode, 32'h1 | (32'(AfeGainShift) << 8));
    write(RegElementPitch, 32'h0800_0000);
    write(RegApertureMin, 32'h0000_0200);
    write(RegDeadMask0, 32'h1 << AfeDeadChannel);
    for (int k = 25; k < 34; k++) write(RegWindow0 + 16'(4 * k), 32'h1800 + 32'(k - 25) * 32'h600);
    write_descriptor(FirstIndex, afe_descriptor(0, 1'b0, 1'b0, 0));
    write(RegIrqEnable, 32'h1 << StatusReadError);
    write(RegCtrl, 32'h3);

    // The second descriptor is written while the first line runs
    data_trigger("afe_angle0", FirstIndex);
    first_period = afe_periods;
    write_descriptor(SecondIndex, afe_descriptor(1, 1'b1, 1'b1, AfeSinTheta));
    while (afe_periods < first_period + AfeCaptureDelay + AfeOutputLag + AfeCount + 1)
      @(posedge clk);
    data_trigger("afe_angle1", SecondIndex);

    waited = 0;
    while (beats < 2 * (AfeLineBeats + 1) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);

    if (!read_error_sent) fail("the read of the erroneous beat never came");
    if (irq_at_read_error !== 1'b0) fail("irq set before the read error");
    if (irq !== 1'b1) fail("no interrupt for the read error");
    if (read_beats_total != AfeLineBeats + 1)
      fail($sformatf("%0d beats read, expected %0d", read_beats_total, AfeLineBeats + 1));
    if (reads_opened != 1 || read_addr[0] !== block)
      fail($sformatf("%0d read bursts, the first at %h", reads_opened, read_addr[0]));
    expect_read(RegStatus, (32'h1 << StatusLineDone) | (32'h1 << StatusReadError));
    expect_read(RegReadErrorAddr, read_error_addr);
    expect_read(RegReadErrorFiring, 32'(SecondIndex));
    expect_read(RegWindowErrorCount, 32'h0);
    expect_read(RegLastFiring, 32'(SecondIndex));
    expect_read(RegState, {16'd1, 16'h1 << StateIdle}, 32'hFFFF_0003);
    expect_read(RegSaturationCount0 + 16'(4 * 2), 32'd2);
    expect_read(RegSaturationCount0 + 16'(4 * 3), 32'd3);

    write(RegStatus, 32'h1 << StatusReadError);
    repeat (4) @(posedge clk);
    if (irq !== 1'b0) fail("irq still set after READ_ERROR was cleared");
    expect_read(RegStatus, 32'h1 << StatusLineDone);

    if (beats != 2 * (AfeLineBeats + 1))
      fail($sformatf("%0d beats written, expected %0d", beats, 2 * (AfeLineBeats + 1)));
    check_afe_line("afe_angle0", 0, FirstIndex, 0, 1'b0, 1'b0, 32'h0);
    check_afe_line("afe_angle1", AfeLineBeats + 1, SecondIndex, 1, 1'b1, 1'b1, 32'h1 << 2);
    $display("afe_firings: SLVERR on the read at %h reported and cleared", read_error_addr);
    $display("afe_firings: AW waited %0d cycles, W %0d and AR %0d", aw_waits, w_waits, ar_waits);
  endtask

  // Every beat as index, address, data and strobes, for the comparison of runs
  task automatic dump_beats();
    int file;
    file = $fopen("beats.txt", "w");
    if (file == 0) begin
      fail("cannot open beats.txt");
      return;
    end
    for (int beat = 0; beat < beats; beat++)
      $fdisplay(file, "%0d %h %h %h", beat, beat_addr[beat], beat_data[beat], beat_strb[beat]);
    $fclose(file);
  endtask

  // +test=lines (the default) or +test=afe
  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "lines";
    reset_from_x();
    if (test == "lines") begin
      register_map();
      disabled_trigger();
      firing();
      data_firings();
    end else if (test == "afe") begin
      afe_firings();
    end else begin
      fail($sformatf("no test named %s", test));
    end
    repeat (10) @(posedge clk);
    dump_beats();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Hang guard
  initial begin
    #(200_000_000);
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
