Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a concrete case,
and the plan was changed before the RTL was written. A second review of the
plan added rows S1 to S6. The last column names the test or run that covers
the row. Every test named here passes on main. Where no test exists yet,
because the unit is not built, the row says so.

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
     - Top-level tests ``back_to_back`` and ``back_to_back_small``.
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
     - Top-level tests ``reset_core_mid_burst``, ``quiesce_idle`` and
       ``reset_apb_mid_access``; unit test ``apb_bridge``.
   * - R4
     - The first angle of a compounded line is lost to a trigger overrun, so
       the next angle adds onto the previous frame's sum with a clean header.
     - serious
     - The header carries the frame number and angle index and is read with
       the partial sums. An accumulating firing that does not continue the
       same frame at the previous angle takes the partial sums as zero and
       flags ANGLE_SEQUENCE.
     - Unit test ``compound`` (a first angle that never reached memory, a
       frame that moved on and an accumulating angle 0 each give
       ANGLE_SEQUENCE and no old data, and the next angle carries the flag);
       proof ``compound_order.sby`` and its twin in ``make formal-sim`` (no
       read passes a write of an earlier line to its slot).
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
     - Unit test ``output_path`` (error in a data burst reaches its header,
       stall without loss); top-level tests ``axi_write_error`` and
       ``fifo_overflow``.
   * - R7
     - A proof build with four slots per period cannot hold the delay
       engine's update loop, which is one sample period long.
     - serious
     - The proof build keeps sixteen slots, twelve of them idle.
     - The proof build elaborates in ``make elab``, and ``make formal`` runs
       the slot-map, sample-buffer, shadow-set, accumulator and output proofs
       on it (outside CI).
   * - R8
     - Plane wave steered 30 degrees into unsteered receive lines. The read
       point falls 549 samples behind over 8,192 steps and leaves the ring.
     - serious
     - Step pacing with a step rate S of at most 1.0, together with the
       programmable range step of row S1. Idle periods advance nothing.
     - Unit test ``delay_large`` (idle periods leave the state unchanged);
       top-level tests ``plane_wave_30`` and ``plane_wave_30_small``.
   * - R9
     - Focused line from n0 = 0 with the beam on an element. At step 0 tap
       q - 1 lies before capture opening, so every normal line raises
       WINDOW_ERROR.
     - medium
     - Validity depends on the ring contents alone. Samples from before
       capture opening are real samples.
     - Unit test ``sample_buffer``; top-level tests ``start_depth_0`` and
       ``start_depth_0_small``.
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
       and S); top-level test ``plane_wave_30``.
   * - S2
     - After a first angle truncated by overflow, the next angle accepts the
       old frame's data beyond the valid length and reports the full length
       as valid.
     - serious
     - Partial sums at or beyond the stored valid length are taken as zero,
       and each new header carries the smallest valid length of the angles so
       far. This is part of the compounding engine.
     - Unit test ``compound`` (a first angle cut by overflow, then two
       angles that count the beats past the stored length as zero and keep
       the shorter length in their headers).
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
     - Unit test ``sequencer`` (frame counting across ignored triggers);
       unit test ``compound`` (an accumulating angle whose frame number has
       moved on takes zero partial sums and flags ANGLE_SEQUENCE).
   * - S5
     - Eight beams, IQ, D = 8, N = 256, and a 70 us AXI stall. Eight lines
       wait while the FIFO still has space, but only four contexts exist, so
       a context is overwritten or lost without an error.
     - serious
     - A context is reserved at acceptance and freed after the header's B
       response. A trigger that finds none free is skipped and reported as
       CONTEXT_FULL.
     - Unit test ``sequencer`` (context reservation and release).
   * - S6
     - A descriptor whose delays leave the ring is said both to be rejected at
       acceptance and to run with WINDOW_ERROR, and the rejection has no
       hardware behind it.
     - medium
     - The ring-fit rejection is removed. Such a firing runs, and its taps
       outside the ring contribute zero with WINDOW_ERROR.
     - Unit test ``sample_buffer`` (taps outside the window); proof
       ``sample_buffer.sby``.
