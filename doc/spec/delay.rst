Delay generator specification
=============================

The delay generator gives every channel-beam pair its read position in the
channel ring for each output step. It has three parts. ``ubf_beam_geometry``
broadcasts, slot by slot, the terms that depend on the beam and the step.
``ubf_delay_init`` computes the state of every pair at the start depth of a
firing with one shared square-root pipeline. One ``ubf_delay_engine`` per lane
then tracks the receive distance of its sixteen pairs with additions only, adds
the transmit term and rounds the delay once to 1/16 sample.

The delay of channel e and beam b at step j is defined in the Interface
specification, section Timing of a firing. This document gives the number
system that computes it, the timing of the three units, and the exact
apodization terms that the beam geometry broadcasts to the lanes.

Number system
-------------

All distances are in sample units (c / fs). We write the programmed values as
the integers the registers hold:

=============================  ================  ==============================
Quantity                       Format            Integer used below
=============================  ================  ==============================
Beam origin x0, spacing dx     signed Q11.8      X0, DX (x = X / 256)
Element pitch                  unsigned Q4.8     P
Receive steering sin(theta)    signed Q1.12      S (sin = S / 4096)
Range step dr                  unsigned Q1.8     k (dr = k / 256)
Start depth n0                 14-bit integer    n0
T0, dT0, T1                    Q16.16, Q8.16,    T0, dT0, T1 (T = value / 2^16)
                               Q4.16
=============================  ================  ==============================

With R = n k (so r = R / 256) and A = 256 a, the element to beam offset of
channel e is ``A = (e - C/2) P - (X0 + b DX)``, which is exact. The squared
receive distance scaled by 2^28 is then an integer:

.. code-block:: text

   Q(n) = 2^28 d^2 = 2^12 R^2 - 2 R A S + 2^12 A^2

The 12 fraction bits of S force the factor 2^28, so we track the distance with
F = 14 fraction bits, D = round(2^14 d). Because Q is exact, D is the exactly
rounded distance, and no error accumulates over a line.

From one depth index to the next, Q changes by

.. code-block:: text

   Q(n+1) - Q(n) = [2^12 k^2 (2n + 1) + 2 k S (X0 + b DX)]  +  [-2 k S (e - C/2) P]
                     per-beam term, broadcast per slot         per-channel term, held in the lane

The per-beam term itself grows by the constant 2^13 k^2 per step, so the beam
geometry steps it with one addition per step and one per beam.

Widths
~~~~~~

Every legal descriptor keeps ``|x_b| < 16384`` and ``|x_e| <= 1024``, so
``|a| < 2^15``, and with ``r < 2^14`` the distance stays below 2^16 samples.
The widths below follow from these bounds. Intermediate sums are taken modulo
their width, which is exact whenever the final value fits.

====================================  =======  ========================================
Quantity                              Bits     Bound
====================================  =======  ========================================
D                                     30       d < 2^16 samples
Q                                     60       unsigned
Per-channel term                      44       ``|2 k S A_e| < 2^39``
Per-beam term, difference of Q        48       ``|dQ| < 2^28 (2d + 1) dr < 2^46``
Midpoint term at the ring boundary    33       ``|g| < 2^32``
Midpoint term in the search           33 + i   ``|g| < 2^(i+32)`` after the move of 2^i
Transmit term                         36       signed Q20.16, ``|T| < 2^18``
====================================  =======  ========================================

Error budget
~~~~~~~~~~~~

The reference is the double-precision value of the formula on the programmed
parameters, so the programming resolution of each parameter is not an error of
the generator. The only quantizations inside it are these:

==================================  ==========================  ==============
Step                                Rule                        Error (sample)
==================================  ==========================  ==============
Receive distance D                  nearest, exact from Q       <= 2^-15
Transmit term                       exact sum of the inputs     0
Delay before the final rounding     D + T                       <= 2^-15
Final rounding to 1/16              nearest, half up            <= 1/32
==================================  ==========================  ==============

Every delay is therefore within 1/32 + 2^-15 sample. A delay can exceed 1/32
only when its exact value lies within 2^-15 of a rounding midpoint, which
happens for at most about 0.1 % of delays.

Delay engine
------------

A pair's state between updates is a candidate distance x and its midpoint term
``g(x) = Q - x^2 + x - 1``. We use the predicate ``P(x) = (x <= 0) or
(g(x) >= 0)``, which holds exactly for ``x <= round(sqrt(Q))``, so D is the
largest x with P(x). Note that the x <= 0 part matters: for Q = 0 the midpoint
test alone fails at x = 0, and a search near an element can step below zero.

The sixteen pair states circulate through a ring of exactly sixteen registers,
one register per cycle, so a pair comes back to the same stage once per sample
period. Every stage holds at most one carry-save layer and one carry-propagate
add.

==========  =================================================================
Stage       Operation
==========  =================================================================
0           If P fails for the stored candidate, D = x - 1 and g gains
            2x - 2 plus the difference, otherwise D = x and g gains the
            difference alone. D leaves here for the tap position.
1 to 15     Move of 2^i for i = 14 down to 0, starting from x = D. If P(x)
            holds, x grows by 2^i and g loses ``2^i (2x + 2^i - 1)``,
            otherwise x shrinks by 2^i and g gains ``2^i (2x - 2^i - 1)``.
            Stage 15 also forms the final x, x - 1, and the difference of the
            next step with and without 2 (x - 1), so that stage 0 only
            selects before its add.
==========  =================================================================

The moves are non-restoring, so after the last one D is x or x - 1, and stage
0 of the next pass decides which. The moves reach 2^15 - 1 either way, which
covers the largest change of D in one step (2^14 + 1 at dr = 1.0).

A move of 2^j changes g by a multiple of 2^j, so before the move of 2^i the
low i + 1 bits of g are still those left by stage 0. The search therefore
carries ``K = g >> (i + 1)`` in 33 bits, together with those low bits. A move
computes ``K' = 2K + M + g[i]``, where M is the change of g divided by 2^i
(``-(2x + 2^i - 1)`` up, ``2x - 2^i - 1`` down) and the low bit g[i] enters
as the carry in. The sign of K is the sign of g, and after the move of 1 the
value K is g itself. Every search add is therefore 33 bits wide, whatever the
move.

We never form x itself inside the search. Before the move of 2^i the offset
``x - D`` is ``2B - 2^15 + 2^(i+1)``, where B is the sum of the upward moves so
far, one bit per move. Twice the offset is therefore B with the top bit
inverted (for an upward move, the other bits inverted) followed by a constant,
so the offset and the constants of a move make up a single operand without an
adder. The other operand of M is 2D, inverted for an upward move. Whether
x <= 0 matters only when D < 2^16, and it is decided one stage ahead by
comparing the low 16 bits of D with 2^15 minus the reach of the moves, which is
again plain wiring. In a period without a step the difference is zero, so the
search finds the same D and the state is unchanged.

For example, with D = 8192 (half a sample) and a new distance of 0.75 sample
(D' = 12288), stage 1 finds P(8192) true and moves to 24576, stage 2 finds it
false and moves to 16384, and stage 3 moves to 12288. Stage 4 finds P true
and moves up to 14336, every later move goes down, and the last one leaves
x = 12289 with P false. Stage 0 of the next pass then takes D = 12288.

The tap position adds ``4 D`` (D in 2^-16 sample), the transmit term,
``2^11`` for the rounding and ``capture_index * 2^16`` in one 32-bit sum, so
that bits 31:12 hold ``capture_index * 16 + t16`` with ``t16 = round(16 tau)``.
Then ``tap.index = capture_index + floor(t16 / 16)`` modulo 2^16 and
``tap.phase = t16 mod 16``. A negative delay wraps the index like any other.

==================  ====================================================
Port                Use
==================  ====================================================
``lane_index_i``    selects the loads addressed to this lane
``lane_ctx_i``      only ``capture_index`` is used
``delay_bcast_i``   slot, step flag, per-beam term and transmit term
``delay_load_i``    start-depth state and per-channel term of a pair
``tap_o``           read position of the slot broadcast 4 cycles earlier
==================  ====================================================

``ubf_delay_pkg::DELAY_LATENCY`` is 4: the tap of the slot broadcast in cycle
t leaves in cycle t + 4. ``tap_o.valid`` is high only for active slots of step
periods. A load for slot s must arrive in the cycle that broadcasts slot s,
and an assertion checks this. The load replaces the pair's state at the ring
boundary one cycle later, and its per-channel term is written into the
register of the slot's channel.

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

``delay_bcast_t``:

===============  ====  ======================================================
Field            Bits  Meaning
===============  ====  ======================================================
valid            1     the timebase runs and a slot is described
step             1     the slot belongs to a step period
active           1     the slot serves a pair (slot < pairs per lane)
slot             4     slot number
beam_term        48    per-beam part of the difference of Q
tx_term          36    ``T0 + b dT0 + j T1``, signed Q20.16
===============  ====  ======================================================

``delay_load_t``:

===============  ====  ======================================================
Field            Bits  Meaning
===============  ====  ======================================================
valid            1     a pair is loaded
lane             7     destination lane
slot             4     destination slot
distance         30    D at the start depth
term             33    ``g = Q - D^2 + D - 1``
channel_term     44    per-channel part of the difference of Q
===============  ====  ======================================================

Timing and area
---------------

Every stage holds at most one carry-save layer and one carry-propagate add.
The search adds are 33 bits wide. The widest adds are 47 bits: the difference
in stage 0, the difference plus ``2 (x - 1)`` in stage 15, and the sum of the
per-channel and per-beam terms ahead of the ring. The tap position is a
four-operand 32-bit sum. The beam
geometry and the initialization unit split every multiply into 12-bit slices
over two stages, and the 62-bit sum of Q takes two cycles in 31-bit halves.

We synthesized each unit alone with Yosys and ABC on the slow ASAP7 corner
(RVT, SS), sized the netlist with OpenROAD ``repair_timing`` at 1,667 ps
without placement or wire parasitics, and counted cells after mapping. These
figures are estimates, not results of ``make synth``.

=====================  ============  ===========  ========================
Unit                   Cells         Flip-flops   Worst setup slack (ps)
=====================  ============  ===========  ========================
``ubf_delay_engine``   8,330         1,700        +3
``ubf_delay_init``     22,505        3,452        +22
``ubf_beam_geometry``  16,106        1,484        +15
=====================  ============  ===========  ========================

The 64 engines of the large build come to about 533 k cells against a budget
of 220 k. Most of it is inherent to the ring: sixteen states of about 100 bits
each, and fifteen 33-bit carry-propagate adds with their carry-save layers per
lane. The engine meets 1,667 ps with 3 ps to spare in this estimate, so the
full flow with wires may well show violations on the 47-bit adds. It has not
been run.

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
