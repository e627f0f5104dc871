Output path specification
=========================

The output path turns the stream of beamformed output samples into line
blocks in memory. ``ubf_output_writer`` packs the samples of a line into
128-bit beats, queues them in the output FIFO, cuts them into bursts and keeps
the line's header aside until the line is finished in memory.
``ubf_axi_master`` puts those bursts on the AXI write channels and returns the
responses in order. The layout of a line block is given in the Interface
specification, section Line block in memory. This document says how the two
units produce it and in what order things happen on the bus.

A line moves through the writer like this:

1. The first sample of the line (``first`` set, beam 0) opens it on its line
   context. The writer reads the line's settings from ``line_ctx_i[ctx]`` and
   works out the block address and the expected number of data beats.
2. The packer places every sample into the current beat. A beat goes into the
   output FIFO when it is full or when the line's last sample has been placed.
3. The burst former cuts the queued beats of the oldest unfinished line into
   INCR bursts. Lines leave the FIFO strictly in order.
4. When every beat of the line is in a burst, the line's header joins the
   header queue. The header is issued as a one-beat burst once every data
   burst of its line has its B response. Meanwhile the next line's bursts keep
   going.
5. The B response of the header releases the line context
   (``ctx_release_o``) and pulses ``line_done``.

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

``ubf_axi_master`` (type parameters ``axi_req_t``, ``axi_resp_t``):

==========================  =====  =========================  ====================================================
Port                        Dir    Type                       Description
==========================  =====  =========================  ====================================================
``clk``, ``rst_n``          in     1                          Core clock and asynchronous active-low reset
``wr_cmd_*_i/o``            both   as the writer              Burst commands from the writer
``wr_data_*_i/o``           both   as the writer              Beats from the writer
``wr_resp_valid_o``         out    1                          One response per burst, in burst order
``wr_resp_o``               out    ``ubf_wr_resp_t``          Error (SLVERR or DECERR) and the burst's tag
``axi_req_o``               out    ``axi_req_t``              AW, W, B ready, AR and R ready
``axi_resp_i``              in     ``axi_resp_t``             AW ready, W ready, B, AR ready and R
``events_o``                out    ``ubf_events_t``           ``write_error`` pulse, other bits zero
``write_error_capture_o``   out    ``ubf_error_capture_t``    Address and firing index of the latest failing burst
``read_error_capture_o``    out    ``ubf_error_capture_t``    Zero, the read channel is not used
``busy_o``                  out    1                          A command or beat is queued or a burst is outstanding
==========================  =====  =========================  ====================================================

Between the two units
---------------------

The command and data paths are valid/ready handshakes, and a command or beat
is held with its payload until it is accepted. The response path has no
ready. Responses come back in the order the commands were accepted. The
writer's tag is laid out as follows.

=====  =========================================================
Bits   Field
=====  =========================================================
9:0    Firing index of the line (the AXI master captures it on an error)
11:10  Line context
12     Set for a header burst
15:13  Zero
=====  =========================================================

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
line, and no burst crosses a 4 KB boundary. After each burst, and after it
moves to a new line, the burst former rests for two cycles while it works out
the next address and its room, so it issues at most one burst every three
cycles. For example, a line whose data
starts at 0x1000_0FC0 and holds 40 beats is written as bursts of 4, 16, 16 and
4 beats, at 0x1000_0FC0, 0x1000_1000, 0x1000_1100 and 0x1000_1200.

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
Line slot, n0, N        ``line_ctx_i[ctx]`` (line_slot, start_depth, sample_count)
OVERFLOW                Set when a beat of the line was dropped
WRITE_ERROR             Set when any data burst of the line had SLVERR or DECERR
WINDOW_ERROR            OR of ``window_error`` over the line's samples (set on its last depth)
Compounding flags       Zero (READ_ERROR, ANGLE_SEQUENCE, SATURATED), compounding is not built
RF mode, decimation     ``line_ctx_i[ctx].settings``
Beams                   ``Cfg.beams``
Expected data beats     The table in Line framing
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

Sizing case
-----------

The worst rate into the FIFO is a large-build IQ line at decimation 1: eight
32-bit samples per sample period of 16 cycles, which is 2 bytes per cycle or
one beat every 8 cycles. With 16 bursts of 16 beats outstanding and 2 us
(1,200 cycles) of write latency, the port drains 256 beats per 1,200 cycles,
about 1.7 times that rate, so latency alone never backs the FIFO up. Holding
headers costs no FIFO space either, because a header is built from the line
table when it is sent. What fills the FIFO is a stall of the port.

================================================================  ==========
Beats held in the FIFO, large build, IQ, decimation 1              Beats
================================================================  ==========
Burst being filled (fewer than 16 beats queued)                    15
Formed bursts not yet read out (four-entry beat order queue)       64
2,048-cycle stall of AW, W and B at one beat per 8 cycles          256
Upper bound                                                        335
Measured peak in the unit test                                     256
================================================================  ==========

The measured peak comes from the unit test's sizing phase: six back-to-back IQ
lines at decimation 1, 2 us latency on every response and one 2,048-cycle
stall of the whole port. No line overflowed. The small build peaked at 134
beats in the same phase. The remaining 433 beats are the margin for
compounding, whose read-modify-write adds the partial-sum read latency to the
time a line's data waits.

AXI master
----------

===========  ===================  ========================================
Signal       Value                Note
===========  ===================  ========================================
AWID         0                    Responses return in order
AWSIZE       4                    16-byte beats
AWBURST      INCR
AWLEN        0 to 15              ``len`` of the command
AWCACHE      4'b0011              Normal, non-cacheable, bufferable
AWPROT       0
AWLOCK       0
AWQOS        0
WSTRB        all ones
BREADY       1                    Responses are always accepted
ARVALID      0                    Read channel not used
RREADY       1
===========  ===================  ========================================

Commands and beats pass through two-entry queues. A W beat is sent only after
the AW of its own burst has been accepted, never in the same cycle, and W
bursts follow the order of their AWs. At most 16 bursts are outstanding,
counted from AW acceptance to B. While 16 are outstanding AWVALID stays low,
and once AWVALID is raised it stays high with a stable payload until AWREADY.
The same holds for WVALID. After ``rst_n`` ends, no valid is raised in the
first cycle.

Each B response is matched to the oldest outstanding burst. SLVERR and DECERR
count as errors. EXOKAY is not expected for these writes and counts as OKAY.
On an error the master pulses ``events_o.write_error`` and loads
``write_error_capture_o`` with the burst's address and the firing index from
its tag. The capture always holds the latest error, and the register file
keeps the first one. A B response with no outstanding burst is ignored (an
assertion flags it in simulation).

Reset
-----

``rst_n`` empties every queue and the line table, and no line context is
released for the lines that were open. The subordinate on the AXI link must
be reset with ``rst_n``, because a burst cut in half cannot be completed by
one side alone. A sample may arrive in the first cycle after reset and opens
its line normally.

Verification
------------

The unit test ``output_path`` runs both units together in the large, small and
proof builds, each against its own AXI memory model with random AW and W
ready, in-order B responses with a random latency of up to 1,200 cycles, and
error injection. Expected blocks come from a model in the testbench built
from the line layout alone. At every context release it checks the header
words, that every valid beat was written exactly once with the expected data,
and that no beat past the valid count was written. The memory model also
checks the AXI attributes, the 4 KB rule, WLAST against AWLEN, no W ahead of
its AW, at most 16 outstanding bursts, payload stability, no valid during or
just after reset, and that a header is never issued before its data
responses. Every combination of mode and decimation is checked at least once.
The overflow phase cuts one line while the port is stalled and lets the port
go again before the line ends (the line must stay cut), then opens a line
while the FIFO is still full (it keeps zero beats), then runs a clean line.
The reset phase asserts ``rst_n`` in the middle of a line, with the memory
model reset too, and opens a new line in the first cycle after reset. It is
run with ``make unit UNIT=output_path BUILD=<folder>``.

=========================================================  ========  ========  ========
Phase and result                                           Large     Small     Proof
=========================================================  ========  ========  ========
Lines checked                                              57        57        51
Four contexts open at once                                 yes       yes       yes
Error responses on data bursts                             12        11        10
Error responses on header bursts                           6         7         8
Bursts cut at a 4 KB boundary                              24        23        12
Overflowed lines                                           3         3         3
Sizing phase peak FIFO occupancy (beats)                   256       134       not run
=========================================================  ========  ========  ========

The concurrent assertions in the RTL cover the handshakes between the units
and towards AXI, the FIFO (no write when full, no read when empty), the line
table and the 4 KB rule. They are on in every simulation.

The SymbiYosys proof ``dv/formal/output_path.sby`` runs on the proof build
with arbitrary AW and W ready, arbitrary B timing and error responses, free
block base addresses, and lines of one to three depths in either mode at
decimation 1 with line slot 0. One sample, chosen by the solver, carries a
marker value, and every other sample is zero. No header field can hold the
marker. The properties are that the marker reaches W at most once, never
before it was given, and exactly once by the time the path is idle unless an
overflow was reported, and that AW and W are held stable until accepted. It
is a bounded proof of 24 cycles, and it passed in 213 s. The shortest trace in which a line is
written in full, header included, and the path is idle again is 23 cycles,
so the bound covers single short lines end to end but not several lines
overlapping in the FIFO. The multi-line cases are covered by the unit test
only. The same properties run as concurrent assertions in Verilator in the
unit test ``output_formal``, which drives eight copies of the proof harness
with random stimulus for 30,000 cycles each and requires every marker to be
delivered.

Not covered: the output path has not yet been run at the top level with the
IQ demodulator in front of it, and it has not been synthesized or timed on
its own.

Known limitations
-----------------

* The header's valid and expected counts are 16 bits wide, which holds the
  longest legal line (32,768 beats in a large-build IQ line at decimation 1).
