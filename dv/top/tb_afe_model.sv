// AFE deserializer models: one strobe per channel and sample period, each at its own phase.
module tb_afe_model
  import ubf_pkg::*;
#(
    parameter int unsigned Channels = 128
) (
    input  logic                                         clk,
    input  longint unsigned                              cycle_i,
    output logic            [Channels-1:0][SAMPLE_W-1:0] afe_sample_o,
    output logic            [Channels-1:0]               afe_valid_o
);
  import tb_top_pkg::fail;
  import tb_top_pkg::CYCLES_PER_PERIOD;

  // Strobe group g of channel c is sampled at edge base_cycle + 16 g + skew[c] and
  // carries sample g - frame_shift. Group 0 only starts the timebase, which puts
  // slot 8 of every period on the strobes, and the ingress drops it.
  int frame_shift = 1;
  int unsigned skew[Channels];
  int unsigned max_skew = 2;
  bit running = 1'b0;
  longint unsigned base_cycle = 0;

  // Samples from a file, then the test pattern
  int unsigned file_periods = 0;
  logic [SAMPLE_W-1:0] file_samples[];
  int unsigned pattern_amplitude = 1000;

  function automatic void set_skews(input int unsigned limit);
    max_skew = limit;
    skew[0]  = 0;
    for (int c = 1; c < Channels; c++) skew[c] = $urandom_range(limit);
  endfunction

  // Strobes start at the next edge that is a multiple of 16 plus two
  function automatic void start();
    base_cycle = cycle_i + 2;
    running = 1'b1;
  endfunction

  function automatic longint unsigned period_zero_cycle();
    return base_cycle + 8;
  endfunction

  // After a reset of the core the timebase locks to the next strobe group
  function automatic void restart_after(input longint unsigned after);
    longint unsigned group;
    group = (after - base_cycle + CYCLES_PER_PERIOD - 1) / CYCLES_PER_PERIOD;
    base_cycle = base_cycle + group * CYCLES_PER_PERIOD;
  endfunction

  function automatic int unsigned phase_in_period(input longint unsigned at);
    return int'((at - base_cycle) % CYCLES_PER_PERIOD);
  endfunction

  function automatic logic [SAMPLE_W-1:0] pattern(input int unsigned channel,
                                                  input longint unsigned index);
    real angle;
    angle = 6.283185307 * (real'(index) / 12.0 + real'(channel) / 37.0);
    return SAMPLE_W'($rtoi(real'(pattern_amplitude) * $sin(angle)));
  endfunction

  function automatic logic [SAMPLE_W-1:0] sample_at(input int unsigned channel,
                                                    input longint unsigned index);
    if (index < longint'(file_periods)) return file_samples[index*Channels+channel];
    if (file_periods != 0) return '0;
    return pattern(channel, index);
  endfunction

  // afe.txt: "<channels> <periods>", then one line of 3-digit hex samples per period
  function automatic void load(input string path);
    int fd;
    int unsigned channels;
    int unsigned periods;
    int unsigned value;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    if ($fscanf(fd, "%d %d", channels, periods) != 2) fail($sformatf("%s: bad first line", path));
    if (channels != Channels)
      fail($sformatf("%s has %0d channels, the build has %0d", path, channels, Channels));
    file_samples = new[periods * Channels];
    for (int unsigned k = 0; k < periods; k++) begin
      for (int unsigned c = 0; c < Channels; c++) begin
        if ($fscanf(fd, "%h", value) != 1) fail($sformatf("%s: short at period %0d", path, k));
        file_samples[k*Channels+c] = SAMPLE_W'(value);
      end
    end
    $fclose(fd);
    file_periods = periods;
  endfunction

  initial begin
    afe_sample_o = '0;
    afe_valid_o  = '0;
    set_skews(max_skew);
  end

  // Drive the values sampled at the next edge, with junk data outside the strobe
  always @(posedge clk) begin
    longint unsigned next;
    next = cycle_i + 1;
    for (int c = 0; c < Channels; c++) begin
      bit strobe;
      longint unsigned offset;
      longint index;
      strobe = 1'b0;
      if (running && next >= base_cycle + skew[c]) begin
        offset = next - base_cycle - skew[c];
        strobe = (offset % CYCLES_PER_PERIOD) == 0;
        index  = longint'(offset / CYCLES_PER_PERIOD) - longint'(frame_shift);
        if (!strobe) afe_sample_o[c] <= SAMPLE_W'($urandom);
        else if (index < 0) afe_sample_o[c] <= '0;
        else afe_sample_o[c] <= sample_at(c, longint'(index));
      end else begin
        afe_sample_o[c] <= SAMPLE_W'($urandom);
      end
      afe_valid_o[c] <= strobe;
    end
  end

endmodule
