// Random test of tb_top, included inside the module: model segments joined by core resets.

bit random_abort = 1'b0;
bit random_checks_on = 1'b0;

// No port takes or offers a transfer in the first cycle after rst_n ends
a_random_first_cycle_quiet :
assert property (@(posedge clk) random_checks_on && $rose(rst_n) |->
    !axi_req.aw_valid && !axi_req.w_valid && !axi_req.ar_valid
    && !axi_req.b_ready && !axi_req.r_ready)
else fail("AXI handshake signal high in the first cycle after rst_n");

a_random_ready_low_in_reset :
assert property (@(posedge clk) random_checks_on && !rst_n |-> !axi_req.b_ready && !axi_req.r_ready)
else fail("BREADY or RREADY high during rst_n");

typedef struct {
  string kind;
  longint unsigned period;
  int unsigned arg[6];
} random_event_t;

// -----------------------------------------------------------------------------
// Event file
// -----------------------------------------------------------------------------

random_event_t random_events[$];
int unsigned random_optional[$];
logic [31:0] random_irq_enable;
int unsigned random_last_firing;
bit random_has_last_firing;
bit random_has_capture;
logic [31:0] random_capture_addr;
int unsigned random_capture_firing;
bit random_has_read_capture;
logic [31:0] random_read_capture_addr;
int unsigned random_read_capture_firing;

function automatic void load_random_events(input string path);
  int fd;
  string line;
  string words[$];
  fd = open_file(path);
  random_events.delete();
  random_optional.delete();
  random_has_last_firing = 1'b0;
  random_has_capture = 1'b0;
  random_has_read_capture = 1'b0;
  random_irq_enable = '0;
  while ($fgets(
      line, fd
  ) != 0) begin
    random_event_t event_item;
    split_words(line, words);
    if (words.size() == 0) continue;
    event_item.kind = words[0];
    case (words[0])
      "AXI": begin
        for (int i = 0; i < 6; i++) event_item.arg[i] = words[i+1].atoi();
        random_events.push_back(event_item);
      end
      "STALL", "CORE_RESET": begin
        event_item.period = longint'(words[1].atoi());
        event_item.arg[0] = words[2].atoi();
        event_item.arg[1] = words[3].atoi();
        random_events.push_back(event_item);
      end
      "COUNTS": begin
        event_item.period = longint'(words[1].atoi());
        for (int i = 0; i < 3; i++) event_item.arg[i] = words[i+2].atoi();
        random_events.push_back(event_item);
      end
      "APB_RESET": begin
        event_item.period = longint'(words[1].atoi());
        event_item.arg[0] = words[2].atoi();
        event_item.arg[1] = words[3].atohex();
        event_item.arg[2] = words[4].atohex();
        event_item.arg[3] = words[5].atohex();
        event_item.arg[4] = words[6].atoi();
        event_item.arg[5] = words[7].atoi();
        random_events.push_back(event_item);
      end
      "ERROR": begin
        event_item.arg[0] = words[1].atohex();
        event_item.arg[1] = words[2].atohex();
        event_item.arg[2] = words[3].atoi();
        random_events.push_back(event_item);
      end
      "WRITE_CAPTURE": begin
        random_has_capture = 1'b1;
        random_capture_addr = words[1].atohex();
        random_capture_firing = words[2].atoi();
      end
      "READ_CAPTURE": begin
        random_has_read_capture = 1'b1;
        random_read_capture_addr = words[1].atohex();
        random_read_capture_firing = words[2].atoi();
      end
      "LAST_FIRING": begin
        random_has_last_firing = 1'b1;
        random_last_firing = words[1].atoi();
      end
      "IRQ_ENABLE": random_irq_enable = words[1].atohex();
      "OPTIONAL": random_optional.push_back(words[1].atoi());
      default: fail($sformatf("%s: bad line '%s'", path, line));
    endcase
  end
  $fclose(fd);
endfunction

// -----------------------------------------------------------------------------
// Timed actions, stopped by a core reset
// -----------------------------------------------------------------------------

task automatic random_wait_cycle(input longint unsigned target);
  while (cycle < target && !random_abort) @(posedge clk);
endtask

task automatic random_triggers();
  foreach (timeline[i]) begin
    if (timeline[i].is_trigger) begin
      random_wait_cycle(period_cycle(timeline[i].period) + timeline[i].slot - 2);
      if (random_abort) return;
      trigger_at(timeline[i].period, timeline[i].slot, timeline[i].value);
    end
  end
endtask

task automatic random_timed_writes();
  foreach (timeline[i]) begin
    if (!timeline[i].is_trigger) begin
      random_wait_cycle(period_cycle(timeline[i].period));
      if (random_abort) return;
      u_apb.write(timeline[i].addr, timeline[i].value);
    end
  end
endtask

task automatic random_stall(input random_event_t event_item);
  random_wait_cycle(period_cycle(event_item.period) + event_item.arg[0]);
  if (random_abort) return;
  u_memory.stall(event_item.arg[1]);
  $display("stall of %0d cycles at period %0d", event_item.arg[1], event_item.period);
endtask

// Trigger counters at a quiet period of a segment that ends with rst_n, where
// the end-of-segment check of the counters cannot run
task automatic random_counts(input random_event_t event_item);
  logic [31:0] overruns;
  logic [31:0] disabled;
  logic [31:0] descriptor_errors;
  random_wait_cycle(period_cycle(event_item.period));
  if (random_abort) return;
  u_apb.read(REG_TRIGGER_OVERRUN_COUNT, overruns);
  u_apb.read(REG_TRIGGER_DISABLED_COUNT, disabled);
  u_apb.read(REG_DESCRIPTOR_ERROR_COUNT, descriptor_errors);
  if (overruns != event_item.arg[0] || disabled != event_item.arg[1] ||
      descriptor_errors != event_item.arg[2])
    fail($sformatf({"at period %0d the overrun, disabled and descriptor error counts are ",
                    "%0d %0d %0d, expected %0d %0d %0d"}, event_item.period, overruns, disabled,
                   descriptor_errors, event_item.arg[0], event_item.arg[1], event_item.arg[2]));
  $display("at period %0d: %0d overruns, %0d disabled triggers, %0d descriptor errors",
           event_item.period, overruns, disabled, descriptor_errors);
endtask

// presetn alone with a descriptor-word access in flight. The access is dropped
// on the APB side, and a write either lands whole in the core or not at all.
// The first access after the reset starts in the first pclk cycle and is
// taken normally.
task automatic random_apb_reset(input random_event_t event_item);
  bit write;
  logic [15:0] addr;
  logic [31:0] new_value;
  logic [31:0] old_value;
  logic [31:0] seen;
  logic [31:0] again;
  logic [31:0] unused;
  bit slverr;
  bit aborted;
  bit first_aborted;
  bit done;
  string kind;
  string outcome;
  string value_name;
  write = event_item.arg[0] != 0;
  addr = 16'(event_item.arg[1]);
  new_value = event_item.arg[2];
  old_value = event_item.arg[3];
  random_wait_cycle(period_cycle(event_item.period));
  if (random_abort) return;

  done = 1'b0;
  first_aborted = 1'b0;
  fork
    begin
      bit first_slverr;
      u_apb.transfer(write, addr, new_value, unused, first_slverr, first_aborted);
      if (first_slverr) fail("access cut by presetn answered PSLVERR");
      done = 1'b1;
    end
  join_none
  repeat (event_item.arg[4]) @(posedge pclk);
  #(PclkHalfPs / 3) presetn = 1'b0;
  repeat (event_item.arg[5]) @(posedge pclk);
  wait (done);
  #(PclkHalfPs / 2) presetn = 1'b1;

  u_apb.transfer(1'b0, addr, '0, seen, slverr, aborted);
  if (slverr || aborted) fail("first access after presetn did not complete normally");
  if (!(seen === old_value || (write && seen === new_value)))
    fail($sformatf("after presetn, %h reads %h, expected %h%s", addr, seen, old_value,
                   write ? $sformatf(" or %h", new_value) : ""));
  if (write && !first_aborted && seen !== new_value)
    fail("a write completed before presetn did not land");
  wait_cycles(100);
  u_apb.read(addr, again);
  if (again !== seen) fail($sformatf("%h changed from %h to %h after presetn", addr, seen, again));
  kind = write ? "write" : "read";
  outcome = first_aborted ? "dropped" : "completed";
  value_name = seen === old_value ? "the old value" : "the new value";
  $display("presetn at period %0d with a %s in flight (%s): %h reads %s", event_item.period, kind,
           outcome, addr, value_name);
endtask

// -----------------------------------------------------------------------------
// Core reset between segments
// -----------------------------------------------------------------------------

task automatic random_check_reset_values();
  u_apb.expect_read(REG_CTRL, 32'h0);
  u_apb.expect_read(REG_STATUS, 32'h0);
  u_apb.expect_read(REG_IRQ_ENABLE, 32'h0);
  // IDLE is low while the compounding record is swept after the reset
  u_apb.expect_read(REG_STATE, 32'h0, 32'hFFFF_000A);
  for (logic [15:0] a = REG_TRIGGER_OVERRUN_COUNT; a <= REG_READ_ERROR_FIRING; a += 4)
    u_apb.expect_read(a, 32'h0);
  for (logic [15:0] a = REG_OUTPUT_BASE; a <= REG_APERTURE_MIN; a += 4) u_apb.expect_read(a, 32'h0);
  u_apb.expect_read(REG_WINDOW0, 32'h0);
  wait_idle(50);
  if (irq !== 1'b0) fail("irq_o set after rst_n");
  $display("registers at their reset values after rst_n");
endtask

task automatic random_core_reset(input random_event_t event_item, input string next_dir);
  logic [31:0] data;
  bit slverr;
  bit aborted;
  bit in_flight_done;
  random_wait_cycle(period_cycle(event_item.period) + event_item.arg[0]);
  random_abort = 1'b1;

  // An access open when rst_n falls completes, with PSLVERR unless its answer
  // had already reached the APB side
  in_flight_done = 1'b0;
  fork
    begin
      logic [31:0] in_flight_data;
      bit in_flight_slverr;
      bit in_flight_aborted;
      u_apb.transfer(1'b0, REG_ID, '0, in_flight_data, in_flight_slverr, in_flight_aborted);
      if (in_flight_aborted) fail("access open at rst_n aborted");
      if (!in_flight_slverr && in_flight_data !== ID_VALUE)
        fail($sformatf("access open at rst_n read ID as %h", in_flight_data));
      if (in_flight_slverr) $display("access open when rst_n fell: PSLVERR");
      else $display("access open when rst_n fell: completed");
      in_flight_done = 1'b1;
    end
  join_none
  repeat (1 + event_item.arg[0] % 3) @(posedge pclk);
  $display("rst_n at period %0d, cycle %0d: %0d write and %0d read bursts outstanding",
           event_item.period, cycle, u_memory.writes_outstanding, u_memory.reads_outstanding);
  #(ClkHalfPs / 3) rst_n = 1'b0;
  wait (in_flight_done);

  // An access while the core is held in reset answers PSLVERR
  u_apb.expect_error(1'b0, REG_STATUS);
  wait_cycles(event_item.arg[1]);

  // The next segment's samples must be in place when the timebase restarts
  if (next_dir != "") u_afe.load({next_dir, "/afe.txt"});

  // An access whose setup phase falls at one of the first four pclk edges
  // after the release is answered PSLVERR
  fork
    release_core_reset();
    begin
      @(posedge rst_n);
      u_apb.transfer(1'b0, REG_ID, '0, data, slverr, aborted);
      if (aborted) fail("first access after rst_n aborted");
      if (!slverr) fail($sformatf("first access after rst_n completed with %h, not PSLVERR", data));
      $display("first access after rst_n: PSLVERR");
    end
  join
  wait_bridge_ready();
  u_apb.expect_read(REG_ID, ID_VALUE);
  random_check_reset_values();
endtask

// -----------------------------------------------------------------------------
// Block checks
// -----------------------------------------------------------------------------

function automatic bit random_is_optional(input int unsigned number);
  foreach (random_optional[i]) if (random_optional[i] == number) return 1'b1;
  return 1'b0;
endfunction

bit random_checked[$];

// Check each block as its header's B response arrives, in line order, until a
// core reset. A later angle on the same slot overwrites the block, so it cannot
// wait for the end of the segment.
task automatic random_watch_blocks();
  int unsigned seen[logic [AXI_ADDR_W-1:0]];
  random_checked.delete();
  foreach (blocks[b]) random_checked.push_back(1'b0);
  foreach (blocks[b]) begin
    int unsigned needed;
    needed = seen.exists(blocks[b].addr) ? seen[blocks[b].addr] + 1 : 1;
    seen[blocks[b].addr] = needed;
    while (u_memory.bursts_done_at(blocks[b].addr) < needed && !random_abort) @(posedge clk);
    if (u_memory.bursts_done_at(blocks[b].addr) < needed) return;
    check_block(blocks[b]);
    random_checked[b] = 1'b1;
  end
endtask

// After a core reset: every line that had ended long before it is exact, and a
// line cut by it is either whole with its header or has no header at all. A
// header that reached memory without its B response is told by its firing index.
task automatic random_check_cut_blocks();
  int unsigned landed;
  int unsigned dropped;
  landed  = 0;
  dropped = 0;
  foreach (blocks[b]) begin
    logic [31:0] word1;
    if (random_checked[b]) begin
      landed++;
      continue;
    end
    word1 = header_word(blocks[b].addr, 1);
    if (u_memory.written(blocks[b].addr) && word1[9:0] == 10'(blocks[b].firing) &&
        word1[25:16] == blocks[b].header[1][25:16]) begin
      check_block(blocks[b]);
      landed++;
    end else if (random_is_optional(b)) begin
      $display("firing %0d block %h: cut by rst_n, no header", blocks[b].firing, blocks[b].addr);
      dropped++;
    end else begin
      fail($sformatf("firing %0d block %h: no header although the line ended before rst_n",
                     blocks[b].firing, blocks[b].addr));
    end
  end
  check_no_stray_writes();
  $display("segment cut by rst_n: %0d lines checked, %0d dropped", landed, dropped);
endtask

task automatic random_check_drained_blocks(input string dir);
  int unsigned headers_seen[logic [AXI_ADDR_W-1:0]];
  longint unsigned last_period;
  logic [31:0] status;
  foreach (blocks[b]) begin
    int unsigned needed;
    needed = headers_seen.exists(blocks[b].addr) ? headers_seen[blocks[b].addr] + 1 : 1;
    while (u_memory.bursts_done_at(blocks[b].addr) < needed) @(posedge clk);
    headers_seen[blocks[b].addr] = needed;
    check_block(blocks[b]);
  end

  last_period = 0;
  foreach (timeline[i]) if (timeline[i].period > last_period) last_period = timeline[i].period;
  wait_until_cycle(period_cycle(last_period + 400));
  foreach (headers_seen[addr]) begin
    if (u_memory.bursts_done_at(addr) != headers_seen[addr])
      fail($sformatf("block %h written %0d times, expected %0d", addr, u_memory.bursts_done_at(addr
           ), headers_seen[addr]));
  end
  check_no_stray_writes();
  check_status_file({dir, "/status.txt"});

  // Error capture, last firing and the interrupt level
  if (random_has_capture) begin
    u_apb.expect_read(REG_WRITE_ERROR_ADDR, random_capture_addr);
    u_apb.expect_read(REG_WRITE_ERROR_FIRING, random_capture_firing, 32'h3FF);
    $display("write error captured at %h, firing %0d", random_capture_addr,
             random_capture_firing);
  end else begin
    u_apb.expect_read(REG_WRITE_ERROR_ADDR, 32'h0);
    u_apb.expect_read(REG_WRITE_ERROR_FIRING, 32'h0);
  end
  if (random_has_read_capture) begin
    u_apb.expect_read(REG_READ_ERROR_ADDR, random_read_capture_addr);
    u_apb.expect_read(REG_READ_ERROR_FIRING, random_read_capture_firing, 32'h3FF);
    $display("read error captured at %h, firing %0d", random_read_capture_addr,
             random_read_capture_firing);
  end else begin
    u_apb.expect_read(REG_READ_ERROR_ADDR, 32'h0);
    u_apb.expect_read(REG_READ_ERROR_FIRING, 32'h0);
  end
  if (random_has_last_firing) u_apb.expect_read(REG_LAST_FIRING, random_last_firing, 32'h3FF);
  u_apb.expect_read(REG_IRQ_ENABLE, random_irq_enable);
  u_apb.read(REG_STATUS, status);
  wait_cycles(4);
  if (irq !== |(status & random_irq_enable))
    fail($sformatf("irq_o is %b with STATUS %h and IRQ_ENABLE %h", irq, status,
                   random_irq_enable));
  $display("segment drained: %0d lines checked, STATUS %h, irq_o %b", blocks.size(), status, irq);
endtask

// -----------------------------------------------------------------------------
// The test
// -----------------------------------------------------------------------------

task automatic test_random();
  string dir;
  int fd;
  string token;
  int unsigned segments;
  if (!$value$plusargs("case=%s", dir)) fail("+case=DIR is required");
  fd = open_file({dir, "/random.txt"});
  if ($fscanf(fd, "%s %d", token, segments) != 2 || token != "SEGMENTS")
    fail("random.txt: bad first line");
  $fclose(fd);
  random_checks_on = 1'b1;

  for (int unsigned s = 0; s < segments; s++) begin
    string seg_dir;
    string next_dir;
    random_event_t reset_event;
    bit has_reset;
    seg_dir  = $sformatf("%s/segment%0d", dir, s);
    next_dir = (s + 1 < segments) ? $sformatf("%s/segment%0d", dir, s + 1) : "";

    // Fresh state for the segment
    blocks.delete();
    timeline.delete();
    u_memory.clear_statistics();
    load_timeline({seg_dir, "/timeline.txt"});
    load_expected({seg_dir, "/expected.txt"});
    load_random_events({seg_dir, "/events.txt"});
    has_reset = 1'b0;
    foreach (random_events[i]) begin
      case (random_events[i].kind)
        "AXI": begin
          u_memory.write_latency = random_events[i].arg[0];
          u_memory.read_latency = random_events[i].arg[1];
          u_memory.aw_ready_percent = random_events[i].arg[2];
          u_memory.w_ready_percent = random_events[i].arg[3];
          u_memory.b_valid_percent = random_events[i].arg[4];
          u_memory.r_valid_percent = random_events[i].arg[5];
        end
        "ERROR": begin
          u_memory.add_error(random_events[i].arg[0], random_events[i].arg[1],
                             2'(random_events[i].arg[2]));
          u_memory.add_read_error(random_events[i].arg[0], random_events[i].arg[1],
                                  2'(random_events[i].arg[2]));
        end
        "CORE_RESET": begin
          reset_event = random_events[i];
          has_reset   = 1'b1;
        end
        default: ;
      endcase
    end
    $display("segment %0d: %0d timed actions, %0d blocks expected, %0d events", s,
             timeline.size(), blocks.size(), random_events.size());

    if (s == 0) begin
      u_afe.load({seg_dir, "/afe.txt"});
      apply_setup({seg_dir, "/setup.txt"});
      u_afe.start();
    end else begin
      apply_setup({seg_dir, "/setup.txt"});
    end
    $display("segment %0d: setup written by period %0d", s, current_period());

    random_abort = 1'b0;
    fork
      random_triggers();
      random_timed_writes();
    join_none
    foreach (random_events[i]) begin
      automatic random_event_t event_item = random_events[i];
      if (event_item.kind == "STALL") fork random_stall(event_item); join_none
      if (event_item.kind == "APB_RESET") fork random_apb_reset(event_item); join_none
      if (event_item.kind == "COUNTS") fork random_counts(event_item); join_none
    end

    if (has_reset) begin
      fork
        random_watch_blocks();
      join_none
      random_core_reset(reset_event, next_dir);
      wait_cycles(2);
      random_check_cut_blocks();
    end else begin
      random_check_drained_blocks(seg_dir);
    end
  end
  random_abort = 1'b1;
  print_lowest_ser();
endtask
