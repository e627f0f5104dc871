// Small first-in first-out queue held in flip-flops.
module ubf_flop_fifo #(
    parameter int unsigned Depth = 2,
    parameter type data_t = logic,
    localparam int unsigned PointerW = (Depth <= 2) ? 1 : $clog2(Depth),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  push_i,
    input  data_t data_i,
    input  logic  pop_i,
    output data_t data_o,
    output logic  empty_o,
    output logic  full_o
);

  data_t storage_q[Depth];
  logic [PointerW-1:0] write_pointer_q;
  logic [PointerW-1:0] read_pointer_q;
  logic [CountW-1:0] count_q;

  function automatic logic [PointerW-1:0] advance(input logic [PointerW-1:0] pointer);
    return (32'(pointer) == Depth - 1) ? '0 : pointer + 1'b1;
  endfunction

  // Payload
  always_ff @(posedge clk) begin
    if (push_i) storage_q[write_pointer_q] <= data_i;
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) write_pointer_q <= advance(write_pointer_q);
      if (pop_i) read_pointer_q <= advance(read_pointer_q);
      if (push_i && !pop_i) count_q <= count_q + 1'b1;
      else if (pop_i && !push_i) count_q <= count_q - 1'b1;
    end
  end

  assign data_o  = storage_q[read_pointer_q];
  assign empty_o = (count_q == '0);
  assign full_o  = (32'(count_q) == Depth);

`ifndef SYNTHESIS
  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_i && full_o));

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_i && empty_o));
`endif

endmodule
