// APB4 slave that carries one register access at a time from pclk into the clk domain.
//
// The pclk side captures the access, flips req_phase one edge later and holds PREADY
// low until the core side flips ack_phase to match. It keeps a mirror of req_phase
// (expect_phase) for its own decisions. The phase bits and the held access
// belong to the core reset domain (rst_n brought into pclk), so a presetn reset alone
// leaves the handshake in step and the core finishes whatever it has started. The
// bridge learns of a core reset through its own reset synchronizer and answers PSLVERR
// meanwhile.
// The held answer is not reset, so an answer already crossing when rst_n falls still
// carries the data and error the core gave.
module ubf_apb_bridge
  import ubf_pkg::*;
#(
    parameter type apb_req_t  = ubf_pkg::apb_req_t,
    parameter type apb_resp_t = ubf_pkg::apb_resp_t
) (
    // Both resets are also read by the assertions (disable iff), which Verilator
    // counts as synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    input  logic         pclk,
    input  logic         presetn,
    // PPROT is accepted and ignored because every register is open to every access type.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t     apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_resp_t    apb_resp_o,
    input  logic         clk,
    input  logic         rst_n,
    /* verilator lint_on SYNCASYNCNET */
    output ubf_reg_req_t reg_req_o,
    input  ubf_reg_rsp_t reg_rsp_i
);

  // The acknowledge path is one stage longer than the link-status path, so a core
  // reset that clears ack_phase is always seen as a reset first.
  localparam int unsigned LinkStages = 2;
  localparam int unsigned AckStages = 3;
  localparam int unsigned SettleW = 2;
  localparam logic [SettleW-1:0] SettleCycles = SettleW'(AckStages);

  typedef enum logic [1:0] {
    ApbSettle,
    ApbIdle,
    ApbWait,
    ApbRespond
  } apb_state_e;

  typedef enum logic {
    CoreIdle,
    CoreBusy
  } core_state_e;

  // ---------------------------------------------------------------------------
  // pclk side
  // ---------------------------------------------------------------------------

  logic link_rst_n;
  logic link_status_n;
  logic link_up;
  logic ack_seen;
  logic req_phase_q;
  logic expect_phase_q;
  logic expect_phase_d;
  logic [APB_ADDR_W-1:0] hold_addr_q;
  logic hold_write_q;
  logic [APB_DATA_W-1:0] hold_wdata_q;
  logic [3:0] hold_strb_q;
  apb_state_e apb_state_q;
  apb_state_e apb_state_d;
  logic [SettleW-1:0] settle_q;
  logic start;
  logic start_q;
  logic respond;
  logic respond_error;
  logic pready_q;
  logic pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;

  // core side signals read across the crossing
  logic ack_phase_q;
  logic [APB_DATA_W-1:0] rsp_rdata_q;
  logic rsp_error_q;

  // Core reset seen from pclk. One synchronizer resets the request phase and a
  // second one is only sampled as data, so no net is both a reset and data.
  ubf_reset_sync u_link_reset (
      .clk   (pclk),
      .rst_ni(rst_n),
      .rst_no(link_rst_n)
  );

  ubf_reset_sync u_link_status (
      .clk   (pclk),
      .rst_ni(rst_n),
      .rst_no(link_status_n)
  );

  ubf_sync #(
      .Width     (1),
      .Stages    (LinkStages),
      .ResetValue(1'b0)
  ) u_link_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d_i  (link_status_n),
      .q_o  (link_up)
  );

  ubf_sync #(
      .Width     (1),
      .Stages    (AckStages),
      .ResetValue(1'b0)
  ) u_ack_sync (
      .clk  (pclk),
      .rst_n(presetn),
      .d_i  (ack_phase_q),
      .q_o  (ack_seen)
  );

  // Access state
  always_comb begin
    apb_state_d = apb_state_q;
    expect_phase_d = expect_phase_q;
    start = 1'b0;
    respond = 1'b0;
    respond_error = 1'b0;

    unique case (apb_state_q)
      ApbSettle: begin
        if (settle_q == '0) apb_state_d = ApbIdle;
      end
      ApbIdle: begin
        if (apb_req_i.psel) begin
          if (!link_up) begin
            respond = 1'b1;
            respond_error = 1'b1;
          end else if (expect_phase_q == ack_seen) begin
            start = 1'b1;
            expect_phase_d = !expect_phase_q;
            apb_state_d = ApbWait;
          end
        end
      end
      ApbWait: begin
        if (!link_up) begin
          respond = 1'b1;
          respond_error = 1'b1;
        end else if (ack_seen == expect_phase_q) begin
          respond = 1'b1;
          respond_error = rsp_error_q;
        end
      end
      ApbRespond: begin
        apb_state_d = ApbIdle;
      end
      default: apb_state_d = ApbIdle;
    endcase

    if (respond) apb_state_d = ApbRespond;

    // Request phase mirror. The pclk side never decides on req_phase_q itself, because a
    // core reset clears it at any time against pclk. The mirror takes it over while the
    // side settles after presetn, when it is still, and follows it to zero in a core reset.
    if (apb_state_q == ApbSettle) expect_phase_d = req_phase_q;
    else if (!link_up) expect_phase_d = 1'b0;
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_state_q <= ApbSettle;
      settle_q <= SettleCycles;
      start_q <= 1'b0;
      expect_phase_q <= 1'b0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      apb_state_q <= apb_state_d;
      start_q <= start;
      expect_phase_q <= expect_phase_d;
      if (settle_q != '0) settle_q <= settle_q - 1'b1;
      pready_q  <= respond;
      pslverr_q <= respond && respond_error;
      if (respond) prdata_q <= respond_error ? '0 : rsp_rdata_q;
    end
  end

  // Request phase, reset only with the core. It flips on the registered start, one
  // edge after the access is held. presetn clears start and start_q asynchronously, so
  // if it falls at the edge that holds the access, the access can be torn, but start_q
  // is cleared and no request leaves. If it falls at the next edge, the access is
  // already whole and only this one bit decides whether it goes.
  always_ff @(posedge pclk or negedge link_rst_n) begin
    if (!link_rst_n) req_phase_q <= 1'b0;
    else if (start_q) req_phase_q <= !req_phase_q;
  end

  // Held access, stable while a request is open
  always_ff @(posedge pclk) begin
    if (start) begin
      hold_addr_q  <= apb_req_i.paddr;
      hold_write_q <= apb_req_i.pwrite;
      hold_wdata_q <= apb_req_i.pwdata;
      hold_strb_q  <= apb_req_i.pwrite ? apb_req_i.pstrb : 4'b0000;
    end
  end

  always_comb begin
    apb_resp_o = '0;
    apb_resp_o.pready = pready_q;
    apb_resp_o.pslverr = pslverr_q;
    apb_resp_o.prdata = prdata_q;
  end

  // ---------------------------------------------------------------------------
  // clk side
  // ---------------------------------------------------------------------------

  logic req_seen;
  core_state_e core_state_q;
  ubf_reg_req_t reg_req_q;

  ubf_sync #(
      .Width     (1),
      .Stages    (2),
      .ResetValue(1'b0)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d_i  (req_phase_q),
      .q_o  (req_seen)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_state_q <= CoreIdle;
      ack_phase_q <= 1'b0;
      reg_req_q <= '0;
    end else begin
      unique case (core_state_q)
        CoreIdle: begin
          if (req_seen != ack_phase_q) begin
            reg_req_q.valid <= 1'b1;
            reg_req_q.write <= hold_write_q;
            reg_req_q.addr <= hold_addr_q;
            reg_req_q.wdata <= hold_wdata_q;
            reg_req_q.strb <= hold_strb_q;
            core_state_q <= CoreBusy;
          end
        end
        CoreBusy: begin
          if (reg_rsp_i.ready) begin
            reg_req_q.valid <= 1'b0;
            ack_phase_q <= !ack_phase_q;
            core_state_q <= CoreIdle;
          end
        end
        default: core_state_q <= CoreIdle;
      endcase
    end
  end

  // Held answer, left out of the core reset. The pclk side may still take it for up to
  // two edges after rst_n falls, because the acknowledge crossing is longer than the
  // link-status one, and clearing it there would turn a good answer into zero data.
  always_ff @(posedge clk) begin
    if (core_state_q == CoreBusy && reg_rsp_i.ready) begin
      rsp_rdata_q <= reg_rsp_i.rdata;
      rsp_error_q <= reg_rsp_i.error;
    end
  end

  assign reg_req_o = reg_req_q;

`ifndef SYNTHESIS
  // PREADY only in an access phase
  pready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn)
      apb_resp_o.pready |-> apb_req_i.psel && apb_req_i.penable);

  pslverr_with_pready :
  assert property (@(posedge pclk) disable iff (!presetn) apb_resp_o.pslverr |-> apb_resp_o.pready);

  // Core request held until answered
  reg_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_req_o.valid && !reg_rsp_i.ready |=> reg_req_o.valid && $stable(
      reg_req_o
  ));

  reg_rsp_only_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_i.ready |-> reg_req_o.valid);

  // Held answer changes only with a new acknowledge
  answer_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      {rsp_rdata_q, rsp_error_q}
  ) |-> ack_phase_q != $past(
      ack_phase_q
  ));

  ack_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n) ack_phase_q != $past(
      ack_phase_q
  ) |-> $past(
      req_seen != ack_phase_q
  ));
`endif

endmodule
