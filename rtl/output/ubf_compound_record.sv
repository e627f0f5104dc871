// Slot record of the compounding engine: the run, angle and Doppler flag of the
// last line on each line slot since reset, two slots to a RAM word. Every line
// looks up its slot in line order, and a filtered Doppler member then looks up
// the slots of its T - 1 history lines, one lookup each. A failed header write
// empties the slot's entry. We keep a run number rather than the frame, and a
// scrub in the port's idle cycles empties the entries of older runs, so a
// wrapped frame number never matches. A line marked with frame_gap or commit
// starts a run of its own. A capture line leaves its slot's entry empty,
// because its block no longer holds a partial line.
module ubf_compound_record
  import ubf_pkg::*;
#(
    parameter int unsigned RecordSlots = 1 << LINE_SLOT_W
) (
    input  logic                                                clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  ubf_line_ctx_t  [   CONTEXTS-1:0]                    line_ctx_i,
    // Only the valid bit and the context of an open are looked at here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_line_open_t                                      line_open_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   CONTEXTS-1:0]                    opens_i,
    // History lookups of each line, T - 1 for a filtered member and 0 otherwise
    input  logic           [   CONTEXTS-1:0][              1:0] history_terms_i,
    input  logic                                                clear_i,
    input  logic           [LINE_SLOT_W-1:0]                    clear_slot_i,
    output logic           [   CONTEXTS-1:0]                    pending_o,
    output logic           [   CONTEXTS-1:0]                    continues_o,
    // Term j - 1: the record holds member e - j of the line's run on slot s - j
    output logic           [   CONTEXTS-1:0][WALL_TAPS_MAX-2:0] history_o,
    output logic                                                busy_o
);

  localparam int unsigned RecordWords = RecordSlots / 2;
  localparam int unsigned RecordAddrW = (RecordWords <= 2) ? 1 : $clog2(RecordWords);
  localparam int unsigned RunW = FRAME_W;
  localparam int unsigned RecordW = 2 + RunW + ANGLE_W;
  localparam int unsigned HistoryTerms = WALL_TAPS_MAX - 1;

  typedef struct packed {
    logic               valid;
    logic [RunW-1:0]    run;
    logic [ANGLE_W-1:0] angle;
    logic               doppler;
  } record_t;

  logic record_sweep_q;
  logic [RecordAddrW-1:0] record_sweep_word_q;
  logic record_queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  logic record_queue_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CONTEXT_INDEX_W-1:0] record_queue_ctx;
  logic [CONTEXTS-1:0] record_pending_q;
  logic [CONTEXTS-1:0] record_continues_q;
  logic [CONTEXTS-1:0][HistoryTerms-1:0] record_history_q;
  logic record_issue;
  logic record_own_issue;
  logic record_line_served;
  logic [1:0] record_term_q;
  logic record_lookup_q;
  logic [1:0] record_lookup_term_q;
  logic record_lookup_last_q;
  logic [CONTEXT_INDEX_W-1:0] record_ctx_q;
  logic record_capture_q;
  logic [RecordAddrW-1:0] record_word_q;
  logic record_half_q;
  logic [1:0][RecordW-1:0] record_rdata;
  record_t record_found;
  record_t record_new;
  logic record_matches;
  logic history_matches;
  logic [ANGLE_W-1:0] history_angle;
  logic record_we;
  logic [RecordAddrW-1:0] record_waddr;
  logic [1:0][RecordW-1:0] record_wdata;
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
  logic [LINE_SLOT_W-1:0] lookup_slot;
  logic scrub_issue;
  logic scrub_turn_q;
  logic scrub_read_q;
  logic scrub_write_q;
  logic [RecordAddrW-1:0] scrub_word_q;
  logic [1:0][RecordW-1:0] scrub_data_q;
  logic [1:0] scrub_stale_q;
  record_t [1:0] scrub_found;

  if (RecordSlots < 2 || (RecordSlots & (RecordSlots - 1)) != 0) begin : g_record_slots_check
    $error("ubf_compound_record: RecordSlots must be a power of two, at least 2");
  end

  // Two slots share a RAM word
  function automatic logic [RecordAddrW-1:0] record_word(input logic [LINE_SLOT_W-1:0] slot);
    return RecordAddrW'((32'(slot) & (RecordSlots - 1)) >> 1);
  endfunction

  // Every line queues for the record in line order, plain lines too, and
  // leaves the queue with its last lookup
  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [CONTEXT_INDEX_W-1:0])
  ) u_record_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (line_open_i.valid),
      .data_i (line_open_i.ctx),
      .pop_i  (record_line_served),
      .data_o (record_queue_ctx),
      .empty_o(record_queue_empty),
      .full_o (record_queue_full)
  );

  // Slots whose newest line failed its header write
  ubf_flop_fifo #(
      .Depth (CONTEXTS),
      .data_t(logic [LINE_SLOT_W-1:0])
  ) u_clear_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (clear_i),
      .data_i (clear_slot_i),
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
  //
  // A history lookup reads like any lookup but writes nothing back. It comes
  // after the line's own lookup, so the run it compares with is the line's.
  assign record_port_free = !record_sweep_q && !record_lookup_q && !record_clear_q &&
      !scrub_read_q && !scrub_write_q;
  assign scrub_issue = record_port_free &&
      (scrub_turn_q || (clear_queue_empty && record_queue_empty));
  assign clear_issue = record_port_free && !scrub_turn_q && !clear_queue_empty;
  assign record_issue = record_port_free && !scrub_turn_q && clear_queue_empty &&
      !record_queue_empty;
  assign record_own_issue = record_issue && record_term_q == '0;
  assign record_line_served = record_issue && record_term_q == history_terms_i[record_queue_ctx];
  assign lookup_slot = line_ctx_i[record_queue_ctx].line_slot - LINE_SLOT_W'(record_term_q);
  assign record_read_slot = clear_issue ? clear_queue_slot : lookup_slot;
  assign lookup_frame = line_ctx_i[record_queue_ctx].frame;

  // frame_gap and commit start a run even when the frame number has come
  // round to the previous line's value.
  assign lookup_new_run = lookup_frame != record_frame_q || line_ctx_i[record_queue_ctx].frame_gap ||
      line_ctx_i[record_queue_ctx].commit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_sweep_q <= 1'b1;
      record_sweep_word_q <= '0;
      record_lookup_q <= 1'b0;
      record_lookup_term_q <= '0;
      record_lookup_last_q <= 1'b0;
      record_term_q <= '0;
      record_clear_q <= 1'b0;
      record_ctx_q <= '0;
      record_capture_q <= 1'b0;
      record_word_q <= '0;
      record_half_q <= 1'b0;
      record_pending_q <= '0;
      record_continues_q <= '0;
      record_history_q <= '0;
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
      record_clear_q  <= clear_issue;
      if (record_issue) begin
        record_ctx_q <= record_queue_ctx;
        record_capture_q <= line_ctx_i[record_queue_ctx].capture;
        record_lookup_term_q <= record_term_q;
        record_lookup_last_q <= record_line_served;
        record_term_q <= record_line_served ? '0 : record_term_q + 1'b1;
      end
      if (record_issue || clear_issue) begin
        record_word_q <= record_word(record_read_slot);
        record_half_q <= record_read_slot[0];
      end

      // A lookup with another frame than the one before starts a run
      if (record_own_issue) begin
        record_frame_q <= lookup_frame;
        if (lookup_new_run) record_run_q <= record_run_q + 1'b1;
      end

      // Scrub
      if (record_issue || clear_issue) scrub_turn_q <= 1'b1;
      if (scrub_issue) begin
        scrub_turn_q  <= 1'b0;
        record_word_q <= scrub_word_q;
        if (32'(scrub_word_q) == RecordWords - 1) scrub_word_q <= '0;
        else scrub_word_q <= scrub_word_q + 1'b1;
      end
      scrub_read_q  <= scrub_issue;
      scrub_write_q <= scrub_read_q;
      if (scrub_read_q) begin
        for (int half = 0; half < 2; half++) begin
          scrub_stale_q[half] <= scrub_found[half].valid && scrub_found[half].run != record_run_q;
        end
      end

      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (record_lookup_q && record_ctx_q == CONTEXT_INDEX_W'(ctx)) begin
          if (record_lookup_last_q) record_pending_q[ctx] <= 1'b0;
          if (record_lookup_term_q == '0) record_continues_q[ctx] <= record_matches;
          for (int term = 1; term <= HistoryTerms; term++) begin
            if (record_lookup_term_q == 2'(term)) record_history_q[ctx][term-1] <= history_matches;
          end
        end
        if (opens_i[ctx]) begin
          record_pending_q[ctx]   <= 1'b1;
          record_continues_q[ctx] <= 1'b0;
          record_history_q[ctx]   <= '0;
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
  assign record_new.doppler = line_ctx_i[record_ctx_q].doppler;

  // An accumulating line continues a line of its run at the previous angle
  // that was not a Doppler member
  assign record_matches = record_found.valid && record_found.run == record_new.run &&
      !record_found.doppler && record_new.angle != '0 &&
      record_found.angle == record_new.angle - 1'b1;

  // History term j is member e - j of the run
  assign history_angle = record_new.angle - ANGLE_W'(record_lookup_term_q);
  assign history_matches = record_found.valid && record_found.run == record_new.run &&
      record_found.doppler && record_found.angle == history_angle;

  assign record_we = record_sweep_q || (record_lookup_q && record_lookup_term_q == '0) ||
      record_clear_q || (scrub_write_q && scrub_stale_q != '0);
  assign record_waddr = record_sweep_q ? record_sweep_word_q : record_word_q;

  always_comb begin
    record_wdata = record_rdata;
    record_wdata[record_half_q] = (record_clear_q || record_capture_q) ? '0 : record_new;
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

  assign pending_o = record_pending_q;
  assign continues_o = record_continues_q;
  assign history_o = record_history_q;

  // The scrub never stops, so it does not count as busy
  assign busy_o = record_sweep_q || !record_queue_empty || record_lookup_q ||
      !clear_queue_empty || record_clear_q;

`ifndef SYNTHESIS
  record_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) line_open_i.valid |-> !record_queue_full);

  record_read_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) record_issue |-> !record_sweep_q);

  clear_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) clear_i |-> !clear_queue_full);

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
      if (record_own_issue && lookup_new_run) begin
        scrub_armed_q <= 1'b0;
        record_settled_q <= 1'b0;
      end
    end
  end

  // A line after a frame gap or an applied commit never shares a run with
  // the line before it
  frame_gap_new_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_own_issue &&
      (line_ctx_i[record_queue_ctx].frame_gap || line_ctx_i[record_queue_ctx].commit) |=>
      record_run_q == $past(
      record_run_q
  ) + 1'b1);

  same_frame_same_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_issue && !(record_own_issue && lookup_new_run) |=> $stable(
      record_run_q
  ));

  // History lookups follow the line's own lookup without another line between
  history_after_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_issue && record_term_q != '0 |-> record_ctx_q == record_queue_ctx);

  history_nothing_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_lookup_q && record_lookup_term_q != '0 |-> !record_we);

  one_record_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {record_issue, clear_issue, scrub_issue}
  ));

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
