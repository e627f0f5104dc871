Synthesis
=========

The block is synthesized with the stock OpenROAD flow scripts for ASAP7 and
timed with OpenSTA at the slow corner (WC) before placement. Three targets do
the work:

==================================  ==============================================================
Target                              Result
==================================  ==============================================================
``make synth SYNTH_BUILD=large``    Netlist of the whole design, standard cells without macros
``make timing SYNTH_BUILD=large``   Worst setup slack and worst paths of that netlist
``make synth-unit UNIT=<module>``   One unit of the large build on its own, with its worst slack
``make ports-unit UNIT=<module>``   How each output of that unit is driven and each port's delay
==================================  ==============================================================

``SYNTH_BUILD=small`` does the same for the small build. Results go to
``$(BUILD)/synth_large``, ``$(BUILD)/synth_small`` and ``$(BUILD)/synth_units``.
The whole design and the units use one recipe (``syn/recipe.mk``), so a unit
costs the same in both. Every figure here is before placement, without wire
delay, wire load or clock tree.

Recipe
------

The block's cost is area, so the recipe takes the mapping that gives the
fewest cells and picks the carry structure of the adders by timing. Each
setting was measured on ``ubf_iq_demod``, which has every kind of datapath
the block uses (a register file, a multiplier, a carry-save dot product, wide
adders and tables).

=====================================  =====================================================================
Setting                                Reason
=====================================  =====================================================================
``SYNTH_HDL_FRONTEND = slang``         The RTL uses packages, packed structs and parameters of struct type,
                                       which only the slang front end reads.
``SYNTH_HIERARCHICAL = 1``             Every module above the platform's ``SYNTH_MINIMUM_KEEP_SIZE`` (1,000
                                       NAND2 equivalents) stays a module. The report then gives each unit's
                                       cells, and the lane can be mapped once for all 64 instances.
``SYNTH_ARGS = -noabc``                The flow maps onto the library with its own ABC run after the
                                       flip-flops are mapped, so the generic ABC pass of ``synth`` would
                                       only cost time.
``SYNTH_OPERATIONS_ARGS = -noabc``     Setting this variable drops the flow's default
                                       ``-extra-map lcu_kogge_stone.v``, so every carry chain gets the
                                       Yosys default Brent-Kung structure. The flag itself repeats
                                       ``SYNTH_ARGS`` and changes nothing else.
``ADDER_MAP_FILE``                     The platform's ``cells_adders_R.v``. Full and half adders found in
                                       the carry-save trees map onto ``FAx1`` and ``HAxp5`` cells instead of
                                       three to five gates each.
``ABC_AREA`` left at 0                 The flow's area script maps with the older ABC mapper, and on
                                       ``ubf_iq_demod`` it gave 30 % more cells and 19 % more area than the
                                       default script.
``UBF_ASAP7_MACROS``                   The RAM wrappers map arrays over 4,096 bits onto the platform's
                                       macros, which ``UBF_MACROS`` lists, one per line.
``UBF_SHARED_MODULES = ubf_lane``      Whole design only. The lanes are synthesized once (see below).
``SYNTH_KEEP_MODULES = ubf_lane``      Whole design only. The lane stays a module even if it shrinks below
                                       the keep size.
``CORNER = WC``                        Synthesis and timing use the slow corner libraries.
=====================================  =====================================================================

The flow cannot choose a carry structure per adder before placement. Its
operator swap (``SWAP_ARITH_OPERATORS``) runs at floorplan in OpenROAD's
hierarchical mode. We therefore give every adder Brent-Kung carries, which
take about half the prefix cells of Kogge-Stone, and split in the RTL any add
that then misses timing.

The measurements behind these choices, all with ``make synth-unit
UNIT=ubf_iq_demod``:

===============================================  ==========  ===========================  ===========
RTL and recipe                                   Cells       Standard-cell area (um^2)    Slack (ps)
===============================================  ==========  ===========================  ===========
History in flip-flops, Kogge-Stone (before)      59,047      8,631                        427
Same, area script, Brent-Kung                    76,946      10,308                       704
History in register file, Kogge-Stone            37,591      4,997                        398
Same, Brent-Kung                                 37,185      4,941                        371
Same, Brent-Kung, adder cells                    32,313      3,911                        274
Dot product, Brent-Kung, adder cells             29,925      3,355                        145
Dot product in trees of two pairs (final)        30,126      3,419                        209
===============================================  ==========  ===========================  ===========

Booth encoding (``-booth``) gave 1 % more cells with the area script, and with
the default script its ABC run had not finished after 15 minutes, against
about 4 minutes without it, so it is not used.

Whole design
------------

The slang front end makes one module per instance, even when the parameters
are equal, so a plain run maps 64 identical lanes one by one, and such a run
did not finish. The flow's canonicalize hook runs
``syn/share_modules.tcl``, which renames the 64 lane modules, checks that
every copy has as many cells and wires as the first, points every lane
instance at the first copy and drops the others together with their
submodules. The lane is then synthesized once and instantiated 64 times in
the netlist.

The design total in ``synth_stat.txt`` counts every module once per instance,
so the lane's cells are counted 64 times, and ``scripts/synth_cells.py``
prints that total without the RAM macros. Both builds were run with ``make
synth SYNTH_BUILD=<build>`` and ``make timing SYNTH_BUILD=<build>``:

=======  ===============  ======  ================  ==========  ==============================
Build    Standard cells   Macros  Worst slack (ps)  TNS (ps)    Synthesis time
=======  ===============  ======  ================  ==========  ==============================
Large    821,453          427     +126.7            0           about 12 min, two threads, loaded
Small    349,498          166     +189.7            0           about 11 min, two threads, loaded
=======  ===============  ======  ================  ==========  ==============================

Both rows are of main as it stands, with the Doppler ensemble, the trigger
flag that a trigger before the timebase no longer sets (Sequencer
specification, section Trigger pipeline), the APB bridge's registered start
and its mirror of the request phase (Register specification, section Resets)
and the descriptor table's write strobe (Sequencer specification, section
Descriptor table). Both builds were run again after the compounding reader and
the output writer split a small read buffer between a member's history groups
and its write bursts (Output path specification, section Compounding engine),
which is constant false in builds with a 256-beat buffer, and gave the same
figures. The large build is 78,547 cells below its target of
900,000. Its worst path is the ingress's test-pattern divider from the
timebase into ``u_pattern/remainder_q`` (+126.7 ps), and the small build's
is the lane's pair state read into ``pair_next_q`` (+189.7 ps). The bridge's
held answer into ``prdata_q`` has +566.9 ps (large) and +564.7 ps (small)
against the crossing's maximum delay of 833.5 ps.

The run before the mends of the table and the bridge's phase mirror gave
822,152 cells (+126.7 ps, on the lane's pair state) and 347,670 (+140.6 ps).
The unit runs of ``make synth-unit`` give the register block 21,424 and then
21,313 cells and the sequencer 15,330 and then 15,333 (section Units), so the
differences of the whole builds are mostly the mapping's run-to-run spread.
The run with the Doppler ensemble before the mends
gave 825,941 cells (+77.4 ps) in the large build and 348,407 (+159.7 ps) in
the small one. In that run the compounding engine had 21,065 cells in its five
modules and the glue of its RAM wrappers, the wall filter 2,626, the sequencer
11,357 (9,816 before the Doppler ensemble) and the register file 18,467. The
filtered-burst buffer is three ``fakeregfile_32x46`` side by side (the three
macros that the build gained), so its two bursts cost no flip-flops. Against
the run before the Doppler ensemble (812,442, below) that run was 13,499 cells
larger, against the feature's budget of about 7,000, and 768 of those are the
lane's run-to-run spread (9,777 cells against 9,765, in each of the 64 lanes).

The runs before the Doppler ensemble gave these figures:

=======  ===============  ======  ================  ==========  ==============================
Build    Standard cells   Macros  Worst slack (ps)  TNS (ps)    Synthesis time
=======  ===============  ======  ================  ==========  ==============================
Large    812,442          424     +125.7            0           about 29 min, two threads, loaded
Small    336,160          163     +122.0            0           about 6 min, two threads, loaded
=======  ===============  ======  ================  ==========  ==============================

Both rows are of the RTL with raw channel capture, the registered capture
grant, the narrower sequencer boundary and the trimmed delay engine,
apodization and interpolator. In the large build the lane has 9,765 cells,
against 10,913 in the run before these changes, so the 64 lanes take 73,472
cells fewer. The sequencer has 9,816 cells and its descriptor table 2,013,
and the window stream, now in the register block, 2,056. The large build is
81,369 cells below the run before these changes (893,811) and 87,558 below
its target of 900,000. The capture path's 11,063 cells of that earlier run,
1,063 over its budget, are therefore paid for. The worst path of both builds
is now the lane's pair state read from its register file into
``pair_next_q`` (+125.7 ps large, +122.0 ps small). The small build's lane
has 11,195 cells.

The runs before these changes, on the RTL with raw channel capture alone,
gave 893,811 cells (+109 ps, on the ingress's test-pattern divider) and
362,732 cells (+71 ps, in the lane's delay search). On the RTL before raw
channel capture the same runs gave 886,606 and 357,872 cells with +129 ps and +147 ps,
and a run of the large build on the capture's base (that RTL with the
capture's configuration fields and types, which change no logic), taken on
the same machine shortly before the capture run, gave 882,748 cells. Against
that run the capture path cost 11,063 cells in the large build.

The paragraph below describes the run before raw channel capture.

Both builds were run on the RTL before raw channel capture, with the AXI master's W
channel, the STATE.IDLE flags and the compounding engine's padding fix. In
the large build the lane has 10,920 standard cells, so the 64 lanes make
698,880 of the total and the rest of the block 187,726. In the run before
these three fixes (886,245 cells, +112 ps) the largest parts of the rest were
the IQ demodulator with its filter (27,252), the ingress (23,310), the
sequencer (20,681), the register file (18,299), the delay initialization
(14,109 with its two multipliers at 6,838 more), the compounding engine
(12,240 in its three modules), the AXI master (11,055), the output writer
(10,334) and the beam geometry (8,823 with 5,314 in its two multipliers).
The lane register groups take 1,298 cells each, 10,384 for all eight. They
grew by 556 cells each, because they now hold the frame samples from one
frame to the next (the ingress drives them for one cycle only) and carry the
delayed broadcast copies of the centred delay search.

The large build is within its 900,000 cells, with 13,394 to spare. The three
fixes and the mapping's run-to-run spread together added 361 cells to the
run before them, and the lane alone moved by 7 cells with no change to its
RTL.

Lane distribution
~~~~~~~~~~~~~~~~~

A bus that reaches all 64 lanes drives several hundred pins. In the first
whole-design run one slot-tag bit of ``ubf_beam_geometry`` drove 577 pins
through an inverter and 384 more through a buffer, which took 3.1 ns before
any lane logic and gave -2,722 ps. ``ubf_lane_fanout`` therefore registers
everything that enters the lanes (frames, delay loads, delay and apodization
broadcasts, slot tag, the context fields the lanes read and the window
stream) once per group of eight lanes. A source then drives eight flip-flops
and each copy drives the lanes of its own group. The small build has two
groups and the proof build one.

Every lane input goes through the same single register, so the relationships
inside the lane stay as they were and the lane outputs and their slot tags
simply arrive one cycle later. The channel sum follows the tag of lane 0, so
nothing downstream changes. The samples of a lane's own channels are
registered once, in the lane's group. That register is loaded only with
``frame_valid`` and holds the frame for the whole period, because the sample
buffer writes its channels from it over the following cycles.

Each group is a module of its own (``ubf_lane_fanout_group``) that carries
the ``keep_hierarchy`` attribute. Without it the eight copies are identical
and Yosys merges them back into one flip-flop with the full fanout. Only the
fields that the lanes read leave the group, because a constant on an output
port of a kept module costs one buffer per bit (about 1,400 buffers per
group when the whole context left it).

Timing
~~~~~~

``make timing`` reads the netlist with the WC libraries of the flow and the
macro libraries and applies ``syn/constraint.sdc``, with ``clk`` and ``pclk``
both at 1,667 ps and the APB bridge's crossing exceptions of the Layout
document (section Constraints). Before placement the
reset trees are not buffered, so the reset ports are false paths and the
recovery and removal checks are off, and only data pins are timed. Clocks are
ideal.

``make timing`` also prints the worst path into every unit, taken over the
register data pins inside it (lane 0 stands for all lanes), here for the
large build with raw channel capture:

======================  ==========  ==========================================================================
Unit                    Slack (ps)  Worst path
======================  ==========  ==========================================================================
``ubf_ingress``         109         ``u_timebase.time_o`` to ``u_pattern/remainder_q``
``ubf_lane``            132         ``u_delay_engine.search_term_q`` to ``u_delay_engine.search_term_q``
``ubf_delay_init``      176         ``state_q`` to ``pair_q``
``ubf_iq_demod``        209         ``coef_q`` to ``u_filter/part_q``
``ubf_beam_geometry``   248         ``setup_q`` to ``term_beam_q``
``ubf_compound``        414         ``u_reader/room_limit_q`` to ``u_reader/reserved_q``
``ubf_capture``         446         ``ctx_q`` to ``end_q``
``ubf_output_writer``   459         ``u_line_queue.read_pointer_q`` to ``sums_cover_q``
``ubf_sequencer``       487         ``u_timebase.time_o`` to ``countdown_q``
``ubf_axi_master``      503         ``axi_resp_i`` to ``u_read_outstanding_queue.count_q``
``ubf_register_block``  624         ``u_apb_bridge.reg_req_o`` to ``u_regs/line_live_q``
``ubf_channel_sum``     656         ``partial_tag_q`` to ``acc_q``
``ubf_timebase``        1,056       ``u_timebase.time_o`` to ``u_timebase.time_o``
``ubf_lane_fanout``     1,225       ``u_ingress/frame_valid_o`` to ``g_group[0].u_group/frame_sample_o``
======================  ==========  ==========================================================================

Every unit of the large build meets 1,667 ps before placement. The path
that failed by 15 ps in an earlier run, from the timebase to the test
pattern's impulse flag, went through the last step of the pattern's
bit-serial divider and a compare of its result with zero. The flag is now set
from two equality compares on the divider's last partial remainder, and the
ingress's worst path (+129 ps) ends in the divider itself. The compounding
engine's path from ``issuer_first_q`` to ``reserved_q``, which had 4 to 51 ps
in earlier runs and failed by 12 ps in one small-build run, is gone with the
registered burst beats, and the unit's worst path now has 431 ps. The APB
bridge sits inside ``ubf_register_block`` and is timed with it.

The small build's worst paths are the IQ demodulator (+147 ps, the filter
product), the lane (+201 ps, from the read slot to the sample buffer's window
check) and the delay initialization (+244 ps). Its two failing paths of an
earlier run (the sample buffer's write mask, -70 ps, and a path in the delay
initialization, -23 ps) pass. One earlier run of the small build failed by
12 ps on the compounding engine's ``issuer_first_q`` to ``reserved_q``, the
path that had 4 to 51 ps in the other runs, so the read issuer's burst beats
are now registered (Output path specification, section Verification) and
that unit's worst path in the small build has +333 ps.

Units
-----

We also synthesize every unit of the large build on its own, with the unit as
the top module and ``Cfg = UBF_LARGE``::

    make synth-unit UNIT=ubf_lane

The target runs the synthesis step with ``syn/unit_config.mk``, prints the
standard cells of ``synth_stat.txt`` without the macros and the worst setup
slack that OpenSTA finds with ``syn/unit_constraint.sdc``:

==========================  ==========================================
Constraint                  Value
==========================  ==========================================
``clk``                     1,667 ps (600 MHz)
``pclk``                    1,667 ps, asynchronous to ``clk``
Input and output delay      20 % of the period (max), 5 % (min)
``rst_n``, ``presetn``      not timed
==========================  ==========================================

Every input port is treated as a path from a register of the neighbouring
unit, which has 80 % of the period left inside this unit. Hold and the BC
corner are not checked here (the Layout document covers them for the units
that have been laid out).

The table gives the units that changed in the last round of area work, each
measured before and after with the recipe above. The share is the unit's line
of the area budget. Figures of the same unit can differ by a few percent from
run to run, because ABC's mapping depends on the machine load through its
time limits, so every before and after pair was taken in one sitting.

.. list-table::
   :header-rows: 1
   :widths: 22 10 10 10 8 40

   * - Unit
     - Before
     - After
     - Share
     - Slack (ps)
     - Change
   * - ``ubf_delay_engine``
     - 6,148
     - 5,333
     - 6,000
     - 128
     - Carry-save layers of the moves only above the integer grid, the
       step's stored h selected after its add, radix-4 digits in the move
       term of P, and P added to its move term in the load cycle (731
       flip-flops, 199 ps of slack before)
   * - ``ubf_apodization``
     - 2,394
     - 1,858
     - 1,800
     - 373
     - Sign-and-magnitude index, x_e g once per period per lane, centre g
       broadcast per slot
   * - ``ubf_interpolator``
     - 1,861
     - 1,821
     - 1,800
     - 311
     - Shared carry-save function, only the carry of the low bits kept
   * - ``ubf_interpolator``
     - 1,821
     - 1,515
     - 1,800
     - 353
     - Rows reduced digit by digit, digit positions of one sign complemented
       by constants, carry-save rows held in complement for the ripple add
   * - ``ubf_apodization``
     - 1,858
     - 1,784
     - 1,800
     - 373
     - Product registers and weight rows held in complement for the ripple
       adds, low carry of the weight sum by ripple, weight rows of 18 bits
   * - ``ubf_sample_buffer``
     - 1,681
     - 881
     - 1,300 with the lane logic (214)
     - 334
     - Ring written from the held frame input, write mask from a one-hot
       register, taps selected by a rotator
   * - ``ubf_ingress``
     - 54,251
     - 24,851
     - 25,000
     - 266
     - Saturation counts in a register file behind a request port, one ring
       for the means and the corrected frame, correction adders shared by two
       channel groups
   * - ``ubf_delay_init``
     - 20,976
     - 20,935
     - 45,000 with the beam geometry
     - 89
     - Loads the pair term P, registered index of the channel walk
   * - ``ubf_beam_geometry``
     - 11,784
     - 14,190
     - see above
     - 292
     - Delayed broadcast copies of the transmit fraction and tap base, the
       centre times gain product, and the setup result index in a register
       of its own (12,773 cells and -97 ps without the register and the
       delayed copies)
   * - ``ubf_compound``
     - 11,761
     - 12,282
     - 37,000 with the writer and AXI master
     - 436
     - Run number in the record in place of the frame, the record's scrub,
       the ``frame_gap`` run rule (12,346 with the run number alone, 12,210
       with ``frame_gap``), and the burst beats of the read issuer registered
   * - ``ubf_compound``
     - 12,282
     - 12,656
     - 37,000 with the writer and AXI master
     - 383
     - Split into ``ubf_compound_record`` and ``ubf_compound_reader`` with the
       same logic (436 ps of slack before the split)
   * - ``ubf_compound``
     - 12,656
     - 12,721
     - 37,000 with the writer and AXI master
     - 396
     - Zeros past a line's length in its last compounded beat (383 ps of
       slack before). In the large build every line ends on a whole beat, so
       the new logic is constant and the engine keeps its 1,050 flip-flops.
       The record and the reader, whose RTL did not change, moved by about
       170 cells each, so the difference is the mapping.
   * - ``ubf_sequencer``
     - 24,393
     - 24,833
     - none of its own
     - 690
     - Count of frame advances between accepted firings and ``frame_gap``
   * - ``ubf_sequencer``
     - 24,841
     - 24,972
     - none of its own
     - 690
     - Capture firings: their own descriptor checks, the start pulse to the
       capture reader, the hold until the reader's busy falls, and the
       ``capture`` flag and position in the line contexts
   * - ``ubf_register_block``
     - not a unit
     - 18,468
     - none of its own
     - 650
     - ``ubf_apb_bridge`` and ``ubf_regs`` in one module, as laid out
   * - ``ubf_output_writer``
     - 13,038
     - 13,038
     - see above
     - 261
     - unchanged
   * - ``ubf_axi_master``
     - 11,043
     - 11,036
     - see above
     - 587
     - W beats of a burst go out once its AW is presented, and one flag holds
       W back after a burst that went ahead of its AW handshake (+642 ps
       before). The worst path in both runs is the read error capture's
       address add, which the change does not touch, so the 55 ps are the
       mapping's spread. The new ``w_ahead_q`` has +1,136 ps.
   * - ``ubf_output_writer``
     - 13,111
     - 13,604
     - 10,000 for the capture path
     - 391
     - Capture lines: block grants against FIFO room and line order, the
       capture header, bursts of up to 256 beats. The sent and open counts
       now take a burst from the issue registers, and the pending counts
       have the FIFO's 10 bits (333 ps of slack before)
   * - ``ubf_output_writer``
     - 13,604
     - 13,635
     - see above
     - 352
     - Capture grant from a register, decided on the request of the cycle
       before and claimed from that register (391 ps before). The worst path
       is still ``u_line_queue.read_pointer_q`` to ``sums_cover_q``, which
       the change does not touch
   * - ``ubf_compound``
     - 12,685
     - 12,821
     - see above
     - 424
     - Readies and the partial-sum done flag towards the writer from
       registers, bursts of up to 256 beats, capture lines empty the slot
       record (393 ps of slack before)
   * - ``ubf_axi_master``
     - 11,124
     - 11,124
     - see above
     - 666
     - ``Cfg`` parameter with ``Cfg.write_bursts`` bursts outstanding. The
       large build keeps 16, so the netlist is the same
   * - ``ubf_sequencer``
     - 24,999
     - 13,824
     - none of its own
     - 640
     - Contexts narrowed to the fields their readers use, the window stream
       named word by word instead of sent from a copy of the table. Port
       bits 5,939 to 2,455 (690 ps of slack before)
   * - ``ubf_register_block``
     - 18,468
     - 20,455
     - none of its own
     - 451
     - ``ubf_window_stream``, the window stream from the shadow set, moved in
       from the sequencer. Port bits 1,936 to 976 (650 ps of slack before)
   * - ``ubf_delay_init``
     - 20,935
     - 20,935
     - 45,000 with the beam geometry
     - 89
     - ``init_ctx_i`` narrowed to ``ubf_init_ctx_t``, port bits 1,666 to 407
   * - ``ubf_beam_geometry``
     - 14,190
     - 14,190
     - see above
     - 292
     - ``lane_ctx_i`` replaced by ``geometry_ctx_i`` (``ubf_geometry_ctx_t``)
   * - ``ubf_lane_fanout_group``
     - 1,996
     - 1,996
     - see above
     - 1,142
     - ``lane_ctx_i`` narrowed to the fields that the lanes read, port bits
       3,918 to 2,565
   * - ``ubf_lane``
     - 10,947
     - 10,947
     - see above
     - 141
     - ``lane_ctx_i`` narrowed the same way, port bits 2,187 to 834
   * - ``ubf_sequencer``
     - 15,288
     - 15,383
     - 7,000 for the Doppler ensemble
     - 674
     - Doppler members: ``accumulate`` and ``capture`` rejected, the set the
       firing would take checked in the decision, ``hold_commit``, the
       ``doppler`` and ``commit`` bits of the line contexts. Port bits 2,899
       to 2,904 (679 ps of slack before)
   * - ``ubf_register_block``
     - 20,600
     - 21,426
     - see above
     - 480
     - DOPPLER_BASE, DOPPLER_TAPS and DOPPLER_COEF0..3 live and shadowed,
       STATUS bit 11, the hold of a commit, the commit state towards the
       sequencer and no access during a Doppler check. Port bits 1,064 to
       1,069 (560 ps of slack before)
   * - ``ubf_output_writer``
     - 13,606
     - 13,671
     - see above
     - 413
     - DOPPLER in the raw header (412 ps of slack before)
   * - ``ubf_wall_filter``
     - not a unit
     - 2,525
     - 7,000 for the Doppler feature
     - 389
     - New unit, two Booth multiply-accumulate lanes (section Wall filter)
   * - ``ubf_sequencer``
     - 15,383
     - 15,330
     - see above
     - 682
     - The trigger-in-period flag is cleared while the timebase is not running
       (674 ps of slack before)
   * - ``ubf_register_block``
     - 21,426
     - 21,424
     - see above
     - 480
     - The bridge's registered start, one flip-flop, and ``pclk`` at 1,667 ps
       with the crossing exceptions (the slack is on a ``clk`` path in both
       runs)
   * - ``ubf_sequencer``
     - 15,330
     - 15,333
     - see above
     - 668
     - The descriptor table's write strobe decided a cycle ahead, with a
       synchronous reset, and its third state. The worst path runs from
       ``desc_req_i`` to a descriptor RAM macro (682 ps of slack before)
   * - ``ubf_register_block``
     - 21,424
     - 21,313
     - see above
     - 497
     - The bridge's mirror of the request phase, and the descriptor request's
       word and data without a reset. The worst path starts at the bridge's
       link reset on ``pclk`` (480 ps of slack before)

The control side of the Doppler ensemble was measured with ``make synth-unit``
on the integration branch before it and on the changed RTL in one sitting.
The branch before it already carries the Doppler settings in
``ubf_line_settings_t`` and the ``doppler`` and ``commit`` bits in the line
contexts, which the sequencer then left constant. The 87 new settings bits
of each of the four line contexts are therefore in the before figure, which
is why the sequencer starts at 15,288 cells and 2,899 port bits against the
13,824 and 2,455 of its narrower boundary. The control logic adds 95 cells
to the sequencer, ten of them flip-flops (the ``doppler`` and ``commit`` bits
of the contexts and the registered hold among them), and five port bits
(``accept_hold_o``, ``doppler_check_o`` and the three bits of
``commit_state_i``). The register block gains 826 cells, 176 of them
flip-flops: the 87 live and 87 shadow bits of the Doppler settings and bit 11
of STATUS and IRQ_ENABLE. The rest is their write, read and copy logic and
the two legality decodes. The output writer keeps its flip-flops, and its 65
cells for one header bit are mostly the mapping's spread. The control side
therefore takes 986 cells of the feature's 7,000. Its new ports have ample
slack (``make ports-unit``): ``commit_state_o`` leaves the register block
after 216 ps and ``commit_state_i`` needs 373 ps inside the sequencer, and
``doppler_check_o`` leaves the sequencer after 160 ps and
``doppler_check_i`` needs 488 ps into the live registers. The register
block's worst path is still ``window_read_i`` into the stream's output
register, which the change does not touch, so its 80 ps are the mapping's
spread as well.

The sequencer's boundary change was measured with ``make synth-unit`` on
main's RTL and on the changed RTL in one sitting. The port bits are the
``port bits`` line of the unit's module in ``synth_stat.txt``, which counts
``clk`` and ``rst_n``, and they agree with a count of the input and output
bits of the netlist. The sequencer loses 11,175 cells. Most of them are
flip-flops that held settings for the ports: the lane context of the firing
that steps carried all 1,214 bits of the lane settings, the window table
among them, and the 1,024-bit copy of the table that fed the stream is gone
with the 16-to-1 word multiplexer and the weight rounding. The sequencer's
worst path is now the timebase input into ``countdown_q`` (+640 ps). The
register block gains 1,987 cells, the stream's multiplexer, rounding and
66-bit output register, and its worst path is now ``window_read_i`` into
the stream's output register (+451 ps), which leaves 80 % of the period to
the sequencer's registers ahead of it. The delay initialization and the
beam geometry keep their netlists, because they never read the fields that
their ports lost, and so do the lane and the lane fan-out group. The IQ demodulator (30,173 cells, +209 ps), the output
writer (13,604, +391 ps) and the compounding engine (12,821, +424 ps) were
measured on main in the same sitting. Their ports did not change, so they
were not run again.

The capture path's changes to the three output units were measured with
``make synth-unit`` on the RTL before and after them. The baselines of the
writer and the engine were each run twice, about half an hour apart, and gave
the same cells both times (13,111 and 12,685). To see where the
writer's 493 cells go, copies of an earlier state of its RTL (13,724 cells)
were synthesized with one part taken out each. The capture header took about
200 cells, the 9-bit burst lengths 290, and the grants, the FIFO claim count
and the held end of a capture without a block 170. The parts overlap in the
mapping, so the figures do not add up. The capture beats enter the FIFO
through the packer's beat register, whose hold multiplexer becomes the
capture multiplexer, so the FIFO input needs no 128-bit multiplexer of its
own. The engine's 136 cells are the registered readies and done flag with
their queue counters, the wider burst lengths and the record's capture bit,
with 32 more flip-flops. Its worst path moved to the read buffer's line
queue into ``reserved_q``. The three units now take 37,549 cells, 549 over
the 37,000 of their line in the area budget, and the 629 cells of these
changes are counted against the capture path's 10,000.

The delay engine is 667 cells below its share, and the apodization and the
interpolator are within theirs (sections Inside the lane and Apodization and
interpolator). The delay initialization and the beam geometry together
take 35,125 cells of their 45,000, and the three output units 36,802 of their
37,000 (the writer and AXI master as measured before the record's run
number). About 29 of the sequencer's 440 added cells are the new count (21
flip-flops and 8 half adders). The rest, like the compounding engine's 136
fewer cells between its run-number and ``frame_gap`` runs, is the mapping
moving from run to run. The cells that the split of the compounding engine
adds are not, because a second pair of runs gave the same figures. The flow
keeps the record and the reader as modules of their own and maps the logic on
either side of their ports apart, so the engine gains 374 cells and loses
53 ps of slack with the same 1,768 flip-flops.

The capture firing adds 131 cells to the sequencer, 21 of them flip-flops
(20 with reset and one without). They hold the flag and position in each of
the four line contexts, the capture's own state and the registered copy of
the descriptor's ``capture`` bit. The rest is the choice between the two
sets of descriptor checks, the multiplexer that takes N from the firing's
line context for the start pulse, and the gating of the initialization and
the window stream. The worst path is still the descriptor table's APB input.
The new paths were timed with ``report_checks`` in OpenSTA on the netlist and
constraints of the same ``make synth-unit`` run. They have at least 907 ps of
slack (the descriptor check into ``invalid3_q``, 915 ps before), 1,195 ps
from ``capture_busy_i`` to ``busy_q`` and 1,023 ps to ``capture_start_o``.
The before figure was measured on the RTL of the capture base in the same
sitting, and a run of it half an hour earlier gave the same 24,841 cells.

The beam geometry failed alone by 97 ps from ``setup_count_q`` to ``term_q``
while the index that steers each setup product into the term adders was the
count minus three, so a 5-bit subtract and its decode came ahead of the
84-bit add. The index now has a register of its own, loaded one cycle ahead
from the count, so it still equals the count minus three in every cycle and
no output moves. The unit's worst path (+292 ps) now runs from the
``beam_origin`` input through the centre walk and its saturation into
``centre_q``. Both figures were taken in one sitting, the -97 ps on the RTL
just before the change, and a second run of the present RTL gave the same
cells and slack.

The lane, the IQ demodulator, the channel sum, the timebase and the lane
fan-out (whole and one group) were each run once with the same recipe, and
the delay engine, apodization and interpolator again, which gave the cells
and slack of the table above. None has negative slack:

==========================  ======  ==========  ==========================================================
Unit                        Cells   Slack (ps)  Worst path
==========================  ======  ==========  ==========================================================
``ubf_lane``                10,171  120         ``u_delay_engine/u_state_ram`` macro to ``pair_next_q``
``ubf_delay_engine``        5,333   128         ``u_state_ram`` macro to ``pair_next_q``
``ubf_iq_demod``            30,156  209         ``coef_q`` to ``u_filter/part_q``
``ubf_interpolator``        1,515   353         ``phase_i`` to ``low_carry_n_q``
``ubf_apodization``         1,784   373         ``apod_bcast_i`` to ``diff_high_q``
``ubf_channel_sum``         7,025   619         ``partial_tag_q`` to ``acc_q``
``ubf_timebase``            164     1,092       ``strobe_seen_i`` to ``time_o``
``ubf_lane_fanout_group``   1,996   1,142       ``capture_lane_q`` to ``capture_read_o``
``ubf_lane_fanout``         26,977  1,142       ``g_group[1].u_group/capture_lane_q`` to ``capture_read_o``
``ubf_capture``             2,402   589         ``frame_index_q`` to ``request_q``
==========================  ======  ==========  ==========================================================

The lane and the two fan-out rows were measured with the capture path in
place (see below), the lane and the delay engine again with the trimmed
engine (section Inside the lane), and the capture reader with the registered
grant of section Unit boundaries (2,397 cells and 525 ps from
``capture_grant_i`` to ``end_q`` on the RTL before it, in the same sitting).
The lane row is without the trimmed apodization and interpolator, which are
measured in section Apodization and interpolator. The other rows are those of
the earlier runs.

Raw channel capture
~~~~~~~~~~~~~~~~~~~

The capture reader is a new unit, and the capture read changes the lane and
the lane groups. Each unit was synthesized on the RTL before the change and
after it in one sitting with ``make synth-unit``:

==========================  ======  ======  ==========  ===============================================================
Unit                        Before  After   Slack (ps)  Change
==========================  ======  ======  ==========  ===============================================================
``ubf_capture``             none    2,397   525         Lag and block counters, dead mask in line order, the OR of the
                                                        groups' blocks, one beat and 64 bits held for the packing
``ubf_lane``                10,939  10,947  141         Capture channel and rows muxed into the sample buffer's bank
                                                        addresses, block output (141 ps before)
``ubf_lane_fanout_group``   1,298   1,996   1,142       Read request register, lane decode, select register, AND-OR of
                                                        the eight lanes' blocks and its 96-bit register (1,204 ps before)
``ubf_lane_fanout``         21,393  26,977  1,142       Eight groups
==========================  ======  ======  ==========  ===============================================================

In the large build the path from the reader to the lanes therefore adds
2,397 + 8 x 698 + 64 x 8 = 8,493 cells. The capture path has a budget of
about 10,000 cells including the changes to the output writer and the AXI
master, which are not in this figure. The return of the blocks dominates: each
group holds 115 flip-flops for the request, the select and the block, and
maps the AND-OR as four AO22 cells and an OR4 per bit. A first version of
the reader that registered the ORed blocks of the groups once more, ahead of
the packing, had 2,845 cells and 511 ps of slack. The whole design with the
capture path is in section Whole design.

Wall filter
~~~~~~~~~~~

The wall filter of the Doppler feature is a new unit (Output path
specification, section Wall filter). The feature has a budget of about 7,000
cells, which also covers the changes to the compounding engine. Each step
below was synthesized with ``make synth-unit UNIT=ubf_wall_filter`` on top of
the step before it, the steps one after another in one sitting. The unit
test came with the third step, and ``make unit UNIT=wall_filter`` passed on
the last three:

=====================================================================  ======  ==========
Step                                                                   Cells   Slack (ps)
=====================================================================  ======  ==========
Products of signed operands (``*``) between registers, the add into    4,772   193
the sum in a stage of its own, the operand and coefficient taken by
multiplexer trees
Radix-4 Booth digits of the coefficient, each product added into its   3,354   297
sum in the multiply stage, rows reduced three into two on the
inverted outputs of the adder cells
Operand and coefficient taken by one-hot AND-OR selects                2,987   265
Dadda reduction of the bit columns, with the inversion of every bit    2,652   376
tracked
Write strobes of the output beat and their complements from            2,525   389
registers
=====================================================================  ======  ==========

The first version spent most of its cells on the two array multipliers:
586 full and 230 half adders, with an inverter on nearly every adder output
(1,514 inverters in all). Booth digits halve the rows of a product, and
adding the product into the sum in the same tree saves the carry-propagate
add of the product and its register. Where every stage of the tree takes
the inverted outputs of the stage before, the inverters between adders
drop out, and the Dadda schedule of the columns leaves the constant and
ragged ends of the rows to a few half adders (274 full and 133 half adders
and 238 inverters in the last run). The shared ``ubf_mult`` registers its
partial products ahead of a separate add, so the product could not go
into the sum in the same stage, and it was not used.

The final unit has 363 flip-flops. The 332 of the datapath have no reset
(the output beat 128, the hold register 64, the two sums 68, the operands 32,
the Booth digits 24 and the coefficient 16), and the 31 of the control have
one. Its worst path (+389 ps) runs from ``booth_negative_q`` through a row, the
tree and the 34-bit add into ``sum_q``. The unit takes 2,525 of the
feature's 7,000 cells.

Apodization and interpolator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both units were brought under their shares of 1,800 cells without a change
to any result bit. Every step was synthesized with ``make synth-unit
UNIT=ubf_interpolator`` or ``make synth-unit UNIT=ubf_apodization`` in one
sitting, on top of the step before it, and the rejected steps were taken
back before the next one:

========================  ==============================================================  ======  ==========
Unit                      Step                                                            Cells   Slack (ps)
========================  ==============================================================  ======  ==========
``ubf_interpolator``      RTL before the changes                                          1,821   311
``ubf_interpolator``      Rows handed to the carry-save reduction digit by digit          1,726   294
``ubf_interpolator``      Table digits of one sign per position, flags from the table     1,720   313
``ubf_interpolator``      The same positions complemented by constants in the unit        1,565   324
``ubf_interpolator``      Carry-save rows held in complement for the ripple add           1,515   353
``ubf_apodization``       RTL before the changes                                          1,858   373
``ubf_apodization``       Ripple add in the element product (rejected)                    1,872   -295
``ubf_apodization``       Aperture test by mask, shifter for the magnitude only           1,894   373
                          (rejected)
``ubf_apodization``       Weight rows and difference adds in complement, ripple low       1,848   372
                          carry of the weight sum
``ubf_apodization``       Weight rows of 18 bits                                          1,821   372
``ubf_apodization``       Product registers hold the complement                           1,784   373
========================  ==============================================================  ======  ==========

Most of the cells go to the inverters that the adder map puts on both
outputs of every ``FAx1`` and ``HAxp5`` cell, which drive inverted outputs.
The baseline interpolator had 651 inverters for its 249 full and 77 half
adders. A full adder of complemented inputs gives the complemented sum and
carry, so a row that is registered in complement takes the cell's outputs as
they are, and a ripple add of complemented rows gives the complemented sum
with one inverter per carry. The interpolator and the apodization therefore
register their carry-save rows, and the apodization its element product, in
complement. An inverter between a register and an adder saves nothing,
because the adder extraction then takes the register itself as the input
and puts the inverters on the other operands, which is what the first
apodization step shows.

Rows of equal weight meet in the same full adders when the interpolator
hands them to the reduction digit by digit, and the reduction needs 33 half
adders fewer. Four of the twenty digit positions of the coefficient table
have one sign in every phase, so their rows need no complement select. The
table's flags alone change nothing, because the unit is synthesized
hierarchically and a constant does not cross the boundary of
``ubf_interp_coef``, so the interpolator holds the positions itself.

A weight row of the apodization is a multiple of the 17-bit sample by 0, 1
or 2, complemented for a negative digit. Its complement is one short of
the negated multiple, so 18 bits hold every row exactly, and the 19th bit
only added cells.

``make synth-unit UNIT=ubf_lane`` on the final RTL gave 10,550 cells and
+221 ps, with the worst path inside the delay engine (``search_term_q`` to
``search_term_q``). In that run the apodization has 1,800 cells without its
macro and the interpolator 1,493 with its table.

On the final RTL, ``make unit`` passed for ``interpolator``, ``apodization``
and ``lane``, ``make lint`` and ``make elab`` passed, and the top-level rows
``point_focused``, ``speckle_focused``, ``shallow``, ``dead_element`` and
``sparse_rf`` passed on ``make top-build CONFIG=large``.

The two rejected steps were measured and taken back. A ripple add in
place of the element product's Brent-Kung add misses timing, because the
carry-in of a negative digit comes from the broadcast ``gain_mant`` and
must run through all 23 bits. Testing the aperture with a mask so that the
shifter forms only the five magnitude bits took 36 cells more than the
full shift.

Inside the lane
---------------

Inside the whole-design run of the large build the lane has 10,913 cells.
Its sub-units were last measured alone, each with ``make synth-unit
UNIT=<module>``, and inside ``make synth-unit UNIT=ubf_lane`` on a lane that
still had the previous delay engine, which kept the sub-units apart. The
apodization and interpolator rows are from the later lane run of section
Apodization and interpolator:

=======================  ===========  ==========================  ===========
Sub-unit                 Alone        Inside ``ubf_lane`` alone   Share
=======================  ===========  ==========================  ===========
``ubf_delay_engine``     5,333        not measured                6,000
``ubf_apodization``      1,784        1,800                       1,800
``ubf_interpolator``     1,515        1,493                       1,800
``ubf_sample_buffer``    881          892                         1,300 with
``ubf_lane`` own logic                214                         the line above
=======================  ===========  ==========================  ===========

A lane holds 6 macros: one ``fakeregfile_128x64`` per sample-buffer bank, one
``fakeregfile_32x46`` for the window table and three for the delay state.
The delay engine's 5,333 cells are 731 flip-flops, seven wide carry chains
with the carry-save layers beside them, and the inverters that the
adder-cell mapping puts on full-adder and half-adder outputs.

The engine was trimmed from 6,148 cells and +199 ps to 5,333 cells and
+128 ps in ``make synth-unit UNIT=ubf_delay_engine``, both runs in one
sitting, with the tap positions unchanged (Delay generator specification,
section Timing and area, gives each step). In the same sitting ``make
synth-unit UNIT=ubf_lane`` gave 10,947 cells and +141 ps on the lane before
the trim and 10,171 cells and +120 ps after it, so the lane saves 776 cells,
about 49,700 over the 64 lanes of the large build. The lane's worst path
moved from the engine's search into its add of P. The whole design was not
synthesized again.

Unit boundaries
---------------

Each unit is laid out alone with input and output delays of 333 ps, 20 % of
the period (Layout, section Constraints), so its layout assumes that the unit
across a port takes at most 333 ps of the cycle. A port that a flip-flop
drives keeps to that, because its clock to Q and buffers take 89 to 195 ps in
the units below. A path that leaves one unit through logic and enters another
through logic, however, is timed in whole by neither layout, and only
``make timing`` sees it, before placement.

``make ports-unit UNIT=<module>`` lists the ports of one unit for this check.
It runs ``scripts/unit_ports.tcl`` in OpenSTA on the netlist of ``make
synth-unit UNIT=<module>`` with the constraints of section Units, and prints
one line per port bus. Each output gets a kind from the cells of its fan-in
cone:

=========  ==================================================================
Kind       Output driven by
=========  ==================================================================
``reg``    a flip-flop or a RAM macro, through buffers and inverters only
``logic``  other cells behind flip-flops or macros of the unit
``feed``   a path from an input port of the unit (the resets aside)
``const``  a constant
=========  ==================================================================

The target also gives the delay of every port inside the unit, which is the
port budget of the constraints less the slack. An output's delay counts from
the clock edge, with clock to Q, and an input's runs to the first register or
macro pin, with setup. A path from an input to an output is listed on its
own, per input bus, for every ``feed`` output. Each figure is the worst bit of
its bus, and the log (``$(BUILD)/synth_units/<module>_ports.log``) also has
one line per bit. For example, ``make ports-unit UNIT=ubf_compound`` gives
``wr_resp_valid_o`` as ``feed`` with 21.4 ps from ``wr_resp_valid_i``.

We ran ``make synth-unit`` and ``make ports-unit`` for every unit of
``PNR_UNITS`` and for ``ubf_lane_fanout_group``, the units that are laid
out, and followed each ``logic`` and ``feed`` output through
``rtl/top/ubf_top.sv`` to the unit it enters. Every unit met the period
alone, with the cells and worst slack of section Units, except that the
ingress gave 24,855 cells and +321 ps and the output writer 13,105 cells and
+260 ps, against rows there from earlier runs. Paths between the
delay engine, the interpolator and the apodization are inside the lane's
layout and are not listed.

Budget
~~~~~~

A path through two units fits when the driver's part and the receiver's part
add up to at most 1,000 ps, the period less both units' port delays. That is
the budget the constraints already give a path from an input to an output of
one unit, and it keeps 667 ps for the wires between the units, clock skew and
what placement adds. Placement and routing took up to 215 ps of a unit's
worst slack at WC in the Layout document (``ubf_beam_geometry``, +292 ps
before placement and +77 ps after routing). A path through a ``feed`` output
also counts its part in the unit ahead. A ``reg`` output needs no sum, because
its part stays well inside the receiver's 333 ps input delay, so the
receiver's layout times the whole path.

Every output of kind ``logic`` or ``feed`` that reaches another laid-out unit
is in the table, with its delays in picoseconds. Sums of buses add the worst
bit of each side, so they are bounds. No other output between laid-out units
is ``logic`` or ``feed``.

.. list-table::
   :header-rows: 1
   :widths: 24 24 14 13 9 9 7

   * - Driver port
     - Receiver port
     - Start
     - Driver
     - Receiver
     - Sum
     - Result
   * - ``ubf_ingress.strobe_seen_o``
     - ``ubf_timebase.strobe_seen_i``
     - inside
     - 135.1
     - 241.7
     - 376.8
     - fits
   * - ``ubf_ingress.frame_sample_o``
     - ``ubf_lane_fanout_group.frame_sample_i``
     - inside
     - 231.5
     - 68.9
     - 300.4
     - fits
   * - ``ubf_delay_init.busy_o``
     - ``ubf_register_block.idle_i``
     - inside
     - 207.5
     - 316.3
     - 523.8
     - fits
   * - ``ubf_delay_init.busy_o``
     - ``ubf_register_block.idle_i``
     - feed, ``step_i``
     - 103.7 + 95.8
     - 316.3
     - 515.8
     - fits
   * - ``ubf_sequencer.desc_rsp_o``
     - ``ubf_register_block.desc_rsp_i``
     - inside
     - 396.8
     - 352.2
     - 749.0
     - fits
   * - ``ubf_sequencer.desc_rsp_o``
     - ``ubf_register_block.desc_rsp_i``
     - feed, ``desc_req_i``
     - 103.7 + 239.5
     - 352.2
     - 695.4
     - fits
   * - ``ubf_axi_master.wr_cmd_ready_o``
     - ``ubf_compound.wr_cmd_ready_i``
     - inside
     - 144.3
     - 232.3
     - 376.6
     - fits
   * - ``ubf_axi_master.wr_data_ready_o``
     - ``ubf_compound.wr_data_ready_i``
     - inside
     - 146.2
     - 308.4
     - 454.6
     - fits
   * - ``ubf_axi_master.rd_cmd_ready_o``
     - ``ubf_compound.rd_cmd_ready_i``
     - inside
     - 144.9
     - 51.8
     - 196.7
     - fits
   * - ``ubf_axi_master.busy_o``
     - ``ubf_register_block.idle_i``
     - inside
     - 250.2
     - 316.3
     - 566.5
     - fits
   * - ``ubf_compound.busy_o``
     - ``ubf_register_block.idle_i``
     - inside
     - 343.5
     - 316.3
     - 659.8
     - fits
   * - ``ubf_compound.busy_o``
     - ``ubf_register_block.idle_i``
     - feed, ``rd_data_valid_i``
     - 96.6 + 120.5
     - 316.3
     - 533.4
     - fits
   * - ``ubf_compound.sums_ready_o``
     - ``ubf_output_writer.sums_ready_i``
     - inside
     - 325.6
     - 830.0
     - 1,155.6
     - misses
   * - ``ubf_compound.sums_done_o``
     - ``ubf_output_writer.sums_done_i``
     - inside
     - 321.8
     - 972.0
     - 1,293.8
     - misses
   * - ``ubf_compound.wr_cmd_ready_o``
     - ``ubf_output_writer.wr_cmd_ready_i``
     - inside
     - 283.0
     - 231.8
     - 514.8
     - fits
   * - ``ubf_compound.wr_cmd_ready_o``
     - ``ubf_output_writer.wr_cmd_ready_i``
     - feed, ``wr_cmd_i``
     - 313.3 + 215.5
     - 231.8
     - 760.6
     - fits
   * - ``ubf_compound.wr_data_ready_o``
     - ``ubf_output_writer.wr_data_ready_i``
     - inside
     - 623.8
     - 287.0
     - 910.8
     - fits
   * - ``ubf_compound.wr_data_ready_o``
     - ``ubf_output_writer.wr_data_ready_i``
     - feed, ``line_ctx_i``
     - 103.7 + 247.5
     - 287.0
     - 638.2
     - fits
   * - ``ubf_compound.wr_data_ready_o``
     - ``ubf_output_writer.wr_data_ready_i``
     - feed, ``wr_data_valid_i``
     - 156.2 + 207.8
     - 287.0
     - 651.0
     - fits
   * - ``ubf_compound.wr_resp_valid_o``
     - ``ubf_output_writer.wr_resp_valid_i``
     - feed, ``wr_resp_valid_i``
     - 89.1 + 21.4
     - 463.1
     - 573.6
     - fits
   * - ``ubf_compound.wr_resp_o``
     - ``ubf_output_writer.wr_resp_i``
     - feed, ``wr_resp_i``
     - 103.5 + 21.4
     - 481.9
     - 606.8
     - fits
   * - ``ubf_compound.wr_cmd_valid_o``
     - ``ubf_axi_master.wr_cmd_valid_i``
     - inside
     - 139.7
     - 318.6
     - 458.3
     - fits
   * - ``ubf_compound.wr_cmd_o``
     - ``ubf_axi_master.wr_cmd_i``
     - inside
     - 250.5
     - 73.3
     - 323.8
     - fits
   * - ``ubf_compound.wr_data_valid_o``
     - ``ubf_axi_master.wr_data_valid_i``
     - inside
     - 156.8
     - 363.4
     - 520.2
     - fits
   * - ``ubf_compound.wr_data_o``
     - ``ubf_axi_master.wr_data_i``
     - inside
     - 358.9
     - 73.3
     - 432.2
     - fits
   * - ``ubf_output_writer.wr_cmd_valid_o``
     - ``ubf_compound.wr_cmd_valid_i``
     - inside
     - 136.9
     - 368.2
     - 505.1
     - fits
   * - ``ubf_output_writer.wr_cmd_o``
     - ``ubf_compound.wr_cmd_i``
     - inside
     - 313.3
     - 587.0
     - 900.3
     - fits
   * - ``ubf_output_writer.wr_data_valid_o``
     - ``ubf_compound.wr_data_valid_i``
     - inside
     - 156.2
     - 855.1
     - 1,011.3
     - misses
   * - ``ubf_output_writer.wr_data_o``
     - ``ubf_compound.wr_data_i``
     - inside
     - 358.9
     - 70.2
     - 429.1
     - fits
   * - ``ubf_output_writer.busy_o``
     - ``ubf_register_block.idle_i``
     - inside
     - 317.5
     - 316.3
     - 633.8
     - fits

A feed row gives the part in the unit ahead first (the register block's
``desc_req_o``, the sequencer's ``step_o`` and ``line_ctx_o``, the output
writer's ``wr_cmd_o`` and ``wr_data_valid_o``, the AXI master's
``rd_data_valid_o``, ``wr_resp_valid_o`` and ``wr_resp_o``). The delay
initialization's ``busy_o`` reached ``init_busy_i`` of the sequencer as
well, which only an assertion read. That assertion now sits in ``ubf_top``,
and the port is gone.

Two nets pass logic of ``ubf_top`` itself, which no layout holds and the unit
figures leave out. ``idle_i`` is the AND of five busy outputs and the line
flags of the top level, and ``events_i`` is the OR of the units' event
outputs with the window errors of the 64 lanes. Timed with OpenSTA through the
unit pins of the netlist of ``make synth SYNTH_BUILD=large``, the AND takes
111 ps, so the worst idle row (``ubf_compound.busy_o``) comes to 770 ps and
fits. Every event output is ``reg`` (89 ps in the lane), but the OR tree adds
316 ps, so the register block's input sees 405 ps, more than its 333 ps input
delay, and neither layout times that path either. With the register block's
272.8 ps from ``events_i`` it comes to 678 ps, which fits.

Paths that miss
~~~~~~~~~~~~~~~

The first survey found three paths between the compounding engine and the
output writer that missed the 1,000 ps. The whole-design netlist of ``make
synth SYNTH_BUILD=large`` before raw channel capture, timed with OpenSTA through the
receiver's pins, gave 1,059 ps, 1,167 ps and 1,001 ps for them. With the
capture path the engine's ``sums_ready_o``, ``sums_done_o``,
``wr_cmd_ready_o`` and ``wr_data_ready_o`` come from registers (Output path
specification), and ``make synth-unit`` and ``make ports-unit`` of the
capture RTL give:

=========================================================  ====================================  =========
Path                                                       Driver + receiver (ps)                Result
=========================================================  ====================================  =========
``ubf_compound.sums_ready_o`` to the writer                reg (118.3), inside the receiver's    fits
                                                           333 ps input delay
``ubf_compound.sums_done_o`` to the writer                 reg (89.1)                            fits
``ubf_output_writer.wr_data_valid_o`` to the engine        159.9 + 745.8 = 905.7                 fits
``ubf_capture.capture_request_o`` to the writer            reg (142.5) + 408.1 = 550.6           fits
``ubf_output_writer.capture_grant_o`` to the reader        reg (134.8) + 717.0 = 851.8           fits
``ubf_lane_fanout_group.capture_read_o`` to the lane       191.6 + 556.4 = 748.0                 fits
``ubf_sequencer.capture_start_o`` to the reader            301.4 + 520.7 = 822.1                 fits
``ubf_capture.reader_busy_o`` through the idle AND         240.8 + 111 + 316.3 = 668.1           fits
=========================================================  ====================================  =========

The lanes' ``capture_block_o`` (the RAM read data, 218.0 ps) and every other
capture output of the reader and the lane groups are ``reg``.

The capture's block request and grant used to miss. The writer decided a
grant in the cycle of the request and drove it from logic, so the request ran
into ``room_free_q`` (192.4 + 824.3 = 1,016.7 ps) and, through the grant,
into the reader's counters and ``end_q`` (192.4 + 185.9 + 808.3 =
1,186.6 ps). The grant is now a register of the writer that answers the
request of the cycle before (Output path specification, section Capture
lines), and the FIFO claim takes it from that register. Both ports are
``reg``, so each path starts at a flip-flop and the receiver's layout times
it whole. The figures are from ``make ports-unit UNIT=ubf_capture`` and
``make ports-unit UNIT=ubf_output_writer`` on the netlists of ``make
synth-unit`` of the same RTL. The request now ends at ``order_free_q``
(408.1 ps), and the grant still ends at ``end_q`` (717.0 ps). ``make
timing`` has not been rerun on this RTL.
