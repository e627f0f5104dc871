Interface specification
=======================

Unau-BF is a receive beamformer for 12-bit ultrasound front ends. Every sample
period of the front end (37.5 MSPS) it takes one sample per channel, and for
each of its beams it forms one focused, apodized and summed output sample per
output step. The output leaves as IQ or RF lines, written over AXI into line
blocks in external memory. All focusing delays are computed on the fly, so the
host only programs a geometry per firing.

This document specifies what is seen at the ports and in memory. The units'
own behaviour, which verification also needs, is specified in the documents
named in each section: Register specification, Sequencer specification, Delay
generator specification, Lane specification, Ingress specification, Summation
and IQ demodulator specification, and Output path specification.

Builds
------

One configuration struct (``ubf_cfg_t`` in ``ubf_pkg``) sets every size. The
top level ``ubf_top`` takes it as the parameter ``Cfg``, together with the
request and response types of its APB and AXI ports.

=========================  ========  ========  =========
Field                      Large     Small     Proof
=========================  ========  ========  =========
Channels                   128       64        4
Beams                      8         4         2
Lanes                      64        16        2
Channels per lane          2         4         2
Pairs per lane (of 16)     16        16        4
Ring depth (samples)       512       512       32
Firing descriptors         1,024     1,024     4
Output FIFO (beats)        768       768       32
=========================  ========  ========  =========

The core clock runs at sixteen times the sample rate, so a sample period has
sixteen cycles, called slots. Slot ``s`` of lane ``l`` serves channel
``l * channels_per_lane + s / beams`` and beam ``s % beams``. In the proof
build the slots past the fourth are idle.

Ports
-----

=====================  =====  ==========================  ==================================================
Port                   Dir    Type or width               Description
=====================  =====  ==========================  ==================================================
``clk``                in     1                           Core clock, 600 MHz, 16 times the sample rate
``rst_n``              in     1                           Core reset, active low, asynchronous assertion, synchronous release
``pclk``               in     1                           APB clock, asynchronous to ``clk``
``presetn``            in     1                           APB reset, active low, asynchronous assertion, synchronous release
``apb_req_i``          in     ``apb_req_t``               APB4 request (16-bit address, 32-bit data, PSTRB)
``apb_resp_o``         out    ``apb_resp_t``              APB4 response (PREADY, PRDATA, PSLVERR)
``axi_req_o``          out    ``axi_req_t``               AXI4 master request channels (AW, W, B ready, AR, R ready)
``axi_resp_i``         in     ``axi_resp_t``              AXI4 master response channels
``afe_sample_i``       in     channels x 12               Per-channel two's-complement sample
``afe_valid_i``        in     channels                    Per-channel strobe, one per sample period
``trigger_i``          in     1                           Firing trigger, one-cycle pulse
``trigger_index_i``    in     10                          Descriptor index of the firing, valid with the pulse
``irq_o``              out    1                           Level interrupt, OR of the enabled status bits
=====================  =====  ==========================  ==================================================

Every port except the APB pair is in the ``clk`` domain. The AXI port has
128-bit data and 32-bit addresses. The write ID and the read ID are both 0, so
responses return in order.

Clocks and resets
-----------------

Each domain has its own active-low reset. A reset is asserted asynchronously
and must be released synchronously to its own clock (``rst_n`` to ``clk``,
``presetn`` to ``pclk``), for example by the chip's reset synchronizer of
that domain. The first rising edge of ``clk`` with ``rst_n`` high is a normal
cycle. The register file and all datapath state live in the ``clk`` domain.
The APB side forwards one access at a time across a request and acknowledge
handshake and holds PREADY low until the core side answers.

``rst_n`` alone
   The datapath returns to idle, every register returns to its reset value,
   any firing in progress is dropped and the AXI master drives no valid. The
   AXI link belongs to the ``clk`` reset domain, so the subordinate on it must
   be reset with ``rst_n``, because a burst that was cut in half cannot be
   finished or forgotten by one side alone. While ``rst_n`` is held, APB
   accesses complete with PSLVERR, and triggers and samples are ignored. An
   APB access pending when ``rst_n`` falls completes with PSLVERR, unless the
   core had already answered it. Such an access can instead complete normally
   with the answer the core gave.

``presetn`` alone
   The APB side drops its pending access and returns PREADY for no further
   transfer until the reset ends. The core side finishes any access it had
   already started, so a write either lands whole or not at all. The
   handshake comes back in step after either reset.

Quiescing before a reset of the block alone
   Software clears ENABLE and waits for STATE.IDLE, which is set once no
   sample of any firing remains between the sequencer and the AXI port. That
   covers an accepted firing waiting for its steps, the samples of a line in
   the lanes, the channel sum and the IQ demodulator, FIFO entries and
   outstanding AXI transactions. A firing stops being busy (STATE.FIRING) at
   the end of its last step's period, before its last samples reach the
   output writer, and STATE.IDLE stays clear through that stretch as well.
   ``rst_n`` can then be asserted without touching the memory system. After
   the reset STATE.IDLE reads 0 for the 512 cycles of the compounding record
   sweep (section Compounding).

Every case is specified in full in the Register specification, section
Resets, and each is tested alone, in mid-traffic, with an access in the first
cycle after the reset ends.

Sample timing
-------------

After ``rst_n`` the timebase holds still until the first AFE strobe. Slot 0
then falls eight cycles after that strobe, and from there the slot and period
counters run freely. Period 0 is the period that starts at that point. The
ingress assembles one sample frame per period from the strobes that arrive in
a window around their expected phase, and numbers the frame with its period.
A channel whose strobe is missing, doubled or outside the window raises
ALIGN_ERROR for that channel. The exact window, the largest skew between
channels, and the mapping from a strobe's cycle to its frame index are given
in the Ingress specification.

Timing of a firing
------------------

The sequencer accepts a trigger when ENABLE is set, no step of the previous
firing remains, and a line context is free. The sample period in which the
pulse arrives is the trigger period T. Every period below is counted from T,
whatever the slot of the pulse. The decision takes seven cycles and is given
cycle by cycle in the Sequencer specification, section Trigger pipeline. W
(capture delay), L (output lag), n0 (start depth), N (sample count), S (step
rate) and dr (range step) come from the descriptor.

================================================================  ===========================
Event                                                             Sample period
================================================================  ===========================
Trigger pulse                                                     T
Descriptor read, trigger accepted, firing context captured        T or T + 1
Delay initialization of every channel-beam pair starts            T + 2
Capture opens (firing sample index m = 0 is the frame of T + W)   T + W
Step pacing starts                                                T + W + L
Output step j (depth index n = n0 + j), j = 0 to N - 1            the period in which the pacing accumulator carries for the (j + 1)th time
Next trigger can be accepted                                      the period after step N - 1
================================================================  ===========================

From T + W + L on, the sequencer adds S (at most 1.0) to a pacing accumulator
each period and issues a step in each period where it carries, so S = 1.0
gives one step per period. In a period without a step nothing in the lanes
advances.

The range of output step j is ``r(j) = (n0 + j) * dr`` in sample units
(c / fs). With dr = 0.5 this is the usual depth axis of one output sample per
input sample. A larger dr is needed when the delay grows by less than one
sample per step, as it does for a steered plane wave received on unsteered
lines: at 30 degrees the delay grows by ``dr * (1 + cos 30)`` per step, so dr
must be at least 0.536 for the read point to keep pace with the write point,
and S = 1 / (1.866 dr) then holds the lag constant. All angles of a compounded
frame must use the same dr.

The delay of channel e and beam b at step j, in samples from capture
opening, is

.. code-block:: text

   tau = T0 + b * dT0 + j * T1 + sqrt(r^2 - 2 r a sin(theta) + a^2)
   a   = x_e - (x0 + b * dx)
   x_e = (e - C / 2) * pitch

with C the channel count. The delay is rounded once to 1/16 sample, to the
tap position ``K = floor(16 tau + 1/2)``, so a delay exactly on a midpoint
takes the later tap. Its four interpolation taps are the samples
``m0 + q - 1`` to ``m0 + q + 2``, where m0 is the global index of the frame of
period T + W, ``q = floor(K / 16)`` and the phase is ``p = K mod 16``.

The grid fields (x0, dx, sin(theta), dr and n0) define where the image samples
lie and are exact as programmed. The pitch and the transmit terms T0, dT0 and
T1 stand for physical values and are rounded by software into their fields.
The delay before the rounding to 1/16 stays within 2^-17 sample of the
double-precision delay of the programmed grid with the physical pitch and
transmit, over lines of up to 32,767 steps, and the field widths are sized for
that. The Delay generator specification gives every format and the error
budget.

A descriptor is rejected at acceptance, and the firing skipped with
DESCRIPTOR_ERROR, when N is 0, n0 + N exceeds 16,384, W + L is below the
initialization time of the build, S is 0 or above 1.0, dr is 0 or above
3/4 (``range_step`` above 192), or abs(sin(theta)) is above 0.998
(``sin_theta`` above 4088 or below -4088). The range-step bound keeps the move
of every tap position per step within the reach of the delay search, whatever
T1. It admits every plane-wave and steered geometry at S = 1.0, which needs dr
of about 0.5 to 0.59, and a zoom with S below 1.0. A coarser depth grid is
obtained with IQ decimation.

The steering bound comes from the error budget. Near endfire a line passes
close to the elements, and the rounding that h collects along the line moves
the delay by up to 2^-24 / cos(theta) sample at the smallest dr of 2^-8. The
budget allows 2 x 2^-21 for it, which needs cos(theta) >= 1/16, that is
abs(sin(theta)) <= sqrt(255) / 16 = 0.998045, or 4087.99 in Q1.12. The limit is
kept at 4088 because the 2^-24 / cos(theta) bound is loose by almost a factor
of two. At j = 1, where it is tightest, the exact term is
17 x 2^-37 / (dr cos(theta)), so at 4088 (cos(theta) = 0.06247) the h term is
at most 1.07 x 2^-21. Past abs(sin(theta)) = 1 the squared distance goes
negative for some pairs, and the initialization would wrap with no
WINDOW_ERROR, so such descriptors must never reach the delay engines. Taps
that leave the ring at run time contribute zero and are reported as
WINDOW_ERROR. The smallest legal W + L of each build is given in the Delay
generator specification.

Apodization
-----------

Each pair is weighted by one entry of the 64-entry window table, chosen by the
element's position in the aperture of its beam. The aperture half-width grows
with range, ``h = max(h_min, r / (2 F#))``, and is the same for every beam.
The aperture of beam b is centred on ``x0 + b dx + r sin(theta)``. The
normalized position of element e in beam b is

.. code-block:: text

   u = (x_e - centre) * g = x_e * g - centre * g

with g close to 1/h. All three are fixed-point values: x_e is the element
position in Q11.8, rounded half up from the pitch
(Lane specification, section Apodization), and the centre (Q11.8), gain_mant
and gain_shift are those of the Delay generator specification, section
Apodization terms, with ``g = gain_mant * 2^-(11 + gain_shift)`` just below
1/h. The lane may form the two products separately, but both are kept whole,
so u is exact and equal to the direct product. The window index is taken by
sign and magnitude:

.. code-block:: text

   D      = (x_e - centre) * gain_mant                  exact, signed
   m      = floor(abs(D) / 2^(14 + gain_shift))         that is floor(32 abs(u))
   idx    = 32 + m    when D >= 0
            31 - m    when D < 0
   weight = window[idx]   when 0 <= idx <= 63 and the element is not dead
            0             otherwise

A pair with abs(u) >= 1 therefore has weight zero. Elements placed
symmetrically about the centre get mirrored entries, idx and 63 - idx, also
when 32 u is an integer, so a symmetric window gives a symmetric aperture.
The window entries reach the lanes rounded to UQ1.10 (Lane specification,
section Firing settings).

The index lands on a bin edge only where D is a multiple of
``2^(14 + gain_shift)``, which needs a gain_mant with several low zero bits.
For example, h_min = 4095/16 samples (APERTURE_MIN = 0xFFF) gives H = 4095,
z = 8 and H 2^z = 1,048,320, so gain_mant = 2048, gain_shift = 8 and
g = 2^-8 exactly. With a
pitch of 8 samples and the beam on an element, the element k pitches away has
u = k/32. The elements one pitch either side then take entries 33 and 30, and
those 32 pitches away have weight zero. A power-of-two h_min does not do this,
because it gives gain_mant = 4095 and 32 u is then an integer only at u = 0.

Firing descriptor
-----------------

The table holds one 256-bit descriptor per firing index, as eight 32-bit words
at ``0x8000 + 32 * index + 4 * word``. Reserved bits are written as zero.

====  ========  ===================  ===========  ===================================================
Word  Bits      Field                Format       Meaning
====  ========  ===================  ===========  ===================================================
0     31:0      ``tx_offset[31:0]``  Q13.19       Transmit term T0, samples (33 bits with word 2)
1     31:0      ``tx_slope[31:0]``   Q1.32        Transmit term per step T1 (34 bits with word 2)
2     28:0      ``tx_beam_offset``   Q6.22        Transmit term per beam dT0
2     29        ``tx_offset[32]``    1 bit        Sign bit of T0
2     31:30     ``tx_slope[33:32]``  2 bits       Top bits of T1
3     19:0      ``beam_origin``      Q11.8        Lateral origin x0 of beam 0, samples
3     29:20     ``line_slot``        10 bits      Line block index in the output frame
3     30        ``accumulate``       1 bit        Compounding: add onto the partial line
3     31        ``frame_end``        1 bit        Last firing of a frame
4     19:0      ``beam_spacing``     Q11.8        Lateral spacing dx between beams
4     28:20     ``range_step``       UQ1.8        Range step dr
4     29        ``doppler``          1 bit        Doppler member (section Doppler ensemble)
4     30        ``hold_commit``      1 bit        Keep a pending SHADOW_COMMIT pending through this acceptance
4     31        ``capture``          1 bit        Raw channel capture (section Raw channel capture)
5     13:0      ``start_depth``      14 bits      Start depth index n0
5     27:14     ``sin_theta``        Q1.12        Receive steering sin(theta), -4088 to 4088
5     31:28     ``angle``            4 bits       Angle index, or ensemble index e, written to the header
6     15:0      ``capture_delay``    16 bits      W, sample periods
6     31:16     ``output_lag``       16 bits      L, sample periods
7     14:0      ``sample_count``     15 bits      Number of output steps N
7     31:16     ``step_rate``        UQ1.15       Step rate S
====  ========  ===================  ===========  ===================================================

Signed fields are two's complement. T0 and T1 are split over two words, and
software writes both parts. Word 7 bit 15 is reserved.
The software header carries the same layout as masks and shifts.

Registers
---------

The register map, the reset values and the access types are given in the
Register specification. Datapath settings are written to live registers.
Software sets SHADOW_COMMIT when a consistent set is in place, and the live
set is copied to the shadow set at the next trigger acceptance, which also
clears the bit, unless the firing's descriptor has ``hold_commit`` set, which
leaves the commit pending for a later acceptance. A trigger accepted without a
pending commit keeps the previous shadow set. Reads return the live value. Every setting a firing uses travels
with it from acceptance, so the tail of one firing always finishes with its
own settings while the next one starts.

Line block in memory
--------------------

Each accepted firing writes one block at ``OUTPUT_BASE + line_slot *
OUTPUT_STRIDE`` modulo 2^32. Both registers must be multiples of 16 bytes, and
the stride must hold the header beat and every data beat of the line. A line
block must not run past address 2^32. Data beats follow the header from byte
16. For each output depth, the beams are stored together, beam 0 first, with
32 bits per beam in IQ mode (I in bits 15:0, Q in bits 31:16) and 16 bits per
beam in RF mode, packed little-endian into 128-bit beats. A final partial beat
is padded with zeros.

For example, a large-build line in IQ mode has two beats per output depth
(eight beams of 32 bits), and in RF mode one. A small-build line in RF mode
packs two depths into each beat.

The header is beat 0. It is written last, after every data burst of its line
has its B response, so it carries the line's final status.

====  ========  ====================================================================
Word  Bits      Field
====  ========  ====================================================================
0     15:0      Valid data beats written
0     31:16     Frame number
1     9:0       Firing index
1     13:10     Angle index
1     14        Accumulate flag of the descriptor
1     15        Frame-end flag of the descriptor
1     25:16     Line slot
1     28:26     Taps T of a filtered block, 0 otherwise
1     29        FILTERED: the filtered block of a Doppler member
1     30        DOPPLER: a Doppler member, raw or filtered block
2     0         OVERFLOW: the output FIFO was full and the rest of the line was dropped
2     1         WRITE_ERROR: a data burst of the line had an error response
2     2         READ_ERROR: a compounding read of the line had an error response
2     3         WINDOW_ERROR: a pair with nonzero weight read outside the ring window, at any depth of the line, also one dropped by an overflow
2     4         ANGLE_SEQUENCE: the partial line was not the previous angle of the frame
2     5         SATURATED: a compounded sum or a filtered halfword saturated
2     6         ENSEMBLE_SEQUENCE: a history term of a filtered block did not count or was shorter than the line (a history header read error sets READ_ERROR instead)
2     8         RF mode
2     10:9      Decimation, log2
2     15:12     Beams
2     31:16     Expected data beats of the complete line
3     13:0      Start depth n0
3     30:16     Sample count N
====  ========  ====================================================================

The writes of a beamformed line are INCR bursts of 16-byte beats, at most 16
beats long, that never cross a 4 KB boundary, with every strobe set. The
Output path specification gives the burst order and the FIFO sizing case.
Capture lines use longer bursts (section Raw channel capture).

Where requests meet
-------------------

Descriptor table, APB against the sequencer
   The table is one single-port RAM. An APB access to it waits while the
   sequencer reads a descriptor for a trigger. A descriptor fetched while
   software rewrites it may hold old or new content in each word, so software
   must not rewrite a descriptor that can be triggered. The Sequencer
   specification gives the exact order.

Register write against a trigger acceptance
   The copy is made at the end of the acceptance cycle from the live set as
   it stands in that cycle, so a live register written in the acceptance
   cycle itself reaches the shadow set only at the next commit. Because APB
   writes land in order, software that writes the whole set and then
   SHADOW_COMMIT never has a half-new set copied. A SHADOW_COMMIT written in
   the acceptance cycle stays pending for the next acceptance. The Register
   specification, section Shadow set, gives the cycle rules.

Trigger against a firing in progress
   A trigger while steps of the previous firing remain is ignored and counted
   (TRIGGER_OVERRUN). A trigger while ENABLE is clear is ignored and counted
   (TRIGGER_DISABLED). Every trigger's descriptor is still read, and its
   frame-end flag still advances the frame number, so a firing after ignored
   triggers never joins a stale frame.

Trigger against the line contexts
   Four lines can be in flight between acceptance and the B response of their
   header. A trigger that finds no free context is skipped and reported as
   CONTEXT_FULL. Take the cycle of the header's B handshake on the AXI port
   (BVALID and BREADY high) as cycle 0. A pulse on ``trigger_i`` in cycle -1
   or later finds that line's context free. A pulse in cycle -2 or earlier
   does not, and when the other three contexts are in use it is skipped with
   CONTEXT_FULL, unless an earlier rule of the Sequencer specification,
   section Trigger pipeline, ignores or skips it. Cycles are ``clk`` cycles
   at the port, whatever the slot or period of the pulse. A pulse can come
   one cycle ahead of the handshake because its outcome is decided four
   cycles after it, and the context counts as free for decisions from cycle 3
   on. The rule is the same for plain and accumulating lines and for a header
   answered with SLVERR or DECERR. For a Doppler member with a filtered block,
   cycle 0 is the B handshake of the filtered header, the later of its two
   header responses.

Compounding read against a write of the same line slot
   A line is never read while a write to its line slot from an earlier
   firing is queued or has not had its B response, the header's included.
   The compounding engine compares the new line's slot with the slots of the
   other lines in flight when the line opens (there are at most four, one
   per context) and holds its read until every earlier line with the same
   slot has its header response. A write to another slot holds nothing.
   Reads are issued in line order, so a line's read can still wait behind
   the read of an earlier accumulating line.

Compounding read against the line's own writes
   A data beat of an accumulating line is written only after its partial
   sum has arrived, and the line's header only after every read of the line
   has its data.

Compounding
-----------

A frame is made of up to 16 firings (angles) onto the same line slots. The
descriptor of the first angle has ``accumulate`` clear, and its line is a
plain write. Every later angle has ``accumulate`` set and an angle index one
above the previous one. The last firing of the frame has ``frame_end`` set,
which advances the frame number for the next frame. Compounding works in IQ
and RF mode and at every decimation. All angles of a line must use the same
mode, decimation, start depth and range step, and the same block address, so
OUTPUT_BASE and OUTPUT_STRIDE may change between frames but not within one.

For an accumulating firing the engine reads the whole line block (header and
the line's expected data beats) into its read buffer before the writes, adds
the new samples to the partial sums and writes the results in the same bursts
as a plain line. Each 16-bit sample (I, Q or RF) is added on its own with
saturation to -32,768 and 32,767. A saturated sum sets SATURATED in the
header.

Whether the partial sums count is decided by two things. The header read from
memory says which line the block holds. The engine also keeps a record of
every line slot (1,024 of them) that holds the angle index of the last line
written to that slot since ``rst_n`` and the run that line belongs to, or
nothing if no line has been or the header write of that line had an error
response. The record is written when a line reaches the engine, plain or
accumulating, and is not visible to software. Lines reach the engine in
firing order, and a run is a stretch of consecutive lines of one frame. A
line starts a new run when its frame number differs from that of the line
before it, when the frame number has advanced 65,536 times or more since
the line before it was accepted, that line's own frame-end advance included,
or when its acceptance applied a SHADOW_COMMIT. Every angle of a frame formed
under one set of settings is therefore in one run. The record also holds
whether the line was a Doppler member.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Record and stored header
     - Partial sums
   * - The header gives the line's frame number and the angle one below,
       and the record gives the angle one below in the line's own run
     - Used, up to the stored valid length
   * - The header gives another frame or angle, the record gives another
       run or angle, or the record is empty
     - Zero, ANGLE_SEQUENCE in the header and STATUS
   * - Header read with an error response
     - Zero, READ_ERROR

An accumulating angle 0 never continues.

A line whose header write gets an error response (SLVERR or DECERR) is never
continued, because its block may still hold the header and data of an older
line. The next accumulating angle on the slot takes zero partial sums and is
flagged ANGLE_SEQUENCE, whether it opened before or after that response.
For example, in the large build a line in IQ mode at decimation 1 with N =
640 has 1,280 data beats. Before a reset, frame 0 angle 0 writes a full line
to slot 5 with a clean header. After the reset, frame 0 angle 0 of slot 5
overflows after 300 beats and its header write gets SLVERR, so the block
still holds the old header (frame 0, angle 0, 1,280 valid beats) and 980 old
data beats. Angle 1 finds a matching header but does not continue it, and
angle 2 continues angle 1 as usual.

A first angle that was dropped, skipped or reset away therefore never has a
later angle added to it, and neither has the previous frame. The header alone
cannot tell a real angle from a block that no line wrote since ``rst_n``,
because such a block holds whatever was there before, and the frame number
restarts at 0. The record alone cannot tell which block it describes, because
OUTPUT_BASE and OUTPUT_STRIDE can change between frames. For example, frames
alternate between two buffers, and before a reset frame 1 wrote angle 0 of
slot 5 in the second buffer. After the reset frame 0 writes slot 5 in the
first buffer, and in frame 1 angle 0 of slot 5 is lost. Angle 1 then reads
the old header (frame 1, angle 0) in the second buffer, but the record gives
frame 0, so the line is flagged. Because the frame number advances on the
frame-end flag of every trigger, accepted or not, a frame that lost any
firing to an ignored trigger is never joined by the next frame's angles.

The run also covers the wrap of the 16-bit frame number. If slot 5 was last
written by angle 0 of frame 3, and frame 65,539 (frame number 3 again) loses
its angle 0, angle 1 finds a header of frame 3, angle 0 in memory, but the
lines of the frames in between started new runs, so the line is flagged. The
engine clears the record entries of old runs in its idle cycles, and no
entry is left more than 512 runs behind the current one, which keeps the
16-bit run number of an old entry from matching again. Frames that pass with
no line reaching the engine start no run of their own, but the next line
does. For example, ENABLE is cleared for 6.5 s while the transmit controller
goes on firing at 10 kHz with ``frame_end`` on every descriptor, so the frame
number advances 65,536 times and comes back to its old value. The first line
after ENABLE is set again still starts a new run, and if it is an
accumulating angle whose first angle was lost, it is flagged ANGLE_SEQUENCE
even though the header and the record both give its frame at the previous
angle.

After ``rst_n`` the engine clears the record with a sweep that writes two
slots per cycle and takes 512 cycles from the first rising edge of ``clk``
after the reset is released. During the sweep:

* STATE.IDLE reads 0. STATE.FIRING is not affected.
* APB accesses complete as at any other time.
* A trigger is accepted or ignored as at any other time. In the large build
  the smallest legal W + L (71 periods) is longer than the sweep, so the line
  of a trigger accepted during the sweep reaches the engine after it. In the
  small build a line with a short W + L can arrive earlier. Its data go on,
  but its record, its partial-sum read and its header wait until the sweep
  ends, so the line is always checked against a cleared record.

Software therefore need not write the first angle of every slot after
``rst_n`` before it compounds.

When the line continues, partial-sum beats at or beyond the stored valid
length count as zero, and the new header carries the smaller of its own
valid length and the stored one, so the header always gives the smallest
valid length of all angles so far. A beat whose read had an error response
counts as zero and sets READ_ERROR. The header of an accumulating line holds:

=========================================  ==========================================================
Field                                      Value
=========================================  ==========================================================
Valid data beats                           Own count, or the smaller of own and stored when continuing
OVERFLOW, WRITE_ERROR, WINDOW_ERROR        Own flag, ORed with the stored flag when continuing
READ_ERROR                                 A read of this line had an error, ORed as above
ANGLE_SEQUENCE                             The record or the stored header did not continue the frame, ORed as above
SATURATED                                  A sum of this line saturated, ORed as above
Other fields                               As for a plain line
=========================================  ==========================================================

A read error on a data beat zeroes the partial sums of that beat only, and
the frame carries on to its end. An error on a write leaves that part of the
line undefined in memory and sets WRITE_ERROR, which the following angles
carry on. Read errors are reported in STATUS (READ_ERROR) with the address of
the failing beat and the firing index in READ_ERROR_ADDR and
READ_ERROR_FIRING.

Reads are INCR bursts of 16-byte beats, at most 16 beats long, that never
cross a 4 KB boundary, issued with one ID (ARID 0) and up to 16 outstanding.
The engine reserves read-buffer space for a burst before its AR, so RREADY is
always high.

Raw channel capture
-------------------

A capture firing writes every channel's samples, as the rings hold them, to
its line block instead of forming beams. It is marked by the ``capture`` bit
of its descriptor and is otherwise a firing like any other. The trigger is
accepted by the rules of section Timing of a firing, the firing takes a line
context, its settings come from the shadow set at acceptance, and its
``frame_end`` flag advances the frame number. The capture opens in period
T + W, so sample m = 0 of the capture is the frame of period T + W, exactly as
for a beamforming firing, and the capture covers m = 0 to N - 1. The fields
``capture_delay`` (W), ``sample_count`` (N), ``line_slot``, ``angle`` and
``frame_end`` are used. The other fields are not read, and no delay
initialization, step or output lag takes place.

A capture descriptor is rejected with DESCRIPTOR_ERROR only when N is 0,
``accumulate`` is set or W is above 65,519. The rules on W + L, n0 + N, S,
dr and sin(theta) do not apply to it, and every N from 1 to 32,767 is
accepted. The bound on W comes from the reader, which places block 0 from m0
modulo 2^16 and so needs it less than 2^16 - 16 periods ahead of the trigger.

Blocks
~~~~~~

The reader works in blocks of eight consecutive samples per channel, aligned
to multiples of eight in the global sample index, which is how the rings store
them. With m0 the global index of the frame of period T + W, the position of
m = 0 in its block is ``p = m0 mod 8``, and block k (k = 0, 1, ...) holds the
global samples ``B_k = m0 - p + 8 k`` to ``B_k + 7``. The capture writes

.. code-block:: text

   K = floor((p + N - 1) / 8) + 1

blocks, so it holds the up to seven samples before m = 0 and after m = N - 1
that share a block with them. These are real samples of the ring. For
example, m0 = 1,029 gives p = 5, and N = 100 gives K = 14 blocks, from global
sample 1,024 to 1,135.

Each sample is the ring sample of the Ingress specification, that is the
aligned AFE sample or the test pattern after the DC-offset removal. The
DC-offset shift and the test pattern are live settings, and frame k is
processed with the values given in the Ingress specification (the registers
as they stand in slot 13 of period k - 2), whatever firing is in progress. The
dead-element mask is the firing's own, from its shadow set. A dead channel
reads as zero in every block of the capture, including the samples before
m = 0, so every sample of a capture is processed under the firing's own mask.
For example, a SHADOW_COMMIT that clears the mask of channel 9 and is taken
by a capture at W = 0 gives channel 9's real samples in block 0 as well,
although they were written into the ring before the trigger.

A block is read from a lane only after its last sample has been written into
that lane's ring, so at the earliest in the period after the frame of
sample ``B_k + 7``. The output FIFO takes one beat per cycle, so the reads of
one block take ``3 C / 4`` cycles, that is six periods in the large build,
three in the small and a quarter of one in the proof build.

Line block of a capture
~~~~~~~~~~~~~~~~~~~~~~~

The block is written at ``OUTPUT_BASE + line_slot * OUTPUT_STRIDE`` like that
of a beamformed line, with a one-beat header at its start and the data beats
from byte 16. A capture block of all C channels takes ``3 C / 4`` beats (96
in the large build, 48 in the small and 3 in the proof build), and block k
fills data beats ``k * 3C/4`` to ``(k + 1) * 3C/4 - 1``.

Inside a block the channels follow the reader's order. With G lane groups
(the lanes in groups of eight, so G = 8 in the large build, 2 in the small
and 1 in the proof build), position o = 0 to C - 1 holds channel

.. code-block:: text

   c(o) = (o mod G) * (C / G) + floor(o / G)

so in the large build the order is channel 0, 16, 32, ..., 112, 1, 17, ...,
127. Each position carries 96 bits, with sample ``B_k + i`` of its channel in
bits ``12 i + 11`` to ``12 i``, two's complement. Position o occupies bits
``96 o`` to ``96 o + 95`` of the block, and bit t of the block is bit
``t mod 128`` of its data beat ``floor(t / 128)``. Four positions therefore
fill three beats. The stride must hold the header and ``3 C K / 4`` data
beats. The longest capture, N = 32,767 with p of 2 or more, has K = 4,097
blocks and 393,312 data beats (6,292,992 bytes) in the large build.

The header of a capture line is beat 0 and is written last, after every data
burst of the line has its B response:

====  ========  ====================================================================
Word  Bits      Field
====  ========  ====================================================================
0     19:0      Valid data beats written, ``3 C / 4`` times the blocks written
1     9:0       Firing index
1     13:10     Angle index of the descriptor
1     14        Accumulate flag, always 0
1     15        Frame-end flag of the descriptor
1     25:16     Line slot
1     31        CAPTURE, 1 (0 in the header of a beamformed line)
2     0         OVERFLOW: the reader stopped before block K - 1 (section Overflow)
2     1         WRITE_ERROR: a data burst of the line had an error response
2     31:16     Frame number
3     12:0      Blocks written
3     15:13     Position p of m = 0 in block 0
3     30:16     Sample count N
====  ========  ====================================================================

Every other bit of the header is 0.

Capture lines are written as INCR bursts of 16-byte beats with every strobe
set, in address order. A burst is as long as the three limits allow: it ends
at a 4 KB boundary, after ``capture_burst_beats`` beats of the configuration
(256 in the shipped builds, 4 in the proof build), or at the line's last
data beat. Beamformed lines keep bursts of at most 16 beats. The AXI master
keeps up to ``write_bursts`` write bursts outstanding (16 in the shipped
builds, 2 in the proof build).

Rate
~~~~

The rings fill at C x 12 bits per sample period, 7.2 GB/s in the large build
and 3.6 GB/s in the small build. The reader reads up to two lanes per cycle,
from different lane groups, and feeds the output FIFO with up to one beat
(128 bits) per cycle, so behind a stall it catches up at 32 bits per cycle in
the large build. Every channel is captured at the full rate, with no lost
sample, while the AXI write latency stays under 2 us.

Overflow
~~~~~~~~

A stall first fills the output FIFO, and past that the reader falls behind
the write pointer and the rings absorb the lag. The reader begins block k
only when the output FIFO has room for the whole block, so a capture line
only ever holds whole blocks. Before a block would be overwritten the reader
stops. With R the ring depth (512 in the shipped builds, 32 in the proof
build) and F the global index of the newest frame that has reached the
rings, the reader asks for block k only while ``F - B_k < R - 8``. The
writer's grant answers a request in the next cycle, so block k begins at
``F - B_k <= R - 8``. When the request for block k has fallen at
``F - B_k >= R - 8`` without its grant, the capture ends with OVERFLOW. Its header gives k blocks written, OVERFLOW is set in STATUS and
counted in OVERFLOW_COUNT, and the interrupt follows as for any overflow.
The ring keeps every block that the reader has begun, because a block with
its room reserved is read in at most ``3 C / 4`` cycles, less than the eight
periods that remain before its first sample is overwritten.

For example, with AW and W held not ready from before a capture opens until
after its overflow, and no other line in the FIFO, the 768-beat FIFO takes
exactly 8 blocks in the large build (16 in the small build), and the header
then gives 8 blocks, 768 valid beats and OVERFLOW.

Where the reader meets other requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The previous firing
   The last step of a beamforming firing still has ring reads in the lanes,
   and its samples are still in the channel sum, the IQ demodulator and the
   output writer when a capture is accepted behind it. The reader makes no
   ring read until the last output sample of every earlier line has reached
   the output writer, and puts no beat into the output FIFO before the last
   beat of the earlier line. The rings keep m = 0 exact while it waits. A
   capture at W = 0 right after a beamforming firing's last step loses
   nothing of either line.

The next trigger
   A capture firing is in progress from its acceptance until the reader has
   read its last block or stopped with OVERFLOW. STATE.FIRING is set for that
   time, and a trigger during it, including the reader's drain after a
   stall, is ignored and counted as TRIGGER_OVERRUN. Without backpressure
   the firing ends by period ``B_{K-1} + 7 + E``, seven periods after the
   frame of the last block's last sample in the large build (E = 7), four
   in the small build and one in the proof build, and a trigger from period
   ``B_{K-1} + 8 + E`` on is accepted. The line's data beats and header may
   still be in the output path when the next firing starts, as for any line.

The IQ demodulator and the compounding engine
   A capture line never reaches the IQ demodulator, and the next beamformed
   line takes its own settings. A capture line clears the compounding record
   of its line slot (section Compounding), because its block no longer holds a
   partial line, so an accumulating angle on that slot after it takes zero
   partial sums and is flagged ANGLE_SEQUENCE. A compounding read of a slot
   waits for the header response of an earlier capture line on the same slot,
   as for any line.

An AXI error response
   An error response on a data burst of a capture line leaves that burst's
   data undefined in memory, sets WRITE_ERROR in the header and in STATUS
   with the address capture of section Errors, and the capture carries on to
   its end. An error on the header write is reported as for a beamformed
   line.

A reset
   ``rst_n`` in mid-capture ends the capture like any firing. The reader,
   the output path and the AXI master return to idle, no header is written,
   and the block holds whatever beats were written before the reset.

STATE.IDLE is clear while a capture firing is in progress and while its
beats or header are in the output path.

Doppler ensemble
----------------

Colour and power Doppler fire the same beam positions E times in a row (the
ensemble, up to 16 firings) and look at how each depth sample changes from one
firing to the next. The block keeps the ensemble in memory as ordinary line
blocks, and it filters each new line against the earlier lines of its ensemble
on its way out. The filter is a high-pass FIR across the ensemble (the wall
filter), which removes the echo of stationary tissue and keeps that of moving
blood.

Doppler firing
~~~~~~~~~~~~~~

A firing with the ``doppler`` bit of its descriptor set is a Doppler member.
Its ``angle`` field is its ensemble index e (0 to 15). It is a beamforming
firing in every other respect: the same trigger, W + L, step and descriptor
rules, the same settings and the same line block at ``OUTPUT_BASE + line_slot
* OUTPUT_STRIDE`` (the raw block), whose header carries DOPPLER and e. The
members of one ensemble take consecutive line slots, so member e - j of the
ensemble of the line at slot s is the line at slot ``(s - j) mod 1024``.
Interleaved ensembles (positions A, B, A, B, ...) work because each position
has its own run of slots.

The wall filter has T taps (T = 2, 3 or 4) with the coefficients h_0 to
h_(T-1) of DOPPLER_COEF0 to DOPPLER_COEF3 (Register specification). A member
with e >= T - 1 also writes a filtered block, and a member with e < T - 1
writes its raw block only, because its filter would reach before the start of
the ensemble. The filtered block has the layout, length and valid count of
the raw block and lies at

.. code-block:: text

   D + line_slot * OUTPUT_STRIDE,   D = DOPPLER_BASE[31:12] * 4096 + OUTPUT_BASE[11:0]

so each of its bursts sits in the same place of its 4 KB page as the raw
burst it is copied from. Filtered blocks must not overlap raw blocks, and
the stride must hold each block.

A Doppler descriptor is rejected with DESCRIPTOR_ERROR when ``accumulate`` or
``capture`` is set too, or when the settings that the firing would take at its
acceptance have RF_MODE set, a DECIMATION of 0 or 1 (decimation 1 or 2) or a
DOPPLER_TAPS value outside 2 to 4. Those settings are the live set when a
SHADOW_COMMIT is pending and the descriptor does not hold it, and the shadow
set otherwise. A rejected firing leaves SHADOW_COMMIT pending.

Filter arithmetic
~~~~~~~~~~~~~~~~~

The filter works on each 16-bit halfword of the data beats on its own (I and
Q of every beam, at the same position of the blocks). With x_0 the halfword of
the member's own raw line as it is written, and x_j for j = 1 to T - 1 the
halfword at the same position of the raw block at slot s - j as it is read
from memory, the filtered halfword is

.. code-block:: text

   S = h_0 x_0 + c_1 h_1 x_1 + ... + c_(T-1) h_(T-1) x_(T-1)
   y = min(max(floor((S + 4096) / 8192), -32768), 32767)

with h_j signed Q3.13 (-4 to 4 - 2^-13), x_j signed 16 bits, S exact and c_j
1 when history term j counts for that beat and 0 when it does not. The sum
is therefore rounded once, half up, to the halfword's own scale. A y that
was clipped sets SATURATED in the filtered header. Q3.13 holds the binomial
cancellers of every T exactly (for example [1, -2, 1] at T = 3 and
[1, -3, 3, -1] at T = 4). The padding halfwords of a final partial beat are 0
in both blocks.

History terms
~~~~~~~~~~~~~

History term j counts for the whole line only if both of these give member
e - j of the line's own ensemble:

* the engine's slot record (section Compounding) holds a line of the line's
  own run on slot s - j, with the Doppler flag and index e - j, and
* the raw header read from slot s - j has DOPPLER set, CAPTURE clear, the
  line's frame number and angle index e - j.

An applied SHADOW_COMMIT starts a new run, as a frame gap does (section
Compounding), so a member never takes history formed under other settings.
A term that does not count is zero in every beat and sets ENSEMBLE_SEQUENCE.
A counted history line whose valid data beats are fewer than the line's own
also sets ENSEMBLE_SEQUENCE, and its term is zero in the beats past its valid
count. A counted history line's OVERFLOW and WRITE_ERROR flags are carried
into the filtered header, because its damage reaches the filtered line. A
read with an error response makes the term zero in the beats it brought
(every beat when it is the header read) and sets READ_ERROR, with the address
capture of section Errors. READ_ERROR_FIRING gives the member that reads the
history line. A history header read with an error response sets READ_ERROR
and not ENSEMBLE_SEQUENCE.

ENSEMBLE_SEQUENCE is set in STATUS once for each filtered line that has it in
its header.

Filtered header
~~~~~~~~~~~~~~~

The filtered header is beat 0 of the filtered block. It is written with the
raw header, after every data burst of both blocks has its B response, and has
the raw header's fields except these:

=========================================  ==========================================================
Field                                      Value
=========================================  ==========================================================
FILTERED (word 1 bit 29)                   1
Taps (word 1 bits 28:26)                   T
OVERFLOW, WRITE_ERROR                      Own flag, ORed with those of the counted history lines
READ_ERROR                                 A history read of this line had an error response
SATURATED                                  A filtered halfword was clipped
ENSEMBLE_SEQUENCE (word 2 bit 6)           A history term did not count, other than by a header read error, or was shorter than the line
=========================================  ==========================================================

The raw header of a Doppler member has DOPPLER (word 1 bit 30) set, FILTERED,
the taps and ENSEMBLE_SEQUENCE clear, and its flags as for a plain line. An
error response on a data burst of either block sets WRITE_ERROR in both
headers.

Settings across an ensemble
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every member of an ensemble, and every angle of a compounded frame, must be
formed under the same settings, or the clutter no longer cancels. The
``hold_commit`` bit of a descriptor keeps a pending SHADOW_COMMIT pending
through the acceptance of its firing, for every kind of firing. Software sets
it on every firing of a frame but the first, so that a commit lands only at a
frame start. A commit that lands inside an ensemble anyway starts a new run,
and the next T - 1 filtered lines are flagged ENSEMBLE_SEQUENCE with the
terms of the old run taken as zero. A commit inside a compounded frame flags
the next angle ANGLE_SEQUENCE in the same way.

For example, with interleaved ensembles A and B, E = 8, T = 3 and the
canceller [1, -2, 1], a gain change committed after A2 without HOLD_COMMIT
lands at B2, so B2 to B7 and A3 to A7 are in the new run. B2 is not filtered
against B1 and B0, its two history terms are zero and the line is flagged, so
is B3 (term 2), and B4 is clean. The same holds for A3 and A4. With
HOLD_COMMIT set on every firing but A0, the commit stays pending until the
next frame's first firing, and every filtered line is clean.

Where Doppler requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A history read against an earlier line's write
   A history line is read only after every write of an earlier line to its
   slot, header included, has had its B response. The engine holds a
   member's history reads until then, for each of its T - 1 slots.

A raw write against an earlier line's history read
   W data of a line leaves only after every history beat that earlier lines
   needed has returned, so the raw write of a later member never passes the
   read of its block by an earlier one.

The history lines of one member
   The T - 1 history lines are read in lockstep by beat range, a burst of
   each at the same beats, issued only when all are readable and the read
   buffer has room for all.

The two B responses of a copied command
   Each data burst of a member with a filtered block goes out twice, first
   to the raw block and then to the filtered block with the filtered beats,
   and so does its header. The output writer takes one response for the pair
   when both B responses are in, with the error flags ORed, and its FIFO,
   line table and header rule are those of any line.

Smallest firing period
~~~~~~~~~~~~~~~~~~~~~~

A member whose history includes the line just before it waits for that
line's data responses, its header response and its own history read before
its first filtered beat can go out, so its context is held for about three
write or read latencies more than that of a plain line. An ensemble without
interleaving at 2 us of write and read latency, T = 2, N = 64 at decimation 4
(32 data beats a line) and the smallest W + L runs without CONTEXT_FULL and
without a lost sample at a firing period of 7 us (263 sample periods).
Interleaved ensembles and the usual Doppler pulse intervals of tens of
microseconds are far above it.

Rate
~~~~

The filter takes 4T cycles for a data beat, 16 at T = 4. Eight beams of IQ
at decimation 4, with a filtered block for every line, write 600 MB/s and
read 900 MB/s, and keep up with 2 us of write and read latency and a stall
of 2,048 cycles with no lost sample.

Errors
------

======================================================  ========================================  ==============================================
Condition                                               Action                                    Report
======================================================  ========================================  ==============================================
Trigger while steps remain                              Ignored                                   TRIGGER_OVERRUN and count
Trigger while ENABLE is clear or before the timebase    Ignored                                   TRIGGER_DISABLED and count
Invalid descriptor                                      Firing skipped at acceptance              DESCRIPTOR_ERROR and count
No free line context                                    Firing skipped at acceptance              CONTEXT_FULL
Tap outside the ring window with nonzero weight         Pair contributes zero                     WINDOW_ERROR, count and header
Missing, double or misplaced strobe                     Zero sample, or second strobe dropped     ALIGN_ERROR per channel
Full-scale input sample                                 Passed on                                 Per-channel saturation counter
Output FIFO full                                        Rest of the line dropped                  OVERFLOW, count, valid length in the header
Capture reader about to be overtaken by the rings       Capture ends after its whole blocks       OVERFLOW, count, blocks in the header
AXI write error response                                Data undefined, line carries on           WRITE_ERROR, address capture, header
AXI read error response                                 Partial sums of the beat taken as zero    READ_ERROR, address capture, header
Accumulating line that does not continue its frame      Partial sums taken as zero                ANGLE_SEQUENCE, header
Compounded sum out of the 16-bit range                  Saturated                                 SATURATED in the header
Doppler history term that is not the ensemble's member  Term taken as zero                        ENSEMBLE_SEQUENCE, header
Filtered halfword out of the 16-bit range               Saturated                                 SATURATED in the filtered header
Unmapped APB address, or access while ``clk`` is reset  No effect                                 PSLVERR
======================================================  ========================================  ==============================================
