// One build of the output writer, compounding engine and AXI master against a
// memory model with reads. Expected blocks follow the Interface specification,
// sections Compounding and Doppler ensemble, applied to the blocks that earlier
// lines left in memory. Capture lines pass through and empty the slot record.
module compound_harness
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    parameter int unsigned Seed = 1,
    parameter string Name = "large",
    parameter bit RunSizing = 1'b1,
    // The Doppler phases alone, for a build too small for the others
    parameter bit DopplerOnly = 1'b0
) (
    input  logic clk,
    output logic done_o,
    output int   failures_o,
    output int   checks_o
);

  localparam int unsigned Beams = Cfg.beams;
  localparam int unsigned WriteBursts = Cfg.write_bursts;
  localparam int unsigned MaxReads = 16;
  localparam int unsigned MaxLatency = 1200;
  localparam int unsigned StallCycles = 2048;
  localparam int unsigned BufferBeats = read_buffer_beats(Cfg);
  localparam int unsigned BlockBeats = capture_block_beats(Cfg);
  localparam int FrameWrap = 1 << FRAME_W;
  // The scrub clears an entry before the run number is this far past it
  localparam int ScrubRuns = 512;
  localparam logic [31:0] Base = 32'h1000_0F40;
  localparam logic [31:0] Stride = 32'h0002_0010;
  // Filtered blocks lie in pages of their own, 256 MB above the raw blocks
  localparam logic [31:0] DopplerBase = 32'h5000_0000;
  localparam int DopplerHeaderBit = 62;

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

  typedef struct {
    int slot;
    int frame;
    int angle;
    bit accumulate;
    bit frame_end;
    bit rf_mode;
    int decimation;
    int count;
    int start_depth;
    logic [31:0] base;
    bit doppler;
    int taps;
    int coef[WALL_TAPS_MAX];
    bit commit;
  } firing_t;

  class line_t;
    int id;
    int ctx;
    int full_frame;
    ubf_line_ctx_t context_value;
    bit [31:0] address;
    int depths;
    int expected_beats;
    bit window_error;
    bit data_error;
    bit header_error;
    bit allow_overflow;
    bit expect_overflow;
    bit expect_mismatch;
    bit expect_continue;
    bit record_continues;
    line_t predecessor;
    bit header_failed;
    logic [2*OUT_SAMPLE_W-1:0] samples[$];
    logic [127:0] beats[$];
    bit got_write_error;
    bit held_by_hazard;
    bit capture;
    int blocks;
    // Doppler member, its filtered block and what the record said of its history
    bit filtered;
    bit [31:0] filtered_address;
    bit [31:0] history_address[WALL_TAPS_MAX];
    bit history_record[WALL_TAPS_MAX];
    line_t history_line[WALL_TAPS_MAX];
    bit filtered_data_error;
    bit filtered_header_error;
    bit expect_ensemble;
    bit expect_clean;
    // A read error planned once this line is released, for the next member's reads
    bit arm_error;
    bit [31:0] arm_address;
    int ar_count;
    bit [31:0] ar_offset;
    int ar_len;
    logic [127:0] written[bit [31:0]];
    int write_times[bit [31:0]];
    bit dropped[bit [31:0]];

    function int taps_count();
      return int'(context_value.settings.wall_taps);
    endfunction

    // Samples and expected beats of a firing. A class method is compiled
    // once, where a module function would be inlined at each of its calls.
    function void fill(firing_t firing, rng_t rng, int index, int style);
      int bytes_per_depth;
      logic [7:0] bytes[$];
      bit full_scale = rng.chance(20);

      id = index;
      full_frame = firing.frame;
      context_value = '0;
      context_value.firing_index = FIRING_INDEX_W'(index);
      context_value.frame = FRAME_W'(firing.frame);
      context_value.angle = ANGLE_W'(firing.angle);
      context_value.accumulate = firing.accumulate;
      context_value.frame_end = firing.frame_end;
      context_value.sample_count = COUNT_W'(firing.count);
      context_value.start_depth = DEPTH_W'(firing.start_depth);
      context_value.line_slot = LINE_SLOT_W'(firing.slot);
      context_value.settings.rf_mode = firing.rf_mode;
      context_value.settings.decimation = DECIM_W'(firing.decimation);
      context_value.settings.output_base = firing.base;
      context_value.settings.output_stride = Stride;
      context_value.doppler = firing.doppler;
      context_value.commit = firing.commit;
      if (firing.doppler) begin
        context_value.settings.doppler_base = DopplerBase[31:12];
        context_value.settings.wall_taps = WALL_TAPS_W'(firing.taps);
        for (int term = 0; term < int'(WALL_TAPS_MAX); term++) begin
          context_value.settings.wall_coef[term] = WALL_COEF_W'(firing.coef[term]);
        end
      end
      filtered = firing.doppler && firing.angle >= firing.taps - 1;
      depths = firing.rf_mode ? firing.count :
          (firing.count + (1 << firing.decimation) - 1) / (1 << firing.decimation);
      bytes_per_depth = Beams * (firing.rf_mode ? 2 : 4);
      expected_beats = (depths * bytes_per_depth + 15) / 16;
      address = firing.base + Stride * firing.slot;
      filtered_address = address - {firing.base[31:12], 12'd0} + {DopplerBase[31:12], 12'd0};
      for (int term = 1; term < int'(WALL_TAPS_MAX); term++) begin
        history_address[term] = firing.base + Stride * ((firing.slot - term) & 1023);
      end

      // Full-scale values now and then, so that sums saturate
      for (int depth = 0; depth < depths; depth++) begin
        for (int beam = 0; beam < int'(Beams); beam++) begin
          logic [31:0] value = rng.next();
          if (style == 0) value = {{4{value[27]}}, value[27:16], {4{value[11]}}, value[11:0]};
          if (full_scale && rng.chance(3)) value = rng.chance(50) ? 32'h7F00_7F00 : 32'h8100_8100;
          if (firing.rf_mode) value[31:16] = '0;
          samples.push_back(value);
          bytes.push_back(value[7:0]);
          bytes.push_back(value[15:8]);
          if (!firing.rf_mode) begin
            bytes.push_back(value[23:16]);
            bytes.push_back(value[31:24]);
          end
        end
      end
      while (bytes.size() % 16 != 0) bytes.push_back(8'h00);
      for (int beat = 0; beat < bytes.size() / 16; beat++) begin
        logic [127:0] value;
        for (int byte_index = 0; byte_index < 16; byte_index++) begin
          value[8*byte_index+:8] = bytes[16*beat+byte_index];
        end
        beats.push_back(value);
      end
    endfunction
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
  ubf_line_open_t line_open;
  ubf_line_end_t line_end;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] sums_ready;
  logic [CONTEXTS-1:0] sums_done;
  logic line_cmd_valid;
  logic line_cmd_ready;
  ubf_wr_cmd_t line_cmd;
  logic line_data_valid;
  logic line_data_ready;
  ubf_wr_data_t line_data;
  logic line_resp_valid;
  ubf_wr_resp_t line_resp;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  ubf_wr_cmd_t wr_cmd;
  logic wr_data_valid;
  logic wr_data_ready;
  ubf_wr_data_t wr_data;
  logic wr_resp_valid;
  ubf_wr_resp_t wr_resp;
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  ubf_rd_cmd_t rd_cmd;
  logic rd_data_valid;
  ubf_rd_data_t rd_data;
  ubf_events_t writer_events;
  ubf_events_t compound_events;
  ubf_events_t axi_events;
  ubf_error_capture_t write_error_capture;
  ubf_error_capture_t read_error_capture;
  logic writer_busy;
  logic compound_busy;
  logic axi_busy;
  axi_req_t axi_req;
  axi_resp_t axi_resp;
  ubf_capture_request_t capture_request;
  logic capture_grant;
  logic capture_beat_valid;
  logic [AXI_DATA_W-1:0] capture_beat;
  ubf_capture_end_t capture_end;

  ubf_output_writer #(
      .Cfg(Cfg)
  ) u_writer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sample_i            (sample),
      .line_ctx_i          (line_ctx),
      .ctx_release_o       (ctx_release),
      .ctx_release_index_o (ctx_release_index),
      .line_open_o         (line_open),
      .line_end_o          (line_end),
      .sums_ready_i        (sums_ready),
      .sums_done_i         (sums_done),
      .capture_request_i   (capture_request),
      .capture_grant_o     (capture_grant),
      .capture_beat_valid_i(capture_beat_valid),
      .capture_beat_i      (capture_beat),
      .capture_end_i       (capture_end),
      .line_in_flight_i    (1'b0),
      .wr_cmd_valid_o      (line_cmd_valid),
      .wr_cmd_ready_i      (line_cmd_ready),
      .wr_cmd_o            (line_cmd),
      .wr_data_valid_o     (line_data_valid),
      .wr_data_ready_i     (line_data_ready),
      .wr_data_o           (line_data),
      .wr_resp_valid_i     (line_resp_valid),
      .wr_resp_i           (line_resp),
      .events_o            (writer_events),
      .busy_o              (writer_busy)
  );

  ubf_compound #(
      .Cfg(Cfg)
  ) u_compound (
      .clk            (clk),
      .rst_n          (rst_n),
      .line_ctx_i     (line_ctx),
      .line_open_i    (line_open),
      .line_end_i     (line_end),
      .sums_ready_o   (sums_ready),
      .sums_done_o    (sums_done),
      .wr_cmd_valid_i (line_cmd_valid),
      .wr_cmd_ready_o (line_cmd_ready),
      .wr_cmd_i       (line_cmd),
      .wr_data_valid_i(line_data_valid),
      .wr_data_ready_o(line_data_ready),
      .wr_data_i      (line_data),
      .wr_resp_valid_o(line_resp_valid),
      .wr_resp_o      (line_resp),
      .wr_cmd_valid_o (wr_cmd_valid),
      .wr_cmd_ready_i (wr_cmd_ready),
      .wr_cmd_o       (wr_cmd),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(wr_data_ready),
      .wr_data_o      (wr_data),
      .wr_resp_valid_i(wr_resp_valid),
      .wr_resp_i      (wr_resp),
      .rd_cmd_valid_o (rd_cmd_valid),
      .rd_cmd_ready_i (rd_cmd_ready),
      .rd_cmd_o       (rd_cmd),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i      (rd_data),
      .events_o       (compound_events),
      .busy_o         (compound_busy)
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
      .rd_cmd_valid_i       (rd_cmd_valid),
      .rd_cmd_ready_o       (rd_cmd_ready),
      .rd_cmd_i             (rd_cmd),
      .rd_data_valid_o      (rd_data_valid),
      .rd_data_o            (rd_data),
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
  int accumulated_lines = 0;
  int continued_lines = 0;
  int mismatch_lines = 0;
  int saturated_lines = 0;
  int overflow_lines = 0;
  int truncated_continues = 0;
  int hazard_holds = 0;
  int reads_checked = 0;
  int read_errors_sent = 0;
  int header_read_errors = 0;
  int write_errors_sent = 0;
  int angle_events = 0;
  int read_error_events = 0;
  int buffer_full_cycles = 0;
  int peak_fifo = 0;
  int early_beat_count = 0;
  int sizing_peak_fifo = 0;
  int max_reads_outstanding = 0;
  int capture_lines = 0;
  int capture_bursts_long = 0;
  int doppler_lines = 0;
  int filtered_lines = 0;
  int ensemble_lines = 0;
  int ensemble_events = 0;
  int terms_counted = 0;
  int terms_not_counted = 0;
  int history_refused_by_record = 0;
  int history_refused_after_failure = 0;
  int short_histories = 0;
  int carried_flags = 0;
  int history_header_errors = 0;
  int history_beat_errors = 0;
  int filtered_read_errors = 0;
  int filtered_saturated = 0;
  int filtered_write_errors = 0;
  int history_reads = 0;
  int lockstep_groups = 0;
  int capture_holds = 0;
  bit measuring_sizing = 0;
  int modes_seen[2][4];
  line_t open_lines[CONTEXTS];
  bit context_busy[CONTEXTS];
  bit in_reset;
  bit after_reset;
  bit checking = 0;
  bit abort_source = 0;

  // Memory and the blocks as the last finished line left them
  logic [127:0] memory[bit [31:0]];
  bit read_error_plan[bit [31:0]];
  bit read_error_served[bit [31:0]];
  logic [127:0] committed[bit [31:0]];
  bit written_since_reset[bit [31:0]];

  // Run and angle of the last line opened on each slot since reset. A run is
  // a stretch of consecutive lines with one frame number, and we count runs
  // without wrapping.
  int record_run[int];
  int record_angle[int];
  bit record_doppler[int];
  line_t record_line[int];
  int current_run = 0;
  int last_frame = -1;
  int stale_record_matches = 0;
  int frame_wrap_setups = 0;
  int gap_refusals = 0;
  int record_mismatches = 0;
  int sweeps_checked = 0;
  int failed_headers = 0;
  int refused_after_failed_header = 0;

  int ready_percent = 100;
  int r_percent = 100;
  int latency_min = 0;
  int latency_max = 0;
  int read_latency_min = 0;
  int read_latency_max = 0;
  int write_error_percent = 0;
  bit stall = 0;
  // Bursts with an error response leave memory as it was
  bit drop_failed_writes = 0;

  typedef struct {
    bit [31:0] address;
    int beats;
    int received;
    int ctx;
    bit header;
    bit error;
  } burst_t;

  typedef struct {
    int due;
    bit error;
    bit [31:0] address;
    int firing_index;
  } response_t;

  typedef struct {
    int due;
    bit [31:0] address;
    int beats;
    int sent;
    int firing_index;
  } read_t;

  burst_t address_queue[$];
  response_t response_queue[$];
  response_t error_queue[$];
  read_t read_queue[$];
  response_t read_error_queue[$];
  int outstanding = 0;
  int reads_outstanding = 0;
  int last_due = 0;
  int last_read_due = 0;

  task automatic fail(input string message);
    failures++;
    $display("[%s] cycle %0d: %s", Name, cycle, message);
  endtask

  function automatic logic [127:0] unwritten(input bit [31:0] address);
    // Frame 0xDEAD never matches a test frame, so an unwritten block never continues
    return {address ^ 32'h5A5A_5A5A, ~address, address, 16'hDEAD, address[15:0]};
  endfunction

  function automatic logic [127:0] read_memory(input bit [31:0] address);
    return memory.exists(address) ? memory[address] : unwritten(address);
  endfunction

  function automatic logic [127:0] read_committed(input bit [31:0] address);
    return committed.exists(address) ? committed[address] : read_memory(address);
  endfunction

  function automatic bit in_block(input bit [31:0] address, input bit [31:0] block, input int beats);
    return address >= block && address <= block + 16 * beats;
  endfunction

  // The line's raw block, or its filtered block
  function automatic int block_of(input bit [31:0] address, input int ctx);
    line_t line = open_lines[ctx];
    return (context_busy[ctx] && (in_block(address, line.address, line.expected_beats) ||
            (line.filtered && in_block(address, line.filtered_address, line.expected_beats)))) ?
        1 : 0;
  endfunction

  // Beats of the bursts of a history group that starts at the line's read
  // offset: 16, cut at the first 4 KB boundary of any history block, at the
  // block's end and at the buffer's group size, the header besides
  function automatic int group_burst_beats(input line_t line, input int terms);
    int beat = int'(line.ar_offset >> 4);
    int beats = 16;
    for (int term = 1; term <= terms; term++) begin
      bit [31:0] address = line.history_address[term] + line.ar_offset;
      int room = 256 - int'(address[11:4]);
      if (room < beats) beats = room;
    end
    if (line.expected_beats + 1 - beat < beats) beats = line.expected_beats + 1 - beat;
    if (int'(read_group_beats(Cfg, terms)) + (beat == 0) < beats) begin
      beats = int'(read_group_beats(Cfg, terms)) + (beat == 0);
    end
    return beats;
  endfunction

  // The block that a read of the line targets: its own for an accumulating
  // line, a history block for a filtered member, and 0 when it is none of them
  function automatic int read_term(input bit [31:0] address, input line_t line);
    if (line.context_value.accumulate) return in_block(address, line.address, line.expected_beats) ? 1 : 0;
    if (!line.filtered) return 0;
    for (int term = 1; term <= line.taps_count() - 1; term++) begin
      if (in_block(address, line.history_address[term], line.expected_beats)) return term;
    end
    return 0;
  endfunction

  function automatic int open_count();
    int count = 0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) count += context_busy[ctx];
    return count;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (int'(u_writer.u_fifo.count_q) > peak_fifo) peak_fifo = int'(u_writer.u_fifo.count_q);
    if (measuring_sizing && int'(u_writer.u_fifo.count_q) > sizing_peak_fifo) begin
      sizing_peak_fifo = int'(u_writer.u_fifo.count_q);
    end
    if (rst_n && u_compound.u_reader.issuer_loaded_q && u_compound.u_reader.issuer_settle_q == '0 &&
        !u_compound.u_reader.issuer_cancel && !u_compound.u_reader.buffer_room) begin
      buffer_full_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI memory model and protocol checks
  // ---------------------------------------------------------------------------

  axi_ax_t aw_previous;
  axi_ax_t ar_previous;
  axi_w_t w_previous;
  logic aw_waiting;
  logic ar_waiting;
  logic w_waiting;
  logic aw_taken;
  axi_w_t early_beats[$];
  bit last_aw_valid;
  int last_aw_ctx;
  bit [31:0] last_aw_address;
  int last_aw_len;

  // One W beat into the oldest accepted burst that still waits for data
  task automatic take_beat(input axi_w_t beat);
    bit [31:0] beat_address;
    beat_address = address_queue[0].address + 16 * address_queue[0].received;
    if (beat.strb != '1) fail("W strobes not all set");
    if (!(drop_failed_writes && address_queue[0].error)) memory[beat_address] = beat.data;
    if (context_busy[address_queue[0].ctx]) begin
      line_t line;
      line = open_lines[address_queue[0].ctx];
      line.written[beat_address] = beat.data;
      if (drop_failed_writes && address_queue[0].error) line.dropped[beat_address] = 1;
      if (line.write_times.exists(beat_address)) line.write_times[beat_address]++;
      else line.write_times[beat_address] = 1;
    end
    address_queue[0].received++;
    if (beat.last != (address_queue[0].received == address_queue[0].beats)) begin
      fail("WLAST does not match AWLEN");
    end
    if (address_queue[0].received == address_queue[0].beats) begin
      response_t response;
      int due;
      due = cycle + int'(memory_rng.range(latency_min, latency_max));
      if (due < last_due) due = last_due;
      last_due = due;
      response.due = due;
      response.address = address_queue[0].address;
      response.error = address_queue[0].error;
      response.firing_index = int'(open_lines[address_queue[0].ctx].context_value.firing_index);
      response_queue.push_back(response);
      void'(address_queue.pop_front());
    end
  endtask

  function automatic bit bad_attributes(input axi_ax_t ax, input logic [3:0] cache,
                                        input int max_beats = 16);
    return ax.id != '0 || ax.size != 3'd4 || ax.burst != 2'b01 || ax.cache != cache ||
        ax.prot != '0 || ax.lock || 32'(ax.len) >= max_beats || ax.addr[3:0] != '0 ||
        {20'd0, ax.addr[11:0]} + 16 * (32'(ax.len) + 1) > 4096;
  endfunction

  always @(posedge clk) begin
    if (checking && (!rst_n || after_reset)) begin
      if (axi_req.aw_valid || axi_req.w_valid || axi_req.ar_valid) begin
        fail("valid asserted during reset or in the first cycle after it");
      end
      if (axi_req.b_ready || axi_req.r_ready) fail("ready asserted during reset or just after");
    end

    if (!rst_n) begin
      axi_resp <= '0;
      address_queue.delete();
      early_beats.delete();
      response_queue.delete();
      read_queue.delete();
      outstanding = 0;
      reads_outstanding = 0;
      last_due = 0;
      last_read_due = 0;
      aw_waiting <= 1'b0;
      ar_waiting <= 1'b0;
      w_waiting <= 1'b0;
    end else begin
      // Stability while waiting
      if (aw_waiting && (!axi_req.aw_valid || axi_req.aw != aw_previous)) fail("AW changed");
      if (ar_waiting && (!axi_req.ar_valid || axi_req.ar != ar_previous)) fail("AR changed");
      if (w_waiting && (!axi_req.w_valid || axi_req.w != w_previous)) fail("W changed");
      aw_waiting <= axi_req.aw_valid && !axi_resp.aw_ready;
      ar_waiting <= axi_req.ar_valid && !axi_resp.ar_ready;
      w_waiting <= axi_req.w_valid && !axi_resp.w_ready;
      aw_previous <= axi_req.aw;
      ar_previous <= axi_req.ar;
      w_previous <= axi_req.w;

      // Write address
      aw_taken = axi_req.aw_valid && axi_resp.aw_ready;
      if (aw_taken) begin
        burst_t burst;
        burst.ctx = int'(u_axi_master.command.tag[11:10]);
        if (bad_attributes(axi_req.aw, 4'b0011, (context_busy[burst.ctx] &&
                           open_lines[burst.ctx].capture) ? int'(Cfg.capture_burst_beats) : 16))
        begin
          fail($sformatf("bad AW %p", axi_req.aw));
        end
        if (context_busy[burst.ctx] && open_lines[burst.ctx].capture && axi_req.aw.len > 8'd15) begin
          capture_bursts_long++;
        end
        burst.address = axi_req.aw.addr;
        burst.beats = int'(axi_req.aw.len) + 1;
        burst.received = 0;
        burst.header = u_axi_master.command.tag[12];
        burst.error = memory_rng.chance(write_error_percent);
        if (!context_busy[burst.ctx]) begin
          fail($sformatf("write at %h for an idle context", burst.address));
        end else begin
          line_t line;
          bit filtered_burst;
          line = open_lines[burst.ctx];
          filtered_burst = line.filtered &&
              in_block(burst.address, line.filtered_address, line.expected_beats);
          if (burst.header != (burst.address == line.address ||
                               (line.filtered && burst.address == line.filtered_address)) ||
              block_of(burst.address + 16 * (burst.beats - 1), burst.ctx) == 0 ||
              block_of(burst.address, burst.ctx) == 0) begin
            fail($sformatf("write at %h outside the block of line %0d", burst.address, line.id));
          end
          // A copy goes to AXI right behind its raw burst
          if (filtered_burst && (!last_aw_valid || last_aw_ctx != burst.ctx ||
              last_aw_address - line.address != burst.address - line.filtered_address ||
              last_aw_len != burst.beats)) begin
            fail($sformatf("filtered burst at %h does not follow its raw burst", burst.address));
          end
          if (!burst.header && (line.filtered || line.context_value.accumulate) &&
              burst.beats > read_line_burst_beats(Cfg, line.context_value.accumulate ? 1 :
                                                  line.taps_count() - 1)) begin
            fail($sformatf("data burst of %0d beats at %h for line %0d, which reads", burst.beats,
                           burst.address, line.id));
          end
          if (burst.header && !filtered_burst && line.header_error) burst.error = 1'b1;
          if (burst.header && filtered_burst && line.filtered_header_error) burst.error = 1'b1;
          if (!burst.header && line.data_error && burst.address == line.address + 16) begin
            burst.error = 1'b1;
          end
          if (!burst.header && line.filtered_data_error &&
              burst.address == line.filtered_address + 16) begin
            burst.error = 1'b1;
            filtered_write_errors++;
          end
          if (burst.error && !burst.header) open_lines[burst.ctx].got_write_error = 1'b1;
          // Either header of a filtered member fails the pair's one response
          if (burst.error && burst.header) open_lines[burst.ctx].header_failed = 1'b1;
          if (burst.error) write_errors_sent++;
          last_aw_valid = !filtered_burst;
          last_aw_ctx = burst.ctx;
          last_aw_address = burst.address;
          last_aw_len = burst.beats;
        end
        address_queue.push_back(burst);
        outstanding++;
        if (outstanding > WriteBursts) begin
          fail($sformatf("more than %0d writes outstanding", WriteBursts));
        end
        while (early_beats.size() != 0) take_beat(early_beats.pop_front());
      end

      // Read address. The reading line must be the oldest open line of its
      // block, so no write of an earlier firing to it is queued or unanswered.
      if (axi_req.ar_valid && axi_resp.ar_ready) begin
        read_t read;
        int reader;
        int due;
        if (bad_attributes(axi_req.ar, 4'b0011)) fail($sformatf("bad AR %p", axi_req.ar));
        reader = int'(u_axi_master.read_command.tag[11:10]);
        if (!context_busy[reader]) begin
          fail("read for an idle context");
        end else begin
          line_t line;
          int term;
          bit [31:0] target;
          line = open_lines[reader];
          term = read_term(axi_req.ar.addr, line);
          if (term == 0 || read_term(axi_req.ar.addr + 16 * 32'(axi_req.ar.len), line) != term) begin
            fail($sformatf("read at %h outside the blocks line %0d reads", axi_req.ar.addr, line.id));
          end else begin
            target = line.context_value.accumulate ? line.address : line.history_address[term];
            for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
              if (ctx != reader && context_busy[ctx] && open_lines[ctx].address == target &&
                  open_lines[ctx].id < line.id) begin
                fail($sformatf("read of line %0d passes a write of line %0d", line.id,
                               open_lines[ctx].id));
              end
            end
            // History lines go in lockstep: each group reads the same beats of
            // every history block, from the farthest back to term 1
            if (line.filtered) begin
              int terms;
              int index;
              terms = line.taps_count() - 1;
              index = line.ar_count % terms;
              if (term != terms - index) fail($sformatf("line %0d reads term %0d out of turn", line.id, term));
              if (index == 0) begin
                if (line.ar_count != 0 &&
                    axi_req.ar.addr - target != line.ar_offset + 16 * (line.ar_len + 1)) begin
                  fail($sformatf("line %0d skips or repeats history beats", line.id));
                end
                line.ar_offset = axi_req.ar.addr - target;
                line.ar_len = int'(axi_req.ar.len);
                if (line.ar_len + 1 != group_burst_beats(line, terms)) begin
                  fail($sformatf("line %0d reads a group of %0d beats at offset %h, expected %0d",
                                 line.id, line.ar_len + 1, line.ar_offset,
                                 group_burst_beats(line, terms)));
                end
              end else if (axi_req.ar.addr - target != line.ar_offset ||
                           int'(axi_req.ar.len) != line.ar_len) begin
                fail($sformatf("line %0d reads its history out of lockstep", line.id));
              end else begin
                lockstep_groups += (index == terms - 1);
              end
              line.ar_count++;
              history_reads++;
            end
          end
        end
        reads_checked++;
        due = cycle + int'(memory_rng.range(read_latency_min, read_latency_max));
        if (due < last_read_due) due = last_read_due;
        last_read_due = due;
        read.due = due;
        read.address = axi_req.ar.addr;
        read.beats = int'(axi_req.ar.len) + 1;
        read.sent = 0;
        read.firing_index = int'(open_lines[reader].context_value.firing_index);
        read_queue.push_back(read);
        reads_outstanding++;
        if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
        if (reads_outstanding > MaxReads) fail("more than 16 reads outstanding");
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

      // Read data, sampled from memory as each beat goes out
      if (axi_resp.r_valid && !axi_req.r_ready) fail("R beat refused");
      if (axi_resp.r_valid && axi_req.r_ready) begin
        read_queue[0].sent++;
        if (read_queue[0].sent == read_queue[0].beats) begin
          void'(read_queue.pop_front());
          reads_outstanding--;
        end
      end
      if (!stall && read_queue.size() != 0 && read_queue[0].due <= cycle &&
          memory_rng.chance(r_percent)) begin
        bit [31:0] address;
        address = read_queue[0].address + 16 * read_queue[0].sent;
        axi_resp.r_valid <= 1'b1;
        axi_resp.r.id <= '0;
        axi_resp.r.data <= read_memory(address);
        axi_resp.r.last <= (read_queue[0].sent + 1 == read_queue[0].beats);
        if (read_error_plan.exists(address)) begin
          read_error_plan.delete(address);
          read_error_served[address] = 1;
          axi_resp.r.resp <= AXI_RESP_SLVERR;
          read_errors_sent++;
          begin
            // The line that issued the burst, noted at its AR
            response_t response;
            response.address = address;
            response.firing_index = read_queue[0].firing_index;
            read_error_queue.push_back(response);
          end
        end else begin
          axi_resp.r.resp <= AXI_RESP_OKAY;
        end
      end else begin
        axi_resp.r_valid <= 1'b0;
      end

      axi_resp.aw_ready <= !stall && memory_rng.chance(ready_percent);
      axi_resp.w_ready <= !stall && memory_rng.chance(ready_percent);
      axi_resp.ar_ready <= !stall && memory_rng.chance(ready_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Events, error capture and line checks
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (compound_events.angle_sequence) angle_events++;
      if (compound_events.ensemble_sequence) ensemble_events++;
      if (axi_events.write_error) begin
        if (error_queue.size() == 0) begin
          fail("write error event without an error response");
        end else begin
          if (write_error_capture.address != error_queue[0].address) begin
            fail($sformatf("write error capture %h, expected %h", write_error_capture.address,
                           error_queue[0].address));
          end
          void'(error_queue.pop_front());
        end
      end
      if (axi_events.read_error) begin
        read_error_events++;
        if (read_error_queue.size() == 0) begin
          fail("read error event without an error response");
        end else begin
          if (read_error_capture.address != read_error_queue[0].address ||
              int'(read_error_capture.firing_index) != read_error_queue[0].firing_index) begin
            fail($sformatf(
                 "read error capture %h/%0d, expected %h/%0d",
                 read_error_capture.address,
                 read_error_capture.firing_index,
                 read_error_queue[0].address,
                 read_error_queue[0].firing_index
                 ));
          end
          void'(read_error_queue.pop_front());
        end
      end
      if (ctx_release) check_line(int'(ctx_release_index));
    end
  end

  function automatic logic [31:0] word_of(input logic [127:0] beat, input int word);
    return beat[32*word+:32];
  endfunction

  function automatic logic [15:0] saturating_add(input logic [15:0] own, input logic [15:0] partial,
                                                 inout bit saturated);
    int total;
    total = int'($signed(own)) + int'($signed(partial));
    if (total > 32767) begin
      saturated = 1;
      return 16'h7FFF;
    end
    if (total < -32768) begin
      saturated = 1;
      return 16'h8000;
    end
    return 16'(total);
  endfunction

  // A capture line: its header and beats as delivered, and the block it leaves

  task automatic check_capture_line(input int ctx);
    line_t line;
    logic [127:0] header;
    logic [31:0] expected_word[4];
    line = open_lines[ctx];
    capture_lines++;
    if (!line.write_times.exists(line.address) || line.write_times[line.address] != 1) begin
      fail($sformatf("capture line %0d: header written %0d times", line.id,
                     line.write_times.exists(line.address) ? line.write_times[line.address] : 0));
    end else begin
      header = line.written[line.address];
      expected_word[0] = 32'(line.blocks * int'(BlockBeats));
      expected_word[1] = {
        1'b1,
        5'd0,
        line.context_value.line_slot,
        line.context_value.frame_end,
        1'b0,
        line.context_value.angle,
        line.context_value.firing_index
      };
      expected_word[2] = {line.context_value.frame, 14'd0, line.got_write_error, 1'b0};
      expected_word[3] = {
        1'b0,
        line.context_value.sample_count,
        line.context_value.capture_position,
        CAPTURE_BLOCKS_W'(line.blocks)
      };
      for (int word = 0; word < 4; word++) begin
        if (word_of(header, word) != expected_word[word]) begin
          fail($sformatf("capture line %0d: header word %0d is %h, expected %h", line.id, word,
                         word_of(header, word), expected_word[word]));
        end
      end
    end
    for (int beat = 0; beat < line.expected_beats; beat++) begin
      bit [31:0] address = line.address + 16 * (beat + 1);
      if (!line.write_times.exists(address) || line.write_times[address] != 1) begin
        fail($sformatf("capture line %0d: beat %0d written %0d times", line.id, beat,
                       line.write_times.exists(address) ? line.write_times[address] : 0));
      end else if (line.written[address] !== line.beats[beat]) begin
        fail($sformatf("capture line %0d: beat %0d is %h, expected %h", line.id, beat,
                       line.written[address], line.beats[beat]));
      end
    end
    foreach (line.written[address]) begin
      if (!line.dropped.exists(address)) committed[address] = line.written[address];
    end
    written_since_reset[line.address] = 1;
    line.predecessor = null;
    context_busy[ctx] = 0;
  endtask

  // The wall filter of the Interface specification, section Doppler ensemble,
  // on one halfword: x[0] is the line's own, x[j] history term j or zero
  function automatic logic [15:0] wall_filter(input line_t line, input logic [15:0] x[WALL_TAPS_MAX],
                                              inout bit saturated);
    longint total;
    longint scaled;
    total = 0;
    for (int term = 0; term < line.taps_count(); term++) begin
      total += longint'($signed(line.context_value.settings.wall_coef[term])) *
          longint'($signed(x[term]));
    end
    scaled = (total + 4096) >>> 13;
    if (scaled > 32767) begin
      saturated = 1;
      return 16'h7FFF;
    end
    if (scaled < -32768) begin
      saturated = 1;
      return 16'h8000;
    end
    return 16'(scaled);
  endfunction

  // The filtered block of a member: history terms from the blocks that
  // earlier lines left, checked against the record taken when the line opened
  task automatic check_filtered(input line_t line, input int own_valid,
                                input logic [127:0] raw_header);
    int terms;
    bit counts[WALL_TAPS_MAX];
    int history_valid[WALL_TAPS_MAX];
    bit ensemble;
    bit read_error;
    bit saturated;
    bit carried_overflow;
    bit carried_write_error;
    logic [127:0] expected_header;
    logic [127:0] header;

    filtered_lines++;
    terms = line.taps_count() - 1;
    ensemble = 0;
    read_error = 0;
    saturated = 0;
    carried_overflow = 0;
    carried_write_error = 0;
    for (int term = 1; term <= terms; term++) begin
      logic [127:0] stored;
      bit header_fits;
      bit predecessor_failed;
      bit header_read_error;
      stored = read_committed(line.history_address[term]);
      header_read_error = read_error_served.exists(line.history_address[term]);
      header_fits = stored[DopplerHeaderBit] && !stored[63] &&
          stored[31:16] == line.context_value.frame &&
          int'(stored[45:42]) == int'(line.context_value.angle) - term;
      predecessor_failed = line.history_line[term] != null && line.history_line[term].header_failed;
      counts[term] = !header_read_error && header_fits && line.history_record[term] &&
          !predecessor_failed;
      history_valid[term] = int'(stored[15:0]);
      if (header_read_error) begin
        read_error = 1;
        history_header_errors++;
      end else if (!counts[term]) begin
        ensemble = 1;
        terms_not_counted++;
        if (header_fits && !line.history_record[term]) history_refused_by_record++;
        if (header_fits && line.history_record[term]) history_refused_after_failure++;
      end
      if (counts[term]) begin
        terms_counted++;
        if (history_valid[term] < own_valid) begin
          ensemble = 1;
          short_histories++;
        end
        carried_overflow |= stored[64];
        carried_write_error |= stored[65];
        if (stored[64] || stored[65]) carried_flags++;
      end
    end

    // Data beats
    for (int beat = 0; beat < line.expected_beats; beat++) begin
      bit [31:0] address;
      logic [127:0] expected;
      logic [127:0] history[WALL_TAPS_MAX];
      address = line.filtered_address + 16 * (beat + 1);
      for (int term = 1; term <= terms; term++) begin
        bit [31:0] history_beat;
        history_beat = line.history_address[term] + 16 * (beat + 1);
        history[term] = '0;
        if (read_error_served.exists(history_beat)) begin
          read_error = 1;
          history_beat_errors++;
        end else if (counts[term] && beat < history_valid[term]) begin
          history[term] = read_committed(history_beat);
        end
      end
      for (int halfword = 0; halfword < 8; halfword++) begin
        logic [15:0] x[WALL_TAPS_MAX];
        x[0] = line.beats[beat][16*halfword+:16];
        for (int term = 1; term < int'(WALL_TAPS_MAX); term++) begin
          x[term] = (term <= terms) ? history[term][16*halfword+:16] : '0;
        end
        expected[16*halfword+:16] = wall_filter(line, x, saturated);
      end
      if (beat < own_valid) begin
        if (!line.write_times.exists(address) || line.write_times[address] != 1) begin
          fail($sformatf("line %0d: filtered beat %0d written %0d times", line.id, beat,
                         line.write_times.exists(address) ? line.write_times[address] : 0));
        end else if (line.written[address] !== expected) begin
          fail($sformatf("line %0d: filtered beat %0d is %h, expected %h", line.id, beat,
                         line.written[address], expected));
        end
      end else if (line.write_times.exists(address)) begin
        fail($sformatf("line %0d: filtered beat %0d written past the valid length", line.id, beat));
      end
    end

    // Header
    expected_header = raw_header;
    expected_header[61] = 1'b1;
    expected_header[60:58] = 3'(line.taps_count());
    expected_header[64] = raw_header[64] || carried_overflow;
    expected_header[65] = raw_header[65] || carried_write_error;
    expected_header[66] = read_error;
    expected_header[69] = saturated;
    expected_header[70] = ensemble;
    if (!line.write_times.exists(line.filtered_address) ||
        line.write_times[line.filtered_address] != 1) begin
      fail($sformatf("line %0d: filtered header written %0d times", line.id,
                     line.write_times.exists(line.filtered_address) ?
                     line.write_times[line.filtered_address] : 0));
    end else begin
      header = line.written[line.filtered_address];
      for (int word = 0; word < 4; word++) begin
        if (word_of(header, word) != word_of(expected_header, word)) begin
          fail($sformatf("line %0d: filtered header word %0d is %h, expected %h", line.id, word,
                         word_of(header, word), word_of(expected_header, word)));
        end
      end
    end
    if (ensemble) ensemble_lines++;
    if (saturated) filtered_saturated++;
    if (read_error) filtered_read_errors++;
    if (line.expect_ensemble && !ensemble) fail($sformatf("line %0d: ENSEMBLE_SEQUENCE missing", line.id));
    if (line.expect_clean && (ensemble || carried_overflow || carried_write_error || read_error)) begin
      fail($sformatf("line %0d: filtered header should be clean", line.id));
    end
  endtask

  task automatic check_line(input int ctx);
    line_t line;
    logic [127:0] stored_header;
    logic [127:0] header;
    logic [31:0] expected_word[4];
    int own_valid;
    int stored_valid;
    int header_valid;
    bit own_overflow;
    bit continues;
    bit mismatch;
    bit read_error;
    bit saturated;
    logic [5:0] flags;

    if (!context_busy[ctx]) begin
      fail($sformatf("release of idle context %0d", ctx));
      return;
    end
    line = open_lines[ctx];
    lines_checked++;
    if (line.capture) begin
      check_capture_line(ctx);
      return;
    end
    modes_seen[line.context_value.settings.rf_mode][line.context_value.settings.decimation]++;

    if (!line.write_times.exists(line.address) || line.write_times[line.address] != 1) begin
      fail($sformatf("line %0d: header written %0d times", line.id,
                     line.write_times.exists(line.address) ? line.write_times[line.address] : 0));
      context_busy[ctx] = 0;
      return;
    end
    header = line.written[line.address];

    // The writer's own count and overflow
    own_valid = int'(u_writer.valid_beats_q[ctx]);
    own_overflow = u_writer.overflow_q[ctx];
    if (own_overflow != (own_valid < line.expected_beats)) fail("own overflow and count disagree");
    if (own_overflow && !line.allow_overflow) fail($sformatf("line %0d: unexpected overflow", line.id));
    if (!own_overflow && line.expect_overflow) fail($sformatf("line %0d: overflow missing", line.id));
    if (own_overflow) overflow_lines++;

    // Stored block, and whether this line continues it
    stored_header = read_committed(line.address);
    stored_valid = int'(stored_header[15:0]);
    read_error = 0;
    for (int beat = 0; beat <= line.expected_beats; beat++) begin
      bit [31:0] address = line.address + 16 * beat;
      if (read_error_served.exists(address)) begin
        if (line.context_value.accumulate) read_error = 1;
        else fail($sformatf("line %0d: plain line read", line.id));
      end
    end
    continues = 0;
    mismatch = 0;
    if (line.header_failed) failed_headers++;
    if (line.context_value.accumulate) begin
      bit header_fits;
      bit predecessor_failed;
      accumulated_lines++;
      header_fits = stored_header[31:16] == line.context_value.frame &&
          line.context_value.angle != 0 &&
          stored_header[45:42] == line.context_value.angle - 1'b1;
      predecessor_failed = line.predecessor != null && line.predecessor.header_failed;
      if (read_error_served.exists(line.address)) begin
        header_read_errors++;
      end else if (header_fits && line.record_continues && !predecessor_failed) begin
        continues = 1;
      end else begin
        mismatch = 1;
        if (header_fits && !line.record_continues) record_mismatches++;
        if (header_fits && line.record_continues) refused_after_failed_header++;
      end
      if (continues) continued_lines++;
      if (mismatch) mismatch_lines++;
      if (line.expect_mismatch && !mismatch) fail($sformatf("line %0d: should not continue", line.id));
      if (line.expect_continue && !continues) fail($sformatf("line %0d: should continue", line.id));
    end

    // Data beats
    saturated = 0;
    for (int beat = 0; beat < line.expected_beats; beat++) begin
      bit [31:0] address;
      logic [127:0] expected;
      logic [127:0] partial;
      address = line.address + 16 * (beat + 1);
      expected = line.beats[beat];
      if (line.context_value.accumulate) begin
        partial = '0;
        if (continues && beat < stored_valid && !read_error_served.exists(address)) begin
          partial = read_committed(address);
        end
        for (int halfword = 0; halfword < 8; halfword++) begin
          expected[16*halfword+:16] = saturating_add(
              line.beats[beat][16*halfword+:16], partial[16*halfword+:16], saturated);
        end
      end
      if (beat < own_valid) begin
        if (!line.write_times.exists(address) || line.write_times[address] != 1) begin
          fail($sformatf("line %0d: beat %0d written %0d times", line.id, beat,
                         line.write_times.exists(address) ? line.write_times[address] : 0));
        end else if (line.written[address] !== expected) begin
          fail($sformatf("line %0d: beat %0d is %h, expected %h", line.id, beat,
                         line.written[address], expected));
        end
      end else if (line.write_times.exists(address)) begin
        fail($sformatf("line %0d: beat %0d written past the valid length", line.id, beat));
      end
    end
    if (saturated) saturated_lines++;

    // Header
    header_valid = own_valid;
    if (continues && stored_valid < own_valid) begin
      header_valid = stored_valid;
      truncated_continues++;
    end
    flags = {saturated, mismatch, line.window_error, read_error, line.got_write_error, own_overflow};
    if (continues) flags |= stored_header[69:64];
    expected_word[0] = {line.context_value.frame, 16'(header_valid)};
    expected_word[1] = {
      1'b0,
      line.context_value.doppler,
      4'd0,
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
      flags
    };
    expected_word[3] = {1'b0, line.context_value.sample_count, 2'b0, line.context_value.start_depth};
    for (int word = 0; word < 4; word++) begin
      if (word_of(header, word) != expected_word[word]) begin
        fail($sformatf("line %0d: header word %0d is %h, expected %h", line.id, word,
                       word_of(header, word), expected_word[word]));
      end
    end
    if (line.context_value.doppler) doppler_lines++;
    if (line.context_value.doppler && line.context_value.line_slot >= 520 &&
        line.context_value.line_slot < 536) begin
      if (line.context_value.angle != 0) period_release_step = cycle - period_last_release;
      period_last_release = cycle;
    end
    if (line.filtered) begin
      check_filtered(line, own_valid, {expected_word[3], expected_word[2], expected_word[1],
                                       expected_word[0]});
    end

    // The block as this line leaves it is what the next angle reads
    foreach (line.written[address]) begin
      if (!line.dropped.exists(address)) committed[address] = line.written[address];
    end
    written_since_reset[line.address] = 1;
    for (int beat = 0; beat <= line.expected_beats; beat++) begin
      bit [31:0] address = line.address + 16 * beat;
      if (read_error_served.exists(address)) read_error_served.delete(address);
      for (int term = 1; line.filtered && term < line.taps_count(); term++) begin
        address = line.history_address[term] + 16 * beat;
        if (read_error_served.exists(address)) read_error_served.delete(address);
      end
    end
    // Only the immediate predecessor is needed, and a chain of them would keep
    // every line of a slot alive
    line.predecessor = null;
    for (int term = 0; term < int'(WALL_TAPS_MAX); term++) line.history_line[term] = null;
    if (line.arm_error) read_error_plan[line.arm_address] = 1;
    context_busy[ctx] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Line source
  // ---------------------------------------------------------------------------


  int sample_style = 0;

  function automatic line_t make_line(input firing_t firing);
    line_t line = new();
    line.fill(firing, source_rng, lines_started, sample_style);
    lines_started++;
    return line;
  endfunction


  // Line sender. The phases hand each line to one process that sends it, and
  // wait until it is sent. Verilator inlines every task call, and with the
  // sending code inlined at each of some fifty calls the test body became one
  // C++ function that took the compiler ten minutes.
  line_t send_request;
  int send_sample_gap;
  int send_window_percent;
  bit send_synchronized;
  int sends_requested = 0;
  int sends_done = 0;

  task automatic send_line(input line_t line, input int sample_gap, input int window_percent,
                           input bit synchronized = 0);
    if (sends_done != sends_requested) fail("two lines sent at once");
    send_request = line;
    send_sample_gap = sample_gap;
    send_window_percent = window_percent;
    send_synchronized = synchronized;
    sends_requested++;
    wait (sends_done == sends_requested);
  endtask

  initial begin
    forever begin
      wait (sends_done != sends_requested);
      drive_line(send_request, send_sample_gap, send_window_percent, send_synchronized);
      sends_done++;
    end
  end

  // Waits for a free context, opens the line on it and sends its samples
  task automatic drive_line(input line_t line, input int sample_gap, input int window_percent,
                            input bit synchronized);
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
    for (int other = 0; other < CONTEXTS; other++) begin
      if (context_busy[other] && open_lines[other].address == line.address &&
          line.context_value.accumulate) begin
        line.held_by_hazard = 1;
        if (open_lines[other].capture) capture_holds++;
      end
    end
    if (line.held_by_hazard) hazard_holds++;
    open_lines[ctx] = line;
    context_busy[ctx] = 1;
    line_ctx[ctx] = line.context_value;
    if ($test$plusargs("verbose")) begin
      $display("[%s] cycle %0d: line %0d slot %0d frame %0d angle %0d acc %0d on context %0d, %0d beats",
               Name, cycle, line.id, line.context_value.line_slot, line.context_value.frame,
               line.context_value.angle, line.context_value.accumulate, ctx, line.expected_beats);
    end
    if (line.capture) begin
      drive_capture(line, ctx);
      return;
    end

    for (int depth = 0; depth < line.depths; depth++) begin
      for (int beam = 0; beam < int'(Beams); beam++) begin
        ubf_out_sample_t value;
        if (abort_source) begin
          sample = '0;
          return;
        end
        if (depth == 0 && beam == 0) open_record(line);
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

  // The record rule of the Interface specification, section Compounding, at
  // the line's first sample, which opens it at the writer
  task automatic open_record(input line_t line);
    int slot = int'(line.context_value.line_slot);
    int frame = int'(line.context_value.frame);
    int angle = int'(line.context_value.angle);
    bit angle_fits;
    if (frame != last_frame || line.context_value.frame_gap || line.context_value.commit) begin
      current_run++;
    end
    last_frame = frame;
    angle_fits = record_angle.exists(slot) && angle != 0 && record_angle[slot] == angle - 1 &&
        !record_doppler[slot];
    line.record_continues = angle_fits && record_run[slot] == current_run;
    // A filtered member takes member e - j of its run on slot s - j
    for (int term = 1; line.filtered && term < line.taps_count(); term++) begin
      int history_slot = (slot - term) & 1023;
      line.history_record[term] = record_angle.exists(history_slot) &&
          record_run[history_slot] == current_run && record_doppler[history_slot] &&
          record_angle[history_slot] == angle - term;
      line.history_line[term] = record_line.exists(history_slot) ? record_line[history_slot] : null;
    end
    // The engine's run number is 16 bits wide, so an entry a multiple of
    // 65,536 runs old must have been scrubbed by now
    if (angle_fits && record_run[slot] != current_run &&
        (current_run - record_run[slot]) % FrameWrap == 0) begin
      stale_record_matches++;
    end
    // A line whose header write fails leaves nothing for the next angle
    // to continue, whether that angle opens before or after the response
    line.predecessor = record_line.exists(slot) ? record_line[slot] : null;
    record_run[slot] = current_run;
    record_angle[slot] = angle;
    record_doppler[slot] = line.context_value.doppler;
    record_line[slot] = line;
    // A capture empties the slot's entry
    if (line.capture) begin
      record_run.delete(slot);
      record_angle.delete(slot);
      record_doppler.delete(slot);
    end
  endtask

  // Capture source: one block at a time, its beats with gaps, then the end
  task automatic drive_capture(input line_t line, input int ctx);
    int sent;
    sent = 0;
    for (int block = 0; block < line.blocks; block++) begin
      capture_request.valid = 1'b1;
      capture_request.ctx = CONTEXT_INDEX_W'(ctx);
      do @(negedge clk); while (!grant_taken);
      if (block == 0) open_record(line);
      capture_request = '0;
      for (int beat = 0; beat < int'(BlockBeats); beat++) begin
        if (source_rng.chance(20)) @(negedge clk);
        capture_beat_valid = 1'b1;
        capture_beat = line.beats[sent];
        sent++;
        @(negedge clk);
        capture_beat_valid = 1'b0;
      end
    end
    if (line.blocks == 0) open_record(line);
    capture_end.valid = 1'b1;
    capture_end.ctx = CONTEXT_INDEX_W'(ctx);
    capture_end.overflow = 1'b0;
    capture_end.blocks = CAPTURE_BLOCKS_W'(line.blocks);
    @(negedge clk);
    capture_end = '0;
  endtask

  logic grant_taken = 1'b0;

  always @(posedge clk) grant_taken <= capture_request.valid && capture_grant;

  function automatic line_t make_capture(input int slot, input int frame, input int angle,
                                         input int blocks);
    line_t line = new();
    line.id = lines_started;
    line.capture = 1;
    line.blocks = blocks;
    line.full_frame = frame;
    line.context_value = '0;
    line.context_value.capture = 1'b1;
    line.context_value.firing_index = FIRING_INDEX_W'(lines_started);
    line.context_value.frame = FRAME_W'(frame);
    line.context_value.angle = ANGLE_W'(angle);
    line.context_value.line_slot = LINE_SLOT_W'(slot);
    line.context_value.sample_count = COUNT_W'(8 * blocks - 3);
    line.context_value.capture_position = 3'd2;
    line.context_value.settings.output_base = Base;
    line.context_value.settings.output_stride = Stride;
    line.address = Base + Stride * slot;
    line.expected_beats = blocks * int'(BlockBeats);
    for (int beat = 0; beat < line.expected_beats; beat++) begin
      line.beats.push_back({source_rng.next(), source_rng.next(), source_rng.next(),
                            source_rng.next()});
    end
    lines_started++;
    return line;
  endfunction

  // Plans read errors on the header or a data beat of an accumulating line
  task automatic plan_read_error(input line_t line, input bit on_header);
    int beat;
    beat = on_header ? 0 : int'(source_rng.range(1, line.expected_beats));
    read_error_plan[line.address+16*beat] = 1;
  endtask

  function automatic firing_t firing(input int slot, input int frame, input int angle,
                                     input bit accumulate, input bit rf_mode, input int decimation,
                                     input int count);
    /*verilator no_inline_task*/
    firing_t value;
    value.slot = slot;
    value.frame = frame;
    value.angle = angle;
    value.accumulate = accumulate;
    value.frame_end = 0;
    value.rf_mode = rf_mode;
    value.decimation = decimation;
    value.count = count;
    value.start_depth = 100;
    value.base = Base;
    return value;
  endfunction

  bit hung = 0;

  task automatic wait_idle(input string phase);
    int waited = 0;
    while ((open_count() != 0 || writer_busy || compound_busy || axi_busy) && waited < 400000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 400000) begin
      fail($sformatf("%s: not idle after 400000 cycles", phase));
      report_open_lines();
      hung = 1;
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic report_open_lines();
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (context_busy[ctx]) begin
        line_t line = open_lines[ctx];
        $display("[%s] cycle %0d: line %0d (slot %0d, angle %0d, %0d taps, %0d beats) still open on context %0d, %0d history reads issued",
                 Name, cycle, line.id, line.context_value.line_slot, line.context_value.angle,
                 line.taps_count(), line.expected_beats, ctx, line.ar_count);
      end
    end
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    in_reset = 1;
    rst_n = 1'b0;
    sample = '0;
    repeat (cycles) @(negedge clk);
    for (int ctx = 0; ctx < CONTEXTS; ctx++) context_busy[ctx] = 0;
    error_queue.delete();
    read_error_queue.delete();
    read_error_plan.delete();
    read_error_served.delete();
    written_since_reset.delete();
    record_run.delete();
    record_angle.delete();
    record_doppler.delete();
    last_frame = -1;
    record_line.delete();
    rst_n = 1'b1;
    in_reset = 0;
  endtask

  always @(posedge clk) after_reset <= !rst_n;

  // The record sweep takes 512 cycles after every reset, and no read and no
  // header leaves the engine before it is over
  localparam int unsigned SweepCycles = 512;
  int since_reset = 0;
  int lines_in_sweep = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else begin
      since_reset <= since_reset + 1;
      if (since_reset < SweepCycles) begin
        if (rd_cmd_valid) fail("read command during the record sweep");
        if (wr_cmd_valid && wr_cmd.tag[12]) fail("header command during the record sweep");
        if (line_open.valid) lines_in_sweep++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  int frame_number = 1;

  // Frames of one to four angles over two or three interleaved slots, with
  // random modes, latencies, stalls and error responses on R and B
  task automatic phase_mixed(input int frames);
    ready_percent = 70;
    r_percent = 80;
    latency_min = 1;
    latency_max = MaxLatency;
    read_latency_min = 1;
    read_latency_max = MaxLatency;
    write_error_percent = 0;
    for (int frame = 0; frame < frames; frame++) begin
      int angles = int'(source_rng.range(1, 4));
      int slots = int'(source_rng.range(1, 3));
      bit rf_mode = source_rng.chance(40);
      int decimation = int'(source_rng.range(0, 3));
      int count = int'(source_rng.range(1, 120));
      if (frame < 8) begin
        rf_mode = frame[0];
        decimation = frame >> 1;
      end
      if (frame % 5 == 3) count = int'(source_rng.range(200, 400));
      for (int angle = 0; angle < angles; angle++) begin
        for (int slot = 0; slot < slots; slot++) begin
          line_t line;
          firing_t value = firing(slot, frame_number, angle, angle != 0, rf_mode, decimation, count);
          value.frame_end = (angle == angles - 1) && (slot == slots - 1);
          line = make_line(value);
          line.allow_overflow = 1;
          line.data_error = source_rng.chance(8);
          line.header_error = source_rng.chance(5);
          if (angle != 0 && source_rng.chance(10)) plan_read_error(line, source_rng.chance(30));
          send_line(line, int'(source_rng.range(SLOTS / Beams - 1, SLOTS / Beams + 2)), 20);
          if (source_rng.chance(15)) repeat (source_rng.range(1, 300)) @(posedge clk);
        end
      end
      frame_number++;
    end
    wait_idle("mixed");
  endtask

  // The first angle of a line is lost (not sent), an accumulating angle 0
  // is sent, and a frame jumps, so that each later angle flags ANGLE_SEQUENCE
  task automatic phase_sequence();
    line_t line;
    ready_percent = 100;
    r_percent = 100;
    latency_min = 1;
    latency_max = 200;
    read_latency_min = 1;
    read_latency_max = 200;

    // Frame with two angles, then the next frame loses its first angle
    line = make_line(firing(0, frame_number, 0, 0, 0, 1, 40));
    send_line(line, 0, 0);
    line = make_line(firing(0, frame_number, 1, 1, 0, 1, 40));
    line.expect_continue = 1;
    send_line(line, 0, 0);
    frame_number++;
    line = make_line(firing(0, frame_number, 1, 1, 0, 1, 40));
    line.expect_mismatch = 1;
    send_line(line, 0, 0);
    // The flagged angle left a header of this frame, so the next one goes on
    // from it and carries the flag
    line = make_line(firing(0, frame_number, 2, 1, 0, 1, 40));
    line.expect_continue = 1;
    send_line(line, 0, 0);
    frame_number++;

    // Accumulating angle 0 onto a good first angle
    line = make_line(firing(1, frame_number, 0, 0, 1, 0, 30));
    send_line(line, 0, 0);
    line = make_line(firing(1, frame_number, 0, 1, 1, 0, 30));
    line.expect_mismatch = 1;
    send_line(line, 0, 0);
    frame_number++;

    // Sixteen angles on one slot
    for (int angle = 0; angle < 16; angle++) begin
      line = make_line(firing(2, frame_number, angle, angle != 0, 0, 2, 24));
      line.expect_continue = (angle != 0);
      send_line(line, 0, 0);
    end
    frame_number++;
    wait_idle("sequence");
  endtask

  // Lines longer than the read buffer under long read latency fill it, and
  // reads wait for room
  task automatic phase_buffer();
    int count;
    ready_percent = 100;
    r_percent = 100;
    latency_min = 50;
    latency_max = 300;
    read_latency_min = MaxLatency;
    read_latency_max = MaxLatency;
    count = (int'(BufferBeats) * 3) * 16 / (int'(Beams) * 4);
    for (int angle = 0; angle < 3; angle++) begin
      for (int slot = 0; slot < 2; slot++) begin
        line_t line = make_line(firing(slot + 4, frame_number, angle, angle != 0, 0, 0, count));
        line.expect_continue = (angle != 0);
        send_line(line, SLOTS / Beams - 1, 0);
      end
    end
    frame_number++;
    wait_idle("buffer");
  endtask

  // A first angle cut by overflow: the next angle counts beats beyond the
  // stored length as zero and keeps the shorter length
  task automatic phase_overflow();
    line_t line;
    int beats_per_depth = (Beams * 4 + 15) / 16;
    int depths_to_fill = (int'(Cfg.fifo_beats) + 64) / beats_per_depth + 8;
    ready_percent = 100;
    r_percent = 100;
    latency_min = 1;
    latency_max = 50;
    read_latency_min = 1;
    read_latency_max = 50;
    stall = 1;
    line = make_line(firing(6, frame_number, 0, 0, 0, 0, 2 * depths_to_fill));
    line.expect_overflow = 1;
    line.allow_overflow = 1;
    fork
      send_line(line, 0, 0);
      begin
        repeat (depths_to_fill * Beams + 40) @(posedge clk);
        stall = 0;
      end
    join
    line = make_line(firing(6, frame_number, 1, 1, 0, 0, 2 * depths_to_fill));
    line.expect_continue = 1;
    send_line(line, SLOTS / Beams - 1, 0);
    line = make_line(firing(6, frame_number, 2, 1, 0, 0, 2 * depths_to_fill));
    line.expect_continue = 1;
    send_line(line, SLOTS / Beams - 1, 0);
    frame_number++;
    wait_idle("overflow");
  endtask

  // Reset while an accumulating line is being read, added and written, with
  // the memory model reset too, then clean traffic from the first cycle
  task automatic phase_reset();
    line_t line;
    ready_percent = 70;
    r_percent = 70;
    latency_min = 1;
    latency_max = 300;
    read_latency_min = 1;
    read_latency_max = 300;
    line = make_line(firing(7, frame_number, 0, 0, 0, 0, 100));
    send_line(line, 0, 0);
    fork
      begin
        line = make_line(firing(7, frame_number, 1, 1, 0, 0, 400));
        send_line(line, SLOTS / Beams - 1, 0);
      end
      begin
        // Wait until the line is in its read-add-write
        int waited = 0;
        while (!(u_compound.u_reader.reads_open_q != '0 && u_compound.stage_valid_q &&
                 u_compound.stage_sums_q) && waited < 100000) begin
          @(posedge clk);
          waited++;
        end
        if (waited >= 100000) fail("reset phase: no read-add-write seen");
        repeat (20) @(posedge clk);
        abort_source = 1;
      end
    join
    apply_reset(3);
    abort_source = 0;

    // A frame that moved on across the reset does not continue
    frame_number++;
    line = make_line(firing(7, frame_number, 1, 1, 1, 0, 90));
    line.expect_mismatch = 1;
    send_line(line, 0, 0, 1'b1);
    line = make_line(firing(7, frame_number, 0, 0, 1, 0, 90));
    send_line(line, 0, 0);
    line = make_line(firing(7, frame_number, 1, 1, 1, 0, 90));
    line.expect_continue = 1;
    send_line(line, 0, 0);
    frame_number++;
    wait_idle("reset");
  endtask

  // Slot record: the sweep length, lines that open during the sweep, an
  // accumulating angle onto a matching header from before the reset, and two
  // buffers of one slot where the other buffer holds a matching header
  task automatic phase_record();
    localparam logic [31:0] OtherBase = Base + 32'h0100_0000;
    line_t line;
    firing_t value;
    int busy_cycles;
    int frame_before;
    ready_percent = 80;
    r_percent = 80;
    latency_min = 1;
    latency_max = 200;
    read_latency_min = 1;
    read_latency_max = 200;

    // Sweep alone
    apply_reset(3);
    busy_cycles = 0;
    do begin
      @(negedge clk);
      busy_cycles++;
    end while (compound_busy && busy_cycles < 4 * SweepCycles);
    if (busy_cycles != SweepCycles)
      fail($sformatf("busy for %0d cycles after reset, the sweep takes %0d", busy_cycles,
                     SweepCycles));
    sweeps_checked++;

    // Lines that open during the sweep, a first angle and two that continue it
    apply_reset(3);
    for (int angle = 0; angle < 3; angle++) begin
      line = make_line(firing(10, frame_number, angle, angle != 0, 0, 2, 20));
      line.expect_continue = (angle != 0);
      send_line(line, 0, 0, angle == 0);
    end
    frame_number++;
    wait_idle("record sweep");

    // Before the reset: slot 11 gets angle 0 of a frame, and slot 12 angle 0
    // in the other buffer
    frame_before = frame_number;
    line = make_line(firing(11, frame_before, 0, 0, 0, 1, 30));
    send_line(line, 0, 0);
    value = firing(12, frame_before, 0, 0, 1, 0, 30);
    value.base = OtherBase;
    line = make_line(value);
    send_line(line, 0, 0);
    wait_idle("record before reset");
    apply_reset(3);

    // The same frame at angle 1 finds a matching header but no record, and
    // angle 2 continues the flagged line
    for (int angle = 1; angle < 3; angle++) begin
      line = make_line(firing(11, frame_before, angle, 1, 0, 1, 30));
      line.expect_mismatch = (angle == 1);
      line.expect_continue = (angle == 2);
      send_line(line, 0, 0);
    end

    // Slot 12: a whole frame in the first buffer, then the frame of the old
    // header in the other buffer loses its angle 0
    for (int angle = 0; angle < 2; angle++) begin
      line = make_line(firing(12, frame_before - 1, angle, angle != 0, 1, 0, 30));
      line.expect_continue = (angle != 0);
      send_line(line, 0, 0);
    end
    for (int angle = 1; angle < 3; angle++) begin
      value = firing(12, frame_before, angle, 1, 1, 0, 30);
      value.base = OtherBase;
      line = make_line(value);
      line.expect_mismatch = (angle == 1);
      line.expect_continue = (angle == 2);
      send_line(line, 0, 0);
    end
    frame_number++;
    wait_idle("record");
  endtask

  // A first angle whose header write fails, with the header left in memory
  // matching the next angle, must not be continued. Failed writes leave
  // memory untouched, as a real subordinate may.
  task automatic phase_header_error();
    line_t line;
    int frame_before;
    ready_percent = 80;
    r_percent = 80;
    latency_min = 1;
    latency_max = 100;
    read_latency_min = 1;
    read_latency_max = 100;
    drop_failed_writes = 1;

    // Across a reset: slot 13 holds a clean angle 0 of the frame, and after
    // the reset angle 0 again fails on its first data burst and its header
    frame_before = frame_number;
    line = make_line(firing(13, frame_before, 0, 0, 1, 1, 60));
    send_line(line, 0, 0);
    wait_idle("header error before reset");
    apply_reset(3);
    line = make_line(firing(13, frame_before, 0, 0, 1, 1, 60));
    line.data_error = 1;
    line.header_error = 1;
    send_line(line, 0, 0, 1'b1);
    wait_idle("header error after reset");
    for (int angle = 1; angle < 3; angle++) begin
      line = make_line(firing(13, frame_before, angle, 1, 1, 1, 60));
      line.expect_mismatch = (angle == 1);
      line.expect_continue = (angle == 2);
      send_line(line, 0, 0);
    end
    wait_idle("header error, next angles");
    frame_number++;

    // Held lines: with a long write latency angles 1 and 2 open while the
    // failing angle 0 is still in flight. Angle 1 follows the failed line and
    // is flagged, and angle 2 follows angle 1 and continues it.
    latency_min = 900;
    latency_max = 900;
    line = make_line(firing(14, frame_number, 0, 0, 0, 0, 30));
    send_line(line, 0, 0);
    wait_idle("held, clean angle 0");
    line = make_line(firing(14, frame_number, 0, 0, 0, 0, 30));
    line.header_error = 1;
    send_line(line, 0, 0);
    for (int angle = 1; angle < 3; angle++) begin
      line = make_line(firing(14, frame_number, angle, 1, 0, 0, 30));
      line.expect_mismatch = (angle == 1);
      line.expect_continue = (angle == 2);
      send_line(line, 0, 0);
      if (!line.held_by_hazard) fail($sformatf("line %0d: not held behind the failing line", line.id));
    end
    frame_number++;
    wait_idle("held after header error");
    drop_failed_writes = 0;
  endtask

  // Back-to-back compounding onto one slot at decimation 1 with the smallest
  // W + L between lines, 2 us write and read latency and one 2,048-cycle stall
  task automatic phase_sizing();
    localparam int unsigned LineGap = 72 * SLOTS;
    ready_percent = 100;
    r_percent = 100;
    latency_min = MaxLatency;
    latency_max = MaxLatency;
    read_latency_min = MaxLatency;
    read_latency_max = MaxLatency;
    measuring_sizing = 1;
    fork
      begin
        repeat (12000) @(posedge clk);
        stall = 1;
        repeat (StallCycles) @(posedge clk);
        stall = 0;
      end
      begin
        for (int angle = 0; angle < 4; angle++) begin
          line_t line = make_line(firing(8, frame_number, angle, angle != 0, 0, 0, 640));
          line.expect_continue = (angle != 0);
          send_line(line, SLOTS / Beams - 1, 0);
          repeat (LineGap) @(negedge clk);
        end
      end
    join
    frame_number++;
    wait_idle("sizing");
    measuring_sizing = 0;
  endtask


  // Frame number wrap. Each probe slot gets a frame of one or two clean angles
  // a set number of frames before the test frame, and from then on one short
  // plain line per frame goes to the filler slots, so that frames pass as
  // fast as the writer takes lines and every frame is a run of its own. At
  // the test frame a probe loses its first angles or sends them, and more
  // angles follow. Probes with lost_angles below zero are only written.
  typedef struct {
    int slot;
    int age;
    int written_angles;
    int lost_angles;
  } probe_t;

  int frame_wrap_failures = 0;

  // Checks that the block and our record of a slot hold the angle that the
  // next line would continue, with the header's frame equal to the line's.
  // The record entry must be a whole number of run wraps old (RunWrapped),
  // of the line's own run (RunSame) or of any older run (RunOlder).
  typedef enum {
    RunWrapped,
    RunSame,
    RunOlder
  } run_setup_e;

  task automatic check_stale_setup(input int slot, input int frame, input int angle,
                                   input run_setup_e setup, input bit frame_gap = 0);
    logic [127:0] header;
    int run;
    bit run_fits;
    header = read_memory(Base + Stride * slot);
    run = current_run + (int'(FRAME_W'(frame)) != last_frame || frame_gap);
    run_fits = 0;
    if (record_run.exists(slot)) begin
      case (setup)
        RunWrapped: run_fits = record_run[slot] != run && (run - record_run[slot]) % FrameWrap == 0;
        RunSame: run_fits = record_run[slot] == run;
        default: run_fits = record_run[slot] < run;
      endcase
    end
    if (header[31:16] == FRAME_W'(frame) && header[45:42] == ANGLE_W'(angle - 1) &&
        record_angle.exists(slot) && record_angle[slot] == angle - 1 && run_fits) begin
      frame_wrap_setups++;
    end else begin
      fail($sformatf("slot %0d: no matching block and record set up for frame %0d angle %0d", slot,
                     frame, angle));
    end
  endtask

  task automatic send_filler(input int frame);
    localparam int FillerSlot = 20;
    localparam int FillerSlots = 4;
    firing_t value;
    value = firing(FillerSlot + lines_started % FillerSlots, frame, 0, 0, 1, 0, 1);
    value.frame_end = 1;
    send_line(make_line(value), 0, 0);
  endtask

  task automatic send_probe_angle(input probe_t probe, input int frame, input int angle);
    line_t line;
    line = make_line(firing(probe.slot, frame, angle, angle != 0, 0, 1, 24));
    line.expect_mismatch = (probe.lost_angles > 0 && angle == probe.lost_angles);
    line.expect_continue = (angle != 0 && !line.expect_mismatch);
    send_line(line, 0, 0);
  endtask

  task automatic phase_frame_wrap();
    localparam int SettleCycles = 3000;
    probe_t probes[$];
    int failures_before = failures;
    int first_frame;
    int test_frame;
    int oldest;
    int frame;
    int settle_start;
    line_t line;

    ready_percent = 100;
    r_percent = 100;
    latency_min = 1;
    latency_max = 8;
    read_latency_min = 1;
    read_latency_max = 8;

    // Lost first angles exactly 65,536 frames on, and one frame either side
    probes.push_back('{30, FrameWrap, 1, 1});
    probes.push_back('{31, FrameWrap - 1, 1, 1});
    probes.push_back('{32, FrameWrap + 1, 1, 1});
    probes.push_back('{34, FrameWrap, 2, 2});
    // First angle present, at the wrap, at 2^15 - 1 frames and around the
    // scrub's bound
    probes.push_back('{33, FrameWrap, 1, 0});
    probes.push_back('{40, FrameWrap / 2 - 1, 1, 0});
    for (int offset = -1; offset <= 1; offset++) begin
      probes.push_back('{42 + offset, ScrubRuns + offset, 1, 0});
    end
    // Slots that may share a record word with 71 to 77 hold the previous
    // frame, so the scrub clears them while 71 to 77 hold the current one
    for (int slot = 71; slot <= 77; slot += 2) begin
      probes.push_back('{slot - 1, 1, 1, -1});
      probes.push_back('{slot + 512, 1, 1, -1});
      probes.push_back('{slot, FrameWrap, 1, 0});
    end

    oldest = 0;
    foreach (probes[index]) if (probes[index].age > oldest) oldest = probes[index].age;
    first_frame = frame_number;
    test_frame = first_frame + oldest;

    for (frame = first_frame; frame < test_frame; frame++) begin
      foreach (probes[index]) begin
        if (test_frame - probes[index].age == frame) begin
          for (int angle = 0; angle < probes[index].written_angles; angle++) begin
            line = make_line(firing(probes[index].slot, frame, angle, angle != 0, 0, 1, 24));
            line.expect_continue = (angle != 0);
            send_line(line, 0, 0);
          end
        end
      end
      send_filler(frame);
    end

    // Test frame. The first line of each probe, then enough cycles of the
    // same frame for at least one whole scrub pass, then the rest.
    foreach (probes[index]) begin
      if (probes[index].lost_angles > 0 && probes[index].age == FrameWrap) begin
        check_stale_setup(probes[index].slot, test_frame, probes[index].lost_angles, RunWrapped);
      end
    end
    foreach (probes[index]) begin
      if (probes[index].lost_angles >= 0) begin
        send_probe_angle(probes[index], test_frame, probes[index].lost_angles);
      end
    end
    settle_start = cycle;
    while (cycle - settle_start < SettleCycles) send_filler(test_frame);
    for (int step = 1; step < 3; step++) begin
      foreach (probes[index]) begin
        if (probes[index].lost_angles >= 0) begin
          send_probe_angle(probes[index], test_frame, probes[index].lost_angles + step);
        end
      end
    end
    wait_idle("frame wrap");

    // Frames that pass with no line at the engine, as when every trigger in
    // between is ignored. Slot 61 sees a line of another frame in between,
    // which starts a run, so its angle 1 must not continue. Slot 60 sees
    // none, and its angle 1 comes with frame_gap set, as the sequencer marks
    // a line after 65,536 frame advances, so it must not continue either.
    // Angle 2 has the bit clear and continues angle 1.
    frame = test_frame + 1;
    line = make_line(firing(61, frame, 0, 0, 0, 1, 24));
    send_line(line, 0, 0);
    wait_idle("frame jump, first angle");
    send_filler(frame + FrameWrap / 2 + 1);
    check_stale_setup(61, frame + FrameWrap, 1, RunOlder);
    for (int angle = 1; angle < 3; angle++) begin
      line = make_line(firing(61, frame + FrameWrap, angle, 1, 0, 1, 24));
      line.expect_mismatch = (angle == 1);
      line.expect_continue = (angle == 2);
      send_line(line, 0, 0);
    end
    wait_idle("frame jump, one line between");
    frame += FrameWrap + 1;
    line = make_line(firing(60, frame, 0, 0, 0, 1, 24));
    send_line(line, 0, 0);
    wait_idle("frame jump, second first angle");
    check_stale_setup(60, frame + FrameWrap, 1, RunOlder, 1);
    for (int angle = 1; angle < 3; angle++) begin
      line = make_line(firing(60, frame + FrameWrap, angle, 1, 0, 1, 24));
      line.context_value.frame_gap = (angle == 1);
      line.expect_mismatch = (angle == 1);
      line.expect_continue = (angle == 2);
      send_line(line, 0, 0);
    end
    gap_refusals++;
    frame_number = frame + FrameWrap + 1;
    wait_idle("frame jump, no line between");
    frame_wrap_failures = failures - failures_before;
  endtask


  // ---------------------------------------------------------------------------
  // Doppler ensembles
  // ---------------------------------------------------------------------------

  // Coefficient sets: the binomial canceller of the taps, random values, and
  // values near the top of the range that make full-scale samples clip
  typedef enum {
    CoefCanceller,
    CoefRandom,
    CoefLarge
  } coef_set_e;

  function automatic firing_t doppler_firing(input int slot, input int frame, input int member,
                                             input int taps, input int decimation, input int count,
                                             input coef_set_e coef_set);
    firing_t value;
    value = firing(slot, frame, member, 0, 0, decimation, count);
    value.doppler = 1;
    value.taps = taps;
    for (int term = 0; term < int'(WALL_TAPS_MAX); term++) value.coef[term] = 0;
    case (coef_set)
      CoefCanceller: begin
        int binomial = 1;
        for (int term = 0; term < taps; term++) begin
          value.coef[term] = ((term % 2) ? -binomial : binomial) * 8192;
          binomial = binomial * (taps - 1 - term) / (term + 1);
        end
      end
      CoefRandom: begin
        for (int term = 0; term < taps; term++) value.coef[term] = int'(source_rng.range(0, 65535)) - 32768;
      end
      default: begin
        for (int term = 0; term < taps; term++) value.coef[term] = (term % 2) ? -32768 : 32767;
      end
    endcase
    return value;
  endfunction

  // One depth per 2^decimation sample periods, as the IQ demodulator delivers
  function automatic int doppler_gap(input int decimation);
    return (SLOTS << decimation) / Beams - 1;
  endfunction

  task automatic send_member(input firing_t value, input bit expect_clean, input bit expect_ensemble,
                             input int gap = -1);
    line_t line;
    line = make_line(value);
    line.allow_overflow = 1;
    line.expect_clean = expect_clean && line.filtered;
    line.expect_ensemble = expect_ensemble && line.filtered;
    send_line(line, gap < 0 ? doppler_gap(value.decimation) : gap, 0);
  endtask

  int taps_seen[WALL_TAPS_MAX + 1];

  // Ensembles of T = 2, 3 and 4 on consecutive slots, one frame each, with
  // random readies and latencies. Every filtered member counts all its terms.
  task automatic phase_doppler_ensembles();
    ready_percent = 75;
    r_percent = 75;
    latency_min = 1;
    latency_max = 600;
    read_latency_min = 1;
    read_latency_max = 600;
    for (int round = 0; round < 2; round++) begin
      for (int taps = 2; taps <= int'(WALL_TAPS_MAX); taps++) begin
        int members = 3 + taps;
        int decimation = 2 + (taps + round) % 2;
        int count = int'(source_rng.range(8, 90));
        coef_set_e coef_set = coef_set_e'((taps + round) % 3);
        int slot = 200 + 16 * taps + 64 * round;
        sample_style = (coef_set == CoefLarge) ? 1 : 0;
        for (int member = 0; member < members; member++) begin
          send_member(doppler_firing(slot + member, frame_number, member, taps, decimation, count,
                                     coef_set), 1, 0);
        end
        taps_seen[taps]++;
        frame_number++;
      end
    end
    sample_style = 0;
    wait_idle("doppler ensembles");
  endtask

  // Interleaved ensembles A and B, E = 8, T = 3, with the canceller. A gain
  // change committed after A2 lands at B2: B2 and B3 lose the terms of the old
  // run, and so do A3 and A4. Then the same frame again with no commit.
  task automatic phase_doppler_interleaved();
    localparam int SlotA = 300;
    localparam int SlotB = 310;
    ready_percent = 90;
    r_percent = 90;
    latency_min = 100;
    latency_max = 900;
    read_latency_min = 100;
    read_latency_max = 900;
    for (int pass = 0; pass < 2; pass++) begin
      for (int member = 0; member < 8; member++) begin
        for (int position = 0; position < 2; position++) begin
          firing_t value;
          bit flagged;
          value = doppler_firing((position == 0 ? SlotA : SlotB) + member, frame_number, member, 3, 2,
                                 40, CoefCanceller);
          value.commit = pass == 0 && position == 1 && member == 2;
          flagged = pass == 0 && ((position == 1 && (member == 2 || member == 3)) ||
                                  (position == 0 && (member == 3 || member == 4)));
          send_member(value, !flagged, flagged);
        end
      end
      taps_seen[3]++;
      frame_number++;
    end
    wait_idle("doppler interleaved");
  endtask

  // History that does not count: a lost member, a shorter member, a member
  // cut by overflow, a failed raw header, and read errors on a history header
  // and a history beat. Write errors on a filtered burst and a filtered header.
  task automatic phase_doppler_errors();
    line_t line;
    firing_t value;
    int slot;
    int beats_per_depth = (Beams * 4 + 15) / 16;
    ready_percent = 85;
    r_percent = 85;
    latency_min = 1;
    latency_max = 300;
    read_latency_min = 1;
    read_latency_max = 300;

    // T = 2: member 3 is lost, so member 4 finds member 3 of the previous frame
    slot = 400;
    for (int frame = 0; frame < 2; frame++) begin
      for (int member = 0; member < 6; member++) begin
        if (frame == 1 && member == 3) continue;
        send_member(doppler_firing(slot + member, frame_number, member, 2, 2, 30, CoefRandom),
                    !(frame == 1 && member == 4), frame == 1 && member == 4);
      end
      frame_number++;
    end

    // T = 3: member 2 has fewer depths, so members 3 and 4 find a short term
    slot = 420;
    for (int member = 0; member < 6; member++) begin
      value = doppler_firing(slot + member, frame_number, member, 3, 2, member == 2 ? 40 : 64,
                             CoefRandom);
      send_member(value, member == 5, member == 3 || member == 4);
    end
    frame_number++;

    // T = 4: read errors on the header of member 1 as member 3's term 2, and
    // on a data beat of member 2 as member 4's term 2. A member reads only
    // once the member before has its header response, so an error planned at
    // that response reaches the next member's read.
    slot = 440;
    for (int member = 0; member < 7; member++) begin
      value = doppler_firing(slot + member, frame_number, member, 4, 3, 48, CoefRandom);
      line = make_line(value);
      line.allow_overflow = 1;
      line.arm_error = member == 2 || member == 3;
      line.arm_address = (member == 2) ? Base + Stride * (slot + 1) : Base + Stride * (slot + 2) + 16 * 3;
      send_line(line, doppler_gap(3), 0);
    end
    frame_number++;

    // T = 2: member 2's raw header fails, member 3 takes nothing from it.
    // Member 4's first filtered burst and member 5's filtered header fail,
    // member 5 carries member 4's WRITE_ERROR, and member 6 takes nothing
    // from member 5, whose failed filtered header took it out of the record.
    slot = 460;
    for (int member = 0; member < 7; member++) begin
      value = doppler_firing(slot + member, frame_number, member, 2, 2, 50, CoefCanceller);
      line = make_line(value);
      line.allow_overflow = 1;
      line.header_error = member == 2;
      line.expect_ensemble = member == 3 || member == 6;
      line.filtered_data_error = member == 4;
      line.filtered_header_error = member == 5;
      send_line(line, doppler_gap(2), 0);
    end
    frame_number++;

    // The record's Doppler flag. An accumulating angle after a Doppler member
    // of its frame at the angle below does not continue it, whatever the
    // header says. A member whose history slot last took a plain line of the
    // same angle, written to another buffer, does not count it either, though
    // its own buffer still holds the member there.
    slot = 470;
    for (int member = 0; member < 2; member++) begin
      send_member(doppler_firing(slot + member, frame_number, member, 2, 2, 30, CoefRandom), 1, 0);
    end
    line = make_line(firing(slot + 1, frame_number, 2, 1, 0, 2, 30));
    line.expect_mismatch = 1;
    send_line(line, doppler_gap(2), 0);
    value = firing(slot, frame_number, 0, 0, 0, 2, 30);
    value.base = Base + 32'h0100_0000;
    send_line(make_line(value), doppler_gap(2), 0);
    send_member(doppler_firing(slot + 1, frame_number, 1, 2, 2, 30, CoefRandom), 0, 1);
    frame_number++;
    wait_idle("doppler errors");

    // T = 2: member 1 overflows while the port stalls, member 2 finds it
    // short and carries its OVERFLOW, and member 3 is clean again
    begin
      int depths_to_fill = (int'(Cfg.fifo_beats) + 64) / beats_per_depth + 8;
      slot = 480;
      ready_percent = 100;
      r_percent = 100;
      latency_min = 1;
      latency_max = 50;
      read_latency_min = 1;
      read_latency_max = 50;
      send_member(doppler_firing(slot, frame_number, 0, 2, 0, 2 * depths_to_fill, CoefRandom), 0, 0,
                  0);
      wait_idle("doppler overflow, member 0");
      stall = 1;
      line = make_line(doppler_firing(slot + 1, frame_number, 1, 2, 0, 2 * depths_to_fill,
                                      CoefRandom));
      line.allow_overflow = 1;
      line.expect_overflow = 1;
      fork
        send_line(line, 0, 0);
        begin
          repeat (depths_to_fill * Beams + 40) @(posedge clk);
          stall = 0;
        end
      join
      for (int member = 2; member < 4; member++) begin
        send_member(doppler_firing(slot + member, frame_number, member, 2, 0, 2 * depths_to_fill,
                                   CoefRandom), member == 3, member == 2, (2 * SLOTS) / Beams - 1);
      end
      frame_number++;
      wait_idle("doppler overflow");
    end
  endtask

  // T = 4, members back to back at the smallest W + L with long lines, 2 us
  // latencies and one 2,048-cycle stall. Each member's reads wait for the
  // header of the one before while two other history lines are readable.
  task automatic phase_doppler_load();
    localparam int unsigned LineGap = 72 * SLOTS;
    ready_percent = 100;
    r_percent = 100;
    latency_min = MaxLatency;
    latency_max = MaxLatency;
    read_latency_min = MaxLatency;
    read_latency_max = MaxLatency;
    fork
      begin
        repeat (30000) @(posedge clk);
        stall = 1;
        repeat (StallCycles) @(posedge clk);
        stall = 0;
      end
      begin
        for (int member = 0; member < 8; member++) begin
          line_t line;
          line = make_line(doppler_firing(500 + member, frame_number, member, 4, 2, 512,
                                          CoefRandom));
          line.expect_clean = line.filtered;
          send_line(line, doppler_gap(2), 0);
          repeat (LineGap) @(negedge clk);
        end
      end
    join
    taps_seen[4]++;
    frame_number++;
    wait_idle("doppler load");
  endtask

  // The smallest firing period of the Interface specification, section
  // Doppler ensemble: T = 2, N = 64 at decimation 4, 2 us latencies and the
  // smallest W + L, one ensemble of 16 members, the longest, without
  // interleaving. Each firing must find a free line context when it is
  // accepted, W + L before its first sample, and no sample may be lost.
  int doppler_period = 263;
  int context_full = 0;
  int period_busy_most = 0;
  int period_release_step = 0;
  int period_last_release = 0;

  task automatic phase_doppler_period();
    localparam int unsigned WaitPeriods = 71;
    int start;
    ready_percent = 100;
    r_percent = 100;
    latency_min = MaxLatency;
    latency_max = MaxLatency;
    read_latency_min = MaxLatency;
    read_latency_max = MaxLatency;
    void'($value$plusargs("doppler_period=%d", doppler_period));
    @(negedge clk);
    start = cycle;
    for (int member = 0; member < 16; member++) begin
      line_t line;
      while (cycle < start + member * doppler_period * int'(SLOTS)) @(negedge clk);
      if (open_count() > period_busy_most) period_busy_most = open_count();
      if (open_count() == CONTEXTS) begin
        context_full++;
        fail($sformatf("member %0d finds no free line context at a period of %0d", member,
                       doppler_period));
      end
      while (cycle < start + (member * doppler_period + WaitPeriods) * int'(SLOTS)) @(negedge clk);
      line = make_line(doppler_firing(520 + member, frame_number, member, 2, 2, 64, CoefRandom));
      line.expect_clean = line.filtered;
      send_line(line, doppler_gap(2), 0, 1'b1);
    end
    frame_number++;
    wait_idle("doppler period");
    $display("[%s] Doppler period %0d: at most %0d contexts busy at an acceptance, %0d cycles between the last two releases",
             Name, doppler_period, period_busy_most, period_release_step);
  endtask

  // Members of many read groups. Where the read buffer holds fewer than 31
  // beats for each history block, the reader splits a member's history into
  // groups of a few beats, and the writer sends the line's data in bursts
  // short enough to leave while the next group waits for room. Blocks near
  // the end of a 4 KB page split their groups and bursts there too, each
  // block at a beat of its own.
  int group_members = 0;
  int split_members = 0;

  // Beat of a block that opens the next 4 KB page (the header is beat 0), or
  // 0 when the block ends in its first page
  function automatic int page_beat(input bit [31:0] block, input int beats);
    int room = (4096 - int'(block[11:0])) / 16;
    return (room <= beats) ? room : 0;
  endfunction

  task automatic send_group_ensemble(input int taps, input int first_slot, input int count,
                                     input int decimation, input coef_set_e coef_set,
                                     inout line_t filtered[$]);
    int beats;
    if (hung) return;
    sample_style = (coef_set == CoefLarge) ? 1 : 0;
    for (int member = 0; member < taps + 2; member++) begin
      line_t line;
      line = make_line(doppler_firing((first_slot + member) % 1024, frame_number, member, taps,
                                      decimation, count, coef_set));
      line.expect_clean = line.filtered;
      if (line.filtered) filtered.push_back(line);
      beats = line.expected_beats;
      send_line(line, doppler_gap(decimation), 0);
    end
    sample_style = 0;
    taps_seen[taps]++;
    frame_number++;
    wait_idle($sformatf("Doppler groups, T = %0d, %0d samples at slot %0d", taps, count, first_slot));
    if (!hung) begin
      $display("[%s] cycle %0d: T = %0d, %0d samples, %0d beats at slots %0d to %0d done", Name,
               cycle, taps, count, beats, first_slot, (first_slot + taps + 1) % 1024);
    end
  endtask

  task automatic phase_doppler_groups();
    line_t filtered[$];
    ready_percent = 75;
    r_percent = 75;
    latency_min = 1;
    latency_max = 20;
    read_latency_min = 1;
    read_latency_max = 20;

    // One data beat more than the buffer holds of each history block, 11 at
    // T = 4 and 17 at T = 3. The last two members of the second ensemble
    // cross a page.
    send_group_ensemble(4, 200, 88, 2, CoefRandom, filtered);
    send_group_ensemble(3, 248, 136, 2, CoefRandom, filtered);

    // 64 beats at T = 4, every block across a page, with the memory model
    // stalled for 1,024 cycles in member 3
    if (!hung) begin
      int stalled_member = lines_started + 3;
      fork
        send_group_ensemble(4, 760, 512, 2, CoefRandom, filtered);
        begin
          wait (lines_started > stalled_member);
          repeat (3000) @(posedge clk);
          stall = 1;
          repeat (1024) @(posedge clk);
          stall = 0;
        end
      join
    end

    // Random lengths: T = 3 of 11 to 64 beats, slot 0 taking its history from
    // slots 1023 and 1022, T = 4 of 11 to 40 beats at decimation 8 with
    // clipping coefficients, and T = 3 of 11 to 32 beats with the canceller.
    // Then T = 2, which reads one block and keeps groups of 16 beats.
    send_group_ensemble(3, 1021, int'(source_rng.range(81, 512)), 2, CoefRandom, filtered);
    send_group_ensemble(4, 232, int'(source_rng.range(161, 640)), 3, CoefLarge, filtered);
    send_group_ensemble(3, 700, int'(source_rng.range(81, 256)), 2, CoefCanceller, filtered);
    send_group_ensemble(2, 486, 512, 2, CoefRandom, filtered);

    // Each filtered member read more than one group, and some crossed a page
    // at a beat other than that of their history blocks
    foreach (filtered[index]) begin
      line_t line = filtered[index];
      int terms = line.taps_count() - 1;
      int own_beat = page_beat(line.address, line.expected_beats);
      if (line.ar_count > terms) group_members++;
      else if (!hung) fail($sformatf("line %0d: history read in one group", line.id));
      for (int term = 1; term <= terms; term++) begin
        int history_beat = page_beat(line.history_address[term], line.expected_beats);
        if (own_beat != 0 && history_beat != 0 && history_beat != own_beat) begin
          split_members++;
          break;
        end
      end
    end
    $display("[%s] %0d filtered members over more than one read group, %0d with blocks across a page at different beats",
             Name, group_members, split_members);
    if (!hung && split_members == 0) fail("no member across a page at a beat of its own");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    done_o = 0;
    failures_o = 0;
    checks_o = 0;
    rst_n = 1'b1;
    in_reset = 1;
    sample = '0;
    line_ctx = '0;
    capture_request = '0;
    capture_beat_valid = 1'b0;
    capture_beat = '0;
    capture_end = '0;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) context_busy[ctx] = 0;
    rst_n <= 1'b0;
    checking = 1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    in_reset = 0;

    // +frame_wrap_only runs the frame wrap phase alone, without the coverage
    // checks of the whole test
    if (DopplerOnly) begin
      run_doppler();
    end else if ($test$plusargs("frame_wrap_only")) begin
      phase_frame_wrap();
      report_frame_wrap();
      if (angle_events != mismatch_lines) begin
        fail($sformatf("%0d ANGLE_SEQUENCE events for %0d lines", angle_events, mismatch_lines));
      end
      failures_o = failures;
      checks_o = lines_checked;
      done_o = 1;
    end else begin
      run_all();
    end
  end

  task automatic report_frame_wrap();
    $display("[%s] cycle %0d: frame wrap done, %0d lines checked, %0d failures in the phase",
             Name, cycle, lines_checked, frame_wrap_failures);
    // Matching blocks set up, of which the record entry is a whole run wrap
    // old, and lines refused only because of frame_gap
    $display("[%s] %0d matching blocks set up, %0d records a run wrap old, %0d refused after a frame gap",
             Name, frame_wrap_setups, stale_record_matches, gap_refusals);
    if (frame_wrap_setups != 4 || stale_record_matches != 2 || gap_refusals != 1) begin
      fail("frame wrap cases not set up");
    end
  endtask

  // Capture lines pass through in bursts longer than 16 beats and empty the
  // record of their slot. In frame 0 a capture header of fewer than 65,536
  // beats matches the next angle's frame and angle, so only the record keeps
  // that angle from continuing the capture block. The angle opens while the
  // capture is still in flight, so its read waits for the capture's header.
  task automatic phase_capture();
    line_t line;
    ready_percent = 80;
    r_percent = 80;
    latency_min = 900;
    latency_max = 900;
    read_latency_min = 1;
    read_latency_max = 200;
    for (int slot = 20; slot < 22; slot++) begin
      line = make_line(firing(slot, 0, 0, 0, 0, 0, 60));
      send_line(line, 0, 0);
      line = make_capture(slot, 0, 0, 3);
      send_line(line, 0, 0);
      line = make_line(firing(slot, 0, 1, 1, 0, 0, 60));
      line.expect_mismatch = 1;
      send_line(line, 0, 0);
      line = make_line(firing(slot, 0, 2, 1, 0, 0, 60));
      line.expect_continue = 1;
      send_line(line, 0, 0);
    end
    // A capture between frames, then a whole frame on its slot
    line = make_capture(22, frame_number, 3, 2);
    send_line(line, 0, 0);
    frame_number++;
    latency_min = 1;
    latency_max = 300;
    for (int angle = 0; angle < 3; angle++) begin
      line = make_line(firing(22, frame_number, angle, angle != 0, 1, 0, 40));
      line.expect_continue = (angle != 0);
      send_line(line, 0, 0);
    end
    frame_number++;
    wait_idle("capture");
  endtask

  // A hung engine keeps its line contexts, so the Doppler bench stops at the
  // first phase that does not go idle
  task automatic run_doppler();
    phase_doppler_groups();
    $display("[%s] cycle %0d: Doppler groups done, %0d lines checked", Name, cycle, lines_checked);
    if (!hung) begin
      phase_doppler_ensembles();
      $display("[%s] cycle %0d: Doppler ensembles done, %0d lines checked", Name, cycle,
               lines_checked);
    end
    if (!hung) begin
      phase_doppler_interleaved();
      $display("[%s] cycle %0d: Doppler interleaved done, %0d lines checked", Name, cycle,
               lines_checked);
    end
    if (!hung) begin
      phase_doppler_errors();
      $display("[%s] cycle %0d: Doppler errors done, %0d lines checked", Name, cycle, lines_checked);
    end

    if (lines_checked != lines_started) begin
      fail($sformatf("%0d lines started, %0d checked", lines_started, lines_checked));
    end
    if (read_error_events != read_errors_sent) begin
      fail($sformatf("%0d read error events for %0d error beats", read_error_events,
                     read_errors_sent));
    end
    if (ensemble_events != ensemble_lines) begin
      fail($sformatf("%0d ENSEMBLE_SEQUENCE events for %0d lines", ensemble_events, ensemble_lines));
    end
    for (int taps = 2; taps <= int'(WALL_TAPS_MAX); taps++) begin
      if (taps_seen[taps] == 0) fail($sformatf("no ensemble with %0d taps", taps));
    end
    if (filtered_lines == 0 || lockstep_groups == 0 || group_members == 0) begin
      fail("Doppler rules not covered");
    end
    $display(
        "[%s] %0d Doppler lines, %0d filtered (%0d ENSEMBLE_SEQUENCE, %0d saturated, %0d READ_ERROR), %0d terms counted, %0d not, %0d short, %0d carrying flags",
        Name, doppler_lines, filtered_lines, ensemble_lines, filtered_saturated, filtered_read_errors,
        terms_counted, terms_not_counted, short_histories, carried_flags);
    $display(
        "[%s] %0d history reads, %0d lockstep groups, %0d cycles with the read buffer full, %0d reads outstanding at most",
        Name, history_reads, lockstep_groups, buffer_full_cycles, max_reads_outstanding);
    failures_o = failures;
    checks_o = lines_checked;
    done_o = 1;
  endtask

  task automatic run_all();
    phase_mixed(24);
    $display("[%s] cycle %0d: mixed done, %0d lines checked", Name, cycle, lines_checked);
    phase_sequence();
    $display("[%s] cycle %0d: sequence done, %0d lines checked", Name, cycle, lines_checked);
    phase_buffer();
    $display("[%s] cycle %0d: buffer done, %0d lines checked", Name, cycle, lines_checked);
    phase_overflow();
    $display("[%s] cycle %0d: overflow done, %0d lines checked", Name, cycle, lines_checked);
    phase_header_error();
    $display("[%s] cycle %0d: header error done, %0d lines checked", Name, cycle, lines_checked);
    if (RunSizing) begin
      phase_sizing();
      $display("[%s] cycle %0d: sizing done, %0d lines checked", Name, cycle, lines_checked);
    end
    phase_reset();
    $display("[%s] cycle %0d: reset done, %0d lines checked", Name, cycle, lines_checked);
    phase_record();
    $display("[%s] cycle %0d: record done, %0d lines checked", Name, cycle, lines_checked);
    phase_capture();
    $display("[%s] cycle %0d: capture done, %0d lines checked", Name, cycle, lines_checked);
    phase_doppler_ensembles();
    $display("[%s] cycle %0d: Doppler ensembles done, %0d lines checked", Name, cycle, lines_checked);
    phase_doppler_interleaved();
    $display("[%s] cycle %0d: Doppler interleaved done, %0d lines checked", Name, cycle,
             lines_checked);
    phase_doppler_errors();
    $display("[%s] cycle %0d: Doppler errors done, %0d lines checked", Name, cycle, lines_checked);
    phase_doppler_load();
    $display("[%s] cycle %0d: Doppler load done, %0d lines checked", Name, cycle, lines_checked);
    if (RunSizing) begin
      phase_doppler_period();
      $display("[%s] cycle %0d: Doppler period done, %0d lines checked", Name, cycle, lines_checked);
    end
    phase_frame_wrap();
    report_frame_wrap();

    // Every case must have happened
    if (lines_checked + 1 != lines_started) begin
      fail($sformatf("%0d lines started, %0d checked", lines_started, lines_checked));
    end
    if (angle_events != mismatch_lines) begin
      fail($sformatf("%0d ANGLE_SEQUENCE events for %0d lines", angle_events, mismatch_lines));
    end
    if (read_error_events != read_errors_sent) begin
      fail($sformatf("%0d read error events for %0d error beats", read_error_events,
                     read_errors_sent));
    end
    if (continued_lines == 0 || mismatch_lines < 3 || saturated_lines == 0) fail("rules not covered");
    if (read_errors_sent == 0 || header_read_errors == 0) fail("no read error on data and header");
    if (write_errors_sent == 0) fail("no write error");
    if (hazard_holds == 0) fail("no read held by the hazard");
    if (buffer_full_cycles == 0) fail("read buffer never full");
    if (truncated_continues == 0) fail("no continued line after a truncated angle");
    if (record_mismatches < 2) fail("record never refused a matching header");
    if (lines_in_sweep == 0 || sweeps_checked == 0) fail("record sweep not covered");
    if (refused_after_failed_header < 2) fail("no matching header refused after a failed header");
    if (max_reads_outstanding < 8) fail($sformatf("at most %0d reads outstanding", max_reads_outstanding));
    if (early_beat_count == 0) fail("no W beat before the AW handshake of its burst");
    if (capture_lines != 3) fail($sformatf("%0d capture lines checked, expected 3", capture_lines));
    if (capture_bursts_long == 0) fail("no capture burst above 16 beats");
    if (capture_holds == 0) fail("no read held behind a capture line");
    if (ensemble_events != ensemble_lines) begin
      fail($sformatf("%0d ENSEMBLE_SEQUENCE events for %0d lines", ensemble_events, ensemble_lines));
    end
    for (int taps = 2; taps <= int'(WALL_TAPS_MAX); taps++) begin
      if (taps_seen[taps] == 0) fail($sformatf("no ensemble with %0d taps", taps));
    end
    if (filtered_lines == 0 || terms_not_counted == 0 || short_histories == 0 || carried_flags == 0 ||
        filtered_saturated == 0 || lockstep_groups == 0) begin
      fail("Doppler rules not covered");
    end
    if (history_refused_by_record == 0 || history_refused_after_failure == 0) begin
      fail("no matching history header refused by the record or after a failed header");
    end
    if (history_header_errors == 0 || history_beat_errors == 0) fail("no read error on history");
    if (filtered_write_errors == 0) fail("no write error on a filtered burst");
    for (int mode = 0; mode < 2; mode++) begin
      for (int decimation = 0; decimation < 4; decimation++) begin
        if (modes_seen[mode][decimation] == 0) begin
          fail($sformatf("no line with RF mode %0d and decimation %0d", mode, decimation));
        end
      end
    end

    $display(
        "[%s] %0d lines, %0d accumulating (%0d continued, %0d ANGLE_SEQUENCE, %0d saturated, %0d shortened), %0d overflowed",
        Name, lines_checked, accumulated_lines, continued_lines, mismatch_lines, saturated_lines,
        truncated_continues, overflow_lines);
    $display(
        "[%s] %0d reads checked against earlier writes, %0d lines held by the hazard, %0d read errors (%0d on headers), %0d write errors, %0d cycles with the read buffer full, %0d reads outstanding at most",
        Name, reads_checked, hazard_holds, read_errors_sent, header_read_errors, write_errors_sent,
        buffer_full_cycles, max_reads_outstanding);
    $display("[%s] peak FIFO %0d beats, sizing peak %0d beats", Name, peak_fifo, sizing_peak_fifo);
    $display("[%s] %0d matching headers refused by the record, %0d lines opened during a sweep",
             Name, record_mismatches, lines_in_sweep);
    $display("[%s] %0d failed header writes, %0d matching lines refused after one", Name,
             failed_headers, refused_after_failed_header);
    $display("[%s] %0d W beats before the AW handshake of their burst", Name, early_beat_count);
    $display("[%s] %0d capture lines, %0d capture bursts above 16 beats, %0d reads held behind one",
             Name, capture_lines, capture_bursts_long, capture_holds);
    $display(
        "[%s] %0d Doppler lines, %0d filtered (%0d ENSEMBLE_SEQUENCE, %0d saturated, %0d READ_ERROR), %0d terms counted, %0d not (%0d refused by the record, %0d after a failed header), %0d short, %0d carrying flags",
        Name, doppler_lines, filtered_lines, ensemble_lines, filtered_saturated, filtered_read_errors,
        terms_counted, terms_not_counted, history_refused_by_record, history_refused_after_failure,
        short_histories, carried_flags);
    $display(
        "[%s] %0d history reads, %0d lockstep groups, %0d history read errors (%0d on headers), %0d filtered write errors, period %0d sample periods, %0d without a free context",
        Name, history_reads, lockstep_groups, history_beat_errors + history_header_errors,
        history_header_errors, filtered_write_errors, doppler_period, context_full);
    failures_o = failures;
    checks_o = lines_checked;
    done_o = 1;
  endtask

endmodule
