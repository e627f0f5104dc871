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
prints that total without the RAM macros. Both builds were run with
``make synth SYNTH_BUILD=<build>`` and ``make timing SYNTH_BUILD=<build>``:

=======  ===============  ======  ================  ==========  ==============================
Build    Standard cells   Macros  Worst slack (ps)  TNS (ps)    Synthesis time
=======  ===============  ======  ================  ==========  ==============================
Large    1,203,818        415     14                0           31 min, 3.2 GB peak
Small    435,311          157     -70               -87,711     27 min, 1.4 GB peak
=======  ===============  ======  ================  ==========  ==============================

In the large build the lane has 15,494 standard cells, so the 64 lanes make
991,616 of the total and the rest of the block 212,202. The lane register
groups take 742 cells each (697 flip-flops), 5,936 for all eight. The
times were taken on a shared machine with other jobs running, and ``make
timing`` takes another 3 minutes and 4.0 GB on the large netlist.

The large build must stay under 900,000 cells, and the lanes alone are above
that now.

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
registered once, in the lane's group.

Each group is a module of its own (``ubf_lane_fanout_group``) that carries
the ``keep_hierarchy`` attribute. Without it the eight copies are identical
and Yosys merges them back into one flip-flop with the full fanout. Only the
fields that the lanes read leave the group, because a constant on an output
port of a kept module costs one buffer per bit (about 1,400 buffers per
group when the whole context left it).

Timing
~~~~~~

``make timing`` reads the netlist with the WC libraries of the flow and the
macro libraries and applies ``syn/constraint.sdc``. Before placement the
reset trees are not buffered, so the reset ports are false paths and the
recovery and removal checks are off, and only data pins are timed. Clocks are
ideal.

``make timing`` also prints the worst path into every unit, taken over the
register data pins inside it (lane 0 stands for all lanes):

=====================  ==========  ==========================================================================
Unit                   Slack (ps)  Worst path
=====================  ==========  ==========================================================================
``ubf_compound``       14          ``issuer_first_q`` to ``reserved_q``
``ubf_delay_init``     63          ``count_q`` to ``channel_step_q``
``ubf_lane``           76          ``u_apodization.index_carry_q`` to ``u_apodization.live_q``
``ubf_beam_geometry``  93          ``setup_count_q`` to ``term_q``
``ubf_ingress``        178         ``u_timebase.time_o`` to ``u_pattern/impulse_q``
``ubf_iq_demod``       209         ``coef_q`` to ``u_filter/part_q``
``ubf_output_writer``  320         ``u_line_queue.read_pointer_q`` to ``sent_beats_q``
``ubf_axi_master``     504         ``axi_resp_i`` to ``u_read_outstanding_queue.count_q``
``ubf_regs``           512         ``u_apb_bridge.reg_req_o`` to ``dead_mask_words``
``ubf_sequencer``      628         ``u_timebase.time_o`` to ``countdown_q``
``ubf_channel_sum``    643         ``partial_tag_q`` to ``acc_q``
``ubf_timebase``       1,059       ``u_timebase.time_o`` to ``u_timebase.time_o``
``ubf_lane_fanout``    1,292       ``u_sequencer/lane_ctx_o`` to ``u_lane_fanout.g_group.u_group/tx_slope_o``
``ubf_apb_bridge``     1,320       ``u_apb_bridge.ack_phase_q`` to ``u_apb_bridge.reg_req_o``
=====================  ==========  ==========================================================================

The large build has no failing path, and its total negative slack went from
-13.3 million ps in the first run to 0. The tightest path is now inside the
compounding engine (14 ps). The lanes' worst path lies inside the
apodization and no longer on a broadcast.

In the small build two paths fail, neither of them a broadcast. In the lane
(-70 ps), ``u_sample_buffer.hold_index_q`` reaches the write mask of a
``fakeregfile_128x64`` macro, whose setup time is 50 ps. In
``ubf_delay_init`` (-23 ps) the path runs from ``count_q`` to
``channel_step_q``. The lane register groups have at least 1,292 ps of slack
in both builds.

The output writer's path from ``u_line_queue.read_pointer_q`` to
``pending_beats_q`` failed by 308 ps in the first run and still by 21 ps in
``make synth-unit UNIT=ubf_output_writer`` on the current writer. An
issued burst now leaves the pending count one cycle later, from the issue
registers, which takes the burst decision out of the count's adder. The two
rest cycles after every burst hide the stale count from the next decision,
and an assertion checks that no decision falls in them. The unit then has
261 ps (13,038 cells, 13,068 before). The ingress path
(``u_timebase.time_o`` to ``s2_delta_q``, -45 ps in the first run) had
already been changed in the unit and no longer limits it (277 ps alone).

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
``pclk``                    10,000 ps, asynchronous to ``clk``
Input and output delay      20 % of the period (max), 5 % (min)
``rst_n``, ``presetn``      not timed
==========================  ==========================================

Every input port is treated as a path from a register of the neighbouring
unit, which has 80 % of the period left inside this unit. Hold and the BC
corner were not checked.

Cells are standard cells without macros. The large-build column multiplies
them by the number of instances in ``ubf_top``. The worst path is the one with
the least setup slack, and a point ending in ``_i`` or ``_o`` is a port. The
rows of ``ubf_iq_demod`` and ``ubf_channel_sum`` were measured with the recipe
above. The other rows were measured with the previous recipe (Kogge-Stone
carries, no adder cells), which gave the IQ demodulator about 15 % more
cells, and are remeasured as their units change.

.. list-table::
   :header-rows: 1
   :widths: 18 6 9 11 7 8 41

   * - Unit
     - Inst.
     - Cells
     - Large build
     - Macros
     - Slack (ps)
     - Worst path
   * - ``ubf_lane``
     - 64
     - 29,012
     - 1,856,768
     - 2
     - 337
     - ``slot_tag_i`` to ``u_apodization/diff_q``
   * - ``ubf_delay_init``
     - 1
     - 31,683
     - 31,683
     - 0
     - 277
     - ``init_ctx_i`` to ``u_range_sin/partial_q``
   * - ``ubf_beam_geometry``
     - 1
     - 22,305
     - 22,305
     - 0
     - 301
     - ``lane_ctx_i`` to ``u_sin_depth/partial_q``
   * - ``ubf_ingress``
     - 1
     - 54,251
     - 54,251
     - 5
     - 277
     - ``time_i`` to ``u_pattern/impulse_q``
   * - ``ubf_channel_sum``
     - 1
     - 7,025
     - 7,025
     - 0
     - 619
     - ``partial_tag_q`` to ``acc_q``
   * - ``ubf_iq_demod``
     - 1
     - 30,126
     - 30,126
     - 6
     - 209
     - ``coef_q`` to ``u_filter/part_q``
   * - ``ubf_output_writer``
     - 1
     - 13,038
     - 13,038
     - 12
     - 261
     - ``u_line_queue.read_pointer_q`` to ``sent_beats_q``
   * - ``ubf_axi_master``
     - 1
     - 6,147
     - 6,147
     - 0
     - 975
     - ``u_command_queue.read_pointer_q`` to ``axi_req_o``
   * - ``ubf_sequencer``
     - 1
     - 22,190
     - 22,190
     - 4
     - 760
     - ``time_i`` to ``countdown_q``
   * - ``ubf_regs``
     - 1
     - 21,375
     - 21,375
     - 0
     - 705
     - ``reg_req_i`` to ``lane_live_q``
   * - ``ubf_apb_bridge``
     - 1
     - 727
     - 727
     - 0
     - 1,139
     - ``reg_rsp_i`` to ``rsp_rdata_q``
   * - ``ubf_timebase``
     - 1
     - 136
     - 136
     - 0
     - 1,051
     - ``strobe_seen_i`` to ``time_o``
   * - Sum
     -
     -
     - 2,070,960
     - 150
     -
     -

No unit has a failing setup path at this stage. The tightest is
``ubf_iq_demod`` (209 ps), in the first stage of the filter's dot product,
where every coefficient bit drives a row of partial products into the
carry-save tree. Next come ``ubf_delay_init`` (277 ps), ``ubf_beam_geometry``
(301 ps) and ``ubf_lane`` (337 ps), all in the first stage of a multiply or an
adder chain fed from a port. Their worst paths between registers of the unit
itself have more room (341 ps, 514 ps and 471 ps). These are the ones to
recheck once wires are in.

The sum of the units is about 2.07 million cells, and the lanes are 90 % of
it. It leaves out the glue of ``ubf_top`` and any logic that constants from
the top level would remove, so the whole-design figure above is the one that
counts against the 900,000-cell limit.

Inside the lane
---------------

The lane is measured with ``make synth-unit UNIT=ubf_lane``, which keeps its
sub-units apart, so its cells split as follows. The budget column is the
share of the large build that the design is measured against (per lane: delay
engine 5,500, interpolator 2,500, apodization 1,800, sample buffer and lane
logic together 700).

=======================  ===========  ==========  ============  ===========
Sub-unit                 Cells        Flip-flops  Large build   Budget
=======================  ===========  ==========  ============  ===========
``ubf_delay_engine``     12,753       1,846       816,192       352,000
``ubf_apodization``      2,964        262         189,696       115,200
``ubf_interpolator``     1,742        57          111,488       160,000
``ubf_sample_buffer``    1,225        109         78,400        44,800 with
``ubf_lane`` own logic   525          127         33,600        the line above
Lane                     19,209       2,401       1,229,376     672,000
=======================  ===========  ==========  ============  ===========

Synthesized alone, ``ubf_interpolator`` takes 1,929 cells, ``ubf_apodization``
2,989 and ``ubf_sample_buffer`` 1,142 (``make synth-unit UNIT=<module>``).
The interpolator is within its share, and the apodization, the sample buffer
and the lane logic are not.

A lane holds 6 macros: one ``fakeregfile_128x64`` per sample-buffer bank, one
``fakeregfile_32x46`` for the window table and three for the delay state, so
the large build holds 128 of the first kind and 256 of the second. In the
apodization the index product (about 1,350 cells) and the weight product
(about 1,050) dominate, and in the sample buffer the tap selection (about
350). The worst lane path (466 ps of slack) is inside the delay engine, and
the worst path of the apodization (632 ps) starts at the slot tag port, selects
the element position and subtracts the aperture centre into ``diff_q``.
