// Two-port RAM, one synchronous read and one masked write per cycle.
//
// Simulation uses a behavioural array that returns X for a word that was never
// written and for a read of the word written in the same cycle. Synthesis
// (UBF_ASAP7_MACROS) tiles arrays over 4,096 bits onto fakeregfile_128x64 macros,
// arrays of at most 32 words and 512 bits or more onto fakeregfile_32x46 macros,
// and keeps the rest in flip-flops.
module ubf_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrW = (Depth <= 2) ? 1 : $clog2(Depth)
) (
    input  logic             clk,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic [Width-1:0] wmask_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

`ifdef UBF_ASAP7_MACROS
  localparam bit UseSmall = (Depth <= 32) && (Depth * Width >= 512);
  localparam int unsigned MacroDepth = UseSmall ? 32 : 128;
  localparam int unsigned MacroWidth = UseSmall ? 46 : 64;
  localparam int unsigned MacroAddrW = UseSmall ? 5 : 7;
  localparam bit UseMacros = (Depth * Width > 4096) || UseSmall;
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_behavioural
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (we_i) mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end

    always_ff @(posedge clk) begin
      if (re_i) begin
        if (we_i && waddr_i == raddr_i) rdata_o <= 'x;
        else rdata_o <= mem[raddr_i];
      end
    end
`ifdef UBF_ASAP7_MACROS
  end else begin : g_macros
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows <= 1) ? 1 : $clog2(Rows);
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [PaddedWidth-1:0] wdata_padded;
    logic [PaddedWidth-1:0] wmask_padded;
    logic [Rows-1:0][PaddedWidth-1:0] row_rdata;
    logic [RowW-1:0] read_row_q;

    assign wdata_padded = PaddedWidth'(wdata_i);
    assign wmask_padded = PaddedWidth'(wmask_i);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = we_i && (Rows == 1 || RowW'(waddr_i >> MacroAddrW) == RowW'(row));
      assign row_re = re_i && (Rows == 1 || RowW'(raddr_i >> MacroAddrW) == RowW'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (UseSmall) begin : g_small
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (MacroAddrW'(raddr_i)),
              .waddr_in (MacroAddrW'(waddr_i)),
              .wdata_in (wdata_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_padded[column*MacroWidth+:MacroWidth]),
              .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_large
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr_i[6:0]),
              .waddr_in (waddr_i[6:0]),
              .wdata_in (wdata_padded[column*MacroWidth+:MacroWidth]),
              .wmask_in (wmask_padded[column*MacroWidth+:MacroWidth]),
              .rdata_out(row_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    always_ff @(posedge clk) begin
      if (re_i) read_row_q <= (Rows == 1) ? '0 : RowW'(raddr_i >> MacroAddrW);
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];
`endif
  end

`ifndef SYNTHESIS
  read_write_collision :
  assert property (@(posedge clk) !(re_i && we_i && raddr_i == waddr_i))
  else $error("ubf_ram_1r1w: read and write of the same word in one cycle");

  address_in_range :
  assert property (@(posedge clk) (!we_i || 32'(waddr_i) < Depth) && (!re_i || 32'(raddr_i) < Depth));
`endif

endmodule
