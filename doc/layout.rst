Layout
======

We lay out Unau-BF one unit at a time with the stock OpenROAD flow scripts
for ASAP7. Each unit is synthesized with the recipe of the Synthesis document,
then floorplanned, placed, clock-tree synthesized, routed and extracted as a
block of its own, with its ports as pins on the block edge. The whole design
is not laid out, because the large build is 1.2 million cells and the flow
needs about an hour for 30,000 cells and 18 GB for 60,000.

Every unit under 40,000 cells in the large build is laid out whole, at
``Cfg = UBF_LARGE``. A unit above that is laid out at a reduced size of its
own parameters, through a small harness in ``syn/pnr`` that sets them.

Running the flow
----------------

=================================  ===========================================================
Target                             Result
=================================  ===========================================================
``make pnr``                       Every unit of ``PNR_UNITS`` in turn, then the result table
``make pnr-unit UNIT=<module>``    One unit through the whole flow and the corner timing
``make gls``                       The proof build's netlist in Icarus, from X, with one test
=================================  ===========================================================

Both targets run outside CI. A unit runs with two threads (``PNR_JOBS``) and
its results go to ``$(BUILD)/pnr``. After the flow's last step,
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

=====================================  ================================================================
Setting                                Value
=====================================  ================================================================
``SYNTH_HDL_FRONTEND``, ``SYNTH_ARGS``  ``slang``, ``-noabc``
``CORNER``, ``CORNERS``                 ``WC``, ``WC BC``
``WC_LIB_FILES``, ``BC_LIB_FILES``      the platform's NLDM libraries of the corner and the macro libraries
``MACRO_PLACE_HALO``                    ``2 2``
``GDS_ALLOW_EMPTY``                     ``fake.*``, because the RAM macros have no layout
``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``  the macros of ``UBF_MACROS``
``CORE_UTILIZATION``, ``PLACE_DENSITY``  40 %, 0.5
=====================================  ================================================================

A unit can carry its own settings in ``syn/pnr/<unit>.mk`` and its own
harness in ``syn/pnr/<unit>.sv``. ``ubf_register_block`` is such a harness. It
holds ``ubf_apb_bridge`` and ``ubf_regs`` connected as in ``ubf_top``, so the
APB side and the register file are laid out together.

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
``rst_n``, ``presetn``              timed as inputs, with recovery and removal checks
Clocks                              propagated after clock-tree synthesis
==================================  ===========================================================

The Register specification allows any ratio between ``pclk`` and ``clk`` and
names no APB frequency, so the APB side is timed at the core clock. That
bounds every APB clock up to 600 MHz. Input and output delays are 20 % and 5 %
of the period. A port then stands for a register in the neighbouring unit
with 80 % of the cycle left inside this one, and the minimum delay keeps a
hold check on every port.

The only timing exception is the clock group:

=================================================  ===========================================================
Exception                                          Reason
=================================================  ===========================================================
``set_clock_groups -asynchronous clk pclk``        The clocks are unrelated. Only the APB bridge's stored
                                                   access and its phase bits cross, the phase bits through
                                                   ``ubf_sync`` and the access held stable while its
                                                   request is open (Register specification, APB bridge).
=================================================  ===========================================================

Results
-------

The figures below are printed by ``make pnr``, one row per unit, after
``make pnr-unit UNIT=<module>`` of each. Cells are the synthesized standard
cells without macros, as in the Synthesis document. Slack is the worst over
all paths of the unit at the corner, after routing, with parasitics from
OpenRCX.

RESULTS_TABLE

Units not laid out
------------------

NOT_RUN_TABLE

Known limits
------------

The platform's fast-corner SIMPLE library names its XOR, XNOR and half-adder
arcs differently from the slow-corner one, and OpenSTA warns for 28 arcs
(STA-1111) that it finds no match for them. Those arcs are then timed at BC
from the slow-corner tables, which are slower, so the BC hold slack of a path
through such a cell can be optimistic. The routed results above include this.

Pins are placed by the flow on all four edges of each block, in no order of
the top level, so a unit's wire lengths at its ports are not those of the
assembled chip.

Gate-level check
----------------

``make gls`` synthesizes the proof build (``ubf_top_proof``, 4 channels, 2
beams, 2 lanes) with ``syn/config.mk``, as ``make synth SYNTH_BUILD=proof``
does, and simulates its netlist ``1_2_yosys.v`` in Icarus 13 with the
platform's typical-corner cell models from ``$FLOW_HOME`` and our own RAM
macro models in ``dv/macros``. Cell delays are zero. The shipped builds are
too large to simulate at gate level in Icarus, so the proof build is the one
checked. The testbench ``dv/gls/tb_gls.sv`` is written for Icarus and carries
its own copies of the port layouts and register addresses.

The simulation starts with every flip-flop and RAM at X. Both resets fall
before the first clock edge. From the third ``pclk`` edge of the reset on,
every ``clk`` edge checks that AW and W valid, B and R ready, AR valid and
``irq_o`` are 0 or 1, and every ``pclk`` edge checks PREADY and PSLVERR. The
tests then run with the check left on:

========================  ===================================================================
Test                      Checks
========================  ===================================================================
Reset from X              Control outputs known from the reset on
Register map              Reset values of ID, CONFIG, CTRL, STATUS, IRQ_ENABLE, STATE (IDLE
                          set, FIRING clear), the counters, error captures and saturation
                          counts. Every read-write field with two patterns. Byte strobes, a
                          descriptor word, and PSLVERR with zero PRDATA for addresses that
                          the proof build lacks
Disabled trigger          A trigger with ENABLE clear sets TRIGGER_DISABLED, counts once,
                          raises ``irq_o`` and clears with STATUS
One firing                After a core reset alone, one descriptor, AFE strobes with zero
                          samples, RF mode and a trigger. The line block must be two data
                          beats of zero at block address + 16 and + 32 and then the header
                          beat, in INCR bursts of 16 bytes with every strobe set. The header
                          words, LINE_DONE, LAST_FIRING and STATE.FRAME are computed from the
                          Interface specification
========================  ===================================================================

STATE.IDLE and STATE.FIRING are the busy and idle indications that software
sees, so they are read over APB. The AXI subordinate of the testbench accepts
every request at once and answers each burst with OKAY.

``make gls`` passes. The netlist has 185,705 standard cells and 14 RAM
macros, no control output was unknown at any checked edge from the reset on,
and all four tests passed. Icarus took about 20 minutes for the 6.5 us of
simulated time on the shared machine.

The same testbench also builds against the RTL in Verilator, which is how it
was debugged. It passed there with four random initial states, but only the
netlist run is part of ``make gls``.
