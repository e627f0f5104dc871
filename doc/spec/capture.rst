Capture reader specification
============================

A capture firing copies the rings to its line block (Interface specification,
section Raw channel capture). The rings are the capture buffer, and
``ubf_capture`` reads them through the lanes' own ring read port, which no
pair uses while a capture runs. The reader works block by block. For block k
(global samples ``B_k`` to ``B_k + 7`` of every channel) it waits until the
rings hold the block whole, asks the output writer for the room of one block,
reads the C channel blocks in the order of the line and packs them into
``3 C / 4`` beats. It counts how far the newest frame at the rings has moved
ahead of the next block and stops with OVERFLOW before a block that it has
not begun could be overwritten.

The path has three parts:

1. ``ubf_capture`` sends one read request per lane group and packs what comes
   back.
2. ``ubf_lane_fanout_group`` registers its group's request, passes it to the
   addressed lane alone and registers that lane's block on the way back.
3. ``ubf_lane`` passes the request to ``ubf_sample_buffer``, which reads the
   block from its banks in place of a tap read and gives the two words out
   as they are.

Ports
-----

``ubf_capture`` (parameters ``Cfg`` and ``GroupLanes``, ``min(lanes, 8)``,
which gives G groups):

==========================  =====  ===================================  ==========================================================
Port                        Dir    Type                                 Description
==========================  =====  ===================================  ==========================================================
``clk``, ``rst_n``          in     1                                    Core clock and asynchronous active-low reset
``capture_start_i``         in     ``ubf_capture_start_t``              One-cycle pulse from the sequencer with the context, m0, N and the firing's dead mask
``capture_busy_o``          out    1                                    From the cycle after the start until the last block is read or the reader has stopped
``line_in_flight_i``        in     1                                    An earlier line has samples that have not reached the writer (OR of the top's ``line_in_flight_q``)
``frame_valid_i``           in     1                                    Frame pulse as the lanes see it (group 0 of the fan-out)
``frame_index_i``           in     16                                   Index of that frame
``read_valid_o``            out    G                                    Group g reads one block in this cycle
``read_lane_o``             out    ``log2(GroupLanes)``                 Lane inside the group, for every group that reads
``read_channel_o``          out    ``clog2_min1(channels_per_lane)``    Channel inside the lane
``read_row_o``              out    ``log2(R / 8)``                      Ring row of the block, ``(B_k mod R) / 8``
``group_block_i``           in     G x 96                               Block returned by each group, zero for a group that did not read
``capture_request_o``       out    ``ubf_capture_request_t``            Room wanted for one more block of the line ``ctx``
``capture_grant_i``         in     1                                    Room reserved for one block, a register answering the request of the cycle before
``capture_beat_valid_o``    out    1                                    Beat into the writer's FIFO, never refused
``capture_beat_o``          out    128                                  Beat data
``capture_end_o``           out    ``ubf_capture_end_t``                Pulse the cycle after the last beat with the context, OVERFLOW and the blocks written
``reader_busy_o``           out    1                                    The reader holds a capture, from the cycle after the start through the end pulse
==========================  =====  ===================================  ==========================================================

The lane, its sample buffer and the fan-out group gain these ports:

==========================  ======  =====  ==========================================================
Port                        Module  Dir    Description
==========================  ======  =====  ==========================================================
``capture_read_i``          lane    in     Read the block of ``capture_channel_i`` at ``capture_row_i`` in this cycle
``capture_channel_i``       lane    in     Channel inside the lane
``capture_row_i``           lane    in     Ring row of the block
``capture_block_o``         lane    out    The two words read, even word first, the cycle after the read
``capture_read_i``          buffer  in     From the lane, never together with a tap read
``capture_channel_i``       buffer  in     From the lane
``capture_row_i``           buffer  in     From the lane
``block_o``                 buffer  out    Both words of every read, even word first, the cycle after the read
``capture_read_i``          group   in     This group reads (``read_valid_o`` of the group)
``capture_lane_i``          group   in     ``read_lane_o``
``capture_channel_i``       group   in     ``read_channel_o``
``capture_row_i``           group   in     ``read_row_o``
``lane_block_i``            group   in     ``capture_block_o`` of every lane of the group
``capture_read_o``          group   out    One read line per lane, at most one high
``capture_channel_o``       group   out    Registered channel for the lanes of the group
``capture_row_o``           group   out    Registered row for the lanes of the group
``capture_block_o``         group   out    Registered block of the lane that was read, else zero
==========================  ======  =====  ==========================================================

Order and reads
---------------

Position o of a block holds channel ``(o mod G) * (C / G) + floor(o / G)``.
Because G, the lanes of a group and the channels of a lane are powers of
two, the bits of o split into the group (low bits), the channel inside the
lane and the lane inside the group (high bits). In the large build
``o = {lane[2:0], channel[0], group[2:0]}``.

Four positions fill three beats. With two groups or more the reader reads
positions 4j and 4j + 1 in one cycle (they are in different groups with the
same lane and channel, so one request goes to two groups), then 4j + 2 and
4j + 3 one per cycle. Each of these cycles gives one beat, so a block of the
large build takes 96 cycles of reads and one of the small build 48, against
the 128 cycles (eight periods) in which the rings fill one block. The proof
build has one group and reads one position per cycle, so four cycles give
three beats. A position is never read twice, and a lane is read at most once
per cycle.

A dead channel is never read. Its group gets no request, returns zero, and
the block position carries zeros, as the Interface specification requires.

Lane path
~~~~~~~~~

The ring of a channel keeps sample k at position ``k mod R``, and row r of
both banks holds positions ``8 r`` to ``8 r + 7``, even word first (Lane
specification, section Sample buffer). A block is therefore one read of both
banks at the same row. The sample buffer takes the channel and the row of a
capture read in place of those of a tap read after its tap arithmetic, so the
capture select stays out of the window check, and it gives the two words out
as they are read. A capture read counts as a read of its channel for the write
schedule, so the buffer holds that channel's write back as for a pair, and a
word is never read in the cycle in which it is written.

The fan-out group registers the request of its group, decodes the lane into
``capture_read_o`` and keeps the decoded lines for one more cycle as the
select of an AND-OR over the lanes' ``capture_block_o``. The result is
registered every cycle, with no enable, so a group that was not read returns
zero in the next cycle. The reader ORs the even groups into one 96-bit slot
and the odd groups into another (only group 0 in the proof build), packs, and
registers the beat. Even positions always come from even groups and odd
positions from odd groups, so the slots need no select.

Cycle by cycle
~~~~~~~~~~~~~~

Cycle 0 is the cycle in which a read request is on ``read_valid_o``:

=====  ==========================================================================
Cycle  Operation
=====  ==========================================================================
-1     Reader picks the positions of the cycle and looks up their dead bits
0      ``read_valid_o``, lane, channel and row at the reader's outputs
1      Group register, lane decode, the addressed lane reads its banks
2      Bank words at ``capture_block_o``, AND-OR over the group's lanes, registered
3      ``group_block_i``, OR of the even and of the odd groups, packing, beat registered
4      ``capture_beat_valid_o`` and ``capture_beat_o``
=====  ==========================================================================

Packing
~~~~~~~

With A the even slot and B the odd slot, the three reads of four positions
give (bits of each beat from the top):

==============  ============================  ===================================
Read            Beat                          Left behind
==============  ============================  ===================================
4j and 4j + 1   ``{B[31:0], A[95:0]}``        ``B[95:32]``
4j + 2 (A)      ``{A[63:0], B[95:32]}``       ``A[95:64]``
4j + 3 (B)      ``{B[95:0], A[95:64]}``       nothing
==============  ============================  ===================================

The proof build keeps up to 96 bits behind in the same way. Every block ends
on a whole beat, so nothing is carried from one block into the next.

Frames and the lag
------------------

The reader keeps the index of the last frame that the lanes have seen. The
lanes see frame k one cycle after the ingress presents it, and each lane
writes channel c of the frame c + 1 cycles after that, or one cycle later
when a capture read of the same channel is in the way. The reader counts the
frame as written into every ring ``channels_per_lane`` cycles after the lanes
see it, and its request reflects the count from the next cycle. In the
following, F in cycle t is therefore the newest frame that the ingress
presented in cycle ``t - channels_per_lane - 2`` or earlier (t - 4 in the large
and proof builds, t - 6 in the small build).

The reader holds the lag ``F - B_n`` of the next block n to request as a
signed 17-bit count. A frame adds one and a grant subtracts eight. The lag
is set in the cycle after the start from ``F - B_0`` modulo 2^16, where a
difference from 0 to 15 is taken as it stands and a larger one as a block
still ahead (the difference minus 65,536). ``B_0 = m0 - p`` is at most
W + 1 periods ahead of F at the start, so every W up to 65,519 is counted
exactly. A start before any frame has reached the rings since ``rst_n``
waits for the first frame.

With R the ring depth:

* Block n is requested only while ``7 <= F - B_n <= R - 9``. The lower bound
  means that frame ``B_n + 7`` is in every ring, the upper one is the rule of
  the Interface specification, section Overflow.
* The request is low from the first cycle in which ``F - B_n >= R - 8``.
  The writer may have taken the request of the cycle before, so its grant
  can still come in that cycle, at ``F - B_n = R - 8``. If it does not come,
  while blocks remain, the reader stops in the next cycle, and the line ends
  with OVERFLOW and n blocks. Without a request out, the reader stops in the
  first cycle in which ``F - B_n >= R - 8``, as before.

A block granted at ``F - B_n = R - 8`` has its last channel read by the lanes
at most 101 cycles after the grant in the large build (its reads start at
most three cycles behind the previous block, take 96 cycles and reach the
lanes two cycles later). The frames that can be written by then are those
that the ingress presents up to two cycles earlier, at most seven more than
F counted at the grant (a frame comes every 16 cycles), so frame
``B_n + R``, which overwrites sample ``B_n``, is not yet written. That
leaves no frame to spare in the large build. The small and proof builds have
more margin.

Requests and grants
-------------------

The request is a register. It rises when the block is readable as above,
``line_in_flight_i`` is low, blocks remain and the reads of the current block
have four positions or fewer to go (or no block is in progress). It stays
high until its grant and falls otherwise only at the overflow limit above.
The writer's grant is a register, so it comes at the earliest in the cycle
after the request and finds the request still high. The reader counts it,
subtracts eight from the lag and drops the request in the next cycle, so
the request is low for at least one cycle after every grant and no grant is
counted twice. The writer makes no decision while its grant is out, so one
held request gets one block. At most two granted blocks wait for their reads (the one
being read and the next). ``line_in_flight_i`` can only fall during a
capture, because no firing reaches its last step while a capture is in
progress, so no read is made before the previous line's last sample has
reached the writer.

For one capture, with the start in cycle s, the grant of block n at the
reader in cycle g and the ingress presenting frame ``B_n + 7`` in cycle f:

===============================  ==========================================================================
Event                            Cycle
===============================  ==========================================================================
Both busy outputs high           s + 1
Lag set                          s + 1
Request of block n can rise      max(s + 3, f + ``channels_per_lane`` + 2), and not before the previous block allows
First read request of block n    g + 2 when no block is in progress
First beat of block n            g + 6 (g + 7 in the proof build)
``capture_busy_o`` low           two cycles after the cycle that picks the last position of block K - 1, or the cycle after the stop
``capture_end_o``                the cycle after the last beat, or together with the fall of ``capture_busy_o`` when no read is in flight
``reader_busy_o`` low            the cycle after ``capture_end_o``
===============================  ==========================================================================

After the last read, ``capture_end_o`` comes four cycles after
``capture_busy_o`` falls and ``reader_busy_o`` falls one cycle later. A
trigger accepted once the sequencer has seen ``capture_busy_o`` fall reaches
the reader at least seven cycles after the fall (Sequencer specification,
section Trigger pipeline), so a new start never finds the reader busy, which
an assertion checks.

Without backpressure the writer decides in the cycle of the request and the
grant comes one cycle later. The last block is then requested
``channels_per_lane + 2`` cycles after the ingress presents frame
``B_{K-1} + 7``, its reads take 96, 48 or 4 cycles, and ``capture_busy_o``
falls two cycles after the last one: 103 cycles after that frame in the large
build, 57 in the small and 11 in the proof build. ``capture_end_o`` follows
four cycles later. A block ahead of it is requested when the reads of the
current one have four positions to go, three read cycles in the large build,
so the grant a cycle after the request still arrives before the current
block's last read and the next block's reads follow without a gap.

This does not meet the Interface specification, section Raw channel capture,
which has block k read within the two periods after the frame of sample
``B_k + 7`` and the firing end within the two periods after the frame of
``B_{K-1} + 7`` (32 cycles). A block of all channels is ``3 C / 4`` beats,
and the writer takes one beat per cycle, so the reads of one block alone take
96 cycles in the large build and 48 in the small build. Only the proof build
meets it. The statement is left open in the Interface specification.

A reset
-------

``rst_n`` clears the capture state, the request, the read requests, the tags
of the reads in flight and the beat valid, so the reader is idle in the cycle
after the reset and no end pulse is sent. The frame count restarts, and a
capture that starts before the first frame after the reset waits for it.
The settings of the capture (context, block base, block count, dead mask) and
the data registers are not reset and are loaded at every start.

Area
----

Figures of ``make synth-unit`` in the large build, each unit measured before
and after the change in one sitting (Synthesis document, section Units):

==========================  ======  ======  ==========
Unit                        Before  After   Slack (ps)
==========================  ======  ======  ==========
``ubf_capture``             none    2,397   525
``ubf_lane``                10,939  10,947  141
``ubf_lane_fanout_group``   1,298   1,996   1,142
==========================  ======  ======  ==========

The reader, eight groups and 64 lanes add 8,493 cells. The groups take 5,584
of them, most of it the AND-OR of the lanes' blocks (five cells per bit) and
the 96-bit block register. The reader's largest parts are the dead mask (128
flip-flops with their load and two 64-to-1 lookups), the beat register, the
OR of the groups and the packing multiplexers. Its worst path ran from
``capture_grant_i`` through the block count and the lag to the end flag
(+525 ps). With the grant from the writer's register (section Requests and
grants), ``make synth-unit UNIT=ubf_capture`` gives 2,402 cells and +589 ps,
from ``frame_index_q`` through the lag into ``request_q``.

Assertions
----------

==============================  ========================================================================
Module                          Property
==============================  ========================================================================
``ubf_capture``                 grant only the cycle after a request left without a grant, request held
                                until its grant or the overflow limit, request low the cycle after a
                                grant, a stop the cycle after a request that fell without its grant,
                                request only at a lag from 7 to R - 9, beats never ahead of the grants,
                                end after exactly ``3 C / 4`` beats per grant with the grant count,
                                every read of a block whose last frame has arrived and whose first
                                sample is still in the ring, no read while an earlier line is in flight,
                                the flag never rises during a capture, at most two reads per cycle (one
                                in the proof build), no start while the reader is busy, at most two
                                blocks waiting for reads
``ubf_lane_fanout_group``       at most one lane read per cycle, lane inside the group, zero block
                                without a read
``ubf_sample_buffer``           no capture read together with a tap read, no write to the channel of a
                                capture read, no capture read of a row with a pending write of its
                                channel, channel inside the lane
==============================  ========================================================================

The reader also carries cover properties for a cycle with two reads, a
readable block waiting on the previous line, a capture that ends with
OVERFLOW and a start at each block position p.

Verification
------------

``make unit UNIT=capture`` runs the reader with ``ubf_lane_fanout`` and every
lane of the large, small and proof builds (the lanes with the stand-in delay
engine of the ``lane`` test). The testbench presents a frame every 16 cycles
across the 16-bit index wrap, keeps every frame's samples, plays the
sequencer and the writer and checks:

* every beat against the block built from its samples, the dead mask and
  the order of positions, in line order, and the end pulse, its context, its
  block count and OVERFLOW against the rule of section Frames and the lag;
* every cycle of the request against F and ``B_n``, so a block is requested
  neither before it is whole nor at ``F - B_n >= R - 8``, every grant one
  cycle after a request, and the stop exactly as the rule of section Frames
  and the lag gives it;
* that a readable block is requested within ``C + 8`` cycles, that
  ``capture_busy_o`` rises in the cycle after the start and falls before the
  end, and with a writer that decides at once, within the cycles given in
  section Requests and grants;
* that no read is made while the previous line's flag is set, with pair
  reads in the lanes until after the start.

Each capture takes one of five writer models, which decide on the request of
a cycle and grant in the next as the writer does: decisions at once, random
decisions with one chance in four per cycle, a decision on one block only in
the last cycle before its overflow (its grant then comes at
``F - B_n = R - 8``), no grant from one block on (overflow at exactly
that block), and a previous line whose flag holds the reader for a while or
until block 0 overflows. The positions p = 0 to 7 are each taken, N = 1 and
random N up to 200 and one long capture per build (N = 1,500, 3,000 and
32,767, the last with the largest K of 4,097 blocks), random W up to R + 40
periods, dead masks that are empty, random or full, and a reset in
mid-capture.

The last-chance column counts blocks decided in the last cycle before their
overflow.

=====  ========  ======  ======  =========  ==============  ===========  =======
Build  Captures  Blocks  Beats   Overflows  Of them empty   Last-chance  Cycles
=====  ========  ======  ======  =========  ==============  ===========  =======
Large  24        301     28,896  4          1               3            114,197
Small  30        560     26,880  4          2               4            156,898
Proof  60        4,376   13,128  11         7               12           575,402
=====  ========  ======  ======  =========  ==============  ===========  =======

The figures are those of ``make unit UNIT=capture`` with the registered
grant. Every check passed, and with the writer deciding at once
``capture_busy_o`` fell exactly 99, 51 and 7 cycles after the request of the
last block could first rise. Planted faults in copies of the RTL were each caught: the
overflow limit one frame late (requests at ``F - B_n = R - 8``), a block
read one frame early (the reader's read assertion), two halves of the held
bits swapped in the packing, the dead mask left out, the capture row of a
lane one word early (in the lane's earlier multiplexer) and the odd bank of
a capture read one row late (in the sample buffer's present one), each by
beat mismatches, and the group's select taken a cycle early (the zero-block
assertion). The ``sample_buffer`` test caught the odd-row fault as well, on
all 2,608 of its capture reads.

