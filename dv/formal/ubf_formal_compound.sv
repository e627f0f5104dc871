// Formal harness: a compounding read of a line never passes a write of an
// earlier line to the same slot, under any order of commands, beats, responses
// and read data that the writer and the AXI master can produce.
module ubf_formal_compound
  import ubf_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // Free line source
    input logic                       open_i,
    input logic                       open_slot_i,
    input logic                       open_accumulate_i,
    input logic [        FRAME_W-1:0] open_frame_i,
    input logic [        ANGLE_W-1:0] open_angle_i,
    input logic [     AXI_ADDR_W-1:0] open_address_i,
    input logic [                5:0] open_beats_i,
    input logic                       end_i,
    input logic [CONTEXT_INDEX_W-1:0] end_ctx_i,
    // Free writer
    input logic                       command_i,
    input logic [CONTEXT_INDEX_W-1:0] command_ctx_i,
    input logic                       command_header_i,
    input logic [                3:0] command_len_i,
    input logic                       beat_i,
    input logic [     AXI_DATA_W-1:0] beat_data_i,
    // Free AXI side
    input logic                       wr_cmd_ready_i,
    input logic                       wr_data_ready_i,
    input logic                       response_i,
    input logic [CONTEXT_INDEX_W-1:0] response_ctx_i,
    input logic                       response_header_i,
    input logic                       response_error_i,
    input logic                       rd_cmd_ready_i,
    input logic                       rd_beat_i,
    input logic                       rd_error_i,
    input logic [     AXI_DATA_W-1:0] rd_data_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam int unsigned MaxReads = 16;
  localparam int unsigned ReadIndexW = 4;
  localparam int unsigned CountW = 6;

  typedef struct packed {
    logic [2:0]                 reserved;
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [FIRING_INDEX_W-1:0]  firing_index;
  } tag_t;

  // Design under test
  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx;
  ubf_line_open_t line_open;
  ubf_line_end_t line_end;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] sums_ready;
  logic [CONTEXTS-1:0] sums_done;
  logic line_cmd_valid;
  logic line_cmd_ready;
  ubf_wr_cmd_t line_cmd;
  logic line_data_valid;
  logic line_data_ready;
  ubf_wr_data_t line_data;
  logic line_resp_valid;
  ubf_wr_resp_t line_resp;
  logic wr_cmd_valid;
  ubf_wr_cmd_t wr_cmd;
  logic wr_data_valid;
  ubf_wr_data_t wr_data;
  logic wr_resp_valid;
  ubf_wr_resp_t wr_resp;
  logic rd_cmd_valid;
  ubf_rd_cmd_t rd_cmd;
  logic rd_data_valid;
  ubf_rd_data_t rd_data;
  ubf_events_t events;
  logic busy;

  ubf_compound #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .line_ctx_i     (line_ctx),
      .line_open_i    (line_open),
      .line_end_i     (line_end),
      .sums_ready_o   (sums_ready),
      .sums_done_o    (sums_done),
      .wr_cmd_valid_i (line_cmd_valid),
      .wr_cmd_ready_o (line_cmd_ready),
      .wr_cmd_i       (line_cmd),
      .wr_data_valid_i(line_data_valid),
      .wr_data_ready_o(line_data_ready),
      .wr_data_i      (line_data),
      .wr_resp_valid_o(line_resp_valid),
      .wr_resp_o      (line_resp),
      .wr_cmd_valid_o (wr_cmd_valid),
      .wr_cmd_ready_i (wr_cmd_ready_i),
      .wr_cmd_o       (wr_cmd),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready_i),
      .wr_data_o      (wr_data),
      .wr_resp_valid_i(wr_resp_valid),
      .wr_resp_i      (wr_resp),
      .rd_cmd_valid_o (rd_cmd_valid),
      .rd_cmd_ready_i (rd_cmd_ready_i),
      .rd_cmd_o       (rd_cmd),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i      (rd_data),
      .events_o       (events),
      .busy_o         (busy)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

`ifdef FORMAL
  reset_first_cycle :
  assume property (@(posedge clk) rst_n == started_q);

  // Data never steers a read, so the proof holds the data at zero to keep the
  // read buffer out of the solver. The twin runs with random data.
  beat_data_zero :
  assume property (@(posedge clk) beat_data_i == '0);

  read_data_zero :
  assume property (@(posedge clk) rd_data_i == '0);
`endif

  // ---------------------------------------------------------------------------
  // Lines, reserved in context order on a free context and opened at the
  // writer a cycle later, as the sequencer fills a context before its line
  // reaches the writer
  // ---------------------------------------------------------------------------

  logic [CONTEXTS-1:0] live_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] older_q;
  logic [CONTEXTS-1:0] held_q;
  logic [CONTEXTS-1:0] ended_q;
  logic [CONTEXTS-1:0] header_sent_q;
  logic [CONTEXTS-1:0] header_out_q;
  logic [CONTEXTS-1:0][CountW-1:0] queued_q;
  logic [CONTEXTS-1:0][CountW-1:0] outstanding_q;
  logic [CONTEXT_INDEX_W-1:0] next_ctx_q;
  logic opens;
  logic open_q;
  logic [CONTEXT_INDEX_W-1:0] open_ctx_q;
  logic [AXI_ADDR_W-1:0] open_address_q;
  logic [5:0] open_beats_q;
  logic [CONTEXTS-1:0] same_slot_live;
  logic [CONTEXTS-1:0] releases;
  tag_t in_tag;
  tag_t out_tag;
  tag_t read_tag;

  assign opens = open_i && !live_q[next_ctx_q];

  always_comb begin
    line_open = '0;
    line_open.valid = open_q;
    line_open.ctx = open_ctx_q;
    line_open.address = {open_address_q[AXI_ADDR_W-1:4], 4'b0};
    line_open.beats = LINE_BEATS_W'(open_beats_q) + 1'b1;
    line_end.valid = end_i && live_q[end_ctx_i] && !ended_q[end_ctx_i];
    line_end.ctx = end_ctx_i;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      same_slot_live[ctx] = live_q[ctx] && line_ctx[ctx].line_slot == LINE_SLOT_W'(open_slot_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Writer: a command or beat is held until taken. Data bursts of a line go
  // before its one header, as the writer sends them.
  // ---------------------------------------------------------------------------

  logic command_legal;

  // The header of an accumulating line waits for its reads, and a data burst
  // for the partial sums of all its beats, as in the writer
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] sent_q;
  logic [LINE_BEATS_W:0] sent_after;

  assign sent_after = {1'b0, sent_q[command_ctx_i]} + LINE_BEATS_W'(command_len_i) + 1'b1;
  // Lines send their data in line order and their headers in line order
  logic [CONTEXTS-1:0] data_closed_q;

  assign command_legal = live_q[command_ctx_i] && !header_sent_q[command_ctx_i] &&
      (command_header_i ? (older_q[command_ctx_i] & live_q & ~header_sent_q) == '0 :
                          !data_closed_q[command_ctx_i]) &&
      (!line_ctx[command_ctx_i].accumulate ||
       (command_header_i ? sums_done[command_ctx_i] :
                           sent_after <= {1'b0, sums_ready[command_ctx_i]}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_cmd_valid <= 1'b0;
      line_cmd <= '0;
      line_data_valid <= 1'b0;
      line_data <= '0;
      sent_q <= '0;
      data_closed_q <= '0;
    end else begin
      if (opens) begin
        sent_q[next_ctx_q] <= '0;
        data_closed_q[next_ctx_q] <= 1'b0;
      end
      if ((!line_cmd_valid || line_cmd_ready) && command_i && command_legal &&
          !command_header_i &&
          !(line_cmd_valid && line_cmd_ready && in_tag.header && in_tag.ctx == command_ctx_i)) begin
        sent_q[command_ctx_i] <= sent_after[LINE_BEATS_W-1:0];
        data_closed_q <= data_closed_q | older_q[command_ctx_i];
      end
      if (!line_cmd_valid || line_cmd_ready) begin
        line_cmd_valid <= command_i && command_legal &&
            !(line_cmd_valid && line_cmd_ready && in_tag.header && in_tag.ctx == command_ctx_i);
        line_cmd.addr <= '0;
        line_cmd.len <= command_header_i ? '0 : command_len_i;
        line_cmd.tag <= WR_TAG_W'({4'b0, command_header_i, command_ctx_i, 10'(next_ctx_q)});
      end
      if (!line_data_valid || line_data_ready) begin
        line_data_valid <= beat_i;
        line_data.data <= beat_data_i;
        line_data.last <= 1'b0;
      end
    end
  end

  assign in_tag = tag_t'(line_cmd.tag);
  assign out_tag = tag_t'(wr_cmd.tag);
  assign read_tag = tag_t'(rd_cmd.tag);

  // ---------------------------------------------------------------------------
  // AXI side: a data response only for an outstanding data burst, and a header
  // response only once every data burst of the line is answered
  // ---------------------------------------------------------------------------

  logic data_response_legal;
  logic header_response_legal;

  assign data_response_legal = !response_header_i && outstanding_q[response_ctx_i] != '0;
  // B comes after the last W beat, so a header is answered only once every
  // commanded beat has left
  logic [7:0] beats_owed_q;

  assign header_response_legal = response_header_i && header_out_q[response_ctx_i] &&
      outstanding_q[response_ctx_i] == '0 && queued_q[response_ctx_i] == '0 &&
      beats_owed_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beats_owed_q <= '0;
    else beats_owed_q <= beats_owed_q +
        ((wr_cmd_valid && wr_cmd_ready_i) ? 8'(wr_cmd.len) + 8'd1 : 8'd0) -
        8'(wr_data_valid && wr_data_ready_i);
  end

  always_comb begin
    wr_resp_valid = response_i && (data_response_legal || header_response_legal);
    wr_resp.error = response_error_i;
    wr_resp.tag = WR_TAG_W'({4'b0, response_header_i, response_ctx_i, 10'd0});
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      releases[ctx] = wr_resp_valid && response_header_i && response_ctx_i == CONTEXT_INDEX_W'(ctx);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      older_q <= '0;
      held_q <= '0;
      ended_q <= '0;
      header_sent_q <= '0;
      header_out_q <= '0;
      queued_q <= '0;
      outstanding_q <= '0;
      next_ctx_q <= '0;
      line_ctx <= '0;
      open_q <= 1'b0;
      open_ctx_q <= '0;
      open_address_q <= '0;
      open_beats_q <= '0;
    end else begin
      open_q <= opens;
      open_ctx_q <= next_ctx_q;
      open_address_q <= open_address_i;
      open_beats_q <= open_beats_i;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        logic taken;
        logic issued;
        taken = line_cmd_valid && line_cmd_ready && in_tag.ctx == CONTEXT_INDEX_W'(ctx);
        issued = wr_cmd_valid && wr_cmd_ready_i && out_tag.ctx == CONTEXT_INDEX_W'(ctx);
        if (taken && in_tag.header) header_sent_q[ctx] <= 1'b1;
        if (issued && out_tag.header) header_out_q[ctx] <= 1'b1;
        queued_q[ctx] <= queued_q[ctx] + CountW'(taken && !in_tag.header) -
            CountW'(issued && !out_tag.header);
        outstanding_q[ctx] <= outstanding_q[ctx] + CountW'(issued && !out_tag.header) -
            CountW'(wr_resp_valid && !response_header_i && response_ctx_i == CONTEXT_INDEX_W'(ctx));
        if (line_end.valid && line_end.ctx == CONTEXT_INDEX_W'(ctx)) ended_q[ctx] <= 1'b1;
        for (int other = 0; other < CONTEXTS; other++) begin
          if (releases[other]) older_q[ctx][other] <= 1'b0;
        end
        if (releases[ctx]) begin
          live_q[ctx] <= 1'b0;
          held_q[ctx] <= 1'b0;
          header_sent_q[ctx] <= 1'b0;
          header_out_q[ctx] <= 1'b0;
        end
      end

      if (opens) begin
        live_q[next_ctx_q] <= 1'b1;
        older_q[next_ctx_q] <= live_q & ~releases;
        held_q[next_ctx_q] <= |(same_slot_live & ~releases);
        ended_q[next_ctx_q] <= 1'b0;
        next_ctx_q <= next_ctx_q + 1'b1;
        line_ctx[next_ctx_q] <= '0;
        line_ctx[next_ctx_q].firing_index <= 10'(next_ctx_q);
        line_ctx[next_ctx_q].frame <= open_frame_i;
        line_ctx[next_ctx_q].angle <= open_angle_i;
        line_ctx[next_ctx_q].accumulate <= open_accumulate_i;
        line_ctx[next_ctx_q].line_slot <= LINE_SLOT_W'(open_slot_i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data: in order, one burst length per read command
  // ---------------------------------------------------------------------------

  logic [MaxReads-1:0][3:0] read_len_q;
  logic [ReadIndexW-1:0] read_head_q;
  logic [ReadIndexW-1:0] read_tail_q;
  logic [ReadIndexW:0] reads_q;
  logic [3:0] read_beat_q;
  logic read_taken;
  logic read_burst_done;

  assign read_taken = rd_cmd_valid && rd_cmd_ready_i;
  assign rd_data_valid = rd_beat_i && reads_q != '0;
  assign read_burst_done = rd_data_valid && read_beat_q == read_len_q[read_head_q];

  always_comb begin
    rd_data = '0;
    rd_data.data = rd_data_i;
    rd_data.error = rd_error_i;
    rd_data.last = read_burst_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_head_q <= '0;
      read_tail_q <= '0;
      reads_q <= '0;
      read_beat_q <= '0;
    end else begin
      if (read_taken) read_tail_q <= read_tail_q + 1'b1;
      if (read_burst_done) read_head_q <= read_head_q + 1'b1;
      reads_q <= reads_q + (ReadIndexW + 1)'(read_taken) - (ReadIndexW + 1)'(read_burst_done);
      if (rd_data_valid) read_beat_q <= read_burst_done ? '0 : read_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_taken) read_len_q[read_tail_q] <= rd_cmd.len;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic read_passes;
  logic read_of_plain;

  // A read leaves for a line while an earlier line of its slot is still open,
  // that is, has a write queued, outstanding or its header not yet answered
  assign read_passes = read_taken &&
      |(older_q[read_tag.ctx] & live_q & same_slot_of(read_tag.ctx));
  assign read_of_plain = read_taken &&
      !(live_q[read_tag.ctx] && line_ctx[read_tag.ctx].accumulate);

  function automatic logic [CONTEXTS-1:0] same_slot_of(input logic [CONTEXT_INDEX_W-1:0] reader);
    logic [CONTEXTS-1:0] same;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      same[ctx] = line_ctx[ctx].line_slot == line_ctx[reader].line_slot;
    end
    return same;
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      read_never_passes_write : assert (!read_passes);
      read_only_accumulating : assert (!read_of_plain);
    end
  end

`ifndef FORMAL
  read_never_passes_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken |-> (older_q[read_tag.ctx] & live_q & same_slot_of(read_tag.ctx)) == '0);

  read_only_accumulating_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken |-> live_q[read_tag.ctx] && line_ctx[read_tag.ctx].accumulate);
`endif

  // A read that waited for an earlier line of its slot
  read_after_hold :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && held_q[read_tag.ctx]);

endmodule
