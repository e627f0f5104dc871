// Formal harness: capture lines through the output writer, with the capture reader played here.
module ubf_formal_capture_writer
  import ubf_pkg::*;
#(
    // Assert the header ordering and status (capture_marker.sby) instead of the beat flow
    parameter bit MarkerProof = 1'b0
) (
    input logic                         clk,
    input logic                         rst_n,
    // Capture firings and their line contexts, as the sequencer takes them
    input logic                         start_i,
    input logic [  CONTEXT_INDEX_W-1:0] start_ctx_i,
    input logic [       AXI_ADDR_W-1:0] start_base_i,
    input logic [CAPTURE_POSITION_W-1:0] start_position_i,
    input logic [          COUNT_W-1:0] start_count_i,
    input logic [          FRAME_W-1:0] start_frame_i,
    input logic [   FIRING_INDEX_W-1:0] start_firing_i,
    input logic [          ANGLE_W-1:0] start_angle_i,
    input logic                         start_frame_end_i,
    input logic [      LINE_SLOT_W-1:0] start_slot_i,
    // Reader side
    input logic                         raise_i,
    input logic                         stop_i,
    input logic                         stop_overflow_i,
    input logic                         beat_i,
    input logic [      AXI_DATA_W-9:0] beat_data_i,
    input logic                         end_i,
    // AXI master side
    input logic                         wr_cmd_ready_i,
    input logic                         wr_data_ready_i,
    input logic                         resp_valid_i,
    input logic                         resp_error_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam int unsigned BlockBeats = capture_block_beats(Cfg);
  localparam int unsigned BurstBeats = Cfg.capture_burst_beats;
  localparam int unsigned FifoBeats = Cfg.fifo_beats;
  localparam int unsigned HeldW = $clog2(FifoBeats + 1);
  localparam int unsigned BlocksW = CAPTURE_BLOCKS_W;
  localparam int unsigned BeatsW = 15;
  localparam int unsigned SeqW = 16;
  localparam int unsigned TagW = 7;
  localparam int unsigned ClassLow = FIRING_INDEX_W;
  localparam int unsigned ClassW = CONTEXT_INDEX_W + 1;
  localparam int unsigned ResponseDepth = 4;
  localparam int unsigned ResponseCountW = 3;
  // The longest capture of the Interface specification has 4,097 blocks
  localparam int unsigned MaxBlocks = 4097;

  typedef logic [SeqW-1:0] seq_t;

  // Reset in the first cycle, free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx;
  ubf_capture_request_t capture_request;
  logic capture_grant;
  logic capture_beat_valid;
  logic [AXI_DATA_W-1:0] capture_beat;
  ubf_capture_end_t capture_end;
  logic ctx_release;
  logic [CONTEXT_INDEX_W-1:0] ctx_release_index;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  ubf_wr_cmd_t wr_cmd;
  logic wr_data_valid;
  ubf_wr_data_t wr_data;
  logic wr_resp_valid;
  ubf_wr_resp_t wr_resp;
  ubf_events_t events;
  logic busy;

  ubf_output_writer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sample_i            ('0),
      .line_ctx_i          (line_ctx),
      .ctx_release_o       (ctx_release),
      .ctx_release_index_o (ctx_release_index),
      .line_open_o         (),
      .line_end_o          (),
      .sums_ready_i        ('1),
      .sums_done_i         ('1),
      .capture_request_i   (capture_request),
      .capture_grant_o     (capture_grant),
      .capture_beat_valid_i(capture_beat_valid),
      .capture_beat_i      (capture_beat),
      .capture_end_i       (capture_end),
      .line_in_flight_i    (1'b0),
      .wr_cmd_valid_o      (wr_cmd_valid),
      .wr_cmd_ready_i      (wr_cmd_ready),
      .wr_cmd_o            (wr_cmd),
      .wr_data_valid_o     (wr_data_valid),
      .wr_data_ready_i     (wr_data_ready_i),
      .wr_data_o           (wr_data),
      .wr_resp_valid_i     (wr_resp_valid),
      .wr_resp_i           (wr_resp),
      .events_o            (events),
      .busy_o              (busy)
  );

  // ---------------------------------------------------------------------------
  // Line contexts
  // ---------------------------------------------------------------------------

  // A context is taken at the start of a capture and held until the writer
  // releases it. Fields the writer does not use for a capture stay zero, and
  // the stride too, so the block address is the base.
  logic [CONTEXTS-1:0] held_q;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] base_q;
  logic [CONTEXTS-1:0][CAPTURE_POSITION_W-1:0] position_q;
  logic [CONTEXTS-1:0][COUNT_W-1:0] count_q;
  logic [CONTEXTS-1:0][FRAME_W-1:0] frame_q;
  logic [CONTEXTS-1:0][FIRING_INDEX_W-1:0] firing_q;
  logic [CONTEXTS-1:0][ANGLE_W-1:0] angle_q;
  logic [CONTEXTS-1:0] frame_end_q;
  logic [CONTEXTS-1:0][LINE_SLOT_W-1:0] slot_q;

  always_comb begin
    line_ctx = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      line_ctx[ctx].capture = 1'b1;
      line_ctx[ctx].capture_position = position_q[ctx];
      line_ctx[ctx].sample_count = count_q[ctx];
      line_ctx[ctx].frame = frame_q[ctx];
      line_ctx[ctx].firing_index = firing_q[ctx];
      line_ctx[ctx].angle = angle_q[ctx];
      line_ctx[ctx].frame_end = frame_end_q[ctx];
      line_ctx[ctx].line_slot = slot_q[ctx];
      line_ctx[ctx].settings.output_base = base_q[ctx];
    end
  end

  // ---------------------------------------------------------------------------
  // Capture reader
  // ---------------------------------------------------------------------------

  // One capture at a time, from its start to the cycle after its end pulse.
  // No beamformed line is written here, so no earlier line is ever in flight.
  // The request is a register that rises freely once the capture is open and
  // is held until its grant arrives, a cycle after the writer's decision. It
  // is low in the cycle after a grant and falls otherwise only to stop, as
  // the reader's request does at the overflow limit. The writer may have
  // decided on the request in the cycle it falls, so every grant is counted
  // and the end waits for it. Beats come at any time after the cycle of their
  // block's grant, never more than granted, and the end follows the stop and
  // the last beat.
  logic open_q;
  logic [CONTEXT_INDEX_W-1:0] ctx_q;
  logic request_q;
  logic request_open_q;
  logic stopped_q;
  logic stop_overflow_q;
  logic end_q;
  logic [CONTEXTS-1:0][BlocksW-1:0] blocks_q;
  logic [CONTEXTS-1:0][BeatsW-1:0] beats_q;
  seq_t in_count_q;
  logic [CONTEXTS-1:0] header_sent_q;

  logic start;
  logic grant;
  logic stop;
  logic beat;
  logic end_go;
  logic [BeatsW-1:0] owed;

  assign start = start_i && !open_q && !end_q && !held_q[start_ctx_i];
  assign grant = capture_grant;
  assign stop = stop_i && open_q && !stopped_q;
  assign owed = BeatsW'(blocks_q[ctx_q]) * BeatsW'(BlockBeats) - beats_q[ctx_q];
  assign beat = beat_i && open_q && owed != '0;
  assign end_go = end_i && open_q && stopped_q && !request_q && !grant && owed == BeatsW'(beat);

  assign capture_request.valid = request_q;
  assign capture_request.ctx = ctx_q;
  assign capture_beat_valid = beat;
  assign capture_beat = {1'b1, in_count_q[TagW-1:0], beat_data_i};

  always_comb begin
    capture_end = '0;
    capture_end.valid = end_q;
    capture_end.ctx = ctx_q;
    capture_end.overflow = stop_overflow_q || blocks_q[ctx_q] == '0;
    capture_end.blocks = blocks_q[ctx_q];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      ctx_q <= '0;
      request_q <= 1'b0;
      request_open_q <= 1'b0;
      stopped_q <= 1'b0;
      stop_overflow_q <= 1'b0;
      end_q <= 1'b0;
      in_count_q <= '0;
    end else begin
      end_q <= end_go;
      if (start) begin
        open_q <= 1'b1;
        ctx_q <= start_ctx_i;
        stopped_q <= 1'b0;
        stop_overflow_q <= 1'b0;
      end
      if (end_go) open_q <= 1'b0;
      if (stop) begin
        stopped_q <= 1'b1;
        stop_overflow_q <= stop_overflow_i;
      end
      request_q <= open_q && !stop && !stopped_q &&
          (request_q ? !grant : raise_i && 32'(blocks_q[ctx_q]) < MaxBlocks);
      request_open_q <= request_q && !grant;
      if (beat) in_count_q <= in_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI master side
  // ---------------------------------------------------------------------------

  // Commands are answered in the order they were taken, each only once its
  // burst's last W beat has gone, as AXI pairs W bursts with AW in order. A
  // header is answered only after its own beat has gone, which the harness
  // knows by the header's place on W. Beats may lead their commands. The AXI
  // side holds at most four commands unanswered.
  logic [ResponseDepth-1:0][ClassW-1:0] response_entry_q;
  logic [1:0] response_head_q;
  logic [ResponseCountW-1:0] response_count_q;
  logic [3:0] lasts_ahead_q;
  logic command_taken;
  logic beat_taken;
  logic [ClassW-1:0] command_class;
  logic [ClassW-1:0] response_class;

  assign wr_cmd_ready = wr_cmd_ready_i && 32'(response_count_q) < ResponseDepth;
  assign command_taken = wr_cmd_valid && wr_cmd_ready;
  assign beat_taken = wr_data_valid && wr_data_ready_i;
  assign command_class = wr_cmd.tag[ClassLow+:ClassW];
  assign response_class = response_entry_q[response_head_q];
  assign wr_resp_valid = resp_valid_i && response_count_q != '0 && lasts_ahead_q != '0 &&
      (!response_class[CONTEXT_INDEX_W] || header_sent_q[response_class[CONTEXT_INDEX_W-1:0]]);

  always_comb begin
    wr_resp = '0;
    wr_resp.error = resp_error_i;
    wr_resp.tag[ClassLow+:ClassW] = response_class;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_entry_q <= '0;
      response_head_q <= '0;
      response_count_q <= '0;
      lasts_ahead_q <= '0;
    end else begin
      if (command_taken) begin
        response_entry_q[response_head_q+2'(response_count_q)] <= command_class;
      end
      if (wr_resp_valid) response_head_q <= response_head_q + 1'b1;
      response_count_q <= response_count_q + ResponseCountW'(command_taken) -
          ResponseCountW'(wr_resp_valid);
      lasts_ahead_q <= lasts_ahead_q + 4'(beat_taken && wr_data.last) - 4'(wr_resp_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Output FIFO, as output_fifo.sby proves it
  // ---------------------------------------------------------------------------

  // Its flags and read data are cut in the .sby. Every FIFO write here is a
  // capture beat, and the k-th read returns the k-th write, so the read data
  // carry the read's own number in the tag bits. The other bits are free.
  logic fifo_write;
  logic fifo_read;
  logic [HeldW-1:0] fill_q;
  logic [TagW-1:0] writes_q;
  logic [TagW-1:0] reads_q;
  logic [TagW-1:0] read_tag_q;

  assign fifo_write = u_dut.fifo_write;
  assign fifo_read = u_dut.fifo_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      writes_q <= '0;
      reads_q <= '0;
      read_tag_q <= '0;
    end else begin
      fill_q <= fill_q + HeldW'(fifo_write) - HeldW'(fifo_read);
      if (fifo_write) writes_q <= writes_q + 1'b1;
      if (fifo_read) begin
        reads_q <= reads_q + 1'b1;
        read_tag_q <= reads_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lines as the harness sees them
  // ---------------------------------------------------------------------------

  // Contexts in start order, whose headers have not yet gone on W
  logic [CONTEXTS-1:0][CONTEXT_INDEX_W-1:0] header_order_q;
  logic [CONTEXT_INDEX_W-1:0] header_head_q;
  logic [2:0] header_count_q;

  logic [CONTEXTS-1:0] ended_q;
  logic [CONTEXTS-1:0] end_overflow_q;
  logic [CONTEXTS-1:0] write_error_q;
  logic [CONTEXTS-1:0] header_taken_q;
  logic [CONTEXTS-1:0] header_answered_q;
  logic [CONTEXTS-1:0] located_q;
  logic [CONTEXTS-1:0][BeatsW-1:0] commanded_q;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] next_address_q;
  logic [CONTEXTS-1:0][SeqW-1:0] first_q;
  seq_t out_count_q;

  logic [CONTEXT_INDEX_W-1:0] command_ctx;
  logic command_header;
  logic [8:0] command_beats;
  logic [8:0] command_room;
  logic data_out;
  logic header_out;
  logic [CONTEXT_INDEX_W-1:0] header_ctx;
  logic [AXI_DATA_W-1:0] header_expected;
  logic response_data;
  logic [CONTEXT_INDEX_W-1:0] response_ctx;
  logic [CONTEXTS-1:0] data_unanswered;

  assign command_ctx = wr_cmd.tag[ClassLow+:CONTEXT_INDEX_W];
  assign command_header = wr_cmd.tag[ClassLow+CONTEXT_INDEX_W];
  assign command_beats = 9'(wr_cmd.len) + 9'd1;
  assign command_room = 9'd256 - {1'b0, wr_cmd.addr[11:4]};
  assign data_out = beat_taken && wr_data.data[AXI_DATA_W-1];
  assign header_out = beat_taken && !wr_data.data[AXI_DATA_W-1];
  assign header_ctx = header_order_q[header_head_q];
  assign response_data = wr_resp_valid && !response_class[CONTEXT_INDEX_W];
  assign response_ctx = response_class[CONTEXT_INDEX_W-1:0];

  // Data bursts answered or not, by the AXI side's queue
  always_comb begin
    data_unanswered = '0;
    for (int entry = 0; entry < ResponseDepth; entry++) begin
      if (ResponseCountW'(entry) < response_count_q &&
          !response_entry_q[response_head_q+2'(entry)][CONTEXT_INDEX_W]) begin
        data_unanswered[response_entry_q[response_head_q+2'(entry)][CONTEXT_INDEX_W-1:0]] = 1'b1;
      end
    end
  end

  // The capture header of the Interface specification, section Raw channel capture
  always_comb begin
    header_expected = '0;
    header_expected[19:0] = 20'(blocks_q[header_ctx]) * 20'(BlockBeats);
    header_expected[41:32] = firing_q[header_ctx];
    header_expected[45:42] = angle_q[header_ctx];
    header_expected[47] = frame_end_q[header_ctx];
    header_expected[57:48] = slot_q[header_ctx];
    header_expected[63] = 1'b1;
    header_expected[64] = end_overflow_q[header_ctx];
    header_expected[65] = write_error_q[header_ctx];
    header_expected[95:80] = frame_q[header_ctx];
    header_expected[108:96] = blocks_q[header_ctx];
    header_expected[111:109] = position_q[header_ctx];
    header_expected[126:112] = count_q[header_ctx];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      base_q <= '0;
      position_q <= '0;
      count_q <= '0;
      frame_q <= '0;
      firing_q <= '0;
      angle_q <= '0;
      frame_end_q <= '0;
      slot_q <= '0;
      blocks_q <= '0;
      beats_q <= '0;
      header_order_q <= '0;
      header_head_q <= '0;
      header_count_q <= '0;
      ended_q <= '0;
      end_overflow_q <= '0;
      write_error_q <= '0;
      header_taken_q <= '0;
      header_sent_q <= '0;
      header_answered_q <= '0;
      located_q <= '0;
      commanded_q <= '0;
      next_address_q <= '0;
      first_q <= '0;
      out_count_q <= '0;
    end else begin
      // Start
      if (ctx_release) held_q[ctx_release_index] <= 1'b0;
      if (start) begin
        held_q[start_ctx_i] <= 1'b1;
        base_q[start_ctx_i] <= start_base_i;
        position_q[start_ctx_i] <= start_position_i;
        count_q[start_ctx_i] <= start_count_i;
        frame_q[start_ctx_i] <= start_frame_i;
        firing_q[start_ctx_i] <= start_firing_i;
        angle_q[start_ctx_i] <= start_angle_i;
        frame_end_q[start_ctx_i] <= start_frame_end_i;
        slot_q[start_ctx_i] <= start_slot_i;
        blocks_q[start_ctx_i] <= '0;
        beats_q[start_ctx_i] <= '0;
        ended_q[start_ctx_i] <= 1'b0;
        end_overflow_q[start_ctx_i] <= 1'b0;
        write_error_q[start_ctx_i] <= 1'b0;
        header_taken_q[start_ctx_i] <= 1'b0;
        header_sent_q[start_ctx_i] <= 1'b0;
        header_answered_q[start_ctx_i] <= 1'b0;
        commanded_q[start_ctx_i] <= '0;
        next_address_q[start_ctx_i] <= {start_base_i[AXI_ADDR_W-1:4], 4'b0} +
            AXI_ADDR_W'(AXI_BEAT_BYTES);
        first_q[start_ctx_i] <= in_count_q;
        header_order_q[header_head_q+2'(header_count_q)] <= start_ctx_i;
      end

      // Blocks, beats and the end
      if (grant) blocks_q[ctx_q] <= blocks_q[ctx_q] + 1'b1;
      if (beat) beats_q[ctx_q] <= beats_q[ctx_q] + 1'b1;
      if (end_q) begin
        ended_q[ctx_q] <= 1'b1;
        end_overflow_q[ctx_q] <= capture_end.overflow;
      end

      // Commands and responses
      if (command_taken) begin
        if (command_header) begin
          header_taken_q[command_ctx] <= 1'b1;
        end else begin
          commanded_q[command_ctx] <= commanded_q[command_ctx] + BeatsW'(command_beats);
          next_address_q[command_ctx] <= next_address_q[command_ctx] + {command_beats, 4'b0};
        end
      end
      if (response_data && wr_resp.error) write_error_q[response_ctx] <= 1'b1;
      if (wr_resp_valid && response_class[CONTEXT_INDEX_W]) header_answered_q[response_ctx] <= 1'b1;
      located_q <= (located_q | u_dut.context_located) &
          ~(CONTEXTS'(start) << start_ctx_i);

      // W
      if (data_out) out_count_q <= out_count_q + 1'b1;
      if (header_out) begin
        header_head_q <= header_head_q + 1'b1;
        header_sent_q[header_ctx] <= 1'b1;
      end
      header_count_q <= header_count_q + 3'(start) - 3'(header_out);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

`ifdef FORMAL
  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // The FIFO's cut outputs
  always_comb begin
    fifo_flags : assume (u_dut.fifo_full == (32'(fill_q) == FifoBeats) &&
                         u_dut.fifo_empty == (fill_q == '0));
    fifo_data : assume (u_dut.fifo_rdata[AXI_DATA_W-1-:TagW+1] == {1'b1, read_tag_q});
  end
`endif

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

  function automatic logic [AXI_DATA_W-1:0] header_of(input logic [CONTEXT_INDEX_W-1:0] ctx);
    logic [AXI_DATA_W-1:0] header;
    header = '0;
    header[19:0] = 20'(blocks_q[ctx]) * 20'(BlockBeats);
    header[41:32] = firing_q[ctx];
    header[45:42] = angle_q[ctx];
    header[47] = frame_end_q[ctx];
    header[57:48] = slot_q[ctx];
    header[63] = 1'b1;
    header[64] = end_overflow_q[ctx];
    header[65] = write_error_q[ctx];
    header[95:80] = frame_q[ctx];
    header[108:96] = blocks_q[ctx];
    header[111:109] = position_q[ctx];
    header[126:112] = count_q[ctx];
    return header;
  endfunction

  // Burst length cap at an address, as the burst former works it out
  function automatic logic [8:0] burst_cap_of(input logic [AXI_ADDR_W-1:0] address);
    logic [8:0] room;
    room = 9'd256 - {1'b0, address[11:4]};
    return (room < 9'(BurstBeats)) ? room : 9'(BurstBeats);
  endfunction

  function automatic logic [AXI_ADDR_W-1:0] block_address(input logic [CONTEXT_INDEX_W-1:0] ctx);
    return {base_q[ctx][AXI_ADDR_W-1:4], 4'b0};
  endfunction

  logic [LineDepth-1:0][CONTEXT_INDEX_W-1:0] line_entry;
  logic [LineDepth-1:0][CONTEXT_INDEX_W-1:0] header_entry;
  order_t [OrderDepth-1:0] order_entry;
  ubf_wr_cmd_t [CommandDepth-1:0] command_entry;
  ubf_wr_data_t [BufferDepth-1:0] buffer_entry;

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
  logic [2:0] header_queue_count;
  logic [2:0] order_count;
  logic [1:0] command_count;
  logic [2:0] buffer_count;

  assign line_count = 3'(u_dut.u_line_queue.count_q);
  assign header_queue_count = 3'(u_dut.u_header_queue.count_q);
  assign order_count = 3'(u_dut.u_order_queue.count_q);
  assign command_count = 2'(u_dut.u_command_queue.count_q);
  assign buffer_count = 3'(u_dut.u_beat_buffer.count_q);

  logic queues_linked;
  logic capture_linked;
  logic lines_linked;
  logic commands_linked;
  logic beats_linked;
  logic headers_linked;

  // Queue pointers and counts agree
  assign queues_linked =
      line_count <= 3'(LineDepth) &&
      u_dut.u_line_queue.write_pointer_q == u_dut.u_line_queue.read_pointer_q + 2'(line_count) &&
      header_queue_count <= 3'(LineDepth) &&
      u_dut.u_header_queue.write_pointer_q ==
      u_dut.u_header_queue.read_pointer_q + 2'(header_queue_count) &&
      order_count <= 3'(OrderDepth) &&
      u_dut.u_order_queue.write_pointer_q == u_dut.u_order_queue.read_pointer_q + 2'(order_count) &&
      command_count <= 2'(CommandDepth) &&
      u_dut.u_command_queue.write_pointer_q ==
      u_dut.u_command_queue.read_pointer_q + 1'(command_count) &&
      buffer_count <= 3'(BufferDepth) &&
      u_dut.u_beat_buffer.write_pointer_q == u_dut.u_beat_buffer.read_pointer_q + 2'(buffer_count) &&
      32'(u_dut.buffer_used_q) == 32'(buffer_count) + 32'(u_dut.read_valid_q) &&
      32'(u_dut.buffer_used_q) <= BufferDepth &&
      u_dut.settle_q <= 2'd2 && 32'(u_dut.burst_cap_q) <= BurstBeats &&
      32'(u_dut.issued_beats_q) <= BurstBeats &&
      (u_dut.burst_cap_q != '0 || !u_dut.head_loaded_q) &&
      response_count_q <= ResponseCountW'(ResponseDepth) && header_count_q <= 3'(CONTEXTS) &&
      !u_dut.start_valid && !u_dut.beat_valid;

  // The reader's capture against the writer's grant and claim registers
  logic [CONTEXT_INDEX_W-1:0] pending_ctx;

  assign pending_ctx = u_dut.end_pending_ctx_q;
  assign capture_linked =
      32'(u_dut.claimed_q) <= FifoBeats &&
      32'(u_dut.claimed_q) == 32'(fill_q) + 32'(u_dut.capture_write_q) + 32'(owed) &&
      (!u_dut.room_free_q || 32'(u_dut.claimed_q) + BlockBeats <= FifoBeats) &&
      32'(fill_q) <= FifoBeats &&
      TagW'(in_count_q) == writes_q + TagW'(u_dut.capture_write_q) &&
      (!u_dut.capture_write_q ||
       u_dut.beat_data[AXI_DATA_W-1-:TagW+1] == {1'b1, writes_q}) &&
      writes_q - reads_q == TagW'(fill_q) &&
      (!u_dut.grant_q || (open_q && request_open_q && u_dut.grant_ctx_q == ctx_q &&
                          32'(u_dut.claimed_q) + BlockBeats <= FifoBeats &&
                          (u_dut.grant_opens_q || (u_dut.active_q[ctx_q] &&
                                                   blocks_q[ctx_q] != '0)))) &&
      (!u_dut.grant_opens_q || (u_dut.grant_q && !u_dut.active_q[ctx_q] &&
                                blocks_q[ctx_q] == '0)) &&
      (!request_open_q || open_q) && (!u_dut.grant_q || request_q || stopped_q) &&
      (!u_dut.capture_write_q || (u_dut.capture_ctx_q == ctx_q && u_dut.active_q[ctx_q] &&
                                  !u_dut.ended_q[ctx_q] && (open_q || end_q))) &&
      (!open_q || held_q[ctx_q]) && (!end_q || (held_q[ctx_q] && !open_q)) &&
      (!(open_q || end_q) || !u_dut.active_q[ctx_q] || u_dut.ended_q[ctx_q] ||
       u_dut.capture_ctx_q == ctx_q) &&
      (!request_q || (open_q && !stopped_q)) &&
      (!(open_q || end_q) || (header_count_q != '0 &&
                              header_order_q[header_head_q+2'(header_count_q-1'b1)] == ctx_q)) &&
      (!end_q || owed == '0) &&
      (!u_dut.end_pending_q || (held_q[pending_ctx] && ended_q[pending_ctx] &&
                                blocks_q[pending_ctx] == '0 && !u_dut.active_q[pending_ctx] &&
                                u_dut.end_pending_overflow_q && end_overflow_q[pending_ctx] &&
                                (ctx_q == pending_ctx || blocks_q[ctx_q] == '0) &&
                                !u_dut.grant_q && !u_dut.capture_write_q && !open_q && !end_q &&
                                u_dut.order_free_q[pending_ctx])) &&
      (!u_dut.address_a_valid_q || u_dut.address_a_stride_q == '0) &&
      (!u_dut.address_b_valid_q || (u_dut.address_b_low_q == '0 && u_dut.address_b_high_q == '0)) &&
      (!u_dut.address_a_valid_q || (u_dut.active_q[u_dut.address_a_ctx_q] &&
                                   !located_q[u_dut.address_a_ctx_q] &&
                                   u_dut.address_a_base_q == block_address(u_dut.address_a_ctx_q))) &&
      (!u_dut.address_b_valid_q || (u_dut.active_q[u_dut.address_b_ctx_q] &&
                                   !located_q[u_dut.address_b_ctx_q] &&
                                   u_dut.address_b_base_q == block_address(u_dut.address_b_ctx_q))) &&
      !(u_dut.address_a_valid_q && u_dut.address_b_valid_q &&
        u_dut.address_a_ctx_q == u_dut.address_b_ctx_q);

  // Each context's line, in the writer and in the harness
  logic [CONTEXTS-1:0] in_line_queue;
  logic [CONTEXTS-1:0] in_header_queue;
  logic [CONTEXTS-1:0][1:0] header_commands;
  logic [CONTEXTS-1:0][2:0] data_commands;
  logic [CONTEXTS-1:0][BeatsW-1:0] queued_beats;
  logic [CONTEXTS-1:0][AXI_ADDR_W-1:0] queued_address;
  logic [CONTEXTS-1:0][2:0] answers_owed;
  logic [CONTEXTS-1:0][2:0] header_answers_owed;

  always_comb begin
    in_line_queue = '0;
    in_header_queue = '0;
    header_commands = '0;
    data_commands = '0;
    queued_beats = '0;
    queued_address = next_address_q;
    answers_owed = '0;
    header_answers_owed = '0;
    lines_linked = 1'b1;
    commands_linked = 1'b1;
    for (int entry = 0; entry < LineDepth; entry++) begin
      if (3'(entry) < line_count) begin
        lines_linked = lines_linked && !in_line_queue[line_entry[entry]];
        in_line_queue[line_entry[entry]] = 1'b1;
      end
      if (3'(entry) < header_queue_count) begin
        lines_linked = lines_linked && !in_header_queue[header_entry[entry]];
        in_header_queue[header_entry[entry]] = 1'b1;
      end
    end
    for (int entry = 0; entry < CommandDepth; entry++) begin
      if (2'(entry) < command_count) begin
        if (command_entry[entry].tag[ClassLow+CONTEXT_INDEX_W]) begin
          header_commands[command_entry[entry].tag[ClassLow+:CONTEXT_INDEX_W]] += 2'd1;
          commands_linked = commands_linked && command_entry[entry].len == '0 &&
              command_entry[entry].addr ==
              block_address(command_entry[entry].tag[ClassLow+:CONTEXT_INDEX_W]);
        end else begin
          commands_linked = commands_linked &&
              header_commands[command_entry[entry].tag[ClassLow+:CONTEXT_INDEX_W]] == '0 &&
              command_entry[entry].addr ==
              queued_address[command_entry[entry].tag[ClassLow+:CONTEXT_INDEX_W]] &&
              32'(command_entry[entry].len) < BurstBeats &&
              {1'b0, command_entry[entry].addr[11:4]} + 9'(command_entry[entry].len) < 9'd256;
          data_commands[command_entry[entry].tag[ClassLow+:CONTEXT_INDEX_W]] += 3'd1;
          queued_beats[command_entry[entry].tag[ClassLow+:CONTEXT_INDEX_W]] +=
              BeatsW'(command_entry[entry].len) + 1'b1;
          queued_address[command_entry[entry].tag[ClassLow+:CONTEXT_INDEX_W]] +=
              {20'(command_entry[entry].len) + 20'd1, 4'b0};
        end
        commands_linked = commands_linked &&
            command_entry[entry].tag[WR_TAG_W-1:ClassLow+ClassW] == '0;
      end
    end
    for (int entry = 0; entry < ResponseDepth; entry++) begin
      if (ResponseCountW'(entry) < response_count_q) begin
        if (response_entry_q[response_head_q+2'(entry)][CONTEXT_INDEX_W]) begin
          header_answers_owed[response_entry_q[response_head_q+2'(entry)][CONTEXT_INDEX_W-1:0]] += 3'd1;
        end else begin
          answers_owed[response_entry_q[response_head_q+2'(entry)][CONTEXT_INDEX_W-1:0]] += 3'd1;
        end
      end
    end
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      lines_linked = lines_linked &&
          // a line is in the writer from its open to its header's answer
          (!u_dut.active_q[ctx] || (held_q[ctx] && !header_answered_q[ctx])) &&
          (!held_q[ctx] || header_answered_q[ctx] || u_dut.active_q[ctx] ||
           (u_dut.grant_opens_q && u_dut.grant_ctx_q == CONTEXT_INDEX_W'(ctx)) ||
           (u_dut.end_pending_q && pending_ctx == CONTEXT_INDEX_W'(ctx)) ||
           (blocks_q[ctx] == '0 && !ended_q[ctx] && (open_q || end_q) &&
            ctx_q == CONTEXT_INDEX_W'(ctx))) &&
          (!header_answered_q[ctx] || !held_q[ctx] ||
           (header_sent_q[ctx] && header_taken_q[ctx] && ctx_release &&
            ctx_release_index == CONTEXT_INDEX_W'(ctx))) &&
          (!ctx_release || (ctx_release_index != CONTEXT_INDEX_W'(ctx)) || header_answered_q[ctx]) &&
          (u_dut.active_q[ctx] || (beats_q[ctx] == '0 && commanded_q[ctx] == '0) ||
           header_answered_q[ctx]);
      // not yet open in the writer
      if (!u_dut.active_q[ctx] && held_q[ctx] && !header_answered_q[ctx]) begin
        lines_linked = lines_linked && beats_q[ctx] == '0 && commanded_q[ctx] == '0 &&
            !header_taken_q[ctx] && !header_sent_q[ctx] && !located_q[ctx] &&
            !write_error_q[ctx] && header_commands[ctx] == '0 && data_commands[ctx] == '0 &&
            answers_owed[ctx] == '0 && !in_line_queue[ctx] && !in_header_queue[ctx] &&
            next_address_q[ctx] == block_address(ctx) + AXI_ADDR_W'(AXI_BEAT_BYTES) &&
            u_dut.pending_beats_q[ctx] == '0 && !u_dut.issued_q[ctx];
      end
      if (u_dut.active_q[ctx]) begin
        lines_linked = lines_linked && u_dut.valid_beats_q[ctx] == 16'(blocks_q[ctx]);
        lines_linked = lines_linked && u_dut.ended_q[ctx] == ended_q[ctx] &&
            u_dut.overflow_q[ctx] == (ended_q[ctx] && end_overflow_q[ctx]) &&
            u_dut.write_error_q[ctx] == write_error_q[ctx] &&
            (!u_dut.address_ready_q[ctx] || located_q[ctx]);
        lines_linked = lines_linked &&
            16'(u_dut.pending_beats_q[ctx]) -
            (u_dut.issued_q[ctx] ? 16'(u_dut.issued_beats_q) : 16'd0) +
            16'(commanded_q[ctx]) + 16'(queued_beats[ctx]) +
            16'(u_dut.capture_write_q && u_dut.capture_ctx_q == CONTEXT_INDEX_W'(ctx)) ==
            16'(beats_q[ctx]);
        lines_linked = lines_linked &&
            32'(u_dut.open_bursts_q[ctx]) + 32'(u_dut.issued_q[ctx]) ==
            32'(data_commands[ctx]) + 32'(answers_owed[ctx]);
      end
      lines_linked = lines_linked &&
          (!located_q[ctx] || u_dut.line_address_q[ctx] == block_address(ctx)) &&
          (!located_q[ctx] || u_dut.active_q[ctx] || header_answered_q[ctx]) &&
          (u_dut.active_q[ctx] || (u_dut.pending_beats_q[ctx] == '0 && !u_dut.issued_q[ctx] &&
                                   u_dut.open_bursts_q[ctx] == '0 && data_commands[ctx] == '0 &&
                                   answers_owed[ctx] == '0)) &&
          (in_line_queue[ctx] || (u_dut.pending_beats_q[ctx] == '0 && !u_dut.issued_q[ctx])) &&
          32'(u_dut.pending_beats_q[ctx]) <= 32'(fill_q) &&
          (!u_dut.issued_q[ctx] ||
           (in_line_queue[ctx] && 16'(u_dut.issued_beats_q) <= 16'(u_dut.pending_beats_q[ctx]))) &&
          // where the line is on its way out
          (!in_line_queue[ctx] || (u_dut.head_loaded_q && line_entry[0] == CONTEXT_INDEX_W'(ctx)) ||
           (commanded_q[ctx] == '0 && queued_beats[ctx] == '0 && !u_dut.issued_q[ctx] &&
            next_address_q[ctx] == block_address(ctx) + AXI_ADDR_W'(AXI_BEAT_BYTES))) &&
          (!in_line_queue[ctx] || (u_dut.active_q[ctx] && !in_header_queue[ctx] &&
                                   header_commands[ctx] == '0 && !header_taken_q[ctx])) &&
          (!in_header_queue[ctx] || (u_dut.active_q[ctx] && ended_q[ctx] && located_q[ctx] &&
                                     header_commands[ctx] == '0 && !header_taken_q[ctx] &&
                                     32'(commanded_q[ctx]) + 32'(queued_beats[ctx]) ==
                                     32'(beats_q[ctx]))) &&
          (header_commands[ctx] == '0 || (header_commands[ctx] == 2'd1 && u_dut.active_q[ctx] &&
                                          ended_q[ctx] && located_q[ctx] && !header_taken_q[ctx] &&
                                          commanded_q[ctx] == beats_q[ctx] &&
                                          data_commands[ctx] == '0 && answers_owed[ctx] == '0 &&
                                          u_dut.open_bursts_q[ctx] == '0)) &&
          (!header_taken_q[ctx] || !held_q[ctx] || (ended_q[ctx] && located_q[ctx] &&
                                    commanded_q[ctx] == beats_q[ctx] &&
                                    data_commands[ctx] == '0 && answers_owed[ctx] == '0 &&
                                    u_dut.open_bursts_q[ctx] == '0)) &&
          header_answers_owed[ctx] == 3'(header_taken_q[ctx] && !header_answered_q[ctx]) &&
          (!u_dut.active_q[ctx] || in_line_queue[ctx] || in_header_queue[ctx] ||
           header_commands[ctx] != '0 || header_taken_q[ctx]) &&
          (!header_sent_q[ctx] || header_taken_q[ctx] || header_commands[ctx] != '0) &&
          (!in_line_queue[ctx] || !ended_q[ctx] || 32'(u_dut.valid_beats_q[ctx]) < MaxBlocks + 1);
    end
    lines_linked = lines_linked &&
        (u_dut.issued_q == '0 || u_dut.settle_q != '0) &&
        (u_dut.issued_q & (u_dut.issued_q - 1'b1)) == '0 &&
        (!u_dut.head_loaded_q || (line_count != '0 && located_q[line_entry[0]] &&
                                  u_dut.burst_address_q +
                                  (u_dut.address_step_q ? {23'(u_dut.issued_beats_q), 4'b0} : '0) ==
                                  queued_address[line_entry[0]])) &&
        (!u_dut.address_step_q || (u_dut.head_loaded_q && u_dut.issued_q != '0)) &&
        (u_dut.settle_q != 2'd1 || !u_dut.address_step_q) &&
        (u_dut.settle_q != '0 || !u_dut.head_loaded_q ||
         u_dut.burst_cap_q == burst_cap_of(u_dut.burst_address_q)) &&
        (u_dut.issued_q == '0 || u_dut.address_step_q) &&
        (!(open_q || end_q) || u_dut.active_q[ctx_q] || blocks_q[ctx_q] == '0 ||
         u_dut.grant_opens_q) &&
        (!(open_q || end_q) || blocks_q[ctx_q] == '0 || u_dut.grant_opens_q ||
         (in_line_queue[ctx_q] && line_entry[line_count-1'b1] == ctx_q &&
          (!ended_q[ctx_q] || end_q)));
  end

  // Captures one at a time: every line held but the open one has ended with
  // all its beats
  logic reader_linked;
  logic [CONTEXT_INDEX_W-1:0] line_ctx_at;
  seq_t stream_end;


  always_comb begin
    reader_linked = !(open_q || end_q) || blocks_q[ctx_q] != '0 ||
        (!header_taken_q[ctx_q] && !header_sent_q[ctx_q] && !located_q[ctx_q]);
    line_ctx_at = '0;
    stream_end = out_count_q;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (held_q[ctx] && !((open_q || end_q) && ctx_q == CONTEXT_INDEX_W'(ctx))) begin
        reader_linked = reader_linked && ended_q[ctx] &&
            beats_q[ctx] == BeatsW'(blocks_q[ctx]) * BeatsW'(BlockBeats);
      end
      if (!held_q[ctx]) begin
        reader_linked = reader_linked && !u_dut.active_q[ctx] && !in_line_queue[ctx] &&
            !in_header_queue[ctx] && header_commands[ctx] == '0 && answers_owed[ctx] == '0 &&
            data_commands[ctx] == '0 && u_dut.pending_beats_q[ctx] == '0 && !u_dut.issued_q[ctx] &&
            header_answers_owed[ctx] == '0;
      end
    end
    // Lines sit back to back in the beat stream, in start order
    for (int entry = 0; entry < CONTEXTS; entry++) begin
      if (3'(entry) < header_count_q) begin
        line_ctx_at = header_order_q[header_head_q+2'(entry)];
        reader_linked = reader_linked && held_q[line_ctx_at] && !header_sent_q[line_ctx_at] &&
            (entry == 0 || first_q[line_ctx_at] == stream_end);
        for (int other = 0; other < entry; other++) begin
          reader_linked = reader_linked && header_order_q[header_head_q+2'(other)] != line_ctx_at;
        end
        stream_end = first_q[line_ctx_at] + SeqW'(beats_q[line_ctx_at]);
      end
    end
    reader_linked = reader_linked && (header_count_q == '0 || stream_end == in_count_q);
    reader_linked = reader_linked && (!(open_q || end_q) || !ended_q[ctx_q]) &&
        (open_q || owed == '0) && (!stopped_q || !request_q) &&
        32'(blocks_q[ctx_q]) + 32'(request_q || u_dut.grant_q) <= MaxBlocks &&
        32'(beats_q[ctx_q]) <= 32'(blocks_q[ctx_q]) * BlockBeats;
  end

  // Beats: the FIFO holds those pending at their lines and those still owed
  // by data bursts in the order queue, and their tags run on from the beats
  // already on W through the beat buffer and the read register
  logic [7:0] order_beats;
  logic [7:0] pending_beats;
  logic [TagW-1:0] buffer_tag;
  logic [2:0] buffer_data;
  logic [4:0] headers_matched;

  always_comb begin
    order_beats  = '0;
    beats_linked = 1'b1;
    for (int entry = 0; entry < OrderDepth; entry++) begin
      if (3'(entry) < order_count) begin
        if (!order_entry[entry].header) order_beats += 8'(order_entry[entry].beats);
        beats_linked = beats_linked && order_entry[entry].beats != '0 &&
            32'(order_entry[entry].beats) <= BurstBeats &&
            (!order_entry[entry].header || order_entry[entry].beats == 9'd1);
      end
    end
    if (order_count != '0 && !order_entry[0].header) order_beats -= 8'(u_dut.beat_index_q);
    pending_beats = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      pending_beats += 8'(u_dut.pending_beats_q[ctx]) -
          (u_dut.issued_q[ctx] ? 8'(u_dut.issued_beats_q) : 8'd0);
    end
    buffer_tag = out_count_q[TagW-1:0];
    buffer_data = '0;
    for (int entry = 0; entry < BufferDepth; entry++) begin
      if (3'(entry) < buffer_count && buffer_entry[entry].data[AXI_DATA_W-1]) begin
        beats_linked = beats_linked && buffer_entry[entry].data[AXI_DATA_W-2-:TagW] == buffer_tag;
        buffer_tag += 1'b1;
        buffer_data += 1'b1;
      end
    end
    beats_linked = beats_linked &&
        (order_count == '0 ? u_dut.beat_index_q == '0
                           : u_dut.beat_index_q < order_entry[0].beats) &&
        8'(fill_q) == pending_beats + order_beats &&
        (!u_dut.read_valid_q || u_dut.read_header_q || read_tag_q == buffer_tag) &&
        reads_q == buffer_tag + TagW'(u_dut.read_valid_q && !u_dut.read_header_q) &&
        in_count_q - out_count_q == SeqW'(u_dut.capture_write_q) + SeqW'(fill_q) +
                                    SeqW'(u_dut.read_valid_q && !u_dut.read_header_q) +
                                    SeqW'(buffer_data);
  end

  // Headers: those in the beat buffer, the read register and the order queue
  // follow the contexts in start order, and each carries its line's header
  logic [1:0] header_place;

  always_comb begin
    header_place = header_head_q;
    headers_matched = '0;
    headers_linked = 1'b1;
    for (int entry = 0; entry < BufferDepth; entry++) begin
      if (3'(entry) < buffer_count) begin
        if (!buffer_entry[entry].data[AXI_DATA_W-1]) begin
          headers_linked = headers_linked && buffer_entry[entry].last &&
              buffer_entry[entry].data == header_of(header_order_q[header_place]) &&
              ended_q[header_order_q[header_place]] && held_q[header_order_q[header_place]] &&
              !header_sent_q[header_order_q[header_place]] &&
              (header_taken_q[header_order_q[header_place]] ||
               header_commands[header_order_q[header_place]] != '0);
          header_place += 1'b1;
          headers_matched += 1'b1;
        end
      end
    end
    if (u_dut.read_valid_q) begin
      if (u_dut.read_header_q) begin
        headers_linked = headers_linked && u_dut.read_last_q &&
            u_dut.read_ctx_q == header_order_q[header_place] &&
            u_dut.active_q[u_dut.read_ctx_q] && ended_q[u_dut.read_ctx_q] &&
            located_q[u_dut.read_ctx_q] && !header_sent_q[u_dut.read_ctx_q] &&
            (header_taken_q[u_dut.read_ctx_q] || header_commands[u_dut.read_ctx_q] != '0) &&
            u_dut.valid_beats_q[u_dut.read_ctx_q] == 16'(blocks_q[u_dut.read_ctx_q]);
        header_place += 1'b1;
        headers_matched += 1'b1;
      end
    end
    for (int entry = 0; entry < OrderDepth; entry++) begin
      if (3'(entry) < order_count) begin
        if (order_entry[entry].header) begin
          headers_linked = headers_linked && order_entry[entry].ctx == header_order_q[header_place] &&
              u_dut.active_q[order_entry[entry].ctx] && ended_q[order_entry[entry].ctx] &&
              located_q[order_entry[entry].ctx] && !header_sent_q[order_entry[entry].ctx] &&
              (header_taken_q[order_entry[entry].ctx] ||
               header_commands[order_entry[entry].ctx] != '0);
          header_place += 1'b1;
          headers_matched += 1'b1;
        end
      end
    end
    for (int entry = 0; entry < LineDepth; entry++) begin
      if (3'(entry) < header_queue_count) begin
        headers_linked = headers_linked && header_entry[entry] == header_order_q[header_place];
        header_place += 1'b1;
        headers_matched += 1'b1;
      end
    end
    for (int entry = 0; entry < LineDepth; entry++) begin
      if (3'(entry) < line_count) begin
        headers_linked = headers_linked && line_entry[entry] == header_order_q[header_place];
        header_place += 1'b1;
        headers_matched += 1'b1;
      end
    end
    if (u_dut.end_pending_q) begin
      headers_linked = headers_linked && pending_ctx == header_order_q[header_place];
      header_place += 1'b1;
      headers_matched += 1'b1;
    end
    if ((open_q || end_q) && (u_dut.grant_opens_q || blocks_q[ctx_q] == '0) &&
        !(u_dut.end_pending_q && pending_ctx == ctx_q)) begin
      headers_linked = headers_linked && ctx_q == header_order_q[header_place];
      headers_matched += 1'b1;
    end
    headers_linked = headers_linked && headers_matched == 5'(header_count_q);
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // What the FIFO and the reader rely on
  logic fifo_room_kept;
  logic fifo_read_of_held;
  logic fifo_write_in_order;
  logic grant_with_request;

  assign fifo_room_kept = !(fifo_write && 32'(fill_q) == FifoBeats);
  assign fifo_read_of_held = !(fifo_read && fill_q == '0);
  assign fifo_write_in_order = !fifo_write ||
      u_dut.beat_data[AXI_DATA_W-1-:TagW+1] == {1'b1, writes_q};
  assign grant_with_request = !capture_grant || request_open_q;

  // Beats on W, in order and once
  logic beat_caused;
  logic beat_in_order;
  logic beats_delivered;

  assign beat_caused = !data_out || out_count_q != in_count_q;
  assign beat_in_order = !data_out || wr_data.data[AXI_DATA_W-2-:TagW] == out_count_q[TagW-1:0];
  assign beats_delivered = busy || open_q || end_q || out_count_q == in_count_q;

  // Commands inside the line, the header last
  logic data_command_in_line;
  logic header_command_last;

  assign data_command_in_line = !wr_cmd_valid || command_header ||
      (held_q[command_ctx] && !header_taken_q[command_ctx] &&
       wr_cmd.addr == next_address_q[command_ctx] && 32'(command_beats) <= BurstBeats &&
       command_beats <= command_room &&
       16'(commanded_q[command_ctx]) + 16'(command_beats) <= 16'(beats_q[command_ctx]));
  assign header_command_last = !wr_cmd_valid || !command_header ||
      (held_q[command_ctx] && ended_q[command_ctx] && !header_taken_q[command_ctx] &&
       commanded_q[command_ctx] == beats_q[command_ctx] && wr_cmd.len == '0 &&
       wr_cmd.addr == {base_q[command_ctx][AXI_ADDR_W-1:4], 4'b0});

  // The header beat on W, after every data beat of its line
  logic header_counts;
  logic header_fields;

  assign header_counts = !header_out ||
      (header_count_q != '0 && ended_q[header_ctx] &&
       wr_data.data[19:0] == header_expected[19:0] &&
       wr_data.data[108:96] == header_expected[108:96] && wr_data.data[63] && wr_data.last);
  assign header_fields = !header_out ||
      (wr_data.data[AXI_DATA_W-1:66] == header_expected[AXI_DATA_W-1:66] &&
       wr_data.data[63:20] == header_expected[63:20]);

  // The header's command after the last data response, and its status
  logic header_after_responses;
  logic header_status;

  assign header_after_responses = !wr_cmd_valid || !command_header ||
      (ended_q[command_ctx] && commanded_q[command_ctx] == beats_q[command_ctx] &&
       !data_unanswered[command_ctx]);
  assign header_status = !header_out ||
      (header_count_q != '0 && ended_q[header_ctx] &&
       wr_data.data[65:64] == header_expected[65:64]);

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      fifo_room : assert (fifo_room_kept);
      fifo_read_held : assert (fifo_read_of_held);
      fifo_write_order : assert (fifo_write_in_order);
      queues_link : assert (queues_linked);
      capture_link : assert (capture_linked);
      reader_link : assert (reader_linked);
      lines_link : assert (lines_linked);
      commands_link : assert (commands_linked);
      beats_link : assert (beats_linked);
      headers_link : assert (headers_linked);
      if (!MarkerProof) begin
        capture_grant_with_request : assert (grant_with_request);
        capture_beat_caused : assert (beat_caused);
        capture_beat_in_order : assert (beat_in_order);
        capture_beats_delivered : assert (beats_delivered);
        capture_data_command_in_line : assert (data_command_in_line);
        capture_header_command_last : assert (header_command_last);
        capture_header_counts : assert (header_counts);
        capture_header_fields : assert (header_fields);
      end else begin
        capture_header_after_responses : assert (header_after_responses);
        capture_header_status : assert (header_status);
      end
    end
  end

`ifndef FORMAL
  capture_grant_with_request_sva :
  assert property (@(posedge clk) disable iff (!rst_n) capture_grant |-> request_open_q);

  capture_beat_caused_sva :
  assert property (@(posedge clk) disable iff (!rst_n) data_out |-> out_count_q != in_count_q);

  capture_beat_in_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_out |-> wr_data.data[AXI_DATA_W-2-:TagW] == out_count_q[TagW-1:0]);

  capture_beats_delivered_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy && !open_q && !end_q |-> out_count_q == in_count_q);

  capture_data_command_in_line_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid && !command_header |-> data_command_in_line);

  capture_header_command_last_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid && command_header |-> header_command_last);

  capture_header_counts_sva :
  assert property (@(posedge clk) disable iff (!rst_n) header_out |-> header_counts);

  capture_header_fields_sva :
  assert property (@(posedge clk) disable iff (!rst_n) header_out |-> header_fields);

  capture_header_after_responses_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cmd_valid && command_header |-> header_after_responses);

  capture_header_status_sva :
  assert property (@(posedge clk) disable iff (!rst_n) header_out |-> header_status);

  // The real FIFO returns what the proof's model gives
  fifo_model_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.read_valid_q && !u_dut.read_header_q |->
      u_dut.fifo_rdata[AXI_DATA_W-1-:TagW+1] == {1'b1, read_tag_q});

  fifo_write_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_write |-> fifo_write_in_order);
`endif

endmodule
