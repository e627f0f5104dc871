// Doppler write path of the compounding engine. Every burst of a filtered
// member goes to AXI twice, first as written to the raw block and then as a
// copy to the filtered block. We make each copy command as its raw command
// enters the engine, hand the raw data beats to the wall filter on their way
// out, and keep the filtered beats in a two-burst buffer until the raw burst
// has gone, so W follows the AW order with no interleaving. The filtered
// header is the raw header with the history flags merged in, and the writer
// sees one response for each pair, once both are in.
module ubf_compound_doppler
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    // Layout of the write tag, set by ubf_compound
    parameter type tag_t = logic [WR_TAG_W-1:0],
    localparam int unsigned BufferBeats = read_buffer_beats(Cfg),
    localparam int unsigned BufferAddrW = $clog2(BufferBeats),
    localparam int unsigned HistoryTerms = WALL_TAPS_MAX - 1,
    localparam int unsigned Halfwords = AXI_DATA_W / OUT_SAMPLE_W
) (
    input  logic                                                  clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                                  rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  ubf_line_ctx_t [       CONTEXTS-1:0]                   line_ctx_i,
    // Per-line state of the line table and the reader
    input  logic          [       CONTEXTS-1:0]                   filtered_i,
    input  logic          [       CONTEXTS-1:0][             1:0] terms_i,
    input  logic          [       CONTEXTS-1:0][LINE_BEATS_W-1:0] beats_i,
    input  logic          [       CONTEXTS-1:0][   Halfwords-1:0] padding_i,
    input  logic          [       CONTEXTS-1:0][HistoryTerms-1:0] counted_i,
    input  logic          [       CONTEXTS-1:0]                   unmatched_i,
    input  logic          [       CONTEXTS-1:0][LINE_BEATS_W-1:0] history_valid_i,
    input  logic          [       CONTEXTS-1:0][             1:0] carried_i,
    input  logic          [       CONTEXTS-1:0]                   read_error_i,
    input  logic          [       CONTEXTS-1:0][ BufferAddrW-1:0] line_base_i,
    // History beats in the read buffer
    output logic                                                  history_read_o,
    output logic          [    BufferAddrW-1:0]                   history_address_o,
    input  logic          [     AXI_DATA_W-1:0]                   history_data_i,
    output logic                                                  history_done_o,
    output logic                                                  history_free_o,
    output logic          [CONTEXT_INDEX_W-1:0]                   history_free_ctx_o,
    // Commands as the engine takes them from the writer, and their copies
    input  logic                                                  command_push_i,
    input  ubf_wr_cmd_t                                           command_i,
    output logic                                                  copy_valid_o,
    input  logic                                                  copy_ready_i,
    output ubf_wr_cmd_t                                           copy_o,
    // Beats of the write path, with their line and kind
    input  logic                                                  beat_valid_i,
    output logic                                                  beat_ready_o,
    input  ubf_wr_data_t                                          beat_i,
    input  logic          [CONTEXT_INDEX_W-1:0]                   beat_ctx_i,
    input  logic                                                  beat_header_i,
    // Responses for the write path, one for each pair
    output logic                                                  resp_valid_o,
    output ubf_wr_resp_t                                          resp_o,
    // To the AXI master
    output logic                                                  wr_data_valid_o,
    input  logic                                                  wr_data_ready_i,
    output ubf_wr_data_t                                          wr_data_o,
    input  logic                                                  wr_resp_valid_i,
    input  ubf_wr_resp_t                                          wr_resp_i,
    output logic                                                  ensemble_sequence_o,
    output logic                                                  busy_o
);

  localparam int unsigned SlotBeats = 16;
  localparam int unsigned SlotIndexW = 4;
  localparam int unsigned CopyCountW = 5;
  localparam int unsigned JobDepth = 2;
  localparam int unsigned PageLow = 12;
  localparam int unsigned FlagsLow = 64;
  localparam int unsigned FlagOverflow = 0;
  localparam int unsigned FlagWriteError = 1;
  localparam int unsigned FlagReadError = 2;
  localparam int unsigned FlagSaturated = 5;
  localparam int unsigned FlagEnsembleSequence = 6;
  localparam int unsigned TapsLow = 58;
  localparam int unsigned FilteredBit = 61;

  typedef struct packed {
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic                       slot;
    logic [SlotIndexW-1:0]      index;
    logic                       history;
    logic                       line_last;
  } job_t;

  // Copy commands. Only the context of a tag is looked at here.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t command_tag;
  tag_t response_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:PageLow] page_offset_q;
  logic copy_valid_q;
  ubf_wr_cmd_t copy_q;

  // Beat register
  logic take;
  logic bypass;
  logic beat_leaves;
  logic beat_valid_q;
  ubf_wr_data_t beat_q;
  logic [CONTEXT_INDEX_W-1:0] beat_ctx_q;
  logic beat_raw_q;
  logic beat_filter_q;
  logic beat_derive_q;
  logic beat_slot_q;
  logic [SlotIndexW-1:0] beat_index_q;
  logic beat_history_q;
  logic beat_line_last_q;
  logic [BufferAddrW-1:0] beat_base_q;
  logic pair_beat;
  logic [LINE_BEATS_W-1:0] line_index;
  logic [BufferAddrW-1:0] index_low;
  logic [BufferAddrW-1:0] history_stride;

  // Position in the bursts and lines
  logic [SlotIndexW-1:0] burst_index_q;
  logic next_slot_q;
  logic data_live_q;
  logic [CONTEXT_INDEX_W-1:0] data_ctx_q;
  logic [LINE_BEATS_W-1:0] data_index_q;

  // Wall filter
  logic filter_valid;
  logic filter_ready;
  logic filter_take;
  logic [CONTEXT_INDEX_W-1:0] filter_ctx;
  logic filter_read;
  logic [1:0] filter_term;
  logic filtered_valid;
  logic [AXI_DATA_W-1:0] filtered;
  logic filtered_saturated;
  logic [WALL_TAPS_MAX-1:1] term_counts;
  logic jobs_empty;
  logic jobs_full;
  job_t job_in;
  job_t job_head;
  logic [CONTEXTS-1:0] saturated_q;

  // Filtered bursts
  logic derive;
  logic [AXI_DATA_W-1:0] derived_header;
  logic [AXI_DATA_W-1:0] filtered_masked;
  logic [LINE_BEATS_W-1:0] own_valid;
  logic store_we;
  logic [SlotIndexW:0] store_waddr;
  logic [AXI_DATA_W-1:0] store_wdata;
  logic [AXI_DATA_W-1:0] store_rdata;
  logic [1:0][CopyCountW-1:0] slot_filled_q;
  logic copy_owed_q;
  logic copy_slot_q;
  logic [CopyCountW-1:0] copy_beats_q;
  logic [SlotIndexW-1:0] copy_index_q;
  logic copy_read;
  logic copy_out_q;
  logic copy_last_q;

  // Output and responses
  logic raw_out;
  logic raw_taken;
  logic response_pair;
  logic response_copy_q;
  logic response_error_q;

  // ---------------------------------------------------------------------------
  // Copy commands
  // ---------------------------------------------------------------------------

  // A filtered burst lies as far above its raw burst as the filtered base
  // above the output base, in whole 4 KB pages, so a copy never crosses one
  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      page_offset_q[ctx] <= line_ctx_i[ctx].settings.doppler_base -
          line_ctx_i[ctx].settings.output_base[AXI_ADDR_W-1:PageLow];
    end
  end

  assign command_tag = tag_t'(command_i.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_q <= 1'b0;
      copy_q <= '0;
    end else begin
      if (copy_ready_i) copy_valid_q <= 1'b0;
      if (command_push_i && filtered_i[command_tag.ctx]) copy_valid_q <= 1'b1;
      if (command_push_i) begin
        copy_q <= command_i;
        copy_q.addr[AXI_ADDR_W-1:PageLow] <= command_i.addr[AXI_ADDR_W-1:PageLow] +
            page_offset_q[command_tag.ctx];
      end
    end
  end

  assign copy_valid_o = copy_valid_q;
  assign copy_o = copy_q;

  // ---------------------------------------------------------------------------
  // Beat register
  // ---------------------------------------------------------------------------

  // A beat waits here until its raw copy has gone to AXI and, for a filtered
  // member, the wall filter has taken it or its filtered header is stored.
  // The next raw burst waits behind the copy of the one before, but its first
  // beat can already be in the filter meanwhile.
  assign pair_beat = filtered_i[beat_ctx_i];
  assign line_index = (data_live_q && beat_ctx_i == data_ctx_q) ? data_index_q : '0;
  assign index_low = BufferAddrW'(line_index);

  always_comb begin
    case (terms_i[beat_ctx_i])
      2'd2: history_stride = index_low << 1;
      2'd3: history_stride = (index_low << 1) + index_low;
      default: history_stride = index_low;
    endcase
  end

  // Other beats pass straight on while nothing of a pair is in the way
  assign bypass = !pair_beat && !beat_valid_q && !copy_owed_q && !copy_out_q;
  assign beat_leaves = beat_valid_q && (!beat_raw_q || raw_taken) &&
      (!beat_filter_q || filter_take) && (!beat_derive_q || derive);
  assign beat_ready_o = bypass ? wr_data_ready_i : !beat_valid_q || beat_leaves;
  assign take = beat_valid_i && beat_ready_o && !bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      beat_raw_q <= 1'b0;
      beat_filter_q <= 1'b0;
      beat_derive_q <= 1'b0;
      beat_ctx_q <= '0;
      beat_slot_q <= 1'b0;
      beat_index_q <= '0;
      beat_history_q <= 1'b0;
      beat_line_last_q <= 1'b0;
      beat_base_q <= '0;
      burst_index_q <= '0;
      next_slot_q <= 1'b0;
      data_live_q <= 1'b0;
      data_ctx_q <= '0;
      data_index_q <= '0;
    end else begin
      if (beat_leaves) beat_valid_q <= 1'b0;
      if (raw_taken) beat_raw_q <= 1'b0;
      if (filter_take) beat_filter_q <= 1'b0;
      if (derive) beat_derive_q <= 1'b0;
      if (take) begin
        beat_valid_q <= 1'b1;
        beat_raw_q <= 1'b1;
        beat_filter_q <= pair_beat && !beat_header_i;
        beat_derive_q <= pair_beat && beat_header_i;
        beat_ctx_q <= beat_ctx_i;
        beat_slot_q <= next_slot_q;
        beat_index_q <= burst_index_q;
        beat_history_q <= line_index < beats_i[beat_ctx_i];
        beat_line_last_q <= line_index == beats_i[beat_ctx_i] - 1'b1;
        beat_base_q <= line_base_i[beat_ctx_i] + history_stride;
      end

      // Place of a filtered member's beat in its burst and line. Its data
      // beats count from the line's first, and its header ends the count.
      if (take && pair_beat) begin
        burst_index_q <= beat_i.last ? '0 : burst_index_q + 1'b1;
        if (beat_i.last) next_slot_q <= !next_slot_q;
        if (beat_header_i) begin
          if (beat_ctx_i == data_ctx_q) data_live_q <= 1'b0;
        end else begin
          data_live_q  <= 1'b1;
          data_ctx_q   <= beat_ctx_i;
          data_index_q <= line_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) beat_q <= beat_i;
  end

  // ---------------------------------------------------------------------------
  // Wall filter
  // ---------------------------------------------------------------------------

  // The filter works on the beat while we offer it and takes it with its
  // last product, so the beat's settings and terms stay put until then. A
  // beat of another line waits until the last beat of the line before has
  // left the filter.
  assign filter_ctx = beat_ctx_q;
  assign filter_valid = beat_valid_q && beat_filter_q && !jobs_full &&
      (jobs_empty || job_head.ctx == beat_ctx_q);
  assign filter_take = filter_valid && filter_ready;
  assign term_counts = beat_history_q ? counted_i[beat_ctx_q] : '0;

  ubf_wall_filter u_filter (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_valid_i    (filter_valid),
      .beat_ready_o    (filter_ready),
      .beat_i          (beat_q.data),
      .taps_i          (line_ctx_i[filter_ctx].settings.wall_taps),
      .coef_i          (line_ctx_i[filter_ctx].settings.wall_coef),
      .term_counts_i   (term_counts),
      .history_read_o  (filter_read),
      .history_term_o  (filter_term),
      .history_data_i  (history_data_i),
      .filtered_valid_o(filtered_valid),
      .filtered_ready_i(1'b1),
      .filtered_o      (filtered),
      .saturated_o     (filtered_saturated)
  );

  // History reads are for the beat on offer. Entry j - 1 of its T - 1 holds term j.
  assign history_read_o = filter_read;
  assign history_address_o = beat_base_q + BufferAddrW'(filter_term - 1'b1);

  // Beats inside the filter, in order
  assign job_in.ctx = beat_ctx_q;
  assign job_in.slot = beat_slot_q;
  assign job_in.index = beat_index_q;
  assign job_in.history = beat_history_q;
  assign job_in.line_last = beat_line_last_q;

  ubf_flop_fifo #(
      .Depth (JobDepth),
      .data_t(job_t)
  ) u_jobs (
      .clk    (clk),
      .rst_n  (rst_n),
      .push_i (filter_take),
      .data_i (job_in),
      .pop_i  (filtered_valid),
      .data_o (job_head),
      .empty_o(jobs_empty),
      .full_o (jobs_full)
  );

  // A filtered beat lets go of its history entries
  assign history_done_o = filtered_valid;
  assign history_free_o = filtered_valid && job_head.history;
  assign history_free_ctx_o = job_head.ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (filtered_valid && filtered_saturated && job_head.ctx == CONTEXT_INDEX_W'(ctx)) begin
          saturated_q[ctx] <= 1'b1;
        end
        if (derive && beat_ctx_q == CONTEXT_INDEX_W'(ctx)) saturated_q[ctx] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Filtered bursts
  // ---------------------------------------------------------------------------

  // The filtered header is derived once every beat of its line has left the
  // filter, so it has the line's saturation and the store's write port
  assign derive = beat_valid_q && beat_derive_q && jobs_empty;
  assign own_valid = beat_q.data[LINE_BEATS_W-1:0];

  always_comb begin
    derived_header = beat_q.data;
    derived_header[FilteredBit] = 1'b1;
    derived_header[TapsLow+:WALL_TAPS_W] = line_ctx_i[beat_ctx_q].settings.wall_taps;
    derived_header[FlagsLow+FlagOverflow] = beat_q.data[FlagsLow+FlagOverflow] ||
        carried_i[beat_ctx_q][FlagOverflow];
    derived_header[FlagsLow+FlagWriteError] = beat_q.data[FlagsLow+FlagWriteError] ||
        carried_i[beat_ctx_q][FlagWriteError];
    derived_header[FlagsLow+FlagReadError] = beat_q.data[FlagsLow+FlagReadError] ||
        read_error_i[beat_ctx_q];
    derived_header[FlagsLow+FlagSaturated] = beat_q.data[FlagsLow+FlagSaturated] ||
        saturated_q[beat_ctx_q];
    derived_header[FlagsLow+FlagEnsembleSequence] =
        beat_q.data[FlagsLow+FlagEnsembleSequence] || unmatched_i[beat_ctx_q] ||
        history_valid_i[beat_ctx_q] < own_valid;
  end

  // Halfwords past the line's length in its last beat stay zero, as in the
  // raw block, even where a longer history line has samples
  always_comb begin
    filtered_masked = filtered;
    for (int halfword = 0; halfword < Halfwords; halfword++) begin
      if (job_head.line_last && padding_i[job_head.ctx][halfword]) begin
        filtered_masked[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W] = '0;
      end
    end
  end

  assign store_we = filtered_valid || derive;
  assign store_waddr = derive ? {beat_slot_q, SlotIndexW'(0)} : {job_head.slot, job_head.index};
  assign store_wdata = derive ? derived_header : filtered_masked;

  ubf_ram_1r1w #(
      .Depth(2 * SlotBeats),
      .Width(AXI_DATA_W)
  ) u_store (
      .clk    (clk),
      .we_i   (store_we),
      .waddr_i(store_waddr),
      .wdata_i(store_wdata),
      .wmask_i({AXI_DATA_W{1'b1}}),
      .re_i   (copy_read),
      .raddr_i({copy_slot_q, copy_index_q}),
      .rdata_o(store_rdata)
  );

  // A slot counts the beats stored for its burst, and its copy goes out once
  // the raw burst has gone and every beat is there. The store's read data
  // holds the copy beat until AXI takes it.
  assign copy_read = copy_owed_q && slot_filled_q[copy_slot_q] == copy_beats_q &&
      (!copy_out_q || wr_data_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_filled_q <= '0;
      copy_owed_q <= 1'b0;
      copy_slot_q <= 1'b0;
      copy_beats_q <= '0;
      copy_index_q <= '0;
      copy_out_q <= 1'b0;
      copy_last_q <= 1'b0;
    end else begin
      if (take && pair_beat && burst_index_q == '0) slot_filled_q[next_slot_q] <= '0;
      if (filtered_valid) slot_filled_q[job_head.slot] <= slot_filled_q[job_head.slot] + 1'b1;
      if (derive) slot_filled_q[beat_slot_q] <= CopyCountW'(1);

      if (raw_taken && filtered_i[beat_ctx_q] && beat_q.last) begin
        copy_owed_q  <= 1'b1;
        copy_slot_q  <= beat_slot_q;
        copy_beats_q <= CopyCountW'(beat_index_q) + 1'b1;
        copy_index_q <= '0;
      end

      if (copy_read) begin
        copy_out_q   <= 1'b1;
        copy_last_q  <= CopyCountW'(copy_index_q) + 1'b1 == copy_beats_q;
        copy_index_q <= copy_index_q + 1'b1;
        if (CopyCountW'(copy_index_q) + 1'b1 == copy_beats_q) copy_owed_q <= 1'b0;
      end else if (wr_data_ready_i) begin
        copy_out_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output and responses
  // ---------------------------------------------------------------------------

  assign raw_out = beat_valid_q && beat_raw_q && !copy_owed_q && !copy_out_q;
  assign raw_taken = raw_out && wr_data_ready_i;
  assign wr_data_valid_o = copy_out_q || raw_out || (bypass && beat_valid_i);

  always_comb begin
    if (copy_out_q) begin
      wr_data_o.data = store_rdata;
      wr_data_o.last = copy_last_q;
    end else if (beat_valid_q) begin
      wr_data_o = beat_q;
    end else begin
      wr_data_o = beat_i;
    end
  end

  // The two responses of a pair come one after the other, raw first, as
  // their commands did. Only the second goes on, with both errors, so a
  // failed filtered header takes the member out of the slot record as a
  // failed raw header does.
  assign response_tag  = tag_t'(wr_resp_i.tag);
  assign response_pair = filtered_i[response_tag.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_copy_q  <= 1'b0;
      response_error_q <= 1'b0;
    end else if (wr_resp_valid_i && response_pair) begin
      response_copy_q <= !response_copy_q;
      if (!response_copy_q) response_error_q <= wr_resp_i.error;
    end
  end

  assign resp_valid_o = wr_resp_valid_i && (!response_pair || response_copy_q);
  assign resp_o.tag = wr_resp_i.tag;
  assign resp_o.error = wr_resp_i.error || (response_pair && response_error_q);

  assign ensemble_sequence_o = derive && derived_header[FlagsLow+FlagEnsembleSequence];
  assign busy_o = beat_valid_q || copy_valid_q || copy_owed_q || copy_out_q || !jobs_empty ||
      response_copy_q;

`ifndef SYNTHESIS
  data_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ));

  beat_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid_i && !beat_ready_o |=> beat_valid_i && $stable(
      beat_i
  ) && $stable(
      beat_ctx_i
  ) && $stable(
      beat_header_i
  ));

  filter_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_valid && !filter_ready |=> filter_valid && $stable(
      beat_q
  ) && $stable(
      term_counts
  ));

  // A pair burst fits a slot, and a slot is free before its next burst
  burst_fits_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && pair_beat |-> 32'(burst_index_q) < SlotBeats);

  slot_free_for_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && pair_beat && burst_index_q == '0 |-> !(copy_owed_q && copy_slot_q == next_slot_q));

  one_store_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(filtered_valid && derive));

  store_filled_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !copy_owed_q || slot_filled_q[copy_slot_q] <= copy_beats_q);

  filtered_expected :
  assert property (@(posedge clk) disable iff (!rst_n) filtered_valid |-> !jobs_empty);

  history_read_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      filter_read |-> filter_valid && filter_term != '0 && filter_term <= terms_i[beat_ctx_q]);

  // A copy command goes into the engine's command queue before the next raw one
  copy_before_next_raw :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid_q |-> !command_push_i);

  copy_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid_o && !copy_ready_i |=> copy_valid_o && $stable(
      copy_o
  ));
`endif

endmodule
