Formal proofs
=============

We prove the ordering and ownership rules of the block with SymbiYosys on the
proof build (``ubf_pkg::UBF_PROOF``: 4 channels, 2 beams, 2 lanes, 16 slots of
which 12 are idle, a ring of 32 samples, 4 descriptors and a 32-beat FIFO).
The proof build runs the shipped RTL, so a proof covers the same slot
schedule, pipelines and state machines as the large and small builds, only
with fewer channels, beams and ring entries.

Each proof has a small harness in ``dv/formal`` that instantiates the unit,
drives its inputs freely and states the property as immediate assertions. An
input is constrained only where the neighbouring unit guarantees something,
and the harness then builds that input itself instead of assuming it. For
example, the step of the beam geometry is a harness register loaded from a
free value on the slot-15 edge, as the sequencer drives it. Reset is held in
the first cycle and is free afterwards, so every proof also covers a reset at
any point.

How the proofs are run
----------------------

``make formal BUILD=<folder>`` runs every ``dv/formal/*.sby`` in parallel from
the repository root and fails if any of them does not pass. Paths in the
``[files]`` section are relative to the repository root, because the installed
sby resolves them from the working directory and not from the ``.sby`` file.

Yosys reads the RTL with ``read_slang -D SYNTHESIS -D FORMAL``. Defining
SYNTHESIS is needed because Yosys accepts only immediate assertions and a
clocked ``assert property`` of one expression, and the units carry concurrent
assertions with implications. The units' own assertions are therefore not
part of the proofs, and the harness states again what a proof depends on.

A proof in prove mode is unbounded. With smtbmc it is a k-induction, and the
depth given for it is k. Where induction needs to know how the unit's state
relates to the harness, the harness states that relation as one more
assertion (a helper), which is proved like the others. A proof in bmc mode is
bounded and holds for the given number of cycles from reset only.

Each property has a concurrent SVA twin in the harness under
``ifndef FORMAL``. ``tb_formal_twins`` instantiates the harnesses of the slot
coverage, sample buffer, shadow set, delay state and compounding order proofs
with random stimulus on a fixed seed and runs them in Verilator, with the
units' own assertions on. It counts the events that the properties check and
fails if too few of them happen. It is built and run from the repository root by
``make formal-sim``. The output path harness runs in Verilator in the unit
test ``output_formal``, and the accumulator assertion of the channel sum in
the unit test ``channel_sum``.

Slot coverage
-------------

``beam_geometry.sby`` runs ``ubf_beam_geometry`` behind the real
``ubf_timebase``. The AFE strobe that starts the timebase, the step fields and
the lane context are free, except that a zero range step is replaced by one
because the sequencer never accepts it. The tags of the step issued in period
p leave from time slot 8 of period p + 1 to time slot 7 of period p + 2, and
the harness counts the valid tags of each such window per slot and per
channel-beam pair. The pair of a tag is taken from the slot map of
``ubf_pkg`` (``slot_channel`` and ``slot_beam``) for every lane. At the end of
each window it asserts the following:

==========================  =================================================================
Assertion                   Meaning
==========================  =================================================================
``slots_once_per_step``     After a step, every active slot (0 to 3) has exactly one valid tag
                            and no idle slot has one. Without a step, no tag is valid.
``pairs_once_per_step``     After a step, every channel-beam pair of every lane has exactly one
                            tag, no pair of another lane has one, and no tag maps past the last
                            channel.
``tag_fields_of_step``      Every valid tag falls in a window and carries the first, last,
                            index and context fields of its step.
==========================  =================================================================

The rewritten beam geometry keeps the ports and the broadcast timing of the
earlier one (``ubf_delay_pkg::BCAST_SLOT_OFFSET`` is still 8), so the harness
did not change and the proof passes on the new RTL as stated.

As a check that the proof can fail, a copy of the unit with slot 9 marked
active was run through the same harness, and PDR found the counterexample at
cycle 64.

Sample buffer
-------------

``sample_buffer.sby`` runs ``ubf_sample_buffer`` with a frame source and a read
schedule built in the harness. Frames arrive in one slot of the 16-cycle period,
chosen freely while reset is held, with gaps allowed and consecutive indices
from a free first index. Reads follow the slot map: slots 0 and 1 read
channel 0, slots 2 and 3 read channel 1, each read is optional, and its index
is free over the whole 16-bit range.

The harness watches the RAM write ports to learn what the ring holds. For each
channel it keeps the index of the newest frame written and the number of
frames written since reset, capped at the ring depth. A tap read at index q is
then inside the ring when ``2 <= newest - q <= written - 2``, computed modulo
2^16. This is the rule that all four taps q - 1 to q + 2 were written
since reset and none has been overwritten.

==========================  =================================================================
Assertion                   Meaning
==========================  =================================================================
``valid_tap_in_ring``       A valid tap output belongs to a read whose four taps are inside the
                            ring.
``write_of_newest_frame``   Every RAM write stores the newest frame of its channel, once per
                            frame and without skipping one, in one bank, at the word and field
                            of the frame's ring position, with that frame's sample.
``read_of_tap_words``       Both banks are read in the cycle of every read and in no other, at
                            the rows of the words that hold taps q - 1 and q + 2.
``taps_from_read_words``    Two cycles after the read, the four taps are the fields of q - 1 to
                            q + 2 in the words that the banks returned, and they are zero when
                            the taps are not valid.
``ram_read_write_apart``    No bank is read and written at the same address in one cycle.
``ring_state_linked``       The unit's held frame, frame count, pending writes and write timer
                            agree with the harness. This is an inductive helper, proved like
                            the others.
==========================  =================================================================

The redesigned unit no longer keeps a newest index and a fill count per
channel. It keeps one frame count for the lane (saturating at the ring depth
plus one) and a pending flag per channel, and a channel whose write is still
pending has one frame fewer in its ring. Only ``ring_state_linked`` changed
with it. For every channel it now requires that the smaller of the ring depth
and (frame count - pending flag) equals the harness's written count, that the
frame count is zero exactly before the first frame, and that it never exceeds
the ring depth plus one. The other assertions speak of the RAM ports and the
taps only, so their meaning is unchanged.

Together these show that a valid tap carries the samples of frames q - 1 to
q + 2, given that the behavioural RAM of ``ubf_ram_1r1w`` returns what was
written. ``sample_buffer_data.sby`` closes that gap through the RAM array
itself. The harness records the sample of one channel and frame, both chosen
freely while reset is held, and asserts the following:

=========================  ==================================================================
Assertion                  Meaning
=========================  ==================================================================
``watch_held_in_ram``      While the watched frame is among the frames written to its channel
                           and not overwritten, its field in the RAM holds the recorded
                           sample.
``valid_tap_data``         A valid tap read that covers the watched frame returns the
                           recorded sample in the right tap.
=========================  ==================================================================

This proof takes the assertions of ``sample_buffer.sby`` as assumptions. That
is sound because ``sample_buffer.sby`` proves them without assuming anything
from this one.

Two faults were run as a check that these proofs can fail. With the lower
window edge of the unit moved from ``N - q >= 2`` to ``N - q >= 1``,
``sample_buffer.sby`` no longer closes (``ring_state_linked`` fails in the
induction step). With the harness recording the sample of the other channel,
``watch_held_in_ram`` fails at cycle 4. The window fault was run again on the
redesigned unit with the same result. Its base case passes, because the first
read that the fault lets through needs three frames, which is more than 20
cycles after reset.

Shadow set
----------

``regs.sby`` runs ``ubf_regs`` with free accesses, events, status inputs and
``accept_i``. The harness holds each access until its ready pulse and leaves
one idle cycle after it, as ``ubf_apb_bridge`` does, and the descriptor table
answers only while a descriptor request is up. The harness keeps its own
record of SHADOW_COMMIT from the CTRL writes it sees (any write to CTRL with
strobe 0 and bit 1 set, counted from its ready pulse) and clears it on an
acceptance.

=============================  ==============================================================
Assertion                      Meaning
=============================  ==============================================================
``shadow_only_after_accept``   ``lane_settings_o`` and ``line_settings_o`` differ from the
                               previous cycle only in the cycle after ``accept_i``.
``shadow_only_on_commit``      They change only after an acceptance in which a SHADOW_COMMIT
                               write was outstanding.
``commit_pending_requested``   The unit holds SHADOW_COMMIT pending only when such a write is
                               outstanding.
``commit_pending_matches``     SHADOW_COMMIT is pending when, and only when, such a write is
                               outstanding (``shadow_commit.sby``).
``access_linked``              Helper of ``shadow_commit.sby``: a descriptor access of the unit
                               belongs to a held request to the descriptor space, and a ready
                               pulse to a held request.
=============================  ==============================================================

``shadow_commit.sby`` used to be a 20-cycle bounded check, because its
induction fails without a helper. With ``access_linked`` added it is now an
unbounded proof (k-induction, 6). It also runs in seconds, where the bounded
check took about 15 minutes on the loaded machine.

With the unit changed to copy the live set on every acceptance,
``shadow_only_on_commit`` fails at cycle 3, which shows that the proof can
fail.

``commit_pending_matches`` found one fault in the register file. A
SHADOW_COMMIT write taken in the same cycle as an acceptance that consumed an
earlier pending commit was dropped, so CTRL[1] read 0 afterwards, whereas the
Register specification, section Shadow set, says that such a write stays
pending for the next acceptance. The shadow data was not affected, because
the copy made in that acceptance already held every earlier live write. The
counterexample had a commit pending and a second CTRL write of 0x2 taken in
cycle 5 together with ``accept_i``. The register file now gives the CTRL write
priority over the clear, and the proof passes.

Compounding order
-----------------

``ubf_formal_compound`` runs ``ubf_compound`` of the proof build against a
free writer and a free AXI side. The writer side keeps the writer's own order
(data bursts and headers in line order, a header of an accumulating line only
with ``sums_done_o``, a data burst only within ``sums_ready_o``), and a header
is answered only after every data burst of its line and every commanded beat.
Contexts are reserved in order and their lines open a cycle later, with a line
slot of one bit.

============================  ==============================================================
Assertion                     Meaning
============================  ==============================================================
``read_never_passes_write``   No read command leaves for a line while an earlier line of its
                              slot is open (a write queued or outstanding, or its header not
                              yet answered).
``read_only_accumulating``    Reads leave only for open accumulating lines.
============================  ==============================================================

Data never steers a read, so the proof holds the data at zero, and the twin
runs with random data.

Delay state
-----------

Every pair's tap position, midpoint variable and pair term live in the two
register files of ``ubf_delay_engine``, and each pass reads its slot's words
and writes them back eleven cycles later. The Delay generator specification,
section Register file, requires that the state read for a slot is the one
written back for it one period earlier, or the initialization load.
``delay_state.sby`` proves this on the engine of the proof build.

The harness drives the broadcast as the beam geometry does. Once a free
start input rises, one broadcast leaves every cycle with the slots counting 0
to 15, slots 0 to 3 active, and the step and first flags taken at slot 0 and
held for the period. Loads are free for other lanes. For the engine's own lane
a load can come only in the write-back cycle of a pass without a step
(``ubf_delay_pkg::LOAD_LAG`` cycles after its broadcast) and carries that
pass's slot, with free data. The harness keeps its own copy of the pass
pipeline and watches one pair, chosen while reset is held. For that pair it
records the words written at the register file ports and their age.

================================  ==========================================================
Assertion                         Meaning
================================  ==========================================================
``ram_ports_of_pass``             Both files are read only by passes, at their own slot (the
                                  state file in the broadcast cycle, the late part of R in
                                  stage 8), and written only in stage 11 of a pass, at that
                                  pass's slot.
``load_replaces_write_back``      A load for the lane writes its tap position, midpoint term
                                  and pair term into its pair's words.
``read_one_period_after_write``   Every read of the watched pair after its first one follows
                                  a write-back of that pair, and the write-back came exactly
                                  one period earlier (five cycles before the read).
``state_read_is_last_write``      The state word read for the watched pair is the last word
                                  written for it.
``product_read_is_last_write``    Likewise for the late part of R, read in stage 8.
``delay_state_linked``            Helper: the engine's pass pipeline matches the harness's,
                                  the watched words in both arrays hold what was last written,
                                  and a pair read but not yet written has its write-back in
                                  flight.
================================  ==========================================================

The write-back data registers of the engine are cut to free values in this
proof, so it holds whatever the loop computes and induction does not have to
look through the 55-bit search datapath. A first run without the cut (and
without the in-flight part of the helper) had not finished its induction after
six minutes.

``delay_idle.sby`` proves one more property of the same harness, with the
register file read data cut to free values instead.

=============================  ===============================================================
Assertion                      Meaning
=============================  ===============================================================
``idle_pass_keeps_state``      A pass of the watched pair without a step and without a load
                               writes back exactly the words it read.
=============================  ===============================================================

The engine carries the same rule as its own immediate and concurrent
assertions, which run in every simulation of the engine. Those compare each
read with a shadow copy of the last write-back of its slot and check the age
of that write. The harness states the rule again because the units' own
assertions are outside the proofs.

As a check that the proof can fail, a copy of the engine that writes back to
the next slot was run in bmc mode, and ``ram_ports_of_pass`` failed at cycle
14.

Results
-------

The table gives the results of one ``make formal`` run from the repository
root, with wall-clock times on the shared build machine while it was heavily
loaded (load average about 25 on 8 cores). Every proof ran on the proof
build. The twins are the concurrent SVA forms run in Verilator.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness
     - Mode
     - Time
     - Concurrent twin (Verilator)
   * - Every channel-beam pair served exactly once per sample period
     - ``ubf_formal_beam_geometry`` (``beam_geometry.sby``, abc pdr)
     - proved, unbounded
     - 57 s
     - ``g_slot_twin``, ``pairs_once_sva``, ``tag_fields_sva`` (``make formal-sim``)
   * - A buffer read never overtakes the write pointer nor reaches an overwritten sample
     - ``ubf_formal_sample_buffer`` (``sample_buffer.sby``, smtbmc yices)
     - proved, k-induction 20
     - 117 s
     - ``valid_tap_in_ring_sva``, ``write_of_newest_frame_sva``, ``read_of_tap_words_sva``,
       ``taps_from_read_words_sva``, ``ram_read_write_apart_sva`` (``make formal-sim``)
   * - A valid tap returns the watched sample
     - ``ubf_formal_sample_buffer`` (``sample_buffer_data.sby``, smtbmc yices)
     - proved, k-induction 20
     - 294 s
     - ``watch_held_in_ram_sva``, ``valid_tap_data_sva`` (``make formal-sim``)
   * - No output word lost or duplicated under backpressure
     - ``ubf_formal_output_path`` (``output_path.sby``, smtbmc bitwuzla)
     - bounded, 24 cycles
     - 436 s
     - ``marker_once``, ``marker_caused``, ``marker_delivered``, ``aw_stable``, ``w_stable``
       (``make unit UNIT=output_formal``)
   * - The accumulators cannot overflow
     - ``channel_sum_formal`` (``channel_sum.sby``, abc pdr)
     - proved, unbounded
     - 6 s
     - ``accumulator_no_overflow`` in ``ubf_channel_sum`` (``make unit UNIT=channel_sum``)
   * - Shadow registers change only at firing boundaries
     - ``ubf_formal_regs`` (``regs.sby``, smtbmc yices)
     - proved, k-induction 4
     - 62 s
     - ``shadow_only_after_accept_sva``, ``shadow_only_on_commit_sva``,
       ``commit_pending_requested_sva`` (``make formal-sim``)
   * - SHADOW_COMMIT pending as specified
     - ``ubf_formal_regs`` (``shadow_commit.sby``, smtbmc yices)
     - proved, k-induction 6
     - 63 s
     - ``commit_pending_matches_sva``, ``access_linked_sva`` (``make formal-sim``)
   * - The delay state read for a slot is its write-back of one period earlier or its load
     - ``ubf_formal_delay_state`` (``delay_state.sby``, smtbmc yices)
     - proved, k-induction 14
     - 141 s
     - ``ram_ports_of_pass_sva``, ``load_replaces_write_back_sva``,
       ``read_one_period_after_write_sva``, ``state_read_is_last_write_sva``,
       ``product_read_is_last_write_sva`` (``make formal-sim``)
   * - A delay pass without a step or load keeps the state
     - ``ubf_formal_delay_state`` (``delay_idle.sby``, smtbmc yices)
     - proved, k-induction 14
     - 312 s
     - ``idle_pass_keeps_state_sva`` (``make formal-sim``)
   * - A compounding read never passes a write of an earlier line to its slot
     - ``ubf_formal_compound`` (``compound_order.sby``, smtbmc bitwuzla)
     - bounded, 16 cycles
     - 182 s, in an earlier run of this proof alone
     - ``read_never_passes_write_sva``, ``read_only_accumulating_sva``
       (``make formal-sim``)

The whole ``make formal`` run took 7 minutes 18 s of wall-clock time with every
proof in parallel.

``tb_formal_twins`` (``make formal-sim``) runs 40,000 cycles with a reset
every 5,000, and fails if fewer than its minimum number of tag windows, valid
taps, shadow changes, watched delay-state reads, idle passes and loads were
checked, and likewise for compounding reads and reads after a hold. The last
run checked 1,633 tag windows with a step, 5,596 valid
taps (40 of the watched sample), 150 shadow changes, 2,479 reads of the
watched delay pair, 574 idle passes and 789 loads.

Not covered
-----------

The compounding order proof is bounded at 16 cycles, which covers one held
read (about 12 cycles) but not long histories, and the read data path is
left to the unit test. The slot coverage proof takes the step sequence as given and does
not include the sequencer. The output path proof is bounded at 24 cycles from
reset. The sample buffer and delay state proofs run on the behavioural array
of ``ubf_ram_1r1w``, not on the macro mapping used for synthesis, which the
unit test ``ram_wrappers`` compares against an array model instead. The
delay state proofs do not check the values the search computes, which the
delay testbenches compare against their model. The units' own concurrent
assertions run in simulation only.
