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
``FLOW_CORES=2``               Threads given to the flow (default: every core)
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
``qd_sample``       26,482   4,481    3,916.0    1,698.7           794.5
``qd_comp``         21,001   1,775    2,744.4      672.5           576.4
``qd_dpwm``         52,357   7,113    7,375.9    2,696.4           636.8
``qd_regs``         21,636   3,583    2,982.7    1,348.4           760.7
``qd_telem``        14,541   1,125    1,803.4      426.5           808.9
``qd_fault``        11,242   1,090    1,474.0      413.2           752.5
``qd_seq``           5,118     684      733.2      259.3           819.3
``qd_transient``    20,253   1,688    2,649.8      639.9           592.5
``qd_phase``         9,589     805    1,234.4      305.2           596.2
``qd_matrix``       41,560   3,431    5,277.5    1,300.6           475.7
``qd_offset``       24,165   3,292    3,366.2    1,247.9           642.0
``qd_top`` glue      7,755     683    1,009.4      258.9           619.7
Total              255,699  29,750   34,566.9   11,267.5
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

With the macros, the design has 255,702 cells and 38,608.7 um2.

======  ===============  ==============  ========  ===============
Corner  Worst setup ps   Setup TNS ps    Failing   Worst hold ps
======  ===============  ==============  ========  ===============
SS      475.7            0.0             0         -18.9
FF      1,107.9          0.0             0         -30.7
======  ===============  ==============  ========  ===============

No endpoint has less than 10% of the period (208.3 ps) of setup slack, so no path is named for
that reason. With an ideal clock the hold figures only show where hold repair will add delay
after the clock tree.

Worst path per unit
~~~~~~~~~~~~~~~~~~~

=================  ========  ======================================  ======================================
Unit               Slack ps  Start                                   End
=================  ========  ======================================  ======================================
``qd_matrix``      475.7     row ``halved_q``                        row ``step_sat_q``
``qd_comp``        576.4     ``qd_transient`` ``state_q``            first stage of the duty word
                                                                     multiplier (``u_scale``)
``qd_transient``   592.5     ``duty_ref_q``                          first stage of the balance
                                                                     multiplier (``u_balance``)
``qd_phase``       596.2     ``qd_regs`` active configuration        ``total_o``
``qd_top`` glue    619.7     ``qd_seq`` ramp ``vref_o``              reference multiplier of
                                                                     ``qd_phase_duty``
``qd_dpwm``        636.8     channel ``s1_length_q``                 channel ``s2_product_q``
``qd_offset``      642.0     check ``place_phase_q``                 check ``start_1q``
``qd_fault``       752.5     ``qd_regs`` active configuration        saturation ``limit_q``
``qd_regs``        760.7     ``penable_i``                           fault log ``entry_q``
``qd_sample``      794.5     ``qd_dpwm`` timebase ``now_q``          ``u_sched.extra_q``
``qd_telem``       808.9     ``low_part_q``                          ``lower_q``
``qd_seq``         819.3     ``qd_sample`` Vout filter               window ``sum12_o``
=================  ========  ======================================  ======================================

The worst path of ``qd_comp`` starts at the state register of ``qd_transient``, which drives
``pin_i``, and runs through the operand select into the duty word multiplier.

Pipelining
~~~~~~~~~~

A unit with less than 500 ps of setup slack at SS before placement is pipelined, because
``qd_phase`` lost about 470 ps between synthesis and routing. The run above leaves ``qd_matrix``
24.3 ps below that line, on the step path of its proportional-integral trims (see below), which
has not been pipelined yet. The table gives the earlier changes.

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
alone was synthesized with the synthesis step of ``make pnr PNR_UNIT=matrix`` (41,613 cells) and
timed with ``syn/sta.tcl`` before placement. A 41-bit rounding add of the step left +427.7 ps
at SS, so the step is now shifted by ``sh - 1`` and then incremented and halved, which gives the
same result. With that change the worst register-to-register path at SS has +496.9 ps, from the
reciprocal of the set into the first stage of the share multiplier, followed by the mean
multiplier (+507.4 ps) and the sum of the new integrators (+509.0 ps). The worst path of the unit
alone starts at the ``trim_limit_i`` port with its input delay and ends in the clamp of the
write-back (+336.9 ps at SS, +906.6 ps at FF, hold -18.9 ps and -19.2 ps before the clock
tree). In ``qd_top`` that input comes from a configuration register. The share multiplier lies
3.1 ps below the 500 ps line above when the unit was synthesized alone. In the whole design the
worst path of the unit ends in the saturated step ``step_sat_q`` of the row with 475.7 ps, and
neither path has been pipelined.

The worst path of ``qd_transient`` started at the gain register of ``qd_comp``, which feeds the
output, limit and dead-time multipliers, and about 300 ps of the path were spent in its buffer
tree. With the local register the load term follows the gain of four clocks before instead of
three, as the transient document states. Nothing else in the unit moves. The worst path of the
unit is now inside the current balance, at 734.0 ps.

Between the first two runs only ``qd_matrix`` changed, yet the cells of ``qd_sample``,
``qd_telem`` and ``qd_transient`` moved by up to 2.4% and the slack of ``qd_transient`` fell from
560.9 ps to 487.5 ps. A unit that is less than about 100 ps above the line can therefore fall below it in
the next run. ``qd_comp``, ``qd_dpwm``, ``qd_matrix`` and ``qd_phase`` are between 580 and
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
* ``qd_matrix`` keeps a snapshot of all six current sums for each phase (``snap_sums_q``, 396
  flops). One row is computed at a time, so a single snapshot is enough if a row always ends
  before the next phase's peak sample.
* The on-times and expected slopes of the six phases are registered again in ``qd_fault``
  (``u_sat.on_q``, ``u_sat.slope_q``, 96 flops each) and in ``qd_offset_check``
  (``on_time_q``, 96 flops).

The configuration registers of ``qd_regs`` (``shadow_q`` and ``active_word_o``, 1,166 flops
each) and the 16-entry fault log (672 flops) are as specified and are not counted as waste.

Layout
------

The requirements allow a layout of the whole block only up to 40,000 cells. Past that, the
block is taken at reduced sizes or unit by unit, from one configuration and one SDC. At 255,702
cells ``qd_top`` is more than five times the limit, and a reduced size would change the phase
count that every unit is built around, so the layout is run unit by unit. ``make pnr`` runs the stock flow
on each layout unit in turn with ``syn/config.mk`` and ``syn/constraint.sdc``, setting only
``DESIGN_NAME``.

``qd_dpwm`` (52,357 cells) is above the limit and is laid out by its submodules. ``qd_offset``
fell from 41,094 to 24,035 cells when its candidate check moved to shared subtractors, so it is
laid out whole. ``qd_matrix`` grew past the limit (41,560 cells) with its proportional-integral
trims, so ``make pnr`` stops at its cell count until it is split into layout units.

======================  ======================================  ========  ================
Layout unit             Covers                                  Cells     Synthesized
======================  ======================================  ========  ================
``qd_sample``           The whole unit                          26,482    in ``qd_top``
``qd_matrix``           The whole unit                          41,560    in ``qd_top``
``qd_offset``           The whole unit                          24,165    in ``qd_top``
``qd_regs``             The whole unit with its three macros    21,636    in ``qd_top``
``qd_transient``        The whole unit                          20,253    in ``qd_top``
``qd_comp``             The whole unit                          21,001    in ``qd_top``
``qd_telem``            The whole unit                          14,541    in ``qd_top``
``qd_fault``            The whole unit                          10,752    alone
``qd_seq``              The whole unit                          5,351     alone
``qd_phase``            The whole unit                          9,640     alone
``qd_dpwm_channel``     One of the six identical channels       6,904     alone
``qd_dpwm_planner``     Edge planner of ``qd_dpwm``             5,881     alone
``qd_dpwm_duty``        Duty path of ``qd_dpwm``                3,771     alone
``qd_dpwm_timebase``    Master timebase and dither              1,015     alone
======================  ======================================  ========  ================

A unit synthesized alone was counted by the flow's synthesis of that unit, the first step of
``make pnr``. For ``qd_phase``, ``qd_seq``, ``qd_fault`` and ``qd_dpwm_timebase`` that is the
layout run below. A unit can count more cells alone than inside ``qd_top``
(``qd_seq`` 5,351 against 5,118), because inside ``qd_top`` constants and unused ports cross the
kept boundaries. For the other ``qd_dpwm`` submodules the run was
made before the volt-second neutral change of ``qd_dpwm``. The others are counted inside ``qd_top`` by the last ``make synth``.

``qd_dpwm`` holds no logic of its own, so its submodules cover all of it.

For each layout unit, ``make pnr`` synthesizes the unit alone and stops if it has more than
40,000 cells. It then runs the flow to the final stage and times the routed netlist with its
extracted parasitics and propagated clock at SS and FF. The unit passes when detailed routing
completes with no violation, every net with a load has extracted parasitics, and the setup and
hold slack are not negative at either corner. A net that is left open has no parasitics, and
``syn/sta.tcl`` counts such nets when it reads the SPEF file. The net counts of the global and
detailed router are printed but not compared, because the repair after global routing inserts
and removes buffers. ``make pnr`` stops at the first unit that fails.

Layout results
~~~~~~~~~~~~~~

Every figure in this table was measured by ``make pnr PNR_UNIT=<unit>`` with the unit named in
its column. The setup and hold slack come from the timing of the routed netlist with its
extracted parasitics in ``syn/sta.tcl``. Every run was made on the RTL of its unit as it is
now, except that the runs of ``qd_phase`` and of ``make synth`` came before the span reciprocal
table of ``qd_phase_load`` was written with the package function ``reciprocal``. A Yosys
equivalence check (``equiv_make``, ``equiv_simple`` and ``equiv_induct``) proved the module the
same before and after that change.

=================================  ===================  =======================  ===================  ===================
Figure                             ``qd_phase``         ``qd_dpwm_timebase``     ``qd_seq``           ``qd_fault``
=================================  ===================  =======================  ===================  ===================
Cells after synthesis              9,640                1,015                    5,351                10,752
Standard cells after layout        11,961               1,507                    7,189                14,373
Standard cell area                 1,379.3 um2          168.0 um2                873.5 um2            1,661.1 um2
Nets routed (detailed, global)     11,710, 11,697       1,380, 1,379             7,350, 7,349         14,586, 14,545
Loaded nets without parasitics     0                    0                        0                    0
Detailed route violations          0                    0                        0                    0
Setup slack SS, FF                 61.5 ps, 646.0 ps    875.2 ps, 1,166.9 ps     407.3 ps, 933.8 ps   125.4 ps, 798.5 ps
Hold slack SS, FF                  16.9 ps, 7.5 ps      25.2 ps, 7.1 ps          35.1 ps, 7.0 ps      19.8 ps, 6.2 ps
Result                             Pass                 Pass                     Pass                 Pass
=================================  ===================  =======================  ===================  ===================

The layout of ``qd_comp`` was started and stopped during global routing, so it has no figure
after routing and no result. After the clock tree, hold repair inserted 2,499 buffers for 1,171
endpoints below the margin (-26.1 ps at the worst, on ``u_out.history_q[0]``) and reached the
margin, and the worst setup slack with estimated parasitics was 43.0 ps. The other nine layout
units have not been run, so no figure after placement exists for them.

The setup slack of ``qd_phase`` at SS is below 10% of the period. The worst path runs from
``cfg_i`` to ``total_o`` of the diode-emulation duty unit through the sum of the active phase
currents. In the unit layout it starts at the 600 ps input delay plus the clock latency of the
reference register, while in ``make synth`` the same path starts at a register of ``qd_regs`` and
has 596.2 ps of slack. After the clock tree, hold repair found 547 endpoints below the 10 ps margin
and inserted 793 buffers, and the repair after global routing inserted 13 more. The worst hold
path at FF runs between two stage registers of the cluster total (``u_load.segment_span_q`` to
``u_load.weighted_span_q``). In ``qd_dpwm_timebase`` the worst setup path ends at ``wrap_o``.

In ``qd_seq`` the worst setup path at SS runs from ``duty_i`` into the ramp register
``vref_moved_q``. The worst hold path at FF runs between two bits of ``fill_q`` in the Vout
window. After the clock tree, hold repair found 386 endpoints below the margin and inserted 662
buffers. Most endpoints that the repair log names are samples of the Vout window
(``u_window.code_q``).

In ``qd_fault`` the worst setup path at SS runs from ``cfg_i`` into the saturation limit
``u_sat.limit_q`` through the product of the expected rise and ``FLT_OT_HYST.SAT_FACTOR``. After
the clock tree, hold repair found 974 endpoints below the margin and inserted 1,515 buffers, and
the repair after global routing inserted 14 more. The worst hold path at FF runs between two
stages of ``u_sat.late_rise_q``, the rise that the saturation check carries alongside its
multipliers. With a margin of 20 ps the same unit had stopped in clock tree synthesis at the
buffer limit of ``repair_timing`` (see `Hold after the clock tree`_).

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
