// Proof harness: the slot tags of every step serve each channel-beam pair once.
module ubf_formal_beam_geometry
  import ubf_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              strobe_seen_i,
    input ubf_step_t         step_i,
    input ubf_geometry_ctx_t geometry_ctx_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam int unsigned Lanes = Cfg.lanes;
  localparam int unsigned Channels = Cfg.channels;
  localparam int unsigned Beams = Cfg.beams;
  localparam int unsigned ChannelsPerLane = channels_per_lane(Cfg);
  localparam int unsigned Offset = ubf_delay_pkg::BCAST_SLOT_OFFSET;
  localparam logic [SLOT_W-1:0] WindowFirst = SLOT_W'(Offset);
  localparam logic [SLOT_W-1:0] WindowLast = SLOT_W'(Offset - 1);

  // Slot map of the package, evaluated once
  typedef logic [SLOTS-1:0] slot_flags_t;
  typedef logic [SLOTS-1:0][7:0] slot_beams_t;
  typedef logic [Lanes-1:0][SLOTS-1:0][7:0] slot_channels_t;

  function automatic slot_flags_t active_table();
    slot_flags_t table_value;
    for (int slot = 0; slot < SLOTS; slot++) table_value[slot] = slot_active(Cfg, slot);
    return table_value;
  endfunction

  function automatic slot_beams_t beam_table();
    slot_beams_t table_value;
    for (int slot = 0; slot < SLOTS; slot++) table_value[slot] = 8'(slot_beam(Cfg, slot));
    return table_value;
  endfunction

  function automatic slot_channels_t channel_table();
    slot_channels_t table_value;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        table_value[lane][slot] = 8'(slot_channel(Cfg, lane, slot));
      end
    end
    return table_value;
  endfunction

  localparam slot_flags_t ActiveOfSlot = active_table();
  localparam slot_beams_t BeamOfSlot = beam_table();
  localparam slot_channels_t ChannelOfSlot = channel_table();

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Timebase and step source
  // ---------------------------------------------------------------------------

  ubf_time_t time_now;
  logic period_end;
  ubf_step_t step_q;
  ubf_geometry_ctx_t geometry_ctx;

  ubf_timebase u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .strobe_seen_i(strobe_seen_i),
      .time_o       (time_now)
  );

  assign period_end = time_now.running && time_now.slot == SLOT_W'(SLOTS - 1);

  // Steps move only on the slot-15 edge, as the sequencer drives them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) step_q <= '0;
    else if (period_end) step_q <= step_i;
  end

  // The sequencer rejects a zero range step, and the unit asserts on one
  always_comb begin
    geometry_ctx = geometry_ctx_i;
    if (geometry_ctx_i.range_step == '0) geometry_ctx.range_step = RANGE_STEP_W'(1);
  end

  ubf_delay_pkg::delay_bcast_t delay_bcast;
  ubf_apod_bcast_t apod_bcast;
  ubf_slot_tag_t slot_tag;

  ubf_beam_geometry #(
      .Cfg(Cfg)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .time_i        (time_now),
      .step_i        (step_q),
      .geometry_ctx_i(geometry_ctx),
      .delay_bcast_o (delay_bcast),
      .apod_bcast_o  (apod_bcast),
      .slot_tag_o    (slot_tag)
  );

  // ---------------------------------------------------------------------------
  // Broadcast windows
  // ---------------------------------------------------------------------------

  // The tags of the step issued in period p leave from time slot 8 of p + 1
  // to time slot 7 of p + 2.
  ubf_step_t issued_q;
  ubf_step_t window_step_q;
  logic window_open_q;
  logic window_first;
  logic window_last;

  assign window_first = time_now.running && time_now.slot == WindowFirst;
  assign window_last  = time_now.running && time_now.slot == WindowLast && window_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      window_step_q <= '0;
      window_open_q <= 1'b0;
    end else begin
      if (period_end) issued_q <= step_q;
      if (time_now.running && time_now.slot == WindowLast) begin
        window_step_q <= issued_q;
        window_open_q <= 1'b1;
      end
    end
  end

  // Tags per slot and per pair in the current window, saturating at 3
  logic [SLOTS-1:0][1:0] slot_count_q;
  logic [SLOTS-1:0][1:0] slot_count;
  logic [Lanes-1:0][Channels-1:0][Beams-1:0][1:0] pair_count_q;
  logic [Lanes-1:0][Channels-1:0][Beams-1:0][1:0] pair_count;
  logic stray_q;
  logic stray;

  function automatic logic [1:0] bump(input logic [1:0] count);
    return (count == 2'd3) ? count : count + 2'd1;
  endfunction

  always_comb begin
    slot_count = window_first ? '0 : slot_count_q;
    pair_count = window_first ? '0 : pair_count_q;
    stray = window_first ? 1'b0 : stray_q;
    if (slot_tag.valid) begin
      slot_count[slot_tag.slot] = bump(slot_count[slot_tag.slot]);
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int channel = 0; channel < Channels; channel++) begin
          for (int beam = 0; beam < Beams; beam++) begin
            if (ChannelOfSlot[lane][slot_tag.slot] == 8'(channel) &&
                BeamOfSlot[slot_tag.slot] == 8'(beam)) begin
              pair_count[lane][channel][beam] = bump(pair_count[lane][channel][beam]);
            end
          end
        end
        if (ChannelOfSlot[lane][slot_tag.slot] >= 8'(Channels)) stray = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
      pair_count_q <= '0;
      stray_q <= 1'b0;
    end else begin
      slot_count_q <= slot_count;
      pair_count_q <= pair_count;
      stray_q <= stray;
    end
  end

  // Expected counts at the end of a window
  logic slots_once;
  logic pairs_once;

  always_comb begin
    slots_once = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_count[slot] != ((window_step_q.step && ActiveOfSlot[slot]) ? 2'd1 : 2'd0)) begin
        slots_once = 1'b0;
      end
    end

    pairs_once = !stray;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int channel = 0; channel < Channels; channel++) begin
        for (int beam = 0; beam < Beams; beam++) begin
          if (pair_count[lane][channel][beam] !=
              ((window_step_q.step && channel / ChannelsPerLane == lane) ? 2'd1 : 2'd0)) begin
            pairs_once = 1'b0;
          end
        end
      end
    end
  end

  // A tag carries the fields of the step it belongs to
  logic tag_matches_step;

  assign tag_matches_step = window_open_q && window_step_q.step &&
      slot_tag.first == window_step_q.first && slot_tag.last == window_step_q.last &&
      slot_tag.index == window_step_q.index && slot_tag.ctx == window_step_q.ctx;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (window_last) begin
        slots_once_per_step : assert (slots_once);
        pairs_once_per_step : assert (pairs_once);
      end
      tag_fields_of_step : assert (!slot_tag.valid || tag_matches_step);
    end
  end

`ifndef FORMAL
  // Concurrent twins for simulation: slot s of an issued step leaves s + 9
  // cycles after the slot-15 edge of its period, and nothing leaves otherwise.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_twin
    if (ActiveOfSlot[slot]) begin : g_active
      slot_served_sva :
      assert property (@(posedge clk) disable iff (!rst_n)
          period_end && step_q.step |-> ##(slot + 1 + Offset)
          slot_tag.valid && slot_tag.slot == SLOT_W'(slot));
    end else begin : g_idle
      slot_idle_sva :
      assert property (@(posedge clk) disable iff (!rst_n)
          period_end |-> ##(slot + 1 + Offset) !(slot_tag.valid && slot_tag.slot == SLOT_W'(slot)));
    end

    slot_quiet_sva :
    assert property (@(posedge clk) disable iff (!rst_n)
        period_end && !step_q.step |-> ##(slot + 1 + Offset) !slot_tag.valid);
  end

  pairs_once_sva :
  assert property (@(posedge clk) disable iff (!rst_n) window_last |-> pairs_once);

  tag_fields_sva :
  assert property (@(posedge clk) disable iff (!rst_n) slot_tag.valid |-> tag_matches_step);
`endif

endmodule
