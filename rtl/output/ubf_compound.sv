// Compounding engine between the output writer and the AXI master. Plain lines
// pass through. For an accumulating line the reader fetches its header and
// partial sums ahead into the read buffer, and we add them to the writer's
// beats on their way to AXI and merge the stored header into the new one. The
// sums count only if both the stored header and the slot record give the
// line's frame at the previous angle, and a header write with an error
// response takes its line out of the record. Capture lines pass through like
// plain lines and empty the record entry of their slot.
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
  localparam int unsigned BeatCountW = LINE_BEATS_W;
  localparam int unsigned BurstBeatsW = 9;
  localparam int unsigned CommandDepth = 2;
  localparam int unsigned CommandCountW = $clog2(CommandDepth + 1);
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);
  localparam int unsigned OutputDepth = 4;
  localparam int unsigned OutputCountW = $clog2(OutputDepth + 1);
  localparam int unsigned Halfwords = AXI_DATA_W / OUT_SAMPLE_W;
  localparam int unsigned HalfwordIndexW = $clog2(Halfwords);
  localparam int unsigned HalfwordsPerDepthRf = Cfg.beams;
  localparam int unsigned HalfwordsPerDepthIq = 2 * Cfg.beams;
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
  logic [CONTEXTS-1:0] context_ends;
  logic [CONTEXTS-1:0] same_slot;
  logic [CONTEXTS-1:0] header_failures;
  logic [CONTEXTS-1:0] latest_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] predecessor_q;
  logic [CONTEXTS-1:0] predecessor_failed_q;
  logic [CONTEXTS-1:0] saturated_q;
  // Only the header bit and the context of a tag are looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t response_tag;
  tag_t command_tag;
  tag_t command_head_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot record
  logic clear_push;
  logic [CONTEXTS-1:0] record_pending;
  logic [CONTEXTS-1:0] record_continues;
  logic [CONTEXTS-1:0][HistoryTerms-1:0] record_history;
  logic record_busy;

  // Filtered Doppler members and the history lines they read
  logic [CONTEXTS-1:0] filtered_q;
  logic [CONTEXTS-1:0][1:0] history_terms_q;

  // Per-line read state, held in the reader's registers
  logic [CONTEXTS-1:0] continues_q;
  logic [CONTEXTS-1:0] mismatch_q;
  logic [CONTEXTS-1:0] read_error_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] stored_valid_q;
  logic [CONTEXTS-1:0][FlagsW-1:0] stored_flags_q;
  logic [CONTEXTS-1:0][BufferCountW-1:0] buffered_q;

  // Read side
  logic [CONTEXT_INDEX_W-1:0] lines_head;
  logic lines_empty;
  logic lines_pop;
  logic lines_push;
  logic [AXI_DATA_W-1:0] buffer_rdata;
  logic angle_sequence;
  logic reader_busy;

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
  logic beat_header;
  logic beat_skip;
  logic beat_uses_sums;
  logic beat_room_q;
  logic launch;
  logic launch_last;
  logic [OutputCountW-1:0] output_used_q;
  logic [OutputCountW-1:0] output_used_next;
  logic output_space;
  logic output_full;
  logic output_empty;
  logic stage_valid_q;
  logic stage_sums_q;
  logic stage_header_q;
  logic stage_accumulate_q;
  logic stage_last_q;
  logic [CONTEXT_INDEX_W-1:0] stage_ctx_q;
  logic [AXI_DATA_W-1:0] stage_data_q;
  logic [Halfwords-1:0] stage_padding_q;
  logic beat_line_last;
  logic [HalfwordIndexW-1:0] line_last_fill;
  logic [Halfwords-1:0] line_padding;
  logic [AXI_DATA_W-1:0] sum_beat;
  logic [Halfwords-1:0] halfword_saturated;
  logic [AXI_DATA_W-1:0] header_beat;
  logic [AXI_DATA_W-1:0] result_beat;
  ubf_wr_data_t output_in;
  logic [BeatCountW-1:0] own_valid;
  logic [BeatCountW-1:0] merged_valid;
  logic [FlagsW-1:0] merged_flags;

  // ---------------------------------------------------------------------------
  // Line table
  // ---------------------------------------------------------------------------

  // Responses pass straight through, and a header's response ends its line
  assign wr_resp_valid_o = wr_resp_valid_i;
  assign wr_resp_o = wr_resp_i;
  assign response_tag = tag_t'(wr_resp_i.tag);

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      context_opens[ctx] = line_open_i.valid && line_open_i.ctx == CONTEXT_INDEX_W'(ctx);
      context_releases[ctx] = wr_resp_valid_i && response_tag.header &&
          response_tag.ctx == CONTEXT_INDEX_W'(ctx);
      context_ends[ctx] = line_end_i.valid && line_end_i.ctx == CONTEXT_INDEX_W'(ctx);
      same_slot[ctx] = open_q[ctx] && !context_releases[ctx] &&
          line_ctx_i[ctx].line_slot == line_ctx_i[line_open_i.ctx].line_slot;
      header_failures[ctx] = context_releases[ctx] && wr_resp_i.error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      ended_q <= '0;
      hazard_q <= '0;
      latest_q <= '0;
      predecessor_q <= '0;
      predecessor_failed_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        // Earlier lines with the same slot, each cleared by its header response
        for (int other = 0; other < CONTEXTS; other++) begin
          if (context_releases[other]) hazard_q[ctx][other] <= 1'b0;
          if (context_releases[other]) predecessor_q[ctx][other] <= 1'b0;
        end

        // The line just before this one on the slot, while it is in flight.
        // Our lookup reads or overwrites that line's entry, so a failed
        // header of that line must reach us here rather than through the record.
        if ((predecessor_q[ctx] & header_failures) != '0) predecessor_failed_q[ctx] <= 1'b1;
        if (context_opens[ctx] || context_releases[ctx]) latest_q[ctx] <= 1'b0;
        if (line_open_i.valid && same_slot[ctx]) latest_q[ctx] <= 1'b0;

        if (context_opens[ctx]) begin
          hazard_q[ctx] <= same_slot & ~(CONTEXTS'(1) << ctx);
          predecessor_q[ctx] <= same_slot & latest_q & ~(CONTEXTS'(1) << ctx);
          predecessor_failed_q[ctx] <= 1'b0;
          latest_q[ctx] <= 1'b1;
          open_q[ctx] <= 1'b1;
          ended_q[ctx] <= 1'b0;
        end
        if (context_ends[ctx]) ended_q[ctx] <= 1'b1;
        if (context_releases[ctx]) open_q[ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (line_open_i.valid) begin
      address_q[line_open_i.ctx] <= line_open_i.address;
      beats_q[line_open_i.ctx]   <= line_open_i.beats;
    end
  end

  // The settings of a context stay put from its acceptance to its release,
  // long before and after its line is at the engine, so the per-line Doppler
  // decisions are taken from registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered_q <= '0;
      history_terms_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        filtered_q[ctx] <= line_filtered(line_ctx_i[ctx]);
        history_terms_q[ctx] <= line_filtered(
            line_ctx_i[ctx]
        ) ? 2'(line_ctx_i[ctx].settings.wall_taps - 1'b1) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot record
  // ---------------------------------------------------------------------------

  // A failed header of the slot's newest line empties the slot's entry. Once
  // a later line of the slot has opened, its lookup writes its own entry,
  // which must survive, and the failure reaches it through its predecessor
  // bit instead.
  assign clear_push = |(header_failures & latest_q);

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
      .clear_slot_i   (line_ctx_i[response_tag.ctx].line_slot),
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
      .ended_i             (ended_q),
      .hazard_i            (hazard_q),
      .address_i           (address_q),
      .beats_i             (beats_q),
      .predecessor_failed_i(predecessor_failed_q),
      .record_pending_i    (record_pending),
      .record_continues_i  (record_continues),
      .sums_read_i         (launch && beat_uses_sums),
      .sums_ctx_i          (order_head.ctx),
      .lines_pop_i         (lines_pop),
      .lines_head_o        (lines_head),
      .lines_empty_o       (lines_empty),
      .lines_push_o        (lines_push),
      .buffer_rdata_o      (buffer_rdata),
      .buffered_o          (buffered_q),
      .continues_o         (continues_q),
      .mismatch_o          (mismatch_q),
      .read_error_o        (read_error_q),
      .stored_valid_o      (stored_valid_q),
      .stored_flags_o      (stored_flags_q),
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

  // The writer sees a registered ready. We count the entries of both queues
  // and raise it for the next cycle only while both will have a free place.
  assign commands_held_next = commands_held_q + CommandCountW'(command_push) -
      CommandCountW'(command_pop);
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
          32'(orders_held_next) < OrderDepth;
    end
  end

  assign wr_cmd_ready_o = command_room_q;

  ubf_flop_fifo #(
      .Depth (CommandDepth),
      .data_t(ubf_wr_cmd_t)
  ) u_command_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (command_push),
      .data_i (wr_cmd_i),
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

  // An accumulating burst first drops the leftover sums of earlier lines, and
  // a header drops those of its own line, one line per cycle. This needs only
  // the burst at the head of the order queue, so it goes ahead of the beats.
  assign beat_accumulate = line_ctx_i[order_head.ctx].accumulate;
  assign beat_header = order_head.header;
  assign beat_skip = !order_empty && beat_accumulate && !lines_empty &&
      (beat_header ? lines_head == order_head.ctx : lines_head != order_head.ctx);
  assign beat_uses_sums = beat_accumulate && !beat_header && buffered_q[order_head.ctx] != '0;
  assign lines_pop = beat_skip;

  // A beat takes its output entry when it is launched. The ready towards the
  // writer is a register, raised for the next cycle only when the burst at
  // the head stays there and so does the buffer line, because either change
  // could call for a skip. The bubble after every burst is the price of
  // keeping the writer's beat buffer pop off the engine's logic.
  assign output_space = (32'(output_used_q) < OutputDepth);
  assign output_used_next = output_used_q + OutputCountW'(launch) -
      OutputCountW'(wr_data_valid_o && wr_data_ready_i);
  assign launch = beat_room_q && wr_data_valid_i;
  assign launch_last = beat_header || beat_index_q == order_head.beats - 1'b1;
  assign order_pop = launch && launch_last;
  assign wr_data_ready_o = beat_room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_room_q <= 1'b0;
    end else begin
      beat_room_q <= !order_empty && !order_pop && !beat_skip && !(lines_push && lines_empty) &&
          32'(output_used_next) < OutputDepth;
    end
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

  // Halfwords of the line's last beat that lie past its length. We count the
  // depths as the writer does, but only modulo the eight halfwords of a beat.
  always_comb begin
    logic rf_mode;
    logic [DECIM_W-1:0] decimation;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W:0] rounded_count;
    logic [HalfwordIndexW-1:0] depths;
    rf_mode = line_ctx_i[order_head.ctx].settings.rf_mode;
    decimation = line_ctx_i[order_head.ctx].settings.decimation;
    count = line_ctx_i[order_head.ctx].sample_count;
    rounded_count = {1'b0, count} + ((COUNT_W + 1)'(1) << decimation) - 1'b1;
    depths = rf_mode ? HalfwordIndexW'(count) : HalfwordIndexW'(rounded_count >> decimation);
    if (rf_mode) line_last_fill = depths * HalfwordIndexW'(HalfwordsPerDepthRf);
    else line_last_fill = depths * HalfwordIndexW'(HalfwordsPerDepthIq);
    for (int halfword = 0; halfword < Halfwords; halfword++) begin
      line_padding[halfword] = line_last_fill != '0 && HalfwordIndexW'(halfword) >= line_last_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      stage_data_q <= wr_data_i.data;
      stage_padding_q <= beat_line_last ? line_padding : '0;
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

  assign output_in.data = result_beat;
  assign output_in.last = stage_last_q;

  ubf_flop_fifo #(
      .Depth (OutputDepth),
      .data_t(ubf_wr_data_t)
  ) u_output_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (stage_valid_q),
      .data_i (output_in),
      .pop_i  (wr_data_valid_o && wr_data_ready_i),
      .data_o (wr_data_o),
      .empty_o(output_empty),
      .full_o (output_full)
  );

  assign wr_data_valid_o = !output_empty;

  // ---------------------------------------------------------------------------
  // Events and status
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_o <= '0;
    end else begin
      events_o <= '0;
      events_o.angle_sequence <= angle_sequence;
    end
  end

  assign busy_o = record_busy || |open_q || reader_busy || rd_data_valid_i || !command_empty ||
      !order_empty || stage_valid_q || !output_empty;

`ifndef SYNTHESIS
  // Handshakes towards the AXI master and from the writer
  command_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid_o && !wr_cmd_ready_i |=> wr_cmd_valid_o && $stable(
      wr_cmd_o
  ));

  data_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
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

  output_never_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q |-> !output_full);

  // The registered readies
  command_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      command_push |-> !command_full && !order_full);

  commands_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commands_held_q == '0) == command_empty && (orders_held_q == '0) == order_empty);

  launch_allowed :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch |-> !order_empty && output_space && !beat_skip);

  open_on_free_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_open_i.valid |-> !open_q[line_open_i.ctx]);

  // Record
  one_latest_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) line_open_i.valid |-> $onehot0(
      same_slot & latest_q
  ));

  header_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid_o && command_head_tag.header |-> !record_pending[command_head_tag.ctx]);

  release_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_resp_valid_i && response_tag.header |-> !record_pending[response_tag.ctx]);
`endif

endmodule
