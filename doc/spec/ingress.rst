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
holds the DC-corrected samples of every channel. ``frame_sample_o`` and
``frame_index_o`` stay unchanged until the next ``frame_valid_o``, so a lane
can write its channels one per cycle over the following period. For example,
with c0 = 100 a strobe of channel 3 that arrives in cycle 100 + 8 + 16 * 5 + 9
= 197 belongs to frame 5, and that frame is presented in cycle
100 + 8 + 80 + 15 = 203 with ``frame_index_o`` = 5.

DC-offset removal
-----------------

Every channel has a running mean m, a signed 27-bit number with 15 fraction
bits (Q12.15), which is 0 after reset. The shift s is ``dc_shift_i`` as it
stands in slot 13 of period k, and it applies to the whole of frame k. With x
the channel's sample of frame k (0 for a missing strobe), the corrected
sample y and the next mean are

.. code-block:: text

   s = 0:  y = x,                                   m = 0
   s > 0:  y = sat12(x - floor(m / 2^15 + 1/2)),    m = m + floor((x * 2^15 - m) / 2^s)

where sat12 clips to -2048 .. 2047 and y uses the mean from before the update.
The mean follows the input with a time constant of about 2^s frames and never
leaves the range of the samples it has seen, so it cannot overflow. Turning
the removal off clears every mean, and turning it back on starts from zero.

Because the corrected sample only needs the rounded mean, the hardware keeps
each mean biased by one half and reads the rounded mean off its top 12 bits.
The subtractions of all channels run in parallel in slot 14. The mean updates are
time-shared: the means rotate through a ring of 16 groups (8 channels per
group in the large build, 4 in the small build, 1 in each of the 4 groups of
the proof build), and one shared two-stage datapath updates one group per
cycle during the period after the frame was loaded.

Saturation counters
-------------------

``sat_count_o`` holds one 16-bit counter per channel. It counts accepted
samples that equal -2048 or +2047 before DC removal, and it stops at 65,535.
Dropped strobes and the zero of a missing strobe are not counted. The count of
a strobe in cycle t is visible in cycle t + 2. ``sat_clear_i`` clears a
channel's counter at the end of the cycle in which it is high, and wins over a
count in the same cycle.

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
``sat_count_o``         out        channels x ``SAT_COUNT_W``       Saturation counters
``sat_clear_i``         in         channels                         Counter clears, one cycle each
======================  =========  ===============================  ======================================

Reset
-----

A reset of ``clk`` clears the timebase, the window state, the means and the
counters. The first strobe after reset starts the timebase afresh, so the
period count starts again at 0 and the frame phase may differ from before.
``frame_sample_o`` is not reset and keeps its last frame until a new one is
presented.

Verification
------------

``make unit UNIT=ingress`` runs the timebase and the ingress of the large and
proof builds against a cycle model written from this document. It checks
every cycle of ``align_error_o``, ``frame_valid_o``, ``frame_index_o``,
``frame_sample_o`` (which must not change between frames) and
``sat_count_o``, and the start of the timebase. The runs cover:

* skews up to 2 cycles at six reset phases, and up to 4 cycles at three;
* dropped, doubled and stray strobes at random, with DC removal at shifts 4,
  2, 0 and 15 changed while running;
* random counter clears, some on the cycle of a count;
* full-scale input until every counter saturates.

About 66,000 frames per build are checked, with no mismatch. The small build
has the same ring shape as the large one and was not simulated on its own.
