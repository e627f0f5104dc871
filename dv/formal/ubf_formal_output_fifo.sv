// Formal harness: the output FIFO returns every beat once, in the order
// written and unchanged, and its full and empty flags follow its fill.
module ubf_formal_output_fifo
  import ubf_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // Free writer
    input logic                  write_i,
    input logic [AXI_DATA_W-1:0] wdata_i,
    input logic                  read_i,
    // Watched beat, taken when it is written
    input logic                  watch_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam int unsigned Depth = Cfg.fifo_beats;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned CountW = $clog2(Depth + 1);

  // Design under test
  logic [AXI_DATA_W-1:0] rdata;
  logic full;
  logic empty;

  ubf_output_fifo #(
      .Depth(Depth),
      .Width(AXI_DATA_W)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .write_i(write_i),
      .wdata_i(wdata_i),
      .read_i (read_i),
      .rdata_o(rdata),
      .full_o (full),
      .empty_o(empty)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  // ---------------------------------------------------------------------------
  // What the writer guarantees (output_writer.sby)
  // ---------------------------------------------------------------------------

`ifdef FORMAL
  reset_first_cycle :
  assume property (@(posedge clk) rst_n == started_q);

  no_write_when_full :
  assume property (@(posedge clk) !(write_i && full));

  no_read_when_empty :
  assume property (@(posedge clk) !(read_i && empty));
`endif

  // ---------------------------------------------------------------------------
  // Fill and watched beat
  // ---------------------------------------------------------------------------

  logic [CountW-1:0] held_q;
  logic watch_held_q;
  logic [CountW-1:0] watch_ahead_q;
  logic [AXI_DATA_W-1:0] watch_data_q;
  logic watch_read_q;
  logic watch_taken;
  logic watch_leaves;

  assign watch_taken  = write_i && watch_i && !watch_held_q;
  assign watch_leaves = read_i && watch_held_q && watch_ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      watch_held_q <= 1'b0;
      watch_ahead_q <= '0;
      watch_read_q <= 1'b0;
    end else begin
      held_q <= held_q + CountW'(write_i) - CountW'(read_i);
      watch_read_q <= watch_leaves;
      if (watch_leaves) begin
        watch_held_q <= 1'b0;
      end else if (watch_held_q && read_i) begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
      if (watch_taken) begin
        watch_held_q  <= 1'b1;
        watch_ahead_q <= held_q - CountW'(read_i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_taken) watch_data_q <= wdata_i;
  end

  // ---------------------------------------------------------------------------
  // Induction helper
  // ---------------------------------------------------------------------------

  logic [AddrW-1:0] watch_place;
  logic [AXI_DATA_W-1:0] watch_word;
  logic fifo_linked;

  assign watch_place = u_dut.read_address_q + AddrW'(watch_ahead_q);
  assign watch_word = u_dut.u_ram.g_behavioural.mem[watch_place];
  assign fifo_linked = u_dut.count_q == held_q && 32'(held_q) <= Depth &&
      u_dut.write_address_q == u_dut.read_address_q + AddrW'(held_q) &&
      (!watch_held_q || watch_word == watch_data_q);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      flags_follow_fill : assert (full == (32'(held_q) == Depth) && empty == (held_q == '0));
      beat_kept : assert (!watch_held_q || watch_ahead_q < held_q);
      beat_in_order : assert (!watch_read_q || rdata == watch_data_q);
      fifo_link : assert (fifo_linked);
    end
  end

endmodule
