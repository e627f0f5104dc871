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
    input logic [        TAP_POS_W-1:0] base_i,
    input logic [      BEAM_TERM_W-1:0] beam_term_i,
    input logic [    CENTRE_TERM_W-1:0] centre_term_i,
    input logic [FRACTION_STAGES-1:0][FRACTION_W-1:0] fraction_i,
    input logic [        TAP_POS_W-1:0] final_base_i,
    input ubf_lane_ctx_t                lane_ctx_i,
    // Load source
    input logic                         load_go_i,
    input logic [                  6:0] load_lane_i,
    input logic [           SLOT_W-1:0] load_slot_i,
    input logic [        TAP_POS_W-1:0] load_tap_i,
    input logic [           TERM_W-1:0] load_term_i,
    input logic [      PAIR_TERM_W-1:0] load_pair_term_i,
    // Lane index and watched pair, chosen while in reset
    input logic [    lane_w(Cfg)-1:0]   lane_index_i,
    input logic [          AddrW-1:0]   watch_slot_i
);

  // Formats of the engine's two register files: the low part of P, written in
  // stage c2, and the rest of the state, written in stage c8
  localparam int unsigned PEarlyW = 46;
  localparam int unsigned PLateW = PAIR_TERM_W - PEarlyW;
  localparam int unsigned StateW = PLateW + 1 + OFFSET_W + TERM_W + TAP_POS_W;
  localparam int unsigned WriteStage = DELAY_LATENCY - 1;
  localparam int unsigned PairWriteStage = 2;
  localparam logic [3:0] ReadAge = 4'(SLOTS - WriteStage - 1);
  localparam logic [3:0] AgeAfterWrite = 4'(WriteStage + 1);
  localparam logic [3:0] PairReadAge = 4'(SLOTS - PairWriteStage - 1);
  localparam logic [3:0] PairAgeAfterWrite = 4'(PairWriteStage + 1);

  typedef struct packed {
    logic              access;
    logic              search;
    logic              stepping;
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
    bcast.base = base_i;
    bcast.beam_term = beam_term_i;
    bcast.centre_term = centre_term_i;
    bcast.fraction = fraction_i;
    bcast.final_base = final_base_i;
  end

  // Passes of the engine as the harness sees them, index k one cycle per stage
  pass_t pass_now;
  pass_t pass_q[WriteStage];

  always_comb begin
    pass_now.access = bcast.valid && bcast.active;
    pass_now.search = bcast.valid && bcast.active && bcast.step;
    pass_now.stepping = bcast.valid && bcast.active && bcast.step && !bcast.first;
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
  pass_t pair_pass;
  pass_t data_pass;

  assign write_pass = pass_q[WriteStage-1];
  assign pair_pass = pass_q[PairWriteStage-1];
  assign data_pass = pass_q[0];

  // ---------------------------------------------------------------------------
  // Loads: for this lane only in the cycle after the read of a pass without a step
  // ---------------------------------------------------------------------------

  logic load_for_lane;
  logic load_hit;
  delay_load_t load;

  assign load_for_lane = load_lane_i == 7'(lane_index_q);

  always_comb begin
    load = '0;
    load.valid = load_go_i && (!load_for_lane || (data_pass.access && !data_pass.search));
    load.lane = load_lane_i;
    load.slot = load_for_lane ? data_pass.slot : load_slot_i;
    load.tap = load_tap_i;
    load.term = load_term_i;
    load.pair_term = load_pair_term_i;
  end

  assign load_hit = load.valid && load_for_lane;

  ubf_tap_t tap;

  ubf_delay_engine #(
      .Cfg       (Cfg),
      .CheckReach(1'b0)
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
  logic pair_we;
  logic [AddrW-1:0] pair_waddr;
  logic [PEarlyW-1:0] pair_wdata;
  logic pair_re;
  logic [AddrW-1:0] pair_raddr;
  logic [PEarlyW-1:0] pair_rdata;

  assign state_we = u_dut.u_state_ram.we_i;
  assign state_waddr = u_dut.u_state_ram.waddr_i;
  assign state_wdata = u_dut.u_state_ram.wdata_i;
  assign state_re = u_dut.u_state_ram.re_i;
  assign state_raddr = u_dut.u_state_ram.raddr_i;
  assign state_rdata = u_dut.u_state_ram.rdata_o;
  assign pair_we = u_dut.u_pair_ram.we_i;
  assign pair_waddr = u_dut.u_pair_ram.waddr_i;
  assign pair_wdata = u_dut.u_pair_ram.wdata_i;
  assign pair_re = u_dut.u_pair_ram.re_i;
  assign pair_raddr = u_dut.u_pair_ram.raddr_i;
  assign pair_rdata = u_dut.u_pair_ram.rdata_o;

  // Every pass reads both files in the broadcast cycle, writes the low part of P
  // back in stage c2 and the rest in stage c8, and nothing else touches the files.
  logic ports_ok;
  logic load_data_ok;

  assign ports_ok = state_re == pass_now.access && pair_re == pass_now.access &&
      (!state_re || (state_raddr == AddrW'(pass_now.slot) &&
                     pair_raddr == AddrW'(pass_now.slot))) &&
      state_we == write_pass.access && (!state_we || state_waddr == AddrW'(write_pass.slot)) &&
      pair_we == pair_pass.access && (!pair_we || pair_waddr == AddrW'(pair_pass.slot));

  // The load stands in for the data read in its pass, and its pair term for P
  // plus the move term one cycle later
  logic load_hit_q;
  logic [PAIR_TERM_W-1:0] load_pair_term_q;
  logic load_pair_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_hit_q <= 1'b0;
    else load_hit_q <= load_hit;
  end

  always_ff @(posedge clk) load_pair_term_q <= load.pair_term;

  assign load_data_ok = u_dut.read_tap == load.tap && u_dut.read_term == load.term;
  assign load_pair_ok = u_dut.pair_next_q == load_pair_term_q;

  // ---------------------------------------------------------------------------
  // Watched pair
  // ---------------------------------------------------------------------------

  logic watch_read;
  logic watch_data;
  logic watch_write;
  logic watch_pair_write;

  assign watch_read = pass_now.access && AddrW'(pass_now.slot) == watch_q;
  assign watch_data = data_pass.access && AddrW'(data_pass.slot) == watch_q;
  assign watch_write = write_pass.access && AddrW'(write_pass.slot) == watch_q;
  assign watch_pair_write = pair_pass.access && AddrW'(pair_pass.slot) == watch_q;

  // Last write-backs of the watched pair, their ages, and the data its current
  // pass read
  logic issued_q;
  logic written_q;
  logic pair_written_q;
  logic [3:0] age_q;
  logic [3:0] pair_age_q;
  logic [StateW-1:0] written_state_q;
  logic [PEarlyW-1:0] written_pair_q;
  logic [StateW-1:0] read_state_q;
  logic [PEarlyW-1:0] read_pair_q;
  logic read_loaded_q;
  logic [PAIR_TERM_W-1:0] moved_pair_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
      written_q <= 1'b0;
      pair_written_q <= 1'b0;
      age_q <= '0;
      pair_age_q <= '0;
    end else begin
      if (watch_read) issued_q <= 1'b1;
      if (watch_write) begin
        written_q <= 1'b1;
        age_q <= '0;
      end else if (age_q != 4'hf) begin
        age_q <= age_q + 1'b1;
      end
      if (watch_pair_write) begin
        pair_written_q <= 1'b1;
        pair_age_q <= '0;
      end else if (pair_age_q != 4'hf) begin
        pair_age_q <= pair_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_write) written_state_q <= state_wdata;
    if (watch_pair_write) written_pair_q <= pair_wdata;
    if (watch_data) begin
      read_state_q <= state_rdata;
      read_pair_q <= pair_rdata;
      read_loaded_q <= load_hit;
    end
    if (watch_pair_write) moved_pair_q <= u_dut.pair_next_q;
  end

  // A pass without a step keeps K and h, clears the offset and the centre-move
  // flag, and writes the top of P in stage c8 as it formed P in stage c2. When
  // both were clear, P is written back as read. The move term that P takes
  // otherwise is left to the delay testbenches, because the solver does not
  // get through the arithmetic at this depth.
  logic [PAIR_TERM_W-1:0] read_pair_term;
  logic signed [OFFSET_W-1:0] read_offset;
  logic read_moved;
  logic [TERM_W-1:0] read_term;
  logic [TAP_POS_W-1:0] read_tap;
  logic [StateW-1:0] idle_state;

  always_comb begin
    logic [PLateW-1:0] pair_late;
    {pair_late, read_moved, read_offset, read_term, read_tap} = read_state_q;
    read_pair_term = {pair_late, read_pair_q};
    idle_state = {moved_pair_q[PAIR_TERM_W-1:PEarlyW], 1'b0, OFFSET_W'(0), read_term, read_tap};
  end

  logic idle_pass;
  logic idle_pair_pass;
  logic idle_pending_q;

  // The low part of P of a pass leaves six cycles before the rest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idle_pending_q <= 1'b0;
    else if (watch_pair_write) idle_pending_q <= !pair_pass.search && !read_loaded_q;
  end

  assign idle_pair_pass = watch_pair_write && !pair_pass.search && !read_loaded_q;
  assign idle_pass = watch_write && !write_pass.search && idle_pending_q;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  logic [Pairs-1:0][StateW-1:0] state_words;
  logic [Pairs-1:0][PEarlyW-1:0] pair_words;
  logic pending_write;
  logic pending_pair_write;
  logic state_linked;

  for (genvar pair = 0; pair < Pairs; pair++) begin : g_word
    assign state_words[pair] = u_dut.u_state_ram.g_behavioural.mem[pair];
    assign pair_words[pair] = u_dut.u_pair_ram.g_behavioural.mem[pair];
  end

  // Engine passes and file contents against the harness, proved alongside so
  // that induction can close
  always_comb begin
    state_linked = (running_q || !issued_q) && (!written_q || issued_q) &&
        (!pair_written_q || issued_q) &&
        (!written_q || (state_words[watch_q] == written_state_q &&
                        age_q == 4'(slot_q - SLOT_W'(watch_q) - SLOT_W'(AgeAfterWrite)))) &&
        (!pair_written_q || (pair_words[watch_q] == written_pair_q &&
                             pair_age_q == 4'(slot_q - SLOT_W'(watch_q) -
                                              SLOT_W'(PairAgeAfterWrite))));
    pending_write = 1'b0;
    pending_pair_write = 1'b0;
    for (int stage = 0; stage < WriteStage; stage++) begin
      if (u_dut.pass_q[stage] != pass_q[stage]) state_linked = 1'b0;
      if (pass_q[stage].search && !pass_q[stage].access) state_linked = 1'b0;
      if (pass_q[stage].stepping && !pass_q[stage].search) state_linked = 1'b0;
      if (pass_q[stage].access && (!running_q ||
                                   pass_q[stage].slot != slot_q - SLOT_W'(stage + 1))) begin
        state_linked = 1'b0;
      end
      if (pass_q[stage].access && AddrW'(pass_q[stage].slot) == watch_q) begin
        pending_write = 1'b1;
        if (stage < PairWriteStage) pending_pair_write = 1'b1;
      end
    end
    if (issued_q && !written_q && !pending_write) state_linked = 1'b0;
    if (issued_q && !pair_written_q && !pending_pair_write) state_linked = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (CheckState) begin
        delay_state_linked : assert (state_linked);
        ram_ports_of_pass : assert (ports_ok);
        load_replaces_read : assert (!load_hit || load_data_ok);
        load_replaces_pair : assert (!load_hit_q || load_pair_ok);
        read_one_period_after_write :
        assert (!watch_read || !issued_q || (written_q && age_q == ReadAge &&
                                             pair_written_q && pair_age_q == PairReadAge));
        state_read_is_last_write :
        assert (!watch_data || !written_q || state_rdata == written_state_q);
        pair_read_is_last_write :
        assert (!watch_data || !pair_written_q || pair_rdata == written_pair_q);
      end
      if (CheckIdle) begin
        idle_pass_keeps_state : assert (!idle_pass || state_wdata == idle_state);
        idle_pass_without_move :
        assert (!idle_pair_pass || read_moved || read_offset != '0 ||
                u_dut.pair_next_q == read_pair_term);
      end
    end
  end

`ifndef FORMAL
  ram_ports_of_pass_sva :
  assert property (@(posedge clk) disable iff (!rst_n) ports_ok);

  load_replaces_read_sva :
  assert property (@(posedge clk) disable iff (!rst_n) load_hit |-> load_data_ok);

  load_replaces_pair_sva :
  assert property (@(posedge clk) disable iff (!rst_n) load_hit |=> load_pair_ok);

  read_one_period_after_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_read && issued_q |-> written_q && age_q == ReadAge && pair_written_q &&
      pair_age_q == PairReadAge);

  state_read_is_last_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_read && written_q |=> state_rdata == written_state_q);

  pair_read_is_last_write_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_read && pair_written_q |=> pair_rdata == written_pair_q);

  idle_pass_keeps_state_sva :
  assert property (@(posedge clk) disable iff (!rst_n) idle_pass |-> state_wdata == idle_state);

  idle_pass_without_move_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle_pair_pass && !read_moved && read_offset == '0 |-> u_dut.pair_next_q == read_pair_term);
`endif

endmodule
