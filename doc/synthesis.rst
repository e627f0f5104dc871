Unit synthesis results
======================

We synthesize every unit of the large build on its own, with the unit as the
top module and ``Cfg = UBF_LARGE``, and time the netlist with OpenSTA at the
slow ASAP7 corner (WC). The figures tell us where the cells go and which
pipeline stages are short of the 1,667 ps period. They are per unit and
before placement, so no wire delay, wire load or clock tree is included, and
they are not the result of ``make synth`` on the whole design.

How the figures are made
------------------------

One unit is measured with::

    make synth-unit UNIT=ubf_lane

The target runs the synthesis step of the stock OpenROAD flow with
``syn/unit_config.mk``, which has the settings of the full-design
configuration (slang front end, ``SYNTH_ARGS = -noabc``, hierarchical
synthesis, ``UBF_ASAP7_MACROS``, the ``fakeregfile_128x64`` and
``fakeram7_256x256`` macros, corner WC). It then prints the standard cells of
the flow's ``synth_stat.txt`` without the macros, and the worst setup slack
that OpenSTA finds on the synthesized netlist with the WC liberty files of the
flow and the macro libraries. Results go to ``build/synth_units``.

The constraints are in ``syn/unit_constraint.sdc``.

==========================  ==========================================
Constraint                  Value
==========================  ==========================================
``clk``                     1,667 ps (600 MHz)
``pclk``                    10,000 ps, asynchronous to ``clk``
Input and output delay      20 % of the period (max), 5 % (min)
``rst_n``, ``presetn``      not timed
==========================  ==========================================

Every input port is treated as a path from a register of the neighbouring
unit, which has 80 % of the period left inside this unit. Resets are left
out because their trees are not buffered before placement. Hold and the BC
corner were not checked.

The filter history of ``ubf_iq_demod`` (``history_q``, 16 x 15 entries of 26
bits) is a packed array, so that Yosys keeps it in flip-flops. As an unpacked
array it was inferred as a 6,240-bit memory, which the flow refuses.

Results
-------

Cells are standard cells without macros. The large-build column multiplies
them by the number of instances in ``ubf_top``. The worst path is the one with
the least setup slack, and a point ending in ``_i`` or ``_o`` is a port.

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
     - 59,440
     - 59,440
     - 0
     - 473
     - ``time_i`` to ``difference_q``
   * - ``ubf_channel_sum``
     - 1
     - 7,390
     - 7,390
     - 0
     - 831
     - ``partial_tag_q`` to ``beam_sum_o``
   * - ``ubf_iq_demod``
     - 1
     - 59,047
     - 59,047
     - 0
     - 427
     - ``coef_q`` to ``g_tap[0].u_mult/partial_q``
   * - ``ubf_output_writer``
     - 1
     - 12,699
     - 12,699
     - 12
     - 481
     - ``u_line_queue.read_pointer_q`` to ``burst_address_q``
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
     - 2,099,907
     - 144
     -
     -

No unit has a failing setup path at this stage. The tightest are
``ubf_delay_init`` (277 ps), ``ubf_beam_geometry`` (301 ps) and ``ubf_lane``
(337 ps), all in the first stage of a multiply or an adder chain fed from a
port. Their worst paths between registers of the unit itself have more room
(341 ps, 514 ps and 471 ps). These three are the ones to recheck once wires
are in.

The sum of the units is about 2.1 million cells, more than twice the 900,000
cells allowed for the large build, and the lanes are 88 % of it. The sum
leaves out the glue of ``ubf_top`` and any logic that constants from the top
level would remove.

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
