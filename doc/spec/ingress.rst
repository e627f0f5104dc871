Ingress specification
=====================

The front of the block turns the AFE sample streams into one sample frame per
sample period. ``ubf_timebase`` counts the sixteen slots of a period and the
periods themselves. ``ubf_ingress`` accepts each channel's strobe in a window
of slots, assembles the frame, removes the DC offset of every channel and
counts full-scale samples. The frame then goes to every lane, which writes it
into its rings (Lane specification, section Write schedule).

Timebase
--------

After ``rst_n`` the timebase holds ``time_o`` at zero (not running, slot 0,
period 0) and waits for the ingress to see its first AFE strobe, which is
taken at the first rising edge of ``clk`` after reset at which any bit of
``afe_valid_i`` is high. We call the cycle that ends with that edge c0. The
ingress reports it with ``strobe_seen_o`` one cycle later, and the timebase
starts so that ``time_o`` shows slot 0 of period 0 in cycle c0 + 8:

.. code-block:: text

   time_o in cycle c0 + 8 + 16 k + s  =  running, slot s, period k (mod 2^16)

``period_start`` is high in every slot-0 cycle while running. From then on
both counters run freely, and only a reset of ``clk`` stops them. The first
strobe thus lands on slot 8 of the period before period 0, half a period
away from the period boundary, and every later strobe of that channel lands
on slot 8 too.

=================  =========  ==============  ==========================================
Port               Direction  Width           Meaning
=================  =========  ==============  ==========================================
``strobe_seen_i``  in         1               One-cycle pulse from the ingress, first strobe
``time_o``         out        ``ubf_time_t``  Running flag, slot, period start, period
=================  =========  ==============  ==========================================

Strobe alignment
----------------

Every channel brings a 12-bit two's-complement sample with its own strobe,
once per period, at a fixed phase of its own. A strobe is taken at a rising
edge of ``clk``, and we say it arrives in the cycle that ends with that edge.
The window of a period is slots 4 to 12, centred on slot 8 where the first
strobe landed. The strobes of frame k are exactly those that arrive in slots 4
to 12 of period k, judged by the slot that ``time_o`` shows in that cycle.

For each channel and period:

* The first strobe in the window is accepted, and its sample is the
  channel's sample of the frame.
* A further strobe in the same window is dropped and raises ALIGN_ERROR for
  that channel.
* A strobe outside the window while the timebase runs is dropped and raises
  ALIGN_ERROR.
* A channel with no strobe in the window gets the sample 0 and raises
  ALIGN_ERROR.

Strobes that arrive before cycle c0 + 8 are ignored without an error, apart
from the one that starts the timebase.

The window accepts any skew of up to 4 cycles between the strobes of any two
channels, whatever the phase at which reset is released. Suppose channel B
strobes two cycles after channel A. If reset ends before A's strobe, A's
strobe starts the timebase and lands on slot 8, and B lands on slot 10. If
reset ends between the two, B starts the timebase and lands on slot 8, and
A's next strobe lands on slot 6. Both are inside the window, and both belong
to the same frame. A skew of 5 or more can put one channel outside the
window, depending on which channel strobes first after reset.

``align_error_o`` carries one-cycle pulses, one bit per channel. The register
file makes them sticky per channel (Register specification).

=============================  ====================================================
Event                          ``align_error_o`` pulse
=============================  ====================================================
Second strobe in a window      2 cycles after the cycle of that strobe
Strobe outside the window      2 cycles after the cycle of that strobe
No strobe in the window of k   Slot 14 of period k
=============================  ====================================================

Two events of one channel that fall into the same cycle give one pulse.

Frame delivery
--------------

Frame k leaves in slot 15 of period k. ``frame_valid_o`` is high in that
cycle alone, ``frame_index_o`` is k (modulo 2^16), and ``frame_sample_o``
holds the DC-corrected samples of every channel. ``frame_sample_o`` is valid
in that cycle only and changes in the cycles between frames, so a consumer
must take the whole frame in the ``frame_valid_o`` cycle. ``frame_index_o``
stays unchanged until the next ``frame_valid_o``. For example, with c0 = 100
a strobe of channel 3 that arrives in cycle 100 + 8 + 16 * 5 + 9 = 197 belongs
to frame 5, and that frame is presented in cycle 100 + 8 + 80 + 15 = 203 with
``frame_index_o`` = 5.

In the block the lane register groups take the frame in that cycle, and every
lane then holds its own channels for the period (Lane specification, section
Write schedule).

DC-offset removal
-----------------

Every channel has a running mean m, a signed 27-bit number with 15 fraction
bits (Q12.15), which is 0 after reset. The shift s of frame k is
``dc_shift_i`` as it stands in slot 13 of period k - 1 (for frame 0, in slot 13
of period 0), and it applies to the whole of frame k. With x the channel's
sample of frame k (0 for a missing strobe), the corrected sample y and the
next mean are

.. code-block:: text

   s = 0:  y = x,                                   m = 0
   s > 0:  y = sat12(x - floor(m / 2^15 + 1/2)),    m = m + floor((x * 2^15 - m) / 2^s)

where sat12 clips to -2048 .. 2047 and y uses the mean from before the update.
The mean follows the input with a time constant of about 2^s frames and never
leaves the range of the samples it has seen, so it cannot overflow. Turning
the removal off clears every mean, and turning it back on starts from zero.

The shift is taken a period early so that the hardware knows during the
update of frame k - 1 that frame k has s = 0. It then writes zero means at
once, and the correction of frame k needs no special case.

Implementation
~~~~~~~~~~~~~~

Each strobe is written straight into the channel's capture register at the
edge that takes it, and in slot 13 the capture registers of channels without a
strobe are cleared, so the register holds x.

The means, the pattern generator states and the saturation counts are written
once per period, so they live in a register file (``ubf_ram_1r1w``), one word
per group of channels (16 groups of 8 channels in the large build, 16 of 4 in
the small build, 4 of 1 in the proof build). A word holds, per channel, the
27-bit mean, the 12-bit generator state and the 16-bit count. One shared
two-stage datapath updates one group per cycle, and group g enters stage 1 in
slot 13 + g (modulo 16).

Because the corrected sample only needs the rounded mean, the hardware keeps
each mean biased by one half and reads the rounded mean r off its top 12 bits.
The rounded means of every channel also sit in a ring of 16 group registers
of 13 bits per channel, which rotates by one group every cycle. The ring holds
each r inverted, so the correction is x + ~r + 1 with no inverter per channel.
In slots 13 and 14 each odd ring position subtracts, through one adder per
channel of a group, the mean of the group that the rotation brings to it: one
group in slot 13 (masked by the strobe flags, since the missing strobes are
cleared only at the end of that slot) and the next group in slot 14. The
rotation moves the first result one place on, so after slot 14 the ring holds
the differences x - r of every channel, one adder serving two groups.
``frame_sample_o`` is these differences clipped to 12 bits, taken from fixed
ring positions in slot 15.

With r and f the top and bottom bits of the biased mean, stage 1 forms

.. code-block:: text

   x * 2^15 + 2^14 - m  =  (x - r - b) * 2^15 + (2^14 - f) mod 2^15,    b = (f > 2^14)

which needs only a 13-bit adder. Groups 0 and 1 pass stage 1 in slots 13 and
14, before their differences exist, so they take x from the capture registers
and subtract r themselves. Later groups read x - r at the head of the ring and
recover x as (x - r) + r for the saturation test. Stage 2 shifts, adds, updates
the count and writes the group's word back. It also computes the group's
pattern samples of the next frame (Test pattern) and writes them into the
capture registers. One cycle later the group's new rounded means enter the
ring two places behind the head, where its difference was. The last group
finishes stage 2 in slot 13, so its new means arrive in slot 14 through the
same path as the rotation and are subtracted there.

Saturation counters
-------------------

Every channel has a 16-bit counter. It counts accepted samples that equal
-2048 or +2047 before DC removal, and it stops at 65,535. Dropped strobes and
the zero of a missing strobe are not counted. The counters live in the
register file of the group datapath, and the sample of frame k of group g is
counted when the group passes stage 2, in slot 14 + g of period k (modulo 16,
so groups 2 to 15 in the next period).

Software reaches a counter through a request port that the register file
drives (Register specification). A request names a channel and whether it
reads or clears, and it is held until ``sat_ack_o``, which is high for one
cycle:

* Before the first pass after reset (up to slot 13 of period 0, or while the
  timebase waits), every counter is zero. The request is answered in the next
  cycle with a count of 0 and changes nothing.
* Otherwise the request waits for the next cycle in which the channel's
  group is in stage 2, which is at most 16 cycles away. In that cycle a read
  takes the count as it is written back, including the sample counted in that
  pass, and a clear writes 0, so a clear wins over the count of the same pass.
  ``sat_ack_o`` follows in the next cycle with the count on ``sat_count_o``
  (0 for a clear).

So ``sat_ack_o`` comes at most 17 cycles after ``sat_req_i`` rises. The
longest wait is that of a request for channel 0 that arrives in slot 14 of
period k, its own stage-2 slot. It is served in slot 14 of period k + 1 and
acknowledged in slot 15.

For example, a read of channel 20 (group 2) that arrives in slot 3 waits until
slot 0 of the next period, and the acknowledge comes in slot 1, 14 cycles
after the request.

Test pattern
------------

For bring-up without a probe the ingress can replace the AFE samples of every
channel by a test pattern. The pattern takes the place of the sample that an
accepted strobe carries, so the strobes still come from the AFE and are aligned
exactly as above. A channel whose strobe is accepted in the window of period k
gets the pattern sample p(c, k), and a channel without one gets 0 and raises
ALIGN_ERROR. From there the pattern goes through the same chain as AFE
samples: saturation counting, DC-offset removal, the rings, the dead-element
mask of the apodization and everything behind it.

Two live registers select the pattern (Register specification). They are not
shadowed and SHADOW_COMMIT has no effect on them. Frame k uses the values the
registers hold in slot 13 of period k - 2, so a write that lands before slot 13
of period j takes effect with frame j + 2 and stays in effect from then on.
Frames 0 and 1 after reset always carry AFE samples.

===============================  =======================================================
Field                            Meaning
===============================  =======================================================
TEST_PATTERN.MODE [2:0]          0 AFE samples, 1 constant, 2 ramp, 3 pseudo-random,
                                 4 impulse. Values 5 to 7 act as 0.
TEST_PATTERN.VALUE [27:16]       Signed 12-bit value of the constant and the impulse
TEST_PATTERN_INTERVAL.N [15:0]   Impulse interval in samples, 1 to 65,535, 0 means 65,536
===============================  =======================================================

With k the frame index as ``frame_index_o`` shows it (modulo 2^16), c the
channel and V the value, the pattern sample is

==============  ==============================================================
Mode            p(c, k), a 12-bit two's-complement sample
==============  ==============================================================
constant        V
ramp            (k + c) mod 4096, so the ramp runs up to 2047 and wraps to -2048
pseudo-random   the state of the channel's generator in frame k (below)
impulse         V when k mod N = 0, else 0
==============  ==============================================================

Because k wraps at 2^16, an interval N that does not divide 65,536 gives one
shorter gap at the wrap. For example, with N = 1000 the impulses fall on frames
0, 1000, ..., 65000 and then 0 again after 536 frames.

Every channel has its own 12-bit linear feedback shift register with the
polynomial x^12 + x^6 + x^4 + x + 1. One step shifts the state left by one bit
and feeds in the XOR of state bits 11, 5, 3 and 0:

.. code-block:: text

   step(s)   = ((s << 1) & 0xFFF) | (s[11] ^ s[5] ^ s[3] ^ s[0])
   state(c, k) = 0x800 + c                       when k mod 2^16 = 0
   state(c, k) = step applied 12 times to state(c, k - 1)   otherwise

So every sample holds twelve new bits, and the sequence of a channel repeats
after 1,365 frames. The generators advance in every period from the start of
the timebase, whatever the mode, so state(c, k) depends only on c and k. For
example, channel 0 starts with 0x800 in frame 0, and channel 5 with 0x805.

The impulse is the pattern for checking the chain end to end. Every channel
gets V in the same frames, so after DC removal is turned off (DC_CONTROL = 0)
the rings hold a train of impulses, and each line shows the point spread of
the impulse at the delays of the firing.

Ports of the ingress
--------------------

======================  =========  ===============================  ======================================
Port                    Direction  Width                            Meaning
======================  =========  ===============================  ======================================
``afe_sample_i``        in         channels x ``SAMPLE_W``          Samples, two's complement
``afe_valid_i``         in         channels                         Strobes, one per channel per period
``time_i``              in         ``ubf_time_t``                   Timebase
``dc_shift_i``          in         ``DC_SHIFT_W``                   DC_CONTROL shift, 0 turns removal off
``test_pattern_i``      in         ``ubf_test_pattern_t``           Test pattern mode, value and interval
``strobe_seen_o``       out        1                                First strobe after reset, one pulse
``frame_valid_o``       out        1                                Slot 15 of every running period
``frame_index_o``       out        ``SAMPLE_INDEX_W``               Period of the frame
``frame_sample_o``      out        channels x ``SAMPLE_W``          Corrected samples of the frame
``align_error_o``       out        channels                         ALIGN_ERROR pulses
``sat_req_i``           in         1                                Counter request, held until answered
``sat_req_channel_i``   in         log2(channels)                   Channel of the request
``sat_req_clear_i``     in         1                                1 clears the counter, 0 reads it
``sat_ack_o``           out        1                                Answer, one cycle
``sat_count_o``         out        ``SAT_COUNT_W``                  Count, valid with ``sat_ack_o``
======================  =========  ===============================  ======================================

Reset
-----

A reset of ``clk`` clears the timebase, the window state, the means and the
counters. The first strobe after reset starts the timebase afresh, so the
period count starts again at 0 and the frame phase may differ from before.
A request for a count that is open when the reset is asserted is dropped, and
the register file, which shares the reset, drops it too. The register file of
means, generator states and counts is not reset. The first pass after reset
reads every mean and count as zero and every generator state as its seed
instead. The ring has no reset either, and the inverse of a zero mean is
shifted into it from reset until the first pass. That is at least 21
rotations (8 cycles of the timebase lead-in and 13 of period 0) before the
first subtraction in slot 13 of period 0, more than the 16 entries of the
ring.

Verification
------------

``make unit UNIT=ingress`` runs the timebase and the ingress of the large and
small and proof builds against a cycle model written from this document. The
model keeps its own means, counters, pattern generators and setting pipeline
and shares no code with the RTL. It checks every cycle of ``align_error_o``,
``frame_valid_o`` and ``frame_index_o``, ``frame_sample_o`` in every
``frame_valid_o`` cycle, the start of the timebase, and the cycle and value of
every ``sat_ack_o``. It issues count requests at random, with the cycle of
the answer predicted from the group schedule above. The runs cover:

* skews up to 2 cycles at six reset phases, and up to 4 cycles at three;
* dropped, doubled and stray strobes at random, with DC removal at shifts 4,
  2, 0 and 15 changed while running;
* 300 changes of the test pattern at random cycles, so that writes land on
  every slot of the period, through every mode including the reserved ones,
  with full-scale values, impulse intervals of 0, 1, 2 to 9 and 10 to 70, DC
  removal switched on and off, and the strobe anomalies still on;
* count reads and clears at random throughout, and a stretch of back-to-back
  requests of which half are clears, so that clears meet the count of the
  same pass;
* full-scale input until every counter saturates, then the pseudo-random
  pattern after the frame index has wrapped past 65,535.

About 68,000 frames and 55,000 count requests per build are checked, about
1,000 of the frames carrying a pattern and about 150 of the requests
clearing, with no mismatch. The register fields and the wait for the count
are checked by ``make unit UNIT=regs``, and the path from the APB port by the
top-level ``register_map`` tests.

The current design was run through these checks, and all passed:

============================================================  ==========================================
Check                                                         Runs
============================================================  ==========================================
``make unit UNIT=ingress``                                    large, small and proof builds
``make unit UNIT=regs``                                       large and proof builds
``scripts/run_tests.sh top`` (large build)                    ``register_map``, ``dc_removal``,
                                                              ``dead_element``, ``pattern_impulse``,
                                                              ``point_focused``, ``random_1``
``scripts/run_tests.sh top`` (small build)                    ``register_map_small``, ``small_build``
``regs.sby``, ``shadow_commit.sby``, ``make formal-sim``      register file proofs and their twins
Mutants m25 and m30 of the mutant table                       both caught by ``make unit UNIT=ingress``
============================================================  ==========================================

The other top-level tests and the rest of ``make formal`` and ``make mutants``
were not run in that round. All of them have passed since, in ``make check``
on the present RTL.

Area
----

``make synth-unit UNIT=ubf_ingress`` measures the large build, with the
synthesis recipe that maps adders onto the platform's adder cells. The share
of the ingress in the budget of the block is 25,000 cells. Every row below
was measured with that target and that recipe, and the slack is the worst
setup slack at the slow corner against the 1,667 ps clock.

==========================================================  ======  ==========  ======  ==========
Design                                                      Cells   Flip-flops  Macros  Slack (ps)
==========================================================  ======  ==========  ======  ==========
Held differences, ring of means, counters in flip-flops     54,251  7,832       5       277
Counts in the register file, one ring for means and frame   27,627  4,499       10      267
Two groups per set of correction adders (shipped)           24,851  4,499       10      266
==========================================================  ======  ==========  ======  ==========

The first row is the previous design. It held the frame three times in the
ingress (capture, the 13-bit differences held for the period, and the ring
of rounded means), and its 128 counters were flip-flops with an incrementer
each, read all at once by the register file.

The second row moved the counters into the register file of the group
datapath, behind the request port. That removed 2,048 reset flip-flops and
128 incrementers, and the register file's read multiplexer of 128 counters
went with them. The differences no longer wait in a register of their own,
because the consumer takes the frame in slot 15 and the ring is free from the
moment a group has passed stage 1 until its new means arrive. So one ring
holds the rounded means and then the frame, and stage 1 reads the ring head
instead of selecting one of 16 groups.

The third row shares each correction adder between two groups over slots 13
and 14, which halves the adders and the load selects of the ring.

Of the 4,499 flip-flops, the capture registers take 1,536 and the ring 1,664.
Each capture bit is one flip-flop and one AND-OR cell of its three sources.
The rest are the strobe flags and error pulses (384), the stage-2 registers of
the datapath (672), the new means on their way into the ring (104) and the
controls.

The register file is 16 words of 440 bits (55 bits per channel). In the
large build the wrapper maps it onto ten ``fakeregfile_32x46`` macros, as
the synthesis above shows. The small build's file (16 words of 220 bits,
3,520 bits) falls under the wrapper's rule for arrays of at most 32 words, so
it takes five of the same macros. The small build's ingress was not
synthesized on its own, only inside the whole small build (Synthesis
document, section Whole design). In the proof build the file has 220 bits
and stays in flip-flops. The previous design declared the file at
128 words and took five ``fakeregfile_128x64`` macros, of which 16 rows were
used. The ten smaller macros have 60 % of their area.
