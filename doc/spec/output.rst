Output path specification
=========================

The output path turns the stream of beamformed output samples into line
blocks in memory. ``ubf_output_writer`` packs the samples of a line into
128-bit beats, queues them in the output FIFO, cuts them into bursts and keeps
the line's header aside until the line is finished in memory.
``ubf_compound`` sits between the writer and ``ubf_axi_master``. It passes
plain lines through and turns the bursts of an accumulating line into
read-add-write, reading the line's header and partial sums ahead into its
read buffer. ``ubf_axi_master`` puts the bursts on the AXI write and read
channels and returns the responses in order. The layout of a line block and
the compounding rules are given in the Interface specification, sections Line
block in memory and Compounding.

The writer also writes the line blocks of raw channel capture. A capture line
takes no samples from the packer. The capture reader asks for FIFO room one
block at a time and delivers the beats of each granted block ready-made, and
the writer cuts them into bursts of up to 256 beats and writes the capture
header last, like the header of any line (section Capture lines). The
Interface specification, section Raw channel capture, gives the block layout.

A line moves through the writer like this:

1. The first sample of the line (``first`` set, beam 0) opens it on its line
   context. The writer reads the line's settings from ``line_ctx_i[ctx]`` and
   works out the block address and the expected number of data beats, and
   announces the line to the compounding engine (``line_open_o``).
2. The packer places every sample into the current beat. A beat goes into the
   output FIFO when it is full or when the line's last sample has been placed.
3. The burst former cuts the queued beats of the oldest unfinished line into
   INCR bursts. Lines leave the FIFO strictly in order. A burst of an
   accumulating line waits until the partial sums of all its beats are in
   the compounding engine's read buffer.
4. When every beat of the line is in a burst, the line's header joins the
   header queue. The header is issued as a one-beat burst once every data
   burst of its line has its B response (and, for an accumulating line, every
   read of the line has its data). Meanwhile the next line's bursts keep
   going.
5. The B response of the header releases the line context
   (``ctx_release_o``) and pulses ``line_done``, whether it is OKAY or an
   error. ``ubf_axi_master`` registers the response, ``ubf_compound`` passes
   it straight through and the writer registers the release, so
   ``ctx_release_o`` is high two cycles after the header's B handshake on
   AXI, for plain and accumulating lines alike, and after that of the
   filtered header for a Doppler member with a filtered block. The Interface
   specification, section Where requests meet, gives the resulting rule for a
   trigger.

Nothing before the writer can stall, so the writer never pushes back on its
input. AXI backpressure is absorbed by the output FIFO, and when the FIFO is
full the rest of the line is dropped and reported.

Ports
-----

``ubf_output_writer`` (parameter ``Cfg``):

========================  =====  =========================  ==========================================================
Port                      Dir    Type                       Description
========================  =====  =========================  ==========================================================
``clk``, ``rst_n``        in     1                          Core clock and asynchronous active-low reset
``sample_i``              in     ``ubf_out_sample_t``       One beam sample per valid cycle, no backpressure
``line_ctx_i``            in     ``ubf_line_ctx_t`` x 4     Line contexts, held by the sequencer until release
``ctx_release_o``         out    1                          One-cycle pulse, the header of a line has its response
``ctx_release_index_o``   out    2                          Context released, valid with ``ctx_release_o``
``line_open_o``           out    ``ubf_line_open_t``        Pulse with the context, block address and expected beats
``line_end_o``            out    ``ubf_line_end_t``         Pulse, every beat of the line is in a burst or dropped
``sums_ready_i``          in     16 x 4                     Partial-sum beats of each line in the read buffer so far
``sums_done_i``           in     4                          Every read of the line has its data
``capture_request_i``     in     ``ubf_capture_request_t``  The reader wants room for one more block of capture line ``ctx``
``capture_grant_o``       out    1                          Register, one-cycle pulse the cycle after a request: one block of FIFO room reserved
``capture_beat_valid_i``  in     1                          One beat of the capture line, never refused
``capture_beat_i``        in     128                        The beat, valid with ``capture_beat_valid_i``
``capture_end_i``         in     ``ubf_capture_end_t``      Pulse after the line's last beat, with OVERFLOW and the blocks
``line_in_flight_i``      in     1                          A line past its last step has samples on their way to the writer
``wr_cmd_valid_o``        out    1                          Burst command valid
``wr_cmd_ready_i``        in     1                          Burst command accepted
``wr_cmd_o``              out    ``ubf_wr_cmd_t``           Address, ``len`` (beats minus one) and tag
``wr_data_valid_o``       out    1                          Beat valid
``wr_data_ready_i``       in     1                          Beat accepted
``wr_data_o``             out    ``ubf_wr_data_t``          128-bit beat and ``last`` of its burst
``wr_resp_valid_i``       in     1                          Response of one burst, always accepted
``wr_resp_i``             in     ``ubf_wr_resp_t``          Error flag and the tag of the burst
``events_o``              out    ``ubf_events_t``           ``overflow`` and ``line_done`` pulses, other bits zero
``busy_o``                out    1                          A line is open, a beat is queued or a header is pending
========================  =====  =========================  ==========================================================

``sums_ready_i`` and ``sums_done_i`` are looked at only for lines that read
(accumulating lines and filtered Doppler members). Without a compounding engine they are tied to all ones. In the top
level ``line_in_flight_i`` is the OR of the per-context flags that are set on
a line's last step and cleared when its last sample reaches the writer.

``ubf_compound`` (parameters ``Cfg`` and ``RecordSlots``, the number of line
slots in the record, 1,024 unless a proof harness narrows the slots):

========================  =====  =========================  ==========================================================
Port                      Dir    Type                       Description
========================  =====  =========================  ==========================================================
``clk``, ``rst_n``        in     1                          Core clock and asynchronous active-low reset
``line_ctx_i``            in     ``ubf_line_ctx_t`` x 4     Line contexts (accumulate, frame, frame gap, angle, slot)
``line_open_i``           in     ``ubf_line_open_t``        From the writer
``line_end_i``            in     ``ubf_line_end_t``         From the writer
``sums_ready_o``          out    16 x 4                     To the writer
``sums_done_o``           out    4                          To the writer
``wr_*_i/o`` (writer)     both   as the writer              Burst commands, beats and responses from and to the writer
``wr_*_o/i`` (master)     both   as the writer              The same towards the AXI master
``rd_cmd_valid_o``        out    1                          Read burst command valid
``rd_cmd_ready_i``        in     1                          Read burst command accepted
``rd_cmd_o``              out    ``ubf_rd_cmd_t``           Address, ``len`` and tag, laid out as a write tag
``rd_data_valid_i``       in     1                          One R beat, always accepted
``rd_data_i``             in     ``ubf_rd_data_t``          Data, error flag, ``last`` and tag of the burst
``events_o``              out    ``ubf_events_t``           ``angle_sequence`` pulse, other bits zero
``busy_o``                out    1                          A line is open or a command, beat or read is in flight
========================  =====  =========================  ==========================================================

The engine is built from three modules. ``ubf_compound_record`` holds the slot
record with its lookup and clear queues, the sweep and the scrub.
``ubf_compound_reader`` holds the read issue, the read return, the per-line read
state and the read buffer. ``ubf_compound`` itself keeps the line table and the
write path and instantiates the other two, whose ports stay inside it.

``ubf_axi_master`` (parameter ``Cfg`` and type parameters ``axi_req_t``,
``axi_resp_t``):

==========================  =====  =========================  ====================================================
Port                        Dir    Type                       Description
==========================  =====  =========================  ====================================================
``clk``, ``rst_n``          in     1                          Core clock and asynchronous active-low reset
``wr_cmd_*_i/o``            both   as the writer              Burst commands
``wr_data_*_i/o``           both   as the writer              Beats
``wr_resp_valid_o``         out    1                          One response per burst, in burst order
``wr_resp_o``               out    ``ubf_wr_resp_t``          Error (SLVERR or DECERR) and the burst's tag
``rd_cmd_*_i/o``            both   as ``ubf_compound``        Read burst commands
``rd_data_valid_o``         out    1                          One R beat, one cycle after the R handshake
``rd_data_o``               out    ``ubf_rd_data_t``          Data, error, ``last`` and the burst's tag
``axi_req_o``               out    ``axi_req_t``              AW, W, B ready, AR and R ready
``axi_resp_i``              in     ``axi_resp_t``             AW ready, W ready, B, AR ready and R
``events_o``                out    ``ubf_events_t``           ``write_error`` and ``read_error`` pulses
``write_error_capture_o``   out    ``ubf_error_capture_t``    Address and firing index of the latest failing burst
``read_error_capture_o``    out    ``ubf_error_capture_t``    Address and firing index of the latest failing R beat
``busy_o``                  out    1                          A command or beat is queued or a burst is outstanding
==========================  =====  =========================  ====================================================

Between the units
-----------------

The command and data paths are valid/ready handshakes, and a command or beat
is held with its payload until it is accepted. The response and R paths have
no ready. Responses come back in the order the commands were accepted, and R
beats in the order of the read commands. Write and read tags are laid out as
follows.

=====  =========================================================
Bits   Field
=====  =========================================================
9:0    Firing index of the line (the AXI master captures it on an error)
11:10  Line context
12     Set for a header burst (write) or the burst that holds the header (read)
15:13  Zero
=====  =========================================================

No combinational path runs from the compounding engine into the writer. The
engine drives ``sums_ready_o``, ``sums_done_o``, ``wr_cmd_ready_o`` and
``wr_data_ready_o`` from registers:

* ``sums_ready_o`` is the engine's count of arrived partial-sum beats, and
  ``sums_done_o`` a register of the done condition. Once a line's reads are
  all in, the count goes to all ones, one cycle after the read state has them,
  and ``sums_done_o`` rises in the same cycle. Both only grow while a line is
  open, so a late value is safe.
* The command ready is set for the next cycle when both the engine's command
  queue and its order queue will have a free place. A header command is taken
  like any command and waits at the output of the command queue until the
  record lookup of its line is done, so ``wr_cmd_valid_o`` of the engine
  stays low meanwhile.
* The beat ready is set for the next cycle only when the burst at the head of
  the order queue stays there and so does the line at the head of the read
  buffer, because either change can call for a skip of leftover partial sums
  (section Compounding engine). The engine therefore takes no beat in the
  cycle after the last beat of a burst, nor in a skip cycle, so a 16-beat
  burst passes in 17 cycles, a header in 2 and a 256-beat capture burst in
  257.

Line framing
------------

A line opens on the sample with ``valid``, ``first`` and beam 0, and closes
on the sample with ``valid``, ``last`` and the last beam of the build. All
samples in between belong to the context in ``sample_i.ctx``. Two lines never
interleave at the writer's input, and a line must not open on a context that
the writer has not released.

The block address is ``OUTPUT_BASE + line_slot * OUTPUT_STRIDE`` modulo
2^32, with the line's own settings. Bits 3:0 of the base and the stride are
ignored, so a misaligned value is rounded down to 16 bytes. Nothing checks
that the stride holds the whole block, and a stride that is too small lets
one line overwrite the next.

The expected length of the full line, which goes into header word 2, is
computed from the settings alone:

==========  ==========================  ============================================
Mode        Output depths               Expected data beats
==========  ==========================  ============================================
IQ          ceil(N / 2^DECIMATION)      ceil(depths x beams x 4 / 16)
RF          N                           ceil(depths x beams x 2 / 16)
==========  ==========================  ============================================

An IQ line keeps the steps 0, D, 2D and so on, which is what the IQ
demodulator delivers, so every line has at least one output depth. For
example, a large-build IQ line with N = 1,001 and D = 4 (DECIMATION = 2) has
251 depths and 502 data beats, and a small-build RF line with N = 1,000 has
500 data beats, two depths to a beat. The writer does not count the samples
it receives against this number. If a different number of depths arrives,
the valid-beat count in word 0 follows the samples and word 2 keeps the
computed value.

Packing
-------

Samples are placed in arrival order from byte 0 of the first data beat. In IQ
mode each sample takes 32 bits, ``{Q, I}`` with I in the low half. In RF mode
each takes the low 16 bits of ``sample_i.data``. A sample never straddles two
beats, because 16 bytes hold a whole number of either size. The final beat of
a line is padded with zeros, and the next line starts in a new beat.

====================  ===============  ===============
Build, mode           Bytes per depth  Beats per depth
====================  ===============  ===============
Large (8 beams), IQ   32               2
Large (8 beams), RF   16               1
Small (4 beams), IQ   16               1
Small (4 beams), RF   8                1/2
Proof (2 beams), IQ   8                1/2
Proof (2 beams), RF   4                1/4
====================  ===============  ===============

Bursts
------

Every burst is INCR with 16-byte beats. The data of a line goes out from byte
16 of its block in address order. The burst former looks only at the oldest
line that still has beats to send, and at the next address ``A`` of that line.
With ``room = 256 - A[11:4]`` beats left before the next 4 KB boundary and
``cap = min(16, room)``, it issues:

* a burst of ``cap`` beats as soon as ``cap`` beats of the line are queued,
* a burst of all the queued beats once the line has closed and fewer than
  ``cap`` remain.

So a burst is shorter than 16 beats only at a 4 KB boundary or at the end of a
line, and no burst crosses a 4 KB boundary. In a build whose read buffer holds
fewer than 31 beats for each block that a line reads, a line that reads has a
smaller cap besides, which it shares with its read groups (see Compounding
engine, step 2). A capture line follows the same
rule with ``cap = min(capture_burst_beats, room)`` (256 in the shipped builds,
4 in the proof build), and its line closes with ``capture_end_i``. Its bursts
are therefore as long as the three limits allow: they end at a 4 KB boundary,
after ``capture_burst_beats`` beats or at the line's last data beat, and every
beat of a burst is in the FIFO when it is issued. After each burst, and after it
moves to a new line, the burst former rests for two cycles while it works out
the next address and its room, so it issues at most one burst every three
cycles. For example, a line whose data
starts at 0x1000_0FC0 and holds 40 beats is written as bursts of 4, 16, 16 and
4 beats, at 0x1000_0FC0, 0x1000_1000, 0x1000_1100 and 0x1000_1200. A
large-build capture line of 5 blocks (480 data beats) whose data starts at
0x2000_0FF0 goes out as bursts of 1, 256 and 223 beats, at 0x2000_0FF0,
0x2000_1000 and 0x2000_2000.

The header of a line is issued only when the line is finished in the FIFO
(every beat in a burst, or dropped) and the responses of all its data bursts
have come back. Headers are issued in line order. When a header and a data
burst are both ready in the same cycle, the header goes first. A line with no
valid beat still gets its header.

Header fields
-------------

The header layout is the one in the Interface specification, section Line
block in memory. The writer fills it as follows.

======================  =====================================================================
Field                   Source
======================  =====================================================================
Valid data beats        Beats of the line written into the FIFO, so every one reaches memory
Frame, firing, angle    ``line_ctx_i[ctx]`` (frame, firing_index, angle)
Accumulate, frame end   ``line_ctx_i[ctx]`` (accumulate, frame_end)
DOPPLER                 ``line_ctx_i[ctx].doppler`` (word 1 bit 30, header beat bit 62)
FILTERED, taps          Zero from the writer, as in every raw header. The compounding engine
                        sets them in the filtered header of a Doppler member
Line slot, n0, N        ``line_ctx_i[ctx]`` (line_slot, start_depth, sample_count)
OVERFLOW                Set when a beat of the line was dropped
WRITE_ERROR             Set when any data burst of the line had SLVERR or DECERR
WINDOW_ERROR            OR of ``window_error`` over every depth of the line, also those whose
                        beats an overflow dropped (set on its last depth)
Compounding flags       Zero from the writer, ENSEMBLE_SEQUENCE among them. ``ubf_compound``
                        merges the stored header of an accumulating line into the header beat
                        on its way to AXI
RF mode, decimation     ``line_ctx_i[ctx].settings``
Beams                   ``Cfg.beams``
Expected data beats     The table in Line framing
======================  =====================================================================

The header of a capture line has the layout of the Interface specification,
section Raw channel capture, and the writer fills it as follows. Its word 1
bit 31 (CAPTURE) is 1, where a beamformed header has 0, and every bit not in
the table is 0.

======================  =====================================================================
Field                   Source
======================  =====================================================================
Valid data beats        Blocks granted times ``capture_block_beats(Cfg)`` (20 bits)
Blocks                  Blocks granted to the line, which the reader's ``capture_end_i`` repeats
Position p, N           ``line_ctx_i[ctx]`` (capture_position, sample_count)
Frame, firing, angle    ``line_ctx_i[ctx]`` (frame in word 2, firing_index, angle)
Frame end, line slot    ``line_ctx_i[ctx]`` (frame_end, line_slot)
OVERFLOW                ``capture_end_i.overflow``
WRITE_ERROR             Set when any data burst of the line had SLVERR or DECERR
======================  =====================================================================

An error response to the header burst itself cannot be recorded in the
header. It is reported through WRITE_ERROR in the status register and the
error capture registers only, and the content of that header in memory is
undefined.

Overflow
--------

The output FIFO holds ``Cfg.fifo_beats`` beats (768 in the large and small
builds, 32 in the proof build) in one ``ubf_ram_1r1w``. A beat that arrives
while the FIFO is full is dropped, and so is every later beat of the same
line, even if space frees up in the meantime. The beats in memory are
therefore always a prefix of the line, and the valid count in the header says
how long it is. The line's header gets OVERFLOW, and ``events_o.overflow``
pulses once for that line. The next line starts with a clean state and keeps
its beats if the FIFO has room. A line that opens while the FIFO is still full
can end with zero valid beats.

A capture line never loses a beat in the writer, because each of its blocks
has its room reserved. The reader ends a capture early when it would fall
behind the rings, and a ``capture_end_i`` with ``overflow`` set gives the
line's header OVERFLOW and pulses ``events_o.overflow`` once for that line.

Capture lines
-------------

The writer keeps a count of the FIFO beats that are claimed, which are the
beats written and not yet read plus the beats of granted blocks that have not
arrived yet. It decides to grant a block in a cycle with
``capture_request_i.valid`` when its grant is not already out and two
conditions hold:

* Room: the claimed beats plus one block, ``capture_block_beats(Cfg)`` beats
  (96 in the large build, 48 in the small and 3 in the proof build), fit in
  the FIFO.
* Order: every earlier line has its last beat in the FIFO. No other line is
  open and short of its last beat, no line opens in the cycle, and
  ``line_in_flight_i`` is low.

Both conditions are worked out one cycle ahead from the next state of the
count and the line table and registered, one order flag per context, so the
decision is the reader's request gated by registered flags. The decision is
registered, and ``capture_grant_o`` comes from that register in the next
cycle, so neither the request nor the grant passes logic on both sides of
the port. Each ``capture_grant_o`` pulse is one block. The reader still holds
its request in the cycle of the grant and drops it in the next (Capture
reader specification, section Requests and grants), so no block is decided
while the grant is out, and one held request never gets two blocks. The
claim count takes the grant from the register, so in the cycle of the grant
the registered room flag does not yet know the block, and that is the cycle
in which no decision can be made. The order flag of the line's own context
leaves that line out. A reader that kept its request up would get one block
every other cycle, and the reader itself asks at most once per block of
reads (96 cycles in the large build).

The first decision opens the line on ``capture_request_i.ctx`` in the next
cycle, together with the grant, in place of the packer's first sample. From there the line goes
through the address pipeline, the line queue, the burst former and the header
queue like any line, so its block address is ``OUTPUT_BASE + line_slot *
OUTPUT_STRIDE`` and ``line_open_o`` announces it to the compounding engine.
The writer notes the context of the open capture line. A beat on
``capture_beat_i`` is loaded into the packer's beat register, which takes the
capture beat in every cycle in which the packer has no beat of its own, and
goes into the FIFO for that line one cycle after it arrived. The line closes
with ``capture_end_i``, which comes after its last beat, and the last burst
and the header follow as for a beamformed line. The line counts its grants,
and the header multiplies them out, so the 20-bit valid count needs no wide
counter.

A capture that ends without a block (``capture_end_i`` with zero blocks on a
context that never opened) is held in a one-entry register until the order
condition holds for it. It then opens and ends in the same cycle, so its
header alone is written, after the header of every earlier line.

Beamformed lines reach the writer in firing order, and a later firing is
accepted only once the reader has read its last block, so the packer and the
capture reader never write the FIFO in the same cycle and no beamformed line
opens while a capture line is short of its beats. Assertions check both.

For example, with AW and W held not ready and no other line in the FIFO, the
large build grants 8 blocks (768 beats) and refuses the ninth. The few beats
that have left the FIFO for the beat buffer and the AXI master's W queue do
not make room for another 96.

Compounding engine
------------------

``ubf_compound`` keeps a small table with one entry per line context. The
writer's ``line_open_o`` fills the entry with the block address, the expected
data beats, the line slot and the accumulate flag of the line. A plain line
passes through the engine untouched, with one register stage on each path. A
capture line is a plain line here: it is never read, its bursts of up to 256
beats pass as they are, and it takes part in the hazard check like any line,
so a compounding read of its slot waits for its header response. An
accumulating line goes through four steps.

1. Hazard. When the line opens, the engine records which other open lines
   have the same line slot. All of them are earlier firings, because lines
   open in firing order. Each bit of that record clears when the header of
   that line has its B response. The header goes last, after every data
   response of its line, so once the record is clear no write to the slot
   from an earlier firing is queued or outstanding. The check is four slot
   comparators on the line table, and no memory is searched.
2. Reads. Accumulating lines are read in the order they opened. Once the
   line's record is clear, the read issuer covers the block from its header
   (beat 0) to the last expected data beat with INCR bursts of at most 16
   beats that stop at 4 KB boundaries, one burst every three cycles at most.
   Before each AR it reserves read-buffer entries for the burst's data beats
   and waits while the buffer cannot take them. A filtered Doppler member
   reads its T - 1 history blocks in groups, one burst of each block over
   the same beats, and reserves the entries of the whole group before the
   group's first AR. A B-beat buffer holds H = floor(B / n) data beats of a
   line that reads n blocks (T - 1 for a filtered member, 1 for an
   accumulating line). While a group of g data beats waits for room, at
   least H - g + 1 beats of the line hold entries, and once their reads are
   in and the writer's issued bursts have passed, all of them are ready for
   the writer's next burst. So a write burst of t beats never waits on a
   read that waits on it as long as t + g <= H + 1. Where H + 1 is 32 or more,
   both stay at 16. Otherwise the reader's bursts carry g = floor((H + 1) / 2)
   data beats besides the header and the writer's bursts of the line at most
   t = H + 1 - g beats. In the proof build (B = 32) a T = 4 member is read 5
   data beats a group and written in bursts of up to 6 beats, and a T = 3
   member 8 and 9. T = 2 members, accumulating lines and the shipped builds
   (B = 256) keep 16 on both sides. When the writer
   reports the line's end (``line_end_o``), no new burst of that line is
   issued beyond the first one, which holds the header, because the rest of
   the line will not be written.
3. Partial sums. R beats come back in order. The header beat is checked
   against the line's frame and angle, and so is the line's slot record (see
   below). Its valid length and flags are kept in the table. Each data beat is written into the read buffer, or zero
   in its place when the line does not continue, when the beat index is at
   or beyond the stored valid length, or when the beat had an error
   response. ``sums_ready_o[ctx]`` counts the data beats of the line that
   have arrived. ``sums_done_o[ctx]`` is set once the header has arrived and
   no read of the line is still to be issued or outstanding.
4. Writes. The writer issues a data burst of an accumulating line only when
   its beats are counted in ``sums_ready_o``, so its sums are always in the
   buffer when the beats pass. The engine reads one entry per beat, adds the
   eight 16-bit halfwords with saturation and passes the result on. The
   halfwords of the line's last data beat that lie past the line's own
   length are written as zero instead of their sums, so every block the
   engine writes is padded as the Interface specification, section Line
   block in memory, requires. The header of an accumulating line is issued
   only with ``sums_done_o`` set, and the engine merges the stored header
   into it on its way out, as the Interface specification, section
   Compounding, gives.

The padding rule matters when an angle is shorter than the stored line and
ends in the middle of a beat, which happens in RF mode of the small build (two
depths to a beat) and in the proof build. For example, a small-build RF line
with N = 81 that continues a line with N = 100 has 41 data beats, and output
depth 81 (counted from 0) falls in the upper half of beat 40. The stored line
holds its partial sum of depth 81 there, but the new line writes zeros, so an
angle that continues it later adds nothing at that depth. To find the last beat, the engine counts down the
data beats of each line from the expected count in ``line_open_i``. The
halfwords in use in that beat follow from the line's mode, decimation and
sample count in ``line_ctx_i``, counted as the writer counts them. In the
large build every line ends on a whole beat, so this logic is optimized away
there.

The slot record holds one entry of 21 bits per line slot: a valid bit, a
16-bit run number and the 4-bit angle index of the last line that reached
the engine on that slot since ``rst_n``. Two entries share a word of a
``ubf_ram_1r1w`` of 512 words of 42 bits, which maps onto four
``fakeregfile_128x64`` macros. Every line, plain or accumulating, joins a
four-entry queue of contexts when it opens. The queue is served in line
order: the engine reads the word of the line's slot, notes whether the entry
holds the current run at the previous angle, and in the next cycle writes the
word back with the line's own entry in its half, so a read and a write of
the RAM never fall in one cycle. A capture line writes its half back empty,
because its block no longer holds a partial line, so an accumulating angle on
that slot after it takes zero partial sums and is flagged ANGLE_SEQUENCE,
even when the capture header happens to match its frame and previous angle. The write mask is held at all ones, because
a mask net that reaches all four macros is far too slow before placement.
Until a line has been served, its read is not issued and its header command
is not taken from the writer. The header hold keeps a context from being
released, and so reused, with its entry still queued, which is why four
entries are enough. An accumulating line continues only if the record gives
the current run at the previous angle and the stored header gives the line's
frame at the previous angle.

A header write with an error response must stop the next angle of the slot
from continuing, and when the response arrives that angle may not have
opened yet or may already be past its lookup. We cover both cases. Each
context keeps its predecessor, the line opened just before it on the same
slot while that line is still in flight, and a failed header response of
the predecessor marks the line as not continuing. If no later line of the
slot has opened, the failing line is still the newest one on its slot, and
its slot joins a four-entry clear queue. A clear reads the word and writes it
back with that half zeroed, like a lookup, and clears are served before
lookups, so a line that opens in or after the response cycle finds the entry
empty. When a later line has opened, the entry is left alone, because the
later line's lookup writes its own entry, which must survive. Only the
immediate predecessor counts. With angles 0, 1 and 2 of a slot in flight and
the header of angle 0 failing, angle 1 is flagged ANGLE_SEQUENCE and angle 2
continues angle 1. The clear queue cannot overflow, because a released
context's next line needs its lookup before its header is taken, and
lookups wait until the queue is empty.

After ``rst_n`` the engine writes zero into every word, one word per cycle,
before it serves the queue. The sweep takes 512 cycles, counted from the
first rising edge of ``clk`` after the reset is released, and ``busy_o`` is
high throughout, so STATE.IDLE reads 0. Lines may open during the sweep and
wait in the queue. The Interface specification, section Compounding, gives
what a trigger and an APB access do meanwhile.

The read buffer is a ``ubf_ram_1r1w`` of 256 beats of 128 bits (32 in the
proof build), used as one queue in line order. Entries of a line that the
writes did not use (the line overflowed) are dropped in one step when the
next accumulating line's first beat or the line's own header passes. Reads
are issued in line order, so a later line can wait behind an earlier line
whose read is held by its hazard, but never behind a write to another slot.

Deadlock cannot arise. A held read waits only for header responses of
earlier lines. Those headers wait for their own data responses and reads,
which come earlier in line order, and the writer issues headers ahead of data
bursts, so no burst of a waiting line stands in their way.

Runs and the scrub
~~~~~~~~~~~~~~~~~~

A run is a stretch of consecutive lookups of one frame. The engine keeps the
frame number of the last lookup and a 16-bit run counter. A lookup whose
frame number differs from the one before, or whose line context has
``frame_gap`` set, moves the counter on by one before its entry is compared
and written. Lines are looked up in firing order and the frame number only
moves forward, so every angle of a frame falls into one run, and a run never
comes back once the frame has changed. We keep the run rather than the frame
because the 16-bit frame number wraps. With the frame in the record, slot 5
written by angle 0 of frame 3 would still match angle 1 of frame 65,539 if
that frame lost its angle 0, because both carry frame number 3 and the header
in memory says frame 3, angle 0 as well. With the run, the lines of frames 4
to 65,538 have moved the counter on, so the entry belongs to an old run and
does not count.

The run counter wraps too, so old entries have to go before it comes round.
That is the scrub's job. In every cycle in which the record port would
otherwise idle, the scrub reads the next word, compares both entries with the
current run in the following cycle, and in the third cycle writes the word
back with every valid entry of another run cleared. When both entries are
current or empty it writes nothing. The compare is registered before the
write-back, so the scrub adds no logic between the RAM output and its write
data. The port serves one access at a time (a lookup, a clear or a scrub
step), and after each lookup or clear the scrub has the next turn. This gives
the bound:

* a pass over the 512 words takes 1,536 cycles on an idle port and at most
  512 x (3 + 2) = 2,560 cycles under any load,
* at most 512 lookups are served while the scrub goes once round, so the run
  counter moves on by at most 512 during a pass,
* an entry is therefore cleared before the counter is more than 512 runs past
  it, against the 65,536 runs it would take to match again.

The bound counts lookups, not cycles or frames, so it holds for the shortest
legal frame, which is one cycle (the sequencer decides a trigger in every
cycle, and every frame-end flag advances the frame number, accepted or not).
Two assertions check it in every simulation: a valid entry read by a lookup
is never more than 512 runs behind, and once a whole pass has run since the
last new run, every valid entry belongs to the current run.

The scrub starts when the sweep after ``rst_n`` ends and then never stops,
so it is left out of ``busy_o``. A line waits at most three cycles for a
scrub step to leave the port, and with the queue backed up it is served once
every five cycles (its lookup and one scrub step).

The frame number alone cannot separate two lines in a row whose frames are
a non-zero multiple of 65,536 apart. That takes at least 65,536 frame
advances with no line reaching the engine, for example while ENABLE is clear
for 6.5 s and the transmit controller goes on firing at 10 kHz with
``frame_end`` on every descriptor. Without a new run, the entries written
before the gap would stay current, and an angle whose previous angle was lost
after the gap would continue the block that the same slot's previous angle
left before it. The sequencer therefore counts the frame advances between two
accepted firings, the first one's own advance included, and sets
``frame_gap`` on a firing that follows 65,536 or more of them (Sequencer
specification, section Frame number). Every accepted firing reaches the
engine as one line, in firing order, so the advances
between two lookups are exactly those between their two firings, and a
lookup with ``frame_gap`` clear and the same frame number as the one before
is always of the same frame. Two assertions tie the bit to the run:
``frame_gap_new_run`` (a lookup with the bit set moves the counter on) and
``same_frame_same_run`` (a lookup with the bit clear and the previous
lookup's frame number keeps it).

Wall filter
~~~~~~~~~~~

``ubf_wall_filter`` forms the filtered beats of a Doppler member. It takes
each data beat of the member's own line together with the beats at the same
place of the T - 1 history lines, which the engine reads from its read buffer
one term at a time, and returns the filtered beat and its saturation flag as
the Interface specification, section Doppler ensemble (Filter arithmetic),
defines them.

======================  =====  ========  ================================================================
Port                    Dir    Type      Description
======================  =====  ========  ================================================================
``clk``, ``rst_n``      in     1         Core clock and asynchronous active-low reset
``beat_valid_i``        in     1         A data beat of the line is offered
``beat_ready_o``        out    1         Register, the offered beat is taken in this cycle
``beat_i``              in     128       The line's own beat (term 0)
``taps_i``              in     3         T, 2 to 4
``coef_i``              in     4 x 16    h_0 to h_3, signed Q3.13
``term_counts_i``       in     3         Bit j is set when history term j counts for this beat (j = 1 to 3)
``history_read_o``      out    1         Register, read of one history term of the offered beat
``history_term_o``      out    2         Register, the term j of the read, 1 to T - 1
``history_data_i``      in     128       The history beat of the read made in the cycle before
``filtered_valid_o``    out    1         Register, a filtered beat is offered
``filtered_ready_i``    in     1         The filtered beat is taken
``filtered_o``          out    128       Register, the filtered beat
``saturated_o``         out    1         Register, a halfword of ``filtered_o`` was clipped
======================  =====  ========  ================================================================

The engine offers a beat with ``beat_valid_i`` and holds ``beat_i``,
``taps_i``, ``coef_i`` and ``term_counts_i`` until the cycle in which
``beat_ready_o`` is high, which takes the beat. Terms j >= T are ignored,
and a term whose bit in ``term_counts_i`` is clear adds zero. Values of
``taps_i`` outside 2 to 4 never reach the filter, because the sequencer
rejects the descriptor, and an assertion checks it.

``history_read_o`` is high in every cycle in which the filter issues a term
from 1 to T - 1, whether the term counts or not, and the engine must drive
``history_data_i`` in the next cycle with the beat of that term at the place
of the offered beat. Reads are made only while a beat is offered, the last
one in the cycle of ``beat_ready_o``. The engine must therefore keep the
history of the offered beat readable from the first cycle of
``beat_valid_i`` up to and including the cycle of ``beat_ready_o``, and it
answers the read of the handshake cycle from the beat just taken, so it may
move its history addresses on with the handshake. The data returned for a
term that does not count are ignored and may be anything.
``filtered_o`` and ``saturated_o`` are held while ``filtered_valid_o`` is
high and ``filtered_ready_i`` is low. Every output is a register, so no
combinational path runs through the filter.

The filter works through a beat one halfword pair at a time (pair p is
halfwords 2p and 2p + 1, bits 32p + 31 to 32p) and through the T terms of a
pair in order, one term per cycle, with one product for each halfword of the
pair. A term passes three stages. The issue stage makes the term's history
read and picks its coefficient, which is zero for a term that does not
count. The select stage takes the two halfwords from ``beat_i`` or
``history_data_i`` and registers them with the Booth digits of the
coefficient. The multiply stage adds both products into the pair's two sums,
and a first term starts its sum from the rounding half (4,096) instead of
the sum so far. In the cycle after a pair's last term has been added, its two
halfwords are saturated and written, pairs 0 and 1 into a hold register and
pairs 2 and 3 into the output beat, which takes the held pairs together with
pair 3. For T = 2 and an idle filter, with the beat offered from cycle 0:

=====  ===============  ============  ===============  ===============  =========================================
Cycle  Issue (p, j)     Read          Select (p, j)    Multiply (p, j)  Write
=====  ===============  ============  ===============  ===============  =========================================
0      0, 0
1      0, 1             term 1        0, 0
2      1, 0                           0, 1             0, 0
3      1, 1             term 1        1, 0             0, 1
4      2, 0                           1, 1             1, 0             Pair 0 into the hold register
5      2, 1             term 1        2, 0             1, 1
6      3, 0                           2, 1             2, 0             Pair 1 into the hold register
7      3, 1 (ready)     term 1        3, 0             2, 1
8                                     3, 1             3, 0             Pair 2 into the output beat
9                                                      3, 1
10                                                                      Pair 3 and the held pairs, valid next
=====  ===============  ============  ===============  ===============  =========================================

A beat therefore takes 4T cycles of issue. With ``beat_valid_i`` and
``filtered_ready_i`` held high, the next beat is issued from cycle 4T on,
and the filter takes a beat and offers a filtered beat every 4T cycles (16 at
T = 4), the rate that the Interface specification, section Doppler ensemble
(Rate), gives. From an idle filter, ``filtered_valid_o`` rises 4T + 3 cycles
after the first cycle of ``beat_valid_i`` (cycle 11 above).

The first term of pair 2 is issued only when the output beat is free or is
taken in that cycle, because pairs 2 and 3 are written there directly. The
previous filtered beat is offered from cycle 3 of the next beat on and that
term comes in cycle 2T at the earliest, so an engine that is ready never holds
the filter up. While the engine holds a filtered beat, the next beat waits at
pair 2 with its pairs 0 and 1 in the hold register, and goes on in the cycle
in which the filtered beat is taken.

The sums are 34 bits wide and hold every sum S of the Interface
specification exactly, and the products are exact, so the only error of the
filter is its one rounding. Each halfword that is not clipped is within half
an LSB of S / 8,192, with a tie rounded up. A clipped halfword is off by
more, and ``saturated_o`` reports it.

Each multiplier forms eight rows of its halfword times a radix-4 Booth digit
of the coefficient, with the sign extension of the rows folded into constant
bits, and a Dadda tree reduces them with the rounding half or the sum so far
to two rows, which a carry-propagate add turns into the new sum. The library's
adder cells drive inverted outputs, so the tree keeps track of which of its
bits are inverted, and most bits pass from one adder to the next without an
inverter. The Synthesis document, section Units, gives the unit's cells and
timing.

``rst_n`` drops the beat in progress and a filtered beat that has not been
taken. The control state is reset, so no read, ready or valid is raised
during reset, and a beat offered in the first cycle after it is started at
once. The sums and the data registers are not reset, because a first term
replaces the sum and no data register is read before it is written.

Sizing case
-----------

The worst rate into the FIFO is a large-build IQ line at decimation 1: eight
32-bit samples per sample period of 16 cycles, which is 2 bytes per cycle or
one beat every 8 cycles. With 16 bursts of 16 beats outstanding and 2 us
(1,200 cycles) of write latency, the port drains 256 beats per 1,200 cycles,
about 1.7 times that rate, and the read channel keeps the same pace, so
latency alone never backs the FIFO up for a plain line. Holding headers costs
no FIFO space, because a header is built from the line table when it is sent.

The case that fills the FIFO is compounding onto the same line slot in
back-to-back firings at decimation 1 with the smallest W + L (71 periods in
the large build). Line k + 1 opens about 72 periods (1,152 cycles) after the
last sample of line k. Its data must then wait for the data responses of
line k (1,200 cycles), the header response of line k (1,200 cycles) and its
own header and partial-sum read (1,200 cycles), and a 2,048-cycle stall of
the whole port can come on top.

================================================================  ==========
Beats held in the FIFO, large build, IQ, decimation 1              Beats
================================================================  ==========
Waiting for the previous line and the read, (3,600 - 1,152) / 8    306
2,048-cycle stall of AW, W, B, AR and R at one beat per 8 cycles   256
Burst being filled (fewer than 16 beats queued)                    15
Formed bursts not yet read out (four-entry beat order queue)       64
Upper bound                                                        641
FIFO size                                                          768
================================================================  ==========

The unit test ``compound`` runs this case in its sizing phase (see
Verification).

AXI master
----------

===========  ===================  ========================================
Signal       Value                Note
===========  ===================  ========================================
AWID, ARID   0                    Responses return in order
AWSIZE       4                    16-byte beats, the same for AR
AWBURST      INCR                 The same for AR
AWLEN        0 to 255             ``len`` of the command (at most 15 for a beamformed line and for AR)
AWCACHE      4'b0011              Normal, non-cacheable, bufferable
ARCACHE      4'b0011
AWPROT       0                    The same for AR
AWLOCK       0                    The same for AR
AWQOS        0                    The same for AR
WSTRB        all ones
BREADY       1                    Low during reset and the cycle after it
RREADY       1                    Low during reset and the cycle after it
===========  ===================  ========================================

Commands and beats pass through two-entry queues. The W beats of a burst can
go out from the cycle in which its AWVALID is raised, without waiting for
AWREADY, because a subordinate may wait for WVALID before it raises AWREADY
(AMBA AXI Protocol Specification, section Dependencies between channel
handshake signals). No W beat is presented before the AW of its own burst,
and W bursts follow the order of their AWs. When the last beat of a burst is
taken before its AW, WVALID stays low until the AW handshake. A write burst
has 1 to 256 beats, and at most ``Cfg.write_bursts`` bursts (16 in the shipped
builds, 2 in the proof build) are outstanding, counted from AW acceptance to
B. While that many are outstanding AWVALID stays low, and once AWVALID is
raised it stays high with a stable payload until AWREADY. The same holds for
WVALID. After ``rst_n`` ends, no valid is raised in the first cycle.

Each B response is matched to the oldest outstanding burst. SLVERR and DECERR
count as errors. EXOKAY is not expected for these writes and counts as OKAY.
On an error the master pulses ``events_o.write_error`` and loads
``write_error_capture_o`` with the burst's address and the firing index from
its tag. The capture always holds the latest error, and the register file
keeps the first one. A B response with no outstanding burst is ignored (an
assertion flags it in simulation).

Reads work the same way. Read commands pass through a two-entry queue onto
AR, at most 16 read bursts are outstanding from AR acceptance to the last R
beat, and ARVALID is held with a stable payload until ARREADY. R beats are
matched to the oldest outstanding read burst and counted, so each beat is
passed on with the burst's tag, and RLAST is checked against the count by an
assertion. An R beat with SLVERR or DECERR pulses ``events_o.read_error`` and
loads ``read_error_capture_o`` with the address of that beat and the firing
index from the tag.

Reset
-----

``rst_n`` empties every queue, the line table, the hazard records and the
read buffer, and no line context is released for the lines that were open.
The slot record is not reset. It is cleared by the sweep that follows the
reset (section Compounding engine).
A reset in the middle of a read-add-write leaves AXI with no valid asserted,
like a reset in a plain write. The subordinate on the AXI link must be reset
with ``rst_n``, because a burst cut in half cannot be completed by one side
alone. BREADY and RREADY are low while ``rst_n`` is asserted and in the first
cycle after it, so no port takes a transfer while the logic behind it is in
reset. A sample may arrive in the first cycle after reset and opens its line
normally.

Verification
------------

The unit test ``output_path`` runs both units together in the large, small and
proof builds, each against its own AXI memory model with random AW and W
ready, in-order B responses with a random latency of up to 1,200 cycles (150
in the proof build, whose two outstanding bursts would otherwise drain far
slower than the shipped builds' sixteen), and error injection. Expected
blocks come from a model in the testbench built from the line layout alone.
At every context release it checks the header words, that every valid beat
was written exactly once with the expected data, and that no beat past the
valid count was written. The memory model also checks the AXI attributes, the
4 KB rule, WLAST against AWLEN, no W beat before its burst's AW is presented,
at most ``Cfg.write_bursts`` outstanding bursts, payload stability, no valid
during or just after reset, that a header is never issued before its data
responses, and that headers are issued in line order. A beat that comes before the AW handshake
of its burst is held by the model until that handshake, and the test fails
if no beat came early. Every combination of mode and decimation is checked
at least once.
The overflow phase cuts one line while the port is stalled and lets the port
go again before the line ends (the line must stay cut), then opens a line
while the FIFO is still full (it keeps zero beats), then runs a clean line.
The capture phase sends capture lines of 1 to 12 blocks with random gaps in
requests and beats, half of them near a 4 KB boundary and two with an error
response on their first data burst, a line that ends early with OVERFLOW, and
one without a block. The model checks that every grant follows a request
and never comes in two cycles in a row, and, against the state of the cycle
of the request that it answers, that the FIFO's beats plus the beats still
owed to earlier grants leave room for the block, that ``line_in_flight_i``
was low in the cycle before and that every earlier line has its last beat in
the FIFO. At every AW of a capture line it checks that
the burst starts where the last one ended and is exactly as long as the 4 KB
boundary, the burst length and the line's remaining beats allow. Then a
capture is requested while a beamformed line is 60 cycles from its first
sample with ``line_in_flight_i`` high, so its first grant must wait for that
line's last beat, and a capture without a block ends in the same place and
must wait as well. Last, with AW and W held not ready, a capture asks for
blocks until none is granted for 300 cycles. The large build must take
exactly 8 blocks and the small 16, the proof build at least 10 (its 3-beat
blocks fit into the room that the beat buffer and the AXI master's queue
free), and in every build the room left must be less than a block. The
reset phase asserts ``rst_n`` in the middle of a line, with the memory model
reset too, and opens a new line in the first cycle after reset. It is run
with ``make unit UNIT=output_path BUILD=<folder>``.

=========================================================  ========  ========  ========
Phase and result                                           Large     Small     Proof
=========================================================  ========  ========  ========
Lines checked, capture lines included                      70        70        64
Four contexts open at once                                 yes       yes       yes
Error responses on data bursts                             13        14        10
Error responses on header bursts                           6         6         7
Beamformed bursts cut at a 4 KB boundary                   25        24        12
W beats taken before the AW handshake of their burst       7         17        32
Overflowed beamformed lines                                3         3         3
Sizing phase peak FIFO occupancy (beats)                   256       134       not run
Capture lines (OVERFLOW, without a block, WRITE_ERROR)     11 (4,    11 (4,    11 (4,
                                                           2, 2)     2, 2)     2, 2)
Blocks granted                                             65        59        55
Blocks taken into the stalled FIFO                         8         16        12
Capture bursts cut at a 4 KB boundary                      26        13        2
Capture bursts cut at the configured length                0         0         33
Capture bursts longer than 16 beats                        31        21        0
Captures whose first grant waited for a line in flight     1         1         1
=========================================================  ========  ========  ========

The figures come from one run of ``make unit UNIT=output_path`` on the
present RTL. A build takes about a minute and the run 1 s.

The unit test ``axi_master`` drives 24 write bursts through the AXI master
alone, in the large build and in the proof build (two bursts outstanding).
The first two bursts of each phase have 256 and 255 beats, every third has
17 to 256 and the others 1 to 16. The phases run against a subordinate with
random AW and W ready, then against one that raises AWREADY only in the cycle
after it sees WVALID, and last against one that holds B back until AW has
stopped at the outstanding limit for 600 cycles. Every AW, W beat and
response is checked against the planned bursts in order, the outstanding
bursts are counted from the AW to the B handshake and must never exceed
``Cfg.write_bursts``, the last phase must reach exactly that many, and each
phase must finish within 40,000 cycles. In the last run the phases took
3,014, 1,561 and 1,965 cycles in the large build and 2,189, 2,091 and 2,500
in the proof build. It is run with ``make unit UNIT=axi_master
BUILD=<folder>``.

The unit test ``compound`` runs the writer, the compounding engine and the
AXI master together in the large and small builds against a memory model
with reads, random AW, W and AR ready, R beats with gaps, and B and R
latencies of up to 1,200 cycles. Its scoreboard keeps every line block as the
last finished line left it and applies the rules of the Interface
specification, section Compounding, to get each accumulating line's expected
sums and header. At every AR it checks that the reading line is the oldest
open line of its block. The phases are: frames of one to four angles over one
to three interleaved slots in every mode and decimation with error responses
on R (data and header beats) and B; a lost first angle, an accumulating angle
0 and sixteen angles on one slot; lines three times longer
than the read buffer under 1,200-cycle read latency; a first angle cut by
overflow followed by two angles; first angles whose header write fails; the
sizing case (large build); ``rst_n``
in the middle of a read-add-write, followed by an angle of a new frame onto
the block from before the reset; the slot record; and the wrap of the frame
number. The record phase
checks that ``busy_o`` stays high for exactly the 512 cycles of the sweep,
sends three angles of one slot from the first cycle after a reset (they open
during the sweep), and after another reset sends an accumulating angle onto a
block whose header from before the reset matches its frame and previous
angle, and the lost first angle of a frame in the second of two buffers of
one slot whose old header matches. Both must be flagged ANGLE_SEQUENCE and
the angle after each must continue. A monitor checks after every reset that
no read and no header leaves the engine during the sweep. The header error
phase lets bursts with an error response leave memory as it was. A clean
angle 0 is written, and then angle 0 of the same frame again with SLVERR on
its header, so the header in memory matches angle 1. This is done once
across a reset, with the first data burst failing too and angle 1 opening
after the response, and once with a 900-cycle write latency, so that angles
1 and 2 open while the failing line is in flight and are held by the hazard.
Each time angle 1 must be flagged ANGLE_SEQUENCE with zero partial sums and
angle 2 must continue it.

The capture phase comes before the frame wrap phase. On each of two slots it
writes a plain angle 0 of frame 0, then a capture line of 3 blocks with angle
0, then accumulating angles 1 and 2 of frame 0, with a write latency of 900
cycles. The capture header has fewer than 65,536 valid beats, so its word 0
reads as frame 0, and with its angle field it matches angle 1. Only the
record, which the capture line left empty, stops angle 1 from continuing it.
Angle 1 must be flagged ANGLE_SEQUENCE with zero partial sums, its read must
wait for the capture line's header response (the AR check above), and angle
2 must continue angle 1. A third capture line of 2 blocks between two frames
is followed by a whole frame of three angles on its slot, which must
continue. The capture lines are checked beat for beat and header word for
header word, and at least one of their bursts must be longer than 16 beats.

The frame wrap phase runs last. Probe slots get a frame of one or two clean
angles, and after that every frame is one plain RF line of one depth on one
of four filler slots, so frames pass as fast as the writer takes lines (about
ten cycles each) and every frame is a run of its own. The test frame comes
65,537 frames after the first. Two probes last written exactly 65,536 frames
earlier lose their first one or two angles there, so the header in memory
and the record entry both match the next angle in their 16 bits. That angle
must be flagged ANGLE_SEQUENCE with zero partial sums, and the angle after
it must continue it. Probes last written 65,535 and 65,537 frames earlier
lose their first angle too. Probes last written 65,536 frames, 2^15 - 1
frames and 511 to 513 frames earlier send every angle, and so do four slots
whose neighbours under either pairing of a record word (slot - 1 and slot +
512) hold the previous frame. Their angle 0 is followed by 3,000 cycles of
lines of the test frame before angles 1 and 2, so the scrub passes over
their words while one half is current and the other stale, and both angles
must continue. Last, two slots see 65,536 frames pass with no line at the
engine, as when every trigger in between is ignored. When one line of
another frame comes in between, angle 1 must be flagged. When none does,
angle 1 comes with ``frame_gap`` set, as the sequencer marks it, and must be
flagged as well, and angle 2 with the bit clear must continue it. The phase
also runs alone with ``ARGS=+frame_wrap_only``.

The scoreboard keeps its own record of the last line opened on each slot
since reset, with the run of that line, counted without a wrap, and a line
whose record entry came from a line with a failed header write does not
continue. It is run with ``make unit UNIT=compound BUILD=<folder>``.

=========================================================  ==============  ==============
Result                                                     Large           Small
=========================================================  ==============  ==============
Lines checked (accumulating)                               66,053 (120)    66,117 (156)
Lines that continued their frame                           103             133
Lines flagged ANGLE_SEQUENCE                               15              18
Matching stored headers refused by the slot record         8               8
Failed header writes                                       3               8
Matching stored headers refused after a failed header      2               5
Lines opened during a record sweep                         10              13
Lines with a saturated sum                                 42              40
Angles that kept a shorter stored valid length             2               2
Reads checked against earlier writes                       1,038           830
Lines whose read was held by the hazard                    72              91
Angles opened while a capture of their slot was in flight  6               6
Capture lines (bursts longer than 16 beats)                3 (5)           3 (3)
R error beats (on headers)                                 4 (2)           10 (5)
Cycles with a read waiting for read-buffer room            57,867          80,324
Most reads outstanding                                     16              16
Sizing phase peak FIFO occupancy (beats), no overflow      483             not run
Frame wrap, matching block and record set up               4               4
Frame wrap, record entry a whole run wrap old              2               2
Frame wrap, continued across 65,536 frames in one run      1               1
Simulated cycles                                           998,801         1,019,996
=========================================================  ==============  ==============

The last run of ``make unit UNIT=compound`` took 7 s on a loaded machine,
after a build from cached objects. A build from scratch took 6 to 8 minutes
when it was last measured, before the capture lines. On the engine before the run
number and the scrub, the frame wrap phase fails in both builds. The two
lines whose first angles were lost 65,536 frames after the last write and
the line with one line of another frame in between continue the old block
with a clean header, and the other phases pass.

The sizing phase sends one first angle and three accumulating angles of 640
IQ depths at decimation 1 onto one slot, 1,152 cycles apart, with 1,200
cycles of latency on every B and R and one 2,048-cycle stall of all channels.
The peak of 483 beats is below the bound of 641 in the section Sizing case.

The SymbiYosys proof ``dv/formal/compound_order.sby`` runs ``ubf_compound``
of the proof build, with its record and reader, against a free writer and a
free AXI side that keep the writer's order (data and headers in line order, a
header after its line's responses and, for a line that reads, after
``sums_done_o``, a data burst within ``sums_ready_o``). Lines are plain,
accumulating or Doppler members with T = 2 to 4, on free line slots. The
harness sets ``RecordSlots`` to 4, a record of two words that keeps the sweep
after reset to two cycles instead of 512. The properties are that no read
command leaves for a line while an earlier line of its slot is open, that
is, has a write queued or outstanding or its header unanswered, that no
history read of a filtered member leaves while an earlier line on any of its
history slots is open, and that reads leave only for accumulating lines and
filtered members. ``output_doppler.sby`` and ``doppler_beats.sby`` prove the
copies and pair responses of filtered members and, bounded, their beats. Data never steers a read, so the proof holds the data at
zero. It is a k-induction of depth 2 with ``frame_gap`` driven freely, and the
Formal proofs specification, section Results, gives its run time. The record
lookup adds two cycles before a line's read can leave. The same properties
run as concurrent assertions with random data in ``make formal-sim``, which
counts 1,073 reads, 506 of them after a hold, and 457 history reads, 361 of
them after a hold on a history slot. The twin also checks every history beat
that the wall filter reads for a term that counts against the beat that
memory returned for that term and place (``history_data_sva``), 1,432 reads,
1,144 of them for beats from data beat 6 on of T = 4 members, which the
second or a later group brings in the proof build's buffer.
The proof does not cover the record itself. In ``make formal-sim`` the
harness also keeps a shadow of the run rule, with runs that never wrap, and
checks the outcome of every lookup against it whatever the scrub has done to
the RAM in between (``record_follows_runs_sva``, with frame numbers 0 and 1,
``frame_gap`` on one line in 16 and angles 0 to 2 at random). It counts 58
lines continued from the record and 11 lookups refused only because of
``frame_gap``, and fails below 10 and 2. The scrub's bound is checked by the
engine's assertions in simulation only.

The unit test ``wall_filter`` runs ``ubf_wall_filter`` alone against a
model of the engine's side. The model answers each history read in the next
cycle with the beat of the read's cycle, or with random data for a term that
does not count, and drives random data on every input that is not in use,
the coefficients and history of terms past T included. The expected beats
come from ``gen.py``, which is written from the filter arithmetic of the
Interface specification. The beats cover every T with every
``term_counts_i`` pattern, random and full-scale coefficients and samples,
halfwords that clip both ways at every T, the largest sums (4 x 2^30 and
-4 x 32,768 x 32,767), and sums whose S + 4,096 is a multiple of 8,192 or
one away from it, each at least 20 times for either sign of S. ``gen.py``
fails when the beats miss one of these cases. The beats come with random
gaps on ``beat_valid_i`` and random backpressure with stalls of 8 to 40
cycles. Six times a reset in mid-beat is followed by a beat in the first
cycle after reset, which must be taken 4T - 1 cycles later. In streams of
back-to-back beats with ``filtered_ready_i`` high, every beat must be taken
and filtered exactly 4T cycles after the one before, and a beat offered to
an idle filter must be filtered 4T + 3 cycles after it was first offered.
The testbench fails when one of these measurements falls short. It is run
with ``make unit UNIT=wall_filter``, whose last run gave:

=========================================================  ==============
Result                                                     Value
=========================================================  ==============
Beats checked                                              592
Beats with a clipped halfword                              124
Beats dropped by the six resets                            10
Back-to-back beats timed at T = 2, 3 and 4                 25, 29, 27
Beats timed from an idle filter                            6
Cycles with a filtered beat held by backpressure           1,794
Beats that waited for the output beat                      90
Simulated cycles                                           9,222
=========================================================  ==============

A build takes about half a minute and the run well under a second. No other
test runs the filter yet, because the engine does not instantiate it.

Area, large build, measured with ``make synth-unit UNIT=<module>`` before
placement (cells without the RAM macros), when the read channel and the
compounding engine were added:

=======================  ===============  ===============  ================
Unit                     Before           After            Worst slack (ps)
=======================  ===============  ===============  ================
``ubf_compound``         not built        10,493           +640
``ubf_output_writer``    12,699           13,068           -21
``ubf_axi_master``       6,147            11,043           +642
=======================  ===============  ===============  ================

The writer and AXI master together took 24,111 cells then, against 25,000.
The AXI master grew by its read channel, mostly the 16-entry queue of
outstanding reads. The writer missed timing by 21 ps on the path from its
line queue through the burst size to the per-line pending count, which the
credit check lengthened. In its last measurement the writer has 13,038
cells and a worst slack of 261 ps (Synthesis document, section Units).

The slot record was measured the same way on the compounding engine before
and after it was added:

=======================  ===============  ===============  ================
``ubf_compound``         Cells            RAM macros       Worst slack (ps)
=======================  ===============  ===============  ================
Without the record       10,392           4                +85
With the record          11,482           8                +133
With the header clear    11,761           8                +41
With the run and scrub   12,346           8                +79
With ``frame_gap``       12,210           8                +77
Burst beats registered   12,282           8                +436
=======================  ===============  ===============  ================

``frame_gap`` adds one OR term to the run update, and the 136 cells fewer
are the mapper's variation between two runs, not a saving. Up to that run the
worst path was ``issuer_first_q`` to ``reserved_q``, through the burst's data
beats, the room check and ``read_issue``. It failed by 12 ps in one
whole-design run of the small build, so the data beats and the reservation
limit they leave are now registered in the issuer's two rest cycles, and the
room check is a single compare of ``reserved_q`` with that limit. The unit's
worst path is now in the read order FIFO (+436 ps). With the writer and AXI
master figures below, the three units take 36,363 cells of their 37,000.

The record costs 1,090 cells, of which 342 are the row multiplexer and glue of
its RAM wrapper and the rest the lookup queue, the compare, the word merge and
the sweep counter. Its four macros hold 21,504 bits. A first version wrote
one half of the word with the write mask and failed by 1,564 ps, because one
gate drove the mask pins of all four macros, so the whole word is now written
back with a constant mask. Measured on the same tree, the writer has 13,038
cells (+261 ps) and the AXI master 11,043 (+642 ps), so the three units take
35,563 cells of their 37,000.

Clearing the entry of a failed header adds 279 cells for the clear queue, the
predecessor bits and the read address multiplexer of the record, which brings
the three units to 35,842 cells. The worst path of the engine (+41 ps) runs
from the read issuer into the read-buffer reservation, which the change does
not touch.

The run number and the scrub add 585 cells (the frame and run registers, the
scrub's word pointer, its registered copy of the word and compare, and the
turn between the scrub and the lookups), which brings the three units to
36,427 cells with the writer and AXI master figures above. The record stays
in its four macros, because an entry is still 21 bits. The worst path is
the same one from the read issuer into the read-buffer reservation, and its
slack moved from +41 to +79 ps between the two runs with no change to that
path. The scrub's own paths keep more than 800 ps (``scrub_stale_q``
+1,124 ps, ``record_run_q`` +892 ps, the record's read address +949 ps),
taken from the same netlist with the constraints of ``make synth-unit``.

The split of the engine into ``ubf_compound``, ``ubf_compound_record`` and
``ubf_compound_reader``, with the same logic, brings it to 12,656 cells at
+383 ps, and the three units to 36,737 cells of their 37,000 (Synthesis
document, section Units).

Capture lines and the registered crossings between the engine and the writer
were measured the same way, each unit before and after:

=======================  ===============  ===============  ================
Unit                     Before           After            Worst slack (ps)
=======================  ===============  ===============  ================
``ubf_output_writer``    13,111           13,604           +333, +391
``ubf_compound``         12,685           12,821           +393, +424
``ubf_axi_master``       11,124           11,124           +666, +666
=======================  ===============  ===============  ================

The writer's first version took 14,050 cells at +191 ps. Its worst path ran
from ``capture_request_i`` through the grant and the line open into the
per-line counters. The line table now takes a grant a cycle later from a
register, the sent and open counts take each burst from the issue registers
as the pending count does, and the pending counts have the 10 bits of the
FIFO's count, which gave the figures above. The worst paths are the line
queue into ``sums_cover_q`` in the writer and the read buffer's line queue
into ``reserved_q`` in the engine. The AXI master's netlist is the same, because
the large build keeps 16 write bursts outstanding and the W path never
limited the burst length. The Synthesis document, section Units, gives where
the cells go.

The concurrent assertions in the RTL cover the handshakes between the units
and towards AXI, the FIFO (no write when full, no read when empty), the line
table and the 4 KB rule. They are on in every simulation.

The SymbiYosys proof ``dv/formal/output_path.sby`` runs on the proof build
with arbitrary AW and W ready, B at any time after a burst's AW handshake
and last W beat, error responses, free
block base addresses, and lines of one to three depths in either mode at
decimation 1 with line slot 0. One sample, chosen by the solver, carries a
marker value, and every other sample is zero. No header field can hold the
marker. The properties are that the marker reaches W at most once, never
before it was given, and exactly once by the time the path is idle unless an
overflow was reported, and that AW and W are held stable until accepted. It
is a bounded proof of 24 cycles, and the Formal proofs specification, section
Results, gives its run time. The shortest trace in which a line is written in
full, header included, and the path is idle again is 23 cycles, so the bound
covers single short lines end to end but not several lines overlapping in the
FIFO. The multi-line cases are left to the unit test. The same
properties run as concurrent assertions in Verilator in the
unit test ``output_formal``, which drives eight copies of the proof harness
with random stimulus for 30,000 cycles each and requires every marker to be
delivered. This proof and the proofs of the writer, the packer and the AXI
master hold the capture inputs idle, so capture lines are checked by the unit
tests ``output_path`` and ``compound`` only. The AXI master proof runs the
proof build's two outstanding write bursts.

Not covered: the compounding rules at the top level with the IQ demodulator in
front are left to the top-level compounding tests. Three of them run a case,
reset the core with the memory model kept, and run a second case onto the
blocks left behind: ``compound_stale_header`` (a matching header of the same
frame), ``compound_ping_pong`` (a lost first angle in the second of two
buffers) and ``compound_sweep_trigger`` (a trigger in the first cycle after
the reset, ignored because ENABLE is clear, and an accumulating trigger
accepted 261 cycles after the reset, during the sweep, followed by a whole
frame on the same block). Capture lines with the capture reader, the lane
return and the sequencer in front are left to the top-level capture tests.

Known limitations
-----------------

* The header's valid and expected counts are 16 bits wide, which holds the
  longest legal line (32,768 beats in a large-build IQ line at decimation 1).
  A capture header's valid count is 20 bits wide, which holds the longest
  capture (393,312 data beats). The writer counts a capture line's blocks in
  the same 16-bit register, of which the header uses 13 bits.
