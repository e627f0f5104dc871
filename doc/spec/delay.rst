Delay generator specification
=============================

The delay generator gives every channel-beam pair its read position in the
channel ring for each output step. It has three parts. ``ubf_beam_geometry``
broadcasts, slot by slot, the terms that depend on the beam and the step.
``ubf_delay_init`` computes the state of every pair at the start depth of a
firing with one shared square-root pipeline. One ``ubf_delay_engine`` per lane
then tracks the tap position of its sixteen pairs, the delay rounded once to
1/16 sample, with additions only.

The delay of channel e and beam b at step j is defined in the Interface
specification, section Timing of a firing. This document gives the number
system that computes it, the timing of the three units, and the exact
apodization terms that the beam geometry broadcasts to the lanes.

Number system
-------------

All distances are in sample units (c / fs). The engine works in 1/16 sample,
the unit of the tap position, and we write the programmed values as the
integers the registers hold:

=============================  ================  ==============================
Quantity                       Format            Integer used below
=============================  ================  ==============================
Beam origin x0, spacing dx     signed Q11.8      X0, DX (x = X / 2^8)
Element pitch                  unsigned Q4.26    P
Receive steering sin(theta)    signed Q1.12      S (sin = S / 2^12)
Range step dr                  unsigned Q1.8     k (dr = k / 2^8)
Start depth n0                 14-bit integer    n0
Transmit offset T0             signed Q13.19     T0
Transmit beam offset dT0       signed Q6.22      dT0
Transmit slope T1              signed Q1.32      t (T1 = t / 2^32)
=============================  ================  ==============================

The transmit term of beam b at step j is exact in 2^-32 sample,
``2^32 T_b(j) = 2^13 T0 + 2^10 b dT0 + j t``. The tap position of the pair is
``K = floor(16 tau + 1/2)`` with tau = T_b(j) + d. Ties go up: a delay that
lies exactly on a midpoint takes the later tap.

The engine tracks three values per pair. With

.. code-block:: text

   Z = 16 T_b(j) + 1/2 - K          (Z = -Y)
   h = 256 d^2 - Z^2
   R = T1 K

K is correct exactly when ``-Z <= 16 d < 1 - Z``. The predicate
``P(K) = (Z >= 0) or (h >= 0)`` is the same as 16 d >= -Z, so P holds for every
K up to the correct one and fails above it, and the correct K is the largest K
with P(K). Note that the Z >= 0 part matters. A line that starts on an element
has d = 0, K = 0, Z = 1/2 and h = -1/4 at step 0, which is a correct state
that a test on h alone would call too high.

Formats
~~~~~~~

================  =====  ========  ==============================================
Value             Bits   Fraction  Range kept
================  =====  ========  ==============================================
K                 21     0         modulo 2^21
16 T_b(j)         49     28        modulo 2^49, exact
Z                 49     28        signed, true value below 2^20
h                 55     27        modulo 2^55, true value below 2^27
R                 55     32        modulo 2^55, exact
D_e               45     24        signed, below 2^20
beam term         52     24        modulo 2^52
================  =====  ========  ==============================================

The true values fit for every descriptor the fields can hold. The range is
below 2^15 samples (n0 + N is at most 2^14 and dr below 2), abs(x_b) is at most
2^14 and abs(x_e) at most 2^10, so d stays below 50,200 samples. Then
16 d + 64 < 2^20, and h stays below 64 (32 d + 64) < 2^27 in the search. Sums
of h, R and the step terms are taken modulo 2^55, which is exact whenever the
true result fits. With h in 2^-27 and R in 2^-32, 32 R has the same integer
as R, so R is added to h without a shift.

Step and move updates
~~~~~~~~~~~~~~~~~~~~~

A step from j - 1 to j (depth index n = n0 + j - 1 to n + 1) moves 16 T by
16 T1 and 256 d^2 by its first difference, and leaves K alone. Then

.. code-block:: text

   h(j) = h(j-1) + 32 R + D_e + D_b(j) - B_b(j)

   D_e    = -512 dr sin(theta) x_e                         per channel
   D_b(j) = 256 (dr^2 (2 n + 1) + 2 dr sin(theta) x_b)     per beam and step
   B_b(j) = 16 T1 + 512 T1 T_b(j-1) + 256 T1^2             per beam and step

where R = T1 K holds the K found at step j - 1. In integers,
``2^24 D_b(j) = 2^16 k^2 (2 n + 1) + 2^5 k S (X0 + b DX)`` is exact, and so is
``2^56 B_b(j) = 2^28 t + 2 t (2^32 T_b(j-1)) + t^2``. The broadcast carries
their difference rounded once, and the initialization gives D_e rounded:

.. code-block:: text

   beam_term(b, j)  = floor((2^32 (2^24 D_b(j)) - 2^56 B_b(j) + 2^31) / 2^32)  modulo 2^52
   channel_term(e)  = floor((-k S (e - C/2) P + 2^12) / 2^13)

A move of K by delta changes Z by -delta, h by ``2 delta Z - delta^2`` and R by
delta T1. With the offset o of the search from the K read and Z0 the Z of
that K, the move adds ``2 delta Z0 - delta (2 o + delta)``. The first part is
Z0 shifted, and the second is a small integer, so a move is one three-operand
add. Z >= 0 holds exactly when o <= floor(Z0), which only needs the integer
part of Z0.

Error budget
~~~~~~~~~~~~

The reference is the double-precision delay of the programmed image grid (x0,
dx, sin(theta), dr and n0 as programmed) with the physical probe pitch and the
physical transmit terms. The delay before the final rounding to 1/16 must stay
within 2^-17 sample of it over the longest line of 32,767 steps. The fields that
stand for physical values are rounded by software, and they take most of the
budget:

=========================================  ==================================
Term                                       Bound (sample)
=========================================  ==================================
T0 rounded to 2^-20                        2^-20
dT0 rounded to 2^-23, times b <= 7         7 x 2^-23 < 2^-20
T1 rounded to 2^-33, times j <= 32,766     < 2^-18
pitch rounded to 2^-27, times              2^-21
abs(e - C/2) <= 64 (d changes at most
as fast as a)
Sum of the field terms                     13 x 2^-21
h, accumulated over the line               2 x 2^-21, see below
Initialization of h                        below 2^-24
Total                                      below 2^-17
=========================================  ==================================

Inside the engine 16 T, K, R and the moves are exact, and the search decides
exactly on the h it holds. Only three roundings enter h, each to the nearest
unit: the loaded h to 2^-27 once, and the channel term and the beam term to
2^-24 at every step. After j steps h is therefore off by at most
``E(j) = 2^-28 + j 2^-24`` in (1/16 sample)^2, which is below 2^-9 at the end
of the longest line.

An error e in h moves the decision as if the distance were d' with
``256 d'^2 = 256 d^2 + e``, so the delay moves by ``|e| / (256 (d + d'))`` or
less, about ``|e| / (512 d)`` sample. Along a line d >= r cos(theta) and
r >= j dr, so for every step j >= 1

.. code-block:: text

   E(j) / (512 d) <= (2^-28 + j 2^-24) / (512 j dr cos(theta))
                  <= 2^-32 / (dr cos(theta))

For the smallest dr of 2^-8 this is 2^-24 / cos(theta), within 2 x 2^-21 for
every steering angle up to abs(sin(theta)) = 0.998.

The initialization rounds h to 2^-27 for the K it loads, which is the 2^-28
in E(0). At step 0 this moves the delay by at most 2^-28 / (512 d), below
2^-24 sample for d >= 2^-13 sample. Only a pair that starts within 2^-13
sample of its element escapes this, and there the move is at most
sqrt(2^-28) / 16 = 2^-18 sample. Every other loaded value is exact, and the K
loaded only has to lie within reach of the first search.

Search reach
~~~~~~~~~~~~

One step moves 16 tau by at most 16 (dr + abs(T1)), because d changes by at most
dr. K therefore changes by less than 16 (dr + abs(T1)) + 1, and by one more when
the engine's h error tips a decision near a midpoint at either step. The
search covers changes from -64 to +63, so a descriptor must keep

.. code-block:: text

   16 (dr + |T1|) <= 62,  that is  dr + |T1| <= 3.875

``ubf_delay_pkg::search_bound_ok(range_step, tx_slope)`` evaluates this in
2^-32 sample, and the sequencer rejects a descriptor that fails it as
DESCRIPTOR_ERROR. Every descriptor with dr <= 1 passes, because abs(T1) < 2 in its
format, so the check only matters if the range-step limit is ever raised. The
first search of a line starts from the loaded K, which must lie within 62 of
the correct tap position at the start depth.

Delay engine
------------

Each lane has one ``ubf_delay_engine``. It serves one pair per cycle in the
slot order of the broadcast, so each pair comes round once per sample period.
A pair's K, h and R live in a two-port register file. The pair is read in its
slot, runs through a twelve-cycle pipeline that applies the step and searches
the new K, and is written back before its slot comes round again. Only the
pairs in flight are in flip-flops.

We store h with 32 R already added (the fold), so the step needs no R, and R
is only read near the end of the pipeline, where its new value is formed. The
search is non-restoring: each of six moves of 32, 16, 8, 4, 2 and 1 goes up
when P holds at the current K and down otherwise, and one final move of -1 is
taken when P fails at the end. Each move decides on two sign bits (h, and Z
against the clamped integer part of Z0), and every stage holds at most one
wide carry-propagate add.

Cycle c of a pass is counted from the cycle in which its broadcast reaches the
engine (c = 0).

=====  =========================================================================
Cycle  Operation
=====  =========================================================================
0      State file read at the broadcast slot. The broadcast transmit term and
       the beam term (zero unless the slot steps beyond step 0) are
       registered.
1      h + 32 R + channel term + beam term in one carry-save layer and one
       55-bit add. At step 0 and in idle periods both terms are zero, so h is
       the stored value. ``floor(Z0) = floor(16 T) + (half bit) - K``, a 21-bit
       add, and its value clamped to [-64, 64].
2-7    Moves of 2^5 down to 2^0. The direction comes from the sign of h and
       the flag Z >= 0, and the next flag is set by comparing the new offset
       with the clamped floor(Z0). Each move is one carry-save layer and one
       55-bit add. In idle periods nothing moves.
8      Final correction decided. K + change + 16 x capture index gives the
       tap. The change of K is ``2 B - 63 - c``, where B has one bit per
       upward move and c is the correction, so T1 times the change is the sum
       of the T1 shifted by each upward move, minus 64 T1, plus T1 unless
       corrected. These eight terms are reduced to two in a carry-save tree.
       The late part of R is read.
9      R + T1 change in one carry-save layer and one 55-bit add. The
       correction ``2 o - 1 - 2 Z0`` is added to h in carry-save form.
10     h + 32 R, one 55-bit add (only in step periods).
11     Write-back of K, h and R, or the load in its place.
=====  =========================================================================

The tap leaves in cycle 9 (``ubf_delay_pkg::DELAY_LATENCY``):
``tap.index = capture_index + floor(K / 16)`` modulo 2^16 and
``tap.phase = K mod 16``, valid only for active slots of step periods.

For example, take the skin-line pair of the number system at step 1 with
dr = 0.5 and T1 = 0.5 (so d = 0.5, 16 T = 8 and the correct K = 16). The
stored K is 0, so Z0 = 8.5 and h = 64 - 72.25 = -8.25. P holds because
Z0 >= 0, and the moves go up to 32 (Z = -23.5, h fails), down to 16
(Z = -7.5, h = 7.75 passes), up to 24, down to 20, 18 and 17 (each failing),
and the correction takes 16.

Register file
~~~~~~~~~~~~~

The state of a lane is 16 words of 131 bits in two ``ubf_ram_1r1w``
instances. The first holds K, h and the low 9 bits of R (85 bits), and is read
in cycle 0. The second holds the upper 46 bits of R and is read in cycle 8, so
that R does not travel through the search. Both are written in cycle 11. In
the large build with ``UBF_ASAP7_MACROS`` they map onto three
``fakeregfile_32x46`` macros (16 of 32 words used). The read of a slot and the
write of the slot eleven cycles behind it never meet.

The file has one writer. The initialization result replaces the write-back
data of its pair in cycle 11 of a pass in a period without a step, and the
loop stores it. A load for slot s is therefore taken in the cycle that comes
``ubf_delay_pkg::LOAD_LAG`` (11) cycles after a broadcast of slot s with step
low, and it must come before the broadcast of that slot at step 0. The load
also writes the per-channel term into the register of its channel. In every
other pass the loop writes back the state it computed, and an idle pass
writes back what it read. Assertions check that every read returns the last
word written for its slot, five cycles after that write, so the state read
is always the one written back one period earlier or the load.

==================  ====================================================
Port                Use
==================  ====================================================
``lane_index_i``    selects the loads addressed to this lane
``lane_ctx_i``      ``capture_index`` and ``tx_slope``, used in cycle 8
``delay_bcast_i``   slot, step flags, transmit term and beam term
``delay_load_i``    start-depth state and per-channel term of a pair
``tap_o``           read position of the slot broadcast 9 cycles earlier
==================  ====================================================

``lane_ctx_i`` must hold the firing's values in cycle 8 of every pass from
step 0 to the last step.

Initialization
--------------

``ubf_delay_init`` starts on the rising edge of ``step_i.init_start``, so a
one-cycle pulse and a level held for a period behave the same. It waits 6
cycles for the firing constants (n0 k, k S, R^2, R S and k S P, each a
two-stage multiply), then issues the pairs lane by lane and slot by slot, one
per cycle. Issue starts at time slot 3, so that each pair leaves 37 cycles
later in the cycle that broadcasts its slot. Idle slots are issued but not
loaded.

Per pair, the element and beam offsets are stepped by additions, a^2 and
(R S) a are two-stage multiplies, and Q is summed in two 31-bit halves. A
thirty-stage restoring square root, two bits of Q per stage, gives
``s = floor(sqrt(Q))`` and ``rem = Q - s^2``. The rounding stage loads
``D = s + 1`` and ``g = rem - s - 1`` when ``rem > s``, and otherwise ``D = s``
and ``g = rem + s - 1``. The per-channel term starts at ``k S P C`` and loses
``2 k S P`` after the last beam of each channel.

==================  ====================================================
Port                Use
==================  ====================================================
``time_i``          ``running`` and ``slot`` time the issue of the pairs
``step_i``          only ``init_start`` is used
``init_ctx_i``      geometry of the new firing and ``element_pitch``
``load_o``          one pair per cycle, in the cycle that broadcasts its slot
``busy_o``          high from the rising edge of ``init_start`` until the
                    cycle of the last load
==================  ====================================================

``init_ctx_i`` must hold from the rising edge of ``init_start`` until the last
load.

``ubf_delay_pkg::init_periods(Cfg)`` is the smallest legal W + L. It allows the
rising edge of ``init_start`` as late as the first cycle of period T + 3,
6 setup cycles, up to 16 cycles of issue alignment, 16 cycles per lane and the
37-cycle latency, and it ends with ``busy_o`` low before the period of step 0.

===========  ============  =========================
Build        Lanes         Smallest W + L (periods)
===========  ============  =========================
Large        64            71
Small        16            23
Proof        2             9
===========  ============  =========================

Beam geometry
-------------

The beam geometry works on a fixed schedule inside each step period p, counted
in time slots of ``time_i``:

==========================  ===================================================
When                        What
==========================  ===================================================
Slot 0 of step 0            the new lane context is present, products start
Slot 4 of step 0            depth accumulators loaded for n0
Slots 5 and 6               aperture half-width H formed and normalized
Slot 7                      reciprocal started, one quotient bit per cycle
Slot 2 of period p + 1      reciprocal latched
Slot 15                     step values latched, accumulators advanced
Slot 7 of period p + 1      broadcast copy taken
==========================  ===================================================

Slot s of the step issued in period p leaves in time slot ``(s + 8) mod 16``,
so slots 0 to 7 leave in period p + 1 and slots 8 to 15 in period p + 2. All
three outputs of one cycle describe the same slot. Broadcasts run in every
period once the timebase runs, with ``step`` low in idle periods, so the
engines and the initialization always see the slot sequence. As the slots walk
through the beams, the per-beam term, the transmit term and the centre gain
one per-beam increment per slot and return to their beam-0 value at each new
channel.

==================  ====================================================
Port                Use
==================  ====================================================
``time_i``          ``running`` and ``slot`` pace the schedule
``step_i``          ``step``, ``first``, ``last``, ``index`` and ``ctx``
``lane_ctx_i``      geometry, transmit terms and aperture settings
``delay_bcast_o``   per-slot terms for the delay engines
``apod_bcast_o``    aperture centre and gain of the slot's beam
``slot_tag_o``      valid only for active slots of step periods
==================  ====================================================

Apodization terms
~~~~~~~~~~~~~~~~~

For depth index n and beam b the terms are defined on integers as follows,
with slope the APERTURE_SLOPE integer and h_min the APERTURE_MIN integer:

.. code-block:: text

   centre     = sat20(X0 + b DX + floor((n k S + 2^11) / 2^12))       Q11.8
   H          = max(min(floor(n k slope / 2^20), 2^20 - 1), h_min, 16)    1/16 sample
   z          = shifts that bring H into [2^19, 2^20)                 0 to 15
   gain_mant  = floor((2^31 - 1) / (H * 2^z))                         2048 to 4095
   gain_shift = 16 - z

sat20 holds the centre at the ends of the Q11.8 range. The gain
``g = gain_mant * 2^-(11 + gain_shift)`` then satisfies ``1 - 2^-11 < g h < 1``
with h = H / 16. The lane forms the window index as
``idx = ((x_e - centre) * gain_mant) >>> (14 + gain_shift) + 32`` with x_e and
centre as Q11.8 integers.

As an example, at dr = 0.5, n = 1000 and F# = 2 (slope 16384) the range is
500 samples and ``r / (2 F#) = 125`` samples, so H = 2000. Nine shifts bring it
to 1,024,000, so gain_shift = 7 and gain_mant = 2097, which gives
g = 0.0079994 against 1/125 = 0.008.

Broadcast and load fields
-------------------------

The broadcast of slot s (channel e, beam b) in the period of step j describes
that step. In periods without a step only ``valid``, ``step``, ``active`` and
``slot`` are used.

``delay_bcast_t``:

===============  ====  ======================================================
Field            Bits  Meaning
===============  ====  ======================================================
valid            1     the timebase runs and a slot is described
step             1     the slot belongs to a step period
first            1     the step is step 0, whose h is the loaded one
active           1     the slot serves a pair (slot < pairs per lane)
slot             4     slot number
tx16             49    ``2^32 T_b(j)`` modulo 2^49, that is 16 T_b(j) in
                       1/16 sample with 28 fraction bits
beam_term        52    ``beam_term(b, j)`` of the number system, used for
                       j >= 1
===============  ====  ======================================================

``delay_load_t`` gives the state of pair (e, b) for step 0 (depth n0):

===============  ====  ======================================================
Field            Bits  Meaning
===============  ====  ======================================================
valid            1     a pair is loaded
lane             7     destination lane
slot             4     destination slot
tap              21    K0 modulo 2^21, within 62 of the correct tap position
term             55    ``h = 256 d^2 - Z^2`` for K0, rounded to the nearest
                       2^-27 (ties up), modulo 2^55
product          55    ``2^32 T1 K0`` modulo 2^55, exact
channel_term     45    ``channel_term(e)`` of the number system
element_pos      20    x_e in signed Q11.8, for the apodization
===============  ====  ======================================================

Timing and area
---------------

The engine's adds are at most 55 bits, one per stage, and the narrow adds
beside them (the 21-bit tap and floor(Z0), the 9-bit search offsets) are short.
The reads of the register file start each pass, and the write takes its data
from flip-flops.

The engine was synthesized alone with ``make synth-unit UNIT=ubf_delay_engine``
(large build, ``UBF_ASAP7_MACROS``, slow corner). The first two revisions ran
the same recipe on a file list cut down to the engine, its package and the RAM
wrapper, while the rest of the tree did not yet elaborate. Cells exclude the
three register-file macros.

=============================================  ========  ==========  ===========
Revision                                       Cells     Flip-flops  Worst slack
=============================================  ========  ==========  ===========
First trial, 54-bit h and R                    13,645    1,739       +337 ps
Z in place of Y, correction folded into the    12,367    1,805       +432 ps
write-back sum
One bit wider for distances up to 65,000       12,823    1,846       +517 ps
samples (current)
=============================================  ========  ==========  ===========

The engine misses its share of 5,500 cells per lane by more than a factor of
two, and tuning stopped after the second revision. It holds nine 55-bit
carry-propagate adds (the step, six moves, R and the fold), about a dozen
carry-save layers and 1,850 flip-flops, and the flow builds every wide add as
a Han-Carlson prefix adder by default. With the slack above 500 ps, a smaller
carry structure per adder is the largest saving we expect, and the next is the
search width, which could shrink by one bit per move.
Verification
------------

The unit tests ``delay_large``, ``delay_small`` and ``delay_proof`` connect the
beam geometry, the initialization unit and one engine per lane, and check
every tap of every pair against a delay computed in ``real`` arithmetic from
the formula of the Interface specification. Behind every tap they also compare the engine's D
with ``round(sqrt(Q))`` taken exactly in 64-bit integers, because a D that is
one unit off would still pass the 1/32 target. They check each broadcast
centre and gain against an integer model of the definitions above, and the
gain against 1 / h within 2^-10. Each firing runs at the smallest legal
W + L, with ``init_start`` as a pulse in various slots of period T or as a
level in the whole of period T + 2 or T + 3. A test fails when any delay is
more than 1/16 sample off, when fewer than 99 % are within 1/32, when any D
differs from its exact value, or when a tap, load or step-0 period comes at
the wrong time.

We check 100 to 400 steps per geometry rather than full lines, so that a run
takes a few seconds after a compile of about a minute.

=====================================  ====================================================
Geometry                               Purpose
=====================================  ====================================================
Focused, n0 = 0, 40, 3000              start depth 0 and shallow depths
Focused, n0 = 15000, dr = 1.0          deepest lines and the widest search
Steered +45 and -45 degrees            receive steering limits, dr = 0.5 and 1.0
Steered +20 degrees, dr = 0.1          small range step
Plane waves +30 and -30 degrees        matched dr and S below 1
Beams on elements, n0 = 0              a = 0 and Q = 0 at step 0
Beams 1/256 beside elements, n0 = 1    a close to 0, S = 0.5
Beams 1/256 beside elements, n0 = 0    dr = 1/256 and 45 degrees, so D falls to about 50
                                       and the search passes below zero
Reset during initialization            the next line starts clean
Reset after 60 steps of a line         the next line starts clean
Paced, S = 0.3                         idle periods between steps
Four random lines (fixed seed)         random origin, spacing, angles, dr, n0 and S
=====================================  ====================================================

Run with ``make unit UNIT=delay_large BUILD=<folder>``, and likewise for
``delay_small`` and ``delay_proof``.

=========  ==========  ====================  ==================
Build      Delays      Largest error         Within 1/32
=========  ==========  ====================  ==================
Large      4,822,016   0.03128 sample        99.97 %
Small      1,205,504   0.03128 sample        99.97 %
Proof      37,672      0.03128 sample        99.95 %
=========  ==========  ====================  ==================

The small test also fails, as it should, when the x <= 0 rule, its limit,
the correction of stage 0, a move constant or the carry in of the search is
changed by one line in the engine.

Not covered: a change of ``init_ctx_i`` during initialization is not tested,
and timing and area have not been measured in the full flow.
