Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete case,
and the plan was changed before the RTL was written. A second review of the
plan added rows S1 to S6. After the first build came out far over its area
and short of its accuracy on a sparse RF line, the delay generator and the
area budget were planned again and reviewed once more, which added rows R10
to R13. The second build was still a third over its area, so the delay search
was centred on the transmit move, the apodization index product was split,
compounding gained a record of the line slots written since reset, and a
further review of that plan added rows R14 to R17. The revised unit
specifications that came out of that work (the saturation counters behind a
request port, the compounding record and the centred delay search) were
reviewed once more against the requirements and the plan, which added rows V1
to V5. Before release, a read of the RTL and new tests written from the
specifications alone found three faults in the design itself, rows D1 to D3.
Raw channel capture, the first of the later features and part of release
1.0, was planned and reviewed by one reviewer with only the requirements and
the plan, which added rows R18 to R24. A review of the Doppler ensemble and
its wall filter added rows R25 to R29.

The last column names the test or run that covers the row. A top-level test
is a row of ``dv/top/tests.txt`` and runs with ``make top``, a unit test is a
folder of ``dv/unit`` and runs with ``make unit``, and a proof is a
``dv/formal/*.sby`` file and runs with ``make formal``. A cover point is a
cover property of ``dv/top/tb_cover.sv``, which ``make coverage`` requires to
be hit. Every test named here passes on main. The Verification plan, section
Doppler coverage, gives how the tests of rows R25 to R29 ran. Rows R13 and
R15 name synthesis runs, whose results are stated in the rows, and row R27
the whole-design run of the Synthesis document.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - Trigger k+1 accepted in the first legal period loads the new shadow set
       while firing k's last step is still in the lanes and its tail, header
       and partial reads are still in the output path. With the output base
       switched between two frame buffers, line k's tail and header land in
       the wrong frame, and its last slots use the new window table.
     - serious
     - A firing context (descriptor fields and every downstream setting) is
       captured at acceptance and travels with the line. The lanes switch at
       step 0, and the IQ demodulator and the writer read it through the
       context index carried in the tags.
     - Top-level tests ``back_to_back``, ``back_to_back_small``,
       ``settings_every_field`` and ``settings_every_field_small`` (every
       setting and descriptor field changed between firings at the smallest
       W + L).
   * - R2
     - Software rewrites the window table (about 66 APB writes, 3 to 5 us)
       while imaging. A trigger accepted part-way through gives one firing a
       half-new, asymmetric window, and nothing flags it.
     - serious
     - SHADOW_COMMIT. The live set is copied only at the first acceptance
       after software sets the bit, which then clears.
     - Unit test ``regs``; proofs ``regs.sby`` and ``shadow_commit.sby``;
       top-level test ``shadow_commit``.
   * - R3
     - ``rst_n`` alone during a write burst. After reset the next burst's
       beats complete the old burst, and stale B responses retire new bursts
       early.
     - serious
     - The AXI link is in the ``clk`` reset domain and its subordinate is
       reset with ``rst_n``. For a reset of the block alone, software clears
       ENABLE and waits for IDLE.
     - Top-level tests ``reset_core_mid_burst``, ``quiesce_idle``,
       ``reset_apb_mid_access`` and ``compound_reset`` (``rst_n`` in the
       middle of a read-add-write); unit tests ``apb_bridge`` and
       ``compound`` (reset in a read-add-write, then an angle of a new frame
       onto the same block).
   * - R4
     - The first angle of a compounded line is lost to a trigger overrun, so
       the next angle adds onto the previous frame's sum with a clean header.
     - serious
     - The header carries the frame number and angle index and is read with
       the partial sums. An accumulating firing that does not continue the
       same frame at the previous angle takes the partial sums as zero and
       flags ANGLE_SEQUENCE.
     - Top-level tests ``compound_overrun`` (first angle lost to a trigger
       overrun) and ``compound_skipped`` (first angle skipped with
       DESCRIPTOR_ERROR); unit test ``compound`` (a lost first angle and an
       accumulating angle 0 give ANGLE_SEQUENCE and no old data); proof
       ``compound_order.sby`` and its twin in ``make formal-sim`` (no read
       passes a write of an earlier line to its slot).
   * - R5
     - W + L of 40 periods against 64 for initialization. The last pairs load
       their start state at step 23 and stay wrong for the whole line.
     - serious
     - W + L below the initialization time is rejected at acceptance as
       DESCRIPTOR_ERROR, so initialization always ends before step 0.
     - Unit test ``sequencer`` (rejection of each field); top-level test
       ``init_minimum``.
   * - R6
     - The header is issued right after the last data burst, so an error
       response that returns later is missing from it. Waiting for those
       responses instead fills a 512-beat FIFO under a 2,048-cycle stall.
     - serious
     - The header is held aside until every data burst of its line has its B
       response, without blocking the next line. The FIFO is 768 beats, and
       the Output path specification states the sizing case.
     - Top-level test ``compound_sizing`` (the sizing case of the Output
       path specification, no lost sample); unit test ``compound`` (its
       sizing phase); unit test ``output_path`` (an error in a data burst
       reaches its header, a stall without loss); top-level tests
       ``axi_write_error``, ``compound_write_error`` and ``fifo_overflow``.
   * - R7
     - A proof build with four slots per period cannot hold the delay
       engine's update loop, which is one sample period long.
     - serious
     - The proof build keeps sixteen slots, twelve of them idle.
     - The proof build elaborates in ``make elab``, and ``make formal`` runs
       every proof on it, among them ``delay_state.sby`` and
       ``delay_idle.sby`` on the delay engine. Unit test ``delay_proof`` runs
       the delay generator of the proof build against its model.
   * - R8
     - Plane wave steered 30 degrees into unsteered receive lines. The read
       point falls 549 samples behind over 8,192 steps and leaves the ring.
     - serious
     - Step pacing with a step rate S of at most 1.0, together with the
       programmable range step of row S1. Idle periods advance nothing.
     - Unit test ``delay_large`` (paced lines, plane waves at 30 degrees);
       top-level tests ``plane_wave_30``, ``plane_wave_30_small`` and
       ``plane_wave_30_long`` (8,192 steps, the longest line the top-level
       simulation runs), each with no WINDOW_ERROR.
   * - R9
     - Focused line from n0 = 0 with the beam on an element. At step 0 tap
       q - 1 lies before capture opening, so every normal line raises
       WINDOW_ERROR.
     - medium
     - Validity depends on the ring contents alone. Samples from before
       capture opening are real samples.
     - Unit test ``sample_buffer``; top-level tests ``start_depth_0``,
       ``start_depth_0_small`` and ``skin_on_element``, each with no
       WINDOW_ERROR.
   * - S1
     - Step pacing can only slow the read point. With r = n / 2 the delay of a
       30 degree plane wave grows 0.933 samples per step, so no S of at most
       1.0 keeps it in the ring, and the shipped builds have no slot to spare
       for faster stepping.
     - serious
     - The descriptor carries a range step dr (up to 1.0 sample), common to
       the angles of a frame. With dr of at least 0.536 the delay grows by at
       least one sample per step and pacing then matches it. The delay search
       covers a change of up to dr per step, and software scales the NCO step
       by dr.
     - Unit test ``delay_large`` (plane waves at 30 degrees with matched dr
       and S); top-level tests ``plane_wave_30`` and ``plane_wave_30_long``.
   * - S2
     - After a first angle truncated by overflow, the next angle accepts the
       old frame's data beyond the valid length and reports the full length
       as valid.
     - serious
     - Partial sums at or beyond the stored valid length are taken as zero,
       and each new header carries the smallest valid length of the angles so
       far. This is part of the compounding engine.
     - Top-level test ``compound_truncated``; unit test ``compound`` (a
       first angle cut by overflow, then two angles that count the beats past
       the stored length as zero and keep the shorter length in their
       headers).
   * - S3
     - With a free-running slot counter, channel B's strobe two cycles after
       channel A's can fall into the next period and shift B by one sample
       without any error.
     - serious
     - The timebase starts from the first strobe after reset and places the
       period boundary half a period away from it. The ingress accepts a
       strobe only inside a window around that phase and raises ALIGN_ERROR
       for one outside it.
     - Unit test ``ingress`` (skewed strobes at several reset phases).
   * - S4
     - Two-angle compounding with ENABLE cleared between angles: the ignored
       triggers do not advance a frame number driven by accepted firings, so
       the next accepted angle joins seconds-old data.
     - serious
     - The sequencer reads the descriptor of every trigger, accepted, ignored
       or skipped, and advances the frame number on its frame-end flag.
     - Top-level test ``compound_disabled`` (ENABLE cleared between two
       angles); unit test ``sequencer`` (frame counting across ignored
       triggers); unit test ``compound`` (an accumulating angle whose frame
       number has moved on takes zero partial sums and flags
       ANGLE_SEQUENCE).
   * - S5
     - Eight beams, IQ, D = 8, N = 256, and a 70 us AXI stall. Eight lines
       wait while the FIFO still has space, but only four contexts exist, so
       a context is overwritten or lost without an error.
     - serious
     - A context is reserved at acceptance and freed after the header's B
       response. A trigger that finds none free is skipped and reported as
       CONTEXT_FULL.
     - Unit test ``sequencer`` (context reservation and release); top-level
       tests ``context_full`` (three triggers skipped, releases in cycles
       t + 3 and t + 4 of a trigger) and ``context_release`` (pulses in
       cycles -1 and -2 of the header's B handshake).
   * - S6
     - A descriptor whose delays leave the ring is said both to be rejected at
       acceptance and to run with WINDOW_ERROR, and the rejection has no
       hardware behind it.
     - medium
     - The ring-fit rejection is removed. Such a firing runs, and its taps
       outside the ring contribute zero with WINDOW_ERROR.
     - Unit test ``sample_buffer`` (taps outside the window); proof
       ``sample_buffer.sby``.
   * - R10
     - A line that starts at depth 0 on an element has d = 0, K = 0,
       Y = -1/2 and h = -1/4, which is a correct state, but a test on h
       alone calls it too high. At step 1 (d = 0.5, 16 T = 8) h = -8.25
       reads as both too high and too low. If the downward move wins, K runs
       to -63 and keeps falling, the centre element reads wrong samples for
       about 100 steps and then contributes zero with WINDOW_ERROR.
     - serious
     - The search decides with the sign of Y as well as that of h (in the
       engine, Z = -Y). K is too high when Y > 0 and h < 0, too low when
       Y <= -1 or h >= 2Y + 1, and correct otherwise.
     - Unit tests ``delay_large``, ``delay_small`` and ``delay_proof``
       (beams on elements from n0 = 0, and beams a few LSB beside them);
       top-level tests ``skin_on_element`` and ``skin_off_element``.
   * - R11
     - Initialization writes the start state of one pair in its slot while
       the loop writes back another pair through the single write port. A
       period later the loop writes the first pair's old state over the new
       one, so some pairs start the line with the previous firing's K, h and
       R. These are valid ring positions, so nothing is flagged.
     - serious
     - The initialization result replaces the write-back data in its pair's
       slot, and the loop's own write-back stores it, so the register file
       has one writer.
     - The one-writer assertions of ``ubf_delay_engine``, which run in the
       unit tests ``delay_large``, ``delay_small`` and ``delay_proof`` and in
       every top-level test; proofs ``delay_state.sby`` and
       ``delay_idle.sby`` and their twins in ``make formal-sim``; top-level
       tests ``back_to_back`` (each firing triggered in the first period after the
       previous line's last step, with new settings) and ``init_minimum``
       (a firing at the smallest W + L after a skipped one).
   * - R12
     - An accuracy check against the delay of the programmed fields cannot
       see the rounding of those fields. A 30 degree plane wave with
       dr = 0.54 over 6,760 steps, with T1 rounded to 2^-17, drifts 0.021
       sample by the last step. About a third of the deep taps are then more
       than 1/32 off, while the check against the fields reports all of them
       within.
     - serious
     - The reference is the double-precision delay of the programmed image
       grid with the physical probe pitch and transmit terms. The fields
       that stand for physical values (pitch, T0, dT0, T1) are sized from an
       error budget of 2^-17 sample over the longest line, and the rounding
       that h accumulates is bounded in the Delay generator specification,
       section Error budget.
     - Unit tests ``delay_large``, ``delay_small`` and ``delay_proof``
       (geometries from physical values, rounded into the fields as software
       would, over lines up to 32,767 steps, with the largest error and the
       share within 1/32 printed); the model self-check ``model_selftest``
       in ``make test`` (field rounding and delays of every top-level case
       within the budget); top-level test ``plane_wave_30_long``.
   * - R13
     - The delay engine's share of 5,000 cells per lane has no margin. A
       recount at the widths that R12 needs gives 5,900 to 6,200 cells per
       lane, which puts the large build at 900,000 to 920,000 cells.
     - serious
     - One decision variable per move, decided on sign bits, and R updated
       once per step and read late. The share is 5,500 cells, and a trial
       engine at the real widths is synthesized before the other shares are
       settled.
     - ``make synth-unit UNIT=ubf_delay_engine``. The engine of this row
       measured about 12,800 cells against its share of 5,500. It was
       replaced by the centred engine of row R15, which measures 5,333
       cells after its trims.
   * - R14
     - The pair term P is added to h at every step and is itself a running
       sum of c times the search offset, with c = 32 T1 - 2 m_c. If c is
       rounded to the 2^-24 step of h, the error of h grows with the square
       of the line length. A 30 degree plane wave with dr = 0.5 on the
       on-axis element over 32,767 steps puts h off by about 82, which moves
       the decision point by 1.3 times the whole 2^-17 sample budget.
     - serious
     - c is held at the full fraction of T1, which lies on the grid of h, so
       P and its updates are exact, and so is every running sum of the beam
       broadcast. Only terms added fresh at each step are rounded.
     - Unit tests ``delay_large``, ``delay_small`` and ``delay_proof``
       (plane waves at 30 degrees with dr of 0.54 and 3/4 over 32,767
       steps, T1 of zero, negative and at the field ends). Every tap
       position equals the exact rounding of the programmed fields, and the
       largest error before the rounding is 1.5e-6 sample.
   * - R15
     - The delay engine's share of 5,500 cells is below a recount of the
       centred engine (about 5,970 cells), and the budget total kept a margin
       of 3,000 cells.
     - serious
     - The engine's share is 6,000 cells, the interpolator, buffer glue, IQ
       and output shares are set to their measured figures, and the engine
       is synthesized alone before the rest is trimmed. The whole-design run
       is the figure that counts.
     - ``make synth-unit UNIT=ubf_delay_engine`` gave 6,148 cells, 148 over
       the share, and gives 5,333 cells after the trims of the Synthesis
       document, section Inside the lane. ``make synth SYNTH_BUILD=large``
       gives the whole large build, 812,442 cells (Synthesis, section Whole
       design).
   * - R16
     - A check of the header in memory alone cannot see a line block left
       from before a reset of the block, because the frame number restarts
       at 0. Frame 1 at base B1 writes angle 0 of slot 5, then ``rst_n``,
       then frame 0 at base B0 writes slot 5. In frame 1 at B1 the first
       angle of slot 5 is skipped, and angle 1 reads the header that B1 kept
       from before the reset (frame 1, angle 0), passes the check and adds
       onto the old sums without a flag.
     - serious
     - The compounding engine keeps a record of the last write to every line
       slot since reset (valid bit, low bits of the frame number, angle
       index) in a RAM, cleared by a sweep after reset while busy is
       asserted. An accumulating firing continues a line only if both the
       record and the header read from memory show the same frame at the
       previous angle.
     - Top-level tests ``compound_stale_header`` (a matching header left from
       before ``rst_n``), ``compound_ping_pong`` (two buffers with a lost
       first angle) and ``compound_sweep_trigger`` (a trigger in the first
       cycle after reset and one accepted during the sweep); unit test
       ``compound`` (record phase).
   * - R17
     - The window index floor(32 (u + 1)) puts u = +k/32 into entry 32 + k
       but u = -k/32 into entry 32 - k, whose mirror is not 31 - k. With a
       minimum aperture of eight pitches every element lies on a bin edge,
       the pair at one pitch either side reads entries 36 and 28, and the
       edge pair reads entry 0 on one side and weight zero on the other.
     - minor
     - The index is taken by sign and magnitude, 32 + floor(32 abs(u)) for
       u >= 0 and 31 - floor(32 abs(u)) for u < 0, with weight zero for
       abs(u) >= 1.
     - Unit test ``apodization`` (bin edges on both sides of the centre and
       mirrored pairs with a symmetric window, against the direct product);
       top-level test ``apodization_bin_edges``. The case uses h_min of
       4095/16 samples, because the specified gain is strictly below 1/h, so
       a power-of-two h_min gives gain_mant 4095 and puts no element on a bin
       edge.
   * - R18
     - A capture accepted at W = 0 right after a beamforming firing's last
       step, with m = 0 at position 7 of its block. The last step's pairs in
       slots 4 to 15 still read the rings in the first cycles of the trigger
       period while the reader reads the first block, and the previous line's
       last beats are still in the channel sum and the IQ demodulator, so
       either line can lose data and the FIFO can interleave the two lines.
     - serious
     - The reader makes no ring read until the last output sample of every
       earlier line has reached the output writer, and the writer grants the
       capture's first block only once the earlier line's last beat is in the
       FIFO. The rings keep m = 0 exact while it waits (Interface
       specification, section Raw channel capture).
     - Top-level tests ``capture_after_line`` (a capture at W = 0 after each
       of eight beamformed lines, m = 0 at every block position),
       ``capture_positions`` and ``capture_behind_full_fifo``; unit test
       ``capture``.
   * - R19
     - A reader at exactly the large build's fill rate of 96 bits per cycle,
       N = 4,000 with eight 2,048-cycle stalls 12 us apart. Each stall leaves
       1,024 cycles of lag in the ring that never shrinks, and the eighth
       passes the ring, so the capture ends in OVERFLOW where a beamformed
       line survives.
     - medium
     - The reader reads up to two lanes per cycle from different groups and
       feeds the port at 128 bits per cycle, so the lag drains at 32 bits
       per cycle.
     - Top-level tests ``capture_stalls`` (a 2,048-cycle stall every 480
       periods, no lost sample), ``capture_behind_full_fifo`` (a reader
       held behind a full FIFO under random readiness, no OVERFLOW) and
       ``capture_drain_overrun`` (a 2,048-cycle stall of AW and W before a
       capture opens, nothing lost).
   * - R20
     - Dead-element mask committed off for a capture at W = 0. If the settings
       of the ring's samples switched at acceptance, the samples before m = 0
       and those in the ingress pipeline would be processed under the old
       mask, and the model's ring sample would be undefined there.
     - medium
     - The dead mask is applied by the reader from the firing's own shadow
       set, so every sample of a capture is processed under the firing's own
       mask. The DC shift and the test pattern are live settings applied per
       frame as the Ingress specification gives, and the model follows both.
     - Top-level tests ``capture_mask_commit`` and ``capture_patterns``.
   * - R21
     - Beamform k, capture k + 1, beamform k + 2. If the IQ demodulator took
       the next context entry at a line's first sample, line k + 2 would take
       the capture's entry, with its mode, decimation and gain, and every
       later line would be one entry off.
     - medium
     - Every context entry carries the capture bit. A capture line never
       reaches the IQ demodulator, which takes the context named by each
       sample's tag, and a capture line clears the compounding record of its
       slot.
     - Top-level test ``capture_between`` (other mode, window, base and dead
       channels on each side, and an accumulating angle onto the capture's
       slot) and ``settings_every_field``.
   * - R22
     - Proof build: a capture makes 3 beats per 128 cycles, so one 256-beat
       burst takes about 10,900 cycles and no bounded proof reaches a burst
       end or a 4 KB boundary of the widened write side.
     - medium
     - The capture burst length and the outstanding write bursts are
       configuration fields, 4 beats and 2 bursts in the proof build.
       Simulation covers 256-beat bursts.
     - The capture proofs of ``make formal`` on the proof build (Formal
       proofs); top-level tests ``capture_rate`` and ``capture_longest`` with
       256-beat bursts.
   * - R23
     - N = 32,767 with m = 0 at position 2 or later needs 4,097 blocks
       (393,312 beats, 6.3 MB). With a 12-bit block count, whether
       N = 32,760 fits would depend on the trigger's timing.
     - minor
     - A 13-bit block count, a 20-bit beat count, and OUTPUT_STRIDE of 32
       bits. N alone decides acceptance.
     - Top-level test ``capture_longest`` (p = 0 with 4,096 blocks and p = 7
       with 4,097).
   * - R24
     - Every lane reading the broadcast word pair: reading block b of channel
       0 just after lane 0's write slot reads the odd word that a later
       group's lanes write in that same cycle, against the buffer's rule that
       a word is never read in the cycle it is written.
     - minor
     - Only the addressed lane enables its read, and a lane's block is read
       only after its last sample has been written in that lane.
     - The sample buffer's assertions ``write_never_meets_read`` and
       ``capture_block_written`` and the RAM wrapper's
       ``read_write_collision``, on in every capture test (the top-level
       build runs with ``--assert``); unit tests ``capture`` and
       ``sample_buffer``.
   * - R25
     - Interleaved ensembles A and B, E = 8, T = 3, canceller [1, -2, 1]. A
       gain change committed while the probe scans lands at the next
       acceptance, B3. For stationary clutter c, B3 gives c instead of 0 and
       B4 gives -c, and A4 and A5 do the same. These four filtered lines
       carry the whole clutter and pass every check. A compounded frame
       mixes settings between its angles in the same way.
     - serious
     - The descriptor bit ``hold_commit`` keeps a pending SHADOW_COMMIT
       pending through its firing's acceptance, so software lets commits
       land at frame starts. An applied commit starts a new run of the slot
       record, so no history term or partial sum formed under other settings
       counts. It is taken as zero and the line is flagged ENSEMBLE_SEQUENCE
       or ANGLE_SEQUENCE (Interface specification, section Settings across
       an ensemble).
     - Top-level tests ``doppler_commit_interleaved`` (a commit inside an
       interleaved ensemble without HOLD_COMMIT, which flags exactly B2, B3,
       A3 and A4), ``doppler_commit_held`` (the same commit held to the next
       frame, every line clean), ``doppler_commit_compound`` (a commit inside
       a compounded frame, with and without the hold),
       ``doppler_descriptor_errors``, ``random_doppler_small`` and
       ``random_doppler_interleaved_small``; unit tests ``regs``,
       ``sequencer`` and ``compound`` (interleaved phase); cover point
       ``c_ensemble_sequence_commit`` of ``make coverage``.
   * - R26
     - T = 2, [1, -1], N = 1,024 (512 data beats). A long stall makes member
       3 overflow after 300 beats. Member 4 counts it as history, so its
       beats 301 to 512 are y = x4, the whole clutter, with 512 valid beats
       and no flag. A write error on member 3's data reaches up to T - 1
       filtered lines unflagged in the same way.
     - serious
     - A counted history line with fewer valid beats than the line flags
       ENSEMBLE_SEQUENCE, and its term is zero past its valid count. The
       OVERFLOW and WRITE_ERROR flags of a counted history line are carried
       into the filtered header (Interface specification, section History
       terms).
     - Top-level tests ``doppler_overflow_history`` (member 3 overflows,
       member 4's filtered header carries OVERFLOW and ENSEMBLE_SEQUENCE),
       ``doppler_write_error_history`` (SLVERR on a raw data burst of member
       2, WRITE_ERROR carried into members 3 and 4) and
       ``doppler_filtered_write_error``; unit test ``compound`` (errors
       phase); cover points ``c_ensemble_sequence_short``,
       ``c_doppler_response_raw_error`` and ``c_doppler_response_copy_error``
       of ``make coverage``.
   * - R27
     - The cell budget did not hold the feature. A 16-beat filtered burst in
       flip-flops takes about 4,000 cells, and at T = 4 each beat needs 32
       products.
     - serious
     - Two multipliers in the wall filter, so a beat takes 4T cycles. A
       Doppler firing needs decimation 4 or 8 and is rejected with
       DESCRIPTOR_ERROR otherwise. The filtered-burst buffer holds two bursts
       in a register-file macro. The feature has a budget of about 7,000
       cells, and the lane's delay engine, apodization and interpolator are
       trimmed to their shares.
     - ``make synth SYNTH_BUILD=large`` within the 900,000 cells of the
       requirements (Synthesis, section Whole design, which gives the
       feature's cells against its budget). Top-level tests ``doppler_rate_t4``,
       ``doppler_rate_t2`` and ``doppler_rate_t4_small`` (the rate at 4T
       cycles a beat with 2 us latencies and a 2,048-cycle stall, no lost
       sample) and ``doppler_descriptor_errors`` (decimation 1 and 2
       rejected); unit test ``wall_filter``; cover point
       ``c_doppler_store_full`` of ``make coverage``.
   * - R28
     - T = 4, members back to back. A reader that fetches each history line
       ahead on its own fills the read buffer with slots s - 2 and s - 3
       while s - 1 waits for member 4's header response. The filter needs
       beat 0 of all three, and the engine hangs.
     - medium
     - The history lines are read in lockstep by beat range. A group of
       bursts covers the same beats of every history line and is issued
       only when all of them are readable and the buffer has room for all
       (Interface specification, section Where Doppler requests meet).
     - Top-level test ``doppler_back_to_back_t4`` (T = 4 at the smallest
       W + L, 256 data beats a line, 2 us latencies, a hang stops it at the
       cycle watchdog); unit test ``compound`` (load phase, which checks
       that every group reads the same beats of each history line); cover
       points ``c_doppler_history_not_readable`` and
       ``c_doppler_history_no_room`` of ``make coverage``; the
       compounding-order proof ``compound_order.sby``, whose lines may be
       Doppler members with T = 2 to 4, with its cover runs
       ``compound_cover.sby`` and ``compound_cover_taps4.sby``.
   * - R29
     - T = 2, E = 8, N = 64, the smallest W + L, a firing every 3.4 us at
       2 us latencies. Each member waits for the previous member's data
       responses, its header response and its own history read, so one
       member finishes every 6 us. The four line contexts fill, and member 7
       is skipped with CONTEXT_FULL.
     - medium
     - The Interface specification, section Smallest firing period, gives
       the smallest firing period of an ensemble without interleaving at
       2 us latencies.
     - Top-level tests ``doppler_period_smallest`` (sixteen members at that
       period, no CONTEXT_FULL and no lost sample) and
       ``doppler_period_short`` (a shorter period, where the model predicts
       the skipped member); unit test ``compound`` (period phase).
   * - V1
     - An APB access that the core has already answered when ``rst_n``
       falls, while the acknowledge is still crossing to ``pclk``, ends with
       PREADY and PSLVERR = 0, but the held answer was cleared by the core
       reset. A read then returns 0 with OKAY, and a write to an unmapped
       address reports OKAY. (The case first put forward, an access cut
       before its answer, ends with PSLVERR in the RTL, because the wait
       compares the acknowledge with the phase that the ``presetn`` domain
       expects.)
     - medium
     - The held answer (read data and error bit) is kept out of the core
       reset and changes only with a new acknowledge, which an assertion
       checks. The Interface and Register specifications state which cut
       accesses can still complete normally.
     - Unit test ``apb_bridge`` (``rst_n`` during reads and writes with both
       request phases, swept across the acknowledge crossing); it fails on
       the previous bridge. Top-level test ``reset_apb_mid_access``.
   * - V2
     - The wait for a saturation count was given as 16 cycles in the
       Register specification and 17 in the Ingress specification. A request
       for channel 0 that arrives in its own stage-2 slot is answered 17
       cycles later.
     - minor
     - The acknowledge bound is stated once (17 cycles after the request
       rises), and the register access wait is derived from it.
     - Unit tests ``ingress`` and ``regs`` (the count model answers 1 to 17
       cycles after the request, forced to both ends).
   * - V3
     - After ``rst_n`` with memory kept, the first angle of slot 5 overflows
       the FIFO after 300 of 1,280 beats and its header write gets SLVERR,
       so the header in memory is still a clean one from before the reset
       (frame 0, angle 0, 1,280 valid beats). The record says frame 0, angle
       0 too, so angle 1 continues the line and adds onto 980 beats from
       before the reset, with a clean final header.
     - medium
     - A line whose header write gets an error response is never continued.
       If no later line of its slot has opened, its record entry is cleared
       through the record's own read and write-back slots, ahead of the
       lookups. If the next line of the slot is already open and held, that
       line is marked as not continuing and takes zero partial sums with
       ANGLE_SEQUENCE.
     - Unit test ``compound`` (header-error phase: a header error across a
       reset over a matching block, and one with the next two angles already
       held behind it); it fails on the previous engine.
   * - V4
     - The frame number in the record and the header is 16 bits. A slot last
       written exactly a multiple of 65,536 frames earlier, at the same
       address, still matches when the first angle of the new frame is lost.
     - minor
     - The record keeps a 16-bit run number in place of the frame number,
       and an entry counts only within its own run. A line starts a new run
       when its frame number differs from that of the line before it, or
       when the sequencer has counted 65,536 or more frame advances since
       the previous accepted firing, that firing's own frame end included,
       and set ``frame_gap`` in its line context, which covers a gap with
       no line while the frame number wraps (ENABLE clear for 6.5 s with
       triggers at 10 kHz). A scrub in the record's idle cycles clears every
       entry of an older run at most 512 runs after it ended (one pass of at
       most 2,560 cycles), far short of the 65,536 runs that would make it
       match again.
     - Unit test ``compound`` (the frame wrap phase, which fails on the
       engine that kept the frame number, and whose slot 60 sends a line
       with ``frame_gap`` set after 65,536 frames with no line); unit test
       ``sequencer`` (``frame_gap`` after 65,535, 65,536, 65,537 and 131,072
       advances, the count's restart at an accepted firing and the firing's
       own frame end); ``make formal-sim`` (the record's outcome at every
       lookup against a shadow of the run rule, with ``frame_gap`` set at
       random); the assertions ``frame_gap_new_run``,
       ``same_frame_same_run``, ``record_run_recent`` and
       ``record_current_when_settled`` in every simulation of the engine.
   * - V5
     - sin_theta (signed Q1.12) had no descriptor check. At sin_theta = 1.5,
       r = 66.5 and a = 100 samples the squared distance is negative, the
       initialization's square root wraps, and the line reads wrong samples
       with no WINDOW_ERROR. Between 0.998 and 1 the distance reaches zero
       mid-line and the error budget no longer holds.
     - medium
     - A descriptor with abs(sin_theta) above 4088 (0.998) is rejected as
       DESCRIPTOR_ERROR. The Formats section of the Delay generator
       specification now bounds abs(x_b) by 2^14 and d by 29,696 for
       descriptors that pass the checks.
     - Unit test ``sequencer`` (4088 accepted, 4089 rejected, both signs and
       the field ends); top-level test ``sin_theta_limit``; the model
       self-check ``model_selftest``; the random tests, in which about one
       drawn firing in eight fails an acceptance check (``random_4`` draws
       sin_theta = -4089).
   * - D1
     - The AXI master raised WVALID only after the AW handshake of its burst.
       A subordinate that waits for WVALID before it raises AWREADY, as AXI4
       allows, never takes a burst, and the output path hangs with AWVALID
       high and WVALID low.
     - high
     - The beats of the burst on AW may go out while AWVALID waits for
       AWREADY. A flag holds W once a whole burst has gone ahead of its
       address, so data stays in address order and the credit never goes
       negative (Output path specification, section AXI master).
     - Unit test ``axi_master`` (its second phase raises AWREADY one cycle
       after WVALID); unit tests ``output_path`` and ``compound``, whose
       memories count beats sent ahead of their address; proofs
       ``output_axi_write`` (``w_after_address``) and ``output_path``.
   * - D2
     - STATE.IDLE looked at the sequencer, the delay initialization, the
       output writer, the compounding engine and the AXI master. A firing
       stops being busy at the end of its last step's period, so for a short
       line IDLE read 1 for 63 cycles while its samples were still in the
       lanes, the channel sum and the IQ demodulator. Software that resets
       the block on IDLE loses that line.
     - high
     - A flag per line context is set on the edge that takes the line's last
       step and cleared when its last sample reaches the output writer, and
       IDLE also needs every flag clear (Interface specification, section
       Clocks and resets).
     - Top-level test ``idle_short_line``; the assertion
       ``idle_means_no_sample`` in every top-level simulation.
   * - D3
     - A compounded line that ends in the middle of a beat kept the older
       angles' sum in the padding halfwords of its last beat, where the
       Interface specification puts zeros. A later, longer angle of the same
       slot then added that stale sum to its own samples (5,124 against 636
       at depth 81 of angle 11 in the failing case).
     - high
     - The compounding engine writes zeros into the halfwords of a line's
       last beat that lie past its length (Output path specification,
       section Compounding engine, step 4).
     - Top-level test ``compound_mixed_lengths_small``.
