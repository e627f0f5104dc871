// Doppler checks of tb_top, included inside the module after the compounding tests.

// doppler.txt: for every filtered block "FILTER <block> <raw block> <taps> <h0> <h1> <h2> <h3>",
// then "TERM <j> <counts> <history block address> <writes to it before the member>",
// "ZERO <j> <beat>" for a history beat that came with an error response, "SKIP <beat>"
// for a beat whose raw or filtered burst failed, and "END"
localparam int unsigned WallTapsMax = 4;
localparam int unsigned HalfwordsPerBeat = AXI_DATA_W / 16;

typedef struct {
  int unsigned raw;
  int unsigned taps;
  int coef[WallTapsMax];
  bit counts[WallTapsMax];
  logic [AXI_ADDR_W-1:0] history[WallTapsMax];
  int unsigned writes[WallTapsMax];
} wall_filter_t;

wall_filter_t wall_filters[int unsigned];
bit wall_zero[longint unsigned];
bit wall_skip[longint unsigned];
int unsigned filtered_checked = 0;

// regions.txt: "REGION <name> <first output> <last output> <max|min> <limit dB>" for each
// band of output samples (all beams) over which the filtered power of every filtered block,
// as memory holds it, is summed against that of its raw block. The figure must lie at or
// below a max limit and at or above a min limit.
typedef struct {
  string name;
  int unsigned first;
  int unsigned last;
  bit at_most;
  real limit;
  real filtered_power;
  real raw_power;
  int unsigned samples;
} wall_region_t;

wall_region_t wall_regions[$];

function automatic void load_wall_regions(input string path);
  int fd;
  string token;
  wall_regions.delete();
  fd = $fopen(path, "r");
  if (fd == 0) return;
  while ($fscanf(
      fd, "%s", token
  ) == 1) begin
    wall_region_t region;
    string bound;
    region.filtered_power = 0.0;
    region.raw_power = 0.0;
    region.samples = 0;
    if (token != "REGION" || $fscanf(fd, "%s %d %d %s %f", region.name, region.first,
                                     region.last, bound, region.limit) != 5 ||
        region.last < region.first || (bound != "max" && bound != "min"))
      fail($sformatf("%s: bad REGION line", path));
    region.at_most = bound == "max";
    wall_regions.push_back(region);
  end
  $fclose(fd);
endfunction

// The figure of every region over the filtered blocks that memory holds, against its limit
function automatic void print_wall_regions();
  foreach (wall_regions[r]) begin
    real figure;
    string bound;
    bound = wall_regions[r].at_most ? "at most" : "at least";
    if (wall_regions[r].samples == 0 || wall_regions[r].raw_power == 0.0)
      fail($sformatf("doppler: no raw power in region %s", wall_regions[r].name));
    figure = wall_regions[r].filtered_power == 0.0 ? -999.0 :
        10.0 * $log10(wall_regions[r].filtered_power / wall_regions[r].raw_power);
    $display("doppler: %s, outputs %0d to %0d of %0d filtered blocks in memory: filtered against raw power %0.1f dB (limit %s %0.0f dB)",
             wall_regions[r].name, wall_regions[r].first, wall_regions[r].last,
             filtered_checked, figure, bound, wall_regions[r].limit);
    if (wall_regions[r].at_most ? figure > wall_regions[r].limit : figure < wall_regions[r].limit)
      fail($sformatf("doppler: region %s at %0.1f dB is outside its limit", wall_regions[r].name,
                     figure));
  end
endfunction

function automatic longint unsigned wall_key(input int unsigned block, input int unsigned j,
                                             input int unsigned beat);
  return (longint'(block) << 24) | (longint'(j) << 20) | longint'(beat);
endfunction

function automatic void load_doppler(input string path);
  int fd;
  string token;
  wall_filters.delete();
  wall_zero.delete();
  wall_skip.delete();
  filtered_checked = 0;
  fd = $fopen(path, "r");
  if (fd == 0) return;
  while ($fscanf(
      fd, "%s", token
  ) == 1) begin
    wall_filter_t filter;
    int unsigned number;
    filter = '{default: '0};
    if (token != "FILTER" || $fscanf(fd, "%d %d %d %d %d %d %d", number, filter.raw, filter.taps,
                                     filter.coef[0], filter.coef[1], filter.coef[2],
                                     filter.coef[3]) != 7)
      fail($sformatf("%s: bad FILTER line after %0d filters", path, wall_filters.size()));
    if (number >= blocks.size() || filter.raw >= blocks.size() || filter.taps < 2 ||
        filter.taps > WallTapsMax)
      fail($sformatf("%s: FILTER line of block %0d does not fit the expected blocks", path,
                     number));
    forever begin
      int unsigned j;
      int unsigned counts;
      int unsigned beat;
      logic [AXI_ADDR_W-1:0] addr;
      int unsigned writes;
      if ($fscanf(fd, "%s", token) != 1) fail($sformatf("%s: END missing", path));
      if (token == "END") break;
      if (token == "TERM") begin
        if ($fscanf(fd, "%d %d %h %d", j, counts, addr, writes) != 4 || j == 0 ||
            j >= filter.taps)
          fail($sformatf("%s: bad TERM line of block %0d", path, number));
        filter.counts[j] = counts != 0;
        filter.history[j] = addr;
        filter.writes[j] = writes;
      end else if (token == "ZERO") begin
        if ($fscanf(fd, "%d %d", j, beat) != 2) fail($sformatf("%s: bad ZERO line", path));
        wall_zero[wall_key(number, j, beat)] = 1'b1;
      end else if (token == "SKIP") begin
        if ($fscanf(fd, "%d", beat) != 1) fail($sformatf("%s: bad SKIP line", path));
        wall_skip[wall_key(number, 0, beat)] = 1'b1;
      end else begin
        fail($sformatf("%s: unexpected token %s", path, token));
      end
    end
    wall_filters[number] = filter;
  end
  $fclose(fd);
  $display("doppler: %0d filtered blocks expected", wall_filters.size());
endfunction

function automatic bit is_filtered_block(input int unsigned index);
  return wall_filters.exists(index);
endfunction

function automatic logic signed [15:0] halfword(input logic [AXI_DATA_W-1:0] beat,
                                                input int unsigned position);
  return $signed(beat[16*position+:16]);
endfunction

// The filtered block as memory holds it must equal the wall filter of the raw blocks
// that memory holds, halfword by halfword, padding included. The history blocks must not
// have been written again since the member read them.
function automatic void check_filtered_block(input int unsigned index);
  block_t block;
  int unsigned differ;
  block = blocks[index];
  check_header(block);
  differ = compare_filtered_block(index);
  if (differ > 0)
    fail($sformatf("firing %0d filtered block %h: %0d halfwords differ from the wall filter of the raw blocks",
                   block.firing, block.addr, differ));
  filtered_checked++;
endfunction

// Returns the number of filtered halfwords that differ from the filter of the raw blocks
function automatic int unsigned compare_filtered_block(input int unsigned index);
  block_t block;
  wall_filter_t filter;
  logic [AXI_ADDR_W-1:0] raw_addr;
  int unsigned valid;
  int unsigned history_valid[WallTapsMax];
  int unsigned differ;
  int unsigned compared;
  int unsigned skipped;
  int unsigned clipped;
  real filtered_power;
  real raw_power;
  block = blocks[index];
  filter = wall_filters[index];
  raw_addr = blocks[filter.raw].addr;
  valid = int'(header_word(block.addr, 0) & 32'hFFFF);
  if (valid != (header_word(raw_addr, 0) & 32'hFFFF))
    fail($sformatf("firing %0d: filtered block gives %0d valid beats, the raw block %0d",
                   block.firing, valid, header_word(raw_addr, 0) & 32'hFFFF));
  for (int unsigned j = 1; j < filter.taps; j++) begin
    if (!filter.counts[j]) continue;
    if (u_memory.bursts_done_at(filter.history[j]) != filter.writes[j])
      fail($sformatf("firing %0d: history block %h has %0d headers written, %0d when it was read",
                     block.firing, filter.history[j], u_memory.bursts_done_at(
                     filter.history[j]), filter.writes[j]));
    history_valid[j] = int'(header_word(filter.history[j], 0) & 32'hFFFF);
  end

  differ = 0;
  compared = 0;
  skipped = 0;
  clipped = 0;
  filtered_power = 0.0;
  raw_power = 0.0;
  for (int unsigned beat = 0; beat < valid; beat++) begin
    logic [AXI_DATA_W-1:0] own;
    logic [AXI_DATA_W-1:0] seen;
    logic [AXI_DATA_W-1:0] past[WallTapsMax];
    logic [AXI_ADDR_W-1:0] offset;
    if (wall_skip.exists(wall_key(index, 0, beat))) begin
      skipped++;
      continue;
    end
    offset = AXI_ADDR_W'((beat + 1) * AXI_BEAT_BYTES);
    own = u_memory.read_beat(raw_addr + offset);
    seen = u_memory.read_beat(block.addr + offset);
    for (int unsigned j = 1; j < filter.taps; j++)
      past[j] = (filter.counts[j] && beat < history_valid[j] &&
                 !wall_zero.exists(wall_key(index, j, beat))) ?
          u_memory.read_beat(filter.history[j] + offset) : '0;
    for (int unsigned h = 0; h < HalfwordsPerBeat; h++) begin
      longint sum;
      longint rounded;
      logic signed [15:0] expected;
      sum = longint'(filter.coef[0]) * longint'(halfword(own, h));
      for (int unsigned j = 1; j < filter.taps; j++)
        sum += longint'(filter.coef[j]) * longint'(halfword(past[j], h));
      rounded = (sum + 64'sd4096) >>> 13;
      if (rounded > 64'sd32767) begin
        expected = 16'sd32767;
        clipped++;
      end else if (rounded < -64'sd32768) begin
        expected = -16'sd32768;
        clipped++;
      end else begin
        expected = 16'(rounded);
      end
      // Output sample of the halfword: each 32-bit word holds I and Q of one depth and beam
      begin
        int unsigned output_index;
        output_index = (beat * (AXI_BEAT_BYTES / 4) + h / 2) / Beams;
        foreach (wall_regions[r]) begin
          if (output_index >= wall_regions[r].first && output_index <= wall_regions[r].last) begin
            wall_regions[r].filtered_power += real'(halfword(seen, h)) * real'(halfword(seen, h));
            wall_regions[r].raw_power += real'(halfword(own, h)) * real'(halfword(own, h));
            wall_regions[r].samples++;
          end
        end
      end
      if (halfword(seen, h) != expected) begin
        if (differ < 8)
          $display("firing %0d filtered beat %0d halfword %0d: %0d, the raw blocks give %0d",
                   block.firing, beat, h, halfword(seen, h), expected);
        differ++;
      end
      filtered_power += real'(halfword(seen, h)) * real'(halfword(seen, h));
      raw_power += real'(halfword(own, h)) * real'(halfword(own, h));
      compared++;
    end
  end
  if (compared == 0) fail($sformatf("firing %0d: no filtered halfword compared", block.firing));
  $display("firing %0d filtered block %h: %0d of %0d halfwords of %0d beats equal the filter of the raw blocks (%0d clipped, %0d beats skipped), %0.1f dB against the raw line",
           block.firing, block.addr, compared - differ, compared, valid, clipped, skipped,
           (filtered_power == 0.0 || raw_power == 0.0) ? -999.0 :
           10.0 * $log10(filtered_power / raw_power));
  return differ;
endfunction

// Checker self-test. Memory is filled with the model's twin integers (exact.txt) in
// block order, with no traffic, and every filtered block must equal the filter of its
// raw blocks. Then one halfword of the last filtered block is changed, and the checker
// must count exactly that one.
task automatic test_doppler_checker(input string dir);
  int unsigned last;
  logic [31:0] word;
  load_compound_expected({dir, "/exact.txt"});
  load_doppler({dir, "/doppler.txt"});
  if (wall_filters.size() == 0) fail("no filtered block in the case");
  foreach (blocks[b]) begin
    if (blocks[b].capture) fail("the checker self-test takes no capture block");
    for (int w = 0; w < 4; w++)
      u_memory.write_word(blocks[b].addr + AXI_ADDR_W'(4 * w), blocks[b].header[w]);
    for (int unsigned s = blocks[b].first; s < blocks[b].first + blocks[b].count; s++)
      u_memory.write_word(blocks[b].addr + AXI_ADDR_W'(AXI_BEAT_BYTES + 4 * (sample_depth[s] * Beams
                          + sample_beam[s])), {16'($rtoi(sample_q[s])), 16'($rtoi(sample_i[s]))});
    u_memory.responses_at[blocks[b].addr] = u_memory.bursts_done_at(blocks[b].addr) + 1;
    if (is_filtered_block(b)) begin
      check_filtered_block(b);
      last = b;
    end
  end
  word = u_memory.read_word(blocks[last].addr + AXI_ADDR_W'(AXI_BEAT_BYTES));
  u_memory.write_word(blocks[last].addr + AXI_ADDR_W'(AXI_BEAT_BYTES), word ^ 32'h1);
  if (compare_filtered_block(last) != 1)
    fail("the checker missed a changed filtered halfword");
  $display("doppler checker: %0d filtered blocks equal the filter of the model's raw lines, and one changed halfword is found",
           filtered_checked);
endtask
