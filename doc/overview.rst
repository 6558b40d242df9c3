Quilty-DPC overview
===================

Quilty-DPC regulates a six-phase coupled-inductor buck stage from 48 V to 12 V at up to 60 A. A
Vout sample is converted twelve times per master period, filtered, and turned into a common duty
by a 3-pole, 3-zero compensator. Each phase adds its own trim to the common duty and places its
gate edges to 1/16 of a clock at its own offset within the master period. You configure the block
through APB4 registers, which are shadowed and take effect together at a master period boundary.

Units
-----

================  ===============================================================  =========
Unit              Job                                                              State
================  ===============================================================  =========
``qd_sample``     Conversion scheduling, blanking, filters, predictor, ADC faults  built
``qd_comp``       3-pole, 3-zero compensator with two banks                        built
``qd_dpwm``       Timebase, six channels, dead times, clamps, dither, fine edges   built
``qd_regs``       APB4 registers, commit, CRC, interrupts, bank stores             built
``qd_telem``      Filtered values, minimum and maximum, energy, counters           built
``qd_matrix``     Current balancing through the decoupling matrix                  built
``qd_offset``     Ripple-cancelling offset optimizer                               built
``qd_transient``  Load-step response and handback                                  not built
``qd_phase``      Phase add and shed, bank selection, diode emulation              built
``qd_fault``      Fault detection, response table, safe state, fault log           not built
``qd_seq``        Enable, soft start, soft stop, tracking, margining, power good   not built
================  ===============================================================  =========

Until the units marked not built exist, ``qd_top`` drives their outputs as follows. The
converter runs while ``en_i`` or ``CTRL.EN`` is set, with the reference taken from ``CMP_VREF``
at once (there is no soft start). While it does not run, every channel is killed, so both gates
are low, and the compensator is frozen. The offsets come from ``qd_offset``, which gives the
evenly spaced offsets ``k/6`` of the period until ``OFS_CTRL.EN`` is first set, and
``pgood_o`` and ``fault_o`` are low. Every phase set in ``PWM_MODE.PHASE_EN`` is
allowed, because no phase is ever removed by a fault. ``qd_phase`` treats the converter as
regulating whenever it runs, never sees a transient add, and takes the offset banks as ready at
once.
``qd_matrix`` is paused while the converter does not run and while diode emulation is on. The
synchronized ``ocp_cmp_i`` drives cycle-by-cycle truncation in ``qd_dpwm`` directly, and the
synchronized ``zcd_cmp_i`` goes to ``qd_dpwm`` and ``qd_phase`` for diode emulation. A late
matrix row counts in ``CNT_MISSED`` and ``IRQ_STATUS.MISSED_UPDATE`` like a missed update of
``qd_dpwm``.

Rules for the units not built yet
---------------------------------

The rules below are fixed now so that the interfaces do not change when the units are added.

Transient handback
~~~~~~~~~~~~~~~~~~

After a load step, Vout starts to recover only once the inductor current exceeds the load, so at
the voltage exit threshold the current is always too high. A handback on voltage alone would keep
that excess and drive the rail into the opposite transient. ``qd_transient`` therefore ends the
forced-on interval by charge balance, once about Vout/Vin of the dip has been recovered. It then
holds the phases off until the measured total current matches the load estimate, and only then
preloads ``qd_comp`` and hands the loop back. An overshoot is handled the same way with the roles
of on and off exchanged.

Ripple estimate
~~~~~~~~~~~~~~~

``qd_sample`` samples every edge cluster before its first edge and after its last one, and
``qd_offset`` extends each straight run of the total current from its two samples to the edges
that bound it, where the extremes of the total current lie. A single sample before each cluster
misses the excursions inside merged clusters, and the samples alone, without the extension, are
biased by the current slope times the sampling lead and the blanking. ``make ripple-check`` runs
this rule, with the sample placement of ``qd_sample``, on the plant model against a brute-force
offset sweep, fails when it misses the shed-to-four target, and reports the two simpler variants
beside it. The arithmetic is given in the offset optimizer document.
