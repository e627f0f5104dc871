// Firing descriptor table in one single-port RAM, shared by trigger fetches and APB words.
//
// A fetch has the port whenever it asks for it, and its entry appears on fetch_desc_o
// two cycles later. An APB word read takes one RAM read. An APB word write is a read
// of the entry, a cycle that decides the write, and a write of the merged entry,
// because the macro has no write mask. The write goes only if no fetch holds the port
// in the deciding cycle or asks for it in the next one, and otherwise the entry is
// read again, so a fetch sees each word write whole or not at all.
module ubf_desc_table
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    localparam int unsigned IndexW = descriptor_index_w(Cfg)
) (
    input  logic                       clk,
    // The assertions read rst_n in disable iff, which Verilator counts as synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       fetch_i,
    input  logic                       fetch_next_i,
    input  logic          [IndexW-1:0] fetch_index_i,
    output ubf_desc_t                  fetch_desc_o,
    input  ubf_desc_req_t              desc_req_i,
    output ubf_desc_rsp_t              desc_rsp_o
);

  localparam int unsigned WordW = $clog2(DESC_WORDS);

  typedef enum logic [1:0] {
    TableIdle,
    TableData,
    TableWrite
  } table_state_e;

  table_state_e state_q;
  logic fetch_read_q;
  logic ram_req;
  logic ram_we;
  logic [IndexW-1:0] ram_addr;
  logic [DESC_W-1:0] ram_wdata;
  logic [DESC_W-1:0] ram_rdata;
  logic [IndexW-1:0] apb_index;
  logic [WordW-1:0] apb_word;
  logic apb_read;
  logic apb_write;
  logic write_q;
  ubf_desc_t fetch_desc_q;

  assign apb_index = IndexW'(desc_req_i.word >> WordW);
  assign apb_word  = desc_req_i.word[WordW-1:0];

  // An APB read goes out from TableIdle, and its data (or the old entry for a write)
  // is on ram_rdata in TableData.
  assign apb_read  = !fetch_i && state_q == TableIdle && desc_req_i.valid;
  assign apb_write = !fetch_i && !fetch_next_i && state_q == TableData && desc_req_i.write;

  always_comb begin
    ram_wdata = ram_rdata;
    ram_wdata[apb_word*32+:32] = desc_req_i.wdata;
  end

  // Port arbitration. The write is driven only from write_q and the held request, which
  // rst_n does not clear, so a reset that falls at the write edge leaves the RAM's inputs
  // as they were. The fetch has no port in that cycle.
  always_comb begin
    ram_req  = fetch_i || apb_read || write_q;
    ram_we   = write_q;
    ram_addr = (fetch_i && !write_q) ? fetch_index_i : apb_index;
  end

  ubf_ram_1rw #(
      .Depth(Cfg.descriptors),
      .Width(DESC_W)
  ) u_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= TableIdle;
      fetch_read_q <= 1'b0;
    end else begin
      fetch_read_q <= fetch_i;
      unique case (state_q)
        TableIdle: if (apb_read) state_q <= TableData;
        TableData: state_q <= apb_write ? TableWrite : TableIdle;
        TableWrite: state_q <= TableIdle;
        default: state_q <= TableIdle;
      endcase
    end
  end

  // Write strobe with a synchronous reset, so that it changes only on a clock edge
  always_ff @(posedge clk) begin
    if (!rst_n) write_q <= 1'b0;
    else write_q <= apb_write;
  end

  always_ff @(posedge clk) begin
    if (fetch_read_q) fetch_desc_q <= ubf_desc_t'(ram_rdata);
  end

  assign fetch_desc_o = fetch_desc_q;

  always_comb begin
    desc_rsp_o.ready = (state_q == TableData && !desc_req_i.write) || state_q == TableWrite;
    desc_rsp_o.rdata = ram_rdata[apb_word*32+:32];
  end

`ifndef SYNTHESIS
  rsp_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) desc_rsp_o.ready |-> desc_req_i.valid);

  data_state_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == TableData |-> desc_req_i.valid);

  // The RAM takes a write exactly when a word write is answered, at the entry of
  // that word, so a write that meets a fetch is given up whole.
  logic ram_write;

  assign ram_write = u_ram.req_i && u_ram.we_i;

  write_only_when_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_write == (desc_rsp_o.ready && desc_req_i.write) &&
      (!ram_write || u_ram.addr_i == IndexW'(desc_req_i.word >> WordW)));

  // A fetch never finds the port taken by a write
  no_fetch_at_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_q |-> !fetch_i);
`endif

endmodule
