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

``make synth`` takes about 20 minutes (17 of them in Yosys) and 1.2 GB, so it is not part of
CI. It prints the per-unit table and the slack of both corners. It fails when the statistics
report or a timing log lacks a section that it needs, when the units do not add up to the
design total, or when the setup slack is negative at either corner. The full timing reports are in
``build/flow/sta_SS.log`` and ``build/flow/sta_FF.log``.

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
All outputs            600           -50
=====================  ============  ============

The timing exceptions and their reasons are as follows.

* The hold check of an asynchronous input is false. The pin can change at any time, and its
  synchronizer absorbs that.
* Paths from ``rst_ni`` of ``qd_top`` are false, because the pin is released through the reset
  synchronizer. A unit's ``rst_ni`` is that synchronized reset and is timed as an input.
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
``qd_sample``       25,768   4,433    3,835.4    1,680.5           742.5
``qd_comp``         17,743   1,431    2,300.3      542.1           590.3
``qd_dpwm``         52,506   7,113    7,382.7    2,696.4           596.3
``qd_regs``         20,562   3,573    2,888.8    1,344.7           767.3
``qd_telem``        14,869   1,125    1,856.6      426.5           827.3
``qd_fault``        10,770   1,090    1,423.4      413.2           649.8
``qd_seq``           5,608     725      801.1      274.8           892.2
``qd_transient``    20,057   1,607    2,605.7      609.2           487.5
``qd_phase``         2,361     220      310.6       83.4           603.0
``qd_matrix``       35,665   2,906    4,515.3    1,101.6           597.9
``qd_offset``       23,985   3,196    3,323.5    1,211.5           658.1
``qd_top`` glue        191      38       26.0       14.4         1,213.1
Total              230,085  27,457   31,269.4   10,398.3
=================  =======  ======  =========  =========  ==============

The table counts standard cells only. The worst setup path of a unit is the worst path that
ends in it. No latch is inferred. The run includes the input feed-forward of ``qd_comp`` and
the rounding stage of ``qd_matrix`` (see `Pipelining`_), but not the registered gain of
``qd_transient``, which was added after it.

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

With the macros, the design has 230,088 cells and 35,311.2 um2.

======  ===============  ==============  ========  ===============
Corner  Worst setup ps   Setup TNS ps    Failing   Worst hold ps
======  ===============  ==============  ========  ===============
SS      487.5            0.0             0         -19.7
FF      1,110.9          0.0             0         -61.5
======  ===============  ==============  ========  ===============

No endpoint has less than 10% of the period (208.3 ps) of setup slack. At both corners the worst
hold path ends at ``irq_o``, a flop output that needs 100 ps against the -50 ps minimum output
delay and the uncertainty. The layout adds that delay after the clock tree is built.

Worst path per unit
~~~~~~~~~~~~~~~~~~~

=================  ========  ======================================  ======================================
Unit               Slack ps  Start                                   End
=================  ========  ======================================  ======================================
``qd_transient``   487.5     ``qd_comp`` Vin gain ``gain_o``         first stage of the dead-time multiplier
``qd_comp``        590.3     ``qd_regs`` active configuration        first stage of the upper duty limit
                                                                     multiplier
``qd_dpwm``        596.3     planner ``seq_index_q``                 planner ``product_q``
``qd_matrix``      597.9     step multiplier product                 ``rounded_q``
``qd_phase``       603.0     ``qd_regs`` active configuration        ``total_q``
``qd_fault``       649.8     saturation ``stage_on_q``               on-time multiplier, first stage
``qd_offset``      658.1     check ``place_phase_q``                 check ``start_1q``
``qd_sample``      742.5     ``qd_dpwm`` timebase ``now_q``          ``u_sched.extra_q``
``qd_regs``        767.3     ``penable_i``                           fault log ``entry_q``
``qd_telem``       827.3     missing-sample counter                  missing-sample counter
``qd_seq``         892.2     ``qd_sample`` filtered Vout             window sum of 16 samples
=================  ========  ======================================  ======================================

Pipelining
~~~~~~~~~~

A unit with less than 500 ps of setup slack at SS before placement is pipelined, because
``qd_phase`` lost about 470 ps between synthesis and routing. The run before the one above
(the same design without the rounding stage of ``qd_matrix``) left one unit below that line, and
the run above left another.

=================  ================  ================  ==========================================
Unit               Slack before ps   Slack after ps    Change
=================  ================  ================  ==========================================
``qd_matrix``      478.8             597.9             The rounding add and the gain shift of the
                                                       step take a clock each, the shift and its
                                                       rounding half are registered, and the
                                                       reciprocal of the set is registered ahead
                                                       of the mean and share multiplies
``qd_transient``   487.5             not measured      The Vin gain is registered in
                                                       ``qd_transient_load`` ahead of the
                                                       dead-time multiplier
=================  ================  ================  ==========================================

The worst path of ``qd_matrix`` ran from the gain shift of the active configuration through the
33-bit rounding add and the shift into the step register. The extra stage makes the row one clock
longer, so ``trim_o`` changes 22 clocks after a row is accepted instead of 21. The matrix
document gives the new clock of every step. The worst path is now the rounding add itself.

The worst path of ``qd_transient`` starts at the gain register of ``qd_comp``, which feeds the
output, limit and dead-time multipliers, and about 300 ps of the path are spent in its buffer
tree. With the local register the load term follows the gain of four clocks before instead of
three, as the transient document states. Nothing else in the unit moves.

Between the two runs only ``qd_matrix`` changed, yet the cells of ``qd_sample``, ``qd_telem``
and ``qd_transient`` moved by up to 2.4% and the slack of ``qd_transient`` fell from 560.9 ps to
487.5 ps. A unit that is less than about 100 ps above the line can therefore fall below it in
the next run. ``qd_comp``, ``qd_dpwm``, ``qd_matrix`` and ``qd_phase`` are between 590 and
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
block is taken at reduced sizes or unit by unit, from one configuration and one SDC. At 230,088
cells ``qd_top`` is more than five times the limit, and a reduced size would change the phase
count that every unit is built around, so the layout is run unit by unit. ``make pnr`` runs the stock flow
on each layout unit in turn with ``syn/config.mk`` and ``syn/constraint.sdc``, setting only
``DESIGN_NAME``.

Ten units are below the limit and are laid out whole. ``qd_dpwm`` (52,506 cells) is above it
and is laid out by its submodules. ``qd_offset`` fell from 41,094 to 23,985 cells when its
candidate check moved to shared subtractors, so it is now laid out whole.

======================  ======================================  ========  ================
Layout unit             Covers                                  Cells     Synthesized
======================  ======================================  ========  ================
``qd_sample``           The whole unit                          25,768    in ``qd_top``
``qd_matrix``           The whole unit                          35,665    in ``qd_top``
``qd_offset``           The whole unit                          23,985    in ``qd_top``
``qd_regs``             The whole unit with its three macros    20,562    in ``qd_top``
``qd_transient``        The whole unit                          20,057    in ``qd_top``
``qd_comp``             The whole unit                          17,743    in ``qd_top``
``qd_telem``            The whole unit                          14,869    in ``qd_top``
``qd_fault``            The whole unit                          10,770    in ``qd_top``
``qd_seq``              The whole unit                          5,608     in ``qd_top``
``qd_phase``            The whole unit                          2,259     alone
``qd_dpwm_channel``     One of the six identical channels       6,904     alone
``qd_dpwm_planner``     Edge planner of ``qd_dpwm``             5,881     alone
``qd_dpwm_duty``        Duty path of ``qd_dpwm``                3,771     alone
``qd_dpwm_timebase``    Master timebase and dither              962       alone
======================  ======================================  ========  ================

A unit synthesized alone was counted by the flow's synthesis of that unit, the first step of
``make pnr``. For the ``qd_dpwm`` submodules that run was made before the volt-second neutral
change of ``qd_dpwm``, and for ``qd_phase`` with its registered decision. The others are counted
inside ``qd_top`` by the last ``make synth``.

``qd_dpwm`` holds no logic of its own, so its submodules cover all of it.

For each layout unit, ``make pnr`` synthesizes the unit alone and stops if it has more than
40,000 cells. It then runs the flow to the final stage and times the routed netlist with its
extracted parasitics and propagated clock at SS and FF. The unit passes when detailed routing
completes with no violation, the detailed router has routed as many nets as the global router,
and the setup and hold slack are not negative at either corner. ``make pnr`` stops at the first
unit that fails.

Only ``qd_phase`` has been laid out (``make pnr PNR_UNIT=phase``). The other thirteen layout
units have not been run, so no figure after placement exists for them. The table gives the
layout of ``qd_phase`` before its decision was registered, the only one that completed.

=================================  ===========
Figure                             ``qd_phase``
=================================  ===========
Cells after synthesis              2,502
Standard cells after layout        3,535
Standard cell area                 369.4 um2
Nets routed (detailed, global)     3,593, 3,593
Detailed route violations          0
Setup slack SS, FF                 74.8 ps, 651.2 ps
Hold slack SS, FF                  16.8 ps, 3.1 ps
=================================  ===========

That layout passed, but its setup slack at SS was below 10% of the period. The worst path ran
from ``phase_en_i`` to ``target_q`` through the ranking logic, starting from an input that the
SDC lets arrive at 600 ps. The decision has been registered since, which moved the worst path
before placement to the total-current sum.

The layout of ``qd_phase`` with the registered decision fails. Synthesis gives 2,259 cells and
placement completes, but after clock tree synthesis the flow finds 361 endpoints with hold
violations and -14,650 ps of hold TNS. The worst (-125.5 ps) is a removal check at the reset pin
of ``raised_level_q``, and the data pins of ``de_q``, ``add_level_q`` and ``shed_level_q``
follow. Its hold repair stops at the buffer limit (``RSZ-0060``) after 597 buffers, with
-33.0 ps of hold slack and -559.8 ps of hold TNS left, so routing is never reached. The cause
has not been analysed.

Note that a layout unit sees its neighbours only through the port delays of the SDC, 600 ps on
every input and output. A path between units is timed whole only in the netlist of
``make synth``, before placement. The two budgets add up to less than one period, so a path
that leaves one unit late and enters another late can pass both unit layouts and still fail in
the assembled block.
