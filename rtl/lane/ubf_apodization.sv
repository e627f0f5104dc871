// Window index, weight lookup and weight multiply of one lane.
//
// The window index of a pair is worked out from the broadcast aperture terms
// while the delay engine and the sample buffer are still busy with the same
// pair, then waits in a short delay line. One cycle before the interpolated
// sample arrives the index reads the window table of the lane context, and the
// weighted sample leaves two cycles after the sample came in.
module ubf_apodization
  import ubf_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_LARGE,
    // Cycles from the pair's broadcast to its interpolated sample
    parameter int unsigned SampleDelay = 8,
    localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg),
    localparam int unsigned ChannelW = clog2_min1(ChannelsPerLane),
    localparam int unsigned SampleW = SAMPLE_W + 5
) (
    input  logic                              clk,
    // rst_n also disables the assertions, which Verilator counts as a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic            [lane_w(Cfg)-1:0] lane_index_i,
    // Only the pitch, dead mask and window of the firing are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ubf_lane_ctx_t                     lane_ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Pair broadcast
    input  logic                              pair_valid_i,
    input  logic            [   ChannelW-1:0] channel_i,
    input  ubf_apod_bcast_t                   apod_bcast_i,
    // Interpolated sample, SampleDelay cycles later
    input  logic signed     [    SampleW-1:0] sample_i,
    input  logic                              sample_ok_i,
    // Weighted sample, two cycles after the sample
    output logic signed     [ LANE_OUT_W-1:0] lane_out_o,
    output logic                              window_error_o
);

  localparam int unsigned IndexLatency = 4;
  localparam int unsigned IndexWait = SampleDelay - IndexLatency - 1;
  localparam int unsigned DiffW = POS_W + 1;
  localparam int unsigned MantHalfW = APOD_GAIN_MANT_W / 2;
  localparam int unsigned IndexPartialW = DiffW + MantHalfW + 1;
  localparam int unsigned IndexProductW = DiffW + APOD_GAIN_MANT_W;
  localparam int unsigned IndexShift = 14;
  localparam int unsigned ScaledW = IndexProductW - IndexShift;
  localparam int unsigned MaskIndexW = $clog2(MAX_CHANNELS);
  localparam int unsigned OffsetW = MaskIndexW + 2;
  localparam int unsigned ByteW = 8;
  localparam int unsigned WeightPartialW = SampleW + ByteW + 1;
  localparam int unsigned WeightSumW = SampleW + WEIGHT_W + 1;
  localparam int unsigned WeightFrac = WEIGHT_W - 1;

  // ---------------------------------------------------------------------------
  // Element positions and dead elements of the lane's channels
  // ---------------------------------------------------------------------------

  logic [ChannelsPerLane-1:0][POS_W-1:0] element_x_q;
  logic [ChannelsPerLane-1:0] dead_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < ChannelsPerLane; c++) begin
      automatic logic [OffsetW-1:0] channel = OffsetW'(32'(lane_index_i) * ChannelsPerLane + c);
      automatic logic signed [OffsetW-1:0] offset = channel - OffsetW'(Cfg.channels / 2);
      element_x_q[c] <= POS_W'(offset) * POS_W'($signed({1'b0, lane_ctx_i.settings.element_pitch}));
      dead_q[c] <= lane_ctx_i.settings.dead_mask[MaskIndexW'(channel)];
    end
  end

  // ---------------------------------------------------------------------------
  // Window index
  // ---------------------------------------------------------------------------

  logic [IndexLatency-1:0] index_valid_q;
  logic [IndexLatency-1:0] index_live_q;
  logic signed [DiffW-1:0] diff_q;
  logic [APOD_GAIN_MANT_W-1:0] mant_q;
  logic [IndexLatency-2:0][APOD_GAIN_SHIFT_W-1:0] shift_q;
  logic signed [IndexPartialW-1:0] index_low_q;
  logic signed [IndexPartialW-1:0] index_high_q;
  logic signed [IndexProductW-1:0] index_product_q;
  logic signed [ScaledW-1:0] scaled;
  logic in_window;
  logic [WINDOW_INDEX_W-1:0] index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_valid_q <= '0;
      index_live_q  <= '0;
    end else begin
      index_valid_q <= {index_valid_q[IndexLatency-2:0], pair_valid_i};
      index_live_q[IndexLatency-2:0] <= {
        index_live_q[IndexLatency-3:0], pair_valid_i && !dead_q[channel_i]
      };
      index_live_q[IndexLatency-1] <= index_live_q[IndexLatency-2] && in_window;
    end
  end

  // Element distance from the aperture centre
  always_ff @(posedge clk) begin
    diff_q  <= DiffW'($signed(element_x_q[channel_i])) - DiffW'($signed(apod_bcast_i.centre));
    mant_q  <= apod_bcast_i.gain_mant;
    shift_q <= {shift_q[IndexLatency-3:0], apod_bcast_i.gain_shift};
  end

  // Distance times gain, split on the mantissa halves
  always_ff @(posedge clk) begin
    index_low_q <= IndexPartialW'(diff_q) * IndexPartialW'($signed({1'b0, mant_q[MantHalfW-1:0]}));
    index_high_q <= IndexPartialW'(diff_q) * IndexPartialW'($signed(
        {1'b0, mant_q[APOD_GAIN_MANT_W-1:MantHalfW]}
    ));
  end

  always_ff @(posedge clk) begin
    index_product_q <= (IndexProductW'(index_high_q) <<< MantHalfW) + IndexProductW'(index_low_q);
  end

  // Scale to window units, 32 entries per half-width
  assign scaled = $signed(ScaledW'(index_product_q >>> IndexShift)) >>> shift_q[IndexLatency-2];
  assign in_window = &scaled[ScaledW-1:WINDOW_INDEX_W-1] || ~|scaled[ScaledW-1:WINDOW_INDEX_W-1];

  always_ff @(posedge clk) begin
    index_q <= {~scaled[WINDOW_INDEX_W-1], scaled[WINDOW_INDEX_W-2:0]};
  end

  // ---------------------------------------------------------------------------
  // Wait for the sample, then read the window
  // ---------------------------------------------------------------------------

  if (SampleDelay < IndexLatency + 1) begin : g_delay_check
    $fatal(1, "ubf_apodization: SampleDelay must be at least %0d", IndexLatency + 1);
  end

  logic wait_valid;
  logic wait_live;
  logic [WINDOW_INDEX_W-1:0] wait_index;

  if (IndexWait == 0) begin : g_no_wait
    assign wait_valid = index_valid_q[IndexLatency-1];
    assign wait_live  = index_live_q[IndexLatency-1];
    assign wait_index = index_q;
  end else begin : g_wait
    logic [IndexWait-1:0] valid_q;
    logic [IndexWait-1:0] live_q;
    logic [IndexWait-1:0][WINDOW_INDEX_W-1:0] index_wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
        live_q  <= '0;
      end else begin
        valid_q[0] <= index_valid_q[IndexLatency-1];
        live_q[0]  <= index_live_q[IndexLatency-1];
        for (int stage = 1; stage < IndexWait; stage++) begin
          valid_q[stage] <= valid_q[stage-1];
          live_q[stage]  <= live_q[stage-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      index_wait_q[0] <= index_q;
      for (int stage = 1; stage < IndexWait; stage++) begin
        index_wait_q[stage] <= index_wait_q[stage-1];
      end
    end

    assign wait_valid = valid_q[IndexWait-1];
    assign wait_live  = live_q[IndexWait-1];
    assign wait_index = index_wait_q[IndexWait-1];
  end

  logic weight_valid_q;
  logic [WEIGHT_W-1:0] weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_valid_q <= 1'b0;
      weight_q <= '0;
    end else begin
      weight_valid_q <= wait_valid;
      weight_q <= wait_live ? lane_ctx_i.settings.window[wait_index] : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Weight multiply, split on the weight bytes
  // ---------------------------------------------------------------------------

  logic signed [WeightPartialW-1:0] weight_low_q;
  logic signed [WeightPartialW-1:0] weight_high_q;
  logic signed [WeightSumW-1:0] weighted;

  always_ff @(posedge clk) begin
    weight_low_q <= WeightPartialW'(sample_i) * WeightPartialW'($signed(
        {1'b0, weight_q[ByteW-1:0]}
    ));
    weight_high_q <= WeightPartialW'(sample_i) * WeightPartialW'($signed(
        {1'b0, weight_q[WEIGHT_W-1:ByteW]}
    ));
  end

  logic product_valid_q;
  logic window_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
      window_error_q  <= 1'b0;
      window_error_o  <= 1'b0;
    end else begin
      product_valid_q <= weight_valid_q;
      window_error_q  <= weight_valid_q && !sample_ok_i && weight_q != '0;
      window_error_o  <= window_error_q;
    end
  end

  // Round half up
  assign weighted = (WeightSumW'(weight_high_q) <<< ByteW) + WeightSumW'(weight_low_q) +
      (WeightSumW'(1) <<< (WeightFrac - 1));

  // Slots without a pair leave as zero, whatever the partial products held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_out_o <= '0;
    end else begin
      lane_out_o <= product_valid_q ? LANE_OUT_W'(weighted >>> WeightFrac) : '0;
    end
  end

`ifndef SYNTHESIS
  no_weight_without_pair :
  assert property (@(posedge clk) disable iff (!rst_n) !weight_valid_q |-> weight_q == '0);

  no_error_without_weight :
  assert property (@(posedge clk) disable iff (!rst_n) window_error_o |-> lane_out_o == '0);

  gain_is_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_valid_i |-> apod_bcast_i.gain_mant[APOD_GAIN_MANT_W-1]);
`endif

endmodule
