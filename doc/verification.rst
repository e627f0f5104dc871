Verification plan
=================

Unau-BF is checked at the top level against a transaction-level reference
model written in Python with NumPy. The model simulates the echoes of point
scatterers and speckle on the array, beamforms them with a double-precision
delay-and-sum that follows the specification, and writes the expected line
blocks. The SystemVerilog testbench drives the same samples, triggers and
register writes into ``ubf_top``, reads the line blocks back from its memory
model and compares them. Both sides are written from the specification alone.

Reference model
---------------

The model lives in ``dv/model`` and needs only Python 3.11 and NumPy.

=====================  =============================================================
File                   Contents
=====================  =============================================================
``formats.py``         Builds, field formats, register map, descriptor packing, the
                       shadowed settings
``echo.py``            Pulse-echo simulation of the linear array and the AFE
                       quantization
``beamformer.py``      DC removal, delay, ring window, interpolation, apodization,
                       channel sum, IQ demodulation and output scaling
``fixed_point.py``     Bit-exact twin of the datapath
``sequencer.py``       Live and shadow register sets, trigger acceptance, descriptor
                       checks, frame numbering
``line_block.py``      Expected header words, header masks and output samples
``compound.py``        Compounding of the angles in the line blocks, and the extra
                       files of compounded cases
``test_pattern.py``    Ingress test pattern
``cases.py``           The named cases
``compound_cases.py``  The compounding cases
``make_case.py``       Command line that writes a case directory
``selftest.py``        Self-check of the model
=====================  =============================================================

Echo simulation
~~~~~~~~~~~~~~~

Distances are in sample units (c / fs, 41 um at 37.5 MSPS), so a round trip to
depth z takes 2z samples. Element e sits at ``x_e = (e - C / 2) * pitch`` with
the programmed pitch. The transducer pulse is a Gaussian-windowed cosine at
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

The simulation never uses the delay formula. Each descriptor is derived from
its transmit instead: T0, dT0 and T1 follow the wave along the beam axis,
exactly for a plane wave and on the focal axis for a focused transmit, so the
beamformer focuses the scatterers. The self-check confirms that a plane-wave
echo from a focal point arrives at ``m0 + tau``.

Beamformer
~~~~~~~~~~

The ring receives the AFE samples after the DC removal of the Ingress
specification, in its exact integer form. For every step j, beam b and channel
e the model then computes the delay of the Interface specification, section
Timing of a firing, in double precision from the programmed field values,
rounds it once to 1/16 sample, and applies the window rule of the Lane
specification to taps ``m0 + q - 1`` to ``m0 + q + 2`` in the period of the
step. The taps are filtered with the phase-p row of
``dv/common/interp_coef.txt``, the table that the RTL holds. The window index
and weight use the integer aperture terms of the Delay generator
specification and the firing's window table and dead mask. A pair with an
invalid tap contributes zero, and marks the line with WINDOW_ERROR when its
weight is nonzero.

The weighted samples are summed over the channels. In IQ mode the sum is mixed
with the table NCO value of the absolute depth index (the 1024-entry sine
table of the Summation and IQ demodulator specification), filtered by the 16-tap
symmetric filter from a zero history, and kept at steps ``m * D``. Both modes
then divide by ``2^GAIN_SHIFT`` and saturate to 16 bits.

Every value is real, and only the discrete choices are made as the design
makes them: the 1/16 rounding of the delay, the window index and weight, the
tap validity and the NCO table entry. The expected samples are therefore the
double-precision delay-and-sum of the requirement, and every rounding inside
the design counts against its signal-to-error ratio.

Fixed-point twin
~~~~~~~~~~~~~~~~

``fixed_point.py`` repeats the datapath with every rounding that the
specification states: the exact distance ``D = round(2^14 d)`` from the
integer square, the tap position from ``4 D + T``, the interpolator and lane
roundings, the mixer, filter and output roundings. A design that follows the
specification produces these integers bit for bit. The self-check compares
the twin with the real-valued reference on every case, so we know before any
RTL runs that a correct design clears the 60 dB target. ``make_case.py
--exact`` writes the twin's outputs as ``exact.txt`` in the format of
``expected.txt``, which helps to tell a rounding difference from a fault.

The twin differs from the reference mostly where an exact delay lies within
2^-15 sample of a midpoint between two 1/16 steps. About 0.03 % of the delays round the
other way, and in RF lines dominated by a few point echoes these flips alone
cost several dB. The ``shallow`` and ``rf_mode`` cases carry speckle under
their points for that reason.

Register and firing model
~~~~~~~~~~~~~~~~~~~~~~~~~

The setup writes and the timed writes are replayed into a live set that starts
at zero. The outcome of each trigger follows the Sequencer specification: it
is ignored while ENABLE is clear or while steps of the previous firing remain,
and skipped when its descriptor fails a check. An accepted trigger copies the
live set to the shadow set if SHADOW_COMMIT is pending, and takes the shadow
set as its own. Steps are paced by a 15-bit accumulator that starts at zero in
period T + W + L. The frame number advances after every trigger whose
descriptor has ``frame_end`` set. A timed write is taken to land before any
trigger of a later period, and the generator rejects a case with a write less
than five periods before a trigger. DC_CONTROL is taken from the setup only.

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
                  ``trigger_i`` in that period at the given slot (default 4), and
                  ``<period> W <addr> <data>`` starts an APB write
``afe.txt``       ``<channels> <periods>``, then one line per period with every channel's
                  sample as three hex digits
``expected.txt``  Per line block: ``BLOCK <firing> <address> <data beats>``, then
                  ``HEADER`` with four words and four masks, then ``S <k> <beam> <I> <Q>``
                  for every output depth k and beam in block order, then ``END``
``status.txt``    ``STATUS <value> <mask>`` for the STATUS register at the end of the run,
                  then ``COUNT <name> <value>`` for the four trigger and overflow counters
================  ============================================================================

The samples in ``expected.txt`` are real numbers in output LSB, with Q = 0 in
RF mode. The testbench compares ``word & mask`` for the header and computes
the signal-to-error ratio of each line, ``10 log10(sum ref^2 / sum (dut -
ref)^2)``, which must be at least 60 dB. The header masks cover only the
reserved bits, because no case is expected to saturate, overflow or see an
AXI error. The generator refuses a case whose output would saturate.

An IQ line delivers ``ceil(N / D)`` output depths, and header word 2 holds
the beats of those depths (Output path specification, Line framing). The
``odd_length`` case has N = 603 at D = 4, so its last output depth has a
remainder.

Test plan
---------

Every case runs on the large build unless it says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it shows
     - Requirement or review row
   * - ``point_focused``
     - Point scatterers on and off the beam lines, focused transmit, eight
       beams, IQ at decimation 2.
     - Output accuracy, delay accuracy
   * - ``speckle_focused``
     - Fully developed speckle, IQ at decimation 1.
     - Output accuracy
   * - ``rf_mode``
     - RF output of points over speckle.
     - Output accuracy, RF mode
   * - ``dc_removal``
     - RF line with per-channel DC offsets of up to 60 LSB, removed at shift 5.
     - Ingress DC removal
   * - ``plane_wave_30``
     - Plane wave steered 30 degrees into unsteered lines, dr = 0.5625,
       S = 1 / (1.866 dr), 1,500 steps. No WINDOW_ERROR.
     - R8, S1
   * - ``start_depth_0``
     - n0 = 0 and T0 = 0 with beam 0 on the centre element. A weighted tap
       lies before capture opening, and no WINDOW_ERROR is raised.
     - R9
   * - ``shallow``
     - Beams between elements and a 1-sample minimum aperture, at the smallest
       W + L. For the first steps no element is in the aperture, so the output
       is zero, and pairs that read past the newest sample carry no weight and
       raise no WINDOW_ERROR.
     - Shallow-depth corner case
   * - ``ring_wrap``
     - The read point runs 6 samples from the oldest sample of the ring, and
       a point echo sits where weighted taps straddle the end of the ring.
     - Ring-wrap corner case
   * - ``back_to_back``
     - Four firings, each triggered in the first period after the previous
       line's last step, with base, RF or IQ mode, decimation, window, gain
       and dead elements changed through SHADOW_COMMIT. Each line lands whole
       in its own block with its own settings. The second firing ends a frame,
       so the headers also check the frame number and angle index.
     - R1, trigger before the previous line has drained, dead element masked
       mid-frame
   * - ``shadow_commit``
     - The window and filter tables are rewritten across two triggers without
       a commit, and those firings keep the old set. After the commit the next
       firing uses the whole new set.
     - R2
   * - ``init_minimum``
     - A descriptor with W + L one period below the minimum (71 periods large,
       23 small) is skipped with DESCRIPTOR_ERROR, and the next firing, at the
       minimum, matches the model.
     - R5
   * - ``throughput_rf``
     - Three 2,048-step RF lines back to back, all channels and beams, for
       the testbench's runs with 2 us of AXI latency.
     - Throughput
   * - ``throughput_iq``
     - As ``throughput_rf`` in IQ mode at decimation 1, which is 2 bytes per
       cycle.
     - Throughput
   * - ``odd_length``
     - IQ at decimation 4 with N = 603, so the line ends on a partial group of
       steps and has 151 output depths.
     - Output depth count
   * - ``sparse_rf``
     - Three point targets at shallow depth in RF mode, with no speckle. The
       line reaches 57.9 dB, below the target, and the test is listed as a
       known failure (see below).
     - Output accuracy
   * - ``dead_element``
     - Three firings of one geometry, with two elements near the centre
       masked through SHADOW_COMMIT for the second firing only.
     - Dead element masked mid-frame
   * - ``small_build``
     - Points over speckle on the small build, IQ at decimation 8.
     - Small build
   * - ``start_depth_0_small``, ``plane_wave_30_small``,
       ``back_to_back_small``
     - The same cases on the small build.
     - Small build, R1, R8, R9
   * - ``register_map`` (both builds)
     - Reset value, access type and fields of every register, byte strobes,
       descriptor words, and PSLVERR outside the map.
     - Register specification
   * - ``reset_core_mid_burst``
     - ``rst_n`` alone three beats into a burst, with the memory model reset
       with it, then a clean line and an APB access in the first cycle after
       the reset.
     - R3
   * - ``quiesce_idle``
     - ENABLE cleared during a line, IDLE after the last B response, then a
       reset and a clean line.
     - R3
   * - ``reset_apb_mid_access``
     - ``presetn`` alone in the middle of writes, twelve times: each write
       lands whole or not at all, and the first access after the reset is
       correct.
     - R3
   * - ``trigger_overrun``
     - A trigger before the previous line has drained is ignored, counted and
       raises the interrupt.
     - Trigger before the previous line has drained
   * - ``axi_write_error``
     - SLVERR and DECERR on data bursts reach the header, STATUS and the error
       capture registers, and the next line is clean.
     - R6
   * - ``fifo_overflow``
     - A 2,048-cycle stall is absorbed, and a 16,000-cycle stall overflows
       with the valid length and OVERFLOW in the header, the counter and the
       interrupt, and a clean next line.
     - R6, overflow never silent
   * - ``throughput``
     - RF and IQ at decimation 1 with all channels and beams and 2 us of
       write latency, with no lost sample. Prints the measured write rate.
     - Throughput
   * - ``selftest.py``
     - The model against independent calculations, listed below.
     - Model check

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
GAIN_SHIFT so that the finished frame reaches about 92 % of full scale.

``dv/model/compound.py`` holds the rules and the extra case files,
``dv/model/compound_cases.py`` the cases and ``dv/model/test_pattern.py`` the
test pattern of the Ingress specification with its case. The testbench runs
them with ``+test=compound`` (``dv/top/tb_top_compound_tests.svh``).

Angles use descriptors 16 and up, steered evenly over +-7.5 degrees unless
the table says otherwise, with dr = 0.5 and S = 1. Each angle is triggered in
the first period after the previous angle's last step, onto line slot 0.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Test
     - What it shows
     - Requirement or review row
   * - ``compound_points``
     - A 16-angle frame of twelve point targets, IQ at decimation 4, 256
       steps, with random AW, W, AR, R and B readiness, a 1,500-cycle AW and
       W stall in angle 5 and a 600-cycle stall of the whole port in angle 9.
     - Compounding, output accuracy
   * - ``compound_speckle``
     - The same frame over speckle, with more backpressure.
     - Compounding, output accuracy
   * - ``compound_rf``
     - Two angles at +-5 degrees in RF mode over speckle with two points.
     - Compounding in RF mode
   * - ``compound_sizing``
     - Four angles (+-4 degrees) at decimation 1 and the smallest W + L (71
       periods) with 2 us of write and read latency and a 2,048-cycle stall
       of the whole port while the third angle waits for its partial sums. No
       sample may be lost. This is the sizing case of the Output path
       specification.
     - Output FIFO sizing, R6
   * - ``compound_overrun``
     - A full two-angle frame, then the next frame's first angle triggered in
       the last step period of the previous line, so it is ignored. The
       second angle finds the old frame's header, flags ANGLE_SEQUENCE and
       holds its own samples only, and the third angle adds onto it.
     - R4, trigger before the previous line has drained
   * - ``compound_skipped``
     - As ``compound_overrun``, with the first angle of the next frame
       skipped at acceptance because its descriptor has N = 0
       (DESCRIPTOR_ERROR).
     - R4
   * - ``compound_disabled``
     - Two-angle frames with ENABLE cleared after the first angle, so the
       frame end of frame 0 and the first angle of frame 1 are ignored. The
       second angle of frame 1 finds frame 0 at the previous angle index and
       still flags ANGLE_SEQUENCE, because the ignored frame end advanced the
       frame number. Frame 2 compounds normally.
     - S4
   * - ``compound_truncated``
     - The first of two angles (decimation 1, 1,024 beats) overflows the FIFO
       under a 9,000-cycle stall of the whole port. The run decides the valid
       length V, so the testbench takes it from the first header, checks that
       no beat beyond it was written, and expects V, OVERFLOW and the sum
       below V in the second header, with the second angle alone from beat V
       on.
     - S2, overflow never silent
   * - ``compound_write_error``
     - SLVERR on the data burst that holds beat 40, in the third of four
       angles. The header of the third and fourth angles has WRITE_ERROR, the
       burst's beats are left out of the comparison, and STATUS,
       WRITE_ERROR_ADDR (the burst) and WRITE_ERROR_FIRING are checked.
     - AXI error in a compounded frame
   * - ``compound_read_error``
     - SLVERR on the partial-sum beat 37 read by the third of four angles.
       That beat holds the third angle alone and then the sum of the third
       and fourth, READ_ERROR is carried on, and READ_ERROR_ADDR (the beat)
       and READ_ERROR_FIRING are checked.
     - AXI error in a compounded frame
   * - ``compound_header_read_error``
     - SLVERR on the header beat read by the third of four angles. All its
       partial sums count as zero, its header has READ_ERROR without the
       stored flags, and the fourth angle continues from it.
     - AXI error in a compounded frame
   * - ``compound_drain``
     - Three 64-step angles onto one slot with 2 us of write and read latency,
       so every trigger is accepted before the previous line's header has its
       response. The testbench checks that it was.
     - Trigger before the previous line has drained, compounding order
   * - ``compound_throughput``
     - Two line slots of four angles each, interleaved, IQ at decimation 4 (8
       beams at 300 MB/s written and as much read) with 2 us of write and read
       latency. Prints the rates.
     - Throughput
   * - ``compound_reset``
     - ``rst_n`` alone, with the memory model reset with it, once the third of
       three angles has read eight partial-sum beats and written four, then
       an APB access in the first cycle after the reset and the whole case
       again from its setup.
     - R3
   * - ``pattern_impulse``
     - The impulse pattern (value -1,500 every 48 frames) through a focused IQ
       line with a dead element, while the AFE carries speckle. The line must
       match the model's line of the pattern.
     - Ingress test pattern

Compounded cases extend the case format. ``bus.txt`` lists the memory model's
actions: ``STALL_WRITES <period> <cycles>`` holds AW and W ready low,
``STALL <period> <cycles>`` holds the whole port, and ``WRITE_ERROR`` or
``READ_ERROR <low> <high> <resp> <skip>`` answers the first burst that touches
the address range after ``skip`` such bursts, with the response on the
matching R beats only. In ``expected.txt`` a block marked ``TRUNCATED`` is
compared only up to its header's valid count, and an ``A`` line after an
``S`` line gives the value of that sample at or beyond the block's valid
count. ``status.txt`` gets ``CAPTURE WRITE|READ <address> <firing>`` lines.

In every compounding test the memory model fails the run if a read reaches
bytes that a write without its B response still covers, or if a write reaches
bytes of a read whose data are still owed, and an R beat must be taken in the
cycle it is offered. Every header field is compared, with the valid count
where the case fixes it, and STATUS, the four counters and the error capture
registers are read at the end. A proof of the same read order on the proof
build is planned and not yet written.

Compounding results
~~~~~~~~~~~~~~~~~~~

Every test above passed on the large build, run with the test list's
plusargs on the simulation binary of ``make top-build CONFIG=large``. Every
block matched its header, STATUS, the counters and the error capture
registers matched, and the lowest SER of every test equals the bit-exact twin's
prediction to 0.1 dB (``compound_truncated`` compares only the written part of
its first line). With the compounded twin's ``exact.txt`` in place of
``expected.txt`` (``make_case.py --exact``) every block of every test matched
bit for bit. The 15 tests take about 6 minutes of CPU together, model
generation included, the longest being ``compound_speckle`` at about a minute.

================================  ========  =================  ==========================================
Test                              Blocks    Lowest SER (dB)    Figures
================================  ========  =================  ==========================================
``compound_points``               16        65.1
``compound_speckle``              16        63.2
``compound_rf``                   2         66.6
``compound_sizing``               4         63.6               at most 512 data beats produced and not
                                                               yet taken by AXI, 16 writes and 16 reads
                                                               outstanding at most, no overflow
``compound_overrun``              4         69.8
``compound_skipped``              4         69.7
``compound_disabled``             4         64.2
``compound_truncated``            2         66.3               first line cut after 778 of 1,024 beats
``compound_write_error``          4         66.4
``compound_read_error``           4         67.1
``compound_header_read_error``    4         67.3
``compound_drain``                3         71.7               triggers 2,500 and 2,911 cycles before the
                                                               previous header's response
``compound_throughput``           8         68.1               see below
``compound_reset``                5         66.3               reset with 8 reads and 1 write
                                                               outstanding
``pattern_impulse``               1         72.2
================================  ========  =================  ==========================================

The backlog figure of ``compound_sizing`` is measured at the ports: each
step's beats count as produced in the step's own period, and a beat counts as
taken when its W handshake completes, so it includes the beats still in the
pipeline in front of the FIFO. It stays below the bound of 641 beats in the
Output path specification.

``compound_throughput`` (``+rates``) wrote 16,384 data bytes in 49,834 cycles
(197 MB/s) and read 12,384 bytes in 32,257 cycles (230 MB/s), from the first
beat to the last, with at most 4 writes and 9 reads outstanding. Both averages
include the W + L gap between firings. Over the 2,048 stepping periods the
data written come to 300 MB/s, the full rate of eight IQ beams at decimation
4, and no sample was lost. ``compound_sizing`` wrote 1,200 MB/s per stepping
period at decimation 1.

Model self-check
----------------

``python3 dv/model/selftest.py`` runs in about a minute and exits nonzero on
any failure. It checks:

* the delay formula against the path length to an explicitly placed focal
  point, steered and with every transmit term nonzero (within 10^-9 sample),
  and the 1/16 rounding;
* that a plane-wave echo from a focal point, from the echo simulation, arrives
  at ``m0 + tau`` within the 2^-16 resolution of the transmit fields;
* the interpolator against the table, the worked example of the Lane
  specification, and a 5 MHz tone at every phase (42 dB);
* the aperture terms against the worked example of the Delay generator
  specification and against their real-valued meaning, the window index
  example of the Lane specification, the newest frame of each lane channel,
  step pacing at S = 0.75, and the DC removal against a scalar reading of its
  formula;
* the model's point target against ideal focusing of the noiseless echoes at
  exact delays (41 dB, target 30 dB);
* that ``start_depth_0``, ``shallow``, ``ring_wrap`` and ``init_minimum`` show
  their corner;
* that the fixed-point twin reaches 63 dB against the reference on every case.

================  =========  ==================  =========
Case              Twin (dB)  Case                Twin (dB)
================  =========  ==================  =========
point_focused     74.2       ring_wrap           69.6
speckle_focused   67.7       back_to_back        65.8
rf_mode           64.5       shadow_commit       66.4
dc_removal        66.1       init_minimum        74.4
plane_wave_30     72.9       throughput_rf       65.9
start_depth_0     73.3       throughput_iq       71.5
shallow           67.5       small_build         70.4
================  =========  ==================  =========

The table gives the lowest line of each case.

Results on the RTL
------------------

Every case was run on the top-level testbench, with ``make top TEST=<case>
CONFIG=<build> CASE=<case>`` or with the same simulation binary and plusargs
called directly. The plusargs were those of the test list: random AW, W and
B readiness for ``speckle_focused`` and ``back_to_back``, and 1,200 cycles of
write and read latency for the throughput cases. Every header, the STATUS
register and the four counters matched, and every line reached the SER that
the twin predicts, to 0.1 dB. With the twin's ``exact.txt`` in place of
``expected.txt``, the RTL matched it bit for bit on every case marked below.

=================  ======  ===============  ===========
Case               Build   Lowest SER (dB)  Bit-exact
=================  ======  ===============  ===========
point_focused      large   74.2             yes
speckle_focused    large   67.7             yes
rf_mode            large   64.5             yes
dc_removal         large   66.1             yes
plane_wave_30      large   72.9             yes
start_depth_0      large   73.3             yes
shallow            large   67.5             yes
ring_wrap          large   69.6             yes
back_to_back       large   65.8             yes
shadow_commit      large   66.4             yes
init_minimum       large   74.4             yes
throughput_rf      large   65.9             yes
throughput_iq      large   71.5             yes
small_build        small   70.4             yes
back_to_back       small   66.9             not run
init_minimum       small   77.3             not run
start_depth_0      small   76.1             not run
shallow            small   67.3             not run
plane_wave_30      small   75.3             not run
ring_wrap          small   70.1             not run
=================  ======  ===============  ===========

The other cases were not run on the small build. The test list that
``make test`` runs is ``dv/top/tests.txt``, and tests that are known to fail
are listed with their reason in ``dv/known_issues.txt``. The ``sparse_rf``
line matches the fixed-point twin bit for bit, and the twin itself reaches
only 57.9 dB against the double-precision reference, because about 0.05 % of
its delays round to the other 1/16 step than the double-precision delay. On a
line of a few bright points, one such channel is enough to bring the line
below 60 dB.
