// Output writer. It packs each line into beats in the output FIFO and writes
// them as INCR bursts of up to 16 beats that never cross a 4 KB boundary. The
// line's header waits aside until every data burst of the line has its
// response, so it carries the final status, while the next line's bursts
// carry on behind it. The header's own response releases the line context.
// Bursts of an accumulating line wait for their partial sums in the
// compounding engine, and its header for the last of the line's reads. A
// capture line takes its beats from the capture reader, one granted block of
// FIFO room at a time, and goes out in bursts of up to Cfg.capture_burst_beats.
module ubf_output_writer
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE
) (
    input  logic                                                         clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  ubf_out_sample_t                                              sample_i,
    input  ubf_line_ctx_t        [       CONTEXTS-1:0]                   line_ctx_i,
    output logic                                                         ctx_release_o,
    output logic                 [CONTEXT_INDEX_W-1:0]                   ctx_release_index_o,
    output ubf_line_open_t                                               line_open_o,
    output ubf_line_end_t                                                line_end_o,
    input  logic                 [       CONTEXTS-1:0][LINE_BEATS_W-1:0] sums_ready_i,
    input  logic                 [       CONTEXTS-1:0]                   sums_done_i,
    // Raw channel capture
    input  ubf_capture_request_t                                         capture_request_i,
    output logic                                                         capture_grant_o,
    input  logic                                                         capture_beat_valid_i,
    input  logic                 [     AXI_DATA_W-1:0]                   capture_beat_i,
    input  ubf_capture_end_t                                             capture_end_i,
    // A line past its last step has samples on their way to the writer
    input  logic                                                         line_in_flight_i,
    output logic                                                         wr_cmd_valid_o,
    input  logic                                                         wr_cmd_ready_i,
    output ubf_wr_cmd_t                                                  wr_cmd_o,
    output logic                                                         wr_data_valid_o,
    input  logic                                                         wr_data_ready_i,
    output ubf_wr_data_t                                                 wr_data_o,
    input  logic                                                         wr_resp_valid_i,
    input  ubf_wr_resp_t                                                 wr_resp_i,
    output ubf_events_t                                                  events_o,
    output logic                                                         busy_o
);

  localparam int unsigned FifoBeats = Cfg.fifo_beats;
  localparam int unsigned ClaimW = $clog2(FifoBeats + 1);
  localparam int unsigned BlockBeats = capture_block_beats(Cfg);
  localparam int unsigned BeatCountW = 16;
  localparam int unsigned BurstBeatsW = 9;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned CaptureBurstBeats = Cfg.capture_burst_beats;
  localparam int unsigned OpenBurstsW = 6;
  localparam int unsigned CommandDepth = 2;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned BufferDepth = 4;
  localparam int unsigned BufferCountW = $clog2(BufferDepth + 1);
  localparam int unsigned HalfwordsPerDepthRf = Cfg.beams;
  localparam int unsigned HalfwordsPerDepthIq = 2 * Cfg.beams;
  localparam int unsigned HalfwordCountW = COUNT_W + 5;
  localparam int unsigned SlotSplit = LINE_SLOT_W / 2;
  // Longest data burst of a line that reads one, two and three blocks
  localparam int unsigned LineBurstBeats1 = read_line_burst_beats(Cfg, 1);
  localparam int unsigned LineBurstBeats2 = read_line_burst_beats(Cfg, 2);
  localparam int unsigned LineBurstBeats3 = read_line_burst_beats(Cfg, 3);

  typedef struct packed {
    logic [2:0]                 reserved;
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [FIRING_INDEX_W-1:0]  firing_index;
  } write_tag_t;

  typedef struct packed {
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [BurstBeatsW-1:0]     beats;
  } order_t;

  // Packer outputs
  logic start_valid;
  logic [CONTEXT_INDEX_W-1:0] start_ctx;
  logic beat_valid;
  logic [CONTEXT_INDEX_W-1:0] beat_ctx;
  logic beat_last;
  logic beat_window_error;
  logic [AXI_DATA_W-1:0] beat_data;

  // Line opens, from the packer or a capture
  logic open_valid;
  logic [CONTEXT_INDEX_W-1:0] open_ctx;

  // Capture lines
  logic capture_grant;
  logic capture_opens;
  logic grant_q;
  logic grant_opens_q;
  logic [CONTEXT_INDEX_W-1:0] grant_ctx_q;
  logic capture_write_q;
  logic [CONTEXT_INDEX_W-1:0] capture_ctx_q;
  logic [CONTEXTS-1:0] unfinished;
  logic [CONTEXTS-1:0] order_free_q;
  logic room_free_q;
  logic [ClaimW-1:0] claimed_q;
  logic [ClaimW-1:0] claimed_next;
  logic capture_end_open;
  logic capture_end_pends;
  logic end_pending_q;
  logic [CONTEXT_INDEX_W-1:0] end_pending_ctx_q;
  logic end_pending_overflow_q;
  logic end_pending_opens;

  // Line table, one entry per context
  logic [CONTEXTS-1:0] active_q;
  logic [CONTEXTS-1:0] ended_q;
  logic [CONTEXTS-1:0] overflow_q;
  logic [CONTEXTS-1:0] window_error_q;
  logic [CONTEXTS-1:0] write_error_q;
  logic [CONTEXTS-1:0] address_ready_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] valid_beats_q;
  logic [CONTEXTS-1:0][ClaimW-1:0] pending_beats_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] expected_beats_q;
  logic [CONTEXTS-1:0][OpenBurstsW-1:0] open_bursts_q;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] line_address_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] sent_beats_q;
  logic [CONTEXTS-1:0] context_starts;
  logic [CONTEXTS-1:0] context_counts;
  logic [CONTEXTS-1:0] context_ends;
  logic [CONTEXTS-1:0] context_capture_overflows;
  logic [CONTEXTS-1:0] context_accepts;
  logic [CONTEXTS-1:0] context_drops;
  logic [CONTEXTS-1:0] context_issues;
  logic [CONTEXTS-1:0][BurstBeatsW:0] context_delta;
  logic [CONTEXTS-1:0] context_responses;
  logic [CONTEXTS-1:0] context_located;
  logic [CONTEXTS-1:0] context_releases;

  // Line address pipeline
  logic address_a_valid_q;
  logic [CONTEXT_INDEX_W-1:0] address_a_ctx_q;
  logic [AXI_ADDR_W-1:0] address_a_base_q;
  logic [AXI_ADDR_W-1:0] address_a_stride_q;
  logic [LINE_SLOT_W-1:0] address_a_slot_q;
  logic address_a_rf_q;
  logic [DECIM_W-1:0] address_a_decimation_q;
  logic [COUNT_W-1:0] address_a_count_q;
  logic address_b_valid_q;
  logic [CONTEXT_INDEX_W-1:0] address_b_ctx_q;
  logic [AXI_ADDR_W-1:0] address_b_base_q;
  logic [AXI_ADDR_W-1:0] address_b_low_q;
  logic [AXI_ADDR_W-1:0] address_b_high_q;
  logic address_b_rf_q;
  logic [COUNT_W-1:0] address_b_depths_q;
  logic [COUNT_W:0] rounded_count;
  logic [SlotSplit-1:0] slot_low;
  logic [LINE_SLOT_W-SlotSplit-1:0] slot_high;
  logic [HalfwordCountW-1:0] rf_halfwords;
  logic [HalfwordCountW-1:0] iq_halfwords;
  logic [HalfwordCountW-1:0] line_halfwords;
  logic [BeatCountW-1:0] line_beats;

  // FIFO
  logic packer_write;
  logic [CONTEXT_INDEX_W-1:0] write_ctx;
  logic fifo_write;
  logic fifo_read;
  logic fifo_full;
  logic fifo_empty;
  logic [AXI_DATA_W-1:0] fifo_rdata;
  logic beat_line_overflowed;
  logic beat_dropped;

  // Burst former and header queue
  logic line_queue_push;
  logic line_queue_pop;
  logic line_queue_empty;
  logic line_queue_full;
  logic [CONTEXT_INDEX_W-1:0] head_ctx;
  logic head_loaded_q;
  logic [AXI_ADDR_W-1:0] burst_address_q;
  logic [8:0] boundary_beats;
  logic [BurstBeatsW-1:0] burst_cap;
  logic [BurstBeatsW-1:0] burst_cap_q;
  logic [1:0] settle_q;
  logic settled;
  logic address_step_q;
  logic [BurstBeatsW-1:0] issued_beats_q;
  logic [CONTEXTS-1:0] issued_q;
  logic [ClaimW-1:0] head_pending;
  logic full_burst;
  logic [BurstBeatsW-1:0] burst_beats;
  logic [BeatCountW:0] sums_room;
  logic [CONTEXTS-1:0] line_reads_q;
  logic sums_cover_q;
  logic header_sums_done;
  logic head_load;
  logic data_issue;
  logic head_finish;
  logic header_queue_pop;
  logic header_queue_empty;
  logic header_queue_full;
  logic [CONTEXT_INDEX_W-1:0] header_ctx;
  logic header_issue;
  logic command_space;
  logic command_full;
  logic command_empty;
  ubf_wr_cmd_t command;
  write_tag_t command_tag;
  order_t order_in;

  // Beat sender
  logic order_full;
  logic order_empty;
  order_t order_head;
  logic [BurstBeatsW-1:0] beat_index_q;
  logic buffer_space;
  logic send;
  logic send_last;
  logic read_valid_q;
  logic read_header_q;
  logic read_last_q;
  logic [CONTEXT_INDEX_W-1:0] read_ctx_q;
  logic buffer_empty;
  logic buffer_full;
  logic [BufferCountW-1:0] buffer_used_q;
  ubf_wr_data_t buffer_in;
  logic [AXI_DATA_W-1:0] header_beat;
  logic [CAPTURE_BEATS_W-1:0] capture_valid_beats;

  // Responses. The firing index in the tag is only for the AXI master's error
  // capture, so part of the tag is unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  write_tag_t response_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic data_response;
  logic header_response;

  // ---------------------------------------------------------------------------
  // Packing
  // ---------------------------------------------------------------------------

  ubf_output_packer #(
      .Cfg(Cfg)
  ) u_packer (
      .clk                (clk),
      .rst_n              (rst_n),
      .sample_i           (sample_i),
      .line_ctx_i         (line_ctx_i),
      .capture_beat_i     (capture_beat_i),
      .start_valid_o      (start_valid),
      .start_ctx_o        (start_ctx),
      .beat_valid_o       (beat_valid),
      .beat_ctx_o         (beat_ctx),
      .beat_last_o        (beat_last),
      .beat_window_error_o(beat_window_error),
      .beat_data_o        (beat_data)
  );

  // ---------------------------------------------------------------------------
  // Line address and expected length
  // ---------------------------------------------------------------------------

  // The slot times stride product is split into two 32 x 5 partial products,
  // so no stage holds a 32 x 10 multiplier. The line address adds both of them
  // to the base in the stage after, as one three-operand add.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_a_valid_q <= 1'b0;
      address_b_valid_q <= 1'b0;
    end else begin
      address_a_valid_q <= open_valid;
      address_b_valid_q <= address_a_valid_q;
    end
  end

  // A capture line's expected beats are not used, so it takes the count of
  // its settings like any line
  always_ff @(posedge clk) begin
    if (open_valid) begin
      address_a_ctx_q <= open_ctx;
      address_a_base_q <= {line_ctx_i[open_ctx].settings.output_base[AXI_ADDR_W-1:4], 4'b0};
      address_a_stride_q <= {line_ctx_i[open_ctx].settings.output_stride[AXI_ADDR_W-1:4], 4'b0};
      address_a_slot_q <= line_ctx_i[open_ctx].line_slot;
      address_a_rf_q <= line_ctx_i[open_ctx].settings.rf_mode;
      address_a_decimation_q <= line_ctx_i[open_ctx].settings.decimation;
      address_a_count_q <= line_ctx_i[open_ctx].sample_count;
    end
    if (address_a_valid_q) begin
      address_b_ctx_q <= address_a_ctx_q;
      address_b_base_q <= address_a_base_q;
      address_b_low_q <= AXI_ADDR_W'(address_a_stride_q * slot_low);
      address_b_high_q <= AXI_ADDR_W'(address_a_stride_q * slot_high);
      address_b_rf_q <= address_a_rf_q;
      address_b_depths_q <= address_a_rf_q ? address_a_count_q
                                           : COUNT_W'(rounded_count >> address_a_decimation_q);
    end
  end

  // An IQ line keeps steps 0, D, 2D and so on, ceil(N / D) depths in all
  assign rounded_count = {1'b0, address_a_count_q} + ((COUNT_W + 1)'(1) << address_a_decimation_q) -
      1'b1;

  assign slot_low = address_a_slot_q[SlotSplit-1:0];
  assign slot_high = address_a_slot_q[LINE_SLOT_W-1:SlotSplit];
  assign rf_halfwords = HalfwordCountW'(address_b_depths_q * HalfwordsPerDepthRf);
  assign iq_halfwords = HalfwordCountW'(address_b_depths_q * HalfwordsPerDepthIq);
  assign line_halfwords = address_b_rf_q ? rf_halfwords : iq_halfwords;
  assign line_beats = BeatCountW'((line_halfwords + HalfwordCountW'(7)) >> 3);

  // ---------------------------------------------------------------------------
  // Output FIFO
  // ---------------------------------------------------------------------------

  // Once a beat of a line has been dropped, the rest of that line goes too, so
  // the beats in memory are always a whole prefix of the line. Capture beats
  // pass the packer's beat register a cycle after they arrive. Their room is
  // reserved by the grant, so they are never refused.
  assign beat_line_overflowed = overflow_q[beat_ctx] && !(start_valid && start_ctx == beat_ctx);
  assign beat_dropped = beat_valid && (fifo_full || beat_line_overflowed);
  assign packer_write = beat_valid && !beat_dropped;
  assign fifo_write = packer_write || capture_write_q;
  assign write_ctx = capture_write_q ? capture_ctx_q : beat_ctx;

  ubf_output_fifo #(
      .Depth(FifoBeats),
      .Width(AXI_DATA_W)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .write_i(fifo_write),
      .wdata_i(beat_data),
      .read_i (fifo_read),
      .rdata_o(fifo_rdata),
      .full_o (fifo_full),
      .empty_o(fifo_empty)
  );

  // ---------------------------------------------------------------------------
  // Capture grants
  // ---------------------------------------------------------------------------

  // A block is granted when the FIFO has room for it beyond the beats already
  // written or granted, and when every earlier line has its last beat in the
  // FIFO. Both conditions are registered one cycle ahead from the next state,
  // so only the reader's request meets them in the decision cycle. The grant
  // leaves from grant_q a cycle later, and the claim, the block count and a
  // first grant's line open all take it from there. The reader still holds
  // the request while grant_q is high, so no block is decided in that cycle,
  // which also covers the one cycle in which room_free_q lags the claim.
  assign capture_grant = capture_request_i.valid && !grant_q &&
      order_free_q[capture_request_i.ctx] && room_free_q && !end_pending_q;
  assign capture_grant_o = grant_q;
  assign capture_opens = capture_grant && !active_q[capture_request_i.ctx] && !grant_opens_q;

  // A capture that ends without a block opens and ends at once, in its turn
  assign capture_end_open = capture_end_i.valid && active_q[capture_end_i.ctx];
  assign capture_end_pends = capture_end_i.valid && !active_q[capture_end_i.ctx];
  assign end_pending_opens = end_pending_q && order_free_q[end_pending_ctx_q];

  assign open_valid = start_valid || grant_opens_q || end_pending_opens;

  always_comb begin
    open_ctx = start_ctx;
    if (end_pending_opens) open_ctx = end_pending_ctx_q;
    if (grant_opens_q) open_ctx = grant_ctx_q;
  end

  assign claimed_next = claimed_q + ClaimW'(packer_write) - ClaimW'(fifo_read) +
      (grant_q ? ClaimW'(BlockBeats) : '0);

  // Lines still short of their last beat, lines opening counted in
  always_comb begin
    unfinished = active_q & ~ended_q;
    if (open_valid) unfinished[open_ctx] = 1'b1;
    if (capture_opens) unfinished[capture_request_i.ctx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
      grant_opens_q <= 1'b0;
      grant_ctx_q <= '0;
      capture_write_q <= 1'b0;
      capture_ctx_q <= '0;
      order_free_q <= '0;
      room_free_q <= 1'b0;
      claimed_q <= '0;
      end_pending_q <= 1'b0;
      end_pending_ctx_q <= '0;
      end_pending_overflow_q <= 1'b0;
    end else begin
      grant_q <= capture_grant;
      grant_opens_q <= capture_opens;
      if (capture_grant) grant_ctx_q <= capture_request_i.ctx;
      capture_write_q <= capture_beat_valid_i;
      if (grant_opens_q) capture_ctx_q <= grant_ctx_q;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        order_free_q[ctx] <= !line_in_flight_i && (unfinished & ~(CONTEXTS'(1) << ctx)) == '0;
      end
      room_free_q <= 32'(claimed_next) + BlockBeats <= FifoBeats;
      claimed_q   <= claimed_next;
      if (capture_end_pends) begin
        end_pending_q <= 1'b1;
        end_pending_ctx_q <= capture_end_i.ctx;
        end_pending_overflow_q <= capture_end_i.overflow;
      end else if (end_pending_opens) begin
        end_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line table
  // ---------------------------------------------------------------------------

  assign response_tag = write_tag_t'(wr_resp_i.tag);
  assign data_response = wr_resp_valid_i && !response_tag.header;
  assign header_response = wr_resp_valid_i && response_tag.header;

  // Per-context strobes. A capture line counts its blocks where a beamformed
  // line counts its beats, and the header multiplies them out.
  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      context_starts[ctx] = open_valid && open_ctx == CONTEXT_INDEX_W'(ctx);
      context_counts[ctx] = (packer_write && beat_ctx == CONTEXT_INDEX_W'(ctx)) ||
          (grant_q && grant_ctx_q == CONTEXT_INDEX_W'(ctx));
      context_ends[ctx] = (capture_end_open && capture_end_i.ctx == CONTEXT_INDEX_W'(ctx)) ||
          (end_pending_opens && end_pending_ctx_q == CONTEXT_INDEX_W'(ctx));
      context_capture_overflows[ctx] =
          (capture_end_open && capture_end_i.overflow && capture_end_i.ctx == CONTEXT_INDEX_W'(ctx)) ||
          (end_pending_opens && end_pending_overflow_q &&
           end_pending_ctx_q == CONTEXT_INDEX_W'(ctx));
      context_accepts[ctx] = fifo_write && write_ctx == CONTEXT_INDEX_W'(ctx);
      context_drops[ctx] = beat_dropped && beat_ctx == CONTEXT_INDEX_W'(ctx);
      context_issues[ctx] = data_issue && head_ctx == CONTEXT_INDEX_W'(ctx);
      context_delta[ctx] = (BurstBeatsW + 1)'(context_accepts[ctx]) -
          (issued_q[ctx] ? (BurstBeatsW + 1)'(issued_beats_q) : '0);
      context_responses[ctx] = data_response && response_tag.ctx == CONTEXT_INDEX_W'(ctx);
      context_located[ctx] = address_b_valid_q && address_b_ctx_q == CONTEXT_INDEX_W'(ctx);
      context_releases[ctx] = header_response && response_tag.ctx == CONTEXT_INDEX_W'(ctx);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      ended_q <= '0;
      overflow_q <= '0;
      window_error_q <= '0;
      write_error_q <= '0;
      address_ready_q <= '0;
      valid_beats_q <= '0;
      pending_beats_q <= '0;
      sent_beats_q <= '0;
      open_bursts_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        // Line start
        if (context_starts[ctx]) begin
          active_q[ctx] <= 1'b1;
          ended_q[ctx] <= 1'b0;
          window_error_q[ctx] <= 1'b0;
          write_error_q[ctx] <= 1'b0;
          address_ready_q[ctx] <= 1'b0;
        end

        // Beats in
        overflow_q[ctx] <= (!context_starts[ctx] && overflow_q[ctx]) || context_drops[ctx] ||
            context_capture_overflows[ctx];
        valid_beats_q[ctx] <= (context_starts[ctx] ? '0 : valid_beats_q[ctx]) +
            BeatCountW'(context_counts[ctx]);
        if (beat_valid && beat_ctx == CONTEXT_INDEX_W'(ctx) && beat_last) begin
          ended_q[ctx] <= 1'b1;
          window_error_q[ctx] <= beat_window_error;
        end
        if (context_ends[ctx]) ended_q[ctx] <= 1'b1;

        // Bursts out. The pending, open and sent counts take an issued burst
        // one cycle late from the issue registers. A line's pending beats are
        // in the FIFO, so they fit the FIFO's count width, and its open count
        // is read only once it has left the line queue. Only accumulating
        // lines read the sent count, and their bursts have at most 16 beats.
        pending_beats_q[ctx] <= (context_starts[ctx] ? '0 : pending_beats_q[ctx]) + ClaimW'($signed(
            context_delta[ctx]
        ));
        open_bursts_q[ctx] <= open_bursts_q[ctx] + OpenBurstsW'(issued_q[ctx]) -
            OpenBurstsW'(context_responses[ctx]);
        sent_beats_q[ctx] <= (context_starts[ctx] ? '0 : sent_beats_q[ctx]) +
            (issued_q[ctx] ? BeatCountW'(issued_beats_q[4:0]) : '0);
        if (context_responses[ctx] && wr_resp_i.error) write_error_q[ctx] <= 1'b1;

        // Address known
        if (context_located[ctx]) address_ready_q[ctx] <= 1'b1;

        // Header written
        if (context_releases[ctx]) active_q[ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (address_b_valid_q) begin
      line_address_q[address_b_ctx_q] <= address_b_base_q + address_b_low_q +
          (address_b_high_q << SlotSplit);
      expected_beats_q[address_b_ctx_q] <= line_beats;
    end
  end

  // Announced to the compounding engine one cycle later, from the line table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_open_o <= '0;
    end else begin
      line_open_o.valid <= address_b_valid_q;
      if (address_b_valid_q) begin
        line_open_o.ctx <= address_b_ctx_q;
        line_open_o.address <= address_b_base_q + address_b_low_q + (address_b_high_q << SlotSplit);
        line_open_o.beats <= line_beats;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Burst former
  // ---------------------------------------------------------------------------

  assign line_queue_push = open_valid;

  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [CONTEXT_INDEX_W-1:0])
  ) u_line_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (line_queue_push),
      .data_i (open_ctx),
      .pop_i  (line_queue_pop),
      .data_o (head_ctx),
      .empty_o(line_queue_empty),
      .full_o (line_queue_full)
  );

  // The next address and its 4 KB room each get a cycle of their own, so the
  // burst former rests for two cycles after every burst and every line load.
  // One burst per three cycles is still far above the input rate.
  assign boundary_beats = 9'd256 - {1'b0, burst_address_q[11:4]};

  always_comb begin
    burst_cap = line_ctx_i[head_ctx].capture ? BurstBeatsW'(CaptureBurstBeats)
                                             : BurstBeatsW'(MaxBurstBeats);
    if (boundary_beats < 9'(burst_cap)) burst_cap = BurstBeatsW'(boundary_beats);

    // A line that reads shares the compounding engine's read buffer with the
    // groups of its reads, as the package's read_line_burst_beats sets out.
    // An accumulating line reads one block and a filtered member T - 1. In a
    // buffer of at least 31 beats a block this leaves every burst at 16, and
    // the condition is a constant, so the shipped builds elaborate as without it.
    if (LineBurstBeats3 < MaxBurstBeats && line_reads(line_ctx_i[head_ctx])) begin
      if (line_ctx_i[head_ctx].accumulate) begin
        if (32'(burst_cap) > LineBurstBeats1) burst_cap = BurstBeatsW'(LineBurstBeats1);
      end else begin
        case (line_ctx_i[head_ctx].settings.wall_taps)
          WALL_TAPS_W'(3): begin
            if (32'(burst_cap) > LineBurstBeats2) burst_cap = BurstBeatsW'(LineBurstBeats2);
          end
          WALL_TAPS_W'(4): begin
            if (32'(burst_cap) > LineBurstBeats3) burst_cap = BurstBeatsW'(LineBurstBeats3);
          end
          default: begin
            if (32'(burst_cap) > LineBurstBeats1) burst_cap = BurstBeatsW'(LineBurstBeats1);
          end
        endcase
      end
    end
  end
  // An issued burst leaves the pending count one cycle late, from the issue
  // registers, to keep the burst decision out of the count's adder. The rest
  // cycles after the burst hide the stale count from the next decision.
  assign head_pending = pending_beats_q[head_ctx];
  assign full_burst = (head_pending >= ClaimW'(burst_cap_q));
  assign burst_beats = full_burst ? burst_cap_q : BurstBeatsW'(head_pending);
  assign settled = (settle_q == '0);

  // Partial sums in the read buffer ahead of the bursts issued so far,
  // compared with the largest burst the former can cut next. The sums only
  // grow, so a value one cycle old is safe, and the two rest cycles after
  // each burst and line load cover its refresh. The last burst of a line can
  // wait for the line's last read, which sets every count to all ones.
  assign sums_room = {1'b0, sums_ready_i[head_ctx]} - {1'b0, sent_beats_q[head_ctx]};

  // Accumulating lines and filtered Doppler members wait for their reads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_reads_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) line_reads_q[ctx] <= line_reads(line_ctx_i[ctx]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sums_cover_q <= 1'b0;
    else
      sums_cover_q <= !line_reads_q[head_ctx] ||
        (!sums_room[BeatCountW] && sums_room[BeatCountW-1:0] >= BeatCountW'(burst_cap));
  end

  assign command_space = !command_full && !order_full;
  assign head_load = settled && !line_queue_empty && !head_loaded_q && address_ready_q[head_ctx];
  assign data_issue = settled && !line_queue_empty && head_loaded_q && command_space &&
      !header_issue && (full_burst || (ended_q[head_ctx] && head_pending != '0)) && sums_cover_q;
  assign head_finish = settled && !line_queue_empty && head_loaded_q && ended_q[head_ctx] &&
      head_pending == '0;
  assign line_queue_pop = head_finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_loaded_q <= 1'b0;
      burst_address_q <= '0;
      burst_cap_q <= '0;
      settle_q <= '0;
      address_step_q <= 1'b0;
      issued_beats_q <= '0;
      issued_q <= '0;
    end else begin
      burst_cap_q <= burst_cap;
      address_step_q <= data_issue;
      issued_q <= context_issues;
      if (data_issue) issued_beats_q <= burst_beats;

      if (head_load || data_issue) settle_q <= 2'd2;
      else if (!settled) settle_q <= settle_q - 1'b1;

      if (head_load) begin
        head_loaded_q   <= 1'b1;
        burst_address_q <= line_address_q[head_ctx] + AXI_ADDR_W'(AXI_BEAT_BYTES);
      end else if (head_finish) begin
        head_loaded_q <= 1'b0;
      end else if (address_step_q) begin
        burst_address_q <= burst_address_q + AXI_ADDR_W'({issued_beats_q, 4'b0});
      end
    end
  end

  // Headers wait here, in line order, for the responses of their data bursts
  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [CONTEXT_INDEX_W-1:0])
  ) u_header_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (head_finish),
      .data_i (head_ctx),
      .pop_i  (header_queue_pop),
      .data_o (header_ctx),
      .empty_o(header_queue_empty),
      .full_o (header_queue_full)
  );

  assign header_sums_done = !line_reads_q[header_ctx] || sums_done_i[header_ctx];
  assign header_issue = !header_queue_empty && open_bursts_q[header_ctx] == '0 &&
      header_sums_done && command_space;
  assign header_queue_pop = header_issue;

  // Command and beat order
  always_comb begin
    command_tag = '0;
    command_tag.header = header_issue;
    command_tag.ctx = header_issue ? header_ctx : head_ctx;
    command_tag.firing_index = line_ctx_i[command_tag.ctx].firing_index;
    command.addr = header_issue ? line_address_q[header_ctx] : burst_address_q;
    command.len = header_issue ? '0 : 8'(burst_beats - 1'b1);
    command.tag = WR_TAG_W'(command_tag);
    order_in.header = header_issue;
    order_in.ctx = command_tag.ctx;
    order_in.beats = header_issue ? BurstBeatsW'(1) : burst_beats;
  end

  ubf_flop_fifo #(
      .Depth (CommandDepth),
      .data_t(ubf_wr_cmd_t)
  ) u_command_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (header_issue || data_issue),
      .data_i (command),
      .pop_i  (wr_cmd_valid_o && wr_cmd_ready_i),
      .data_o (wr_cmd_o),
      .empty_o(command_empty),
      .full_o (command_full)
  );

  assign wr_cmd_valid_o = !command_empty;

  ubf_flop_fifo #(
      .Depth (OrderDepth),
      .data_t(order_t)
  ) u_order_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (header_issue || data_issue),
      .data_i (order_in),
      .pop_i  (send && send_last),
      .data_o (order_head),
      .empty_o(order_empty),
      .full_o (order_full)
  );

  // ---------------------------------------------------------------------------
  // Beat sender
  // ---------------------------------------------------------------------------

  // A beat takes its buffer entry when it is launched, one cycle before it
  // reaches the buffer, so the buffer never has to refuse the RAM's output.
  assign buffer_space = (32'(buffer_used_q) < BufferDepth);
  assign send = !order_empty && buffer_space;
  assign send_last = order_head.header || (beat_index_q == order_head.beats - 1'b1);
  assign fifo_read = send && !order_head.header;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q <= '0;
      buffer_used_q <= '0;
      read_valid_q <= 1'b0;
      read_header_q <= 1'b0;
      read_last_q <= 1'b0;
      read_ctx_q <= '0;
    end else begin
      if (send) beat_index_q <= send_last ? '0 : beat_index_q + 1'b1;
      buffer_used_q <= buffer_used_q + BufferCountW'(send) -
          BufferCountW'(wr_data_valid_o && wr_data_ready_i);
      read_valid_q <= send;
      if (send) begin
        read_header_q <= order_head.header;
        read_last_q <= send_last;
        read_ctx_q <= order_head.ctx;
      end
    end
  end

  // Header beat. A capture header holds a 20-bit valid count in word 0, its
  // frame in word 2 and its blocks and p in word 3, with CAPTURE set.
  assign capture_valid_beats = CAPTURE_BEATS_W'(valid_beats_q[read_ctx_q][CAPTURE_BLOCKS_W-1:0]) *
      CAPTURE_BEATS_W'(BlockBeats);

  always_comb begin
    header_beat = '0;
    header_beat[15:0] = valid_beats_q[read_ctx_q];
    header_beat[31:16] = line_ctx_i[read_ctx_q].frame;
    header_beat[41:32] = line_ctx_i[read_ctx_q].firing_index;
    header_beat[45:42] = line_ctx_i[read_ctx_q].angle;
    header_beat[46] = line_ctx_i[read_ctx_q].accumulate;
    header_beat[47] = line_ctx_i[read_ctx_q].frame_end;
    header_beat[57:48] = line_ctx_i[read_ctx_q].line_slot;
    header_beat[62] = line_ctx_i[read_ctx_q].doppler;
    header_beat[64] = overflow_q[read_ctx_q];
    header_beat[65] = write_error_q[read_ctx_q];
    header_beat[67] = window_error_q[read_ctx_q];
    header_beat[72] = line_ctx_i[read_ctx_q].settings.rf_mode;
    header_beat[74:73] = line_ctx_i[read_ctx_q].settings.decimation;
    header_beat[79:76] = 4'(Cfg.beams);
    header_beat[95:80] = expected_beats_q[read_ctx_q];
    header_beat[109:96] = line_ctx_i[read_ctx_q].start_depth;
    header_beat[126:112] = line_ctx_i[read_ctx_q].sample_count;
    if (line_ctx_i[read_ctx_q].capture) begin
      header_beat[31:0] = 32'(capture_valid_beats);
      header_beat[63] = 1'b1;
      header_beat[79:66] = '0;
      header_beat[95:80] = line_ctx_i[read_ctx_q].frame;
      header_beat[111:96] = {
        line_ctx_i[read_ctx_q].capture_position, valid_beats_q[read_ctx_q][CAPTURE_BLOCKS_W-1:0]
      };
    end
  end

  assign buffer_in.data = read_header_q ? header_beat : fifo_rdata;
  assign buffer_in.last = read_last_q;

  ubf_flop_fifo #(
      .Depth (BufferDepth),
      .data_t(ubf_wr_data_t)
  ) u_beat_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (read_valid_q),
      .data_i (buffer_in),
      .pop_i  (wr_data_valid_o && wr_data_ready_i),
      .data_o (wr_data_o),
      .empty_o(buffer_empty),
      .full_o (buffer_full)
  );

  assign wr_data_valid_o = !buffer_empty;

  // ---------------------------------------------------------------------------
  // Release and events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_release_o <= 1'b0;
      ctx_release_index_o <= '0;
      line_end_o <= '0;
      events_o <= '0;
    end else begin
      ctx_release_o <= header_response;
      line_end_o.valid <= head_finish;
      if (head_finish) line_end_o.ctx <= head_ctx;
      if (header_response) ctx_release_index_o <= response_tag.ctx;
      events_o <= '0;
      events_o.line_done <= header_response;
      events_o.overflow <= (beat_dropped && !beat_line_overflowed) ||
          (capture_end_i.valid && capture_end_i.overflow);
    end
  end

  assign busy_o = |active_q || start_valid || beat_valid || grant_opens_q || capture_write_q ||
      end_pending_q || address_a_valid_q || address_b_valid_q || !fifo_empty || !command_empty ||
      !order_empty || read_valid_q || !buffer_empty;

`ifndef SYNTHESIS
  stale_count_unused :
  assert property (@(posedge clk) disable iff (!rst_n) |issued_q |-> !settled);

  // Command and data handshakes
  command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid_o && !wr_cmd_ready_i |=> wr_cmd_valid_o && $stable(
      wr_cmd_o
  ));

  data_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ));

  burst_inside_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_issue |-> {1'b0, burst_address_q[11:4]} + 9'(burst_beats) <= 9'd256);

  burst_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) data_issue |-> burst_beats != '0);

  // Line table
  start_on_free_context :
  assert property (@(posedge clk) disable iff (!rst_n) open_valid |-> !active_q[open_ctx]);

  one_open_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(start_valid && (grant_opens_q || end_pending_opens)) && !(grant_opens_q && end_pending_opens));

  beat_on_open_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> (active_q[beat_ctx] && !ended_q[beat_ctx]) ||
                     (start_valid && start_ctx == beat_ctx));

  line_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_queue_push |-> !line_queue_full);

  header_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) head_finish |-> !header_queue_full);

  data_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_response |-> open_bursts_q[response_tag.ctx] != '0);

  header_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_response |-> active_q[response_tag.ctx]);

  open_bursts_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_issue |-> open_bursts_q[head_ctx] != '1);

  pending_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_issue |-> ClaimW'(burst_beats) <= head_pending);

  buffer_never_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_q |-> !buffer_full);

  // Capture lines
  capture_beat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) capture_write_q |-> !beat_valid);

  capture_beat_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) capture_write_q |-> !fifo_full);

  capture_beat_on_open_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_write_q |-> active_q[capture_ctx_q] && !ended_q[capture_ctx_q]);

  claims_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(claimed_q) <= FifoBeats);

  grant_on_capture_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_grant |-> line_ctx_i[capture_request_i.ctx].capture &&
      (grant_opens_q ? capture_request_i.ctx == grant_ctx_q :
       !active_q[capture_request_i.ctx] ||
       (capture_request_i.ctx == capture_ctx_q && !ended_q[capture_ctx_q])));

  // The grant answers the request of the cycle before, once
  grant_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) capture_grant |=> capture_grant_o && $past(
      capture_request_i.valid
  ) && grant_ctx_q == $past(
      capture_request_i.ctx
  ));

  grant_only_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      !capture_request_i.valid |=> !capture_grant_o);

  grant_once_per_request :
  assert property (@(posedge clk) disable iff (!rst_n) capture_grant_o |-> !capture_grant);

  // The claim takes each grant in full before the next decision can read it
  room_after_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_grant |-> 32'(claimed_q) + BlockBeats <= FifoBeats);

  // Every block granted has come in by the end, and a line without a block
  // never opened
  end_after_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_end_open |-> capture_end_i.ctx == capture_ctx_q &&
      capture_end_i.blocks == valid_beats_q[capture_end_i.ctx][CAPTURE_BLOCKS_W-1:0] &&
      32'(claimed_q) == 32'(u_fifo.count_q) + 32'(capture_write_q));

  end_without_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_end_pends |-> capture_end_i.blocks == '0 && !end_pending_q &&
      line_ctx_i[capture_end_i.ctx].capture);

  // Lines reach the writer in order, so no beamformed line starts while an
  // earlier capture line is short of its beats. A capture without a block may
  // still wait for an earlier line to start.
  start_after_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |->
      !(active_q[capture_ctx_q] && !ended_q[capture_ctx_q] && line_ctx_i[capture_ctx_q].capture));

  packer_beat_outside_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> 32'(claimed_q) == 32'(u_fifo.count_q) && !grant_q);
`endif

endmodule
