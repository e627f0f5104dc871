// Formal harness: the output writer between its packer and its FIFO on one
// side and the AXI master on the other. The packer and the FIFO are cut out
// and replaced by what their own proofs guarantee, so the writer's line table,
// burst former, header queue and beat sender are proved on their own. The
// capture inputs are held idle, so capture lines are left to the unit test.
module ubf_formal_output_writer
  import ubf_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // Free line source, as the packer delivers it
    input logic                       open_i,
    input logic [CONTEXT_INDEX_W-1:0] open_ctx_i,
    input logic                       rf_mode_i,
    input logic [                1:0] depths_i,
    input logic [     AXI_ADDR_W-1:0] base_i,
    input logic [     AXI_ADDR_W-1:0] stride_i,
    input logic                       doppler_i,
    input logic                       accumulate_i,
    input logic [        ANGLE_W-1:0] angle_i,
    input logic [                1:0] taps_i,
    input logic                       beat_i,
    input logic                       beat_last_i,
    input logic                       beat_marker_i,
    input logic [                2:0] beat_halfword_i,
    // Free AXI master
    input logic                       wr_cmd_ready_i,
    input logic                       wr_data_ready_i,
    input logic                       resp_valid_i,
    input logic                       resp_header_i,
    input logic [CONTEXT_INDEX_W-1:0] resp_ctx_i,
    input logic                       resp_error_i,
    // Free compounding reader: partial sums or history beats arrive, and the
    // reads of a line finish
    input logic [       CONTEXTS-1:0] sums_grow_i,
    input logic [       CONTEXTS-1:0] sums_finish_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam logic [OUT_SAMPLE_W-1:0] Marker = 16'hA5C3;
  localparam int unsigned Halfwords = AXI_DATA_W / OUT_SAMPLE_W;
  localparam int unsigned FifoBeats = Cfg.fifo_beats;
  localparam int unsigned HeldW = $clog2(FifoBeats + 1);
  localparam int unsigned Classes = 2 * CONTEXTS;
  localparam int unsigned ClassW = CONTEXT_INDEX_W + 1;
  localparam int unsigned ClassLow = FIRING_INDEX_W;
  localparam int unsigned CountW = 6;
  localparam int unsigned TagKeepW = 13;

  // Design under test
  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx;
  logic ctx_release;
  logic [CONTEXT_INDEX_W-1:0] ctx_release_index;
  logic wr_cmd_valid;
  ubf_wr_cmd_t wr_cmd;
  logic wr_data_valid;
  ubf_wr_data_t wr_data;
  ubf_wr_resp_t wr_resp;
  ubf_events_t events;
  logic busy;
  ubf_line_open_t line_open;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] sums_ready;
  logic [CONTEXTS-1:0] sums_done;

  always_comb begin
    wr_resp = '0;
    wr_resp.error = resp_error_i;
    wr_resp.tag[ClassLow+:ClassW] = {resp_header_i, resp_ctx_i};
  end

  ubf_output_writer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sample_i            ('0),
      .line_ctx_i          (line_ctx),
      .ctx_release_o       (ctx_release),
      .ctx_release_index_o (ctx_release_index),
      .line_open_o         (line_open),
      .line_end_o          (),
      .sums_ready_i        (sums_ready),
      .sums_done_i         (sums_done),
      .capture_request_i   ('0),
      .capture_grant_o     (),
      .capture_beat_valid_i(1'b0),
      .capture_beat_i      ('0),
      .capture_end_i       ('0),
      .line_in_flight_i    (1'b0),
      .wr_cmd_valid_o      (wr_cmd_valid),
      .wr_cmd_ready_i      (wr_cmd_ready_i),
      .wr_cmd_o            (wr_cmd),
      .wr_data_valid_o     (wr_data_valid),
      .wr_data_ready_i     (wr_data_ready_i),
      .wr_data_o           (wr_data),
      .wr_resp_valid_i     (resp_valid_i),
      .wr_resp_i           (wr_resp),
      .events_o            (events),
      .busy_o              (busy)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  function automatic logic [3:0] markers_in(input logic [AXI_DATA_W-1:0] data);
    logic [3:0] count;
    count = '0;
    for (int halfword = 0; halfword < Halfwords; halfword++) begin
      count = count + 4'(data[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W] == Marker);
    end
    return count;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] marker_beat(input logic [2:0] halfword);
    logic [AXI_DATA_W-1:0] beat;
    beat = '0;
    beat[OUT_SAMPLE_W*halfword+:OUT_SAMPLE_W] = Marker;
    return beat;
  endfunction

  // ---------------------------------------------------------------------------
  // Packer side, as output_packer.sby proves it: a start on a released
  // context while no line is open, then one or two beats of that line, the
  // last one marked, and the marker in at most one beat
  // ---------------------------------------------------------------------------

  logic start_pending_q;
  logic [CONTEXT_INDEX_W-1:0] start_ctx_q;
  logic out_open_q;
  logic [CONTEXT_INDEX_W-1:0] out_ctx_q;
  logic out_beats_q;
  logic [CONTEXTS-1:0] out_busy_q;
  logic marker_given_q;
  logic [CONTEXTS-1:0] rf_mode_q;
  logic [CONTEXTS-1:0][1:0] depths_q;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] base_q;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] stride_q;
  logic [CONTEXTS-1:0] doppler_q;
  logic [CONTEXTS-1:0] accumulate_q;
  logic [CONTEXTS-1:0][ANGLE_W-1:0] angle_q;
  logic [CONTEXTS-1:0][WALL_TAPS_W-1:0] taps_q;
  logic line_opens;
  logic beat_valid;
  logic beat_last;
  logic beat_marked;
  logic [AXI_DATA_W-1:0] beat_data;

  assign line_opens = open_i && !start_pending_q && !out_open_q && !out_busy_q[open_ctx_i] &&
      depths_i != '0;
  assign beat_valid = out_open_q && beat_i;
  assign beat_last = beat_last_i || out_beats_q;
  assign beat_marked = beat_valid && beat_marker_i && !marker_given_q;
  assign beat_data = beat_marked ? marker_beat(beat_halfword_i) : '0;

  // The line slot, frame, firing, frame-end flag and start depth stay zero
  // and the counts small, so no header field can hold the marker: the angle
  // and the accumulate and Doppler flags leave bit 15 of their halfwords
  // clear. Lines may be accumulating, or Doppler members with T = 2 to 4 and
  // any ensemble index, filtered or not, but not both (Interface
  // specification, section Doppler firing).
  always_comb begin
    line_ctx = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      line_ctx[ctx].sample_count = COUNT_W'(depths_q[ctx]);
      line_ctx[ctx].settings.rf_mode = rf_mode_q[ctx];
      line_ctx[ctx].settings.output_base = base_q[ctx];
      line_ctx[ctx].settings.output_stride = stride_q[ctx];
      line_ctx[ctx].doppler = doppler_q[ctx];
      line_ctx[ctx].accumulate = accumulate_q[ctx];
      line_ctx[ctx].angle = angle_q[ctx];
      line_ctx[ctx].settings.wall_taps = taps_q[ctx];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_pending_q <= 1'b0;
      start_ctx_q <= '0;
      out_open_q <= 1'b0;
      out_ctx_q <= '0;
      out_beats_q <= 1'b0;
      out_busy_q <= '0;
      marker_given_q <= 1'b0;
      rf_mode_q <= '0;
      depths_q <= '0;
      base_q <= '0;
      stride_q <= '0;
      doppler_q <= '0;
      accumulate_q <= '0;
      angle_q <= '0;
      taps_q <= '0;
    end else begin
      start_pending_q <= line_opens;
      if (line_opens) begin
        start_ctx_q <= open_ctx_i;
        rf_mode_q[open_ctx_i] <= rf_mode_i;
        depths_q[open_ctx_i] <= depths_i;
        base_q[open_ctx_i] <= base_i;
        stride_q[open_ctx_i] <= stride_i;
        doppler_q[open_ctx_i] <= doppler_i;
        accumulate_q[open_ctx_i] <= accumulate_i && !doppler_i;
        angle_q[open_ctx_i] <= angle_i;
        taps_q[open_ctx_i] <= (taps_i == 2'd0) ? WALL_TAPS_W'(4) : WALL_TAPS_W'(taps_i) + 1'b1;
      end
      if (ctx_release) out_busy_q[ctx_release_index] <= 1'b0;
      if (start_pending_q) begin
        out_open_q <= 1'b1;
        out_ctx_q <= start_ctx_q;
        out_beats_q <= 1'b0;
        out_busy_q[start_ctx_q] <= 1'b1;
      end
      if (beat_valid) begin
        out_beats_q <= 1'b1;
        if (beat_last) out_open_q <= 1'b0;
      end
      if (beat_marked) marker_given_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO side, as output_fifo.sby proves it: the flags follow the fill, and a
  // read returns the beat written in its place, so only the marked beat
  // comes back with the marker
  // ---------------------------------------------------------------------------

  logic fifo_write;
  logic fifo_read;
  logic [HeldW-1:0] held_q;
  logic fifo_marker_q;
  logic [HeldW-1:0] fifo_marker_ahead_q;
  logic [2:0] fifo_marker_halfword_q;
  logic marker_read_q;
  logic marker_leaves;
  logic [AXI_DATA_W-1:0] fifo_model_data;

  assign fifo_write = u_dut.fifo_write;
  assign fifo_read = u_dut.fifo_read;
  assign marker_leaves = fifo_read && fifo_marker_q && fifo_marker_ahead_q == '0;
  assign fifo_model_data = marker_read_q ? marker_beat(fifo_marker_halfword_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      fifo_marker_q <= 1'b0;
      fifo_marker_ahead_q <= '0;
      fifo_marker_halfword_q <= '0;
      marker_read_q <= 1'b0;
    end else begin
      held_q <= held_q + HeldW'(fifo_write) - HeldW'(fifo_read);
      marker_read_q <= marker_leaves;
      if (marker_leaves) begin
        fifo_marker_q <= 1'b0;
      end else if (fifo_marker_q && fifo_read) begin
        fifo_marker_ahead_q <= fifo_marker_ahead_q - 1'b1;
      end
      if (fifo_write && beat_marked) begin
        fifo_marker_q <= 1'b1;
        fifo_marker_ahead_q <= held_q - HeldW'(fifo_read);
        fifo_marker_halfword_q <= beat_halfword_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI master side, as output_axi_write.sby proves it: each response is that
  // of an unanswered command, here only by its class {header, ctx}
  // ---------------------------------------------------------------------------

  logic [Classes-1:0][CountW-1:0] unanswered_q;
  logic [ClassW-1:0] command_class;
  logic [ClassW-1:0] response_class;
  logic command_taken;

  assign command_taken  = wr_cmd_valid && wr_cmd_ready_i;
  assign command_class  = wr_cmd.tag[ClassLow+:ClassW];
  assign response_class = {resp_header_i, resp_ctx_i};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unanswered_q <= '0;
    end else begin
      for (int class_index = 0; class_index < Classes; class_index++) begin
        unanswered_q[class_index] <= unanswered_q[class_index] +
            CountW'(command_taken && command_class == ClassW'(class_index)) -
            CountW'(resp_valid_i && response_class == ClassW'(class_index));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compounding reader, as ubf_compound_reader gives sums_ready_o and
  // sums_done_o: from the line's open at the engine to its release, the count
  // of arrived beats only grows, and once the reads are done the flag stays
  // up and the count is all ones. Only lines that read (accumulating lines and
  // filtered Doppler members) have reads.
  // ---------------------------------------------------------------------------

  logic [CONTEXTS-1:0] reading_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= '0;
      sums_ready <= '0;
      sums_done <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (reading_q[ctx] && line_reads(line_ctx[ctx]) && !sums_done[ctx]) begin
          if (sums_finish_i[ctx]) begin
            sums_done[ctx] <= 1'b1;
            sums_ready[ctx] <= '1;
          end else if (sums_grow_i[ctx]) begin
            sums_ready[ctx] <= sums_ready[ctx] + 1'b1;
          end
        end
        if ((line_open.valid && line_open.ctx == CONTEXT_INDEX_W'(ctx)) ||
            (ctx_release && ctx_release_index == CONTEXT_INDEX_W'(ctx))) begin
          reading_q[ctx] <= line_open.valid && line_open.ctx == CONTEXT_INDEX_W'(ctx);
          sums_ready[ctx] <= '0;
          sums_done[ctx] <= 1'b0;
        end
      end
    end
  end

`ifdef FORMAL
  reset_first_cycle :
  assume property (@(posedge clk) rst_n == started_q);

  response_of_command :
  assume property (@(posedge clk) !resp_valid_i || unanswered_q[response_class] != '0);

  // The packer's outputs and the FIFO's are cut in the .sby and tied here
  packer_start :
  assume property (@(posedge clk)
      u_dut.start_valid == start_pending_q && u_dut.start_ctx == start_ctx_q);

  packer_beat :
  assume property (@(posedge clk)
      u_dut.beat_valid == beat_valid && u_dut.beat_ctx == out_ctx_q &&
      u_dut.beat_last == beat_last && !u_dut.beat_window_error && u_dut.beat_data == beat_data);

  fifo_flags :
  assume property (@(posedge clk)
      u_dut.fifo_full == (32'(held_q) == FifoBeats) && u_dut.fifo_empty == (held_q == '0));

  fifo_data :
  assume property (@(posedge clk) u_dut.fifo_rdata == fifo_model_data);
`endif

  // ---------------------------------------------------------------------------
  // Marker counts and overflow
  // ---------------------------------------------------------------------------

  logic [1:0] data_markers_q;
  logic overflow_seen_q;
  logic marker_dropped_q;
  logic buffer_marker_q;
  logic [2:0] buffer_marker_ahead_q;
  logic [CONTEXTS-1:0] located_q;
  logic beat_taken;
  logic buffer_marker_leaves;

  assign beat_taken = wr_data_valid && wr_data_ready_i;
  assign buffer_marker_leaves = beat_taken && buffer_marker_q && buffer_marker_ahead_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_dropped_q <= 1'b0;
      buffer_marker_q <= 1'b0;
      buffer_marker_ahead_q <= '0;
      located_q <= '0;
    end else begin
      if (beat_marked && !fifo_write) marker_dropped_q <= 1'b1;
      if (buffer_marker_leaves) begin
        buffer_marker_q <= 1'b0;
      end else if (buffer_marker_q && beat_taken) begin
        buffer_marker_ahead_q <= buffer_marker_ahead_q - 1'b1;
      end
      if (marker_read_q) begin
        buffer_marker_q <= 1'b1;
        buffer_marker_ahead_q <= 3'(u_dut.u_beat_buffer.count_q) - 3'(beat_taken);
      end
      located_q <= located_q | u_dut.context_located;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_markers_q  <= '0;
      overflow_seen_q <= 1'b0;
    end else begin
      if (wr_data_valid && wr_data_ready_i) begin
        data_markers_q <= (4'(data_markers_q) + markers_in(wr_data.data) > 4'd2) ? 2'd3 :
            data_markers_q + 2'(markers_in(wr_data.data));
      end
      if (events.overflow) overflow_seen_q <= 1'b1;
    end
  end


  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [8:0]                 beats;
  } order_t;

  localparam int unsigned LineDepth = CONTEXTS;
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned CommandDepth = 2;
  localparam int unsigned BufferDepth = 4;

  logic [LineDepth-1:0][CONTEXT_INDEX_W-1:0] line_entry;
  logic [LineDepth-1:0][CONTEXT_INDEX_W-1:0] header_entry;
  order_t [OrderDepth-1:0] order_entry;
  ubf_wr_cmd_t [CommandDepth-1:0] command_entry;
  ubf_wr_data_t [BufferDepth-1:0] buffer_entry;

  // Entries are read in queue order, oldest first
  for (genvar entry = 0; entry < LineDepth; entry++) begin : g_line
    logic [1:0] line_place;
    logic [1:0] header_place;
    assign line_place = u_dut.u_line_queue.read_pointer_q + 2'(entry);
    assign header_place = u_dut.u_header_queue.read_pointer_q + 2'(entry);
    assign line_entry[entry] = u_dut.u_line_queue.storage_q[line_place];
    assign header_entry[entry] = u_dut.u_header_queue.storage_q[header_place];
  end

  for (genvar entry = 0; entry < OrderDepth; entry++) begin : g_order
    logic [1:0] order_place;
    logic [1:0] buffer_place;
    assign order_place = u_dut.u_order_queue.read_pointer_q + 2'(entry);
    assign buffer_place = u_dut.u_beat_buffer.read_pointer_q + 2'(entry);
    assign order_entry[entry] = order_t'(u_dut.u_order_queue.storage_q[order_place]);
    assign buffer_entry[entry] = u_dut.u_beat_buffer.storage_q[buffer_place];
  end

  for (genvar entry = 0; entry < CommandDepth; entry++) begin : g_command
    logic [0:0] command_place;
    assign command_place = u_dut.u_command_queue.read_pointer_q + 1'(entry);
    assign command_entry[entry] = u_dut.u_command_queue.storage_q[command_place];
  end

  logic [2:0] line_count;
  logic [2:0] header_count;
  logic [2:0] order_count;
  logic [1:0] command_count;
  logic [2:0] buffer_count;
  logic [CONTEXTS-1:0] in_line_queue;
  logic [CONTEXTS-1:0] in_header_queue;
  logic [CONTEXTS-1:0][1:0] header_owed;
  logic [7:0] order_beats;
  logic [7:0] pending_beats;
  logic queues_linked;
  logic contexts_linked;
  logic beats_linked;
  logic marker_linked;

  assign line_count = 3'(u_dut.u_line_queue.count_q);
  assign header_count = 3'(u_dut.u_header_queue.count_q);
  assign order_count = 3'(u_dut.u_order_queue.count_q);
  assign command_count = 2'(u_dut.u_command_queue.count_q);
  assign buffer_count = 3'(u_dut.u_beat_buffer.count_q);

  // Queue pointers and counts agree
  assign queues_linked =
      line_count <= 3'(LineDepth) &&
      u_dut.u_line_queue.write_pointer_q == u_dut.u_line_queue.read_pointer_q + 2'(line_count) &&
      header_count <= 3'(LineDepth) &&
      u_dut.u_header_queue.write_pointer_q ==
      u_dut.u_header_queue.read_pointer_q + 2'(header_count) &&
      order_count <= 3'(OrderDepth) &&
      u_dut.u_order_queue.write_pointer_q == u_dut.u_order_queue.read_pointer_q + 2'(order_count) &&
      command_count <= 2'(CommandDepth) &&
      u_dut.u_command_queue.write_pointer_q ==
      u_dut.u_command_queue.read_pointer_q + 1'(command_count) &&
      buffer_count <= 3'(BufferDepth) &&
      u_dut.u_beat_buffer.write_pointer_q == u_dut.u_beat_buffer.read_pointer_q + 2'(buffer_count) &&
      32'(u_dut.buffer_used_q) == 32'(buffer_count) + 32'(u_dut.read_valid_q) &&
      32'(u_dut.buffer_used_q) <= BufferDepth &&
      u_dut.settle_q <= 2'd2 && u_dut.burst_cap_q <= 9'd16 &&
      (u_dut.burst_cap_q != '0 || !u_dut.head_loaded_q);

  // Line table, line and header queues, headers owed and the source's book
  always_comb begin
    in_line_queue = '0;
    in_header_queue = '0;
    header_owed = '0;
    contexts_linked = 1'b1;
    for (int entry = 0; entry < LineDepth; entry++) begin
      if (3'(entry) < line_count) begin
        contexts_linked = contexts_linked && !in_line_queue[line_entry[entry]];
        in_line_queue[line_entry[entry]] = 1'b1;
      end
      if (3'(entry) < header_count) begin
        contexts_linked = contexts_linked && !in_header_queue[header_entry[entry]];
        in_header_queue[header_entry[entry]] = 1'b1;
      end
    end
    for (int entry = 0; entry < CommandDepth; entry++) begin
      if (2'(entry) < command_count && command_entry[entry].tag[ClassLow+CONTEXT_INDEX_W]) begin
        header_owed[command_entry[entry].tag[ClassLow+:CONTEXT_INDEX_W]] += 2'd1;
      end
      contexts_linked = contexts_linked && (2'(entry) >= command_count ||
          command_entry[entry].tag[WR_TAG_W-1:TagKeepW] == '0);
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      header_owed[ctx] += 2'(unanswered_q[{1'b1, CONTEXT_INDEX_W'(ctx)}]);
      contexts_linked = contexts_linked &&
          unanswered_q[{1'b1, CONTEXT_INDEX_W'(ctx)}] <= CountW'(1) &&
          header_owed[ctx] <= 2'd1 &&
          u_dut.active_q[ctx] == (out_busy_q[ctx] &&
                                  !(ctx_release && ctx_release_index == CONTEXT_INDEX_W'(ctx))) &&
          (!in_line_queue[ctx] || (u_dut.active_q[ctx] && !in_header_queue[ctx] &&
                                   header_owed[ctx] == '0)) &&
          (!in_header_queue[ctx] || (u_dut.active_q[ctx] && u_dut.ended_q[ctx] &&
                                     header_owed[ctx] == '0 && located_q[ctx])) &&
          (header_owed[ctx] == '0 || (u_dut.active_q[ctx] && u_dut.ended_q[ctx] &&
                                      located_q[ctx])) &&
          (in_line_queue[ctx] || (u_dut.pending_beats_q[ctx] == '0 && !u_dut.issued_q[ctx])) &&
          (!in_line_queue[ctx] || (out_open_q && out_ctx_q == CONTEXT_INDEX_W'(ctx)) ||
           u_dut.ended_q[ctx]) &&
          (!u_dut.active_q[ctx] || in_line_queue[ctx] || in_header_queue[ctx] ||
           header_owed[ctx] != '0) &&
          u_dut.valid_beats_q[ctx] <= 16'd2 && u_dut.pending_beats_q[ctx] <= 16'd2 &&
          (!u_dut.issued_q[ctx] ||
           (in_line_queue[ctx] && 16'(u_dut.issued_beats_q) <= u_dut.pending_beats_q[ctx])) &&
          (!located_q[ctx] || u_dut.expected_beats_q[ctx] <= 16'd2) &&
          (!u_dut.address_ready_q[ctx] || located_q[ctx]) &&
          (!u_dut.overflow_q[ctx] || overflow_seen_q || events.overflow);
    end
    contexts_linked = contexts_linked &&
        (!ctx_release || (out_busy_q[ctx_release_index] && !u_dut.active_q[ctx_release_index])) &&
        (!out_open_q || (in_line_queue[out_ctx_q] && !u_dut.ended_q[out_ctx_q] &&
                         line_entry[line_count-1'b1] == out_ctx_q &&
                         u_dut.valid_beats_q[out_ctx_q] <= 16'(out_beats_q) &&
                         u_dut.pending_beats_q[out_ctx_q] <= 16'(out_beats_q))) &&
        (!start_pending_q || (!out_busy_q[start_ctx_q] && !out_open_q)) &&
        (u_dut.issued_q == '0 || u_dut.settle_q != '0) &&
        (!events.overflow || (u_dut.overflow_q & u_dut.active_q) != '0) &&
        (!u_dut.head_loaded_q || (line_count != '0 && located_q[line_entry[0]])) &&
        (u_dut.issued_q & (u_dut.issued_q - 1'b1)) == '0 &&
        (!u_dut.address_a_valid_q || (u_dut.address_a_count_q <= COUNT_W'(3) &&
                                     u_dut.address_a_decimation_q == '0)) &&
        (!u_dut.address_b_valid_q || u_dut.address_b_depths_q <= COUNT_W'(3)) &&
        !u_dut.end_pending_q;
  end

  // Every beat held in the FIFO is either pending at its line or owed by a
  // burst in the order queue
  always_comb begin
    order_beats  = '0;
    beats_linked = 1'b1;
    for (int entry = 0; entry < OrderDepth; entry++) begin
      if (3'(entry) < order_count) begin
        if (!order_entry[entry].header) order_beats += 8'(order_entry[entry].beats);
        beats_linked = beats_linked && order_entry[entry].beats != '0 &&
            order_entry[entry].beats <= 9'd16 &&
            (!order_entry[entry].header ||
             (order_entry[entry].beats == 9'd1 && located_q[order_entry[entry].ctx]));
      end
    end
    if (order_count != '0 && !order_entry[0].header) order_beats -= 8'(u_dut.beat_index_q);
    pending_beats = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      pending_beats += 8'(u_dut.pending_beats_q[ctx]) -
          (u_dut.issued_q[ctx] ? 8'(u_dut.issued_beats_q) : 8'd0);
    end
    beats_linked = beats_linked &&
        (order_count == '0 ? u_dut.beat_index_q == '0
                           : u_dut.beat_index_q < order_entry[0].beats) &&
        32'(held_q) <= FifoBeats && 8'(held_q) == pending_beats + order_beats &&
        (!u_dut.read_valid_q || !u_dut.read_header_q || located_q[u_dut.read_ctx_q]);
  end

  // The marker is in exactly one place once given: dropped, in the FIFO, in
  // the read register, in the beat buffer or gone to the AXI master
  always_comb begin
    marker_linked = 1'b1;
    for (int entry = 0; entry < BufferDepth; entry++) begin
      if (3'(entry) < buffer_count) begin
        if (buffer_marker_q && buffer_marker_ahead_q == 3'(entry)) begin
          marker_linked = marker_linked &&
              buffer_entry[entry].data == marker_beat(fifo_marker_halfword_q);
        end else begin
          marker_linked = marker_linked && markers_in(buffer_entry[entry].data) == '0;
        end
      end
    end
    marker_linked = marker_linked &&
        (!fifo_marker_q || fifo_marker_ahead_q < held_q) &&
        (!marker_read_q || (u_dut.read_valid_q && !u_dut.read_header_q)) &&
        (!buffer_marker_q || 3'(buffer_marker_ahead_q) < buffer_count) &&
        (!marker_dropped_q || overflow_seen_q || events.overflow) &&
        data_markers_q <= 2'd1 &&
        (marker_given_q ? 3'(marker_dropped_q) + 3'(fifo_marker_q) + 3'(marker_read_q) +
                          3'(buffer_marker_q) + 3'(data_markers_q) == 3'd1
                        : !marker_dropped_q && !fifo_marker_q && !marker_read_q &&
                          !buffer_marker_q && data_markers_q == '0);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      // What the FIFO, the packer and the AXI master assume of the writer
      fifo_write_room : assert (!(fifo_write && u_dut.fifo_full));
      fifo_read_held : assert (!(fifo_read && u_dut.fifo_empty));
      release_of_ended_line :
      assert (!ctx_release ||
          (out_busy_q[ctx_release_index] && !(out_open_q && out_ctx_q == ctx_release_index)));
      tag_top_zero : assert (!wr_cmd_valid || wr_cmd.tag[WR_TAG_W-1:TagKeepW] == '0);

      // The marker leaves towards the AXI master at most once, only after it
      // was given, and by the time the writer is idle unless a beat was dropped
      data_marker_caused : assert (data_markers_q <= 2'(marker_given_q));
      data_marker_delivered :
      assert (busy || overflow_seen_q || data_markers_q == 2'(marker_given_q));

      queues_link : assert (queues_linked);
      contexts_link : assert (contexts_linked);
      beats_link : assert (beats_linked);
      marker_link : assert (marker_linked);
    end
  end

endmodule
