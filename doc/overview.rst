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
``qd_transient``  Load-step response and handback                                  built
``qd_phase``      Phase add and shed, bank selection, diode emulation              built
``qd_fault``      Fault detection, response table, safe state, fault log           built
``qd_seq``        Enable, soft start, soft stop, tracking, margining, power good   built
================  ===============================================================  =========

The gates are killed while ``qd_fault`` kills them or the sequencer does not run. A
channel that ``qd_fault`` releases from a phase-off kill while the converter runs (after
``CTRL.FAULT_CLR`` or an enable toggle) is re-armed in the clock after its kill falls, and a
restart after a hiccup or a latch goes through the sequencer's prebias and soft start.

Rules across units
------------------

Transient handback
~~~~~~~~~~~~~~~~~~

After a load step, Vout starts to recover only once the inductor current exceeds the load, so at
the voltage exit threshold the current is always too high. A handback on voltage alone would keep
that excess and drive the rail into the opposite transient. ``qd_transient`` therefore ends the
forced-on interval by charge balance, once about Vout/Vin of the dip has been recovered. It then
holds the phases off until the inductor current is back at the load, and only then preloads
``qd_comp`` and hands the loop back. The handback duty is the duty before the step, scaled to the
present input voltage and moved by the change of the load-dependent losses that the phase
currents of the new load show, and the unit puts that duty on the words into ``qd_dpwm`` until
the compensator has taken it over. An overshoot is handled the same way with the roles of on and
off exchanged. The phase current samples come once per period and phase, which is slower than
the whole transient, so the unit follows the current through the volt-seconds of the forced
phases and the fall of the error instead (see the transient document).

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
