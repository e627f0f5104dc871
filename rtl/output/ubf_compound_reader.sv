// Read side of the compounding engine. It reads ahead, in line order, the
// header and partial sums of each accumulating line and the T - 1 history
// lines of each filtered Doppler member into the read buffer, once no write of
// an earlier line to any slot it reads is left and its record lookups are done.
// The history lines of a member are read in lockstep: a group of bursts covers
// the same beats of every history line and leaves only when the buffer has
// room for all of them. The buffer keeps a group beat by beat, the terms of one
// beat side by side. Stored headers are checked as they return, and the
// per-line state that the write path merges into its headers is kept here.
module ubf_compound_reader
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    // Layout of the write tag, set by ubf_compound
    parameter type tag_t = logic [WR_TAG_W-1:0],
    localparam int unsigned BufferBeats = read_buffer_beats(Cfg),
    localparam int unsigned BufferCountW = $clog2(BufferBeats + 1),
    localparam int unsigned BufferAddrW = $clog2(BufferBeats),
    localparam int unsigned HistoryTerms = WALL_TAPS_MAX - 1,
    localparam int unsigned FlagsW = 6
) (
    input  logic                                                   clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                   rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  ubf_line_ctx_t  [       CONTEXTS-1:0]                   line_ctx_i,
    // Only the valid bit and the context of an open are looked at here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_line_open_t                                         line_open_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [       CONTEXTS-1:0]                   opens_i,
    input  logic           [       CONTEXTS-1:0]                   releases_i,
    // From the line table and the record
    input  logic           [       CONTEXTS-1:0]                   filtered_i,
    // Blocks read per line: 1 for an accumulating line, T - 1 for a filtered member
    input  logic           [       CONTEXTS-1:0][             1:0] terms_i,
    input  logic           [       CONTEXTS-1:0]                   ended_i,
    input  logic           [       CONTEXTS-1:0][    CONTEXTS-1:0] hazard_i,
    input  logic           [       CONTEXTS-1:0][  AXI_ADDR_W-1:0] address_i,
    input  logic           [       CONTEXTS-1:0][LINE_BEATS_W-1:0] beats_i,
    input  logic           [       CONTEXTS-1:0]                   predecessor_failed_i,
    input  logic           [       CONTEXTS-1:0][HistoryTerms-1:0] history_failed_i,
    input  logic           [       CONTEXTS-1:0]                   record_pending_i,
    input  logic           [       CONTEXTS-1:0]                   record_continues_i,
    input  logic           [       CONTEXTS-1:0][HistoryTerms-1:0] record_history_i,
    // From the write path
    input  logic                                                   sums_read_i,
    input  logic           [CONTEXT_INDEX_W-1:0]                   sums_ctx_i,
    input  logic                                                   lines_pop_i,
    output logic           [CONTEXT_INDEX_W-1:0]                   lines_head_o,
    output logic                                                   lines_empty_o,
    output logic                                                   lines_push_o,
    output logic           [     AXI_DATA_W-1:0]                   buffer_rdata_o,
    // History beats for the wall filter, and the entries of a filtered beat let go
    input  logic                                                   history_read_i,
    input  logic           [    BufferAddrW-1:0]                   history_address_i,
    input  logic                                                   history_free_i,
    input  logic           [CONTEXT_INDEX_W-1:0]                   history_free_ctx_i,
    // Per-line read state
    output logic           [       CONTEXTS-1:0][BufferCountW-1:0] buffered_o,
    output logic           [       CONTEXTS-1:0]                   continues_o,
    output logic           [       CONTEXTS-1:0]                   mismatch_o,
    output logic           [       CONTEXTS-1:0]                   read_error_o,
    output logic           [       CONTEXTS-1:0][LINE_BEATS_W-1:0] stored_valid_o,
    output logic           [       CONTEXTS-1:0][      FlagsW-1:0] stored_flags_o,
    output logic           [       CONTEXTS-1:0][HistoryTerms-1:0] counted_o,
    output logic           [       CONTEXTS-1:0][ BufferAddrW-1:0] line_base_o,
    output logic           [       CONTEXTS-1:0][LINE_BEATS_W-1:0] sums_ready_o,
    output logic           [       CONTEXTS-1:0]                   sums_done_o,
    // To and from the AXI master
    output logic                                                   rd_cmd_valid_o,
    input  logic                                                   rd_cmd_ready_i,
    output ubf_rd_cmd_t                                            rd_cmd_o,
    input  logic                                                   rd_data_valid_i,
    // The read tag is only for the AXI master's error capture
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_rd_data_t                                           rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                                   angle_sequence_o,
    output logic                                                   busy_o
);

  localparam int unsigned BeatCountW = LINE_BEATS_W;
  localparam int unsigned RegionW = LINE_BEATS_W + 1;
  localparam int unsigned BurstBeatsW = 5;
  localparam int unsigned GroupBeatsW = 7;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned MaxReads = 16;
  localparam int unsigned ReadCountW = $clog2(MaxReads + 1);
  localparam int unsigned FlagsLow = 64;
  localparam int unsigned FlagOverflow = 0;
  localparam int unsigned FlagWriteError = 1;
  localparam int unsigned FrameLow = 16;
  localparam int unsigned AngleLow = 42;
  localparam int unsigned DopplerBit = 62;
  localparam int unsigned CaptureBit = 63;
  localparam int unsigned SlotWrapShift = LINE_SLOT_W;
  // Data beats of each burst of a group of one, two and three terms
  localparam int unsigned GroupBeats1 = read_group_beats(Cfg, 1);
  localparam int unsigned GroupBeats2 = read_group_beats(Cfg, 2);
  localparam int unsigned GroupBeats3 = read_group_beats(Cfg, 3);

  // offset is the term j - 1 of a history burst, 0 for an accumulating line.
  // Each group issues its terms from the farthest back to term 1.
  typedef struct packed {
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [3:0]                 len;
    logic [1:0]                 offset;
  } read_order_t;

  // Per-line read state
  logic [CONTEXTS-1:0] header_arrived_q;
  logic [CONTEXTS-1:0] continues_q;
  logic [CONTEXTS-1:0] mismatch_q;
  logic [CONTEXTS-1:0] read_error_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] stored_valid_q;
  logic [CONTEXTS-1:0][FlagsW-1:0] stored_flags_q;
  logic [CONTEXTS-1:0][HistoryTerms-1:0] counted_q;
  logic [CONTEXTS-1:0][BufferAddrW-1:0] line_base_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] arrived_q;
  logic [CONTEXTS-1:0][BufferCountW-1:0] buffered_q;
  logic [CONTEXTS-1:0][ReadCountW-1:0] reads_open_q;
  logic [CONTEXTS-1:0] reads_finished_q;
  logic [CONTEXTS-1:0] sums_done;
  logic [CONTEXTS-1:0] sums_done_q;

  // Read issue
  logic read_queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic read_queue_full;
  logic lines_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CONTEXT_INDEX_W-1:0] read_queue_ctx;
  logic issuer_loaded_q;
  logic issuer_warm_q;
  logic [CONTEXT_INDEX_W-1:0] issuer_ctx_q;
  logic [1:0] issuer_terms_q;
  logic [1:0] issuer_term_q;
  logic [1:0] issuer_prepare_q;
  logic [LINE_SLOT_W-1:0] prepare_slot_q;
  logic [AXI_ADDR_W-1:0] stride_step_q;
  logic [AXI_ADDR_W-1:0] stride_wrap_q;
  logic [AXI_ADDR_W-1:0] stride;
  logic [AXI_ADDR_W-1:0] prepared_address;
  logic [HistoryTerms-1:0][AXI_ADDR_W-1:0] term_address_q;
  logic [RegionW-1:0] issuer_remaining_q;
  logic issuer_first_q;
  logic [1:0] issuer_settle_q;
  logic issuer_ready;
  logic group_start;
  logic group_end;
  logic [BurstBeatsW-1:0] burst_cap;
  logic [BurstBeatsW-1:0] burst_cap_q;
  logic [BurstBeatsW-1:0] burst_data_beats;
  logic [GroupBeatsW-1:0] group_beats;
  logic [GroupBeatsW-1:0] group_beats_q;
  logic [BufferCountW-1:0] room_limit_q;
  logic [BufferCountW-1:0] reserved_q;
  logic buffer_room;
  logic issuer_load;
  logic read_issue;
  logic issuer_last;
  logic issuer_cancel;
  logic issuer_finish;
  logic read_order_full;
  logic read_order_empty;
  read_order_t read_order_in;
  read_order_t read_order_head;
  tag_t read_tag;

  // Read return
  logic [3:0] return_beat_q;
  logic return_header;
  logic return_data;
  logic return_burst_done;
  logic return_line_start;
  logic [CONTEXT_INDEX_W-1:0] return_ctx;
  logic [1:0] return_offset;
  logic [1:0] return_terms;
  logic header_matches;
  logic history_matches;
  logic line_continues;
  logic term_counts;
  logic [HistoryTerms-1:0] term_counts_q;
  logic [HistoryTerms-1:0][BeatCountW-1:0] term_valid_q;
  logic [BeatCountW-1:0] return_index_q;
  logic [BeatCountW-1:0] group_index_q;
  logic [BufferAddrW-1:0] group_base_q;
  logic [BufferAddrW-1:0] write_pointer_q;
  logic [BufferAddrW-1:0] write_address;
  logic beat_zero;

  // Buffer lines, in read order
  logic [CONTEXT_INDEX_W-1:0] lines_head;
  logic lines_empty;
  logic lines_push;

  // Read buffer
  logic [CONTEXT_INDEX_W-1:0] skip_ctx;
  logic [BufferAddrW-1:0] read_pointer_q;
  logic [BufferCountW-1:0] freed_beats;

  // ---------------------------------------------------------------------------
  // Read issue, one line at a time in line order
  // ---------------------------------------------------------------------------

  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [CONTEXT_INDEX_W-1:0])
  ) u_read_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_i (line_open_i.valid &&
               (line_ctx_i[line_open_i.ctx].accumulate || filtered_i[line_open_i.ctx])),
      .data_i(line_open_i.ctx),
      .pop_i(issuer_finish),
      .data_o(read_queue_ctx),
      .empty_o(read_queue_empty),
      .full_o(read_queue_full)
  );

  // A filtered member first works out the addresses of its history blocks,
  // one a cycle from its own block's address. Slot s - j is slot s - j + 1 one
  // stride down, except that slot 0 wraps to slot 1023, 1023 strides up. The
  // addresses end up in term_address_q from the farthest back, s - T + 1, to
  // s - 1.
  assign stride = {line_ctx_i[issuer_ctx_q].settings.output_stride[AXI_ADDR_W-1:4], 4'b0};
  assign prepared_address = term_address_q[0] +
      ((prepare_slot_q == '0) ? stride_wrap_q : stride_step_q);

  // Burst size and 4 KB room are registered, so the issuer rests two cycles
  // after each load and group, as the writer's burst former does. The data
  // beats of the group and the reservation limit they leave are registered
  // once more in that rest, which keeps the multiply and subtract out of the
  // path from the room check through read_issue into reserved_q. A group is
  // as long as the 4 KB room of every one of its blocks allows.
  always_comb begin
    burst_cap = BurstBeatsW'(MaxBurstBeats);
    for (int term = 0; term < HistoryTerms; term++) begin
      logic [8:0] boundary_beats;
      boundary_beats = 9'd256 - {1'b0, term_address_q[term][11:4]};
      if (2'(term) < issuer_terms_q && boundary_beats < 9'(burst_cap)) begin
        burst_cap = BurstBeatsW'(boundary_beats);
      end
    end
    if (issuer_remaining_q < RegionW'(burst_cap)) burst_cap = BurstBeatsW'(issuer_remaining_q);

    // A group and the write bursts of its line share the buffer as the
    // package's read_group_beats sets out, so that neither waits on the other.
    // The first group carries the header besides. In a buffer of at least 31
    // beats a term this leaves every burst at 16, and the condition is a
    // constant, so that the shipped builds elaborate as without it.
    if (GroupBeats3 < MaxBurstBeats) begin
      case (issuer_terms_q)
        2'd2: begin
          if (32'(burst_cap) > GroupBeats2 + 32'(issuer_first_q)) begin
            burst_cap = BurstBeatsW'(GroupBeats2 + 32'(issuer_first_q));
          end
        end
        2'd3: begin
          if (32'(burst_cap) > GroupBeats3 + 32'(issuer_first_q)) begin
            burst_cap = BurstBeatsW'(GroupBeats3 + 32'(issuer_first_q));
          end
        end
        default: begin
          if (32'(burst_cap) > GroupBeats1 + 32'(issuer_first_q)) begin
            burst_cap = BurstBeatsW'(GroupBeats1 + 32'(issuer_first_q));
          end
        end
      endcase
    end
  end

  assign burst_data_beats = burst_cap_q - BurstBeatsW'(issuer_first_q);

  always_comb begin
    case (issuer_terms_q)
      2'd2: group_beats = GroupBeatsW'(burst_data_beats) << 1;
      2'd3: group_beats = (GroupBeatsW'(burst_data_beats) << 1) + GroupBeatsW'(burst_data_beats);
      default: group_beats = GroupBeatsW'(burst_data_beats);
    endcase
  end

  assign buffer_room = reserved_q <= room_limit_q;

  // A group reserves the room of all its bursts before the first AR, and its
  // later bursts follow as the read command register frees
  assign issuer_load = !issuer_loaded_q && !read_queue_empty && hazard_i[read_queue_ctx] == '0 &&
      !record_pending_i[read_queue_ctx];
  assign issuer_ready = issuer_loaded_q && issuer_settle_q == '0 && issuer_prepare_q == '0;
  assign group_start = issuer_term_q == '0;
  assign group_end = issuer_term_q == issuer_terms_q - 1'b1;
  assign issuer_cancel = issuer_ready && group_start && !issuer_first_q && ended_i[issuer_ctx_q];
  assign read_issue = issuer_ready && !issuer_cancel && !rd_cmd_valid_o && !read_order_full &&
      (!group_start || buffer_room);
  assign issuer_last = read_issue && group_end && RegionW'(burst_cap_q) == issuer_remaining_q;
  assign issuer_finish = issuer_last || issuer_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuer_loaded_q <= 1'b0;
      issuer_warm_q <= 1'b0;
      issuer_ctx_q <= '0;
      issuer_terms_q <= '0;
      issuer_term_q <= '0;
      issuer_prepare_q <= '0;
      prepare_slot_q <= '0;
      stride_step_q <= '0;
      stride_wrap_q <= '0;
      term_address_q <= '0;
      issuer_remaining_q <= '0;
      issuer_first_q <= 1'b0;
      issuer_settle_q <= '0;
      burst_cap_q <= '0;
      group_beats_q <= '0;
      room_limit_q <= '0;
    end else begin
      burst_cap_q   <= burst_cap;
      group_beats_q <= group_beats;
      room_limit_q  <= BufferCountW'(BufferBeats) - BufferCountW'(group_beats);
      stride_step_q <= '0 - stride;
      stride_wrap_q <= (stride << SlotWrapShift) - stride;
      issuer_warm_q <= !issuer_load;
      if (issuer_load || (read_issue && group_end)) issuer_settle_q <= 2'd2;
      else if (issuer_prepare_q == 2'd1 && issuer_warm_q) issuer_settle_q <= 2'd2;
      else if (issuer_settle_q != '0) issuer_settle_q <= issuer_settle_q - 1'b1;

      if (issuer_load) begin
        issuer_loaded_q <= 1'b1;
        issuer_ctx_q <= read_queue_ctx;
        issuer_terms_q <= terms_i[read_queue_ctx];
        issuer_term_q <= '0;
        issuer_prepare_q <= filtered_i[read_queue_ctx] ? terms_i[read_queue_ctx] : '0;
        prepare_slot_q <= line_ctx_i[read_queue_ctx].line_slot;
        term_address_q[0] <= address_i[read_queue_ctx];
        issuer_remaining_q <= RegionW'(beats_i[read_queue_ctx]) + 1'b1;
        issuer_first_q <= 1'b1;
      end else if (issuer_finish) begin
        issuer_loaded_q <= 1'b0;
      end else if (issuer_prepare_q != '0 && issuer_warm_q) begin
        issuer_prepare_q <= issuer_prepare_q - 1'b1;
        prepare_slot_q   <= prepare_slot_q - 1'b1;
        for (int term = HistoryTerms - 1; term > 0; term--) begin
          term_address_q[term] <= term_address_q[term-1];
        end
        term_address_q[0] <= prepared_address;
      end else if (read_issue && group_end) begin
        for (int term = 0; term < HistoryTerms; term++) begin
          term_address_q[term] <= term_address_q[term] + AXI_ADDR_W'({burst_cap_q, 4'b0});
        end
        issuer_remaining_q <= issuer_remaining_q - RegionW'(burst_cap_q);
        issuer_first_q <= 1'b0;
        issuer_term_q <= '0;
      end else if (read_issue) begin
        issuer_term_q <= issuer_term_q + 1'b1;
      end
    end
  end

  always_comb begin
    read_tag = '0;
    read_tag.header = issuer_first_q;
    read_tag.ctx = issuer_ctx_q;
    read_tag.firing_index = line_ctx_i[issuer_ctx_q].firing_index;
    read_order_in.header = issuer_first_q;
    read_order_in.ctx = issuer_ctx_q;
    read_order_in.len = 4'(burst_cap_q - 1'b1);
    read_order_in.offset = issuer_terms_q - 1'b1 - issuer_term_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cmd_valid_o <= 1'b0;
      rd_cmd_o <= '0;
    end else begin
      if (read_issue) begin
        rd_cmd_valid_o <= 1'b1;
        rd_cmd_o.addr  <= term_address_q[issuer_term_q];
        rd_cmd_o.len   <= 4'(burst_cap_q - 1'b1);
        rd_cmd_o.tag   <= WR_TAG_W'(read_tag);
      end else if (rd_cmd_ready_i) begin
        rd_cmd_valid_o <= 1'b0;
      end
    end
  end

  // Bursts in flight, for the beat count and the line and term of each R beat
  ubf_flop_fifo #(
      .Depth (MaxReads),
      .data_t(read_order_t)
  ) u_read_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (read_issue),
      .data_i (read_order_in),
      .pop_i  (return_burst_done),
      .data_o (read_order_head),
      .empty_o(read_order_empty),
      .full_o (read_order_full)
  );

  // Lines in the read buffer, in the order of their reads
  assign lines_push = read_issue && issuer_first_q && group_start;

  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [CONTEXT_INDEX_W-1:0])
  ) u_buffer_lines (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (lines_push),
      .data_i (issuer_ctx_q),
      .pop_i  (lines_pop_i),
      .data_o (lines_head),
      .empty_o(lines_empty),
      .full_o (lines_full)
  );

  // ---------------------------------------------------------------------------
  // Read return
  // ---------------------------------------------------------------------------

  assign return_ctx = read_order_head.ctx;
  assign return_offset = read_order_head.offset;
  assign return_terms = terms_i[return_ctx];
  assign return_header = rd_data_valid_i && read_order_head.header && return_beat_q == '0;
  assign return_data = rd_data_valid_i && !return_header;
  assign return_burst_done = rd_data_valid_i && return_beat_q == read_order_head.len;
  assign return_line_start = return_header && return_offset == return_terms - 1'b1;

  // The stored header continues the frame when it is the same frame at the
  // previous angle. An accumulating angle 0 never continues.
  assign header_matches = !rd_data_i.error &&
      rd_data_i.data[FrameLow+:FRAME_W] == line_ctx_i[return_ctx].frame &&
      line_ctx_i[return_ctx].angle != '0 &&
      rd_data_i.data[AngleLow+:ANGLE_W] == line_ctx_i[return_ctx].angle - 1'b1;

  assign line_continues = header_matches && record_continues_i[return_ctx] &&
      !predecessor_failed_i[return_ctx];

  // A history header counts when it holds member e - j of the line's frame
  // and the record agrees
  assign history_matches = !rd_data_i.error && rd_data_i.data[DopplerBit] &&
      !rd_data_i.data[CaptureBit] &&
      rd_data_i.data[FrameLow+:FRAME_W] == line_ctx_i[return_ctx].frame &&
      rd_data_i.data[AngleLow+:ANGLE_W] ==
      line_ctx_i[return_ctx].angle - ANGLE_W'(return_offset) - 1'b1 &&
      record_history_i[return_ctx][return_offset] && !history_failed_i[return_ctx][return_offset];

  assign term_counts = filtered_i[return_ctx] ? history_matches : line_continues;

  assign beat_zero = rd_data_i.error || !term_counts_q[return_offset] ||
      return_index_q >= term_valid_q[return_offset];

  // Beat j - 1 of a group's term j burst goes to the group's base plus j - 1,
  // and each later beat T - 1 entries on. The term 1 burst comes last in its
  // group, so where its beats end the next group begins.
  assign write_address = (return_beat_q == '0) ? group_base_q + BufferAddrW'(return_offset) :
      write_pointer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_beat_q <= '0;
      return_index_q <= '0;
      group_index_q <= '0;
      group_base_q <= '0;
      write_pointer_q <= '0;
      term_counts_q <= '0;
      term_valid_q <= '0;
    end else begin
      if (rd_data_valid_i) return_beat_q <= return_burst_done ? '0 : return_beat_q + 1'b1;
      if (return_header) begin
        term_counts_q[return_offset] <= term_counts;
        term_valid_q[return_offset] <= rd_data_i.data[BeatCountW-1:0];
        write_pointer_q <= group_base_q + BufferAddrW'(return_offset);
      end
      if (return_data) begin
        write_pointer_q <= write_address + BufferAddrW'(return_terms);
        if (return_offset == '0) group_base_q <= write_address + BufferAddrW'(return_terms);
      end

      // Data beat index in the line, back to the group's first beat for
      // each term's burst
      if (return_data) return_index_q <= return_index_q + 1'b1;
      if (return_data && return_offset == '0) group_index_q <= return_index_q + 1'b1;
      if (return_burst_done && return_offset != '0) return_index_q <= group_index_q;
      if (return_line_start) begin
        return_index_q <= '0;
        group_index_q  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-line read state
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_arrived_q <= '0;
      continues_q <= '0;
      mismatch_q <= '0;
      read_error_q <= '0;
      stored_valid_q <= '0;
      stored_flags_q <= '0;
      counted_q <= '0;
      line_base_q <= '0;
      arrived_q <= '0;
      buffered_q <= '0;
      reads_open_q <= '0;
      reads_finished_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        logic returns;
        logic issues;
        logic pops;
        logic skips;
        logic frees;
        returns = return_ctx == CONTEXT_INDEX_W'(ctx);
        issues = issuer_ctx_q == CONTEXT_INDEX_W'(ctx);
        pops = sums_read_i && sums_ctx_i == CONTEXT_INDEX_W'(ctx);
        skips = lines_pop_i && skip_ctx == CONTEXT_INDEX_W'(ctx);
        frees = history_free_i && history_free_ctx_i == CONTEXT_INDEX_W'(ctx);

        // Header check. A filtered member keeps the shortest valid length
        // and the OVERFLOW and WRITE_ERROR flags of its counted terms, and
        // whether a term did not count.
        if (return_header && returns) begin
          if (return_offset == '0) header_arrived_q[ctx] <= 1'b1;
          if (return_line_start) line_base_q[ctx] <= group_base_q;
          if (filtered_i[ctx]) begin
            counted_q[ctx][return_offset] <= history_matches;
            if (!rd_data_i.error && !history_matches) mismatch_q[ctx] <= 1'b1;
            if (history_matches) begin
              if (rd_data_i.data[BeatCountW-1:0] < stored_valid_q[ctx]) begin
                stored_valid_q[ctx] <= rd_data_i.data[BeatCountW-1:0];
              end
              stored_flags_q[ctx][FlagOverflow] <= stored_flags_q[ctx][FlagOverflow] ||
                  rd_data_i.data[FlagsLow+FlagOverflow];
              stored_flags_q[ctx][FlagWriteError] <= stored_flags_q[ctx][FlagWriteError] ||
                  rd_data_i.data[FlagsLow+FlagWriteError];
            end
          end else begin
            continues_q[ctx] <= line_continues;
            mismatch_q[ctx] <= !rd_data_i.error && !line_continues;
            stored_valid_q[ctx] <= rd_data_i.data[BeatCountW-1:0];
            stored_flags_q[ctx] <= rd_data_i.data[FlagsLow+:FlagsW];
          end
        end
        if (rd_data_valid_i && returns && rd_data_i.error) read_error_q[ctx] <= 1'b1;

        // Buffer accounting. Once every read is in, the count goes to all
        // ones, so a beat past the expected length adds zero. A burst or
        // header may go out once the term 1 beats that it needs are in,
        // because term 1 comes last in each group.
        if (return_data && returns && return_offset == '0) arrived_q[ctx] <= arrived_q[ctx] + 1'b1;
        if (sums_done[ctx]) arrived_q[ctx] <= '1;
        if (skips) buffered_q[ctx] <= '0;
        else
          buffered_q[ctx] <= buffered_q[ctx] + BufferCountW'(return_data && returns) -
            BufferCountW'(pops) - (frees ? BufferCountW'(terms_i[ctx]) : '0);
        reads_open_q[ctx] <= reads_open_q[ctx] + ReadCountW'(read_issue && issues) -
            ReadCountW'(return_burst_done && returns);
        if (issuer_finish && issues) reads_finished_q[ctx] <= 1'b1;

        // A new line starts clean, and so does a released context
        if (opens_i[ctx] || releases_i[ctx]) begin
          header_arrived_q[ctx] <= 1'b0;
          continues_q[ctx] <= 1'b0;
          mismatch_q[ctx] <= 1'b0;
          read_error_q[ctx] <= 1'b0;
          stored_valid_q[ctx] <= '1;
          stored_flags_q[ctx] <= '0;
          counted_q[ctx] <= '0;
          arrived_q[ctx] <= '0;
          reads_finished_q[ctx] <= 1'b0;
        end
      end
    end
  end

  // Both go to the writer's burst former straight from registers. The done
  // flag and the all-ones count come one cycle after the read state has them,
  // and both only grow while the line is open, so a late value is safe.
  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      sums_done[ctx] = header_arrived_q[ctx] && reads_finished_q[ctx] && reads_open_q[ctx] == '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sums_done_q <= '0;
    else sums_done_q <= sums_done;
  end

  assign sums_ready_o = arrived_q;
  assign sums_done_o  = sums_done_q;

  // ---------------------------------------------------------------------------
  // Read buffer
  // ---------------------------------------------------------------------------

  // The wall filter reads during a Doppler member's beats, and the write path
  // keeps the partial sums of accumulating lines away from those cycles
  ubf_ram_1r1w #(
      .Depth(BufferBeats),
      .Width(AXI_DATA_W)
  ) u_buffer (
      .clk    (clk),
      .we_i   (return_data),
      .waddr_i(write_address),
      .wdata_i(beat_zero ? '0 : rd_data_i.data),
      .wmask_i({AXI_DATA_W{1'b1}}),
      .re_i   (sums_read_i || history_read_i),
      .raddr_i(history_read_i ? history_address_i : read_pointer_q),
      .rdata_o(buffer_rdata_o)
  );

  // Entries are reserved at AR and freed when read, filtered or skipped. A
  // skipped line is the head of the buffer lines, and a filtered beat frees
  // its T - 1 history entries.
  assign skip_ctx = lines_head;
  assign freed_beats = BufferCountW'(sums_read_i) +
      (history_free_i ? BufferCountW'(terms_i[history_free_ctx_i]) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      read_pointer_q <= '0;
    end else begin
      reserved_q <= reserved_q + ((read_issue && group_start) ? BufferCountW'(group_beats_q) : '0) -
          freed_beats - (lines_pop_i ? buffered_q[skip_ctx] : '0);
      if (lines_pop_i) read_pointer_q <= read_pointer_q + BufferAddrW'(buffered_q[skip_ctx]);
      else read_pointer_q <= read_pointer_q + BufferAddrW'(freed_beats);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign lines_head_o = lines_head;
  assign lines_empty_o = lines_empty;
  assign lines_push_o = lines_push;
  assign buffered_o = buffered_q;
  assign continues_o = continues_q;
  assign mismatch_o = mismatch_q;
  assign read_error_o = read_error_q;
  assign stored_valid_o = stored_valid_q;
  assign stored_flags_o = stored_flags_q;
  assign counted_o = counted_q;
  assign line_base_o = line_base_q;
  assign angle_sequence_o = return_header && !filtered_i[return_ctx] && !rd_data_i.error &&
      !line_continues;
  assign busy_o = !read_queue_empty || issuer_loaded_q || rd_cmd_valid_o || !read_order_empty;

`ifndef SYNTHESIS
  read_command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid_o && !rd_cmd_ready_i |=> rd_cmd_valid_o && $stable(
      rd_cmd_o
  ));

  read_inside_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> {1'b0, term_address_q[issuer_term_q][11:4]} + 9'(burst_cap_q) <= 9'd256);

  read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> burst_cap_q != '0);

  read_after_hazard :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> hazard_i[issuer_ctx_q] == '0);

  read_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> !record_pending_i[issuer_ctx_q]);

  read_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid_i |-> !read_order_empty);

  read_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid_i |-> rd_data_i.last == return_burst_done);

  reserved_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved_q) <= BufferBeats);

  group_inside_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue && group_start |-> 32'(group_beats_q) <= BufferBeats);

  burst_beats_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue && group_start |-> group_beats_q == group_beats &&
      32'(room_limit_q) == BufferBeats - 32'(group_beats));

  // The terms of a group read the same beats of their blocks
  group_settled :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue && !group_start |-> $stable(
      burst_cap_q
  ) && $stable(
      issuer_remaining_q
  ));

  group_terms_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      issuer_loaded_q |-> issuer_terms_q != '0 && issuer_term_q < issuer_terms_q);

  // A skipped line has no read left
  skip_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      lines_pop_i |-> reads_open_q[skip_ctx] == '0 && reads_finished_q[skip_ctx]);

  read_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_open_i.valid && (line_ctx_i[line_open_i.ctx].accumulate || filtered_i[line_open_i.ctx])
      |-> !read_queue_full);

  skip_alone :
  assert property (@(posedge clk) disable iff (!rst_n) lines_pop_i |-> freed_beats == '0);

  lines_room :
  assert property (@(posedge clk) disable iff (!rst_n) lines_push |-> !lines_full);

  // One reader of the buffer at a time, and only entries that were reserved
  one_buffer_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(sums_read_i && history_read_i));

  free_after_arrival :
  assert property (@(posedge clk) disable iff (!rst_n)
      history_free_i |-> buffered_q[history_free_ctx_i] >=
      BufferCountW'(terms_i[history_free_ctx_i]));
`endif

endmodule
