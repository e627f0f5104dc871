// AFE sample ingress: strobe alignment, test pattern, DC-offset removal and saturation counts.
//
// Every channel's strobe is taken straight into its capture register in a window of slots,
// and a channel without one is cleared to zero in slot 13. In slot 14 the whole frame is
// corrected by the rounded means and held for the lanes. The means and the pattern
// generator states live in a register file, one word per group of channels, and one shared
// two-stage datapath updates a group per cycle over the following period. It also writes
// the group's test-pattern samples of the next frame into the capture registers.
module ubf_ingress
  import ubf_pkg::*;
#(
    parameter ubf_pkg::ubf_cfg_t Cfg = ubf_pkg::UBF_LARGE
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic              [  Cfg.channels-1:0][   SAMPLE_W-1:0] afe_sample_i,
    input  logic              [  Cfg.channels-1:0]                  afe_valid_i,
    input  ubf_time_t                                           time_i,
    input  logic              [    DC_SHIFT_W-1:0]                  dc_shift_i,
    input  ubf_test_pattern_t                                   test_pattern_i,
    output logic                                                strobe_seen_o,
    output logic                                                frame_valid_o,
    output logic              [SAMPLE_INDEX_W-1:0]                  frame_index_o,
    output logic              [  Cfg.channels-1:0][   SAMPLE_W-1:0] frame_sample_o,
    output logic              [  Cfg.channels-1:0]                  align_error_o,
    output logic              [  Cfg.channels-1:0][SAT_COUNT_W-1:0] sat_count_o,
    input  logic              [  Cfg.channels-1:0]                  sat_clear_i
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned Groups = (Channels < SLOTS) ? Channels : SLOTS;
  localparam int unsigned GroupSize = Channels / Groups;
  localparam int unsigned GroupW = clog2_min1(Groups);

  // Pin slots of the arrival window, centred on slot 8 where the first strobe lands
  localparam int unsigned WindowFirst = 4;
  localparam int unsigned WindowLast = 12;
  localparam logic [SLOT_W-1:0] CloseSlot = SLOT_W'(13);
  localparam logic [SLOT_W-1:0] CorrectSlot = SLOT_W'(14);

  // Groups 0 and 1 pass stage 1 in slots 13 and 14, before the corrected frame is held,
  // so they take their sample from the capture registers.
  localparam int unsigned BypassGroups = 2;

  localparam int unsigned DcFrac = 15;
  localparam int unsigned MeanW = SAMPLE_W + DcFrac;
  localparam int unsigned DiffW = MeanW + 1;
  localparam int unsigned DeltaW = SAMPLE_W + 1;
  localparam logic [MeanW-1:0] MeanBias = MeanW'(1 << (DcFrac - 1));
  localparam logic [DcFrac-1:0] FracHalf = DcFrac'(1 << (DcFrac - 1));
  localparam logic signed [SAMPLE_W-1:0] SampleMax = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SampleMin = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // One word per group: each member's generator state above its mean. The wrapper hands
  // the macro seven address bits, so the file is declared at the macro depth.
  localparam int unsigned EntryW = MeanW + SAMPLE_W;
  localparam int unsigned FileWidth = GroupSize * EntryW;
  localparam int unsigned FileDepth = 128;
  localparam int unsigned FileAddrW = $clog2(FileDepth);

  typedef logic [GroupSize-1:0][SAMPLE_W-1:0] group_samples_t;

  // ---------------------------------------------------------------------------
  // Slot decode
  // ---------------------------------------------------------------------------

  logic in_window;
  logic close;
  logic correct;

  assign in_window = time_i.running && 32'(time_i.slot) >= WindowFirst &&
      32'(time_i.slot) <= WindowLast;
  assign close = time_i.running && time_i.slot == CloseSlot;
  assign correct = time_i.running && time_i.slot == CorrectSlot;

  // The frame is taken from the slot count, so period_start goes unused.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_period_start;
  assign unused_period_start = time_i.period_start;
  // verilator lint_on UNUSEDSIGNAL

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------

  logic strobe_any_q;
  logic seen_q;
  logic [Channels-1:0] got_q;
  logic [Channels-1:0] accept;
  logic [Channels-1:0] strobe_error;
  logic [Channels-1:0] strobe_error_q;

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      accept[channel] = afe_valid_i[channel] && in_window && !got_q[channel];
      strobe_error[channel] = afe_valid_i[channel] && time_i.running &&
          (!in_window || got_q[channel]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strobe_any_q <= 1'b0;
      seen_q <= 1'b0;
      got_q <= '0;
      strobe_error_q <= '0;
      align_error_o <= '0;
    end else begin
      strobe_any_q <= |afe_valid_i;
      if (strobe_any_q) seen_q <= 1'b1;
      got_q <= correct ? '0 : (got_q | accept);
      strobe_error_q <= strobe_error;
      align_error_o <= strobe_error_q | (close ? ~got_q : '0);
    end
  end

  assign strobe_seen_o = strobe_any_q && !seen_q;

  // ---------------------------------------------------------------------------
  // Capture registers: AFE samples, or the pattern written by the group datapath
  // ---------------------------------------------------------------------------

  logic pattern_active;
  logic s2_valid_q;
  logic [GroupW-1:0] s2_group_q;
  group_samples_t pattern_sample;
  logic [Groups-1:0][GroupSize-1:0][SAMPLE_W-1:0] capture_q;

  always_ff @(posedge clk) begin
    for (int group = 0; group < Groups; group++) begin
      for (int member = 0; member < GroupSize; member++) begin
        int channel;
        channel = group * GroupSize + member;
        if (close && !got_q[channel]) begin
          capture_q[group][member] <= '0;
        end else if (accept[channel] && !pattern_active) begin
          capture_q[group][member] <= afe_sample_i[channel];
        end else if (s2_valid_q && pattern_active && s2_group_q == GroupW'(group)) begin
          capture_q[group][member] <= pattern_sample[member];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame correction in slot 14
  // ---------------------------------------------------------------------------

  // Rounded means, rotated so that entry g holds group g in slot 14
  logic [Groups-1:0][GroupSize-1:0][SAMPLE_W-1:0] rounded_q;
  logic [Groups-1:0][GroupSize-1:0][DeltaW-1:0] delta_q;

  always_ff @(posedge clk) begin
    if (correct) begin
      for (int group = 0; group < Groups; group++) begin
        for (int member = 0; member < GroupSize; member++) begin
          delta_q[group][member] <= DeltaW'($signed(capture_q[group][member])) -
              DeltaW'($signed(rounded_q[group][member]));
        end
      end
    end
  end

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      for (int member = 0; member < GroupSize; member++) begin
        logic [DeltaW-1:0] delta;
        delta = delta_q[group][member];
        if (delta[DeltaW-1] != delta[DeltaW-2]) begin
          frame_sample_o[group*GroupSize+member] = delta[DeltaW-1] ? SampleMin : SampleMax;
        end else begin
          frame_sample_o[group*GroupSize+member] = SAMPLE_W'(delta);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_o <= 1'b0;
      frame_index_o <= '0;
    end else begin
      frame_valid_o <= correct;
      if (correct) frame_index_o <= time_i.period;
    end
  end

  // ---------------------------------------------------------------------------
  // Saturation counters, counted in slot 14
  // ---------------------------------------------------------------------------

  // The counters are held inverted and set to ones by reset. The library's reset flip-flop
  // has only an inverted output, so this way it drives the port without an inverter.
  logic [Channels-1:0][SAT_COUNT_W-1:0] sat_count_n_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count_n_q <= '1;
    end else begin
      for (int group = 0; group < Groups; group++) begin
        for (int member = 0; member < GroupSize; member++) begin
          int channel;
          logic full_scale;
          channel = group * GroupSize + member;
          full_scale = capture_q[group][member] == SampleMax ||
              capture_q[group][member] == SampleMin;
          if (sat_clear_i[channel]) begin
            sat_count_n_q[channel] <= '1;
          end else if (correct && full_scale && sat_count_n_q[channel] != '0) begin
            sat_count_n_q[channel] <= sat_count_n_q[channel] - SAT_COUNT_W'(1);
          end
        end
      end
    end
  end

  assign sat_count_o = ~sat_count_n_q;

  // ---------------------------------------------------------------------------
  // Pass control: group g enters stage 1 in slot 13 + g
  // ---------------------------------------------------------------------------

  logic [1:0] passes_q;
  logic [DC_SHIFT_W-1:0] shift_q;
  logic [DC_SHIFT_W-1:0] shift_next_q;
  logic [SAMPLE_INDEX_W-1:0] pass_frame_q;
  logic [SLOT_W-1:0] s1_offset;
  logic [SLOT_W-1:0] read_offset;
  logic s1_valid;
  logic s1_first;
  logic [GroupW-1:0] s1_group;

  assign s1_offset = SLOT_W'(time_i.slot - CloseSlot);
  assign read_offset = SLOT_W'(s1_offset + SLOT_W'(1));
  assign s1_valid = time_i.running && 32'(s1_offset) < Groups && (passes_q != '0 || close);
  assign s1_group = GroupW'(s1_offset);
  assign s1_first = (passes_q == 2'd0) || (passes_q == 2'd1 && !close);

  // A shift of 0 for the next frame clears the means now, so that frame needs no mask.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_q <= '0;
      shift_q <= '0;
      shift_next_q <= '0;
      pass_frame_q <= '0;
    end else if (close) begin
      if (passes_q != 2'd2) passes_q <= passes_q + 2'd1;
      shift_q <= (passes_q == '0) ? dc_shift_i : shift_next_q;
      shift_next_q <= dc_shift_i;
      pass_frame_q <= time_i.period;
    end
  end

  // ---------------------------------------------------------------------------
  // Register file of means and generator states
  // ---------------------------------------------------------------------------

  logic [FileWidth-1:0] file_rdata;
  logic [FileWidth-1:0] file_wdata;

  ubf_ram_1r1w #(
      .Depth(FileDepth),
      .Width(FileWidth)
  ) u_file (
      .clk    (clk),
      .we_i   (s2_valid_q),
      .waddr_i(FileAddrW'(s2_group_q)),
      .wdata_i(file_wdata),
      .wmask_i('1),
      .re_i   (1'b1),
      .raddr_i(FileAddrW'(GroupW'(read_offset))),
      .rdata_o(file_rdata)
  );

  // ---------------------------------------------------------------------------
  // Stage 1: difference from the held frame, or from the capture registers
  // ---------------------------------------------------------------------------

  logic s2_first_q;
  logic [GroupSize-1:0][DeltaW-1:0] s2_delta_q;
  logic [GroupSize-1:0][DcFrac-1:0] s2_low_q;
  logic [GroupSize-1:0][MeanW-1:0] s2_mean_q;
  group_samples_t s2_state_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_group_q <= '0;
      s2_first_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid;
      s2_group_q <= s1_group;
      s2_first_q <= s1_first;
    end
  end

  // x * 2^15 + 2^14 - m splits into (x - r - borrow) * 2^15 + low, where r and f are the
  // top and bottom bits of the biased mean m.
  always_ff @(posedge clk) begin
    if (s1_valid) begin
      for (int member = 0; member < GroupSize; member++) begin
        logic [MeanW-1:0] mean;
        logic [SAMPLE_W-1:0] rounded;
        logic [DcFrac-1:0] frac;
        logic [SAMPLE_W-1:0] sample;
        logic [DeltaW-1:0] operand_a;
        logic [DeltaW-1:0] operand_b;
        logic borrow;

        mean = s1_first ? MeanBias : file_rdata[member*EntryW+:MeanW];
        rounded = mean[MeanW-1:DcFrac];
        frac = mean[DcFrac-1:0];
        borrow = frac > FracHalf;

        sample = s1_group[0] ? capture_q[1][member] : capture_q[0][member];
        if (!s1_group[0] && !got_q[member]) sample = '0;

        if (32'(s1_group) < BypassGroups) begin
          operand_a = DeltaW'($signed(sample));
          operand_b = ~DeltaW'($signed(rounded));
        end else begin
          operand_a = delta_q[s1_group][member];
          operand_b = '1;
        end

        s2_delta_q[member] <= operand_a + operand_b + DeltaW'(!borrow);
        s2_low_q[member] <= FracHalf - frac;
        s2_mean_q[member] <= mean;
        s2_state_q[member] <= file_rdata[member*EntryW+MeanW+:SAMPLE_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: mean update, next generator state and the next frame's pattern
  // ---------------------------------------------------------------------------

  group_samples_t next_state;
  logic [GroupSize-1:0][MeanW-1:0] next_mean;

  always_comb begin
    for (int member = 0; member < GroupSize; member++) begin
      logic signed [DiffW-1:0] difference;
      logic signed [DiffW-1:0] step;
      difference = {s2_delta_q[member], s2_low_q[member]};
      step = difference >>> shift_q;
      next_mean[member] = MeanW'($signed(DiffW'(s2_mean_q[member])) + step);
      if (shift_q == '0 || shift_next_q == '0) next_mean[member] = MeanBias;
      file_wdata[member*EntryW+:EntryW] = {next_state[member], next_mean[member]};
    end
  end

  ubf_test_pattern #(
      .Cfg(Cfg)
  ) u_pattern (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_i        (time_i),
      .test_pattern_i(test_pattern_i),
      .active_o      (pattern_active),
      .group_i       (s2_group_q),
      .frame_i       (pass_frame_q + SAMPLE_INDEX_W'(1)),
      .restart_i     (s2_first_q),
      .state_i       (s2_state_q),
      .state_o       (next_state),
      .sample_o      (pattern_sample)
  );

  // The updated rounded means enter at the top of the ring as their group leaves entry 0.
  // The ring has no reset. Zeros are shifted in from reset until the first pass, which is
  // at least 22 rotations (8 of the timebase lead-in, 14 of period 0) before frame 0 is
  // corrected.
  always_ff @(posedge clk) begin
    if (time_i.running || passes_q == '0) begin
      for (int group = 0; group < Groups - 1; group++) rounded_q[group] <= rounded_q[group+1];
      for (int member = 0; member < GroupSize; member++) begin
        if (s2_valid_q) rounded_q[Groups-1][member] <= next_mean[member][MeanW-1:DcFrac];
        else if (passes_q == '0) rounded_q[Groups-1][member] <= '0;
        else rounded_q[Groups-1][member] <= rounded_q[0][member];
      end
    end
  end

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (Groups >= 4 && Groups * GroupSize == Channels && SLOTS % Groups == 0)
    else $fatal(1, "ubf_ingress: channels must split into 4, 8 or 16 equal groups");
  end

  frame_once_per_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid_o |=> !frame_valid_o [* SLOTS - 1]);

  frame_in_slot_15 :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid_o |-> time_i.running && time_i.slot == CorrectSlot + SLOT_W'(1));

  accept_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      |accept |-> 32'(time_i.slot) >= WindowFirst && 32'(time_i.slot) <= WindowLast);

  ring_flushed_for_frame_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      correct && passes_q == 2'd1 |-> rounded_q == '0);

  group_zero_in_slot_14 :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && time_i.slot == CorrectSlot |-> s2_group_q == '0);

  strobe_seen_once :
  assert property (@(posedge clk) disable iff (!rst_n) seen_q |-> !strobe_seen_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
