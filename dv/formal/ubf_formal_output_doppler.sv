// Formal harness: the commands and responses of the compounding engine with
// Doppler members. Every command of a filtered member leaves on AW twice, raw
// and then copied to the filtered block with the same tag and length, and
// every other command once, all in the writer's order. The writer gets one
// response per command, for a pair only with the second B response and with
// both errors ORed. The engine's read side and slot record are cut out. The
// beats on W are the subject of doppler_beats.sby.
module ubf_formal_output_doppler
  import ubf_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    // Free line source
    input logic                       open_i,
    input logic                       open_doppler_i,
    input logic [        ANGLE_W-1:0] open_angle_i,
    input logic [                1:0] open_taps_i,
    input logic [                1:0] open_beats_i,
    input logic [     AXI_ADDR_W-1:0] open_base_i,
    input logic [    AXI_ADDR_W-1:12] open_doppler_base_i,
    // Free writer
    input logic                       command_i,
    input logic [CONTEXT_INDEX_W-1:0] command_ctx_i,
    input logic                       command_header_i,
    input logic [                1:0] command_len_i,
    input logic [     AXI_ADDR_W-1:4] command_addr_i,
    input logic                       beat_i,
    // Free AXI side
    input logic                       aw_ready_i,
    input logic                       w_ready_i,
    input logic                       b_valid_i,
    input logic                       b_error_i,
    // Free read side, for the twin only
    input logic                       rd_cmd_ready_i,
    input logic                       rd_beat_i,
    input logic                       rd_error_i,
    input logic [     AXI_DATA_W-1:0] rd_data_i
);

  localparam ubf_cfg_t Cfg = UBF_PROOF;
  localparam int unsigned PageLow = 12;
  localparam int unsigned ExpectDepth = 16;
  localparam int unsigned ExpectW = 4;
  localparam int unsigned BurstQueueDepth = 8;
  localparam int unsigned BurstQueueW = 3;
  localparam int unsigned CountW = 6;

  typedef struct packed {
    logic [2:0]                 reserved;
    logic                       header;
    logic [CONTEXT_INDEX_W-1:0] ctx;
    logic [FIRING_INDEX_W-1:0]  firing_index;
  } tag_t;

  // A burst the engine must send, in order: each command as the writer gave
  // it, and after it its copy for a filtered member
  typedef struct packed {
    logic [WR_TAG_W-1:0] tag;
    logic [7:0]          len;
    logic                copy;
    logic                pair;
  } expect_t;

  // Design under test
  ubf_line_ctx_t [CONTEXTS-1:0] line_ctx;
  ubf_line_open_t line_open;
  ubf_line_end_t line_end;
  logic line_cmd_valid;
  logic line_cmd_ready;
  ubf_wr_cmd_t line_cmd;
  logic line_data_valid;
  logic line_data_ready;
  ubf_wr_data_t line_data;
  logic line_resp_valid;
  ubf_wr_resp_t line_resp;
  logic wr_cmd_valid;
  ubf_wr_cmd_t wr_cmd;
  logic wr_data_valid;
  ubf_wr_data_t wr_data;
  logic wr_resp_valid;
  ubf_wr_resp_t wr_resp;
  ubf_events_t events;
  logic busy;
  logic [CONTEXTS-1:0][LINE_BEATS_W-1:0] sums_ready;
  logic [CONTEXTS-1:0] sums_done;
  logic rd_cmd_valid;
  ubf_rd_cmd_t rd_cmd;
  logic rd_data_valid;
  ubf_rd_data_t rd_data;

  ubf_compound #(
      .Cfg        (Cfg),
      .RecordSlots(4)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .line_ctx_i     (line_ctx),
      .line_open_i    (line_open),
      .line_end_i     (line_end),
      .sums_ready_o   (sums_ready),
      .sums_done_o    (sums_done),
      .wr_cmd_valid_i (line_cmd_valid),
      .wr_cmd_ready_o (line_cmd_ready),
      .wr_cmd_i       (line_cmd),
      .wr_data_valid_i(line_data_valid),
      .wr_data_ready_o(line_data_ready),
      .wr_data_i      (line_data),
      .wr_resp_valid_o(line_resp_valid),
      .wr_resp_o      (line_resp),
      .wr_cmd_valid_o (wr_cmd_valid),
      .wr_cmd_ready_i (aw_ready_i),
      .wr_cmd_o       (wr_cmd),
      .wr_data_valid_o(wr_data_valid),
      .wr_data_ready_i(w_ready_i),
      .wr_data_o      (wr_data),
      .wr_resp_valid_i(wr_resp_valid),
      .wr_resp_i      (wr_resp),
      .rd_cmd_valid_o (rd_cmd_valid),
      .rd_cmd_ready_i (rd_cmd_ready_i),
      .rd_cmd_o       (rd_cmd),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_i      (rd_data),
      .events_o       (events),
      .busy_o         (busy)
  );

  function automatic logic [CONTEXT_INDEX_W-1:0] tag_ctx(input logic [WR_TAG_W-1:0] tag);
    tag_t fields;
    fields = tag_t'(tag);
    return fields.ctx;
  endfunction

  function automatic logic tag_header(input logic [WR_TAG_W-1:0] tag);
    tag_t fields;
    fields = tag_t'(tag);
    return fields.header;
  endfunction

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

`ifdef FORMAL
  reset_first_cycle :
  assume property (@(posedge clk) rst_n == started_q);
`endif

  // ---------------------------------------------------------------------------
  // Lines, reserved in context order on a free context and opened two cycles
  // later, as in the compounding order proof. Lines are plain or Doppler
  // members, filtered or not, with T = 2 to 4 and one to four data beats.
  // Accumulating lines are left out: they take the same path as plain lines
  // for commands and responses.
  // ---------------------------------------------------------------------------

  // Scoreboard, filled below
  expect_t [ExpectDepth-1:0] expect_q;
  logic [ExpectW-1:0] expect_tail_q;
  logic [ExpectW-1:0] aw_ptr_q;
  logic [ExpectW-1:0] b_ptr_q;

  logic [CONTEXTS-1:0] live_q;
  logic [CONTEXTS-1:0][CONTEXTS-1:0] older_q;
  logic [CONTEXTS-1:0] header_sent_q;
  // A data burst of the line taken by the engine and not yet answered
  logic [CONTEXTS-1:0] data_open;
  logic [CONTEXTS-1:0][2:0] sent_q;
  logic [CONTEXTS-1:0][2:0] beats_q;
  logic [CONTEXTS-1:0] data_closed_q;
  logic [CONTEXT_INDEX_W-1:0] next_ctx_q;
  logic opens;
  logic reserve_q;
  logic [CONTEXT_INDEX_W-1:0] reserve_ctx_q;
  logic open_q;
  logic [CONTEXT_INDEX_W-1:0] open_ctx_q;
  logic [CONTEXTS-1:0] pending_open;
  logic [CONTEXTS-1:0] releases;
  logic [CONTEXTS-1:0] filtered;
  tag_t in_tag;
  tag_t out_tag;
  tag_t resp_tag;

  assign opens = open_i && !live_q[next_ctx_q];

  always_comb begin
    pending_open = '0;
    if (reserve_q) pending_open[reserve_ctx_q] = 1'b1;
    if (open_q) pending_open[open_ctx_q] = 1'b1;
    for (int ctx = 0; ctx < CONTEXTS; ctx++) filtered[ctx] = line_filtered(line_ctx[ctx]);
  end

  always_comb begin
    line_open = '0;
    line_open.valid = open_q;
    line_open.ctx = open_ctx_q;
    line_open.address = {line_ctx[open_ctx_q].settings.output_base[AXI_ADDR_W-1:4], 4'b0};
    line_open.beats = LINE_BEATS_W'(beats_q[open_ctx_q]);
    line_end = '0;
  end

  // The writer's response to a header releases its line
  assign resp_tag = tag_t'(line_resp.tag);

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      releases[ctx] = line_resp_valid && resp_tag.header && resp_tag.ctx == CONTEXT_INDEX_W'(ctx);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      older_q <= '0;
      next_ctx_q <= '0;
      line_ctx <= '0;
      beats_q <= '0;
      reserve_q <= 1'b0;
      reserve_ctx_q <= '0;
      open_q <= 1'b0;
      open_ctx_q <= '0;
    end else begin
      reserve_q <= opens;
      reserve_ctx_q <= next_ctx_q;
      open_q <= reserve_q;
      open_ctx_q <= reserve_ctx_q;
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        for (int other = 0; other < CONTEXTS; other++) begin
          if (releases[other]) older_q[ctx][other] <= 1'b0;
        end
        if (releases[ctx]) live_q[ctx] <= 1'b0;
      end
      if (opens) begin
        live_q[next_ctx_q] <= 1'b1;
        older_q[next_ctx_q] <= live_q & ~releases;
        next_ctx_q <= next_ctx_q + 1'b1;
        beats_q[next_ctx_q] <= 3'(open_beats_i) + 1'b1;
        line_ctx[next_ctx_q] <= '0;
        line_ctx[next_ctx_q].firing_index <= 10'(next_ctx_q);
        line_ctx[next_ctx_q].angle <= open_angle_i;
        line_ctx[next_ctx_q].doppler <= open_doppler_i;
        line_ctx[next_ctx_q].settings.output_base <= open_base_i;
        line_ctx[next_ctx_q].settings.doppler_base <= open_doppler_base_i;
        line_ctx[next_ctx_q].settings.decimation <= DECIM_W'(2);
        line_ctx[next_ctx_q].settings.wall_taps <= (open_taps_i == 2'd0) ? WALL_TAPS_W'(4) :
            WALL_TAPS_W'(open_taps_i) + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writer: data bursts of a line in line order, up to its expected beats,
  // then its header once every data burst of the line is answered, headers
  // in line order. A command is held until taken. Bursts are one to four
  // beats, and none crosses a 4 KB boundary.
  // ---------------------------------------------------------------------------

  logic command_legal;
  logic command_taken;
  logic [3:0] sent_after;
  logic [AXI_ADDR_W-1:0] command_addr;

  assign command_taken = line_cmd_valid && line_cmd_ready;
  assign in_tag = tag_t'(line_cmd.tag);
  assign out_tag = tag_t'(wr_cmd.tag);
  assign sent_after = 4'(sent_q[command_ctx_i]) + 4'(command_len_i) + 1'b1;
  assign command_addr = {command_addr_i, 4'b0};

  // The scoreboard keeps room for the bursts in flight
  assign command_legal =
      32'(ExpectW'(expect_tail_q - b_ptr_q)) + (line_cmd_valid ? 2 : 0) <= ExpectDepth - 8 &&
      live_q[command_ctx_i] && !pending_open[command_ctx_i] &&
      !header_sent_q[command_ctx_i] &&
      !(line_cmd_valid && in_tag.ctx == command_ctx_i && in_tag.header) &&
      (command_header_i ?
       ((older_q[command_ctx_i] & live_q & ~header_sent_q) == '0 &&
        !data_open[command_ctx_i] &&
        !(line_cmd_valid && in_tag.ctx == command_ctx_i)) :
       (!data_closed_q[command_ctx_i] && sent_after <= 4'(beats_q[command_ctx_i]) &&
        {1'b0, command_addr[11:4]} + 9'(command_len_i) + 9'd1 <= 9'd256))
`ifndef FORMAL
      // In the twin the reader runs, so a filtered member's bursts wait for
      // their history and its header for all its reads, as in the writer.
      // The proof cuts the reader, and its bursts and header may go at any
      // time.
      && (!filtered[command_ctx_i] || (command_header_i ? sums_done[command_ctx_i] :
          {1'b0, sums_ready[command_ctx_i]} >= LINE_BEATS_W'(sent_after)))
`endif
      ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_cmd_valid <= 1'b0;
      line_cmd <= '0;
      sent_q <= '0;
      data_closed_q <= '0;
      header_sent_q <= '0;
    end else begin
      if (opens) begin
        sent_q[next_ctx_q] <= '0;
        data_closed_q[next_ctx_q] <= 1'b0;
        header_sent_q[next_ctx_q] <= 1'b0;
      end
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (releases[ctx]) header_sent_q[ctx] <= 1'b0;
      end
      if (!line_cmd_valid || line_cmd_ready) begin
        line_cmd_valid <= command_i && command_legal;
        line_cmd.addr <= command_header_i ? line_ctx[command_ctx_i].settings.output_base :
                                            command_addr;
        line_cmd.len <= command_header_i ? '0 : 8'(command_len_i);
        line_cmd.tag <= WR_TAG_W'({4'b0, command_header_i, command_ctx_i, 10'(command_ctx_i)});
        if (command_i && command_legal) begin
          if (command_header_i) header_sent_q[command_ctx_i] <= 1'b1;
          else begin
            sent_q[command_ctx_i] <= 3'(sent_after);
            data_closed_q <= data_closed_q | older_q[command_ctx_i];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scoreboard of the bursts the engine must send, in order, filled as the
  // engine takes each command
  // ---------------------------------------------------------------------------

  expect_t raw_expect;
  expect_t copy_expect;
  logic in_filtered;

  assign in_filtered = filtered[in_tag.ctx];

  always_comb begin
    raw_expect.tag = line_cmd.tag;
    raw_expect.len = line_cmd.len;
    raw_expect.copy = 1'b0;
    raw_expect.pair = in_filtered;
    copy_expect = raw_expect;
    copy_expect.copy = 1'b1;
  end

  // Where each line's header sits in the scoreboard, from its command to the
  // release
  logic [CONTEXTS-1:0] header_taken_q;
  logic [CONTEXTS-1:0][ExpectW-1:0] header_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_taken_q <= '0;
      header_pos_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
        if (releases[ctx]) header_taken_q[ctx] <= 1'b0;
      end
      if (command_taken && in_tag.header) begin
        header_taken_q[in_tag.ctx] <= 1'b1;
        header_pos_q[in_tag.ctx] <= expect_tail_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_tail_q <= '0;
    end else if (command_taken) begin
      expect_q[expect_tail_q] <= raw_expect;
      if (in_filtered) expect_q[expect_tail_q+1'b1] <= copy_expect;
      expect_tail_q <= expect_tail_q + (in_filtered ? ExpectW'(2) : ExpectW'(1));
    end
  end

  always_comb begin
    data_open = '0;
    for (int entry = 0; entry < ExpectDepth; entry++) begin
      tag_t entry_tag;
      entry_tag = tag_t'(expect_q[b_ptr_q+ExpectW'(entry)].tag);
      if (ExpectW'(entry) < ExpectW'(expect_tail_q - b_ptr_q) && !entry_tag.header) begin
        data_open[entry_tag.ctx] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Writer beats: zero, in the order of the commands the engine has taken,
  // with last on the last beat of each burst. They only time the write path
  // here.
  // ---------------------------------------------------------------------------

  logic [BurstQueueDepth-1:0][1:0] burst_len_q;
  logic [BurstQueueW-1:0] burst_head_q;
  logic [BurstQueueW-1:0] burst_tail_q;
  logic [BurstQueueW:0] bursts_q;
  logic [1:0] burst_beat_q;
  logic beat_load;
  logic beat_presented;
  logic beat_burst_last;

  assign beat_load = !line_data_valid || line_data_ready;
  assign beat_presented = beat_load && beat_i && bursts_q != '0;
  assign beat_burst_last = burst_beat_q == burst_len_q[burst_head_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_data_valid <= 1'b0;
      line_data <= '0;
      burst_head_q <= '0;
      burst_tail_q <= '0;
      bursts_q <= '0;
      burst_beat_q <= '0;
    end else begin
      if (command_taken) burst_tail_q <= burst_tail_q + 1'b1;
      if (beat_presented) begin
        burst_beat_q <= beat_burst_last ? '0 : burst_beat_q + 1'b1;
        if (beat_burst_last) burst_head_q <= burst_head_q + 1'b1;
      end
      bursts_q <= bursts_q + (BurstQueueW + 1)'(command_taken) -
          (BurstQueueW + 1)'(beat_presented && beat_burst_last);
      if (beat_load) begin
        line_data_valid <= beat_presented;
        line_data.data <= '0;
        line_data.last <= beat_burst_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (command_taken) burst_len_q[burst_tail_q] <= line_cmd.len[1:0];
  end

  // ---------------------------------------------------------------------------
  // Read side, in the twin only: R in order, one burst length per read
  // ---------------------------------------------------------------------------

`ifdef FORMAL
  assign rd_data_valid = 1'b0;
  assign rd_data = '0;
`else
  logic [15:0][3:0] read_len_q;
  logic [3:0] read_head_q;
  logic [3:0] read_tail_q;
  logic [4:0] reads_q;
  logic [3:0] read_beat_q;
  logic read_taken;
  logic read_burst_done;

  assign read_taken = rd_cmd_valid && rd_cmd_ready_i;
  assign rd_data_valid = rd_beat_i && reads_q != '0;
  assign read_burst_done = rd_data_valid && read_beat_q == read_len_q[read_head_q];

  always_comb begin
    rd_data = '0;
    rd_data.data = rd_data_i;
    rd_data.error = rd_error_i;
    rd_data.last = read_burst_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_head_q <= '0;
      read_tail_q <= '0;
      reads_q <= '0;
      read_beat_q <= '0;
    end else begin
      if (read_taken) read_tail_q <= read_tail_q + 1'b1;
      if (read_burst_done) read_head_q <= read_head_q + 1'b1;
      reads_q <= reads_q + 5'(read_taken) - 5'(read_burst_done);
      if (rd_data_valid) read_beat_q <= read_burst_done ? '0 : read_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read_taken) read_len_q[read_tail_q] <= rd_cmd.len;
  end
`endif

  // ---------------------------------------------------------------------------
  // AXI side, as output_axi_write.sby proves the AXI master: each command is
  // answered once, in order, with its tag. AW and W ready are free.
  // ---------------------------------------------------------------------------

  logic aw_taken;
  logic b_legal;
  logic raw_error_q;
  expect_t aw_expect;
  expect_t b_expect;

  assign aw_taken = wr_cmd_valid && aw_ready_i;

  // A filtered burst lies at D + line_slot * OUTPUT_STRIDE with D =
  // DOPPLER_BASE[31:12] * 4096 + OUTPUT_BASE[11:0] (Interface specification,
  // section Doppler firing), so it sits as far above its raw burst as D above
  // OUTPUT_BASE, in whole 4 KB pages
  logic [AXI_ADDR_W-1:0] last_aw_addr_q;

  function automatic logic [AXI_ADDR_W-1:0] copy_address(input logic [AXI_ADDR_W-1:0] raw,
                                                         input logic [CONTEXT_INDEX_W-1:0] ctx);
    logic [AXI_ADDR_W-1:0] moved;
    moved = raw;
    moved[AXI_ADDR_W-1:PageLow] = raw[AXI_ADDR_W-1:PageLow] +
        line_ctx[ctx].settings.doppler_base -
        line_ctx[ctx].settings.output_base[AXI_ADDR_W-1:PageLow];
    return moved;
  endfunction

  always_ff @(posedge clk) begin
    if (aw_taken) last_aw_addr_q <= wr_cmd.addr;
  end
  assign aw_expect = expect_q[aw_ptr_q];
  assign b_expect = expect_q[b_ptr_q];
`ifdef FORMAL
  // The proof also lets B come before the burst's last W beat, which only
  // widens the environment, and keeps the beat path out of its cone
  assign b_legal = b_ptr_q != aw_ptr_q;
`else
  // The twin answers a burst once its AW has been taken and its last W beat
  // has gone, as AXI requires
  logic [ExpectW-1:0] w_ptr_q;

  assign b_legal = b_ptr_q != aw_ptr_q && b_ptr_q != w_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_ptr_q <= '0;
    else if (wr_data_valid && w_ready_i && wr_data.last) w_ptr_q <= w_ptr_q + 1'b1;
  end
`endif

  always_comb begin
    wr_resp_valid = b_valid_i && b_legal;
    wr_resp.error = b_error_i;
    wr_resp.tag = b_expect.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr_q <= '0;
      b_ptr_q <= '0;
      raw_error_q <= 1'b0;
    end else begin
      if (aw_taken) aw_ptr_q <= aw_ptr_q + 1'b1;
      if (wr_resp_valid) begin
        b_ptr_q <= b_ptr_q + 1'b1;
        if (b_expect.pair && !b_expect.copy) raw_error_q <= b_error_i;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction helpers
  // ---------------------------------------------------------------------------

  localparam int unsigned CommandDepth = 2;

  logic [1:0] command_count;
  logic [ExpectW-1:0] aw_window;
  logic [ExpectW-1:0] b_window;
  logic [ExpectW-1:0] tail_window;
  logic commands_linked;
  logic expect_linked;
  logic contexts_linked;

  assign command_count = 2'(u_dut.u_command_queue.count_q);
  assign aw_window = aw_ptr_q - b_ptr_q;
  assign tail_window = expect_tail_q - b_ptr_q;

  // The commands not yet on AW are those of the engine's command queue,
  // oldest first, and then a copy still waiting in the copy register. The
  // registered ready never lets a command in beside a waiting copy or into a
  // full queue.
  always_comb begin
    ubf_wr_cmd_t copy_entry;
    expect_t copy_expect_entry;
    commands_linked = command_count <= 2'(CommandDepth) &&
        u_dut.u_command_queue.write_pointer_q ==
        u_dut.u_command_queue.read_pointer_q + 1'(command_count) &&
        u_dut.commands_held_q == command_count &&
        aw_window <= tail_window &&
        ExpectW'(expect_tail_q - aw_ptr_q) ==
        ExpectW'(command_count) + ExpectW'(u_dut.u_doppler.copy_valid_q) &&
        (!u_dut.command_room_q || (!u_dut.u_doppler.copy_valid_q && command_count < 2'd2));
    for (int entry = 0; entry < CommandDepth; entry++) begin
      ubf_wr_cmd_t queued;
      expect_t expected;
      queued = u_dut.u_command_queue.storage_q[u_dut.u_command_queue.read_pointer_q + 1'(entry)];
      expected = expect_q[aw_ptr_q+ExpectW'(entry)];
      if (2'(entry) < command_count &&
          (queued.tag != expected.tag || queued.len != expected.len)) begin
        commands_linked = 1'b0;
      end
      // A queued copy lies where its raw burst, just before it, points
      if (2'(entry) < command_count && expected.copy &&
          queued.addr != copy_address(entry == 0 ? last_aw_addr_q :
              u_dut.u_command_queue.storage_q[u_dut.u_command_queue.read_pointer_q].addr,
              tag_ctx(expected.tag))) begin
        commands_linked = 1'b0;
      end
    end
    copy_entry = u_dut.u_doppler.copy_q;
    copy_expect_entry = expect_q[aw_ptr_q+ExpectW'(command_count)];
    if (u_dut.u_doppler.copy_valid_q && (!copy_expect_entry.copy ||
        copy_entry.tag != copy_expect_entry.tag || copy_entry.len != copy_expect_entry.len ||
        copy_entry.addr != copy_address(command_count == '0 ? last_aw_addr_q :
            u_dut.u_command_queue.storage_q[u_dut.u_command_queue.read_pointer_q +
                                            1'(command_count - 1'b1)].addr,
            tag_ctx(copy_expect_entry.tag)))) begin
      commands_linked = 1'b0;
    end
  end

  logic [CONTEXTS-1:0] header_in_window;

  always_comb begin
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      header_in_window[ctx] = ExpectW'(header_pos_q[ctx] - b_ptr_q) < tail_window;
    end
  end

  // The bursts not yet answered are the commands in order, each filtered
  // member's raw burst right before its copy, all of live lines whose
  // filtered flag the engine holds. The engine's pair response state follows
  // the harness's.
  always_comb begin
    expect_linked = 32'(tail_window) <= ExpectDepth - 6 && aw_window <= tail_window &&
        (!line_cmd_valid || 32'(tail_window) <= ExpectDepth - 8) &&
        u_dut.u_doppler.response_copy_q == (tail_window != '0 && b_expect.copy) &&
        (!u_dut.u_doppler.response_copy_q || u_dut.u_doppler.response_error_q == raw_error_q);
    for (int entry = 0; entry < ExpectDepth; entry++) begin
      expect_t here;
      expect_t next;
      tag_t here_tag;
      here = expect_q[b_ptr_q+ExpectW'(entry)];
      next = expect_q[b_ptr_q+ExpectW'(entry+1)];
      here_tag = tag_t'(here.tag);
      if (ExpectW'(entry) < tail_window) begin
        // A line's data bursts come before its header, and its header and
        // the header's copy last
        if (!header_taken_q[here_tag.ctx]) begin
          if (here_tag.header) expect_linked = 1'b0;
        end else if (header_in_window[here_tag.ctx]) begin
          if (here_tag.header ?
              ExpectW'(b_ptr_q + ExpectW'(entry)) !=
              header_pos_q[here_tag.ctx] + ExpectW'(here.copy) :
              ExpectW'(entry) >= ExpectW'(header_pos_q[here_tag.ctx] - b_ptr_q)) begin
            expect_linked = 1'b0;
          end
        end else if (!(entry == 0 && here_tag.header && here.copy)) begin
          expect_linked = 1'b0;
        end
        if (here.pair != filtered[here_tag.ctx] || !live_q[here_tag.ctx] ||
            pending_open[here_tag.ctx] || u_dut.filtered_q[here_tag.ctx] != here.pair ||
            here_tag.reserved != '0 || (here.copy && !here.pair)) begin
          expect_linked = 1'b0;
        end
        if (here.pair && !here.copy && (ExpectW'(entry + 1) >= tail_window || !next.copy ||
            next.tag != here.tag || next.len != here.len)) begin
          expect_linked = 1'b0;
        end
        if (entry != 0 && here.copy) begin
          expect_t previous;
          previous = expect_q[b_ptr_q+ExpectW'(entry-1)];
          if (previous.copy || !previous.pair || previous.tag != here.tag) expect_linked = 1'b0;
        end
      end
    end
  end

  // The engine's per-line facts follow the contexts a cycle late, and so
  // does the page offset of a filtered block. A data burst not yet answered
  // keeps its line's header back.
  always_comb begin
    contexts_linked = !(open_q && reserve_q && open_ctx_q == reserve_ctx_q) &&
        (!reserve_q || live_q[reserve_ctx_q]) && (!open_q || live_q[open_ctx_q]) &&
        (!line_cmd_valid || (live_q[in_tag.ctx] && !pending_open[in_tag.ctx] &&
                             in_tag.reserved == '0 &&
                             (in_tag.header ? line_cmd.len == '0 && header_sent_q[in_tag.ctx] :
                                              !header_sent_q[in_tag.ctx])));
    for (int ctx = 0; ctx < CONTEXTS; ctx++) begin
      if (!(reserve_q && reserve_ctx_q == CONTEXT_INDEX_W'(ctx)) &&
          (u_dut.filtered_q[ctx] != filtered[ctx] ||
           u_dut.u_doppler.page_offset_q[ctx] != line_ctx[ctx].settings.doppler_base -
           line_ctx[ctx].settings.output_base[AXI_ADDR_W-1:PageLow])) begin
        contexts_linked = 1'b0;
      end
      if (header_sent_q[ctx] && data_open[ctx]) contexts_linked = 1'b0;
      // A header taken is in the scoreboard, or only its copy is left
      if (header_taken_q[ctx] && !(live_q[ctx] && header_sent_q[ctx] && !pending_open[ctx] &&
          !(line_cmd_valid && in_tag.ctx == CONTEXT_INDEX_W'(ctx)) &&
          ((header_in_window[ctx] && !expect_q[header_pos_q[ctx]].copy &&
            tag_header(expect_q[header_pos_q[ctx]].tag) &&
            tag_ctx(expect_q[header_pos_q[ctx]].tag) == CONTEXT_INDEX_W'(ctx)) ||
           (u_dut.u_doppler.response_copy_q && header_pos_q[ctx] == b_ptr_q - 1'b1 &&
            tag_ctx(b_expect.tag) == CONTEXT_INDEX_W'(ctx) && tag_header(b_expect.tag))))) begin
        contexts_linked = 1'b0;
      end
      if (!live_q[ctx] && header_sent_q[ctx]) begin
        contexts_linked = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n && started_q) begin
      // AW: the commands in the writer's order, the copy of a filtered
      // member's command right after it with its tag and length, in the
      // filtered block at the raw burst's place in its 4 KB page
`ifndef OD_RESP_ONLY
      aw_in_order :
      assert (!aw_taken || (aw_ptr_q != expect_tail_q &&
          wr_cmd.tag == aw_expect.tag && wr_cmd.len == aw_expect.len));
      copy_in_filtered_block :
      assert (!aw_taken || !aw_expect.copy || wr_cmd.addr == copy_address(last_aw_addr_q,
          tag_ctx(aw_expect.tag)));

`endif
`ifndef OD_AW_ONLY
      // Responses: one for each command, for a pair with the second B
      // response, carrying the command's tag and both errors ORed
      response_of_command :
      assert (line_resp_valid == (wr_resp_valid && !(b_expect.pair && !b_expect.copy)));
      response_tag : assert (!line_resp_valid || line_resp.tag == b_expect.tag);
      response_error :
      assert (!line_resp_valid ||
          line_resp.error == (b_error_i || (b_expect.copy && raw_error_q)));

`endif
`ifndef OD_RESP_ONLY
      commands_link : assert (commands_linked);
`endif
      expect_link : assert (expect_linked);
      contexts_link : assert (contexts_linked);
    end
  end

`ifndef FORMAL
  aw_in_order_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && aw_taken |-> aw_ptr_q != expect_tail_q && wr_cmd.tag == aw_expect.tag &&
      wr_cmd.len == aw_expect.len);

  copy_in_filtered_block_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && aw_taken && aw_expect.copy |->
      wr_cmd.addr == copy_address(last_aw_addr_q, tag_ctx(aw_expect.tag)));

  response_of_command_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q |-> line_resp_valid == (wr_resp_valid && !(b_expect.pair && !b_expect.copy)));

  response_tag_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && line_resp_valid |-> line_resp.tag == b_expect.tag);

  response_error_sva :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_q && line_resp_valid |->
      line_resp.error == (b_error_i || (b_expect.copy && raw_error_q)));

  commands_link_sva :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> commands_linked);

  expect_link_sva :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> expect_linked);

  contexts_link_sva :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> contexts_linked);
`endif

  // A filtered member's header answered after both of its B responses
  pair_header_answered :
  cover property (@(posedge clk) disable iff (!rst_n)
      line_resp_valid && b_expect.copy && tag_header(b_expect.tag));

endmodule
