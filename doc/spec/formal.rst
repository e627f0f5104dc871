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
the repository root and fails if any of them does not pass. ``FORMAL_PROOFS``
selects some of them by name, for example ``make formal BUILD=build
FORMAL_PROOFS="compound_order compound_cover"``, and ``FORMAL_JOBS`` sets how
many run at a time. Paths in the
``[files]`` section are relative to the repository root, because the installed
sby resolves them from the working directory and not from the ``.sby`` file.

The compounding order proof and its two cover runs carry a time limit of
1,200 s each, the bounded output path proof, the bounded proof of the Doppler
path's beats and the two capture writer proofs one of 3,600 s each, the
output writer proof and the proof of the compounding engine's commands and
responses one of 1,800 s each and the packer, FIFO and AXI master proofs
of the output path one of 900 s each,
all of wall-clock time (``timeout`` in the ``[options]`` of their ``.sby``). A proof that reaches it ends as TIMEOUT, and a proof that ends
undecided ends as UNKNOWN. ``make formal`` passes a proof only when sby returns
zero and its log ends in ``DONE (PASS``, so both count as failures. The other
proof files carry no limit of their own.

Yosys reads the RTL with ``read_slang -D SYNTHESIS -D FORMAL``. Defining
SYNTHESIS is needed because Yosys accepts only immediate assertions and a
clocked ``assert property`` of one expression, and the units carry concurrent
assertions with implications. The units' own assertions are therefore not
part of the proofs, and the harness states again what a proof depends on.

A proof in prove mode is unbounded. With smtbmc it is a k-induction, and the
depth given for it is k. Where induction needs to know how the unit's state
relates to the harness, the harness states that relation as one more
assertion (a helper), which is proved like the others. A proof in bmc mode is
bounded and holds for the given number of cycles from reset only. Note that
an immediate assertion in a clocked block is checked on the values of the
cycle before the edge, so an induction of depth 1 assumes nothing about the
state it starts from. Depth 2 is the smallest useful one (the helpers are
assumed in one cycle and proved in the next).

Each property has a concurrent SVA twin in the harness under
``ifndef FORMAL``. ``tb_formal_twins`` instantiates the harnesses of the slot
coverage, sample buffer, shadow set, delay state, compounding order, capture
ring and capture writer proofs, and of the two proofs of the compounding
engine with Doppler members, with random stimulus on a fixed seed and runs them in Verilator, with the
units' own assertions on. It counts the events that the properties check and
fails if too few of them happen. It is built and run from the repository root by
``make formal-sim``. The output path harness runs in Verilator in the unit
test ``output_formal``, and the accumulator assertion of the channel sum in
the unit test ``channel_sum``. The four proofs of the output path's pieces
have no twin. The writer's harness needs the cut points of its ``.sby``, and
twins of the other three were not written.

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

The harness of both proofs holds the frame at the unit's input from one
``frame_valid_i`` to the next, because the unit writes its channels from that
input over the following cycles. In the design the lane groups hold it. That
hold is not proved. It is checked in every top-level simulation by the
assertions ``held_frame_is_presented`` and ``held_frame_stable`` of
``ubf_lane_fanout_group`` and ``buffer_input_is_presented_frame`` of
``ubf_lane``.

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

``regs.sby`` runs ``ubf_regs`` with free accesses, events, status inputs,
``accept_i``, ``accept_hold_i`` and ``doppler_check_i``. The harness holds
each access until its ready pulse and leaves one idle cycle after it, as
``ubf_apb_bridge`` does, and the descriptor table answers only while a
descriptor request is up. The harness keeps its own record of SHADOW_COMMIT
from the CTRL writes it sees (any write to CTRL with strobe 0 and bit 1 set,
counted from its ready pulse) and clears it on an acceptance without
``accept_hold_i``.

=============================  ==============================================================
Assertion                      Meaning
=============================  ==============================================================
``shadow_only_after_accept``   ``lane_settings_o`` and ``line_settings_o`` differ from the
                               previous cycle only in the cycle after ``accept_i``.
``shadow_only_on_commit``      They change only after an acceptance without hold in which a
                               SHADOW_COMMIT write was outstanding.
``hold_keeps_shadow``          They do not change after an acceptance with ``accept_hold_i``.
``hold_keeps_commit``          SHADOW_COMMIT is still pending after an acceptance with
                               ``accept_hold_i`` that found it pending.
``check_keeps_live``           The live set does not change after a cycle with
                               ``doppler_check_i`` (dead-mask bits at or above the build's
                               channels left out, because they have no flip-flop).
``check_adds_no_commit``       SHADOW_COMMIT does not become pending after such a cycle.
``commit_state_pending``       ``commit_state_o.pending`` is the unit's pending flag.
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
fail. Two copies of the Doppler RTL were run the same way with
``shadow_commit.sby``. With the copy made at every acceptance with a commit
pending, hold or not, ``shadow_only_on_commit``, ``hold_keeps_shadow``,
``hold_keeps_commit`` and ``commit_pending_matches`` fail at step 5, and with
accesses taken during ``doppler_check_i``, ``check_adds_no_commit`` fails at
step 4.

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

``compound_order.sby`` proves by k-induction of depth 2 that a compounding
read never passes a write of an earlier line to its slot, and that a history
read of a filtered Doppler member never passes a write of an earlier line to
any of its history slots. The harness ``ubf_formal_compound`` runs
``ubf_compound`` of the proof build against a free line source, writer and
AXI side. Contexts are reserved in order and their lines open at the unit two
cycles later, because the engine registers its per-line facts (the filtered
flag and the number of history terms) from the line context, which the
sequencer fills at the acceptance, W + L periods ahead of the line (Sequencer
specification, section Firing contexts). For each live line the harness
keeps the set of lines that were live when it was reserved, and a read
command that the AXI side takes is compared with that set.

Every line is plain, accumulating or a Doppler member, all three free. A
Doppler member has a free ensemble index e, a free T of 2, 3 or 4, and never
``accumulate`` (a descriptor with both is rejected, Interface specification,
section Doppler firing). Its settings are IQ at decimation 4, and its output
stride is free. By the rule of the Interface specification a member with
e >= T - 1 is filtered and reads the raw blocks of slots s - 1 to s - T + 1.
The line slot is free over all 1,024 values, so history slots wrap from 0 to
1023, and the ``frame_gap`` and ``commit`` bits are free. The record keeps
four slots (``RecordSlots`` is 4), so slots that differ only above their low
two bits share its entries, which changes what the record says but not when a
read may leave.

============================  ==============================================================
Assertion                     Meaning
============================  ==============================================================
``read_never_passes_write``   No read command of a line that is not a filtered member leaves
                              while an earlier line of its slot is open (a write queued or
                              outstanding, or its header not yet answered).
``history_read_never_``       No history read of a filtered member leaves while an earlier
``passes_write``              line on any of its history slots s - 1 to s - T + 1 is open.
                              The history lines are read in lockstep, so this holds for
                              every term of the member, not only the one the burst reads.
``read_only_accumulating``    Reads leave only for open accumulating lines and filtered
                              Doppler members.
``lines_link``                Helper: the unit's open lines are the live lines of the harness
                              but those reserved or opening, every earlier line of a live
                              line is live, and the unit's hazard bits of a line are its
                              earlier live lines on the slots it reads (its own for a line
                              that is not filtered, s - 1 to s - T + 1 for a filtered
                              member).
``read_queue_link``           Helper: the read queue holds distinct open lines that read and
                              whose reads are not finished, and a loaded issuer works on its
                              head, which has no hazard.
``read_order_link``           Helper: the read order holds the bursts that the AXI side owes
                              data for, followed by the read command still waiting.
``runs_link``                 Helper: the bursts of the watched line are exactly one run of
                              consecutive read order entries, whose length is the unit's
                              count for the line (``reads_open_q``). Only an open line that
                              reads has bursts, a line still in the read queue has none, the
                              run of the line being read ends at the newest burst, and a run
                              that holds the oldest burst starts there.
``read_command_link``         Helper: a waiting read command of the watched line belongs to an
                              open line that reads, without a hazard, and is the newest burst
                              in the read order.
``history_link``              Helper: the unit's filtered flags and history term counts follow
                              the contexts a cycle late, a loaded issuer reads one block for
                              an accumulating line and T - 1 for a filtered member and steps
                              history addresses for a filtered member only, and the unit's
                              pair response state (``response_copy_q`` of
                              ``ubf_compound_doppler``) follows the harness's.
============================  ==============================================================

``history_link`` replaces the helper ``doppler_idle`` of the earlier harness,
which stated that the history side stayed idle because no line was a Doppler
member. It cannot hold once members run, so it was dropped with that
restriction, and ``history_link`` states the relation in general.

The environment of the proof is wider than the writer. A data burst of an
open line can be answered at any time, and the header of any open line too,
except, for a line that reads, before its reads are done (``sums_done_o``,
which stays up until the release). Each burst of a filtered member goes to
AXI twice, raw and then copied to the filtered block, one command after the
other, and the AXI master answers commands in order with one ID, so the
second response of a pair follows its first. The proof keeps that order and
nothing more, and the harness releases a filtered member at the second
response of its header, which is when the unit does. The writer sends an
accumulating header or a filtered member's header only with ``sums_done_o``,
so every order the writer and the AXI side can produce is included, and the
write path drops out of the induction. The twin keeps the writer's order (data
and headers in line order, a data burst within ``sums_ready_o`` and within the
line's expected beats, none after the line's end) and answers the commands in
order, each once its beats have left on W.

Four more choices keep the induction small. The unit's read buffer room
(``buffer_room``) is cut to a free value, so a read may leave whether or not
the buffer has space. Data are held at zero, because data never steer a read,
and the proof ends each R burst where the unit's read order expects it. The
twin uses random data and its own record of the burst lengths, which it
compares with the read order. Finally, the harness watches one context,
chosen freely while reset is held, and the three properties and the last two
read helpers are asserted for that context only. The choice is free, so the
proof covers every context.

The per-line count of bursts in flight was the hard part. The issuer
finishes one line before it loads the next, so the bursts of a line sit
together in the read order, the T - 1 bursts of each group of a filtered
member among them. The harness records where the run of each line
starts, and ``runs_link`` checks, entry by entry, that the entries of the
watched line's run are exactly those of that line, and that a run holding the
oldest entry starts there. A helper that summed the read order entries of
each line instead had not finished after nine minutes, and the run form
stated for all four contexts had not finished after eight. Stated for the
watched context, the induction closes in about a minute.

The helpers read ``open_q``, ``hazard_q``, ``filtered_q`` and
``history_terms_q`` of ``ubf_compound``, ``response_copy_q`` of
``u_doppler``, and these names inside its reader ``ubf_compound_reader``
(``u_reader``): ``issuer_loaded_q``, ``issuer_ctx_q``, ``issuer_terms_q``,
``issuer_term_q``, ``issuer_prepare_q``, ``reads_finished_q``,
``reads_open_q``, ``return_beat_q``, ``read_issue``, ``return_burst_done``,
``return_ctx`` and ``sums_done``, and the pointers, counts and entries of
``u_read_queue`` and ``u_read_order``. They are gathered in one block at the
top of the helper section. The cut ``buffer_room`` is in the reader too.

The twin checks two more things in simulation only. ``read_inside_block_sva``
checks that every read command lies inside the block it is for: the line's
own block for an accumulating line, and for term j of a filtered member
(taken from the unit's read order) the block of slot s - j, which is j
strides below the line's own block or 1,024 - j strides above it when the
slot wraps. ``record_history_follows_runs_sva`` checks every history lookup
of the slot record against a shadow of the record's run rule, as
``record_follows_runs_sva`` does for a line's own lookup.

Two cover runs show that history reads happen. ``compound_cover.sby`` runs
the same harness in cover mode with the writer held idle and clean read data
(``COVER_RUN``), and reaches ``read_after_hold``, ``history_read_taps_2``,
``history_read_taps_3`` and ``history_read_after_hold`` (a history read that
waited for an earlier line on one of its history slots). A filtered member
with T = 4 needs four record lookups, each followed by a scrub turn, and
three address steps before its first read, about 33 cycles from reset, and
the free environment did not reach it in 30 minutes. ``compound_cover_taps4.sby``
therefore makes every line such a member (T = 4, e = 3), holds the responses
and takes reads at once (``COVER_TAPS_4``), and reaches
``history_read_taps_4`` at step 32. Its assumptions narrow the environment,
which is sound for a cover: the trace it finds is one the unrestricted
harness allows too.

As a check that the proof can fail, a copy of the unit whose issuer loads a
line without looking at its hazard bits was run through the earlier
harness. The induction no longer closes, and a bounded run from reset (abc
bmc3) fails ``read_queue_link`` at cycle 6, or ``read_never_passes_write`` at
cycle 9 with the helpers left out. With the Doppler members, a copy of
``ubf_compound_lines`` that holds a filtered member only for the line on slot
s - 1 (its other history slots never set a hazard bit) was run through the
present harness: the induction fails on ``lines_link``, and so does a bounded
run from reset (smtbmc yices) at step 6, when such a member opens with an
earlier line on slot s - 2 or s - 3 still open. Both broken copies were kept outside
the repository.

The proof cuts the read buffer room, so it cannot see whether the history
of a filtered member fits the buffer. The twin checks that by the data. It
answers most history headers with a stored header that counts for the term,
keeps the data beats that memory returns for each term and place of a
member, and checks every history read of the wall filter for a term that
counts against them, or against zero at or past the stored valid length and
after an error response (``history_data_sva``). Its last reset period runs
one ensemble of T = 4 members of 11 to 64 data beats and nothing else, whose
history takes several groups of the proof build's 32-beat buffer. The
reader's own ``group_inside_buffer`` checks that no group reserves more than
the buffer. As a check that the twin can fail, a copy of the reader without
the cap on a group's bursts, kept outside the repository, was run in it. It
fails on ``burst_beats_settled`` at cycle 41,888, and with that assertion
and ``reserved_bounded`` taken out, on the engine's ``history_before_beat``.
With that and the reader's ``free_after_arrival`` taken out as well,
``history_data_sva`` fails at cycle 75,564.

Output path
-----------

We prove the output path in four pieces, cut where the RTL divides it: the
packer, the output FIFO, the rest of the writer (line table, burst former,
header queue and beat sender) and the write side of the AXI master. Each
piece is a k-induction of depth 2 with smtbmc and yices. A piece assumes of
its inputs only what a neighbouring piece is proved to deliver, so the four
proofs compose into one for the whole path, without a bound. The bounded
proof of the whole path, ``output_path.sby``, is kept as well and is
described at the end of this section. Two more proofs cover the compounding
engine between the writer and the AXI master for Doppler members, whose
bursts it sends twice (section Compounding engine with Doppler members).

All four harnesses use the data of the bounded proof. One sample, or one
beat, carries the marker 0xA5C3 in one halfword, and everything else is zero.
No header field can hold the marker, because frame, firing, angle, slot and
start depth stay zero and every count stays small.

Packer
~~~~~~

``output_packer.sby`` runs ``ubf_output_packer`` behind the line source of
the bounded proof: one line at a time on the next released context, one to
three depths in either mode, and the marked sample anywhere in the line.
Releases are free, except that a context is released only after its line has
started at the writer and its last beat has left, which the writer proof
asserts.

=============================  ===============================================================
Assertion                      Meaning
=============================  ===============================================================
``start_of_line``              The start pulse comes exactly in the cycle after a line's first
                               sample, with its context, while no line is open at the output and
                               on a released context.
``beat_in_line``               Every beat belongs to the line that is open at the output, carries
                               its context, is the first or second beat of the line and has no
                               window error.
``beat_data_in_place``         Every beat holds exactly the samples of its place in the line, so
                               the marker is in the beat and halfword that its position gives,
                               and every other halfword is zero.
``beat_marker_caused``         Beats carry the marker at most as often as it was given.
``beat_marker_delivered``      Once the line has closed, they have carried it exactly as often.
``line_link``                  Helper: the packer's place in the beat, the start and output line
                               of the harness and the watched marker agree with the line source.
``assembly_link``              Helper: the beat being assembled holds the marker exactly when the
                               marked sample is in it, and zero otherwise.
=============================  ===============================================================

Output FIFO
~~~~~~~~~~~

``output_fifo.sby`` runs ``ubf_output_fifo`` of the proof build (32 beats of
128 bits in the behavioural RAM) with free writes and reads, except that it
is never written when full nor read when empty, which the writer proof
asserts. One beat, chosen freely when it is written, is watched, so the
assertions hold for every beat.

=============================  ===============================================================
Assertion                      Meaning
=============================  ===============================================================
``flags_follow_fill``          The full and empty flags follow the number of beats written and
                               not yet read.
``beat_kept``                  The watched beat stays in the FIFO until it is read.
``beat_in_order``              It is read after exactly the beats written before it, and the
                               read returns it unchanged.
``fifo_link``                  Helper: the count and addresses agree with the harness, and the
                               RAM word of the watched beat holds it.
=============================  ===============================================================

Writer
~~~~~~

``output_writer.sby`` runs ``ubf_output_writer`` with the outputs of its
packer and its FIFO cut to free values (``cutpoint`` in the ``.sby``), and
the harness ties them to models of what the two proofs above deliver. The
packer model opens a line on a released context while no other line is
open, starts it in the next cycle and then gives it one or two beats, the
last one marked. Every beat is zero except one, chosen freely, that carries
the marker in a free halfword. The FIFO model's flags follow its fill, and
its read data is zero except in the cycle after the read of the marked beat,
when it is that beat. Both follow from the FIFO proof, because every other
beat written is zero. The AXI master side takes commands and beats whenever
it likes and may answer, in any order, any command that it has taken and not
yet answered. Only the class of the command (header or data, and context)
is given back, which is all the writer reads. The line source may use any
released context, not only the next one, so this environment is wider than
the packer and the AXI master can produce.

Lines may be plain, accumulating or Doppler members with a free ensemble
index and T = 2 to 4, filtered or not, but never accumulating and Doppler at
once. A model of the compounding reader drives ``sums_ready_i`` and
``sums_done_i`` as ``ubf_compound_reader`` gives them: from the line's open at
the engine (the writer's ``line_open_o``) to its release, the count of beats
whose sums or history have arrived only grows, by a free step, and once the
reads are done the flag stays up and the count is all ones. Only lines that
read (accumulating lines and filtered members) ever see them move, so the
writer holds their bursts and headers as it does in the design. The writer
sees one response for each command of a filtered member, because the engine
merges the two B responses of a pair (``output_doppler.sby`` below), so the
AXI master side needs no change. The header's DOPPLER bit and the angle keep
bit 15 of their halfwords clear, so no header field can hold the marker.

=============================  ===============================================================
Assertion                      Meaning
=============================  ===============================================================
``fifo_write_room``            The FIFO is never written when full.
``fifo_read_held``             The FIFO is never read when empty.
``release_of_ended_line``      A context is released only after its line has started and its
                               last beat has left the packer.
``tag_top_zero``               Every command leaves with tag bits 15:13 zero.
``data_marker_caused``         The marker leaves towards the AXI master at most once, and only
                               after it was given.
``data_marker_delivered``      It has left by the time the writer is idle, unless an overflow was
                               reported.
``queues_link``                Helper: the pointers and counts of the five queues agree, and the
                               beat buffer's credit counts its entries and the beat being read.
``contexts_link``              Helper: the line table, the line and header queues and the headers
                               still owed agree with the harness's started lines and releases.
``beats_link``                 Helper: the beats held in the FIFO are those pending at their
                               lines plus those still owed by data bursts in the order queue.
``marker_link``                Helper: once given, the marker is in exactly one place (dropped,
                               in the FIFO, in the read register, in the beat buffer or gone).
=============================  ===============================================================

``beats_link`` carries the proof. An issued burst leaves the pending count of
its line one cycle late, so the helper counts a line's pending beats less the
burst of the previous cycle, and it needs the rest cycles after a burst to
hold (``settle_q`` is not zero while ``issued_q`` is set). The helpers read
these names inside the unit: ``active_q``, ``ended_q``, ``overflow_q``,
``address_ready_q``, ``valid_beats_q``, ``pending_beats_q``,
``expected_beats_q``, ``issued_q``, ``issued_beats_q``, ``settle_q``,
``burst_cap_q``, ``head_loaded_q``, ``beat_index_q``, ``buffer_used_q``, the
read register, the address pipeline's valid flags, counts and decimation, and
the pointers, counts and entries of the five queues.

AXI master
~~~~~~~~~~

``output_axi_write.sby`` runs ``ubf_axi_master`` with its read side idle and
free commands, beats, AW and W readiness and B responses. The W beats of a
burst may leave before its AW handshake, so the subordinate model raises B
only for a burst whose AW has been accepted and whose last W beat has gone,
as in the bounded proof. One taken beat and one taken command, each chosen
freely, are watched.

The copy of a filtered Doppler member's command reaches the AXI master as
an ordinary command with the raw command's tag, right after it. The commands
are free and the watched command is followed by its place in the order, not
by its tag, so the proof covers both bursts of a pair and their beats as it
stands, and its harness did not change.

=============================  ===============================================================
Assertion                      Meaning
=============================  ===============================================================
``w_beat_caused``              No W beat leaves unless a taken beat is waiting.
``w_beat_in_order``            The watched beat leaves on W after exactly the beats taken before
                               it, with its data and ``last`` unchanged.
``w_beat_kept``                It stays in the W queue until it leaves.
``w_beats_delivered``          No taken beat is left once the master is idle.
``response_in_order``          The watched command is answered after exactly the commands taken
                               before it, with its own tag.
``response_kept``              It stays owed until it is answered.
``responses_delivered``        Once the master is idle, every command is answered or is being
                               answered in that cycle.
``aw_stable``, ``w_stable``    AW and W are held until accepted, as in the bounded proof.
``w_after_address``            A W beat leaves only for a burst whose AW has been accepted or
                               is valid in that cycle, so no beat of the next burst leaves
                               before its AWVALID.
``data_link``                  Helper: the W queue agrees with the harness's count and holds the
                               watched beat in its place.
``bursts_link``                Helper: the outstanding queue holds the accepted AWs not yet
                               answered, which are the W credit plus the bursts whose last beat
                               has gone. While ``w_ahead_q`` is set, the credit is zero, W has
                               finished one burst more than AW has accepted, and that burst's
                               AW is valid.
``commands_link``              Helper: the commands owed are in the response register, the
                               outstanding queue and the command queue, and the watched one is
                               in its place.
=============================  ===============================================================

Compounding engine with Doppler members
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The compounding engine sits between the writer and the AXI master. A plain
line passes it with one register stage on each path, but every burst of a
filtered Doppler member goes out twice, raw to its own block and then copied
to the filtered block with the beats of the wall filter, and the writer must
see one response for the pair, only once both B responses are in, with both
errors ORed (Interface specification, section Where Doppler requests meet).
Two proofs cover it, one for commands and responses and one for beats.

``output_doppler.sby`` proves by k-induction of depth 2, with smtbmc and
bitwuzla, that ``ubf_compound`` of the proof build sends every command of the
writer on AW in the writer's order, the command of a filtered member twice
(raw, then its copy with the same tag and length, in the filtered block), and
gives the writer exactly one response for each command. The harness
``ubf_formal_output_doppler`` reserves contexts in order and opens their lines
two cycles later, as in the compounding order proof. Lines are plain or
Doppler members, filtered or not, with T = 2 to 4, one to four data beats and
free OUTPUT_BASE and DOPPLER_BASE. The writer sends data bursts of one to
four beats in line order, none across a 4 KB boundary, and a line's header
last, once every data burst of the line is answered, with headers in line
order. The AXI side takes AW when it likes and answers the taken commands in
order with free errors, as ``output_axi_write.sby`` proves of the AXI master.
A scoreboard, filled as the engine takes each command, holds the bursts the
engine must send, each command followed by its copy for a filtered member.

=============================  ===============================================================
Assertion                      Meaning
=============================  ===============================================================
``aw_in_order``                Every AW is the next burst of the scoreboard, with its tag and
                               length.
``copy_in_filtered_block``     A copy's AW lies as far above the raw AW before it as
                               DOPPLER_BASE[31:12] above OUTPUT_BASE[31:12], in whole 4 KB
                               pages, the filtered block's place in the Interface
                               specification.
``response_of_command``        The writer gets a response exactly with the B response of a
                               burst that is not the raw burst of a pair, that is, with the
                               second B of a pair and with the only B of any other command.
``response_tag``               That response carries the command's tag.
``response_error``             Its error is that of its B response, ORed for a pair with the
                               error of the raw burst's B response.
``commands_link``              Helper: the bursts not yet on AW are the entries of the
                               engine's command queue, oldest first, followed by a copy
                               waiting in the copy register, each copy at the address its raw
                               burst gives. The registered ready never lets a command in beside
                               a waiting copy or into a full queue.
``expect_link``                Helper: the bursts not yet answered are in the scoreboard in
                               order, each raw burst of a pair right before its copy, all of
                               live lines whose filtered flag the engine holds, each line's
                               data bursts before its header and its header and the header's
                               copy last. The engine's pair response state and the raw
                               error it keeps follow the harness.
``contexts_link``              Helper: the engine's filtered flags and page offsets follow the
                               contexts a cycle late, a taken header is in the scoreboard, and
                               the writer's pending command belongs to an open line.
=============================  ===============================================================

The engine's read side and slot record are cut to free values in the
``.sby``. They only time the write path: a read buffer line dropped, a
header held for its record lookup. So is the engine's registered beat ready
(``beat_room_q``), which only times the pops of the order queue and with them
the command ready. Together with a B that may come as soon as its AW has
been taken, before its last W beat, this keeps the beat path out of the
induction. Every cut and the early B widen the environment, so the proof
holds for the design. Accumulating lines are left out, because their commands
and responses take the path of a plain line. With yices the induction had not
finished in any of four forms tried (scoreboards of 32 and 16 entries, with
and without ``memory_map`` and the beat ready cut), each stopped after 8 to 15
minutes, and with bitwuzla the present form closes in about a minute.

``doppler_beats.sby`` checks the beats, bounded from reset. The harness
``ubf_formal_doppler_beats`` drives ``ubf_compound_doppler`` as the engine's
output queue and line table do: bursts of one to four beats in line order,
each line's header last, with ``last`` on each burst's last beat, and the
read state of each line (counted terms, stored flags and lengths, buffer base)
free but fixed from the line's open. Every beat is zero but one, chosen
freely, which carries the marker 0xA5C3 in a free halfword, one that the
filtered header keeps as it is (not 3 or 4) when the beat is a header. The
wall filter's coefficients are h = [1, 0, 0, 0], so by the Filter arithmetic
of the Interface specification every filtered halfword equals its raw
halfword, unclipped, whatever the history holds. The filter's data outputs are
cut and given that value for the beats it takes, in order, while its
handshakes stay the unit's own. The arithmetic itself is left to the unit
test ``wall_filter``. The W side is ready at free times.

=============================  ===============================================================
Assertion                      Meaning
=============================  ===============================================================
``w_in_order``                 The beats on W are the bursts in order, each raw burst followed
                               by its copy for a filtered member, with ``last`` on each burst's
                               last beat only.
``marker_caused``              A W beat carries the marker only after it was given, in one
                               halfword.
``marker_in_place``            It carries it only at the marked beat's place in its raw burst
                               or, for a filtered member, at the same place in the copy.
``marker_once``                The marker leaves at most once in the raw burst and once in the
                               copy.
``marker_delivered``           Once W has passed both bursts, it has left once in each (once
                               in all for a plain line).
=============================  ===============================================================

The bound is 21 cycles from reset (steps 0 to 20), and lines and bursts are
kept to one or two beats, which is all that the bound lets through the
filter. A cover run of the same harness reaches a marked header of a filtered
member on W in both blocks at step 9 (``marked_header_delivered``), for any
T, and a marked data beat that passed the wall filter in both blocks at step
20 for T = 2 (``marked_pair_delivered``). For T = 3 and 4 the filter needs 12
and 16 cycles a beat, and the cover run did not reach a data beat in both
blocks within 24 steps. So the bound takes one T = 2 data beat through the
filter into its copy and the headers and raw beats of every T, but no
filtered data beat of T = 3 or 4, no whole line of several bursts and not two
lines' bursts in flight at once. Alone on cores 0 and 1 the run took 1,056 s, of which 983 s were CPU time, while other jobs kept the machine busy (load average 36 at its end). Most of the time goes into the
last steps: step 19 began after 4 minutes and step 20 after 8, and a bound of
22 cycles had not finished after 25 minutes. An induction of this harness
would need helpers that place every beat of the beat register, the filter,
the store and the copy in the W order, which were not written.

As a check that these proofs can fail, a copy of ``ubf_compound_doppler``
that passes the raw B response of a pair on to the writer as well was run
through ``output_doppler.sby``: the induction fails on
``response_of_command``, and so does a bounded run from reset at step 8.

How the pieces compose
~~~~~~~~~~~~~~~~~~~~~~

Every assumption of a piece is an assertion proved of its neighbour. The
packer's release rule is ``release_of_ended_line`` of the writer. The FIFO's
two input rules are ``fifo_write_room`` and ``fifo_read_held``. The writer's
packer model is ``start_of_line``, ``beat_in_line``, ``beat_data_in_place``
and ``beat_marker_caused``. Its FIFO model is ``flags_follow_fill`` and
``beat_in_order``, taken for every beat (the watched beat is free) with the
zero beats that ``beat_data_in_place`` gives. Its response rule follows from
``response_in_order`` and ``response_kept``: the k-th response carries the tag
of the k-th command, so every response answers a command of its class that
was taken and not yet answered. The AXI master's rule on tag bits is
``tag_top_zero`` of the writer. Its rule on B is the one of the bounded
proof, a response only for a burst whose AW has been accepted and whose last
W beat has gone, which AXI requires of every subordinate.

The writer and the packer, and the writer and the FIFO, assume things of
each other, which is sound here because every signal that crosses a cut is a
register on one side. The packer's outputs, the FIFO's flags and read data,
the writer's release and command and the AXI master's response all come from
registers, so a piece's guarantee in a cycle depends on its neighbour's
guarantees in earlier cycles only, and the argument goes by induction over
the cycles. The FIFO's write and read enables are combinational in the
writer, but they depend on the FIFO only through its flags, which come
straight from its count register.

We count the marker at each cut. Let S be the marked samples given, B the
marker halfwords in the packer's beats, D those in the beats the writer hands
to the AXI master, and W those on AXI W. The packer gives B <= S, and B = S
once the line has closed. The writer gives D <= B, and D = B once it is idle
unless an overflow was reported. The AXI master sends on W exactly the beats
it took, in order, so W <= D, and W = D once it is idle. Hence W <= D <= B <=
S <= 1, which is ``marker_once`` and ``marker_caused`` of the bounded proof,
and W = S whenever the whole path is idle without an overflow, which is
``marker_delivered``. ``aw_stable`` and ``w_stable`` are proved as they stand
in the AXI master proof. None of this depends on the cycle or on how many
lines are in flight, so the four proofs cover every property of the bounded
proof without its bound, including several lines in the FIFO at once.
``output_path.sby`` is still run. Whether to retire it is left open.

In the design the compounding engine sits between the writer and the AXI
master, and for every line that is neither accumulating nor a filtered
member it passes commands, beats and responses through unchanged.
``output_doppler.sby`` assumes of its writer what ``output_writer.sby``
asserts or builds (data bursts and headers in line order, a header after the
responses of its line's data bursts, within 4 KB), and of its AXI side the
in-order responses that ``output_axi_write.sby`` proves, and it delivers to
the writer the response rule that ``output_writer.sby`` assumes, one response
per command. Its B may come before the last W beat, which only widens the
environment. The beats of a filtered member's copy are covered by
``doppler_beats.sby`` only up to its bound, and the engine's beat path from
its order queue to its output queue (launch, stage and output queue) is not
covered by any proof; the unit test ``compound`` checks it. So the chain of
W <= D <= B <= S above holds for Doppler members with those two gaps.

The bounded proof of the whole path, ``output_path.sby``, was not extended to
Doppler members. It runs the writer and the AXI master without the engine,
and a filtered member needs the engine with its history read, at least 8
cycles of the wall filter per beat, the copy and both B responses before its
header, some 35 to 50 cycles from reset, where the proof's 24 cycles already
take minutes. A bounded run of the engine alone (the harness of
``output_doppler.sby`` in bmc mode) took about a minute for its first 13
cycles and each further cycle took longer than all before it.

The pieces check more than the bounded proof in places. The packer proof
places every sample in its beat and halfword, and the FIFO and AXI master
proofs follow every beat and every command. The AXI master proof also checks
that W never runs ahead of the burst on AW (``w_after_address``), which the
bounded proof does not state. Inside the writer, the order of beats between
the FIFO and the AXI master is checked only through the one marked beat,
which leaves once. The writer proof says nothing about burst
addresses, the 4 KB rule, the header's contents or the count of open data
bursts, which the unit test ``output_formal`` and the top-level tests check.

Each piece was run on a broken copy of its unit, kept outside the
repository, in bmc mode with the helpers removed. With the W queue of the AXI
master popped whenever W is valid, ready or not, ``w_stable`` fails at step
4. With the AXI master's WVALID no longer held low by ``w_ahead_q``, so that
the next burst's first beat can follow a whole burst sent ahead of its AW,
``w_after_address`` fails at step 4. With IQ samples advanced by one halfword
instead of two in the packer, ``beat_data_in_place`` fails at step 5. With the FIFO's read address held
when a write comes in the same cycle, ``beat_in_order`` fails at step 5. With
a data burst sending one beat more than its command in the writer,
``fifo_read_held`` fails at step 11. In prove mode, each broken copy fails
the induction on a helper, except the AXI master without ``w_ahead_q`` on
WVALID, whose induction fails on ``w_after_address`` itself.

Each proof was run alone at ``nice`` 19 on the loaded machine (load average
13 to 17 on 8 cores). The packer proof took 16 s, the FIFO proof 6.4 s, the
writer proof 190 s and the AXI master proof 15 s, of which 2.9 s, 1.6 s, 38 s
and 2.6 s were CPU time. Once W could lead AW, the AXI master proof and the
writer proof were run again in the same way (load average 9 to 17). The AXI
master proof with its present harness took 7.6 s (2.6 s of CPU time), and the
writer proof, whose harness did not change, took 89 s (27 s). The CPU time is
the steadier figure, because the wall-clock time follows the load. Their
limits of 900 s and 1,800 s leave a wide margin on two loaded cores, but like
every limit here they do not cover a proof starved of CPU by jobs of higher
priority.

Earlier forms that did not work are worth knowing. The AXI master proof
first counted the marker over the W queue's entries, and its induction step
had not finished after ten minutes. Following one watched beat instead, it
closes in seconds. A count of the commands owed per class (header or data,
and context), summed over the outstanding queue, was tried there too. Its
step had not finished after five minutes, and a rewritten form did not hold,
so the writer's rule on responses is taken from the in-order property as
above. In the writer proof, the FIFO model hands the solver one
flag and a halfword position instead of 32 words of 128 bits, and the
packer's assembly and the AXI master's queues are left out, which is what
the whole-path induction below could not afford.

Bounded proof of the whole path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``output_path.sby`` runs the whole path, packer to AXI W, for 24 cycles from
reset, with the harness ``ubf_formal_output_path`` and the properties
described in the Output path specification. The shortest trace in which one line is written in full,
header included, and the path is idle again is 23 cycles, so the bound covers
one short line end to end but not two lines in the FIFO at once.

The run time grows steeply with the bound, and most of it goes into the last
few cycles. In a bitwuzla run on one loaded core, step 23 alone took about 80 s
of 278 s, and each step took 1 to 1.7 times as long as the one before. The
solver runs on one core, so a second core does not shorten the proof. When the
CI jobs shared two cores, the proof reached step 23 at its earlier limit of
1,200 s and failed. Its limit is now 3,600 s. Alone on two cores the proof
takes 186 s (173 s of CPU time), and the table below gives its times, including
one beside two busy jobs (``yes``) of the same priority on the same two cores.
These figures were measured while B waited only for the last W beat. With the
present rule, which waits for the AW handshake as well, the proof was run once
alone at ``nice`` 19 without pinning (load average 9 to 17) and passed in
326 s, of which 122 s were CPU time and 110 s went into step 23.

The limit does not cover a proof starved of CPU. Beside two busy jobs of
higher priority (``nice`` 0 against 10) the proof got about 5 % of a core and
had reached step 16 after 173 s when it was stopped, which puts its end near
the limit. A deeper bound, enough for a second line in the FIFO with its own
samples, packing and header, is out of reach for the same reason.

Of the engines we compared on the same 24 cycles, smtbmc with bitwuzla is by
far the fastest. On one core each, with the machine loaded (load average 20 to
30 on 8 cores), bitwuzla passed in 278 s, while yices and boolector had reached
step 21 when they were stopped at 1,200 s. Running ``flatten``, ``wreduce``,
``memory_map`` and ``opt`` before the solver gave 255 s, which is within the
spread of the loaded machine, so the script was left as it was. An earlier
abc bmc3 run reached 17 cycles in 51 s and grew about 2.5 times a cycle.

An unbounded proof of the whole path in one piece was tried and not reached.
abc pdr, on one core, had not decided the properties after 40 minutes. We also wrote the helpers that an
induction needs. The marker is counted over every place that can hold it (the
packer's assembly, its output beat, the live FIFO entries, the RAM's read
register, the beat buffer and the AXI master's W queue). The beats that the
order queue will still read are bounded by the FIFO's fill, and each context
is followed from its open at the harness through the line queue and its
header's way through the command, outstanding and response registers to its
release. The base case of a k-induction of depth 2 passed, but the induction
step had not finished after 20 minutes with yices, nor after 6 minutes with
boolector or bitwuzla. With the structural helpers alone, without the marker
count, it had not finished after 3 minutes either. These helpers are not part
of the harness.

Capture lines through the writer
--------------------------------

A capture line reaches the output writer as ready-made beats, one granted
block of FIFO room at a time (Output path specification, section Capture
lines). ``capture_writer.sby`` and ``capture_marker.sby`` run
``ubf_output_writer`` of the proof build with the harness
``ubf_formal_capture_writer``, which plays the capture reader on one side
and the AXI master on the other. The proof build's sizes are what make these
proofs reach the ends of bursts and lines: a block is 3 beats, a capture
burst at most 4 (``capture_burst_beats``) and the FIFO 32 beats, so a line of
two blocks already holds a full burst, a short last burst and its header.

The reader side is built in the harness as the reader drives its ports. One
capture is open at a time, on a context that the writer has released, and
the next starts at the earliest in the cycle after the end pulse. The request
is a register that rises freely while the capture is open, is held until its
grant arrives and is low in the cycle after each grant. It falls otherwise
only when the reader stops, which it may do at any time, as the reader drops
its request at the overflow limit. The writer decides on the request of one
cycle and sends the grant from ``grant_q`` in the next, so a request that
falls in the cycle of a decision still gets its grant. The harness counts
every grant it receives, as ``ubf_capture`` does, and holds the end pulse
back until that grant has come. Beats come at any time after the cycle of
their block's grant, never more than three per granted block, and the end
pulse comes after the stop and the cycle of the last beat, with the blocks
granted and OVERFLOW (always set for a capture without a block). A capture has at
most 4,097 blocks, the largest K of the Interface specification. The line
contexts hold free values of the fields that a capture header carries (p, N,
frame, firing, angle, frame end and line slot) and a free base address, with
a zero stride, from the start of the capture until the writer releases the
context. No beamformed line is written, so ``line_in_flight_i`` is low.

Every beat is numbered. Bit 127 is set and bits 126:120 carry the beat's
number modulo 128 in the order passed in, and the other 120 bits are free.
The header of a capture line has bit 127 clear (word 3 bit 31, above N), so
the harness tells data beats from headers on W by that bit. The writer never
looks at a beat's data, so numbering the beats this way loses nothing for
the order of beats. The FIFO's flags and read data are cut to free values
(``cutpoint`` in the ``.sby``), and the harness ties them to what
``output_fifo.sby`` proves. The flags follow the fill, and
the k-th read returns the k-th write, so its number is k.
``fifo_write_order`` then proves that the k-th write is the k-th beat passed
in, which keeps the cut sound. In ``make formal-sim`` the FIFO is not cut,
and ``fifo_model_sva`` checks that the real FIFO returns what the model
gives.

The AXI master side takes commands and beats whenever it likes, up to four
commands unanswered, and answers them in the order taken, each only after
its burst's last W beat has gone, as AXI pairs W bursts with AW in order. A
header is answered only after its own beat has gone on W. W beats may lead
their commands, and every response may carry an error.

``capture_writer.sby`` asserts the following:

================================  ==========================================================
Assertion                         Meaning
================================  ==========================================================
``capture_grant_with_request``    A grant answers a request of the cycle before that had no
                                  grant, so no request gets two.
``capture_beat_caused``           No data beat leaves on W unless a beat passed in is still
                                  owed.
``capture_beat_in_order``         Every data beat on W carries the number of the next beat
                                  owed, so no beat is lost, repeated or reordered.
``capture_beats_delivered``       Once the writer is idle and no capture is open, every beat
                                  passed in has left on W.
``capture_data_command_in_line``  A data command of a capture line starts where the line's
                                  previous one ended (the block address plus 16 for the
                                  first), has at most ``capture_burst_beats`` beats, stays
                                  inside its 4 KB page, covers only beats already passed in
                                  and never follows the line's header.
``capture_header_command_last``   The header command comes after the end pulse and after
                                  data commands for every beat of the line, once, at the
                                  block address with one beat.
``capture_header_counts``         The header beat on W belongs to the oldest line whose
                                  header has not gone, after its end, with CAPTURE set, valid
                                  beats of 3 times the blocks granted and that block count.
``capture_header_fields``         Every other field of the header is that of the line's
                                  context, and every bit not in the layout is zero.
``fifo_room``                     The FIFO is never written when full (what ``output_fifo.sby``
                                  assumes).
``fifo_read_held``                The FIFO is never read when empty (likewise).
``fifo_write_order``              The k-th FIFO write is the k-th beat passed in.
================================  ==========================================================

``capture_marker.sby`` runs the same harness with ``MarkerProof`` set and
asserts the header's order and status in place of the beat flow:

==================================  ========================================================
Assertion                           Meaning
==================================  ========================================================
``capture_header_after_responses``  The header command of a capture line appears only after
                                    the end pulse, once every data beat of the line is in a
                                    command taken by the AXI side and every such command is
                                    answered.
``capture_header_status``           The header beat on W carries the OVERFLOW of the end
                                    pulse and WRITE_ERROR exactly when a data response of the
                                    line had an error.
==================================  ========================================================

Both proofs also assert the helpers, which make the induction close at
depth 2:

=================  ===========================================================================
Helper             Meaning
=================  ===========================================================================
``queues_link``    The pointers and counts of the writer's five queues agree, and the beat
                   buffer's credit counts its entries and the beat being read.
``capture_link``   The claimed count is the FIFO fill plus the beat in the packer's register
                   plus the beats granted and not yet passed in, the grant, first-grant and
                   pending-end registers belong to the harness's capture, and the numbers of
                   the FIFO's writes and reads run on from the beats passed in. A grant on
                   its way has room in the claim, answers an open request and either opens
                   the line or finds it active, and the reader and the line table count it
                   in the same cycle.
``reader_link``    Every held line but the open capture has ended with three beats per
                   block, and the held lines sit back to back in the beat numbering, in
                   start order.
``lines_link``     The line table of each context agrees with the harness (blocks, end,
                   OVERFLOW, WRITE_ERROR, address), the pending beats plus the beats in
                   commands taken or queued are the beats passed in, the open bursts are the
                   data commands queued or unanswered, and a line is in exactly one of the
                   line queue, the header queue, the command queue or the AXI side.
``commands_link``  The queued commands of a line run on in address order from the harness's
                   next address, each inside its page, and a header command sits at the block
                   address.
``beats_link``     The FIFO holds the beats pending at the lines plus those owed by data
                   bursts in the order queue, and the beat buffer and the read register hold
                   the next beats in number order.
``headers_link``   The headers in the beat buffer, the read register, the order queue, the
                   header queue and the line queue follow the contexts in start order, and a
                   header in the beat buffer equals the expected header of its line.
=================  ===========================================================================

Both proofs are k-inductions of depth 2 with smtbmc and bitwuzla. With
yices, the induction step of ``capture_writer.sby`` had not finished after 10
minutes, while bitwuzla closed it in 6 minutes on the same two cores. A
helper that placed each header on W after every data beat of its own line
was tried and left out, because its induction needs the ownership of every
data burst in the order queue, which the helpers above do not follow.

Note that the W stream is followed by beat numbers and by the header's
place among the lines, but the position of a header among the data beats of
later lines, the ``last`` flags and the pairing of W bursts with their
commands are not stated. They follow from the writer pushing every burst
into its command queue and its order queue in the same cycle, which these
proofs do not check. The bounded proof of the whole path and the unit test
``output_path`` check them for beamformed lines, and the top-level capture
tests for capture lines.

Delay state
-----------

Every pair's tap position, midpoint variable and pair term live in the two
register files of ``ubf_delay_engine``. Each pass reads both files at its slot
and writes the low part of P back in cycle 2 and the rest of the state in
cycle 8. The Delay generator specification, section Register file, requires
that the state read for a slot is the one written back for it one period
earlier, or the initialization load.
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
``ram_ports_of_pass``             Both files are read only by passes, at their own slot in
                                  the broadcast cycle, and written only at that pass's slot,
                                  the low part of P in stage 2 and the rest in stage 8.
``load_replaces_read``            A load for the lane takes the place of the tap position
                                  and midpoint term read in its pass.
``load_replaces_pair``            One cycle later the engine's P for that pass is the
                                  load's pair term.
``read_one_period_after_write``   Every read of the watched pair after its first one follows
                                  write-backs of that pair to both files, each made by the
                                  pass one period earlier.
``state_read_is_last_write``      The state word read for the watched pair is the last word
                                  written for it.
``pair_read_is_last_write``       Likewise for the low part of P in the other file.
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

``delay_idle.sby`` proves the rule for idle passes on the same harness, with
the register file read data cut to free values instead.

=============================  ===============================================================
Assertion                      Meaning
=============================  ===============================================================
``idle_pass_keeps_state``      A pass of the watched pair without a step and without a load
                               writes back K and h as read, with the offset and the
                               centre-move flag clear, and the top of P as the pass formed
                               it in stage 1.
``idle_pass_without_move``     The same pass forms P as read when the word read has no
                               offset and no centre move.
=============================  ===============================================================

The engine carries the same rule as its own immediate and concurrent
assertions, which run in every simulation of the engine. Those compare each
read with a shadow copy of the last write-back of its slot and check the age
of that write. The harness states the rule again because the units' own
assertions are outside the proofs.

As a check that the proof can fail, a copy of the engine that writes back to
the next slot was run in bmc mode, and ``ram_ports_of_pass`` failed at cycle
14.

The engine now adds the move term to P in stage 1 and selects a load's pair
term after that add, so the harness checks the load's pair term one cycle
later (``load_replaces_pair``) and takes the P of an idle pass from the
engine's ``pair_next_q``. Both proofs were run again alone with sby on that
engine and passed, ``delay_state.sby`` in 26 s and ``delay_idle.sby`` in
8 s, and ``make formal`` was not run again. In bmc mode a copy without the
load select failed ``load_replaces_pair``, and a copy without the sign
constant of the move term failed ``idle_pass_without_move``.

The proofs no longer check the pair term that an idle pass with a move
pending writes back (P plus its move term), and ``idle_pass_keeps_pair``,
which read the engine's ``delta_q`` that the trimmed engine no longer has,
was dropped. That add is checked only by the delay testbenches, through the
tap positions.

Results
-------

The table gives wall-clock times on two cores of the shared build machine
(cores 0 and 1, pinned with ``taskset``), each proof once run alone with sby
and once within one ``make formal BUILD=build FORMAL_JOBS=2`` run from the
repository root, which runs two proofs at a time. Layouts and other builds
kept the rest of the machine busy (load average 16 to 31 on 8 cores). Every
proof passed in both runs and ran on the proof build. The twins are the
concurrent SVA forms run in Verilator.

.. list-table::
   :header-rows: 1

   * - Property
     - Harness
     - Mode
     - Time alone, in ``make formal``
     - Concurrent twin (Verilator)
   * - Every channel-beam pair served exactly once per sample period
     - ``ubf_formal_beam_geometry`` (``beam_geometry.sby``, abc pdr)
     - proved, unbounded
     - 11 s, 16 s
     - ``g_slot_twin``, ``pairs_once_sva``, ``tag_fields_sva`` (``make formal-sim``)
   * - A buffer read never overtakes the write pointer nor reaches an overwritten sample
     - ``ubf_formal_sample_buffer`` (``sample_buffer.sby``, smtbmc yices)
     - proved, k-induction 20
     - 18 s, 33 s
     - ``valid_tap_in_ring_sva``, ``write_of_newest_frame_sva``, ``read_of_tap_words_sva``,
       ``taps_from_read_words_sva``, ``ram_read_write_apart_sva`` (``make formal-sim``)
   * - A valid tap returns the watched sample
     - ``ubf_formal_sample_buffer`` (``sample_buffer_data.sby``, smtbmc yices)
     - proved, k-induction 20
     - 79 s, 180 s
     - ``watch_held_in_ram_sva``, ``valid_tap_data_sva`` (``make formal-sim``)
   * - No output word lost or duplicated under backpressure
     - ``ubf_formal_output_path`` (``output_path.sby``, smtbmc bitwuzla)
     - bounded, 24 cycles, limit 3,600 s
     - 326 s with the present harness, unpinned. With the earlier B rule 186 s,
       331 s, and 544 s beside two busy jobs of the same priority on the same
       two cores
     - ``marker_once``, ``marker_caused``, ``marker_delivered``, ``aw_stable``, ``w_stable``
       (``make unit UNIT=output_formal``)
   * - Every output sample lands once in the beat and halfword of its place
     - ``ubf_formal_output_packer`` (``output_packer.sby``, smtbmc yices)
     - proved, k-induction 2, limit 900 s
     - 16 s, 7 s
     - none
   * - The output FIFO returns every beat once, in order and unchanged
     - ``ubf_formal_output_fifo`` (``output_fifo.sby``, smtbmc yices)
     - proved, k-induction 2, limit 900 s
     - 6.4 s, 3 s
     - none
   * - The output writer never reads an empty FIFO and passes the marker on once, with Doppler
       members and the reader's sums
     - ``ubf_formal_output_writer`` (``output_writer.sby``, smtbmc yices)
     - proved, k-induction 2, limit 1,800 s
     - 9.5 s alone, 10 s (190 s, 273 s before Doppler members)
     - none
   * - The AXI master sends every beat on W once, in order and never ahead of its AW, and answers
       every command in order
     - ``ubf_formal_axi_write`` (``output_axi_write.sby``, smtbmc yices)
     - proved, k-induction 2, limit 900 s
     - 7.6 s, not run in ``make formal`` with the present harness
     - none
   * - The accumulators cannot overflow
     - ``channel_sum_formal`` (``channel_sum.sby``, abc pdr)
     - proved, unbounded
     - 2 s, 2 s
     - ``accumulator_no_overflow`` in ``ubf_channel_sum`` (``make unit UNIT=channel_sum``)
   * - Shadow registers change only at firing boundaries
     - ``ubf_formal_regs`` (``regs.sby``, smtbmc yices)
     - proved, k-induction 4
     - 11 s, 21 s (10 s alone, not pinned, with the Doppler hold and check)
     - ``shadow_only_after_accept_sva``, ``shadow_only_on_commit_sva``,
       ``commit_pending_requested_sva``, ``hold_keeps_shadow_sva``,
       ``hold_keeps_commit_sva``, ``check_keeps_live_sva``,
       ``check_adds_no_commit_sva``, ``commit_state_pending_sva`` (``make formal-sim``)
   * - SHADOW_COMMIT pending as specified
     - ``ubf_formal_regs`` (``shadow_commit.sby``, smtbmc yices)
     - proved, k-induction 6
     - 9 s, 19 s (12 s alone, not pinned, with the Doppler hold and check)
     - ``commit_pending_matches_sva``, ``access_linked_sva`` (``make formal-sim``)
   * - The delay state read for a slot is its write-back of one period earlier or its load
     - ``ubf_formal_delay_state`` (``delay_state.sby``, smtbmc yices)
     - proved, k-induction 14
     - 47 s, 102 s
     - ``ram_ports_of_pass_sva``, ``load_replaces_read_sva``, ``load_replaces_pair_sva``,
       ``read_one_period_after_write_sva``, ``state_read_is_last_write_sva``,
       ``pair_read_is_last_write_sva`` (``make formal-sim``)
   * - A delay pass without a step or load keeps the state
     - ``ubf_formal_delay_state`` (``delay_idle.sby``, smtbmc yices)
     - proved, k-induction 14
     - 28 s, 58 s
     - ``idle_pass_keeps_state_sva``, ``idle_pass_without_move_sva``
       (``make formal-sim``)
   * - A compounding read never passes a write of an earlier line to its slot, and a history
       read of a filtered Doppler member never passes one to any of its history slots
     - ``ubf_formal_compound`` (``compound_order.sby``, smtbmc yices)
     - proved, k-induction 2, limit 1,200 s
     - 73 s alone, 70 s (61 s, 186 s before Doppler members)
     - ``read_never_passes_write_sva``, ``history_read_never_passes_write_sva``,
       ``read_only_accumulating_sva``, ``lines_link_sva``, ``read_queue_link_sva``,
       ``read_order_link_sva``, ``runs_link_sva``, ``read_command_link_sva``,
       ``history_link_sva`` (``make formal-sim``)
   * - History reads happen for T = 2 and 3, and reads and history reads after a hold
     - ``ubf_formal_compound`` (``compound_cover.sby``, smtbmc yices)
     - cover, depth 30, limit 1,200 s
     - 205 s alone, 227 s
     - the twin's counts of history reads for each T and after a hold
   * - A history read happens for T = 4
     - ``ubf_formal_compound`` (``compound_cover_taps4.sby``, smtbmc yices)
     - cover, depth 40, limit 1,200 s
     - 36 s alone, 41 s
     - the twin's count of history reads at T = 4
   * - The engine sends a filtered member's commands twice (raw, then the copy in the filtered
       block) and every other command once, in order, and answers each command once, a pair
       only with its second B response and both errors ORed
     - ``ubf_formal_output_doppler`` (``output_doppler.sby``, smtbmc bitwuzla)
     - proved, k-induction 2, limit 1,800 s
     - 69 s alone, 74 s
     - ``aw_in_order_sva``, ``copy_in_filtered_block_sva``, ``response_of_command_sva``,
       ``response_tag_sva``, ``response_error_sva``, ``commands_link_sva``,
       ``expect_link_sva``, ``contexts_link_sva`` (``make formal-sim``)
   * - Every beat of the Doppler path leaves on W once in its raw burst and, for a filtered
       member, once in place in its copy
     - ``ubf_formal_doppler_beats`` (``doppler_beats.sby``, smtbmc bitwuzla)
     - bounded, 21 cycles, limit 3,600 s
     - 1,056 s alone, 1,009 s
     - ``w_in_order_sva``, ``marker_caused_sva``, ``marker_in_place_sva``,
       ``marker_once_sva``, ``marker_delivered_sva`` (``make formal-sim``)
   * - Every capture beat granted leaves the writer once and in order, inside its line, and
       the header counts what was passed
     - ``ubf_formal_capture_writer`` (``capture_writer.sby``, smtbmc bitwuzla)
     - proved, k-induction 2, limit 3,600 s
     - 321 s
     - ``capture_grant_with_request_sva``, ``capture_beat_caused_sva``,
       ``capture_beat_in_order_sva``, ``capture_beats_delivered_sva``,
       ``capture_data_command_in_line_sva``, ``capture_header_command_last_sva``,
       ``capture_header_counts_sva``, ``capture_header_fields_sva``,
       ``fifo_write_order_sva`` (``make formal-sim``)
   * - A capture header is issued only after the last data response of its line and carries
       the final status
     - ``ubf_formal_capture_writer`` (``capture_marker.sby``, smtbmc bitwuzla)
     - proved, k-induction 2, limit 3,600 s
     - 258 s
     - ``capture_header_after_responses_sva``, ``capture_header_status_sva``
       (``make formal-sim``)

The rows of the Doppler ensemble (the compounding order proof and its two
cover runs, the writer proof with Doppler members, and the two proofs of the
engine's Doppler path) come from sby runs pinned to cores 0 and 1
(``taskset -c 0,1``), one after the other, while other work ran on the other
cores (load average 7 to 10, and 36 at the end of the last, bounded, run).
Their second figure comes from one ``make formal BUILD=build_df
FORMAL_JOBS=1`` run of every proof, pinned to cores 2 and 3 while the last of
those sby runs and other jobs ran beside it: all 21 proofs passed, in 35 minutes 15 s of wall-clock time at
a load average of 31 to 55 on 8 cores. The bounded ``doppler_beats.sby`` took
1,009 s of that and the bounded ``output_path.sby`` 63 s.

On the RTL in which the compounding reader's groups and the writer's bursts
share a small read buffer, the eight proofs whose files hold the reader or
the writer were run again in one ``make formal FORMAL_JOBS=2`` run, unpinned,
at a load average of 4 to 7 on 8 cores. All passed: ``capture_writer`` in
426 s, ``capture_marker`` 416 s, ``compound_cover`` 399 s (its four covers at
steps 18, 20, 25 and 26), ``output_path`` 133 s, ``compound_order`` 198 s,
``output_doppler`` 158 s, ``compound_cover_taps4`` 95 s (step 32) and
``output_writer`` 23 s. After the twin's split beat followed the new group
size, ``compound_cover``, ``compound_order`` and ``compound_cover_taps4``
passed once more in 395 s, 233 s and 74 s at a load average of 2 to 4.

The whole ``make formal`` run took 8 minutes 32 s of wall-clock time on the
two cores. Run alone one after another, the proofs take 7 minutes 32 s, of which
the output path takes 186 s.

The two capture writer proofs were added later still, and their times are
those of the writer with the registered grant. They come from sby runs pinned
to cores 0 and 1 (``taskset -c 0,1``), one after the other, while layouts and
a CI run kept the machine busy (load average 8 to 10 on 8 cores, with the CI
run on the same two cores). The ``capture_marker.sby`` run had a
``make formal-sim`` build beside it for its first 36 s. The CPU time of the
runs was 318 s and 239 s. Neither proof has been run within ``make formal``
yet. On the earlier writer, whose grant left in the cycle of the request,
the same proofs took 389 s and 273 s alone on the two cores.

The four proofs of the output path's pieces were added later, so their rows
come from other runs. The times alone are sby runs at ``nice`` 19 without
pinning (load average 13 to 17). The times in ``make formal`` come from one
``make formal BUILD=build FORMAL_JOBS=2`` run pinned to cores 0 and 1 at
``nice`` 19, while a layout at normal priority also ran on them (load average
20 to 25). All four passed in it, in an earlier form whose writer harness
excused the cycle of an overflow pulse from ``data_marker_delivered`` and
whose AXI master harness predates W leading AW. That run was stopped after
25 minutes, with the bounded output path proof at step 23 of 24 and the delay
state proof running, and five of the older proofs had not finished, so it
gives no total. The AXI master row and the first figure of the bounded
proof's row come from sby runs of the present harnesses at ``nice`` 19
without pinning (load average 9 to 17).

``tb_formal_twins`` (``make formal-sim``) runs 80,000 cycles with a reset
every 5,000, and fails if fewer than its minimum number of tag windows, valid
taps, shadow changes, watched delay-state reads, idle passes and loads were
checked, and likewise for compounding reads and reads after a hold, history
reads for each T and after a hold, history terms counted by the record,
history beats checked at the wall filter and those of them that a T = 4
member's second or a later history group brings (data beat 6 on), capture reads and ends, capture beats, headers,
bursts and grants after a stop, and copies, pair responses and marked beats
in both blocks of the Doppler path. Doppler members enter the compounding
order harness only in the second half of the run, so the first half keeps
the plain and accumulating traffic of the earlier twin. In the second half
most data bursts go to the oldest line still sending, and a frame gap mostly
falls on the next angle of the line before, because long members leave
fewer accumulating lines there. The capture writer, the Doppler members of
the compounding order harness and the two Doppler path harnesses draw from
generators of their own. The other harnesses still see other
stimulus than before, because Verilator draws the random initial values of
every variable from the generator of ``$urandom``, so any new variable moves
it. A run of ``make formal-sim`` on the present RTL checked 3,231 tag windows
with a step, 10,921 valid taps (69 of the watched sample), 252 shadow
changes, 1,073 compounding reads (506 of them after a hold on their slot), 58
lines continued from the slot record and 11 refused after a frame gap, 40, 88
and 329 history reads at T = 2, 3 and 4 (361 of them after a hold on a
history slot), 96 history terms counted by the record and 1,432 history
beats checked at the filter (1,144 of them from data beat 6 of a T = 4
member on), 4,967 reads of the watched delay pair, 1,225 idle passes and
1,670 loads, 804 capture reads and 79 capture ends (48 with OVERFLOW).
Through the writer it checked 14,144 capture beats on W and 1,450 capture
headers (232 with WRITE_ERROR and 168 without a block), with 968 cycles of a
request held for FIFO room, 314 capture bursts cut at a 4 KB boundary and 421
grants that arrived after the request had fallen at a stop. On the Doppler
path it checked 1,743 copies on AW, 1,724 pair responses (409 with an error)
and 11 marked beats that left in both blocks, two of them headers. The marked beat is given once between
resets, which keeps that last count small.

As a check that the capture writer's twins can fail, two broken copies of
the writer, kept outside the repository, were run in ``make formal-sim``'s
testbench. With a capture beat dropped when it arrives in the cycle after a
grant, ``capture_beat_in_order_sva`` and ``capture_header_command_last_sva``
fire. With the WRITE_ERROR of data responses never recorded,
``capture_header_status_sva`` fires. This check was made on the writer whose
grant left in the cycle of the request and has not been repeated with the
registered grant.

Not covered
-----------

The compounding order proof says nothing about the data that reads return,
the read buffer or the write path, which are left to the unit test, and it
does not check that a read leaves at all (its two cover runs show that
reads and history reads do). It takes the term of a history read from the
unit's read order and never its address; only the twin checks that a read
lies in the block of its slot. The read buffer's room is cut, so whether a
group of history bursts fits the buffer is outside it, and only the twin's
data check and the reader's assertions look at it. The proofs of the
compounding engine with Doppler members leave out accumulating lines, the
wall filter's arithmetic (the filter's data outputs are cut, and the
coefficients are h = [1, 0, 0, 0]), the filtered header's fields, the
history reads and the slot record, and check the beats of the
Doppler path only up to a bound. The slot coverage proof takes the
step sequence as given and does not include the sequencer. The four
output path proofs cover the bounded proof's properties without a bound, but
only for the data shape and line source of that proof (one marked halfword,
lines of one to three depths at decimation 1 on line slot 0), and inside the
writer the order of beats is followed only through the marked beat. The
sample buffer and delay state proofs run on the behavioural array
of ``ubf_ram_1r1w``, not on the macro mapping used for synthesis, which the
unit test ``ram_wrappers`` compares against an array model instead. The
delay state proofs do not check the values the search computes, which the
delay testbenches compare against their model. The capture writer proofs
write capture lines only, so they say nothing about the order rule between a
capture line and beamformed lines or ``line_in_flight_i``, which the unit
test ``output_path`` and the top-level capture tests check. Their stride is
zero, so the slot times stride product of the block address is not covered,
and the FIFO is cut, so they rest on ``output_fifo.sby`` for it. The units' own concurrent
assertions run in simulation only.
