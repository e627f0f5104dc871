// Checks the macro mapping of the RAM wrappers against plain array models.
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

  // Small two-port RAMs on fakeregfile_32x46: a full macro depth over three
  // padded columns, and a half depth whose address is widened to the macro's
  localparam int unsigned SmallShapes = 2;
  localparam int unsigned SmallMaxW = 100;
  localparam int unsigned SmallDepth[SmallShapes] = '{32, 16};
  localparam int unsigned SmallWidth[SmallShapes] = '{100, 46 + 24};
  localparam int unsigned SmallColumns[SmallShapes] = '{3, 2};

  int small_errors[SmallShapes];
  int small_checks[SmallShapes];
  bit small_done[SmallShapes];

  for (genvar shape = 0; shape < SmallShapes; shape++) begin : g_small
    localparam int unsigned Depth = SmallDepth[shape];
    localparam int unsigned Width = SmallWidth[shape];
    localparam int unsigned AddrW = $clog2(Depth);

    logic we;
    logic [AddrW-1:0] waddr;
    logic [Width-1:0] wdata;
    logic [Width-1:0] wmask;
    logic re;
    logic [AddrW-1:0] raddr;
    logic [Width-1:0] rdata;

    ubf_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk    (clk),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .wmask_i(wmask),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );

    // The test is only meaningful on the macro mapping, so its last column must exist
    localparam int unsigned MacroW = 46;
    localparam int unsigned LastColumn = SmallColumns[shape] - 1;

    logic [MacroW-1:0] last_column_rdata;

    assign last_column_rdata = u_ram.g_macros.g_row[0].g_column[LastColumn].g_small.u_macro.rdata_out;

    function automatic logic [Width-1:0] random_word();
      logic [SmallMaxW+31:0] value;
      for (int word = 0; word <= SmallMaxW / 32; word++) value[word*32+:32] = $urandom();
      return Width'(value);
    endfunction

    logic [Width-1:0] model[Depth];
    bit written[Depth];

    initial begin
      logic [Width-1:0] expected;
      bit check;

      if (Width > MacroW * SmallColumns[shape] ||
          Width <= MacroW * (SmallColumns[shape] - 1)) begin
        $display("fakeregfile_32x46 shape %0d: %0d columns of %0d bits for %0d bits", shape,
                 SmallColumns[shape], MacroW, Width);
        small_errors[shape]++;
      end

      {we, re} = '0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      wmask = '0;
      check = 1'b0;

      for (int cycle = 0; cycle < Cycles; cycle++) begin
        @(negedge clk);
        if (check) begin
          small_checks[shape]++;
          if (rdata !== expected) begin
            small_errors[shape]++;
            $display("fakeregfile_32x46 shape %0d mismatch at cycle %0d", shape, cycle);
          end
        end

        // The read data is held until the next read, whatever is written meanwhile
        we = $urandom_range(0, 1) == 1;
        waddr = AddrW'($urandom_range(0, Depth - 1));
        wdata = random_word();
        wmask = (written[waddr] && $urandom_range(0, 2) != 0) ? random_word() : '1;
        re = $urandom_range(0, 2) == 0;
        raddr = AddrW'($urandom_range(0, Depth - 1));
        if (we && re && raddr == waddr) re = 1'b0;
        if (re) begin
          check = written[raddr];
          if (check) expected = model[raddr];
        end
        if (we) begin
          model[waddr] = (model[waddr] & ~wmask) | (wdata & wmask);
          written[waddr] = 1'b1;
        end
      end
      small_done[shape] = 1'b1;
    end
  end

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

    wait (small_done.and() == 1'b1);
    for (int shape = 0; shape < SmallShapes; shape++) begin
      $display("fakeregfile_32x46 shape %0d: %0d outputs checked, %0d mismatches", shape,
               small_checks[shape], small_errors[shape]);
      errors += small_errors[shape];
      if (small_checks[shape] < Cycles / 2) errors++;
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
