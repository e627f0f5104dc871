// Compounding engine between the output writer and the AXI master. Plain lines
// pass through. For an accumulating line the reader fetches its header and
// partial sums ahead into the read buffer, and we add them to the writer's
// beats on their way to AXI and merge the stored header into the new one. The
// sums count only if both the stored header and the slot record give the
// line's frame at the previous angle, and a header write with an error
// response takes its line out of the record. A filtered Doppler member has
// its history lines read ahead the same way, and its bursts and header go out
// twice, raw and through the wall filter (ubf_compound_doppler). Capture lines
// pass through like plain lines and empty the record entry of their slot.
module ubf_compound
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned RecordSlots = 1 << LINE_SLOT_W
) (
    input  logic                                            clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                            rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  ubf_line_ctx_t  [CONTEXTS-1:0]                   line_ctx_i,
    input  ubf_line_open_t                                  line_open_i,
    input  ubf_line_end_t                                   line_end_i,
    output logic           [CONTEXTS-1:0][LINE_BEATS_W-1:0] sums_ready_o,
    output logic           [CONTEXTS-1:0]                   sums_done_o,
    // From the writer
    input  logic                                            wr_cmd_valid_i,
    output logic                                            wr_cmd_ready_o,
    input  ubf_wr_cmd_t                                     wr_cmd_i,
    input  logic                                            wr_data_valid_i,
    output logic                                            wr_data_ready_o,
    input  ubf_wr_data_t                                    wr_data_i,
    output logic                                            wr_resp_valid_o,
    output ubf_wr_resp_t                                    wr_resp_o,
    // To the AXI master
    output logic                                            wr_cmd_valid_o,
    input  logic                                            wr_cmd_ready_i,
    output ubf_wr_cmd_t                                     wr_cmd_o,
    output logic                                            wr_data_valid_o,
    input  logic                                            wr_data_ready_i,
    output ubf_wr_data_t                                    wr_data_o,
    input  logic                                            wr_resp_valid_i,
    input  ubf_wr_resp_t                                    wr_resp_i,
    output logic                                            rd_cmd_valid_o,
    input  logic                                            rd_cmd_ready_i,
    output ubf_rd_cmd_t                                     rd_cmd_o,
    input  logic                                            rd_data_valid_i,
    input  ubf_rd_data_t                                    rd_data_i,
    output ubf_events_t                                     events_o,
    output logic                                            busy_o
);

  localparam int unsigned BufferBeats = read_buffer_beats(Cfg);
  localparam int unsigned BufferCountW = $clog2(BufferBeats + 1);
  localparam int unsigned BufferAddrW = $clog2(BufferBeats);
  localparam int unsigned BeatCountW = LINE_BEATS_W;
  localparam int unsigned BurstBeatsW = 9;
  localparam int unsigned CommandDepth = 2;
  localparam int unsigned CommandCountW = $clog2(CommandDepth + 1);
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned OutputDepth = 4;
  localparam int unsigned OutputCountW = $clog2(OutputDepth + 1);
  localparam int unsigned HistoryPendingW = 4;
  localparam int unsigned Halfwords = AXI_DATA_W / OUT_SAMPLE_W;
  localparam int unsigned FlagsW = 6;
  localparam int unsigned FlagsLow = 64;
  localparam int unsigned FlagReadError = 2;
  localparam int unsigned FlagAngleSequence = 4;
  localparam int unsigned FlagSaturated = 5;
  localparam int unsigned HistoryTerms = WALL_TAPS_MAX - 1;

  typedef struct packed {
    logic [2:0]                 reserved;
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [FIRING_INDEX_W-1:0]  firing_index;
  } tag_t;

  typedef struct packed {
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [BurstBeatsW-1:0]     beats;
  } order_t;

  // A beat on its way to AXI, with its line and kind for the Doppler path
  typedef struct packed {
    ubf_wr_data_t               beat;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic                       header;
  } output_t;

  typedef logic signed [OUT_SAMPLE_W-1:0] halfword_t;

  // Line table
  logic [CONTEXTS-1:0] open_q;
  logic [CONTEXTS-1:0] ended_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] hazard_q;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] address_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] beats_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] beats_left_q;
  logic [CONTEXTS-1:0] context_opens;
  logic [CONTEXTS-1:0] context_releases;
  logic [CONTEXTS-1:0] predecessor_failed_q;
  logic [CONTEXTS-1:0][HistoryTerms-1:0] history_failed_q;
  logic [CONTEXTS-1:0] filtered_q;
  logic [CONTEXTS-1:0][1:0] read_terms_q;
  logic [CONTEXTS-1:0][1:0] history_terms_q;
  logic [CONTEXTS-1:0][Halfwords-1:0] padding_q;
  logic [CONTEXTS-1:0] saturated_q;
  logic clear_push;
  logic [LINE_SLOT_W-1:0] clear_slot;
  // Only the header bit and the context of a tag are looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t response_tag;
  tag_t command_tag;
  tag_t command_head_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot record
  logic [CONTEXTS-1:0] record_pending;
  logic [CONTEXTS-1:0] record_continues;
  logic [CONTEXTS-1:0][HistoryTerms-1:0] record_history;
  logic record_busy;

  // Per-line read state, held in the reader's registers
  logic [CONTEXTS-1:0] continues_q;
  logic [CONTEXTS-1:0] mismatch_q;
  logic [CONTEXTS-1:0] read_error_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] stored_valid_q;
  logic [CONTEXTS-1:0][FlagsW-1:0] stored_flags_q;
  logic [CONTEXTS-1:0][BufferCountW-1:0] buffered_q;
  logic [CONTEXTS-1:0][HistoryTerms-1:0] counted_q;
  logic [CONTEXTS-1:0][BufferAddrW-1:0] line_base_q;
  logic [CONTEXTS-1:0][1:0] carried_flags;

  // Read side
  logic [CONTEXT_INDEX_W-1:0] lines_head;
  logic lines_empty;
  logic lines_pop;
  logic lines_push;
  logic [AXI_DATA_W-1:0] buffer_rdata;
  logic angle_sequence;
  logic reader_busy;

  // Doppler path
  logic history_read;
  logic [BufferAddrW-1:0] history_address;
  logic history_done;
  logic history_free;
  logic [CONTEXT_INDEX_W-1:0] history_free_ctx;
  logic [HistoryPendingW-1:0] history_pending_q;
  logic history_idle;
  logic copy_valid;
  logic copy_push;
  ubf_wr_cmd_t copy_command;
  logic copy_waits_next;
  logic response_valid;
  ubf_wr_resp_t response;
  logic ensemble_sequence;
  logic doppler_busy;

  // Write path
  logic command_full;
  logic command_empty;
  logic command_push;
  logic command_pop;
  logic header_waits;
  logic [CommandCountW-1:0] commands_held_q;
  logic [CommandCountW-1:0] commands_held_next;
  logic command_room_q;
  logic order_full;
  logic order_empty;
  logic order_pop;
  logic [OrderCountW-1:0] orders_held_q;
  logic [OrderCountW-1:0] orders_held_next;
  order_t order_in;
  order_t order_head;
  ubf_wr_cmd_t command_head;
  logic [BurstBeatsW-1:0] beat_index_q;
  logic beat_accumulate;
  logic beat_reads;
  logic beat_header;
  logic beat_skip;
  logic skip_needed;
  logic beat_uses_sums;
  logic beat_room_q;
  logic launch;
  logic launch_last;
  logic launch_filtered;
  logic [OutputCountW-1:0] output_used_q;
  logic [OutputCountW-1:0] output_used_next;
  logic output_space;
  logic output_full;
  logic output_empty;
  logic output_pop;
  logic output_ready;
  output_t output_head;
  logic stage_valid_q;
  logic stage_sums_q;
  logic stage_header_q;
  logic stage_accumulate_q;
  logic stage_last_q;
  logic [CONTEXT_INDEX_W-1:0] stage_ctx_q;
  logic [AXI_DATA_W-1:0] stage_data_q;
  logic [Halfwords-1:0] stage_padding_q;
  logic beat_line_last;
  logic [AXI_DATA_W-1:0] sum_beat;
  logic [Halfwords-1:0] halfword_saturated;
  logic [AXI_DATA_W-1:0] header_beat;
  logic [AXI_DATA_W-1:0] result_beat;
  output_t output_in;
  logic [BeatCountW-1:0] own_valid;
  logic [BeatCountW-1:0] merged_valid;
  logic [FlagsW-1:0] merged_flags;

  // ---------------------------------------------------------------------------
  // Line table
  // ---------------------------------------------------------------------------

  // Responses reach the writer one per pair of a filtered member
  assign wr_resp_valid_o = response_valid;
  assign wr_resp_o = response;
  assign response_tag = tag_t'(response.tag);

  ubf_compound_lines #(
      .Cfg  (Cfg),
      .tag_t(tag_t)
  ) u_lines (
      .clk                 (clk),
      .rst_n               (rst_n),
      .line_ctx_i          (line_ctx_i),
      .line_open_i         (line_open_i),
      .line_end_i          (line_end_i),
      .resp_valid_i        (response_valid),
      .resp_i              (response),
      .open_o              (open_q),
      .opens_o             (context_opens),
      .releases_o          (context_releases),
      .ended_o             (ended_q),
      .hazard_o            (hazard_q),
      .address_o           (address_q),
      .beats_o             (beats_q),
      .predecessor_failed_o(predecessor_failed_q),
      .history_failed_o    (history_failed_q),
      .clear_o             (clear_push),
      .clear_slot_o        (clear_slot),
      .filtered_o          (filtered_q),
      .read_terms_o        (read_terms_q),
      .history_terms_o     (history_terms_q),
      .padding_o           (padding_q)
  );

  // ---------------------------------------------------------------------------
  // Slot record
  // ---------------------------------------------------------------------------

  ubf_compound_record #(
      .RecordSlots(RecordSlots)
  ) u_record (
      .clk            (clk),
      .rst_n          (rst_n),
      .line_ctx_i     (line_ctx_i),
      .line_open_i    (line_open_i),
      .opens_i        (context_opens),
      .history_terms_i(history_terms_q),
      .clear_i        (clear_push),
      .clear_slot_i   (clear_slot),
      .pending_o      (record_pending),
      .continues_o    (record_continues),
      .history_o      (record_history),
      .busy_o         (record_busy)
  );

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  ubf_compound_reader #(
      .Cfg  (Cfg),
      .tag_t(tag_t)
  ) u_reader (
      .clk                 (clk),
      .rst_n               (rst_n),
      .line_ctx_i          (line_ctx_i),
      .line_open_i         (line_open_i),
      .opens_i             (context_opens),
      .releases_i          (context_releases),
      .filtered_i          (filtered_q),
      .terms_i             (read_terms_q),
      .ended_i             (ended_q),
      .hazard_i            (hazard_q),
      .address_i           (address_q),
      .beats_i             (beats_q),
      .predecessor_failed_i(predecessor_failed_q),
      .history_failed_i    (history_failed_q),
      .record_pending_i    (record_pending),
      .record_continues_i  (record_continues),
      .record_history_i    (record_history),
      .sums_read_i         (launch && beat_uses_sums),
      .sums_ctx_i          (order_head.ctx),
      .lines_pop_i         (lines_pop),
      .lines_head_o        (lines_head),
      .lines_empty_o       (lines_empty),
      .lines_push_o        (lines_push),
      .buffer_rdata_o      (buffer_rdata),
      .history_read_i      (history_read),
      .history_address_i   (history_address),
      .history_free_i      (history_free),
      .history_free_ctx_i  (history_free_ctx),
      .buffered_o          (buffered_q),
      .continues_o         (continues_q),
      .mismatch_o          (mismatch_q),
      .read_error_o        (read_error_q),
      .stored_valid_o      (stored_valid_q),
      .stored_flags_o      (stored_flags_q),
      .counted_o           (counted_q),
      .line_base_o         (line_base_q),
      .sums_ready_o        (sums_ready_o),
      .sums_done_o         (sums_done_o),
      .rd_cmd_valid_o      (rd_cmd_valid_o),
      .rd_cmd_ready_i      (rd_cmd_ready_i),
      .rd_cmd_o            (rd_cmd_o),
      .rd_data_valid_i     (rd_data_valid_i),
      .rd_data_i           (rd_data_i),
      .angle_sequence_o    (angle_sequence),
      .busy_o              (reader_busy)
  );

  // ---------------------------------------------------------------------------
  // Write commands
  // ---------------------------------------------------------------------------

  assign command_tag = tag_t'(wr_cmd_i.tag);
  assign order_in.header = command_tag.header;
  assign order_in.ctx = command_tag.ctx;
  assign order_in.beats = BurstBeatsW'(wr_cmd_i.len) + 1'b1;
  assign command_push = wr_cmd_valid_i && wr_cmd_ready_o;

  // The copy of a filtered member's command follows it into the command
  // queue, and the writer's next command waits until it is in
  assign copy_push = copy_valid && !command_full;
  assign copy_waits_next = (command_push && filtered_q[command_tag.ctx]) || (copy_valid && !copy_push);

  // The writer sees a registered ready. We count the entries of both queues
  // and raise it for the next cycle only while both will have a free place.
  assign commands_held_next = commands_held_q + CommandCountW'(command_push) -
      CommandCountW'(command_pop) + CommandCountW'(copy_push);
  assign orders_held_next = orders_held_q + OrderCountW'(command_push) - OrderCountW'(order_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commands_held_q <= '0;
      orders_held_q   <= '0;
      command_room_q  <= 1'b0;
    end else begin
      commands_held_q <= commands_held_next;
      orders_held_q <= orders_held_next;
      command_room_q <= 32'(commands_held_next) < CommandDepth &&
          32'(orders_held_next) < OrderDepth && !copy_waits_next;
    end
  end

  assign wr_cmd_ready_o = command_room_q;

  ubf_flop_fifo #(
      .Depth (CommandDepth),
      .data_t(ubf_wr_cmd_t)
  ) u_command_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (command_push || copy_push),
      .data_i (copy_push ? copy_command : wr_cmd_i),
      .pop_i  (command_pop),
      .data_o (command_head),
      .empty_o(command_empty),
      .full_o (command_full)
  );

  // A header waits here for its line's record, so no context is released
  // with its record lookup still queued
  assign command_head_tag = tag_t'(command_head.tag);
  assign header_waits = command_head_tag.header && record_pending[command_head_tag.ctx];
  assign wr_cmd_valid_o = !command_empty && !header_waits;
  assign wr_cmd_o = command_head;
  assign command_pop = wr_cmd_valid_o && wr_cmd_ready_i;

  ubf_flop_fifo #(
      .Depth (OrderDepth),
      .data_t(order_t)
  ) u_order_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (command_push),
      .data_i (order_in),
      .pop_i  (order_pop),
      .data_o (order_head),
      .empty_o(order_empty),
      .full_o (order_full)
  );

  // ---------------------------------------------------------------------------
  // Write beats
  // ---------------------------------------------------------------------------

  // A burst of a line that reads first drops the leftover entries of earlier
  // lines, and a header drops those of its own line, one line per cycle. This
  // needs only the burst at the head of the order queue, so it goes ahead of
  // the beats. The wall filter reads the buffer behind the beats, so a drop
  // and the partial sums of an accumulating line wait until no filtered beat
  // is on its way.
  assign beat_accumulate = line_ctx_i[order_head.ctx].accumulate;
  assign beat_reads = beat_accumulate || filtered_q[order_head.ctx];
  assign beat_header = order_head.header;
  assign skip_needed = !order_empty && beat_reads && !lines_empty &&
      (beat_header ? lines_head == order_head.ctx : lines_head != order_head.ctx);
  assign beat_skip = skip_needed && history_idle;
  assign beat_uses_sums = beat_accumulate && !beat_header && buffered_q[order_head.ctx] != '0;
  assign lines_pop = beat_skip;

  // A beat takes its output entry when it is launched. The ready towards the
  // writer is a register, raised for the next cycle only when the burst at
  // the head stays there and so does the buffer line, because either change
  // could call for a skip. The bubble after every burst is the price of
  // keeping the writer's beat buffer pop off the engine's logic.
  assign output_space = (32'(output_used_q) < OutputDepth);
  assign output_used_next = output_used_q + OutputCountW'(launch) - OutputCountW'(output_pop);
  assign launch = beat_room_q && wr_data_valid_i;
  assign launch_last = beat_header || beat_index_q == order_head.beats - 1'b1;
  assign launch_filtered = launch && filtered_q[order_head.ctx] && !beat_header;
  assign order_pop = launch && launch_last;
  assign wr_data_ready_o = beat_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_room_q <= 1'b0;
    end else begin
      beat_room_q <= !order_empty && !order_pop && !skip_needed && !(lines_push && lines_empty) &&
          32'(output_used_next) < OutputDepth && !(beat_accumulate && !history_idle);
    end
  end

  // Filtered beats between their launch and the end of their history reads
  assign history_idle = history_pending_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history_pending_q <= '0;
    else
      history_pending_q <= history_pending_q + HistoryPendingW'(launch_filtered) -
          HistoryPendingW'(history_done);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      output_used_q <= '0;
      stage_valid_q <= 1'b0;
      stage_sums_q <= 1'b0;
      stage_header_q <= 1'b0;
      stage_accumulate_q <= 1'b0;
      stage_last_q <= 1'b0;
      stage_ctx_q <= '0;
    end else begin
      if (launch) beat_index_q <= launch_last ? '0 : beat_index_q + 1'b1;
      output_used_q <= output_used_next;
      stage_valid_q <= launch;
      if (launch) begin
        stage_sums_q <= beat_uses_sums;
        stage_header_q <= beat_header;
        stage_accumulate_q <= beat_accumulate;
        stage_last_q <= wr_data_i.last;
        stage_ctx_q <= order_head.ctx;
      end
    end
  end

  // Last data beat of each line
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (context_opens[ctx]) begin
          beats_left_q[ctx] <= line_open_i.beats;
        end else if (launch && !beat_header && order_head.ctx == CONTEXT_INDEX_W'(ctx)) begin
          beats_left_q[ctx] <= beats_left_q[ctx] - 1'b1;
        end
      end
    end
  end

  assign beat_line_last = !beat_header && beats_left_q[order_head.ctx] == BeatCountW'(1);

  always_ff @(posedge clk) begin
    if (launch) begin
      stage_data_q <= wr_data_i.data;
      stage_padding_q <= beat_line_last ? padding_q[order_head.ctx] : '0;
    end
  end

  // Halfword sums, saturated to 16 bits. A longer angle before this one leaves
  // its sums in the padding of this line's last beat, so we write zeros there
  // to keep the block's padding rule.
  always_comb begin
    for (int halfword = 0; halfword < Halfwords; halfword++) begin
      halfword_t own;
      halfword_t partial;
      logic signed [OUT_SAMPLE_W:0] total;
      own = halfword_t'(stage_data_q[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W]);
      partial = halfword_t'(buffer_rdata[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W]);
      total = (OUT_SAMPLE_W + 1)'(own) + (OUT_SAMPLE_W + 1)'(partial);
      halfword_saturated[halfword] = !stage_padding_q[halfword] &&
          total[OUT_SAMPLE_W] != total[OUT_SAMPLE_W-1];
      if (stage_padding_q[halfword]) begin
        sum_beat[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W] = '0;
      end else if (halfword_saturated[halfword]) begin
        sum_beat[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W] = total[OUT_SAMPLE_W] ?
            {1'b1, {(OUT_SAMPLE_W - 1) {1'b0}}} : {1'b0, {(OUT_SAMPLE_W - 1) {1'b1}}};
      end else begin
        sum_beat[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W] = total[OUT_SAMPLE_W-1:0];
      end
    end
  end

  // Saturation in a line's sums, flagged in its header
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (stage_valid_q && stage_sums_q && stage_ctx_q == CONTEXT_INDEX_W'(ctx) &&
            halfword_saturated != '0) begin
          saturated_q[ctx] <= 1'b1;
        end
        if (context_opens[ctx] || context_releases[ctx]) saturated_q[ctx] <= 1'b0;
      end
    end
  end

  // Header merge: the smaller valid length and the stored flags when the line
  // continues, and this line's compounding flags
  assign own_valid = stage_data_q[BeatCountW-1:0];
  assign merged_valid = (continues_q[stage_ctx_q] && stored_valid_q[stage_ctx_q] < own_valid) ?
      stored_valid_q[stage_ctx_q] : own_valid;

  always_comb begin
    merged_flags = stage_data_q[FlagsLow+:FlagsW];
    if (continues_q[stage_ctx_q]) merged_flags = merged_flags | stored_flags_q[stage_ctx_q];
    merged_flags[FlagReadError] = merged_flags[FlagReadError] || read_error_q[stage_ctx_q];
    merged_flags[FlagAngleSequence] = merged_flags[FlagAngleSequence] || mismatch_q[stage_ctx_q];
    merged_flags[FlagSaturated] = merged_flags[FlagSaturated] || saturated_q[stage_ctx_q];
    header_beat = stage_data_q;
    header_beat[BeatCountW-1:0] = merged_valid;
    header_beat[FlagsLow+:FlagsW] = merged_flags;
  end

  always_comb begin
    if (stage_header_q && stage_accumulate_q) result_beat = header_beat;
    else if (stage_sums_q) result_beat = sum_beat;
    else result_beat = stage_data_q;
  end

  assign output_in.beat.data = result_beat;
  assign output_in.beat.last = stage_last_q;
  assign output_in.ctx = stage_ctx_q;
  assign output_in.header = stage_header_q;

  assign output_pop = output_ready && !output_empty;

  ubf_flop_fifo #(
      .Depth (OutputDepth),
      .data_t(output_t)
  ) u_output_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (stage_valid_q),
      .data_i (output_in),
      .pop_i  (output_pop),
      .data_o (output_head),
      .empty_o(output_empty),
      .full_o (output_full)
  );

  // ---------------------------------------------------------------------------
  // Doppler path
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      carried_flags[ctx] = stored_flags_q[ctx][1:0];
    end
  end

  ubf_compound_doppler #(
      .Cfg  (Cfg),
      .tag_t(tag_t)
  ) u_doppler (
      .clk                (clk),
      .rst_n              (rst_n),
      .line_ctx_i         (line_ctx_i),
      .filtered_i         (filtered_q),
      .terms_i            (read_terms_q),
      .beats_i            (beats_q),
      .padding_i          (padding_q),
      .counted_i          (counted_q),
      .unmatched_i        (mismatch_q),
      .history_valid_i    (stored_valid_q),
      .carried_i          (carried_flags),
      .read_error_i       (read_error_q),
      .line_base_i        (line_base_q),
      .history_read_o     (history_read),
      .history_address_o  (history_address),
      .history_data_i     (buffer_rdata),
      .history_done_o     (history_done),
      .history_free_o     (history_free),
      .history_free_ctx_o (history_free_ctx),
      .command_push_i     (command_push),
      .command_i          (wr_cmd_i),
      .copy_valid_o       (copy_valid),
      .copy_ready_i       (copy_push),
      .copy_o             (copy_command),
      .beat_valid_i       (!output_empty),
      .beat_ready_o       (output_ready),
      .beat_i             (output_head.beat),
      .beat_ctx_i         (output_head.ctx),
      .beat_header_i      (output_head.header),
      .resp_valid_o       (response_valid),
      .resp_o             (response),
      .wr_data_valid_o    (wr_data_valid_o),
      .wr_data_ready_i    (wr_data_ready_i),
      .wr_data_o          (wr_data_o),
      .wr_resp_valid_i    (wr_resp_valid_i),
      .wr_resp_i          (wr_resp_i),
      .ensemble_sequence_o(ensemble_sequence),
      .busy_o             (doppler_busy)
  );

  // ---------------------------------------------------------------------------
  // Events and status
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_o <= '0;
    end else begin
      events_o <= '0;
      events_o.angle_sequence <= angle_sequence;
      events_o.ensemble_sequence <= ensemble_sequence;
    end
  end

  assign busy_o = record_busy || |open_q || reader_busy || rd_data_valid_i || !command_empty ||
      !order_empty || stage_valid_q || !output_empty || doppler_busy;

`ifndef SYNTHESIS
  // Handshakes towards the AXI master and from the writer
  command_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid_o && !wr_cmd_ready_i |=> wr_cmd_valid_o && $stable(
      wr_cmd_o
  ));

  command_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid_i && !wr_cmd_ready_o |=> wr_cmd_valid_i && $stable(
      wr_cmd_i
  ));

  data_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid_i && !wr_data_ready_o |=> wr_data_valid_i && $stable(
      wr_data_i
  ));

  // Sums are in the buffer before their beat
  sums_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch && beat_accumulate && !beat_header |->
      buffered_q[order_head.ctx] != '0 || sums_done_o[order_head.ctx]);

  // History is in the buffer before a filtered beat, up to the expected length
  history_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch_filtered && beats_left_q[order_head.ctx] != '0 |->
      buffered_q[order_head.ctx] >= BufferCountW'(read_terms_q[order_head.ctx]));

  output_never_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q |-> !output_full);

  // The registered readies
  command_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_push |-> !command_full && !order_full && !copy_valid);

  commands_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commands_held_q == '0) == command_empty && (orders_held_q == '0) == order_empty);

  launch_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch |-> !order_empty && output_space && !skip_needed);

  // The read buffer has one reader at a time, and the wall filter's reads
  // never meet partial sums or a drop
  sums_apart_from_history :
  assert property (@(posedge clk) disable iff (!rst_n)
      (launch && beat_uses_sums) || lines_pop |-> history_idle && !history_read);

  history_pending_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(history_done && history_idle) && history_pending_q != '1);

  // Record
  header_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid_o && command_head_tag.header |-> !record_pending[command_head_tag.ctx]);

  release_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_valid && response_tag.header |-> !record_pending[response_tag.ctx]);
`endif

endmodule
