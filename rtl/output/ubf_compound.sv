// Compounding engine between the output writer and the AXI master. Plain lines
// pass through. For an accumulating line we read its header and partial sums
// ahead into the read buffer, once no write to its line slot from an earlier
// firing is left, and add them to the writer's beats on their way to AXI. The
// sums count only if both the stored header and our own record of the slot's
// last line since reset give the line's frame at the previous angle. The
// stored header is merged into the new header as that goes out. A header
// write with an error response takes its line out of the record, so the next
// angle on the slot starts again from zero. The record keeps a run number
// rather than the frame, and a scrub in the record's idle cycles empties
// every entry of an older run, so a wrapped frame number never matches. A
// line that the sequencer marks with frame_gap starts a run of its own, which
// covers a frame number that wrapped with no line in between.
module ubf_compound
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned RecordSlots = 1 << LINE_SLOT_W
) (
    input  logic                                                 clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  ubf_line_ctx_t  [CONTEXTS-1:0]                        line_ctx_i,
    input  ubf_line_open_t                                       line_open_i,
    input  ubf_line_end_t                                        line_end_i,
    output logic           [CONTEXTS-1:0][LINE_BEATS_W-1:0]      sums_ready_o,
    output logic           [CONTEXTS-1:0]                        sums_done_o,
    // From the writer
    input  logic                                                 wr_cmd_valid_i,
    output logic                                                 wr_cmd_ready_o,
    input  ubf_wr_cmd_t                                          wr_cmd_i,
    input  logic                                                 wr_data_valid_i,
    output logic                                                 wr_data_ready_o,
    input  ubf_wr_data_t                                         wr_data_i,
    output logic                                                 wr_resp_valid_o,
    output ubf_wr_resp_t                                         wr_resp_o,
    // To the AXI master
    output logic                                                 wr_cmd_valid_o,
    input  logic                                                 wr_cmd_ready_i,
    output ubf_wr_cmd_t                                          wr_cmd_o,
    output logic                                                 wr_data_valid_o,
    input  logic                                                 wr_data_ready_i,
    output ubf_wr_data_t                                         wr_data_o,
    input  logic                                                 wr_resp_valid_i,
    input  ubf_wr_resp_t                                         wr_resp_i,
    output logic                                                 rd_cmd_valid_o,
    input  logic                                                 rd_cmd_ready_i,
    output ubf_rd_cmd_t                                          rd_cmd_o,
    input  logic                                                 rd_data_valid_i,
    // The read tag is only for the AXI master's error capture
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_rd_data_t                                         rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ubf_events_t                                          events_o,
    output logic                                                 busy_o
);

  localparam int unsigned BufferBeats = read_buffer_beats(Cfg);
  localparam int unsigned BufferAddrW = $clog2(BufferBeats);
  localparam int unsigned BufferCountW = $clog2(BufferBeats + 1);
  localparam int unsigned BeatCountW = LINE_BEATS_W;
  localparam int unsigned RegionW = LINE_BEATS_W + 1;
  localparam int unsigned BurstBeatsW = 5;
  localparam int unsigned MaxBurstBeats = 16;
  localparam int unsigned MaxReads = 16;
  localparam int unsigned ReadCountW = $clog2(MaxReads + 1);
  localparam int unsigned CommandDepth = 2;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OutputDepth = 4;
  localparam int unsigned OutputCountW = $clog2(OutputDepth + 1);
  localparam int unsigned Halfwords = AXI_DATA_W / OUT_SAMPLE_W;
  localparam int unsigned FlagsW = 6;
  localparam int unsigned FlagsLow = 64;
  localparam int unsigned FlagReadError = 2;
  localparam int unsigned FlagAngleSequence = 4;
  localparam int unsigned FlagSaturated = 5;
  localparam int unsigned FrameLow = 16;
  localparam int unsigned AngleLow = 42;
  localparam int unsigned RecordWords = RecordSlots / 2;
  localparam int unsigned RecordAddrW = (RecordWords <= 2) ? 1 : $clog2(RecordWords);
  localparam int unsigned RunW = FRAME_W;
  localparam int unsigned RecordW = 1 + RunW + ANGLE_W;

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

  typedef struct packed {
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [3:0]                 len;
  } read_order_t;

  typedef logic signed [OUT_SAMPLE_W-1:0] halfword_t;

  typedef struct packed {
    logic               valid;
    logic [RunW-1:0]    run;
    logic [ANGLE_W-1:0] angle;
  } record_t;

  // Line table
  logic [CONTEXTS-1:0] open_q;
  logic [CONTEXTS-1:0] ended_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] hazard_q;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] address_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] beats_q;
  logic [CONTEXTS-1:0] header_arrived_q;
  logic [CONTEXTS-1:0] continues_q;
  logic [CONTEXTS-1:0] mismatch_q;
  logic [CONTEXTS-1:0] read_error_q;
  logic [CONTEXTS-1:0] saturated_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] stored_valid_q;
  logic [CONTEXTS-1:0][FlagsW-1:0] stored_flags_q;
  logic [CONTEXTS-1:0][BeatCountW-1:0] arrived_q;
  logic [CONTEXTS-1:0][BufferCountW-1:0] buffered_q;
  logic [CONTEXTS-1:0][ReadCountW-1:0] reads_open_q;
  logic [CONTEXTS-1:0] reads_finished_q;
  logic [CONTEXTS-1:0] context_opens;
  logic [CONTEXTS-1:0] context_releases;
  logic [CONTEXTS-1:0] context_ends;
  logic [CONTEXTS-1:0] same_slot;
  logic [CONTEXTS-1:0] header_failures;
  logic [CONTEXTS-1:0] latest_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] predecessor_q;
  logic [CONTEXTS-1:0] predecessor_failed_q;
  // Only the header bit and the context of a tag are looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t response_tag;
  tag_t command_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slot record
  logic record_sweep_q;
  logic [RecordAddrW-1:0] record_sweep_word_q;
  logic record_queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic record_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CONTEXT_INDEX_W-1:0] record_queue_ctx;
  logic [CONTEXTS-1:0] record_pending_q;
  logic [CONTEXTS-1:0] record_continues_q;
  logic record_issue;
  logic record_lookup_q;
  logic [CONTEXT_INDEX_W-1:0] record_ctx_q;
  logic [RecordAddrW-1:0] record_word_q;
  logic record_half_q;
  logic [1:0][RecordW-1:0] record_rdata;
  record_t record_found;
  record_t record_new;
  logic record_matches;
  logic record_we;
  logic [RecordAddrW-1:0] record_waddr;
  logic [1:0][RecordW-1:0] record_wdata;
  logic clear_push;
  logic clear_queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic clear_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_SLOT_W-1:0] clear_queue_slot;
  logic clear_issue;
  logic record_clear_q;
  logic [LINE_SLOT_W-1:0] record_read_slot;
  logic record_port_free;
  logic [FRAME_W-1:0] record_frame_q;
  logic [RunW-1:0] record_run_q;
  logic [FRAME_W-1:0] lookup_frame;
  logic lookup_new_run;
  logic scrub_issue;
  logic scrub_turn_q;
  logic scrub_read_q;
  logic scrub_write_q;
  logic [RecordAddrW-1:0] scrub_word_q;
  logic [1:0][RecordW-1:0] scrub_data_q;
  logic [1:0] scrub_stale_q;
  record_t [1:0] scrub_found;

  // Read issue
  logic read_queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic read_queue_full;
  logic lines_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CONTEXT_INDEX_W-1:0] read_queue_ctx;
  logic issuer_loaded_q;
  logic [CONTEXT_INDEX_W-1:0] issuer_ctx_q;
  logic [AXI_ADDR_W-1:0] issuer_address_q;
  logic [RegionW-1:0] issuer_remaining_q;
  logic issuer_first_q;
  logic [1:0] issuer_settle_q;
  logic [8:0] boundary_beats;
  logic [BurstBeatsW-1:0] burst_cap;
  logic [BurstBeatsW-1:0] burst_cap_q;
  logic [BurstBeatsW-1:0] burst_data_beats;
  logic [BurstBeatsW-1:0] burst_data_beats_q;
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
  logic [CONTEXT_INDEX_W-1:0] return_ctx;
  logic header_matches;
  logic line_continues;
  logic beat_zero;
  logic [BufferAddrW-1:0] write_pointer_q;

  // Buffer lines, in read order
  logic [CONTEXT_INDEX_W-1:0] lines_head;
  logic lines_empty;
  logic lines_push;
  logic lines_pop;

  // Write path
  logic command_full;
  logic command_empty;
  logic order_full;
  logic order_empty;
  order_t order_in;
  order_t order_head;
  logic [BurstBeatsW-1:0] beat_index_q;
  logic beat_accumulate;
  logic beat_header;
  logic beat_skip;
  logic beat_uses_sums;
  logic launch;
  logic launch_last;
  logic [CONTEXT_INDEX_W-1:0] skip_ctx;
  logic [BufferAddrW-1:0] read_pointer_q;
  logic [AXI_DATA_W-1:0] buffer_rdata;
  logic [OutputCountW-1:0] output_used_q;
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
      beats_q[line_open_i.ctx] <= line_open_i.beats;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot record: run and angle of the last line on each slot since reset
  // ---------------------------------------------------------------------------

  if (RecordSlots < 2 || (RecordSlots & (RecordSlots - 1)) != 0) begin : g_record_slots_check
    $error("ubf_compound: RecordSlots must be a power of two, at least 2");
  end

  // Two slots share a RAM word
  function automatic logic [RecordAddrW-1:0] record_word(input logic [LINE_SLOT_W-1:0] slot);
    return RecordAddrW'((32'(slot) & (RecordSlots - 1)) >> 1);
  endfunction

  // Every line queues for the record in line order, plain lines too
  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [CONTEXT_INDEX_W-1:0])
  ) u_record_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (line_open_i.valid),
      .data_i (line_open_i.ctx),
      .pop_i  (record_issue),
      .data_o (record_queue_ctx),
      .empty_o(record_queue_empty),
      .full_o (record_queue_full)
  );

  // A failed header of the slot's newest line empties the slot's entry. Once
  // a later line of the slot has opened, its lookup writes its own entry,
  // which must survive, and the failure reaches it through its predecessor
  // bit instead.
  assign clear_push = |(header_failures & latest_q);

  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [LINE_SLOT_W-1:0])
  ) u_clear_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (clear_push),
      .data_i (line_ctx_i[response_tag.ctx].line_slot),
      .pop_i  (clear_issue),
      .data_o (clear_queue_slot),
      .empty_o(clear_queue_empty),
      .full_o (clear_queue_full)
  );

  // A lookup or a clear reads the slot's word in one cycle and writes the
  // whole word back in the next, so the RAM never sees a read and a write of
  // one word together. The write mask stays constant, because a mask net that
  // reaches every macro of the RAM is far too slow before placement. Clears
  // go first, so a line that opens once a failed header is answered finds the
  // entry empty.
  //
  // A run is a stretch of lookups with one frame number, and its number is
  // what an entry keeps. The scrub walks the words in every cycle the port
  // would otherwise idle and empties the entries of older runs, taking three
  // cycles a word so that its compare is registered before the write-back.
  // After each lookup or clear the scrub has the next turn, so a pass of 512
  // words takes at most 2,560 cycles and sees at most 512 new runs.
  assign record_port_free = !record_sweep_q && !record_lookup_q && !record_clear_q &&
      !scrub_read_q && !scrub_write_q;
  assign scrub_issue = record_port_free &&
      (scrub_turn_q || (clear_queue_empty && record_queue_empty));
  assign clear_issue = record_port_free && !scrub_turn_q && !clear_queue_empty;
  assign record_issue = record_port_free && !scrub_turn_q && clear_queue_empty &&
      !record_queue_empty;
  assign record_read_slot = clear_issue ? clear_queue_slot :
      line_ctx_i[record_queue_ctx].line_slot;
  assign lookup_frame = line_ctx_i[record_queue_ctx].frame;

  // frame_gap starts a run even when the frame number has come round to
  // the previous line's value.
  assign lookup_new_run = lookup_frame != record_frame_q || line_ctx_i[record_queue_ctx].frame_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_sweep_q <= 1'b1;
      record_sweep_word_q <= '0;
      record_lookup_q <= 1'b0;
      record_clear_q <= 1'b0;
      record_ctx_q <= '0;
      record_word_q <= '0;
      record_half_q <= 1'b0;
      record_pending_q <= '0;
      record_continues_q <= '0;
      record_frame_q <= '0;
      record_run_q <= '0;
      scrub_turn_q <= 1'b0;
      scrub_read_q <= 1'b0;
      scrub_write_q <= 1'b0;
      scrub_word_q <= '0;
      scrub_stale_q <= '0;
    end else begin
      // Sweep after reset
      if (record_sweep_q) begin
        record_sweep_word_q <= record_sweep_word_q + 1'b1;
        if (32'(record_sweep_word_q) == RecordWords - 1) record_sweep_q <= 1'b0;
      end

      // Lookup or clear
      record_lookup_q <= record_issue;
      record_clear_q <= clear_issue;
      if (record_issue) record_ctx_q <= record_queue_ctx;
      if (record_issue || clear_issue) begin
        record_word_q <= record_word(record_read_slot);
        record_half_q <= record_read_slot[0];
      end

      // A lookup with another frame than the one before starts a run
      if (record_issue) begin
        record_frame_q <= lookup_frame;
        if (lookup_new_run) record_run_q <= record_run_q + 1'b1;
      end

      // Scrub
      if (record_issue || clear_issue) scrub_turn_q <= 1'b1;
      if (scrub_issue) begin
        scrub_turn_q <= 1'b0;
        record_word_q <= scrub_word_q;
        if (32'(scrub_word_q) == RecordWords - 1) scrub_word_q <= '0;
        else scrub_word_q <= scrub_word_q + 1'b1;
      end
      scrub_read_q <= scrub_issue;
      scrub_write_q <= scrub_read_q;
      if (scrub_read_q) begin
        for (int half = 0; half < 2; half++) begin
          scrub_stale_q[half] <= scrub_found[half].valid && scrub_found[half].run != record_run_q;
        end
      end

      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (record_lookup_q && record_ctx_q == CONTEXT_INDEX_W'(ctx)) begin
          record_pending_q[ctx] <= 1'b0;
          record_continues_q[ctx] <= record_matches;
        end
        if (context_opens[ctx]) begin
          record_pending_q[ctx] <= 1'b1;
          record_continues_q[ctx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scrub_read_q) scrub_data_q <= record_rdata;
  end

  assign scrub_found = record_rdata;
  assign record_found = record_t'(record_rdata[record_half_q]);
  assign record_new.valid = 1'b1;
  assign record_new.run = record_run_q;
  assign record_new.angle = line_ctx_i[record_ctx_q].angle;
  assign record_matches = record_found.valid && record_found.run == record_new.run &&
      record_new.angle != '0 && record_found.angle == record_new.angle - 1'b1;

  assign record_we = record_sweep_q || record_lookup_q || record_clear_q ||
      (scrub_write_q && scrub_stale_q != '0);
  assign record_waddr = record_sweep_q ? record_sweep_word_q : record_word_q;

  always_comb begin
    record_wdata = record_rdata;
    record_wdata[record_half_q] = record_clear_q ? '0 : record_new;
    if (scrub_write_q) begin
      for (int half = 0; half < 2; half++) begin
        record_wdata[half] = scrub_stale_q[half] ? '0 : scrub_data_q[half];
      end
    end
    if (record_sweep_q) record_wdata = '0;
  end

  ubf_ram_1r1w #(
      .Depth(RecordWords),
      .Width(2 * RecordW)
  ) u_record (
      .clk    (clk),
      .we_i   (record_we),
      .waddr_i(record_waddr),
      .wdata_i(record_wdata),
      .wmask_i('1),
      .re_i   (record_issue || clear_issue || scrub_issue),
      .raddr_i(scrub_issue ? scrub_word_q : record_word(record_read_slot)),
      .rdata_o(record_rdata)
  );

  // ---------------------------------------------------------------------------
  // Read issue, one accumulating line at a time in line order
  // ---------------------------------------------------------------------------

  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [CONTEXT_INDEX_W-1:0])
  ) u_read_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (line_open_i.valid && line_ctx_i[line_open_i.ctx].accumulate),
      .data_i (line_open_i.ctx),
      .pop_i  (issuer_finish),
      .data_o (read_queue_ctx),
      .empty_o(read_queue_empty),
      .full_o (read_queue_full)
  );

  // Burst size and 4 KB room are registered, so the issuer rests two cycles
  // after each load and burst, as the writer's burst former does. The data
  // beats of the burst and the reservation limit they leave are registered
  // once more in that rest, which keeps the subtract out of the path from the
  // room check through read_issue into reserved_q.
  assign boundary_beats = 9'd256 - {1'b0, issuer_address_q[11:4]};

  always_comb begin
    burst_cap = BurstBeatsW'(MaxBurstBeats);
    if (boundary_beats < 9'(burst_cap)) burst_cap = BurstBeatsW'(boundary_beats);
    if (issuer_remaining_q < RegionW'(burst_cap)) burst_cap = BurstBeatsW'(issuer_remaining_q);
  end

  assign burst_data_beats = burst_cap_q - BurstBeatsW'(issuer_first_q);
  assign buffer_room = reserved_q <= room_limit_q;

  assign issuer_load = !issuer_loaded_q && !read_queue_empty && hazard_q[read_queue_ctx] == '0 &&
      !record_pending_q[read_queue_ctx];
  assign issuer_cancel = issuer_loaded_q && issuer_settle_q == '0 && !issuer_first_q &&
      ended_q[issuer_ctx_q];
  assign read_issue = issuer_loaded_q && issuer_settle_q == '0 && !issuer_cancel &&
      !rd_cmd_valid_o && !read_order_full && buffer_room;
  assign issuer_last = read_issue && RegionW'(burst_cap_q) == issuer_remaining_q;
  assign issuer_finish = issuer_last || issuer_cancel;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuer_loaded_q <= 1'b0;
      issuer_ctx_q <= '0;
      issuer_address_q <= '0;
      issuer_remaining_q <= '0;
      issuer_first_q <= 1'b0;
      issuer_settle_q <= '0;
      burst_cap_q <= '0;
      burst_data_beats_q <= '0;
      room_limit_q <= '0;
    end else begin
      burst_cap_q <= burst_cap;
      burst_data_beats_q <= burst_data_beats;
      room_limit_q <= BufferCountW'(BufferBeats) - BufferCountW'(burst_data_beats);
      if (issuer_load || read_issue) issuer_settle_q <= 2'd2;
      else if (issuer_settle_q != '0) issuer_settle_q <= issuer_settle_q - 1'b1;

      if (issuer_load) begin
        issuer_loaded_q <= 1'b1;
        issuer_ctx_q <= read_queue_ctx;
        issuer_address_q <= address_q[read_queue_ctx];
        issuer_remaining_q <= RegionW'(beats_q[read_queue_ctx]) + 1'b1;
        issuer_first_q <= 1'b1;
      end else if (issuer_finish) begin
        issuer_loaded_q <= 1'b0;
      end else if (read_issue) begin
        issuer_address_q <= issuer_address_q + AXI_ADDR_W'({burst_cap_q, 4'b0});
        issuer_remaining_q <= issuer_remaining_q - RegionW'(burst_cap_q);
        issuer_first_q <= 1'b0;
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
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_cmd_valid_o <= 1'b0;
      rd_cmd_o <= '0;
    end else begin
      if (read_issue) begin
        rd_cmd_valid_o <= 1'b1;
        rd_cmd_o.addr <= issuer_address_q;
        rd_cmd_o.len <= 4'(burst_cap_q - 1'b1);
        rd_cmd_o.tag <= WR_TAG_W'(read_tag);
      end else if (rd_cmd_ready_i) begin
        rd_cmd_valid_o <= 1'b0;
      end
    end
  end

  // Bursts in flight, for the beat count and the line of each R beat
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
  assign lines_push = read_issue && issuer_first_q;

  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [CONTEXT_INDEX_W-1:0])
  ) u_buffer_lines (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (lines_push),
      .data_i (issuer_ctx_q),
      .pop_i  (lines_pop),
      .data_o (lines_head),
      .empty_o(lines_empty),
      .full_o (lines_full)
  );

  // ---------------------------------------------------------------------------
  // Read return
  // ---------------------------------------------------------------------------

  assign return_ctx = read_order_head.ctx;
  assign return_header = rd_data_valid_i && read_order_head.header && return_beat_q == '0;
  assign return_data = rd_data_valid_i && !return_header;
  assign return_burst_done = rd_data_valid_i && return_beat_q == read_order_head.len;

  // The stored header continues the frame when it is the same frame at the
  // previous angle. An accumulating angle 0 never continues.
  assign header_matches = !rd_data_i.error &&
      rd_data_i.data[FrameLow+:FRAME_W] == line_ctx_i[return_ctx].frame &&
      line_ctx_i[return_ctx].angle != '0 &&
      rd_data_i.data[AngleLow+:ANGLE_W] == line_ctx_i[return_ctx].angle - 1'b1;

  assign line_continues = header_matches && record_continues_q[return_ctx] &&
      !predecessor_failed_q[return_ctx];

  assign beat_zero = rd_data_i.error || !continues_q[return_ctx] ||
      arrived_q[return_ctx] >= stored_valid_q[return_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      return_beat_q <= '0;
      write_pointer_q <= '0;
    end else begin
      if (rd_data_valid_i) return_beat_q <= return_burst_done ? '0 : return_beat_q + 1'b1;
      if (return_data) write_pointer_q <= write_pointer_q + 1'b1;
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
      saturated_q <= '0;
      stored_valid_q <= '0;
      stored_flags_q <= '0;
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
        returns = return_ctx == CONTEXT_INDEX_W'(ctx);
        issues = issuer_ctx_q == CONTEXT_INDEX_W'(ctx);
        pops = launch && beat_uses_sums && order_head.ctx == CONTEXT_INDEX_W'(ctx);
        skips = lines_pop && skip_ctx == CONTEXT_INDEX_W'(ctx);

        // Header check
        if (return_header && returns) begin
          header_arrived_q[ctx] <= 1'b1;
          continues_q[ctx] <= line_continues;
          mismatch_q[ctx] <= !rd_data_i.error && !line_continues;
          stored_valid_q[ctx] <= rd_data_i.data[BeatCountW-1:0];
          stored_flags_q[ctx] <= rd_data_i.data[FlagsLow+:FlagsW];
        end
        if (rd_data_valid_i && returns && rd_data_i.error) read_error_q[ctx] <= 1'b1;

        // Buffer accounting
        if (return_data && returns) arrived_q[ctx] <= arrived_q[ctx] + 1'b1;
        if (skips) buffered_q[ctx] <= '0;
        else buffered_q[ctx] <= buffered_q[ctx] + BufferCountW'(return_data && returns) -
            BufferCountW'(pops);
        reads_open_q[ctx] <= reads_open_q[ctx] + ReadCountW'(read_issue && issues) -
            ReadCountW'(return_burst_done && returns);
        if (issuer_finish && issues) reads_finished_q[ctx] <= 1'b1;

        if (stage_valid_q && stage_sums_q && stage_ctx_q == CONTEXT_INDEX_W'(ctx) &&
            halfword_saturated != '0) begin
          saturated_q[ctx] <= 1'b1;
        end

        // A new line starts clean, and so does a released context
        if (context_opens[ctx] || context_releases[ctx]) begin
          header_arrived_q[ctx] <= 1'b0;
          continues_q[ctx] <= 1'b0;
          mismatch_q[ctx] <= 1'b0;
          read_error_q[ctx] <= 1'b0;
          saturated_q[ctx] <= 1'b0;
          arrived_q[ctx] <= '0;
          reads_finished_q[ctx] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      sums_done_o[ctx] = header_arrived_q[ctx] && reads_finished_q[ctx] &&
          reads_open_q[ctx] == '0;
      // Once every read is in, a beat past the expected length adds zero
      sums_ready_o[ctx] = sums_done_o[ctx] ? '1 : arrived_q[ctx];
    end
  end

  // ---------------------------------------------------------------------------
  // Read buffer
  // ---------------------------------------------------------------------------

  ubf_ram_1r1w #(
      .Depth(BufferBeats),
      .Width(AXI_DATA_W)
  ) u_buffer (
      .clk    (clk),
      .we_i   (return_data),
      .waddr_i(write_pointer_q),
      .wdata_i(beat_zero ? '0 : rd_data_i.data),
      .wmask_i({AXI_DATA_W{1'b1}}),
      .re_i   (launch && beat_uses_sums),
      .raddr_i(read_pointer_q),
      .rdata_o(buffer_rdata)
  );

  // Entries are reserved at AR and freed when read or skipped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      read_pointer_q <= '0;
    end else begin
      reserved_q <= reserved_q + (read_issue ? BufferCountW'(burst_data_beats_q) : '0) -
          BufferCountW'(launch && beat_uses_sums) - (lines_pop ? buffered_q[skip_ctx] : '0);
      if (lines_pop) read_pointer_q <= read_pointer_q + BufferAddrW'(buffered_q[skip_ctx]);
      else if (launch && beat_uses_sums) read_pointer_q <= read_pointer_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Write commands
  // ---------------------------------------------------------------------------

  assign command_tag = tag_t'(wr_cmd_i.tag);
  assign order_in.header = command_tag.header;
  assign order_in.ctx = command_tag.ctx;
  assign order_in.beats = BurstBeatsW'(wr_cmd_i.len) + 1'b1;
  // A header waits for its line's record, so no context is released with
  // its record lookup still queued
  assign wr_cmd_ready_o = !command_full && !order_full &&
      !(command_tag.header && record_pending_q[command_tag.ctx]);

  ubf_flop_fifo #(
      .Depth (CommandDepth),
      .data_t(ubf_wr_cmd_t)
  ) u_command_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (wr_cmd_valid_i && wr_cmd_ready_o),
      .data_i (wr_cmd_i),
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
      .push_i (wr_cmd_valid_i && wr_cmd_ready_o),
      .data_i (order_in),
      .pop_i  (launch && launch_last),
      .data_o (order_head),
      .empty_o(order_empty),
      .full_o (order_full)
  );

  // ---------------------------------------------------------------------------
  // Write beats
  // ---------------------------------------------------------------------------

  // An accumulating beat first drops the leftover sums of earlier lines, and a
  // header drops those of its own line, one line per cycle.
  assign beat_accumulate = line_ctx_i[order_head.ctx].accumulate;
  assign beat_header = order_head.header;
  assign beat_skip = !order_empty && wr_data_valid_i && beat_accumulate && !lines_empty &&
      (beat_header ? lines_head == order_head.ctx : lines_head != order_head.ctx);
  assign beat_uses_sums = beat_accumulate && !beat_header && buffered_q[order_head.ctx] != '0;
  assign lines_pop = beat_skip;
  assign skip_ctx = lines_head;

  // A beat takes its output entry when it is launched
  assign output_space = (32'(output_used_q) < OutputDepth);
  assign launch = !order_empty && wr_data_valid_i && output_space && !beat_skip;
  assign launch_last = beat_header || beat_index_q == order_head.beats - 1'b1;
  assign wr_data_ready_o = launch;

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
      output_used_q <= output_used_q + OutputCountW'(launch) -
          OutputCountW'(wr_data_valid_o && wr_data_ready_i);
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

  always_ff @(posedge clk) begin
    if (launch) stage_data_q <= wr_data_i.data;
  end

  // Halfword sums, saturated to 16 bits
  always_comb begin
    for (int halfword = 0; halfword < Halfwords; halfword++) begin
      halfword_t own;
      halfword_t partial;
      logic signed [OUT_SAMPLE_W:0] total;
      own = halfword_t'(stage_data_q[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W]);
      partial = halfword_t'(buffer_rdata[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W]);
      total = (OUT_SAMPLE_W + 1)'(own) + (OUT_SAMPLE_W + 1)'(partial);
      halfword_saturated[halfword] = total[OUT_SAMPLE_W] != total[OUT_SAMPLE_W-1];
      if (halfword_saturated[halfword]) begin
        sum_beat[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W] = total[OUT_SAMPLE_W] ?
            {1'b1, {(OUT_SAMPLE_W - 1) {1'b0}}} : {1'b0, {(OUT_SAMPLE_W - 1) {1'b1}}};
      end else begin
        sum_beat[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W] = total[OUT_SAMPLE_W-1:0];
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
      events_o.angle_sequence <= return_header && !rd_data_i.error && !line_continues;
    end
  end

  // The scrub never stops, so it does not count as busy
  assign busy_o = record_sweep_q || !record_queue_empty || record_lookup_q ||
      !clear_queue_empty || record_clear_q ||
      |open_q || !read_queue_empty || issuer_loaded_q || rd_cmd_valid_o ||
      !read_order_empty || rd_data_valid_i || !command_empty || !order_empty || stage_valid_q ||
      !output_empty;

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

  read_command_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid_o && !rd_cmd_ready_i |=> rd_cmd_valid_o && $stable(
      rd_cmd_o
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

  // Reads
  read_inside_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> {1'b0, issuer_address_q[11:4]} + 9'(burst_cap_q) <= 9'd256);

  read_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> burst_cap_q != '0);

  read_after_hazard :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> hazard_q[issuer_ctx_q] == '0);

  read_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid_i |-> !read_order_empty);

  read_last_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_data_valid_i |-> rd_data_i.last == return_burst_done);

  reserved_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved_q) <= BufferBeats);

  burst_beats_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> burst_data_beats_q == burst_data_beats &&
      32'(room_limit_q) == BufferBeats - 32'(burst_data_beats));

  // Sums are in the buffer before their beat, and a skipped line has no read left
  sums_before_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch && beat_accumulate && !beat_header |->
      buffered_q[order_head.ctx] != '0 || sums_done_o[order_head.ctx]);

  skip_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      lines_pop |-> reads_open_q[skip_ctx] == '0 && reads_finished_q[skip_ctx]);

  read_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_open_i.valid && line_ctx_i[line_open_i.ctx].accumulate |-> !read_queue_full);

  lines_room :
  assert property (@(posedge clk) disable iff (!rst_n) lines_push |-> !lines_full);

  output_never_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q |-> !output_full);

  open_on_free_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_open_i.valid |-> !open_q[line_open_i.ctx]);

  // Record
  record_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_open_i.valid |-> !record_queue_full);

  record_read_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) record_issue |-> !record_sweep_q);

  clear_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) clear_push |-> !clear_queue_full);

  one_latest_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_open_i.valid |-> $onehot0(same_slot & latest_q));

  read_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_issue |-> !record_pending_q[issuer_ctx_q]);

  header_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid_i && wr_cmd_ready_o && command_tag.header |->
      !record_pending_q[command_tag.ctx]);

  release_after_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_resp_valid_i && response_tag.header |-> !record_pending_q[response_tag.ctx]);

  // Scrub. The record is settled once a whole pass has run since the last new
  // run, and from then on it holds entries of the current run only.
  logic scrub_armed_q;
  logic record_settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_armed_q <= 1'b0;
      record_settled_q <= 1'b1;
    end else begin
      if (scrub_issue && scrub_word_q == '0) scrub_armed_q <= 1'b1;
      if (scrub_write_q && 32'(record_word_q) == RecordWords - 1 && scrub_armed_q) begin
        record_settled_q <= 1'b1;
      end
      if (record_issue && lookup_new_run) begin
        scrub_armed_q <= 1'b0;
        record_settled_q <= 1'b0;
      end
    end
  end

  // A line after a frame gap never shares a run with the line before it
  frame_gap_new_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_issue && line_ctx_i[record_queue_ctx].frame_gap |=>
      record_run_q == $past(
      record_run_q
  ) + 1'b1);

  same_frame_same_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_issue && !line_ctx_i[record_queue_ctx].frame_gap && lookup_frame == record_frame_q |=>
      $stable(
      record_run_q
  ));

  one_record_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({record_issue, clear_issue, scrub_issue}));

  record_run_recent :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_lookup_q && record_found.valid |->
      32'(RunW'(record_run_q - record_found.run)) <= RecordWords);

  record_current_when_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_lookup_q && record_found.valid && record_settled_q |->
      record_found.run == record_run_q);

  scrub_clean_when_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_write_q && record_settled_q |-> scrub_stale_q == '0);
`endif

endmodule
