// Line table of the compounding engine, one entry per line context. When a
// line opens we note the other open lines that wrote a slot it reads, its own
// for an accumulating line and s - 1 to s - T + 1 for a filtered Doppler
// member, and hold its reads until each of those has its header response. We
// also follow the newest line of each slot, so that a failed header write of
// a line still in flight reaches the line after it that continues it or takes
// it as history. The per-line facts that the other parts use are registered
// here from the line contexts.
module ubf_compound_lines
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    // Layout of the write tag, set by ubf_compound
    parameter type tag_t = logic [WR_TAG_W-1:0],
    localparam int unsigned HistoryTerms = WALL_TAPS_MAX - 1,
    localparam int unsigned Halfwords = AXI_DATA_W / OUT_SAMPLE_W
) (
    input  logic                                               clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                               rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  ubf_line_ctx_t  [   CONTEXTS-1:0]                   line_ctx_i,
    input  ubf_line_open_t                                     line_open_i,
    input  ubf_line_end_t                                      line_end_i,
    // Responses as the writer sees them, one for the two headers of a
    // filtered member with their errors ORed
    input  logic                                               resp_valid_i,
    input  ubf_wr_resp_t                                       resp_i,
    // Line table
    output logic           [   CONTEXTS-1:0]                   open_o,
    output logic           [   CONTEXTS-1:0]                   opens_o,
    output logic           [   CONTEXTS-1:0]                   releases_o,
    output logic           [   CONTEXTS-1:0]                   ended_o,
    output logic           [   CONTEXTS-1:0][    CONTEXTS-1:0] hazard_o,
    output logic           [   CONTEXTS-1:0][  AXI_ADDR_W-1:0] address_o,
    output logic           [   CONTEXTS-1:0][LINE_BEATS_W-1:0] beats_o,
    output logic           [   CONTEXTS-1:0]                   predecessor_failed_o,
    output logic           [   CONTEXTS-1:0][HistoryTerms-1:0] history_failed_o,
    // Failed header of the newest line of its slot
    output logic                                               clear_o,
    output logic           [LINE_SLOT_W-1:0]                   clear_slot_o,
    // Per-line facts
    output logic           [   CONTEXTS-1:0]                   filtered_o,
    output logic           [   CONTEXTS-1:0][             1:0] read_terms_o,
    output logic           [   CONTEXTS-1:0][             1:0] history_terms_o,
    output logic           [   CONTEXTS-1:0][   Halfwords-1:0] padding_o
);

  localparam int unsigned HalfwordIndexW = $clog2(Halfwords);
  localparam int unsigned HalfwordsPerDepthRf = Cfg.beams;
  localparam int unsigned HalfwordsPerDepthIq = 2 * Cfg.beams;

  logic [CONTEXTS-1:0] open_q;
  logic [CONTEXTS-1:0] ended_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] hazard_q;
  logic [CONTEXTS-1:0] context_opens;
  logic [CONTEXTS-1:0] context_releases;
  logic [CONTEXTS-1:0] context_ends;
  logic [CONTEXTS-1:0] same_slot;
  logic [CONTEXTS-1:0] read_slot;
  logic [HistoryTerms-1:0][CONTEXTS-1:0] history_slot;
  logic [CONTEXTS-1:0] header_failures;
  logic [CONTEXTS-1:0] latest_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] predecessor_q;
  logic [CONTEXTS-1:0] predecessor_failed_q;
  logic [CONTEXTS-1:0][HistoryTerms-1:0][CONTEXTS-1:0] history_predecessor_q;
  logic [CONTEXTS-1:0][HistoryTerms-1:0] history_failed_q;
  logic [CONTEXTS-1:0] filtered_q;
  logic [CONTEXTS-1:0][1:0] history_terms_q;
  logic [CONTEXTS-1:0][Halfwords-1:0] padding_q;
  logic [LINE_SLOT_W-1:0] open_slot;
  logic open_filtered;
  // Only the header bit and the context of a tag are looked at here
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t response_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Opens, releases and the slots a new line reads
  // ---------------------------------------------------------------------------

  // A header's response ends its line
  assign response_tag = tag_t'(resp_i.tag);
  assign open_slot = line_ctx_i[line_open_i.ctx].line_slot;
  assign open_filtered = filtered_q[line_open_i.ctx];

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      logic live;
      context_opens[ctx] = line_open_i.valid && line_open_i.ctx == CONTEXT_INDEX_W'(ctx);
      context_releases[ctx] = resp_valid_i && response_tag.header &&
          response_tag.ctx == CONTEXT_INDEX_W'(ctx);
      context_ends[ctx] = line_end_i.valid && line_end_i.ctx == CONTEXT_INDEX_W'(ctx);
      header_failures[ctx] = context_releases[ctx] && resp_i.error;
      live = open_q[ctx] && !context_releases[ctx];
      same_slot[ctx] = live && line_ctx_i[ctx].line_slot == open_slot;
      read_slot[ctx] = open_filtered ? 1'b0 : same_slot[ctx];
      for (int term = 0; term < HistoryTerms; term++) begin
        history_slot[term][ctx] = live && 2'(term) < history_terms_q[line_open_i.ctx] &&
            line_ctx_i[ctx].line_slot == open_slot - LINE_SLOT_W'(term + 1);
        if (open_filtered && history_slot[term][ctx]) read_slot[ctx] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line table
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      ended_q <= '0;
      hazard_q <= '0;
      latest_q <= '0;
      predecessor_q <= '0;
      predecessor_failed_q <= '0;
      history_predecessor_q <= '0;
      history_failed_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        // Earlier lines with a slot this one reads, each cleared by its header response
        for (int other = 0; other < CONTEXTS; other++) begin
          if (context_releases[other]) begin
            hazard_q[ctx][other] <= 1'b0;
            predecessor_q[ctx][other] <= 1'b0;
            for (int term = 0; term < HistoryTerms; term++) begin
              history_predecessor_q[ctx][term][other] <= 1'b0;
            end
          end
        end

        // The line just before this one on the slot, and on each history
        // slot, while it is in flight. Our lookup reads or overwrites that
        // line's entry, so a failed header of that line must reach us here
        // rather than through the record.
        if ((predecessor_q[ctx] & header_failures) != '0) predecessor_failed_q[ctx] <= 1'b1;
        for (int term = 0; term < HistoryTerms; term++) begin
          if ((history_predecessor_q[ctx][term] & header_failures) != '0) begin
            history_failed_q[ctx][term] <= 1'b1;
          end
        end
        if (context_opens[ctx] || context_releases[ctx]) latest_q[ctx] <= 1'b0;
        if (line_open_i.valid && same_slot[ctx]) latest_q[ctx] <= 1'b0;

        if (context_opens[ctx]) begin
          hazard_q[ctx] <= read_slot & ~(CONTEXTS'(1) << ctx);
          predecessor_q[ctx] <= same_slot & latest_q & ~(CONTEXTS'(1) << ctx);
          predecessor_failed_q[ctx] <= 1'b0;
          for (int term = 0; term < HistoryTerms; term++) begin
            history_predecessor_q[ctx][term] <= history_slot[term] & latest_q &
                ~(CONTEXTS'(1) << ctx);
          end
          history_failed_q[ctx] <= '0;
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
      address_o[line_open_i.ctx] <= line_open_i.address;
      beats_o[line_open_i.ctx]   <= line_open_i.beats;
    end
  end

  // A failed header of the slot's newest line empties the slot's entry. Once
  // a later line of the slot has opened, its lookup writes its own entry,
  // which must survive, and the failure reaches it through its predecessor
  // bit instead.
  assign clear_o = |(header_failures & latest_q);
  assign clear_slot_o = line_ctx_i[response_tag.ctx].line_slot;

  // ---------------------------------------------------------------------------
  // Per-line facts
  // ---------------------------------------------------------------------------

  // The settings of a context stay put from its acceptance to its release,
  // long before its line reaches the engine, so these come from registers.
  // The padding is the halfwords of a line's last beat past its length,
  // counted as the writer counts depths but only modulo a beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filtered_q <= '0;
      history_terms_q <= '0;
      padding_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        logic [COUNT_W-1:0] count;
        logic [DECIM_W-1:0] decimation;
        logic [COUNT_W:0] rounded_count;
        logic [HalfwordIndexW-1:0] depths;
        logic [HalfwordIndexW-1:0] fill;
        filtered_q[ctx] <= line_filtered(line_ctx_i[ctx]);
        history_terms_q[ctx] <= line_filtered(
            line_ctx_i[ctx]
        ) ? 2'(line_ctx_i[ctx].settings.wall_taps - 1'b1) : '0;
        count = line_ctx_i[ctx].sample_count;
        decimation = line_ctx_i[ctx].settings.decimation;
        rounded_count = {1'b0, count} + ((COUNT_W + 1)'(1) << decimation) - 1'b1;
        if (line_ctx_i[ctx].settings.rf_mode) begin
          depths = HalfwordIndexW'(count);
          fill   = depths * HalfwordIndexW'(HalfwordsPerDepthRf);
        end else begin
          depths = HalfwordIndexW'(rounded_count >> decimation);
          fill   = depths * HalfwordIndexW'(HalfwordsPerDepthIq);
        end
        for (int halfword = 0; halfword < Halfwords; halfword++) begin
          padding_q[ctx][halfword] <= fill != '0 && HalfwordIndexW'(halfword) >= fill;
        end
      end
    end
  end

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      read_terms_o[ctx] = filtered_q[ctx] ? history_terms_q[ctx] : 2'd1;
    end
  end

  assign open_o = open_q;
  assign opens_o = context_opens;
  assign releases_o = context_releases;
  assign ended_o = ended_q;
  assign hazard_o = hazard_q;
  assign predecessor_failed_o = predecessor_failed_q;
  assign history_failed_o = history_failed_q;
  assign filtered_o = filtered_q;
  assign history_terms_o = history_terms_q;
  assign padding_o = padding_q;

`ifndef SYNTHESIS
  open_on_free_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_open_i.valid |-> !open_q[line_open_i.ctx]);

  one_latest_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) line_open_i.valid |-> $onehot0(
      same_slot & latest_q
  ));

  one_latest_per_history_slot :
  assert property (@(posedge clk) disable iff (!rst_n) line_open_i.valid |-> $onehot0(
      history_slot[0] & latest_q
  ) && $onehot0(
      history_slot[1] & latest_q
  ) && $onehot0(
      history_slot[2] & latest_q
  ));

  release_of_open_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_valid_i && response_tag.header |-> open_q[response_tag.ctx]);

  filtered_terms_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_open_i.valid && open_filtered |-> history_terms_q[line_open_i.ctx] != '0);
`endif

endmodule
