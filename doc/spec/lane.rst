Lane specification
==================

A lane owns ``channels_per_lane`` channels and serves one channel-beam pair in
every cycle. ``ubf_lane`` groups four units that work on the pair one after the
other in a fixed pipeline:

1. ``ubf_delay_engine`` turns the slot broadcast into a tap position, the
   absolute sample index q and the phase p (Delay generator specification).
2. ``ubf_sample_buffer`` holds the channel rings and reads taps q - 1 to q + 2
   in one cycle, and says whether all four are inside the ring.
3. ``ubf_interpolator`` forms the sample at the fractional delay with a 4-tap,
   16-phase polyphase filter.
4. ``ubf_apodization`` forms the window index of the pair from the broadcast
   aperture terms, reads the weight and multiplies.

Nothing in the lane stalls. All lanes run in lockstep, and the slot tag travels
alongside the data, so ``lane_out_o`` and ``window_error_o`` always belong to
``slot_tag_o``. The window index does not depend on the taps, so it is worked
out while the delay engine and the sample buffer are busy with the same pair and
waits in a short delay line until the interpolated sample arrives.

Ports
-----

The ports are those that ``ubf_top`` connects. The slot map is the one of the
Interface specification, section Builds: slot s serves channel
``c = s / beams`` of the lane (element ``e = lane * channels_per_lane + c``) and
beam ``s % beams``.

====================  =====  ==================================  ===========================================================
Port                  Dir    Type                                Use
====================  =====  ==================================  ===========================================================
``lane_index_i``      in     ``lane_w(Cfg)`` bits                Constant lane number l
``time_i``            in     ``ubf_time_t``                      Only ``running`` is looked at, by an assertion
``frame_valid_i``     in     1                                   One cycle per sample period, frame k present
``frame_index_i``     in     ``SAMPLE_INDEX_W``                  k, consecutive from one frame to the next
``frame_sample_i``    in     channels_per_lane x 12              Sample of every channel of the lane in frame k
``lane_ctx_i``        in     ``ubf_lane_ctx_t``                  Firing context, including pitch, dead mask and window
``delay_bcast_i``     in     ``ubf_delay_pkg::delay_bcast_t``    To the delay engine
``delay_load_i``      in     ``ubf_delay_pkg::delay_load_t``     To the delay engine
``apod_bcast_i``      in     ``ubf_apod_bcast_t``                Aperture centre, gain_mant, gain_shift of the slot
``slot_tag_i``        in     ``ubf_slot_tag_t``                  Slot of this cycle's broadcast, valid for active slots of step periods
``lane_out_o``        out    signed ``LANE_OUT_W`` (18)          Weighted sample, 4 fraction bits below the sample LSB
``window_error_o``    out    1                                   A tap was outside the ring while the weight was nonzero
``slot_tag_o``        out    ``ubf_slot_tag_t``                  ``slot_tag_i`` delayed by the lane latency
====================  =====  ==================================  ===========================================================

Pipeline
--------

We count cycles from the cycle in which ``slot_tag_i``, ``apod_bcast_i`` and
``delay_bcast_i`` describe a slot (cycle 0). DL is
``ubf_delay_pkg::DELAY_LATENCY``, which is 4. The window index path and the
tap path run side by side and meet in cycle DL + 4.

==========  ==========================================================================
Cycle       Operation
==========  ==========================================================================
0           element distance ``x_e - centre`` formed from the registered element positions
1 to 3      distance times gain in two multiply stages, then scaling and window index
4 to DL+2   window index waits
DL          tap position from the engine, ring addresses and window check, RAM read issued
DL+1        RAM words out, four taps selected (zero when outside the ring)
DL+2        interpolator partial products
DL+3        interpolator sum and rounding, window table read
DL+4        weight partial products
DL+5        weighted sum and rounding
DL+6        ``lane_out_o``, ``window_error_o`` and ``slot_tag_o``
==========  ==========================================================================

The lane latency is DL + 6 cycles (10 with DL = 4). The index, interpolator
and weight multiplies are each split over two stages on the halves of one
operand, and no stage chains two wide adders.

The lane samples ``lane_ctx_i`` in every cycle. The element positions and dead
flags are registered copies, and the window table is read in cycle DL + 3, so
``lane_ctx_i`` must hold the firing's values from one cycle before the first
valid tag of the firing until DL + 3 cycles after its last one. The sequencer
switches the context at the start of the period of step 0, 24 cycles before
the first broadcast of that step, and the next switch is at least the
initialization time later, so the condition holds with margin.

Sample buffer
-------------

Storage
~~~~~~~

Every channel has a ring of ``ring_depth`` (R = 512) 12-bit samples. Sample k
of a channel sits at ring position ``k mod R``, four samples to a 48-bit word.
Word ``w = (k mod R) / 4`` holds the sample in field ``k mod 4`` (bits
``12 * field + 11`` to ``12 * field``). Even words are in bank 0 and odd words
in bank 1, and the bank address is ``c * R / 8 + w / 2``. A bank is one
``ubf_ram_1r1w`` of ``channels_per_lane * R / 8`` words of 48 bits, so 128 words
in the large build and 256 in the small build. Every sample is written alone
into its field with the write mask.

For example, sample 1000 of channel 1 of a large-build lane is at ring position
488, which is word 122, field 0. It goes to bank 0 at address 64 + 61 = 125
with the mask on bits 11 to 0.

Read
~~~~

Any four consecutive samples lie in one even and one odd word, so one read of
each bank gives taps q - 1 to q + 2. With ``w0`` the word of tap q - 1, the
odd bank is read at row ``w0 / 2`` and the even bank at row
``(w0 + 1) / 2 mod R / 8``. Because the number of words in a ring is even, a
read that runs off the end of the ring needs no special case. Tap q = 1023, for
example, reads samples 1022 to 1025 at positions 510, 511, 0 and 1: fields 2
and 3 of word 127 (odd bank, row 63) and fields 0 and 1 of word 0 (even bank,
row 0).

Write schedule
~~~~~~~~~~~~~~

The samples of a frame are held in a register and written one channel per
cycle. The write of channel c is nominally in cycle ``f + 1 + c``, where f is
the cycle of ``frame_valid_i``. We call the reads of one channel in one step a
block (slots ``c * beams`` to ``c * beams + beams - 1``). A write is never made
in a cycle where the read stage holds a valid read of the same channel, so a
write that falls into the block of its own channel waits until the block has
ended and then takes the first cycle that no nominal write uses (lowest
channel first). Since the
bank address contains the channel, a word is therefore never read in the
cycle it is written. All writes of a frame are done before the next frame in
every build.

The effect is that all reads of one block see the same ring. A block of
channel c whose first read is in cycle b sees frame k exactly when
``f + 1 + c < b``. The oldest sample of the ring is overwritten by the same
write, so it leaves the window at the same moment.

Window rule
~~~~~~~~~~~

Let N be the newest frame that a block sees and ``k_first`` the first frame
written after reset. The four taps of a read are valid when

.. code-block:: text

   q + 2 <= N    and    q - 1 >= N - R + 1    and    q - 1 >= k_first

Indices are compared modulo 2^16 (``SAMPLE_INDEX_W``). The hardware keeps the
newest index and a fill count (written samples, at most R) per channel and
tests ``2 <= N - q <= fill - 2``. A sample from before the capture opening of
a firing is a real sample, so only the ring contents decide validity. When
any tap is invalid, all four taps are zero, so the pair's interpolated sample
and lane output are zero.

In sample periods the rule reads as follows. If frame k is presented in cycle
``16 k + F`` and the read of slot s of the step issued in period p is in cycle
``16 p + G + s``, the newest frame seen by the block of channel c is

.. code-block:: text

   N(p, c) = p + ceil((G - F - 1 + c * (beams - 1)) / 16) - 1

The ingress presents frame k in slot 15 of period k (F = 15, Ingress
specification), and slot s of the step of period p is broadcast in cycle
``16 (p + 1) + 8 + s`` (Delay generator specification, Beam geometry), so
G = 24 + DL = 28 and G - F - 1 = 12. That gives:

=========  =====================  ==========================================
Build      Channel c of the lane  N(p, c)
=========  =====================  ==========================================
Large      0                      p
Large      1                      p + 1
Small      0 and 1                p
Small      2 and 3                p + 1
Proof      0 and 1                p
=========  =====================  ==========================================

Interpolator
------------

The filter is cubic Lagrange interpolation at delay ``mu = p / 16`` over taps
``x[q-1], x[q], x[q+1], x[q+2]``, and its coefficients are the table
``h[p][k]`` below. They are signed 16-bit with 14 fraction bits (Q2.14), every
entry is exactly 16384 times the Lagrange weight, every row sums to 16384, and
phase 0 passes x[q] unchanged. ``scripts/gen_interp_coef.py`` generates the
table into ``ubf_interp_coef`` and into the text file that the reference model
reads.

=====  ======  ======  ======  ======
p      k = 0   k = 1   k = 2   k = 3
=====  ======  ======  ======  ======
0      0       16384   0       0
1      -310    15810   1054    -170
2      -560    15120   2160    -336
3      -754    14326   3306    -494
4      -896    13440   4480    -640
5      -990    12474   5670    -770
6      -1040   11440   6864    -880
7      -1050   10350   8050    -966
8      -1024   9216    9216    -1024
9      -966    8050    10350   -1050
10     -880    6864    11440   -1040
11     -770    5670    12474   -990
12     -640    4480    13440   -896
13     -494    3306    14326   -754
14     -336    2160    15120   -560
15     -170    1054    15810   -310
=====  ======  ======  ======  ======

The interpolated sample keeps 4 fraction bits and is rounded half up:

.. code-block:: text

   y = floor((sum_k x[q-1+k] * h[p][k] + 2^9) / 2^10)        signed 17 bits

Its largest magnitude is 2048 * 1.25 * 16 = 40960, at phase 8. For example,
taps (100, 200, 300, 400) at phase 8 give
``(-102400 + 1843200 + 2764800 - 409600 + 512) / 1024``, so y = 4000 (250.0
samples).

Apodization
-----------

The element position of channel e is ``x_e = (e - C/2) * P`` as a Q11.8
integer, with P the ELEMENT_PITCH integer of the firing context (UQ4.8). The
beam geometry defines ``centre``, ``gain_mant`` and ``gain_shift``
(Delay generator specification, Apodization terms). The window index and the
weight are

.. code-block:: text

   idx    = floor((x_e - centre) * gain_mant / 2^(14 + gain_shift)) + 32
   weight = window[idx]   when 0 <= idx <= 63 and dead_mask[e] = 0
            0             otherwise

The floor is the arithmetic shift of the exact 33-bit product, and any
gain_shift from 0 to 31 is accepted. window and dead_mask come from
``lane_ctx_i.settings``, and a weight is UQ1.15. The weighted sample is rounded
half up to 4 fraction bits:

.. code-block:: text

   lane_out = floor((y * weight + 2^14) / 2^15)                signed 18 bits

Its magnitude stays below 81920, so it never saturates. As an example with
centre 0, gain_mant 2048 and gain_shift 0, element 70 of 128 at pitch 256 (one
sample) sits at x_e = 1536, which gives idx = floor(1536 * 2048 / 2^14) + 32 =
224, so the pair has weight zero. With gain_shift 3 the same pair gets
idx = 24 + 32 = 56 and the weight window[56].

A pair whose tag is not valid has weight zero, and ``lane_out_o`` is zero in
every cycle where ``slot_tag_o.valid`` is low.

``window_error_o`` is high for a valid pair whose taps were outside the ring
while its weight was nonzero. A pair outside the aperture or on a dead element
never raises it, because pairs at shallow depth read outside the ring in normal
use.

Accuracy
~~~~~~~~

Against a double-precision product of the same filter and window, a lane
output is off by at most 1/32 * weight from the interpolator rounding plus
1/32 from the final rounding, in sample LSB. The RMS error of one pair is
about 0.04 LSB, so a 128-channel beam sum carries below 0.5 LSB RMS, and a
beam sum above 450 LSB RMS meets 60 dB signal-to-error. Both roundings are
exactly reproducible, so a model that follows the two formulas above matches
bit for bit.

Reset
-----

``rst_n`` alone empties the rings for the window rule (the fill counts and
``k_first`` restart with the next frame), drops any frame not yet written,
clears the valid bits of the tag pipeline and forces ``lane_out_o`` and
``window_error_o`` to zero. The RAM contents are kept but cannot be read as
valid. The first frame after reset may carry any index.

Assertions
----------

==========================  ====================================================================
Module                      Property
==========================  ====================================================================
``ubf_sample_buffer``       no write to the channel being read, every frame written before the next, consecutive frame indices, invalid taps are zero
``ubf_ram_1r1w``            no read of the word written in the same cycle
``ubf_apodization``         no weight without a pair, no output with a window error, normalized gain_mant on valid pairs
``ubf_lane``                frames only while the timebase runs, ``tap_o.valid`` equal to the tag's valid bit at the read stage, no output and no window error without a valid tag
==========================  ====================================================================

Verification
------------

Each test is run with ``make unit UNIT=<name> BUILD=<folder>``. Expected values
come from models in the testbench: a ring model in unwrapped indices with the
block rule above, ``real`` arithmetic for the filter, the window index and the
weighted sample, and cubic Lagrange weights computed in the testbench.

==================  ===============================================================  ===========================
Test                What it covers                                                   Result
==================  ===============================================================  ===========================
``sample_buffer``   large, small and proof builds; reads from the first cycle        35,170 reads, no mismatch
                    after reset; the tag period moved through all 16 phases
                    against the frames; taps at both ends of the window and one
                    beyond each; taps that wrap the ring; reads at the newest
                    word while it is written; the 16-bit index wrap; a reset in
                    mid-traffic
``interpolator``    every phase with all 256 combinations of extreme tap values      68,096 samples, exact;
                    and 4,000 random ones; the table against Lagrange; phase 0       largest error against
                                                                                     Lagrange 1/32 LSB
``apodization``     large build at lanes 0 and 63, small and proof builds, sample    144,000 pairs, exact
                    delays 5 to 11; both sides of both aperture edges; gain
                    shifts up to 31; dead elements; full-scale samples
``lane``            two large-build lanes and one small-build lane at different      35,520 slots, exact
                    frame and tag phases, with a stand-in delay engine that
                    passes a tap position chosen by the test; window errors; a
                    reset of the lane alone with its pipeline full
==================  ===============================================================  ===========================

Four faults put into a copy of the sample buffer (each window edge moved by
one, the write hold-off removed, the even row not advanced) are each caught by
``sample_buffer``.

Not covered: the lane with the real delay engine (the ``lane`` test uses a
stand-in), and synthesis, timing and area, which have not been run for the
lane.
