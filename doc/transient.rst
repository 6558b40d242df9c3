Transient response
==================

``qd_transient`` takes the gates from the compensator when a load step moves Vout past a
deviation window. On an undershoot it forces every active phase on together, each phase in
pulses that end at its current limit or at a programmable maximum, and it tells ``qd_phase`` to
add every allowed phase, which joins the pulses at once. It ends the forced-on interval by charge
balance, once about Vout/Vin of the dip has been recovered, and then holds the phases off until
the inductor current is back at the load. Only then does it release the gates, and the
compensator continues from the handback duty without a bump. An overshoot is handled the same way
with on and off exchanged.

While the unit owns the gates, the compensator is preloaded after every duty word with the
handback duty, so the pulses that ``qd_dpwm`` schedules in the meantime already carry that duty
and there is no wound-up state to undo at handback. A pending compensator bank swap is held, and
current balancing and the offset optimizer pause.

This document gives every rule that a bit-exact, clock-exact model of the unit needs. Clock c is
the cycle that ends with a rising edge of ``clk_i``. An input "seen in clock c" is captured by
that edge, and a register "in clock c" holds its value during the cycle.

Ports
-----

==================  ===  =========================  ===================================================
Port                Dir  Type or width              Description
==================  ===  =========================  ===================================================
``clk_i``           in   1                          Clock, 480 MHz
``rst_ni``          in   1                          Asynchronous active-low reset
``cfg_i``           in   ``cfg_transient_t``        Transient configuration (``TRN_*`` registers)
``cfg_dpwm_i``      in   ``cfg_dpwm_t``             DPWM configuration, for the dead times and the
                                                    minimum off-time
``vref_i``          in   ``ref_t``                  Reference, Vout codes with 8 fraction bits
``sample_i``        in   ``vout_sample_t``          Clean Vout stream of ``qd_sample``
``current_i``       in   ``phase_current_t`` x6     Valley and peak per phase, not used by these rules
``aux_i``           in   ``aux_sample_t``           Auxiliary samples, not used by these rules
``duty_i``          in   ``duty_word_t``            Common duty words of ``qd_comp``
``timing_i``        in   ``phase_timing_t`` x6      Timing bus of ``qd_dpwm``, not used by these rules
``active_i``        in   ``phase_mask_t``           Active phases
``allowed_i``       in   ``phase_mask_t``           Phases that ``qd_phase`` may add
``cbc_i``           in   ``phase_mask_t``           Synchronized cycle-by-cycle current limit flags
``enable_i``        in   1                          Regulation is running
``timebase_i``      in   ``timebase_t``             Master timebase, not used by these rules
``ctrl_o``          out  ``transient_ctrl_t``       Active flag, force masks, add-all and swap hold
``preload_o``       out  ``preload_t``              Compensator preload, one clock per request
==================  ===  =========================  ===================================================

Every output is a register or a decode of the state register and is 0 in reset.

=====================  ==============================================================================
Field of ``ctrl_o``    Meaning
=====================  ==============================================================================
``active``             The unit owns the gates (state is not idle)
``force_on``           Per phase, request a high-side pulse now (``gate_ctrl.force_on`` of ``qd_dpwm``)
``force_off``          Per phase, end the high-side pulse and hold it off (``gate_ctrl.force_off``)
``add_all``            High in drive and hold, asks ``qd_phase`` to add every allowed phase
``hold_swap``          Equal to ``active``, holds a compensator bank swap
=====================  ==============================================================================

In ``qd_top``, ``force_on`` and ``force_off`` drive ``gate_ctrl``, ``hold_swap`` drives
``hold_swap_i`` of ``qd_comp``, ``preload_o`` drives ``preload_i`` of ``qd_comp`` (merged after
the sequencer's preload once the sequencer exists), and ``active`` drives ``transient_i`` of
``qd_regs`` (``STATUS.TRANSIENT``, ``IRQ_STATUS.TRANSIENT``) and of ``qd_telem``
(``CNT_TRANSIENT``). Until the sequencer exists, ``vref_i`` is ``CMP_VREF``, ``enable_i`` is the
run flag of ``qd_top``, and ``allowed_i`` is ``PWM_MODE.PHASE_EN``.

Configuration
-------------

==============================  ===========  ========================================================
Field                           Reset        Use
==============================  ===========  ========================================================
``TRN_CTRL.EN``                 0            Enables the unit. With EN at 0 the unit never leaves idle
``TRN_CTRL.MAX_ON``             2400         Longest forced pulse, fine steps
``TRN_ENTER.ENTER_THR``         6400         Entry threshold, 1/256 Vout code (25 codes, 100 mV)
``TRN_EXIT.EXIT_THR``           3200         Re-arm threshold, 1/256 Vout code (12.5 codes, 50 mV)
``TRN_HANDBACK.DUTY``           16384        Duty reference until two duty blocks have been averaged
==============================  ===========  ========================================================

The thresholds are signed 18-bit fields, and you should program positive values. The unit runs
while ``TRN_CTRL.EN`` and ``enable_i`` are both 1 (run). With run at 0 the unit is idle and every
output is 0, so with the reset configuration nothing changes in the rest of the block.

States
------

================  ======================================  ======================================
State             Undershoot                              Overshoot
================  ======================================  ======================================
``TrnIdle``       Watching, no force                      Watching, no force
``TrnDrive``      Pulses on every forceable phase         Every forceable phase forced off
``TrnHold``       Every forceable phase forced off        Pulses on every forceable phase
``TrnHandback``   No force, final preload                 No force, final preload
================  ======================================  ======================================

A forceable phase is one that is set in ``active_i | allowed_i``. ``qd_dpwm`` acts on
``force_on`` only for an armed phase that is set in its own active mask, so an allowed phase
joins the pulses in the clock in which ``qd_phase`` adds it.

================  ================  ======================================================================
From              To                Condition seen in clock t (state changes at the end of clock t)
================  ================  ======================================================================
any               ``TrnIdle``       run is 0 (abort, no final preload)
``TrnIdle``       ``TrnDrive``      run, armed, and a sample's flags valid with ``under`` or ``over``
``TrnDrive``      ``TrnHold``       charge balance reached, or 4,096 clocks in drive and hold together
``TrnHold``       ``TrnHandback``   excess current removed, or 4,096 clocks in drive and hold together
``TrnHandback``   ``TrnIdle``       the second duty word in handback, or 512 clocks in handback
================  ================  ======================================================================

With run at 1 the unit therefore stays active for at most 4,096 + 512 clocks (9.6 us) per entry,
and it forces the gates for at most the first 4,096 of them. The direction is the one of the
entry sample, with undershoot taken when both flags are set (only possible with a threshold of 0
or below).

Error and thresholds
--------------------

For a sample with ``sample_i.valid`` in clock c, the unit forms

    err = vref - 256 * code

as a 21-bit signed value, with ``vref_i`` and ``code`` seen in clock c, so a positive error is an
undershoot. In clock c + 2 the flags of the sample are valid:

==========  ==========================================
Flag        Condition, thresholds seen in clock c + 1
==========  ==========================================
``under``   ``err >= ENTER_THR``
``over``    ``err <= -ENTER_THR``
``inside``  ``-EXIT_THR <= err <= EXIT_THR``
==========  ==========================================

The unit is armed after reset and while run is 0. An entry disarms it, and a sample seen in idle
with ``inside`` set re-arms it. A new transient can therefore only start after Vout has come back
inside the exit window. The directed error s of a sample is ``err`` for an undershoot and ``-err`` for
an overshoot.

Drive
-----

Pulses
~~~~~~

In a pulse state, every forceable phase runs its own pulse timer. All timers start a pulse in the
clock in which the state is entered, so every phase is forced on together. A pulse lasts
``ON = max(1, ceil(MAX_ON / 16))`` clocks of ``force_on``, or ends earlier in the clock after
``cbc_i`` of the phase is seen high. The phase then rests with ``force_off`` for
``REST = ceil(off_min / 16) + 1`` clocks, where
``off_min = max(min_off, max(dead_rise, 16) + max(dead_fall, 16) + 32)`` is the off-time minimum
of ``qd_dpwm``, and it starts the next pulse once the rest is over and ``cbc_i`` is low. ON
follows the configuration of the clock before, and REST the configuration of three clocks before.
``qd_dpwm`` places the high-side rise one dead time after the low side falls, so the high-side
pulse is about ``dead_rise`` shorter than ON.

In clock t the timer register decides ``force_on`` and ``force_off`` of clock t + 1, so a pulse
end seen in clock t changes the force masks in clock t + 2. The force masks of the first pulse
are set from the clock after the state is entered, one clock ahead of the timer, so the first
pulse lasts ON + 1 clocks.

Charge balance
~~~~~~~~~~~~~~

The unit keeps the peak P of the directed error since the entry. The entry sample sets P, and in
drive every sample with ``s > P`` replaces it, in clock c + 2 of the sample. With D the duty
reference (see Duty reference) and

    K = D             for an undershoot
    K = 65536 - D     for an overshoot

drive ends at a sample whose recovered error ``R = P - s`` meets

    floor(R / 16) * 2^15 >= floor(P / 16) * floor(K / 2)

which is evaluated with the P that includes the sample. The comparison is made in clock c + 5 and
seen by the state machine in clock c + 6.

The rule is the charge balance of the capacitor. With the inductor current rising at
``(Vin - Vout) / L`` while forced on and falling at ``Vout / L`` while forced off, the excess
charge delivered after the bottom of the dip splits between the two intervals as Vout/Vin to
``1 - Vout/Vin``, so the current must be turned around once Vout/Vin of the dip has been
recovered. D stands in for Vout/Vin, which needs no divide.

Hold
----

In hold the unit drives the other way (forced off after an undershoot) until the inductor
current is back at the load. The current is followed through the volt-seconds of the forced
phases and through the error itself, and not through the phase current samples, because
``qd_sample`` measures each phase once per period, which is slower than the whole transient.

Volt-seconds
~~~~~~~~~~~~

From the force masks of every clock t the unit forms the step

    N    = number of phases with force_on or force_off in clock t
    Non  = number of phases with force_on in clock t
    v    = 4096 * Non - N * floor(D / 16)
    step = v for an undershoot, -v for an overshoot

over two register stages, and the 28-bit volt-second sum V of clock t + 3 includes the step of
clock t. D in the step is that of clock t and the direction that of clock t + 1. V is 0 in idle and in
handback, and it is set to 0 in every clock in which P is written. V is the sum over the forced
phases of the inductor volt-seconds since the newest peak of the error, in units of
``Vin / 4096`` clock per phase, so it is proportional to the change of the total inductor current
since that peak. The unit also keeps ``Vd``, which follows V one clock behind in drive and holds
its last drive value in hold.

Excess current
~~~~~~~~~~~~~~

On this stage the output capacitor's ESR dominates the error over the time of a transient, so the
error falls in proportion to the rise of the inductor current, and an error below zero means that
the current has passed the load. The unit keeps the trough T, the lowest directed error since the
entry (set by the entry sample, lowered by every sample in drive and hold). With the peak P, the
error fell by ``P - T`` while the current rose by ``Vd``, and the part ``max(0, -T)`` of that fall
lies beyond the load. Hold therefore removes the share ``max(0, -T) / (P - T)`` of ``Vd``.

From V, Vd, P and T of every clock t in hold the unit forms

    A = floor((Vd - V) / 2^12)
    B = floor((P - T) / 32)
    C = floor(Vd / 2^12)
    E = floor(max(0, -T) / 32)

multiplies ``A * B`` and ``C * E`` in two stages, and ``enough = (A * B >= C * E)`` is seen in
clock t + 4. Hold ends in the first clock in which V is 0 or below, or ``enough`` is set. When the
error never went below zero, E is 0, and hold ends four clocks after the first hold clock in which
V is no longer above Vd.

Handback
--------

The compensator is pinned to the handback duty while the unit owns the gates. In drive, in hold,
and in handback until its first duty word, every ``duty_i.valid`` in clock v is followed by
``preload_o.valid`` in clock v + 1, with

    preload_o.duty  = D
    preload_o.error = e_h

where ``e_h`` is the window error that the compensator will form for its next sample if that
sample repeats the newest code (see Handback error). The preload is sampled by ``qd_comp`` 8
clocks after its sample and is always visible to the next sample (see the compensator document,
Preload). Every duty word that the compensator computes after the first preload is therefore
``D + b0 * (e - e_h)``, rounded, with e the window error of its sample, as long as neither the
history nor the accumulator saturates.

At the end of hold the forces fall to 0 in the clock in which handback is entered, and
``qd_dpwm`` continues at once from the pulses that it has scheduled from the pinned duty words.
The gates are not held until each phase's next update point, because the inductor current
already matches the load at that moment and every further forced clock would move it away. The
first duty word in handback is followed by the final preload, and the second duty word, which
equals D when its sample repeats the newest code, ends the transient. ``active`` and
``hold_swap`` fall in the clock after that word, so a held bank swap is applied at the commit of
the next sample.

Duty reference
--------------

D is the duty at which the phases carried the load before the step. It also serves as the
estimate of Vout/Vin, since the duty of a buck stage is Vout/Vin plus its losses. The unit averages
the duty words in blocks of 16 while it is idle and running: the words of a block are summed, and
at the sixteenth word the block value ``floor(sum / 16)`` becomes the newest block and the
previous newest block becomes the older one. A block restarts when the unit leaves idle, and both
blocks are forgotten while run is 0. At the entry, D is taken from the older block, which ended at
least 16 words (1.3 master periods) before it, so the reaction of the loop to the step does not
enter D. Before two blocks have been averaged, D is ``TRN_HANDBACK.DUTY``.

The difference between the duty at the old and at the new load is left to the compensator. On the
plant it is below 100 duty LSB for a 40 A step at 48 V.

Handback error
~~~~~~~~~~~~~~

The unit keeps the same 12-code window as ``qd_comp``, filled by the first sample after reset in
the same way. After a sample with code x in clock c, with W the window sum including x and C11 the
oldest code in the window,

    e_h = sat_18(floor((12 * vref - 256 * (W + x - C11)) / 8))

with ``vref`` seen in clock c. ``e_h`` is registered in clock c + 3 and valid from clock c + 4.

Same-clock rules
----------------

==============================================  =============================================================
Meeting                                         Outcome
==============================================  =============================================================
Fault kill during a transient                   Kill outranks every force in ``qd_dpwm``. The fault path
                                                lowers ``enable_i`` (the run flag in ``qd_top``), and the
                                                unit aborts to idle in the next clock with no final preload
Bank commit mid-transient                       ``hold_swap`` is high from the entry to the clock after the
                                                second duty word of handback, so the swap is applied at the
                                                commit of the first sample after the transient
Phase shed during a load step                   ``add_all`` asks ``qd_phase`` to abort the shed and add every
                                                allowed phase. A phase that leaves ``active_i | allowed_i``
                                                in clock t has no force bit from clock t + 1
Enable drop                                     Same as the fault kill: idle in the next clock, forces 0
Duty word and entry in one clock                No preload for that word. The first preload follows the word
                                                of the entry sample, 5 clocks after the entry
Entry flags and run dropping in one clock       No entry
``cbc_i`` in the first clock of a pulse         ``force_on`` stays set for two clocks, which is shorter than
                                                the rise dead time that ``qd_dpwm`` waits while the low side
                                                turns off
Configuration commit during a transient         ON follows one clock later and REST three. D and the
                                                direction keep the values of the entry
==============================================  =============================================================

Assertions
----------

==========================  ========================================================================
Assertion                   Property
==========================  ========================================================================
``TrnForceExclusive_A``     ``force_on`` and ``force_off`` are never set together for a phase
``TrnForceActive_A``        A force bit is set only while ``active`` is high
``TrnForceMask_A``          A force bit is set only for a phase of ``active_i | allowed_i`` of the
                            clock before
``TrnHoldSwap_A``           ``hold_swap`` equals ``active``
``TrnBounded_A``            ``active`` never stays high for 4,610 clocks
``TrnPreloadActive_A``      A preload is issued only while the unit is active or in the clock after
``TrnOnlyPulseOn_A``        ``force_on`` is set only in a pulse state
``TrnIdleQuiet_A``          In idle every force bit and ``add_all`` are 0
``TrnPulseLimitEnds_A``     A pulse ends in the clock after its ``cbc_i`` flag
``TrnBalanceSpacing_A``     The balance pipeline is idle when a new sample's flags arrive
==========================  ========================================================================

Measured response
-----------------

The step case ``trn_step_10_50`` of the top-level testbench (``make run-top_trn_step``) brings the
loop up at 10 A on the C plant with bank 0, the reset dead times and minimum times and the
reset ``TRN_*`` values with ``TRN_CTRL.EN`` set, then steps the load to 50 A and back to 10 A at
100 A/us. It measures the plant's Vout over 60 us from each step. With ``+TRN_OFF`` the same case
runs with the unit disabled.

==================  ====================  ====================  ===========  ===========
Step                Deviation, unit off   Deviation, unit on    1%, off      1%, on
==================  ====================  ====================  ===========  ===========
10 A to 50 A        204.8 mV              104.7 mV              40.8 us      never left
50 A to 10 A        151.6 mV              166.6 mV              17.3 us      45.9 us
==================  ====================  ====================  ===========  ===========

The second case, ``trn_step_40v_slow_adc``, moves the source to 40 V after the loop has settled
and returns every Vout conversion after the longest latency of 40 clocks. With the unit on it
measured 178.0 mV and 58.5 us for the step up and 141.4 mV and 11.4 us for the step down. It was
not run with the unit off.

The deviation target of 360 mV is met in all four steps, and the 30 us settling target is missed
in two of them, so both cases are listed as known issues. The first entry handles the step in
about 1.5 us. The handback duty is the duty of the old load, which on this plant differs by about
350 duty LSB between 10 A and 50 A because of the dead times, and the compensator corrects such
an offset only slowly. Vout therefore drifts after the handback, in some runs back to the entry
threshold, where the unit handles a second, smaller event, and in others out of the 1% band for
longer than 30 us. The forced drive overshoots the load by up to 60 A, because a sample reaches
the unit about 0.4 us after its conversion, and hold removes that excess before the handback.
The outcome is sensitive to small changes of timing: a revision whose volt-second step had one
register stage less measured 108.8 mV with no exit from the 1% band for the step down of the
first case.

Interaction with qd_dpwm
------------------------

After ``qd_dpwm`` cuts a pulse at its current limit, it keeps the high side off until its next
scheduled turn-on (the truncation hold), and this hold outranks ``force_on``. A phase that reached
its limit during a transient therefore rests until its next scheduled turn-on rather than for the
minimum off-time.
