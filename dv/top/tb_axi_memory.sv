// AXI4 subordinate memory model with latency, backpressure, stalls and injected errors.
module tb_axi_memory
  import ubf_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  longint unsigned cycle_i,
    input  axi_req_t        axi_req_i,
    output axi_resp_t       axi_resp_o
);

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    logic [1:0]            resp;
    longint unsigned       due;
  } burst_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] low;
    logic [AXI_ADDR_W-1:0] high;
    logic [1:0]            resp;
  } error_range_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    logic [1:0]            resp;
    longint unsigned       cycle;
  } done_t;

  // Settings, changed by the test
  int unsigned write_latency = 16;
  int unsigned read_latency = 16;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned b_valid_percent = 100;
  int unsigned r_valid_percent = 100;
  error_range_t error_ranges[$];

  // Observed traffic
  logic [7:0] bytes[logic [AXI_ADDR_W-1:0]];
  done_t writes_done[$];
  int unsigned write_bursts_accepted = 0;
  int unsigned write_beats_accepted = 0;
  longint unsigned first_write_beat_cycle = 0;
  longint unsigned last_write_beat_cycle = 0;
  int unsigned writes_outstanding = 0;
  int unsigned reads_outstanding = 0;
  int unsigned max_writes_outstanding = 0;
  int unsigned read_bursts_accepted = 0;

  longint unsigned stall_until = 0;

  axi_ax_t aw_queue[$];
  axi_w_t w_queue[$];
  burst_t b_queue[$];
  burst_t r_queue[$];
  int unsigned r_beat = 0;

  function automatic bit stalled();
    return cycle_i < stall_until;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [1:0] response_for(input logic [AXI_ADDR_W-1:0] addr,
                                              input int unsigned beats);
    logic [AXI_ADDR_W-1:0] last;
    last = addr + AXI_ADDR_W'(beats * AXI_BEAT_BYTES - 1);
    foreach (error_ranges[i]) begin
      if (addr <= error_ranges[i].high && last >= error_ranges[i].low) return error_ranges[i].resp;
    end
    return AXI_RESP_OKAY;
  endfunction

  // Test interface
  function automatic void stall(input int unsigned cycles);
    stall_until = cycle_i + cycles;
  endfunction

  function automatic void add_error(input logic [AXI_ADDR_W-1:0] low,
                                    input logic [AXI_ADDR_W-1:0] high, input logic [1:0] resp);
    error_range_t range;
    range.low  = low;
    range.high = high;
    range.resp = resp;
    error_ranges.push_back(range);
  endfunction

  function automatic logic [7:0] read_byte(input logic [AXI_ADDR_W-1:0] addr);
    if (bytes.exists(addr)) return bytes[addr];
    return 8'h00;
  endfunction

  function automatic logic [31:0] read_word(input logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] word;
    for (int i = 0; i < 4; i++) word[8*i+:8] = read_byte(addr + AXI_ADDR_W'(i));
    return word;
  endfunction

  function automatic bit written(input logic [AXI_ADDR_W-1:0] addr);
    return bytes.exists(addr);
  endfunction

  function automatic int unsigned bursts_done_at(input logic [AXI_ADDR_W-1:0] addr);
    int unsigned count;
    count = 0;
    foreach (writes_done[i]) if (writes_done[i].addr == addr) count++;
    return count;
  endfunction

  function automatic void clear_statistics();
    writes_done.delete();
    write_bursts_accepted  = 0;
    write_beats_accepted   = 0;
    first_write_beat_cycle = 0;
    last_write_beat_cycle  = 0;
    max_writes_outstanding = 0;
    read_bursts_accepted   = 0;
  endfunction

  // Complete every write burst whose address and data have both arrived
  function automatic void retire_writes();
    while (aw_queue.size() > 0 && w_queue.size() > int'(aw_queue[0].len)) begin
      axi_ax_t aw;
      burst_t  burst;
      aw = aw_queue.pop_front();
      for (int beat = 0; beat <= int'(aw.len); beat++) begin
        axi_w_t w;
        logic [AXI_ADDR_W-1:0] beat_addr;
        w = w_queue.pop_front();
        beat_addr = aw.addr + AXI_ADDR_W'(beat * AXI_BEAT_BYTES);
        for (int i = 0; i < AXI_BEAT_BYTES; i++) begin
          if (w.strb[i]) bytes[beat_addr+AXI_ADDR_W'(i)] = w.data[8*i+:8];
        end
      end
      burst.addr  = aw.addr;
      burst.beats = int'(aw.len) + 1;
      burst.resp  = response_for(aw.addr, burst.beats);
      burst.due   = cycle_i + write_latency;
      b_queue.push_back(burst);
    end
  endfunction

  // The subordinate is reset with the core, and drops its valids at once
  always @(negedge rst_n) axi_resp_o <= '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_resp_o <= '0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      r_queue.delete();
      r_beat = 0;
      writes_outstanding = 0;
      reads_outstanding = 0;
      stall_until = 0;
    end else begin

      // Address and data handshakes
      if (axi_req_i.aw_valid && axi_resp_o.aw_ready) begin
        aw_queue.push_back(axi_req_i.aw);
        write_bursts_accepted++;
        writes_outstanding++;
        if (writes_outstanding > max_writes_outstanding)
          max_writes_outstanding = writes_outstanding;
      end
      if (axi_req_i.w_valid && axi_resp_o.w_ready) begin
        w_queue.push_back(axi_req_i.w);
        if (write_beats_accepted == 0) first_write_beat_cycle = cycle_i;
        last_write_beat_cycle = cycle_i;
        write_beats_accepted++;
      end
      if (axi_req_i.ar_valid && axi_resp_o.ar_ready) begin
        burst_t burst;
        burst.addr  = axi_req_i.ar.addr;
        burst.beats = int'(axi_req_i.ar.len) + 1;
        burst.resp  = response_for(burst.addr, burst.beats);
        burst.due   = cycle_i + read_latency;
        r_queue.push_back(burst);
        read_bursts_accepted++;
        reads_outstanding++;
      end
      retire_writes();

      // Write responses
      if (axi_resp_o.b_valid && axi_req_i.b_ready) begin
        done_t done;
        done.addr  = b_queue[0].addr;
        done.beats = b_queue[0].beats;
        done.resp  = b_queue[0].resp;
        done.cycle = cycle_i;
        writes_done.push_back(done);
        void'(b_queue.pop_front());
        writes_outstanding--;
        axi_resp_o.b_valid <= 1'b0;
      end
      if (!(axi_resp_o.b_valid && !axi_req_i.b_ready)) begin
        if (b_queue.size() > 0 && b_queue[0].due <= cycle_i && !stalled() && chance(
                b_valid_percent
            )) begin
          axi_resp_o.b_valid <= 1'b1;
          axi_resp_o.b.id <= '0;
          axi_resp_o.b.resp <= b_queue[0].resp;
        end else begin
          axi_resp_o.b_valid <= 1'b0;
        end
      end

      // Read data, one beat per cycle
      if (axi_resp_o.r_valid && axi_req_i.r_ready) begin
        r_beat++;
        if (r_beat == r_queue[0].beats) begin
          void'(r_queue.pop_front());
          r_beat = 0;
          reads_outstanding--;
        end
      end
      if (!(axi_resp_o.r_valid && !axi_req_i.r_ready)) begin
        if (r_queue.size() > 0 && r_queue[0].due <= cycle_i && !stalled() && chance(
                r_valid_percent
            )) begin
          logic [AXI_ADDR_W-1:0] beat_addr;
          logic [AXI_DATA_W-1:0] data;
          beat_addr = r_queue[0].addr + AXI_ADDR_W'(r_beat * AXI_BEAT_BYTES);
          for (int i = 0; i < AXI_BEAT_BYTES; i++)
          data[8*i+:8] = read_byte(beat_addr + AXI_ADDR_W'(i));
          axi_resp_o.r_valid <= 1'b1;
          axi_resp_o.r.id <= '0;
          axi_resp_o.r.data <= data;
          axi_resp_o.r.resp <= r_queue[0].resp;
          axi_resp_o.r.last <= (r_beat + 1 == r_queue[0].beats);
        end else begin
          axi_resp_o.r_valid <= 1'b0;
        end
      end

      // Ready for the next cycle
      axi_resp_o.aw_ready <= !stalled() && chance(aw_ready_percent);
      axi_resp_o.w_ready  <= !stalled() && chance(w_ready_percent);
      axi_resp_o.ar_ready <= !stalled();
    end
  end

endmodule
