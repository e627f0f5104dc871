// Reset tests of tb_top, included inside the module after the directed tests.

// First access after a reset: it must complete, and correct data unless PSLVERR
task automatic first_access_after_reset(input string which);
  logic [31:0] data;
  bit slverr;
  bit aborted;
  u_apb.transfer(1'b0, REG_ID, '0, data, slverr, aborted);
  if (aborted) fail($sformatf("first access after %s aborted", which));
  if (!slverr && data !== ID_VALUE)
    fail($sformatf("first access after %s read ID as %h without PSLVERR", which, data));
  $display("first access after %s: %s", which, slverr ? "PSLVERR" : "ID read back");
endtask

task automatic test_reset_core_mid_burst();
  longint unsigned period;
  int unsigned sample_count;
  sample_count = 256;
  start_samples();
  program_settings(1'b0, 0, 32'h5000_0000);
  write_plain_descriptor(0, sample_count);
  enable_with_commit();

  // Reset in the middle of a write burst, with the subordinate reset too
  u_memory.w_ready_percent = 40;
  fire(0, period);
  while (!(u_axi_checker.w_beat >= 3 && u_axi_checker.aw_lengths.size() > 0)) @(posedge clk);
  $display("core reset at cycle %0d, %0d beats into a burst", cycle, u_axi_checker.w_beat);
  #(ClkHalfPs / 3) rst_n = 1'b0;

  // Accesses while the core is held in reset answer PSLVERR
  repeat (3) @(posedge pclk);
  u_apb.expect_error(1'b0, REG_ID);
  u_apb.expect_error(1'b1, REG_NCO_STEP);
  wait_cycles(12);
  fork
    release_core_reset();
    begin
      @(posedge rst_n);
      first_access_after_reset("rst_n");
    end
  join
  u_memory.w_ready_percent = 100;

  // Registers back at their defaults, and clean traffic
  u_apb.expect_read(REG_CTRL, 32'h0);
  u_apb.expect_read(REG_STATUS, 32'h0);
  wait_idle(50);
  program_settings(1'b0, 0, 32'h5000_0000);
  enable_with_commit();
  run_clean_line(1, sample_count);
  u_apb.expect_read(REG_LAST_FIRING, 32'h1, 32'h3FF);
endtask

task automatic test_quiesce_idle();
  longint unsigned period;
  int unsigned sample_count;
  int unsigned bursts;
  logic [31:0] state;
  sample_count = 512;
  start_samples();
  program_settings(1'b0, 0, 32'h6000_0000);
  write_plain_descriptor(0, sample_count);
  enable_with_commit();
  u_memory.write_latency = 300;

  // Clear ENABLE with the line in flight, which still completes
  fire(0, period);
  while (u_memory.write_beats_accepted == 0) @(posedge clk);
  u_apb.write(REG_CTRL, 32'h0);
  for (int i = 0;; i++) begin
    if (i > 2000) fail("STATE.IDLE never set after ENABLE was cleared");
    u_apb.read(REG_STATE, state);
    if (state[STATE_IDLE]) break;
    wait_cycles(64);
  end
  if (u_memory.writes_outstanding != 0)
    fail($sformatf("IDLE with %0d write bursts outstanding", u_memory.writes_outstanding));
  if (u_memory.bursts_done_at(block_address(0)) != 1) fail("IDLE before the line header landed");
  check_directed_header(0, 0, sample_count, directed_beats(sample_count), 6'h0, AllFlags);

  // Nothing moves between IDLE and the reset
  bursts = u_memory.writes_done.size();
  wait_cycles(200);
  if (u_memory.writes_done.size() != bursts || axi_req.aw_valid || axi_req.w_valid)
    fail("AXI traffic after IDLE");
  pulse_core_reset(10);
  u_apb.expect_read(REG_CTRL, 32'h0);
  u_apb.expect_read(REG_STATUS, 32'h0);

  program_settings(1'b0, 0, 32'h6000_0000);
  enable_with_commit();
  run_clean_line(1, 128);
endtask

task automatic test_reset_apb_mid_access();
  logic [31:0] previous;
  logic [31:0] seen;
  logic [31:0] again;
  start_samples();
  for (int trial = 0; trial < 12; trial++) begin
    logic [31:0] value;
    logic [15:0] addr;
    bit slverr;
    bit aborted;
    bit done;
    addr = (trial % 3 == 2) ? descriptor_address(7, 3) : REG_NCO_STEP;
    u_apb.read(addr, previous);
    value = ~previous ^ 32'(trial);

    // presetn alone, a few pclk cycles into the access
    done  = 1'b0;
    fork
      begin
        logic [31:0] unused;
        if (trial % 4 == 3) u_apb.transfer(1'b0, REG_ID, '0, unused, slverr, aborted);
        else u_apb.transfer(1'b1, addr, value, unused, slverr, aborted);
        done = 1'b1;
      end
    join_none
    repeat (1 + trial / 2) @(posedge pclk);
    #(PclkHalfPs / 3) presetn = 1'b0;
    repeat (3) @(posedge pclk);
    wait (done);
    #(PclkHalfPs / 2) presetn = 1'b1;

    // The next access starts in the first pclk cycle after the reset
    u_apb.transfer(1'b0, addr, '0, seen, slverr, aborted);
    if (slverr || aborted) fail($sformatf("trial %0d: first access after presetn failed", trial));
    if (seen !== previous && (trial % 4 == 3 || seen !== value))
      fail($sformatf("trial %0d: %h reads %h, expected %h or %h", trial, addr, seen, previous, value
           ));
    wait_cycles(100);
    u_apb.read(addr, again);
    if (again !== seen)
      fail($sformatf("trial %0d: %h changed from %h to %h", trial, addr, seen, again));
    u_apb.expect_read(REG_ID, ID_VALUE);
    $display("trial %0d: access %s at pclk %0d, %h then reads %s", trial,
             trial % 4 == 3 ? "read" : "write", 1 + trial / 2, addr,
             seen === previous ? "old value" : "new value");
  end

  // Core side still works
  program_settings(1'b0, 0, 32'h7000_0000);
  enable_with_commit();
  run_clean_line(0, 128);
endtask

// A line of one sample: its firing stops being busy one period after its step,
// before the sample has left the lanes. STATE.IDLE must stay clear until the
// header has its B response.
task automatic test_idle_short_line();
  longint unsigned period;
  longint unsigned busy_cycle;
  longint unsigned first_idle_cycle;
  longint unsigned idle_cycles;
  int unsigned idle_reads;
  int unsigned reads;
  bit landed;
  logic [31:0] state;
  start_samples();
  program_settings(1'b0, 0, 32'h6800_0000);
  write_plain_descriptor(0, 1);
  enable_with_commit();
  fire(0, period);
  while (!u_dut.sequencer_busy) @(posedge clk);
  busy_cycle = cycle;

  // IDLE as the register file returns it, in every cycle until the header
  // lands, and STATE read back to back over APB meanwhile
  landed = 1'b0;
  idle_cycles = 0;
  first_idle_cycle = 0;
  idle_reads = 0;
  reads = 0;
  fork
    begin
      while (u_memory.bursts_done_at(block_address(0)) == 0) begin
        if (u_dut.idle) begin
          if (idle_cycles == 0) first_idle_cycle = cycle;
          idle_cycles++;
        end
        @(posedge clk);
      end
      landed = 1'b1;
    end
    begin
      while (!landed) begin
        u_apb.read(REG_STATE, state);
        reads++;
        if (state[STATE_IDLE] && u_memory.bursts_done_at(block_address(0)) == 0) idle_reads++;
      end
    end
  join
  $display("firing busy from cycle %0d, header landed by cycle %0d, %0d STATE reads", busy_cycle,
           cycle, reads);
  if (idle_cycles != 0)
    fail($sformatf({"STATE.IDLE set for %0d cycles from cycle %0d before the header landed, ",
                    "and %0d of %0d STATE reads returned it"}, idle_cycles, first_idle_cycle,
                   idle_reads, reads));
  check_directed_header(0, 0, 1, directed_beats(1), 6'h0, AllFlags);
endtask
