// Directed tests of tb_top, included inside the module.

// Directed line geometry: capture 16 periods after the trigger and 144 more
// before step 0, which clears the initialization minimum of both builds.
localparam int unsigned DirectedCaptureDelay = 16;
localparam int unsigned DirectedOutputLag = 144;
localparam logic [31:0] DirectedStride = 32'h0004_0000;

logic [31:0] output_base = 32'h1000_0000;
bit output_rf_mode = 1'b0;
int unsigned output_decimation = 0;

// -----------------------------------------------------------------------------
// Programming helpers
// -----------------------------------------------------------------------------

task automatic program_settings(input bit rf_mode, input int unsigned decimation,
                                input logic [31:0] base);
  output_base = base;
  output_rf_mode = rf_mode;
  output_decimation = decimation;
  u_apb.write(REG_OUTPUT_BASE, base);
  u_apb.write(REG_OUTPUT_STRIDE, DirectedStride);
  u_apb.write(REG_OUTPUT_MODE, {20'h0, 4'd2, 2'b00, 2'(decimation), 3'b000, rf_mode});
  u_apb.write(REG_NCO_STEP, 32'h1000_0000);
  u_apb.write(REG_ELEMENT_PITCH, 32'h0);
  u_apb.write(REG_APERTURE_SLOPE, 32'h0000_4000);
  u_apb.write(REG_APERTURE_MIN, 32'h0000_0400);
  for (int i = 0; i < Channels / 32; i++) u_apb.write(REG_DEAD_MASK0 + 16'(4 * i), 32'h0);
  for (int i = 0; i < FILTER_COEFS; i++) u_apb.write(REG_FILTER_COEF0 + 16'(4 * i), 32'h0800);
  for (int i = 0; i < WINDOW_ENTRIES; i++) u_apb.write(REG_WINDOW0 + 16'(4 * i), 32'h4000);
endtask

task automatic write_descriptor(input int unsigned index, input ubf_desc_t desc);
  for (int w = 0; w < DESC_WORDS; w++)
    u_apb.write(descriptor_address(index, w), descriptor_word(desc, w));
endtask

// Descriptor i writes line slot i
task automatic write_plain_descriptor(input int unsigned index, input int unsigned sample_count);
  write_descriptor(index, plain_descriptor(
                   index, 0, sample_count, DirectedCaptureDelay, DirectedOutputLag));
endtask

task automatic enable_with_commit();
  u_apb.write(REG_CTRL, 32'h3);
endtask

function automatic logic [AXI_ADDR_W-1:0] block_address(input int unsigned line_slot);
  return output_base + AXI_ADDR_W'(line_slot) * DirectedStride;
endfunction

function automatic int unsigned directed_beats(input int unsigned sample_count);
  return line_beats(sample_count, output_rf_mode, output_decimation, Beams);
endfunction

// Trigger in slot 4 of the period after next, and return that period
task automatic fire(input int unsigned index, output longint unsigned period);
  period = current_period() + 2;
  trigger_at(period, 4, index);
endtask

task automatic start_samples();
  u_afe.start();
  wait_cycles(4 * CYCLES_PER_PERIOD);
endtask

// -----------------------------------------------------------------------------
// Line checks
// -----------------------------------------------------------------------------

task automatic wait_header(input logic [AXI_ADDR_W-1:0] addr, input int unsigned count,
                           input int unsigned sample_count);
  longint unsigned deadline;
  deadline = cycle + CYCLES_PER_PERIOD * (DirectedCaptureDelay + DirectedOutputLag +
                                          2 * sample_count + 1000);
  while (u_memory.bursts_done_at(
      addr
  ) < count) begin
    @(posedge clk);
    if (cycle > deadline) fail($sformatf("no line header at %h by cycle %0d", addr, cycle));
  end
endtask

// Header of a directed line, with flags compared under flag_mask only
function automatic void check_directed_header(
    input int unsigned firing, input int unsigned line_slot, input int unsigned sample_count,
    input int unsigned valid_beats, input logic [5:0] flags, input logic [5:0] flag_mask);
  block_t block;
  int unsigned full_beats;
  full_beats = directed_beats(sample_count);
  block.firing = firing;
  block.addr = block_address(line_slot);
  block.beats = full_beats;
  block.header[0] = {16'h0, 16'(valid_beats)};
  block.mask[0] = 32'hFFFF_FFFF;
  block.header[1] = {6'h0, 10'(line_slot), 1'b0, 1'b0, 4'h0, 10'(firing)};
  block.mask[1] = 32'h83FF_FFFF;
  block.header[2] = {
    16'(full_beats), 4'(Beams), 1'b0, 2'(output_decimation), output_rf_mode, 2'b00, flags
  };
  block.mask[2] = {16'hFFFF, 4'hF, 1'b0, output_rf_mode ? 2'b00 : 2'b11, 1'b1, 2'b00, flag_mask};
  block.header[3] = {1'b0, 15'(sample_count), 2'b00, 14'h0};
  block.mask[3] = 32'h7FFF_3FFF;
  check_header(block);
endfunction

localparam logic [5:0] AllFlags = 6'b01_1111;

task automatic expect_status(input int unsigned bit_index, input bit value);
  u_apb.expect_read(REG_STATUS, value << bit_index, 1 << bit_index);
endtask

task automatic expect_irq(input bit value, input int unsigned within_cycles);
  repeat (within_cycles) begin
    if (irq === value) return;
    @(posedge clk);
  end
  fail($sformatf("irq_o did not become %0d", value));
endtask

// Poll STATE until IDLE is set
task automatic wait_idle(input int unsigned max_reads);
  logic [31:0] state;
  for (int i = 0; i < max_reads; i++) begin
    u_apb.read(REG_STATE, state);
    if (state[STATE_IDLE]) return;
    wait_cycles(64);
  end
  fail("STATE.IDLE never set");
endtask

function automatic void expect_no_writes_at(input logic [AXI_ADDR_W-1:0] low,
                                            input logic [AXI_ADDR_W-1:0] high);
  foreach (u_memory.writes_done[i]) begin
    if (u_memory.writes_done[i].addr >= low && u_memory.writes_done[i].addr < high)
      fail($sformatf("unexpected write burst at %h", u_memory.writes_done[i].addr));
  end
endfunction

// Run one plain line on a fresh slot and expect a clean, complete block
task automatic run_clean_line(input int unsigned index, input int unsigned sample_count);
  longint unsigned period;
  write_plain_descriptor(index, sample_count);
  fire(index, period);
  wait_header(block_address(index), 1, sample_count);
  check_directed_header(index, index, sample_count, directed_beats(sample_count), 6'h0, AllFlags);
  $display("firing %0d: clean line of %0d beats at %h", index, directed_beats(sample_count),
           block_address(index));
endtask

// -----------------------------------------------------------------------------
// register_map
// -----------------------------------------------------------------------------

typedef struct {
  logic [15:0] addr;
  logic [31:0] mask;
} field_t;

task automatic test_register_map();
  field_t read_write[$];
  logic [15:0] read_only[$];
  logic [15:0] unmapped[$];
  logic [31:0] config_value;
  logic [31:0] data;
  bit slverr;
  bit aborted;

  config_value = {8'h0, 8'(Cfg.lanes), 4'h0, 4'(Beams), 8'(Channels)};

  // Reset values
  u_apb.expect_read(REG_ID, ID_VALUE);
  u_apb.expect_read(REG_CONFIG, config_value, 32'h00FF_0FFF);
  u_apb.expect_read(REG_CTRL, 32'h0);
  u_apb.expect_read(REG_STATUS, 32'h0);
  u_apb.expect_read(REG_IRQ_ENABLE, 32'h0);
  // IDLE is low while the compounding record is swept after the reset
  u_apb.expect_read(REG_STATE, 32'h0, 32'hFFFF_000E);
  for (logic [15:0] a = REG_TRIGGER_OVERRUN_COUNT; a <= REG_READ_ERROR_FIRING; a += 4)
    u_apb.expect_read(a, 32'h0);
  for (logic [15:0] a = REG_OUTPUT_BASE; a < REG_DEAD_MASK0 + 16'(Channels / 8); a += 4)
    u_apb.expect_read(a, 32'h0);
  wait_idle(50);
  for (int i = 0; i < (Channels + 31) / 32; i++)
    u_apb.expect_read(REG_ALIGN_ERROR0 + 16'(4 * i), 32'h0);
  for (int i = 0; i < Channels; i++) u_apb.expect_read(REG_SATURATION_COUNT0 + 16'(4 * i), 32'h0);
  for (int i = 0; i < FILTER_COEFS; i++) u_apb.expect_read(REG_FILTER_COEF0 + 16'(4 * i), 32'h0);
  for (logic [15:0] a = REG_DOPPLER_BASE; a < REG_WINDOW0; a += 4) u_apb.expect_read(a, 32'h0);
  for (int i = 0; i < WINDOW_ENTRIES; i++) u_apb.expect_read(REG_WINDOW0 + 16'(4 * i), 32'h0);
  $display("register_map: reset values match");

  // Read-write fields, reserved bits read as zero
  read_write.push_back('{REG_IRQ_ENABLE, STATUS_ALL});
  read_write.push_back('{REG_OUTPUT_BASE, 32'hFFFF_FFF0});
  read_write.push_back('{REG_OUTPUT_STRIDE, 32'hFFFF_FFF0});
  read_write.push_back('{REG_OUTPUT_MODE, 32'h0000_0F31});
  read_write.push_back('{REG_NCO_STEP, 32'hFFFF_FFFF});
  read_write.push_back('{REG_ELEMENT_PITCH, 32'h3FFF_FFFF});
  read_write.push_back('{REG_APERTURE_SLOPE, 32'h0000_FFFF});
  read_write.push_back('{REG_APERTURE_MIN, 32'h0000_FFFF});
  read_write.push_back('{REG_DC_CONTROL, 32'h0000_000F});
  for (int i = 0; i < Channels / 32; i++) read_write.push_back('{REG_DEAD_MASK0 + 16'(4 * i), '1});
  for (int i = 0; i < FILTER_COEFS; i++)
    read_write.push_back('{REG_FILTER_COEF0 + 16'(4 * i), 32'hFFFF});
  read_write.push_back('{REG_DOPPLER_BASE, 32'hFFFF_F000});
  read_write.push_back('{REG_DOPPLER_TAPS, 32'h0000_0007});
  for (int j = 0; j < 4; j++) read_write.push_back('{REG_DOPPLER_COEF0 + 16'(4 * j), 32'hFFFF});
  for (int i = 0; i < WINDOW_ENTRIES; i++)
    read_write.push_back('{REG_WINDOW0 + 16'(4 * i), 32'hFFFF});
  foreach (read_write[i]) begin
    logic [31:0] pattern;
    pattern = 32'hA5C3_5AF0 ^ 32'(i * 32'h0101_0110);
    u_apb.write(read_write[i].addr, pattern);
    u_apb.expect_read(read_write[i].addr, pattern & read_write[i].mask);
    u_apb.write(read_write[i].addr, ~pattern & 32'hFFFF_FFF0);
    u_apb.expect_read(read_write[i].addr, ~pattern & 32'hFFFF_FFF0 & read_write[i].mask);
  end
  $display("register_map: %0d read-write registers hold their fields", read_write.size());

  // Read-only registers ignore writes and give no error
  read_only = '{
      REG_ID,
      REG_CONFIG,
      REG_STATE,
      REG_LAST_FIRING,
      REG_WRITE_ERROR_ADDR,
      REG_WRITE_ERROR_FIRING,
      REG_READ_ERROR_ADDR,
      REG_READ_ERROR_FIRING
  };
  foreach (read_only[i]) begin
    logic [31:0] previous;
    u_apb.read(read_only[i], previous);
    u_apb.transfer(1'b1, read_only[i], 32'hFFFF_FFFF, data, slverr, aborted);
    if (slverr) fail($sformatf("write to read-only %h gave PSLVERR", read_only[i]));
    u_apb.expect_read(read_only[i], previous, read_only[i] == REG_STATE ? 32'hFFFF_FFF9 : '1);
  end

  // Byte strobes apply, and address bits 1:0 are ignored
  u_apb.write(REG_NCO_STEP, 32'h1122_3344);
  u_apb.write(REG_NCO_STEP, 32'hAABB_CCDD, 4'b0000);
  u_apb.expect_read(REG_NCO_STEP, 32'h1122_3344);
  u_apb.write(REG_NCO_STEP, 32'hAABB_CCDD, 4'b0101);
  u_apb.expect_read(REG_NCO_STEP, 32'h11BB_33DD);
  u_apb.write(REG_NCO_STEP + 16'h3, 32'h5566_7788);
  u_apb.expect_read(REG_NCO_STEP + 16'h2, 32'h5566_7788);
  u_apb.write(descriptor_address(9, 2), 32'h0102_0304);
  u_apb.write(descriptor_address(9, 2), 32'hF0E0_D0C0, 4'b1010);
  u_apb.expect_read(descriptor_address(9, 2), 32'hF002_D004);

  // SHADOW_COMMIT stays pending with no trigger
  u_apb.write(REG_CTRL, 32'h2);
  u_apb.expect_read(REG_CTRL, 32'h2);
  u_apb.expect_read(REG_STATE, 32'h8, 32'h8);
  u_apb.write(REG_CTRL, 32'h1);
  u_apb.expect_read(REG_CTRL, 32'h3);
  u_apb.write(REG_CTRL, 32'h0);
  u_apb.expect_read(REG_CTRL, 32'h2);

  // A trigger while disabled sets a W1C status bit and a clear-on-write counter
  u_apb.expect_read(REG_STATE, 32'h0, 32'h4);
  start_samples();
  u_apb.expect_read(REG_STATE, 32'h4, 32'h4);
  trigger_at(current_period() + 2, 4, 5);
  wait_cycles(4 * CYCLES_PER_PERIOD);
  u_apb.expect_read(REG_TRIGGER_DISABLED_COUNT, 32'h1);
  expect_status(ST_TRIGGER_DISABLED, 1'b1);
  u_apb.write(REG_STATUS, ~(32'h1 << ST_TRIGGER_DISABLED));
  expect_status(ST_TRIGGER_DISABLED, 1'b1);
  u_apb.write(REG_STATUS, 32'h1 << ST_TRIGGER_DISABLED);
  expect_status(ST_TRIGGER_DISABLED, 1'b0);
  u_apb.write(REG_TRIGGER_DISABLED_COUNT, 32'h0000_1234);
  u_apb.expect_read(REG_TRIGGER_DISABLED_COUNT, 32'h0);
  for (int i = 0; i < Channels; i++) begin
    u_apb.transfer(1'b1, REG_SATURATION_COUNT0 + 16'(4 * i), 32'h1, data, slverr, aborted);
    if (slverr) fail($sformatf("write to SATURATION_COUNT%0d gave PSLVERR", i));
  end
  $display("register_map: read-only, W1C and clear-on-write registers behave");

  // Descriptor layout of the Interface specification, worked by hand
  begin
    ubf_desc_t desc;
    logic [31:0] expected[DESC_WORDS];
    desc = '0;
    desc.tx_offset_low = 32'h2345_6789;
    desc.tx_offset_high = 1'b1;
    desc.tx_slope_low = 32'h8765_4321;
    desc.tx_slope_high = 2'b10;
    desc.tx_beam_offset = TX_DT0_W'(29'h1FFF_FFFD);
    desc.beam_origin = POS_W'(20'hF_FF00);
    desc.line_slot = LINE_SLOT_W'(10'h155);
    desc.accumulate = 1'b1;
    desc.beam_spacing = POS_W'(20'h0_1234);
    desc.range_step = RANGE_STEP_W'(9'h180);
    desc.start_depth = DEPTH_W'(14'h2ABC);
    desc.sin_theta = SIN_W'(14'h3000);
    desc.angle = ANGLE_W'(4'hA);
    desc.capture_delay = WAIT_W'(16'h1111);
    desc.output_lag = WAIT_W'(16'h2222);
    desc.sample_count = COUNT_W'(15'h7FFF);
    desc.step_rate = RATE_W'(16'h8000);
    expected = '{
        32'h2345_6789,
        32'h8765_4321,
        32'hBFFF_FFFD,
        32'h555F_FF00,
        32'h1800_1234,
        32'hAC00_2ABC,
        32'h2222_1111,
        32'h8000_7FFF
    };
    for (int w = 0; w < DESC_WORDS; w++)
    if (descriptor_word(desc, w) != expected[w])
      fail($sformatf(
           "descriptor word %0d packs as %h, expected %h", w, descriptor_word(desc, w), expected[w]
           ));
    if (desc_tx_offset(desc) != 33'h1_2345_6789 || desc_tx_slope(desc) != 34'h2_8765_4321)
      fail("split transmit fields do not join");
  end

  // Descriptor table, first and last entry
  for (int unsigned index = 0; index < Cfg.descriptors; index += Cfg.descriptors - 1) begin
    ubf_desc_t desc;
    desc = plain_descriptor(index % 1024, 3 * index, 100 + index, 20 + index, 150);
    desc.beam_origin = POS_W'(32'hF_1234 + index);
    desc.tx_offset_low = 32'hDEAD_0000 + index;
    desc.tx_offset_high = 1'b1;
    desc.tx_slope_low = 32'h8765_4321 ^ index;
    desc.tx_slope_high = 2'b10;
    desc.tx_beam_offset = TX_DT0_W'(32'h1ABC_DEF0 + index);
    desc.sin_theta = SIN_W'(14'h2ABC);
    desc.angle = ANGLE_W'(index);
    desc.frame_end = 1'b1;
    write_descriptor(index, desc);
    for (int w = 0; w < DESC_WORDS; w++)
    u_apb.expect_read(descriptor_address(index, w), descriptor_word(desc, w));
  end

  // Holes in the map and storage beyond the build
  unmapped = '{
      16'h070,
      16'h074,
      16'h078,
      16'h07C,
      16'h0A0,
      16'h0BC,
      16'h0D0,
      16'h0DC,
      16'h400,
      16'h1000,
      16'h7FFC
  };
  if (Channels <= 64) begin
    unmapped.push_back(16'h068);
    unmapped.push_back(16'h06C);
    unmapped.push_back(16'h0C8);
    unmapped.push_back(16'h0CC);
    unmapped.push_back(REG_SATURATION_COUNT0 + 16'(4 * Channels));
    unmapped.push_back(16'h3FC);
  end
  foreach (unmapped[i]) begin
    u_apb.expect_error(1'b0, unmapped[i]);
    u_apb.expect_error(1'b1, unmapped[i]);
  end
  u_apb.expect_read(REG_ID, ID_VALUE);
  $display("register_map: %0d unmapped addresses give PSLVERR", unmapped.size());
endtask

// -----------------------------------------------------------------------------
// trigger_overrun
// -----------------------------------------------------------------------------

task automatic test_trigger_overrun();
  longint unsigned period;
  int unsigned sample_count;
  sample_count = 128;
  start_samples();
  program_settings(1'b0, 0, 32'h1000_0000);
  write_plain_descriptor(0, sample_count);
  write_plain_descriptor(1, sample_count);
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << ST_TRIGGER_OVERRUN);
  enable_with_commit();

  // Second trigger while steps of the first remain
  fire(0, period);
  trigger_at(period + DirectedCaptureDelay + DirectedOutputLag + sample_count / 2, 4, 1);
  expect_irq(1'b1, 8 * CYCLES_PER_PERIOD);
  u_apb.expect_read(REG_TRIGGER_OVERRUN_COUNT, 32'h1);
  expect_status(ST_TRIGGER_OVERRUN, 1'b1);

  wait_header(block_address(0), 1, sample_count);
  check_directed_header(0, 0, sample_count, directed_beats(sample_count), 6'h0, AllFlags);
  wait_cycles(200 * CYCLES_PER_PERIOD);
  expect_no_writes_at(block_address(1), block_address(2));
  u_apb.expect_read(REG_LAST_FIRING, 32'h0, 32'h3FF);

  // Clear the status, then the same firing is accepted
  u_apb.write(REG_STATUS, 32'h1 << ST_TRIGGER_OVERRUN);
  expect_irq(1'b0, 8 * CYCLES_PER_PERIOD);
  expect_status(ST_TRIGGER_OVERRUN, 1'b0);
  fire(1, period);
  wait_header(block_address(1), 1, sample_count);
  check_directed_header(1, 1, sample_count, directed_beats(sample_count), 6'h0, AllFlags);
  u_apb.expect_read(REG_TRIGGER_OVERRUN_COUNT, 32'h1);
  u_apb.expect_read(REG_LAST_FIRING, 32'h1, 32'h3FF);
endtask

// -----------------------------------------------------------------------------
// axi_write_error
// -----------------------------------------------------------------------------

// Start address of the first burst that had an error response
function automatic logic [AXI_ADDR_W-1:0] failed_burst(input logic [AXI_ADDR_W-1:0] low,
                                                       input logic [AXI_ADDR_W-1:0] high);
  foreach (u_memory.writes_done[i]) begin
    if (u_memory.writes_done[i].resp != AXI_RESP_OKAY && u_memory.writes_done[i].addr >= low &&
        u_memory.writes_done[i].addr < high)
      return u_memory.writes_done[i].addr;
  end
  fail($sformatf("no error response was given between %h and %h", low, high));
  return '0;
endfunction

task automatic check_write_error_line(input int unsigned index, input int unsigned sample_count,
                                      input logic [1:0] resp, input int unsigned error_beat);
  longint unsigned period;
  logic [AXI_ADDR_W-1:0] error_addr;
  logic [AXI_ADDR_W-1:0] burst_addr;
  error_addr = block_address(index) + AXI_ADDR_W'(error_beat * AXI_BEAT_BYTES);
  u_memory.add_error(error_addr, error_addr + AXI_BEAT_BYTES - 1, resp);
  write_plain_descriptor(index, sample_count);
  fire(index, period);
  wait_header(block_address(index), 1, sample_count);
  check_directed_header(index, index, sample_count, directed_beats(sample_count),
                        6'h1 << HF_WRITE_ERROR, AllFlags);
  burst_addr = failed_burst(block_address(index), block_address(index + 1));
  expect_irq(1'b1, 8 * CYCLES_PER_PERIOD);
  expect_status(ST_WRITE_ERROR, 1'b1);
  u_apb.expect_read(REG_WRITE_ERROR_ADDR, burst_addr);
  u_apb.expect_read(REG_WRITE_ERROR_FIRING, index, 32'h3FF);
  $display("firing %0d: response %0d on the burst at %h is in the header and registers", index,
           resp, burst_addr);
  u_apb.write(REG_STATUS, 32'h1 << ST_WRITE_ERROR);
  expect_irq(1'b0, 8 * CYCLES_PER_PERIOD);
endtask

task automatic test_axi_write_error();
  int unsigned sample_count;
  sample_count = 128;
  start_samples();
  program_settings(1'b0, 0, 32'h2000_0000);
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << ST_WRITE_ERROR);
  enable_with_commit();

  check_write_error_line(0, sample_count, AXI_RESP_SLVERR, 40);
  check_write_error_line(1, sample_count, AXI_RESP_DECERR, directed_beats(sample_count));
  run_clean_line(2, sample_count);
  expect_status(ST_WRITE_ERROR, 1'b0);
endtask

// -----------------------------------------------------------------------------
// fifo_overflow
// -----------------------------------------------------------------------------

// Stall the subordinate from the line's first accepted data beat
task automatic stall_at_first_beat(input int unsigned cycles);
  int unsigned beats_before;
  beats_before = u_memory.write_beats_accepted;
  while (u_memory.write_beats_accepted == beats_before) @(posedge clk);
  u_memory.stall(cycles);
endtask

task automatic test_fifo_overflow();
  longint unsigned period;
  int unsigned long_count;
  int unsigned full_beats;
  int unsigned valid_beats;
  logic [31:0] word0;
  logic [31:0] count;
  start_samples();
  program_settings(1'b0, 0, 32'h3000_0000);
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << ST_OVERFLOW);
  enable_with_commit();

  // The FIFO absorbs a 2,048-cycle stall
  write_plain_descriptor(0, 512);
  fire(0, period);
  stall_at_first_beat(2048);
  wait_header(block_address(0), 1, 512);
  check_directed_header(0, 0, 512, directed_beats(512), 6'h0, AllFlags);
  expect_status(ST_OVERFLOW, 1'b0);
  $display("firing 0: 2048-cycle stall absorbed");

  // A stall far longer than the FIFO overflows and drops the rest of the line
  long_count = 2048;
  full_beats = directed_beats(long_count);
  write_plain_descriptor(1, long_count);
  fire(1, period);
  stall_at_first_beat(16000);
  wait_header(block_address(1), 1, long_count);
  word0 = header_word(block_address(1), 0);
  valid_beats = word0[15:0];
  if (valid_beats == 0 || valid_beats >= full_beats)
    fail($sformatf("overflowed line reports %0d valid beats of %0d", valid_beats, full_beats));
  check_directed_header(1, 1, long_count, valid_beats, 6'h1 << HF_OVERFLOW, AllFlags);
  for (int unsigned beat = 1; beat <= full_beats; beat++) begin
    bit expected;
    expected = beat <= valid_beats;
    if (u_memory.written(block_address(1) + AXI_ADDR_W'(beat * AXI_BEAT_BYTES)) != expected)
      fail($sformatf(
           "data beat %0d %s written, header gives %0d valid",
           beat,
           expected ? "not" : "was",
           valid_beats
           ));
  end
  expect_irq(1'b1, 8 * CYCLES_PER_PERIOD);
  expect_status(ST_OVERFLOW, 1'b1);
  u_apb.read(REG_OVERFLOW_COUNT, count);
  if (count != 1) fail($sformatf("OVERFLOW_COUNT is %0d after one overflowed line", count));
  $display("firing 1: overflow after %0d of %0d beats, OVERFLOW_COUNT %0d", valid_beats,
           full_beats, count);

  // The next line is whole
  u_apb.write(REG_STATUS, 32'h1 << ST_OVERFLOW);
  expect_irq(1'b0, 8 * CYCLES_PER_PERIOD);
  run_clean_line(2, 256);
  expect_status(ST_OVERFLOW, 1'b0);
endtask

// -----------------------------------------------------------------------------
// throughput
// -----------------------------------------------------------------------------

task automatic measure_lines(input string label, input bit rf_mode, input int unsigned first_index,
                             input int unsigned sample_count);
  longint unsigned period;
  longint unsigned span;
  real bytes;
  real rate;
  program_settings(rf_mode, 0, 32'h4000_0000 + (rf_mode ? 32'h0100_0000 : 32'h0));
  write_plain_descriptor(first_index, sample_count);
  write_plain_descriptor(first_index + 1, sample_count);
  enable_with_commit();
  u_memory.clear_statistics();

  // Second trigger in the period after the first line's last step
  fire(first_index, period);
  fork
    trigger_at(period + DirectedCaptureDelay + DirectedOutputLag + sample_count + 1, 4,
               first_index + 1);
    begin
      while (u_memory.write_beats_accepted < directed_beats(sample_count)) @(posedge clk);
      span = u_memory.last_write_beat_cycle - u_memory.first_write_beat_cycle + 1;
    end
  join
  for (int i = 0; i < 2; i++) begin
    wait_header(block_address(first_index + i), 1, 2 * sample_count);
    check_directed_header(first_index + i, first_index + i, sample_count, directed_beats(
                          sample_count), 6'h0, AllFlags);
  end

  // Rate of the first line's data beats, from its first beat to its last
  bytes = real'(directed_beats(sample_count)) * AXI_BEAT_BYTES;
  rate  = bytes / (real'(span) / CLK_HZ);
  $display(
      "throughput %s: %0d bytes in %0d cycles, %0.1f MB/s written, %0d write bursts outstanding at most",
      label, longint'(bytes), span, rate / 1.0e6, u_memory.max_writes_outstanding);
endtask

task automatic test_throughput();
  u_memory.write_latency = 1200;
  u_memory.read_latency  = 1200;
  start_samples();
  u_apb.write(REG_IRQ_ENABLE, 32'h1 << ST_OVERFLOW);
  measure_lines("RF", 1'b1, 0, 1024);
  measure_lines("IQ decimation 1", 1'b0, 2, 1024);
  u_apb.expect_read(REG_OVERFLOW_COUNT, 32'h0);
  u_apb.expect_read(REG_TRIGGER_OVERRUN_COUNT, 32'h0);
  expect_status(ST_OVERFLOW, 1'b0);
  if (irq !== 1'b0) fail("overflow interrupt raised");
endtask
