// Proof harness: the delay engine reads back the state written for its slot one period earlier.
module ubf_formal_delay_state
  import ubf_pkg::*;
  import ubf_delay_pkg::*;
#(
    parameter ubf_cfg_t Cfg = UBF_PROOF,
    // Check the state ownership, and that a pass without a step writes back what it read
    parameter bit CheckState = 1'b1,
    parameter bit CheckIdle = 1'b1,
    localparam int unsigned Pairs = pairs_per_lane(Cfg),
    localparam int unsigned AddrW = (Pairs <= 2) ? 1 : $clog2(Pairs)
) (
    input logic                         clk,
    input logic                         rst_n,
    // Broadcast source
    input logic                         running_i,
    input logic                         step_i,
    input logic                         first_i,
    input logic [           TX16_W-1:0] tx16_i,
    input logic [      BEAM_TERM_W-1:0] beam_term_i,
    input ubf_lane_ctx_t                lane_ctx_i,
    // Load source
    input logic                         load_go_i,
    input logic [                  6:0] load_lane_i,
    input logic [           SLOT_W-1:0] load_slot_i,
    input logic [        TAP_POS_W-1:0] load_tap_i,
    input logic [           TERM_W-1:0] load_term_i,
    input logic [        PRODUCT_W-1:0] load_product_i,
    input logic [   CHANNEL_TERM_W-1:0] load_channel_term_i,
    // Lane index and watched pair, chosen while in reset
    input logic [    lane_w(Cfg)-1:0]   lane_index_i,
    input logic [          AddrW-1:0]   watch_slot_i
);

  // Formats of the engine's two register files
  localparam int unsigned RLateW = 46;
  localparam int unsigned REarlyW = PRODUCT_W - RLateW;
  localparam int unsigned StateW = REarlyW + TERM_W + TAP_POS_W;
  localparam int unsigned WriteStage = LOAD_LAG;
  localparam int unsigned ProductReadStage = SEARCH_MOVES + 1;
  localparam logic [3:0] ReadAge = 4'(SLOTS - LOAD_LAG - 1);
  localparam logic [3:0] AgeAfterWrite = 4'(LOAD_LAG + 1);

  typedef struct packed {
    logic              access;
    logic              search;
    logic [SLOT_W-1:0] slot;
  } pass_t;

  // Reset in the first cycle
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Choices held from the last reset on
  logic [lane_w(Cfg)-1:0] lane_index_q;
  logic [AddrW-1:0] watch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_index_q <= lane_index_i;
      watch_q <= watch_slot_i;
    end
  end

  always_comb begin
    if (started_q) assume (32'(watch_q) < Pairs);
  end

  // ---------------------------------------------------------------------------
  // Broadcast, every cycle once running, as the beam geometry sends it
  // ---------------------------------------------------------------------------

  // The slots walk 0 to 15 from the first running cycle, and the step fields
  // are taken at slot 0 and held for the other fifteen.
  logic running_q;
  logic [SLOT_W-1:0] slot_q;
  logic step_held_q;
  logic first_held_q;
  logic bcast_step;
  logic bcast_first;
  delay_bcast_t bcast;

  assign bcast_step  = (slot_q == '0) ? step_i : step_held_q;
  assign bcast_first = (slot_q == '0) ? step_i && first_i : first_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      slot_q <= '0;
      step_held_q <= 1'b0;
      first_held_q <= 1'b0;
    end else begin
      if (running_i) running_q <= 1'b1;
      if (running_q) begin
        slot_q <= slot_q + 1'b1;
        step_held_q <= bcast_step;
        first_held_q <= bcast_first;
      end
    end
  end

  always_comb begin
    bcast = '0;
    bcast.valid = running_q;
    bcast.step = running_q && bcast_step;
    bcast.first = running_q && bcast_first;
    bcast.active = running_q && slot_active(Cfg, 32'(slot_q));
    bcast.slot = slot_q;
    bcast.tx16 = tx16_i;
    bcast.beam_term = beam_term_i;
  end

  // Passes of the engine as the harness sees them, index k one cycle per stage
  pass_t pass_now;
  pass_t pass_q[WriteStage];

  always_comb begin
    pass_now.access = bcast.valid && bcast.active;
    pass_now.search = bcast.valid && bcast.active && bcast.step;
    pass_now.slot = bcast.slot;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < WriteStage; stage++) pass_q[stage] <= '0;
    end else begin
      pass_q[0] <= pass_now;
      for (int stage = 1; stage < WriteStage; stage++) pass_q[stage] <= pass_q[stage-1];
    end
  end

  pass_t write_pass;

  assign write_pass = pass_q[WriteStage-1];

  // ---------------------------------------------------------------------------
  // Loads: for this lane only in the write-back of a pass without a step
  // ---------------------------------------------------------------------------

  logic load_for_lane;
  logic load_hit;
  delay_load_t load;

  assign load_for_lane = load_lane_i == 7'(lane_index_q);

  always_comb begin
    load = '0;
    load.valid = load_go_i && (!load_for_lane || (write_pass.access && !write_pass.search));
    load.lane = load_lane_i;
    load.slot = load_for_lane ? write_pass.slot : load_slot_i;
    load.tap = load_tap_i;
    load.term = load_term_i;
    load.product = load_product_i;
    load.channel_term = load_channel_term_i;
  end

  assign load_hit = load.valid && load_for_lane;

  ubf_tap_t tap;

  ubf_delay_engine #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lane_index_i (lane_index_q),
      .lane_ctx_i   (lane_ctx_i),
      .delay_bcast_i(bcast),
      .delay_load_i (load),
      .tap_o        (tap)
  );

  // ---------------------------------------------------------------------------
  // Register file ports
  // ---------------------------------------------------------------------------

  logic state_we;
  logic [AddrW-1:0] state_waddr;
  logic [StateW-1:0] state_wdata;
  logic state_re;
  logic [AddrW-1:0] state_raddr;
  logic [StateW-1:0] state_rdata;
  logic product_we;
  logic [AddrW-1:0] product_waddr;
  logic [RLateW-1:0] product_wdata;
  logic product_re;
  logic [AddrW-1:0] product_raddr;
  logic [RLateW-1:0] product_rdata;

  assign state_we = u_dut.u_state_ram.we_i;
  assign state_waddr = u_dut.u_state_ram.waddr_i;
  assign state_wdata = u_dut.u_state_ram.wdata_i;
  assign state_re = u_dut.u_state_ram.re_i;
  assign state_raddr = u_dut.u_state_ram.raddr_i;
  assign state_rdata = u_dut.u_state_ram.rdata_o;
  assign product_we = u_dut.u_product_ram.we_i;
  assign product_waddr = u_dut.u_product_ram.waddr_i;
  assign product_wdata = u_dut.u_product_ram.wdata_i;
  assign product_re = u_dut.u_product_ram.re_i;
  assign product_raddr = u_dut.u_product_ram.raddr_i;
  assign product_rdata = u_dut.u_product_ram.rdata_o;

  // Every pass reads its slot's state in the broadcast cycle and the late part
  // of R in stage c8, and writes both back in stage c11, and nothing else
  // touches the files.
  pass_t product_pass;
  logic ports_ok;
  logic load_data_ok;

  assign product_pass = pass_q[ProductReadStage];
  assign ports_ok = state_re == pass_now.access &&
      (!state_re || state_raddr == AddrW'(pass_now.slot)) &&
      product_re == product_pass.access &&
      (!product_re || product_raddr == AddrW'(product_pass.slot)) &&
      state_we == write_pass.access && product_we == write_pass.access &&
      (!state_we || (state_waddr == AddrW'(write_pass.slot) &&
                     product_waddr == AddrW'(write_pass.slot)));

  assign load_data_ok = state_wdata == {load.product[REarlyW-1:0], load.term, load.tap} &&
      product_wdata == load.product[PRODUCT_W-1:REarlyW];

  // ---------------------------------------------------------------------------
  // Watched pair
  // ---------------------------------------------------------------------------

  logic watch_read;
  logic watch_state_data;
  logic watch_product_data;
  logic watch_write;

  assign watch_read = pass_now.access && AddrW'(pass_now.slot) == watch_q;
  assign watch_state_data = pass_q[0].access && AddrW'(pass_q[0].slot) == watch_q;
  assign watch_product_data = pass_q[ProductReadStage+1].access &&
      AddrW'(pass_q[ProductReadStage+1].slot) == watch_q;
  assign watch_write = write_pass.access && AddrW'(write_pass.slot) == watch_q;

  // Last write-back of the watched pair, its age, and the data its current
  // pass read
  logic issued_q;
  logic written_q;
  logic [3:0] age_q;
  logic [StateW-1:0] written_state_q;
  logic [RLateW-1:0] written_product_q;
  logic [StateW-1:0] read_state_q;
  logic [RLateW-1:0] read_product_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
      written_q <= 1'b0;
      age_q <= '0;
    end else begin
      if (watch_read) issued_q <= 1'b1;
      if (watch_write) begin
        written_q <= 1'b1;
        age_q <= '0;
      end else if (age_q != 4'hf) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_write) begin
      written_state_q <= state_wdata;
      written_product_q <= product_wdata;
    end
    if (watch_state_data) read_state_q <= state_rdata;
    if (watch_product_data) read_product_q <= product_rdata;
  end

  logic idle_pass;

  assign idle_pass = watch_write && !write_pass.search && !load_hit;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [Pairs-1:0][StateW-1:0] state_words;
  logic [Pairs-1:0][RLateW-1:0] product_words;
  logic pending_write;
  logic state_linked;

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_word
    assign state_words[pair] = u_dut.u_state_ram.g_behavioural.mem[pair];
    assign product_words[pair] = u_dut.u_product_ram.g_behavioural.mem[pair];
  end

  // Engine passes and file contents against the harness, proved alongside so
  // that induction can close
  always_comb begin
    state_linked = (running_q || !issued_q) && (!written_q || issued_q) &&
        (!written_q || (state_words[watch_q] == written_state_q &&
                        product_words[watch_q] == written_product_q &&
                        age_q == 4'(slot_q - SLOT_W'(watch_q) - SLOT_W'(AgeAfterWrite))));
    pending_write = 1'b0;
    for (int stage = 0; stage < WriteStage; stage++) begin
      if (u_dut.pass_q[stage] != pass_q[stage]) state_linked = 1'b0;
      if (pass_q[stage].search && !pass_q[stage].access) state_linked = 1'b0;
      if (pass_q[stage].access && (!running_q ||
                                   pass_q[stage].slot != slot_q - SLOT_W'(stage + 1))) begin
        state_linked = 1'b0;
      end
      if (pass_q[stage].access && AddrW'(pass_q[stage].slot) == watch_q) pending_write = 1'b1;
    end
    if (issued_q && !written_q && !pending_write) state_linked = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (CheckState) begin
        delay_state_linked : assert (state_linked);
        ram_ports_of_pass : assert (ports_ok);
        load_replaces_write_back : assert (!load_hit || load_data_ok);
        read_one_period_after_write :
        assert (!watch_read || !issued_q || (written_q && age_q == ReadAge));
        state_read_is_last_write :
        assert (!watch_state_data || !written_q || state_rdata == written_state_q);
        product_read_is_last_write :
        assert (!watch_product_data || !written_q || product_rdata == written_product_q);
      end
      if (CheckIdle) begin
        idle_pass_keeps_state :
        assert (!idle_pass || (state_wdata == read_state_q && product_wdata == read_product_q));
      end
    end
  end

`ifndef FORMAL
  ram_ports_of_pass_sva :
  assert property (@(posedge clk) disable iff (!rst_n) ports_ok);

  load_replaces_write_back_sva :
  assert property (@(posedge clk) disable iff (!rst_n) load_hit |-> load_data_ok);

  read_one_period_after_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_read && issued_q |-> written_q && age_q == ReadAge);

  state_read_is_last_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_read && written_q |=> state_rdata == written_state_q);

  product_read_is_last_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_read && written_q |-> ##(ProductReadStage + 2) product_rdata == written_product_q);

  idle_pass_keeps_state_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_pass |-> state_wdata == read_state_q && product_wdata == read_product_q);
`endif

endmodule
