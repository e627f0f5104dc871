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

``ubf_delay_init`` gives every pair its engine state at the start depth, one
pair per cycle in the order of the slot map (lane by lane, slot by slot). It
works on integers throughout. With m = e - C/2, R0 = n0 k and the element to
beam offset ``A = m P - 2^18 (X0 + b DX)`` in 2^-26 sample, the squared
distance scaled by 2^52 is

.. code-block:: text

   Q(e, b) = 2^52 d^2 = 2^36 R0^2 - 2^7 R0 S A + A^2

so that ``256 d^2 = Q / 2^44``. Q is a quadratic in e and b, so we walk it
over the pairs with additions only. Within a channel Q steps by G, and G steps
by ``2^37 DX^2``. From one channel to the next the first pair steps by E,
which steps by ``2 P^2``, and the first G steps by ``-2^19 P DX``. The walk is
held modulo 2^84, which is exact because d < 2^16 at every start depth.

The firing constants of the walk come from one shared multiplier (37 x 24
bits, two stages) that takes one product per cycle: n0 k, k S, P^2, R0 S,
R0^2, k S P, P X0, R0 S P, R0 S X0, R0 S DX, P DX, X0^2, X0 DX and DX^2. The
pitch enters as the second operand in two 15-bit halves, so P^2 and R0 S P
take two issues each, and the two terms of E in P^2 take one issue each. Each
product is added, shifted, into one or more walk registers three cycles after
its issue, so the walk is ready 21 cycles after init_start. During issue the
same multiplier forms R.

Per pair the unit loads the following values:

==================  ===========================================================
Field               Value
==================  ===========================================================
``tap``             ``K = s + floor(t / 2^18)`` modulo 2^21, with
                    ``s = floor(sqrt(floor(Q / 2^44)))`` and
                    ``t = 8 T0 + 2^17 + b dT0``, which is 16 T_b(0) + 1/2 in
                    2^-18 sample
``term``            ``h = floor((Q - 2^8 Y^2 + 2^16) / 2^17)`` with
                    ``Y = 2^18 K - t``, so h = 256 d^2 - Y^2 rounded to the
                    nearest 2^-27 (ties up), exact for the K loaded
``product``         ``R = T1 K`` in 2^-32, exact
``channel_term``    ``D_e = floor((-k S m P + 2^12) / 2^13)``, which is
                    -512 dr sin(theta) x_e rounded to the nearest 2^-24
``element_pos``     ``floor((m P + 2^17) / 2^18)``, x_e in signed Q11.8
==================  ===========================================================

Because floor(16 d) + floor(t) is at most one below floor(16 d + t), the
loaded K is the correct tap position or one below it. The engine searches at
step 0 and repairs this, so the square root only needs the integer part of
256 d^2. A twenty-stage restoring square root, two bits of floor(Q / 2^44) per
stage, gives s and its exact remainder ``N - s^2``. With ``phi = t mod 2^18``
we have Y = s - phi, so

.. code-block:: text

   h = (N - s^2) + frac(256 d^2) + phi (2 s - phi)

The first two terms need no multiply. ``2 s phi`` is one 21 x 19 multiply
per pair, and phi^2 depends on the beam alone, so the same multiplier fills a
table of phi_b^2 during setup. The remainder stays exact whatever s is, so h
is exact for the K loaded and does not depend on the precision of the root.
Only 36 fraction bits of 256 d^2 travel through the root pipeline, together
with the issue strobe. The lower bits cannot change the rounding to 2^-27,
because every other term of h is a multiple of 2^-36. The slot and lane of
each pair are counted again behind the root, since the pairs leave in issue
order.

The transmit offset t, D_e and the element position are walked behind the
root with one addition per beam or per channel. R is T1 times K on the shared
multiplier.

For example, the small build at n0 = 0 with a pitch of 7.5 samples has
m = -32 and a = -240 samples for channel 0 and beam 0 when x0 = 0, so
256 d^2 = 14,745,600 exactly and s = 3840. With T0 = 2.5 and dT0 = 0 we get
t = 40.5 in 1/16 sample, K = 3880, phi = 1/2 and h = 256 d^2 - 3839.5^2 =
3839.75.

Timing
~~~~~~

The unit starts on the rising edge of ``step_i.init_start``, so a one-cycle
pulse and a level held for a period behave the same. After 21 setup cycles it
waits for time slot 9 and then issues the pairs, one per cycle, 16 cycles per
lane with idle slots issued but not loaded. A pair leaves 26 cycles after its
issue (``INIT_LATENCY``), which puts the load of slot s in the cycle that
broadcasts slot (s + ``LOAD_LAG``) mod 16, as the engine requires.
``ubf_delay_pkg::INIT_SETUP`` and ``INIT_LATENCY`` hold these two counts.

``ubf_delay_pkg::init_periods(Cfg)`` is the smallest legal W + L. It allows
the rising edge of ``init_start`` as late as the first cycle of period T + 3,
the setup, up to 16 cycles of issue alignment, 16 cycles per lane and the
latency, and it ends with ``busy_o`` low before the period of step 0.

===========  ============  =========================
Build        Lanes         Smallest W + L (periods)
===========  ============  =========================
Large        64            71
Small        16            23
Proof        2             9
===========  ============  =========================

==================  ====================================================
Port                Use
==================  ====================================================
``time_i``          ``running`` and ``slot`` time the issue of the pairs
``step_i``          only ``init_start`` is used
``init_ctx_i``      geometry and transmit terms of the new firing and
                    ``element_pitch``
``load_o``          one pair per cycle, timed to the engine's load slot
``busy_o``          high from the rising edge of ``init_start`` until the
                    cycle of the last load
==================  ====================================================

``init_ctx_i`` must hold from the rising edge of ``init_start`` until the last
load.

==========================  =======  ==========================================
Quantity                    Bits     Note
==========================  =======  ==========================================
Walk registers Q, E         84       modulo 2^84, Q < 2^84 at the start depth
Walk register G             65       G / 2^19, since G is a multiple of 2^19
Root input floor(Q / 2^44)  40       256 d^2 < 2^40
Root s, remainder           20, 22   remainder at most 2 s
Carried fraction            36       2^-36 of 256 d^2
t                           37       signed, 2^-18
s phi, phi_b^2              40, 36   2^-18 and 2^-36
==========================  =======  ==========================================

Area and timing
~~~~~~~~~~~~~~~

The two units share the budget of 45,000 cells in the large build. Measured
with ``make synth-unit UNIT=ubf_delay_init`` and
``make synth-unit UNIT=ubf_beam_geometry`` (large build, slow corner, cells
without macros, slack of the worst setup path before placement):

=====================  ========  ==========  ===========  =====================
Unit                   Cells     Flip-flops  Worst slack  Multipliers (cells)
=====================  ========  ==========  ===========  =====================
``ubf_delay_init``     24,092    3,666       +75 ps       5,691 and 2,814
``ubf_beam_geometry``  14,591    1,270       +219 ps      4,796
Sum                    38,683
=====================  ========  ==========  ===========  =====================

The first version of this design measured 27,670 and 17,894 cells (45,564 in
all). Three changes brought it under the budget: phi^2 moved from a per-pair
multiply into the per-beam table, the shared multiplier of the initialization
lost seven bits of its second operand by splitting the pitch, and every
accumulator got one adder with its operand selected ahead of it instead of one
adder per setup product. The root pipeline holds about 1,600 of the
initialization's flip-flops, 720 of them for the carried fraction.

Every wide add has a stage of its own. The adds of 84 bits in the walk of Q
and in the step of the update term are the widest, and they close with the margins above. The
worst path of the initialization runs from the pitch at the port into the
element position, and that of the beam geometry from the beam spacing at the
port through the centre walk and its saturation.

Beam geometry
-------------

``ubf_beam_geometry`` describes one slot per cycle to the delay engines and
the apodization units. For the delay engines it gives the exact transmit term
and the per-beam part of the update of h. With the transmit term in 2^-32
sample,

.. code-block:: text

   tx(j, b) = 2^13 T0 + 2^10 b dT0 + j T1          (fields as integers)
   tx16     = tx(j, b) modulo 2^49                  16 T_b(j), 28 fraction bits

and the update term in 2^-56,

.. code-block:: text

   V(j, b)   = 2^48 k^2 (2 (n0 + j) - 1) + 2^37 k S (X0 + b DX)
               - 2^28 T1 - 2 T1 tx(j, b) + T1^2
   beam_term = floor((V + 2^31) / 2^32) modulo 2^52    rounded to 2^-24

V is 2^56 (D_b(j) - B_b(j)) with n = n0 + j - 1 in D_b and T_b(j - 1) in B_b,
so the beam term of step j takes h from step j - 1 to step j. At step 0 the
same formula holds, and ``first`` tells the engine not to add it. Each
broadcast is rounded once from the exact value, so the rounding does not
accumulate along the line.

Both terms are stepped, never multiplied per step. From one step to the next
V grows by ``2^49 k^2 - 2 T1^2`` and tx by T1. From one beam to the next V
grows by ``2^37 k S DX - 2^11 T1 dT0`` and tx by ``2^10 dT0``. V is kept
modulo 2^84, which holds every bit that reaches the broadcast. In the slot
walk the low 32 bits of V, which only carry into the broadcast bits, are added
one cycle ahead of the high 52 bits, so no stage of the walk holds an add wider
than 52 bits.

The firing constants come from one shared multiplier (35 x 21 bits, two
stages) in the period of step 0: k^2, k slope, k S, k^2 (2 n0 - 1), n0 k slope,
n0 k S, k S X0, k S DX, and T1 times T0, dT0 and T1 in two 17-bit halves
each. One product is issued per cycle from time slot 0, and each lands in its
register three cycles later.

The unit works on a fixed schedule inside each period, counted in time slots:

===============================  ==============================================
When                             What
===============================  ==============================================
Slots 0 to 13 of step 0          products of the new lane context issued
Slot 7 of step 0                 aperture accumulator loaded for n0
Slot 0 of the next period        last product in place
Slot 6 after a step period       transmit and update terms copied
Slot 7 after a step period       centre, gain and slot tag copied
Slot 8 after a step period       step values advanced to the next step
Slot 11 of a step period         reciprocal started, one quotient bit per cycle
Slot 6 of the next period        reciprocal latched
===============================  ==============================================

Slot s of the step issued in period p leaves in time slot (s + 8) mod 16, so
slots 0 to 7 leave in period p + 1 and slots 8 to 15 in period p + 2. All
three outputs of one cycle describe the same slot. Broadcasts run in every
period once the timebase runs, with ``step`` low in idle periods, so the
engines and the initialization always see the slot sequence. As the slots walk
through the beams, the update term, the transmit term and the centre gain one
per-beam increment per slot and return to their beam-0 value at each new
channel.

==================  ====================================================
Port                Use
==================  ====================================================
``time_i``          ``running`` and ``slot`` pace the schedule
``step_i``          ``step``, ``first``, ``last``, ``index`` and ``ctx``
``lane_ctx_i``      geometry, transmit terms and aperture settings
``delay_bcast_o``   ``tx16`` and ``beam_term`` of the slot, with ``first``
                    set in the broadcasts of step 0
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

The unit tests ``delay_large``, ``delay_small`` and ``delay_proof`` connect
the beam geometry, the initialization unit and one engine per lane of each
build to a model of the timebase and the sequencer. Each firing runs at the
smallest legal W + L, with ``init_start`` as a pulse in various slots of period
T or as a level in the whole of period T + 2 or T + 3, and steps are paced by S
as the sequencer paces them.

The reference is the double-precision delay of the programmed image grid
(x0, dx, sin theta, dr and n0 as programmed) with the physical probe and
transmit. Every geometry is derived from physical values, namely a probe pitch
in millimetres (0.2 mm, 0.3 mm, and 0.3003 mm for the skin-line cases, which
is 7.3125 samples), a speed of sound (1540 m/s or 1480 m/s), the sample rate
of 37.5 MHz, receive steering and plane-wave angles, and a focal depth of
40 mm. The bench rounds them into the fields to the nearest value as software
would, and the reference keeps the physical pitch and the physical T0, dT0
and T1. Capture opens at a multiple of 64 samples before the transmit reaches
the start depth, so T0 is the programmed lag plus less than 64 samples. The
lag is negative in the plane-wave cases.

Every tap of every pair at every step is compared. The bench reads K back from
the tap's index and phase and checks it exactly against the programmed fields,
``Y <= 16 d < Y + 1`` through squares in 128-bit integers (Q = 2^52 d^2 and
Y 2^29 against sqrt(2^14 Q)), which is independent of the RTL. The error after
the 1/16 rounding is K / 16 against the reference. Because every K is exact,
the delay before that rounding is the exact delay of the programmed fields,
and its error is that delay, taken in double precision, against the
reference. The bench also checks every load against an integer model of the
rules in section Initialization, every broadcast's ``tx16`` and ``beam_term``
against the closed forms in section Beam geometry, and the centre and gain
against the definitions in section Apodization terms.

A test fails when any of the following happens:

- a delay is more than 1/16 sample from the reference, or fewer than 99 % of
  the delays are within 1/32;
- any K differs from floor(16 tau + 1/2) of the programmed fields;
- a tap is valid in a cycle other than ``DELAY_LATENCY`` after its slot tag;
- a load falls outside the initialization window, beside the wrong broadcast
  slot, or after a broadcast of its slot in a step period, or a firing does not
  load every pair exactly once before step 0;
- a step-0 period arrives while the initialization is busy;
- a load, broadcast or apodization term differs from its model.

=====================================  ====================================================
Geometry                               Purpose
=====================================  ====================================================
Focused, n0 = 0, 40 and 3000           start depths, pitch 0.2 mm, c = 1480 m/s
Focused, n0 + N = 16384, dr = 511/256  deepest legal line at the largest range step,
                                       T1 = 0.94 dr
Steered +-20 and +-45 degrees          receive steering, dr from 1/256 to 1
Plane waves 0, +-30 and +-45 degrees   matched dr and S, negative transmit lag,
                                       steered receive under the -30 and -45 degree waves
Plane wave +30 degrees, long           the longest line of the build
T1 = +1.875 and -1.875, dr = 1.875     T1 at the ends of its range inside the search bound
Beams on elements, n0 = 0              skin line under a plane wave without lag, so
                                       d = 0, K = 0, Y = -1/2 and h = -1/4 at step 0
Beams 3 LSB beside elements            d close to 0 at step 0
Beams 2 LSB beside, 45 deg, dr 1/256   the search near Y = 0 for many steps
Reset during initialization            reset in the middle of the loads, then a clean line
Reset after 60 steps of a line         then a clean line
Paced, S = 0.3                         idle periods between steps
Three random lines (fixed seed)        origin, spacing, angles, dr, n0, S, lag, focus
=====================================  ====================================================

Most lines have 400 steps (100 to 200 for the reset, paced and random cases).
The long plane-wave line has 2,000 steps in the large build and 32,767 steps,
the longest line of the error budget, in the small and proof builds. That line
runs past the descriptor limit n0 + N <= 16,384, which the bench does not
apply, so that the error budget is checked over its full length.

Run with ``make unit UNIT=delay_large BUILD=<folder>``, and likewise for
``delay_small`` and ``delay_proof``. The figures below are from those targets.
The run time is the CPU time of the simulation after the compile.

=====  ==========  ==================  =================  ===========  =================  ========
Build  Taps        Largest error       Largest error      Within 1/32  Differ from the    Run time
                   before rounding     after rounding                  rounded reference
=====  ==========  ==================  =================  ===========  =================  ========
Large  10,146,752  1.5 x 10^-6 sample  0.03125 sample     99.9995 %    0.0005 %           52 s
Small  10,413,040  1.1 x 10^-6 sample  0.03125 sample     99.9997 %    0.0003 %           52 s
Proof  325,408     1.0 x 10^-6 sample  0.03125 sample     99.9997 %    0.0003 %           4 s
=====  ==========  ==================  =================  ===========  =================  ========

Every K equals floor(16 tau + 1/2) of the programmed fields in all three runs,
and every load and broadcast matches its model (26,112, 6,528 and 204 loads,
158,544, 650,816 and 162,704 broadcasts). The largest error before rounding
stays below 2^-19 sample, well inside the budget of 2^-17, so the taps that
differ from the rounded reference are those whose reference lies within about
10^-6 sample of a rounding midpoint.

Defining ``DELAY_BENCH_NO_ENGINE`` builds the bench without the engines. It
then checks the loads and broadcasts alone and fails for want of taps.
