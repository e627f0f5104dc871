// AFE sample ingress: strobe alignment, DC-offset removal and saturation counts.
//
// Each channel's strobe is accepted in a window of pin slots around the phase of
// the first strobe after reset, and the accepted samples of one period form a
// frame. The frame leaves two cycles after it is complete, corrected in parallel
// by each channel's rounded mean. The means are then updated for the next frame
// in a ring that rotates eight channels per cycle (large build) past one shared
// datapath.
module ubf_ingress
  import ubf_pkg::*;
#(
    parameter ubf_pkg::ubf_cfg_t Cfg = ubf_pkg::UBF_LARGE
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic      [  Cfg.channels-1:0][   SAMPLE_W-1:0] afe_sample_i,
    input  logic      [  Cfg.channels-1:0]                  afe_valid_i,
    input  ubf_time_t                                       time_i,
    input  logic      [    DC_SHIFT_W-1:0]                  dc_shift_i,
    output logic                                            strobe_seen_o,
    output logic                                            frame_valid_o,
    output logic      [SAMPLE_INDEX_W-1:0]                  frame_index_o,
    output logic      [  Cfg.channels-1:0][   SAMPLE_W-1:0] frame_sample_o,
    output logic      [  Cfg.channels-1:0]                  align_error_o,
    output logic      [  Cfg.channels-1:0][SAT_COUNT_W-1:0] sat_count_o,
    input  logic      [  Cfg.channels-1:0]                  sat_clear_i
);

  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned Groups = (Channels < SLOTS) ? Channels : SLOTS;
  localparam int unsigned GroupSize = Channels / Groups;

  // Pin slots of the arrival window, centred on slot 8 where the first strobe lands
  localparam int unsigned WindowFirst = 4;
  localparam int unsigned WindowLast = 12;

  // The last window strobe is in the input register at slot 13 and is taken
  // straight into the ring at the end of that cycle.
  localparam logic [SLOT_W-1:0] LoadSlot = SLOT_W'(13);

  localparam int unsigned DcFrac = 15;
  localparam int unsigned MeanW = SAMPLE_W + DcFrac;
  localparam int unsigned DiffW = MeanW + 1;
  localparam logic signed [SAMPLE_W-1:0] SampleMax = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic signed [SAMPLE_W-1:0] SampleMin = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  // Input register
  logic [Channels-1:0] valid_q;
  logic [Channels-1:0][SAMPLE_W-1:0] sample_q;
  logic in_window_q;
  logic running_q;
  logic seen_q;

  always_ff @(posedge clk) begin
    sample_q <= afe_sample_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      in_window_q <= 1'b0;
      running_q <= 1'b0;
      seen_q <= 1'b0;
    end else begin
      valid_q <= afe_valid_i;
      in_window_q <= time_i.running && 32'(time_i.slot) >= WindowFirst &&
          32'(time_i.slot) <= WindowLast;
      running_q <= time_i.running;
      if (|valid_q) seen_q <= 1'b1;
    end
  end

  assign strobe_seen_o = |valid_q && !seen_q;

  // Frame assembly
  logic load;
  logic [Channels-1:0] got_q;
  logic [Channels-1:0] accept;
  logic [Channels-1:0] align_error;
  logic [Channels-1:0][SAMPLE_W-1:0] held_q;
  logic [Channels-1:0][SAMPLE_W-1:0] assembled;

  assign load = time_i.running && time_i.slot == LoadSlot;

  // The load is decoded from the slot count, so period_start goes unused.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_period_start;
  assign unused_period_start = time_i.period_start;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      accept[channel] = valid_q[channel] && in_window_q && !got_q[channel];
      align_error[channel] = valid_q[channel] && running_q && (!in_window_q || got_q[channel]);
      if (load && !got_q[channel] && !accept[channel]) align_error[channel] = 1'b1;
      if (accept[channel]) assembled[channel] = sample_q[channel];
      else if (got_q[channel]) assembled[channel] = held_q[channel];
      else assembled[channel] = '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < Channels; channel++) begin
      if (accept[channel]) held_q[channel] <= sample_q[channel];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      got_q <= '0;
      align_error_o <= '0;
    end else begin
      got_q <= load ? '0 : (got_q | accept);
      align_error_o <= align_error;
    end
  end

  // Saturation counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count_o <= '0;
    end else begin
      for (int channel = 0; channel < Channels; channel++) begin
        if (sat_clear_i[channel]) begin
          sat_count_o[channel] <= '0;
        end else if (accept[channel] && (sample_q[channel] == SampleMax ||
                                         sample_q[channel] == SampleMin) &&
                     sat_count_o[channel] != '1) begin
          sat_count_o[channel] <= sat_count_o[channel] + SAT_COUNT_W'(1);
        end
      end
    end
  end

  // DC ring: entry 0 is updated from the difference formed at entry 1 the cycle
  // before, so the ring itself is the two-stage pipeline and needs no muxes.
  // Each mean is kept with a bias of one half, so its top bits are the rounded
  // mean and the frame correction needs no adder for rounding.
  localparam logic [MeanW-1:0] MeanBias = MeanW'(1 << (DcFrac - 1));

  logic rotate;
  logic ring_valid_q;
  logic [DC_SHIFT_W-1:0] shift_q;
  logic [Groups-1:0][GroupSize-1:0][MeanW-1:0] mean_q;
  logic [Groups-1:0][GroupSize-1:0][SAMPLE_W-1:0] ring_sample_q;
  logic [GroupSize-1:0][DiffW-1:0] difference_q;
  logic [GroupSize-1:0][SAMPLE_W-1:0] next_x;
  logic [GroupSize-1:0][MeanW-1:0] next_mean;

  assign rotate = time_i.running && 32'(SLOT_W'(time_i.slot - LoadSlot)) < Groups;

  // Difference stage
  always_comb begin
    for (int member = 0; member < GroupSize; member++) begin
      next_x[member] = load ? assembled[member] : ring_sample_q[1][member];
    end
  end

  always_ff @(posedge clk) begin
    if (rotate) begin
      for (int member = 0; member < GroupSize; member++) begin
        logic signed [SAMPLE_W-1:0] x;
        logic signed [MeanW-1:0] mean;
        x = next_x[member];
        mean = mean_q[1][member];
        difference_q[member] <= ((DiffW'(x) <<< DcFrac) | DiffW'(MeanBias)) - DiffW'(mean);
      end
    end
  end

  // Mean update
  always_comb begin
    for (int member = 0; member < GroupSize; member++) begin
      logic signed [DiffW-1:0] difference;
      logic signed [MeanW-1:0] mean;
      difference = difference_q[member];
      mean = mean_q[0][member];
      next_mean[member] = MeanW'(DiffW'(mean) + (difference >>> shift_q));
      if (shift_q == '0) next_mean[member] = MeanBias;
      if (!ring_valid_q) next_mean[member] = mean_q[0][member];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_q <= {Channels{MeanBias}};
      ring_valid_q <= 1'b0;
      shift_q <= '0;
    end else begin
      if (rotate) mean_q <= {next_mean, mean_q[Groups-1:1]};
      if (load) begin
        ring_valid_q <= 1'b1;
        shift_q <= dc_shift_i;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) ring_sample_q <= assembled;
    else if (rotate) ring_sample_q <= {ring_sample_q[0], ring_sample_q[Groups-1:1]};
  end

  // Frame correction, in the cycle after the load while entry g holds group g
  logic correct_q;
  logic [SAMPLE_INDEX_W-1:0] correct_period_q;
  logic [Channels-1:0][SAMPLE_W-1:0] corrected;
  logic [Channels-1:0][SAMPLE_W-1:0] frame_q;

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      for (int member = 0; member < GroupSize; member++) begin
        logic signed [SAMPLE_W-1:0] x;
        logic signed [SAMPLE_W-1:0] rounded_mean;
        logic signed [  SAMPLE_W:0] difference;
        x = ring_sample_q[group][member];
        rounded_mean = mean_q[group][member][MeanW-1:DcFrac];
        difference = (SAMPLE_W + 1)'(x) - (SAMPLE_W + 1)'(rounded_mean);
        if (shift_q == '0) corrected[group*GroupSize+member] = x;
        else if (difference[SAMPLE_W] != difference[SAMPLE_W-1])
          corrected[group*GroupSize+member] = difference[SAMPLE_W] ? SampleMin : SampleMax;
        else corrected[group*GroupSize+member] = SAMPLE_W'(difference);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (correct_q) frame_q <= corrected;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correct_q <= 1'b0;
      correct_period_q <= '0;
      frame_valid_o <= 1'b0;
      frame_index_o <= '0;
    end else begin
      correct_q <= load;
      if (load) correct_period_q <= time_i.period;
      frame_valid_o <= correct_q;
      if (correct_q) frame_index_o <= correct_period_q;
    end
  end

  assign frame_sample_o = frame_q;

`ifndef SYNTHESIS
  // Lint reads disable iff on the asynchronous reset as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (Groups >= 2 && Groups * GroupSize == Channels)
    else $fatal(1, "ubf_ingress: channel count must split into 2 to 16 equal groups");
  end

  frame_once_per_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid_o |=> !frame_valid_o [* SLOTS - 1]);

  frame_in_slot_15 :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_valid_o |-> time_i.running && time_i.slot == LoadSlot + SLOT_W'(2));

  accept_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      |accept |-> 32'(time_i.slot) > WindowFirst && time_i.slot <= LoadSlot);

  strobe_seen_once :
  assert property (@(posedge clk) disable iff (!rst_n) seen_q |-> !strobe_seen_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
