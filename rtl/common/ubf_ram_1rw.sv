// Single-port RAM with a synchronous read.
//
// Simulation uses a behavioural array that returns X for a word that was never
// written. Synthesis (UBF_ASAP7_MACROS) tiles arrays over 4,096 bits onto
// fakeram7_256x256 macros, which have no write mask.
module ubf_ram_1rw #(
    parameter int unsigned Depth = 1024,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = (Depth <= 2) ? 1 : $clog2(Depth)
) (
    input  logic             clk,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef UBF_ASAP7_MACROS
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 256;
  localparam bit UseMacros = (Depth * Width > 4096);
`else
  localparam bit UseMacros = 1'b0;
`endif

  if (!UseMacros) begin : g_behavioural
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (req_i) begin
        if (we_i) mem[addr_i] <= wdata_i;
        else rdata_o <= mem[addr_i];
      end
    end
`ifdef UBF_ASAP7_MACROS
  end else begin : g_macros
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows <= 1) ? 1 : $clog2(Rows);
    localparam int unsigned PaddedWidth = Columns * MacroWidth;

    logic [PaddedWidth-1:0] wdata_padded;
    logic [Rows-1:0][PaddedWidth-1:0] row_rdata;
    logic [RowW-1:0] read_row_q;

    assign wdata_padded = PaddedWidth'(wdata_i);

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_ce;

      assign row_ce = req_i && (Rows == 1 || RowW'(addr_i >> 8) == RowW'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(addr_i[7:0]),
            .wd_in  (wdata_padded[column*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[row][column*MacroWidth+:MacroWidth])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (req_i && !we_i) read_row_q <= (Rows == 1) ? '0 : RowW'(addr_i >> 8);
    end

    assign rdata_o = row_rdata[read_row_q][Width-1:0];
`endif
  end

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk) !req_i || 32'(addr_i) < Depth);
`endif

endmodule
