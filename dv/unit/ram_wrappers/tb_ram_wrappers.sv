// Checks the macro tiling of the RAM wrappers against a plain array model.
module tb_ram_wrappers;

  localparam int unsigned Depth1r1w = 768;
  localparam int unsigned Width1r1w = 128;
  localparam int unsigned Depth1rw = 1024;
  localparam int unsigned Width1rw = 256;
  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // Two-port RAM
  logic we;
  logic [9:0] waddr;
  logic [Width1r1w-1:0] wdata;
  logic [Width1r1w-1:0] wmask;
  logic re;
  logic [9:0] raddr;
  logic [Width1r1w-1:0] rdata;

  ubf_ram_1r1w #(
      .Depth(Depth1r1w),
      .Width(Width1r1w)
  ) u_ram_1r1w (
      .clk    (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // Single-port RAM
  logic req;
  logic sp_we;
  logic [9:0] addr;
  logic [Width1rw-1:0] sp_wdata;
  logic [Width1rw-1:0] sp_rdata;

  ubf_ram_1rw #(
      .Depth(Depth1rw),
      .Width(Width1rw)
  ) u_ram_1rw (
      .clk    (clk),
      .req_i  (req),
      .we_i   (sp_we),
      .addr_i (addr),
      .wdata_i(sp_wdata),
      .rdata_o(sp_rdata)
  );

  function automatic logic [Width1r1w-1:0] random_wide1();
    logic [Width1r1w-1:0] value;
    for (int word = 0; word < Width1r1w / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [Width1rw-1:0] random_wide2();
    logic [Width1rw-1:0] value;
    for (int word = 0; word < Width1rw / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  logic [Width1r1w-1:0] model1[Depth1r1w];
  logic [Width1rw-1:0] model2[Depth1rw];
  bit written1[Depth1r1w];
  bit written2[Depth1rw];
  int errors = 0;
  int checks = 0;

  initial begin
    logic [Width1r1w-1:0] expect1;
    logic [Width1rw-1:0] expect2;
    bit check1;
    bit check2;

    void'($urandom(7));
    {we, re, req, sp_we} = '0;
    waddr = '0;
    raddr = '0;
    addr = '0;
    wdata = '0;
    wmask = '0;
    sp_wdata = '0;
    check1 = 1'b0;
    check2 = 1'b0;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (check1) begin
        checks++;
        if (rdata !== expect1) begin
          errors++;
          $display("1r1w mismatch at cycle %0d", cycle);
        end
      end
      if (check2) begin
        checks++;
        if (sp_rdata !== expect2) begin
          errors++;
          $display("1rw mismatch at cycle %0d", cycle);
        end
      end

      we = $urandom_range(0, 1) == 1;
      waddr = 10'($urandom_range(0, Depth1r1w - 1));
      wdata = random_wide1();
      // A word is written whole the first time, so no read returns unwritten bits
      wmask = (written1[waddr] && $urandom_range(0, 3) == 0) ? random_wide1() : '1;
      re = $urandom_range(0, 1) == 1;
      raddr = 10'($urandom_range(0, Depth1r1w - 1));
      if (we && re && raddr == waddr) re = 1'b0;
      check1 = re && written1[raddr];
      if (check1) expect1 = model1[raddr];
      if (we) begin
        model1[waddr] = (model1[waddr] & ~wmask) | (wdata & wmask);
        written1[waddr] = 1'b1;
      end

      req = $urandom_range(0, 1) == 1;
      sp_we = $urandom_range(0, 1) == 1;
      addr = 10'($urandom_range(0, Depth1rw - 1));
      sp_wdata = random_wide2();
      check2 = req && !sp_we && written2[addr];
      if (check2) expect2 = model2[addr];
      if (req && sp_we) begin
        model2[addr] = sp_wdata;
        written2[addr] = 1'b1;
      end
    end

    if (errors != 0 || checks < Cycles / 2) begin
      $display("TEST FAILED: %0d mismatches in %0d checks", errors, checks);
      $fatal(1);
    end
    $display("%0d reads checked", checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
