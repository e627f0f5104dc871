Sequencer specification
=======================

The sequencer turns triggers into firings. It owns the descriptor table, decides
for every trigger whether it starts a firing, reserves a line context for the
firing, captures everything the firing will use, and then paces the firing's
output steps period by period. Every other unit takes its timing from
``step_o`` and its settings from the contexts, so the sequencer is the only
place where a firing's timeline is made. A capture firing (descriptor bit
``capture``) goes through the same acceptance but has no steps. The sequencer
starts the capture reader instead and holds the trigger path until the reader
is done (section Capture firing). A Doppler member (descriptor bit ``doppler``)
is a beamforming firing with checks of its own, one of them against the
settings that its acceptance will hand it (section Doppler members).

Sample periods and slots come from the timebase (Interface specification,
Sample timing). Below, t is the cycle in which ``trigger_i`` is high, T is the
sample period of that cycle, and "the slot-15 edge" of a period is the clock
edge at the end of its slot-15 cycle, where the next period begins.

Trigger pipeline
----------------

Every trigger passes through the same four-stage pipeline, whatever its
outcome, because every trigger's descriptor has to be read for frame counting.

=========  ================================================================
Cycle      Action
=========  ================================================================
t          ``trigger_i`` and ``trigger_index_i`` sampled, T noted
t + 1      Descriptor read from the table (the port is the fetch's)
t + 2      Descriptor on the RAM output
t + 3      Descriptor registered and checked, T + W computed
t + 4      Outcome decided, line context reserved, frame number advanced,
           ``doppler_check_o`` for a Doppler member
t + 5      ``accept_o`` with ``accept_hold_o``, or one event pulse in
           ``events_o``, the commit bit of the line context taken
t + 6      Shadow settings presented by the register file and captured
t + 7      ``init_ctx_o`` and ``line_ctx_o[ctx]`` complete, ``capture_start_o``
           of a capture firing, first word of the window stream named in
           ``window_read_o`` for a beamforming firing
=========  ================================================================

Triggers can follow each other in consecutive cycles, and each one is decided
in order. Every cycle in which ``trigger_i`` is high counts as one trigger.
Only the low log2(descriptors) bits of the index select the descriptor (all ten
in the shipped builds), while the full index is the firing index in the line
context and in LAST_FIRING.

Outcome
~~~~~~~

The first rule that applies decides.

====  ====================================================================  ===================  ============================
Rule  Condition                                                             Outcome              Event (cycle t + 5)
====  ====================================================================  ===================  ============================
1     ENABLE clear, or timebase not running, in cycle t                     Ignored              ``trigger_disabled``
2     A firing is busy in cycle t, an earlier trigger came in period T,     Ignored              ``trigger_overrun``
      or an earlier trigger is accepted in cycles t to t + 3
3     The descriptor fails a check below                                    Skipped              ``descriptor_error``
4     No line context is free in cycle t + 4 (section Firing contexts)      Skipped              ``context_full``
5     Otherwise                                                             Accepted             ``accept_o``
====  ====================================================================  ===================  ============================

A firing is busy from cycle t + 5 of its own trigger until the slot-15 edge
that ends the period of its step N - 1 (``busy_o``). So a trigger in the
period of the last step is an overrun, and a trigger in the next period can be
accepted. A capture firing is busy until the reader has finished instead
(section Capture firing). Rule 2 also makes a second trigger in a period an
overrun, even when the first was ignored.

``busy_o`` is STATE.FIRING and marks the firing's hold on the trigger path,
not on the datapath. When it falls, the last step has only just been taken by
the beam geometry, and its samples still have the lanes, the channel sum and
the IQ demodulator ahead of them. The top level therefore keeps STATE.IDLE
clear with a flag per line context, set on the edge where ``busy_o`` falls
(slot 15 of the last step's period, ``step_o.step`` and ``step_o.last``) and
cleared when the line's last sample of the last beam reaches the output
writer, whose own busy takes over from the next cycle. A context is not
reused before the writer releases it, so one flag per context is enough.

Descriptor checks
~~~~~~~~~~~~~~~~~

A beamforming descriptor (``capture`` clear) is rejected by the checks below.

==============================  =====================================================
Field                           Rejected when
==============================  =====================================================
``sample_count`` N              N = 0
``start_depth`` n0              n0 + N > 16384
``capture_delay`` W,            W + L < ``ubf_delay_pkg::init_periods(Cfg)``, with
``output_lag`` L                W + L computed on 17 bits
``step_rate`` S                 S = 0 or S > 0x8000 (1.0 in unsigned Q1.15)
``range_step`` dr               dr = 0 or dr > 192 (3/4 in unsigned Q1.8), that is
                                ``ubf_delay_pkg::range_step_ok(range_step)`` is false
``sin_theta``                   abs(sin_theta) > 4088 (0.998 in signed Q1.12), that
                                is ``ubf_delay_pkg::sin_theta_ok(sin_theta)`` is false
==============================  =====================================================

The range-step bound keeps one step of the delay engine within the reach of
its search (Delay generator specification, section Search reach). T1 is not
checked, because the search is centred on the transmit move. The steering
bound keeps the line far enough from endfire for the error budget of the
Delay generator specification, and it keeps the squared distance of every
pair positive. The Interface specification (section Timing of a firing)
gives the derivation. No other field is checked. W + L can be as large as
131,070 periods, which is longer than the 16-bit period counter, so the
sequencer counts periods down instead of comparing period numbers.

A capture descriptor (``capture`` set) is rejected only when N = 0,
``accumulate`` is set or W is above 65,519 (the capture reader's bound). It
has no geometry, lag or pacing, so none of the other checks apply, and any W
from 0 to 65,519 and any N from 1 to 32,767 is accepted. The choice between the two sets of checks is made at t + 3 from the
fetched ``capture`` bit. A Doppler member takes the beamforming checks and
those of section Doppler members.

Doppler members
~~~~~~~~~~~~~~~

A Doppler member is rejected with DESCRIPTOR_ERROR, counted like any other
descriptor error, when its descriptor has ``accumulate`` or ``capture`` set
too, or when the settings that it would take at its acceptance do not suit a
member. The descriptor bits are checked at t + 3 with the other fields (a
capture descriptor with ``doppler`` set fails the capture checks). The
settings are checked at t + 4, in the decision. The set that the firing
would take is the one that the register file will hand it:

=================================  ===============  ================
SHADOW_COMMIT pending in t + 4     ``hold_commit``  Set checked
=================================  ===============  ================
No                                 either           shadow
Yes                                clear            live
Yes                                set              shadow
=================================  ===============  ================

The sequencer reads no setting for this. ``commit_state_i`` carries three
bits from the register file: the pending flag and, for the live and the
shadow set each, whether it has RF_MODE clear, DECIMATION 2 or 3 (decimation
4 or 8) and DOPPLER_TAPS 2 to 4 (Register specification, Shadow set).

The check reads ``commit_state_i`` in cycle t + 4, and the register file
copies the live set at the end of t + 5. So that the set that was checked is
the set that is copied, ``doppler_check_o`` is high in t + 4 for every
trigger whose descriptor has ``doppler`` set, whatever its outcome, and the
register file takes no access in that cycle. A live write or SHADOW_COMMIT
taken in cycle t + 3 or earlier is seen by the check and copied, and one
taken in t + 5 or later is neither checked nor copied for this firing. No
acceptance of another firing falls into t + 4 either, because an earlier
trigger accepted in cycles t to t + 3 makes this one an overrun (rule 2). A
rejected member gets no ``accept_o``, so a pending SHADOW_COMMIT stays
pending.

For example, with a SHADOW_COMMIT pending, a live set with DOPPLER_TAPS = 5
and a shadow set with DOPPLER_TAPS = 3, a member with ``hold_commit`` set is
accepted with the shadow set and leaves the commit pending, while the same
member without ``hold_commit`` is rejected.

Commit bit
~~~~~~~~~~

``accept_hold_o`` is high with ``accept_o`` when the accepted firing has
``hold_commit`` set, for every kind of firing, and the register file then
leaves the shadow set and a pending SHADOW_COMMIT as they are. In the cycle
of ``accept_o`` the sequencer writes the line context's ``commit`` bit as
``commit_state_i.pending`` of that cycle and not ``hold_commit``. That
pending flag is the one on which the register file copies at the end of the
same cycle, so ``commit`` is 1 exactly when the acceptance applied a
SHADOW_COMMIT, also for a plain firing whose commit was written as late as
t + 4. The compounding engine starts a new run on it.

Frame number
~~~~~~~~~~~~

The frame number (``frame_o``, STATE.FRAME) advances at the end of cycle t + 4
of every trigger whose descriptor has ``frame_end`` set, whatever the outcome.
An accepted firing gets the frame number from before its own advance, so the
last firing of a frame still carries that frame's number.

The frame number is 16 bits wide and wraps, so the sequencer also counts the
advances since the last accepted firing. The count restarts at each
acceptance with that firing's own advance (one if its descriptor has
``frame_end`` set, else zero), and stops at 65,536. An accepted firing whose
count has reached 65,536 gets ``frame_gap`` set in its line context. Its frame
number may then equal that of the previous accepted firing even though the
two belong to different frames, and the compounding engine starts a new run
on it (Output path specification, section Runs and the scrub). For example,
with ``frame_end`` on every descriptor, an accepted firing makes the first
advance itself, and 65,535 triggers ignored after it while ENABLE is clear
bring the frame number back to that firing's own. So 65,535 of them set
``frame_gap`` on the next accepted firing, while 65,534 leave it clear. Two
accepted firings of one frame have no advance between them, so only the first
accepted firing of a frame can have ``frame_gap`` set. The count is reset by ``rst_n``
together with the frame number.

Timing of an accepted firing
----------------------------

===========================================================  ==================================================
Event                                                        When
===========================================================  ==================================================
``accept_o``, ``busy_o`` rises                               cycle t + 5 (period T or T + 1)
``step_o.init_start`` high, with ``step_o.ctx`` = new ctx    the sixteen cycles of period T + 2
Capture opens: m = 0 is the frame of period T + W            ``capture_index = (T + W) mod 2^16``
Pacing starts                                                period T + W + L
Step j (``step_o.step``, ``index`` = j)                      the period in which the accumulator carries for
                                                             the (j + 1)th time
``geometry_ctx_o`` and ``lane_ctx_o`` take the new firing    the slot-15 edge that begins the period of step 0
``busy_o`` falls                                             the slot-15 edge that ends the period of step N - 1
Next trigger can be accepted                                 the period after step N - 1
===========================================================  ==================================================

The pacing accumulator has fifteen fraction bits and starts at zero. From
period T + W + L on, it adds S once per period, and a period whose addition
carries past 1.0 has a step. With S = 1.0 step j is in period T + W + L + j.
With S = 0.75 the sums are 0.75, 1.5, 1.25, 1.0, 0.75 and so on, so the first
period has no step, the next three have one each, and the pattern repeats with
three steps in every four periods.

``step_o`` is a register that changes only on slot-15 edges, so it is constant
for the sixteen cycles of the period it describes.

=================  ====================================================================
Field              Value during a period
=================  ====================================================================
``init_start``     1 for period T + 2 of an accepted firing
``step``           1 if the period has a step
``first``          1 with step 0
``last``           1 with step N - 1
``index``          j of the step, kept from the last step in a period without one
``ctx``            line context of the firing
=================  ====================================================================

Capture firing
--------------

A capture firing is decided like any other, by the rules of section Outcome
with its own descriptor checks, and an accepted one takes a line context and
its shadow settings at the usual cycles. It then starts the capture reader
instead of the delay initialization and holds ``busy_o`` while the reader
works, so the triggers that arrive meanwhile are overruns. Take c as the first
cycle in which ``capture_busy_i`` is low again after it has risen.

=========  ================================================================
Cycle      Action
=========  ================================================================
t + 3      Only N = 0, ``accumulate`` and W > 65,519 checked,
           m0 = (T + W) mod 2^16
t + 4      Line context reserved with ``capture`` = 1 and
           ``capture_position`` = m0 mod 8, frame number advanced on
           ``frame_end``
t + 5      ``accept_o``, ``busy_o`` rises
t + 6      Shadow settings captured into the line context and the lane context
t + 7      ``capture_start_o.valid`` for this one cycle
t + 8      ``capture_busy_i`` rises (reader)
c          ``capture_busy_i`` low, a trigger in this cycle is still an overrun
c + 1      ``busy_o`` low, a trigger in this cycle can be accepted
=========  ================================================================

The start pulse carries:

=================  ====================================================================
Field              Value
=================  ====================================================================
``ctx``            line context of the firing
``capture_index``  m0, the global index of the frame of period T + W, as in the
                   lane context of a beamforming firing
``sample_count``   N of the descriptor
``dead_mask``      DEAD_MASK of the firing's shadow set, bits at or above C cleared
=================  ====================================================================

A capture starts no initialization countdown and leaves the pacing idle, so
``step_o`` keeps its previous values with ``init_start`` and ``step`` low,
and ``geometry_ctx_o`` and ``lane_ctx_o`` keep the context of the previous
beamforming firing. The window table is not streamed to the lanes either, so
their spare copy keeps what it held. The firing being started is written
with the capture's descriptor fields and settings as for any firing, but
``init_ctx_o`` has no user until the next beamforming firing overwrites it.
Its ``capture_index`` and dead mask feed the start pulse.

The hold ends only when ``capture_busy_i`` has been seen high and then low.
The reader raises it in t + 8 (an assertion checks this), so a capture with
a reader that never starts would keep ``busy_o`` high until ``rst_n``. The
reader keeps it high through a drain after a stall, and every trigger up to
cycle c is counted as TRIGGER_OVERRUN. ``rst_n`` ends a capture like any
firing. The capture's line context is released by ``ctx_release_i`` after its
header's B response, as for a beamformed line, so it can still be in use when
the next firing is accepted.

Firing contexts
---------------

The sequencer holds two lane contexts, one for the firing being started and
one for the firing that steps. The first takes the descriptor geometry (beam
origin and spacing, sin theta, T0, dT0, T1, range step, start depth) and
``capture_index`` at the end of cycle t + 4, and the shadow lane settings
(element pitch, aperture slope and minimum, dead mask) and the window bank
at the end of t + 6. It stays until the next acceptance. T0 and T1 are
joined from their two descriptor words with ``ubf_pkg::desc_tx_offset`` and
``ubf_pkg::desc_tx_slope``. At step 0 the whole context is copied into the
second, which holds through the firing and the periods after it.

Each unit gets only the fields it reads, in a struct of its own:

===================  =======================  ==========================  ============================================================================
Port                 Type                     Reader                      Fields
===================  =======================  ==========================  ============================================================================
``init_ctx_o``       ``ubf_init_ctx_t``       delay initialization        geometry of the firing being started, ``element_pitch``
``geometry_ctx_o``   ``ubf_geometry_ctx_t``   beam geometry               geometry of the firing that steps, ``aperture_slope``, ``aperture_min``
``lane_ctx_o``       ``ubf_lane_firing_t``    lanes, through the fan-out  ``capture_index``, ``tx_slope`` and ``window_bank`` of the firing that steps
``window_read_o``    ``ubf_window_read_t``    register block              word and bank of the window stream
``capture_start_o``  ``ubf_capture_start_t``  capture reader              section Capture firing
===================  =======================  ==========================  ============================================================================

At the top level the window stream joins ``lane_ctx_o`` as
``window_load`` to make the lanes' ``ubf_lane_ctx_t``.

The window table and the dead mask reach the lanes by a stream of 16 words
(Lane specification). It goes to the bank that the running firing does not
use, which the firing's ``window_bank`` records, so its step 0 switches the
lanes over together with the rest of the context. The sequencer does not
keep a copy of the table. From cycle t + 7 it names one word per cycle in
``window_read_o``, and the register block sends that word of its shadow set
(Register specification, Window stream). The shadow set changes only on an
acceptance, and the next trigger is accepted only after the last step of
this firing, long after the sixteenth word, so the stream carries exactly
the table that the firing captured. An assertion checks that no trigger is
accepted during a stream. A capture firing names no words.

There are four line contexts. An accepted firing takes the lowest free one.
``line_ctx_o[ctx]`` holds the firing index, frame number, ``frame_gap``, angle
(the ensemble index of a Doppler member), accumulate and frame-end flags,
line slot, n0, N, the ``capture`` flag, the ``capture_position`` (0 for a
beamforming firing), the ``doppler`` flag, the ``commit`` bit (section Commit
bit) and the shadow line settings, the Doppler settings among them.
Every field is read by the IQ demodulator, the output writer or the
compounding engine, but not every field by each of them. The low four bits
of OUTPUT_BASE and OUTPUT_STRIDE are always zero and not read.
It is written at the end of t + 4, t + 5 (``commit``) and t + 6 and holds until the firing is
accepted into that context again. ``ctx_release_i`` frees ``ctx_release_index_i`` at the end of
its cycle, so a release in cycle t + 3 is seen by the decision in cycle t + 4
and a release in cycle t + 4 is not. At the top level ``ctx_release_i`` is
high two cycles after the header's B handshake on AXI, that of the filtered
header for a Doppler member with a filtered block (Output path
specification, step 5 of a line), which gives the rule at the device port in
the Interface specification, section Where requests meet.

Descriptor table
----------------

The table holds D descriptors of 256 bits in one single-port RAM. The port
serves two users, the trigger fetch and one APB word access at a time from
the register file (``desc_req_i``, ``desc_rsp_o``, Register specification,
Descriptor words).

A fetch is made in cycle t + 1 and always has the port. An APB read takes the
port in a cycle without a fetch, and ``desc_rsp_o.ready`` comes in the next
cycle with the word. Because the RAM has no write mask, an APB word write
reads the whole entry in a cycle without a fetch, decides the write in the
next cycle, and writes the entry with the word replaced in the cycle after
that, giving ready there. The write goes ahead only if no fetch has the port
in the deciding cycle and no trigger comes in it (its fetch would need the
port in the write cycle). Otherwise the write is given up and starts again
with a new read. So a fetch never sees a word in part, and no word write
disturbs the other words of its entry.

In the write cycle the RAM's inputs come only from the write strobe, which is
decided in the cycle before and reset synchronously, from the entry read
before, and from the request's word and data, which the register file does not
reset. An ``rst_n`` that falls at the write edge therefore changes none of
them, and the word is written whole or not at all.

The order between software and a trigger is therefore exact. A word write
whose ready is in cycle t or earlier is seen by the trigger of cycle t. A word
write whose ready is later is not seen by it. A descriptor rewritten word by
word while it is fetched can thus be old in some words and new in others.
Software must not rewrite a descriptor that can be triggered, and should use
another descriptor index for a new geometry. Triggers in consecutive cycles
hold APB accesses off, which is harmless at the trigger rates of an imaging
sequence.

Ports
-----

=======================  ===  =======================  ========================================
Port                     Dir  Type                     Description
=======================  ===  =======================  ========================================
``clk``, ``rst_n``       in   1                        Core clock and reset
``time_i``               in   ``ubf_time_t``           Timebase (running, slot, period)
``trigger_i``            in   1                        Trigger
``trigger_index_i``      in   10                       Descriptor and firing index
``enable_i``             in   1                        CTRL.ENABLE
``desc_req_i``           in   ``ubf_desc_req_t``       Descriptor word access
``desc_rsp_o``           out  ``ubf_desc_rsp_t``       Its answer
``accept_o``             out  1                        Trigger accepted, cycle t + 5
``accept_hold_o``        out  1                        The accepted firing holds the commit, with ``accept_o``
``doppler_check_o``      out  1                        A Doppler member is decided, cycle t + 4
``commit_state_i``       in   ``ubf_commit_state_t``   SHADOW_COMMIT pending, live and shadow set suit Doppler
``lane_settings_i``      in   ``ubf_lane_shadow_t``    Shadow lane settings without the window table
``line_settings_i``      in   ``ubf_line_settings_t``  Shadow line settings
``step_o``               out  ``ubf_step_t``           Step of the current period
``init_ctx_o``           out  ``ubf_init_ctx_t``       Firing being started, for the delay initialization
``geometry_ctx_o``       out  ``ubf_geometry_ctx_t``   Firing being stepped, for the beam geometry
``lane_ctx_o``           out  ``ubf_lane_firing_t``    Firing being stepped, for the lanes
``window_read_o``        out  ``ubf_window_read_t``    Word of the window stream, from cycle t + 7
``line_ctx_o``           out  4 x ``ubf_line_ctx_t``   Line contexts
``ctx_release_i``        in   1                        Release a line context
``ctx_release_index_i``  in   2                        Context to release
``events_o``             out  ``ubf_events_t``         Trigger event pulses, cycle t + 5
``busy_o``               out  1                        A firing is busy
``frame_o``              out  16                       Frame number
``last_firing_o``        out  10                       Index of the last accepted firing
``capture_start_o``      out  ``ubf_capture_start_t``  Start of a capture firing, cycle t + 7
``capture_busy_i``       in   1                        Capture reader busy
=======================  ===  =======================  ========================================

Assertions in the RTL check that ``step_o`` moves only on slot-15 edges, that
acceptance happens only when no firing is busy and takes a free context, that
only reserved contexts are released, that the count of frame advances never
passes 65,536, that no trigger is accepted during a window stream, that
the lane context of the firing that steps is constant once it has stepped,
that ``accept_hold_o`` comes only with ``accept_o`` and that no Doppler member
is accepted with ``accumulate`` or ``capture``.
The top level checks that the delay initialization is done at step 0. For a capture they check that
``capture_busy_i`` rises in the cycle after the start pulse and is high only
during a capture firing, and that a capture firing has no ``init_start``, no
step, no window stream and a constant lane context.

Verification
------------

``tb_sequencer`` runs the small build against a timebase model whose period
counter wraps early in the test. The expected step periods come from a pacing
model in the testbench. It passes:

.. code-block:: text

   make unit UNIT=sequencer BUILD=build/control

It covers:

* a trigger before the timebase runs and a trigger while disabled,
* an accepted firing from each of the sixteen trigger slots, with six step
  rates between 0.3 and 1.0, checking ``accept_o`` at t + 5, ``init_start``
  in exactly period T + 2, ``capture_index``, every step's period, index,
  first and last flags and context, ``busy_o`` through the last step period
  and low after it, ``geometry_ctx_o`` and ``lane_ctx_o`` against the
  firing, and the captured descriptor fields and settings,
* the window stream of every beamforming firing through a
  ``ubf_window_stream`` fed from a shadow-set model, its 16 words in order
  in consecutive cycles from the third cycle after ``accept_o``, one weight
  against the rounding of its register value, and no stream without an
  acceptance, also in the cycles after each ``rst_n``,
* overruns while a firing is busy, in the period of its last step, by a
  second trigger in a period after an ignored first one, by triggers in four
  consecutive cycles across a period edge, and by a trigger in the decision
  cycle of an accepted one, and acceptance in the first period after the last
  step,
* each rejected field at its limit, and the legal neighbour accepted,
* the largest W + L (131,070 periods, two wraps of the period counter),
* four contexts taken, CONTEXT_FULL, and the lowest released one reused,
* frame counting over accepted, disabled and rejected triggers,
* ``frame_gap`` after 65,535 (clear), 65,536 and 65,537 (set) disabled
  triggers with ``frame_end``, clear after one advance following an accepted
  firing (the count restarts) and with no advance, set after 131,072 (the
  count holds at 65,536 and does not wrap), set when the previous accepted
  firing's own ``frame_end`` makes up the 65,536th advance, and set when a
  rejected trigger does,
* an APB word write racing a trigger at nine cycle offsets, with the seen
  or not seen outcome checked against the cycle of the write's ready and the
  other words checked intact,
* ``rst_n`` falling at the edges around 400 full-word writes, most with a
  trigger whose fetch comes from one cycle before the request to three after
  it. Each input bit of the table's RAM at that edge takes its value from one
  of seven samples, taken as is and with random subsets of ``state_q``,
  ``trigger0_q`` and the request's valid and write bits cleared, as a fall
  inside the setup and hold window can leave it. The entry must then hold its
  old word or the whole new one, and the rest of the table must be unchanged.
  The request's word and data hold through the reset, as the register file
  keeps them,
* capture firings against a reader model that raises ``capture_busy_i`` in
  the cycle after the start pulse: accepted with every beamforming check
  failing (W + L = 0, n0 + N above 16,384, S = 0, dr = 0, sin_theta = 8191)
  at W = 0, 5, 13 and 65,535 from four slots, checking ``accept_o`` at t + 5,
  the start pulse in exactly t + 7 with its context, m0, N and dead mask
  (bits at or above C set in the shadow mask and cleared in the pulse), the
  line context with ``capture``, ``capture_position``, settings and frame,
  no ``init_start``, no step, no window load and the lane contexts unchanged,
  and ``busy_o`` falling exactly one cycle after ``capture_busy_i``,
* a capture rejected for N = 0, for ``accumulate`` and for W = 65,520, and accepted with
  N = 1 and N = 32,767,
* a reader stalled for about ten periods, with five overruns during it, the last
  in the cycle ``capture_busy_i`` falls, and a beamforming trigger accepted in
  the first cycle with ``busy_o`` low while the capture still holds its
  context,
* a capture between two beamforming firings, each with its own settings,
  with the three line contexts, the capture's frame end and the window bank
  of the second firing checked,
* ``rst_n`` in mid-capture, followed by a beamforming firing in the first
  cycle after the reset and a capture into the same context,
* Doppler members against a model of ``commit_state_i`` that gives the
  state under test in cycle t + 4 only and its inverse in every other cycle:
  rejected with ``accumulate`` and with ``capture``, each with and without
  ``hold_commit`` and with both sets legal, then every combination of
  pending commit, ``hold_commit`` and which set is legal, the four in which
  the set the firing would take is illegal rejected and the four in which it
  is legal accepted, with ``doppler_check_o`` in exactly t + 4 of every
  member, the line context's ``doppler``, angle (e) and ``commit``, and
  ``accept_hold_o``,
* ``hold_commit`` on a plain firing (``commit`` 0, ``accept_hold_o`` 1) and on
  a capture, the commit bit taken from the pending flag of t + 5 when it
  differs from that of t + 4 in either direction, and no ``doppler_check_o``
  for a plain firing or a capture.

A rejected member gets no ``accept_o``, which is all that keeps a commit
pending, and the register file's side of that is checked by ``tb_regs`` and
the shadow-commit proof. The decode of RF_MODE, DECIMATION and DOPPLER_TAPS
into the two flags is the register file's and is checked there. Copies of
the RTL with the hold ignored in the choice of set, with the capture check
of ``doppler`` removed, with the hold ignored in the commit bit and with the
``accumulate`` check of a member removed were run against the test, and each
one fails it, the second and the fourth through the assertion that no
member is accepted with ``accumulate`` or ``capture``.

Not covered by this test: a firing at the smallest step rate (one step every
32,768 periods), which is too long to simulate.

Area
----

``make synth-unit UNIT=ubf_sequencer`` (large build, before placement) gives
15,333 cells and four RAM macros, with 668 ps of worst slack from the APB
request input ``desc_req_i`` into a descriptor RAM macro, and 2,904 port bits.
With the Doppler members, before the trigger flag's timebase term and the
table's write strobe, it gave 15,383 cells and 674 ps. The same run on the RTL
before the Doppler members, whose line contexts already
carried the 87 Doppler settings bits, gave 15,288 cells, 679 ps and 2,899
port bits (Synthesis, section Units). Before the Doppler settings the unit
gave 13,824 cells, 640 ps and 2,455 port bits. With the wider
contexts of the capture RTL the unit gave 24,999 cells, 690 ps and 5,939
port bits in the same sitting (Synthesis, section Units). Before that, with
24,972 cells, the worst slack was on the descriptor table's APB input. The
capture firing added 131 cells to the
24,841 that the unit gave without it in the same sitting, and its new paths
have at least 907 ps of slack. Before the frame-advance count the unit gave
24,393 cells with the same slack, and 24,833 with it. The count and
``frame_gap`` add 21 flip-flops and 8 half adders, and the rest of that
difference comes from a different mapping of the unchanged logic. The
count's own input has 1,064 ps of slack.
