// Proof harness: a valid tap read returns samples that are in the ring.
module ubf_formal_sample_buffer
  import ubf_pkg::*;
#(
    // Compare the tap data against one watched sample as well as the window
    parameter bit CheckData = 1'b1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // Frame source
    input logic [        SLOT_W-1:0]               frame_phase_i,
    input logic                                    frame_go_i,
    input logic [SAMPLE_INDEX_W-1:0]               first_index_i,
    input logic [               1:0][SAMPLE_W-1:0] frame_sample_i,
    // Reads in the active slots
    input logic                                    read_go_i,
    input logic [SAMPLE_INDEX_W-1:0]               read_index_i,
    // Watched sample, chosen while in reset
    input logic                                    watch_channel_i,
    input logic [SAMPLE_INDEX_W-1:0]               watch_index_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned RingDepth = Cfg.ring_depth;
  localparam int unsigned RingW = $clog2(RingDepth);
  localparam int unsigned CountW = RingW + 1;
  localparam int unsigned Banks = 2;

  typedef logic [SLOTS-1:0] slot_flags_t;
  typedef logic [SLOTS-1:0][0:0] slot_channels_t;

  function automatic slot_flags_t active_table();
    slot_flags_t table_value;
    for (int slot = 0; slot < SLOTS; slot++) table_value[slot] = slot_active(Cfg, slot);
    return table_value;
  endfunction

  function automatic slot_channels_t channel_table();
    slot_channels_t table_value;
    for (int slot = 0; slot < SLOTS; slot++) begin
      table_value[slot] = 1'(slot_channel(Cfg, 0, slot));
    end
    return table_value;
  endfunction

  localparam slot_flags_t ActiveOfSlot = active_table();
  localparam slot_channels_t ChannelOfSlot = channel_table();

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Choices held from the last reset on
  logic [SLOT_W-1:0] frame_phase_q;
  logic watch_channel_q;
  logic [SAMPLE_INDEX_W-1:0] watch_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_phase_q   <= frame_phase_i;
      watch_channel_q <= watch_channel_i;
      watch_index_q   <= watch_index_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Frames come at one fixed slot of the period, possibly with gaps, and with
  // consecutive indices. Reads follow the slot map: slot s reads channel
  // s / beams in the active slots only, at any index.
  logic [SLOT_W-1:0] slot_q;
  logic frame_seen_q;
  logic [SAMPLE_INDEX_W-1:0] newest_q;
  logic [ChannelsPerLane-1:0][SAMPLE_W-1:0] newest_sample_q;

  logic frame_valid;
  logic [SAMPLE_INDEX_W-1:0] frame_index;
  logic read_valid;
  logic read_channel;

  assign frame_valid  = frame_go_i && slot_q == frame_phase_q;
  assign frame_index  = frame_seen_q ? newest_q + 1'b1 : first_index_i;
  assign read_valid   = read_go_i && ActiveOfSlot[slot_q];
  assign read_channel = ChannelOfSlot[slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      frame_seen_q <= 1'b0;
      newest_q <= '0;
      newest_sample_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
      if (frame_valid) begin
        frame_seen_q <= 1'b1;
        newest_q <= frame_index;
        newest_sample_q <= frame_sample_i;
      end
    end
  end

  logic taps_valid;
  logic [3:0][SAMPLE_W-1:0] taps;

  // The buffer reads its frame input until the next frame, so the harness holds it
  logic [ChannelsPerLane-1:0][SAMPLE_W-1:0] frame_sample;
  assign frame_sample = frame_valid ? frame_sample_i : newest_sample_q;

  ubf_sample_buffer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_valid_i (frame_valid),
      .frame_index_i (frame_index),
      .frame_sample_i(frame_sample),
      .read_valid_i  (read_valid),
      .read_channel_i(read_channel),
      .read_index_i  (read_index_i),
      .taps_valid_o  (taps_valid),
      .taps_o        (taps)
  );

  // ---------------------------------------------------------------------------
  // Ring contents seen at the RAM write ports
  // ---------------------------------------------------------------------------

  // The bank address is {channel, row}, and the mask selects the field.
  localparam int unsigned BankAddrW = $clog2(ChannelsPerLane * RingDepth / 8);
  localparam int unsigned WordW = 4 * SAMPLE_W;

  logic [Banks-1:0] bank_we;
  logic [Banks-1:0][BankAddrW-1:0] bank_waddr;
  logic [Banks-1:0][WordW-1:0] bank_wdata;
  logic [Banks-1:0][WordW-1:0] bank_wmask;
  logic [Banks-1:0] bank_re;
  logic [Banks-1:0][BankAddrW-1:0] bank_raddr;
  logic [Banks-1:0][WordW-1:0] bank_rdata;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    assign bank_we[bank] = u_dut.g_bank[bank].u_ram.we_i;
    assign bank_waddr[bank] = u_dut.g_bank[bank].u_ram.waddr_i;
    assign bank_wdata[bank] = u_dut.g_bank[bank].u_ram.wdata_i;
    assign bank_wmask[bank] = u_dut.g_bank[bank].u_ram.wmask_i;
    assign bank_re[bank] = u_dut.g_bank[bank].u_ram.re_i;
    assign bank_raddr[bank] = u_dut.g_bank[bank].u_ram.raddr_i;
    assign bank_rdata[bank] = u_dut.g_bank[bank].u_ram.rdata_o;
  end

  logic write_seen;
  logic write_channel;
  logic write_bank;
  logic [BankAddrW-1:0] write_address;
  logic [WordW-1:0] write_data;
  logic [WordW-1:0] write_mask;

  always_comb begin
    write_seen = |bank_we;
    write_bank = bank_we[1];
    write_address = bank_waddr[write_bank];
    write_data = bank_wdata[write_bank];
    write_mask = bank_wmask[write_bank];
    write_channel = write_address[BankAddrW-1];
  end

  // Newest frame written and number of frames written, per channel
  logic [ChannelsPerLane-1:0][SAMPLE_INDEX_W-1:0] written_index_q;
  logic [ChannelsPerLane-1:0][CountW-1:0] written_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_index_q <= '0;
      written_count_q <= '0;
    end else if (write_seen) begin
      written_index_q[write_channel] <= newest_q;
      if (written_count_q[write_channel] != CountW'(RingDepth)) begin
        written_count_q[write_channel] <= written_count_q[write_channel] + 1'b1;
      end
    end
  end

  // Every write stores the newest frame of its channel once, at the ring
  // position of that frame, in one bank only.
  logic [WordW-1:0] expected_mask;
  logic write_in_place;

  assign expected_mask = WordW'({SAMPLE_W{1'b1}}) << (SAMPLE_W * 32'(newest_q[1:0]));
  assign write_in_place = frame_seen_q && bank_we != '1 &&
      (written_count_q[write_channel] == '0 ||
       written_index_q[write_channel] == newest_q - 1'b1) &&
      write_bank == newest_q[2] &&
      write_address[BankAddrW-2:0] == newest_q[RingW-1:3] &&
      write_mask == expected_mask &&
      (write_data & expected_mask) ==
      ({4{newest_sample_q[write_channel]}} & expected_mask);

  // ---------------------------------------------------------------------------
  // Watched sample
  // ---------------------------------------------------------------------------

  logic watch_seen_q;
  logic [SAMPLE_W-1:0] watch_sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_seen_q   <= 1'b0;
      watch_sample_q <= '0;
    end else if (frame_valid && frame_index == watch_index_q) begin
      watch_seen_q   <= 1'b1;
      watch_sample_q <= frame_sample_i[watch_channel_q];
    end
  end

  // The watched frame is in the ring while it is among the frames written to
  // its channel and not yet overwritten. Its field in the RAM must then hold
  // the watched sample, which lets induction reach from the write to the read.
  logic [RingW-1:0] watch_position;
  logic [BankAddrW-1:0] watch_address;
  logic [Banks-1:0][WordW-1:0] watch_words;
  logic [SAMPLE_W-1:0] watch_field;
  logic [SAMPLE_INDEX_W-1:0] watch_age;
  logic watch_in_ring;

  assign watch_position = RingW'(watch_index_q);
  assign watch_address  = {watch_channel_q, watch_position[RingW-1:3]};

  for (genvar bank = 0; bank < Banks; bank++) begin : g_watch_word
    assign watch_words[bank] = u_dut.g_bank[bank].u_ram.g_behavioural.mem[watch_address];
  end

  assign watch_field = watch_words[watch_position[2]][SAMPLE_W*32'(watch_position[1:0])+:SAMPLE_W];
  assign watch_age = written_index_q[watch_channel_q] - watch_index_q;
  assign watch_in_ring = 32'(watch_age) < 32'(written_count_q[watch_channel_q]);

  // ---------------------------------------------------------------------------
  // Read pipeline, two cycles like the taps
  // ---------------------------------------------------------------------------

  // Taps q - 1 .. q + 2 are in the ring when q + 2 is not newer than the newest
  // frame written to the channel and q - 1 is among the frames written since
  // reset and not yet overwritten.
  logic [SAMPLE_INDEX_W-1:0] age;
  logic [SAMPLE_INDEX_W-1:0] watch_offset;
  logic in_ring;
  logic watch_hit;

  assign age = written_index_q[read_channel] - read_index_i;
  assign in_ring = age >= SAMPLE_INDEX_W'(2) && 32'(age) + 2 <= 32'(written_count_q[read_channel]);
  assign watch_offset = watch_index_q - (read_index_i - 1'b1);
  assign watch_hit = read_channel == watch_channel_q && watch_offset < SAMPLE_INDEX_W'(4);

  // Word w0 of tap q - 1 and word w0 + 1 of the ring, one in each bank
  logic [RingW-1:0] first_position;
  logic [RingW-3:0] first_word;
  logic [RingW-3:0] second_word;
  logic [Banks-1:0][BankAddrW-1:0] expected_raddr;

  assign first_position = RingW'(read_index_i - 1'b1);
  assign first_word = first_position[RingW-1:2];
  assign second_word = first_word + 1'b1;

  always_comb begin
    if (first_word[0]) begin
      expected_raddr[0] = {read_channel, second_word[RingW-3:1]};
      expected_raddr[1] = {read_channel, first_word[RingW-3:1]};
    end else begin
      expected_raddr[0] = {read_channel, first_word[RingW-3:1]};
      expected_raddr[1] = {read_channel, second_word[RingW-3:1]};
    end
  end

  typedef struct packed {
    logic                valid;
    logic                in_ring;
    logic [RingW-1:0]    first_position;
    logic                watch_hit;
    logic                watch_seen;
    logic [1:0]          watch_tap;
    logic [SAMPLE_W-1:0] watch_sample;
  } read_record_t;

  read_record_t [1:0] read_q;
  read_record_t read_now;

  always_comb begin
    read_now.valid = read_valid;
    read_now.in_ring = in_ring;
    read_now.first_position = first_position;
    read_now.watch_hit = watch_hit;
    read_now.watch_seen = watch_seen_q;
    read_now.watch_tap = watch_offset[1:0];
    read_now.watch_sample = watch_sample_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_q <= '0;
    else read_q <= {read_q[0], read_now};
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [Banks-1:0] ram_collision;
  logic data_ok;
  logic read_addressed;
  logic [Banks-1:0][WordW-1:0] bank_rdata_q;
  logic [3:0][SAMPLE_W-1:0] expected_taps;

  assign read_addressed = bank_re == {Banks{read_valid}} &&
      (!read_valid || bank_raddr == expected_raddr);

  // The RAM words of a read come out one cycle later, and the taps one more.
  always_ff @(posedge clk) bank_rdata_q <= bank_rdata;

  always_comb begin
    for (int tap = 0; tap < 4; tap++) begin
      logic [RingW-1:0] position;
      position = read_q[1].first_position + RingW'(tap);
      expected_taps[tap] = bank_rdata_q[position[2]][SAMPLE_W*32'(position[1:0])+:SAMPLE_W];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_collision
    assign ram_collision[bank] = bank_we[bank] && bank_re[bank] &&
        bank_waddr[bank] == bank_raddr[bank];
  end

  assign data_ok = !CheckData || !read_q[1].watch_hit ||
      (read_q[1].watch_seen && taps[read_q[1].watch_tap] == read_q[1].watch_sample);

  // Ring state of the unit against the harness, proved alongside so that
  // induction can close. The unit keeps one frame count for the lane, and a
  // channel whose write is pending has one frame fewer in its ring.
  localparam int unsigned FramesW = $clog2(RingDepth + 2);

  logic [ChannelsPerLane-1:0][CountW-1:0] unit_written;
  logic state_linked;

  always_comb begin
    for (int channel = 0; channel < ChannelsPerLane; channel++) begin
      logic [FramesW-1:0] frames;
      frames = u_dut.frames_q - FramesW'(u_dut.pending_q[channel]);
      unit_written[channel] = (frames > FramesW'(RingDepth)) ? CountW'(RingDepth) : CountW'(frames);
    end
  end

  always_comb begin
    state_linked = u_dut.frame_seen_q == frame_seen_q &&
        u_dut.frames_q <= FramesW'(RingDepth + 1) &&
        (u_dut.frames_q == '0) == !frame_seen_q &&
        (!frame_seen_q || u_dut.hold_index_q == newest_q) &&
        (!frame_seen_q || u_dut.since_frame_q == '1 ||
         u_dut.since_frame_q == slot_q - frame_phase_q - 1'b1) &&
        (!u_dut.window_ok_q || (read_q[0].valid && read_q[0].in_ring));
    for (int channel = 0; channel < ChannelsPerLane; channel++) begin
      if (written_count_q[channel] > CountW'(RingDepth) ||
          (!frame_seen_q && written_count_q[channel] != '0) ||
          (written_count_q[channel] != '0 && written_index_q[channel] != newest_q &&
           written_index_q[channel] != newest_q - 1'b1) ||
          u_dut.pending_q[channel] != (frame_seen_q && (written_count_q[channel] == '0 ||
                                        written_index_q[channel] != newest_q)) ||
          unit_written[channel] != written_count_q[channel]) begin
        state_linked = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      ring_state_linked : assert (state_linked);
      valid_tap_in_ring : assert (!taps_valid || (read_q[1].valid && read_q[1].in_ring));
      ram_read_write_apart : assert (ram_collision == '0);
      write_of_newest_frame : assert (!write_seen || write_in_place);
      read_of_tap_words : assert (read_addressed);
      taps_from_read_words : assert (!taps_valid || taps == expected_taps);
      if (CheckData) begin
        valid_tap_data : assert (!taps_valid || data_ok);
        watch_held_in_ram :
        assert (!watch_in_ring || (watch_seen_q && watch_field == watch_sample_q));
      end
    end
  end

`ifndef FORMAL
  valid_tap_in_ring_sva :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid && !in_ring |-> ##2 !taps_valid);

  watch_held_in_ram_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      CheckData && watch_in_ring |-> watch_seen_q && watch_field == watch_sample_q);

  valid_tap_data_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && watch_hit |-> ##2 (!taps_valid || data_ok));

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank_twin
    ram_read_write_apart_sva :
    assert property (@(posedge clk) disable iff (!rst_n) !ram_collision[bank]);
  end

  read_of_tap_words_sva :
  assert property (@(posedge clk) disable iff (!rst_n) read_addressed);

  taps_from_read_words_sva :
  assert property (@(posedge clk) disable iff (!rst_n) taps_valid |-> taps == expected_taps);

  write_of_newest_frame_sva :
  assert property (@(posedge clk) disable iff (!rst_n) write_seen |-> write_in_place);
`endif

endmodule
