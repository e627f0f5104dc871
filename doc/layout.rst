Layout
======

We lay out Unau-BF one unit at a time with the stock OpenROAD flow scripts
for ASAP7. Each unit is synthesized with the recipe of the Synthesis document,
then floorplanned, placed, clock-tree synthesized, routed and extracted as a
block of its own, with its ports as pins on the block edge. The whole design
is not laid out, because the large build has 821,453 standard cells and 427
RAM macros (``make synth SYNTH_BUILD=large``) and the flow needs about an
hour for 30,000 cells and 18 GB for 60,000.

Every unit of the large build is under 40,000 cells in the unit synthesis of
the Synthesis document, section Units (the largest, the IQ demodulator, has
30,156), so every unit is laid out whole at ``Cfg = UBF_LARGE`` and no
reduced-size harness is needed. The lane fan-out is the exception, because
its ports do not fit on the edge of a block of its own (section Units not
laid out). We lay out one of its eight register groups instead (section Lane
fan-out group).

Running the flow
----------------

=================================  ===========================================================
Target                             Result
=================================  ===========================================================
``make pnr``                       Every unit of ``PNR_UNITS`` in turn, then the result table
``make pnr-unit UNIT=<module>``    One unit through the whole flow and the corner timing
``make gls``                       The proof build's testbench on the RTL and on its netlist in
                                   Icarus from X, with the AXI writes compared
=================================  ===========================================================

All three run outside CI. A unit runs with two threads by default
(``PNR_JOBS``), and its results go to ``$(BUILD)/pnr``. After the flow's last step,
``syn/pnr/corners.tcl`` reads the routed design with its extracted parasitics
and writes the worst setup and hold slack of each corner and the number of
unrouted nets. ``scripts/pnr_report.py`` then prints one row per unit from the
flow's reports (``synth_stat.txt``, ``5_route_drc.rpt`` and that corner
report). A missing report, a line it cannot read, negative slack, a DRC
violation or an unrouted net fails the target.

Configuration
-------------

``syn/pnr/config.mk`` is the one flow configuration for every unit, and
``UNIT`` selects the module. It includes ``syn/recipe.mk``, so synthesis and
the corners are those of ``make synth-unit``:

==========================================  ===============================================================
Setting                                     Value
==========================================  ===============================================================
``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``      ``slang``, ``-noabc``
``CORNER``, ``CORNERS``                     ``WC``, ``WC BC``
``WC_LIB_FILES``, ``BC_LIB_FILES``          the platform's NLDM libraries of the corner and the macro
                                            libraries
``MACRO_PLACE_HALO``                        ``2 2``
``GDS_ALLOW_EMPTY``                         ``fake.*``, because the RAM macros have no layout
``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``    the macros of ``UBF_MACROS``
``CORE_UTILIZATION``, ``PLACE_DENSITY``     40 %, 0.5
``DETAILED_ROUTE_ARGS``                     the flow's own router arguments and ``-no_pin_access``
``HOLD_SLACK_MARGIN``                       30 ps
==========================================  ===============================================================

The hold repairs after clock-tree synthesis and after global routing aim at
30 ps of hold slack instead of zero, because both time the wires of global
routing, and detailed routing makes some of them longer. The output writer
closed hold at +0.03 ps after global routing and ended at -15.7 ps at BC
after detailed routing. The channel sum ran before the margin was set
(section Results).

The global route step computes pin access and stores the access points in the
database, and the detailed router computes them once more unless it is given
``-no_pin_access``. On ``ubf_channel_sum`` each of the two took 10 to 11
minutes of a 70-minute run. The flag only skips the repeat. We checked that
on the flow's own ASAP7 ``gcd`` design, where the router with and without it
gave the same violations after every pass (63, 9, 8 and 0), the same wire length
(758 um) and the same via count (2,982).

A unit can carry its own settings in ``syn/pnr/<unit>.mk`` and its own
harness in ``syn/pnr/<unit>.sv``. Three units have settings of their own, and
none has a harness:

=========================  ===========================================================
Unit                       Setting
=========================  ===========================================================
``ubf_lane_fanout_group``  its own die and core, sized from its pins (section Lane
                           fan-out group)
``ubf_output_writer``      ``CORE_UTILIZATION`` 30 %, so that clock buffers fit between
                           the FIFO's twelve RAM macros (section Results)
``ubf_sequencer``          its own floorplan (section Sequencer floorplan) and no
                           half-adder cells (``ADDER_MAP_FILE`` empty), for the hold
                           repair after clock-tree synthesis (section Results)
=========================  ===========================================================

The APB side and the register file are laid out together as
``ubf_register_block``, the RTL module that holds ``ubf_apb_bridge`` and
``ubf_regs``. The raw channel capture reader is laid out as ``ubf_capture``.

Constraints
-----------

``syn/pnr/constraint.sdc`` applies to every unit. Times are in picoseconds.

==================================  ===========================================================
Constraint                          Value
==================================  ===========================================================
``clk``                             1,667 ps (600 MHz)
``pclk``                            1,667 ps, asynchronous to ``clk``
Input delay, every input            333 ps maximum, 83 ps minimum, of the port's own clock
Output delay, every output          333 ps maximum, 83 ps minimum, of the port's own clock
Reference of the port delays        the clock pin of the first flip-flop of the port's clock
``rst_n``, ``presetn``              timed as inputs, with recovery and removal checks
Clocks                              propagated after clock-tree synthesis
==================================  ===========================================================

The APB side is timed at 600 MHz, the largest ``pclk`` of the Register
specification (section APB bridge), which is also the core clock. Input and
output delays are 20 % and 5 % of the period. A port then stands for a
register in the neighbouring unit with 80 % of the cycle left inside this
one, and the minimum delay keeps a hold check on every port. The APB ports
of the register block get only their ``pclk`` delays. OpenSTA 3.1.0 crashes in
its first timing update when a ``clk`` delay with a reference pin is set on a
port and then replaced by a ``pclk`` one, so the constraint file leaves those
ports out of the ``clk`` delays.

The port delays are counted from the clock as it arrives at one flip-flop of
the unit (``-reference_pin``), not from the ideal clock edge. The register
across a port sits on the same clock tree in the chip, so it is clocked with
about the same insertion delay as the registers inside the unit. Counted from
the ideal edge, every input that goes straight into a register or a RAM macro
failed hold after clock-tree synthesis by the whole insertion delay. In
``ubf_channel_sum`` 1,243 endpoints missed hold by up to 124 ps, and the
flow's hold repair stopped at its buffer limit after 1,848 buffers with
-108 ps left. ``ubf_lane`` missed by up to 156 ps at the address of its pair
RAM, which comes straight from ``delay_bcast_i``. Before clock-tree synthesis
both have positive hold slack at every port. The same reference also takes
the insertion delay off the launch of every output, which the ideal edge
charged against its setup. Before clock-tree synthesis the reference changes
nothing. After it, a port's checks carry the skew between the reference
flip-flop and the register at the port, which the flow's clock-tree skew
report bounds.

The timing exceptions are those of the APB bridge's clock crossings, kept in
``syn/apb_crossing.tcl`` and sourced by every constraint file that creates
``pclk`` (here, by the register block's layout and by the whole-design and
unit timing of the Synthesis document):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Exception
     - Reason
   * - ``set_clock_groups -asynchronous -allow_paths`` of ``clk`` and ``pclk``
     - The clocks are unrelated. ``-allow_paths`` keeps the paths between
       them in the analysis, because OpenSTA drops every path between
       asynchronous groups, the maximum delays below among them. A crossing
       that no row below names is therefore timed as if the clocks were
       synchronous. It stays constrained, but nothing flags it.
   * - False path from ``req_phase_q`` and ``ack_phase_q`` to the first
       stage of their synchronizers
     - Each phase bit enters a ``ubf_sync`` chain, whose first stage may go
       metastable.
   * - False path from ``rst_n`` to the bridge's two reset synchronizers
     - ``rst_n`` reaches the ``pclk`` side only through ``ubf_reset_sync``.
   * - Maximum delay of half the ``clk`` period without clock latency, from
       ``hold_*`` to ``clk`` endpoints, and no hold check
     - The held access is stable from one ``pclk`` edge before its request
       phase flips until the flip has passed the two ``clk`` stages of its
       synchronizer, so the data need only reach ``reg_req_q`` well inside
       one ``clk`` period.
   * - Maximum delay of half the ``pclk`` period without clock latency, from
       ``rsp_rdata_q`` and ``rsp_error_q`` to ``pclk`` endpoints, and no hold
       check
     - The held answer changes in the cycle that the acknowledge phase flips
       and is taken three ``pclk`` stages later, so the same bound holds with
       room to spare.

Results
-------

``make pnr`` prints one row per unit with the synthesized standard cells
without macros (as in the Synthesis document), the macros, the worst setup
and hold slack at each corner after routing with parasitics from OpenRCX, the
router's DRC count and the unrouted nets. A second table gives the wall time
of each stage in minutes and the peak memory of any step.

Each unit was run with ``make pnr-unit UNIT=<module>``, and the tables are
the output of ``make pnr`` for those units (``scripts/pnr_report.py`` over
each run's reports) with one column added, the RTL that a unit was laid out
on:

=========  =====================================================================
RTL        Runs
=========  =====================================================================
present    The RTL of main as it stands, with the Doppler ensemble, or for a
           unit whose files the Doppler ensemble left unchanged, the RTL of
           release 1.0: raw channel capture with the registered capture
           grant, the narrower sequencer boundary with the window stream in
           the register block, and the trimmed delay engine, apodization and
           interpolator. Two router threads and the hold
           margin, up to five runs at a time beside test runs and a
           whole-design synthesis, at a load average of 7 to 24 on eight
           cores. The register block, the delay initialization and the beam
           geometry ran one to three at a time beside test runs and proofs,
           and the wall filter and the compounding engine with the Doppler
           path one at a time beside two CI runs. The register block and the
           sequencer ran on main with the Doppler ensemble, the trigger flag
           that a trigger before the timebase no longer sets, the APB
           bridge's registered start and its mirror of the request phase, and
           the descriptor table's write that a reset at its edge cannot tear,
           side by side with two router threads each, beside test, mutant,
           proof and unit synthesis runs for their first 40 minutes, and the
           sequencer's last 20 minutes beside a two-core CI run
release    The RTL of release 1.0 for the output writer, whose files the
           Doppler ensemble changed since.
           They ran as the present runs of release 1.0 above, and the text
           below calls that RTL present where it speaks of them
capture    The RTL with the raw channel capture reader and the capture changes
           in the lane, the output writer, the compounding engine and the AXI
           master. Two router threads (``PNR_JOBS=2``) and the hold margin,
           three runs at a time beside other jobs, at a load average of 4 to 21
           on eight cores
earlier    The RTL before raw channel capture, or an RTL before that for units
           that none of its last fixes touched, on a copy of the repository, two to four runs at
           a time at a load average of 10 to 30. The channel sum, the beam
           geometry and the register block ran with two router threads and
           without the hold margin, the other units with four router threads
           (``PNR_JOBS=4``) and the margin
=========  =====================================================================

The lane fan-out group and the third sequencer run came after the other
earlier runs, on the RTL before the capture, with two router threads, one or
two runs at a time beside other jobs at a load average of 7 to 47. The
capture RTL leaves the files of the units marked earlier unchanged except
the shared package ``ubf_pkg``, which gained the capture fields, the
sequencer (the capture firing) and the lane fan-out group (the capture read
broadcast and the return of the blocks), and those units were not run again
on it.

Each present run was made on a copy of main at a commit of this RTL, and
the unit's own files are unchanged since that commit, but for the compounding
engine. Its reader has since gained the cap of a history group to the read
buffer, under a condition that is constant false in the large build. ``make
synth-unit UNIT=ubf_compound`` at the commit of its layout (6ac3996) and on
the present RTL gives the same netlist, line for line once the source-location
attributes are set aside (23,718 cells, 276.19 ps), so its layout was not run
again. The split of a small read buffer between a member's history groups and
its write bursts came later still, in the reader and the output writer, under
conditions that are constant false wherever the buffer holds 31 or more beats
of each history block, which both shipped builds (256 beats) do. ``make
synth-unit`` of ``ubf_compound`` and of ``ubf_output_writer`` before and after
it gives the same netlists line for line once the source-location attributes
are set aside (23,718 cells, 276.19 ps, and 13,764 cells, 393.46 ps), and
``make synth`` of both builds gives the same cell counts and worst slacks as
before it, so no unit was laid out again for it. The package
``ubf_pkg`` gained types after the capture reader's run (the narrower
contexts), and the reader uses none of them. The present RTL also changes
three units of the earlier RTL: the register block, which now holds the
window stream (20,455 cells, against 18,468), and the delay initialization
and the beam geometry, whose context ports are narrower with the same cells.
All three were laid out again on the RTL of release 1.0. The delay
initialization's and the beam geometry's rows are those runs, and the
register block's row is its run on main as it stands.

==========================  =======  ======  ======  ========  =======  ========  =======  ===  ========  =================
Unit                        RTL      Cells   Macros  WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Result
==========================  =======  ======  ======  ========  =======  ========  =======  ===  ========  =================
``ubf_axi_master``          capture  11,124  0       449.9     80.0     893.9     37.3     0    0         pass
``ubf_beam_geometry``       present  14,190  0       106.9     63.5     799.2     30.5     0    0         pass
``ubf_capture``             present  2,402   0       468.9     63.6     949.6     27.9     0    0         pass
``ubf_channel_sum``         earlier  7,025   0       478.1     57.0     1,126.0   24.4     0    0         pass
``ubf_compound``            present  23,718  11      185.1     68.4     795.9     30.1     0    0         pass
``ubf_delay_init``          present  20,935  0       46.4      59.1     893.5     25.8     0    0         pass
``ubf_ingress``             earlier  24,855  10      136.1     62.6     753.2     27.9     0    0         pass
``ubf_iq_demod``            earlier  30,156  6       66.8      61.0     876.8     27.2     0    0         pass
``ubf_lane``                present  9,759   6       92.8      56.9     774.6     24.6     0    0         pass
``ubf_lane_fanout_group``   present  1,996   0       943.1     67.1     1,129.2   45.5     0    0         pass
``ubf_output_writer``       release  13,635  12      232.0     73.6      904.8     22.5     0    0         pass
``ubf_register_block``      present  21,313  0       357.5     65.4     673.4     29.8     0    0         pass
``ubf_sequencer``           present  15,136  4       334.6     52.1     649.2     24.8     0    0         pass
``ubf_timebase``            earlier  164     0       1,004.6   73.1     1,184.6   38.2     0    0         pass
``ubf_wall_filter``         present  2,525   0       342.7     66.9     1,057.9   30.5     0    0         pass
==========================  =======  ======  ======  ========  =======  ========  =======  ===  ========  =================

Slack is in picoseconds. Every unit of ``PNR_UNITS`` meets every pass
criterion at both corners, and every one but one on the present RTL or on
an earlier RTL of its unchanged files. The output writer passed on the RTL of
release 1.0 and has changed with the Doppler ensemble since (the DOPPLER
header bit), and it was not laid out again. No unit has a timing
exception of its own.
The worst setup paths at WC of the tightest units are internal: the delay
initialization's step from ``result_step`` to ``channel_step_q`` (+46.4 ps,
+61.4 ps on the earlier RTL), the IQ demodulator's filter product from
``coef_q`` to ``u_filter/part_q`` (+66.8 ps) and the beam geometry's
multiplier, from ``mul_b_q`` to ``u_mult/partial_q`` (+106.9 ps, with its
84-bit term add from ``result_cycle`` to ``term_q`` next at +123.1 ps). In the register
block the worst now runs from the bridge's request register ``reg_req_o`` to
the lane settings ``u_regs/lane_live_q`` (+357.5 ps). Its ``pclk`` side is
timed at 1,667 ps like ``clk`` (section Constraints), and the tighter of the
bridge's two crossings is the held answer into ``prdata_q``, +483.5 ps at WC
and +673.4 ps at BC against its maximum delay of 833.5 ps. The worst hold
path at both corners is inside the link-status synchronizer, +29.8 ps at BC,
0.2 ps under the 30 ps margin that the hold repair aims at.

The capture reader is a 32 x 32 um block with no RAM macro. On the present
RTL its grant input comes from the writer's ``grant_q``, and its worst setup
path at WC still runs from the port ``capture_grant_i`` to ``end_q``
(+468.9 ps, +462.1 ps on the capture RTL). The AXI master's worst setup path at WC stays inside its read
queue, from ``read_pointer_q`` to ``count_q`` (+449.9 ps). The compounding
engine's worst runs from its read order queue
(``u_reader/u_read_order.read_pointer_q``) to the address of one of the RAM
macros of its read buffer (+185.1 ps with the Doppler path, +138.9 ps on
the capture RTL and +221.8 ps on the earlier RTL). With the Doppler path the
engine has 23,718 cells and eleven macros, the three ``fakeregfile_32x46``
of the filtered-burst buffer among them, and it takes 9.1 GB in detailed
routing. A first run on the same RTL was stopped in detailed routing to give
its memory to the CI runs beside it.

On the capture RTL the output writer's first run stopped in clock-tree
synthesis with DPL-0036, because the legalizer found no site for one clock
buffer. At 40 % utilization (a 115 x 115 um die) the macro placer had set
seven of the FIFO's twelve ``fakeregfile_128x64`` along the bottom edge,
each 4 um from the next, which is just their two 2 um halos. Every one had
its pin edge facing a neighbour across that gap, with the clock pins near
the bottom edge. The clock tree gave the two macros at the right end of the
row one leaf buffer (a ``BUFx24``) between their four clock pins, and no
free site lay within the legalizer's reach of 500 sites across and 100 rows
up, because the macros are 33.6 um tall and the row runs on to the core
edge. The second run has its own ``CORE_UTILIZATION`` of 30 %
(``syn/pnr/ubf_output_writer.mk``), a 133 x 133 um die. There the bottom row
has a free stretch of 56 um between four macros on the left and two on the
right, and clock-tree synthesis and its hold repair passed with no violation
left. Its detailed routing was stopped by the out-of-memory killer in its
second pass (4,345 violations after the first, 2,420 at 60 % of the second),
while other jobs held most of the machine's 24 GB, so it has no routed
figures. The first run took 7 minutes to the end of the floorplan, 11 for
placement and 0.4 in clock-tree synthesis up to its stop.

On the present RTL, with the registered capture grant, a first run with
the same settings was stopped by the out-of-memory killer in the first
optimization pass of detailed routing at 8.0 GB, while the sequencer's
router held 12.6 GB beside it. The next run, with the sequencer's layout
finished and two test runs and no other layout beside it, passes at both
corners. Detailed routing took 44 minutes at 8.1 GB. The worst setup path
at WC runs inside the unit, from the line queue's ``read_pointer_q`` to
``sums_cover_q`` (+232.0 ps).

On the earlier RTL the output writer failed hold at BC by 15.7 ps in its
first run, from ``u_fifo.read_address_q`` to ``ren_in`` of one of the FIFO's
twelve ``fakeregfile_128x64``. The clock reaches that macro's ``rclk`` about
100 ps after the flip-flops (228 against 127 ps of insertion delay), the
macro asks for 50 ps of hold, and the hold repair after global routing had
closed the path at +0.03 ps. With the 30 ps margin its second run passes at
+23.9 ps.

The sequencer fails after three runs on the earlier RTL and was not run on
the capture RTL. In the first, clock-tree synthesis gave
the clock pins of its four ``fakeram7_256x256`` (the descriptor table) about
350 ps (BC) to 500 ps (WC) more insertion delay than its flip-flops, because
the macros sit along the bottom edge of the block and their clock net ends
in long unbuffered wires (a slew of 397 ps at the pins). Hold at the macros'
inputs then failed by up to 290 ps, and the hold repair stopped with
ODB-1200 when it met the SN output of a HAxp5 half adder. Neither
``CTS_BUF_DISTANCE`` (20 and 40 um), ``-delay_buffer_derate 0`` nor a macro
cluster size of one changed that skew. The second run, without half-adder
cells (``syn/pnr/ubf_sequencer.mk``), closed hold after clock-tree synthesis
at +30.3 ps with 137 buffers, and then global routing ended with 86
overflows in 4.36 million routing resources after its 30 extra iterations
(GRT-0116). The third run, with the unit's own floorplan, passed global
routing without overflow and ran out of memory in detailed routing (section
Sequencer floorplan). The fourth run, on the present RTL with the narrower
boundary and the same floorplan on the shared 193 um die, passes at both
corners (section Sequencer boundary).

The lane is the unit that repeats 64 times. It is an 80 x 80 um block with two
``fakeregfile_128x64`` (sample rings) and four ``fakeregfile_32x46`` (pair
state and window table). On the present RTL, with the trimmed delay engine,
its worst setup path at WC runs from the read data of the pair state RAM to
``u_delay_engine/pair_next_q`` (+92.8 ps), the path that is also the worst
of both builds in ``make timing``. On the capture RTL it ran from the port
``lane_index_i`` to ``u_delay_engine/landing_z_q`` (+152.9 ps).
On the earlier RTL, without the hold margin, the worst hold path at BC ran
to the write data of the pair state RAM at +4.4 ps. That RAM's library asks
for 50 ps of hold.

==========================  =======  ========  =====  ===  ===  ===  ======  =====  =======
Unit                        RTL      Synth+fp  Place  CTS  Grt  Drt  Finish  Total  Peak GB
==========================  =======  ========  =====  ===  ===  ===  ======  =====  =======
``ubf_axi_master``          capture  1         2      1    8    21   1       35     4.0
``ubf_beam_geometry``       present  1         2      1    3    13   1       20     4.8
``ubf_capture``             present  1         1      1    1    7    1       11     2.0
``ubf_channel_sum``         earlier  3         9      3    12   42   2       70     3.3
``ubf_compound``            present  1         3      1    5    33   1       45     9.1
``ubf_delay_init``          present  1         2      1    8    26   1       39     7.1
``ubf_ingress``             earlier  10        17     3    17   91   6       143    10.5
``ubf_iq_demod``            earlier  6         13     3    31   58   4       115    9.8
``ubf_lane``                present  3         3      1    5    19   1       32     4.2
``ubf_lane_fanout_group``   present  1         1      1    2    20   2       26     3.2
``ubf_output_writer``       release  2         7      1    5    44   2       61     8.1
``ubf_register_block``      present  3         6      2    12   60   2       85     7.0
``ubf_sequencer``           present  2         14     1    8    70   4       99     13.7
``ubf_timebase``            earlier  1         1      0    1    1    1       5      0.9
``ubf_wall_filter``         present  0         1      0    1    5    0       8      1.7
==========================  =======  ========  =====  ===  ===  ===  ======  =====  =======

Detailed routing takes most of every run, and its memory sets how many runs
fit beside each other. It grows with the die area more than with the cells
(section Sequencer floorplan), from 3.1 GB for the lane fan-out group's
100 um die to 10.9 GB for the ingress. In ``ubf_channel_sum`` (a 57 x 57 um block at 46 % utilization) it
spent 11 minutes on the repeated pin access, 16 minutes on the first pass
(1,418 violations) and 11 on the second (89), and the four passes after that
took 4 minutes. Pin access took 10 minutes in global routing for 144
distinct cell placements and 9,236 instances, and it is now done only there.

Sequencer floorplan
-------------------

The sequencer holds the descriptor table, 1,024 descriptors of 256 bits in
four ``fakeram7_256x256`` of 33.25 x 84 um. Each macro has all 522 of its
signal pins on one long edge, on M4 at a pitch of 0.144 um, and it blocks M1
to M4 over its whole area. On the earlier RTL the unit had more ports than
any other, 5,760 port bits, and on the capture RTL 5,939. The narrower
boundary of section Sequencer boundary brings it to 2,455.

With the shared floorplan (40 % utilization, a 193 um square die) the flow's
macro placer put the four macros in a row along the bottom edge, 4 um apart,
so that two pairs of pin edges faced each other across 4 um. Two runs failed
there (section Results). To find where global routing overflowed, we ran
the second of them once more up to global routing, with the variables of
``make pnr-unit``::

    make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/pnr/config.mk UNIT=ubf_sequencer \
        WORK_HOME=$PWD/build/pnr_grt NUM_CORES=2 grt

It ended with the same 86 overflows (GRT-0116), 35 on M5, 22 on M6, 20 on
M7, 7 on M4 and 2 on M3. The router's congestion report
(``congestion.rpt``) puts them in two places:

==========================================  ========  ==============  ===============================================
Region (die coordinates)                    Overflow  Direction       Nets through the region
==========================================  ========  ==============  ===============================================
Along the top edge of the macro row,        60        57 vertical,    ports ``line_ctx_o``, ``line_settings_i`` and
x 1 to 114 um, y 78 to 87 um                          3 horizontal    ``lane_settings_i``, read data of the macros
Over the macro to the right of the 4 um     25        horizontal      read and write data of the macros,
channel between two pin edges, x 115 to                               ``line_ctx_o``
128 um, y 4 to 72 um
Over the leftmost macro, x 3 um, y 53 um    1         horizontal      ports
==========================================  ========  ==============  ===============================================

The pin placer had put 772 of the block's pins on the bottom edge under the
macro row and 571 on the left edge beside it. Their nets can leave only
over the macros, on M5 to M7, and they come out at the top edge of the row,
where the read data pins of the macros are. In the channel, the data nets of
the two facing macros leave over the right-hand one on M6, the only
horizontal layer above a macro. The 256-bit read multiplexer after the
macros does not appear in the report, so the RTL stays as it is.

The unit's own floorplan (``syn/pnr/ubf_sequencer.mk`` and
``syn/pnr/ubf_sequencer_macros.tcl``) keeps the block's pins and the
macros apart and turns every macro's pin edge towards the core:

==========================  ========================================  ============================================
Setting                     Value                                     Reason
==========================  ========================================  ============================================
``DIE_AREA``,               193 x 193 um, the shared die, core 1 um   The 2,455 pins need 236 um of edge at one
``CORE_AREA``               inside it                                 pin every 0.096 um, after 352 um of edge is
                                                                      kept free behind the macros. The rest holds
                                                                      4,375 pin slots, 56 % of them used
``MACRO_PLACEMENT_TCL``     Two columns of two macros on the left     Every pin edge faces the core and none faces
                            and right core edges, 4 um apart,         another macro. The clock pins face the
                            centred in height. The left column is     core, so clock buffers can sit next to them
                            mirrored (``MY``), the right one is
                            ``R0``
``PLACE_PINS_ARGS``         ``-exclude left:8.5-184.5``               No block pin behind a macro column
                            ``-exclude right:8.5-184.5``
``MACRO_ROWS_HALO_X``       5 um instead of the platform's 2 um       Room for each macro's 522 pins to fan out
                                                                      before the first cell row
``PLACE_DENSITY``           0.5, as in every unit
==========================  ========================================  ============================================

The third run had the 5,760 pins of the earlier RTL, so its die was larger
than the shared one, 260 x 260 um (22 % utilization) with the pins kept off
the left and right edges from 42 to 218 um, which left 7,106 pin slots, 81 %
of them used. The standard cells take the same area, since the placer keeps the
same density, but the block's pins are further from their logic. At pin
placement the I/O nets measure 894,891 um (half-perimeter) against
493,409 um. We compared the two placements by hand, with the same global
routing in OpenROAD (``global_route -allow_congestion -congestion_iterations
10``) on the design right after global placement (``3_3_place_gp.odb`` of
each run). It gave 248 overflows for the shared floorplan and none for this
one.

The floorplan also changed the clock tree. In the shared floorplan the
macros' clock pins were at the bottom end of the row, more than 80 um from
the nearest cell row, so the clock reached them over long unbuffered wires.
With the clock pins facing the core:

=========================================  ===================  ===================
After clock-tree synthesis                 Shared floorplan     Own floorplan
=========================================  ===================  ===================
Setup skew                                 513.4 ps             108.1 ps
Worst setup slack                          +1.7 ps              +190.2 ps
Endpoints failing hold, worst slack        1,113, -292.5 ps     129, -4.0 ps
Hold buffers inserted                      137                  179
=========================================  ===================  ===================

Both runs closed hold after clock-tree synthesis at +30 ps, the margin.

The third run used this floorplan. It was started with the flow's
``floorplan``, ``cts`` and ``grt`` targets in ``build/pnr`` (the variables of
``make pnr-unit``), so that the macro placement, the clock tree and global
routing could be read before detailed routing, and ``make pnr-unit
UNIT=ubf_sequencer`` then took it on from global routing:

===========================================  ==================================================
Stage                                        Result
===========================================  ==================================================
Synthesis                                    24,253 standard cells and 4 macros
Floorplan and placement                      Macros where the script puts them, 5,760 pins
                                             on 7,106 slots
Clock-tree synthesis                         See the table above, hold closed at +30.0 ps
Global routing                               No overflow, 707,263 um of wire in 39,307 nets.
                                             Worst setup slack +152.3 ps and hold slack
                                             +30.5 ps in the flow's metrics (``5_1_grt.json``)
Detailed routing                             Stopped by the kernel's out-of-memory killer after
                                             10 minutes, in the first pass, with the router at
                                             18.8 GB. At 10 % of that pass it had 10.5 GB and
                                             no violation
===========================================  ==================================================

=====================  ========  =====  ===  ===  ===  ======  =====  =======
Run                    Synth+fp  Place  CTS  Grt  Drt  Finish  Total  Peak GB
=====================  ========  =====  ===  ===  ===  ======  =====  =======
Shared floorplan       2         12     7    35   --   --      57     1.4
Own floorplan          2         37     2    10   10   --      60     18.8
=====================  ========  =====  ===  ===  ===  ======  =====  =======

The times are wall minutes from each step's log. The global placement of
the own floorplan took 45 routability iterations (14 in the shared one).

The router's memory grows with the die area. Its first pass cuts the die
into tiles of 7 x 7 global-routing cells (about 4 x 4 um), routes them in
four interleaved sets, and keeps the tiles of a set in memory until the set
is done. The 260 um die has 4,356 tiles, about 1,090 to a set, and each
tile held about 20 MB. The 193 um die of the shared floorplan has about 600
tiles to a set. The sequencer was therefore not laid out, and a next
floorplan had to keep the die near the shared size while it keeps the
block's pins from crossing the macros. The narrower boundary below does
that with the same floorplan on the shared 193 um die, and the unit then
passes (section Sequencer boundary).

Sequencer boundary
~~~~~~~~~~~~~~~~~~

Most of the sequencer's port bits were settings that the unit across never
read. The lane contexts carried every lane setting, the 1,024-bit window
table among them, although the window reaches the lanes by its own stream.
Each context is now a struct of exactly the fields that its reader uses
(Sequencer specification, Firing contexts), and the window stream reads the
register block's shadow set instead of a copy in the sequencer. Behaviour is
unchanged, cycle for cycle.

==========================  ============  ============  ==========================================
Port bits                   Capture RTL   Narrower      Make target, source
==========================  ============  ============  ==========================================
``ubf_sequencer``           5,939         2,455         ``make synth-unit UNIT=ubf_sequencer``,
                                                        ports of ``synth_stat.txt``
``ubf_register_block``      1,936         976           ``make synth-unit
                                                        UNIT=ubf_register_block``, input and output
                                                        bits of the netlist
``ubf_delay_init``          1,666         407           the same, ``UNIT=ubf_delay_init``
``ubf_lane_fanout_group``   3,918         2,565         the same, ``UNIT=ubf_lane_fanout_group``
``ubf_lane``                2,187         834           the same, ``UNIT=ubf_lane``
==========================  ============  ============  ==========================================

Of the sequencer's 2,455 bits, 508 are inputs and 1,947 outputs. The line
contexts are the largest part (1,228 bits), then the two geometry contexts
(203 and 205) and the capture start (162). Every field of them is read
across the port, except the low four bits of OUTPUT_BASE and OUTPUT_STRIDE
in the line contexts, which are always zero. The counts include ``clk`` and
``rst_n``. The lane and the lane fan-out group lose the 1,353 input bits of
the lane context that had no load, but the group's die (section Lane fan-out
group) is still the one sized for 4,000 pins.

The fourth run, ``make pnr-unit UNIT=ubf_sequencer`` on the present RTL,
kept the unit's floorplan on the 193 um die and passes at both corners. It
ran beside two to four other layouts and test runs, and its detailed
routing used two threads:

===========================================  ==================================================
Stage                                        Result
===========================================  ==================================================
Synthesis                                    13,608 standard cells and 4 macros, 2,455 pins
                                             on 4,375 slots
Clock-tree synthesis                         Setup skew 137.1 ps, hold closed at +30.0 ps with
                                             208 buffers, worst setup slack +308.6 ps
Global routing                               No overflow, 300,500 um of wire in 20,230 nets
                                             (707,263 um in the third run), +296.4 ps setup
Detailed routing                             0 violations at the end (3,914 after the first
                                             pass, 4 after the fourth), 45 minutes, 13.0 GB
                                             at its peak
Corners after routing                        WC +333.1 ps setup and +51.5 ps hold, BC +701.1
                                             and +28.5 ps, 0 DRC, 0 unrouted nets
===========================================  ==================================================

The worst setup path at WC runs from the APB input ``desc_req_i`` to an
address pin of a descriptor RAM macro, and the worst hold path at WC is the
reset's removal check at ``init_ctx_o``. The router's peak of 13.0 GB on
the 193 um die, against 18.8 GB when the third run was stopped on the
260 um die, follows the tile count of section Sequencer floorplan, so the
unit needs about 13 GB of the machine's 24 GB on its own.

The present run, on main with the trigger flag and the descriptor table's
write strobe, has 15,136 cells and passes at both corners: WC +334.6 ps
setup and +52.1 ps hold, BC +649.2 and +24.8 ps, 0 DRC and 0 unrouted nets.
Detailed routing took 70 minutes with two threads and peaked at 13.7 GB. The
worst setup path at WC runs from the macro row register ``read_row_q``
through the read data to ``desc_rsp_o``, and the worst hold path at BC from
``trigger0_q`` to a descriptor RAM macro, 5.2 ps under the 30 ps margin that
the hold repair aims at.

Lane fan-out group
------------------

``ubf_lane_fanout`` is not laid out (section Units not laid out), but its
eight ``ubf_lane_fanout_group`` are identical, kept in the hierarchy, and
each registers every lane input for eight lanes. One group is laid out at
the parameters that ``ubf_lane_fanout`` gives it in the large build (``Cfg =
UBF_LARGE``, ``Lanes = 8``, so 16 channels). These are the module's defaults,
so it needs no harness. Its die is sized for the pins and its core for the
cells (``syn/pnr/ubf_lane_fanout_group.mk``):

==========================  ==========================================================
Figure                      Value
==========================  ==========================================================
Standard cells              1,298 after synthesis, 826 of them flip-flops
Port bits                   3,028: 2,202 inputs and 826 outputs. 1,374 input bits
                            have no load (the fields of ``time_i`` and ``lane_ctx_i``
                            that the lanes do not read)
Pin budget (``UBF_PINS``)   4,000
Die                         100 x 100 um, 4,104 pin slots
Core                        30 x 30 um in the middle of the die (35 to 65 um), 39 %
                            utilization after synthesis and 55 % after the flow's
                            827 input and 826 output port buffers
==========================  ==========================================================

The die side is ``UBF_PINS`` x 0.096 um / 4 + 4 um, one pin every two M4 or
M5 tracks. The module will gain a few ports (a capture read broadcast and a
registered return multiplexer), and the budget leaves 972 pins for them. If
the port bits in ``synth_stat.txt`` grow past the budget, ``UBF_PINS`` must
be raised, otherwise I/O placement stops with PPL-0024 once the slots run
out. The flow puts a buffer on every port in the core, so more ports may
also need a larger ``UBF_CORE_SIDE``.

The group passes at both corners (section Results) on the present RTL,
with the capture read broadcast and the return of the blocks, after a
26-minute run of ``make pnr-unit UNIT=ubf_lane_fanout_group``. It has 1,996
cells and 2,565 port bits. Its worst setup path at WC runs from
``frame_valid_i`` to the held frame samples (+943.1 ps). On the RTL before
the capture, with 1,298 cells, the same path had +836.8 ps. A run on the
capture RTL, before the narrower lane context, also passed (+800.7 ps and
+68.1 ps at WC).

Units not laid out
------------------

``ubf_lane_fanout`` (21,393 cells) is the set of register groups that carry
the frame samples and the lane settings to the 64 lanes. It is not in
``PNR_UNITS``. Laid out alone its 21,146 ports need a die perimeter of
2,030 um, against 386 um for its core at 40 % utilization (PPL-0024 in
I/O placement). In the chip its registers sit next to the lanes they feed,
so a block of its own would not stand for its wiring. Its eight groups are
identical, and one of them is laid out (section Lane fan-out group).


Known limits
------------

The platform's fast-corner SIMPLE library names its XOR, XNOR and half-adder
arcs differently from the slow-corner one, and OpenSTA warns for 28 arcs
(STA-1111) that it finds no match for them. We have not checked which tables
it then uses for those arcs at BC. If it falls back to the slow-corner ones,
the BC hold slack of a path through such a cell is optimistic.

Pins are placed by the flow on all four edges of each block, in no order of
the top level, so a unit's wire lengths at its ports are not those of the
assembled chip.

Gate-level check
----------------

``make gls`` runs one testbench, ``dv/gls/tb_gls.sv``, first on the RTL and
then on the synthesized netlist of the proof build (``ubf_top_proof``, 4
channels, 2 beams, 2 lanes), and compares what the two write to memory. The
testbench holds two tests, ``lines`` and ``afe``, and a run picks one with
``+test=<name>``. ``GLS_TESTS`` lists the tests that the targets run (both by
default). Each step is a target of its own:

=============================  ===================================================================
Target                         Step
=============================  ===================================================================
``make gls-rtl``               Every test on the RTL in Verilator, from a random initial state,
                               and its data lines against the reference model
``make gls-synth``             Synthesis of the proof build with ``syn/config.mk``, as ``make
                               synth SYNTH_BUILD=proof`` does, and the netlist's cell count
``make gls-netlist``           The netlist ``1_2_yosys.v`` compiled once in Icarus 13 with the
                               platform's typical-corner cell models from ``$FLOW_HOME``, our
                               RAM macro models in ``dv/macros`` and zero cell delays, then every
                               test on it
``make gls-rtl-<test>``        One test on the RTL
``make gls-netlist-<test>``    The compilation and one test on the netlist
=============================  ===================================================================

Every run writes each AXI write beat (address, data and strobes) to
``beats.txt`` in a folder named after its test, under ``$(BUILD)/gls_rtl``
and ``$(BUILD)/gls``. ``dv/gls/compare_beats.py`` then compares the RTL and
netlist beats of a test one by one, and ``dv/gls/model_lines.py --test
<name>`` checks the data beats of each run's lines against the fixed-point
twin of the reference model, which gives the integers that the
specification's roundings produce. The target fails on a missing file, a line
it cannot parse, a beat count other than 21 (``lines``) or 10 (``afe``), or
any difference. The testbench carries its own copies of the port layouts and
register addresses, because it is written for Icarus.

The simulation starts with every flip-flop and RAM at X, and both resets
fall before the first clock edge. From the third ``pclk`` edge of the reset
on, every ``clk`` edge checks that AW and W valid, B and R ready, AR valid
and ``irq_o`` are 0 or 1, and that the AW and AR fields, WSTRB and WLAST are
known while their valid is high. Every ``pclk`` edge checks PREADY and
PSLVERR. The block has no busy or idle pin. Software sees busy and idle as
STATE.FIRING and STATE.IDLE, so they are checked on every read of STATE in
the tests below (seven reads, one of them during a firing), where an X fails
the comparison.

``pclk`` runs at the ``clk`` rate (600 MHz), with every edge 400 ps away from
a ``clk`` edge. Zero-delay cell models resolve two clocks that rise in the
same time step in either order, which the RTL does not, so with coincident
edges a crossing could land one cycle apart in the two runs and move a
trigger into another sample period. The fast ``pclk`` also shortens the
netlist run, in which the APB accesses take a large share of the time.

The ``lines`` test
~~~~~~~~~~~~~~~~~~

=====================  ====================================================================
Test                   Checks
=====================  ====================================================================
Reset from X           Control outputs known from the reset on
Register map           Reset values of ID, CONFIG, CTRL, STATUS, IRQ_ENABLE, the counters,
                       error captures and saturation counts, and STATE with IDLE clear
                       during the compounding record sweep after the reset and set after
                       it. The read-write fields with two patterns each (eight of the 64
                       WINDOW entries). Byte strobes, a descriptor word, and PSLVERR with
                       zero PRDATA for addresses that the proof build lacks
Disabled trigger       A trigger with ENABLE clear sets TRIGGER_DISABLED, counts once,
                       raises ``irq_o`` and clears with STATUS
One firing             After a core reset alone, one descriptor, AFE strobes with zero
                       samples, RF mode and a trigger. The line block must be two data
                       beats of zero at block address + 16 and + 32 and then the header
                       beat. The header words, LINE_DONE, LAST_FIRING and STATE.FRAME are
                       computed from the Interface specification
RF and IQ lines        Two firings of the pseudo-random test pattern, each of 32 steps on
                       both beams and 8 data beats. The first line is RF with GAIN_SHIFT
                       3 (64 samples). The second is IQ at decimation 2 with an NCO and a
                       low-pass filter (16 depths), committed while the first line runs
                       and triggered two periods after its last step. The testbench
                       checks addresses, headers, STATUS, WINDOW_ERROR_COUNT, LAST_FIRING,
                       STATE.FIRING during the first line and STATE.FRAME after both, and
                       that at least half of the samples are nonzero. The data beats are
                       checked outside it, as above
=====================  ====================================================================

The AXI subordinate of this test accepts every request at once and answers
each burst with OKAY, and an AR fails the test.

The data lines need the delays to stay inside the proof build's 32-sample
ring. The elements sit at -16, -8, 0 and 8 samples (pitch 8), beam 0 on the
axis and beam 1 at 4 samples. With T0 = 0, T1 = dr = 0.5 and n0 = 24 every
delay at step j lies between 12 + j and 23.3 + j samples, and L = 32 leaves
about eight samples to each end of the ring. APERTURE_MIN = 0xFFF gives g =
2^-8 (Interface specification, Apodization), so the pairs take window
entries 29 to 33, which hold distinct weights. The periods of the two
triggers go from the testbench's log to the model.

The ``afe`` test
~~~~~~~~~~~~~~~~

This test drives real samples through the ingress and compounds one line
over two angles, with backpressure on every AXI channel and one read answered
with SLVERR. It starts after the reset from X and skips the register map, so
that the netlist run stays short.

=====================  ====================================================================
Test                   Checks
=====================  ====================================================================
Reset from X           As in the ``lines`` test
AFE samples            DC_CONTROL = 2 is written before the first strobe, so the DC
                       removal runs from frame 0. Every strobe then carries a sample per
                       channel from a hash of channel and frame number, between -600 and
                       +600 around an offset of 300, -250, 420 and 150 for channels 0 to
                       3. Channel 1 is dead (DEAD_MASK0 = 0x2). Channel 3 has full-scale
                       samples in frames 6, 11 and 15, and channel 2 in frames 44 and 50,
                       where the DC correction clips, so SATURATION_COUNT2 and 3 must
                       read 2 and 3
Compounded line        Angle 0 (plain) and angle 1 (accumulating, frame end, sin(theta)
                       = 410/4096) of one RF line in slot 3 with the same settings, each
                       of 16 steps and 4 data beats, angle 1 triggered two periods after
                       the last step of angle 0. The memory answers angle 1's read of
                       data beat 1 with SLVERR. The testbench checks a single read burst
                       of the header and the four data beats at the block address, both
                       headers (READ_ERROR in the flags of angle 1 and no other flag),
                       STATUS (LINE_DONE and READ_ERROR), READ_ERROR_ADDR (the address
                       of beat 1), READ_ERROR_FIRING, WINDOW_ERROR_COUNT, LAST_FIRING and
                       STATE.FRAME. With IRQ_ENABLE set to READ_ERROR alone, ``irq_o``
                       must be low when the failing beat is handed over, high after the
                       line, and low again once READ_ERROR is cleared
=====================  ====================================================================

The model expects angle 0's own samples in its line. In angle 1's line it
expects the sum of both angles, except in beat 1, whose partial sums count as
zero, so that beat holds angle 1's own samples. The samples go through the
model's DC removal, which gives the frames that the ring holds.

The subordinate keeps the written beats in a 4 KB memory at 0x0004_0000 and
answers reads from it. Its ready and valid signals follow fixed patterns of
the cycle count, which are the same in both runs: AWREADY is high one cycle in
three, WREADY three in seven and ARREADY one in four, and a new B response
waits for one cycle in five and a new R beat for two in three. A valid that
meets a low ready must stay up with its fields unchanged, which every
``clk`` edge checks for AW, W and AR. In the last run AW waited 5 cycles, W 13
and AR 1, the same in both runs.

The two lines of this test are short to keep the netlist run short. The
elements sit at -4, -2, 0 and 2 samples (pitch 2), beam 0 on the axis and
beam 1 at 1 sample, with T0 = 0, T1 = dr = 0.5, n0 = 8, W = 2 and L = 9. The
build's smallest W + L is 9 (Delay generator specification, Timing). The four
taps of every pair at step j then lie between samples j + 2 and j + 8 of the
capture, and step j reads with sample j + 9 as the newest, so no tap leaves
the ring. APERTURE_MIN = 0x200 (h = 32 samples) puts the pairs on window
entries 25 to 33, which are the only ones written, with distinct weights. The
second descriptor is written while the first line runs.

Results
~~~~~~~

The last ``make gls``, on main with the Doppler ensemble, the trigger flag, the
APB bridge's registered start and mirror of the request phase, the reader's
cap and the descriptor table's write strobe, gave these results:

=======================================  ==================================================  ======================
Figure                                   Result                                              Target
=======================================  ==================================================  ======================
Netlist of the proof build               184,020 standard cells and 20 RAM macros            ``make gls-synth``
Tests on the netlist                     ``lines`` 5 of 5 and ``afe`` 3 of 3 pass, no        ``make gls-netlist``
                                         control output unknown at a checked edge
AXI write beats, netlist against RTL     21 of 21 (``lines``) and 10 of 10 (``afe``) equal   ``make gls``
                                         in address, data and strobes
Data beats against the reference model   16 of 16 (``lines``) and 8 of 8 (``afe``) equal,    ``make gls``
                                         in the RTL run and in the netlist run
Simulated time                           8.94 us (``lines``) and 2.50 us (``afe``)           ``make gls-netlist``
Wall time of the whole check             30 minutes, synthesis included                      ``make gls``
=======================================  ==================================================  ======================

The run went from a copy of main with the split of a small read buffer
between a member's history groups and its write bursts, at normal priority,
beside two whole-design syntheses for its first 15 minutes, and took
24 minutes. The run on the RTL before that split (184,145 cells, beside a
six-core and a two-core CI run) gave the same beat counts. The testbench's register map test now
expects the twelve IRQ_ENABLE bits of the Doppler ensemble and takes an
unmapped address at 0x0A0, because 0x0F0 became DOPPLER_COEF0. The runs on
release 1.0 (170,369 cells, 17 minutes), on the RTL before the descriptor
table's write strobe (183,346 cells, 20 minutes), on the RTL before raw channel capture
(183,429 cells, 28 minutes beside a whole-design synthesis and a CI run) and
on the RTL before its three fixes gave the same beat counts.

The RTL runs take under a second each. Their binary was also run by hand with
three more random initial states (``+verilator+seed+2`` to ``4``), which gave
the same beats in both tests. This is not part of ``make gls``.

Several cases still do not run on the netlist: WRITE_ERROR (a B with SLVERR or
DECERR), DECERR on a read, an error on a header read, ANGLE_SEQUENCE,
SATURATED, a compounded IQ line, OVERFLOW (the backpressure never fills the
output FIFO), alignment errors, test patterns other than the pseudo-random
one, triggers that overrun or find no free context, descriptor errors, window
errors, and resets in mid-traffic. The shipped builds (349,498 and 821,453
standard cells by ``make synth SYNTH_BUILD=small`` and ``SYNTH_BUILD=large``)
are not simulated as netlists.
