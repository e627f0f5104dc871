// Compounding tests of tb_top, included inside the module after the reset tests.

// Per-block and per-sample extensions of a compounded expected.txt
bit block_truncated[$];
bit sample_has_alone[$];
real sample_alone_i[$];
real sample_alone_q[$];

// Trigger period of every firing index in the timeline, for the drain check
longint unsigned firing_period[int unsigned];

// Valid count of the last truncated line, which the next angle must report
int unsigned truncated_valid = 0;
bit truncated_seen = 1'b0;

a_r_data_taken :
assert property (@(posedge clk) disable iff (!rst_n) axi_resp.r_valid |-> axi_req.r_ready)
else fail("R beat not taken, the read buffer must reserve space before AR");

// -----------------------------------------------------------------------------
// Case files
// -----------------------------------------------------------------------------

function automatic void load_compound_expected(input string path);
  int fd;
  string token;
  fd = open_file(path);
  blocks.delete();
  sample_depth.delete();
  sample_beam.delete();
  sample_i.delete();
  sample_q.delete();
  block_truncated.delete();
  sample_has_alone.delete();
  sample_alone_i.delete();
  sample_alone_q.delete();
  capture_beat.delete();
  capture_beat_known.delete();
  capture_burst_addr.delete();
  capture_burst_beats.delete();
  u_axi_checker.clear_capture_blocks();
  while ($fscanf(
      fd, "%s", token
  ) == 1) begin
    block_t block;
    bit truncated;
    block = '{default: '0};
    if (token == "CAPTURE") begin
      read_capture_block(fd, path, block);
      blocks.push_back(block);
      block_truncated.push_back(1'b0);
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
    truncated = 1'b0;
    forever begin
      int unsigned depth;
      int unsigned beam;
      real i_value;
      real q_value;
      if ($fscanf(fd, "%s", token) != 1) fail($sformatf("%s: END missing", path));
      if (token == "END") break;
      if (token == "TRUNCATED") begin
        truncated = 1'b1;
        continue;
      end
      if (token != "S" && token != "A") fail($sformatf("%s: unexpected token %s", path, token));
      if ($fscanf(fd, "%d %d %f %f", depth, beam, i_value, q_value) != 4)
        fail($sformatf("%s: bad sample line in firing %0d", path, block.firing));
      if (token == "A") begin
        if (block.count == 0 || sample_depth[$] != depth || sample_beam[$] != beam)
          fail($sformatf("%s: A line without its S line in firing %0d", path, block.firing));
        sample_has_alone[$] = 1'b1;
        sample_alone_i[$] = i_value;
        sample_alone_q[$] = q_value;
        continue;
      end
      sample_depth.push_back(depth);
      sample_beam.push_back(beam);
      sample_i.push_back(i_value);
      sample_q.push_back(q_value);
      sample_has_alone.push_back(1'b0);
      sample_alone_i.push_back(0.0);
      sample_alone_q.push_back(0.0);
      block.count++;
    end
    blocks.push_back(block);
    block_truncated.push_back(truncated);
  end
  $fclose(fd);
endfunction

// bus.txt: "STALL_WRITES|STALL <period> <cycles>" and
// "WRITE_ERROR|READ_ERROR <low> <high> <resp> <skip>", for a case across a
// core reset "RESET_TRIGGER <index>" and "SWEEP_TRIGGER <period>", and the
// response holds "HOLD_RESPONSES <block> <end cycle>",
// "HOLD_RESPONSES_AIMED <block> <trigger period> <slot> <offset>" and
// "HOLD_HANDSHAKE <block> <trigger period> <slot> <offset>"
typedef struct {
  longint unsigned period;
  bit all_channels;
  int unsigned cycles;
} bus_stall_t;

bus_stall_t bus_stalls[$];

// A response hold starts at the header AW of its block. A plain hold ends in a
// given cycle (counted from period 0) and measures the cycles from its end to
// the line context's release. An aimed hold ends so that the release falls in
// cycle t + offset of a trigger, which is checked after the run.
typedef struct {
  logic [AXI_ADDR_W-1:0] addr;
  bit aimed;
  longint unsigned end_cycle;
  longint unsigned trigger_period;
  int unsigned trigger_slot;
  int unsigned offset;
  bit started;
  longint unsigned release_aim;
} response_hold_t;

response_hold_t response_holds[$];
longint unsigned hold_end_seen = 0;
bit hold_end_pending = 1'b0;
bit release_latency_known = 1'b0;
longint unsigned release_latency = 0;

// Trigger and context release cycles, and CONTEXT_FULL events, seen at the sequencer
longint unsigned trigger_cycles[$];
longint unsigned release_cycles[$];
int unsigned context_full_events = 0;

always @(posedge clk) begin
  if (rst_n) begin
    if (trigger) trigger_cycles.push_back(cycle);
    if (u_dut.u_sequencer.ctx_release_i) begin
      release_cycles.push_back(cycle);
      if (hold_end_pending && cycle >= hold_end_seen) begin
        release_latency = cycle - hold_end_seen;
        release_latency_known = 1'b1;
        hold_end_pending = 1'b0;
        $display("hold: context released %0d cycles after the response hold ended",
                 release_latency);
      end
    end
    if (u_dut.events.context_full) context_full_events++;
    if (axi_req.aw_valid && axi_resp.aw_ready && axi_req.aw.len == 0) begin
      foreach (response_holds[h]) begin
        if (!response_holds[h].started && response_holds[h].addr == axi_req.aw.addr) begin
          longint unsigned end_cycle;
          response_holds[h].started = 1'b1;
          if (response_holds[h].aimed) begin
            if (!release_latency_known)
              fail("aimed response hold before any release latency was measured");
            response_holds[h].release_aim = period_cycle(response_holds[h].trigger_period) +
                response_holds[h].trigger_slot + response_holds[h].offset;
            end_cycle = response_holds[h].release_aim - release_latency;
          end else begin
            end_cycle = period_cycle(0) + response_holds[h].end_cycle;
            hold_end_seen = end_cycle;
            hold_end_pending = 1'b1;
          end
          if (end_cycle <= cycle + 1)
            fail($sformatf("response hold of block %h would end at cycle %0d, already past",
                           response_holds[h].addr, end_cycle));
          u_memory.hold_responses(end_cycle);
          $display("hold: header of block %h on AW at cycle %0d, responses held until %0d",
                   response_holds[h].addr, cycle, end_cycle);
        end
      end
    end
  end
end

// A handshake hold pins the B handshake of the block's header to cycle
// t + offset of the trigger in the given period and slot
typedef struct {
  logic [AXI_ADDR_W-1:0] addr;
  longint unsigned trigger_period;
  int unsigned trigger_slot;
  int unsigned offset;
} handshake_hold_t;

handshake_hold_t handshake_holds[$];

// verdicts.txt: the model's outcome of each trigger aimed at by a handshake
// hold, "VERDICT <index> <period> <slot> <ACCEPTED|CONTEXT_FULL> <block>
// <stride> <STATUS> <LAST_FIRING>", with the registers as they stand after it
typedef struct {
  int unsigned index;
  longint unsigned period;
  int unsigned slot;
  string verdict;
  logic [AXI_ADDR_W-1:0] block;
  logic [31:0] stride;
  logic [31:0] status;
  logic [31:0] last_firing;
} verdict_t;

verdict_t verdicts[$];
int unsigned verdicts_checked = 0;

function automatic void load_verdicts(input string path);
  int fd;
  string token;
  verdicts.delete();
  verdicts_checked = 0;
  fd = $fopen(path, "r");
  if (fd == 0) return;
  while ($fscanf(
      fd, "%s", token
  ) == 1) begin
    verdict_t verdict;
    if (token != "VERDICT" ||
        $fscanf(fd, "%d %d %d %s %h %h %h %d", verdict.index, verdict.period, verdict.slot,
                verdict.verdict, verdict.block, verdict.stride, verdict.status,
                verdict.last_firing) != 8)
      fail($sformatf("%s: bad line after %0d verdicts", path, verdicts.size()));
    if (verdict.verdict != "ACCEPTED" && verdict.verdict != "CONTEXT_FULL")
      fail($sformatf("%s: unknown verdict %s", path, verdict.verdict));
    verdicts.push_back(verdict);
  end
  $fclose(fd);
endfunction

function automatic void pin_header_responses();
  foreach (handshake_holds[h]) begin
    longint unsigned handshake;
    handshake = period_cycle(handshake_holds[h].trigger_period) + handshake_holds[h].trigger_slot
        + handshake_holds[h].offset;
    u_memory.pin_response(handshake_holds[h].addr, handshake);
    $display("hold: B handshake of the header of block %h pinned to cycle %0d", handshake_holds[h]
             .addr, handshake);
  end
endfunction

// One period after each aimed trigger, STATUS.CONTEXT_FULL and LAST_FIRING must
// give the model's outcome. No later trigger may come before the reads end.
task automatic check_verdicts();
  foreach (verdicts[v]) begin
    longint unsigned pulse;
    logic [31:0] status;
    logic [31:0] last_firing;
    pulse = period_cycle(verdicts[v].period) + verdicts[v].slot;
    wait_until_cycle(pulse + CYCLES_PER_PERIOD);
    u_apb.read(REG_STATUS, status);
    u_apb.read(REG_LAST_FIRING, last_firing);
    foreach (trigger_cycles[i])
      if (trigger_cycles[i] > pulse)
        fail($sformatf("a trigger at cycle %0d came before the reads for the trigger at %0d ended",
                       trigger_cycles[i], pulse));
    if (status[ST_CONTEXT_FULL] != verdicts[v].status[ST_CONTEXT_FULL] ||
        last_firing[9:0] != verdicts[v].last_firing[9:0])
      fail($sformatf("trigger of firing %0d at cycle %0d: model gives %s (STATUS.CONTEXT_FULL %0d, LAST_FIRING %0d), seen STATUS.CONTEXT_FULL %0d, LAST_FIRING %0d",
                     verdicts[v].index, pulse, verdicts[v].verdict,
                     verdicts[v].status[ST_CONTEXT_FULL], verdicts[v].last_firing[9:0],
                     status[ST_CONTEXT_FULL], last_firing[9:0]));
    $display("verdict: trigger of firing %0d at cycle %0d gives %s as the model does (STATUS.CONTEXT_FULL %0d, LAST_FIRING %0d)",
             verdicts[v].index, pulse, verdicts[v].verdict, status[ST_CONTEXT_FULL],
             last_firing[9:0]);
    verdicts_checked++;
  end
endtask

// First B handshake of a block's header after the given cycle, or 0
function automatic longint unsigned header_handshake(input logic [AXI_ADDR_W-1:0] addr,
                                                      input longint unsigned after);
  foreach (u_memory.writes_done[i])
    if (u_memory.writes_done[i].addr == addr && u_memory.writes_done[i].beats == 1 &&
        u_memory.writes_done[i].cycle > after)
      return u_memory.writes_done[i].cycle;
  return 0;
endfunction

// After the drain, every pinned handshake fell in its cycle with four lines in
// flight at the pulse, a skipped firing's block was never written, and an
// accepted one's header was
localparam int unsigned LineContexts = 4;

function automatic void check_handshake_holds();
  foreach (handshake_holds[h]) begin
    longint unsigned pulse;
    longint unsigned handshake;
    int unsigned in_flight;
    bit found;
    pulse = period_cycle(handshake_holds[h].trigger_period) + handshake_holds[h].trigger_slot;
    found = 1'b0;
    foreach (trigger_cycles[i]) if (trigger_cycles[i] == pulse) found = 1'b1;
    if (!found) fail($sformatf("no trigger pulse in cycle %0d", pulse));
    handshake = header_handshake(handshake_holds[h].addr, 0);
    if (handshake == 0)
      fail($sformatf("header of block %h never had its B response", handshake_holds[h].addr));
    if (handshake != pulse + handshake_holds[h].offset)
      fail($sformatf("header of block %h had its B handshake in cycle %0d, pinned to %0d",
                     handshake_holds[h].addr, handshake, pulse + handshake_holds[h].offset));

    // Lines accepted before the pulse whose header had no B response by then
    in_flight = 0;
    foreach (blocks[b]) begin
      longint unsigned answered;
      if (firing_period[blocks[b].firing] >= handshake_holds[h].trigger_period) continue;
      answered = header_handshake(blocks[b].addr, period_cycle(firing_period[blocks[b].firing]));
      if (answered == 0 || answered > pulse) in_flight++;
    end
    if (in_flight != LineContexts)
      fail($sformatf("%0d lines in flight at the pulse in cycle %0d, the case needs %0d",
                     in_flight, pulse, LineContexts));
    $display("hold: trigger pulse at cycle %0d with %0d lines in flight, header of block %h B handshake at %0d, so the pulse is in cycle -%0d",
             pulse, in_flight, handshake_holds[h].addr, handshake, handshake_holds[h].offset);
  end
  if (verdicts_checked != verdicts.size())
    fail($sformatf("%0d of %0d verdicts checked", verdicts_checked, verdicts.size()));
  foreach (verdicts[v]) begin
    int unsigned bursts;
    bursts = 0;
    foreach (u_memory.writes_done[i])
      if (u_memory.writes_done[i].addr >= verdicts[v].block &&
          u_memory.writes_done[i].addr < verdicts[v].block + AXI_ADDR_W'(verdicts[v].stride))
        bursts++;
    if (verdicts[v].verdict == "CONTEXT_FULL" && bursts != 0)
      fail($sformatf("firing %0d was skipped, but %0d bursts were written to its block %h",
                     verdicts[v].index, bursts, verdicts[v].block));
    if (verdicts[v].verdict == "ACCEPTED" && u_memory.bursts_done_at(verdicts[v].block) == 0)
      fail($sformatf("firing %0d was accepted, but its header at %h was never written",
                     verdicts[v].index, verdicts[v].block));
    $display("verdict: firing %0d, %0d bursts written to its block", verdicts[v].index, bursts);
  end
endfunction

// Every aimed release fell in cycle t + offset of its trigger
function automatic void check_aimed_releases();
  foreach (response_holds[h]) begin
    longint unsigned trigger_cycle;
    bit found;
    if (!response_holds[h].started)
      fail($sformatf("response hold of block %h never started", response_holds[h].addr));
    if (!response_holds[h].aimed) continue;
    found = 1'b0;
    foreach (trigger_cycles[i]) begin
      if (trigger_cycles[i] >= period_cycle(response_holds[h].trigger_period) &&
          trigger_cycles[i] < period_cycle(response_holds[h].trigger_period + 1)) begin
        trigger_cycle = trigger_cycles[i];
        found = 1'b1;
      end
    end
    if (!found)
      fail($sformatf("no trigger seen in period %0d", response_holds[h].trigger_period));
    found = 1'b0;
    foreach (release_cycles[i])
      if (release_cycles[i] == trigger_cycle + response_holds[h].offset) found = 1'b1;
    if (!found)
      fail($sformatf("no context release in cycle t + %0d of the trigger at cycle %0d",
                     response_holds[h].offset, trigger_cycle));
    $display("hold: context released in cycle t + %0d of the trigger of period %0d",
             response_holds[h].offset, response_holds[h].trigger_period);
  end
endfunction

// Step schedule of a line (one step per period), from "LINE <first step period>
// <steps> <steps per depth> <bytes per depth> <beats>"
typedef struct {
  longint unsigned first_step;
  int unsigned steps;
  int unsigned depth_steps;
  int unsigned depth_bytes;
  int unsigned beats;
} line_plan_t;

line_plan_t line_plans[$];

// Data beats that the steps so far have produced and AXI has not yet taken.
// A step's beats count as produced in its own period, so the pipeline in
// front of the FIFO is included.
int unsigned data_beats_taken = 0;
int unsigned backlog_peak = 0;
longint unsigned backlog_peak_cycle = 0;
int unsigned aw_beats_left[$];
bit aw_is_header[$];

function automatic bit is_block_address(input logic [AXI_ADDR_W-1:0] addr);
  foreach (blocks[b]) if (blocks[b].addr == addr) return 1'b1;
  return 1'b0;
endfunction

function automatic int unsigned beats_produced(input longint unsigned period);
  int unsigned total;
  total = 0;
  foreach (line_plans[k]) begin
    longint unsigned steps;
    longint unsigned depths;
    longint unsigned beats;
    if (period < line_plans[k].first_step) continue;
    steps = period - line_plans[k].first_step + 1;
    if (steps > line_plans[k].steps) steps = line_plans[k].steps;
    depths = (steps + line_plans[k].depth_steps - 1) / line_plans[k].depth_steps;
    beats = (depths * line_plans[k].depth_bytes + AXI_BEAT_BYTES - 1) / AXI_BEAT_BYTES;
    total += int'(beats > line_plans[k].beats ? line_plans[k].beats : beats);
  end
  return total;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    aw_beats_left.delete();
    aw_is_header.delete();
  end else if (line_plans.size() > 0) begin
    int unsigned produced;
    if (axi_req.aw_valid && axi_resp.aw_ready) begin
      aw_beats_left.push_back(int'(axi_req.aw.len) + 1);
      aw_is_header.push_back(axi_req.aw.len == 0 && is_block_address(axi_req.aw.addr));
    end
    if (axi_req.w_valid && axi_resp.w_ready && aw_beats_left.size() > 0) begin
      if (!aw_is_header[0]) data_beats_taken++;
      aw_beats_left[0]--;
      if (aw_beats_left[0] == 0) begin
        void'(aw_beats_left.pop_front());
        void'(aw_is_header.pop_front());
      end
    end
    produced = beats_produced(current_period());
    if (produced > data_beats_taken && produced - data_beats_taken > backlog_peak) begin
      backlog_peak = produced - data_beats_taken;
      backlog_peak_cycle = cycle;
    end
  end
end

function automatic void load_bus(input string path);
  int fd;
  string kind;
  fd = $fopen(path, "r");
  capture_reset_set = 1'b0;
  bus_stalls.delete();
  line_plans.delete();
  response_holds.delete();
  handshake_holds.delete();
  if (fd == 0) return;
  while ($fscanf(
      fd, "%s", kind
  ) == 1) begin
    if (kind == "STALL_WRITES" || kind == "STALL") begin
      bus_stall_t stall;
      if ($fscanf(fd, "%d %d", stall.period, stall.cycles) != 2)
        fail($sformatf("%s: bad %s line", path, kind));
      stall.all_channels = kind == "STALL";
      bus_stalls.push_back(stall);
    end else if (kind == "LINE") begin
      line_plan_t plan;
      if ($fscanf(fd, "%d %d %d %d %d", plan.first_step, plan.steps, plan.depth_steps,
                  plan.depth_bytes, plan.beats) != 5)
        fail($sformatf("%s: bad LINE line", path));
      if ($test$plusargs("rates")) line_plans.push_back(plan);
    end else if (kind == "HOLD_RESPONSES" || kind == "HOLD_RESPONSES_AIMED") begin
      response_hold_t hold;
      hold = '{default: '0};
      hold.aimed = kind == "HOLD_RESPONSES_AIMED";
      if (hold.aimed) begin
        if ($fscanf(fd, "%h %d %d %d", hold.addr, hold.trigger_period, hold.trigger_slot,
                    hold.offset) != 4)
          fail($sformatf("%s: bad %s line", path, kind));
      end else if ($fscanf(fd, "%h %d", hold.addr, hold.end_cycle) != 2) begin
        fail($sformatf("%s: bad %s line", path, kind));
      end
      response_holds.push_back(hold);
    end else if (kind == "HOLD_HANDSHAKE") begin
      handshake_hold_t hold;
      if ($fscanf(fd, "%h %d %d %d", hold.addr, hold.trigger_period, hold.trigger_slot,
                  hold.offset) != 4)
        fail($sformatf("%s: bad %s line", path, kind));
      handshake_holds.push_back(hold);
    end else if (kind == "RESET_TRIGGER" || kind == "SWEEP_TRIGGER") begin
      int unsigned value;
      if ($fscanf(fd, "%d", value) != 1) fail($sformatf("%s: bad %s line", path, kind));
    end else if (kind == "RESET_IN_CAPTURE") begin
      if ($fscanf(fd, "%d %d %d", capture_reset_block, capture_reset_beats,
                  capture_reset_trigger) != 3)
        fail($sformatf("%s: bad %s line", path, kind));
      capture_reset_set = 1'b1;
    end else if (kind == "WRITE_ERROR" || kind == "READ_ERROR") begin
      logic [AXI_ADDR_W-1:0] low;
      logic [AXI_ADDR_W-1:0] high;
      int unsigned resp;
      int unsigned skip;
      if ($fscanf(fd, "%h %h %d %d", low, high, resp, skip) != 4)
        fail($sformatf("%s: bad %s line", path, kind));
      if (kind == "WRITE_ERROR") u_memory.add_error(low, high, 2'(resp), 1, skip);
      else u_memory.add_read_error(low, high, 2'(resp), 1, skip);
      $display("bus: %s response %0d on %h..%h after %0d clean bursts", kind, resp, low, high,
               skip);
    end else begin
      fail($sformatf("%s: unexpected token %s", path, kind));
    end
  end
  $fclose(fd);
endfunction

// The trigger in the first cycle after the core reset, and the period of the
// trigger that must fall in the record sweep
bit reset_trigger_set;
int unsigned reset_trigger_index;
bit sweep_trigger_set;
longint unsigned sweep_trigger_period;

function automatic void load_reset_plan(input string path);
  int fd;
  string kind;
  string rest;
  reset_trigger_set = 1'b0;
  sweep_trigger_set = 1'b0;
  fd = open_file(path);
  while ($fscanf(
      fd, "%s", kind
  ) == 1) begin
    if (kind == "RESET_TRIGGER") begin
      if ($fscanf(fd, "%d", reset_trigger_index) != 1) fail($sformatf("%s: bad %s line", path, kind));
      reset_trigger_set = 1'b1;
    end else if (kind == "SWEEP_TRIGGER") begin
      if ($fscanf(fd, "%d", sweep_trigger_period) != 1)
        fail($sformatf("%s: bad %s line", path, kind));
      sweep_trigger_set = 1'b1;
    end else begin
      void'($fgets(rest, fd));
    end
  end
  $fclose(fd);
endfunction

task automatic run_bus_stalls();
  foreach (bus_stalls[i]) begin
    wait_until_cycle(period_cycle(bus_stalls[i].period));
    if (bus_stalls[i].all_channels) u_memory.stall(bus_stalls[i].cycles);
    else u_memory.stall_writes(bus_stalls[i].cycles);
    $display("bus: %s stalled for %0d cycles from cycle %0d (period %0d)",
             bus_stalls[i].all_channels ? "every channel" : "AW and W", bus_stalls[i].cycles,
             cycle, bus_stalls[i].period);
  end
endtask

// status.txt with CAPTURE lines for the error capture registers
task automatic check_compound_status(input string path);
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
  fd = open_file(path);
  while ($fscanf(
      fd, "%s", token
  ) == 1) begin
    if (token == "STATUS") begin
      void'($fscanf(fd, "%h %h", value, mask));
      u_apb.expect_read(REG_STATUS, value, mask);
      $display("STATUS matches %h under mask %h", value, mask);
    end else if (token == "COUNT") begin
      void'($fscanf(fd, "%s %d", name, value));
      if (!counters.exists(name)) fail($sformatf("%s: unknown counter %s", path, name));
      u_apb.expect_read(counters[name], value);
      $display("%s count is %0d", name, value);
    end else if (token == "EVENTS") begin
      if ($fscanf(fd, "%s %d", name, value) != 2 || name != "CONTEXT_FULL")
        fail($sformatf("%s: bad EVENTS line", path));
      if (context_full_events != value)
        fail($sformatf("%0d CONTEXT_FULL events, expected %0d", context_full_events, value));
      $display("CONTEXT_FULL events: %0d", value);
    end else if (token == "READ") begin
      logic [APB_ADDR_W-1:0] addr;
      if ($fscanf(fd, "%h %h %h", addr, value, mask) != 3)
        fail($sformatf("%s: bad READ line", path));
      u_apb.expect_read(addr, value, mask);
      $display("register %h matches %h under mask %h", addr, value, mask);
    end else if (token == "CAPTURE") begin
      logic [31:0] firing;
      if ($fscanf(fd, "%s %h %d", name, value, firing) != 3)
        fail($sformatf("%s: bad CAPTURE line", path));
      if (name == "WRITE") begin
        u_apb.expect_read(REG_WRITE_ERROR_ADDR, value);
        u_apb.expect_read(REG_WRITE_ERROR_FIRING, firing, 32'h3FF);
      end else begin
        u_apb.expect_read(REG_READ_ERROR_ADDR, value);
        u_apb.expect_read(REG_READ_ERROR_FIRING, firing, 32'h3FF);
      end
      $display("%s_ERROR_ADDR %h and firing %0d match", name, value, firing);
    end else begin
      fail($sformatf("%s: unexpected token %s", path, token));
    end
  end
  $fclose(fd);
endtask

// -----------------------------------------------------------------------------
// Block check
// -----------------------------------------------------------------------------

// Compare one block as memory holds it now. A truncated line is compared up
// to its own valid count, and a sample with an alone value takes it at or
// beyond the block's valid count.
function automatic void check_compound_block(input int unsigned index);
  block_t block;
  logic [31:0] word0;
  logic [31:0] word2;
  bit rf_mode;
  int unsigned valid;
  int unsigned compared;
  int unsigned alone_used;
  real signal;
  real error;
  real worst;
  real ser;
  block = blocks[index];
  if (block.capture) begin
    check_capture_block(block);
    return;
  end
  if (is_filtered_block(index)) begin
    check_filtered_block(index);
    return;
  end
  check_header(block);
  word0 = header_word(block.addr, 0);
  word2 = header_word(block.addr, 2);
  valid = word0[15:0];
  rf_mode = word2[8];

  if (block_truncated[index]) begin
    if (valid == 0 || valid >= block.beats)
      fail($sformatf("firing %0d: truncated line reports %0d valid beats of %0d", block.firing,
                     valid, block.beats));
    for (int unsigned beat = valid + 1; beat <= block.beats; beat++) begin
      if (u_memory.written(block.addr + AXI_ADDR_W'(beat * AXI_BEAT_BYTES)))
        fail($sformatf("firing %0d: data beat %0d written beyond the valid count %0d",
                       block.firing, beat - 1, valid));
    end
    truncated_valid = valid;
    truncated_seen  = 1'b1;
    $display("firing %0d: line cut by the FIFO after %0d of %0d beats", block.firing, valid,
             block.beats);
  end else if (block.mask[0][15:0] == 16'h0 && truncated_seen) begin
    if (valid != truncated_valid)
      fail($sformatf("firing %0d: header gives %0d valid beats, the stored line had %0d",
                     block.firing, valid, truncated_valid));
    $display("firing %0d: header keeps the stored valid count %0d", block.firing, valid);
  end

  signal = 0.0;
  error = 0.0;
  worst = 0.0;
  compared = 0;
  alone_used = 0;
  for (int unsigned s = block.first; s < block.first + block.count; s++) begin
    int unsigned position;
    int unsigned beat;
    real i_value;
    real q_value;
    real i_expected;
    real q_expected;
    real magnitude;
    position = sample_depth[s] * Beams + sample_beam[s];
    beat = position * (rf_mode ? 2 : 4) / AXI_BEAT_BYTES;
    if (block_truncated[index] && beat >= valid) continue;
    i_expected = sample_i[s];
    q_expected = sample_q[s];
    if (sample_has_alone[s] && beat >= valid) begin
      i_expected = sample_alone_i[s];
      q_expected = sample_alone_q[s];
      alone_used++;
    end
    read_output(block.addr, rf_mode, position, i_value, q_value);
    signal += i_expected * i_expected + q_expected * q_expected;
    magnitude = (i_value - i_expected) * (i_value - i_expected) +
        (q_value - q_expected) * (q_value - q_expected);
    error += magnitude;
    if (magnitude > worst * worst) worst = $sqrt(magnitude);
    compared++;
  end
  if (compared == 0) fail($sformatf("firing %0d: no sample compared", block.firing));
  ser = (error == 0.0) ? 999.0 : 10.0 * $log10(signal / error);
  note_ser(ser);
  $display("firing %0d block %h: header matches, %0d valid beats, SER %0.1f dB over %0d samples%s, worst error %0.2f",
           block.firing, block.addr, valid, ser, compared,
           alone_used > 0 ? $sformatf(" (%0d past the stored valid count)", alone_used) : "",
           worst);
  if (ser < ser_target_db)
    fail($sformatf("firing %0d block %h: SER %0.1f dB below %0.1f dB", block.firing, block.addr,
                   ser, ser_target_db));
endfunction

// -----------------------------------------------------------------------------
// Bit-exact samples
// -----------------------------------------------------------------------------

// With +bit_exact, bit_exact.txt gives the twin's integers of the samples that no pair
// near a rounding tie reaches, as "E <block> <depth> <beam> <I> <Q>", and each of them
// must equal memory once the block's header lands
typedef struct {
  int unsigned depth;
  int unsigned beam;
  int i_value;
  int q_value;
} exact_sample_t;

exact_sample_t exact_samples[int unsigned][$];
int unsigned exact_compared = 0;

function automatic void load_bit_exact(input string path);
  int fd;
  string token;
  exact_samples.delete();
  exact_compared = 0;
  fd = open_file(path);
  while ($fscanf(
      fd, "%s", token
  ) == 1) begin
    int unsigned number;
    exact_sample_t sample;
    if (token != "E" || $fscanf(fd, "%d %d %d %d %d", number, sample.depth, sample.beam,
                                sample.i_value, sample.q_value) != 5)
      fail($sformatf("%s: bad line after %0d blocks", path, exact_samples.size()));
    if (number >= blocks.size() || blocks[number].capture)
      fail($sformatf("%s: no beamformed block %0d", path, number));
    exact_samples[number].push_back(sample);
  end
  $fclose(fd);
  if (exact_samples.size() == 0) fail($sformatf("%s: no sample", path));
endfunction

function automatic void check_bit_exact(input int unsigned index);
  block_t block;
  logic [31:0] word2;
  int unsigned differ;
  block = blocks[index];
  if (block.capture) return;
  if (!exact_samples.exists(index))
    fail($sformatf("firing %0d: no bit-exact sample for its block", block.firing));
  word2  = header_word(block.addr, 2);
  differ = 0;
  foreach (exact_samples[index][s]) begin
    real i_value;
    real q_value;
    exact_sample_t sample;
    sample = exact_samples[index][s];
    read_output(block.addr, word2[8], sample.depth * Beams + sample.beam, i_value, q_value);
    if ($rtoi(i_value) != sample.i_value || $rtoi(q_value) != sample.q_value) begin
      if (differ < 8)
        $display("firing %0d depth %0d beam %0d: (%0d, %0d), the twin gives (%0d, %0d)",
                 block.firing, sample.depth, sample.beam, $rtoi(i_value), $rtoi(q_value),
                 sample.i_value, sample.q_value);
      differ++;
    end
  end
  if (differ > 0)
    fail($sformatf("firing %0d block %h: %0d of %0d samples differ from the bit-exact twin",
                   block.firing, block.addr, differ, exact_samples[index].size()));
  exact_compared += exact_samples[index].size();
  $display("firing %0d block %h: %0d samples equal the bit-exact twin", block.firing,
           block.addr, exact_samples[index].size());
endfunction

// -----------------------------------------------------------------------------
// Runner
// -----------------------------------------------------------------------------

// Wait for the next header of each block in turn and check it
task automatic check_blocks_in_turn(input int unsigned stop_after, ref int unsigned headers_seen[
                                    logic [AXI_ADDR_W-1:0]]);
  for (int unsigned b = 0; b < blocks.size() && b < stop_after; b++) begin
    int unsigned needed;
    needed = headers_seen.exists(blocks[b].addr) ? headers_seen[blocks[b].addr] + 1 : 1;
    while (u_memory.bursts_done_at(blocks[b].addr) < needed) @(posedge clk);
    headers_seen[blocks[b].addr] = needed;
    check_compound_block(b);
    if (exact_samples.size() > 0) check_bit_exact(b);
  end
endtask

// Setup writes to the descriptor table only, or to the registers only
task automatic apply_setup_part(input string path, input bit descriptors);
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
    if ((addr >= 32'(REG_DESCRIPTOR0)) == descriptors) begin
      u_apb.write(APB_ADDR_W'(addr), data);
      writes++;
    end
  end
  $fclose(fd);
  if (descriptors) $display("setup: %0d descriptor writes", writes);
  else $display("setup: %0d register writes", writes);
endtask

// The setup goes in before the timebase starts, so period 0 carries sample 0.
// After a core reset between two runs the descriptors are already in place.
task automatic start_case_traffic(input string dir, input bit registers_only = 1'b0);
  if (registers_only) apply_setup_part({dir, "/setup.txt"}, 1'b0);
  else apply_setup({dir, "/setup.txt"});
  u_afe.start();
  fork
    run_triggers();
    run_timed_writes();
    run_bus_stalls();
  join_none
endtask

// Reset the core and the memory model in the read-add-write of the next line.
// The strobes stop with the reset, so the replayed setup lands before the
// timebase starts again.
task automatic reset_in_read_add_write();
  int unsigned reads_before;
  int unsigned writes_before;
  reads_before = u_memory.read_beats_delivered;
  while (u_memory.read_beats_delivered < reads_before + 8) @(posedge clk);
  writes_before = u_memory.write_beats_accepted;
  while (u_memory.write_beats_accepted < writes_before + 4) @(posedge clk);
  $display("core reset at cycle %0d: %0d partial-sum beats read and %0d written by the line, %0d reads and %0d writes outstanding",
           cycle, u_memory.read_beats_delivered - reads_before,
           u_memory.write_beats_accepted - writes_before, u_memory.reads_outstanding,
           u_memory.writes_outstanding);
  if (u_memory.reads_outstanding == 0 && u_memory.writes_outstanding == 0)
    fail("no read or write outstanding at the reset");
  #(ClkHalfPs / 3) rst_n = 1'b0;
  disable fork;
  trigger <= 1'b0;
  u_afe.running = 1'b0;
  repeat (3) @(posedge pclk);
  u_apb.expect_error(1'b0, REG_ID);
  wait_cycles(12);
  fork
    release_core_reset();
    begin
      @(posedge rst_n);
      first_access_after_reset("rst_n");
    end
  join
  u_apb.expect_read(REG_STATUS, 32'h0);
  u_apb.expect_read(REG_CTRL, 32'h0);
  wait_idle(50);
  u_memory.clear_statistics();
endtask

// Quiesce, then reset the core with the memory model, whose contents stay.
// A trigger may come in the first cycle after the reset, with ENABLE clear.
localparam int unsigned SweepCycles = 512;
longint unsigned reset_release_cycle = 0;

task automatic reset_between_runs();
  u_apb.write(REG_CTRL, 32'h0);
  wait_idle(50);
  #(ClkHalfPs / 3) rst_n = 1'b0;
  trigger <= 1'b0;
  u_afe.running = 1'b0;
  wait_cycles(12);
  @(posedge clk);
  #(ClkHalfPs / 2) rst_n = 1'b1;
  reset_release_cycle = cycle;
  if (reset_trigger_set) begin
    trigger <= 1'b1;
    trigger_index <= FIRING_INDEX_W'(reset_trigger_index);
    @(posedge clk);
    trigger <= 1'b0;
    $display("trigger of descriptor %0d in the first cycle after the core reset",
             reset_trigger_index);
  end
  wait_bridge_ready();
  u_memory.clear_statistics();
endtask

// Trigger of every later angle before the header of the previous angle of
// its slot has its response
function automatic void check_triggers_before_drain();
  for (int unsigned b = 1; b < blocks.size(); b++) begin
    longint unsigned trigger_cycle;
    longint unsigned header_done;
    int unsigned seen;
    trigger_cycle = period_cycle(firing_period[blocks[b].firing]);
    header_done = 0;
    seen = 0;
    foreach (u_memory.writes_done[i]) begin
      if (u_memory.writes_done[i].addr == blocks[b-1].addr) begin
        seen++;
        if (seen == b) header_done = u_memory.writes_done[i].cycle;
      end
    end
    if (header_done <= trigger_cycle)
      fail($sformatf("firing %0d: trigger at cycle %0d after the previous header at %0d",
                     blocks[b].firing, trigger_cycle, header_done));
    $display("firing %0d: triggered %0d cycles before the previous line's header response",
             blocks[b].firing, header_done - trigger_cycle);
  end
endfunction

function automatic void print_rates();
  longint unsigned write_span;
  longint unsigned read_span;
  longint unsigned steps;
  real write_rate;
  real read_rate;
  real step_rate;
  real header_bytes;
  write_span = u_memory.last_write_beat_cycle - u_memory.first_write_beat_cycle + 1;
  read_span = u_memory.last_read_beat_cycle - u_memory.first_read_beat_cycle + 1;
  header_bytes = real'(blocks.size() * AXI_BEAT_BYTES);
  write_rate = (real'(u_memory.write_beats_accepted) * AXI_BEAT_BYTES - header_bytes) /
      (real'(write_span) / CLK_HZ);
  read_rate = real'(u_memory.read_beats_delivered) * AXI_BEAT_BYTES /
      (real'(read_span) / CLK_HZ);
  steps = 0;
  foreach (blocks[b]) steps += 64'(header_word(blocks[b].addr, 3) >> 16);
  step_rate = (real'(u_memory.write_beats_accepted) * AXI_BEAT_BYTES - header_bytes) /
      (real'(steps * CYCLES_PER_PERIOD) / CLK_HZ);
  $display("rates: %0d data bytes written over %0d cycles, %0.1f MB/s", (u_memory.
           write_beats_accepted - blocks.size()) * AXI_BEAT_BYTES, write_span, write_rate / 1.0e6);
  $display("rates: %0d bytes read over %0d cycles, %0.1f MB/s", u_memory.read_beats_delivered *
           AXI_BEAT_BYTES, read_span, read_rate / 1.0e6);
  $display("rates: %0.1f MB/s written per stepping period (%0d steps), %0d writes and %0d reads outstanding at most",
           step_rate / 1.0e6, steps, u_memory.max_writes_outstanding,
           u_memory.max_reads_outstanding);
  $display("rates: at most %0d data beats produced and not yet taken by AXI, at cycle %0d (period %0d)",
           backlog_peak, backlog_peak_cycle, (backlog_peak_cycle - u_afe.period_zero_cycle()) /
           CYCLES_PER_PERIOD);
endfunction

// A compounded model case. +reset_line=N resets the core in the read-add-write
// of line N and then runs the whole case again from its setup. A case with a
// before/ folder runs that case first, then resets the core between the two.
// Each run is forked to keep it a C++ function of its own, as in the test selection.
task automatic run_compound(input string dir);
  int fd;
  fd = $fopen({dir, "/before/expected.txt"}, "r");
  if (fd == 0) begin
    fork run_compound_case(dir, 1'b0); join
    print_lowest_ser();
    return;
  end
  $fclose(fd);
  $display("case %s: run before the core reset", dir);
  fork run_compound_case({dir, "/before"}, 1'b0); join
  load_reset_plan({dir, "/bus.txt"});
  apply_setup_part({dir, "/setup.txt"}, 1'b1);
  reset_between_runs();
  $display("case %s: run after the core reset", dir);
  fork run_compound_case(dir, 1'b1); join
  if (sweep_trigger_set) begin
    longint unsigned edge_index;
    edge_index = period_cycle(sweep_trigger_period) + 4;
    if (edge_index - reset_release_cycle >= SweepCycles)
      fail($sformatf("trigger of period %0d came %0d cycles after the reset, after the sweep",
                     sweep_trigger_period, edge_index - reset_release_cycle));
    $display("trigger of period %0d came %0d cycles after the reset, during the sweep",
             sweep_trigger_period, edge_index - reset_release_cycle);
  end
  print_lowest_ser();
endtask

task automatic run_compound_case(input string dir, input bit registers_only);
  longint unsigned last_period;
  int unsigned drain_periods;
  int unsigned reset_line;
  int unsigned headers_seen[logic [AXI_ADDR_W-1:0]];
  drain_periods = 400;
  reset_line = 0;
  void'($value$plusargs("drain_periods=%d", drain_periods));
  void'($value$plusargs("reset_line=%d", reset_line));

  u_afe.load({dir, "/afe.txt"});
  timeline.delete();
  firing_period.delete();
  truncated_seen = 1'b0;
  load_timeline({dir, "/timeline.txt"});
  load_compound_expected({dir, "/expected.txt"});
  load_bus({dir, "/bus.txt"});
  load_verdicts({dir, "/verdicts.txt"});
  if ($test$plusargs("bit_exact")) load_bit_exact({dir, "/bit_exact.txt"});
  load_doppler({dir, "/doppler.txt"});
  load_wall_regions({dir, "/regions.txt"});
  if (handshake_holds.size() > 0 && verdicts.size() == 0)
    fail("handshake holds without the model's verdicts");
  foreach (timeline[i]) begin
    if (timeline[i].is_trigger && !firing_period.exists(timeline[i].value))
      firing_period[timeline[i].value] = timeline[i].period;
  end
  $display("case %s: %0d timed actions, %0d blocks expected", dir, timeline.size(),
           blocks.size());

  u_memory.clear_statistics();
  if (reset_line > 0) begin
    fork
      begin
        start_case_traffic(dir);
        check_blocks_in_turn(reset_line, headers_seen);
        reset_in_read_add_write();
      end
    join
    headers_seen.delete();
    truncated_seen = 1'b0;
    $display("case %s: run again after the reset", dir);
  end
  if (capture_reset_set) begin
    fork
      begin
        start_case_traffic(dir);
        check_blocks_in_turn(capture_reset_block, headers_seen);
        reset_in_capture(capture_reset_block, capture_reset_beats, capture_reset_trigger);
      end
    join
    headers_seen.delete();
    $display("case %s: run again after the reset", dir);
  end
  start_case_traffic(dir, registers_only);
  pin_header_responses();
  fork
    check_verdicts();
  join_none
  check_blocks_in_turn(blocks.size(), headers_seen);

  last_period = 0;
  foreach (timeline[i]) if (timeline[i].period > last_period) last_period = timeline[i].period;
  wait_until_cycle(period_cycle(last_period + drain_periods));
  foreach (headers_seen[addr]) begin
    if (u_memory.bursts_done_at(addr) != headers_seen[addr])
      fail($sformatf("block %h written %0d times, expected %0d", addr, u_memory.bursts_done_at(
                     addr), headers_seen[addr]));
  end
  if (u_memory.reads_outstanding != 0 || u_memory.writes_outstanding != 0)
    fail("AXI transactions outstanding after the drain");
  check_no_stray_writes();
  if (response_holds.size() > 0) check_aimed_releases();
  check_handshake_holds();
  check_compound_status({dir, "/status.txt"});
  if (exact_samples.size() > 0)
    $display("bit-exact: %0d samples of %0d blocks equal the twin", exact_compared,
             exact_samples.size());
  if (filtered_checked != wall_filters.size())
    fail($sformatf("%0d of %0d filtered blocks checked", filtered_checked, wall_filters.size()));
  if (wall_filters.size() > 0)
    $display("doppler: %0d filtered blocks equal the wall filter of the raw blocks",
             filtered_checked);
  print_wall_regions();
  wait_idle(50);
  if ($test$plusargs("before_drain")) check_triggers_before_drain();
  if ($test$plusargs("rates")) print_rates();
  $display("compound: %0d read bursts (%0d beats, %0d with an error response), %0d write bursts",
           u_memory.read_bursts_accepted, u_memory.read_beats_delivered,
           u_memory.read_error_beats, u_memory.write_bursts_accepted);
endtask
