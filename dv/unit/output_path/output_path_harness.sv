// One build of the output writer and AXI master against a memory model, with
// beamformed lines and capture lines.
module output_path_harness
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned Seed = 1,
    parameter string Name = "large",
    parameter bit RunSizing = 1'b1
) (
    input  logic clk,
    output logic done_o,
    output int   failures_o
);

  localparam int unsigned Beams = Cfg.beams;
  localparam int unsigned WriteBursts = Cfg.write_bursts;
  // The latency shrinks with the outstanding bursts of the build, so that the
  // proof build's two bursts drain at the rate of the shipped builds' sixteen
  localparam int unsigned MaxLatency = 1200 * Cfg.write_bursts / 16;
  localparam int unsigned StallCycles = 2048;
  localparam int unsigned BlockBeats = capture_block_beats(Cfg);
  localparam int unsigned CaptureBurstBeats = Cfg.capture_burst_beats;
  localparam int unsigned FifoBlocks = Cfg.fifo_beats / BlockBeats;

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------

  class rng_t;
    int unsigned state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 1;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      return low + next() % (high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return (next() % 100) < percent;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Expected line, built from the line layout alone
  // ---------------------------------------------------------------------------

  class line_t;
    int id;
    int ctx;
    ubf_line_ctx_t context_value;
    bit [31:0] address;
    int depths;
    int expected_beats;
    bit window_error;
    bit data_error;
    bit header_error;
    bit expect_overflow;
    bit allow_overflow;
    logic [2*OUT_SAMPLE_W-1:0] samples[$];
    logic [7:0] bytes[$];
    bit got_write_error;
    int data_bursts_accepted;
    int data_bursts_answered;
    // Capture lines: blocks planned and delivered, and the next data burst
    bit capture;
    int planned_blocks;
    int blocks;
    bit capture_overflow;
    bit [31:0] next_burst;
    int beats_left;
    int last_beat_cycle = -1;
  endclass

  rng_t source_rng = new(Seed);
  rng_t memory_rng = new(Seed * 7 + 3);

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic rst_n;
  ubf_out_sample_t sample;
  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx;
  logic ctx_release;
  logic [CONTEXT_INDEX_W-1:0] ctx_release_index;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  ubf_wr_cmd_t wr_cmd;
  logic wr_data_valid;
  logic wr_data_ready;
  ubf_wr_data_t wr_data;
  logic wr_resp_valid;
  ubf_wr_resp_t wr_resp;
  ubf_events_t writer_events;
  ubf_events_t axi_events;
  ubf_error_capture_t write_error_capture;
  ubf_error_capture_t read_error_capture;
  logic writer_busy;
  logic axi_busy;
  axi_req_t axi_req;
  axi_resp_t axi_resp;
  ubf_capture_request_t capture_request;
  logic capture_grant;
  logic capture_beat_valid;
  logic [AXI_DATA_W-1:0] capture_beat;
  ubf_capture_end_t capture_end;
  logic line_in_flight;

  ubf_output_writer #(
      .Cfg(Cfg)
  ) u_writer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sample_i            (sample),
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
      .line_in_flight_i    (line_in_flight),
      .wr_cmd_valid_o      (wr_cmd_valid),
      .wr_cmd_ready_i      (wr_cmd_ready),
      .wr_cmd_o            (wr_cmd),
      .wr_data_valid_o     (wr_data_valid),
      .wr_data_ready_i     (wr_data_ready),
      .wr_data_o           (wr_data),
      .wr_resp_valid_i     (wr_resp_valid),
      .wr_resp_i           (wr_resp),
      .events_o            (writer_events),
      .busy_o              (writer_busy)
  );

  ubf_axi_master #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_resp_t(axi_resp_t)
  ) u_axi_master (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wr_cmd_valid_i       (wr_cmd_valid),
      .wr_cmd_ready_o       (wr_cmd_ready),
      .wr_cmd_i             (wr_cmd),
      .wr_data_valid_i      (wr_data_valid),
      .wr_data_ready_o      (wr_data_ready),
      .wr_data_i            (wr_data),
      .wr_resp_valid_o      (wr_resp_valid),
      .wr_resp_o            (wr_resp),
      .rd_cmd_valid_i       (1'b0),
      .rd_cmd_ready_o       (),
      .rd_cmd_i             ('0),
      .rd_data_valid_o      (),
      .rd_data_o            (),
      .axi_req_o            (axi_req),
      .axi_resp_i           (axi_resp),
      .events_o             (axi_events),
      .write_error_capture_o(write_error_capture),
      .read_error_capture_o (read_error_capture),
      .busy_o               (axi_busy)
  );

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  int failures = 0;
  int cycle = 0;
  int lines_started = 0;
  int lines_checked = 0;
  int overflow_lines = 0;
  int overflow_events = 0;
  int line_done_events = 0;
  int write_error_events = 0;
  int data_errors_sent = 0;
  int header_errors_sent = 0;
  int boundary_splits = 0;
  int empty_lines = 0;
  int max_open = 0;
  int packing_seen[2][4];
  int peak_fifo = 0;
  int early_beat_count = 0;
  int sizing_peak_fifo = 0;
  int capture_lines = 0;
  int capture_overflows = 0;
  int capture_empty_lines = 0;
  int capture_grants = 0;
  int capture_data_errors = 0;
  int capture_boundary_splits = 0;
  int capture_length_splits = 0;
  int capture_end_bursts = 0;
  int capture_long_bursts = 0;
  int capture_held_behind_line = 0;
  int stall_grants = 0;
  int last_header_id = -1;
  bit measuring_sizing = 0;
  line_t open_lines[CONTEXTS];
  bit context_busy[CONTEXTS];
  bit in_reset;
  bit checking = 0;
  bit after_reset;

  // Memory model state
  logic [127:0] memory[bit [31:0]];
  int write_count[bit [31:0]];
  int ready_percent = 100;
  int latency_min = 0;
  int latency_max = 0;
  int error_percent = 0;
  bit stall = 0;

  typedef struct {
    bit [31:0] address;
    int beats;
    int received;
  } burst_t;

  typedef struct {
    int due;
    bit error;
    bit [31:0] address;
    int firing_index;
  } response_t;

  burst_t address_queue[$];
  response_t response_queue[$];
  response_t error_queue[$];
  int outstanding = 0;
  int last_due = 0;

  task automatic fail(input string message);
    failures++;
    $display("[%s] cycle %0d: %s", Name, cycle, message);
  endtask

  function automatic int count_open();
    int open = 0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) open += context_busy[ctx];
    return open;
  endfunction

  function automatic int line_of_address(input bit [31:0] address);
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (context_busy[ctx] && address >= open_lines[ctx].address &&
          address < open_lines[ctx].address + 16 * (open_lines[ctx].expected_beats + 1)) begin
        return ctx;
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (count_open() > max_open) max_open = count_open();
    if (int'(u_writer.u_fifo.count_q) > peak_fifo) peak_fifo = int'(u_writer.u_fifo.count_q);
    if (measuring_sizing && int'(u_writer.u_fifo.count_q) > sizing_peak_fifo) begin
      sizing_peak_fifo = int'(u_writer.u_fifo.count_q);
    end
  end

  // ---------------------------------------------------------------------------
  // AXI memory model and protocol checks
  // ---------------------------------------------------------------------------

  axi_ax_t aw_previous;
  axi_w_t w_previous;
  logic aw_waiting;
  logic w_waiting;
  logic aw_taken;
  axi_w_t early_beats[$];

  // One W beat into the oldest accepted burst that still waits for data
  task automatic take_beat(input axi_w_t beat);
    bit [31:0] beat_address;
    beat_address = address_queue[0].address + 16 * address_queue[0].received;
    if (beat.strb != '1) fail("W strobes not all set");
    memory[beat_address] = beat.data;
    if (write_count.exists(beat_address)) write_count[beat_address]++;
    else write_count[beat_address] = 1;
    address_queue[0].received++;
    if (beat.last != (address_queue[0].received == address_queue[0].beats)) begin
      fail("WLAST does not match AWLEN");
    end
    if (address_queue[0].received == address_queue[0].beats) begin
      response_t response;
      int ctx;
      int due;
      ctx = line_of_address(address_queue[0].address);
      due = cycle + int'(memory_rng.range(latency_min, latency_max));
      if (due < last_due) due = last_due;
      last_due = due;
      response.due = due;
      response.address = address_queue[0].address;
      response.error = memory_rng.chance(error_percent);
      response.firing_index = -1;
      if (ctx >= 0) begin
        bit header;
        header = (address_queue[0].address == open_lines[ctx].address);
        response.firing_index = int'(open_lines[ctx].context_value.firing_index);
        if (header && open_lines[ctx].header_error) response.error = 1'b1;
        if (!header && open_lines[ctx].data_error &&
            address_queue[0].address == open_lines[ctx].address + 16) begin
          response.error = 1'b1;
        end
        if (response.error && !header) open_lines[ctx].got_write_error = 1'b1;
        if (response.error) begin
          if (header) header_errors_sent++;
          else data_errors_sent++;
        end
      end else begin
        fail($sformatf("burst at %h outside every open line block", address_queue[0].address));
      end
      response_queue.push_back(response);
      void'(address_queue.pop_front());
    end
  endtask

  // A capture burst is exactly as long as the three limits allow: the 4 KB
  // boundary, the configured burst length and the line's last data beat
  task automatic check_capture_burst(input line_t line, input axi_ax_t aw);
    int room;
    int expected;
    room = (4096 - int'(line.next_burst[11:0])) / 16;
    expected = int'(CaptureBurstBeats);
    if (room < expected) expected = room;
    if (line.beats_left < expected) expected = line.beats_left;
    if (aw.addr != line.next_burst || int'(aw.len) + 1 != expected) begin
      fail($sformatf(
           "capture line %0d: burst at %h of %0d beats, expected %h and %0d",
           line.id,
           aw.addr,
           int'(aw.len) + 1,
           line.next_burst,
           expected
           ));
    end
    if (expected == line.beats_left) capture_end_bursts++;
    else if (expected == room) capture_boundary_splits++;
    else capture_length_splits++;
    if (expected > 16) capture_long_bursts++;
    line.next_burst = aw.addr + 16 * (int'(aw.len) + 1);
    line.beats_left -= int'(aw.len) + 1;
  endtask

  always @(posedge clk) begin
    if (checking && (!rst_n || after_reset)) begin
      if (axi_req.aw_valid || axi_req.w_valid || axi_req.ar_valid) begin
        fail("valid asserted during reset or in the first cycle after it");
      end
    end

    if (!rst_n) begin
      axi_resp <= '0;
      address_queue.delete();
      early_beats.delete();
      response_queue.delete();
      outstanding = 0;
      last_due = 0;
      aw_waiting <= 1'b0;
      w_waiting  <= 1'b0;
    end else begin
      // Stability while waiting
      if (aw_waiting && (!axi_req.aw_valid || axi_req.aw != aw_previous)) begin
        fail("AW dropped or changed before ready");
      end
      if (w_waiting && (!axi_req.w_valid || axi_req.w != w_previous)) begin
        fail("W dropped or changed before ready");
      end
      aw_waiting  <= axi_req.aw_valid && !axi_resp.aw_ready;
      w_waiting   <= axi_req.w_valid && !axi_resp.w_ready;
      aw_previous <= axi_req.aw;
      w_previous  <= axi_req.w;

      // Write address
      aw_taken = axi_req.aw_valid && axi_resp.aw_ready;
      if (aw_taken) begin
        burst_t burst;
        if (axi_req.aw.id != '0 || axi_req.aw.size != 3'd4 || axi_req.aw.burst != 2'b01 ||
            axi_req.aw.cache != 4'b0011 || axi_req.aw.prot != '0 || axi_req.aw.lock ||
            32'(axi_req.aw.len) >= ((CaptureBurstBeats > 16) ? CaptureBurstBeats : 16) ||
            axi_req.aw.addr[3:0] != '0) begin
          fail($sformatf("bad AW attributes %p", axi_req.aw));
        end
        if ({20'd0, axi_req.aw.addr[11:0]} + 16 * (32'(axi_req.aw.len) + 1) > 4096) begin
          fail($sformatf("burst at %h len %0d crosses 4 KB", axi_req.aw.addr, axi_req.aw.len));
        end
        if ((axi_req.aw.addr[11:0] + 16 * (32'(axi_req.aw.len) + 1)) % 4096 == 0 &&
            axi_req.aw.len != 8'd15 && line_of_address(
                axi_req.aw.addr
            ) >= 0 && !open_lines[line_of_address(
                axi_req.aw.addr
            )].capture) begin
          boundary_splits++;
        end
        if ($test$plusargs("verbose")) begin
          $display("[%s] cycle %0d: AW %h len %0d", Name, cycle, axi_req.aw.addr, axi_req.aw.len);
        end
        begin
          int ctx;
          ctx = line_of_address(axi_req.aw.addr);
          if (ctx >= 0 && axi_req.aw.addr == open_lines[ctx].address) begin
            if (open_lines[ctx].data_bursts_answered != open_lines[ctx].data_bursts_accepted) begin
              fail($sformatf(
                   "header of line %0d issued before its data responses", open_lines[ctx].id));
            end
            if (open_lines[ctx].id <= last_header_id) begin
              fail($sformatf(
                   "header of line %0d after that of line %0d", open_lines[ctx].id, last_header_id
                   ));
            end
            last_header_id = open_lines[ctx].id;
            if (open_lines[ctx].capture && open_lines[ctx].beats_left != 0) begin
              fail($sformatf(
                   "capture line %0d: header with %0d beats not yet in bursts",
                   open_lines[ctx].id,
                   open_lines[ctx].beats_left
                   ));
            end
          end else if (ctx >= 0) begin
            open_lines[ctx].data_bursts_accepted++;
            if (open_lines[ctx].capture) check_capture_burst(open_lines[ctx], axi_req.aw);
            else if (axi_req.aw.len > 8'd15) fail("beamformed burst longer than 16 beats");
          end
        end
        burst.address = axi_req.aw.addr;
        burst.beats = int'(axi_req.aw.len) + 1;
        burst.received = 0;
        address_queue.push_back(burst);
        outstanding++;
        if (outstanding > WriteBursts) begin
          fail($sformatf("more than %0d bursts outstanding", WriteBursts));
        end
        while (early_beats.size() != 0) take_beat(early_beats.pop_front());
      end

      // Write data. A beat may come before the AW handshake of its burst, but
      // not before that AW is on the bus, and it waits here for the handshake.
      if (axi_req.w_valid && axi_resp.w_ready) begin
        if (address_queue.size() != 0) begin
          take_beat(axi_req.w);
        end else if (!axi_req.aw_valid || aw_taken ||
                     early_beats.size() > int'(axi_req.aw.len)) begin
          fail("W beat ahead of its AW");
        end else begin
          early_beats.push_back(axi_req.w);
          early_beat_count++;
        end
      end

      // Write response
      if (axi_resp.b_valid && axi_req.b_ready) begin
        int ctx;
        ctx = line_of_address(response_queue[0].address);
        if (ctx >= 0 && response_queue[0].address != open_lines[ctx].address) begin
          open_lines[ctx].data_bursts_answered++;
        end
        if (response_queue[0].error) error_queue.push_back(response_queue[0]);
        void'(response_queue.pop_front());
        outstanding--;
      end
      if (axi_resp.b_valid && !axi_req.b_ready) begin
        axi_resp.b_valid <= 1'b1;
      end else if (!stall && response_queue.size() != 0 && response_queue[0].due <= cycle) begin
        axi_resp.b_valid <= 1'b1;
        axi_resp.b.id <= '0;
        axi_resp.b.resp <= response_queue[0].error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else begin
        axi_resp.b_valid <= 1'b0;
      end

      axi_resp.aw_ready <= !stall && memory_rng.chance(ready_percent);
      axi_resp.w_ready  <= !stall && memory_rng.chance(ready_percent);
      axi_resp.ar_ready <= 1'b0;
      axi_resp.r_valid  <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Events, error capture and line checks
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (writer_events.overflow) overflow_events++;
      if (writer_events.line_done) line_done_events++;
      if (axi_events.write_error) begin
        write_error_events++;
        if (error_queue.size() == 0) begin
          fail("write error event without an error response");
        end else begin
          if (write_error_capture.address != error_queue[0].address ||
              int'(write_error_capture.firing_index) != error_queue[0].firing_index) begin
            fail($sformatf(
                 "error capture %h/%0d, expected %h/%0d",
                 write_error_capture.address,
                 write_error_capture.firing_index,
                 error_queue[0].address,
                 error_queue[0].firing_index
                 ));
          end
          void'(error_queue.pop_front());
        end
      end
      begin
        ubf_events_t writer_other;
        ubf_events_t axi_other;
        writer_other = writer_events;
        writer_other.overflow = 1'b0;
        writer_other.line_done = 1'b0;
        axi_other = axi_events;
        axi_other.write_error = 1'b0;
        if (writer_other != '0 || axi_other != '0) fail("unexpected event bit");
      end
      if (read_error_capture != '0) fail("read error capture not zero");
      if (ctx_release) check_line(int'(ctx_release_index));
    end
  end

  function automatic logic [31:0] word_of(input logic [127:0] beat, input int index);
    return beat[32*index+:32];
  endfunction

  task automatic check_line(input int ctx);
    line_t line;
    logic [127:0] header;
    logic [31:0] expected_word[4];
    int valid_beats;
    bit overflow;

    if (!context_busy[ctx]) begin
      fail($sformatf("release of idle context %0d", ctx));
      return;
    end
    line = open_lines[ctx];
    lines_checked++;
    if (line.capture) begin
      check_capture(ctx);
      return;
    end

    if (!write_count.exists(line.address) || write_count[line.address] != 1) begin
      fail($sformatf(
           "line %0d: header written %0d times",
           line.id,
           write_count.exists(
               line.address
           ) ? write_count[line.address] : 0
           ));
      context_busy[ctx] = 0;
      return;
    end
    header = memory[line.address];
    valid_beats = int'(header[15:0]);
    overflow = header[64];

    // Valid length and overflow
    if (valid_beats > line.expected_beats)
      fail($sformatf("line %0d: %0d valid beats of %0d", line.id, valid_beats, line.expected_beats
           ));
    if (overflow != (valid_beats < line.expected_beats)) begin
      fail($sformatf(
           "line %0d: OVERFLOW %0d with %0d of %0d beats",
           line.id,
           overflow,
           valid_beats,
           line.expected_beats
           ));
    end
    if (overflow && !line.allow_overflow) fail($sformatf("line %0d: unexpected overflow", line.id));
    if (!overflow && line.expect_overflow) fail($sformatf("line %0d: overflow missing", line.id));
    if (overflow) overflow_lines++;
    packing_seen[line.context_value.settings.rf_mode][line.context_value.settings.decimation]++;
    if (valid_beats == 0) empty_lines++;

    // Header words
    expected_word[0] = {line.context_value.frame, 16'(valid_beats)};
    expected_word[1] = {
      6'd0,
      line.context_value.line_slot,
      line.context_value.frame_end,
      line.context_value.accumulate,
      line.context_value.angle,
      line.context_value.firing_index
    };
    expected_word[2] = {
      16'(line.expected_beats),
      4'(Beams),
      1'b0,
      line.context_value.settings.decimation,
      line.context_value.settings.rf_mode,
      2'b0,
      1'b0,
      1'b0,
      line.window_error,
      1'b0,
      line.got_write_error,
      overflow
    };
    expected_word[3] = {
      1'b0, line.context_value.sample_count, 2'b0, line.context_value.start_depth
    };
    for (int word = 0; word < 4; word++) begin
      if (word_of(header, word) != expected_word[word]) begin
        fail($sformatf(
             "line %0d: header word %0d is %h, expected %h",
             line.id,
             word,
             word_of(
                 header, word
             ),
             expected_word[word]
             ));
      end
    end

    // Data beats, each written exactly once, none past the valid length
    for (int beat = 0; beat < line.expected_beats; beat++) begin
      bit   [ 31:0] address;
      logic [127:0] expected;
      address = line.address + 16 * (beat + 1);
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        expected[8*byte_index+:8] = line.bytes[16*beat+byte_index];
      end
      if (beat < valid_beats) begin
        if (!write_count.exists(address) || write_count[address] != 1) begin
          fail($sformatf(
               "line %0d: beat %0d written %0d times",
               line.id,
               beat,
               write_count.exists(
                   address
               ) ? write_count[address] : 0
               ));
        end else if (memory[address] !== expected) begin
          fail($sformatf(
               "line %0d: beat %0d is %h, expected %h", line.id, beat, memory[address], expected));
        end
      end else if (write_count.exists(address)) begin
        fail($sformatf("line %0d: beat %0d written past the valid length", line.id, beat));
      end
    end
    context_busy[ctx] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Line source
  // ---------------------------------------------------------------------------

  function automatic bit overlaps_open(input bit [31:0] address, input int bytes);
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (context_busy[ctx]) begin
        longint first = longint'(open_lines[ctx].address);
        longint last = first + 16 * (open_lines[ctx].expected_beats + 1);
        if (longint'(address) < last && longint'(address) + bytes > first) return 1;
      end
    end
    return 0;
  endfunction

  // Builds a line, picks its block address and clears that block in memory.
  function automatic line_t make_line(input bit rf_mode, input int decimation, input int count,
                                      input bit near_boundary);
    line_t line = new();
    int bytes_per_depth;
    int block_bytes;
    bit [31:0] stride;
    bit [31:0] base;
    int slot;

    line.id = lines_started;
    line.context_value = '0;
    line.context_value.firing_index = FIRING_INDEX_W'(source_rng.next());
    line.context_value.frame = FRAME_W'(source_rng.next());
    line.context_value.angle = ANGLE_W'(source_rng.next());
    line.context_value.accumulate = source_rng.chance(50);
    line.context_value.frame_end = source_rng.chance(50);
    line.context_value.sample_count = COUNT_W'(count);
    line.context_value.start_depth = DEPTH_W'(source_rng.range(0, DEPTH_MAX - 1 - count));
    line.context_value.settings.rf_mode = rf_mode;
    line.context_value.settings.decimation = DECIM_W'(decimation);
    line.context_value.settings.gain_shift = GAIN_SHIFT_W'(source_rng.next());
    line.context_value.settings.nco_step = source_rng.next();
    line.depths = rf_mode ? count : (count + (1 << decimation) - 1) / (1 << decimation);
    bytes_per_depth = Beams * (rf_mode ? 2 : 4);
    line.expected_beats = (line.depths * bytes_per_depth + 15) / 16;
    block_bytes = 16 * (line.expected_beats + 1);

    // Block address from base, slot and stride
    do begin
      stride = 32'(block_bytes) + 16 * source_rng.range(0, 256);
      slot   = int'(source_rng.range(0, 1023));
      if (near_boundary) begin
        bit [31:0] target;
        target = (source_rng.range(32'h100, 32'hEFFF) << 12) - 16 * source_rng.range(1, 24);
        base   = target - stride * slot;
      end else begin
        base = source_rng.next() & 32'hFFFF_FFF0;
      end
      line.address = base + stride * slot;
    end while (line.address > 32'hF000_0000 || line.address < 32'h0010_0000 || overlaps_open(
        line.address, block_bytes
    ));
    line.context_value.settings.output_base = base;
    line.context_value.settings.output_stride = stride;
    line.context_value.line_slot = LINE_SLOT_W'(slot);

    for (int beat = 0; beat <= line.expected_beats; beat++) begin
      bit [31:0] address = line.address + 16 * beat;
      if (memory.exists(address)) memory.delete(address);
      if (write_count.exists(address)) write_count.delete(address);
    end

    // Samples and their packed bytes
    for (int depth = 0; depth < line.depths; depth++) begin
      for (int beam = 0; beam < int'(Beams); beam++) begin
        logic [31:0] value = source_rng.next();
        if (rf_mode) value[31:16] = '0;
        line.samples.push_back(value);
        line.bytes.push_back(value[7:0]);
        line.bytes.push_back(value[15:8]);
        if (!rf_mode) begin
          line.bytes.push_back(value[23:16]);
          line.bytes.push_back(value[31:24]);
        end
      end
    end
    while (line.bytes.size() % 16 != 0) line.bytes.push_back(8'h00);
    lines_started++;
    return line;
  endfunction

  bit abort_source = 0;

  // Waits for a free context, opens the line on it and sends its samples.
  // Inputs change on the falling edge, and synchronized says the caller is
  // already there.
  task automatic send_line(input line_t line, input int sample_gap, input int window_percent,
                           input bit synchronized = 0);
    int ctx;
    int free_list[$];

    if (!synchronized) @(negedge clk);
    forever begin
      free_list.delete();
      for (int candidate = 0; candidate < CONTEXTS; candidate++) begin
        if (!context_busy[candidate]) free_list.push_back(candidate);
      end
      if (free_list.size() != 0 || abort_source) break;
      @(negedge clk);
    end
    if (abort_source) return;
    ctx = free_list[source_rng.range(0, free_list.size()-1)];
    line.ctx = ctx;
    open_lines[ctx] = line;
    context_busy[ctx] = 1;
    line_ctx[ctx] = line.context_value;
    if ($test$plusargs("verbose")) begin
      $display("[%s] cycle %0d: line %0d on context %0d, %0d depths, %0d beats at %h", Name, cycle,
               line.id, ctx, line.depths, line.expected_beats, line.address);
    end

    // The line's last step has been taken, and its samples are on their way
    if (flight_lead != 0) begin
      line_in_flight = 1'b1;
      repeat (flight_lead) @(negedge clk);
    end

    for (int depth = 0; depth < line.depths; depth++) begin
      for (int beam = 0; beam < int'(Beams); beam++) begin
        ubf_out_sample_t value;
        if (abort_source) begin
          sample = '0;
          return;
        end
        value = '0;
        value.valid = 1'b1;
        value.beam = 3'(beam);
        value.first = (depth == 0);
        value.last = (depth == line.depths - 1);
        value.ctx = CONTEXT_INDEX_W'(ctx);
        value.data = line.samples[depth*Beams+beam];
        if (value.last && source_rng.chance(window_percent)) begin
          value.window_error = 1'b1;
          line.window_error  = 1'b1;
        end
        sample = value;
        @(negedge clk);
        if (value.last && beam == int'(Beams) - 1) line_in_flight = 1'b0;
        if (sample_gap != 0) begin
          sample = '0;
          repeat (sample_gap) @(negedge clk);
        end
      end
    end
    sample = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Capture source
  // ---------------------------------------------------------------------------

  // Cycles a line is in flight before its first sample, 0 for none
  int flight_lead = 0;

  // A capture line of the given blocks, with random beats, at a block address
  // like a beamformed line's. The header's N and p come from the context.
  function automatic line_t make_capture(input int blocks, input bit near_boundary);
    line_t line = new();
    int block_bytes;
    bit [31:0] stride;
    bit [31:0] base;
    int slot;

    line.id = lines_started;
    line.capture = 1;
    line.planned_blocks = blocks;
    line.blocks = blocks;
    line.context_value = '0;
    line.context_value.capture = 1'b1;
    line.context_value.firing_index = FIRING_INDEX_W'(source_rng.next());
    line.context_value.frame = FRAME_W'(source_rng.next());
    line.context_value.angle = ANGLE_W'(source_rng.next());
    line.context_value.frame_end = source_rng.chance(50);
    line.context_value.capture_position = CAPTURE_POSITION_W'(source_rng.next());
    line.context_value.sample_count = COUNT_W'(source_rng.range(1, 32767));
    line.context_value.settings.rf_mode = source_rng.chance(50);
    line.context_value.settings.decimation = DECIM_W'(source_rng.next());
    line.expected_beats = blocks * int'(BlockBeats);
    line.beats_left = line.expected_beats;
    block_bytes = 16 * (line.expected_beats + 1);

    do begin
      stride = 32'(block_bytes) + 16 * source_rng.range(0, 256);
      slot   = int'(source_rng.range(0, 1023));
      if (near_boundary) begin
        bit [31:0] target;
        target = (source_rng.range(32'h100, 32'hEFFF) << 12) - 16 * source_rng.range(1, 24);
        base   = target - stride * slot;
      end else begin
        base = source_rng.next() & 32'hFFFF_FFF0;
      end
      line.address = base + stride * slot;
    end while (line.address > 32'hE000_0000 || line.address < 32'h0010_0000 || overlaps_open(
        line.address, block_bytes
    ));
    line.context_value.settings.output_base = base;
    line.context_value.settings.output_stride = stride;
    line.context_value.line_slot = LINE_SLOT_W'(slot);
    line.next_burst = line.address + 16;

    for (int beat = 0; beat <= line.expected_beats; beat++) begin
      bit [31:0] address = line.address + 16 * beat;
      if (memory.exists(address)) memory.delete(address);
      if (write_count.exists(address)) write_count.delete(address);
    end
    for (int beat = 0; beat < line.expected_beats; beat++) begin
      logic [127:0] value = {
        source_rng.next(), source_rng.next(), source_rng.next(), source_rng.next()
      };
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        line.bytes.push_back(value[8*byte_index+:8]);
      end
    end
    lines_started++;
    return line;
  endfunction

  // Handshakes of the rising edge, seen from the falling edge after it
  // The grant is a register and answers the request of the cycle before, so
  // the grant rule is checked against the state of that cycle.
  logic grant_taken = 1'b0;
  int capture_owed = 0;
  bit previous_in_flight = 0;
  bit decision_in_flight = 0;
  ubf_capture_request_t decision_request = '0;
  int decision_room = 0;
  int decision_owed = 0;
  int decision_cycle = 0;

  always @(posedge clk) begin
    grant_taken <= capture_grant;
    previous_in_flight <= line_in_flight;
    decision_in_flight <= previous_in_flight;
    decision_request <= capture_request;
    decision_room <= int'(u_writer.u_fifo.count_q);
    decision_owed <= capture_owed;
    decision_cycle <= cycle;
  end

  // The grant rule: room for the block beyond the beats written or owed, and
  // every earlier line's last beat in the FIFO
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (capture_grant && !decision_request.valid) fail("grant without a request");
      if (capture_grant && grant_taken) fail("two grants in a row");
      if (capture_grant) begin
        capture_grants++;
        if (decision_room + decision_owed + int'(BlockBeats) > int'(Cfg.fifo_beats)) begin
          fail($sformatf(
               "grant with %0d beats in the FIFO and %0d owed", decision_room, decision_owed));
        end
        if (decision_in_flight) fail("grant while a line was in flight");
        for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
          if (context_busy[ctx] && ctx != int'(decision_request.ctx) &&
              open_lines[ctx].id < open_lines[decision_request.ctx].id &&
              !(open_lines[ctx].last_beat_cycle >= 0 &&
                decision_cycle >= open_lines[ctx].last_beat_cycle + 1))
          begin
            fail($sformatf(
                 "grant for line %0d before the last beat of line %0d",
                 open_lines[decision_request.ctx].id,
                 open_lines[ctx].id
                 ));
          end
        end
        capture_owed += int'(BlockBeats);
      end
      if (capture_beat_valid) capture_owed--;
      if (capture_owed < 0) fail("capture beat without a grant");
      // A beamformed line's last beat is in the FIFO one cycle after its last sample
      if (sample.valid && sample.last && sample.beam == 3'(Beams - 1) &&
          context_busy[sample.ctx]) begin
        open_lines[sample.ctx].last_beat_cycle = cycle + 1;
      end
      if (capture_end.valid && context_busy[capture_end.ctx]) begin
        open_lines[capture_end.ctx].last_beat_cycle = cycle;
        if (capture_owed != 0) fail("capture end with beats owed");
      end
    end
  end

  // Opens a capture line on a free context, asks for its blocks, delivers
  // their beats with random gaps and ends it. With until_refused the line
  // takes blocks until none is granted for 300 cycles and ends with OVERFLOW.
  task automatic send_capture(input line_t line, input int gap_percent, input bit until_refused = 0,
                              input bit held_first = 0);
    int ctx;
    int free_list[$];
    int granted;
    int sent;
    bit asking_done;

    @(negedge clk);
    forever begin
      free_list.delete();
      for (int candidate = 0; candidate < CONTEXTS; candidate++) begin
        if (!context_busy[candidate]) free_list.push_back(candidate);
      end
      if (free_list.size() != 0) break;
      @(negedge clk);
    end
    ctx = free_list[source_rng.range(0, free_list.size()-1)];
    line.ctx = ctx;
    line.last_beat_cycle = -1;
    open_lines[ctx] = line;
    context_busy[ctx] = 1;
    line_ctx[ctx] = line.context_value;
    if ($test$plusargs("verbose")) begin
      $display("[%s] cycle %0d: capture line %0d on context %0d, %0d blocks at %h", Name, cycle,
               line.id, ctx, line.blocks, line.address);
    end
    @(negedge clk);

    granted = 0;
    sent = 0;
    asking_done = (line.blocks == 0 && !until_refused);
    fork
      // Requests, one grant per block
      begin
        int idle;
        while (!asking_done) begin
          capture_request.valid = 1'b1;
          capture_request.ctx = CONTEXT_INDEX_W'(ctx);
          idle = 0;
          do begin
            @(negedge clk);
            idle++;
          end while (!grant_taken && !(until_refused && idle > 300));
          // A grant can still answer the last cycle of a request that gave up
          if (!grant_taken) begin
            capture_request = '0;
            @(negedge clk);
          end
          if (grant_taken) granted++;
          if (held_first && granted == 1 && grant_taken && idle > 2) capture_held_behind_line++;
          if (until_refused && !grant_taken) begin
            line.blocks = granted;
            line.beats_left = granted * int'(BlockBeats);
            asking_done = 1;
          end else if (!until_refused && granted == line.blocks) begin
            asking_done = 1;
          end
          if (asking_done || source_rng.chance(gap_percent)) begin
            capture_request = '0;
            if (!asking_done) repeat (source_rng.range(1, 20)) @(negedge clk);
          end
        end
        capture_request = '0;
      end
      // Beats of the granted blocks
      begin
        while (!asking_done || sent < granted * int'(BlockBeats)) begin
          if (sent < granted * int'(BlockBeats) && !source_rng.chance(gap_percent)) begin
            capture_beat_valid = 1'b1;
            for (int byte_index = 0; byte_index < 16; byte_index++) begin
              capture_beat[8*byte_index+:8] = line.bytes[16*sent+byte_index];
            end
            sent++;
          end else begin
            capture_beat_valid = 1'b0;
            capture_beat = 'x;
          end
          @(negedge clk);
        end
        capture_beat_valid = 1'b0;
      end
    join

    // The end comes at the earliest in the cycle after the last beat
    if (source_rng.chance(50)) repeat (source_rng.range(1, 4)) @(negedge clk);
    capture_end.valid = 1'b1;
    capture_end.ctx = CONTEXT_INDEX_W'(ctx);
    capture_end.overflow = line.capture_overflow || until_refused;
    capture_end.blocks = CAPTURE_BLOCKS_W'(line.blocks);
    line.capture_overflow = capture_end.overflow;
    @(negedge clk);
    capture_end = '0;
  endtask

  // Capture header and data at the release of the line's context
  task automatic check_capture(input int ctx);
    line_t line;
    logic [127:0] header;
    logic [31:0] expected_word[4];
    int valid_beats;

    line = open_lines[ctx];
    capture_lines++;
    if (!write_count.exists(line.address) || write_count[line.address] != 1) begin
      fail($sformatf(
           "capture line %0d: header written %0d times",
           line.id,
           write_count.exists(
               line.address
           ) ? write_count[line.address] : 0
           ));
      context_busy[ctx] = 0;
      return;
    end
    header = memory[line.address];
    valid_beats = line.blocks * int'(BlockBeats);
    if (line.capture_overflow) capture_overflows++;
    if (line.blocks == 0) capture_empty_lines++;
    if (line.got_write_error) capture_data_errors++;
    expected_word[0] = 32'(valid_beats);
    expected_word[1] = {
      1'b1,
      5'd0,
      line.context_value.line_slot,
      line.context_value.frame_end,
      1'b0,
      line.context_value.angle,
      line.context_value.firing_index
    };
    expected_word[2] = {
      line.context_value.frame, 14'd0, line.got_write_error, line.capture_overflow
    };
    expected_word[3] = {
      1'b0,
      line.context_value.sample_count,
      line.context_value.capture_position,
      CAPTURE_BLOCKS_W'(line.blocks)
    };
    for (int word = 0; word < 4; word++) begin
      if (word_of(header, word) != expected_word[word]) begin
        fail($sformatf(
             "capture line %0d: header word %0d is %h, expected %h",
             line.id,
             word,
             word_of(
                 header, word
             ),
             expected_word[word]
             ));
      end
    end
    for (int beat = 0; beat < line.expected_beats; beat++) begin
      bit   [ 31:0] address;
      logic [127:0] expected;
      address = line.address + 16 * (beat + 1);
      for (int byte_index = 0; byte_index < 16; byte_index++) begin
        expected[8*byte_index+:8] = line.bytes[16*beat+byte_index];
      end
      if (beat < valid_beats) begin
        if (!write_count.exists(address) || write_count[address] != 1) begin
          fail($sformatf(
               "capture line %0d: beat %0d written %0d times",
               line.id,
               beat,
               write_count.exists(
                   address
               ) ? write_count[address] : 0
               ));
        end else if (memory[address] !== expected) begin
          fail($sformatf(
               "capture line %0d: beat %0d is %h, expected %h",
               line.id,
               beat,
               memory[address],
               expected
               ));
        end
      end else if (write_count.exists(address)) begin
        fail($sformatf("capture line %0d: beat %0d written past the valid length", line.id, beat));
      end
    end
    context_busy[ctx] = 0;
  endtask

  task automatic wait_idle(input string phase);
    int waited = 0;
    while ((count_open() != 0 || writer_busy || axi_busy) && waited < 200000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 200000) fail($sformatf("%s: not idle after 200000 cycles", phase));
    repeat (4) @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    in_reset = 1;
    rst_n = 1'b0;
    sample = '0;
    repeat (cycles) @(negedge clk);
    for (int ctx = 0; ctx < CONTEXTS; ctx++) context_busy[ctx] = 0;
    error_queue.delete();
    last_header_id = -1;
    rst_n = 1'b1;
    in_reset = 0;
  endtask

  always @(posedge clk) after_reset <= !rst_n;

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  // Random modes, decimations and addresses with backpressure, long latency
  // and error responses on data and header bursts
  task automatic phase_mixed(input int lines);
    ready_percent = 60;
    latency_min   = 1;
    latency_max   = MaxLatency;
    error_percent = 2;

    // Short lines against a slow port, so all four contexts fill
    latency_min   = MaxLatency;
    for (int index = 0; index < 6; index++) begin
      line_t line = make_line(1'b0, 0, 2, 1'b0);
      send_line(line, 0, 0);
    end
    latency_min = 1;

    for (int index = 0; index < lines; index++) begin
      line_t line;
      bit rf_mode = source_rng.chance(40);
      int decimation = int'(source_rng.range(0, 3));
      int count = int'(source_rng.range(1, 160));
      if (index < 8) begin
        rf_mode = index[0];
        decimation = index >> 1;
      end
      if (index % 8 == 5) count = 1;
      if (index % 8 == 6) count = (1 << decimation) + 1;
      line = make_line(rf_mode, decimation, count, source_rng.chance(50));
      line.data_error = (index % 5 == 1);
      line.header_error = (index % 7 == 3);
      line.allow_overflow = 0;
      send_line(line, int'(source_rng.range(0, 3)), 30);
      if (source_rng.chance(20)) repeat (source_rng.range(1, 400)) @(posedge clk);
    end
    wait_idle("mixed");
  endtask

  // Back-to-back IQ lines at decimation 1, 2 us write latency and one
  // 2,048-cycle stall must not overflow
  task automatic phase_sizing();
    ready_percent = 100;
    latency_min = MaxLatency;
    latency_max = MaxLatency;
    error_percent = 0;
    measuring_sizing = 1;
    fork
      begin
        repeat (20000) @(posedge clk);
        stall = 1;
        repeat (StallCycles) @(posedge clk);
        stall = 0;
      end
      begin
        for (int index = 0; index < 6; index++) begin
          line_t line = make_line(1'b0, 0, 640, 1'b0);
          line.allow_overflow = 0;
          send_line(line, SLOTS / Beams - 1, 0);
        end
      end
    join
    wait_idle("sizing");
    measuring_sizing = 0;
  endtask

  // A long line into a stalled port overflows, and stays cut even when the
  // port frees up before it ends. A line that opens while the FIFO is still
  // full keeps no beat, and the next line is clean.
  task automatic phase_overflow();
    line_t line;
    int beats_per_depth = (Beams * 4 + 15) / 16;
    int depths_to_fill = (int'(Cfg.fifo_beats) + 64) / beats_per_depth + 8;
    ready_percent = 100;
    latency_min = 1;
    latency_max = 50;
    error_percent = 0;

    stall = 1;
    line = make_line(1'b0, 0, 2 * depths_to_fill, 1'b0);
    line.expect_overflow = 1;
    line.allow_overflow = 1;
    fork
      send_line(line, 0, 0);
      begin
        repeat (depths_to_fill * Beams + 40) @(posedge clk);
        stall = 0;
      end
    join
    wait_idle("overflow, released mid-line");

    stall = 1;
    line = make_line(1'b0, 0, depths_to_fill, 1'b0);
    line.expect_overflow = 1;
    line.allow_overflow = 1;
    send_line(line, 0, 0);
    line = make_line(1'b1, 0, 24, 1'b0);
    line.expect_overflow = 1;
    line.allow_overflow = 1;
    send_line(line, 0, 0);
    repeat (100) @(posedge clk);
    stall = 0;
    repeat (200) @(posedge clk);
    line = make_line(1'b0, 0, 200, 1'b1);
    line.allow_overflow = 0;
    send_line(line, 0, 50);
    wait_idle("overflow");
  endtask

  // Capture lines: bursts against the 4 KB boundary and the configured burst
  // length, a data error, an early end with OVERFLOW, lines without a block,
  // captures behind a beamformed line still in flight, and the FIFO filled
  // with blocks while the port is stalled
  task automatic phase_capture();
    line_t line;
    line_t capture;
    ready_percent = 70;
    latency_min   = 1;
    latency_max   = MaxLatency;
    error_percent = 0;

    for (int index = 0; index < 6; index++) begin
      line = make_capture(int'(source_rng.range(1, 12)), index % 2 == 0);
      line.data_error = (index == 1 || index == 4);
      send_capture(line, (index < 3) ? 0 : 30);
    end

    // Early end: fewer blocks than the block range holds
    line = make_capture(10, 1'b1);
    line.blocks = 4;
    line.beats_left = 4 * int'(BlockBeats);
    line.capture_overflow = 1;
    send_capture(line, 10);

    // No block at all
    line = make_capture(1, 1'b0);
    line.blocks = 0;
    line.beats_left = 0;
    line.capture_overflow = 1;
    send_capture(line, 0);
    wait_idle("capture");

    // Requested while a beamformed line is still on its way, and again with
    // no block at all, which the writer holds back until that line is in
    for (int index = 0; index < 2; index++) begin
      line = make_line(1'b0, 0, 12, 1'b0);
      line.allow_overflow = 0;
      capture = make_capture(index == 0 ? 3 : 1, 1'b0);
      if (index == 1) begin
        capture.blocks = 0;
        capture.beats_left = 0;
        capture.capture_overflow = 1;
      end
      flight_lead = 60;
      fork
        send_line(line, 1, 0);
        begin
          @(negedge clk);
          send_capture(capture, 0, 0, index == 0);
        end
      join
      flight_lead = 0;
      wait_idle("capture behind a line");
    end

    // The stalled port: the FIFO takes whole blocks up to its size
    stall = 1;
    line  = make_capture(FifoBlocks + 2, 1'b0);
    send_capture(line, 0, 1'b1);
    // The beats that left the FIFO for the beat buffer and the AXI master's
    // queue leave room for one more block only in the proof build
    stall_grants = line.blocks;
    if (line.blocks < int'(FifoBlocks) || (BlockBeats > 8 && line.blocks != int'(FifoBlocks))) begin
      fail($sformatf(
           "%0d blocks granted into the stalled FIFO, expected %0d", line.blocks, FifoBlocks));
    end
    if (int'(Cfg.fifo_beats) - int'(u_writer.u_fifo.count_q) >= int'(BlockBeats)) begin
      fail($sformatf("block refused with %0d beats in the FIFO", u_writer.u_fifo.count_q));
    end
    stall = 0;
    wait_idle("capture into a stalled port");
  endtask

  // Reset in mid-traffic with the memory model reset too, then a line whose
  // first sample arrives in the first cycle after reset
  task automatic phase_reset();
    line_t line;
    ready_percent = 70;
    latency_min   = 1;
    latency_max   = 300;
    error_percent = 0;
    fork
      begin
        line = make_line(1'b0, 0, 400, 1'b0);
        send_line(line, 1, 0);
      end
      begin
        repeat (700) @(posedge clk);
        abort_source = 1;
      end
    join
    apply_reset(3);
    abort_source = 0;
    line = make_line(1'b1, 0, 90, 1'b1);
    line.allow_overflow = 0;
    send_line(line, 0, 0, 1'b1);
    wait_idle("reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    done_o = 0;
    failures_o = 0;
    rst_n = 1'b1;
    in_reset = 1;
    sample = '0;
    line_ctx = '0;
    capture_request = '0;
    capture_beat_valid = 1'b0;
    capture_beat = '0;
    capture_end = '0;
    line_in_flight = 1'b0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) context_busy[ctx] = 0;
    // Falls at time 0 after every process has started, so the reset edge is seen
    rst_n <= 1'b0;
    checking = 1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 0;

    phase_mixed(40);
    $display("[%s] cycle %0d: %s done, %0d lines checked", Name, cycle, "mixed", lines_checked);
    if (RunSizing) phase_sizing();
    $display("[%s] cycle %0d: %s done, %0d lines checked", Name, cycle, "sizing", lines_checked);
    phase_overflow();
    $display("[%s] cycle %0d: %s done, %0d lines checked", Name, cycle, "overflow", lines_checked);
    phase_capture();
    $display("[%s] cycle %0d: %s done, %0d lines checked", Name, cycle, "capture", lines_checked);
    phase_reset();
    $display("[%s] cycle %0d: %s done, %0d lines checked", Name, cycle, "reset", lines_checked);

    // Totals
    if (lines_checked + 1 != lines_started) begin
      fail($sformatf("%0d lines started, %0d checked", lines_started, lines_checked));
    end
    if (line_done_events != lines_checked) fail("line_done count differs from released lines");
    if (overflow_events != overflow_lines + capture_overflows) begin
      fail($sformatf(
           "%0d overflow events for %0d overflowed lines and %0d captures",
           overflow_events,
           overflow_lines,
           capture_overflows
           ));
    end
    if (write_error_events != data_errors_sent + header_errors_sent) begin
      fail($sformatf(
           "%0d write error events for %0d error responses",
           write_error_events,
           data_errors_sent + header_errors_sent
           ));
    end
    if (data_errors_sent == 0 || header_errors_sent == 0) fail("no data or no header error sent");
    if (boundary_splits == 0) fail("no burst was cut at a 4 KB boundary");
    if (max_open != CONTEXTS) fail($sformatf("at most %0d lines open at once", max_open));
    if (empty_lines == 0) fail("no line with zero valid beats");
    for (int mode = 0; mode < 2; mode++) begin
      for (int decimation = 0; decimation < 4; decimation++) begin
        if (packing_seen[mode][decimation] == 0) begin
          fail($sformatf("no line checked with RF mode %0d and decimation %0d", mode, decimation));
        end
      end
    end
    if (overflow_lines != 3) fail($sformatf("%0d overflowed lines, expected 3", overflow_lines));
    if (early_beat_count == 0) fail("no W beat before the AW handshake of its burst");
    if (capture_lines != 11)
      fail($sformatf("%0d capture lines checked, expected 11", capture_lines));
    if (capture_overflows != 4) begin
      fail($sformatf("%0d captures with OVERFLOW, expected 4", capture_overflows));
    end
    if (capture_empty_lines != 2) fail("captures without a block not checked twice");
    if (capture_data_errors != 2) begin
      fail($sformatf("%0d captures with WRITE_ERROR, expected 2", capture_data_errors));
    end
    if (capture_boundary_splits == 0) fail("no capture burst cut at a 4 KB boundary");
    if (CaptureBurstBeats < 256 && capture_length_splits == 0) begin
      fail("no capture burst cut at its length");
    end
    if (CaptureBurstBeats > 16 && capture_long_bursts == 0) fail("no capture burst above 16 beats");
    if (capture_held_behind_line == 0) fail("no capture held behind a line in flight");

    $display(
        "[%s] %0d lines, %0d overflowed, %0d data and %0d header errors, %0d boundary splits, peak FIFO %0d beats, sizing peak %0d beats",
        Name, lines_checked, overflow_lines, data_errors_sent, header_errors_sent, boundary_splits,
        peak_fifo, sizing_peak_fifo);
    $display("[%s] %0d W beats before the AW handshake of their burst", Name, early_beat_count);
    $display("%s", $sformatf(
                       {"[%s] %0d capture lines (%0d with OVERFLOW, %0d without a block, %0d with ",
                        "WRITE_ERROR), %0d grants, %0d blocks into the stalled FIFO"}, Name,
                         capture_lines, capture_overflows, capture_empty_lines,
                         capture_data_errors, capture_grants, stall_grants));
    $display("%s",
             $sformatf(
                 {"[%s] capture bursts: %0d cut at 4 KB, %0d at the burst length, %0d at the line ",
                  "end, %0d above 16 beats, %0d captures held behind a line"}, Name,
                   capture_boundary_splits, capture_length_splits, capture_end_bursts,
                   capture_long_bursts, capture_held_behind_line));
    failures_o = failures;
    done_o = 1;
  end

endmodule
