Synthesis and layout
====================

Quilty-DPC is synthesized for ASAP7 with the stock OpenROAD flow, which runs Yosys with the
slang front end, and the netlist is timed with OpenSTA at the slow (SS) and fast (FF) corners.
Each of the eleven units of ``qd_top`` is kept as a module of its own through synthesis, so
that cells, flops, area and the worst path can be given per unit. Inside a unit everything is
flattened. The two bank stores of ``qd_regs`` are the only macros.

Running the flow
----------------

``FLOW_HOME`` must point to the ``flow`` folder of the OpenROAD flow. Every output goes to
``build/``.

=============================  ===================================================================
Command                        Result
=============================  ===================================================================
``make synth``                 Synthesis of ``qd_top``, OpenSTA at SS and FF, and the summary in
                               ``build/flow/synth_summary.txt``
``make pnr``                   Layout of each layout unit in turn, in ``build/pnr``
``make pnr PNR_UNIT=phase``    Layout of one layout unit (the name without ``qd_``)
``FLOW_CORES=2``               Threads given to ``make synth`` (default: every core)
``PNR_JOBS=1``                 Layout units run at once by ``make pnr`` (default: 2)
``PNR_CORES=4``                Threads given to each layout unit (default: the cores over
                               ``PNR_JOBS``)
=============================  ===================================================================

``make synth`` takes 20 to 30 minutes and 1.2 GB, so it is not part of CI. Nearly all of it is
Yosys, which needs about 16 minutes of processor time. It prints the per-unit table and the
slack of both corners. It fails when the statistics report or a timing log lacks a section that
it needs, when the units do not add up to the design total, or when the setup slack is negative
at either corner. The full timing reports are in ``build/flow/sta_SS.log`` and
``build/flow/sta_FF.log``.

Flow settings
-------------

The settings are in ``syn/config.mk`` and are shared by synthesis and every layout run.

===========================================  ==========================================================
Setting                                      Reason
===========================================  ==========================================================
``SYNTH_HDL_FRONTEND = slang``               Reads the SystemVerilog as written
``SYNTH_ARGS``, ``ADDER_MAP_FILE``           ``-noabc`` and empty, the platform settings known to
                                             work
``SYNTH_CANONICALIZE_TCL``                   ``syn/keep_units.tcl`` marks the eleven units of
                                             ``qd_top`` with ``keep_hierarchy`` and fails if one is
                                             missing
``SYNTH_OPT_HIER = 1``                       Constants and unused ports still cross the kept
                                             boundaries
``VERILOG_DEFINES``                          ``QD_ASAP7`` maps the bank stores to fakeram macros,
                                             ``QD_NO_ASSERT`` drops the assertions
``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``     ``fakeram7_2048x39`` (matrix store) and
                                             ``fakeram7_256x32`` (offset store)
``CORNERS = WC BC``                          Slow and fast libraries for the layout
``HOLD_SLACK_MARGIN = 10``                   Hold is repaired to 10 ps, because repair works
                                             on estimated parasitics and the extracted ones
                                             after routing can take a few picoseconds off
                                             (see `Hold after the clock tree`_)
``*_CTS_TCL``, ``*_GLOBAL_ROUTE_TCL``        ``syn/macro_hold.tcl`` repairs the paths into a
                                             macro 30 ps further (see `Layout`_)
``CORE_ASPECT_RATIO = 2``                    For ``qd_regs`` only, whose matrix store macro
                                             does not fit a square core (see `Layout`_)
===========================================  ==========================================================

The flow's own hierarchical option (``SYNTH_HIERARCHICAL``) keeps every module above a size,
including the channels and queues inside ``qd_dpwm``, and its ``SYNTH_KEEP_MODULES`` list takes
the module names before elaboration. The slang front end names each module after its instance
(``qd_sample$qd_top.u_sample``), so the units are marked by the canonicalize hook instead.

Constraints
-----------

``syn/constraint.sdc`` serves ``qd_top`` and every unit. It sets one 480 MHz clock on
``clk_i`` (2,083 ps) with 50 ps of uncertainty. The synchronous inputs are the APB, ADC,
tracking and reset pins of ``qd_top`` and every input of a unit. The asynchronous inputs are
``en_i``, ``ocp_cmp_i``, ``zcd_cmp_i``, ``ovp_cmp_i`` and ``inv_strobe_i``, which exist only
on ``qd_top`` and, for ``inv_strobe_i``, on ``qd_sample``.

=====================  ============  ============
Ports                  Max delay ps  Min delay ps
=====================  ============  ============
Synchronous inputs     600           50
Asynchronous inputs    0             0
All outputs            600           0
=====================  ============  ============

The delays of the synchronous inputs and of every output are given against the clock pin of
one register of the design (``-reference_pin``), the first register clock pin in name order. The
register that drives or samples such a port in the assembled block is on the same clock tree, so
after clock tree synthesis the port is timed as if it were launched or captured at the insertion
delay of the tree at that corner. Against ``clk_i`` itself, an input would arrive one insertion
delay early (too early for hold, with time to spare for setup) and an output the reverse. The
clock uncertainty covers the skew between that register and the others. With an ideal clock the
reference adds nothing, so synthesis timing does not depend on it. The asynchronous inputs keep
their delays against ``clk_i``, because no register of the block launches them.

An output must hold for the 50 ps that an input is assumed to hold. The hold check of an output
adds the 50 ps of clock uncertainty, so the minimum output delay is 0 ps. With the former
-50 ps an output had to hold for 100 ps, which counted the uncertainty of a path between two
units twice.

The timing exceptions and their reasons are as follows.

* The hold check of an asynchronous input is false. The pin can change at any time, and its
  synchronizer absorbs that.
* Paths from ``rst_ni`` of ``qd_top`` are false, because the pin is released through the reset
  synchronizer. A unit's ``rst_ni`` is that synchronized reset and is timed as a synchronous
  input against the reference register, like the other inputs.
* Before placement, ``syn/sta.tcl`` also sets the recovery and removal checks of the flops
  false, because the reset net is not buffered yet. The layout times them.

Results
-------

Every figure in this section was measured by ``make synth``. The timing is taken before
placement with an ideal clock and no wire parasitics, so it is optimistic, and the hold slack is
not meaningful until the clock tree is built.

=================  =======  ======  =========  =========  ==============
Unit               Cells    Flops   Area um2   Flop um2   Worst setup ps
=================  =======  ======  =========  =========  ==============
``qd_sample``       26,482   4,481    3,916.0    1,698.7           810.4
``qd_comp``         21,001   1,775    2,744.4      672.5           587.8
``qd_dpwm``         52,986   7,112    7,406.6    2,696.0           730.8
``qd_regs``         21,816   3,583    2,977.7    1,348.4           626.3
``qd_telem``        14,541   1,125    1,803.4      426.5           808.9
``qd_fault``        11,242   1,090    1,474.0      413.2           762.4
``qd_seq``           5,118     684      733.2      259.3           809.9
``qd_transient``    20,412   1,688    2,665.4      639.9           608.5
``qd_phase``         9,589     805    1,234.4      305.2           597.0
``qd_matrix``       41,752   3,431    5,300.5    1,300.6           372.5
``qd_offset``       24,334   3,292    3,377.1    1,247.9           605.2
``qd_top`` glue      7,716     683    1,004.5      258.9           625.5
Total              256,989  29,749   34,637.2   11,267.1
=================  =======  ======  =========  =========  ==============

The table counts standard cells only. The worst setup path of a unit is the worst path that
ends in it. No latch is inferred. The ``qd_top`` glue holds the diode-emulation duty unit of
``qd_phase`` (``qd_phase_duty``), which ``qd_top`` instantiates beside the compensator.

The Vin ratio and slope tables of ``qd_comp`` are constant arrays that Yosys reads as ROMs of
4,608 and 4,096 bits. The flow refuses memories over ``SYNTH_MEMORY_MAX_BITS``, 4,096 bits by
default, so ``syn/config.mk`` raises it to 8,192. The tables map to logic, and every RAM of the
design goes through ``qd_ram_1p`` and its macro.

=====================  =====  ===========  ========
Macro                  Count  Unit         Area um2
=====================  =====  ===========  ========
``fakeram7_2048x39``   1      ``qd_regs``   3,353.9
``fakeram7_256x32``    2      ``qd_regs``     688.0
=====================  =====  ===========  ========

With the macros, the design has 256,992 cells and 38,679.0 um2.

======  ===============  ==============  ========  ===============
Corner  Worst setup ps   Setup TNS ps    Failing   Worst hold ps
======  ===============  ==============  ========  ===============
SS      372.5            0.0             0         -18.9
FF      1,041.5          0.0             0         -30.6
======  ===============  ==============  ========  ===============

No endpoint has less than 10% of the period (208.3 ps) of setup slack, so no path is named for
that reason. With an ideal clock the hold figures only show where hold repair will add delay
after the clock tree.

Worst path per unit
~~~~~~~~~~~~~~~~~~~

=================  ========  ======================================  ======================================
Unit               Slack ps  Start                                   End
=================  ========  ======================================  ======================================
``qd_matrix``      372.5     row mean multiplier                     row integrator update
                                                                     (``write_update_o``)
``qd_comp``        587.8     ``qd_transient`` ``state_q``            first stage of the duty word
                                                                     multiplier (``u_scale``)
``qd_phase``       597.0     ``qd_regs`` active configuration        ``total_o``
``qd_offset``      605.2     check ``place_phase_q``                 check ``start_1q``
``qd_transient``   608.5     load ``dead_avg_q``                     first stage of the dead-time
                                                                     multiplier (``u_dead_mul``)
``qd_top`` glue    625.5     ``qd_seq`` ramp ``vref_o``              reference multiplier of
                                                                     ``qd_phase_duty``
``qd_regs``        626.3     ``psel_i``                              fault log ``entry_q``
``qd_dpwm``        730.8     planner ``seq_index_q``                 planner ``product_q``
``qd_fault``       762.4     ``qd_regs`` active configuration        saturation ``limit_q``
``qd_telem``       808.9     ``low_part_q``                          ``lower_q``
``qd_seq``         809.9     ``qd_sample`` Vout filter               window ``sum12_o``
``qd_sample``      810.4     ``qd_regs`` active configuration        ``u_sched.extra_q``
=================  ========  ======================================  ======================================

The worst path of ``qd_comp`` starts at the state register of ``qd_transient``, which drives
``pin_i``, and runs through the operand select into the duty word multiplier.

Pipelining
~~~~~~~~~~

A unit with less than 500 ps of setup slack at SS before placement is pipelined, because
``qd_phase`` lost about 470 ps between synthesis and routing. The run above leaves ``qd_matrix``
127.5 ps below that line, on the path from the mean multiplier of the row into the register of
the integrator update (``new_trim_q``, named after ``write_update_o`` in the netlist because it
now drives that port of ``qd_matrix_row``). The previous run gave the unit 475.7 ps, on the step
path, before the clamp of the update moved from ``qd_matrix_row`` to ``qd_matrix_ctrl``. The
logic of the path did not change with that move, and the cause of the loss has not been found.
The path has not been pipelined. The routed layout of ``qd_matrix_row`` passes with 36.1 ps at
SS (see `Layout results`_). The table gives the earlier changes.

=================  ================  ================  ==========================================
Unit               Slack before ps   Slack after ps    Change
=================  ================  ================  ==========================================
``qd_matrix``      478.8             597.9             The rounding add and the gain shift of the
                                                       step take a clock each, the shift and its
                                                       rounding half are registered, and the
                                                       reciprocal of the set is registered ahead
                                                       of the mean and share multiplies
``qd_transient``   487.5             734.0             The Vin gain is registered in
                                                       ``qd_transient_load`` ahead of the
                                                       dead-time multiplier
=================  ================  ================  ==========================================

The worst path of ``qd_matrix`` ran from the gain shift of the active configuration through the
33-bit rounding add and the shift into the step register. The extra stage makes the row one clock
longer, so ``trim_o`` changes 22 clocks after a row is accepted instead of 21. The matrix
document gives the new clock of every step. The worst path is now the rounding add itself.

After the run above, ``qd_matrix`` gained the blend stage and the integrators of its
proportional-integral trims (see the matrix document, Choosing the gain). The step product grows
to 41 bits and the integrators, their mean and the step share to 24, 25 and 29 bits. The unit
alone was synthesized with the synthesis step of ``make pnr``, while it was one layout unit
(41,613 cells), and timed with ``syn/sta.tcl`` before placement. A 41-bit rounding add of the step left +427.7 ps
at SS, so the step is now shifted by ``sh - 1`` and then incremented and halved, which gives the
same result. With that change the worst register-to-register path at SS has +496.9 ps, from the
reciprocal of the set into the first stage of the share multiplier, followed by the mean
multiplier (+507.4 ps) and the sum of the new integrators (+509.0 ps). The worst path of the unit
alone starts at the ``trim_limit_i`` port with its input delay and ends in the clamp of the
write-back (+336.9 ps at SS, +906.6 ps at FF, hold -18.9 ps and -19.2 ps before the clock
tree). In ``qd_top`` that input comes from a configuration register. The share multiplier lies
3.1 ps below the 500 ps line above when the unit was synthesized alone. Neither path has been
pipelined.

The worst path of ``qd_transient`` started at the gain register of ``qd_comp``, which feeds the
output, limit and dead-time multipliers, and about 300 ps of the path were spent in its buffer
tree. With the local register the load term follows the gain of four clocks before instead of
three, as the transient document states. Nothing else in the unit moves. The worst path of the
unit is now inside the current balance, at 734.0 ps.

Between the first two runs only ``qd_matrix`` changed, yet the cells of ``qd_sample``,
``qd_telem`` and ``qd_transient`` moved by up to 2.4% and the slack of ``qd_transient`` fell from
560.9 ps to 487.5 ps. A unit that is less than about 100 ps above the line can therefore fall below it in
the next run. ``qd_comp``, ``qd_offset``, ``qd_phase`` and ``qd_transient`` are between 580 and
610 ps.

Area
----

The per-unit table and the register names of the netlist show where the area goes. Cell counts
of submodules below are Yosys generic gates from a separate run of the unit with its hierarchy
kept, so they give shares, not ASAP7 cells.

* ``qd_offset_check`` held 72 parallel subtractors of 17 bits and 2,376 distance flops until
  it was made serial (27,773 ASAP7 cells alone). It now checks one phase pair and edge pair
  per clock over 80 clocks, because a candidate is decided once a trial, and ``qd_offset`` is
  23,985 cells in ``qd_top``.
* The six channels are 39,546 of the 47,473 generic cells of ``qd_dpwm`` (83%), 6,591 each.
  The two edge queues of a channel are 2,060 of them, with 122 flops per queue.
* The clean Vout code is kept three times in a window of the last twelve samples with its own
  running sum: ``qd_comp_window`` (132 flops), ``qd_seq_window`` (192 flops, 16 samples) and
  ``qd_transient_error`` (144 flops). One window with the two sums would serve all three.
* ``qd_matrix_ctrl`` keeps a snapshot of all six current sums for each phase (``snap_sums_q``,
  396 flops). One row is computed at a time, so a single snapshot is enough if a row always ends
  before the next phase's peak sample.
* The on-times and expected slopes of the six phases are registered again in ``qd_fault``
  (``u_sat.on_q``, ``u_sat.slope_q``, 96 flops each) and in ``qd_offset_check``
  (``on_time_q``, 96 flops).

The configuration registers of ``qd_regs`` (``shadow_q`` and ``active_word_o``, 1,166 flops
each) and the 16-entry fault log (672 flops) are as specified and are not counted as waste.

Layout
------

The requirements allow a layout of the whole block only up to 40,000 cells. Past that, the
block is taken at reduced sizes or unit by unit, from one configuration and one SDC. At
256,992 cells ``qd_top`` is more than six times the limit, and a reduced size would change the
phase count that every unit is built around, so the layout is run unit by unit. ``make pnr`` runs
the stock flow on each of the 16 layout units below with ``syn/config.mk`` and
``syn/constraint.sdc``, setting only ``DESIGN_NAME``.

Two units of ``qd_top`` are over the limit (``qd_dpwm`` 52,986 cells and ``qd_matrix`` 41,752 in
``make synth``) and are laid out by their submodules, which hold all of their logic. ``qd_dpwm`` is
``qd_dpwm_core`` (timebase, edge planner and duty path) and six copies of ``qd_dpwm_channel``.
``qd_matrix`` is ``qd_matrix_window`` (window sums of the phase currents and their mean
multipliers), ``qd_matrix_ctrl`` (row issue, snapshots, clamp, integrators, trims and late flags),
``qd_matrix_bank`` (working bank and load engine) and ``qd_matrix_row`` (row pipeline).
``qd_phase_duty``, which ``qd_top`` instantiates beside ``qd_phase``, is a layout unit of its own.

====================  ========================================================  ========
Layout unit           Covers                                                       Cells
====================  ========================================================  ========
``qd_regs``           The whole unit with its three macros                        21,801
``qd_offset``         The whole unit                                              24,390
``qd_comp``           The whole unit                                              20,959
``qd_transient``      The whole unit                                              20,229
``qd_matrix_row``     Row pipeline of ``qd_matrix``                               25,065
``qd_telem``          The whole unit                                              15,049
``qd_dpwm_core``      Timebase, edge planner and duty path of ``qd_dpwm``         11,853
``qd_sample``         The whole unit                                              26,047
``qd_matrix_window``  Window sums and means of ``qd_matrix``                      11,750
``qd_dpwm_channel``   One of the six channels of ``qd_dpwm``                       7,119
``qd_phase_duty``     Diode-emulation duty unit                                    7,347
``qd_phase``          The whole unit                                               9,640
``qd_fault``          The whole unit                                              10,752
``qd_seq``            The whole unit                                               5,351
``qd_matrix_ctrl``    Row issue, clamp, integrators and trims of ``qd_matrix``     4,800
``qd_matrix_bank``    Working bank and load engine of ``qd_matrix``                2,840
====================  ========================================================  ========

The cells are those of the flow's synthesis of the unit alone, the first step of ``make pnr``. A
unit can count more cells alone than inside ``qd_top`` (``qd_matrix_bank`` 2,840 against about
1,100), because inside ``qd_top`` constants and unused ports cross the kept boundaries.

The glue of ``qd_top`` is in no layout unit: the reset synchronizer, the five input
synchronizers, the kill register of the fault release and the gates that combine the control
words of the units. It is timed only by ``make synth``, before placement, and the reset tree
that it drives into every unit is never built.

For each layout unit, ``make pnr`` synthesizes the unit alone and fails it if it has more than
40,000 cells. It then runs the flow to the final stage and times the routed netlist with its
extracted parasitics and propagated clock at SS and FF in ``syn/sta.tcl``, and
``syn/layout_check.py`` judges the figures. A unit passes when every check below holds.

* Detailed routing completes with no violation.
* Every net with a load has extracted parasitics. A net that is left open has none, and
  ``syn/sta.tcl`` counts such nets when it reads the SPEF file.
* Every cell links to a library cell, and ``check_setup`` finds no unconstrained endpoint, no
  unclocked register, no input without a delay, no combinational loop and no extra clock.
* Each corner has timed paths, and the setup and hold slack are not negative at either corner.

The net counts of the global and detailed router are printed but not compared, because the
repair after global routing inserts and removes buffers. ``make pnr`` runs every unit even when
one fails, prints the result line of each unit and the count of passed and failed units, and
fails if any unit failed or left no result. ``make pnr PNR_UNIT=<unit>`` runs one unit (the
name without ``qd_``), and the summary then names the units that the run left out.

The units run ``PNR_JOBS`` at a time (2 by default), the largest first, on an equal share of the
cores. Detailed routing is the largest step. It peaked at 11.6 GB for ``qd_regs``, 10.4 GB for
``qd_sample`` and 9.3 GB for ``qd_offset``, so two units at once need about 22 GB. On a machine with
less memory, set ``PNR_JOBS=1``.

Two settings of ``syn/config.mk`` serve single units.

* The matrix store macro of ``qd_regs`` (``fakeram7_2048x39``) is 20.3 um wide and 166.6 um tall.
  At 40% utilization the square core of ``qd_regs`` is 133 um on a side, which the floorplan
  refuses (``IFP-0002``). ``qd_regs`` therefore gets a core twice as tall as it is wide, with the
  same utilization.
* The hold repair of clock tree synthesis and of global routing aims 30 ps further on every path
  into a macro. ``syn/macro_hold.tcl`` raises the hold uncertainty at the clock pins of the macros
  from 50 ps to 80 ps before each repair and removes it afterwards, so the SDC that the flow writes
  for the next step and the sign-off timing are unchanged. The hook changes nothing in a unit
  without a macro.

The first layout of ``qd_regs`` ended with about 40 paths from the two load ports to data,
address and enable pins of the store macros below zero at FF (-10.4 ps at the worst, from
``offset_load_i`` to ``wd_in[21]`` of an offset store macro). Repair after global routing had left
them at its 10 ps margin, so these paths lost up to 20.4 ps between the estimated and the
extracted parasitics, while other paths lose up to about 7 ps. A larger margin for every path
would run into the buffer limit of ``repair_timing`` (see `Hold after the clock tree`_). With the
extra margin on the input paths only, the second layout ended with -4.5 ps on six paths from
registers into the offset store macros (``u_apb.wdata_o[29]`` to ``wd_in[29]`` at the worst), so
the extra margin now covers every path into a macro.

Layout results
~~~~~~~~~~~~~~

Every figure in this table was measured by ``make pnr PNR_UNIT=<unit>``, with the unit named in
the first column. The setup and hold slack come from the timing of the routed netlist with its
extracted parasitics in ``syn/sta.tcl``. Hold buffers are those that repair inserted after the
clock tree. Cells are the standard cells after layout and nets those routed in detail.

====================  ======  ========  ======  ===============  ==============  ============  ======
Unit                  Cells   Area um2  Nets    Setup SS, FF ps  Hold SS, FF ps  Hold buffers  Result
====================  ======  ========  ======  ===============  ==============  ============  ======
``qd_regs``           31,775  3,649.2   30,415  275.9, 834.0     36.4, 6.2       4,230         Pass
``qd_offset``         33,603  3,998.8   33,099  47.2, 512.2      21.2, 4.3       4,812         Pass
``qd_comp``           25,204  3,010.5   24,559  61.9, 762.9      22.0, 3.7       1,495         Pass
``qd_transient``      24,467  2,917.9   24,192  203.8, 838.5     18.9, 7.7       1,649         Pass
``qd_matrix_row``     29,629  3,331.6   29,339  36.1, 677.1      38.4, 2.9       1,612         Pass
``qd_telem``          17,987  2,064.5   17,399  574.2, 1,076.1   30.8, 8.7       870           Pass
``qd_dpwm_core``      17,160  2,085.9   16,636  216.4, 851.4     21.2, 5.7       2,362         Pass
``qd_sample``         37,657  4,655.0   36,998  165.9, 807.8     20.2, 5.3       5,581         Pass
``qd_matrix_window``  12,982  1,466.4   12,501  577.1, 1,065.7   20.9, 8.9       501           Pass
``qd_dpwm_channel``   9,099   1,099.8   8,773   148.5, 784.2     22.0, 7.7       751           Pass
``qd_phase_duty``     9,051   1,065.6   8,670   175.6, 829.5     28.9, 8.0       761           Pass
``qd_phase``          11,961  1,379.3   11,710  61.5, 646.0      16.9, 7.5       793           Pass
``qd_fault``          14,373  1,661.1   14,586  125.4, 798.5     19.8, 6.2       1,515         Pass
``qd_seq``            7,189   873.5     7,350   407.3, 933.8     35.1, 7.0       662           Pass
``qd_matrix_ctrl``    7,459   839.3     7,739   63.5, 449.4      10.3, 7.6       986           Pass
``qd_matrix_bank``    5,096   553.0     4,814   603.5, 724.2     33.6, 8.5       809           Pass
====================  ======  ========  ======  ===============  ==============  ============  ======

``qd_regs`` passed on its third layout, with the extra hold margin on every path into a macro
(see `Layout`_). Its first two layouts failed hold at FF by 10.4 ps and 4.5 ps.

The layouts of ``qd_regs``, ``qd_sample``, ``qd_matrix_row``, ``qd_matrix_ctrl``, ``qd_telem``,
``qd_dpwm_core``, ``qd_dpwm_channel`` and ``qd_phase_duty`` were run on the RTL and flow settings
as they are now. Those of ``qd_offset``, ``qd_comp``, ``qd_transient``, ``qd_matrix_window``,
``qd_matrix_bank``, ``qd_phase``, ``qd_fault`` and ``qd_seq`` were not run again after the last
changes. Their own RTL has not changed since, but the package has gained the width and type of the
matrix update, and the flow has gained the macro hold hook, which does nothing in a unit without a
macro. ``qd_offset`` was laid out before ``qd_matrix`` was split, and ``qd_matrix_window`` and
``qd_matrix_bank`` before the clamp moved from ``qd_matrix_row`` to ``qd_matrix_ctrl``. Every
layout that ran before the present sign-off scripts was timed again with the present
``syn/sta.tcl`` and ``syn/layout_check.py``, the commands that ``make pnr`` runs after the flow,
which gave the same slack and found no unconstrained or unclocked check. ``qd_phase``,
``qd_fault``, ``qd_seq``, ``qd_dpwm_channel``, ``qd_dpwm_core``, ``qd_phase_duty`` and ``qd_telem``
gave exactly the figures of their layouts before these changes, so the flow repeats a run of
unchanged input.

The thinnest setup slack at SS is that of ``qd_matrix_row`` (36.1 ps), ``qd_offset`` (47.2 ps),
``qd_phase`` (61.5 ps), ``qd_comp`` (61.9 ps) and ``qd_matrix_ctrl`` (63.5 ps). Each of these
paths starts at an input port with its 600 ps input delay (``integ_i``, ``cfg_i``,
``duty_min_i``, ``enable_i``), which in ``qd_top`` is driven by a register of ``qd_regs`` or, for
``integ_i``, of ``qd_matrix_ctrl``. In ``qd_matrix_ctrl`` the path runs through the row issue from
``enable_i`` to ``issue_sums_o``, so it is timed against both port budgets. The worst hold slack
at FF lies between 2.9 ps and 8.9 ps on every unit, so routing took up to 7.1 ps from the 10 ps
that repair left.

Before the clamp of the row update moved to ``qd_matrix_ctrl``, ``qd_matrix_row`` failed setup
at SS by 261.9 ps, on the path from ``limit_i`` through the clamp to the update output. The clamp
compared a registered update with the trim limit and fed the integrators of ``qd_matrix_ctrl``,
so in the unit layout it ran from an input to an output against both port budgets. The row now
hands the unclamped update to ``qd_matrix_ctrl``, which clamps it ahead of its integrators with
the same clocks. A Yosys equivalence check of ``qd_matrix`` before the split against the present
units, with ``qd_mul_2s`` and ``qd_matrix_bank`` kept as black boxes on both sides
(``equiv_make``, ``equiv_struct``, ``equiv_simple``, ``equiv_induct``), proved all 4,425
``$equiv`` cells, and four deliberate faults in copies of the new units each made it fail. The
check was run by hand, and its script is not part of the repository.

Hold after the clock tree
~~~~~~~~~~~~~~~~~~~~~~~~~

The layout of ``qd_phase`` used to stop after clock tree synthesis. With the port delays given
against ``clk_i``, 361 endpoints failed hold with -125.5 ps at the worst and -14,650 ps of hold
TNS. Hold repair stopped at its buffer limit (``RSZ-0060``) after 597 buffers with -33.0 ps
left, so routing was never reached.

Of the 361 endpoints, 194 were removal checks of the reset pins, 155 were data pins fed from an
input and 12 were paths between two registers (counted by OpenSTA after the clock tree of a
later placement of the same netlist, with the old port delays put back). At SS the tree delivers the rising clock edge to
the registers 63 ps to 134 ps after ``clk_i``, but a port delay given against ``clk_i`` launches
at 0 ps. The reset therefore reached ``raised_level_q`` at 105.2 ps, while removal required
230.7 ps (clock at 133.4 ps, 50 ps of uncertainty and 47.3 ps of removal time). The same offset
gave every input one insertion delay of setup time to spare, and took it from every output.

With the port delays given against the reference register (see `Constraints`_), the same
placement had 32 endpoints below zero after the tree: 3 reset pins, 14 outputs and 15 paths
between two registers. Repair fixed them with 49 buffers. The routed layout then passed setup
but ended with -1.4 ps of hold slack at FF, on the path from ``raised_level_q`` to ``shed_q``,
which repair had left at +0.1 ps after the tree with estimated parasitics. Hold is therefore
repaired to a margin of 20 ps.

With that margin ``qd_phase`` passed (setup 88.3 ps at SS, hold 16.3 ps at FF), but
``qd_dpwm_timebase`` stopped after the tree. It has 90 output bits, and with the minimum output
delay still at -50 ps every one of them had to hold for 100 ps after the clock at the reference
register. Repair found 257 endpoints below the margin, -43.1 ps at the worst on ``timebase_o``,
and reached the buffer limit after 278 buffers with -4.3 ps left. That demand counted the clock uncertainty twice, and the
minimum output delay was set to 0 ps as described under `Constraints`_.

The margin was later lowered to 10 ps, because ``qd_fault`` could not be repaired to 20 ps.
Its repair stopped at the buffer limit of ``repair_timing`` (``RSZ-0060``), which the flow
leaves at the default of 20% of the instances. The clock uncertainty of 50 ps applies to hold
checks too, so at FF a path must be 50 ps plus the hold time of the flop long. A flop that keeps
its value through its enable select feeds itself through one gate with no skew, and such a
loop is left between -12 ps and 20 ps of hold slack. After the clock tree of ``qd_fault`` and
before repair, 1,083 endpoints were below 20 ps and 683 of them were such loops. At FF, repair
to 20 ps had to add 20,576 ps of delay in all, and repair to 10 ps half of that (10,288 ps). The
layouts repaired to 20 ps ended 3.8 ps to 5.7 ps below the margin at FF after routing, so 10 ps
still covers the difference between estimated and extracted parasitics.

No timing exception was added for these paths.

Note that a layout unit sees its neighbours only through the port delays of the SDC, 600 ps on
every input and output. A path between units is timed whole only in the netlist of
``make synth``, before placement. The two budgets add up to less than one period, so a path
that leaves one unit late and enters another late can pass both unit layouts and still fail in
the assembled block.
