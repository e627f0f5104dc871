Layout
======

We lay out Unau-BF one unit at a time with the stock OpenROAD flow scripts
for ASAP7. Each unit is synthesized with the recipe of the Synthesis document,
then floorplanned, placed, clock-tree synthesized, routed and extracted as a
block of its own, with its ports as pins on the block edge. The whole design
is not laid out, because the large build is 1.2 million cells and the flow
needs about an hour for 30,000 cells and 18 GB for 60,000.

Every unit under 40,000 cells in the large build is laid out whole, at
``Cfg = UBF_LARGE``. A unit above that is to be laid out at a reduced size of
its own parameters, through a harness in ``syn/pnr`` that sets them. The
ingress is the only such unit, and it has not been run yet (see Units not laid
out below).

Running the flow
----------------

=================================  ===========================================================
Target                             Result
=================================  ===========================================================
``make pnr``                       Every unit of ``PNR_UNITS`` in turn, then the result table
``make pnr-unit UNIT=<module>``    One unit through the whole flow and the corner timing
``make gls``                       The proof build's netlist in Icarus, from X, with one test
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
==========================================  ===============================================================

A unit can carry its own settings in ``syn/pnr/<unit>.mk`` and its own
harness in ``syn/pnr/<unit>.sv``. No unit has one at present. The APB side
and the register file are laid out together as ``ubf_register_block``, the
RTL module that ``ubf_top`` instantiates for them.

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

``make pnr`` prints one row per unit with the synthesized standard cells
without macros (as in the Synthesis document), the macros, the worst setup
and hold slack at each corner after routing with parasitics from OpenRCX, the
router's DRC count and the unrouted nets.

One unit has been through the flow so far, on a machine shared with other
jobs. ``make pnr PNR_UNITS=ubf_axi_master`` prints:

=====================  ========  ======  ========  =======  ========  =======  ===  ========  ======
Unit                   Cells     Macros  WC setup  WC hold  BC setup  BC hold  DRC  Unrouted  Result
=====================  ========  ======  ========  =======  ========  =======  ===  ========  ======
``ubf_axi_master``     11,043    0       414.7     27.6     899.3     35.7     0    0         pass
=====================  ========  ======  ========  =======  ========  =======  ===  ========  ======

Slack is in picoseconds. The AXI master meets every pass criterion at both
corners with no timing exception of its own. The 11,043 cells are those of the
present recipe, against 6,147 in the unit table of the Synthesis document,
which was measured with the previous one. The block is 64 x 64 um and ends at
45 % utilization. The run took two hours, as follows:

==============================  ==========  ===================================================
Stage                           Time        Notes
==============================  ==========  ===================================================
Synthesis and floorplan         1 min
Placement                       7 min
Clock tree                      3 min
Global route                    28 min      19 min of it in pin access
Detailed route                  81 min      2,071, 126, 35 and 0 violations after the first
                                            four passes, 4.7 GB peak
Fill, extraction and reports    2 min
==============================  ==========  ===================================================

Detailed routing dominates, and pin access alone took 19 minutes, with the
machine's cores shared among several jobs. Scaled by cell count, which is
only an estimate, the 30,000-cell IQ demodulator would take about six hours
at the same load.

Units not laid out
------------------

The lane, the ingress, the compounding engine, the delay initialization and
the beam geometry are being redesigned, so their present RTL was not laid
out. The ingress is the one unit above 40,000 cells (54,251 in the unit
synthesis table) and will need a harness at a reduced channel count.

The cell counts are those of the unit table of the Synthesis document,
except ``ubf_register_block``, whose count is from ``make synth-unit
UNIT=ubf_register_block`` (worst slack 650 ps before placement).

========================  ==============  =================================================
Unit                      Cells (large)   Status
========================  ==============  =================================================
``ubf_lane``              29,012          Not run, being redesigned
``ubf_ingress``           54,251          Not run, being redesigned, above 40,000 cells
``ubf_compound``          not measured    Not run, being redesigned
``ubf_delay_init``        31,683          Not run, being redesigned
``ubf_beam_geometry``     22,305          Not run, being redesigned
``ubf_channel_sum``       7,025           Running when this was written
``ubf_output_writer``     13,038          Queued
``ubf_register_block``    18,468          Queued, ``ubf_regs`` with ``ubf_apb_bridge``
``ubf_sequencer``         22,190          Queued
``ubf_iq_demod``          30,126          Queued
========================  ==============  =================================================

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
channels, 2 beams, 2 lanes), and compares what the two write to memory. Each
step is a target of its own:

======================  ==========================================================================
Target                  Step
======================  ==========================================================================
``make gls-rtl``        The testbench on the RTL in Verilator, from a random initial state, and
                        its two data lines against the reference model
``make gls-synth``      Synthesis of the proof build with ``syn/config.mk``, as ``make synth
                        SYNTH_BUILD=proof`` does, and the netlist's cell count
``make gls-netlist``    The testbench on the netlist ``1_2_yosys.v`` in Icarus 13, with the
                        platform's typical-corner cell models from ``$FLOW_HOME``, our RAM macro
                        models in ``dv/macros`` and zero cell delays
======================  ==========================================================================

Both simulations write every AXI write beat (address, data and strobes) to
``beats.txt``. ``dv/gls/compare_beats.py`` then compares the two files beat
by beat, and ``dv/gls/model_lines.py`` checks the data beats of the netlist's
two data lines against the fixed-point twin of the reference model, which
gives the integers that the specification's roundings produce. The target
fails on a missing file, a line it cannot parse, a count other than 21 beats
or any difference. The testbench itself carries its own copies of the port
layouts and register addresses, because it is written for Icarus.

The simulation starts with every flip-flop and RAM at X, and both resets
fall before the first clock edge. From the third ``pclk`` edge of the reset
on, every ``clk`` edge checks that AW and W valid, B and R ready, AR valid
and ``irq_o`` are 0 or 1, and that the AW fields, WSTRB and WLAST are known
while their valid is high. Every ``pclk`` edge checks PREADY and PSLVERR. The
block has no busy or idle pin. Software sees busy and idle as STATE.FIRING
and STATE.IDLE, so they are checked on every read of STATE in the tests
below (six reads, one of them during a firing), where an X fails the
comparison.

``pclk`` runs at the ``clk`` rate (600 MHz), with every edge 400 ps away from
a ``clk`` edge. Zero-delay cell models resolve two clocks that rise in the
same time step in either order, which the RTL does not, so with coincident
edges a crossing could land one cycle apart in the two runs and move a
trigger into another sample period. The fast ``pclk`` also shortens the
netlist run, in which the APB accesses of the register test take a large
share of the time.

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

Every burst must be INCR with 16-byte beats, every strobe set and WLAST on
the burst's last beat. The AXI subordinate of the testbench accepts every
request at once and answers each burst with OKAY.

The data lines need the delays to stay inside the proof build's 32-sample
ring. The elements sit at -16, -8, 0 and 8 samples (pitch 8), beam 0 on the
axis and beam 1 at 4 samples. With T0 = 0, T1 = dr = 0.5 and n0 = 24 every
delay at step j lies between 12 + j and 23.3 + j samples, and L = 32 leaves
about eight samples to each end of the ring. APERTURE_MIN = 0xFFF gives g =
2^-8 (Interface specification, Apodization), so the pairs take window
entries 29 to 33, which hold distinct weights. The periods of the two
triggers go from the testbench's log to the model.

Results of the last run:

=======================================  ==================================================  ======================
Figure                                   Result                                              Target
=======================================  ==================================================  ======================
Netlist of the proof build               182,470 standard cells and 17 RAM macros            ``make gls-synth``
Tests on the netlist                     5 of 5 pass, no control output unknown at a         ``make gls-netlist``
                                         checked edge
AXI write beats, netlist against RTL     21 of 21 equal in address, data and strobes         ``make gls``
Data beats against the reference model   16 of 16 equal, in the RTL run and in the netlist   ``make gls``
                                         run
Simulated time                           8.57 us                                             ``make gls-netlist``
Wall time on the shared machine          synthesis 16.7 minutes, Icarus 0.7 minutes to       ``make gls``
                                         compile and 19.3 minutes to simulate
=======================================  ==================================================  ======================

The synthesis time is that of a separate run of the same flow step, because
the flow found its netlist up to date in the timed ``make gls``. The RTL run
takes under a second. Its binary was also run by hand with three more random
initial states (``+verilator+seed+2`` to ``4``), which gave the same 21
beats. This is not part of ``make gls``.

The data lines check every data beat of two lines exactly, but they cover
RF and IQ output of the test pattern only. AFE samples other than zero, DC
removal, the dead-element mask, compounding reads, AXI error responses and
backpressure are not exercised at gate level, and the shipped builds (about
435,000 and 881,000 cells) are not simulated as netlists.
