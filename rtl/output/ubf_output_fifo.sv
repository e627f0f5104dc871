// Output beat FIFO in a two-port RAM, with read data one cycle after the read.
module ubf_output_fifo #(
    parameter  int unsigned Depth  = 768,
    parameter  int unsigned Width  = 128,
    localparam int unsigned AddrW  = (Depth <= 2) ? 1 : $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             write_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             read_i,
    output logic [Width-1:0] rdata_o,
    output logic             full_o,
    output logic             empty_o
);

  logic [ AddrW-1:0] write_address_q;
  logic [ AddrW-1:0] read_address_q;
  logic [CountW-1:0] count_q;

  function automatic logic [AddrW-1:0] advance(input logic [AddrW-1:0] address);
    return (32'(address) == Depth - 1) ? '0 : address + 1'b1;
  endfunction

  ubf_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_ram (
      .clk    (clk),
      .we_i   (write_i),
      .waddr_i(write_address_q),
      .wdata_i(wdata_i),
      .wmask_i({Width{1'b1}}),
      .re_i   (read_i),
      .raddr_i(read_address_q),
      .rdata_o(rdata_o)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address_q <= '0;
      read_address_q <= '0;
      count_q <= '0;
    end else begin
      if (write_i) write_address_q <= advance(write_address_q);
      if (read_i) read_address_q <= advance(read_address_q);
      if (write_i && !read_i) count_q <= count_q + 1'b1;
      else if (read_i && !write_i) count_q <= count_q - 1'b1;
    end
  end

  assign full_o  = (32'(count_q) == Depth);
  assign empty_o = (count_q == '0);

`ifndef SYNTHESIS
  no_write_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_i && full_o));

  no_read_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_i && empty_o));

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q) <= Depth);
`endif

endmodule
