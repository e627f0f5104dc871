// Control-plane tests of tb_top, included inside the module after the other tests.

// -----------------------------------------------------------------------------
// APB port monitor
// -----------------------------------------------------------------------------

// pclk edges counted from power-on, and the count at the last edge of each core reset
longint unsigned pclk_edges = 0;
longint unsigned edges_at_reset_fall = 0;
longint unsigned edges_at_reset_rise = 0;

// Setup edge, wait states and completion edge of the last finished access
longint unsigned apb_setup_edge = 0;
longint unsigned apb_done_edge = 0;
int unsigned apb_wait_count = 0;
int unsigned apb_waits = 0;

always @(negedge rst_n) edges_at_reset_fall = pclk_edges;
always @(posedge rst_n) edges_at_reset_rise = pclk_edges;

always @(posedge pclk) begin
  pclk_edges = pclk_edges + 1;
  if (apb_req.psel && !apb_req.penable) begin
    apb_setup_edge = pclk_edges;
    apb_wait_count = 0;
  end else if (apb_req.psel && apb_req.penable) begin
    if (apb_resp.pready) begin
      apb_waits = apb_wait_count;
      apb_done_edge = pclk_edges;
    end else begin
      apb_wait_count++;
    end
  end
end

// One access, with its setup edge counted from the last rise (or fall) of rst_n
task automatic monitored_transfer(input bit write_access, input logic [15:0] addr,
                                  input logic [31:0] wdata, output logic [31:0] rdata,
                                  output bit slverr, output int setup_after_rise,
                                  output int setup_after_fall, output int waits);
  bit aborted;
  u_apb.transfer(write_access, addr, wdata, rdata, slverr, aborted);
  if (aborted) fail($sformatf("access to %h aborted", addr));
  // The monitor samples the same edge, so let it run first
  #1;
  setup_after_rise = int'(apb_setup_edge) - int'(edges_at_reset_rise);
  setup_after_fall = int'(apb_setup_edge) - int'(edges_at_reset_fall);
  waits = int'(apb_waits);
endtask

// Drive trigger_i high in consecutive cycles from the given slot, with the first
// index in the first cycle and the second in every later one
task automatic drive_triggers(input longint unsigned period, input int unsigned slot,
                              input int unsigned first_index, input int unsigned later_index,
                              input int unsigned cycles);
  longint unsigned edge_index;
  edge_index = period_cycle(period) + slot;
  if (cycle >= edge_index) fail($sformatf("trigger train for period %0d is late", period));
  wait_until_cycle(edge_index - 1);
  for (int unsigned i = 0; i < cycles; i++) begin
    trigger <= 1'b1;
    trigger_index <= FIRING_INDEX_W'(i == 0 ? first_index : later_index);
    @(posedge clk);
  end
  trigger <= 1'b0;
  trigger_index <= FIRING_INDEX_W'($urandom);
endtask

// Period of the last step of a directed line triggered in the given period (S = 1.0)
function automatic longint unsigned last_step_period(input longint unsigned trigger_period,
                                                     input int unsigned sample_count);
  return trigger_period + DirectedCaptureDelay + DirectedOutputLag + sample_count - 1;
endfunction

task automatic expect_counts(input int unsigned overrun, input int unsigned disabled,
                             input int unsigned rejected);
  u_apb.expect_read(REG_TRIGGER_OVERRUN_COUNT, overrun);
  u_apb.expect_read(REG_TRIGGER_DISABLED_COUNT, disabled);
  u_apb.expect_read(REG_DESCRIPTOR_ERROR_COUNT, rejected);
endtask

// -----------------------------------------------------------------------------
// trigger_rules
// -----------------------------------------------------------------------------

localparam int unsigned RuleSteps = 32;

// Header of a clean directed line on slot index, in the given frame
function automatic void check_framed_header(
    input int unsigned index, input int unsigned sample_count, input logic [15:0] frame);
  block_t block;
  int unsigned full_beats;
  full_beats = directed_beats(sample_count);
  block.firing = index;
  block.addr = block_address(index);
  block.beats = full_beats;
  block.header[0] = {frame, 16'(full_beats)};
  block.mask[0] = 32'hFFFF_FFFF;
  block.header[1] = {6'h0, 10'(index), 1'b0, 1'b0, 4'h0, 10'(index)};
  block.mask[1] = 32'h83FF_FFFF;
  block.header[2] = {
    16'(full_beats), 4'(Beams), 1'b0, 2'(output_decimation), output_rf_mode, 2'b00, 6'h0
  };
  block.mask[2] = {16'hFFFF, 4'hF, 1'b0, output_rf_mode ? 2'b00 : 2'b11, 1'b1, 2'b00, AllFlags};
  block.header[3] = {1'b0, 15'(sample_count), 2'b00, 14'h0};
  block.mask[3] = 32'h7FFF_3FFF;
  check_header(block);
endfunction

task automatic test_trigger_rules();
  int unsigned accepted[4] = '{1, 3, 4, 5};
  ubf_desc_t desc;
  logic [31:0] state;
  longint unsigned period;
  longint unsigned last_step;

  program_settings(1'b0, 0, 32'h1200_0000);
  for (int i = 1; i <= 5; i++) write_plain_descriptor(i, RuleSteps);
  write_descriptor(6, plain_descriptor(6, 0, 0, DirectedCaptureDelay, DirectedOutputLag));
  desc = plain_descriptor(7, 0, RuleSteps, DirectedCaptureDelay, DirectedOutputLag);
  desc.frame_end = 1'b1;
  write_descriptor(7, desc);
  enable_with_commit();

  // Enabled, but the timebase does not run yet
  u_apb.expect_read(REG_STATE, 32'h0, 32'h1 << STATE_TIMEBASE_RUNNING);
  @(posedge clk);
  trigger <= 1'b1;
  trigger_index <= 10'd7;
  @(posedge clk);
  trigger <= 1'b0;
  wait_cycles(64);
  expect_counts(0, 1, 0);
  expect_status(ST_TRIGGER_DISABLED, 1'b1);
  u_apb.expect_read(REG_STATE, 32'h0001_0000, 32'hFFFF_0000);
  $display("trigger_rules: trigger before the timebase ignored, frame advanced");

  // A pulse held for three cycles is three triggers, and only the first is accepted
  start_samples();
  period = current_period() + 2;
  drive_triggers(period, 4, 1, 1, 3);
  wait_cycles(4 * CYCLES_PER_PERIOD);
  expect_counts(2, 1, 0);
  expect_status(ST_TRIGGER_OVERRUN, 1'b1);
  u_apb.expect_read(REG_LAST_FIRING, 32'h1, 32'h3FF);
  u_apb.read(REG_STATE, state);
  if (!state[STATE_FIRING] || state[STATE_IDLE])
    fail($sformatf("STATE is %h while firing 1 waits for its first step", state));

  // Slot 15 of the last step's period is still an overrun, slot 0 of the next is accepted
  last_step = last_step_period(period, RuleSteps);
  drive_triggers(last_step, 15, 2, 3, 2);
  wait_cycles(4 * CYCLES_PER_PERIOD);
  expect_counts(3, 1, 0);
  u_apb.expect_read(REG_LAST_FIRING, 32'h3, 32'h3FF);
  $display("trigger_rules: firing 1 ends in period %0d, slot 15 ignored, slot 0 accepted",
           last_step);

  // Accepted in slot 15, so the trigger in the next cycle is an overrun
  period = last_step_period(last_step + 1, RuleSteps) + 1;
  drive_triggers(period, 15, 4, 5, 2);
  wait_cycles(4 * CYCLES_PER_PERIOD);
  expect_counts(4, 1, 0);
  u_apb.expect_read(REG_LAST_FIRING, 32'h4, 32'h3FF);

  // A trigger after a rejected one in the same period is an overrun
  period = last_step_period(period, RuleSteps) + 1;
  trigger_at(period, 2, 6);
  trigger_at(period, 9, 5);
  wait_cycles(4 * CYCLES_PER_PERIOD);
  expect_counts(5, 1, 1);
  expect_status(ST_DESCRIPTOR_ERROR, 1'b1);
  u_apb.expect_read(REG_LAST_FIRING, 32'h4, 32'h3FF);
  u_apb.read(REG_STATE, state);
  if (state[STATE_FIRING]) fail($sformatf("STATE is %h with no firing accepted", state));
  trigger_at(current_period() + 2, 9, 5);

  // Lines of the accepted firings only, each written once
  foreach (accepted[i]) begin
    wait_header(block_address(accepted[i]), 1, RuleSteps);
    check_framed_header(accepted[i], RuleSteps, 16'h1);
  end
  wait_cycles(200 * CYCLES_PER_PERIOD);
  foreach (accepted[i]) begin
    if (u_memory.bursts_done_at(block_address(accepted[i])) != 1)
      fail($sformatf(
           "line slot %0d has %0d headers",
           accepted[i],
           u_memory.bursts_done_at(
               block_address(accepted[i])
           )
           ));
  end
  expect_no_writes_at(block_address(2), block_address(3));
  expect_no_writes_at(block_address(6), block_address(8));
  expect_counts(5, 1, 1);
  u_apb.expect_read(REG_LAST_FIRING, 32'h5, 32'h3FF);
  u_apb.expect_read(REG_STATE, 32'h0001_0000, 32'hFFFF_0002);
  $display("trigger_rules: four lines, five overruns, one disabled and one rejected trigger");
endtask

// -----------------------------------------------------------------------------
// early_trigger
// -----------------------------------------------------------------------------

localparam logic [31:0] TriggerStatusBits = (32'h1 << ST_TRIGGER_OVERRUN) |
    (32'h1 << ST_TRIGGER_DISABLED) | (32'h1 << ST_DESCRIPTOR_ERROR) | (32'h1 << ST_CONTEXT_FULL);

// A plain line in flight, rst_n three beats into one of its bursts with the strobes
// stopped, and a trigger in the first cycle after the release, with ENABLE clear. The
// strobes stay stopped until the case starts them again, and the trigger's status bit
// and count are cleared for the case's own.
task automatic reset_mid_line_strobes_stopped();
  longint unsigned period;
  start_samples();
  program_settings(1'b0, 0, 32'h5000_0000);
  write_plain_descriptor(0, 256);
  enable_with_commit();
  u_memory.w_ready_percent = 40;
  fire(0, period);
  while (!(u_axi_checker.w_beat >= 3 && u_axi_checker.aw_lengths.size() > 0)) @(posedge clk);
  $display("core reset at cycle %0d, %0d beats into a burst, strobes stopped", cycle,
           u_axi_checker.w_beat);
  #(ClkHalfPs / 3) rst_n = 1'b0;
  u_afe.running = 1'b0;
  wait_cycles(12);
  fork
    release_core_reset();
    begin
      @(posedge rst_n);
      trigger <= 1'b1;
      trigger_index <= FIRING_INDEX_W'(1);
      @(posedge clk);
      trigger <= 1'b0;
      $display("trigger of descriptor 1 at cycle %0d, the first after the core reset", cycle);
    end
    begin
      @(posedge rst_n);
      first_access_after_reset("rst_n");
    end
  join
  wait_bridge_ready();
  u_memory.w_ready_percent = 100;
  u_apb.expect_read(REG_STATUS, 32'h1 << ST_TRIGGER_DISABLED);
  u_apb.expect_read(REG_TRIGGER_DISABLED_COUNT, 32'h1);
  u_apb.expect_read(REG_CTRL, 32'h0);
  u_apb.write(REG_STATUS, STATUS_ALL);
  u_apb.write(REG_TRIGGER_DISABLED_COUNT, 32'h0);
  wait_idle(50);
  u_memory.clear_statistics();
endtask

// Trigger counts and their STATUS bits against the model once the case's last
// trigger is decided, before its line is written
task automatic check_trigger_decisions(input string dir);
  longint unsigned last_pulse;
  logic [31:0] status;
  logic [31:0] overruns;
  logic [31:0] disabled;
  wait (u_afe.running);
  last_pulse = 0;
  foreach (timeline[i])
    if (timeline[i].is_trigger && !timeline[i].early &&
        period_cycle(timeline[i].period) + timeline[i].slot > last_pulse)
      last_pulse = period_cycle(timeline[i].period) + timeline[i].slot;
  // The event of a trigger in cycle t comes in cycle t + 5
  wait_until_cycle(last_pulse + 8);
  u_apb.read(REG_STATUS, status);
  u_apb.read(REG_TRIGGER_OVERRUN_COUNT, overruns);
  u_apb.read(REG_TRIGGER_DISABLED_COUNT, disabled);
  $display("after the last trigger (cycle %0d): STATUS %h, TRIGGER_OVERRUN_COUNT %0d, TRIGGER_DISABLED_COUNT %0d",
           last_pulse, status, overruns, disabled);
  check_status_file({dir, "/status.txt"}, TriggerStatusBits);
endtask

// A model case whose triggers of period -1 come before the first strobe. The counts
// are checked as soon as the last trigger is decided and again after the line, which
// must match the model. +reset_mid_line first resets the core in the middle of a line.
task automatic test_early_trigger(input string dir);
  if ($test$plusargs("reset_mid_line")) reset_mid_line_strobes_stopped();
  fork
    run_case(dir);
    check_trigger_decisions(dir);
  join
endtask

// -----------------------------------------------------------------------------
// irq_status
// -----------------------------------------------------------------------------

localparam int unsigned IrqSteps = 48;

task automatic expect_irq_now(input bit value, input string when);
  // A write lands in the core three pclk edges before PREADY, and irq_o follows in one cycle
  wait_cycles(2);
  if (irq !== value) fail($sformatf("irq_o is %b %s", irq, when));
endtask

task automatic expect_capture(input logic [AXI_ADDR_W-1:0] addr, input int unsigned firing);
  u_apb.expect_read(REG_WRITE_ERROR_ADDR, addr);
  u_apb.expect_read(REG_WRITE_ERROR_FIRING, firing, 32'h3FF);
endtask

task automatic test_irq_status();
  longint unsigned period;
  logic [AXI_ADDR_W-1:0] first_burst;
  logic [AXI_ADDR_W-1:0] later_burst;
  logic [AXI_ADDR_W-1:0] error_addr;

  start_samples();
  program_settings(1'b0, 0, 32'h1300_0000);
  for (int i = 0; i < 4; i++) write_plain_descriptor(i, IrqSteps);

  // A status bit outside IRQ_ENABLE leaves irq_o low
  u_apb.write(REG_IRQ_ENABLE, STATUS_ALL & ~(32'h1 << ST_TRIGGER_DISABLED));
  trigger_at(current_period() + 2, 4, 0);
  wait_cycles(4 * CYCLES_PER_PERIOD);
  expect_status(ST_TRIGGER_DISABLED, 1'b1);
  if (irq !== 1'b0) fail("irq_o set by a masked status bit");

  // Enabling the bit afterwards raises irq_o, and masking it again drops it
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << ST_TRIGGER_DISABLED);
  expect_irq_now(1'b1, "after IRQ_ENABLE took a set status bit");
  u_apb.write(REG_IRQ_ENABLE, 32'h0);
  expect_irq_now(1'b0, "after IRQ_ENABLE was cleared");
  expect_status(ST_TRIGGER_DISABLED, 1'b1);
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << ST_TRIGGER_DISABLED);
  expect_irq_now(1'b1, "after IRQ_ENABLE was set again");

  // Writes without strobes change nothing
  u_apb.write(REG_CTRL, 32'h3, 4'b0000);
  u_apb.write(REG_STATUS, STATUS_ALL, 4'b0000);
  u_apb.write(REG_TRIGGER_DISABLED_COUNT, 32'hFFFF_FFFF, 4'b0000);
  u_apb.expect_read(REG_CTRL, 32'h0);
  u_apb.expect_read(REG_STATE, 32'h0, 32'h1 << STATE_COMMIT_PENDING);
  expect_status(ST_TRIGGER_DISABLED, 1'b1);
  u_apb.expect_read(REG_TRIGGER_DISABLED_COUNT, 32'h1);
  if (irq !== 1'b1) fail("irq_o fell after writes without strobes");

  // CTRL fields sit in byte 0, so a write of byte 1 alone changes nothing
  u_apb.write(REG_CTRL, 32'h0000_0303, 4'b0010);
  u_apb.expect_read(REG_CTRL, 32'h0);

  // Any strobe clears a whole counter, whatever the data
  trigger_at(current_period() + 2, 4, 0);
  wait_cycles(4 * CYCLES_PER_PERIOD);
  u_apb.expect_read(REG_TRIGGER_DISABLED_COUNT, 32'h2);
  u_apb.write(REG_TRIGGER_DISABLED_COUNT, 32'h0000_0000, 4'b1000);
  u_apb.expect_read(REG_TRIGGER_DISABLED_COUNT, 32'h0);
  $display("irq_status: mask, unmask and writes without strobes behave");

  // LINE_DONE raises irq_o only once the header has its response
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << ST_LINE_DONE);
  expect_irq_now(1'b0, "with only LINE_DONE enabled and no line done");
  enable_with_commit();
  fire(0, period);
  while (u_memory.write_beats_accepted == 0) @(posedge clk);
  if (irq !== 1'b0) fail("irq_o set before the first line's header");
  expect_status(ST_LINE_DONE, 1'b0);
  wait_header(block_address(0), 1, IrqSteps);
  expect_irq(1'b1, 4 * CYCLES_PER_PERIOD);
  check_directed_header(0, 0, IrqSteps, directed_beats(IrqSteps), 6'h0, AllFlags);

  // W1C strobes: TRIGGER_DISABLED is in byte 0, LINE_DONE in byte 1
  u_apb.write(REG_STATUS, STATUS_ALL, 4'b0001);
  expect_status(ST_TRIGGER_DISABLED, 1'b0);
  expect_status(ST_LINE_DONE, 1'b1);
  if (irq !== 1'b1) fail("irq_o fell when a byte without LINE_DONE was cleared");
  u_apb.write(REG_STATUS, STATUS_ALL, 4'b0010);
  expect_irq_now(1'b0, "after LINE_DONE was cleared");
  u_apb.expect_read(REG_STATUS, 32'h0);
  $display("irq_status: LINE_DONE interrupt and byte-wise clear behave");

  // The first write error is held until STATUS.WRITE_ERROR is cleared
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << ST_WRITE_ERROR);
  for (int i = 1; i <= 3; i++) begin
    error_addr = block_address(i) + AXI_ADDR_W'((10 * i) * AXI_BEAT_BYTES);
    u_memory.add_error(error_addr, error_addr + AXI_BEAT_BYTES - 1,
                       i == 2 ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
  end
  fire(1, period);
  wait_header(block_address(1), 1, IrqSteps);
  first_burst = failed_burst(block_address(1), block_address(2));
  expect_irq(1'b1, 4 * CYCLES_PER_PERIOD);
  fire(2, period);
  wait_header(block_address(2), 1, IrqSteps);
  check_directed_header(2, 2, IrqSteps, directed_beats(IrqSteps), 6'h1 << HF_WRITE_ERROR, AllFlags);
  wait_cycles(4 * CYCLES_PER_PERIOD);
  expect_capture(first_burst, 1);

  // Clearing the bit keeps the capture until the next error
  u_apb.write(REG_STATUS, 32'h1 << ST_WRITE_ERROR);
  expect_irq_now(1'b0, "after WRITE_ERROR was cleared");
  expect_capture(first_burst, 1);
  fire(3, period);
  wait_header(block_address(3), 1, IrqSteps);
  later_burst = failed_burst(block_address(3), block_address(4));
  expect_irq(1'b1, 4 * CYCLES_PER_PERIOD);
  expect_capture(later_burst, 3);
  u_apb.write(REG_STATUS, STATUS_ALL);
  expect_irq_now(1'b0, "after STATUS was cleared");
  $display("irq_status: capture held at %h (firing 1), then taken at %h (firing 3)", first_burst,
           later_burst);
endtask

// -----------------------------------------------------------------------------
// apb_clock_ratio
// -----------------------------------------------------------------------------

// Edges, counted from the fall of rst_n, after which the bridge answers at once, and
// the last edge after the rise at which it still does (Register specification, Resets)
localparam int unsigned BridgeSeesReset = 2;
localparam int unsigned BridgeLastResetEdge = 4;

int unsigned ratio_errors_after_rise[int];
int unsigned ratio_reads_after_rise [int];

// Drop rst_n on a falling pclk edge, so no rising edge coincides with it
task automatic drop_core_reset_between_edges();
  @(negedge pclk);
  rst_n = 1'b0;
endtask

// Back-to-back ID reads through a core reset. The reset is released half a
// pclk cycle after the edge that lies phase edges behind a setup edge, so the
// three phases put the setups after the release on every edge from the first on.
task automatic reads_through_core_reset(input int unsigned phase);
  bit released;
  int unsigned hold_edges;
  int unsigned normal_reads;
  released = 1'b0;
  hold_edges = 12;
  normal_reads = 0;
  drop_core_reset_between_edges();
  fork
    begin
      // Long enough for the core to see the reset at any ratio
      repeat (hold_edges) @(posedge pclk);
      wait_cycles(40);
      @(posedge pclk);
      while (!(apb_req.psel && !apb_req.penable)) @(posedge pclk);
      repeat (phase) @(posedge pclk);
      @(negedge pclk);
      rst_n = 1'b1;
      released = 1'b1;
    end
    begin
      while (normal_reads < 3) begin
        logic [31:0] data;
        bit slverr;
        int after_rise;
        int after_fall;
        int waits;
        monitored_transfer(1'b0, REG_ID, '0, data, slverr, after_rise, after_fall, waits);
        if (!released || after_rise <= 0) begin
          if (!slverr)
            fail($sformatf(
                 "ID read during rst_n, setup %0d edges after the fall, got no PSLVERR", after_fall
                 ));
          if (after_fall > BridgeSeesReset && waits != 0)
            fail($sformatf(
                 "PSLVERR during rst_n took %0d wait states, setup %0d edges after the fall",
                 waits,
                 after_fall
                 ));
        end else if (after_rise <= BridgeLastResetEdge) begin
          ratio_errors_after_rise[after_rise]++;
          if (!slverr || waits != 0)
            fail($sformatf(
                 "ID read set up %0d edges after rst_n rose: PSLVERR %0b, %0d wait states",
                 after_rise,
                 slverr,
                 waits
                 ));
        end else begin
          ratio_reads_after_rise[after_rise]++;
          if (slverr || data !== ID_VALUE)
            fail($sformatf(
                 "ID read with setup %0d edges after rst_n rose: PSLVERR %0b, data %h",
                 after_rise,
                 slverr,
                 data
                 ));
          normal_reads++;
        end
      end
    end
  join
endtask

// A descriptor write that the core cannot answer while triggers hold the table,
// cut by rst_n. It must end with PSLVERR soon after the fall, and land whole or not at all.
task automatic write_cut_by_core_reset(input int unsigned index, input int unsigned word);
  logic [15:0] addr;
  logic [31:0] old_word;
  logic [31:0] new_word;
  logic [31:0] data;
  bit slverr;
  bit done;
  bit train_running;
  int after_rise;
  int after_fall;
  int waits;
  addr = descriptor_address(index, word);
  u_apb.read(addr, old_word);
  done = 1'b0;
  train_running = 1'b1;
  fork
    begin
      while (train_running) begin
        trigger <= 1'b1;
        trigger_index <= FIRING_INDEX_W'(index);
        @(posedge clk);
        trigger <= 1'b0;
        @(posedge clk);
      end
    end
    begin
      wait_cycles(20);
      monitored_transfer(1'b1, addr, ~old_word, data, slverr, after_rise, after_fall, waits);
      done = 1'b1;
    end
    begin
      wait_cycles(20);
      repeat (6) @(posedge pclk);
      if (done) fail("descriptor write completed while triggers held the table");
      drop_core_reset_between_edges();
      wait (done);
      train_running = 1'b0;
    end
  join
  if (!slverr) fail("descriptor write cut by rst_n completed without PSLVERR");
  // PREADY is registered, so it can follow the edge at which the bridge sees the reset
  // one edge later, and the manager samples it at the edge after that
  if (int'(apb_done_edge) - int'(edges_at_reset_fall) > BridgeSeesReset + 2)
    fail($sformatf(
         "descriptor write cut by rst_n ended %0d edges after the fall",
         int'(apb_done_edge) - int'(edges_at_reset_fall)
         ));
  wait_cycles(40);
  @(negedge pclk);
  rst_n = 1'b1;
  wait_bridge_ready();
  u_apb.read(addr, new_word);
  if (new_word !== old_word && new_word !== ~old_word)
    fail($sformatf(
         "descriptor word %h reads %h after a cut write of %h over %h",
         addr,
         new_word,
         ~old_word,
         old_word
         ));
  $display("write cut by rst_n: PSLVERR %0d edges after the fall, word %s",
           int'(apb_done_edge) - int'(edges_at_reset_fall), new_word === old_word ? "old" : "new");
endtask

task automatic test_apb_clock_ratio();
  logic [31:0] data;
  bit slverr;
  bit aborted;
  $display("apb_clock_ratio: pclk half period %0d ps, clk half period %0d ps", pclk_half_ps,
           ClkHalfPs);

  // Register and descriptor accesses at this ratio
  u_apb.write(REG_NCO_STEP, 32'h1122_3344);
  u_apb.write(REG_NCO_STEP, 32'hAABB_CCDD, 4'b0101);
  u_apb.expect_read(REG_NCO_STEP, 32'h11BB_33DD);
  u_apb.write(descriptor_address(1023, 7), 32'h0F1E_2D3C);
  u_apb.expect_read(descriptor_address(1023, 7), 32'h0F1E_2D3C);
  u_apb.expect_error(1'b0, 16'h0400);
  u_apb.expect_error(1'b1, 16'h7FFC);
  u_apb.expect_read(REG_ID, ID_VALUE);

  // Core resets with the release on each edge phase of the access stream
  for (int phase = 0; phase < 3; phase++) reads_through_core_reset(phase);
  foreach (ratio_errors_after_rise[edge_index])
    $display(
        "apb_clock_ratio: setup %0d edges after the rise of rst_n: %0d PSLVERR",
        edge_index,
        ratio_errors_after_rise[edge_index]
    );
  foreach (ratio_reads_after_rise[edge_index])
    $display(
        "apb_clock_ratio: setup %0d edges after the rise of rst_n: %0d reads of ID",
        edge_index,
        ratio_reads_after_rise[edge_index]
    );
  for (int edge_index = 1; edge_index <= BridgeLastResetEdge + 1; edge_index++)
    if (!ratio_errors_after_rise.exists(edge_index) && !ratio_reads_after_rise.exists(edge_index))
      fail($sformatf("no access had its setup %0d edges after the rise of rst_n", edge_index));
  wait_idle(50);

  // An open access cut by rst_n
  write_cut_by_core_reset(3, 5);
  wait_idle(50);

  // presetn alone, then an access in the first cycle after it
  u_apb.write(REG_NCO_STEP, 32'h5A5A_0FF0);
  @(negedge pclk);
  presetn = 1'b0;
  repeat (4) @(posedge pclk);
  @(negedge pclk);
  presetn = 1'b1;
  u_apb.transfer(1'b0, REG_NCO_STEP, '0, data, slverr, aborted);
  if (slverr || aborted || data !== 32'h5A5A_0FF0)
    fail($sformatf(
         "first read after presetn: PSLVERR %0b, aborted %0b, data %h", slverr, aborted, data));

  // The core side runs a clean line at this ratio
  start_samples();
  program_settings(1'b0, 0, 32'h1400_0000);
  enable_with_commit();
  run_clean_line(0, 64);
  u_apb.expect_read(REG_LAST_FIRING, 32'h0, 32'h3FF);
endtask
