Register specification
======================

Software sees Unau-BF through a 32-bit APB4 slave with a 16-bit byte address.
The APB side runs on ``pclk``, and everything behind it runs on ``clk``, so
``ubf_apb_bridge`` carries one access at a time across the clock boundary and
``ubf_regs`` answers it in the core domain. The register file holds the live
settings that software writes, the shadow set that firings use, the status and
interrupt logic, the event counters and the per-channel status. Descriptor
words are not stored here: the register file forwards them to the descriptor
table in the sequencer (Sequencer specification, Descriptor table).

Software header ``sw/ubf_regs.h`` carries every offset, field and descriptor
word below as C macros.

APB bridge
----------

An APB transfer is taken in its setup phase. At the edge that samples it, the
bridge stores the address, direction, write data and strobes, and one
``pclk`` edge later it flips a request phase bit. PREADY stays low meanwhile.
The core side sees the flip through a two-stage synchronizer, hands the
access to the register file, and flips its acknowledge phase bit when the
register file answers. The acknowledge comes back through a three-stage
synchronizer, and PREADY rises for one cycle with PRDATA and PSLVERR. The
stored access is the only data that crosses to the core, and it does not change
while a request is open. The answer data are held in the core until the next
access, so they are stable when the acknowledge arrives.

An access costs the ``pclk`` edge that flips the request phase, two ``clk``
synchronizer stages, the register file's answer and three ``pclk``
synchronizer stages, roughly eleven cycles at equal clocks. ``pclk`` runs at
up to 600 MHz, at any ratio to ``clk``.

PSTRB is honoured for writes. PPROT is ignored, and so are address bits 1:0,
so every access is a whole 32-bit word with byte strobes.

================  =====  =================  ===================================================
Port              Dir    Type               Description
================  =====  =================  ===================================================
``pclk``          in     1                  APB clock
``presetn``       in     1                  APB reset, active low
``apb_req_i``     in     ``apb_req_t``      APB4 request (type parameter)
``apb_resp_o``    out    ``apb_resp_t``     APB4 response, registered (type parameter)
``clk``           in     1                  Core clock
``rst_n``         in     1                  Core reset, active low
``reg_req_o``     out    ``ubf_reg_req_t``  Access to the register file, ``clk`` domain
``reg_rsp_i``     in     ``ubf_reg_rsp_t``  Answer of the register file
================  =====  =================  ===================================================

Core-side access handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~

``reg_req_o.valid`` rises with the address, write flag, data and strobes (the
strobes are zero for a read), and all of them stay constant up to and including
the cycle in which ``reg_rsp_i.ready`` is 1. Valid falls on the following edge.
Ready is a one-cycle pulse that carries ``rdata`` and ``error`` and is only
given while valid is high. The register file answers a local register in the
cycle after it takes the request, and a descriptor word in the cycle after the
sequencer answers it.

Resets
~~~~~~

The request phase bit is reset only by the core reset, brought into ``pclk``
by a reset synchronizer, and the stored access has no reset. The APB state
machine, the registered start that flips the request phase and the
acknowledge synchronizer are reset by ``presetn``. So a reset of the APB side
alone never breaks the pairing of request and acknowledge, and the core always
finishes an access it has started. The bridge knows that the core is in reset
from a second reset synchronizer of ``rst_n`` followed by a two-stage
synchronizer, without any answer from the core. That path is one stage shorter
than the acknowledge path, so when a core reset clears the acknowledge bit,
the bridge sees the reset first.

The request phase bit is cleared as soon as ``rst_n`` falls, at any time
against ``pclk``, so the APB side never decides on it. It keeps a mirror of the
request phase in the ``presetn`` domain (the expected phase), which flips at
the start of an access and is compared with the acknowledge both in idle, to
decide whether a new access may start, and while an access waits. The mirror
copies the request phase while the APB side settles after ``presetn``, when
only a core reset can change it, and is cleared while the bridge sees the core
in reset, as the request phase is. So a core reset at the edge that starts an
access changes no flip-flop of the APB side there, and an access that starts
in the two edges before the bridge sees the core reset waits and ends with
PSLVERR like any other open access.

A ``presetn`` that falls at the edge that stores an access can leave the
stored access torn, but it clears the registered start, so no request leaves
and nothing happens in the core. One that falls at the next edge finds the
stored access whole, and the request phase either flips and the core performs
the whole access, or it does not flip and nothing happens.

An acknowledge that the core gave just before ``rst_n`` fell may still reach
the APB side before the reset does. The access then completes normally, so
the answer data and error flag are not reset by ``rst_n`` and keep the answer
the core gave. Only a new acknowledge changes them.

In the table, an edge is a rising edge of ``pclk``, and the counts are those of
the RTL without metastability, which can add one edge to any synchronizer.

============================================  ===================================================================
Case                                          Outcome
============================================  ===================================================================
``rst_n`` falls, no access open               Nothing happens on APB. The bridge sees the reset at the 2nd edge
                                              after ``rst_n`` falls, and every access decided at a later edge is
                                              answered PSLVERR.
``rst_n`` falls while an access is open       If the core had not answered the access when ``rst_n`` fell, it
                                              completes with PSLVERR and no wait beyond the edge at which the
                                              bridge sees the reset. If the core had answered it, it completes
                                              either with PSLVERR or normally with that answer (read data and
                                              error as the core gave them). A write that ends with PSLVERR may or
                                              may not have taken effect in the core, but never in part.
Access while the bridge sees the core in      PSLVERR with zero wait states (PREADY in the first access cycle).
reset                                         No access reaches the core.
First access after ``rst_n`` rises            PSLVERR if its setup phase is sampled at one of the first four edges
                                              after ``rst_n`` rises, because the bridge has not yet seen the
                                              release. From the 5th edge on, accesses complete normally.
``presetn`` falls, no access open             Nothing happens in the core. PREADY stays low while ``presetn`` is
                                              low.
``presetn`` falls while an access is open     The APB side drops the access. If the request has left the bridge
                                              (even if it is still in the synchronizer), the core performs it
                                              whole, and its answer is discarded. Otherwise nothing happens.
First access after ``presetn`` rises          Taken normally. The bridge ignores the bus for four edges while its
                                              acknowledge synchronizer refills, then waits with PREADY low until
                                              any access dropped by the reset has been acknowledged, and then
                                              forwards the new one.
Both resets                                   Everything returns to reset. The handshake starts in step.
============================================  ===================================================================

Because every register of the core is reset by ``rst_n``, a register write cut
off by ``rst_n`` has no visible effect. The descriptor table is not reset, and
there a cut-off word write is found either whole or not at all, because the
table writes its RAM only from flip-flops that ``rst_n`` does not clear at
that edge (Sequencer specification, Descriptor table). For that reason the
word and data of the descriptor request are not reset, and only its valid and
write bits are.

Register file
-------------

Access types used in the map:

======  ============================================================================
Type    Meaning
======  ============================================================================
RO      Read only, writes are ignored and complete without error
RW      Read and write, byte strobes apply
W1C     Write one to clear, byte strobes apply, a bit set by hardware in the same
        cycle as its clear stays set
WC      Read only, any write with at least one strobe clears the whole register
======  ============================================================================

A write with PSTRB = 0 changes nothing anywhere and completes without error if
its address is mapped. Reserved bits read as zero and ignore writes. Reads have
no side effects. Every register resets to zero except ID and CONFIG.

Register map
~~~~~~~~~~~~

Addresses are byte offsets. C is the number of channels of the build and D the
number of descriptors (Interface specification, Builds).

===============  ============================  ======  ==============  ===================================================
Address          Name                          Type    Reset           Fields
===============  ============================  ======  ==============  ===================================================
0x000            ID                            RO      0x5542_4601
0x004            CONFIG                        RO      build           [7:0] channels, [11:8] beams, [23:16] lanes
0x008            CTRL                          RW      0               [0] ENABLE, [1] SHADOW_COMMIT: writing 1 sets it,
                                                                       writing 0 leaves it, and the acceptance that
                                                                       applies the commit clears it
0x00C            STATUS                        W1C     0               [11:0], see Status bits
0x010            IRQ_ENABLE                    RW      0               [11:0], same bits as STATUS
0x014            STATE                         RO      0               [0] IDLE, [1] FIRING, [2] TIMEBASE_RUNNING,
                                                                       [3] COMMIT_PENDING, [31:16] FRAME
0x018            TRIGGER_OVERRUN_COUNT         WC      0               [31:0], saturating
0x01C            TRIGGER_DISABLED_COUNT        WC      0               [31:0], saturating
0x020            DESCRIPTOR_ERROR_COUNT        WC      0               [31:0], saturating
0x024            WINDOW_ERROR_COUNT            WC      0               [31:0], saturating
0x028            OVERFLOW_COUNT                WC      0               [31:0], saturating
0x02C            LAST_FIRING                   RO      0               [9:0] index of the last accepted firing
0x030            WRITE_ERROR_ADDR              RO      0               [31:0] AXI address of the captured write error
0x034            WRITE_ERROR_FIRING            RO      0               [9:0] firing index of the captured write error
0x038            READ_ERROR_ADDR               RO      0               [31:0] AXI address of the captured read error
0x03C            READ_ERROR_FIRING             RO      0               [9:0] firing index of the captured read error
0x040            OUTPUT_BASE                   RW, S   0               [31:4] line block base, [3:0] read as 0
0x044            OUTPUT_STRIDE                 RW, S   0               [31:4] line block stride, [3:0] read as 0
0x048            OUTPUT_MODE                   RW, S   0               [0] RF_MODE, [5:4] DECIMATION (log2),
                                                                       [11:8] GAIN_SHIFT
0x04C            NCO_STEP                      RW, S   0               [31:0] phase increment per depth index
0x050            ELEMENT_PITCH                 RW, S   0               [29:0] unsigned Q4.26 samples
0x054            APERTURE_SLOPE                RW, S   0               [15:0] 1 / (2 F#), unsigned Q0.16
0x058            APERTURE_MIN                  RW, S   0               [15:0] unsigned Q12.4 samples
0x05C            DC_CONTROL                    RW      0               [3:0] DC removal shift, 0 is off
0x060 + 4w       DEAD_MASK0..3                 RW, S   0               bit i is channel 32w + i, 32w < C
0x080 + 4k       FILTER_COEF0..7               RW, S   0               [15:0] signed Q1.15
0x0C0 + 4w       ALIGN_ERROR0..3               W1C     0               bit i is channel 32w + i, 32w < C
0x0E0            TEST_PATTERN                  RW      0               [2:0] MODE, [27:16] VALUE (signed)
0x0E4            TEST_PATTERN_INTERVAL         RW      0               [15:0] impulse interval N, 0 is 65,536
0x0E8            DOPPLER_BASE                  RW, S   0               [31:12] filtered block base, [11:0] read as 0
0x0EC            DOPPLER_TAPS                  RW, S   0               [2:0] T, the wall filter taps
0x0F0 + 4j       DOPPLER_COEF0..3              RW, S   0               [15:0] h_j, signed Q3.13
0x100 + 4k       WINDOW0..63                   RW, S   0               [15:0] window weight, unsigned Q1.15
0x200 + 4c       SATURATION_COUNT0..127        WC      0               [15:0] saturation count of channel c, c < C
0x8000 + 32i     descriptor i, words 0 to 7    RW      not reset       word w at 0x8000 + 32i + 4w, i < D
===============  ============================  ======  ==============  ===================================================

S marks a shadowed setting. The descriptor word layout is given in the
Interface specification, Firing descriptor.

CTRL.SHADOW_COMMIT is therefore not a plain RW bit, and a write of CTRL = 0x1
while a commit is pending keeps the commit pending (section Shadow set).

STATE.FIRING is set while a firing is in progress. For a beamforming firing
that is from its acceptance to the end of the period of its last step, and for
a capture firing from its acceptance until the capture reader has read its
last block or stopped with OVERFLOW, including a drain after a stall. A
trigger while it is set counts as TRIGGER_OVERRUN. The Sequencer
specification gives the exact cycles (sections Trigger pipeline and Capture
firing).

DC_CONTROL, TEST_PATTERN and TEST_PATTERN_INTERVAL are live settings that the
ingress takes once per sample period. The Ingress specification gives the
period from which a write applies and the meaning of the pattern fields.

Every other address, a DEAD_MASK or ALIGN_ERROR word with 32w >= C, a
SATURATION_COUNT with c >= C, and a descriptor with i >= D answer PSLVERR with
PRDATA = 0 and have no effect. In the large build (C = 128, D = 1024) the
whole descriptor space 0x8000 to 0xFFFF is mapped. In the proof build (C = 4,
D = 4) only DEAD_MASK0, ALIGN_ERROR0, SATURATION_COUNT0..3 and descriptors 0
to 3 exist, and DEAD_MASK0 and ALIGN_ERROR0 hold bits 3:0 only.

Status bits
~~~~~~~~~~~

=====  ===================  =========================================================================
Bit    Name                 Set by
=====  ===================  =========================================================================
0      TRIGGER_OVERRUN      A trigger ignored because a firing is in progress or a trigger came earlier in its period
1      TRIGGER_DISABLED     A trigger ignored because ENABLE was clear or the timebase was not running
2      DESCRIPTOR_ERROR     A firing skipped because its descriptor failed the checks
3      CONTEXT_FULL         A firing skipped because no line context was free
4      WINDOW_ERROR         A pair with nonzero weight read outside the ring window
5      ALIGN_ERROR          An alignment error on any channel
6      OVERFLOW             Output FIFO overflow
7      WRITE_ERROR          AXI write error response
8      READ_ERROR           AXI read error response
9      ANGLE_SEQUENCE       An accumulating line that did not continue its frame
10     LINE_DONE            A line header received its B response
11     ENSEMBLE_SEQUENCE    A filtered Doppler line with ENSEMBLE_SEQUENCE in its header (Interface specification, section History terms)
=====  ===================  =========================================================================

A status bit is set in the cycle after its event pulse. ``irq_o`` is a
registered level that follows ``|(STATUS & IRQ_ENABLE)`` one cycle later.

STATUS.ALIGN_ERROR is a status bit of its own. It is set together with the
per-channel ALIGN_ERROR bits and cleared independently of them.

Counters
~~~~~~~~

Each counter adds one in every cycle in which its event input is set and stops
at 0xFFFF_FFFF. TRIGGER_OVERRUN_COUNT, TRIGGER_DISABLED_COUNT and
DESCRIPTOR_ERROR_COUNT count triggers, and OVERFLOW_COUNT counts the overflow
events of the output writer. WINDOW_ERROR_COUNT counts the cycles in which any
lane reports a window error. A write clears the counter, and a clear in the
same cycle as an event wins.

SATURATION_COUNT is kept in the ingress. An access to it raises
``sat_req_o`` with the channel, and ``sat_req_clear_o`` set for a write, and
holds them until ``sat_ack_i``. A read returns ``sat_count_i`` of that cycle,
and a write with at least one strobe clears the counter and reads as zero. A
write with no strobes answers at once and changes nothing. The ingress
acknowledges at most 17 cycles after ``sat_req_o`` rises (Ingress
specification), and the register file answers in the cycle after the
acknowledge. So the access takes at most 18 cycles of ``clk`` longer than
one to another register, and its APB wait grows by the same 18 ``clk``
cycles.

Error capture
~~~~~~~~~~~~~

WRITE_ERROR_ADDR and WRITE_ERROR_FIRING take the address and firing index of a
write error when STATUS.WRITE_ERROR is clear, or is being cleared in the same
cycle. Later errors leave them unchanged until software clears the status bit.
READ_ERROR_ADDR and READ_ERROR_FIRING work the same way with READ_ERROR.

Shadow set
~~~~~~~~~~

Writes go to the live set, and reads return it. The sequencer pulses
``accept_i`` for one cycle when it accepts a trigger, with ``accept_hold_i``
set when the firing's descriptor has ``hold_commit``. If SHADOW_COMMIT is
pending in that cycle and ``accept_hold_i`` is clear, the whole live set is
copied into the shadow set at the end of the cycle and SHADOW_COMMIT clears.
Otherwise the shadow set keeps its contents, and a pending SHADOW_COMMIT stays
pending for a later acceptance. This holds for every kind of firing. The
sequencer reads the shadow set in the next cycle.

A live register written in the acceptance cycle reaches the shadow set at the
next commit, not this one. A SHADOW_COMMIT written in the acceptance cycle
stays pending for the next acceptance. So software should write the whole set
and then SHADOW_COMMIT as its last write.

For example, to change the window between frames, software writes WINDOW0 to
WINDOW63, then writes CTRL = 0x3. Firings keep the old window until the first
acceptance after the CTRL write, and every firing from that one on uses the
new window. CTRL[1] and STATE[3] read 1 until then.

To keep one set over the members of a Doppler ensemble or the angles of a
compounded frame, software sets ``hold_commit`` in the descriptor of every
firing of the frame but the first. A commit written at any time then lands
at the first firing of a frame. For example, with CTRL = 0x3 written while
member 3 of an eight-member ensemble fires, members 4 to 7 hold the commit
and keep the old set, member 0 of the next ensemble applies it, and CTRL[1]
reads 1 until that acceptance.

The sequencer checks a Doppler member against the set that its acceptance
will hand it (Sequencer specification, Doppler members). For that check
``commit_state_o`` gives the pending flag and, for each of the live and the
shadow set, whether it suits a Doppler member (RF_MODE clear, DECIMATION 2 or
3, DOPPLER_TAPS 2 to 4). The flags are decoded from the registers in the same
cycle. The sequencer raises ``doppler_check_i`` in the cycle of the check, one
cycle before ``accept_i``, and the register file takes no access in that
cycle. So no live write and no SHADOW_COMMIT lands between the check and the
copy, and the set that was checked is the set that is copied. An access that
arrives in that cycle is taken one cycle later, and its APB wait grows by one
``clk`` cycle.

Descriptor words
~~~~~~~~~~~~~~~~

A descriptor access goes to the sequencer as ``desc_req_o`` with
``word = address[14:2]`` (descriptor index times eight plus the word). Valid
and the other fields stay constant until the cycle in which
``desc_rsp_i.ready`` is 1. A write with all four strobes is one table write. A
write with some strobes is a table read followed by a write of the merged word,
and a write with no strobes is not forwarded.

=========================  ===  =======================  =======================================
Port                       Dir  Type                     Description
=========================  ===  =======================  =======================================
``clk``                    in   1                        Core clock
``rst_n``                  in   1                        Core reset
``reg_req_i``              in   ``ubf_reg_req_t``        Access from the bridge
``reg_rsp_o``              out  ``ubf_reg_rsp_t``        Answer to the bridge
``desc_req_o``             out  ``ubf_desc_req_t``       Descriptor word access to the sequencer
``desc_rsp_i``             in   ``ubf_desc_rsp_t``       Answer of the sequencer
``enable_o``               out  1                        CTRL.ENABLE
``dc_shift_o``             out  4                        DC_CONTROL shift, live
``test_pattern_o``         out  ``ubf_test_pattern_t``   TEST_PATTERN and TEST_PATTERN_INTERVAL, live
``lane_settings_o``        out  ``ubf_lane_settings_t``  Shadow lane settings
``line_settings_o``        out  ``ubf_line_settings_t``  Shadow line settings
``accept_i``               in   1                        Trigger accepted, one-cycle pulse
``accept_hold_i``          in   1                        The accepted firing holds the commit, with ``accept_i``
``doppler_check_i``        in   1                        The sequencer checks a Doppler member, no access taken
``commit_state_o``         out  ``ubf_commit_state_t``   SHADOW_COMMIT pending, live and shadow set suit Doppler
``events_i``               in   ``ubf_events_t``         Event pulses of every unit
``write_error_capture_i``  in   ``ubf_error_capture_t``  Address and firing of a write error
``read_error_capture_i``   in   ``ubf_error_capture_t``  Address and firing of a read error
``align_error_i``          in   C                        Per-channel alignment error pulses
``sat_req_o``              out  1                        Saturation count request, held until answered
``sat_req_channel_o``      out  log2(C)                  Channel of the request
``sat_req_clear_o``        out  1                        1 clears the count, 0 reads it
``sat_ack_i``              in   1                        Answer of the ingress, one cycle
``sat_count_i``            in   16                       Count, valid with ``sat_ack_i``
``idle_i``                 in   1                        STATE.IDLE, low during the record sweep after ``rst_n``
``busy_i``                 in   1                        STATE.FIRING
``timebase_running_i``     in   1                        STATE.TIMEBASE_RUNNING
``frame_i``                in   16                       STATE.FRAME
``last_firing_i``          in   10                       LAST_FIRING
``irq_o``                  out  1                        Interrupt, registered level
=========================  ===  =======================  =======================================

Window stream
-------------

The register block (``ubf_register_block``) holds the APB bridge, the
register file and ``ubf_window_stream``, which sends the shadow window table
and dead mask to the lanes one word per cycle (Lane specification). The
sequencer names the word and the lane bank of each cycle in
``window_read_i``, and one cycle later ``window_load_o`` carries that word
of the shadow set, with window entries 4w to 4w + 3 rounded to lane weights
and dead-mask bits 8w to 8w + 7. The stream needs no copy of its own,
because the shadow set changes only on an acceptance and the sequencer
accepts no trigger while it names words. The block's other ports are those
of the bridge and the register file, except that ``lane_settings_o`` leaves
out the window table (``ubf_lane_shadow_t``).

====================  ===  =====================  ====================================
Port                  Dir  Type                   Description
====================  ===  =====================  ====================================
``window_read_i``     in   ``ubf_window_read_t``  Word and bank to send, from the sequencer
``window_load_o``     out  ``ubf_window_load_t``  Word of the stream, to the lanes
``lane_settings_o``   out  ``ubf_lane_shadow_t``  Shadow lane settings without the window table
====================  ===  =====================  ====================================

Verification
------------

Two unit tests check this document. Both are self-checking, build with
Verilator 5.052 and pass:

.. code-block:: text

   make unit UNIT=apb_bridge BUILD=build/control
   make unit UNIT=regs BUILD=build/control

``tb_apb_bridge`` runs the bridge against a register model with random answer
latency, at eight fixed and six random pclk to clk ratios between 1:20 and
20:1. Each ratio gets random reads and writes with random strobes (a tenth of
them to addresses that answer PSLVERR), twelve ``presetn`` resets and twelve
``rst_n`` resets, each alone and asserted at a random point of a write. At each
fixed ratio it then cuts 32 reads and writes with ``rst_n``, as many with the
request phase going to 0 as to 1. Half of them are cut at set times after the
core answered, across the acknowledge crossing, and half at a random point
while the core takes 1 to 21 cycles to answer. Last, at each of five fixed
ratios, it lets ``presetn`` fall in 100 reads and writes, 20 at the start edge
and 20 at each of the four edges after it, each following an access of the other
direction that differs in every field. The flops that the edge loads outside the
``presetn`` domain (the held access and the request phase) are then forced to
their old or new value at random, as a fall inside their setup and hold window
can leave them. At each of the five ratios it also lets ``rst_n`` fall 1 ps
after the start edge of 60 accesses. Every ``pclk`` flop whose next value at
that edge differs with the request phase cleared (as the reset clears it) is
forced to either value at random, and the access must end with PSLVERR. It
checks every read against a reference memory, that a write
cut off by a reset is found whole or not at all, that the core sees the APB
accesses in order with none duplicated, that an access cut by ``rst_n`` before
the core answered ends with PSLVERR and one answered before it ends with PSLVERR
or that answer, PSLVERR during and right after a core reset, and an access in
the first cycle after each reset ends. Of an access cut by ``presetn`` at an
edge, the core must perform exactly the whole access if the request phase
flipped and nothing otherwise, and the handshake must be back in step for the
next access. About 4,700 accesses are checked.

``tb_regs`` runs the large and the proof build side by side. It checks ID and
CONFIG, every RW register with random data and strobes, the read-only
registers, STATE, ENABLE, SHADOW_COMMIT (no copy without a commit, the copy at
the acceptance, a commit written in the acceptance cycle), the Doppler
settings (DOPPLER_BASE with its low bits dropped, DOPPLER_TAPS and the four
coefficients, read back and copied at a commit), HOLD_COMMIT (three holding
acceptances that keep the shadow set and the commit, a hold without an
acceptance, the acceptance that then applies the commit, a commit written in
a holding acceptance), the two legality flags of ``commit_state_o`` for every
RF_MODE, DECIMATION and DOPPLER_TAPS value in the live set and after a copy
in the shadow set, the access held for exactly as many cycles as
``doppler_check_i`` is high with the live set unchanged meanwhile, STATUS set
and clear including an event in the cycle of its clear, ENSEMBLE_SEQUENCE
with its interrupt and byte-strobed clear, the interrupt, the
per-channel alignment bits, the counters and their clear, the error capture,
SATURATION_COUNT reads and clears against a count model of the ingress, the
TEST_PATTERN and TEST_PATTERN_INTERVAL fields on ``test_pattern_o`` after whole
and byte writes, full and partial descriptor writes, the descriptor request's
word and data held through an ``rst_n`` that cuts a write or a read while its
valid and write bits clear,
and PSLVERR on every word address below 0x8000 and on samples of the
descriptor space at the edge of each build, against a map written
independently in the testbench.

The count model acknowledges 1 to 17 cycles after ``sat_req_o`` rises, as the
ingress does, with the delay drawn at random for about 400 accesses (every
value is drawn in each build) and forced to each end for a read and a clear.
The testbench checks that the request holds until its acknowledge and that
the answer comes in the cycle after the acknowledge with the count, or zero
for a clear. At the two ends it also checks that the access makes one request
and takes exactly 16 cycles longer at a delay of 17 than at 1, and at most 18
longer than a CTRL read. A write with no strobes must answer like CTRL and
make no request.

Not covered: counter saturation at 0xFFFF_FFFF (too many cycles to reach in
simulation), and the bridge with real metastability, which the RTL simulation
does not model.
