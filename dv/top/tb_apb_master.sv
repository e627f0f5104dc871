// APB4 manager for register setup, timed writes and read-back.
module tb_apb_master
  import ubf_pkg::*;
(
    input  logic      pclk,
    input  logic      presetn,
    output apb_req_t  apb_req_o,
    input  apb_resp_t apb_resp_i
);
  import tb_top_pkg::fail;

  // An access that waits longer than this for PREADY is a hang
  int unsigned timeout_cycles = 4000;

  int unsigned accesses = 0;
  bit busy = 1'b0;
  semaphore lock = new(1);

  initial apb_req_o = '0;

  // Drop the access at once when presetn is asserted
  always @(negedge presetn) apb_req_o <= '0;

  // One APB4 access. Returns aborted when presetn was asserted before PREADY.
  task automatic transfer(input bit write, input logic [APB_ADDR_W-1:0] addr,
                          input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                          output bit slverr, output bit aborted, input logic [3:0] strobe = 4'hF);
    int unsigned waited;
    lock.get(1);
    busy = 1'b1;
    rdata = '0;
    slverr = 1'b0;
    aborted = 1'b0;
    waited = 0;

    @(posedge pclk);
    apb_req_o.paddr <= addr;
    apb_req_o.pprot <= 3'b000;
    apb_req_o.pwrite <= write;
    apb_req_o.pwdata <= write ? wdata : '0;
    apb_req_o.pstrb <= write ? strobe : 4'h0;
    apb_req_o.psel <= 1'b1;
    apb_req_o.penable <= 1'b0;

    @(posedge pclk);
    if (!presetn) aborted = 1'b1;
    else apb_req_o.penable <= 1'b1;

    while (!aborted) begin
      @(posedge pclk);
      if (!presetn) begin
        aborted = 1'b1;
      end else if (apb_resp_i.pready) begin
        rdata  = apb_resp_i.prdata;
        slverr = apb_resp_i.pslverr;
        break;
      end else begin
        waited++;
        if (waited > timeout_cycles)
          fail($sformatf("APB access to %h got no PREADY in %0d cycles", addr, waited));
      end
    end

    apb_req_o.psel <= 1'b0;
    apb_req_o.penable <= 1'b0;
    accesses++;
    busy = 1'b0;
    lock.put(1);
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       input logic [3:0] strobe = 4'hF);
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    bit aborted;
    transfer(1'b1, addr, data, rdata, slverr, aborted, strobe);
    if (aborted) fail($sformatf("APB write to %h aborted by presetn", addr));
    if (slverr) fail($sformatf("APB write to %h got PSLVERR", addr));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit slverr;
    bit aborted;
    transfer(1'b0, addr, '0, data, slverr, aborted);
    if (aborted) fail($sformatf("APB read of %h aborted by presetn", addr));
    if (slverr) fail($sformatf("APB read of %h got PSLVERR", addr));
    if ($isunknown(data)) fail($sformatf("APB read of %h returned unknown data %h", addr, data));
  endtask

  task automatic expect_read(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                             input logic [APB_DATA_W-1:0] mask = '1);
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    if ((data & mask) != (value & mask))
      fail($sformatf("register %h reads %h, expected %h under mask %h", addr, data, value, mask));
  endtask

  task automatic expect_error(input bit write_access, input logic [APB_ADDR_W-1:0] addr);
    logic [APB_DATA_W-1:0] rdata;
    bit slverr;
    bit aborted;
    transfer(write_access, addr, 32'hFFFF_FFFF, rdata, slverr, aborted);
    if (!slverr)
      fail($sformatf("APB %s of %h completed without PSLVERR", write_access ? "write" : "read", addr
           ));
    if (!write_access && rdata !== '0)
      fail($sformatf("APB read of %h gave PSLVERR with PRDATA %h", addr, rdata));
  endtask

  // Manager-side protocol rules
  a_setup_first :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(
      apb_req_o.psel
  ) |-> !apb_req_o.penable)
  else fail("APB access phase without setup phase");

endmodule
