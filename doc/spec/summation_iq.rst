Summation and IQ demodulator specification
==========================================

Behind the lanes, two units turn the weighted samples into output samples.
``ubf_channel_sum`` adds the lane outputs of every channel of a beam into one
beam sum per step. ``ubf_iq_demod`` mixes each beam sum down to baseband,
filters and decimates it, or passes it through as RF, and hands the output
samples to the output writer in beam order. Neither unit can stall, and both
keep the arithmetic exact up to the rounding steps named below, so the
reference model can reproduce every output bit for bit.

Channel sum
-----------

Every cycle carries the lane outputs of one slot, and all lanes serve the same
beam in that slot. Slot s of a step carries channel offset ``c = s / beams``
of every lane and beam ``b = s % beams``, so a beam's channels arrive in
``channels_per_lane`` slots, ``beams`` cycles apart. The slot tag is lane 0's
delayed tag and arrives with ``lane_out_i``.

The unit registers the lane outputs, reduces them in a carry-save tree of 3:2
compressors to two terms, with a register after every fourth level and after
the last, and adds the two terms into the slot's partial sum. One accumulator
per beam adds the partial sums of offsets 0 to ``channels_per_lane - 1``, and
the beam's sum leaves in the cycle after the last offset is added. The sum is
exact:

.. code-block:: text

   beam_sum(b, step) = sum over every channel e of lane_out(e, b, step)

Lane outputs are signed 18 bits with 4 fraction bits below the ADC LSB, so the
beam sum is in units of 1/16 ADC LSB. Its width ``beam_sum_w`` = 18 +
log2(channels) holds the sum of every channel at full scale, so it can never
overflow.

==========  =====  ======  ======================  ===============  ================
Build       Lanes  Levels  Tree registers          ``beam_sum_w``   Latency (cycles)
==========  =====  ======  ======================  ===============  ================
Large       64     10      after levels 4, 8, 10   25               6
Small       16     6       after levels 4, 6       24               5
Proof       2      0       none                    20               3
==========  =====  ======  ======================  ===============  ================

The latency is counted from the cycle in which ``slot_tag_i`` carries the
beam's last channel offset to the cycle in which ``beam_tag_o`` carries the
beam's sum. In the large build the beam sums of a step therefore leave on
eight consecutive cycles, from slot 8 plus 6 cycles on.

``beam_tag_o`` is valid for one cycle per beam and step. Its ``first``,
``last``, ``index`` and ``ctx`` are copied from the slot tag, ``beam`` is b,
and ``window_error`` is the OR of ``window_error_i`` over every lane and every
slot of that beam in that step.

An accumulator adds a slot onto its beam only when the slot is the next
channel offset of the same beam, and otherwise starts afresh from that slot.
Slot tags always come in order, so this changes nothing in normal operation,
but it means that no tag sequence at all can make an accumulator hold more
than one step's channels.

==================  =========  ======================================  =========================================
Port                Direction  Width                                   Meaning
==================  =========  ======================================  =========================================
``lane_out_i``      in         lanes x signed ``LANE_OUT_W``           Weighted samples of one slot
``window_error_i``  in         lanes                                   Window errors of the same slot
``slot_tag_i``      in         ``ubf_slot_tag_t``                      Tag of the slot, from lane 0
``beam_sum_o``      out        signed ``beam_sum_w``                   Beam sum, valid with ``beam_tag_o``
``beam_tag_o``      out        ``ubf_beam_tag_t``                      Beam, step, context and window error
==================  =========  ======================================  =========================================

IQ demodulator
--------------

The demodulator has one pipeline for all beams. The beam sums of a step are
written into an input buffer as they arrive. When beam 0 arrives, the NCO
phase of the step is looked up, and six cycles later the pipeline starts on
the step. It takes two operations per beam, I and then Q, so a step of eight
beams takes 16 cycles, exactly one period. Each operation mixes the beam sum
with cosine or minus sine, runs one output of the 16-tap FIR on its own
history, and shifts, rounds and saturates the result. The filter history of
each operation (beam and component) is one word of a register file, 15 mixer
outputs newest first. The word is read in the cycle before the operation's
mixer output arrives and written back shifted by one sample in the next cycle,
so every operation finds the history that the same beam and component left at
the previous step. A step that does not come (S < 1) reads and writes nothing,
so the filter runs on the step sequence and not on time.

The demodulator takes its settings from ``line_ctx_i[ctx]`` of each step:
``start_depth`` n0, ``sample_count`` N and the line settings ``nco_step``,
``filter_coef``, ``decimation``, ``gain_shift`` and ``rf_mode``. Below, x is
the beam sum of beam b at step j, and n = n0 + j is the absolute depth index.

NCO and sine table
~~~~~~~~~~~~~~~~~~

.. code-block:: text

   phase = (n * nco_step) mod 2^32
   k     = floor(phase / 2^22 + 1/2) mod 1024
   S[k]  = round(32767 * sin(2 pi k / 1024))        (no ties occur)
   C[k]  = S[(k + 256) mod 1024]

The phase depends on n alone, so lines over the same depths share the phase
reference and can be compounded coherently. ``nco_step`` is the phase
increment per depth index, ``2^32 * f0 * dr / fs`` for a centre frequency f0
and range step dr. For example, f0 = 5 MHz at fs = 37.5 MHz and dr = 0.5 gives
``nco_step`` = 286,331,153. The hardware stores the quarter wave S[0] to S[256]
(``ubf_sine_table``, generated by ``scripts/gen_sine_table.py``) and builds
every other value by symmetry. One table serves both values of a step, minus
sine in one cycle and cosine in the next.

Mixer and filter
~~~~~~~~~~~~~~~~

.. code-block:: text

   u_I(j) = floor((x * C[k] + 2^14) / 2^15)
   u_Q(j) = floor((-x * S[k] + 2^14) / 2^15)

   h_t    = filter_coef[min(t, 15 - t)]              t = 0 .. 15, signed Q1.15
   y(j)   = sum over t of h_t * u(j - t)            u(j) = 0 for j < 0

   out    = sat16(floor((y + 2^(14 + g)) / 2^(15 + g)))       g = gain_shift

The mixer output u keeps the scale of the beam sum and fits in ``beam_sum_w``
bits, because ``|C[k]|`` and ``|S[k]|`` are below 2^15. The filter is applied
to I and Q separately with the same coefficients, and its history is zero at
the first step of every line, per beam. The pairs ``u(j - t) + u(j - 15 + t)``
are formed first (``beam_sum_w + 1`` bits) and multiplied by coefficient t, and
the eight products are added exactly in ``beam_sum_w + 20`` bits (45 in the
large build). The only roundings are the mixer's and the final one, both half
up, and sat16 clips to -32768 .. 32767.

The mixer multiply takes two pipeline stages, partial products over 12-bit
slices of the table value and then their sum (``ubf_mult``, which the delay
generator uses too). The filter's eight multiplies and their sum also take two
stages (``ubf_dot_product``). The first splits every coefficient into its low
byte (unsigned) and high byte (signed) and reduces, for each half of the pairs
and each byte, the 32 partial-product rows in one carry-save tree ending in a
single add. The second adds the four results, shifted by their byte position.

A tone at the NCO frequency, ``x = A * cos(2 pi f0 n dr / fs + phi)``, comes
out as ``I + jQ = (A / 2) * e^(j phi) * (sum of h_t / 2^15) / 2^g``, apart from
the quantization of the table and the phase.

Widths and error budget
~~~~~~~~~~~~~~~~~~~~~~~

The output has 16 bits, and its LSB weighs ``2^(15 + g)`` in y, that is
``2^g`` mixer LSBs. Between the two roundings the arithmetic is exact, so the
error of an output against the same filter in real arithmetic has three parts:

- the mixer rounding, at most 1/2 mixer LSB per sample, which the filter turns
  into at most ``(sum of |h_t| / 2^15) / 2^(g + 1)`` output LSB;
- the final rounding, at most 1/2 output LSB;
- the table and the phase, whose values the definition above fixes. The
  rounded table value is within 1 part in 65,534 of the sine, and the phase,
  rounded to 1024 points per turn, is within pi / 1024 of the exact one, which
  puts the largest phase spur about 60 dB below a tone.

With a unit-gain low pass (sum of ``|h_t|`` near 2^15) and g = 0 the bound is
one output LSB. No width can be cut without adding to it. At g = 0 every mixer
LSB reaches the output, and at g = 15 the output takes y from bit 30 up, which
the top bits of a full-scale beam sum reach without saturating. The widths are
therefore those of the exact result:

=====================  =====================  ===========================================
Quantity               Width (large build)    Range
=====================  =====================  ===========================================
Mixer output u         ``beam_sum_w`` (25)    ``±floor((2^(w-1) * 32767 + 2^14) / 2^15)``
Pair sum               ``beam_sum_w + 1``     twice the mixer range
Filter sum y           ``beam_sum_w + 20``    16 times the mixer range times 2^15
History word           15 x ``beam_sum_w``    375 bits, one per operation
=====================  =====================  ===========================================

Here w is ``beam_sum_w``. The filter sum needs ``beam_sum_w + 19`` bits, and
the unit keeps one more so that the slices of the dot product need no
special case. In the large build the history file has 16 words of 375 bits
and maps onto six ``fakeregfile_128x64`` macros, of which 16 rows are used.
The RAM wrapper maps only full-depth macros, so the file is declared 128
deep.

RF mode
~~~~~~~

With ``rf_mode`` set, the mixer and the filter are bypassed and every step is
an output depth:

.. code-block:: text

   out = sat16(floor(x / 2^g + 1/2))

For example, 128 channels in phase at 100 ADC LSB with unit weights give a
beam sum of 128 * 100 * 16 = 204,800, and g = 4 gives the RF output 12,800.

Output depths and flags
~~~~~~~~~~~~~~~~~~~~~~~

With D = 2^decimation, the output depths of an IQ line are the steps
j = m * D for m = 0 to ``ceil(N / D) - 1``, and output m holds y(m * D). An RF
line has an output at every step, N in all. Because the filter is causal
and symmetric, IQ output m is centred on depth index ``n0 + m * D - 7.5``,
that is on range ``(n0 + m * D - 7.5) * dr`` samples, and the outputs with
``m * D < 15`` include the zero history from before the line start. The
writer sees one ``sample_o`` per beam and output depth, beams 0 to
``beams - 1`` in order, with:

===================  =============================================================
Field                Value
===================  =============================================================
``data``             ``{Q, I}`` in IQ mode, ``{16'b0, RF}`` in RF mode
``beam``             b
``ctx``              The line context of the step
``first``            Set on the outputs of step 0
``last``             Set on the outputs of the last output depth
``window_error``     Set on the outputs of the last output depth when any beam
                     tag of the line had ``window_error`` set
===================  =============================================================

Beam b of a step leaves ``sample_o`` 21 + 2b cycles after the step's beam 0
arrives on ``beam_tag_i``. When N - 1 is not an output depth (IQ mode with
N - 1 not a multiple of D), the outputs of the last output depth are held
back and leave at the line's last step instead, 21 + 2b cycles after its
beam 0, so the line ends when its last step has been seen and the window flag
covers every step. For example, N = 10 and D = 4 give outputs at steps 0, 4
and 8, and those of step 8 leave with the timing of step 9.

Input timing
~~~~~~~~~~~~

The beam sums of a step must arrive on consecutive cycles in the order 0 to
``beams - 1``, and beam 0 of a step must come at least ``max(2 * beams,
beams + 7)`` cycles after beam 0 of the step before. The channel sum meets
both with steps a whole period apart. Assertions check them.

==============  =========  =================================  =======================================
Port            Direction  Width                              Meaning
==============  =========  =================================  =======================================
``beam_sum_i``  in         signed ``beam_sum_w``              Beam sum
``beam_tag_i``  in         ``ubf_beam_tag_t``                 Beam, step, context and window error
``line_ctx_i``  in         ``CONTEXTS`` x ``ubf_line_ctx_t``  Line contexts, indexed by the tag's ctx
``sample_o``    out        ``ubf_out_sample_t``               One beam's output sample
==============  =========  =================================  =======================================

The line context of a step must stay unchanged until the last output of that
line has left, which the context release of the output writer guarantees.

Verification
------------

``make unit UNIT=channel_sum`` drives the large, small and proof builds with
3,000 random steps each (about 37,000 beam sums), with lane outputs drawn at
random, all at the positive or negative limit, mixed limits or small, random
window errors, idle periods between steps and a reset of the unit in the
middle of a step now and then. A plain integer sum is the reference, and every
sum, tag field and latency matches. Both extreme sums (every lane at its
limit) are reached.

``make formal`` includes ``dv/formal/channel_sum.sby``, which proves on the
proof build, unbounded with PDR, that no accumulator can overflow under any
lane outputs and any slot tags. The property is also a concurrent assertion
that runs in simulation.

``make unit UNIT=iq_demod`` runs the large, small and proof builds against a
model of the arithmetic above, written in Python (``gen.py``) with the sine
table computed in double precision. The cases are a tone at the NCO frequency
at every decimation (the model's own output is first checked against the
analytic amplitude and phase of the tone), 40 random lines mixing RF and IQ
mode, every decimation, line lengths of 1 to 70 steps, random gains and
coefficients, gaps of up to two periods between steps and window errors
including ones on a line's last step, lines that saturate in both modes, and
lines cut short by a reset of the unit (the outputs not yet out are dropped,
and the next line must be exact), and full-scale lines that take the mixer
output, the pair sums and the filter sum to both ends of the ranges in the
table above. The model records these ranges and fails unless every end is
reached exactly. Consecutive lines use the four contexts in
turn, so every line start clears a history full of the previous line. Every
output matches bit for bit, and every output leaves at the stated cycle.
