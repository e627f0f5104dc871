// Error and contention tests of tb_top, included inside the module after the compounding tests.

// -----------------------------------------------------------------------------
// Model cases with strobe faults and register checks
// -----------------------------------------------------------------------------

typedef struct {
  longint unsigned period;
  int unsigned slot;
  int unsigned channel;
  int unsigned skew;
} skew_change_t;

skew_change_t skew_changes[$];

// strobes.txt: "INITIAL <channel> <skew>" before the timebase starts, and
// "SKEW <period> <slot> <channel> <skew>" at that slot of that period
function automatic void load_strobes(input string path);
  int fd;
  string kind;
  fd = $fopen(path, "r");
  skew_changes.delete();
  if (fd == 0) return;
  while ($fscanf(
      fd, "%s", kind
  ) == 1) begin
    skew_change_t change;
    if (kind == "INITIAL") begin
      if ($fscanf(fd, "%d %d", change.channel, change.skew) != 2)
        fail($sformatf("%s: bad INITIAL line", path));
      u_afe.skew[change.channel] = change.skew;
    end else if (kind == "SKEW") begin
      if ($fscanf(fd, "%d %d %d %d", change.period, change.slot, change.channel, change.skew) != 4)
        fail($sformatf("%s: bad SKEW line", path));
      skew_changes.push_back(change);
    end else begin
      fail($sformatf("%s: unexpected token %s", path, kind));
    end
  end
  $fclose(fd);
endfunction

// A change at slot 2 moves the strobe of that period, and one at slot 9 adds a
// second strobe after the one of slot 8.
task automatic run_skew_changes();
  wait (u_afe.running);
  foreach (skew_changes[i]) begin
    wait_until_cycle(period_cycle(skew_changes[i].period) + skew_changes[i].slot);
    u_afe.skew[skew_changes[i].channel] = skew_changes[i].skew;
  end
endtask

// registers.txt: "R <address> <value> <mask>", read once every AFE period of the case has passed
task automatic check_register_file(input string path);
  int fd;
  string kind;
  logic [31:0] addr;
  logic [31:0] value;
  logic [31:0] mask;
  int unsigned reads;
  fd = open_file(path);
  reads = 0;
  while ($fscanf(
      fd, "%s", kind
  ) == 1) begin
    if (kind != "R" || $fscanf(fd, "%h %h %h", addr, value, mask) != 3)
      fail($sformatf("%s: bad line after %0d reads", path, reads));
    u_apb.expect_read(APB_ADDR_W'(addr), value, mask);
    reads++;
  end
  $fclose(fd);
  $display("registers: %0d reads match", reads);
endtask

task automatic test_case_registers(input string dir);
  load_strobes({dir, "/strobes.txt"});
  fork
    run_skew_changes();
  join_none
  run_case(dir);
  wait_until_cycle(period_cycle(u_afe.file_periods + 4));
  check_register_file({dir, "/registers.txt"});

  // The case checked these bits, and the common end check expects them clear
  u_apb.write(REG_STATUS, (32'h1 << ST_ALIGN_ERROR) | (32'h1 << ST_WINDOW_ERROR));
endtask

// -----------------------------------------------------------------------------
// descriptor_access_waits
// -----------------------------------------------------------------------------

localparam int unsigned TriggerPulses = 200;
localparam int unsigned AccessStartCycles = 40;

// Drive a train of one-cycle trigger pulses, one in every other cycle, so the
// sequencer fetches a descriptor in every other cycle, and start one descriptor
// access inside the train. A read takes the table in a gap between fetches,
// so it must complete inside the train. A word write needs two free cycles in
// a row, so it must wait for the last fetch.
task automatic access_during_triggers(input int unsigned index, input bit write_access,
                                      input logic [15:0] addr, input logic [31:0] wdata,
                                      input logic [3:0] strobe, output logic [31:0] rdata);
  longint unsigned train_end;
  longint unsigned done;
  bit slverr;
  bit aborted;
  wait_until_cycle(period_cycle(current_period() + 2) - 1);
  fork
    begin
      repeat (TriggerPulses) begin
        trigger <= 1'b1;
        trigger_index <= FIRING_INDEX_W'(index);
        @(posedge clk);
        trigger <= 1'b0;
        trigger_index <= FIRING_INDEX_W'($urandom);
        @(posedge clk);
      end
      train_end = cycle;
    end
    begin
      wait_cycles(AccessStartCycles);
      u_apb.transfer(write_access, addr, wdata, rdata, slverr, aborted, strobe);
      done = cycle;
    end
  join
  if (slverr || aborted) fail($sformatf("descriptor access to %h failed", addr));
  if (write_access && done <= train_end)
    fail($sformatf(
         "descriptor write to %h completed at cycle %0d, in the train ending at %0d",
         addr,
         done,
         train_end
         ));
  if (!write_access && done >= train_end)
    fail($sformatf(
         "descriptor read of %h completed at cycle %0d, after the train ending at %0d",
         addr,
         done,
         train_end
         ));
  if (write_access)
    $display(
        "descriptor write of %h completed %0d cycles after the last of %0d pulses",
        addr,
        done - train_end,
        TriggerPulses
    );
  else
    $display(
        "descriptor read of %h completed %0d cycles before the last of %0d pulses",
        addr,
        train_end - done,
        TriggerPulses
    );
endtask

task automatic test_descriptor_access_waits();
  ubf_desc_t fetched;
  ubf_desc_t target;
  logic [31:0] data;
  logic [31:0] state;
  int unsigned trains;

  // Every trigger is ignored while ENABLE is clear, but its descriptor is
  // still read and its frame end still moves the frame number.
  start_samples();
  fetched = plain_descriptor(7, 0, 64, DirectedCaptureDelay, DirectedOutputLag);
  fetched.frame_end = 1'b1;
  write_descriptor(7, fetched);
  target = plain_descriptor(9, 100, 200, 30, 150);
  target.tx_offset_low = 32'h1357_9BDF;
  target.beam_origin = POS_W'(20'hA_5A5A);
  write_descriptor(9, target);
  u_apb.expect_read(REG_STATE, 32'h0, 32'hFFFF_0000);

  // Read, whole write and byte write, each started inside a train
  access_during_triggers(7, 1'b0, descriptor_address(9, 0), 32'h0, 4'h0, data);
  if (data != descriptor_word(target, 0))
    fail($sformatf("descriptor 9 word 0 read %h, expected %h", data, descriptor_word(target, 0)));
  access_during_triggers(7, 1'b1, descriptor_address(9, 3), 32'hCAFE_F00D, 4'hF, data);
  access_during_triggers(7, 1'b1, descriptor_address(9, 0), 32'h2468_ACE0, 4'b0101, data);
  trains = 3;

  // Both writes landed whole, and the other words are untouched
  u_apb.expect_read(descriptor_address(9, 3), 32'hCAFE_F00D);
  u_apb.expect_read(descriptor_address(9, 0), 32'h1368_9BE0);
  for (int w = 1; w < DESC_WORDS; w++)
    if (w != 3) u_apb.expect_read(descriptor_address(9, w), descriptor_word(target, w));
  for (int w = 0; w < DESC_WORDS; w++)
    u_apb.expect_read(descriptor_address(7, w), descriptor_word(fetched, w));

  // One disabled trigger and one frame per pulse
  u_apb.expect_read(REG_TRIGGER_DISABLED_COUNT, trains * TriggerPulses);
  u_apb.expect_read(REG_TRIGGER_OVERRUN_COUNT, 32'h0);
  u_apb.expect_read(REG_DESCRIPTOR_ERROR_COUNT, 32'h0);
  expect_status(ST_TRIGGER_DISABLED, 1'b1);
  u_apb.read(REG_STATE, state);
  if (state[31:16] != 16'(trains * TriggerPulses))
    fail(
        $sformatf(
        "STATE.FRAME is %0d after %0d triggers with frame end", state[31:16], trains * TriggerPulses
        ));
  if (u_memory.write_bursts_accepted != 0) fail("a disabled trigger wrote a line");
  $display("descriptor_access_waits: %0d triggers counted, frame number %0d",
           trains * TriggerPulses, state[31:16]);
endtask
