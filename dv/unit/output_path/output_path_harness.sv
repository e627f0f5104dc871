// One build of the output writer and AXI master against a memory model.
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
  localparam int unsigned MaxOutstanding = 16;
  localparam int unsigned MaxLatency = 1200;
  localparam int unsigned StallCycles = 2048;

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

  ubf_output_writer #(
      .Cfg(Cfg)
  ) u_writer (
      .clk                (clk),
      .rst_n              (rst_n),
      .sample_i           (sample),
      .line_ctx_i         (line_ctx),
      .ctx_release_o      (ctx_release),
      .ctx_release_index_o(ctx_release_index),
      .line_open_o        (),
      .line_end_o         (),
      .sums_ready_i       ('1),
      .sums_done_i        ('1),
      .wr_cmd_valid_o     (wr_cmd_valid),
      .wr_cmd_ready_i     (wr_cmd_ready),
      .wr_cmd_o           (wr_cmd),
      .wr_data_valid_o    (wr_data_valid),
      .wr_data_ready_i    (wr_data_ready),
      .wr_data_o          (wr_data),
      .wr_resp_valid_i    (wr_resp_valid),
      .wr_resp_i          (wr_resp),
      .events_o           (writer_events),
      .busy_o             (writer_busy)
  );

  ubf_axi_master #(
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
            axi_req.aw.len > 8'd15 || axi_req.aw.addr[3:0] != '0) begin
          fail($sformatf("bad AW attributes %p", axi_req.aw));
        end
        if ({20'd0, axi_req.aw.addr[11:0]} + 16 * (32'(axi_req.aw.len) + 1) > 4096) begin
          fail($sformatf("burst at %h len %0d crosses 4 KB", axi_req.aw.addr, axi_req.aw.len));
        end
        if ((axi_req.aw.addr[11:0] + 16 * (32'(axi_req.aw.len) + 1)) % 4096 == 0 &&
            axi_req.aw.len != 8'd15) begin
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
          end else if (ctx >= 0) begin
            open_lines[ctx].data_bursts_accepted++;
          end
        end
        burst.address = axi_req.aw.addr;
        burst.beats = int'(axi_req.aw.len) + 1;
        burst.received = 0;
        address_queue.push_back(burst);
        outstanding++;
        if (outstanding > MaxOutstanding) fail("more than 16 bursts outstanding");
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
        if (sample_gap != 0) begin
          sample = '0;
          repeat (sample_gap) @(negedge clk);
        end
      end
    end
    sample = '0;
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
    phase_reset();
    $display("[%s] cycle %0d: %s done, %0d lines checked", Name, cycle, "reset", lines_checked);

    // Totals
    if (lines_checked + 1 != lines_started) begin
      fail($sformatf("%0d lines started, %0d checked", lines_started, lines_checked));
    end
    if (line_done_events != lines_checked) fail("line_done count differs from released lines");
    if (overflow_events != overflow_lines) begin
      fail($sformatf("%0d overflow events for %0d overflowed lines", overflow_events, overflow_lines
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

    $display(
        "[%s] %0d lines, %0d overflowed, %0d data and %0d header errors, %0d boundary splits, peak FIFO %0d beats, sizing peak %0d beats",
        Name, lines_checked, overflow_lines, data_errors_sent, header_errors_sent, boundary_splits,
        peak_fifo, sizing_peak_fifo);
    $display("[%s] %0d W beats before the AW handshake of their burst", Name, early_beat_count);
    failures_o = failures;
    done_o = 1;
  end

endmodule
