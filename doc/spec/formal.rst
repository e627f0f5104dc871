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

``make formal BUILD=<folder>`` runs every ``dv/formal/*.sby`` in name order
from the repository root and fails if any of them does not pass. Paths in the
``[files]`` section are relative to the repository root, because the installed
sby resolves them from the working directory and not from the ``.sby`` file.

Yosys reads the RTL with ``read_slang -D SYNTHESIS -D FORMAL``. Defining
SYNTHESIS is needed because Yosys accepts only immediate assertions and a
clocked ``assert property`` of one expression, and the units carry concurrent
assertions with implications. The units' own assertions are therefore not
part of the proofs, and the harness states again what a proof depends on.

Each property has a concurrent SVA twin in the harness under
``ifndef FORMAL``. ``tb_formal_twins`` instantiates the harnesses of the slot
coverage, sample buffer and shadow set proofs with random stimulus on a fixed seed and runs them in Verilator, with
the units' own assertions on. It counts the events that the properties
check and fails if too few of them happen. It is built and run from the
repository root by ``make formal-sim``.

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
``ring_state_linked``       The unit's newest index, fill count, pending writes, frame hold
                            and write timer agree with the harness. This is an inductive
                            helper, proved like the others.
==========================  =================================================================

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
``watch_held_in_ram`` fails at cycle 4.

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
=============================  ==============================================================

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

Results
-------

The table gives the results of ``make formal`` runs from an empty build
folder, with wall-clock times on the shared build machine.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Engine
     - Depth
     - Result
     - Concurrent twin
   * - Slots and pairs once per step
     - ``ubf_beam_geometry``
     - abc pdr
     - unbounded
     - proved, 12 s
     - ``g_slot_twin``, ``pairs_once_sva``, ``tag_fields_sva``
   * - Valid taps inside the ring, no read and write of one RAM word
     - ``ubf_sample_buffer``
     - smtbmc yices
     - unbounded (k-induction, 20)
     - proved, 33 s
     - ``valid_tap_in_ring_sva``, ``write_of_newest_frame_sva``, ``read_of_tap_words_sva``, ``taps_from_read_words_sva``, ``ram_read_write_apart_sva``
   * - Watched sample returned
     - ``ubf_sample_buffer``
     - smtbmc yices
     - unbounded (k-induction, 20)
     - proved, 101 s
     - ``watch_held_in_ram_sva``, ``valid_tap_data_sva``
   * - Shadow set only after an acceptance with a commit
     - ``ubf_regs``
     - smtbmc yices
     - unbounded (k-induction, 4)
     - proved, 10 s
     - ``shadow_only_after_accept_sva``, ``shadow_only_on_commit_sva``, ``commit_pending_requested_sva``
   * - SHADOW_COMMIT pending as specified
     - ``ubf_regs``
     - smtbmc yices
     - 20 cycles
     - no failure
     - ``commit_pending_matches_sva``
   * - Accumulators cannot overflow
     - ``ubf_channel_sum``
     - abc pdr
     - unbounded
     - proved, 1 s
     - ``accumulator_no_overflow`` in the unit (Summation and IQ demodulator specification)
   * - No output word lost or duplicated
     - ``ubf_output_writer``, ``ubf_axi_master``
     - smtbmc bitwuzla
     - 24 cycles
     - no failure, 212 s
     - in its harness (Output path specification)
   * - A compounding read never passes a write of an earlier line to its slot
     - ``ubf_compound``
     - smtbmc bitwuzla
     - 16 cycles
     - no failure, 144 s
     - ``read_never_passes_write_sva``, ``read_only_accumulating_sva``

``tb_formal_twins`` (``make formal-sim``) runs 40,000 cycles with a reset
every 5,000, and fails if fewer than its minimum number of tag windows, valid
taps, shadow changes, compounding reads and reads after a hold were checked.

Not covered
-----------

The compounding order proof is bounded at 16 cycles, which covers one held
read (about 12 cycles) but not long histories, and the read data path is
left to the unit test. The slot coverage proof takes the step
sequence as given and does not include the sequencer. The sample buffer proofs
run on the behavioural array of ``ubf_ram_1r1w``, not on the macro mapping
used for synthesis. The units' own concurrent assertions run in simulation
only.
