Verification plan
=================

Unau-BF is checked at three levels. Unit tests run one unit or a small group
of units against a model written inside their testbench. Top-level tests run
``ubf_top`` against a transaction-level reference model in Python and NumPy,
which simulates the echoes of point scatterers and speckle on one physical
probe, beamforms them in double precision and writes the expected line
blocks. Formal proofs on the proof build cover ordering and ownership rules
that simulation reaches only by chance. The testbenches and the model are
written from the specifications alone, and no expected value is taken from
the design.

``make check`` runs lint, elaboration, ``make test``, ``make coverage``,
``make formal``, ``make formal-sim`` and ``make mutants``. ``make test`` runs
every unit test, the model self-check and every row of ``dv/top/tests.txt``. A test that is
known to fail stays in the suite and is listed with its reason in
``dv/known_issues.txt``.

Reference model
---------------

The model lives in ``dv/model`` and needs only Python 3.11 and NumPy.

=====================  =============================================================
File                   Contents
=====================  =============================================================
``formats.py``         Builds, field formats, register map, descriptor packing, the
                       shadowed settings
``echo.py``            Probe, pulse and scatterers (still or moving axially between
                       firings), pulse-echo simulation of the linear array and the
                       AFE quantization
``beamformer.py``      DC removal, delay, ring window, interpolation, apodization,
                       channel sum, IQ demodulation and output scaling
``fixed_point.py``     Bit-exact twin of the datapath
``sequencer.py``       Live and shadow register sets, trigger acceptance, descriptor
                       checks, line contexts, frame numbering
``line_block.py``      Expected header words, header masks and output samples
``compound.py``        Compounding of the angles in the line blocks, and the extra
                       files of compounded cases
``test_pattern.py``    Ingress test pattern and its case
``cases.py``           The named cases
``compound_cases.py``  The compounding cases
``coverage_cases.py``  The cases that raise the error events, the line-context
                       cases and the saturated compounding case
``data_cases.py``      Cases of data-path corners: short lines, apodization, gain
                       and geometry limits, block addresses, compounding with
                       mixed line lengths
``random_cases.py``    The sequences of the random test
``capture.py``         Raw channel capture: blocks, the reader's channel order, beat
                       packing, bursts and the header of a capture line
``capture_cases.py``   The capture cases
``settings_cases.py``  Firings that change every setting at the smallest spacing, the
                       trigger after a capture at both ends of its window, a capture
                       behind a full FIFO, and the bit-exact samples of their lines
``doppler.py``         Doppler members: the wall filter, the history terms and the
                       filtered block with its header
``doppler_cases.py``   The Doppler ensemble cases
``doppler_timing_``    The Doppler cases of rate, back-to-back members, the smallest
``cases.py``           firing period, overflow, AXI errors, a member skipped with
                       CONTEXT_FULL and a core reset
``make_case.py``       Command line that writes a case directory
``selftest.py``        Self-check of the model
=====================  =============================================================

Echo simulation
~~~~~~~~~~~~~~~

Distances are in sample units (c / fs, 41 um at 37.5 MSPS), so a round trip to
depth z takes 2z samples. Every case uses one probe with a pitch of 0.2 mm at a
speed of sound of 1540 m/s, which is 4.8701 samples. Element e sits at
``x_e = (e - C / 2) * pitch`` with this physical pitch, and ELEMENT_PITCH holds
its Q4.26 rounding (0x137B0353). The transducer pulse is a Gaussian-windowed cosine at
5 MHz with a standard deviation of 6 samples, centred on its arrival time. A
scatterer at (x, z) returns the pulse on element e at sample

.. code-block:: text

   k = T + t_tx(x, z) + sqrt((x - x_e)^2 + z^2)

where T is the trigger period and ``t_tx`` is the physical transmit delay. A
focused transmit converges on its focal point and passes the axis through it
at ``fire + z``. A plane wave steered by alpha arrives at
``fire + z cos(alpha) + (x - x_ref) sin(alpha)``. The echoes of all shots are
summed, scaled to a peak of 1,800, given 0.5 LSB of Gaussian noise, and
rounded and saturated to 12 bits. Speckle is 2,000 to 16,000 scatterers with
normal amplitudes at uniform random positions, from a fixed seed per case.

For Doppler ensembles a scatterer may move axially at a constant speed v / c,
in samples per sample period, and each shot sees it where it is at its
trigger. The moving Doppler cases move the blood 0.9375 samples (an eighth of
the 5 MHz wavelength) between two firings of one position, so its round-trip
echo turns by a quarter cycle from member to member.

The simulation never uses the delay formula. Each descriptor is derived from
physical values the way software would do it. The image grid (x0, dx, dr, n0
and sin theta) is chosen first and rounded to its fields. T0, dT0 and T1 then
follow the wave along the beam axis on that grid, exactly for a plane wave and
on the focal axis for a focused transmit, so the beamformer focuses the
scatterers. They are computed in double precision and rounded to nearest into
their fields, and the model keeps the unrounded values for the reference. The
self-check confirms that a plane-wave echo from a focal point arrives at
``m0 + tau`` within 10^-9 sample.

Beamformer
~~~~~~~~~~

The ring receives the AFE samples after the DC removal of the Ingress
specification, in its exact integer form. For every step j, beam b and channel
e the model then computes the delay of the Interface specification, section
Timing of a firing, in double precision. The grid fields (x0, dx, sin theta,
dr, n0) are taken as programmed, because they define where the image samples
lie. The element pitch and T0, dT0 and T1 stand for physical quantities, so the
reference takes their physical values, and the rounding of these fields counts
against the design. A case may program an ELEMENT_PITCH other than the probe's
on purpose (``settings_every_field``), and for those firings the reference
takes the programmed pitch, as the design must. The delay is rounded once to 1/16 sample, and the window
rule of the Lane specification is applied to taps ``m0 + q - 1`` to
``m0 + q + 2`` in the period of the step. The taps are filtered with the
phase-p row of ``dv/common/interp_coef.txt``, the table that the RTL holds,
with the coefficient format named in its title line. The window index and
weight use the integer aperture terms of the Delay generator specification,
the element positions that the lanes get from the Q4.26 pitch, the firing's
dead mask, and its window table as the lanes apply it, rounded to UQ1.10 (Lane
specification, section Firing settings). A pair with an
invalid tap contributes zero, and marks the line with WINDOW_ERROR when its
weight is nonzero.

The weighted samples are summed over the channels. In IQ mode the sum is mixed
with the table NCO value of the absolute depth index (the 1024-entry sine
table of the Summation and IQ demodulator specification), filtered by the 16-tap
symmetric filter from a zero history, and kept at steps ``m * D``. A line
shorter than the filter sees only as many taps as it has steps. Both modes
then divide by ``2^GAIN_SHIFT`` and saturate to 16 bits.

Every value is real, and only the discrete choices are made as the design
makes them: the 1/16 rounding of the delay, the window index and weight, the
tap validity and the NCO table entry. The expected samples are therefore the
double-precision delay-and-sum of the requirement, and every rounding inside
the design counts against its signal-to-error ratio.

Fixed-point twin
~~~~~~~~~~~~~~~~

``fixed_point.py`` repeats the datapath with every rounding that the
specification states. Its tap position is ``K = floor(16 tau + 1/2)`` with tau
taken exactly from the programmed fields and the Q4.26 pitch, ties going up.
We evaluate K in double precision and decide in integers only the pairs whose
``16 tau + 1/2`` lies within 10^-6 of an integer. There K is the largest
integer with ``Y <= 0`` or ``Y^2 <= 2^20 Q``, where ``Q = 2^52 d^2`` and
``Y = 2^32 (K - 16 T - 1/2)`` are both integers. The interpolator, lane,
mixer, filter and output roundings follow. A design that follows the
specification produces these integers bit for bit, apart from the few pairs
where the stated rounding of its own distance state moves a tie. The
self-check compares the twin with the reference on every case, so we know
before any RTL runs that a correct design clears the 60 dB target.
``make_case.py --exact`` writes the twin's outputs as ``exact.txt`` in the
format of ``expected.txt``, which helps to tell a rounding difference from a
fault.

The twin and the reference differ in their taps only where the field rounding
moves a delay across a midpoint between two 1/16 steps. The error budget of the
Delay generator specification keeps the programmed delay within 13 * 2^-21
sample of the reference, and over all cases 80 taps in 36 million land on the
other step, 64 of them in the 8,192-step plane-wave line. The long line also
shows the largest field error, 2.0 * 2^-21 sample at its last steps.

Register and firing model
~~~~~~~~~~~~~~~~~~~~~~~~~

The setup writes and the timed writes are replayed into a live set that starts
at zero. The outcome of each trigger follows the Sequencer specification: it
is ignored while ENABLE is clear or while steps of the previous firing remain,
and skipped when its descriptor fails a check. A trigger before the first
strobe is ignored as disabled and, being in no period, makes no trigger of
period 0 an overrun. An accepted trigger copies the
live set to the shadow set if SHADOW_COMMIT is pending, and takes the shadow
set as its own. Steps are paced by a 15-bit accumulator that starts at zero in
period T + W + L. The frame number advances after every trigger whose
descriptor has ``frame_end`` set. A timed write is taken to land before any
trigger of a later period, and the generator rejects a case with a write less
than five periods before a trigger. DC_CONTROL is taken from the setup only.
OUTPUT_BASE and OUTPUT_STRIDE keep bits 31:4 of a write, as the registers do,
and a line's block lies at ``OUTPUT_BASE + line_slot * OUTPUT_STRIDE`` modulo
2^32 (Output path specification, section Line framing).

A trigger that passes those rules takes the lowest free of the four line
contexts, or is skipped with CONTEXT_FULL when all four are in use. A skipped
trigger neither starts a firing nor makes the next trigger an overrun, and its
``frame_end`` still counts. A context stays in use until its line's header has
its B handshake on the AXI port. For a Doppler member with a filtered block
that is the handshake of the filtered header, the later of its two header
responses. Taking that handshake as cycle 0, a trigger
pulse in cycle -1 or later finds the context free and one in cycle -2 or
earlier does not, which is the rule of the Interface specification, section
Where requests meet. The model applies it to a window of handshake cycles for
each line. The handshake cannot come before the end of the line's last step
period, nor before the testbench lets a held response go, and we take it to
come at the latest 400 periods after either, because the specifications give
no such bound. Where the testbench pins a handshake to a cycle, or aims the
release seen by the sequencer two cycles after it (Output path specification,
step 5 of a line), the window is that one cycle. When the outcome of a
trigger would depend on where in its window a handshake falls, the model
refuses the case, so every case decides each trigger from what the
specifications fix. In every case but ``context_full`` and
``context_release`` the lines are far enough apart that all contexts are
free, and the outcomes are the same as without contexts.

Raw channel capture
~~~~~~~~~~~~~~~~~~~

A capture line is built from the same ring samples that the beamformer reads,
that is the frames after alignment, the test pattern and the DC removal of the
Ingress specification, frame by frame with the settings in force for that
frame. The samples in front of m = 0 are therefore those the rings held before
the firing took its own settings, and only the dead mask is the firing's own:
a dead channel of its shadow set reads as zero in every block. The model
follows the Interface specification, section Raw channel capture, with
``m0 = T + W``, ``p = m0 mod 8`` and ``K = floor((p + N - 1) / 8) + 1`` blocks
from global sample ``m0 - p``. Position o of a block holds channel
``c(o) = (o mod G) * (C / G) + floor(o / G)`` with G the lane groups, sample i
of the block in bits ``12 i`` to ``12 i + 11`` of the position's 96 bits, and
bit t of the block in bit ``t mod 128`` of its beat ``floor(t / 128)``.

The data bursts are worked out from the block address as the rule gives them:
each ends at a 4 KB boundary, after 256 beats or at the line's last data beat.
An error response on a data burst leaves its beats undefined, so they are not
compared, and sets WRITE_ERROR in the header and STATUS with the burst's
address in the capture registers. Every other beat is compared bit for bit.
The header is built field by field, and every bit of it is compared, the
unused ones as zero. The header of a beamformed line now also has its
CAPTURE bit (word 1 bit 31) compared, as zero.

The sequencer model accepts a capture descriptor unless N is 0, ``accumulate``
is set or W is above 65,519, and applies no other check to it. The capture is
in progress at least until the reader has read its last block. The reader
begins that block at the earliest in slot 0 of period ``B_{K-1} + 8``, the
period after the frame of its last sample, and reads it at one beat per
cycle, so the firing lasts at least to the end of period
``B_{K-1} + 7 + floor(3C / 64)`` (``B_{K-1} + 13`` in the large build and
``B_{K-1} + 10`` in the small build). Without backpressure it ends at most E
periods after the frame of the last sample (7 in the large build, 4 in the
small build). A trigger up to period ``B_{K-1} + 7 + floor(3C / 64)`` is an
overrun, one from period ``B_{K-1} + 8 + E`` on is accepted, and the model
refuses a case with a trigger in between, which leaves one period
(``B_{K-1} + 7 + E``) in both builds. Every case triggers the firing after a capture in the
first period that this rule allows, unless it says otherwise. A case whose stalls lengthen a
capture gives the window itself, from the bounds that the stall fixes: in
``capture_drain_overrun`` the last block cannot begin before the beats that
must leave the FIFO first have passed W at one beat per cycle, and in
``capture_overflow`` the reader gives up in the period in which the newest
frame is ``R - 8`` past the block that does not fit. With AW and W held from
before the capture opens and nothing else in the FIFO, that block is the
ninth of the large build and the seventeenth of the small build, and the
case takes the header's block count from that rule. A capture takes a line
context like any line, and clears the slot record of its line slot, so an
accumulating line on that slot after it takes zero partial sums and is
flagged ANGLE_SEQUENCE whatever the header in memory says. The capture cases
hold only short lines, so their context model takes a header's response to
come at most 120 periods (40 in ``capture_positions``) after the line's end,
instead of 400.

Case format
-----------

``python3 dv/model/make_case.py --case NAME --build large|small --out DIR``
writes the files below. Period 0 is the first period of the timebase, and
sample k of every channel belongs to frame k.

================  ============================================================================
File              Contents
================  ============================================================================
``setup.txt``     APB writes before the test, one per line: ``W <addr> <data>`` (hex), ENABLE
                  and SHADOW_COMMIT last
``timeline.txt``  Timed actions sorted by period: ``<period> TRIGGER <index> [slot]`` pulses
                  ``trigger_i`` in that period at the given slot (default 4), or before the
                  first strobe for period -1, and ``<period> W <addr> <data>`` starts an APB
                  write
``afe.txt``       ``<channels> <periods>``, then one line per period with every channel's
                  sample as three hex digits
``expected.txt``  Per line block: ``BLOCK <firing> <address> <data beats>``, then
                  ``HEADER`` with four words and four masks, then ``S <k> <beam> <I> <Q>``
                  for every output depth k and beam in block order, then ``END``
``status.txt``    ``STATUS <value> <mask>`` for the STATUS register at the end of the run,
                  then ``COUNT <name> <value>`` for the four trigger and overflow counters
================  ============================================================================

A case of ``settings_cases.py`` also writes ``bit_exact.txt``, with one line
``E <block> <depth> <beam> <I> <Q>`` for every output sample of a beamformed
block, counted in the order of ``expected.txt``, whose value the
specifications fix to the integer. These are the bit-exact twin's values of
the samples that no weighted pair near a rounding tie reaches. The Delay
generator specification lets the design's delay differ from the exact delay
of the programmed fields by its error budget (2^-17 sample plus 13 * 2^-21
of field rounding), so a pair whose ``16 tau + 1/2`` lies within 2^-11 of an
integer may take either tap. Such a pair reaches the RF output of its own
step, and in IQ mode every kept output of the 16-tap filter from its step on.
With ``+bit_exact`` the testbench compares each listed sample exactly once
its block's header lands, and the other samples count only in the SER.

A capture line has a block of its own in ``expected.txt``: ``CAPTURE <firing>
<address> <data beats> <first sample>``, the ``HEADER`` line, then ``B
<address> <beats>`` for every data burst in address order, ``D <beat>`` with
each data beat in hex or ``X`` for a beat the rules leave undefined, and
``END``. The first sample is the global index of the first sample of block 0.
The testbench compares every defined beat, the header under its mask, and
the data bursts that had their B response before the header's against the
``B`` lines.

The samples in ``expected.txt`` are real numbers in output LSB, with Q = 0 in
RF mode. The testbench compares ``word & mask`` for the header and computes
the signal-to-error ratio of each line, ``10 log10(sum ref^2 / sum (dut -
ref)^2)``, which must be at least 60 dB. The header masks leave out only the
reserved bits, because no case is expected to saturate, overflow or see an
AXI error. The generator refuses a case whose output would saturate.

An IQ line delivers ``ceil(N / D)`` output depths, and header word 2 holds
the beats of those depths (Output path specification, section Line framing). The
``odd_length`` case has N = 603 at D = 4, so its last output depth has a
remainder.

Top-level tests
---------------

Each row of ``dv/top/tests.txt`` names a test, its build, its case and its
plusargs, and runs with ``make top TEST=<name> CONFIG=<build> CASE=<case>
PLUSARGS=<plusargs>``. A test with a model case compares every line block,
STATUS and the counters with the model (``+test=case``), and the compounding
tests do the same each time a header lands (``+test=compound``). Every test
with a case ends by printing the lowest SER over the blocks it compared
(``case SER: lowest``), and fails as soon as one block is below 60 dB. A test
without a case is directed, and its checks are written in the testbench.
Random AXI readiness (``+aw_ready``, ``+w_ready``, ``+b_valid``, ``+ar_ready``,
``+r_valid``) and 1,200 cycles of latency (``+wr_latency``, ``+rd_latency``)
are set per test in its row. Every test runs on the large build except
``small_build`` and those whose name ends in ``_small``.

.. list-table::
   :header-rows: 1
   :widths: 24 56 20

   * - Test
     - Checks
     - Requirement or review row
   * - ``point_focused``
     - Points on and off the beam lines, focused transmit, IQ at decimation 2.
     - Output and delay accuracy
   * - ``speckle_focused``
     - Speckle, IQ at decimation 1, with random AW, W and B readiness.
     - Output accuracy
   * - ``rf_mode``
     - RF output of two points over speckle.
     - RF mode
   * - ``dc_removal``
     - RF line with DC offsets of up to 60 LSB per channel, removed at shift 5.
     - Ingress DC removal
   * - ``plane_wave_30``
     - 30 degree plane wave into unsteered lines, dr = 0.5625, S = 1 / (1.866
       dr), 1,500 steps, no WINDOW_ERROR.
     - R8, S1
   * - ``plane_wave_30_long``
     - The same geometry over 8,192 steps in IQ at decimation 4, where a
       coarse T1 would drift past 1/32 sample.
     - R8, R12
   * - ``start_depth_0``
     - n0 = 0 and T0 = 0 with beam 0 on the centre element, a weighted tap
       before capture opening, no WINDOW_ERROR.
     - R9
   * - ``skin_on_element``
     - RF line from n0 = 0 and T0 = 0 with the middle beam exactly on the
       centre element (d = 0 and K = 0 at step 0).
     - R9, R10
   * - ``skin_off_element``
     - The same line with every beam moved 3/256 sample.
     - R10
   * - ``shallow``
     - Beams between elements and a 1-sample minimum aperture, zero output
       until the aperture opens, no WINDOW_ERROR from unweighted pairs.
     - Shallow depth
   * - ``sparse_rf``
     - Three points at shallow depth in RF with no speckle, so a single pair
       on the wrong 1/16 step shows in the SER.
     - Output accuracy
   * - ``ring_wrap``
     - Read point 6 samples from the oldest sample, weighted taps straddling
       the end of the ring.
     - Ring wrap
   * - ``odd_length``
     - IQ at decimation 4 with N = 603, ending on a partial group with 151
       output depths.
     - Output depth count
   * - ``dead_element``
     - Two elements masked through SHADOW_COMMIT for the second of three
       firings only.
     - Dead element mid-frame
   * - ``back_to_back``
     - Four firings each in the period after the previous last step, with
       base, mode, decimation, window, gain and dead elements changed.
     - R1, R11
   * - ``shadow_commit``
     - Tables rewritten across two triggers without a commit keep the old
       set, and the firing after the commit takes the whole new one.
     - R2
   * - ``init_minimum``
     - W + L one period below the minimum is skipped with DESCRIPTOR_ERROR,
       and the next firing at the minimum matches the model.
     - R5, R11
   * - ``descriptor_bounds``
     - Every other descriptor check just failed and then just met, the range
       step at 192 and 193 among them, and the steepest T1 both ways at
       dr = 3/4.
     - Descriptor checks
   * - ``range_step_limit``
     - A descriptor with dr one LSB above 3/4 is skipped with
       DESCRIPTOR_ERROR, and the same focused line at dr = 3/4 and S = 2/3,
       triggered 20 periods later, matches the model.
     - Descriptor checks
   * - ``sin_theta_limit``
     - A descriptor with sin_theta one LSB above 4088 is skipped with
       DESCRIPTOR_ERROR, and the same line at 4088, which runs almost along
       the array, matches the model.
     - V5
   * - ``apodization_bin_edges``
     - A pitch of 8 samples, h_min = 4095/16 samples (so g = 2^-8) and every
       beam on an element put each element of the aperture on a bin edge,
       u = k/32. With a Hann window the weights must be mirrored about each
       beam, 63 elements wide.
     - R17
   * - ``throughput_rf``
     - Three 2,048-step RF lines back to back with 1,200 cycles of write and
       read latency.
     - Throughput
   * - ``throughput_iq``
     - As ``throughput_rf`` in IQ at decimation 1 (2 bytes per cycle).
     - Throughput
   * - ``small_build``
     - Points over speckle on the small build, IQ at decimation 8.
     - Small build
   * - ``start_depth_0_small``
     - ``start_depth_0`` on the small build.
     - R9
   * - ``plane_wave_30_small``
     - ``plane_wave_30`` on the small build.
     - R8
   * - ``back_to_back_small``
     - ``back_to_back`` on the small build, without random readiness.
     - R1
   * - ``register_map``
     - Reset value, access and fields of every register, strobes, descriptor
       words, PSLVERR outside the map.
     - Register specification
   * - ``register_map_small``
     - ``register_map`` on the small build.
     - Register specification
   * - ``reset_core_mid_burst``
     - ``rst_n`` alone three beats into a burst, then a clean line and an APB
       access in the first cycle after it.
     - R3
   * - ``quiesce_idle``
     - ENABLE cleared during a line, IDLE after the last B response, then a
       reset and a clean line.
     - R3
   * - ``idle_short_line``
     - A line of one sample on the small build. STATE.IDLE is watched in
       every cycle and read over APB until the header lands, and it must stay
       clear.
     - R3
   * - ``reset_apb_mid_access``
     - ``presetn`` alone in the middle of writes, twelve times, each write
       whole or not at all.
     - R3
   * - ``trigger_overrun``
     - A trigger before the previous line has drained is ignored, counted and
       raises the interrupt.
     - Trigger overrun
   * - ``trigger_overrun_small``
     - ``trigger_overrun`` on the small build.
     - Trigger overrun
   * - ``axi_write_error``
     - SLVERR and DECERR on data bursts reach the header, STATUS and the
       capture registers.
     - R6
   * - ``fifo_overflow``
     - A 2,048-cycle stall absorbed, a 16,000-cycle stall reported as
       OVERFLOW with the valid length.
     - R6, overflow
   * - ``fifo_overflow_small``
     - ``fifo_overflow`` on the small build.
     - Overflow
   * - ``throughput``
     - RF and IQ at decimation 1 under 2 us of write latency with no lost
       sample, printing the write rate.
     - Throughput
   * - ``compound_points``
     - A 16-angle frame of twelve points, IQ at decimation 4, random
       readiness and two long stalls.
     - Compounding
   * - ``compound_speckle``
     - The same frame over speckle with more backpressure.
     - Compounding
   * - ``compound_small``
     - An eight-angle frame of points over speckle on the small build, IQ at
       decimation 4, random readiness on both AXI channels, a 1,500-cycle
       write stall and a 600-cycle stall of the whole port.
     - Compounding, small build
   * - ``compound_rf``
     - Two angles at +-5 degrees in RF mode.
     - Compounding, RF mode
   * - ``compound_sizing``
     - Four angles on one slot at decimation 1 and the smallest W + L, 2 us
       latency and a 2,048-cycle stall, no lost sample.
     - R6, FIFO sizing
   * - ``compound_overrun``
     - First angle ignored as an overrun, the next flags ANGLE_SEQUENCE and
       holds no old data.
     - R4
   * - ``compound_skipped``
     - First angle skipped by a descriptor with N = 0, with the same checks.
     - R4
   * - ``compound_disabled``
     - ENABLE cleared between two angles, so the ignored frame end moves the
       frame number and ANGLE_SEQUENCE follows.
     - S4
   * - ``compound_truncated``
     - First angle cut by overflow, the second keeps the shorter valid length
       with OVERFLOW.
     - S2, overflow
   * - ``compound_write_error``
     - SLVERR on a data burst of the third of four angles, WRITE_ERROR carried
       on and captured.
     - AXI errors
   * - ``compound_read_error``
     - SLVERR on one partial-sum beat, which counts as zero, READ_ERROR carried
       on and captured.
     - AXI errors
   * - ``compound_header_read_error``
     - SLVERR on a header read, so every partial sum of that angle counts as
       zero.
     - AXI errors
   * - ``compound_stale_header``
     - After ``rst_n`` with the memory kept, angle 1 finds the header of angle
       0 of its own frame from before the reset. The empty slot record flags
       it ANGLE_SEQUENCE with its own samples only, and angle 2 continues it.
     - R16
   * - ``compound_ping_pong``
     - Frames alternate between two buffers. After ``rst_n`` the first angle
       of frame 1 is lost to an overrun, and angle 1 finds a matching header
       from before the reset in the second buffer, but the record gives frame
       0, so the line is flagged.
     - R16
   * - ``compound_sweep_trigger``
     - A trigger in the first cycle after ``rst_n`` with ENABLE clear is
       ignored. An accumulating trigger accepted during the record sweep
       finds the header of its first angle from before the reset and is
       flagged. A whole frame on the same block follows.
     - R16
   * - ``compound_drain``
     - Three angles on one slot, each accepted before the previous header's
       response.
     - Compounding order
   * - ``compound_throughput``
     - Two interleaved slots of four angles, IQ at decimation 4, 2 us latency,
       printing the rates.
     - Throughput
   * - ``compound_reset``
     - ``rst_n`` alone in a read-add-write, an APB access right after it, then
       the whole case again.
     - R3
   * - ``pattern_impulse``
     - The impulse test pattern through a focused IQ line with a dead element.
     - Ingress test pattern
   * - ``pattern_constant``
     - A constant of -700 on every channel through an RF line, which gives
       the sum of the weights at every depth.
     - Ingress test pattern
   * - ``pattern_ramp``
     - The ramp through a deep RF line that reads the frames in which every
       channel wraps from 2047 to -2048.
     - Ingress test pattern
   * - ``pattern_pseudo_random``
     - The generator sequences through a focused IQ line at decimation 2.
     - Ingress test pattern
   * - ``pattern_switch``
     - Five firings with TEST_PATTERN rewritten between them, twice without
       SHADOW_COMMIT and twice with one. Firings 0, 2 and 4 must see the AFE,
       1 the generators and 3 the impulse, and the dead element carried in by
       the commits must reach firing 2 only.
     - Ingress test pattern, shadow set
   * - ``random_1``
     - Sequence ``random_1`` of the random test (section Random test).
     - R3, R6
   * - ``random_2``
     - Sequence ``random_2`` of the random test (section Random test).
     - R3, R6
   * - ``random_3``
     - Sequence ``random_3`` of the random test (section Random test).
     - R3, R6
   * - ``random_4``
     - Sequence ``random_4`` of the random test (section Random test).
     - R3, R6
   * - ``random_small``
     - Sequence ``random_small`` of the random test on the small build.
     - R3, R6, small build
   * - ``align_error``
     - Strobes of three channels moved outside the window for 60, 3 and 4
       frames, and a second strobe in one window of two more channels. The
       line must match the model with those samples taken as 0, and
       ALIGN_ERROR0..3 must hold exactly the five channels.
     - Errors, ALIGN_ERROR
   * - ``input_saturation``
     - Echoes that clip at the AFE on the channels nearest three points.
       Every SATURATION_COUNT must equal the model's count of full-scale
       samples, and the line must match the model.
     - Ingress saturation counters
   * - ``window_error``
     - A focused line at dr = 1/4 whose read point falls out of the back of
       the ring near its end. The line, the WINDOW_ERROR flag and STATUS bit,
       and WINDOW_ERROR_COUNT must match the model.
     - Errors, WINDOW_ERROR
   * - ``context_full``
     - Three groups of four short lines back to back, each with its write
       responses held from the header AW of its first line, so that all four
       contexts stay in use. Two triggers in a row after the first group are
       skipped with CONTEXT_FULL (the first ends a frame). After the second
       group the hold ends so that the first line's context is released in
       cycle t + 4 of a trigger, which is skipped, and the next trigger takes
       that context. After the third group the release falls in cycle t + 3
       and the trigger is accepted. The model predicts every outcome, and
       the testbench checks that each release fell in the aimed cycle, the
       number of CONTEXT_FULL events, LAST_FIRING, STATE.FRAME and all
       fourteen lines.
     - Trigger against the line contexts
   * - ``context_release``
     - Two groups of four short lines, each with the B response of its first
       line's header held, so that this header and the three behind it keep
       all four contexts in use. The memory model then raises that response
       so that its handshake falls exactly one cycle after the next trigger
       pulse in the first group and two cycles after it in the second. Two
       pulses in one period would make the second an overrun, which is why
       the offsets are taken in turn. The model gives an accepted trigger and
       a fifth line for the pulse in cycle -1, and CONTEXT_FULL and no line
       for the pulse in cycle -2. One period after each pulse the testbench
       reads STATUS.CONTEXT_FULL and LAST_FIRING and compares them with the
       model's values after that trigger. After the run it checks that each
       handshake fell in its pinned cycle, that four accepted lines had no
       header response at each pulse, that the skipped firing's block was
       never written, and all ten lines, the last of which comes from a
       trigger 32 periods after the skipped one.
     - Trigger against the line contexts
   * - ``compound_saturated``
     - Two angles of a bright point, each below full scale, whose sum
       saturates. The saturated sums and the SATURATED flag must match the
       model.
     - Compounding, SATURATED
   * - ``descriptor_access_waits``
     - A descriptor read, a whole write and a byte write, each started inside
       a train of 200 one-cycle trigger pulses, one in every other cycle,
       with ENABLE clear. The read must complete inside the train, in a gap
       between fetches, and each write only after the last fetch. The writes
       must land whole, and every trigger must be counted and advance the
       frame number.
     - Descriptor table against the sequencer
   * - ``short_lines_small``
     - Eleven lines of 1 to 40 steps back to back on the small build, at every
       decimation and in RF mode, with OUTPUT_MODE changed through
       SHADOW_COMMIT before each. Lines of one step, lines whose last output
       depth holds a remainder (N = 15 at D = 8, 7 at D = 4, 2 at D = 2) and RF
       lines with an odd N. The filter puts most of its gain on its end taps,
       so a line of one step still has an output far above the rounding, and
       a 40-step IQ line fills the history just before the short ones.
     - Output depth count, IQ demodulator
   * - ``apodization_limits_small``
     - ELEMENT_PITCH at its largest code (0x3FFFFFFF, 16 samples), beams 16
       pitches apart steered 20 degrees, a rising window with no two equal
       entries whose ends round to weights 0, 1, 2046 and 2047 (from 0xFFFF),
       and one dead element in every lane, each inside an aperture.
     - R17, dead elements, window stream
   * - ``deep_field_limits_small``
     - The deepest legal line (n0 + N = 16,384) at dr = 3/4 and S = 2/3 under
       a plane wave, with beam 0 on the lowest beam origin (-2048) and the last
       beam at 3,000 samples, whose aperture centre saturates at the top of
       its Q11.8 range. Every pair is weighted.
     - Descriptor checks, apodization terms
   * - ``compound_mixed_lengths_small``
     - A 16-angle RF frame on one slot whose angles have N from 1 to 201, odd
       and even, longer and shorter than the stored line, with 1,200 cycles of
       write and read latency, random readiness on every channel and a
       2,048-cycle stall of the whole port. Each header must keep the smallest
       valid length so far, and a longer angle takes its own samples alone
       past it.
     - Compounding, S2
   * - ``gain_aperture_limits_small``
     - Four lines with NCO_STEP 0 and every filter coefficient at 0x7FFF, so
       that I is the beam sum times almost 16, over a DC offset of 1,100 to
       1,500 LSB per channel under the echoes. The first line has GAIN_SHIFT
       15 and weights all 64 elements through a 4,096-sample aperture, which
       keeps its output near 1,200 LSB. The other three have GAIN_SHIFT 0 (two
       IQ, one RF) and APERTURE_MIN 0, 15 and 1, which the delay generator
       raises to one sample, so each beam weights only the element 0.1, 0.35,
       0.6 or 0.85 samples from its centre, each in its own window bin. In the
       line with APERTURE_MIN 15 a slope of 400 lifts the half-width past one
       sample from step 49 of 64 on. GAIN_SHIFT 15 is not run in RF mode,
       where the largest possible output at that shift is 128 LSB and the
       output rounding alone keeps the SER near 50 dB.
     - Output scaling, apodization terms
   * - ``compound_block_addresses_small``
     - Two frames of four angles, IQ at D = 2 on line slot 1023 and then at
       D = 8 on slot 480, with only OUTPUT_MODE changed between them.
       OUTPUT_BASE is 0x2000_0FFF and OUTPUT_STRIDE 0x0100_000F, whose bits 3:0
       must be ignored, and line_slot times the stride passes 2^32 on both
       slots, so the blocks lie at 0x1F00_0FF0 and 0x0000_0FF0. Every header
       is the last beat before a 4 KB boundary, and the first read of each
       accumulating angle holds the header alone. The memory answers with no
       added latency (``+wr_latency=0 +rd_latency=0``).
     - Line framing, Bursts, Compounding
   * - ``compound_block_addresses_ready_small``
     - The same case with 3 cycles of write latency and 5 of read latency and
       random readiness on every channel.
     - Line framing, Bursts, Compounding
   * - ``element_pitch_limit``
     - ELEMENT_PITCH at its largest code on the large build, with beam 0 on
       element 0 and beam 7 on element 127, so x_e runs from -1,024 to +1,008
       samples and the end elements are weighted. Every beam takes the window
       index of elements up to 2,032 samples from its centre. 64 steps, IQ at
       D = 1.
     - Apodization, element positions
   * - ``commit_held``
     - Three stages, each of which leaves SHADOW_COMMIT pending with one
       decimation, lets a trigger go by that is not accepted (rejected with
       N = 0, ignored with ENABLE clear, and ignored as an overrun during the
       previous firing), and then writes another decimation without a new
       commit. The next accepted firing must take the live set as it stands
       at its own acceptance. The run ends with a commit pending behind a
       disabled trigger, so CTRL must read 0x2 and STATE.COMMIT_PENDING 1.
       The model gives every line, the counters and LAST_FIRING.
     - Shadow set
   * - ``trigger_rules``
     - A trigger with ENABLE set before the timebase runs is ignored as
       disabled and still advances the frame number. A pulse held for three
       cycles is three triggers, one accepted and two overruns. A trigger in
       slot 15 of the period of the last step is an overrun, and one in slot 0
       of the next period, the cycle after, is accepted. A trigger in the
       cycle after an acceptance in slot 15 is an overrun. A valid trigger
       after a rejected one in the same period is an overrun. STATE.FIRING
       is read during a firing and after it. The expected counts, LAST_FIRING,
       STATE.FRAME and lines come from the rules of the Sequencer
       specification, section Outcome.
     - Trigger pipeline
   * - ``early_trigger``, ``early_trigger_small``
     - Three triggers of a valid descriptor (W + L = 71) with ENABLE set come
       before the first strobe and are ignored as disabled, and one in slot 3
       of period 0 must be accepted, since they are in no period. The counts
       are read once it is decided, and the line must match the model.
     - Trigger pipeline
   * - ``early_trigger_reset``, ``early_trigger_reset_small``
     - The same after ``rst_n`` three beats into a burst with the strobes
       stopped, a trigger in the first cycle after the release and three more
       after the setup, all before the strobes return.
     - Trigger pipeline, R3
   * - ``early_trigger_period_1``, ``early_trigger_period_1_small``,
       ``trigger_period_0``, ``trigger_period_0_small``
     - Controls: the same line triggered in period 1 after the three early
       triggers, and in period 0 with no earlier trigger.
     - Trigger pipeline
   * - ``irq_status``
     - A masked status bit leaves ``irq_o`` low, setting its IRQ_ENABLE bit
       raises it and clearing the bit drops it with STATUS unchanged. Writes
       without strobes to CTRL, STATUS and a counter change nothing, a byte
       write to CTRL outside its fields changes nothing, and a counter write
       with one strobe clears it whatever the data. LINE_DONE raises
       ``irq_o`` only after the header's response. STATUS clears byte by
       byte. Of two lines with write errors, the capture registers keep the
       first until STATUS.WRITE_ERROR is cleared, and then take the next.
     - Register specification, status and error capture
   * - ``apb_pclk_fast``
     - ``apb_clock_ratio`` with ``pclk`` at 1.25 GHz (``+pclk=fast``),
       twice ``clk``. This is above the largest ``pclk`` of the Register
       specification (600 MHz), which is a timing limit that an RTL run does
       not model, so the case checks the bridge's handshake at this ratio
       only. Register and descriptor accesses and PSLVERR outside
       the map. Three core resets under a stream of ID reads, released on
       three phases of the stream, so that setup phases fall on every edge
       from the first to the sixth after the release. Every read during the
       reset must end with PSLVERR, with no wait state from the third edge
       after the fall, those set up on the first four edges after the
       release must end with PSLVERR and no wait state, and later ones must
       read ID. A descriptor write held off by a train of triggers is cut by
       ``rst_n`` and must end with PSLVERR at the latest on the fourth edge
       after the fall, and land whole or not at all. A read in the first
       cycle after ``presetn`` must complete normally, and a clean line
       follows.
     - APB bridge, Resets
   * - ``apb_pclk_slow``
     - ``apb_clock_ratio`` with ``pclk`` at 31 MHz (``+pclk=slow``), about
       one nineteenth of ``clk``.
     - APB bridge, Resets
   * - ``capture_basic_small``
     - Three captures on the small build with DC removal at shift 4 over
       offsets of up to 300 LSB and two dead channels. Capture descriptors
       with N = 0, with ``accumulate`` set and with W = 65,520 are skipped
       with DESCRIPTOR_ERROR, one with W + L = 0, S = 0, dr = 0, n0 + N past
       16,384 and sin_theta at -8192 is accepted, and a trigger during it is
       an overrun that raises the interrupt. The trigger after each capture
       comes in the first period that the end rule allows.
     - Raw channel capture, descriptor checks
   * - ``capture_basic``
     - ``capture_basic_small`` on the large build.
     - Raw channel capture, descriptor checks
   * - ``capture_positions``
     - Eight captures with m = 0 at p = 0 to 7 in turn, N from 1 to 100 and
       one to fourteen blocks. Every write response is held from the header
       AW of the first capture until the fourth has ended, so the first four
       captures take the four line contexts (the model gives each of them
       its context).
     - R18, blocks, line contexts
   * - ``capture_after_line``
     - Eight focused lines of 48 steps, each followed by a capture at W = 0
       in the period after its last step, with the trigger periods chosen so
       that p runs from 0 to 7. Each capture must wait for the line in front
       of it and lose nothing of either.
     - R18
   * - ``capture_mask_commit``
     - The dead mask rewritten and committed while a capture runs. The
       capture keeps its own mask, and the next capture, at W = 0 with
       p = 5, takes the commit, so the five samples of channel 9 in front of
       m = 0, written before its trigger, are real and channel 40 is zero
       throughout. A third capture without a commit keeps the new mask.
     - R20, dead elements
   * - ``capture_between``
     - An IQ line at decimation 2 with a Hann window on slot 5, a capture
       that takes a commit of RF mode, a Tukey window, another base and two
       dead channels, and an RF line with those settings that accumulates
       angle 1 onto slot 5. The capture's header reads as frame 0, angle 0,
       but the capture cleared the slot record, so the last line must be
       flagged ANGLE_SEQUENCE with its own samples, and its read must wait
       for the capture's header response.
     - R21, compounding
   * - ``capture_rate``
     - A capture of 2,048 samples (24,672 beats) under 2 us of write latency
       with DC removal at shift 5, printing the rate and the lag at the ports.
     - Capture rate
   * - ``capture_stalls``
     - A capture of 3,072 samples with a 2,048-cycle stall every 480 periods,
       alternately of AW and W and of the whole port. The FIFO and the rings
       absorb every stall, and no sample is lost.
     - R19
   * - ``capture_overflow``
     - AW and W held from before a capture of 1,000 samples opens until 40
       periods after the reader must give up. The header gives 8 blocks, 768
       valid beats and OVERFLOW, OVERFLOW_COUNT is 1, and a capture after it
       is whole.
     - Capture overflow
   * - ``capture_overflow_small``
     - ``capture_overflow`` on the small build, 16 blocks.
     - Capture overflow
   * - ``capture_longest``
     - N = 32,767 at p = 0 (4,096 blocks, 393,216 beats) and at p = 7 (4,097
       blocks, 393,312 beats, which needs the 19th bit of the valid count) on
       the large build, with a stride of 7 MB. The second capture runs across
       the wrap of the 16-bit frame index.
     - R23
   * - ``capture_patterns``
     - The constant (-1234), the ramp, the generators and the impulse (1500
       every 5 frames) captured in turn, with TEST_PATTERN switched between
       the captures, and the AFE after them.
     - Ingress test pattern
   * - ``capture_write_error``
     - SLVERR on the data burst that holds beat 3,653 of a 7,296-beat capture,
       with random AW, W and B readiness. The burst's beats are left out,
       every other beat must match, the header and STATUS carry WRITE_ERROR,
       the capture registers hold the burst's address, and a capture after it
       is clean.
     - Capture, AXI errors
   * - ``capture_drain_overrun``
     - AW and W held for 2,048 cycles from before a 15-block capture opens.
       A trigger 20 periods after the stall, when the capture would have
       ended without it but its reader still waits for room in the FIFO, is
       ignored as an overrun, and nothing of the capture is lost.
     - Trigger overrun, capture
   * - ``capture_reset``
     - ``rst_n`` once a third of a capture's data beats has passed W, with
       300 cycles of write latency. The block must hold a run of whole
       bursts from the first, each equal to the model, and no header. An
       APB access and a trigger come in the first cycle after the reset (the
       trigger is counted TRIGGER_DISABLED), and the whole case then runs
       again.
     - R3, capture
   * - ``random_capture_small``
     - Sequence ``random_capture_small`` of the random test, with captures
       among the lines (section Random test).
     - R3, R6, capture
   * - ``settings_every_field``
     - Five firings at the smallest W + L (71 periods), each triggered in the
       first period that the one before allows, and each with a set of its
       own written and committed during the firing before it. Between two
       neighbours every shadowed setting differs (window, dead mask, element
       pitch, aperture slope and minimum, output base and stride, RF or IQ,
       decimation, gain shift, NCO step, all eight filter coefficients), and
       so does every descriptor field that the firing reads: line slot,
       angle, frame end, accumulate, beam origin and spacing, sin theta, T0,
       dT0, T1, range step, start depth, sample count, step rate, W and L.
       The generator checks this for every pair. The lines are received
       under plane waves steered from -5 to 6 degrees, and the third firing
       is a capture of 330 samples with a dead mask of its own. Lines with
       ``accumulate`` set go onto fresh slots and are flagged
       ANGLE_SEQUENCE. Every block is compared with the model, and with
       ``+bit_exact`` every output sample that no pair near a rounding tie
       reaches must equal the bit-exact twin.
     - R1, R21
   * - ``settings_every_field_small``
     - ``settings_every_field`` on the small build at W + L = 23, with the four
       beamformed lines only, starting within a few samples of the skin.
     - R1, small build
   * - ``capture_end_boundary``
     - Three captures (2 to 14 blocks, p = 1 to 7) with a dead mask, each
       followed by a trigger in period ``B_{K-1} + 13``, the last one in
       which the capture must still be in progress, and one in
       ``B_{K-1} + 15``, the first in which the next trigger must be
       accepted. The first is ignored as TRIGGER_OVERRUN with no line (three
       in all), and the second starts the next capture, which must match the
       model bit for bit.
     - Raw channel capture, next trigger
   * - ``capture_end_boundary_small``
     - ``capture_end_boundary`` on the small build, at ``B_{K-1} + 10`` and
       ``B_{K-1} + 12``.
     - Raw channel capture, next trigger
   * - ``capture_behind_full_fifo``
     - A 1,000-step RF line (one beat per step) whose AW and W are held from
       692 steps before its end until 32 periods after the first block of a
       capture at W = 0, triggered in the period after the line's last step,
       could be read. The FIFO then has less room than a block, so the
       reader must wait, and the held beats and the capture drain under
       random AW, W and B readiness. Every captured beat must equal the
       model, and there must be no OVERFLOW, because even at half a beat per
       cycle the reader begins every block far inside the ``R - 8`` frames
       of the Interface specification, section Overflow.
     - R18, R19
   * - ``doppler_e8_t2_still``, ``doppler_e8_t3_still``,
       ``doppler_e8_t4_still``, ``doppler_e16_t2_still``,
       ``doppler_e16_t3_still``, ``doppler_e16_t4_still``
     - One ensemble of 8 or 16 members over a still scene, with the binomial
       canceller of T = 2, 3 or 4. The filtered lines must carry the still
       scene's residual, which the model holds below -30 dB of the raw lines.
       The 16-member rows run with random AW, W, B, AR and R readiness.
     - Doppler ensemble
   * - ``doppler_e8_t2_moving`` to ``doppler_e16_t4_moving``
     - The same ensembles over a moving scene (a quarter cycle per member),
       which the model holds above 0 dB of the raw lines.
     - Doppler ensemble
   * - ``doppler_zero_sum``
     - The zero-sum canceller [1, -2, 1] over eight members and two points on
       the beams' axis, one still at depth 70 and one 36 samples deeper that
       moves a quarter turn per member. Over the filtered blocks in memory,
       the still point's band (outputs 0 to 13) must be at most -30 dB of the
       raw lines and the moving point's band (outputs 16 to 39) at least 0 dB.
       The testbench prints both figures (-63.6 dB and 6.0 dB).
     - Doppler ensemble
   * - ``doppler_interleaved``
     - Ensembles A and B of eight members fired A0, B0, A1, B1, ..., T = 3,
       still tissue in front of moving blood, with 1,200 cycles of write and
       read latency. Every filtered line is clean.
     - Doppler ensemble
   * - ``doppler_interleaved_late_response``
     - ``doppler_interleaved`` with 3,000 cycles of write latency and 100 of
       read latency, so the header of A_e enters the compounding engine after
       the first filtered data beat of B_e.
     - Doppler ensemble
   * - ``doppler_commit_interleaved``
     - The example of the Interface specification, section Settings across
       an ensemble: a gain change committed after A2 without HOLD_COMMIT
       lands at B2, and exactly B2, B3, A3 and A4 are flagged
       ENSEMBLE_SEQUENCE.
     - R25
   * - ``doppler_commit_held``
     - The same commit with HOLD_COMMIT on every firing but A0. Every
       filtered line is clean, and the commit lands at the next frame's A0.
     - R25
   * - ``doppler_commit_compound``
     - A commit between angles 1 and 2 of a compounded frame flags angle 2
       ANGLE_SEQUENCE and angle 3 carries it. A held commit in the next
       frame flags nothing and lands at the third frame's first angle.
     - R25
   * - ``doppler_saturating``
     - The filter [4 - 2^-13, -4] over a moving scene, with filtered
       halfwords clipped both ways and SATURATED in the filtered headers.
     - Doppler ensemble
   * - ``doppler_capture_between``
     - A capture of A2's slot after A3 (T = 3) breaks A4's term 2, and a
       capture of another slot after A5 breaks nothing.
     - Doppler ensemble, capture
   * - ``doppler_compound_between``
     - A compounded frame between members that does not end the frame
       breaks nothing. An accumulating angle 2 onto A1's slot (index 1 in
       the same frame and run) does not continue the Doppler member and is
       flagged ANGLE_SEQUENCE. A frame end between A5 and A6 flags A6.
     - Doppler ensemble, compounding
   * - ``doppler_member_skipped``
     - A3 skipped with DESCRIPTOR_ERROR (``accumulate`` set), so A4 and A5
       are flagged and A6 and A7 are clean (T = 3).
     - Doppler ensemble
   * - ``doppler_descriptor_errors``
     - A Doppler descriptor with ``accumulate`` or ``capture``, and under a
       pending commit without hold RF_MODE, DECIMATION 0 and 1 and
       DOPPLER_TAPS 0, 1, 5 and 7, each rejected and followed by an accepted
       member. The shadow set decides with no commit pending and under
       HOLD_COMMIT, both ways. Twelve DESCRIPTOR_ERROR in all, and the commit
       stays pending after each.
     - R25, R27
   * - ``doppler_small``
     - An eight-member ensemble at T = 3 over a moving scene on the small
       build.
     - Doppler ensemble, small build
   * - ``random_doppler_small``, ``random_doppler_interleaved_small``
     - Ensembles drawn on a fixed seed (taps, canceller or random
       coefficients, size, one to three interleaved positions, slots that
       wrap past 1,023 in the first, block bases and stride, a commit in the
       frame with or without HOLD_COMMIT, a member skipped in both frames,
       two frames over the same slots), with random readiness and in the
       second 400 cycles of latency.
     - R25, small build
   * - ``doppler_rate_t4``
     - Eight members of 1,024 steps (512 data beats) back to back at T = 4,
       IQ at decimation 4, with 1,200 cycles of write and read latency and a
       2,048-cycle stall of the whole port 100 periods into the second
       filtered member. No lost sample, and the write and read rates are
       printed (section Doppler timing and errors).
     - R27
   * - ``doppler_rate_t2``
     - Six members of the same lines at T = 2.
     - R27
   * - ``doppler_rate_t4_small``
     - ``doppler_rate_t4`` on the small build.
     - R27, small build
   * - ``doppler_back_to_back_t4``
     - Eight members of 512 steps (256 data beats) back to back at T = 4 and
       the smallest W + L, with 1,200 cycles of write and read latency. Every
       member from the fifth on starts while the header of the one before it
       waits for its response. A hang stops the run at the cycle watchdog.
     - R28
   * - ``doppler_period_smallest``
     - Sixteen members at T = 2, N = 64 at decimation 4 and the smallest
       W + L, one every 263 periods (7 us), with 1,200 cycles of write and
       read latency. No CONTEXT_FULL event and no lost sample.
     - R29
   * - ``doppler_period_short``
     - The same ensemble with N = 16 at one member every 87 periods, the
       shortest that its steps allow. The fifth member finds four lines in
       flight and is skipped with CONTEXT_FULL, and the model decides every
       trigger from the windows of section Doppler timing and errors.
     - R29
   * - ``doppler_overflow_history``
     - T = 2, members of 1,024 steps, the whole port stalled from member 2's
       first step to member 3's last. Member 3 overflows, and member 4's
       filtered header carries OVERFLOW and ENSEMBLE_SEQUENCE, with its own
       term alone past member 3's valid count.
     - R26, overflow
   * - ``doppler_write_error_history``
     - SLVERR on a raw data burst of member 2 at T = 3. WRITE_ERROR in both
       of its headers and in the filtered headers of members 3 and 4, and
       captured.
     - R26, AXI errors
   * - ``doppler_filtered_write_error``
     - SLVERR on a filtered data burst of member 3 at T = 2. WRITE_ERROR in
       both of its headers and in member 4's filtered header, and captured.
     - AXI errors
   * - ``doppler_filtered_header_write_error``
     - DECERR on the filtered header write of member 3 at T = 2. The slot
       record forgets member 3, so member 4 is flagged ENSEMBLE_SEQUENCE.
     - AXI errors
   * - ``doppler_history_read_error``
     - SLVERR on one beat of a history line at T = 3. That term is zero in
       that beat, READ_ERROR in the filtered header, and the beat's address
       and the member's firing captured.
     - AXI errors
   * - ``doppler_history_header_read_error``
     - SLVERR on a history header read at T = 3. The term is zero in every
       beat, with READ_ERROR and no ENSEMBLE_SEQUENCE.
     - AXI errors
   * - ``doppler_context_full``
     - T = 3, every write response held from member 1's header AW, so member
       5 is skipped with CONTEXT_FULL. Members 6 and 7 are flagged
       ENSEMBLE_SEQUENCE and member 8 is clean.
     - Trigger against the line contexts
   * - ``doppler_reset``
     - ``rst_n`` alone in the history read and writes of member 3, with an
       APB access and a trigger of member 0 in the first cycle after it. The
       ensemble restarted at member 1 finds member 0 from before the reset
       but does not count it.
     - R3, R16
   * - ``doppler_checker_small``, ``doppler_checker_saturating_small``
     - A self-check of the testbench with no traffic (``+test=doppler_checker``).
       Memory is filled with the model's twin lines of
       ``random_doppler_small`` or ``doppler_saturating``, every filtered
       block must equal the testbench's filter of its raw blocks, and one
       changed halfword must be found.
     - Doppler ensemble

In every pattern case the AFE still carries speckle echoes, which must not
reach the rings. The model replaces the ring input with the pattern of the
Ingress specification from frame 2 on. A TEST_PATTERN write in the timeline
crosses the APB bridge and reaches the frames within a few periods of the
period it is issued in, and the model takes it as landing 12 periods later.
The case generator refuses a case in which a weighted tap of any firing
reads a frame in those 12 periods, so the exact landing period never matters.

The rows with ``+test=case_registers`` run a model case and then read the
registers that its ``registers.txt`` lists (``R <address> <value> <mask>``),
once every AFE period of the case has passed. Their ``strobes.txt`` moves the
strobe of a channel by changing its skew in the AFE model at a given slot of a
period. A skew of 6 puts the strobe on slot 14, outside the window, and a
change from 0 to 3 in slot 9 adds a second strobe on slot 11 after the one on
slot 8. The model counts WINDOW_ERROR_COUNT as one cycle for every step and
slot in which any lane has a weighted pair outside the ring, because slot s of
every lane serves the same lane channel and beam.

The row of ``range_step_limit`` sets a watchdog of 400,000 cycles. A design
that accepts the first descriptor ignores the second trigger as an overrun,
and the run then fails in a few minutes instead of waiting for a block that
never comes.

Doppler ensembles
-----------------

The Doppler rows run with ``+test=compound +bit_exact``. The model forms every
raw line with the bit-exact twin and applies the rules of the Interface
specification, section Doppler ensemble, to the sequence of accepted firings
(``dv/model/doppler.py``). The slot record holds the run, the index and the
Doppler flag of each slot, and a run is broken by a new frame, a frame gap or
an applied SHADOW_COMMIT. A history term counts when the record and the raw
header in memory both give the line's run, frame and index e - j with DOPPLER
set. The filtered block follows its raw block in ``expected.txt`` and is
compared three ways when its header lands:

* its header under the mask, like any block;
* every halfword of every valid beat, padding included, against the wall
  filter that the testbench computes from the raw blocks as memory holds them,
  with the model's history terms (``doppler.txt``), so a tie of the twin never
  hides an error of the filter;
* with ``+bit_exact``, every sample that no pair near a rounding tie reaches,
  in the own line or a counted history line, against the model's filter of its
  own twin lines.

``doppler.txt`` has ``FILTER <block> <raw block> <T> <h0> <h1> <h2> <h3>`` for
each filtered block, then ``TERM <j> <counts> <address> <writes>`` for each
history term, where the testbench requires the history block to have had
exactly that many headers written, ``ZERO <j> <beat>`` for a history beat read
with an error response, ``SKIP <beat>`` for a beat whose raw or filtered burst
failed, and ``END``. STATUS is compared with ENSEMBLE_SEQUENCE (bit 11)
included. The model prints the filtered-to-raw power over all filtered lines
into the test log (``doppler: still scene cancelled to ...``), and the case
generator refuses a still case above -30 dB or a moving case below 0 dB. The
testbench prints the same figure for each filtered block as memory holds it
(``... dB against the raw line``). A case with ``regions.txt`` (``REGION
<name> <first output> <last output> <max|min> <limit dB>``) also has the
testbench sum the filtered and raw power of those outputs, every beam, over
all filtered blocks in memory, print the figure and fail it outside its
limit, as ``doppler_zero_sum`` does for its still and moving points.

Doppler timing and errors
-------------------------

The cases of ``dv/model/doppler_timing_cases.py`` run with
``+test=doppler_timing``, which is ``+test=compound`` with two additions. A
case with ``rates.txt`` (``WINDOW <first period> <last period>``) has the
testbench count the data beats on W and the beats on R whose handshake falls
in that window, from the first step of member T - 1, the first with a filtered
block, to the last step of the last member. It prints them as MB/s over the
window, and over the periods in which the filtered members step, which is the
rate that the lines produce while they step. The 2,048-cycle stall falls
inside the window, so both figures include the catch-up after it. A case
with ``reset.txt`` (``RESET_AFTER_BLOCKS <blocks> <index>``) runs its
``before/`` case until that many blocks have landed, resets the core once 8
history beats and 4 write beats of the next member have passed, with reads
or writes outstanding, and drives a trigger of descriptor ``<index>`` and an
APB read of ID in the first cycle after ``rst_n`` rises. The trigger must be
counted as TRIGGER_DISABLED, and the main case then runs with its registers
written again and the descriptors and memory kept.

Every row checks its blocks, STATUS and counters as a compounding row does,
and the filtered blocks as section Doppler ensembles describes. The rows
without loss must end with every header at its full valid count and no
OVERFLOW, and the rows at 2 us hang only at the cycle watchdog, which each row
sets to about 1.5 times its length.

Where the outcome depends on the design's timing, the cases are built so that
it does not:

* ``doppler_overflow_history`` stalls the whole port from 4 periods before
  member 2's first step to 8 periods after member 3's last. Member 2 has 512
  data beats, which fit in the 768-beat FIFO, and members 2 and 3 together
  have 1,024, so member 3 overflows and member 2 does not, wherever the FIFO
  stands within some hundred periods of either end. The valid count of
  member 3 is taken from its header, as in ``compound_truncated``. The drain
  after the stall runs at the filter's 8 cycles a beat, four times the rate
  at which member 4 produces, so member 4 does not overflow.
* ``doppler_context_full`` holds the responses with ``HOLD_RESPONSES`` of
  section Compounding and test pattern, so the contexts of members 1 to 4 are
  in use at member 5's trigger whatever the latencies, and the later members
  come ``RELEASE_PERIODS`` after the hold ends.
* ``doppler_period_short`` gives the model a window for the B handshake of
  every member's header, the filtered one where the member has a filtered
  block (``header_bounds`` of the case, which the context model takes in
  place of its default window). The earliest cycle follows
  from the ordering rules alone. A line's last data beat leaves at the end of
  its last step period at the earliest, its burst is answered one write
  latency later and its header one more after that. A member with a filtered
  block reads its history only after the header of the member before it has
  its response, and then needs a read latency, its 8 history beats and two
  write latencies. The latest cycle adds 80 periods to the first path and 60
  to every link of the second, which the case assumes and the specification
  does not state. With one member every 87 periods, member 4 finds member 0
  released at the latest 31 periods before its trigger, and member 5 finds
  member 1 in flight until at least 27 periods after its own. The
  ``doppler_period_smallest`` ensemble cannot show the same. At its N = 64
  the shortest period is 136, and a skipped trigger there would need the
  windows of the members before it narrower than 91 periods, where these
  allowances give 200.
* ``doppler_reset`` resets the core in whichever member is reading its
  history once member 2's blocks have landed. The run after the reset
  rewrites every slot that a member reads but slot 0, which holds member 0
  from before the reset, so the result does not depend on which member the
  reset cut.

Two outcomes follow from rules of the specification that no sentence puts
together, and the cases take them so:

* An error response on the filtered header write alone makes the output
  writer's one response for the pair an error (the flags of the two B
  responses are ORed), so the slot record forgets the member as after any
  header write error (section Compounding), and the next T - 1 filtered lines
  do not count it. The filtered header is not compared, and the raw header has
  no flag.
* An error on a filtered data burst sets WRITE_ERROR in the raw header too
  (an error on a data burst of either block sets it in both headers), so the
  next members, which count that raw line, carry WRITE_ERROR into their
  filtered headers although the raw data are whole.

Compounding and test pattern
----------------------------

The compounding tests run plane-wave frames through the whole chain and compare
every line block, each time its header lands, with the model's coherent sum of
the angles so far. The model takes each angle's line from the reference
beamformer and applies the rules of the Interface specification, section
Compounding, to the sequence of accepted firings: continuation on the same
frame and the previous angle, ANGLE_SEQUENCE otherwise, the smallest valid
length, partial sums beyond it and behind a read error taken as zero, the
header flags ORed along the frame, and 16-bit saturation. A sample that the
rules leave undefined, such as the beats of a burst with a write error, is not
compared. The bit-exact twin is compounded the same way, and a case whose twin
stays below 63 dB on any block is refused, so every block has 3 dB to spare
against the 60 dB target.

A frame of 16 angles puts 16 coherent lines into a 16-bit sum. Each angle is
rounded to the output LSB on its own before it is added, so the single-angle
blocks at the start of a frame limit the gain. The cases set the AFE peak and
GAIN_SHIFT so that the finished frame reaches about 92 % of full scale. The
eight-angle frame of ``compound_eight_angles`` reaches 78 %, because one step
less of GAIN_SHIFT would saturate it.

``dv/model/compound.py`` holds the rules and the extra case files,
``dv/model/compound_cases.py`` the cases and ``dv/model/test_pattern.py`` the
test pattern of the Ingress specification with its case. The testbench runs
them with ``+test=compound`` (``dv/top/tb_top_compound_tests.svh``).

Angles use descriptors 16 and up, steered evenly over +-7.5 degrees (+-4 or
+-5 degrees in a few frames), with beams half a probe pitch apart, dr = 0.5
and S = 1. Each angle is triggered in
the first period after the previous angle's last step, onto line slot 0.

Compounded cases extend the case format. ``bus.txt`` lists the memory model's
actions: ``STALL_WRITES <period> <cycles>`` holds AW and W ready low,
``STALL <period> <cycles>`` holds the whole port, and ``WRITE_ERROR`` or
``READ_ERROR <low> <high> <resp> <skip>`` answers the first burst that touches
the address range after ``skip`` such bursts, with the response on the
matching R beats only. ``HOLD_RESPONSES <block> <cycle>`` holds every
B response from the header AW of that block until the given cycle (counted
from period 0), and the testbench measures how many cycles later the line
context is released. ``HOLD_RESPONSES_AIMED <block> <period> <slot>
<offset>`` ends the hold so that the release falls in cycle t + offset of the
trigger in that period and slot, and the run fails if it does not.
``HOLD_HANDSHAKE <block> <period> <slot> <offset>`` holds only the
B response of that block's header and raises it so that its handshake falls
in cycle t + offset of the trigger in that period and slot. The bursts ahead
of it are answered as usual and the ones behind it wait, and the run fails if
the handshake falls in any other cycle. A case with such holds also has
``verdicts.txt``, with one line ``VERDICT <index> <period> <slot>
ACCEPTED|CONTEXT_FULL <block> <stride> <status> <last firing>`` for each
trigger they aim at, which gives the model's outcome and STATUS and
LAST_FIRING as they stand after that trigger. In ``expected.txt`` a block
marked ``TRUNCATED`` is compared only up to its header's valid count, and an
``A`` line after an ``S`` line gives the value of that sample at or beyond the
block's valid count. ``status.txt`` gets ``CAPTURE WRITE|READ <address> <firing>`` lines,
``EVENTS CONTEXT_FULL <count>`` and ``READ <addr> <value> <mask>``. The
testbench counts CONTEXT_FULL at the sequencer's event output and the context
releases at its ``ctx_release_i``, because neither has a register.

In every compounding test the memory model fails the run if a read reaches
bytes that a write without its B response still covers, or if a write reaches
bytes of a read whose data are still owed, and an R beat must be taken in the
cycle it is offered. Every header field is compared, with the valid count
where the case fixes it, and STATUS, the four counters and the error capture
registers are read at the end. The proof ``compound_order.sby`` shows the
same read order on the proof build.

Angles of one frame may differ in N. The model then cuts or pads the stored
line to the depths of the new one, and a padded depth counts as zero, because
it lies either in the zero padding of the stored line's last beat or at or
beyond the stored valid length.

In ``compound_truncated`` the stall decides the valid length V of the first
angle, so the testbench takes V from the first header, checks that no beat
beyond it was written, and expects V, OVERFLOW and the sum below V in the
second header, with the second angle alone from beat V on.

Random test
-----------

The random test ``random`` runs whole sequences drawn from a fixed seed. The
generator ``dv/model/random_cases.py`` draws them, and ``make_case.py`` writes
them when it is given one of the names ``random_1`` to ``random_4`` (large
build), ``random_small`` or ``random_capture_small`` (small build). A run is
made of segments. Each segment starts after a reset, programs its own settings
and descriptors, and draws four to six firings. Every segment but the last ends
with ``rst_n`` in the middle of traffic, and the next one starts on the fresh
timebase that follows. The segments write to separate 256 MB regions, so
nothing of an earlier segment can be mistaken for a line of a later one. The
uninitialized state of the design is random (``+verilator+rand+reset+2``),
with the seed given in the test list row.

==================  ===========================================================
Item                Draw
==================  ===========================================================
Transmit            Focused (focus within 30 samples of the axis, 150 to 450
                    deep) or a plane wave steered up to 20 degrees, received on
                    unsteered lines or on lines steered with the wave
Grid                Beam spacing of 0.5, 0.75 or 1 pitch, dr from 0.5 to 1.0,
                    n0 from 20 to 300, N from 32 to 200
Timing              S from 0.37 to 1.0, W from 8 to 59 periods and the smallest
                    L that keeps every weighted tap in the ring, plus 0 to 10
                    periods, so most lines sit at or near the smallest W + L
Flags               Line slot and angle index, frame end on 30 % of the lines,
                    accumulate on 10 % of the lines onto a fresh slot
Compounding         Frames of two or three plane-wave angles on one slot and
                    grid, with the angle index skipped in one frame of seven
Settings            Mode, decimation, base, stride, dead elements, window and
                    aperture changed through SHADOW_COMMIT before 40 % of the
                    lines, half of them written while the previous line runs
Triggers            Slot 0 to 15, 1 to 60 periods after the previous line's
                    last step; now and then a trigger while steps remain and
                    one while ENABLE is clear
Illegal firings     One drawn firing in eight gets a descriptor that fails
                    one acceptance check: N = 0, n0 + N past 16,384, W + L
                    below the initialization time, S of zero or above 1.0,
                    dr of zero or above 3/4, or abs(sin_theta) above 4088.
                    Half of the out-of-range codes are the first one past the
                    limit. The next firing follows 1 to 20 periods later, and
                    an angle lost this way breaks its compounding frame
AXI                 Write latency 16 to 1,000 cycles, read latency 16 to 800,
                    AW and W ready 50 to 100 %, B and R valid 70 to 100 %, and
                    stalls of the whole port of 200, 800 or 2,048 cycles
Gain                The output shift that brings the largest output of the
                    segment, compounded sums included, near 30,000
Errors              SLVERR or DECERR on one data beat past the 16th of 30 % of
                    the lines that are sure to land
Resets              ``presetn`` once per segment with an access in flight, and
                    ``rst_n`` at the end of every segment but the last
Captures            In ``random_capture_small`` only, 40 % of the firings outside
                    a compounding frame capture: N of 1 to 47 or 100 to 600,
                    cut to what the stride holds at any block position, W of 0
                    to 40, and one in eight with N = 0 or ``accumulate`` set.
                    A trigger follows 0 to 60 periods after the capture must
                    have ended, now and then one comes during it, W stays
                    ready at least 80 % of cycles and no stall falls within
                    150 periods before a capture or during it
==================  ===========================================================

The memory model answers every burst that touches an error beat with the
error, reads as well as writes. In a capture line that burst is one of up to
256 beats, and all of its beats are left out of the comparison. The beat lies past the 16th, so a compounding
read of the header beat never fails. The generator works out the burst that
carries the beat (Output path specification, section Bursts), the header flags
of every line, the STATUS bits and the address and firing index that the error
capture registers must hold. Compounding follows the Interface specification,
section Compounding: the generator keeps the header and the expected samples
that each line leaves at its block address, and an accumulating line adds
them where the stored header continues the frame, with the beats of a failed
read burst taken as zero. Otherwise it flags ANGLE_SEQUENCE. This is our own
reading of the specification, written for this test.

A drained segment is checked like a model case: every header under the full
mask, every line's SER, no write outside an expected block, STATUS under
``0x7FF``, the four counters, both error capture pairs, LAST_FIRING, and
``irq_o`` against ``STATUS & IRQ_ENABLE``. The model skips an illegal firing
with DESCRIPTOR_ERROR, so it has no block, and a later angle of its line is
flagged ANGLE_SEQUENCE. A segment cut by ``rst_n`` reads the overrun, disabled
and descriptor error counters against the model at the latest stretch of 16
periods before the reset that holds no trigger, timed write or ``presetn``.

Where the outcome depends on timing that the model cannot know, the test
checks the rest:

* ``rst_n`` falls with an APB read of ID open. The read must complete, with
  PSLVERR or with the right data. A read while ``rst_n`` is held answers
  PSLVERR.
* A line that ended at least 200 periods before ``rst_n`` must be in memory
  exactly. A line in flight either has its header, and then all of it is
  checked, or has no header at all. Nothing may land outside the expected
  blocks.
* The first access after ``rst_n`` rises starts at the first ``pclk`` edge and
  must answer PSLVERR, because its setup phase falls within the four edges in
  which the bridge still sees the core in reset. From the 6th edge on, ID reads
  back. Then CTRL, STATUS, IRQ_ENABLE, the counters, the error capture
  registers and the shadowed registers read zero, STATE reads IDLE with frame
  0, and ``irq_o`` is low.
* In the first cycle after ``rst_n`` rises, AWVALID, WVALID, ARVALID, BREADY
  and RREADY are low, and BREADY and RREADY are low during the reset.
* The next segment's first firing and every later one are exact.
* ``presetn`` falls one to four ``pclk`` cycles into a write or a read of
  word 3 of descriptor 1023, which no trigger uses. The Register specification,
  section Resets, promises that the APB side drops the access and that the
  core performs it whole if it had left the bridge. So the word must then read
  either the old or the new value, and stay so. The first access after
  ``presetn`` rises starts in the first ``pclk`` cycle and must complete
  without PSLVERR. The lines in flight and the datapath are untouched, so every
  line of the segment is checked exactly.

The six reset cases of the requirements are run by these tests.

======================================  ==================================================
Case                                    Tests
======================================  ==================================================
``rst_n``, plain line in flight         ``reset_core_mid_burst``, ``random_1``, ``random_3``
``rst_n``, read-add-write in flight     ``random_2``, ``random_4``
``rst_n``, APB access in flight         every ``random`` seed
``presetn``, plain line in flight       ``random_3``
``presetn``, read-add-write in flight   every ``random`` seed
``presetn``, APB access in flight       ``reset_apb_mid_access``, every ``random`` seed
======================================  ==================================================

Each seed takes one to one and a half minutes of simulation on the large
build, after up to two minutes of generation, and ``random_small`` about 11 s
of simulation after 15 s of generation (CPU time). Its seed was picked among
eight from the model's summary alone, before any run, because its sequence
has ``rst_n`` during an accumulating line and a firing whose W + L is 22, one
below the small build's initialization time. The seeds of the test list, run
with ``scripts/run_tests.sh top random`` (``make top-run`` with the case and
plusargs of their rows), gave:

============  ========  =====  ==================  ==========  ============  =============  ================================  =======
Seed          Segments  Lines  Cut by ``rst_n``    Lowest SER  Write errors  Read errors    Illegal firings                   Result
============  ========  =====  ==================  ==========  ============  =============  ================================  =======
random_1      2         8      1 dropped           74.6 dB     2             1 capture      N = 0                             pass
random_2      2         7      1 dropped           68.9 dB     3             1 capture      N = 0, range_step = 299           pass
random_3      3         13     2 dropped           63.2 dB     3             none           n0 = 16,200                       pass
random_4      2         7      1 dropped           70.9 dB     3             1 capture      sin_theta = -4089                 pass
random_small  2         9      1 dropped           69.6 dB     2             1 capture      W + L = 22                        pass
============  ========  =====  ==================  ==========  ============  =============  ================================  =======

The lines column counts the blocks that were compared, and write errors count
the injected ranges. To show that the test can fail, it was run once on a copy
of the design in which STATUS.ANGLE_SEQUENCE is never set, with a one-segment
seed that expects it. The test stopped with STATUS read as ``0x581`` against
the expected ``0x781``, and the same seed passed on the design.

Unit tests
----------

Each unit test is a folder of ``dv/unit`` and runs with ``make unit
UNIT=<name> BUILD=<folder>``. The specification of each unit describes its
test in full.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Checks
   * - ``apb_bridge``
     - Clock crossing of the register access at random clock ratios, with each
       reset alone in the middle of an access and the first access after it.
       ``presetn`` also falls at the start edge of an access and at each of
       the four edges after it, and every flop that the edge loads outside the
       ``presetn`` domain is then forced to its old or new value at random, as
       a fall inside its setup and hold window can leave it. The core must see
       nothing or the whole access, and the next access must complete.
       ``rst_n`` also falls at the start edge, and every ``pclk`` flop whose
       next value differs with the request phase cleared takes either value at
       random. The access must then end with PSLVERR and the core must see
       nothing or the whole access.
   * - ``regs``
     - Register map and PSLVERR, strobes, STATUS and interrupt, counters, error
       capture, SHADOW_COMMIT and the descriptor path, on the large and proof
       builds. The descriptor request's word and data hold through ``rst_n``.
   * - ``sequencer``
     - Trigger acceptance, overruns, each rejected descriptor field at its
       limit, step pacing, contexts and frame counting, on the small build.
       ``rst_n`` also falls at the edges around 400 descriptor word writes,
       with and without a colliding fetch, and each input bit of the table's
       RAM takes its value from one of several samples with random subsets of
       the reset flops cleared. The entry must hold its old word or the whole
       new one, and no other entry may change.
   * - ``ingress``
     - Timebase and ingress of the large, small and proof builds against a
       cycle model, with skew, stray strobes, DC removal and the test pattern.
   * - ``delay_large``
     - Beam geometry, initialization and one delay engine per lane of the
       large build. Every tap against the physical reference and exactly
       against the programmed fields, every load and broadcast against its
       model.
   * - ``delay_small``
     - ``delay_large`` on the small build, with a plane-wave line of 32,767
       steps.
   * - ``delay_proof``
     - ``delay_large`` on the proof build, with twelve idle slots per lane and
       the 32,767-step line.
   * - ``sample_buffer``
     - Ring writes and the window rule on the three builds, taps at both window
       edges and beyond, ring wrap and a reset in mid-traffic.
   * - ``interpolator``
     - Every phase against the coefficient table and against cubic Lagrange
       in double precision.
   * - ``apodization``
     - Window index, aperture edges, gain shifts, weights and dead elements on
       several builds and lanes.
   * - ``lane``
     - Sample buffer, interpolator and apodization of two large and one small
       lane behind a stand-in delay engine.
   * - ``channel_sum``
     - Beam sums of the three builds against an integer sum, with lanes at
       their limits, window errors and resets.
   * - ``iq_demod``
     - IQ demodulator of the three builds bit for bit against the model in
       ``gen.py``, in both modes and every decimation.
   * - ``output_path``
     - Output writer and AXI master of the three builds against a memory
       model, with error responses, 4 KB splits, overflow and reset.
   * - ``axi_master``
     - Write bursts through the AXI master against a subordinate with random
       readiness, then against one that waits for WVALID before it raises
       AWREADY, as AXI4 allows.
   * - ``output_formal``
     - Eight copies of the output path proof harness with random stimulus, so
       its properties run in Verilator.
   * - ``compound``
     - Output writer, compounding engine and AXI master of the large and small
       builds against a compounding scoreboard, with read errors, lost and
       truncated first angles, the sizing case and a reset in a read-add-write.
   * - ``wall_filter``
     - Wall filter alone against a model of the engine's side and the filter
       arithmetic in ``gen.py``, with every T and term pattern, clipping,
       rounding ties, backpressure, resets in mid-beat and the 4T cycles of a
       beat.
   * - ``ram_wrappers``
     - Macro mapping of the RAM wrappers against plain array models.

``make test`` also runs the model self-check (``dv/model/selftest.py``) as
``model_selftest``.

Formal proofs and mutants
-------------------------

``make formal`` runs every ``dv/formal/*.sby`` on the proof build, and ``make
formal-sim`` runs the concurrent SVA twins of the proofs in Verilator. Both
are part of ``make check``. The Formal proofs specification gives each
harness, its mode and its results.

============================  ============================================================
Proof                         Property
============================  ============================================================
``beam_geometry.sby``         Every channel-beam pair is served exactly once per step.
``sample_buffer.sby``         A valid tap lies inside the ring, and the RAM is written and
                              read as the window rule needs.
``sample_buffer_data.sby``    A valid tap returns the sample written for its frame.
``regs.sby``                  The shadow set changes only at an acceptance with a commit
                              pending.
``shadow_commit.sby``         SHADOW_COMMIT is pending exactly while a commit write is
                              outstanding.
``channel_sum.sby``           No accumulator of the channel sum can overflow.
``output_path.sby``           No output word is lost or duplicated under backpressure
                              (bounded).
``output_packer.sby``         Every output sample lands once in the beat and halfword of its
                              place.
``output_fifo.sby``           The output FIFO returns every beat once, in order and
                              unchanged.
``output_writer.sby``         The writer never reads an empty FIFO and passes the marked
                              beat on once, with Doppler members and accumulating lines
                              held for the reader's sums.
``output_axi_write.sby``      The AXI master sends every beat on W once and in order, never
                              ahead of its burst's AW, and answers every command in order
                              with its tag.
``compound_order.sby``        No compounding read passes a write of an earlier line to its
                              slot, and no history read of a filtered Doppler member passes
                              a write of an earlier line to any of its history slots.
``compound_cover.sby``        History reads happen for T = 2 and 3, and reads and history
                              reads after a hold (cover).
``compound_cover_taps4.sby``  A history read happens for T = 4 (cover).
``output_doppler.sby``        The compounding engine sends a filtered member's commands
                              twice, raw and copied to the filtered block, and every other
                              command once, in order, and answers each command once, a pair
                              only with its second B response and both errors ORed.
``doppler_beats.sby``         Every beat of the engine's Doppler path leaves on W once in its
                              raw burst and, for a filtered member, once in place in its copy
                              (bounded).
``delay_state.sby``           The delay state read for a slot is its write-back of one
                              period earlier or its load.
``delay_idle.sby``            A delay pass without a step or a load keeps the state.
``capture_ring.sby``          Every capture read finds a whole block of written samples in
                              its lane's ring, and the reader begins and stops blocks by the
                              overflow rule.
``capture_writer.sby``        Every capture beat granted leaves the writer once and in order,
                              its commands stay inside the line, and the header counts the
                              blocks and beats passed.
``capture_marker.sby``        A capture header is issued only after the last data response
                              of its line and carries the final OVERFLOW and WRITE_ERROR.
============================  ============================================================

The proofs of the Doppler ensemble were timed one at a time with sby, pinned
to cores 0 and 1 (``taskset -c 0,1``) while other proofs ran on the other
cores (load average 7 to 10, and 36 at the end of the last run):
``compound_order.sby`` 73 s, ``compound_cover.sby`` 205 s,
``compound_cover_taps4.sby`` 36 s, ``output_writer.sby`` 9.5 s,
``output_doppler.sby`` 69 s and ``doppler_beats.sby`` 1,056 s. Each passed
within its limit. ``doppler_beats.sby`` is
bounded at 21 cycles from reset, enough for a marked header of a filtered
member to leave in both blocks at any T (step 9 in a cover run of the same
harness) and a marked data beat at T = 2 (step 20), but not a filtered data
beat at T = 3 or 4 nor a whole line of several bursts. The others are unbounded (k-induction of
depth 2), and the two cover runs reach all their covers. ``make formal-sim``
runs the twins of all their properties, and in the compounding order harness
it also checks the data of every history read that reaches the wall filter,
with T = 4 members of up to 64 data beats, whose history takes several
groups of the proof build's read buffer (Formal proofs specification,
section Compounding order). One ``make formal BUILD=build_df
FORMAL_JOBS=1`` run of all 21 proofs, pinned to cores 2 and 3 at a load
average of 31 to 55, passed in 35 minutes 15 s, of which ``doppler_beats.sby``
took 1,009 s. The Formal proofs specification gives the harnesses and what
each proof leaves out.

``make mutants`` applies each row of ``dv/mutants/mutants.tsv``, one changed
RTL line, to a copy of the tree and runs the unit test that the row names,
which must then fail. A row marked equivalent names an eqy file instead, and
passes only when eqy proves the changed RTL equal to the original. A mutant
that survives fails the run unless its row is waived with a reason, and more
than two waivers fail it as well. ``make mutants-draw`` appends rows drawn with
shuf from the statement lines of every unit except the package, the build tops
and the wrappers. Assertions and the generate ifs of elaboration checks are
left out, and each row names the unit test with the fewest RTL files that
compiles its line. A row is never edited, and it leaves the table only
when it does not build or its line is gone. A row whose line has moved is
found by its text, which must then be unique in the file.

The table has 63 rows. Rows m01 to m33 were drawn across all units, and 26 of
them remain. Row m26 left the table when the beam geometry's context port was
renamed from ``lane_ctx_i`` to ``geometry_ctx_i``, because the rename removed
the line of the row, which read ``lane_ctx_i.beam_spacing``. Row m16 left it
when the sequencer's trigger flag gained its timebase term, which changed the
row's line ``seen_in_period_q <= !slot15 && (seen_in_period_q || trigger_i);``.
Rows m02 and m28 left it when the register file's descriptor request was split
into flip-flops of its own and the descriptor table's port took the write
strobe, which changed their lines ``desc_req_q.valid <= 1'b1;`` and
``ram_req  = fetch_i || apb_read || apb_write;``. Row m62 makes the same change
as m02 on the new line. Rows m34 to m43, five control and five data rows, were drawn from the lines
that raw channel capture added or changed, and rows m44 to
m47, two control and two data rows, from the capture reader alone, which the
first capture draw reached only once:

.. code-block:: text

   make mutants-draw DRAW_ARGS="--count 10 --seed 26 --changed-since 00d13c5"
   python3 scripts/draw_mutants.py --count 4 --seed 27 --files rtl/capture/

===  ============================  =============================================  ===============  ===================================
Row  Line                          Change                                         Test             Failure
===  ============================  =============================================  ===============  ===================================
m34  ``ubf_output_writer.sv:634``  burst command length ``burst_beats + 1'b1``    ``output_path``  WLAST does not match AWLEN
m35  ``ubf_sequencer.sv:234``      ``settings_q`` reset to 1                      ``sequencer``    window stream without an accepted
                                                                                                   firing
m36  ``ubf_output_writer.sv:318``  FIFO write on a packer beat ``&&``             ``output_path``  assertion
                                   a capture beat                                                  ``packer_beat_outside_capture``
m37  ``ubf_output_writer.sv:428``  beat accepted for every other context          ``output_path``  beat 0 of a line written 0 times
m38  ``ubf_compound.sv:369``       command pop on valid ``||`` ready              ``compound``     assertion ``no_pop_when_empty`` of
                                                                                                   the command queue
m39  ``ubf_output_writer.sv:425``  capture overflow for every other context       ``output_path``  header word 2 with the wrong
                                                                                                   overflow bit
m40  ``ubf_output_writer.sv:395``  grant room from ``claimed_next - BlockBeats``  ``output_path``  no grant, watchdog after 400,000
                                                                                                   cycles
m41  ``ubf_capture.sv:266``        even read on ``issue && ... || !dead``         ``capture``      assertion ``capture_block_written``
                                                                                                   of the sample buffer
m42  ``ubf_compound.sv:330``       command count down on a push                   ``compound``     assertion ``commands_counted``
m43  ``ubf_output_writer.sv:393``  order free with a line in flight               ``output_path``  assertion ``start_after_capture``
m44  ``ubf_capture.sv:297``         pending blocks count up on the last read       ``capture``      assertion ``read_of_written_block``
m45  ``ubf_capture.sv:281``         last position of a block inverted              ``capture``      assertion ``end_after_every_beat``
m46  ``ubf_capture.sv:265``         paired read on positions other than 4j         ``capture``      assertion ``end_after_every_beat``
m47  ``ubf_capture.sv:169``         granted blocks count down on a grant           ``capture``      assertion ``end_after_every_beat``
===  ============================  =============================================  ===============  ===================================

The line numbers are those of the draw. m35 survived the sequencer test at
first, because nothing checked the window stream outside a capture. With
``settings_q`` reset to 1 the sequencer streams a window table into the spare
bank after every reset, with no firing. The test now checks that every
stream starts three cycles after ``accept_o`` and carries its 16 words in
order in consecutive cycles, and it kills m35 right after the first reset.

``MUTANT_JOBS=2 make mutants`` ran the 40 rows in 36 minutes, niced on a
shared eight-core machine. It killed 37 rows and proved the other 3 (m03,
m09, m12) equivalent, with none waived. Every one of the 30 older rows was
found by its unique text, 21 of them away from the line number of their
draw. Rows m44 to m47 were each applied by hand to a copy of the tree and
run with ``make unit UNIT=capture``, and all four failed with the assertion
named in the table.

Rows m48 to m58 come from the lines changed since revision 0b128df, which
registered the capture grant, narrowed the sequencer's boundary, streamed the
window table from the register block and trimmed the lane's delay engine,
apodization and interpolator. The first draw gave five control and five data
rows, m48 to m57. Row m49 fell on the delay engine's elaboration check
``if (Digits != 3)``, and its mutant stops the elaboration with ``$error``, so
it does not build and left the table. We drew m58 in its place with a second
draw of one control row. Since then the draw leaves out generate ifs that
only stop the elaboration, and the simulation builds treat an elaboration-time
``$error`` as an error (Verilator reports it as a warning otherwise, and the
m49 mutant then built and passed its test). The draws reached no line of the
interpolator or its coefficient table.

.. code-block:: text

   python3 scripts/draw_mutants.py --count 10 --seed 28 --changed-since 0b128df
   python3 scripts/draw_mutants.py --count 1 --control 1 --data 0 --seed 29 --changed-since 0b128df

===  =============================  ==============================================  ===============  ===================================
Row  Line                           Change                                          Test             Failure
===  =============================  ==============================================  ===============  ===================================
m48  ``ubf_delay_init.sv:161``      element pitch with its sign bit set             ``delay_small``  pair load of channel 0 beam 0 with
                                                                                                     the wrong K and h
m50  ``ubf_capture.sv:287``         reads done only on an overflow ``&&`` no        ``capture``      no capture end, watchdog after
                                    blocks left                                                      1,500,000 cycles
m51  ``ubf_beam_geometry.sv:148``   aperture slope with its sign bit set            ``delay_small``  gain mantissa 2048, expected 4095
m52  ``ubf_window_stream.sv:26``    rounded lane weight shifted left                ``sequencer``    window weight not streamed
m53  ``ubf_apodization.sv:554``     weighted sum row held uninverted                ``apodization``  weighted sample mismatch, then
                                                                                                     assertion
                                                                                                     ``no_error_without_weight``
m54  ``ubf_apodization.sv:315``     low element product taken uninverted            ``apodization``  23,535 mismatches or missed cases
m55  ``ubf_delay_engine.sv:257``    move term rows shifted right by their digit     ``delay_small``  K away from the exact delay from
                                                                                                     step 10 of the largest depth
m56  ``ubf_delay_engine.sv:73``     three-operand sum joins its halves with ``&``   ``delay_small``  delay 297.8125 against 297.5202 at
                                                                                                     step 0
m57  ``ubf_apodization.sv:363``     low difference sum cast one bit short of        ``apodization``  59,334 mismatches or missed cases
                                    ``LowW``, which drops its carry
m58  ``ubf_apodization.sv:283``     held low product stored uninverted              ``apodization``  35,339 mismatches or missed cases
===  =============================  ==============================================  ===============  ===================================

Rows m48 and m50 to m52 and m58 are control rows, and m53 to m57 are data rows.
The rows were run with ``SIM_JOBS=2 MUTANT_JOBS=2 python3 scripts/run_mutants.py``
and their ids, niced, in ten minutes for m48 to m57 and three for m58.
Each of the ten rows failed its test on its first run, so none needed a new
test or a proof. m50 is killed by the capture testbench's cycle watchdog, because
without an overflow the reader never ends its capture.

On the tree of these rows every older row is found by its unique text, so none
of them left the table for the changes since 0b128df except m26. The 43 older
rows were run again with ``MUTANT_JOBS=2 python3 scripts/run_mutants.py`` and
their ids, niced, in 33 minutes, with an elaboration-time ``$error`` failing
the build.
The run killed 40 rows and proved m03, m09 and m12 equivalent, with none
waived.

Rows m59 and m60 come from the lines changed since revision 4b9d342 in the
sequencer and the APB bridge, which gave the trigger flag its timebase term and
the bridge its registered start.

.. code-block:: text

   python3 scripts/draw_mutants.py --count 2 --seed 1 --changed-since 4b9d342 \
       --files 'rtl/ctrl/(ubf_sequencer|ubf_apb_bridge)\.sv'

===  =============================  ==============================================  ===============  ===================================
Row  Line                           Change                                          Test             Failure
===  =============================  ==============================================  ===============  ===================================
m59  ``ubf_apb_bridge.sv:166``      ``start_q`` reset to 1                          ``apb_bridge``   assertion ``ack_follows_request``
m60  ``ubf_sequencer.sv:162``       trigger flag kept only in slot 15               ``sequencer``    second trigger in one period not
                                                                                                     an overrun
===  =============================  ==============================================  ===============  ===================================

m59 is a control row and m60 a data row. Both were run with
``python3 scripts/run_mutants.py m59 m60`` and failed their tests on the first
run.

Rows m61 to m64, two control and two data rows, come from the lines changed
since revision 83d6744 in the APB bridge, the descriptor table and the
register file, which gave the bridge its mirror of the request phase and the
table its write that an ``rst_n`` at the write edge cannot tear:

.. code-block:: text

   python3 scripts/draw_mutants.py --count 4 --seed 2 --changed-since 83d6744 \
       --files 'rtl/ctrl/(ubf_apb_bridge|ubf_desc_table|ubf_regs)\.sv'

===  =============================  ==============================================  ===============  ===================================
Row  Line                           Change                                          Test             Failure
===  =============================  ==============================================  ===============  ===================================
m61  ``ubf_desc_table.sv:56``       table write only while a fetch has the port     ``sequencer``    no descriptor write lands,
                                                                                                     watchdog after 5,000,000 cycles
m62  ``ubf_regs.sv:550``            descriptor request never valid                  ``regs``         no descriptor answer, watchdog
                                                                                                     after 200,000 cycles
m63  ``ubf_desc_table.sv:69``       fetch address only during a write               ``sequencer``    line context 0 fields
m64  ``ubf_apb_bridge.sv:140``      mirror not flipped at the start of an access    ``apb_bridge``   PSLVERR on the first access
===  =============================  ==============================================  ===============  ===================================

All four were run with ``MUTANT_JOBS=3 python3 scripts/run_mutants.py m61 m62
m63 m64`` and failed their tests on the first run.

Rows m65 to m71 come from the lines of the compounding reader and the output
writer that split a small read buffer between a member's history groups and
its write bursts. Those lines are live only in the proof build, which the
``compound`` unit test now runs as its third bench. They were drawn in two
runs of seven rows in all:

.. code-block:: text

   python3 scripts/draw_mutants.py --count 6 --seed 1 --changed-since 9bdb48b \
       --files 'rtl/output/(ubf_compound_reader|ubf_output_writer)\.sv'
   python3 scripts/draw_mutants.py --count 8 --seed 2 --changed-since 9bdb48b \
       --files 'rtl/output/(ubf_compound_reader|ubf_output_writer)\.sv'

===  ==================================  =========================================  ==============  ====================================
Row  Line                                Change                                     Test            Result
===  ==================================  =========================================  ==============  ====================================
m65  ``ubf_compound_reader.sv:268``      one-block group cap compared less header   ``compound``    first burst of 1 beat, expected 16
m66  ``ubf_compound_reader.sv:269``      one-block group cap less header            eqy             equivalent (cap never above 16)
m67  ``ubf_output_writer.sv:569``        three-block burst clamp at ``>=``          eqy             equivalent
m68  ``ubf_compound_reader.sv:259``      two-block group cap less header            ``compound``    first burst of 7 beats, expected 9
m69  ``ubf_output_writer.sv:572``        one-block burst clamp at ``>=``            eqy             equivalent
m70  ``ubf_output_writer.sv:566``        two-block burst clamp at ``>=``            eqy             equivalent
m71  ``ubf_compound_reader.sv:264``      three-block group cap less header          ``compound``    first burst of 4 beats, expected 6
===  ==================================  =========================================  ==============  ====================================

The four equivalence proofs elaborate both sides with the proof build's
configuration (``-G Cfg=ubf_pkg::UBF_PROOF``), because the other builds remove
these lines. Each failed as it should on a copy with a change that is not
equivalent (the writer's clamp at ``> LineBurstBeats3 + 1``, the reader's
one-block compare less the header). A smaller first group stays live and
correct, so m68 and m71 are caught only by the harness's check of every
history burst's length against the Output path specification, section
Compounding engine, step 2, and the writer's bursts of a line that reads are
checked against their limit in the same harness. m65, m68 and m71 were run
with ``MUTANT_JOBS=4 python3 scripts/run_mutants.py m65 m68 m71`` and failed
their test on the first run. The four eqy files were run with eqy on their
own and passed.

Deliberate test bugs
--------------------

An assertion that restates the logic it watches cannot fail, so the assertions
below are stated from other signals: the module's ports, the ports of its RAM
wrappers, or a shadow of the protocol state kept in the assertion section. The
ingress keeps the first strobe of each channel in the window and its sample,
and checks the capture registers against them in slot 14 of every period in
which the test pattern was not active since the last check. It also counts the
``strobe_seen_o`` pulses since reset. The descriptor table compares the RAM's
write enable and address with the answered word writes at its request port.
The AXI master counts AW handshakes against W bursts at its AXI port, where a
W beat needs an accepted AW or, with the counts equal, the AW on the bus
(Output path specification, section AXI master), and it checks BREADY and
RREADY against ``rst_n`` and its value at the previous edge. The sample buffer
compares the channel fields of the write and read addresses at the ports of
each bank. The word-level rule of the RAM is ``read_write_collision`` of
``ubf_ram_1r1w``. The beam geometry keeps the steps of the last two periods as
taken from ``step_i`` in slot 15 and checks every broadcast and slot tag
against the schedule of slot s in time slot (s + 8) mod 16.

Each of them was checked against a deliberate test bug, planted by hand in a
copy of the RTL and never in the product. The worktree was copied without its
build folder (``rsync -a --exclude build --exclude .git``), the one line of
the row was changed in the copy, and the row's unit test was run in the copy
with ``make unit UNIT=<unit>``. Every run in the table fails on the named
assertion, except where the row says otherwise. The same unit tests pass on
the unchanged RTL.

.. list-table::
   :header-rows: 1
   :widths: 14 10 40 14 22

   * - Assertion
     - Unit
     - Planted change (file: old text -> new text)
     - Test run
     - Result
   * - ``accept_in_window``
     - ingress
     - ``rtl/front/ubf_ingress.sv``: ``accept[channel] = afe_valid_i[channel]
       && in_window && !got_q[channel];`` -> ``accept[channel] =
       afe_valid_i[channel] && in_window;``
     - ``make unit UNIT=ingress``
     - fails: ``Assertion failed in tb_ingress.u_small.u_dut.accept_in_window``
   * - ``strobe_seen_once``
     - ingress
     - ``rtl/front/ubf_ingress.sv``: ``assign strobe_seen_o = strobe_any_q &&
       !seen_q;`` -> ``assign strobe_seen_o = strobe_any_q;``
     - ``make unit UNIT=ingress``
     - fails: ``Assertion failed in tb_ingress.u_small.u_dut.strobe_seen_once``
   * - ``strobe_seen_on_first``
     - ingress
     - ``rtl/front/ubf_ingress.sv``, reset arm: ``seen_q <= 1'b0;`` ->
       ``seen_q <= 1'b1;``
     - ``make unit UNIT=ingress``
     - fails: ``Assertion failed in
       tb_ingress.u_small.u_dut.strobe_seen_on_first``
   * - ``strobe_seen_after_strobe``
     - ingress
     - ``rtl/front/ubf_ingress.sv``: ``strobe_any_q <= |afe_valid_i;`` ->
       ``strobe_any_q <= 1'b1;``
     - ``make unit UNIT=ingress``
     - fails: ``Assertion failed in
       tb_ingress.u_small.u_dut.strobe_seen_after_strobe``
   * - ``write_only_when_answered``
     - sequencer
     - ``rtl/ctrl/ubf_desc_table.sv``: ``assign apb_write = !fetch_i &&
       state_q == TableData && desc_req_i.write;`` -> ``assign apb_write =
       state_q == TableData && desc_req_i.write;``
     - ``make unit UNIT=sequencer``
     - fails: ``Assertion failed in
       tb_sequencer.u_dut.u_desc_table.write_only_when_answered``
   * - ``no_w_without_aw``
     - output_path
     - ``rtl/output/ubf_axi_master.sv``: ``assign w_valid = !data_empty &&
       (!w_on_address || (aw_valid && !w_ahead_q));`` -> ``assign w_valid =
       !data_empty && (!w_on_address || aw_valid);``
     - ``make unit UNIT=output_path``
     - fails: ``Assertion failed in
       tb_output_path.u_small.u_axi_master.no_w_without_aw``. The same copy
       passes ``make unit UNIT=axi_master`` and ``make unit UNIT=compound``,
       which never send a beat of the next burst while the AW of a burst
       sent whole ahead of it still waits.
   * - ``no_w_without_aw``
     - axi_master
     - ``rtl/output/ubf_axi_master.sv``: ``assign w_valid = !data_empty &&
       (!w_on_address || (aw_valid && !w_ahead_q));`` -> ``assign w_valid =
       !data_empty && (!w_on_address || !w_ahead_q);``
     - ``make unit UNIT=axi_master``
     - fails: ``Assertion failed in tb_axi_master.u_dut.no_w_without_aw``
   * - ``no_response_in_reset``
     - axi_master
     - ``rtl/output/ubf_axi_master.sv``: ``if (!rst_n) ready_q <= 1'b0;`` ->
       ``if (!rst_n) ready_q <= 1'b1;``
     - ``make unit UNIT=axi_master``
     - fails: ``Assertion failed in tb_axi_master.u_dut.no_response_in_reset``
   * - ``write_never_meets_read``
     - sample_buffer
     - ``rtl/lane/ubf_sample_buffer.sv``: ``nominal[c]  = pending_q[c] &&
       since_frame_q == SLOT_W'(c) && !blocked[c];`` -> ``nominal[c]  =
       pending_q[c] && since_frame_q == SLOT_W'(c);``
     - ``make unit UNIT=sample_buffer ARGS=+verilator+error+limit+20``
     - fails: ``Assertion failed in
       tb_sample_buffer.u_proof.u_dut.g_bank_check[1].write_never_meets_read``,
       in the first cycle beside ``read_write_collision`` of the RAM and in
       the next cycle alone. With the default limit of one error the run
       stops on ``read_write_collision``, which Verilator reports first.
   * - ``broadcast_on_schedule``
     - delay_proof
     - ``rtl/lane/ubf_beam_geometry.sv``: ``bcast_step_q <= running &&
       source.step;`` -> ``bcast_step_q <= running && pending_step_q;``
     - ``make unit UNIT=delay_proof``
     - fails: ``Assertion failed in
       tb_delay_proof.u_bench.u_beam_geometry.broadcast_on_schedule``
   * - ``slot_tag_on_schedule``
     - delay_small
     - ``rtl/lane/ubf_beam_geometry.sv``: ``slot_tag_o.index <=
       source.tag.index;`` -> ``slot_tag_o.index <= pending_q.index;``
     - ``make unit UNIT=delay_small``
     - fails: ``Assertion failed in
       tb_delay_small.u_bench.u_beam_geometry.slot_tag_on_schedule``. The
       same copy passes ``make unit UNIT=delay_proof``, whose slots 8 to 15
       are idle, and only their tags leave after ``pending_q`` has moved on.

Coverage
--------

Every unit and top-level testbench is built with Verilator line coverage
(``--coverage-line``) and cover properties (``--coverage-user``), and each test
of ``make test`` leaves its own data file in ``build/coverage``. The testbench
code itself is not instrumented, but its cover properties are. ``make
coverage`` merges the files with ``verilator_coverage --write``, reads the
merged data and checks the RTL in ``rtl/`` against three targets: 90 % of its
lines, 90 % of its branches and a hit on every cover point of the plan. It
prints the figures per file and every cover point with its hit count, and
writes the lines and branches that were missed to
``build/coverage/uncovered.txt``. The top-level tests use one binary per
build for both their checks and their coverage, so nothing is simulated twice.

Verilator puts a counter on every block of statements and on every arm of a
decision. We count them as follows.

=====================================================  =====================================================
Verilator point                                        Counted as
=====================================================  =====================================================
``block`` (the statements of a process or loop body)    the source lines it lists
``if``, ``else``, ``elsif``, ``case``                   one branch, and the source lines it lists
``cond_then``, ``cond_else`` (the arms of ``?:``)       one branch, and its line
=====================================================  =====================================================

A line is covered when any point that lists it was hit. A branch is one arm
at one place in the source. The counts of all instances, both shipped builds,
the proof build of the unit tests and every test are added before a branch is
judged, so an arm counts as covered if any test took it in any instance. An
``if`` without an ``else`` still has an else arm, the condition being false,
and it counts as a branch. ``elsif`` is Verilator's name for an ``if`` whose
else arm is another ``if``, as in ``if (!rst_n) ... else if ...``. Code that no
build elaborates, such as the arm of a generate ``if`` that no configuration
takes, has no points and is not counted.

Exclusions are listed in ``dv/coverage_exclusions.txt``, one per line, as the
file, the text of the source line that carries the point and the reason. An
exclusion removes every point whose first line has exactly that text, and one
on a function header removes the whole function. The exclusions are of three
kinds: default arms of a ``unique case`` that no state encoding reaches,
constant functions that Verilator instruments although they run only at
elaboration to size a parameter, and the X model of a read of the word being
written in ``ubf_ram_1r1w``, which its users never do. An exclusion that
matches no point fails the target, so none can outlive the code it was
written for.

``make coverage`` fails when a figure is below 90 %, when a cover point was
never hit, when a unit test or a row of ``dv/top/tests.txt`` has left no data
(a test that failed writes none), when a line of the merged data cannot be
parsed, or when the data hold a point type or comment that the rules above do
not cover.

Cover points
~~~~~~~~~~~~

The cover points are the cover properties of ``dv/top/tb_cover.sv``, which the
top-level testbench instantiates. Most of them watch the ports or the event
lines that the units send to the register file (``events`` in ``ubf_top``).
The rest name the DUT signal in the table. A cover point counts the cycles in
which its condition holds, or, for the resets, the resets that found the
condition true.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - Cover point
     - Event
     - Observed at
   * - ``c_trigger_overrun``
     - Trigger while steps remain (TRIGGER_OVERRUN)
     - ``events``
   * - ``c_trigger_disabled``
     - Trigger while ENABLE is clear (TRIGGER_DISABLED)
     - ``events``
   * - ``c_descriptor_error``
     - Descriptor rejected at acceptance (DESCRIPTOR_ERROR)
     - ``events``
   * - ``c_context_full``
     - Trigger with every line context in use (CONTEXT_FULL)
     - ``events``
   * - ``c_window_error``
     - Weighted tap outside the ring window (WINDOW_ERROR)
     - ``events``
   * - ``c_align_error``
     - Missing, double or misplaced strobe (ALIGN_ERROR)
     - ``align_error``
   * - ``c_input_saturation``
     - A saturation counter above zero
     - ``sat_count``
   * - ``c_overflow``
     - Beat dropped at a full output FIFO (OVERFLOW)
     - ``events``
   * - ``c_write_slverr``, ``c_write_decerr``
     - B response SLVERR, and DECERR
     - AXI port
   * - ``c_read_error_data``, ``c_read_error_header``
     - R beat with an error response on partial sums, and on a stored header
     - ``u_compound.u_reader``, ``rd_data``
   * - ``c_angle_sequence``
     - Accumulating line that does not continue its frame (ANGLE_SEQUENCE)
     - ``events``
   * - ``c_compound_saturated``
     - Compounded sum out of the 16-bit range (SATURATED)
     - ``u_compound.halfword_saturated``
   * - ``c_pslverr_unmapped``, ``c_pslverr_core_reset``
     - PSLVERR with ``rst_n`` high (unmapped address), and while ``clk`` is in
       reset
     - APB port
   * - ``c_rf_mode``
     - A line leaves the IQ demodulator in RF mode
     - ``out_sample``, ``line_ctx``
   * - ``c_iq_decimation_1``, ``_2``, ``_4``, ``_8``
     - A line leaves the IQ demodulator in IQ mode at each decimation
     - ``out_sample``, ``line_ctx``
   * - ``c_pattern_constant``, ``_ramp``, ``_prbs``, ``_impulse``
     - Sample frames from each test-pattern mode
     - ``frame_valid``, ``test_pattern``
   * - ``c_dc_removal``
     - Sample frames with a nonzero DC shift
     - ``frame_valid``, ``dc_shift``
   * - ``c_dead_element``
     - A step of a firing with a dead element
     - ``step``, ``lane_settings``
   * - ``c_shadow_commit``
     - Acceptance with SHADOW_COMMIT pending
     - ``accept``, ``u_register_block.u_regs.commit_pending_q``
   * - ``c_accept_while_draining``
     - Acceptance while the previous line is still in the output path
     - ``accept``, ``writer_busy``, ``axi_busy``
   * - ``c_descriptor_access_waits``
     - APB access to the descriptor table during a descriptor fetch
     - ``u_sequencer.u_desc_table``
   * - ``c_irq``
     - ``irq_o`` rises
     - port
   * - ``c_idle_after_disable``
     - IDLE reached with ENABLE clear
     - ``idle``, ``enable``
   * - ``c_compound_continues``
     - Stored header continues the frame, so the partial sums are used
     - ``u_compound.u_reader.header_matches``
   * - ``c_compound_angle_15``
     - The same for angle index 15, the sixteenth angle
     - ``u_compound.u_reader.header_matches``, ``line_ctx``
   * - ``c_compound_read_held``
     - Compounding read held behind a write to the same line slot
     - ``u_compound.hazard_q``, ``u_compound.u_reader`` read queue
   * - ``c_doppler_taps_2``, ``_3``, ``_4``
     - A filtered header formed at T = 2, 3 and 4
     - ``u_compound.u_doppler.derive``, ``line_ctx``
   * - ``c_ensemble_sequence_record``
     - A history header returns without a read error, and the slot record,
       or a failed header write of the history line still in flight, rules
       the term out
     - ``u_compound.u_reader``, ``rd_data``
   * - ``c_ensemble_sequence_header``
     - A history header returns without a read error and is not member
       e - j of the line's frame (DOPPLER clear, CAPTURE set, or another
       frame or index)
     - ``u_compound.u_reader``, ``rd_data``, ``line_ctx``
   * - ``c_ensemble_sequence_short``
     - A filtered header formed over a counted history line with fewer valid
       beats than the line
     - ``u_compound.u_doppler``
   * - ``c_ensemble_sequence_commit``
     - A history header that is member e - j of the line's frame, ruled out
       by the record because the line's run was started inside the frame by
       an applied SHADOW_COMMIT. The record's scrub soon empties the entries
       of the run before, so the stored header shows that the member was
       there.
     - ``u_compound.u_record``, ``u_compound.u_reader``, ``rd_data``
   * - ``c_doppler_history_not_readable``
     - A filtered member's history reads held because a write of an earlier
       line to one of its slots has no B response yet
     - ``u_compound.hazard_q``, ``u_compound.u_reader`` read queue
   * - ``c_doppler_history_no_room``
     - A group of history bursts of a member with T = 3 or 4 held until the
       read buffer has room for all of them
     - ``u_compound.u_reader.buffer_room``
   * - ``c_doppler_store_full``
     - Both slots of the filtered-burst buffer in use: a burst's copy still
       owed while the next burst has a filtered beat stored, so the write
       path holds
     - ``u_compound.u_doppler``
   * - ``c_doppler_response_raw_error``, ``c_doppler_response_copy_error``
     - Merged response of a raw and filtered pair with only the raw, and only
       the filtered, B response in error
     - ``u_compound.u_doppler``
   * - ``c_fifo_full``
     - Output FIFO full
     - ``u_output_writer.fifo_full``
   * - ``c_writes_outstanding_full``, ``c_reads_outstanding_full``
     - 16 write bursts, and 16 read bursts, outstanding
     - ``u_axi_master``
   * - ``c_burst_split_4k``
     - Write burst shortened to end at a 4 KB boundary
     - AXI port
   * - ``c_core_reset_firing``
     - ``rst_n`` falls during a firing
     - ``sequencer_busy``
   * - ``c_core_reset_write_outstanding``, ``c_core_reset_read_outstanding``
     - ``rst_n`` falls with a write, and with a read, outstanding
     - ``u_axi_master``
   * - ``c_core_reset_apb_access``
     - ``rst_n`` falls during an APB access
     - APB port
   * - ``c_apb_reset_mid_access``
     - ``presetn`` falls during an APB access
     - APB port
   * - ``c_access_after_core_reset``, ``c_access_after_apb_reset``
     - APB access whose setup phase comes within two ``pclk`` edges of the end
       of ``rst_n``, and of ``presetn``
     - APB port
   * - ``c_capture_position_0`` to ``_7``
     - A capture header with m = 0 at each position p of its block, counted
       when the testbench has compared the header and the block with the
       model
     - AXI port, memory model
   * - ``c_capture_overflow``
     - The same for a capture header with OVERFLOW
     - AXI port, memory model
   * - ``c_capture_behind_line``
     - Trigger of a capture while the last data beat of the beamformed line
       in front of it has not yet been written
     - trigger port, memory model
   * - ``c_capture_burst_256``
     - Write burst of 256 beats
     - AXI port

Coverage results
~~~~~~~~~~~~~~~~

``make coverage`` was run after a full ``make test`` in a clean clone of main
with the registered capture grant, the narrower sequencer boundary and the
trimmed lane, within ``bash .ci/run`` on six cores (``taskset -c 2-7``),
over the data of every unit test and every row of ``dv/top/tests.txt``
(127 tests). That run's coverage step failed, because two exclusions named
constant functions that the trimmed delay engine no longer has. With those
two lines replaced by one for the engine's new constant function,
``make coverage`` was run again on the same data and passed:

==========================  ==============  ===============================
Figure                      Target          Measured
==========================  ==============  ===============================
Lines of ``rtl/``           90 %            99.2 % (3,300 of 3,325)
Branches of ``rtl/``        90 %            99.8 % (1,529 of 1,532)
Cover points hit            all             57 of 57
==========================  ==============  ===============================

The lines and branches that stay unhit are listed by the report in
``build/coverage/uncovered.txt``. They are the peak entry of the sine table
(address 256), the bodies of package functions that run only at elaboration,
one arm of the single-port RAM wrapper and an OUTPUT_MODE write without byte
0 in ``ubf_regs``. The rounding of a window weight to the largest lane
weight, listed in the earlier runs in ``ubf_sequencer``, has moved to
``ubf_window_stream``, where the report lists no unhit line or branch.

Doppler coverage
~~~~~~~~~~~~~~~~

In the six-core run of ``bash .ci/run`` on main with the Doppler ensemble,
every one of the 171 tests passed (the 42 Doppler rows among them), and
``make coverage`` passed with 99.3 % of lines (3,791 of 3,816), 99.8 % of
branches (1,720 of 1,723) and 69 of 69 cover points. The paragraphs below
describe the first coverage run of the Doppler rows, before the fixes of the
filtered header write error and of the register map test.

The Doppler rows were first run alone with ``BUILD=build_cv TEST_JOBS=2
scripts/run_tests.sh top doppler`` (40 rows, 39 passed). The cover points
were then rebuilt with the commit point in its present form, and every unit
test and every row of ``dv/top/tests.txt`` (148 rows then) was run with
``scripts/run_tests.sh all`` on two jobs, followed by ``make coverage``. That
run passed 166 of 169 tests. Three failed:

* ``doppler_filtered_header_write_error``: member 4's filtered header lacks
  ENSEMBLE_SEQUENCE (word 2 reads ``0x00408400`` where the model gives
  ``0x00408440``), although the filtered header write of member 3 had DECERR.
* ``register_map`` and ``register_map_small``: IRQ_ENABLE reads ``0xAF0``
  where the test expects ``0x2F0``. The test expects bit 11 to read as zero,
  and the Register specification now gives IRQ_ENABLE bits [11:0].

``make coverage`` therefore failed, because the three failed rows left no
data. Over the data of the other 165 tests its figures are these:

==========================  ==============  ===============================
Figure                      Target          Measured
==========================  ==============  ===============================
Lines of ``rtl/``           90 %            99.3 % (3,792 of 3,817)
Branches of ``rtl/``        90 %            99.8 % (1,722 of 1,725)
Cover points hit            all             69 of 69
==========================  ==============  ===============================

Every line and branch of ``ubf_compound.sv``, ``ubf_compound_doppler.sv``,
``ubf_compound_lines.sv``, ``ubf_compound_reader.sv``,
``ubf_compound_record.sv``, ``ubf_output_writer.sv`` and
``ubf_wall_filter.sv`` was hit. ``doppler_interleaved_late_response`` was
added after that run and was run on its own on the same binary, and it
passed.

Every Doppler cover point was hit. The counts are those of the whole-suite
run, and only Doppler rows hit these points:

.. list-table::
   :header-rows: 1
   :widths: 32 54 14

   * - Cover point
     - Rows that hit it (count)
     - Hit
   * - ``c_doppler_taps_2``
     - ``doppler_e8_t2_*`` and ``doppler_e16_t2_*``, ``doppler_compound_between``,
       ``doppler_descriptor_errors``, ``doppler_filtered_write_error``,
       ``doppler_overflow_history``, ``doppler_period_short``,
       ``doppler_period_smallest``, ``doppler_rate_t2``, ``doppler_reset``,
       ``doppler_saturating`` (98)
     - yes
   * - ``c_doppler_taps_3``
     - ``doppler_e8_t3_*`` and ``doppler_e16_t3_*``, ``doppler_interleaved``,
       ``doppler_commit_interleaved``, ``doppler_commit_held``,
       ``doppler_capture_between``, ``doppler_member_skipped``,
       ``doppler_context_full``, ``doppler_write_error_history``,
       ``doppler_history_read_error``, ``doppler_history_header_read_error``,
       ``doppler_small`` (113)
     - yes
   * - ``c_doppler_taps_4``
     - ``doppler_e8_t4_*`` and ``doppler_e16_t4_*``, ``doppler_back_to_back_t4``,
       ``doppler_rate_t4``, ``doppler_rate_t4_small``, ``random_doppler_small``,
       ``random_doppler_interleaved_small`` (73)
     - yes
   * - ``c_ensemble_sequence_record``
     - ``doppler_commit_interleaved`` (6), ``doppler_member_skipped``,
       ``doppler_context_full``, ``doppler_capture_between``,
       ``doppler_compound_between``, ``doppler_period_short``,
       ``doppler_reset`` and both random Doppler rows (23 in all)
     - yes
   * - ``c_ensemble_sequence_header``
     - The same rows but ``doppler_commit_interleaved`` and ``doppler_reset``
       (15)
     - yes
   * - ``c_ensemble_sequence_short``
     - ``doppler_overflow_history`` (1)
     - yes
   * - ``c_ensemble_sequence_commit``
     - ``doppler_commit_interleaved`` (6, the terms of B2, B3, A3 and A4),
       ``doppler_reset`` (1), ``random_doppler_small`` (1)
     - yes
   * - ``c_doppler_history_not_readable``
     - ``doppler_back_to_back_t4``, ``doppler_context_full``,
       ``doppler_overflow_history``, ``doppler_period_short`` and the three
       rate rows (52,593 cycles)
     - yes
   * - ``c_doppler_history_no_room``
     - ``doppler_back_to_back_t4``, ``doppler_rate_t4``,
       ``doppler_rate_t4_small`` (135,737 cycles)
     - yes
   * - ``c_doppler_store_full``
     - ``doppler_interleaved``, ``doppler_overflow_history``,
       ``doppler_period_smallest``, ``doppler_rate_t2``,
       ``doppler_context_full``, ``random_doppler_small`` (1,021 cycles)
     - yes
   * - ``c_doppler_response_raw_error``
     - ``doppler_write_error_history`` (1)
     - yes
   * - ``c_doppler_response_copy_error``
     - ``doppler_filtered_write_error`` (1). ``doppler_filtered_header_write_error``
       is meant to hit it as well, but it fails before it writes its data.
     - yes

Over the Doppler rows alone, a few new lines of the Doppler files stay unhit.
The whole suite hits each of them, as listed:

* ``ubf_compound_doppler.sv``, the zeroing of the padding halfwords in a
  filtered line's last beat. No Doppler row has a filtered line whose last
  beat is partial. The random rows ``random_2`` and ``random_4`` and the unit
  test ``compound`` hit it.
* ``ubf_compound_doppler.sv``, the arm in which a filtered header comes
  after a data beat of another filtered line. The unit test ``compound`` and
  the new row ``doppler_interleaved_late_response`` hit it.
* ``ubf_compound_lines.sv``, the failed header of a line in flight on the
  same slot or on a history slot (``predecessor_failed_q`` and
  ``history_failed_q``), and ``ubf_compound_record.sv``, the clear of a
  failed header's record entry. Only the unit test ``compound`` hits them.
  ``doppler_filtered_header_write_error`` is meant to reach the history
  failure and the clear at the top level.
* ``ubf_compound_lines.sv``, a second open of the newest line's slot and
  the padding of an RF line. A Doppler member is never RF, and the
  compounding and RF rows hit both.
* ``ubf_wall_filter.sv``, a filtered beat held at the output. The engine
  ties the filter's ready high, so only the unit test ``wall_filter``, which
  holds its output, reaches this arm. It is not excluded, because it is
  reachable there.

Model self-check
----------------

``python3 dv/model/selftest.py`` runs in about three minutes and exits nonzero on
any failure. It checks:

* the descriptor words of a worked example, their read-back, the scale of
  T0, dT0 and T1, the rounding of each transmit field to its nearest code, the
  Q4.26 pitch of the probe, the 30 bits of ELEMENT_PITCH, and the element
  positions of the apodization with their ties;
* the twin's tap positions against a 100-digit evaluation of
  ``floor(16 tau + 1/2)`` on 300 random pairs, and on an exact tie and one
  code below it;
* the delay formula against the path length to an explicitly placed focal
  point, steered and with every transmit term nonzero (within 10^-9 sample),
  and the 1/16 rounding;
* that a plane-wave echo from a focal point, from the echo simulation, arrives
  at ``m0 + tau`` within 10^-9 sample;
* the interpolator against the table, the worked example of the Lane
  specification, and a 5 MHz tone at every phase (42 dB);
* the aperture terms against the worked example of the Delay generator
  specification and against their real-valued meaning, the window index
  example of the Lane specification, the newest frame of each lane channel,
  step pacing at S = 0.75, and the DC removal against a scalar reading of its
  formula;
* the model's point target against ideal focusing of the noiseless echoes at
  exact delays (41 dB, target 30 dB);
* that ``start_depth_0``, ``shallow``, ``ring_wrap``, ``init_minimum``,
  ``skin_on_element``, ``skin_off_element``, ``descriptor_bounds``,
  ``plane_wave_30_long``, ``range_step_limit``, ``sin_theta_limit`` and
  ``apodization_bin_edges`` show their corner;
* the line contexts on ``context_full``: the three skipped triggers, none
  counted as an overrun, the lowest free context taken and a released one
  reused, the frame advanced by a skipped trigger, the outcome turned over
  by moving each aimed release by one cycle, and a trigger that only the
  design's timing could decide refused;
* the rule at the port, a pulse in cycle -1 of the header's B handshake
  finding the context free and one in cycle -2 not, and on
  ``context_release`` the accepted and the skipped trigger, which trade
  outcomes when the two handshake offsets are swapped;
* that the fixed-point twin reaches 63 dB against the reference on every case;
* that the data cases of ``data_cases.py`` show their corner (every decimation
  and RF below 16 steps, a 7-step IQ line against a scalar reading of the
  filter, the largest pitch with a weighted dead element in every lane, the
  window's rounding corners, n0 + N = 16,384 at dr = 3/4 with the last centre
  saturated, and the smallest valid length kept by every header of the
  mixed-length frame), each with its twin at 63 dB or more on the small
  build. The later cases check GAIN_SHIFT 15 and 0, APERTURE_MIN 0, 15 and 1
  held at one sample with one weighted element per beam, the block addresses
  0x1F00_0FF0 and 0x0000_0FF0 with both frames continuing through every angle,
  and x_e from -1,024 to +1,008 with both end elements weighted on the large
  build, also each with its twin at 63 dB or more;
* that on every case the programmed delays stay within the 13 * 2^-21 sample
  field budget of the reference, every twin tap is within 1/32 + 2^-17 sample
  of it, and at least 99 % are within 1/32;
* the wall filter against an exact rational sum, floor of it plus one half
  and the clip, on 4,000 random vectors with rounding ties and clipping both
  ways drawn on purpose, and the binomial cancellers summing to zero;
* that the cancellers of T = 2, 3 and 4 over eight members cancel the still
  scene below -30 dB and pass the moving one above 0 dB of the raw lines, that
  the filtered lines of ``doppler_e8_t3_moving`` equal [1, -2, 1] over the raw
  twin lines, and that the commit, capture, compounding and skipped-member
  cases flag exactly the lines the specification names;
* that in ``doppler_period_short`` member 4 finds member 0 released at the
  latest 31 periods before its trigger and member 5 finds members 1 to 4 in
  flight until at least 27 periods after its own, so only member 5 is
  skipped, and that in ``doppler_filtered_header_write_error`` the next
  filtered line takes its own term alone.

=====================  =========  =====================  =========
Case                   Twin (dB)  Case                   Twin (dB)
=====================  =========  =====================  =========
point_focused          76.0       ring_wrap              80.0
speckle_focused        84.4       back_to_back           79.0
rf_mode                79.1       shadow_commit          80.3
dc_removal             78.1       init_minimum           77.9
plane_wave_30          83.3       throughput_rf          81.6
plane_wave_30_long     79.6       throughput_iq          82.5
start_depth_0          73.3       small_build            85.2
shallow                78.6       sparse_rf              71.3
skin_on_element        74.5       odd_length             78.8
skin_off_element       76.5       dead_element           76.6
descriptor_bounds      69.1       sin_theta_limit        67.4
range_step_limit       78.5       apodization_bin_edges  70.0
=====================  =========  =====================  =========

The table gives the lowest line of each case, from a run of the self-check
on the present tree (``python3 dv/model/selftest.py``, which ``make test``
runs as ``model_selftest``). It passed in 2 min 43 s. ``small_build`` is given
on the small build.

Results on the RTL
------------------

The tests in the table below were run by ``make test`` within ``bash .ci/run``
in a clean clone of main pinned to two cores, on one simulation binary per
build, and every one passed. Every header, STATUS, the four counters and, in
the compounding tests, the error capture registers matched. In an earlier run
the lowest SER of every plain case was compared with the bit-exact twin's
figure in the model self-check, and that of every compounding test with the
twin's figure that ``make_case.py`` prints, and they were equal except for
``compound_truncated``, whose first line is compared only where it was
written. For this run the plain cases that the self-check also runs (the
large-build cases and ``small_build``) were compared with the twin table of
section Model self-check, taken from a later self-check, and every one is
equal. The compounding comparison and the one with the twin's ``exact.txt``
bit for bit were not repeated.

==============================  ======  =======  ================  ============================================
Test                            Build   Blocks   Lowest SER (dB)   Other figures
==============================  ======  =======  ================  ============================================
``point_focused``               large   1        76.0
``speckle_focused``             large   1        84.4
``rf_mode``                     large   1        79.1
``plane_wave_30``               large   1        83.3
``start_depth_0``               large   1        73.3
``shallow``                     large   1        78.6
``ring_wrap``                   large   1        80.0
``back_to_back``                large   4        79.0
``shadow_commit``               large   4        80.3
``init_minimum``                large   1        77.9
``throughput_rf``               large   3        81.6
``throughput_iq``               large   3        82.5
``small_build``                 small   1        85.2
``register_map``                large
``register_map_small``          small
``reset_core_mid_burst``        large
``quiesce_idle``                large
``reset_apb_mid_access``        large
``trigger_overrun``             large
``axi_write_error``             large
``fifo_overflow``               large                              second line cut after 780 of 4,096 beats
``throughput``                  large                              610 MB/s written in RF and 1,209 MB/s in IQ
                                                                   at decimation 1, with 6 and 11 bursts
                                                                   outstanding at most
``trigger_overrun_small``       small
``fifo_overflow_small``         small                              second line cut after 780 of 2,048 beats
``dc_removal``                  large   1        78.1
``sparse_rf``                   large   1        71.3
``dead_element``                large   3        76.6
``start_depth_0_small``         small   1        76.0
``plane_wave_30_small``         small   1        80.9
``back_to_back_small``          small   4        79.1
``odd_length``                  large   1        78.8
``compound_points``             large   16       66.9
``compound_speckle``            large   16       65.9
``compound_small``              small   8        73.5
``compound_rf``                 large   2        68.1
``compound_sizing``             large   4        64.7              at most 512 beats produced and not yet
                                                                   taken, and 16 writes and 16 reads
                                                                   outstanding at most
``compound_overrun``            large   4        76.8
``compound_disabled``           large   4        70.5
``compound_truncated``          large   2        68.7              first line cut after 778 of 1,024 beats
``compound_write_error``        large   4        71.3
``compound_read_error``         large   4        71.0
``compound_drain``              large   3        72.2              triggers 2,506 and 2,933 cycles before the
                                                                   previous header's response
``compound_throughput``         large   8        72.4              197.7 MB/s written and 230.9 MB/s read from
                                                                   first to last beat, 300.0 MB/s written per
                                                                   stepping period, 4 writes and 9 reads
                                                                   outstanding at most
``compound_reset``              large   5        73.1              reset with 8 reads and 1 write outstanding
``pattern_impulse``             large   1        72.1
``compound_skipped``            large   4        77.5
``compound_header_read_error``  large   4        71.1
``plane_wave_30_long``          large   1        79.6
``skin_on_element``             large   1        74.5
``skin_off_element``            large   1        76.5
``descriptor_bounds``           large   8        69.1
``random_1``                    large   8        74.6
``random_2``                    large   7        68.9
``random_3``                    large   13       63.2
``random_4``                    large   7        70.9
``random_small``                small   9        69.6
``pattern_constant``            large   1        83.6
``pattern_ramp``                large   1        95.6
``pattern_pseudo_random``       large   1        76.1
``pattern_switch``              large   5        72.2
``range_step_limit``            large   1        78.5
``apodization_bin_edges``       large   1        70.0
``sin_theta_limit``             large   1        67.4
``compound_stale_header``       large   3        67.8
``compound_ping_pong``          large   6        64.7
``compound_sweep_trigger``      large   5        66.7
``align_error``                 large   1        79.9
``input_saturation``            large   1        73.1
``window_error``                large   1        64.8
``context_full``                large   14       69.7
``context_release``             large   10       71.2
``compound_saturated``          large   2        84.3
``descriptor_access_waits``     large
==============================  ======  =======  ================  ============================================

The data-path cases below were run one at a time with ``make top-run`` and
the case and plusargs of their rows, on the small build of this branch, and
``element_pitch_limit`` on the large build. The run time is the wall time of
the simulation alone.

========================================  ======  ========  ================  ========  ==================
Test                                      Build   Blocks    Lowest SER (dB)   Run time  Result
========================================  ======  ========  ================  ========  ==================
``short_lines_small``                     small   11        84.0              10 s      pass
``apodization_limits_small``              small   1         78.7              3 s       pass
``deep_field_limits_small``               small   1         83.1              59 s      pass
``compound_mixed_lengths_small``          small   16        69.5              10 s      pass
``gain_aperture_limits_small``            small   4         66.4              16 s      pass
``compound_block_addresses_small``        small   8         72.8              23 s      pass
``compound_block_addresses_ready_small``  small   8         72.8              26 s      pass
``element_pitch_limit``                   large   1         72.8              55 s      pass
========================================  ======  ========  ================  ========  ==================

The lowest line of ``gain_aperture_limits_small`` is the RF line, whose
outputs reach only about 900 LSB. Both runs of ``compound_block_addresses``
issued 36 read bursts of 486 beats in all, which is what a header read on its
own followed by bursts of 16 data beats gives for six accumulating angles.

Each line equals the bit-exact twin's figure. ``compound_mixed_lengths_small``
failed at angle 11 until the compounding engine wrote zeros into the padding
of a line's last beat (Output path specification, section Compounding
engine). Its line above is the run after that change, with all 16 blocks
compared.

The backlog of ``compound_sizing`` is measured at the ports. The beats of a
step count as produced in the step's own period, and a beat counts as taken
when its W handshake completes, so the figure includes the beats still in the
pipeline in front of the FIFO. It stays below the bound of 641 beats in the
Output path specification, section Sizing case.

The segments, cuts and error counts of the random tests are in section
Random test, and this run gave the same lines and SER. The lowest line of
``compound_small`` equals the twin's 73.5 dB.

The lowest line of all cases is 63.2 dB, a 120-sample line of ``random_3``
(worst error 0.78 LSB). Of the directed plain cases the lowest is 64.8 dB, in
``window_error``, whose taps leave the ring near the end of its line, and of
the compounding cases 64.7 dB, in ``compound_sizing`` and
``compound_ping_pong``. The ``sparse_rf`` line reaches 71.3 dB.

Control-plane tests
~~~~~~~~~~~~~~~~~~~

The rows ``commit_held``, ``trigger_rules``, ``irq_status``,
``apb_pclk_fast`` and ``apb_pclk_slow`` were added after the run above and
are not part of its table. Each was run alone with ``make top`` as its row
gives, on the large build at the lowest priority of a shared machine, and
each passed. The times are Verilator's wall time for the simulation.

===================  ======  ================  ===================================================
Test                 Blocks  Simulation (s)    Other figures
===================  ======  ================  ===================================================
``commit_held``      4       30                lowest SER 66.5 dB, decimations 1, 0, 1 and 2 as
                                               the model gives
``trigger_rules``            10                five overruns, one disabled and one rejected
                                               trigger, four lines
``irq_status``               11                capture held on firing 1, then taken on firing 3
``apb_pclk_fast``            4                 setup phases on edges 1 to 7 after the release,
                                               the cut write ended 4 edges after the fall
``apb_pclk_slow``            10                the same edges, the cut write ended 4 edges after
                                               the fall
===================  ======  ================  ===================================================

To show that they can fail, ``commit_held`` was run against the case as a
copy of the model writes it when it takes a pending commit at every trigger
while ENABLE is set. It stopped at the header of firing 2, which held 0x1E0
valid beats against the 0x78 of that copy. The directed tests were run on a
copy of the testbench that puts a fault at a port of the design: every
trigger pulse stretched by one cycle failed ``trigger_rules`` at the first
count (TRIGGER_DISABLED_COUNT read 2 against 1), PREADY and PSLVERR delayed
by one ``pclk`` cycle failed both ``apb_pclk`` rows at their first read-back,
and an ``irq_o`` that stays high once set failed ``irq_status`` when
IRQ_ENABLE was cleared. An ``irq_o`` delayed by eight ``clk`` cycles still
passed ``irq_status``. An APB write lands in the core at least three
``pclk`` edges before its PREADY, and the test looks at ``irq_o`` two
``clk`` cycles after the write completes, so it does not check the
one-cycle delay of the Register specification, section Status bits. The
design itself was not broken for these runs.

These rules of the control plane still have no top-level test. Where a unit
test covers one, it is named in parentheses.

* A live register or a SHADOW_COMMIT written in the acceptance cycle
  (Register specification, section Shadow set), because the cycle of an APB
  write in the core is not controlled from the port (``regs``).
* A status bit set in the cycle of its clear, and a counter event in the
  cycle of its clear (Register specification, sections Register file and
  Counters), for the same reason (``regs``).
* Counter saturation at 0xFFFF_FFFF, which takes too many cycles (not
  covered by any test).
* The exact cycle order of a descriptor word write against a trigger
  (Sequencer specification, section Descriptor table) (``sequencer``).
  ``descriptor_access_waits`` checks only that accesses wait.
* ``frame_gap`` after 65,536 frame advances (Sequencer specification,
  section Frame number), which takes 65,536 triggers (``sequencer``).
* SHADOW_COMMIT pending through a trigger skipped with CONTEXT_FULL. The
  model gives it, but no case combines a held context with a pending commit.
* A SATURATION_COUNT write without strobes (Register specification, section
  Counters) (``regs``).
* The bridge with metastability, which the RTL simulation does not model.

Capture tests
~~~~~~~~~~~~~

The capture rows were run with ``make top-run`` and the case and plusargs of
their rows, three at a time at the lowest priority of a shared machine, on
the RTL of the capture integration branch, and every one passed. Every data
beat of every capture line equalled the model's, except the beats of the
burst with the injected error response, which the rules leave undefined.
Every header equalled the model's under the full mask, and every capture
line's data bursts were those the model gives. The time is Verilator's CPU
time for the simulation, and the total adds the generation of the case.

==========================  =====  =====  ===========================================  =======  =========
Test                        Build  Lines  Figures                                      CPU (s)  Total (s)
==========================  =====  =====  ===========================================  =======  =========
``capture_basic_small``     small  3      three DESCRIPTOR_ERROR, one TRIGGER_OVERRUN  2.4      3.9
``capture_basic``           large  3      the same                                     7.0      10.5
``capture_positions``       large  8      p = 0 to 7, 1 to 14 blocks                   6.0      9.3
``capture_after_line``      large  16     p = 0 to 7, lowest line SER 72.8 dB          15.7     21.0
``capture_mask_commit``     large  3      39, 9 and 5 blocks                           5.9      8.7
``capture_between``         large  3      line B flagged ANGLE_SEQUENCE, SER 71.1 dB   6.5      9.1
``capture_rate``            large  1      7,227.7 MB/s, 5 bursts outstanding at most   11.6     14.2
``capture_stalls``          large  1      385 blocks, lag up to 220 samples, no loss   16.4     19.3
``capture_overflow``        large  2      8 blocks, 768 beats, OVERFLOW_COUNT 1        6.6      8.7
``capture_overflow_small``  small  2      16 blocks, 768 beats, OVERFLOW_COUNT 1       2.3      3.8
``capture_longest``         large  2      4,096 and 4,097 blocks at 7,201 MB/s         285.9    308.7
``capture_patterns``        large  5      constant, ramp, generators, impulse, AFE     6.8      8.5
``capture_write_error``     large  2      256 beats left out, capture at 0x1008_E000   6.3      8.1
``capture_drain_overrun``   large  2      one TRIGGER_OVERRUN, 15 blocks whole         5.9      7.4
``capture_reset``           large  2      6 of 20 bursts landed before the reset       9.4      11.1
``random_capture_small``    small  11     3 captures, one with WRITE_ERROR             12.7     24.9
==========================  =====  =====  ===========================================  =======  =========

The new rows take 390 s of CPU on the large build, 286 s of it in
``capture_longest``, and 17 s on the small build. ``point_focused``,
``compound_overrun``, ``throughput`` and ``random_small`` were run again on
the same binaries and passed.

The rate is the data bytes of a capture line over the cycles from its first
data beat on W to its last, at 600 MHz. The rings fill at 7.2 GB/s in the
large build, and every long capture keeps that rate, under 2 us of write
latency in ``capture_rate`` as well. The lag is that of a data burst's last
beat on W behind the newest frame in the rings, and the backlog counts the
data beats of blocks that are complete in the rings and not yet taken by W.
Both include the wait of a burst for its 256 beats, which is 22 samples and
257 beats in a capture without backpressure. In ``capture_stalls`` the
2,048-cycle stalls raise the lag to 220 samples and the backlog to 2,625
beats, so the rings held up to 1,857 beats beyond the FIFO, and the reader
caught up after every stall. In ``capture_overflow`` the line's 8 blocks wait
in the FIFO until the stall ends, 599 samples behind the rings.

``capture_longest`` writes 393,216 and 393,312 data beats, so the 19th bit of
the valid count is set in both headers, and its second capture runs across
the wrap of the 16-bit frame index. The bound of W is checked only from
above (W = 65,520 rejected), because a capture at W = 65,519 would open more
than a million cycles after its trigger.

The top-level build runs with ``--assert``, so the concurrent assertions of
the RTL, the sample buffer's among them, are on in every capture test. The
capture cover points were hit by these runs: each ``c_capture_position_p`` in
``capture_positions`` and ``capture_after_line``, ``c_capture_overflow`` in
both overflow rows, ``c_capture_behind_line`` in ``capture_after_line`` (8
times) and ``capture_between``, and ``c_capture_burst_256`` in every row with
a capture of more than 256 beats. ``make coverage`` over the whole suite was
not run with these rows.

Before the Interface specification gave the end of a capture as E periods
after the frame of its last sample (7 in the large build, 4 in the small), it
promised a trigger from the third period after that frame. The design then
took a trigger only from the fifth period on (small build, 13 and 38 blocks)
and from the eighth (large build, one block), which ``capture_basic_small``
showed, and the specification was revised to the design's timing. The
captures at the earliest period of the revised rule pass on both builds.

Settings tests
~~~~~~~~~~~~~~

The rows below were run with ``make top-run`` and the case and plusargs of
their rows, one or two at a time on a shared machine, and each passed. The
time is the wall time of ``make top-run``, which adds the generation of the
case to the simulation, and the simulation alone is Verilator's CPU time.

================================  =====  =====================================================  ==========  =========
Test                              Build  Figures                                                Simulation  Wall time
================================  =====  =====================================================  ==========  =========
``settings_every_field``          large  4 lines (SER 72.2 to 78.0 dB) and a 42-block capture,  14 s        75 s
                                         6,803 of 7,080 samples equal the twin
``settings_every_field_small``    small  4 lines (SER 75.6 to 80.2 dB), 3,792 of 3,972          5 s         13 s
                                         samples equal the twin
``capture_end_boundary``          large  4 captures whole, 3 TRIGGER_OVERRUN                    5 s         6 s
``capture_end_boundary_small``    small  the same                                               2 s         3 s
``capture_behind_full_fifo``      large  line SER 80.5 dB, 11-block capture whole, lag up to    10 s        13 s
                                         93 samples, 801 beats waiting in the rings, no
                                         OVERFLOW
================================  =====  =====================================================  ==========  =========

The samples left to the SER are the 277 (large) and 180 (small) that a pair
near a tie reaches. In ``capture_behind_full_fifo`` the capture's data beats
waited in the rings up to 801 beats beyond what W had taken, so its first
blocks waited for room in the FIFO as the case intends.

To show that ``settings_every_field`` sees a setting left behind, it was run
on the large build against the case as a copy of the model writes it when
one line takes one setting of the firing before, the design unchanged. Each
run failed at that line: the NCO step of line 4 (SER -2.8 dB), APERTURE_MIN
of line 1 (26.6 dB), the dead mask of line 3 (11.0 dB) and the window table
of line 1 (0.1 dB). An earlier draft of the case, in which APERTURE_MIN was
below ``r / (2 F#)`` over the whole of lines 0 and 1 and the dead elements
lay outside every aperture, passed with APERTURE_MIN of line 1 left behind,
which is why every line now starts inside its minimum aperture and every
dead element lies under the beams. A setting that a line does not read (the
NCO step and filter of an RF line, the beamforming fields of a capture) is
still changed, but its loss cannot show in that line.

``capture_end_boundary`` was run in the same way against the case as a copy of
the model writes it when a capture ends at the frame of its last sample, so
that each trigger in ``B_{K-1} + 13`` is accepted. It failed at the first
data burst of firing 2, which that copy does not expect, because the design
ignored the trigger of firing 1.

The model changes of these cases (the lower bound of a capture's end, the
programmed pitch in the reference, and the step schedule of ``bus.txt``
written only for lines at S = 1) were checked with ``python3
dv/model/selftest.py``, which passed, and with ``back_to_back``,
``compound_sizing``, ``capture_basic_small``, ``capture_positions`` and
``capture_drain_overrun``, run again on the same binaries, which passed. The
rest of ``make test`` was not run.

