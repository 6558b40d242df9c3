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
``qd_sample``       25,822   4,321    3,801.0    1,638.0           742.4
``qd_comp``          8,956     912    1,194.2      345.4           737.8
``qd_dpwm``         48,955   6,599    6,886.6    2,501.5           640.1
``qd_regs``         20,202   3,517    2,850.0    1,323.4           768.3
``qd_telem``        14,972   1,125    1,865.2      426.5           873.8
``qd_fault``        10,835   1,090    1,429.1      413.2           765.7
``qd_seq``           5,267     555      720.4      210.4           960.1
``qd_transient``    12,244   1,058    1,592.2      401.1           761.9
``qd_phase``         2,448     117      299.7       44.4           547.3
``qd_matrix``       15,404   1,888    2,060.1      715.7           564.2
``qd_offset``       41,094   6,266    6,255.3    2,375.3           768.2
``qd_top`` glue        189      38       26.0       14.4         1,174.8
Total              206,388  27,486   28,979.7   10,409.3
=================  =======  ======  =========  =========  ==============

The table counts standard cells only. The worst setup path of a unit is the worst path that
ends in it. No latch is inferred.

=====================  =====  ===========  ========
Macro                  Count  Unit         Area um2
=====================  =====  ===========  ========
``fakeram7_2048x39``   1      ``qd_regs``   3,353.9
``fakeram7_256x32``    2      ``qd_regs``     688.0
=====================  =====  ===========  ========

With the macros, the design has 206,391 cells and 33,021.5 um2.

======  ===============  ==============  ========  ===============
Corner  Worst setup ps   Setup TNS ps    Failing   Worst hold ps
======  ===============  ==============  ========  ===============
SS      547.3            0.0             0         -19.7
FF      1,112.0          0.0             0         -61.5
======  ===============  ==============  ========  ===============

No endpoint has less than 10% of the period (208.3 ps) of setup slack. At both corners the worst
hold path ends at ``irq_o``, a flop output that needs 100 ps against the -50 ps minimum output
delay and the uncertainty. The layout adds that delay after the clock tree is built.

Worst path per unit
~~~~~~~~~~~~~~~~~~~

=================  ========  ====================================  =====================================
Unit               Slack ps  Start                                 End
=================  ========  ====================================  =====================================
``qd_phase``       547.3     ``qd_regs`` active configuration      ``target_q``
``qd_matrix``      564.2     ``qd_regs`` active configuration      first stage of the step multiplier
``qd_dpwm``        640.1     planner ``seq_index_q``               planner ``product_q``
``qd_comp``        737.8     ``u_run.step_q``                      accumulator ``u_acc.low_q``
``qd_sample``      742.4     ``qd_regs`` active configuration      ``u_sched.extra_q``
``qd_transient``   761.9     ``duty_ref_q``                        first stage of the balance multiplier
``qd_fault``       765.7     saturation head multiplier            on-time multiplier, first stage
``qd_offset``      768.2     estimate ``diff_5q``                  estimate ``right_scaled_6q``
``qd_regs``        768.3     ``penable_i``                         fault log ``entry_q``
``qd_telem``       873.8     phase-change counter                  phase-change counter
``qd_seq``         960.1     ``qd_sample`` filtered Vout           ``u_window.sum12_o``
=================  ========  ====================================  =====================================

The three tightest paths are the ones to watch once wires are added.

* ``qd_phase`` goes from the configuration through the active-phase count, the threshold
  mux and hysteresis subtraction, the add and shed compares, the new count and the six-slot
  priority ranking to ``target_q``, about 30 cells deep. The decision is taken only at a master
  boundary, so ``add``, ``shed``, ``rank`` and ``ranked`` can be registered every clock and the
  boundary can use the registered values.
* ``qd_matrix`` is the first stage of ``u_step_mul`` (16 x 17 bits through ``qd_mul_2s``),
  starting at the gain bits of the active configuration. The stage itself is as planned. The
  configuration flops sit in ``qd_regs`` and drive every unit, so this path will also carry the
  wire from ``qd_regs``. If it fails after placement, ``cfg_i.gain`` should be registered in
  ``qd_matrix``.
* ``qd_dpwm`` multiplies ``offset_q[seq_index_q]`` by the period in ``qd_dpwm_planner`` in one
  stage, after a six-way select. Registering the selected offset one clock earlier removes the
  select from the stage.

The worst paths of ``qd_phase`` and ``qd_matrix`` start at the active configuration of
``qd_regs`` and enter the unit 140 to 185 ps after the clock. The worst path of ``qd_sample``
starts there too and passes through ``qd_phase``, whose active mask (``ctrl_o.active``) is
combinational from the configuration and the fault mask, and enters ``qd_sample`` at 512 ps
with a fanout of 34. Registering the active mask in ``qd_phase`` would end that path at the
unit boundary, at the cost of one clock of latency on a mask change.

Area
----

The per-unit table and the register names of the netlist show where the area goes. Cell counts
of submodules below are Yosys generic gates from a separate run of the unit with its hierarchy
kept, so they give shares, not ASAP7 cells.

* ``qd_offset_check`` is 35,570 of the 46,773 generic cells of ``qd_offset`` (76%), and
  27,773 ASAP7 cells when synthesized alone. It
  compares every edge of the stepped phase with every edge and sample instant of the five
  others in parallel, with 72 subtractors of 17 bits and their window compares, and holds 2,376
  flops for the distances (``dist_raw_q``, ``dist_q``, ``apart_raw_q``, ``apart_q``). The check
  runs once per candidate, ahead of a trial that lasts several periods, so checking one other
  phase per clock would add five clocks per candidate and keep about a sixth of the distance
  logic.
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
block is taken at reduced sizes or unit by unit, from one configuration and one SDC. At 206,391
cells ``qd_top`` is five times the limit, and a reduced size would change the phase count that
every unit is built around, so the layout is run unit by unit. ``make pnr`` runs the stock flow
on each layout unit in turn with ``syn/config.mk`` and ``syn/constraint.sdc``, setting only
``DESIGN_NAME``.

Nine units are below the limit and are laid out whole. ``qd_dpwm`` (48,955 cells) and
``qd_offset`` (41,094 cells) are above it and are laid out by their submodules.

======================  ======================================  ========  ================
Layout unit             Covers                                  Cells     Synthesized
======================  ======================================  ========  ================
``qd_sample``           The whole unit                          25,822    in ``qd_top``
``qd_regs``             The whole unit with its three macros    20,202    in ``qd_top``
``qd_matrix``           The whole unit                          15,404    in ``qd_top``
``qd_telem``            The whole unit                          14,972    in ``qd_top``
``qd_transient``        The whole unit                          12,244    in ``qd_top``
``qd_fault``            The whole unit                          10,835    in ``qd_top``
``qd_comp``             The whole unit                          8,956     in ``qd_top``
``qd_seq``              The whole unit                          5,267     in ``qd_top``
``qd_phase``            The whole unit                          2,502     alone
``qd_dpwm_channel``     One of the six identical channels       6,904     alone
``qd_dpwm_planner``     Edge planner of ``qd_dpwm``             5,881     alone
``qd_dpwm_duty``        Duty path of ``qd_dpwm``                3,771     alone
``qd_dpwm_timebase``    Master timebase and dither              962       alone
``qd_offset_check``     Candidate check of ``qd_offset``        27,773    alone
``qd_offset_est``       Ripple estimate of ``qd_offset``        8,347     alone
``qd_offset_store``     Bank interface of ``qd_offset``         2,146     alone
======================  ======================================  ========  ================

A unit synthesized alone was counted by the flow's synthesis of that unit, the first step of
``make pnr``, which was run for ``qd_phase`` and the seven submodules. The others are counted
inside ``qd_top`` by ``make synth``, because their own synthesis has not been run.

``qd_dpwm`` holds no logic of its own, so its submodules cover all of it. The descent logic in
``qd_offset`` itself (about 6% of the unit) is not covered by any layout unit until the check
is made small enough for ``qd_offset`` to be laid out whole.

For each layout unit, ``make pnr`` synthesizes the unit alone and stops if it has more than
40,000 cells. It then runs the flow to the final stage and times the routed netlist with its
extracted parasitics and propagated clock at SS and FF. The unit passes when detailed routing
completes with no violation, the detailed router has routed as many nets as the global router,
and the setup and hold slack are not negative at either corner. ``make pnr`` stops at the first
unit that fails.

Only ``qd_phase`` has been laid out (``make pnr PNR_UNIT=phase``). The other fifteen layout
units have not been run.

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

The unit passes, but its setup slack at SS is below 10% of the period. The worst path runs
from ``phase_en_i`` to ``target_q``, the path of the ranking logic above, now starting from an
input that the SDC lets arrive at 600 ps.

Note that a layout unit sees its neighbours only through the port delays of the SDC, 600 ps on
every input and output. A path between units is timed whole only in the netlist of
``make synth``, before placement. The two budgets add up to less than one period, so a path
that leaves one unit late and enters another late can pass both unit layouts and still fail in
the assembled block.
