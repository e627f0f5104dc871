Lane specification
==================

A lane owns ``channels_per_lane`` channels and serves one channel-beam pair in
every cycle. ``ubf_lane`` groups four units that work on the pair one after the
other in a fixed pipeline:

1. ``ubf_delay_engine`` turns the slot broadcast into a tap position, the
   absolute sample index q and the phase p (Delay generator specification).
2. ``ubf_sample_buffer`` holds the channel rings and reads taps q - 1 to q + 2
   in one cycle, and says whether all four are inside the ring. The capture
   reader uses the same banks for whole blocks of eight samples.
3. ``ubf_interpolator`` forms the sample at the fractional delay with a 4-tap,
   16-phase polyphase filter.
4. ``ubf_apodization`` forms the window index of the pair from its channel's
   element product and the broadcast centre product, reads the weight and
   multiplies.

Nothing in the lane stalls. All lanes run in lockstep, and the slot tag travels
alongside the data, so ``lane_out_o`` and ``window_error_o`` always belong to
``slot_tag_o``. The window index does not depend on the taps, so it is worked
out while the delay engine and the sample buffer are busy with the same pair and
waits one cycle for the interpolated sample.

Ports
-----

The ports are those that ``ubf_top`` connects. The slot map is the one of the
Interface specification, section Builds: slot s serves channel
``c = s / beams`` of the lane (element ``e = lane * channels_per_lane + c``) and
beam ``s % beams``.

======================  =====  ==================================  ===========================================================
Port                    Dir    Type                                Use
======================  =====  ==================================  ===========================================================
``lane_index_i``        in     ``lane_w(Cfg)`` bits                Constant lane number l
``time_i``              in     ``ubf_time_t``                      Only ``running`` is looked at, by an assertion
``frame_valid_i``       in     1                                   One cycle per sample period, frame k present
``frame_index_i``       in     ``SAMPLE_INDEX_W``                  k, consecutive from one frame to the next
``frame_sample_i``      in     channels_per_lane x 12              Sample of every channel of the lane in frame k, held until the next ``frame_valid_i``
``lane_ctx_i``          in     ``ubf_lane_ctx_t``                  Firing context; the lane reads ``window_bank`` and ``window_load``
``delay_bcast_i``       in     ``ubf_delay_pkg::delay_bcast_t``    To the delay engine
``delay_load_i``        in     ``ubf_delay_pkg::delay_load_t``     To the delay engine; ``element_pos`` to the apodization
``apod_bcast_i``        in     ``ubf_apod_bcast_t``                gain_mant of the step, centre product and gain_shift of earlier slots (section Apodization)
``slot_tag_i``          in     ``ubf_slot_tag_t``                  Slot of this cycle's broadcast, valid for active slots of step periods; the slot advances by one every cycle
``capture_read_i``      in     1                                   Capture read of one channel's block in this cycle (section Capture read)
``capture_channel_i``   in     ``clog2_min1(channels_per_lane)``   Channel of the capture read
``capture_row_i``       in     ``log2(ring_depth / 8)``            Ring row of the capture block
``capture_block_o``     out    8 x 12                              Block of the capture read, the cycle after it
``lane_out_o``          out    signed ``LANE_OUT_W`` (18)          Weighted sample, 4 fraction bits below the sample LSB
``window_error_o``      out    1                                   A tap was outside the ring while the weight was nonzero
``slot_tag_o``          out    ``ubf_slot_tag_t``                  ``slot_tag_i`` delayed by the lane latency
======================  =====  ==================================  ===========================================================

Pipeline
--------

We count cycles from the cycle in which ``slot_tag_i`` and ``delay_bcast_i``
describe a slot (cycle 0). DL is ``ubf_delay_pkg::DELAY_LATENCY``, which is 9,
and D is ``APOD_INDEX_DELAY``, which is 8. The window index path and the tap
path run side by side and meet in cycle DL + 4.

==========  ==========================================================================
Cycle       Operation
==========  ==========================================================================
0           slot 0 only: the element products of the step start
D - 1       dead flag, low 16 bits of ``x_e * gain_mant - centre * gain_mant``
D           high bits of the difference
D + 1       shift, window index by sign and magnitude
D + 2       window index waits
DL          tap position from the engine, ring addresses and window check, RAM read issued
DL+1        RAM words out, four taps selected
DL+2        interpolator rows reduced to carry-save form, carry of the low 6 bits, window word read issued
DL+3        interpolator sum and rounding, weight taken from the window word
DL+4        weight rows reduced to carry-save form, carry of the low 10 bits
DL+5        weighted sum
DL+6        ``lane_out_o``, ``window_error_o`` and ``slot_tag_o``
==========  ==========================================================================

The lane latency ``LaneLatency`` is DL + 6 cycles (15 with DL = 9), and the
apodization needs DL >= D. The interpolator and the weight multiply take two
stages each: the first reduces the partial products to a sum and a carry row
and forms the carry out of the bits below the output, and the second adds the
high parts. These adds and the subtraction of the window index are
ripple-carry, which takes far fewer cells than the flow's parallel-prefix
adder. The subtraction is split over cycles D - 1 and D, because a 33-bit
ripple chain does not fit one cycle at the slow corner.

Only the valid bit and the slot number of a tag change from slot to slot. The
slot number advances by one every cycle once the timebase runs, so the slot of
a pipeline stage is the incoming slot minus the stage's delay, and only the
valid bit travels in a full delay line. The step fields (``first``, ``last``,
``index``, ``ctx``) of a valid tag are those of slot 0 of its step, which the
beam geometry guarantees and an assertion checks. The lane holds them in two
registers: the fields of an incoming slot 0
are held, and they move to the output when that slot 0 reaches the end of the
line. This works because the lane latency is shorter than a period. The step
fields and the slot of a valid ``slot_tag_o`` are exactly those of
``slot_tag_i`` LaneLatency cycles earlier. Only the valid bit of an invalid tag
is defined, and no unit reads the rest. After a reset the step fields read
zero until a slot 0 has passed the line.

Firing settings
~~~~~~~~~~~~~~~

The lane needs three settings of a firing: the element position of each of its
channels, the window table and the dead mask.

Element positions are computed once per firing by ``ubf_delay_init`` (Delay
generator specification) and arrive in the ``element_pos`` field of
``delay_load_i`` with every pair load. The lane keeps one register per
channel and writes it with each load whose ``lane`` matches and whose slot
belongs to that channel. Loads come only during the initialization of a
firing, which begins after the last broadcast of the previous firing, so a
position never changes under a pair in flight.

The window table and the dead mask reach the lanes as a narrow stream in
``lane_ctx_i.window_load`` (``ubf_window_load_t``, 64 wires in the large
build) instead of the 1,152-bit table and mask. One cycle after the sequencer
captures the shadow settings of an accepted firing, the register block sends
16 words from the shadow set, one per cycle, as the sequencer names them. Word w carries window entries 4w to 4w + 3 as lane weights and dead-mask
bits 8w to 8w + 7, and every lane writes the weights into a register file of
two banks (``ubf_ram_1r1w``, 32 words of 44 bits, one ``fakeregfile_32x46`` in
the large build) and keeps the dead bits of its own channels, also in two
banks. Like the weights, the dead bits are firing settings and a reset keeps
them. The stream goes to the bank that the running firing does not use, and
the firing's ``window_bank`` records it. At step 0 the sequencer switches
``lane_ctx_i`` to the new firing, so the lanes switch to the new bank together
with the rest of the context. A trigger is accepted only after the last step of
the previous firing, so the stream never writes the bank that any pair in
flight reads.

The weight that the lanes apply is rounded from the WINDOWk register (UQ1.15)
in the stream, once for all lanes:

.. code-block:: text

   weight = min(floor((WINDOWk + 16) / 32), 2047)          unsigned Q1.10

so a register value of 0x7FFF gives 1024 (1.0). The window index reads
``lane_ctx_i.window_bank`` in cycle D - 1 for the dead flag and in cycle DL + 2
for the register file, so ``lane_ctx_i`` must hold the firing's bank from D - 1
cycles after the first valid tag of the firing until DL + 2 cycles after its
last one. The sequencer switches the context at the start of the period of step 0,
24 cycles before the first broadcast of that step, and the next switch is at
least the initialization time later, so the condition holds with margin.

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

Capture read
~~~~~~~~~~~~

In a capture firing no pair reads the rings, and the capture reader reads
whole blocks through the same banks (Capture reader specification). A capture
read (``capture_read_i``) of row r reads both banks at row r of channel
``capture_channel_i``, which gives samples ``8 r`` to ``8 r + 7`` of the
channel in ring order. The lane passes the three capture inputs straight to
the sample buffer. The buffer muxes the channel and the two rows after the
tap arithmetic, so the select stays out of the window check, and a capture
read never makes ``taps_valid_o`` high.

The two words of every read leave the buffer as they are, even word first,
on ``block_o`` in the cycle after the read, so sample ``8 r + i`` of a
capture read is in bits ``12 i + 11`` to ``12 i``. The lane gives them out as
``capture_block_o``.

A capture read counts as a read of its channel for the write schedule below,
so the write of that channel waits for it as for a pair. The reader makes
sure that no write of the row it reads is pending: the block is whole, and it
is never the oldest block of the ring while the frame that starts to
overwrite it waits for its write. Only the lane that the capture reader
addresses reads its banks, and never together with a pair.

Write schedule
~~~~~~~~~~~~~~

The samples of a frame are written from ``frame_sample_i`` one channel per
cycle, so the input must hold them until the next ``frame_valid_i``, which the
ingress does (Ingress specification, Frame delivery). Only the frame index is
held in the lane. The field of the frame drives the write mask from a one-hot
register of its own, because the mask pins of the macros leave little time
after the clock. The write of channel c is nominally in cycle ``f + 1 + c``, where f is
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

Indices are compared modulo 2^16 (``SAMPLE_INDEX_W``). Every channel of a lane
is written from the held frame within a few cycles, so the hardware keeps
only the held frame index H, a count of frames since reset (held at R + 1) and
the pending write flag of each channel. A channel's newest index is
``H - pending``, its fill is ``min(frames - pending, R)``, and it tests
``2 <= N - q <= fill - 2``. A sample from before the capture opening of
a firing is a real sample, so only the ring contents decide validity. When
any tap is invalid, ``taps_valid_o`` is low and the taps are not defined. The
apodization then multiplies by weight zero, so the pair's lane output is zero.

In sample periods the rule reads as follows. If frame k is presented in cycle
``16 k + F`` and the read of slot s of the step issued in period p is in cycle
``16 p + G + s``, the newest frame seen by the block of channel c is

.. code-block:: text

   N(p, c) = p + ceil((G - F - 1 + c * (beams - 1)) / 16) - 1

The ingress presents frame k in slot 15 of period k (F = 15, Ingress
specification), and slot s of the step of period p is broadcast in cycle
``16 (p + 1) + 8 + s`` (Delay generator specification, Beam geometry), so
G = 24 + DL = 33 and G - F - 1 = 17. That gives N(p, c) = p + 1 for every
channel of every build, because 17 + c * (beams - 1) stays between 17 and 32.

Interpolator
------------

The filter is cubic Lagrange interpolation at delay ``mu = p / 16`` over taps
``x[q-1], x[q], x[q+1], x[q+2]``, and its coefficients are the table
``h[p][k]`` below. They are signed 12-bit with 10 fraction bits (Q2.10). Each
entry is 1024 times the Lagrange weight rounded half away from zero, with the
rounding residue of a row added to its largest tap, so every row sums to 1024
and phase 0 passes x[q] unchanged. ``scripts/gen_interp_coef.py`` generates
the table into ``ubf_interp_coef`` and into the text file that the reference
model reads, whose title line states the format.

=====  ======  ======  ======  ======
p      k = 0   k = 1   k = 2   k = 3
=====  ======  ======  ======  ======
0      0       1024    0       0
1      -19     988     66      -11
2      -35     945     135     -21
3      -47     895     207     -31
4      -56     840     280     -40
5      -62     780     354     -48
6      -65     715     429     -55
7      -66     647     503     -60
8      -64     576     576     -64
9      -60     503     647     -66
10     -55     429     715     -65
11     -48     354     780     -62
12     -40     280     840     -56
13     -31     207     895     -47
14     -21     135     945     -35
15     -11     66      988     -19
=====  ======  ======  ======  ======

The width comes from the response. The largest error of the table against an
ideal fractional delay, ``|sum_k h[p][k] exp(j 2 pi f (k - 1)) - exp(j 2 pi f p / 16)|``
over every phase, is given below for the band from 0 to the stated frequency.
The specified band is 0 to 0.2 fs (7.5 MHz at 37.5 MSPS), which holds a 5 MHz
probe at 100 % fractional bandwidth. The generator prints these figures.

===============  ==============  ===================
Band             12-bit table    Unrounded Lagrange
===============  ==============  ===================
0 to 0.1 fs      -49.03 dB       -49.03 dB
0 to 0.15 fs     -35.30 dB       -35.30 dB
0 to 0.2 fs      -25.81 dB       -25.81 dB
===============  ==============  ===================

The error is that of cubic Lagrange itself. With 9 fraction bits the table
would lose 0.9 dB at 0 to 0.1 fs, with 10 it loses nothing to 0.01 dB, so 10
fraction bits is the smallest width that keeps the response of the filter.
The reference model uses the same table, so the table does not enter the
signal-to-error ratio.

The interpolated sample keeps 4 fraction bits and is rounded half up:

.. code-block:: text

   y = floor((sum_k x[q-1+k] * h[p][k] + 2^5) / 2^6)        signed 17 bits

Its largest magnitude is 2048 * 1.25 * 16 = 40960, at phase 8. For example,
taps (100, 200, 300, 400) at phase 8 give
``(-6400 + 115200 + 172800 - 25600 + 32) / 64``, so y = 4000 (250.0 samples).

``ubf_interp_coef`` holds each coefficient as radix-4 digits from -2 to 2
(four for taps q-1 and q+2, six for q and q+1) and a constant row per phase.
The taps enter in offset binary ``u = x + 2048``, every digit adds one 13-bit
row, complemented where its negative flag is set, and the constant row takes
the offsets and complements back out and adds the rounding half. The sum is
exact modulo 2^23, so the result equals the formula above bit for bit.

The generator picks the digits so that four positions have one sign in every
phase: digit 3 of taps q-1 and q+2 and digit 1 of taps q and q+1 are never
positive, and digit 5 of taps q and q+1 is never negative. A zero digit at a
negative position still has its negative flag set, so the row there is
always complemented. ``ubf_interpolator`` holds these positions as constants
of its own and ignores the table's flags there, because a hierarchical
synthesis does not carry the table's constant outputs into the unit. A
change of the positions must therefore be made in both. The rows enter the
carry-save reduction digit by digit, and the sum and carry rows are
registered in complement. A ripple add of the complements gives the
complement of the sum, so the adder cells' inverted outputs drive the
registers and the next adder directly.

Apodization
-----------

The element position x_e of channel e is the ``element_pos`` integer of the
pair loads (signed Q11.8, ``floor(((e - C/2) P + 2^17) / 2^18)`` with P the
Q4.26 ELEMENT_PITCH integer). The beam geometry defines ``centre``,
``gain_mant`` and ``gain_shift`` (Delay generator specification, Apodization
terms). With

.. code-block:: text

   v = x_e * gain_mant - centre * gain_mant                 exact, 33 bits
   s = 14 + gain_shift
   m = floor(|v| / 2^s)

the window index and the weight are

.. code-block:: text

   idx    = 32 + m       when v >= 0
            31 - m       when v < 0
   weight = window[idx]   when m <= 31 and dead_mask[e] = 0
            0             otherwise

with window[] the lane weights of the firing (UQ1.10, section Firing
settings) and dead_mask the firing's DEAD_MASK. In terms of the normalized
position ``u = (x_e - centre) * g``, m is ``floor(32 |u|)``, and a pair with
``|u| >= 1`` has weight zero. Any gain_shift from 0 to 31 is accepted. Taking
the index by sign and magnitude gives two elements placed symmetrically about
the centre mirrored entries, idx and 63 - idx, also when u falls exactly on a
bin edge, which is common because element positions lie on the pitch grid. The
weighted sample is rounded half up to 4 fraction bits:

.. code-block:: text

   lane_out = floor((y * weight + 2^9) / 2^10)               signed 18 bits

Its magnitude stays below 40960 * 2047 / 1024 < 2^17, so it never saturates.
As an example with centre 0, gain_mant 2048 and gain_shift 0, element 70 of
128 at a pitch of one sample sits at x_e = 1536. Then v = 3,145,728 and
m = 192, so the pair has weight zero. With gain_shift 3, m = 24 and the pair
gets window[56]. The element at x_e = -1536 gets window[7], the mirrored
entry. At x_e = 64 and gain_shift 0, v = 131,072 = 8 * 2^14 lies on a bin
edge, so idx = 40, and x_e = -64 gives idx = 23.

A pair whose tag is not valid has weight zero, and ``lane_out_o`` is zero in
every cycle where ``slot_tag_o.valid`` is low.

``window_error_o`` is high for a valid pair whose taps were outside the ring
while its weight was nonzero. A pair outside the aperture or on a dead element
never raises it, because pairs at shallow depth read outside the ring in normal
use.

Products
~~~~~~~~

Both products in v are exact, so splitting the product changes no index. The
beam geometry forms ``centre * gain_mant`` of every slot with one multiplier
and sends it in ``apod_bcast_i``:

====================  =====  ==============================================================
Field                 Bits   Meaning
====================  =====  ==============================================================
``gain_mant``         12     gain of the step of this cycle's slot tag, the same for all of its slots
``centre_gain_low``   16     bits 15 to 0 of ``centre * gain_mant`` of the slot tag D - 1 cycles earlier
``centre_gain_high``  16     bits 31 to 16 of the same product, of the slot tag D cycles earlier
``gain_shift``        5      gain_shift of the slot tag D cycles earlier
====================  =====  ==============================================================

Each lane forms ``x_e * gain_mant`` of its own channels in every period with
one serial radix-4 Booth multiplier, counted from the tag of slot 0, which
takes the channels in turn. Every product must be ready D - 1 cycles after the
first tag of its channel and stay until D cycles after the last one. In the
large build the multiplier handles one digit per cycle, and the product of
channel c runs in cycles 8c to 8c + 6, so it finishes just before the
channel's first pair. One held register then serves both channels: its low
half is loaded in the last step and its high half a cycle later, each just
after the previous channel's last pair has read it. The small and proof builds
handle two digits per cycle, run the products back to back from slot 0 and
keep one register per channel. The apodization checks at elaboration that the
schedule of its build meets these conditions.

The weight multiply uses radix-4 Booth digits of the weight. A digit row is
the signed multiple of the sample in 18 bits, complemented for a negative
digit and with its sign bit inverted. Twice the 17-bit sample and its
complement fit in 18 bits, because the complement is one short of the
negated multiple. The one that a negative digit misses goes into the free
low bits of the next row, the top digit is never negative, and a constant row
removes the inverted sign bits and adds the rounding half. The sum is exact.
The carry-save reduction and the ripple adder are package functions
(``ubf_carry_save``, ``ubf_ripple``) that the interpolator and the
apodization share. As in the interpolator, the weight rows and the low carry
are registered in complement, and so are the two halves of the held element
product, which enter the difference adds against the centre product as it
comes. Each of these adds then gives the complement of its sum and its
carries.

Error budget
~~~~~~~~~~~~

The output target is 60 dB signal-to-error of the beamformed RF against a
double-precision delay-and-sum with the same filter and the same window. The
reference therefore uses the table above as real coefficients and the lane
weights above as ``weight / 1024``, and the only lane errors are the two
roundings to 1/16 sample LSB. Both are exactly reproducible.

==========================  ======================  ==============================
Term                        Bound per pair (LSB)    RMS per pair (LSB)
==========================  ======================  ==============================
Interpolator rounding       1/32 * weight           weight / (16 sqrt(12))
Weighted-sample rounding    1/32                    1 / (16 sqrt(12)) = 0.018
Index and products          0 (exact)               0
==========================  ======================  ==============================

The roundings are independent from pair to pair, so a beam of N weighted
channels carries an error of ``sqrt(N (mean(weight^2) + 1)) * 0.018`` LSB RMS.
For 128 channels with every weight at 1.0 that is 0.29 LSB, and a beam sum of
290 LSB RMS or more meets 60 dB on the lane roundings alone. The cases of the
testbench have beam sums well above that, and their ratio is set by the 1/16
rounding of the delay.

The widths follow from this budget. Keeping 4 fraction bits in y and in
``lane_out`` costs about 6 dB less than keeping 3, and 18 bits hold the
largest weighted sample, so LANE_OUT_W stays 18. The weight has 10 fraction
bits. Its rounding from the register changes a weight by at most 2^-11, which
the reference sees as well, and which is 35 dB below the first sidelobe of a
Hann window, so the window shape is kept. The index is exact, so a pair never
takes the neighbouring window entry of the reference.

Reset
-----

``rst_n`` alone empties the rings for the window rule (the fill counts and
``k_first`` restart with the next frame), drops any frame not yet written,
clears the valid bits of the tag pipeline, restarts the element products
with the next slot 0 and forces ``lane_out_o`` and ``window_error_o`` to zero. The
RAM contents are kept but cannot be read as valid. The element positions, the
dead flags and the window table are kept. The first frame after reset may
carry any index.

Assertions
----------

==========================  ====================================================================
Module                      Property
==========================  ====================================================================
``ubf_sample_buffer``       no write to the channel being read, every frame written before the next, consecutive frame indices; no capture read together with a tap read, no write to the channel of a capture read, no capture read of a row with a pending write of its channel
``ubf_ram_1r1w``            no read of the word written in the same cycle
``ubf_apodization``         no output with a window error, normalized gain_mant on valid pairs
``ubf_lane``                frames only while the timebase runs, step fields of ``slot_tag_i`` change only with slot 0, the slot of a valid tag follows the previous one, lane latency below a period, ``tap_o.valid`` equal to the tag's valid bit at the read stage, no output and no window error without a valid tag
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
``sample_buffer``   large, small and proof builds; reads from the first cycle        35,266 reads, 2,608 of them
                    after reset; the tag period moved through all 16 phases          capture reads, no mismatch
                    against the frames; taps at both ends of the window and one
                    beyond each; taps that wrap the ring; reads at the newest
                    word while it is written; the 16-bit index wrap; a reset in
                    mid-traffic; capture reads of whole blocks among the tap
                    reads, with ``block_o`` checked and ``taps_valid_o`` low
``interpolator``    every phase with all 256 combinations of the extreme tap         68,096 samples, exact;
                    values -2048, 2047, 0, -1 and 4,000 random ones; the table       largest error against
                    against Lagrange, its range, signs and row sums; phase 0         Lagrange 2.03 LSB, within
                                                                                     the bound of the table
``apodization``     large build at lanes 0 and 63, small and proof builds, sample    192,048 pairs, exact
                    delays 12 to 14; a new gain every 16 slots and the centre
                    products driven D - 1 and D cycles after their tags; every
                    window index and both sides of both aperture edges against
                    the direct product ``(x_e - centre) * g``; positions on bin
                    edges on both sides; with a symmetric window, element pairs
                    at +d and -d on bin edges (gains 1.0 and 1.5), which must
                    take entries idx and 63 - idx and give equal outputs; gain
                    shifts up to 31; element positions at both ends of the
                    range; weights 0, 1 and 2047; samples of +-2^16 and +-40960
                    with the largest weight; random samples on pairs whose taps
                    are outside the ring; dead elements; a new window table and
                    dead mask in the other bank for every segment
``lane``            two large-build lanes and one small-build lane at different      35,664 slots, exact
                    frame and tag phases, with a stand-in delay engine that
                    passes a tap position chosen by the test; element positions
                    through the pair loads and three window streams with a bank
                    switch; window errors; a reset of the lane alone with its
                    pipeline full
==================  ===============================================================  ===========================

Faults put into copies of the units were each caught: in the apodization the
dead flag read from the other bank (``apodization``, over 4,000 mismatches
per bench) and the aperture edge moved by one index step (over 4,000), both
with the earlier index logic, and the current index with the earlier rounding
of negative positions, ``floor(v / 2^s) + 32`` (17,263 mismatches over the
four benches); in the interpolator the complement of negative digits left out
(``interpolator``, 63,840 mismatches). Four faults in the sample buffer (each
window edge moved by one, the write hold-off removed, the even row not
advanced) were caught with the earlier ring-state logic and have not been
repeated on the current one.

Not covered: the window stream of the sequencer (its rounding and its bank
choice) in a unit test, since the ``lane`` test drives the stream itself, and
the lane with the real delay engine (the ``lane`` test uses a stand-in). Both
are exercised only by the top-level cases.
