// APB bridge unit test: random clock ratios, each reset alone in mid-access, and the
// first access after each reset.
module tb_apb_bridge;
  import ubf_pkg::*;

  localparam int unsigned Words = 64;
  localparam int unsigned ErrorBase = 16'h0100;
  localparam int unsigned WatchdogPicoseconds = 60_000_000;

  logic pclk = 1'b0;
  logic clk = 1'b0;
  logic presetn = 1'b1;
  logic rst_n = 1'b1;
  apb_req_t apb_req = '0;
  apb_resp_t apb_resp;
  ubf_reg_req_t reg_req;
  ubf_reg_rsp_t reg_rsp = '0;

  // Half periods are kept even and every stimulus change falls on an odd time, so no
  // input ever moves on a clock edge.
  int unsigned pclk_half = 10;
  int unsigned clk_half = 6;
  bit in_transfer = 1'b0;

  always #(pclk_half) pclk = !pclk;
  always #(clk_half) clk = !clk;

  ubf_apb_bridge u_dut (
      .pclk      (pclk),
      .presetn   (presetn),
      .apb_req_i (apb_req),
      .apb_resp_o(apb_resp),
      .clk       (clk),
      .rst_n     (rst_n),
      .reg_req_o (reg_req),
      .reg_rsp_i (reg_rsp)
  );

  int unsigned errors = 0;

  function automatic void fail(input string message);
    $display("TEST FAILED: %s (time %0t)", message, $time);
    errors++;
    $fatal(1, message);
  endfunction

  initial begin
    #(WatchdogPicoseconds);
    fail("watchdog");
  end

  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strb);
    logic [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[b*8+:8] = new_value[b*8+:8];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Core-side register model with random latency
  // ---------------------------------------------------------------------------

  typedef struct {
    bit write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic [3:0] strb;
  } access_t;

  typedef struct {
    access_t access;
    time answered;
  } core_access_t;

  logic [31:0] memory[Words];
  core_access_t received[$];
  int unsigned latency_q = 0;
  int unsigned max_latency = 5;
  logic busy_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_rsp <= '0;
      busy_q  <= 1'b0;
    end else begin
      reg_rsp.ready <= 1'b0;
      if (reg_req.valid && !busy_q && !reg_rsp.ready) begin
        busy_q <= 1'b1;
        latency_q <= $urandom_range(0, max_latency);
      end else if (busy_q) begin
        if (latency_q == 0) begin
          busy_q <= 1'b0;
          reg_rsp.ready <= 1'b1;
          reg_rsp.error <= reg_req.addr >= 16'(ErrorBase);
          reg_rsp.rdata <= '0;
          received.push_back('{'{reg_req.write, reg_req.addr, reg_req.wdata, reg_req.strb}, $time});
          if (reg_req.addr < 16'(ErrorBase)) begin
            if (reg_req.write) begin
              memory[reg_req.addr[7:2]] <=
                  merge(memory[reg_req.addr[7:2]], reg_req.wdata, reg_req.strb);
            end else begin
              reg_rsp.rdata <= memory[reg_req.addr[7:2]];
            end
          end
        end else begin
          latency_q <= latency_q - 1;
        end
      end
    end
  end

  // The core-side request must be quiet while rst_n is low.
  always @(posedge clk) if (!rst_n && reg_req.valid) fail("reg_req valid in reset");
  always @(posedge pclk) if (!presetn && apb_resp.pready) fail("pready in reset");

  // ---------------------------------------------------------------------------
  // APB master and scoreboard
  // ---------------------------------------------------------------------------

  typedef enum {
    Completed,
    Aborted
  } outcome_e;

  typedef struct {
    access_t access;
    bit may_drop;
    time issued;
  } sent_t;

  logic [31:0] expected[Words];
  sent_t sent[$];
  int unsigned completed = 0;
  int unsigned dropped = 0;

  // One APB transfer. A presetn reset aborts it; the caller then resolves the word.
  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                              output outcome_e outcome);
    outcome = Completed;
    in_transfer = 1'b1;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = write;
    apb_req.paddr = addr;
    apb_req.pwdata = wdata;
    apb_req.pstrb = write ? strb : 4'b0000;
    apb_req.pprot = 3'b010;
    @(posedge pclk);
    #1;
    if (!presetn) outcome = Aborted;
    apb_req.penable = 1'b1;
    while (outcome == Completed) begin
      @(posedge pclk);
      if (!presetn) begin
        outcome = Aborted;
      end else if (apb_resp.pready) begin
        rdata  = apb_resp.prdata;
        slverr = apb_resp.pslverr;
        break;
      end
    end
    in_transfer = 1'b0;
    #1;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  // Checked access: known outcome, updates the expected memory.
  task automatic checked_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                                input logic [3:0] strb, input bit expect_error_link);
    logic [31:0] rdata;
    bit slverr;
    outcome_e outcome;
    bit error_expected;
    error_expected = expect_error_link || addr >= 16'(ErrorBase);
    if (!expect_error_link) begin
      sent.push_back('{'{write, addr, wdata, write ? strb : 4'b0}, 1'b0, $time});
    end
    apb_transfer(write, addr, wdata, strb, rdata, slverr, outcome);
    if (outcome != Completed) fail("access aborted without a reset");
    if (slverr != error_expected) begin
      fail($sformatf(
           "addr %h write %0d: pslverr %0d, expected %0d", addr, write, slverr, error_expected));
    end
    if (!error_expected) begin
      if (write) expected[addr[7:2]] = merge(expected[addr[7:2]], wdata, strb);
      else if (rdata != expected[addr[7:2]]) begin
        fail($sformatf("read %h: %h, expected %h", addr, rdata, expected[addr[7:2]]));
      end
    end
    completed++;
  endtask

  task automatic random_access();
    bit write = $urandom_range(0, 1) == 1;
    logic [15:0] addr;
    if ($urandom_range(0, 9) == 0) addr = 16'(ErrorBase + 4 * $urandom_range(0, 63));
    else addr = 16'(4 * $urandom_range(0, Words - 1));
    checked_access(write, addr, $urandom(), 4'($urandom_range(0, 15)), 1'b0);
    repeat ($urandom_range(0, 3)) @(posedge pclk);
    #1;
  endtask

  // After an access was cut off, its word holds the old or the whole new value.
  task automatic resolve(input access_t access);
    logic [31:0] rdata;
    bit slverr;
    outcome_e outcome;
    logic [31:0] old_value;
    logic [31:0] new_value;
    if (!access.write || access.addr >= 16'(ErrorBase)) return;
    old_value = expected[access.addr[7:2]];
    new_value = merge(old_value, access.wdata, access.strb);
    sent.push_back('{'{1'b0, access.addr, 32'h0, 4'b0}, 1'b0, $time});
    apb_transfer(1'b0, access.addr, '0, '0, rdata, slverr, outcome);
    if (slverr || outcome != Completed) fail("read back after reset");
    if (rdata != old_value && rdata != new_value) begin
      fail($sformatf(
           "torn write at %h: %h, old %h, new %h", access.addr, rdata, old_value, new_value));
    end
    expected[access.addr[7:2]] = rdata;
  endtask

  // A core access can only be the APB access if it was answered after that access began
  function automatic bit carried(input sent_t apb, input core_access_t core);
    return apb.access.write == core.access.write && apb.access.addr == core.access.addr &&
        (!core.access.write || (apb.access.wdata == core.access.wdata &&
                                apb.access.strb == core.access.strb)) &&
        core.answered > apb.issued;
  endfunction

  // Every core access matches the next APB access in order; only cut-off ones may be missing.
  // A cut-off access can equal a later one, such as a cut read of 0014 that never left and
  // the checked read of 0014 after the reset, so the first match is not always the right
  // one. We mark from the back which tails of the two queues still pair up and take a
  // match only where the rest pairs up too.
  task automatic check_order();
    int sent_count = sent.size();
    int core_count = received.size();
    int width = core_count + 1;
    int sent_index = 0;
    int core_index = 0;
    bit pairs_up[];

    // pairs_up[i * width + j]: sent[i:$] and received[j:$] pair up
    pairs_up = new[(sent_count + 1) * width];
    for (int i = sent_count; i >= 0; i--) begin
      for (int j = core_count; j >= 0; j--) begin
        if (i == sent_count) pairs_up[i*width+j] = j == core_count;
        else
          pairs_up[i*width+j] = (sent[i].may_drop && pairs_up[(i+1)*width+j]) ||
              (j < core_count && carried(sent[i], received[j]) &&
               pairs_up[(i+1)*width+j+1]);
      end
    end

    // Pair from the front. When no pairing exists, every match is taken, so the report
    // names the first access out of order.
    while (core_index < core_count) begin
      if (sent_index == sent_count) fail("core access with no APB access");
      if (carried(sent[sent_index], received[core_index]) &&
          (!pairs_up[0] || pairs_up[(sent_index+1)*width+core_index+1])) begin
        sent_index++;
        core_index++;
      end else if (sent[sent_index].may_drop) begin
        sent_index++;
        dropped++;
      end else begin
        fail($sformatf("core access %h does not match APB access %h",
                       received[core_index].access.addr, sent[sent_index].access.addr));
      end
    end
    for (; sent_index < sent_count; sent_index++) begin
      if (!sent[sent_index].may_drop) fail("APB access never reached the core");
    end
    sent.delete();
    received.delete();
  endtask

  task automatic wait_quiet();
    repeat (40) @(posedge clk);
    repeat (10) @(posedge pclk);
    #1;
  endtask

  // A random write with one reset asserted at a random point of it. A write that
  // finishes before the reset stands as a normal write and leaves cut clear.
  task automatic write_with_reset(input bit core_reset, output access_t access, output bit slverr,
                                  output outcome_e outcome, output bit cut);
    logic [31:0] rdata;
    int unsigned delay = 2 * $urandom_range(0, 15 * (clk_half + pclk_half)) + 1;
    cut = 1'b0;
    access = '{1'b1, 16'(4 * $urandom_range(0, Words - 1)), $urandom(), 4'($urandom_range(1, 15))};
    sent.push_back('{access, 1'b1, $time});
    fork
      apb_transfer(access.write, access.addr, access.wdata, access.strb, rdata, slverr, outcome);
      begin
        #(delay);
        if ($time % 2 == 0) #1;
        if (in_transfer) begin
          if (core_reset) rst_n = 1'b0;
          else presetn = 1'b0;
          cut = 1'b1;
        end
      end
    join
    if (!cut) begin
      if (slverr) fail("write ended in error");
      expected[access.addr[7:2]] = merge(expected[access.addr[7:2]], access.wdata, access.strb);
      sent[$].may_drop = 1'b0;
    end
  endtask

  // presetn alone
  task automatic presetn_alone();
    access_t access;
    bit slverr;
    outcome_e outcome;
    bit cut;
    write_with_reset(1'b0, access, slverr, outcome, cut);
    if (!cut) return;
    if (outcome != Aborted) fail("access not aborted by presetn");
    repeat ($urandom_range(0, 3)) @(posedge pclk);
    #1;
    presetn = 1'b1;

    // First cycle after the reset ends
    @(negedge pclk);
    checked_access(1'b0, access.addr ^ 16'h4, '0, '0, 1'b0);
    wait_quiet();
    resolve(access);
  endtask

  // rst_n alone
  task automatic rst_n_alone();
    access_t access;
    bit slverr;
    outcome_e outcome;
    bit cut;
    write_with_reset(1'b1, access, slverr, outcome, cut);
    if (!cut) return;
    if (!slverr) begin
      // Only possible if the answer was already on its way before the reset.
      expected[access.addr[7:2]] = merge(expected[access.addr[7:2]], access.wdata, access.strb);
      sent[$].may_drop = 1'b0;
    end

    // An access while the core is held in reset answers PSLVERR and reaches nothing.
    checked_access(1'b0, 16'h0010, '0, '0, 1'b1);
    repeat ($urandom_range(0, 6)) @(posedge clk);
    @(posedge clk);
    #1;
    rst_n = 1'b1;

    // First pclk cycle after the reset ends: the bridge has not seen the release yet.
    @(posedge pclk);
    #1;
    checked_access(1'b0, 16'h0010, '0, '0, 1'b1);
    repeat (4) @(posedge pclk);
    #1;

    // The cut write may have landed and may be to 0014, so it is resolved before the
    // checked read.
    if (slverr) resolve(access);
    checked_access(1'b0, 16'h0014, '0, '0, 1'b0);
  endtask

  // rst_n during a read or a write, with the request phase going to 0 or to 1. With
  // after_answer set, rst_n falls a given time after the core answered, while the
  // acknowledge is still crossing to pclk. Otherwise it falls at a random point.
  task automatic rst_n_cut(input bit write, input bit phase, input bit after_answer,
                           input int unsigned delay);
    access_t access;
    logic [31:0] rdata;
    bit slverr;
    outcome_e outcome;
    bit reset_hit = 1'b0;
    bit answered = 1'b0;
    bit error_address;
    logic [15:0] addr;

    // Pad with one access to set the phase of the cut access
    if (u_dut.req_phase_q == phase) random_access();

    if ($urandom_range(0, 7) == 0) addr = 16'(ErrorBase + 4 * $urandom_range(0, 63));
    else addr = 16'(4 * $urandom_range(0, Words - 1));
    error_address = addr >= 16'(ErrorBase);
    access = '{write, addr, write ? $urandom() : 32'h0, write ? 4'($urandom_range(1, 15)) : 4'h0};
    sent.push_back('{access, 1'b1, $time});
    fork
      apb_transfer(access.write, access.addr, access.wdata, access.strb, rdata, slverr, outcome);
      begin
        if (after_answer) @(posedge clk iff reg_rsp.ready);
        #(delay);
        if ($time % 2 == 0) #1;
        if (in_transfer) begin
          answered = u_dut.ack_phase_q == phase;
          rst_n = 1'b0;
          reset_hit = 1'b1;
        end
      end
    join
    if (outcome != Completed) fail("access aborted without presetn");

    // Only an answer given before the reset may complete normally. The core model
    // keeps its contents through rst_n, so that answer is known.
    if (reset_hit && !answered && !slverr)
      fail("access cut before its answer ended without PSLVERR");
    if (!reset_hit || !slverr) begin
      if (slverr != error_address) begin
        fail($sformatf(
             "addr %h write %0d cut by rst_n: pslverr %0d, expected %0d",
             addr,
             write,
             slverr,
             error_address
             ));
      end
      if (!error_address) begin
        if (write) expected[addr[7:2]] = merge(expected[addr[7:2]], access.wdata, access.strb);
        else if (rdata != expected[addr[7:2]]) begin
          fail($sformatf("read %h cut by rst_n: %h, expected %h", addr, rdata, expected[addr[7:2]]
               ));
        end
      end
      sent[$].may_drop = 1'b0;
    end else if (answered) begin
      // PSLVERR although the core took the access
      if (write && !error_address) begin
        expected[addr[7:2]] = merge(expected[addr[7:2]], access.wdata, access.strb);
      end
      sent[$].may_drop = 1'b0;
    end
    if (!reset_hit) return;

    checked_access(1'b0, 16'h0010, '0, '0, 1'b1);
    repeat ($urandom_range(0, 6)) @(posedge clk);
    @(posedge clk);
    #1;
    rst_n = 1'b1;

    // First pclk cycle after the reset ends
    @(posedge pclk);
    #1;
    checked_access(1'b0, 16'h0010, '0, '0, 1'b1);
    repeat (4) @(posedge pclk);
    #1;
    if (write && slverr && !answered) resolve(access);
    checked_access(1'b0, 16'h0014, '0, '0, 1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // presetn inside the setup and hold window of a pclk edge
  // ---------------------------------------------------------------------------

  // When presetn falls just before a pclk edge, the enables of the flops outside the
  // presetn domain change inside their setup and hold window, so each of them keeps its
  // old value or takes the new one on its own. We let presetn fall 1 ps after the edge,
  // once the RTL has loaded the new values, and force each of these flops to its old or
  // new value at random. A released variable keeps the forced value until its next load.
  typedef struct {
    logic [APB_ADDR_W-1:0] addr;
    logic write;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0] strb;
    logic phase;
  } held_t;

  localparam int unsigned HeldFlops = 5;
  localparam string HeldNames[HeldFlops] = '{
      "hold_addr_q",
      "hold_write_q",
      "hold_wdata_q",
      "hold_strb_q",
      "req_phase_q"
  };

  logic [APB_ADDR_W-1:0] pick_addr;
  logic pick_write;
  logic [APB_DATA_W-1:0] pick_wdata;
  logic [3:0] pick_strb;
  logic pick_phase;
  int unsigned window_trials = 0;
  int unsigned window_performed = 0;

  function automatic held_t sample_held();
    held_t held;
    held.addr  = u_dut.hold_addr_q;
    held.write = u_dut.hold_write_q;
    held.wdata = u_dut.hold_wdata_q;
    held.strb  = u_dut.hold_strb_q;
    held.phase = u_dut.req_phase_q;
    return held;
  endfunction

  function automatic bit same_access(input access_t a, input access_t b);
    return a.write == b.write && a.addr == b.addr && a.wdata == b.wdata && a.strb == b.strb;
  endfunction

  function automatic string describe(input access_t access);
    return $sformatf("write %0d addr %h data %h strb %h", access.write, access.addr, access.wdata,
                     access.strb);
  endfunction

  // presetn falls at a given edge of an access, counted from the start edge (0). The
  // access before it has the other direction and differs in every field.
  task automatic presetn_at_edge(input int unsigned cut_edge, input bit write);
    access_t previous;
    access_t issued;
    held_t old_held;
    held_t new_held;
    logic [HeldFlops-1:0] take_new;
    logic [HeldFlops-1:0] differs;
    apb_resp_t response;
    bit phase_before;
    bit request_left;
    string picks = "";
    string cut_case;
    int unsigned word = $urandom_range(0, Words - 1);

    previous = '{!write, 16'(4 * word), $urandom(), write ? 4'h0 : 4'($urandom_range(1, 15))};
    issued = '{
        write,
        16'(4 * ((word + $urandom_range(1, Words - 1)) % Words)),
        ~previous.wdata,
        write ? 4'($urandom_range(1, 15)) : 4'h0
    };
    checked_access(previous.write, previous.addr, previous.wdata, previous.strb, 1'b0);
    check_order();
    repeat ($urandom_range(0, 2)) @(posedge pclk);
    @(posedge pclk);
    #1;
    phase_before = u_dut.req_phase_q;

    // Setup phase
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = issued.write;
    apb_req.paddr = issued.addr;
    apb_req.pwdata = issued.wdata;
    apb_req.pstrb = issued.strb;

    // Edges up to the cut
    for (int unsigned edge_index = 0;; edge_index++) begin
      @(negedge pclk);
      old_held = sample_held();
      response = apb_resp;
      if (edge_index == 0 && !u_dut.start) fail("bridge does not start at the start edge");
      @(posedge pclk);
      #1;
      if (edge_index == cut_edge) break;
      if (edge_index == 0) begin
        apb_req.penable = 1'b1;
      end else if (apb_req.psel && response.pready) begin
        if (response.pslverr) fail("access before presetn ended in error");
        if (!write && response.prdata != expected[issued.addr[7:2]]) begin
          fail($sformatf(
               "read %h: %h, expected %h", issued.addr, response.prdata, expected[issued.addr[7:2]]
               ));
        end
        apb_req.psel = 1'b0;
        apb_req.penable = 1'b0;
      end
    end

    // Cut
    new_held = sample_held();
    presetn = 1'b0;
    take_new = HeldFlops'($urandom());
    pick_addr = take_new[0] ? new_held.addr : old_held.addr;
    pick_write = take_new[1] ? new_held.write : old_held.write;
    pick_wdata = take_new[2] ? new_held.wdata : old_held.wdata;
    pick_strb = take_new[3] ? new_held.strb : old_held.strb;
    pick_phase = take_new[4] ? new_held.phase : old_held.phase;
    force u_dut.hold_addr_q = pick_addr;
    force u_dut.hold_write_q = pick_write;
    force u_dut.hold_wdata_q = pick_wdata;
    force u_dut.hold_strb_q = pick_strb;
    force u_dut.req_phase_q = pick_phase;
    release u_dut.hold_addr_q;
    release u_dut.hold_write_q;
    release u_dut.hold_wdata_q;
    release u_dut.hold_strb_q;
    release u_dut.req_phase_q;
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    request_left = pick_phase != phase_before;

    differs[0] = old_held.addr != new_held.addr;
    differs[1] = old_held.write != new_held.write;
    differs[2] = old_held.wdata != new_held.wdata;
    differs[3] = old_held.strb != new_held.strb;
    differs[4] = old_held.phase != new_held.phase;
    for (int flop = 0; flop < HeldFlops; flop++) begin
      if (differs[flop]) picks = {picks, " ", HeldNames[flop], take_new[flop] ? " new" : " old"};
    end
    if (picks == "") picks = " none changed";
    cut_case = $sformatf("presetn at edge %0d, flops:%s", cut_edge, picks);

    repeat ($urandom_range(1, 3)) @(posedge pclk);
    #1;
    presetn = 1'b1;
    wait_quiet();
    window_trials++;

    // Nothing, or the issued access whole
    if (received.size() > 1) fail($sformatf("%s. %0d core accesses", cut_case, received.size()));
    if (received.size() == 1 && !same_access(received[0].access, issued)) begin
      fail({
           cut_case,
           ". Core access ",
           describe(received[0].access),
           ", issued ",
           describe(issued),
           ", previous ",
           describe(previous)
           });
    end
    if (request_left != (received.size() == 1)) begin
      fail($sformatf(
           "%s. Request left %0d, %0d core accesses", cut_case, request_left, received.size()));
    end
    if (received.size() == 1) begin
      window_performed++;
      if (write)
        expected[issued.addr[7:2]] = merge(expected[issued.addr[7:2]], issued.wdata, issued.strb);
    end
    received.delete();

    // Next access, with the handshake back in step
    if (u_dut.req_phase_q != u_dut.ack_seen) fail({cut_case, ". Handshake out of step"});
    checked_access(1'b0, issued.addr, '0, '0, 1'b0);
    check_order();
  endtask

  // ---------------------------------------------------------------------------
  // rst_n inside the setup and hold window of the start edge
  // ---------------------------------------------------------------------------

  // The core reset clears the request phase at any time against pclk. If that happens
  // just before the start edge, every pclk-side flop whose next value depends on the
  // phase settles on its value for rst_n high or for rst_n low, each on its own. We take
  // both next values at the negedge before the edge, let rst_n fall 1 ps after the edge
  // and force each flop whose two values differ to one of them at random.
  typedef struct {
    logic [1:0] state;
    logic expect_phase;
    logic start;
    logic [APB_ADDR_W-1:0] addr;
    logic write;
    logic [APB_DATA_W-1:0] wdata;
    logic [3:0] strb;
    logic pready;
    logic pslverr;
    logic [APB_DATA_W-1:0] prdata;
  } pclk_flops_t;

  localparam int unsigned PclkFlops = 10;
  localparam string PclkFlopNames[PclkFlops] = '{
      "apb_state_q",
      "expect_phase_q",
      "start_q",
      "hold_addr_q",
      "hold_write_q",
      "hold_wdata_q",
      "hold_strb_q",
      "pready_q",
      "pslverr_q",
      "prdata_q"
  };

  logic pick_request_phase;
  pclk_flops_t pick_flops;
  int unsigned start_edge_trials = 0;
  int unsigned start_edge_torn = 0;

  function automatic pclk_flops_t sample_next();
    pclk_flops_t next;
    next.state = u_dut.apb_state_d;
    next.expect_phase = u_dut.expect_phase_d;
    next.start = u_dut.start;
    if (u_dut.start) begin
      next.addr  = u_dut.apb_req_i.paddr;
      next.write = u_dut.apb_req_i.pwrite;
      next.wdata = u_dut.apb_req_i.pwdata;
      next.strb  = u_dut.apb_req_i.pwrite ? u_dut.apb_req_i.pstrb : 4'b0000;
    end else begin
      next.addr  = u_dut.hold_addr_q;
      next.write = u_dut.hold_write_q;
      next.wdata = u_dut.hold_wdata_q;
      next.strb  = u_dut.hold_strb_q;
    end
    next.pready = u_dut.respond;
    next.pslverr = u_dut.respond && u_dut.respond_error;
    if (!u_dut.respond) next.prdata = u_dut.prdata_q;
    else next.prdata = u_dut.respond_error ? '0 : u_dut.rsp_rdata_q;
    return next;
  endfunction

  function automatic pclk_flops_t sample_flops();
    pclk_flops_t flops;
    flops.state = u_dut.apb_state_q;
    flops.expect_phase = u_dut.expect_phase_q;
    flops.start = u_dut.start_q;
    flops.addr = u_dut.hold_addr_q;
    flops.write = u_dut.hold_write_q;
    flops.wdata = u_dut.hold_wdata_q;
    flops.strb = u_dut.hold_strb_q;
    flops.pready = u_dut.pready_q;
    flops.pslverr = u_dut.pslverr_q;
    flops.prdata = u_dut.prdata_q;
    return flops;
  endfunction

  function automatic logic [PclkFlops-1:0] flops_differ(input pclk_flops_t a, input pclk_flops_t b);
    return {
      a.prdata != b.prdata,
      a.pslverr != b.pslverr,
      a.pready != b.pready,
      a.strb != b.strb,
      a.wdata != b.wdata,
      a.write != b.write,
      a.addr != b.addr,
      a.start != b.start,
      a.expect_phase != b.expect_phase,
      a.state != b.state
    };
  endfunction

  // A forced flop keeps its value after the release until its next load. Flops whose
  // two next values are equal are left alone.
  task automatic force_flops(input logic [PclkFlops-1:0] differs);
    if (differs[0]) begin
      force u_dut.apb_state_q = type(u_dut.apb_state_q)'(pick_flops.state);
      release u_dut.apb_state_q;
    end
    if (differs[1]) begin
      force u_dut.expect_phase_q = pick_flops.expect_phase;
      release u_dut.expect_phase_q;
    end
    if (differs[2]) begin
      force u_dut.start_q = pick_flops.start;
      release u_dut.start_q;
    end
    if (differs[3]) begin
      force u_dut.hold_addr_q = pick_flops.addr;
      release u_dut.hold_addr_q;
    end
    if (differs[4]) begin
      force u_dut.hold_write_q = pick_flops.write;
      release u_dut.hold_write_q;
    end
    if (differs[5]) begin
      force u_dut.hold_wdata_q = pick_flops.wdata;
      release u_dut.hold_wdata_q;
    end
    if (differs[6]) begin
      force u_dut.hold_strb_q = pick_flops.strb;
      release u_dut.hold_strb_q;
    end
    if (differs[7]) begin
      force u_dut.pready_q = pick_flops.pready;
      release u_dut.pready_q;
    end
    if (differs[8]) begin
      force u_dut.pslverr_q = pick_flops.pslverr;
      release u_dut.pslverr_q;
    end
    if (differs[9]) begin
      force u_dut.prdata_q = pick_flops.prdata;
      release u_dut.prdata_q;
    end
  endtask

  // rst_n falls at the start edge of an access that follows one with request phase 1,
  // so the request phase goes from 1 to 0 in the window.
  task automatic rst_n_at_edge(input bit write);
    access_t previous;
    access_t issued;
    pclk_flops_t with_reset_high;
    pclk_flops_t with_reset_low;
    logic [PclkFlops-1:0] take_high;
    logic [PclkFlops-1:0] differs;
    apb_resp_t response;
    bit stored_phase;
    int unsigned edges = 0;
    string picks = "";
    string cut_case;
    int unsigned word = $urandom_range(0, Words - 1);

    previous = '{!write, 16'(4 * word), $urandom(), write ? 4'h0 : 4'($urandom_range(1, 15))};
    issued = '{
        write,
        16'(4 * ((word + $urandom_range(1, Words - 1)) % Words)),
        ~previous.wdata,
        write ? 4'($urandom_range(1, 15)) : 4'h0
    };

    // Pad so that the previous access leaves request phase 1
    if (u_dut.req_phase_q) checked_access(1'b0, previous.addr, '0, '0, 1'b0);
    checked_access(previous.write, previous.addr, previous.wdata, previous.strb, 1'b0);
    check_order();
    repeat ($urandom_range(0, 2)) @(posedge pclk);
    @(posedge pclk);
    #1;
    if (!(u_dut.req_phase_q && u_dut.ack_seen && u_dut.expect_phase_q && u_dut.link_up))
      fail({"bridge not idle with request phase 1 before ", describe(issued)});

    // Setup phase
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite = issued.write;
    apb_req.paddr = issued.addr;
    apb_req.pwdata = issued.wdata;
    apb_req.pstrb = issued.strb;

    // Next values with the request phase as stored and at its reset value. The clocks
    // only have edges at even times, so the forced phase never reaches the core side.
    @(negedge pclk);
    #1;
    if (!u_dut.start) fail({"bridge does not start at the start edge of ", describe(issued)});
    with_reset_high = sample_next();
    stored_phase = u_dut.req_phase_q;
    pick_request_phase = 1'b0;
    force u_dut.req_phase_q = pick_request_phase;
    #0;
    with_reset_low = sample_next();
    pick_request_phase = stored_phase;
    force u_dut.req_phase_q = pick_request_phase;
    release u_dut.req_phase_q;
    #0;
    if (u_dut.req_phase_q != stored_phase)
      fail({"req_phase_q not restored after the force, before ", describe(issued)});

    // Picks
    differs = flops_differ(with_reset_high, with_reset_low);
    take_high = PclkFlops'($urandom());
    pick_flops.state = take_high[0] ? with_reset_high.state : with_reset_low.state;
    pick_flops.expect_phase =
        take_high[1] ? with_reset_high.expect_phase : with_reset_low.expect_phase;
    pick_flops.start = take_high[2] ? with_reset_high.start : with_reset_low.start;
    pick_flops.addr = take_high[3] ? with_reset_high.addr : with_reset_low.addr;
    pick_flops.write = take_high[4] ? with_reset_high.write : with_reset_low.write;
    pick_flops.wdata = take_high[5] ? with_reset_high.wdata : with_reset_low.wdata;
    pick_flops.strb = take_high[6] ? with_reset_high.strb : with_reset_low.strb;
    pick_flops.pready = take_high[7] ? with_reset_high.pready : with_reset_low.pready;
    pick_flops.pslverr = take_high[8] ? with_reset_high.pslverr : with_reset_low.pslverr;
    pick_flops.prdata = take_high[9] ? with_reset_high.prdata : with_reset_low.prdata;
    for (int flop = 0; flop < PclkFlops; flop++) begin
      if (differs[flop])
        picks = {picks, " ", PclkFlopNames[flop], take_high[flop] ? " high" : " low"};
    end
    if (picks == "") picks = " none changed";
    else start_edge_torn++;
    cut_case = $sformatf(
        "rst_n at the start edge of %s, after %s, flops (value with rst_n high or low):%s",
        describe(issued), describe(previous), picks);

    // Cut 1 ps after the start edge
    @(posedge pclk);
    #1;
    rst_n = 1'b0;
    if (flops_differ(sample_flops(), with_reset_high) != '0)
      fail({cut_case, ". Flops did not load their next values with rst_n high"});
    force_flops(differs);
    #0;
    if ((flops_differ(sample_flops(), pick_flops) & differs) != '0)
      fail({cut_case, ". Forced flops did not keep their picks"});

    // Access phase, while rst_n is held low for a few clk cycles and released on a clk edge
    apb_req.penable = 1'b1;
    fork
      begin
        repeat ($urandom_range(2, 6)) @(posedge clk);
        #1;
        rst_n = 1'b1;
      end
      begin
        do begin
          @(negedge pclk);
          response = apb_resp;
          @(posedge pclk);
          #1;
          if (++edges == 200) fail({cut_case, ". No answer"});
        end while (!response.pready);
        apb_req.psel = 1'b0;
        apb_req.penable = 1'b0;
      end
    join
    wait_quiet();
    start_edge_trials++;

    // Nothing, or the issued access whole
    if (received.size() > 1) fail($sformatf("%s. %0d core accesses", cut_case, received.size()));
    if (received.size() == 1 && !same_access(received[0].access, issued)) begin
      fail({
           cut_case,
           ". Core access ",
           describe(received[0].access),
           ", issued ",
           describe(issued)
           });
    end

    // PSLVERR, or OKAY for an access the core performed with the core's answer
    if (!response.pslverr) begin
      if (received.size() == 0) begin
        fail($sformatf("%s. OKAY (read data %h) although the core never performed the access",
                       cut_case, response.prdata));
      end
      if (!write && response.prdata != expected[issued.addr[7:2]]) begin
        fail($sformatf("%s. OKAY with read data %h, expected %h", cut_case, response.prdata,
                       expected[issued.addr[7:2]]));
      end
    end
    if (received.size() == 1 && write)
      expected[issued.addr[7:2]] = merge(expected[issued.addr[7:2]], issued.wdata, issued.strb);
    received.delete();

    // Next access, with the handshake back in step
    if (u_dut.req_phase_q != u_dut.ack_seen) fail({cut_case, ". Handshake out of step"});
    checked_access(1'b0, issued.addr, '0, '0, 1'b0);
    check_order();
  endtask

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------

  int unsigned ratios[8][2] = '{
      '{10, 6},
      '{6, 10},
      '{46, 4},
      '{4, 46},
      '{14, 14},
      '{22, 8},
      '{8, 26},
      '{18, 16}
  };

  int unsigned window_ratios[5][2] = '{'{10, 6}, '{6, 10}, '{46, 4}, '{4, 46}, '{14, 14}};

  initial begin
    for (int k = 0; k < Words; k++) begin
      memory[k]   = 32'h1000_0000 + k;
      expected[k] = 32'h1000_0000 + k;
    end

    // Power-up: rst_n released first, then an access in the first cycle after presetn
    #1;
    presetn = 1'b0;
    rst_n   = 1'b0;
    #100;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (10) @(posedge pclk);
    #1;
    presetn = 1'b1;
    @(negedge pclk);
    checked_access(1'b0, 16'h0000, '0, '0, 1'b0);
    wait_quiet();

    foreach (ratios[r]) begin
      pclk_half = ratios[r][0];
      clk_half  = ratios[r][1];
      wait_quiet();
      $display("pclk half period %0d, clk half period %0d", pclk_half, clk_half);
      repeat (150) random_access();
      for (int k = 0; k < 12; k++) begin
        presetn_alone();
        wait_quiet();
        repeat (5) random_access();
        rst_n_alone();
        wait_quiet();
        repeat (5) random_access();
      end
      check_order();

      // rst_n during reads and writes of both phases, swept across the acknowledge crossing
      for (int k = 0; k < 16; k++) begin
        rst_n_cut(k[0], k[1], 1'b1, 2 * (k[3:2] * pclk_half + $urandom_range(0, pclk_half)) + 1);
        wait_quiet();
      end
      max_latency = 20;
      for (int k = 0; k < 16; k++) begin
        rst_n_cut(k[0], k[1], 1'b0, 2 * $urandom_range(0, 30 * (clk_half + pclk_half)) + 1);
        wait_quiet();
      end
      max_latency = 5;
      check_order();
    end

    // Random ratios
    for (int r = 0; r < 6; r++) begin
      pclk_half = 2 * $urandom_range(1, 20);
      clk_half  = 2 * $urandom_range(1, 20);
      wait_quiet();
      $display("pclk half period %0d, clk half period %0d", pclk_half, clk_half);
      repeat (100) random_access();
      for (int k = 0; k < 6; k++) begin
        presetn_alone();
        wait_quiet();
        rst_n_alone();
        wait_quiet();
        random_access();
      end
      check_order();
    end

    // presetn at the start edge and at each of the four edges after it
    foreach (window_ratios[r]) begin
      pclk_half = window_ratios[r][0];
      clk_half  = window_ratios[r][1];
      wait_quiet();
      $display("presetn at an edge, pclk half period %0d, clk half period %0d", pclk_half,
               clk_half);
      for (int k = 0; k < 100; k++) presetn_at_edge(k % 5, (k / 5) % 2 == 1);
    end
    $display("presetn at an edge: %0d trials, %0d accesses performed", window_trials,
             window_performed);

    // rst_n at the start edge
    foreach (window_ratios[r]) begin
      pclk_half = window_ratios[r][0];
      clk_half  = window_ratios[r][1];
      wait_quiet();
      $display("rst_n at the start edge, pclk half period %0d, clk half period %0d", pclk_half,
               clk_half);
      for (int k = 0; k < 60; k++) rst_n_at_edge(k[0]);
    end
    $display("rst_n at the start edge: %0d trials, %0d with flops torn", start_edge_trials,
             start_edge_torn);

    $display("%0d accesses completed, %0d cut off before reaching the core", completed, dropped);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
