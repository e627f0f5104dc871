// Top-level testbench for Unau-BF. Delays are in picoseconds, the simulator's default unit.

module tb_top;
  import ubf_pkg::*;
  import tb_top_pkg::*;

`ifdef UBF_BUILD_SMALL
  localparam ubf_cfg_t Cfg = UBF_SMALL;
`else
  localparam ubf_cfg_t Cfg = UBF_LARGE;
`endif
  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned Beams = Cfg.beams;

  // 600 MHz core clock and an unrelated 100 MHz APB clock
  localparam int unsigned ClkHalfPs = 833;
  localparam int unsigned PclkHalfPs = 4999;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;
  longint unsigned cycle = 0;

  // +pclk=fast (1.25 GHz) and +pclk=slow (31 MHz) run the APB clock at other ratios
  localparam int unsigned FastPclkHalfPs = 401;
  localparam int unsigned SlowPclkHalfPs = 16007;
  int unsigned pclk_half_ps = PclkHalfPs;

  always #(ClkHalfPs) clk = ~clk;
  initial begin
    string pclk_speed;
    if (!$value$plusargs("pclk=%s", pclk_speed)) pclk_speed = "";
    case (pclk_speed)
      "fast": begin
        pclk_half_ps = FastPclkHalfPs;
        forever #(FastPclkHalfPs) pclk = ~pclk;
      end
      "slow": begin
        pclk_half_ps = SlowPclkHalfPs;
        forever #(SlowPclkHalfPs) pclk = ~pclk;
      end
      default: forever #(PclkHalfPs) pclk = ~pclk;
    endcase
  end
  always @(posedge clk) cycle <= cycle + 1;

  apb_req_t apb_req;
  apb_resp_t apb_resp;
  axi_req_t axi_req;
  axi_resp_t axi_resp;
  logic [Channels-1:0][SAMPLE_W-1:0] afe_sample;
  logic [Channels-1:0] afe_valid;
  logic trigger = 1'b0;
  logic [FIRING_INDEX_W-1:0] trigger_index = '0;
  logic irq;

  ubf_top #(
      .Cfg(Cfg)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pclk           (pclk),
      .presetn        (presetn),
      .apb_req_i      (apb_req),
      .apb_resp_o     (apb_resp),
      .axi_req_o      (axi_req),
      .axi_resp_i     (axi_resp),
      .afe_sample_i   (afe_sample),
      .afe_valid_i    (afe_valid),
      .trigger_i      (trigger),
      .trigger_index_i(trigger_index),
      .irq_o          (irq)
  );

  tb_apb_master u_apb (
      .pclk      (pclk),
      .presetn   (presetn),
      .apb_req_o (apb_req),
      .apb_resp_i(apb_resp)
  );

  tb_axi_memory u_memory (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle_i   (cycle),
      .axi_req_i (axi_req),
      .axi_resp_o(axi_resp)
  );

  tb_axi_checker #(
      .CaptureBurstBeats(Cfg.capture_burst_beats)
  ) u_axi_checker (
      .clk       (clk),
      .rst_n     (rst_n),
      .axi_req_i (axi_req),
      .axi_resp_i(axi_resp)
  );

  tb_afe_model #(
      .Channels(Channels)
  ) u_afe (
      .clk         (clk),
      .cycle_i     (cycle),
      .afe_sample_o(afe_sample),
      .afe_valid_o (afe_valid)
  );

  tb_cover u_cover (
      .clk     (clk),
      .rst_n   (rst_n),
      .pclk    (pclk),
      .presetn (presetn),
      .apb_req (apb_req),
      .apb_resp(apb_resp),
      .axi_req (axi_req),
      .axi_resp(axi_resp),
      .irq     (irq)
  );

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq))
  else fail("irq_o unknown");

  // ---------------------------------------------------------------------------
  // Clock-cycle helpers
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Returns at the edge whose index is at least target
  task automatic wait_until_cycle(input longint unsigned target);
    do @(posedge clk); while (cycle < target);
  endtask

  function automatic longint unsigned period_cycle(input longint unsigned period);
    return u_afe.period_zero_cycle() + CYCLES_PER_PERIOD * period;
  endfunction

  function automatic longint unsigned current_period();
    longint unsigned zero;
    zero = u_afe.period_zero_cycle();
    return (cycle < zero) ? 0 : (cycle - zero) / CYCLES_PER_PERIOD;
  endfunction

  // Trigger pulse sampled at the given slot of the given period
  task automatic trigger_at(input longint unsigned period, input int unsigned slot,
                            input int unsigned index);
    longint unsigned edge_index;
    edge_index = period_cycle(period) + slot;
    if (cycle >= edge_index) fail($sformatf("trigger for period %0d is late", period));
    wait_until_cycle(edge_index - 1);
    trigger <= 1'b1;
    trigger_index <= FIRING_INDEX_W'(index);
    @(posedge clk);
    trigger <= 1'b0;
    trigger_index <= FIRING_INDEX_W'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------

  // Release rst_n just after a strobe group, so the first strobe the ingress
  // sees after the reset is the next group's.
  task automatic release_core_reset();
    if (u_afe.running) begin
      while (u_afe.phase_in_period(cycle + 1) != u_afe.max_skew + 1) @(posedge clk);
      #(ClkHalfPs / 2) rst_n = 1'b1;
      u_afe.restart_after(cycle + 4);
    end else begin
      @(posedge clk);
      #(ClkHalfPs / 2) rst_n = 1'b1;
    end
  endtask

  // The APB bridge answers PSLVERR for four pclk edges after rst_n rises
  task automatic wait_bridge_ready();
    repeat (6) @(posedge pclk);
  endtask

  task automatic pulse_core_reset(input int unsigned cycles);
    #(ClkHalfPs / 3) rst_n = 1'b0;
    wait_cycles(cycles);
    release_core_reset();
    wait_bridge_ready();
  endtask

  // Both resets start high and fall at 1 ps, so asynchronous resets see an edge
  task automatic power_on_reset();
    #1;
    rst_n   = 1'b0;
    presetn = 1'b0;
    wait_cycles(20);
    @(posedge pclk);
    #(PclkHalfPs / 2) presetn = 1'b1;
    release_core_reset();
    wait_bridge_ready();
  endtask

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------

  longint unsigned max_cycles = 3_000_000;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    wait (cycle >= max_cycles);
    fail($sformatf("watchdog expired after %0d cycles", max_cycles));
  end

  // ---------------------------------------------------------------------------
  // Line blocks
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned firing;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned beats;
    logic [3:0][31:0] header;
    logic [3:0][31:0] mask;
    int unsigned first;
    int unsigned count;
    // A capture line keeps its data beats in capture_beat from index first on and its
    // bursts in capture_burst_* from burst_first on, with the global index of the
    // first sample of its block 0
    bit capture;
    longint unsigned first_sample;
    int unsigned burst_first;
    int unsigned burst_count;
  } block_t;

  block_t blocks[$];
  logic [AXI_DATA_W-1:0] capture_beat[$];
  bit capture_beat_known[$];
  logic [AXI_ADDR_W-1:0] capture_burst_addr[$];
  int unsigned capture_burst_beats[$];
  int unsigned sample_depth[$];
  int unsigned sample_beam[$];
  real sample_i[$];
  real sample_q[$];
  real ser_target_db = 60.0;
  real lowest_ser_db = 999.0;
  int unsigned ser_blocks = 0;

  function automatic void note_ser(input real ser);
    if (ser < lowest_ser_db) lowest_ser_db = ser;
    ser_blocks++;
  endfunction

  function automatic void print_lowest_ser();
    if (ser_blocks > 0)
      $display("case SER: lowest %0.1f dB over %0d blocks", lowest_ser_db, ser_blocks);
  endfunction

  function automatic logic [31:0] header_word(input logic [AXI_ADDR_W-1:0] addr,
                                              input int unsigned word);
    return u_memory.read_word(addr + AXI_ADDR_W'(4 * word));
  endfunction

  function automatic void check_header(input block_t block);
    for (int w = 0; w < 4; w++) begin
      logic [31:0] seen;
      seen = header_word(block.addr, w);
      if ((seen & block.mask[w]) != (block.header[w] & block.mask[w]))
        fail($sformatf(
             "firing %0d block %h header word %0d is %h, expected %h under mask %h",
             block.firing,
             block.addr,
             w,
             seen,
             block.header[w],
             block.mask[w]
             ));
    end
  endfunction

  // Unpack one output value of the block from memory
  function automatic void read_output(input logic [AXI_ADDR_W-1:0] addr, input bit rf_mode,
                                      input int unsigned position, output real i_value,
                                      output real q_value);
    logic [31:0] word;
    if (rf_mode) begin
      word = u_memory.read_word(addr + AXI_BEAT_BYTES + AXI_ADDR_W'(2 * (position & ~1)));
      i_value = real'($signed(word[16*(position%2)+:16]));
      q_value = 0.0;
    end else begin
      word = u_memory.read_word(addr + AXI_BEAT_BYTES + AXI_ADDR_W'(4 * position));
      i_value = real'($signed(word[15:0]));
      q_value = real'($signed(word[31:16]));
    end
  endfunction

  function automatic void check_block(input block_t block);
    logic [31:0] word2;
    bit rf_mode;
    int unsigned beams;
    real signal;
    real error;
    real worst;
    real ser;
    int dump_fd;
    string dump_prefix;
    if (block.capture) begin
      check_capture_block(block);
      return;
    end
    check_header(block);

    word2   = header_word(block.addr, 2);
    rf_mode = block.mask[2][8] ? block.header[2][8] : word2[8];
    beams   = block.mask[2][15:12] == 4'hF ? int'(block.header[2][15:12]) : int'(word2[15:12]);
    if (beams == 0) beams = Beams;

    // +dump=PREFIX writes the line as read back, for offline comparison
    dump_fd = 0;
    if ($value$plusargs("dump=%s", dump_prefix))
      dump_fd = $fopen($sformatf("%s_%0d.txt", dump_prefix, block.firing), "w");

    signal = 0.0;
    error  = 0.0;
    worst  = 0.0;
    for (int unsigned s = block.first; s < block.first + block.count; s++) begin
      real i_value;
      real q_value;
      real i_error;
      real q_error;
      read_output(block.addr, rf_mode, sample_depth[s] * beams + sample_beam[s], i_value, q_value);
      if (dump_fd != 0)
        $fdisplay(
            dump_fd,
            "%0d %0d %0d %0d %0.4f %0.4f",
            sample_depth[s],
            sample_beam[s],
            $rtoi(
                i_value
            ),
            $rtoi(
                q_value
            ),
            sample_i[s],
            sample_q[s]
        );
      i_error = i_value - sample_i[s];
      q_error = q_value - sample_q[s];
      signal += sample_i[s] * sample_i[s] + sample_q[s] * sample_q[s];
      error += i_error * i_error + q_error * q_error;
      if (i_error * i_error + q_error * q_error > worst * worst)
        worst = $sqrt(i_error * i_error + q_error * q_error);
    end

    if (dump_fd != 0) $fclose(dump_fd);
    if (block.count == 0) begin
      $display("firing %0d block %h: header matches, no samples to compare", block.firing,
               block.addr);
      return;
    end
    ser = (error == 0.0) ? 999.0 : 10.0 * $log10(signal / error);
    note_ser(ser);
    $display(
        "firing %0d block %h: header matches, SER %0.1f dB over %0d samples, worst error %0.2f",
        block.firing, block.addr, ser, block.count, worst);
    if (ser < ser_target_db)
      fail($sformatf(
           "firing %0d block %h: SER %0.1f dB below %0.1f dB",
           block.firing,
           block.addr,
           ser,
           ser_target_db
           ));
  endfunction

  function automatic int open_file(input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    return fd;
  endfunction

  function automatic void load_expected(input string path);
    int fd;
    string token;
    fd = open_file(path);
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      block_t block;
      block = '{default: '0};
      if (token == "CAPTURE") begin
        read_capture_block(fd, path, block);
        blocks.push_back(block);
        continue;
      end
      if (token != "BLOCK") fail($sformatf("%s: unexpected token %s", path, token));
      if ($fscanf(fd, "%d %h %d", block.firing, block.addr, block.beats) != 3)
        fail($sformatf("%s: bad BLOCK line", path));
      if ($fscanf(fd, "%s", token) != 1 || token != "HEADER")
        fail($sformatf("%s: HEADER missing for firing %0d", path, block.firing));
      for (int w = 0; w < 4; w++) void'($fscanf(fd, "%h", block.header[w]));
      for (int w = 0; w < 4; w++) begin
        if ($fscanf(fd, "%h", block.mask[w]) != 1) fail($sformatf("%s: short HEADER line", path));
      end
      block.first = sample_depth.size();
      block.count = 0;
      forever begin
        int unsigned depth;
        int unsigned beam;
        real i_value;
        real q_value;
        if ($fscanf(fd, "%s", token) != 1) fail($sformatf("%s: END missing", path));
        if (token == "END") break;
        if (token != "S") fail($sformatf("%s: unexpected token %s", path, token));
        if ($fscanf(fd, "%d %d %f %f", depth, beam, i_value, q_value) != 4)
          fail($sformatf("%s: bad S line in firing %0d", path, block.firing));
        sample_depth.push_back(depth);
        sample_beam.push_back(beam);
        sample_i.push_back(i_value);
        sample_q.push_back(q_value);
        block.count++;
      end
      blocks.push_back(block);
    end
    $fclose(fd);
  endfunction

  // Every write burst must fall inside one expected block
  function automatic void check_no_stray_writes();
    foreach (u_memory.writes_done[i]) begin
      bit inside_block;
      inside_block = 1'b0;
      foreach (blocks[b]) begin
        if (u_memory.writes_done[i].addr >= blocks[b].addr &&
            u_memory.writes_done[i].addr < blocks[b].addr +
            AXI_ADDR_W'((blocks[b].beats + 1) * AXI_BEAT_BYTES))
          inside_block = 1'b1;
      end
      if (!inside_block)
        fail($sformatf(
             "write burst at %h is outside every expected block", u_memory.writes_done[i].addr));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model cases
  // ---------------------------------------------------------------------------

  typedef struct {
    longint unsigned period;
    bit is_trigger;
    // A trigger of period -1, pulsed before the first strobe
    bit early;
    int unsigned slot;
    logic [31:0] value;
    logic [APB_ADDR_W-1:0] addr;
  } action_t;

  action_t timeline[$];

  task automatic apply_setup(input string path);
    int fd;
    string token;
    logic [31:0] addr;
    logic [31:0] data;
    int unsigned writes;
    fd = open_file(path);
    writes = 0;
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token != "W" || $fscanf(fd, "%h %h", addr, data) != 2)
        fail($sformatf("%s: bad line after %0d writes", path, writes));
      u_apb.write(APB_ADDR_W'(addr), data);
      writes++;
    end
    $fclose(fd);
    $display("setup: %0d register writes", writes);
  endtask

  function automatic void split_words(input string line, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == 8'd13) begin
        if (word.len() > 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[i])};
      end
    end
    if (word.len() > 0) words.push_back(word);
  endfunction

  // Lines are "<period> TRIGGER <index> [slot]" or "<period> W <addr> <data>". A trigger
  // of period -1 comes before the first strobe.
  function automatic void load_timeline(input string path);
    int fd;
    string line;
    string words[$];
    fd = open_file(path);
    while ($fgets(
        line, fd
    ) != 0) begin
      action_t action;
      split_words(line, words);
      if (words.size() == 0) continue;
      action.early  = words[0] == "-1";
      action.period = action.early ? 0 : longint'(words[0].atoi());
      action.slot   = 4;
      if (words.size() >= 3 && words[1] == "TRIGGER") begin
        action.is_trigger = 1'b1;
        action.value = words[2].atoi();
        if (words.size() >= 4) action.slot = words[3].atoi();
      end else if (words.size() == 4 && words[1] == "W") begin
        action.is_trigger = 1'b0;
        action.addr = APB_ADDR_W'(words[2].atohex());
        action.value = words[3].atohex();
      end else begin
        fail($sformatf("%s: bad line '%s'", path, line));
      end
      if (action.early && !action.is_trigger)
        fail($sformatf("%s: only a trigger comes before the strobes, not '%s'", path, line));
      timeline.push_back(action);
    end
    $fclose(fd);
  endfunction

  task automatic run_triggers();
    foreach (timeline[i]) begin
      if (timeline[i].is_trigger && !timeline[i].early)
        trigger_at(timeline[i].period, timeline[i].slot, timeline[i].value);
    end
  endtask

  // Triggers of period -1, one every four cycles while the strobes are stopped. The
  // strobes start four cycles after the last, so each comes before any afe_valid_i.
  task automatic run_early_triggers();
    int unsigned pulses;
    pulses = 0;
    foreach (timeline[i]) begin
      if (timeline[i].is_trigger && timeline[i].early) begin
        if (u_afe.running) fail("a trigger of period -1 with the strobes running");
        wait_cycles(3);
        trigger <= 1'b1;
        trigger_index <= FIRING_INDEX_W'(timeline[i].value);
        @(posedge clk);
        trigger <= 1'b0;
        trigger_index <= FIRING_INDEX_W'($urandom);
        $display("trigger of descriptor %0d at cycle %0d, before the first strobe",
                 timeline[i].value, cycle);
        pulses++;
      end
    end
    if (pulses > 0) wait_cycles(3);
  endtask

  task automatic run_timed_writes();
    foreach (timeline[i]) begin
      if (!timeline[i].is_trigger) begin
        if (cycle < period_cycle(timeline[i].period))
          wait_until_cycle(period_cycle(timeline[i].period));
        u_apb.write(timeline[i].addr, timeline[i].value);
      end
    end
  endtask

  task automatic run_case(input string dir);
    longint unsigned last_period;
    int unsigned drain_periods;
    int unsigned headers_seen[logic [AXI_ADDR_W-1:0]];
    drain_periods = 400;
    void'($value$plusargs("drain_periods=%d", drain_periods));

    u_afe.load({dir, "/afe.txt"});
    load_timeline({dir, "/timeline.txt"});
    load_expected({dir, "/expected.txt"});
    $display("case %s: %0d timed actions, %0d blocks expected", dir, timeline.size(),
             blocks.size());

    apply_setup({dir, "/setup.txt"});
    run_early_triggers();
    u_afe.start();
    $display("strobes from cycle %0d, period 0 from cycle %0d", u_afe.base_cycle,
             u_afe.period_zero_cycle());
    fork
      run_triggers();
      run_timed_writes();
    join_none

    // Check each block when its header lands
    foreach (blocks[b]) begin
      int unsigned needed;
      needed = headers_seen.exists(blocks[b].addr) ? headers_seen[blocks[b].addr] + 1 : 1;
      while (u_memory.bursts_done_at(blocks[b].addr) < needed) @(posedge clk);
      headers_seen[blocks[b].addr] = needed;
      check_block(blocks[b]);
    end

    last_period = 0;
    foreach (timeline[i]) if (timeline[i].period > last_period) last_period = timeline[i].period;
    wait_until_cycle(period_cycle(last_period + drain_periods));
    foreach (headers_seen[addr]) begin
      if (u_memory.bursts_done_at(addr) != headers_seen[addr])
        fail($sformatf(
             "block %h written %0d times, expected %0d",
             addr,
             u_memory.bursts_done_at(
                 addr
             ),
             headers_seen[addr]
             ));
    end
    check_no_stray_writes();
    check_status_file({dir, "/status.txt"});
    if (blocks.size() > 0)
      $display("case SER: lowest %0.1f dB over %0d blocks", lowest_ser_db, blocks.size());
  endtask

  // status.txt: "STATUS <value> <mask>", then "COUNT <name> <value>" lines. STATUS is
  // compared under the file's mask and status_mask both.
  task automatic check_status_file(input string path, input logic [31:0] status_mask = '1);
    int fd;
    string token;
    string name;
    logic [31:0] value;
    logic [31:0] mask;
    logic [15:0] counters[string];
    counters["TRIGGER_OVERRUN"] = REG_TRIGGER_OVERRUN_COUNT;
    counters["TRIGGER_DISABLED"] = REG_TRIGGER_DISABLED_COUNT;
    counters["DESCRIPTOR_ERROR"] = REG_DESCRIPTOR_ERROR_COUNT;
    counters["OVERFLOW"] = REG_OVERFLOW_COUNT;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token == "STATUS") begin
        void'($fscanf(fd, "%h %h", value, mask));
        mask &= status_mask;
        value &= mask;
        u_apb.expect_read(REG_STATUS, value, mask);
        $display("STATUS matches %h under mask %h", value, mask);
      end else if (token == "COUNT") begin
        void'($fscanf(fd, "%s %d", name, value));
        if (counters.exists(name)) begin
          u_apb.expect_read(counters[name], value);
          $display("%s count is %0d", name, value);
        end
      end else begin
        fail($sformatf("%s: unexpected token %s", path, token));
      end
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Directed tests
  // ---------------------------------------------------------------------------

  `include "tb_top_tests.svh"
  `include "tb_top_reset_tests.svh"
  `include "tb_top_compound_tests.svh"
  `include "tb_top_random.svh"
  `include "tb_top_coverage_tests.svh"
  `include "tb_top_control_tests.svh"
  `include "tb_top_capture_tests.svh"
  `include "tb_top_doppler_tests.svh"
  `include "tb_top_doppler_timing.svh"

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    string test_name;
    string case_dir;
    int unsigned skew_limit;

    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    skew_limit = 4;
    void'($value$plusargs("skew=%d", skew_limit));
    u_afe.set_skews(skew_limit);
    void'($value$plusargs("wr_latency=%d", u_memory.write_latency));
    void'($value$plusargs("rd_latency=%d", u_memory.read_latency));
    void'($value$plusargs("aw_ready=%d", u_memory.aw_ready_percent));
    void'($value$plusargs("w_ready=%d", u_memory.w_ready_percent));
    void'($value$plusargs("b_valid=%d", u_memory.b_valid_percent));
    void'($value$plusargs("ar_ready=%d", u_memory.ar_ready_percent));
    void'($value$plusargs("r_valid=%d", u_memory.r_valid_percent));
    void'($value$plusargs("ser_target=%f", ser_target_db));
    void'($value$plusargs("afe_shift=%d", u_afe.frame_shift));

    $display("test %s, %0d channels, %0d beams", test_name, Channels, Beams);
    power_on_reset();

    // Every test is called inside a fork of its own. Verilator inlines each task into
    // its caller, but compiles a fork branch as a function of its own, so the tests do
    // not add up to one C++ function that gcc takes many minutes over. The branch starts
    // at once and its join resumes this block directly, so the cycles are exactly those
    // of a plain call.
    case (test_name)
      "case": begin
        if (!$value$plusargs("case=%s", case_dir)) fail("+case=DIR is required");
        fork run_case(case_dir); join
      end
      "compound": begin
        if (!$value$plusargs("case=%s", case_dir)) fail("+case=DIR is required");
        fork run_compound(case_dir); join
      end
      "doppler_timing": begin
        if (!$value$plusargs("case=%s", case_dir)) fail("+case=DIR is required");
        fork run_doppler_timing(case_dir); join
      end
      "capture": begin
        if (!$value$plusargs("case=%s", case_dir)) fail("+case=DIR is required");
        fork run_capture(case_dir); join
      end
      "doppler_checker": begin
        if (!$value$plusargs("case=%s", case_dir)) fail("+case=DIR is required");
        fork test_doppler_checker(case_dir); join
      end
      "register_map": fork test_register_map(); join
      "reset_core_mid_burst": fork test_reset_core_mid_burst(); join
      "quiesce_idle": fork test_quiesce_idle(); join
      "idle_short_line": fork test_idle_short_line(); join
      "reset_apb_mid_access": fork test_reset_apb_mid_access(); join
      "trigger_overrun": fork test_trigger_overrun(); join
      "axi_write_error": fork test_axi_write_error(); join
      "fifo_overflow": fork test_fifo_overflow(); join
      "throughput": fork test_throughput(); join
      "random": fork test_random(); join
      "case_registers": begin
        if (!$value$plusargs("case=%s", case_dir)) fail("+case=DIR is required");
        fork test_case_registers(case_dir); join
      end
      "descriptor_access_waits": fork test_descriptor_access_waits(); join
      "trigger_rules": fork test_trigger_rules(); join
      "early_trigger": begin
        if (!$value$plusargs("case=%s", case_dir)) fail("+case=DIR is required");
        fork test_early_trigger(case_dir); join
      end
      "irq_status": fork test_irq_status(); join
      "apb_clock_ratio": fork test_apb_clock_ratio(); join
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // Directed lines keep every strobe inside the ingress window and every tap inside the ring
    if (test_name != "case")
      u_apb.expect_read(REG_STATUS, 32'h0, (32'h1 << ST_ALIGN_ERROR) | (32'h1 << ST_WINDOW_ERROR));

    $display("TEST PASSED");
    $finish;
  end

endmodule
