// Formal harness: a compounding read of a line never passes a write of an
// earlier line to the same slot, and a history read of a filtered Doppler
// member never passes a write of an earlier line to any of its history slots,
// under any order of commands, beats, responses and read data that the writer
// and the AXI master can produce.
module ubf_formal_compound
  import ubf_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // Free line source
    input logic                       open_i,
    input logic [    LINE_SLOT_W-1:0] open_slot_i,
    input logic                       open_accumulate_i,
    input logic [        FRAME_W-1:0] open_frame_i,
    input logic                       open_frame_gap_i,
    input logic                       open_commit_i,
    input logic [        ANGLE_W-1:0] open_angle_i,
    input logic                       open_doppler_i,
    input logic [                1:0] open_taps_i,
    input logic [     AXI_ADDR_W-1:0] open_address_i,
    input logic [     AXI_ADDR_W-1:0] open_stride_i,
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
    input logic [     AXI_DATA_W-1:0] rd_data_i,
    // Watched context, taken while reset is held
    input logic [CONTEXT_INDEX_W-1:0] watch_ctx_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam int unsigned MaxReads = 16;
  localparam int unsigned ReadIndexW = 4;
  localparam int unsigned CountW = 6;
  localparam int unsigned HistoryTerms = WALL_TAPS_MAX - 1;
  localparam int unsigned BurstQueueDepth = 8;
  localparam int unsigned BurstQueueW = 3;
  localparam int unsigned AwQueueDepth = 16;
  localparam int unsigned AwQueueW = 4;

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
  logic wr_cmd_ready;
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

  // A record of two words keeps the sweep short. Slots that differ in their
  // low two bits only share its entries, which changes what the record says
  // but not when a read may leave.
  ubf_compound #(
      .Cfg        (Cfg),
      .RecordSlots(4)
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
      .wr_cmd_ready_i (wr_cmd_ready),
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

  // The induction follows the reads of one context, chosen freely, so the
  // proof holds for every context
  logic [CONTEXT_INDEX_W-1:0] watch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) watch_q <= watch_ctx_i;
  end

`ifdef FORMAL
  reset_first_cycle :
  assume property (@(posedge clk) rst_n == started_q);

  // Data never steers a read, so the proof holds the data at zero to keep the
  // read buffer out of the solver. The twin runs with random data.
  beat_data_zero :
  assume property (@(posedge clk) beat_data_i == '0);

  read_data_zero :
  assume property (@(posedge clk) rd_data_i == '0);

`ifdef COVER_RUN
  // The cover runs only have to show that reads happen, so they leave the
  // writer idle and the read data clean, which keeps the write path out of
  // their search. In compound_cover.sby responses stay free, so holds still
  // clear.
  cover_writer_idle :
  assume property (@(posedge clk) !command_i && !beat_i && !end_i && !rd_error_i);
`ifdef COVER_TAPS_4
  // compound_cover_taps4.sby: a filtered member with T = 4 needs four record
  // lookups and three address steps before its first read, about 33 cycles,
  // which the free environment makes too slow to reach. Here every line is
  // such a member and the AXI side takes reads at once.
  cover_taps_4_only :
  assume property (@(posedge clk) open_doppler_i && open_taps_i == 2'd0 && open_angle_i == 4'd3 &&
      !response_i && rd_cmd_ready_i);
`endif
`endif
`endif

  // ---------------------------------------------------------------------------
  // Per-line facts of the Interface specification, section Doppler ensemble:
  // a Doppler member with e >= T - 1 is filtered and reads its T - 1 history
  // slots s - 1 to s - T + 1, an accumulating line reads its own slot
  // ---------------------------------------------------------------------------

  function automatic logic reads_of(input logic [CONTEXT_INDEX_W-1:0] ctx);
    return line_ctx[ctx].accumulate || line_filtered(line_ctx[ctx]);
  endfunction

  function automatic logic [1:0] history_terms_of(input logic [CONTEXT_INDEX_W-1:0] ctx);
    return line_filtered(line_ctx[ctx]) ? 2'(line_ctx[ctx].settings.wall_taps - 1'b1) : 2'd0;
  endfunction

  function automatic logic [CONTEXTS-1:0] same_slot_of(input logic [CONTEXT_INDEX_W-1:0] reader);
    logic [CONTEXTS-1:0] same;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      same[ctx] = line_ctx[ctx].line_slot == line_ctx[reader].line_slot;
    end
    return same;
  endfunction

  // Lines on slots s - 1 to s - T + 1 of a filtered member
  function automatic logic [CONTEXTS-1:0] history_slot_of(
      input logic [CONTEXT_INDEX_W-1:0] reader);
    logic [CONTEXTS-1:0] found;
    found = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      for (int term = 1; term <= HistoryTerms; term++) begin
        if (2'(term) <= history_terms_of(reader) &&
            line_ctx[ctx].line_slot == line_ctx[reader].line_slot - LINE_SLOT_W'(term)) begin
          found[ctx] = 1'b1;
        end
      end
    end
    return found;
  endfunction

  // The slots whose earlier writes hold a line's reads
  function automatic logic [CONTEXTS-1:0] read_slot_of(input logic [CONTEXT_INDEX_W-1:0] reader);
    return line_filtered(line_ctx[reader]) ? history_slot_of(reader) : same_slot_of(reader);
  endfunction

  // ---------------------------------------------------------------------------
  // Lines, reserved in context order on a free context and opened at the
  // writer two cycles later. The sequencer fills a context at its acceptance,
  // W + L periods before its line reaches the writer, and holds it until the
  // release (Sequencer specification, section Firing contexts), so the
  // engine's per-line facts, registered from the context, are in place when
  // the line opens.
  // ---------------------------------------------------------------------------

  logic [CONTEXTS-1:0] live_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] older_q;
  logic [CONTEXTS-1:0] held_q;
  logic [CONTEXTS-1:0] history_held_q;
  logic [CONTEXTS-1:0] ended_q;
  logic [CONTEXTS-1:0] header_sent_q;
  logic [CONTEXT_INDEX_W-1:0] next_ctx_q;
  logic opens;
  logic reserve_q;
  logic [CONTEXT_INDEX_W-1:0] reserve_ctx_q;
  logic [AXI_ADDR_W-1:0] reserve_address_q;
  logic [5:0] reserve_beats_q;
  logic open_q;
  logic [CONTEXT_INDEX_W-1:0] open_ctx_q;
  logic [AXI_ADDR_W-1:0] open_address_q;
  logic [5:0] open_beats_q;
  logic [CONTEXTS-1:0] pending_open;
  logic [CONTEXTS-1:0] opened;
  logic [CONTEXTS-1:0] same_slot_live;
  logic [CONTEXTS-1:0] history_slot_live;
  logic [CONTEXTS-1:0] releases;
  logic [WALL_TAPS_W-1:0] open_taps;
  logic open_doppler;
  tag_t in_tag;
  tag_t out_tag;
  tag_t read_tag;

  assign opens = open_i && !live_q[next_ctx_q];
  // Taps 2 to 4, the only ones a Doppler member is accepted with
  assign open_taps = (open_taps_i == 2'd0) ? WALL_TAPS_W'(4) : WALL_TAPS_W'(open_taps_i) + 1'b1;
  assign open_doppler = open_doppler_i;

  always_comb begin
    pending_open = '0;
    if (reserve_q) pending_open[reserve_ctx_q] = 1'b1;
    if (open_q) pending_open[open_ctx_q] = 1'b1;
    // Open at the unit, or opening in this cycle's edge
    opened = live_q & ~pending_open;
  end

  always_comb begin
    line_open = '0;
    line_open.valid = open_q;
    line_open.ctx = open_ctx_q;
    line_open.address = {open_address_q[AXI_ADDR_W-1:4], 4'b0};
    line_open.beats = LINE_BEATS_W'(open_beats_q) + 1'b1;
    // A line ends at the writer once it is open there
    line_end.valid = end_i && live_q[end_ctx_i] && !ended_q[end_ctx_i] &&
        !(reserve_q && reserve_ctx_q == end_ctx_i);
    line_end.ctx = end_ctx_i;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      logic history_slot;
      history_slot = 1'b0;
      for (int term = 1; term <= HistoryTerms; term++) begin
        if (term < 32'(open_taps) && line_ctx[ctx].line_slot == open_slot_i - LINE_SLOT_W'(term)) begin
          history_slot = 1'b1;
        end
      end
      same_slot_live[ctx] = live_q[ctx] && line_ctx[ctx].line_slot == open_slot_i;
      history_slot_live[ctx] = live_q[ctx] && history_slot;
    end
  end

  // ---------------------------------------------------------------------------
  // Writer: a command or beat is held until taken. Data bursts of a line go
  // before its one header, as the writer sends them.
  // ---------------------------------------------------------------------------

  logic command_legal;

  // The header of a line that reads waits for its reads, and a data burst
  // for the partial sums or history of all its beats, as in the writer. A
  // line's data bursts cover at most its expected beats, and none is formed
  // after its end (line_end_o: every beat of the line is in a burst or
  // dropped).
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] sent_q;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] line_beats_q;
  logic [LINE_BEATS_W:0] sent_after;

  assign sent_after = {1'b0, sent_q[command_ctx_i]} + LINE_BEATS_W'(command_len_i) + 1'b1;
  // Lines send their data in line order and their headers in line order
  logic [CONTEXTS-1:0] data_closed_q;

  assign command_legal = live_q[command_ctx_i] && !pending_open[command_ctx_i] &&
      !header_sent_q[command_ctx_i] &&
      (command_header_i ? (older_q[command_ctx_i] & live_q & ~header_sent_q) == '0 :
                          !data_closed_q[command_ctx_i] && !ended_q[command_ctx_i] &&
                          sent_after <= {1'b0, line_beats_q[command_ctx_i]}) &&
      (!reads_of(command_ctx_i) ||
       (command_header_i ? sums_done[command_ctx_i] :
                           sent_after <= {1'b0, sums_ready[command_ctx_i]}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_cmd_valid <= 1'b0;
      line_cmd <= '0;
      sent_q <= '0;
      line_beats_q <= '0;
      data_closed_q <= '0;
    end else begin
      if (opens) begin
        sent_q[next_ctx_q] <= '0;
        line_beats_q[next_ctx_q] <= LINE_BEATS_W'(open_beats_i) + 1'b1;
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
    end
  end

  // Beats follow the commands the unit has taken, in order, and the last
  // beat of each burst carries last, as the writer's beat sender gives them
  logic [BurstQueueDepth-1:0][3:0] burst_len_q;
  logic [BurstQueueW-1:0] burst_head_q;
  logic [BurstQueueW-1:0] burst_tail_q;
  logic [BurstQueueW:0] bursts_q;
  logic [3:0] burst_beat_q;
  logic command_taken;
  logic beat_load;
  logic beat_presented;
  logic beat_burst_last;

  assign command_taken = line_cmd_valid && line_cmd_ready;
  assign beat_load = !line_data_valid || line_data_ready;
  assign beat_presented = beat_load && beat_i && bursts_q != '0;
  assign beat_burst_last = burst_beat_q == burst_len_q[burst_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_data_valid <= 1'b0;
      line_data <= '0;
      burst_head_q <= '0;
      burst_tail_q <= '0;
      bursts_q <= '0;
      burst_beat_q <= '0;
    end else begin
      if (command_taken) burst_tail_q <= burst_tail_q + 1'b1;
      if (beat_presented) begin
        burst_beat_q <= beat_burst_last ? '0 : burst_beat_q + 1'b1;
        if (beat_burst_last) burst_head_q <= burst_head_q + 1'b1;
      end
      bursts_q <= bursts_q + (BurstQueueW + 1)'(command_taken) -
          (BurstQueueW + 1)'(beat_presented && beat_burst_last);
      if (beat_load) begin
        line_data_valid <= beat_presented;
        line_data.data <= beat_data_i;
        line_data.last <= beat_burst_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (command_taken) burst_len_q[burst_tail_q] <= line_cmd.len;
  end

  assign in_tag = tag_t'(line_cmd.tag);
  assign out_tag = tag_t'(wr_cmd.tag);
  assign read_tag = tag_t'(rd_cmd.tag);

  // ---------------------------------------------------------------------------
  // AXI side. Each burst of a filtered member goes out twice, raw and filtered,
  // one command after the other, and the AXI master answers commands in order
  // with one ID, so the two responses of a pair come one after the other.
  // ---------------------------------------------------------------------------

  logic response_legal;
  logic response_header;
  logic [CONTEXT_INDEX_W-1:0] response_ctx;
  logic copy_due_q;
  logic copy_due_header_q;
  logic [CONTEXT_INDEX_W-1:0] copy_due_ctx_q;

`ifdef FORMAL
  // The proof answers a data burst of an open line at any time and the header
  // of any open line, one that reads once its reads are done. That covers
  // every order the writer and AXI can produce and keeps the write path out
  // of the induction. The reads are taken as done from the reader's state,
  // which sums_done_o follows one cycle late, so the writer sees them done
  // no earlier, and they stay done until the release. The second response of
  // a pair follows its first.
  assign wr_cmd_ready = wr_cmd_ready_i;
  assign response_header = response_header_i;
  assign response_ctx = response_ctx_i;
  assign response_legal = (copy_due_q ?
      (response_ctx_i == copy_due_ctx_q && response_header_i == copy_due_header_q) :
      opened[response_ctx_i]) &&
      (!response_header_i || !reads_of(response_ctx_i) || u_dut.u_reader.sums_done[response_ctx_i]);
`else
  // The twin answers the commands in order, each once all its beats and
  // those of the commands before it have left on W
  logic [AwQueueDepth-1:0][3:0] aw_len_q;
  logic [AwQueueDepth-1:0] aw_header_q;
  logic [AwQueueDepth-1:0][CONTEXT_INDEX_W-1:0] aw_ctx_q;
  logic [AwQueueW-1:0] aw_head_q;
  logic [AwQueueW-1:0] aw_tail_q;
  logic [AwQueueW:0] aws_q;
  logic [7:0] w_credit_q;
  logic command_out;

  assign wr_cmd_ready = wr_cmd_ready_i && 32'(aws_q) < AwQueueDepth;
  assign command_out = wr_cmd_valid && wr_cmd_ready;
  assign response_header = aw_header_q[aw_head_q];
  assign response_ctx = aw_ctx_q[aw_head_q];
  assign response_legal = aws_q != '0 && w_credit_q >= 8'(aw_len_q[aw_head_q]) + 8'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head_q  <= '0;
      aw_tail_q  <= '0;
      aws_q      <= '0;
      w_credit_q <= '0;
    end else begin
      if (command_out) aw_tail_q <= aw_tail_q + 1'b1;
      if (wr_resp_valid) aw_head_q <= aw_head_q + 1'b1;
      aws_q <= aws_q + (AwQueueW + 1)'(command_out) - (AwQueueW + 1)'(wr_resp_valid);
      w_credit_q <= w_credit_q + 8'(wr_data_valid && wr_data_ready_i) -
          (wr_resp_valid ? 8'(aw_len_q[aw_head_q]) + 8'd1 : 8'd0);
    end
  end

  always_ff @(posedge clk) begin
    if (command_out) begin
      aw_len_q[aw_tail_q] <= wr_cmd.len;
      aw_header_q[aw_tail_q] <= out_tag.header;
      aw_ctx_q[aw_tail_q] <= out_tag.ctx;
    end
  end
`endif

  always_comb begin
    wr_resp_valid = response_i && response_legal;
    wr_resp.error = response_error_i;
    wr_resp.tag = WR_TAG_W'({4'b0, response_header, response_ctx, 10'd0});
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      releases[ctx] = wr_resp_valid && response_header && response_ctx == CONTEXT_INDEX_W'(ctx) &&
          (!line_filtered(line_ctx[ctx]) || copy_due_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_due_q <= 1'b0;
      copy_due_header_q <= 1'b0;
      copy_due_ctx_q <= '0;
    end else if (wr_resp_valid && line_filtered(line_ctx[response_ctx])) begin
      copy_due_q <= !copy_due_q;
      copy_due_header_q <= response_header;
      copy_due_ctx_q <= response_ctx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      older_q <= '0;
      held_q <= '0;
      history_held_q <= '0;
      ended_q <= '0;
      header_sent_q <= '0;
      next_ctx_q <= '0;
      line_ctx <= '0;
      reserve_q <= 1'b0;
      reserve_ctx_q <= '0;
      reserve_address_q <= '0;
      reserve_beats_q <= '0;
      open_q <= 1'b0;
      open_ctx_q <= '0;
      open_address_q <= '0;
      open_beats_q <= '0;
    end else begin
      reserve_q <= opens;
      reserve_ctx_q <= next_ctx_q;
      reserve_address_q <= open_address_i;
      reserve_beats_q <= open_beats_i;
      open_q <= reserve_q;
      open_ctx_q <= reserve_ctx_q;
      open_address_q <= reserve_address_q;
      open_beats_q <= reserve_beats_q;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (command_taken && in_tag.header && in_tag.ctx == CONTEXT_INDEX_W'(ctx)) begin
          header_sent_q[ctx] <= 1'b1;
        end
        if (line_end.valid && line_end.ctx == CONTEXT_INDEX_W'(ctx)) ended_q[ctx] <= 1'b1;
        for (int other = 0; other < CONTEXTS; other++) begin
          if (releases[other]) older_q[ctx][other] <= 1'b0;
        end
        if (releases[ctx]) begin
          live_q[ctx] <= 1'b0;
          held_q[ctx] <= 1'b0;
          history_held_q[ctx] <= 1'b0;
          header_sent_q[ctx] <= 1'b0;
        end
      end

      if (opens) begin
        live_q[next_ctx_q] <= 1'b1;
        older_q[next_ctx_q] <= live_q & ~releases;
        held_q[next_ctx_q] <= |(same_slot_live & ~releases);
        history_held_q[next_ctx_q] <= |(history_slot_live & ~releases);
        ended_q[next_ctx_q] <= 1'b0;
        next_ctx_q <= next_ctx_q + 1'b1;
        line_ctx[next_ctx_q] <= '0;
        line_ctx[next_ctx_q].firing_index <= 10'(next_ctx_q);
        line_ctx[next_ctx_q].frame <= open_frame_i;
        line_ctx[next_ctx_q].frame_gap <= open_frame_gap_i;
        line_ctx[next_ctx_q].commit <= open_commit_i;
        line_ctx[next_ctx_q].angle <= open_angle_i;
        // A Doppler descriptor with accumulate set is rejected (Interface
        // specification, section Doppler firing)
        line_ctx[next_ctx_q].accumulate <= open_accumulate_i && !open_doppler;
        line_ctx[next_ctx_q].doppler <= open_doppler;
        line_ctx[next_ctx_q].line_slot <= open_slot_i;
        line_ctx[next_ctx_q].settings.output_stride <= open_stride_i;
        line_ctx[next_ctx_q].settings.wall_taps <= open_taps;
        // The settings of a Doppler member are IQ at decimation 4 or more
        line_ctx[next_ctx_q].settings.decimation <= DECIM_W'(2);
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
`ifdef FORMAL
  // The proof ends each burst where the unit's read order expects it, which
  // spares the induction a second record of the lengths. The twin keeps its
  // own record, and the unit checks RLAST against its order in simulation.
  assign read_burst_done = rd_data_valid && u_dut.u_reader.return_burst_done;
`else
  assign read_burst_done = rd_data_valid && read_beat_q == read_len_q[read_head_q];
`endif

`ifndef FORMAL
  // The twin notes the line, term and first block beat of each read, and
  // answers most history headers with a stored header that counts for the
  // term, so that history data reach the wall filter. Beat 0 of a block is
  // its header.
  localparam int unsigned BlockBeatW = LINE_BEATS_W + 1;
  localparam int unsigned DopplerBit = 62;
  localparam int unsigned CaptureBit = 63;
  localparam int unsigned FrameLow = 16;
  localparam int unsigned AngleLow = 42;

  logic [MaxReads-1:0][CONTEXT_INDEX_W-1:0] read_ctx_q = '0;
  logic [MaxReads-1:0][1:0] read_term_q = '0;
  logic [MaxReads-1:0][BlockBeatW-1:0] read_first_q = '0;
  logic [CONTEXT_INDEX_W-1:0] return_ctx;
  logic [1:0] return_term;
  logic [BlockBeatW-1:0] return_place;
  logic history_header;
  logic [AXI_DATA_W-1:0] stored_header;

  assign return_ctx = read_ctx_q[read_head_q];
  assign return_term = read_term_q[read_head_q];
  assign return_place = read_first_q[read_head_q] + BlockBeatW'(read_beat_q);
  assign history_header = rd_data_valid && return_term != '0 && return_place == '0 &&
      rd_data_i[127:126] != '0;

  // A third of the stored lines are shorter than the line that reads them
  always_comb begin
    stored_header = rd_data_i;
    stored_header[DopplerBit] = 1'b1;
    stored_header[CaptureBit] = 1'b0;
    stored_header[FrameLow+:FRAME_W] = line_ctx[return_ctx].frame;
    stored_header[AngleLow+:ANGLE_W] = line_ctx[return_ctx].angle - ANGLE_W'(return_term);
    stored_header[LINE_BEATS_W-1:0] = (rd_data_i[9:8] == '0) ? LINE_BEATS_W'(rd_data_i[5:0]) :
        line_beats_q[return_ctx];
  end
`endif

  always_comb begin
    rd_data = '0;
    rd_data.data = rd_data_i;
    rd_data.error = rd_error_i;
    rd_data.last = read_burst_done;
`ifndef FORMAL
    if (history_header) rd_data.data = stored_header;
`endif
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
  // Unit state for the induction helpers
  // ---------------------------------------------------------------------------

  localparam int unsigned QueueDepth = CONTEXTS;
  localparam int unsigned ReadCountW = $clog2(MaxReads + 1);

  typedef struct packed {
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [3:0]                 len;
    logic [1:0]                 offset;
  } read_order_t;

  logic [CONTEXTS-1:0] unit_open;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] unit_hazard;
  logic [CONTEXTS-1:0] unit_filtered;
  logic [CONTEXTS-1:0][1:0] unit_history_terms;
  logic unit_copy_due;
  logic unit_issuer_loaded;
  logic [CONTEXT_INDEX_W-1:0] unit_issuer_ctx;
  logic [1:0] unit_issuer_terms;
  logic [1:0] unit_issuer_term;
  logic [1:0] unit_issuer_prepare;
  logic [CONTEXTS-1:0] unit_reads_finished;
  logic [CONTEXTS-1:0][ReadCountW-1:0] unit_reads_open;
  logic [3:0] unit_return_beat;
  logic unit_read_push;
  logic unit_read_pop;
  logic [CONTEXT_INDEX_W-1:0] unit_pop_ctx;
  logic [QueueDepth-1:0][CONTEXT_INDEX_W-1:0] unit_queue;
  logic [CONTEXT_INDEX_W-1:0] unit_queue_head;
  logic [CONTEXT_INDEX_W-1:0] unit_queue_tail;
  logic [CONTEXT_INDEX_W:0] unit_queue_count;
  read_order_t [MaxReads-1:0] unit_order;
  logic [ReadIndexW-1:0] unit_order_head;
  logic [ReadIndexW-1:0] unit_order_tail;
  logic [ReadIndexW:0] unit_order_count;

  assign unit_open = u_dut.open_q;
  assign unit_hazard = u_dut.hazard_q;
  assign unit_filtered = u_dut.filtered_q;
  assign unit_history_terms = u_dut.history_terms_q;
  assign unit_copy_due = u_dut.u_doppler.response_copy_q;
  assign unit_issuer_loaded = u_dut.u_reader.issuer_loaded_q;
  assign unit_issuer_ctx = u_dut.u_reader.issuer_ctx_q;
  assign unit_issuer_terms = u_dut.u_reader.issuer_terms_q;
  assign unit_issuer_term = u_dut.u_reader.issuer_term_q;
  assign unit_issuer_prepare = u_dut.u_reader.issuer_prepare_q;
  assign unit_reads_finished = u_dut.u_reader.reads_finished_q;
  assign unit_reads_open = u_dut.u_reader.reads_open_q;
  assign unit_return_beat = u_dut.u_reader.return_beat_q;
  assign unit_read_push = u_dut.u_reader.read_issue;
  assign unit_read_pop = u_dut.u_reader.return_burst_done;
  assign unit_pop_ctx = u_dut.u_reader.return_ctx;
  assign unit_queue_head = u_dut.u_reader.u_read_queue.read_pointer_q;
  assign unit_queue_tail = u_dut.u_reader.u_read_queue.write_pointer_q;
  assign unit_queue_count = u_dut.u_reader.u_read_queue.count_q;
  assign unit_order_head = u_dut.u_reader.u_read_order.read_pointer_q;
  assign unit_order_tail = u_dut.u_reader.u_read_order.write_pointer_q;
  assign unit_order_count = u_dut.u_reader.u_read_order.count_q;

  for (genvar entry = 0; entry < QueueDepth; entry++) begin : g_queue
    assign unit_queue[entry] = u_dut.u_reader.u_read_queue.storage_q[entry];
  end

  for (genvar entry = 0; entry < MaxReads; entry++) begin : g_order
    assign unit_order[entry] = read_order_t'(u_dut.u_reader.u_read_order.storage_q[entry]);
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------

  logic lines_linked;
  logic read_queue_linked;
  logic read_order_linked;
  logic read_command_linked;
  logic history_linked;

  // A line is open at the unit from the cycle after its open, the earlier
  // lines of a line reserved or opening are all the other live lines but a
  // newer one still on its way, and the unit's hazard bits of an open line
  // are its earlier live lines on the slots it reads
  always_comb begin
    lines_linked = (!open_q || (live_q[open_ctx_q] &&
        older_q[open_ctx_q] == (live_q & ~(CONTEXTS'(1) << open_ctx_q) &
            ~(reserve_q ? CONTEXTS'(1) << reserve_ctx_q : '0)))) &&
        (!reserve_q || (live_q[reserve_ctx_q] &&
        older_q[reserve_ctx_q] == (live_q & ~(CONTEXTS'(1) << reserve_ctx_q)))) &&
        !(open_q && reserve_q && open_ctx_q == reserve_ctx_q);
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (unit_open[ctx] != opened[ctx]) lines_linked = 1'b0;
      if (live_q[ctx] && (older_q[ctx] & ~live_q) != '0) lines_linked = 1'b0;
      if (unit_open[ctx] &&
          unit_hazard[ctx] != (older_q[ctx] & live_q & read_slot_of(CONTEXT_INDEX_W'(ctx)))) begin
        lines_linked = 1'b0;
      end
    end
  end

  // The engine's per-line facts follow the contexts a cycle late, and the
  // two responses of a pair are followed alike by the unit and the harness.
  // A pair whose second response is due is open.
  // A loaded issuer reads one block for an accumulating line and T - 1 for a
  // filtered member, and works out history addresses for a filtered member
  // only.
  always_comb begin
    history_linked = unit_copy_due == copy_due_q &&
        (!copy_due_q || (line_filtered(line_ctx[copy_due_ctx_q]) && opened[copy_due_ctx_q]));
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (!(reserve_q && reserve_ctx_q == CONTEXT_INDEX_W'(ctx)) &&
          (unit_filtered[ctx] != line_filtered(line_ctx[ctx]) ||
           unit_history_terms[ctx] != history_terms_of(CONTEXT_INDEX_W'(ctx)))) begin
        history_linked = 1'b0;
      end
    end
    if (unit_issuer_loaded && (unit_issuer_term >= unit_issuer_terms ||
        unit_issuer_terms != (line_filtered(line_ctx[unit_issuer_ctx]) ?
                              history_terms_of(unit_issuer_ctx) : 2'd1) ||
        (!line_filtered(line_ctx[unit_issuer_ctx]) && unit_issuer_prepare != '0))) begin
      history_linked = 1'b0;
    end
  end

  // The read queue holds distinct open lines that read and whose reads are
  // not finished, and a loaded issuer works on its head
  always_comb begin
    read_queue_linked = 32'(unit_queue_count) <= QueueDepth &&
        unit_queue_tail == unit_queue_head + CONTEXT_INDEX_W'(unit_queue_count);
    for (int index = 0; index < QueueDepth; index++) begin
      logic [CONTEXT_INDEX_W-1:0] ctx;
      ctx = unit_queue[unit_queue_head+CONTEXT_INDEX_W'(index)];
      if (index < 32'(unit_queue_count)) begin
        if (!unit_open[ctx] || !reads_of(ctx) || unit_reads_finished[ctx]) begin
          read_queue_linked = 1'b0;
        end
        for (int other = 0; other < index; other++) begin
          if (unit_queue[unit_queue_head+CONTEXT_INDEX_W'(other)] == ctx) begin
            read_queue_linked = 1'b0;
          end
        end
      end
    end
    if (unit_issuer_loaded && (unit_queue_count == '0 ||
        unit_queue[unit_queue_head] != unit_issuer_ctx ||
        unit_hazard[unit_issuer_ctx] != '0)) begin
      read_queue_linked = 1'b0;
    end
  end

  // The bursts of one line sit together in the unit's read order, because
  // the issuer finishes a line before it loads the next. We follow where each
  // line's run starts, so the unit's per-line count can be checked entry by
  // entry. A sum over the queue window proved far too hard for the solver.
  logic [CONTEXTS-1:0][ReadIndexW-1:0] run_start_q;

  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      logic pushes;
      logic pops;
      pushes = unit_read_push && unit_issuer_ctx == CONTEXT_INDEX_W'(ctx);
      pops = unit_read_pop && unit_pop_ctx == CONTEXT_INDEX_W'(ctx);
      if (pops) run_start_q[ctx] <= unit_order_head + 1'b1;
      else if (pushes && unit_reads_open[ctx] == '0) run_start_q[ctx] <= unit_order_tail;
    end
  end

  // Every read burst in flight at the unit is either taken and owed data by
  // the harness or the read command still waiting. The twin also compares
  // the burst lengths, which the proof takes from the unit.
  always_comb begin
    read_order_linked = 32'(unit_order_count) <= MaxReads &&
        unit_order_tail == unit_order_head + ReadIndexW'(unit_order_count) &&
        read_tail_q == read_head_q + ReadIndexW'(reads_q) &&
        32'(unit_order_count) == 32'(reads_q) + 32'(rd_cmd_valid);
`ifndef FORMAL
    if (unit_return_beat != read_beat_q) read_order_linked = 1'b0;
    for (int entry = 0; entry < MaxReads; entry++) begin
      logic [ReadIndexW-1:0] offset;
      offset = ReadIndexW'(entry) - unit_order_head;
      if ({1'b0, offset} < reads_q && unit_order[entry].len != read_len_q[read_head_q+offset]) begin
        read_order_linked = 1'b0;
      end
    end
`endif
  end

  // A line's bursts are exactly the entries of its run, and only an open
  // line that reads has any. A line waiting in the read queue has none yet,
  // and the run of the line being read ends at the newest burst. Stated for
  // the watched context only, which keeps the solver's work small.
  logic runs_linked;
  logic [ReadCountW-1:0] watch_reads;
  logic [ReadIndexW-1:0] watch_start;

  assign watch_reads = unit_reads_open[watch_q];
  assign watch_start = run_start_q[watch_q];

  always_comb begin
    runs_linked = watch_reads == '0 || (unit_open[watch_q] && reads_of(watch_q) &&
        32'(watch_reads) <= MaxReads &&
        32'(ReadIndexW'(watch_start - unit_order_head)) + 32'(watch_reads) <=
        32'(unit_order_count) &&
        (!unit_issuer_loaded || unit_issuer_ctx != watch_q ||
         watch_start + ReadIndexW'(watch_reads) == unit_order_tail) &&
        (unit_order[unit_order_head].ctx != watch_q || watch_start == unit_order_head));
    for (int entry = 0; entry < MaxReads; entry++) begin
      logic in_window;
      logic in_run;
      in_window = {1'b0, ReadIndexW'(entry) - unit_order_head} < unit_order_count;
      in_run = {1'b0, ReadIndexW'(entry) - watch_start} < watch_reads;
      if (in_run != (in_window && unit_order[entry].ctx == watch_q)) runs_linked = 1'b0;
    end
    for (int index = 0; index < QueueDepth; index++) begin
      if (index < 32'(unit_queue_count) &&
          unit_queue[unit_queue_head+CONTEXT_INDEX_W'(index)] == watch_q && watch_reads != '0 &&
          !(unit_issuer_loaded && index == 0)) begin
        runs_linked = 1'b0;
      end
    end
  end

  // A waiting read command of the watched context belongs to an open line
  // that reads, without a hazard, and is the newest burst in flight
  assign read_command_linked = !rd_cmd_valid || read_tag.ctx != watch_q ||
      (unit_open[read_tag.ctx] && reads_of(read_tag.ctx) &&
       unit_hazard[read_tag.ctx] == '0 &&
       unit_order[unit_order_tail-1'b1].ctx == read_tag.ctx &&
       unit_order[unit_order_tail-1'b1].len == rd_cmd.len);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic read_filtered;
  logic read_passes;
  logic history_read_passes;
  logic read_of_plain;

  // A read leaves for a line while an earlier line of a slot it reads is
  // still open, that is, has a write queued, outstanding or its header not
  // yet answered. An accumulating line reads its own slot, a filtered member
  // its T - 1 history slots, all of them in lockstep.
  assign read_filtered = line_filtered(line_ctx[read_tag.ctx]);
  assign read_passes = read_taken && !read_filtered &&
      |(older_q[read_tag.ctx] & live_q & same_slot_of(read_tag.ctx));
  assign history_read_passes = read_taken && read_filtered &&
      |(older_q[read_tag.ctx] & live_q & history_slot_of(read_tag.ctx));
  assign read_of_plain = read_taken && !(live_q[read_tag.ctx] && reads_of(read_tag.ctx));

  always_ff @(posedge clk) begin
    if (rst_n && started_q && read_tag.ctx == watch_q) begin
      read_never_passes_write : assert (!read_passes);
      history_read_never_passes_write : assert (!history_read_passes);
      read_only_accumulating : assert (!read_of_plain);
    end
    if (rst_n && started_q) begin
      lines_link : assert (lines_linked);
      read_queue_link : assert (read_queue_linked);
      read_order_link : assert (read_order_linked);
      runs_link : assert (runs_linked);
      read_command_link : assert (read_command_linked);
      history_link : assert (history_linked);
    end
  end

`ifndef FORMAL
  read_never_passes_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken && !read_filtered |->
      (older_q[read_tag.ctx] & live_q & same_slot_of(read_tag.ctx)) == '0);

  history_read_never_passes_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken && read_filtered |->
      (older_q[read_tag.ctx] & live_q & history_slot_of(read_tag.ctx)) == '0);

  read_only_accumulating_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken |-> live_q[read_tag.ctx] && reads_of(read_tag.ctx));

  lines_link_sva :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> lines_linked);

  read_queue_link_sva :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> read_queue_linked);

  read_order_link_sva :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> read_order_linked);

  runs_link_sva :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> runs_linked);

  history_link_sva :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> history_linked);

  read_command_link_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid && read_tag.ctx == watch_q |-> read_command_linked);

  // In simulation only: a read command lies inside the block it is for, the
  // line's own block for an accumulating line and the block of slot s - j
  // for term j of a filtered member, the term taken from the unit's read
  // order. Blocks lie at OUTPUT_BASE + slot * OUTPUT_STRIDE, and the harness
  // gives each line its address as the block of its slot at a base of its
  // own, so slot s - j's block is j strides below, or 1,024 - j strides
  // above when the slot wraps.
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] block_address_q;

  always_ff @(posedge clk) begin
    if (open_q) block_address_q[open_ctx_q] <= line_open.address;
  end

  function automatic logic [AXI_ADDR_W-1:0] history_block(input logic [CONTEXT_INDEX_W-1:0] ctx,
                                                          input logic [1:0] term);
    logic [AXI_ADDR_W-1:0] stride;
    logic [AXI_ADDR_W-1:0] steps;
    stride = {line_ctx[ctx].settings.output_stride[AXI_ADDR_W-1:4], 4'b0};
    steps = (line_ctx[ctx].line_slot < LINE_SLOT_W'(term)) ?
        AXI_ADDR_W'(32'(term) - 1024) : AXI_ADDR_W'(term);
    return block_address_q[ctx] - steps * stride;
  endfunction

  logic [1:0] read_term;
  logic [AXI_ADDR_W-1:0] read_block;
  logic [AXI_ADDR_W-1:0] read_end;
  logic [AXI_ADDR_W-1:0] block_end;

  assign read_term = read_filtered ? unit_order[unit_order_tail-1'b1].offset + 1'b1 : 2'd0;
  assign read_block = history_block(read_tag.ctx, read_term);
  assign read_end = rd_cmd.addr + ((AXI_ADDR_W'(rd_cmd.len) + 1'b1) << 4);
  assign block_end = read_block + ((AXI_ADDR_W'(u_dut.beats_q[read_tag.ctx]) + 1'b1) << 4);

  read_inside_block_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_taken |-> rd_cmd.addr - read_block < block_end - read_block &&
      read_end - read_block <= block_end - read_block && read_end != read_block);

  always_ff @(posedge clk) begin
    if (read_taken) begin
      read_ctx_q[read_tail_q] <= read_tag.ctx;
      read_term_q[read_tail_q] <= read_term;
      read_first_q[read_tail_q] <= BlockBeatW'((rd_cmd.addr - read_block) >> 4);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // History data, in simulation only. Every history read of the wall filter
  // for a term that counts must return the data beat that memory gave for
  // that term at the place of the filtered beat, or zero when the beat had an
  // error response or lies at or past the stored line's valid length (Output
  // path specification, section Compounding engine). A read buffer that a
  // group overruns fails here.
  // ---------------------------------------------------------------------------

`ifndef FORMAL
  localparam int unsigned MaxLineBeats = 64;
  localparam int unsigned LineIndexW = 6;
  // Data beats of a T = 4 member from this index on are read by its second
  // history group or a later one
  localparam int unsigned SplitBeat = read_group_beats(Cfg, 3);

  logic [AXI_DATA_W-1:0] history_beat_q[CONTEXTS][HistoryTerms][MaxLineBeats] = '{default: '0};
  logic [CONTEXTS-1:0][HistoryTerms-1:0][MaxLineBeats-1:0] history_known_q = '0;
  logic [CONTEXTS-1:0][HistoryTerms-1:0][LINE_BEATS_W-1:0] history_valid_q = '0;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] taken_beats_q = '0;
  logic [LINE_BEATS_W-1:0] offered_index_q = '0;
  logic filter_takes_beat;
  logic history_check_q = 1'b0;
  logic [CONTEXT_INDEX_W-1:0] check_ctx_q = '0;
  logic [1:0] check_term_q = '0;
  logic [LINE_BEATS_W-1:0] check_index_q = '0;
  logic [1:0] return_entry;
  logic [LINE_BEATS_W:0] return_index;
  int unsigned history_checked = 0;
  int unsigned history_checked_split = 0;

  assign filter_takes_beat = u_dut.u_doppler.take && u_dut.u_doppler.pair_beat &&
      !u_dut.u_doppler.beat_header_i;
  assign return_entry = return_term - 1'b1;
  assign return_index = return_place - 1'b1;

  always_ff @(posedge clk) begin
    if (open_q) begin
      history_known_q[open_ctx_q] <= '0;
      taken_beats_q[open_ctx_q] <= '0;
    end

    // Beats of the history lines as memory returns them
    if (rd_data_valid && return_term != '0) begin
      if (return_place == '0) begin
        history_valid_q[return_ctx][return_entry] <= rd_data.data[LINE_BEATS_W-1:0];
      end else if (32'(return_index) < MaxLineBeats) begin
        history_known_q[return_ctx][return_entry][LineIndexW'(return_index)] <= 1'b1;
        history_beat_q[return_ctx][return_entry][LineIndexW'(return_index)] <=
            (rd_error_i || return_index >= {1'b0, history_valid_q[return_ctx][return_entry]}) ?
            '0 : rd_data_i;
      end
    end

    // Place in its line of the beat that the filter is working on
    if (filter_takes_beat) begin
      offered_index_q <= taken_beats_q[u_dut.u_doppler.beat_ctx_i];
      taken_beats_q[u_dut.u_doppler.beat_ctx_i] <= taken_beats_q[u_dut.u_doppler.beat_ctx_i] + 1'b1;
    end

    history_check_q <= rst_n && u_dut.u_doppler.filter_read &&
        u_dut.u_doppler.term_counts[u_dut.u_doppler.filter_term];
    check_ctx_q <= u_dut.u_doppler.beat_ctx_q;
    check_term_q <= u_dut.u_doppler.filter_term;
    check_index_q <= offered_index_q;
  end

  always @(posedge clk) begin
    if (rst_n && history_check_q) begin
      history_checked++;
      if (history_terms_of(check_ctx_q) == 2'd3 && 32'(check_index_q) >= SplitBeat) begin
        history_checked_split++;
      end
    end
  end

  history_data_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_check_q |-> 32'(check_index_q) < MaxLineBeats &&
      history_known_q[check_ctx_q][check_term_q-1'b1][LineIndexW'(check_index_q)] &&
      u_dut.u_doppler.history_data_i ==
      history_beat_q[check_ctx_q][check_term_q-1'b1][LineIndexW'(check_index_q)]);
`endif

  // ---------------------------------------------------------------------------
  // Slot record, in simulation only: the run rule of the Interface
  // specification, section Compounding, kept from the lookups and clears the
  // unit serves. A lookup must continue exactly when this shadow says so,
  // whatever the scrub has done to the RAM in between, and a history lookup
  // must count exactly when the shadow holds member e - j of the line's run
  // on slot s - j. Slots that differ in their low two bits only share an
  // entry, as in the unit's record of four slots.
  // ---------------------------------------------------------------------------

`ifndef FORMAL
  localparam int unsigned ShadowSlots = 4;
  localparam int unsigned ShadowRunW = 32;

  logic [ShadowRunW-1:0] shadow_run_q;
  logic [FRAME_W-1:0] shadow_frame_q;
  logic [ShadowSlots-1:0] shadow_valid_q;
  logic [ShadowSlots-1:0][ShadowRunW-1:0] shadow_entry_run_q;
  logic [ShadowSlots-1:0][ANGLE_W-1:0] shadow_angle_q;
  logic [ShadowSlots-1:0] shadow_doppler_q;
  logic shadow_continues_q;
  logic shadow_history_q;
  int unsigned record_continued = 0;
  int unsigned gap_refused = 0;
  int unsigned history_counted = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_run_q <= '0;
      shadow_frame_q <= '0;
      shadow_valid_q <= '0;
      shadow_entry_run_q <= '0;
      shadow_angle_q <= '0;
      shadow_doppler_q <= '0;
      shadow_continues_q <= 1'b0;
      shadow_history_q <= 1'b0;
    end else begin
      if (u_dut.u_record.clear_issue) shadow_valid_q[u_dut.u_record.clear_queue_slot[1:0]] <= 1'b0;
      if (u_dut.u_record.record_issue && u_dut.u_record.record_term_q != '0) begin
        logic [CONTEXT_INDEX_W-1:0] ctx;
        logic [1:0] slot;
        logic [1:0] term;
        ctx = u_dut.u_record.record_queue_ctx;
        term = u_dut.u_record.record_term_q;
        slot = 2'(line_ctx[ctx].line_slot - LINE_SLOT_W'(term));
        shadow_history_q <= shadow_valid_q[slot] && shadow_entry_run_q[slot] == shadow_run_q &&
            shadow_doppler_q[slot] && shadow_angle_q[slot] == line_ctx[ctx].angle - ANGLE_W'(term);
      end
      if (u_dut.u_record.record_own_issue) begin
        logic [CONTEXT_INDEX_W-1:0] ctx;
        logic [1:0] slot;
        logic [ShadowRunW-1:0] run;
        ctx = u_dut.u_record.record_queue_ctx;
        slot = line_ctx[ctx].line_slot[1:0];
        run = shadow_run_q + ShadowRunW'(line_ctx[ctx].frame != shadow_frame_q ||
            line_ctx[ctx].frame_gap || line_ctx[ctx].commit);
        // Lookups that would have continued without the frame gap
        if (line_ctx[ctx].frame_gap && line_ctx[ctx].frame == shadow_frame_q &&
            shadow_valid_q[slot] && shadow_entry_run_q[slot] == shadow_run_q &&
            !shadow_doppler_q[slot] &&
            line_ctx[ctx].angle != '0 && shadow_angle_q[slot] == line_ctx[ctx].angle - 1'b1) begin
          gap_refused++;
        end
        shadow_continues_q <= shadow_valid_q[slot] && shadow_entry_run_q[slot] == run &&
            !shadow_doppler_q[slot] &&
            line_ctx[ctx].angle != '0 && shadow_angle_q[slot] == line_ctx[ctx].angle - 1'b1;
        shadow_run_q <= run;
        shadow_frame_q <= line_ctx[ctx].frame;
        shadow_valid_q[slot] <= 1'b1;
        shadow_entry_run_q[slot] <= run;
        shadow_angle_q[slot] <= line_ctx[ctx].angle;
        shadow_doppler_q[slot] <= line_ctx[ctx].doppler;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_dut.u_record.record_lookup_q && u_dut.u_record.record_lookup_term_q == '0 &&
        u_dut.u_record.record_matches) begin
      record_continued++;
    end
    if (rst_n && u_dut.u_record.record_lookup_q && u_dut.u_record.record_lookup_term_q != '0 &&
        u_dut.u_record.history_matches) begin
      history_counted++;
    end
  end

  record_follows_runs_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_record.record_lookup_q && u_dut.u_record.record_lookup_term_q == '0 |->
      u_dut.u_record.record_matches == shadow_continues_q);

  record_history_follows_runs_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.u_record.record_lookup_q && u_dut.u_record.record_lookup_term_q != '0 |->
      u_dut.u_record.history_matches == shadow_history_q);
`endif

`ifndef COVER_TAPS_4
  // A read that waited for an earlier line of its slot
  read_after_hold :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && held_q[read_tag.ctx] &&
      !read_filtered);

  // History reads of filtered members with T = 2, 3 and 4, and one that
  // waited for an earlier line on one of its history slots
  history_read_taps_2 :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && read_filtered &&
      line_ctx[read_tag.ctx].settings.wall_taps == WALL_TAPS_W'(2));

  history_read_taps_3 :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && read_filtered &&
      line_ctx[read_tag.ctx].settings.wall_taps == WALL_TAPS_W'(3));
`endif

`ifndef COVER_TAPS_2_3
  history_read_taps_4 :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && read_filtered &&
      line_ctx[read_tag.ctx].settings.wall_taps == WALL_TAPS_W'(4));
`endif

`ifndef COVER_TAPS_4
  history_read_after_hold :
  cover property (@(posedge clk) disable iff (!rst_n) read_taken && read_filtered &&
      history_held_q[read_tag.ctx]);
`endif

endmodule
