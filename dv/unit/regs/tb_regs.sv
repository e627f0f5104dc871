// Register file unit test: map and PSLVERR, strobes, W1C status, interrupt, counters,
// error capture, shadow commit and its hold, the Doppler checks' inputs and the descriptor path.
module tb_regs;
  import ubf_pkg::*;

  localparam ubf_cfg_t Large = UBF_LARGE;
  localparam ubf_cfg_t Proof = UBF_PROOF;
  localparam int unsigned WatchdogCycles = 200_000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  int unsigned cycle = 0;
  int unsigned errors = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    $display("TEST FAILED: %s (cycle %0d)", message, cycle);
    errors++;
    $fatal(1, message);
  endfunction

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    fail("watchdog");
  end

  // ---------------------------------------------------------------------------
  // Two builds side by side: the large one for behaviour, the proof one for its map
  // ---------------------------------------------------------------------------

  ubf_reg_req_t req[2];
  ubf_reg_rsp_t rsp[2];
  ubf_desc_req_t desc_req[2];
  ubf_desc_rsp_t desc_rsp[2];
  logic enable[2];
  logic [DC_SHIFT_W-1:0] dc_shift[2];
  ubf_test_pattern_t test_pattern[2];
  ubf_lane_settings_t lane_settings[2];
  ubf_line_settings_t line_settings[2];
  logic accept = 1'b0;
  logic accept_hold = 1'b0;
  logic doppler_check = 1'b0;
  ubf_commit_state_t commit_state[2];
  ubf_events_t events = '0;
  ubf_error_capture_t write_capture = '0;
  ubf_error_capture_t read_capture = '0;
  logic [Large.channels-1:0] align_error = '0;
  logic sat_req[2];
  logic [clog2_min1(Large.channels)-1:0] sat_req_channel;
  logic [clog2_min1(Proof.channels)-1:0] proof_sat_req_channel;
  logic sat_req_clear[2];
  logic sat_ack[2] = '{1'b0, 1'b0};
  logic [SAT_COUNT_W-1:0] sat_count[2];
  int unsigned sat_clears[2][int];
  logic idle = 1'b0;
  logic busy = 1'b0;
  logic timebase_running = 1'b0;
  logic [FRAME_W-1:0] frame = '0;
  logic [FIRING_INDEX_W-1:0] last_firing = '0;
  logic irq[2];

  initial begin
    req[0] = '0;
    req[1] = '0;
  end

  ubf_regs #(
      .Cfg(Large)
  ) u_large (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_req_i            (req[0]),
      .reg_rsp_o            (rsp[0]),
      .desc_req_o           (desc_req[0]),
      .desc_rsp_i           (desc_rsp[0]),
      .enable_o             (enable[0]),
      .dc_shift_o           (dc_shift[0]),
      .test_pattern_o       (test_pattern[0]),
      .lane_settings_o      (lane_settings[0]),
      .line_settings_o      (line_settings[0]),
      .accept_i             (accept),
      .accept_hold_i        (accept_hold),
      .doppler_check_i      (doppler_check),
      .commit_state_o       (commit_state[0]),
      .events_i             (events),
      .write_error_capture_i(write_capture),
      .read_error_capture_i (read_capture),
      .align_error_i        (align_error),
      .sat_req_o            (sat_req[0]),
      .sat_req_channel_o    (sat_req_channel),
      .sat_req_clear_o      (sat_req_clear[0]),
      .sat_ack_i            (sat_ack[0]),
      .sat_count_i          (sat_count[0]),
      .idle_i               (idle),
      .busy_i               (busy),
      .timebase_running_i   (timebase_running),
      .frame_i              (frame),
      .last_firing_i        (last_firing),
      .irq_o                (irq[0])
  );

  ubf_regs #(
      .Cfg(Proof)
  ) u_proof (
      .clk                  (clk),
      .rst_n                (rst_n),
      .reg_req_i            (req[1]),
      .reg_rsp_o            (rsp[1]),
      .desc_req_o           (desc_req[1]),
      .desc_rsp_i           (desc_rsp[1]),
      .enable_o             (enable[1]),
      .dc_shift_o           (dc_shift[1]),
      .test_pattern_o       (test_pattern[1]),
      .lane_settings_o      (lane_settings[1]),
      .line_settings_o      (line_settings[1]),
      .accept_i             (1'b0),
      .accept_hold_i        (1'b0),
      .doppler_check_i      (1'b0),
      .commit_state_o       (commit_state[1]),
      .events_i             ('0),
      .write_error_capture_i('0),
      .read_error_capture_i ('0),
      .align_error_i        ('0),
      .sat_req_o            (sat_req[1]),
      .sat_req_channel_o    (proof_sat_req_channel),
      .sat_req_clear_o      (sat_req_clear[1]),
      .sat_ack_i            (sat_ack[1]),
      .sat_count_i          (sat_count[1]),
      .idle_i               (1'b1),
      .busy_i               (1'b0),
      .timebase_running_i   (1'b0),
      .frame_i              ('0),
      .last_firing_i        ('0),
      .irq_o                (irq[1])
  );

  // ---------------------------------------------------------------------------
  // Descriptor table models with random latency
  // ---------------------------------------------------------------------------

  logic [31:0] desc_memory[2][int];
  int unsigned desc_accesses[2] = '{0, 0};

  for (genvar d = 0; d < 2; d++) begin : g_desc_model
    int unsigned wait_q = 0;
    logic active_q = 1'b0;
    always @(posedge clk) begin
      desc_rsp[d].ready <= 1'b0;
      if (desc_req[d].valid && !active_q && !desc_rsp[d].ready) begin
        active_q <= 1'b1;
        wait_q   <= $urandom_range(0, 4);
      end else if (active_q) begin
        if (wait_q == 0) begin
          active_q <= 1'b0;
          desc_rsp[d].ready <= 1'b1;
          desc_accesses[d]++;
          if (desc_req[d].write) desc_memory[d][int'(desc_req[d].word)] = desc_req[d].wdata;
          desc_rsp[d].rdata <= desc_memory[d].exists(
              int'(desc_req[d].word)
          ) ? desc_memory[d][int'(desc_req[d].word)] : 32'hCAFE_0000 + desc_req[d].word;
        end else begin
          wait_q <= wait_q - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation counts of the ingress, with count 0x100 + 3 * channel
  // ---------------------------------------------------------------------------

  // The ingress acknowledges 1 to 17 cycles after the request rises
  localparam int unsigned SatAckFirst = 1;
  localparam int unsigned SatAckLast = 17;
  localparam int unsigned SatCountBase = 16'h0100;

  // A nonzero value forces the answer delay instead of a random one
  int unsigned sat_delay_forced[2] = '{0, 0};
  int unsigned sat_requests[2] = '{0, 0};
  int unsigned sat_delays[2][int];

  function automatic logic [SAT_COUNT_W-1:0] sat_model_count(input int channel);
    return SAT_COUNT_W'(SatCountBase + channel * 3);
  endfunction

  for (genvar d = 0; d < 2; d++) begin : g_count_model
    int unsigned wait_q = 0;
    logic active_q = 1'b0;
    int channel;
    int channel_q;
    logic clear_q;
    assign channel = (d == 0) ? int'(sat_req_channel) : int'(proof_sat_req_channel);

    task automatic answer();
      sat_ack[d]   <= 1'b1;
      sat_count[d] <= sat_model_count(channel);
      if (sat_req_clear[d]) begin
        sat_clears[d][channel] = sat_clears[d].exists(channel) ? sat_clears[d][channel] + 1 : 1;
      end
    endtask

    // A request that rises in cycle c is seen at the edge that ends c. A delay
    // of one answers at that edge, so sat_ack_i is high in cycle c + delay.
    always @(posedge clk) begin
      sat_ack[d] <= 1'b0;
      if (active_q) begin
        if (!sat_req[d] || channel != channel_q || sat_req_clear[d] != clear_q)
          fail($sformatf("build %0d: saturation request changed before its acknowledge", d));
        if (wait_q == 0) begin
          active_q <= 1'b0;
          answer();
        end else begin
          wait_q <= wait_q - 1;
        end
      end else if (sat_req[d] && !sat_ack[d]) begin
        int unsigned delay;
        delay = (sat_delay_forced[d] != 0) ? sat_delay_forced[d] :
            $urandom_range(SatAckFirst, SatAckLast);
        sat_requests[d]++;
        sat_delays[d][delay] = sat_delays[d].exists(delay) ? sat_delays[d][delay] + 1 : 1;
        channel_q <= channel;
        clear_q   <= sat_req_clear[d];
        if (delay == 1) begin
          answer();
        end else begin
          active_q <= 1'b1;
          wait_q   <= delay - 2;
        end
      end
    end

    // The register file answers in the cycle after the acknowledge, with the
    // count for a read and zero for a clear
    logic ack_q = 1'b0;
    logic sat_access;
    int   access_channel;
    assign access_channel = int'((req[d].addr - 16'h200) >> 2);
    assign sat_access = req[d].valid && req[d].addr >= 16'h200 && req[d].addr <= 16'h3FC &&
        access_channel < ((d == 0) ? Large.channels : Proof.channels) &&
        !(req[d].write && req[d].strb == '0);
    always @(posedge clk) begin
      ack_q <= sat_ack[d];
      if (ack_q && !rsp[d].ready)
        fail($sformatf("build %0d: no answer in the cycle after sat_ack_i", d));
      if (rsp[d].ready && sat_access) begin
        if (!ack_q) fail($sformatf("build %0d: saturation count answered without sat_ack_i", d));
        if (rsp[d].error)
          fail($sformatf("build %0d: SATURATION_COUNT%0d PSLVERR", d, access_channel));
        if (rsp[d].rdata !== (req[d].write ? 32'h0 : 32'(sat_model_count(access_channel))))
          fail($sformatf(
               "build %0d: SATURATION_COUNT%0d answered %h", d, access_channel, rsp[d].rdata));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Access driver, shaped like the bridge: valid held until the ready cycle
  // ---------------------------------------------------------------------------

  int unsigned access_cycles;

  task automatic access (input int which, input bit write, input logic [15:0] addr,
                         input logic [31:0] wdata, input logic [3:0] strb,
                         output logic [31:0] rdata, output bit error);
    int unsigned first;
    @(negedge clk);
    req[which].valid = 1'b1;
    req[which].write = write;
    req[which].addr = addr;
    req[which].wdata = wdata;
    req[which].strb = write ? strb : 4'b0000;
    first = cycle;
    @(negedge clk);
    while (!rsp[which].ready) @(negedge clk);
    access_cycles = cycle - first;
    rdata = rsp[which].rdata;
    error = rsp[which].error;
    @(posedge clk);
    #1;
    req[which] = '0;
  endtask

  task automatic write_reg(input logic [15:0] addr, input logic [31:0] wdata,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit error;
    access (0, 1'b1, addr, wdata, strb, rdata, error);
    if (error) fail($sformatf("write %h: PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    bit error;
    access (0, 1'b0, addr, '0, '0, rdata, error);
    if (error) fail($sformatf("%s: read %h PSLVERR", what, addr));
    if (rdata !== value) fail($sformatf("%s: %h reads %h, expected %h", what, addr, rdata, value));
  endtask

  task automatic pulse_events(input ubf_events_t pulse);
    @(negedge clk);
    events = pulse;
    @(negedge clk);
    events = '0;
  endtask

  // Independent map of what exists in a build
  function automatic bit mapped(input int unsigned addr, input int unsigned channels,
                                input int unsigned descriptors);
    if (addr >= 'h8000) return (addr - 'h8000) / 32 < descriptors;
    if (addr <= 'h05C) return 1;
    if (addr >= 'h060 && addr <= 'h06C) return (addr - 'h060) / 4 * 32 < channels;
    if (addr >= 'h080 && addr <= 'h09C) return 1;
    if (addr >= 'h0C0 && addr <= 'h0CC) return (addr - 'h0C0) / 4 * 32 < channels;
    if (addr >= 'h0E0 && addr <= 'h0FC) return 1;
    if (addr >= 'h100 && addr <= 'h1FC) return 1;
    if (addr >= 'h200 && addr <= 'h3FC) return (addr - 'h200) / 4 < channels;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
  } rw_reg_t;

  initial begin
    logic [31:0] rdata;
    logic [31:0] value;
    bit error;
    rw_reg_t rw[$];
    logic [31:0] shadow_probe;
    ubf_line_settings_t line_before;

    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Identity and reset values
    expect_reg(16'h000, 32'h5542_4601, "ID");
    expect_reg(16'h004, 32'h0040_0880, "CONFIG large");
    access (1, 1'b0, 16'h004, '0, '0, rdata, error);
    if (error || rdata != 32'h0002_0204) fail("CONFIG proof");
    expect_reg(16'h008, 32'h0, "CTRL reset");
    expect_reg(16'h00C, 32'h0, "STATUS reset");
    expect_reg(16'h014, 32'h0, "STATE reset");
    if (irq[0] || enable[0]) fail("outputs after reset");

    // Read-write registers with random data and strobes
    rw.push_back('{16'h040, 32'hFFFF_FFF0});
    rw.push_back('{16'h044, 32'hFFFF_FFF0});
    rw.push_back('{16'h048, 32'h0000_0F31});
    rw.push_back('{16'h04C, 32'hFFFF_FFFF});
    rw.push_back('{16'h050, 32'h3FFF_FFFF});
    rw.push_back('{16'h054, 32'h0000_FFFF});
    rw.push_back('{16'h058, 32'h0000_FFFF});
    rw.push_back('{16'h05C, 32'h0000_000F});
    rw.push_back('{16'h0E0, 32'h0FFF_0007});
    rw.push_back('{16'h0E4, 32'h0000_FFFF});
    rw.push_back('{16'h010, 32'h0000_0FFF});
    rw.push_back('{16'h0E8, 32'hFFFF_F000});
    rw.push_back('{16'h0EC, 32'h0000_0007});
    for (int j = 0; j < WALL_TAPS_MAX; j++) rw.push_back('{16'(16'h0F0 + 4 * j), 32'h0000_FFFF});
    for (int w = 0; w < 4; w++) rw.push_back('{16'(16'h060 + 4 * w), 32'hFFFF_FFFF});
    for (int k = 0; k < FILTER_COEFS; k++) rw.push_back('{16'(16'h080 + 4 * k), 32'h0000_FFFF});
    for (int k = 0; k < WINDOW_ENTRIES; k++) begin
      rw.push_back('{16'(16'h100 + 4 * k), 32'h0000_FFFF});
    end
    foreach (rw[k]) begin
      logic [31:0] model;
      model = '0;
      for (int round = 0; round < 3; round++) begin
        logic [31:0] data;
        logic [ 3:0] strb;
        data = $urandom();
        strb = (round == 0) ? 4'hF : 4'($urandom_range(0, 15));
        for (int b = 0; b < 4; b++) if (strb[b]) model[b*8+:8] = data[b*8+:8];
        model &= rw[k].mask;
        if (strb != 0) write_reg(rw[k].addr, data, strb);
        else begin
          access (0, 1'b1, rw[k].addr, data, strb, rdata, error);
          if (error) fail("write with no strobes");
        end
        expect_reg(rw[k].addr, model, "read-write register");
      end
    end
    write_reg(16'h05C, 32'h0000_0009);
    @(negedge clk);
    if (dc_shift[0] != 4'd9) fail("dc_shift_o");

    // Test pattern fields reach the ingress at once, without a commit
    write_reg(16'h0E0, 32'hF5A3_FFF4);
    write_reg(16'h0E4, 32'hFFFF_03E8);
    @(negedge clk);
    if (test_pattern[0].mode != 3'd4 || test_pattern[0].value != 12'h5A3 ||
        test_pattern[0].interval != 16'd1000)
      fail("test_pattern_o");
    expect_reg(16'h0E0, 32'h05A3_0004, "TEST_PATTERN");
    expect_reg(16'h0E4, 32'h0000_03E8, "TEST_PATTERN_INTERVAL");
    write_reg(16'h0E0, 32'h0000_0002, 4'b0001);
    expect_reg(16'h0E0, 32'h05A3_0002, "TEST_PATTERN byte 0");
    write_reg(16'h0E0, 32'h0800_0000, 4'b1000);
    @(negedge clk);
    if (test_pattern[0].mode != 3'd2 || test_pattern[0].value != 12'h8A3)
      fail("test_pattern_o after a byte write");
    access (1, 1'b1, 16'h0E4, 32'h0000_0007, 4'hF, rdata, error);
    if (error || test_pattern[1].interval != 16'd7) fail("TEST_PATTERN_INTERVAL proof");
    write_reg(16'h010, 32'h0);

    // Read-only registers ignore writes
    write_reg(16'h000, 32'h0);
    expect_reg(16'h000, 32'h5542_4601, "ID after write");
    write_reg(16'h02C, 32'hFFFF_FFFF);
    last_firing = 10'h2A5;
    expect_reg(16'h02C, 32'h0000_02A5, "LAST_FIRING");

    // STATE follows its inputs
    idle = 1'b1;
    busy = 1'b1;
    timebase_running = 1'b1;
    frame = 16'hBEEF;
    expect_reg(16'h014, 32'hBEEF_0007, "STATE");
    idle  = 1'b0;
    busy  = 1'b0;
    frame = 16'h0003;
    expect_reg(16'h014, 32'h0003_0004, "STATE again");

    // ENABLE and SHADOW_COMMIT
    write_reg(16'h008, 32'h1);
    if (!enable[0]) fail("enable_o");
    write_reg(16'h040, 32'h1234_5670);
    write_reg(16'h100, 32'h0000_7777);
    write_reg(16'h08C, 32'h0000_4321);
    @(negedge clk);
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    @(negedge clk);
    if (line_settings[0].output_base != 0 || lane_settings[0].window[0] != 0) begin
      fail("shadow moved without a commit");
    end
    write_reg(16'h008, 32'h3);
    expect_reg(16'h008, 32'h3, "CTRL with commit pending");
    expect_reg(16'h014, 32'h0003_000C, "STATE with commit pending");
    @(negedge clk);
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    if (line_settings[0].output_base != 32'h1234_5670 || lane_settings[0].window[0] != 16'h7777 ||
        line_settings[0].filter_coef[3] != 16'h4321) begin
      fail("shadow after commit");
    end
    expect_reg(16'h008, 32'h1, "CTRL after commit");
    write_reg(16'h040, 32'hAAAA_0000);
    // A commit request written in the cycle of an acceptance waits for the next one.
    fork
      begin
        @(negedge clk);
        req[0].valid = 1'b1;
        req[0].write = 1'b1;
        req[0].addr = 16'h008;
        req[0].wdata = 32'h3;
        req[0].strb = 4'hF;
        accept = 1'b1;
        @(negedge clk);
        accept = 1'b0;
        while (!rsp[0].ready) @(negedge clk);
        @(posedge clk);
        #1;
        req[0] = '0;
      end
    join
    if (line_settings[0].output_base != 32'h1234_5670) fail("commit taken in its own write cycle");
    expect_reg(16'h008, 32'h3, "commit still pending");
    @(negedge clk);
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    if (line_settings[0].output_base != 32'hAAAA_0000) fail("second commit");
    expect_reg(16'h008, 32'h1, "CTRL after second commit");

    // Doppler settings: written live, copied at a commit
    line_before = line_settings[0];
    write_reg(16'h0E8, 32'h1234_5FFF);
    expect_reg(16'h0E8, 32'h1234_5000, "DOPPLER_BASE");
    write_reg(16'h0E8, 32'h00AB_0000, 4'b0100);
    expect_reg(16'h0E8, 32'h12AB_5000, "DOPPLER_BASE byte 2");
    write_reg(16'h0EC, 32'hFFFF_FFFB);
    expect_reg(16'h0EC, 32'h0000_0003, "DOPPLER_TAPS");
    for (int j = 0; j < WALL_TAPS_MAX; j++) write_reg(16'(16'h0F0 + 4 * j), 32'hFFFF_2000 - j);
    if (line_settings[0] != line_before) fail("Doppler settings in the shadow set before a commit");
    write_reg(16'h008, 32'h3);
    @(negedge clk);
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    if (line_settings[0].doppler_base != 20'h12AB5 || line_settings[0].wall_taps != 3'd3) begin
      fail("Doppler base and taps after a commit");
    end
    for (int j = 0; j < WALL_TAPS_MAX; j++) begin
      if (line_settings[0].wall_coef[j] != 16'(16'h2000 - j)) begin
        fail("wall coefficient after a commit");
      end
    end

    // HOLD_COMMIT: an acceptance that holds leaves the commit pending and the shadow set as it is
    write_reg(16'h040, 32'h5555_0000);
    write_reg(16'h0EC, 32'h0000_0004);
    write_reg(16'h0F4, 32'h0000_8001);
    write_reg(16'h008, 32'h3);
    for (int k = 0; k < 3; k++) begin
      @(negedge clk);
      accept = 1'b1;
      accept_hold = 1'b1;
      @(negedge clk);
      accept = 1'b0;
      accept_hold = 1'b0;
      if (line_settings[0].output_base != 32'hAAAA_0000 || line_settings[0].wall_taps != 3'd3 ||
          line_settings[0].wall_coef[1] != 16'h1FFF) begin
        fail("shadow moved at an acceptance that holds the commit");
      end
      if (!commit_state[0].pending) fail("commit not pending after an acceptance that holds it");
      expect_reg(16'h008, 32'h3, "CTRL after an acceptance that holds the commit");
      expect_reg(16'h014, 32'h0003_000C, "STATE after an acceptance that holds the commit");
    end
    // The hold qualifies an acceptance only
    @(negedge clk);
    accept_hold = 1'b1;
    @(negedge clk);
    accept_hold = 1'b0;
    if (!commit_state[0].pending) fail("hold without an acceptance took the commit");
    @(negedge clk);
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    if (line_settings[0].output_base != 32'h5555_0000 || line_settings[0].wall_taps != 3'd4 ||
        line_settings[0].wall_coef[1] != 16'h8001) begin
      fail("shadow after the acceptance that applies the held commit");
    end
    if (commit_state[0].pending) fail("commit pending after it was applied");
    expect_reg(16'h008, 32'h1, "CTRL after the held commit was applied");
    // A commit written in the cycle of an acceptance that holds stays pending too
    write_reg(16'h040, 32'h6666_0000);
    fork
      begin
        @(negedge clk);
        req[0].valid = 1'b1;
        req[0].write = 1'b1;
        req[0].addr = 16'h008;
        req[0].wdata = 32'h3;
        req[0].strb = 4'hF;
        accept = 1'b1;
        accept_hold = 1'b1;
        @(negedge clk);
        accept = 1'b0;
        accept_hold = 1'b0;
        while (!rsp[0].ready) @(negedge clk);
        @(posedge clk);
        #1;
        req[0] = '0;
      end
    join
    if (line_settings[0].output_base != 32'h5555_0000) fail("commit taken at a holding acceptance");
    expect_reg(16'h008, 32'h3, "commit written at a holding acceptance");
    @(negedge clk);
    accept = 1'b1;
    @(negedge clk);
    accept = 1'b0;
    if (line_settings[0].output_base != 32'h6666_0000) fail("commit after a holding acceptance");

    // Legality of each set for a Doppler member: IQ mode, decimation 4 or 8, 2 to 4 taps
    for (int mode = 0; mode < 2; mode++) begin
      for (int decimation = 0; decimation < 4; decimation++) begin
        for (int taps = 0; taps < 8; taps++) begin
          bit legal;
          legal = mode == 0 && decimation >= 2 && taps >= 2 && taps <= 4;
          write_reg(16'h048, 32'(mode | decimation << 4 | 5 << 8));
          write_reg(16'h0EC, 32'(taps | 32'hF0));
          @(negedge clk);
          if (commit_state[0].live_doppler_ok != legal || commit_state[0].pending) begin
            fail($sformatf("live set mode %0d decimation %0d taps %0d: ok %0d", mode, decimation,
                           taps, commit_state[0].live_doppler_ok));
          end
          write_reg(16'h008, 32'h3);
          if (!commit_state[0].pending) fail("commit state without the pending commit");
          @(negedge clk);
          accept = 1'b1;
          @(negedge clk);
          accept = 1'b0;
          if (commit_state[0].shadow_doppler_ok != legal) begin
            fail($sformatf("shadow set mode %0d decimation %0d taps %0d: ok %0d", mode,
                           decimation, taps, commit_state[0].shadow_doppler_ok));
          end
        end
      end
    end
    write_reg(16'h048, 32'h0000_0020);
    write_reg(16'h0EC, 32'h0000_0002);
    @(negedge clk);
    if (!commit_state[0].live_doppler_ok || commit_state[0].shadow_doppler_ok) begin
      fail("live and shadow legality apart");
    end

    // No access is taken while the sequencer checks a Doppler firing
    begin
      int unsigned free_cycles;
      access (0, 1'b1, 16'h0EC, 32'h0000_0007, 4'hF, rdata, error);
      free_cycles = access_cycles;
      for (int held = 1; held <= 3; held++) begin
        fork
          access (0, 1'b1, 16'h0EC, 32'(2 + held % 2), 4'hF, rdata, error);
          begin
            @(negedge clk);
            doppler_check = 1'b1;
            repeat (held) begin
              @(negedge clk);
              if (commit_state[0].live_doppler_ok) fail("live set written during a Doppler check");
            end
            doppler_check = 1'b0;
          end
        join
        if (access_cycles != free_cycles + held) begin
          fail($sformatf("access of %0d cycles with a check of %0d, %0d without", access_cycles,
                         held, free_cycles));
        end
        if (!commit_state[0].live_doppler_ok) fail("write held by a Doppler check was lost");
        write_reg(16'h0EC, 32'h0000_0007);
      end
    end

    // STATUS set by events, cleared by writing ones, and the interrupt
    pulse_events('{trigger_overrun: 1'b1, descriptor_error: 1'b1, line_done: 1'b1, default: 1'b0
                 });
    expect_reg(16'h00C, 32'h0000_0405, "STATUS after events");
    if (irq[0]) fail("irq without enable");
    write_reg(16'h010, 32'h0000_0004);
    @(negedge clk);
    if (!irq[0]) fail("irq with enable");
    write_reg(16'h00C, 32'h0000_0004);
    @(negedge clk);
    if (irq[0]) fail("irq after clear");
    expect_reg(16'h00C, 32'h0000_0401, "STATUS after W1C");
    // An event in the cycle of its clear leaves the bit set.
    fork
      write_reg(16'h00C, 32'h0000_0001);
      begin
        @(negedge clk);
        events.trigger_overrun = 1'b1;
        @(negedge clk);
        events.trigger_overrun = 1'b0;
      end
    join
    expect_reg(16'h00C, 32'h0000_0401, "STATUS with event during clear");
    write_reg(16'h00C, 32'hFFFF_FFFF, 4'b0010);
    expect_reg(16'h00C, 32'h0000_0001, "STATUS clear with one byte strobe");
    write_reg(16'h00C, 32'hFFFF_FFFF);
    pulse_events('{trigger_disabled: 1'b1, context_full: 1'b1, window_error: 1'b1,
                 overflow: 1'b1, write_error: 1'b1, read_error: 1'b1, angle_sequence: 1'b1,
                 default: 1'b0});
    expect_reg(16'h00C, 32'h0000_03DA, "STATUS all event bits");
    write_reg(16'h00C, 32'hFFFF_FFFF);

    // ENSEMBLE_SEQUENCE, bit 11
    pulse_events('{ensemble_sequence: 1'b1, default: 1'b0});
    expect_reg(16'h00C, 32'h0000_0800, "STATUS ENSEMBLE_SEQUENCE");
    @(negedge clk);
    if (irq[0]) fail("irq from ENSEMBLE_SEQUENCE without enable");
    write_reg(16'h010, 32'h0000_0800);
    @(negedge clk);
    if (!irq[0]) fail("irq from ENSEMBLE_SEQUENCE");
    write_reg(16'h00C, 32'h0000_0800, 4'b0001);
    expect_reg(16'h00C, 32'h0000_0800, "ENSEMBLE_SEQUENCE kept by a clear of byte 0");
    write_reg(16'h00C, 32'h0000_0800);
    expect_reg(16'h00C, 32'h0, "ENSEMBLE_SEQUENCE cleared");
    @(negedge clk);
    if (irq[0]) fail("irq after ENSEMBLE_SEQUENCE cleared");
    write_reg(16'h010, 32'h0);

    // Per-channel alignment errors
    @(negedge clk);
    align_error[3]  = 1'b1;
    align_error[70] = 1'b1;
    @(negedge clk);
    align_error = '0;
    expect_reg(16'h00C, 32'h0000_0020, "STATUS ALIGN_ERROR");
    expect_reg(16'h0C0, 32'h0000_0008, "ALIGN_ERROR0");
    expect_reg(16'h0C8, 32'h0000_0040, "ALIGN_ERROR2");
    write_reg(16'h0C8, 32'h0000_0040);
    expect_reg(16'h0C8, 32'h0, "ALIGN_ERROR2 cleared");
    expect_reg(16'h0C0, 32'h0000_0008, "ALIGN_ERROR0 kept");
    write_reg(16'h00C, 32'h0000_0020);
    expect_reg(16'h00C, 32'h0, "STATUS ALIGN_ERROR cleared");

    // Only written ones in enabled bytes clear an alignment bit
    @(negedge clk);
    align_error[64] = 1'b1;
    align_error[70] = 1'b1;
    @(negedge clk);
    align_error = '0;
    write_reg(16'h0C8, 32'h0000_0000);
    expect_reg(16'h0C8, 32'h0000_0041, "ALIGN_ERROR2 after writing zeros");
    write_reg(16'h0C8, 32'hFFFF_FFFF, 4'b0010);
    expect_reg(16'h0C8, 32'h0000_0041, "ALIGN_ERROR2 after ones in another byte");
    write_reg(16'h0C8, 32'h0000_0040);
    expect_reg(16'h0C8, 32'h0000_0001, "ALIGN_ERROR2 after clearing bit 6");
    write_reg(16'h0C8, 32'h0000_0001);
    expect_reg(16'h0C8, 32'h0, "ALIGN_ERROR2 cleared bit by bit");
    write_reg(16'h00C, 32'h0000_0020);

    // Counters
    for (int k = 0; k < 5; k++) write_reg(16'(16'h018 + 4 * k), 32'h0);
    for (int k = 0; k < 5; k++) begin
      pulse_events('{trigger_overrun: 1'b1, trigger_disabled: 1'b1, descriptor_error: 1'b1,
                   window_error: 1'b1, overflow: 1'b1, context_full: 1'b1, default: 1'b0});
    end
    pulse_events('{trigger_overrun: 1'b1, default: 1'b0});
    expect_reg(16'h018, 32'd6, "TRIGGER_OVERRUN_COUNT");
    expect_reg(16'h01C, 32'd5, "TRIGGER_DISABLED_COUNT");
    expect_reg(16'h020, 32'd5, "DESCRIPTOR_ERROR_COUNT");
    expect_reg(16'h024, 32'd5, "WINDOW_ERROR_COUNT");
    expect_reg(16'h028, 32'd5, "OVERFLOW_COUNT");
    write_reg(16'h018, 32'h0, 4'b0001);
    expect_reg(16'h018, 32'd0, "counter cleared by a write");
    expect_reg(16'h01C, 32'd5, "other counter kept");
    write_reg(16'h00C, 32'hFFFF_FFFF);

    // First error since the STATUS bit was cleared
    write_capture = '{address: 32'hA000_0010, firing_index: 10'd17};
    pulse_events('{write_error: 1'b1, default: 1'b0});
    write_capture = '{address: 32'hB000_0020, firing_index: 10'd18};
    pulse_events('{write_error: 1'b1, default: 1'b0});
    read_capture = '{address: 32'hC000_0030, firing_index: 10'd19};
    pulse_events('{read_error: 1'b1, default: 1'b0});
    expect_reg(16'h030, 32'hA000_0010, "WRITE_ERROR_ADDR first");
    expect_reg(16'h034, 32'd17, "WRITE_ERROR_FIRING first");
    expect_reg(16'h038, 32'hC000_0030, "READ_ERROR_ADDR");
    expect_reg(16'h03C, 32'd19, "READ_ERROR_FIRING");
    write_reg(16'h00C, 32'h0000_0080);
    pulse_events('{write_error: 1'b1, default: 1'b0});
    expect_reg(16'h030, 32'hB000_0020, "WRITE_ERROR_ADDR after clear");
    expect_reg(16'h034, 32'd18, "WRITE_ERROR_FIRING after clear");
    write_reg(16'h00C, 32'hFFFF_FFFF);

    // Saturation counters read and clear
    expect_reg(16'h200, 32'h0000_0100, "SATURATION_COUNT0");
    expect_reg(16'h200 + 4 * 127, 32'(16'h0100 + 127 * 3), "SATURATION_COUNT127");
    if (sat_clears[0].size() != 0) fail("a read cleared a saturation count");
    write_reg(16'h200 + 4 * 45, 32'h0);
    if (sat_clears[0].size() != 1 || !sat_clears[0].exists(45) || sat_clears[0][45] != 1)
      fail("SATURATION_COUNT45 write did not clear channel 45 once");
    sat_clears[0].delete();

    // Wait states at both ends of the ingress delay, against a local register
    for (int which = 0; which < 2; which++) begin
      int unsigned local_cycles;
      int unsigned end_cycles[2];
      int unsigned channel;
      int unsigned requests;
      channel = (which == 0) ? 77 : 3;
      access (which, 1'b0, 16'h008, '0, '0, rdata, error);
      local_cycles = access_cycles;
      for (int write = 0; write < 2; write++) begin
        foreach (end_cycles[e]) begin
          sat_delay_forced[which] = (e == 0) ? SatAckFirst : SatAckLast;
          requests = sat_requests[which];
          access (which, write[0], 16'(16'h200 + 4 * channel), '0, 4'h1, rdata, error);
          end_cycles[e] = access_cycles;
          if (sat_requests[which] != requests + 1)
            fail($sformatf(
                 "build %0d: %0d saturation requests for one access",
                 which,
                 sat_requests[which] - requests
                 ));
        end
        sat_delay_forced[which] = 0;
        if (end_cycles[1] - end_cycles[0] != SatAckLast - SatAckFirst)
          fail($sformatf(
               "build %0d: %0d and %0d cycles at ingress delays %0d and %0d",
               which,
               end_cycles[0],
               end_cycles[1],
               SatAckFirst,
               SatAckLast
               ));
        if (end_cycles[0] <= local_cycles || end_cycles[1] > local_cycles + SatAckLast + 1)
          fail($sformatf(
               "build %0d: %0d to %0d cycles against %0d for CTRL",
               which,
               end_cycles[0],
               end_cycles[1],
               local_cycles
               ));
        $display("build %0d: SATURATION_COUNT %0s takes %0d and %0d cycles, CTRL %0d", which,
                 write ? "clear" : "read", end_cycles[0], end_cycles[1], local_cycles);
      end
      if (sat_clears[which].size() != 1 || sat_clears[which][channel] != 2)
        fail($sformatf("build %0d: clears of channel %0d not seen once each", which, channel));
      sat_clears[which].delete();

      // A write with no strobes answers at once and reaches no counter
      requests = sat_requests[which];
      access (which, 1'b1, 16'(16'h200 + 4 * channel), '0, 4'h0, rdata, error);
      if (error || sat_requests[which] != requests || access_cycles != local_cycles)
        fail($sformatf("build %0d: SATURATION_COUNT write with no strobes", which));
    end

    // Random reads and clears over the whole delay range
    for (int k = 0; k < 400; k++) begin
      int which;
      int unsigned channel;
      bit write;
      which   = k % 2;
      channel = $urandom_range(0, ((which == 0) ? Large.channels : Proof.channels) - 1);
      write   = $urandom_range(0, 3) == 0;
      access (which, write, 16'(16'h200 + 4 * channel), '0, 4'($urandom_range(1, 15)), rdata,
              error);
    end
    for (int which = 0; which < 2; which++) begin
      for (int delay = SatAckFirst; delay <= SatAckLast; delay++)
      if (!sat_delays[which].exists(delay))
        fail($sformatf("build %0d: ingress delay %0d never drawn", which, delay));
      $display("build %0d: %0d saturation requests over delays %0d to %0d", which,
               sat_requests[which], SatAckFirst, SatAckLast);
    end

    // Descriptor words: full write, partial write merged, read, and the build limit
    write_reg(16'h8000 + 32 * 1023 + 4 * 7, 32'h1122_3344);
    expect_reg(16'h8000 + 32 * 1023 + 4 * 7, 32'h1122_3344, "descriptor word");
    write_reg(16'h8000 + 32 * 5 + 4 * 2, 32'hAABB_CCDD);
    write_reg(16'h8000 + 32 * 5 + 4 * 2, 32'h5566_7788, 4'b0101);
    expect_reg(16'h8000 + 32 * 5 + 4 * 2, 32'hAA66_CC88, "descriptor partial write");
    if (desc_memory[0][5*8+2] != 32'hAA66_CC88) fail("descriptor model content");
    value = desc_accesses[0];
    access (0, 1'b1, 16'h8000 + 32 * 5, 32'h0, 4'b0000, rdata, error);
    if (error || desc_accesses[0] != value) fail("descriptor write with no strobes");

    // rst_n during a descriptor access clears valid and write of the request, and its word
    // and data hold until the next access loads them. The three cuts are a full write in
    // its first cycle, a merged write once its data is merged, and a read.
    for (int kind = 0; kind < 3; kind++) begin
      ubf_desc_req_t held;
      logic [15:0] addr;
      logic [31:0] data;
      addr = 16'(16'h8000 + 32 * (200 + kind) + 4 * (kind + 3));
      @(negedge clk);
      req[0].valid = 1'b1;
      req[0].write = kind != 2;
      req[0].addr = addr;
      req[0].wdata = 32'h5A3C_96E1 + 32'(kind);
      req[0].strb = (kind == 0) ? 4'hF : (kind == 1) ? 4'b0110 : 4'h0;
      @(negedge clk);
      while (!desc_req[0].valid || (kind == 1 && !desc_req[0].write)) @(negedge clk);
      if (kind == 2) @(negedge clk);
      held = desc_req[0];
      if (held.word != 13'((addr - 16'h8000) >> 2) ||
          (kind == 0 && held.wdata != req[0].wdata)) begin
        fail($sformatf("descriptor request %0d before the reset: word %0d data %h", kind,
                       held.word, held.wdata));
      end
      rst_n = 1'b0;
      req[0] = '0;
      #1;
      if (desc_req[0].valid || desc_req[0].write) begin
        fail($sformatf("descriptor request %0d valid or write kept at the reset", kind));
      end
      if (desc_req[0].word != held.word || desc_req[0].wdata != held.wdata) begin
        fail($sformatf("descriptor request %0d: word %0d data %h at the reset, held %0d %h", kind,
                       desc_req[0].word, desc_req[0].wdata, held.word, held.wdata));
      end
      // The table model's answer to the cut access runs out while rst_n is low
      repeat (8) @(posedge clk);
      #1;
      rst_n = 1'b1;
      held.valid = 1'b0;
      held.write = 1'b0;
      if (desc_req[0] != held) begin
        fail($sformatf("descriptor request %0d after the reset", kind));
      end

      // The next access loads word and data as before
      data = 32'h0F1E_2D3C ^ 32'(kind << 8);
      write_reg(16'(addr + 32), data);
      if (desc_req[0].word != 13'((addr + 32 - 16'h8000) >> 2) || desc_req[0].wdata != data) begin
        fail($sformatf("descriptor request %0d: word %0d data %h after the next write", kind,
                       desc_req[0].word, desc_req[0].wdata));
      end
      expect_reg(16'(addr + 32), data, "descriptor word after a reset");
      write_reg(16'(addr + 32), 32'hFFFF_0000, 4'b1000);
      expect_reg(16'(addr + 32), {8'hFF, data[23:0]}, "descriptor merge after a reset");
    end

    // PSLVERR map of both builds
    for (int which = 0; which < 2; which++) begin
      int unsigned channels;
      int unsigned descriptors;
      int unsigned checked;
      channels = (which == 0) ? Large.channels : Proof.channels;
      descriptors = (which == 0) ? Large.descriptors : Proof.descriptors;
      checked = 0;
      for (int unsigned addr = 0; addr < 'h10000; addr += 4) begin
        // Descriptor space is sampled at both edges of the build and a stride inside.
        if (addr >= 'h8000 && !((addr - 'h8000) % 1028 == 0 ||
                               ((addr - 'h8000) / 32 >= descriptors - 1 &&
                                (addr - 'h8000) / 32 <= descriptors))) begin
          continue;
        end
        value = desc_accesses[which];
        access (which, 1'b0, 16'(addr), '0, '0, rdata, error);
        checked++;
        if (error != !mapped(addr, channels, descriptors)) begin
          fail($sformatf("build %0d address %h: PSLVERR %0d", which, addr, error));
        end
        if (error && rdata != 0) fail("read data with PSLVERR");
        if (error && desc_accesses[which] != value) fail("descriptor access beyond the build");
      end
      $display("build %0d: %0d addresses checked against the map", which, checked);
    end

    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
