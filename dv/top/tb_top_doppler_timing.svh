// Doppler timing tests of tb_top, included inside the module after the Doppler checks.

// rates.txt: "WINDOW <first period> <last period>", the stretch in which every line that
// steps has a filtered block
bit rate_window_set = 1'b0;
longint unsigned rate_first_period = 0;
longint unsigned rate_last_period = 0;
int unsigned window_data_beats = 0;
int unsigned window_header_beats = 0;
int unsigned window_read_beats = 0;

// W may lead its AW, so each W beat keeps whether it fell in the window until its burst is known
bit rate_w_inside[$];
int unsigned rate_aw_beats[$];
bit rate_aw_header[$];

function automatic bit in_rate_window();
  return rate_window_set && u_afe.running && cycle >= period_cycle(rate_first_period) &&
      cycle < period_cycle(rate_last_period + 1);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    rate_w_inside.delete();
    rate_aw_beats.delete();
    rate_aw_header.delete();
  end else if (rate_window_set) begin
    if (axi_req.aw_valid && axi_resp.aw_ready) begin
      rate_aw_beats.push_back(int'(axi_req.aw.len) + 1);
      rate_aw_header.push_back(axi_req.aw.len == 0 && is_block_address(axi_req.aw.addr));
    end
    if (axi_req.w_valid && axi_resp.w_ready) rate_w_inside.push_back(in_rate_window());
    if (axi_resp.r_valid && axi_req.r_ready && in_rate_window()) window_read_beats++;

    // Sort the W beats by burst
    while (rate_aw_beats.size() > 0 && rate_w_inside.size() >= rate_aw_beats[0]) begin
      repeat (rate_aw_beats[0]) begin
        if (rate_w_inside.pop_front()) begin
          if (rate_aw_header[0]) window_header_beats++;
          else window_data_beats++;
        end
      end
      void'(rate_aw_beats.pop_front());
      void'(rate_aw_header.pop_front());
    end
  end
end

function automatic void load_rate_window(input string path);
  int fd;
  string token;
  rate_window_set = 1'b0;
  window_data_beats = 0;
  window_header_beats = 0;
  window_read_beats = 0;
  fd = $fopen(path, "r");
  if (fd == 0) return;
  if ($fscanf(fd, "%s %d %d", token, rate_first_period, rate_last_period) != 3 ||
      token != "WINDOW" || rate_last_period <= rate_first_period)
    fail($sformatf("%s: bad WINDOW line", path));
  $fclose(fd);
  rate_window_set = 1'b1;
endfunction

// The rates over the window, and the same bytes over the periods in which the filtered
// members step, all of which lie in the window
function automatic void print_doppler_rates();
  longint unsigned window_cycles;
  longint unsigned steps;
  real seconds;
  real stepping;
  real written;
  real read;
  if (!rate_window_set) return;
  window_cycles = period_cycle(rate_last_period + 1) - period_cycle(rate_first_period);
  steps = 0;
  foreach (wall_filters[b]) steps += header_word(blocks[wall_filters[b].raw].addr, 3) >> 16;
  if (steps == 0 || steps > rate_last_period - rate_first_period + 1)
    fail($sformatf("%0d steps of filtered members in a window of %0d periods", steps,
                   rate_last_period - rate_first_period + 1));
  seconds = real'(window_cycles) / CLK_HZ;
  stepping = real'(steps * CYCLES_PER_PERIOD) / CLK_HZ;
  written = real'(window_data_beats) * AXI_BEAT_BYTES;
  read = real'(window_read_beats) * AXI_BEAT_BYTES;
  $display("rates: window of periods %0d to %0d (%0d cycles), lines with a filtered block step in %0d of its periods",
           rate_first_period, rate_last_period, window_cycles, steps);
  $display("rates: %0d data beats written in the window (%0d headers besides), %0.1f MB/s, %0.1f MB/s per stepping period (target 600 MB/s)",
           window_data_beats, window_header_beats, written / seconds / 1.0e6,
           written / stepping / 1.0e6);
  $display("rates: %0d beats read in the window, %0.1f MB/s, %0.1f MB/s per stepping period (target 900 MB/s at T = 4)",
           window_read_beats, read / seconds / 1.0e6, read / stepping / 1.0e6);
  $display("rates: %0d writes and %0d reads outstanding at most", u_memory.max_writes_outstanding,
           u_memory.max_reads_outstanding);
endfunction

// reset.txt: "RESET_AFTER_BLOCKS <blocks> <index>". The run in before/ is reset once that
// many of its blocks have landed, in the history read and writes of the next member, and
// descriptor <index> is triggered in the first cycle after the reset.
task automatic reset_in_member(input int unsigned index);
  int unsigned reads_before;
  int unsigned writes_before;
  reads_before  = u_memory.read_beats_delivered;
  writes_before = u_memory.write_beats_accepted;
  while (u_memory.read_beats_delivered < reads_before + 8) @(posedge clk);
  while (u_memory.write_beats_accepted < writes_before + 4) @(posedge clk);
  $display("core reset at cycle %0d: %0d history beats read and %0d beats written since the last header, %0d reads and %0d writes outstanding",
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
      trigger <= 1'b1;
      trigger_index <= FIRING_INDEX_W'(index);
      @(posedge clk);
      trigger <= 1'b0;
      $display("trigger of descriptor %0d in the first cycle after the core reset", index);
    end
    begin
      @(posedge rst_n);
      first_access_after_reset("rst_n");
    end
  join
  wait_bridge_ready();
  u_apb.expect_read(REG_STATUS, 32'h1 << ST_TRIGGER_DISABLED);
  u_apb.expect_read(REG_TRIGGER_DISABLED_COUNT, 32'h1);
  u_apb.expect_read(REG_CTRL, 32'h0);
  wait_idle(50);
  u_memory.clear_statistics();
endtask

task automatic run_reset_before(input string dir, input int unsigned count,
                                input int unsigned index);
  int unsigned headers_seen[logic [AXI_ADDR_W-1:0]];
  u_afe.load({dir, "/afe.txt"});
  timeline.delete();
  firing_period.delete();
  truncated_seen = 1'b0;
  load_timeline({dir, "/timeline.txt"});
  load_compound_expected({dir, "/expected.txt"});
  load_bus({dir, "/bus.txt"});
  load_verdicts({dir, "/verdicts.txt"});
  load_doppler({dir, "/doppler.txt"});
  if (count == 0 || count >= blocks.size())
    fail($sformatf("reset after %0d of %0d blocks", count, blocks.size()));
  $display("case %s: %0d blocks expected before the core reset", dir, count);
  u_memory.clear_statistics();
  fork
    begin
      start_case_traffic(dir);
      check_blocks_in_turn(count, headers_seen);
      reset_in_member(index);
    end
  join
endtask

// A Doppler case with its rates, or across a core reset in mid-ensemble
task automatic run_doppler_timing(input string dir);
  int fd;
  string token;
  int unsigned count;
  int unsigned index;
  fd = $fopen({dir, "/reset.txt"}, "r");
  if (fd == 0) begin
    load_rate_window({dir, "/rates.txt"});
    fork run_compound_case(dir, 1'b0); join
    print_doppler_rates();
  end else begin
    if ($fscanf(fd, "%s %d %d", token, count, index) != 3 || token != "RESET_AFTER_BLOCKS")
      fail($sformatf("%s/reset.txt: bad line", dir));
    $fclose(fd);
    fork run_reset_before({dir, "/before"}, count, index); join
    $display("case %s: run after the core reset", dir);
    fork run_compound_case(dir, 1'b1); join
  end
  print_lowest_ser();
endtask
