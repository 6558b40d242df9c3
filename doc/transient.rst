Transient response
==================

``qd_transient`` takes the gates from the compensator when a load step moves Vout past a
deviation window. On an undershoot it forces every active phase on together, each phase in
pulses that end at its current limit or at a programmable maximum, and it tells ``qd_phase`` to
add every allowed phase, which joins the pulses at once. It ends the forced-on interval by charge
balance, once about Vout/Vin of the dip has been recovered, and then holds the phases off until
the inductor current is back at the load. Only then does it release the gates. The phases run on
at a handback duty that follows the new load, and the compensator continues from that duty
without a bump. The handback duty is a value of u, the duty at the nominal input, and the output
stage of ``qd_comp`` scales it to the present input voltage like every other value of u. An overshoot is handled the same way with on and off exchanged.

While the unit owns the gates, the compensator is preloaded after every value of u with the
handback duty, and the unit pins the output stage of ``qd_comp`` to the same value, so the pulses
that are scheduled in the meantime carry exactly that duty and there is no wound-up state to undo
at handback. A pending compensator bank swap is held, and current balancing and the offset
optimizer pause.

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
``cfg_dpwm_i``      in   ``cfg_dpwm_t``             DPWM configuration, for the dead times, the
                                                    minimum off-time and the period
``vref_i``          in   ``ref_t``                  Reference, Vout codes with 8 fraction bits
``sample_i``        in   ``vout_sample_t``          Clean Vout stream of ``qd_sample``
``current_i``       in   ``phase_current_t`` x6     Valley and peak per phase, for the load term
``vin_gain_i``      in   ``vin_gain_t``             Gain G of ``qd_comp``, for the load term and the
                                                    input hold-off
``control_i``       in   ``duty_word_t``            Control value u of ``qd_comp`` (``duty_o``)
``duty_i``          in   ``duty_word_t``            Duty words of ``qd_comp`` (``scaled_duty_o``)
``limited_i``       in   1                          ``input_limited_o`` of ``qd_comp``
``timing_i``        in   ``phase_timing_t`` x6      Timing bus of ``qd_dpwm``, not used by these rules
``active_i``        in   ``phase_mask_t``           Active phases
``allowed_i``       in   ``phase_mask_t``           Phases that ``qd_phase`` may add
``cbc_i``           in   ``phase_mask_t``           Synchronized cycle-by-cycle current limit flags
``enable_i``        in   1                          Regulation is running
``pgood_i``         in   1                          Power good of ``qd_seq``, for arming
``timebase_i``      in   ``timebase_t``             Master timebase, not used by these rules
``ctrl_o``          out  ``transient_ctrl_t``       Active flag, force masks, add-all, swap hold and
                                                    the pinned duty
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
``pin``                Equal to ``active``, replaces u in the output stage of ``qd_comp``
``pin_duty``           The pinned value H of u (see Handback duty)
=====================  ==============================================================================

In ``qd_top``, ``force_on`` and ``force_off`` drive ``gate_ctrl``, ``hold_swap`` drives
``hold_swap_i`` of ``qd_comp``, ``preload_o`` drives ``preload_i`` of ``qd_comp`` after the
sequencer's preload, and ``active`` drives ``transient_i`` of ``qd_regs`` (``STATUS.TRANSIENT``,
``IRQ_STATUS.TRANSIENT``) and of ``qd_telem`` (``CNT_TRANSIENT``). ``vref_i`` is the sequencer's
reference, ``enable_i`` is its regulate flag, ``pgood_i`` is its power good, and ``allowed_i`` is ``PWM_MODE.PHASE_EN`` and the
allowed mask of ``qd_fault``.

``pin`` and ``pin_duty`` drive ``pin_i`` and ``pin_duty_i`` of ``qd_comp``. For a sample whose u
enters the output multiplier in a clock with ``pin`` set, the duty word is formed from
``pin_duty`` instead of u, and its valid and tag are unchanged, so the path latency and the
missed-update rule are not affected. u itself, which ``qd_seq``, ``qd_sample`` and this unit
watch, is not pinned.

Configuration
-------------

==============================  ===========  ========================================================
Field                           Reset        Use
==============================  ===========  ========================================================
``TRN_CTRL.EN``                 0            Enables the unit. With EN at 0 the unit never leaves idle
``TRN_CTRL.MAX_ON``             2400         Longest forced pulse, fine steps
``TRN_ENTER.ENTER_THR``         6400         Entry threshold, 1/256 Vout code (25 codes, 100 mV)
``TRN_EXIT.EXIT_THR``           3200         Arming threshold, 1/256 Vout code (12.5 codes, 50 mV)
``TRN_HANDBACK.DUTY``           16384        Handback value of u, and duty reference, until two
                                             blocks have been averaged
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
``TrnHandback``   No force, duty pinned, final preload    No force, duty pinned, final preload
================  ======================================  ======================================

A forceable phase is one that is set in ``active_i | allowed_i``. ``qd_dpwm`` acts on
``force_on`` only for an armed phase that is set in its own active mask, so an allowed phase
joins the pulses in the clock in which ``qd_phase`` adds it.

================  ================  ======================================================================
From              To                Condition seen in clock t (state changes at the end of clock t)
================  ================  ======================================================================
any               ``TrnIdle``       run is 0 (abort, no final preload)
``TrnIdle``       ``TrnDrive``      run, armed, no input hold-off, ``limited_i`` at 0, and a
                                    sample's flags valid with ``over`` or ``under``
``TrnDrive``      ``TrnHold``       charge balance reached, or 4,096 clocks in drive and hold together
``TrnHold``       ``TrnHandback``   excess current removed, or 4,096 clocks in drive and hold together
``TrnHandback``   ``TrnIdle``       the second value of u after the currents of the new load are in (see
                                    Handback), or 4,096 clocks in handback
================  ================  ======================================================================

With run at 1 the unit therefore stays active for at most 4,096 + 4,096 clocks (17.1 us) per
entry, and it forces the gates for at most the first 4,096 of them. The direction is the one of the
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

The unit is disarmed after reset and while run is 0. In each run it arms only after power good.
A register records that ``pgood_i`` was seen high in a clock with run at 1, and it is cleared
while run is 0, so a later loss of power good during a step does not disarm the unit. Once that
register is set, a sample seen in idle with ``inside`` set arms the unit unless the input
hold-off is set (see Input hold-off), and an entry disarms it. A transient can therefore only
start once Vout has settled inside the exit window, both after the start and after every
transient.

The handover from soft start to regulation dips Vout by more than the enter threshold (at 48 V
and 5 A, and further at 36 V), and that dip belongs to the compensator. An entry there would also
hand back ``TRN_HANDBACK.DUTY``, because no duty block has been averaged yet, and at 36 V that
duty is about 5,000 LSB below the operating point, which the compensator then takes hundreds of
microseconds to recover. A load step that comes before Vout is back inside the exit window is
left to the compensator. Re-arming inside the enter window instead was tried on the top-level
cases, and every 50 A to 10 A release then entered a second time on the undershoot that follows
the overshoot handback, which kept Vout outside 1% for longer. An entry at twice the enter
threshold (200 mV) while the unit is not armed was also tried (``make run-top_xient`` with that
rule) and dropped. In ``xient_repeat`` the undershoot after a release handback reached 203 mV and
entered before the next step came. That case then saw seven entries, a deviation of 1.61 V and an
overcurrent hiccup, and ``xient_handback`` saw six entries on its first release. Both undershoots
come from the handback (see Release recovery), so the arming rule cannot be relaxed until the
handback leaves the current at the load.

The directed error s of a sample is ``err`` for an undershoot and ``-err`` for an overshoot.

Input hold-off
~~~~~~~~~~~~~~

A dip of Vin that falls and rises at up to 1.575 V/us is left to the compensator from the start of
the fall to the end of the recovery (compensator document, Recovery after an input dip). A faster
fall can take Vout below the output undervoltage threshold, and FaultUv then trips.
In the fall the output sags before the duty word reaches its clamp, because a duty word acts on
pulses that come up to a period after its Vin sample, at a lower input than it was computed for.
A rise of Vin drives the output up in the same way. At the bottom of a deep dip the duty sits at
its clamp, where ``qd_comp`` raises ``limited_i``, and forced pulses past the clamp would only
draw more current from a weak source. The unit therefore holds off its entries while the Vin in
use moves or ``limited_i`` is 1, and for 65,536 clocks (136.5 us) after.

The Vin in use is followed through the gain G (``vin_gain_i``), the Vin in use of ``qd_comp``
over the nominal input in units of 2^-16. A free-running 11-bit window counter, 0 in reset, counts
every clock, and a reference R takes G in every clock in which the counter reads 2047, so R is
renewed every 2,048 clocks (4.27 us). R is 65536 in reset. With G and R of clock t, the input has
moved in clock t + 2 when ``abs(G - R) > 2048``, which is 1/32 of the nominal input (1.5 V). A ramp of the Vin in use faster than about 0.4 V/us
therefore always moves, and the fall of 1.575 V/us of the compensator document (Recovery after an
input dip) is seen within 2.5 us of its start.

A trigger is a clock in which the input has moved or ``limited_i`` is 1. The hold-off is set in
the 65,536 clocks that follow a trigger seen with run at 1, and a clock with run at 0 clears it.
In a clock with the hold-off set, or with ``limited_i`` at 1, no sample starts a transient in
either direction. The hold-off also disarms the unit at the end of every clock in which it is set, so
once it has ended the unit arms at the first sample inside the exit window, as after a
transient. A transient that is already running when a hold-off starts runs to its end.

With every trigger renewing the hold-off, the last one comes at most 2,048 clocks before the Vin
in use stops moving, so the hold-off ends at least 130 us after the end of a ramp faster than
about 0.4 V/us, which is after the end of the recovery. A load step at a steady input does not
move the Vin in use and enters as before. A load step that comes within 136.5 us after a source step
of more than 1.5 V is left to the compensator.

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

While ``limited_i`` is 1, no pulse state forces anything (neither ``force_on`` nor the
``force_off`` of the rests), so the phases run on the pinned duty. The pulse timers keep running,
and the forces resume with them when the flag falls. The flag seen in clock t acts on the force
masks of clock t + 1.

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

That share assumes that the error follows the current. The output filter of this stage has a
time constant of 1.2 us (800 uF and 1.5 mOhm), which is as long as drive itself, so the error at
the end of drive still holds a capacitor part that the share does not see, and hold removes too
little in both directions. The figures below come from the trace of ``trn_step_10_50`` at 48 V
(``make run-top_trn_step PLUSARGS="+CASE=trn_step_10_50 +TRN_TRACE"``) and are the plant's.

=====================================  ===================  ===================
Quantity                               10 A to 50 A         50 A to 10 A
=====================================  ===================  ===================
Entry after the load ramp ends         0.60 us              1.23 us
Peak deviation before drive ends       101 mV below         107 mV above
Drive length                           304 clocks           604 clocks
Total current at the end of drive      110 A (60 A over)    -59 A (69 A under)
Share of the swing beyond the load     60%                  64%
Share that hold removed                42%                  41%
Total current at handback              68 A (18 A over)     -15 A (25 A under)
=====================================  ===================  ===================

Drive also ends late on the release. At 48 V the balance point leaves a quarter of the peak, and
the plant's Vout passes it 277 clocks before drive ends, during which the current falls by another
49 A. The sample spacing (100 clocks), the converter latency (20 clocks), the median of three of the
clean stream (one sample) and the pipeline of the unit add up to about 230 clocks at most.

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

The compensator is pinned to the handback duty H (see Handback duty) while the unit owns the
gates. In drive, in hold, and in handback until the final preload, every ``control_i.valid`` in
clock v is followed by ``preload_o.valid`` in clock v + 1, with

    preload_o.duty  = H as held in clock v (``pin_duty``)
    preload_o.error = e_h

where ``e_h`` is the window error that the compensator will form for its next sample if that
sample repeats the newest code (see Handback error). The preload is sampled by ``qd_comp`` 8
clocks after its sample and is always visible to the next sample (see the compensator document,
Preload). Every value of u that the compensator computes after the first preload is therefore
``H + b0 * (e - e_h)``, rounded, with e the window error of its sample, as long as neither the
history nor the accumulator saturates. Because ``pin`` replaces u in the output stage while the
unit is active, the phases load exactly H scaled to the present input at their update points,
whatever the error of the sample.

At the end of hold the forces fall to 0 in the clock in which handback is entered, and every
phase continues at once on its own schedule at the pinned duty. The gates are not held until each
phase's next update point, because the inductor current already matches the load at that moment,
and every further forced clock would move it away by up to 85 A/us on this stage (all phases off
at 12 V across 140.9 nH). The phases take the handback duty at their update points instead.

Handback then waits for the phase currents of the new load. From the first clock of handback, the
unit counts for each phase the ``current_i`` samples with ``valid`` set
and both taint flags clear, up to two. The currents are in (``fresh``) in a clock in which every
phase of ``active_i`` has two. The second sample of a phase was taken wholly after the hold, so H
then reflects the new load. Meanwhile H follows every new sample, and the preloads and the pinned
words carry it.

The first value of u seen in a clock after ``fresh`` is followed by the final preload. H is frozen
from that word on, so the final preload and every later pinned word carry the same value. The next
value of u ends the transient. ``active``, ``pin`` and ``hold_swap`` fall in the clock after that
word, and the first word that leaves the output stage unpinned is the second one after the final
preload, which ``qd_comp`` has always computed from the preloaded state. A held bank swap is
applied at the commit of the next sample. If the currents are not in after 4,096 clocks in
handback, for example because every valley sample is tainted, the transient ends at that bound,
and the preload of the newest word stands as the handback.

Handback duty
-------------

Duty reference
~~~~~~~~~~~~~~

D is the duty at which the phases carried the load before the step. The charge-balance rule and
the volt-second step use it as the estimate of Vout/Vin, since the duty of a buck stage is
Vout/Vin plus its losses. The unit averages the duty words of ``duty_i`` in blocks of 16 while it
is idle and running: the words of a block are summed, and at the sixteenth word the block value
``floor(sum / 16)`` becomes the newest block and the previous newest block becomes the older one.
A block restarts when the unit leaves idle, and both blocks are forgotten while run is 0. At the
entry, D is taken from the older block, which ended at least 16 words (1.3 master periods) before
it, so the reaction of the loop to the step does not enter D. Before two blocks have been
averaged, D is ``TRN_HANDBACK.DUTY``.

Handback duty
~~~~~~~~~~~~~

The handback duty H is a value of u. The unit averages the values of ``control_i`` in blocks of
16 in the same way, and keeps with each block the load term L (below) of the clock of its
sixteenth value. ``U_ref`` and its load term ``L_ref`` are taken from the older block. Because u
does not move with Vin, a source step that comes with the load step needs no correction here, and
``qd_comp`` scales H to the present input.

The losses that depend on the load move the duty. On this stage the largest part is the dead time
before the high-side turn-on: where a phase's valley current is below zero, the high-side body
diode carries it through that dead time, and the switch node sits at Vin instead of ground, which
adds ``dead_rise / (16 P)`` to the effective duty (327 duty LSB at the reset dead time of 96 fine
steps). At 10 A and six phases every valley is negative, and at 50 A none is, so the duty at 10 A
is about 350 LSB lower. The resistance of the phases adds about 40 LSB between 10 A and 50 A at
48 V. The handback duty is

    H = clamp(U_ref - L_ref + L, 0, 65535)

with ``U_ref`` and ``L_ref`` of the entry (both follow the older block while the unit is idle).
Before two blocks of u have been averaged, H is ``TRN_HANDBACK.DUTY``. H is registered every
clock (``pin_duty``). H in clock t follows L of clock t - 1 and ``U_ref`` and ``L_ref`` of clock
t - 2. H is frozen by the final preload (see Handback). Even at a steady load, H therefore
differs from the averaged u by the change of L since the sixteenth value of the older block, which
was up to 2 LSB at the settled 10 A and 50 A points before the steps of ``top_trn_step``. A check
of H against earlier values of u must allow for exactly that change.

Load term
~~~~~~~~~

For every phase the unit keeps the newest valley code and the newest peak code whose taint flag
is clear (512 after reset). With N the number of phases in ``active_i``, and for the active
phases,

    S   = sum of (peak + valley - 1024)
    M   = floor(S * F(N) / 2^15)                 mean phase current, 31.25 mA per unit
    Z   = number of phases with valley < 512
    Lr  = floor(floor(M * 435 / 16) * 22370 / 2^22)          resistive term
    Ld  = floor(floor(dr * Q(P) * Z / 256) * F(N) / 2^15)   dead-time term as a duty
    L   = sat_16(Lr - floor(Ld * G / 2^16))

with the constant tables

    F(N) = round(2^15 / N) for N = 1 to 6, and F(0) = 0
    Q(P) = round(2^20 / (32 j + 16)) with j = max(16, floor(P / 32))

where P is ``cfg_dpwm_i.period``, ``dr = max(dead_rise, 16)`` the effective rise dead time of
``qd_dpwm``, and G the gain ``vin_gain_i`` of ``qd_comp``, the present input over the nominal
one in units of 2^-16. F is ``count_reciprocal`` of ``qd_pkg``, which also gives the table of
``qd_matrix``. L is in units of u. The resistive drop over the nominal input (22370 is
``round(2^26 / 3000)``) is already a value of u, and the dead time, a fixed fraction of the
period, is carried over to u by G. At Vin code 3000, G is 65536 and L is the duty term itself.
``dr * Q(P) / 256`` is the duty of one dead time, ``dr * 4096 / P``, to within 1.4% for periods
of 1,152 to 1,248 clocks. The factor 435 stands for the phase resistance of the stage, 3.4 mOhm
(winding 1.0 mOhm, high-side switch 4.0 mOhm at a duty of 0.25, low-side switch 1.8 mOhm at
0.75): 3.4 mOhm times 31.25 mA (one unit of M) over 16 mV (one Vin code), times 65536, is 435.2.
A stage with other switches needs another factor.

A sample seen in clock c enters the kept codes in clock c + 1. L in clock t follows the kept
codes and ``active_i`` of clock t - 8, ``dead_rise`` and ``period`` of clock t - 7, and G of
clock t - 4. L is 0 in the first two clocks after reset. A high side that turns off into a
negative current (``peak < 512``) also raises the effective duty by up to one fall dead time.
This term is not formed, so at such light loads H is too high by that amount.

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
                                                word that ends handback, so the swap is applied at the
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
                                                turns off, and ``qd_dpwm`` does not start a forced pulse
                                                while the limit is high
Duty word and ``fresh`` in one clock            The word is not the final one. The final preload follows
                                                the first word in a later clock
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
``TrnBounded_A``            ``active`` never stays high for 8,194 clocks
``TrnPreloadActive_A``      A preload is issued only while the unit is active or in the clock after
``TrnOnlyPulseOn_A``        ``force_on`` is set only in a pulse state
``TrnIdleQuiet_A``          In idle every force bit and ``add_all`` are 0
``TrnEntryAfterPgood_A``    An entry comes only after power good in the same run
``TrnPulseLimitEnds_A``     A pulse ends in the clock after its ``cbc_i`` flag
``TrnBalanceSpacing_A``     The balance pipeline is idle when a new sample's flags arrive
``TrnPreloadPin_A``         Every preload carries ``pin_duty`` of the clock before
``TrnPinFinal_A``           H is frozen only in handback, after the currents are in
``TrnLimitedNoPulse_A``     ``force_on`` is never set in the clock after ``limited_i`` was 1
``TrnLimitedNoEntry_A``     No entry while ``limited_i`` is 1
``TrnHoldOffNoEntry_A``     No entry while the input hold-off is set
``TrnHoldOffStart_A``       A trigger with run at 1 sets the hold-off for the next 65,536 clocks
``TrnHoldOffDisarmed_A``    The unit is disarmed in the clock after a clock with the hold-off set
``TrnLoadPhaseCount_A``     The negative valleys never outnumber the active phases
==========================  ========================================================================

Measured response
-----------------

The step cases of the top-level testbench (``make run-top_trn_step``) start the converter as you
would: the sequencer configuration, ``SMP_LEAD.IPH_LEAD`` of 12 and ``TRN_CTRL.EN``, then enable,
soft start and power good at 5 A. The load then ramps to 10 A at 0.1 A/us and settles for
400 us. Each case steps the load to 50 A at 100 A/us, measures the plant's Vout
for 60 us, waits 100 us, releases to 10 A at 100 A/us and measures again. A case fails when a
deviation exceeds 360 mV, when Vout is outside 1% of 12 V later than 30 us after the step
starts, when the unit never entered, or on any fault event. The cases use bank 0 with the reset
dead times and minimum times and the reset ``TRN_*`` thresholds. With ``+TRN_OFF`` the unit
stays disabled.

==========================  ===========================================================
Case                        Input
==========================  ===========================================================
``trn_step_10_50``          48 V
``trn_step_36v``            36 V, the bottom of the input range
``trn_step_60v``            60 V, the top of the input range
``trn_step_40v_slow_adc``   48 V, moved to 40 V before the ramp, with every Vout
                            conversion returned after the longest latency of 40 clocks
==========================  ===========================================================

Each case was run once on seed 1, in its own process with ``+SHARD`` and the run arguments of
the Makefile. The deviation is the largest distance of the plant's Vout from 12 V, and the
settling time is the last time that Vout was outside 1% after the step starts, where 0.0 means
that it never left the band.

The figures of each case are printed in its log (``make run-top_trn_step``) and summarized in
the README, which names the run they come from.

Release recovery
~~~~~~~~~~~~~~~~

The release from 50 A to 10 A settles more slowly with the unit than without it. With
``+TRN_OFF`` the compensator alone brings the 48 V release back within 1% after 17.3 us
(154.0 mV), while the step from 10 A to 50 A then deviates 206.6 mV and needs 40.9 us, which
misses the target (``make run-top_trn_step PLUSARGS="+CASE=trn_step_10_50 +TRN_OFF"``). With the
unit the release needs 23.3 us. The handback comes with the total current 25 A under the load (see
Excess current), and the phases then run at the pinned duty for 5.0 us while the unit waits for
two clean current samples of every phase. That duty is right for the new load, so nothing makes
up the shortfall, and Vout sags from 11.98 V to 11.89 V before the compensator takes over. The
rest of the time is the compensator's recovery from that sag, and it depends on the bank.

The same release in ``xient_repeat`` (``make run-top_xient PLUSARGS="+CASE=xient_repeat
+TRN_TRACE"``) hands back with the current 27 A under the load, pins the duty for 5.25 us, and
leaves idle with Vout at 11.84 V, still falling, so the unit is not armed when the next step comes
2.7 us later. The compensator then has to make up that sag and the new 40 A step together, and
the case ends in overcurrent hiccups (see the known issues). From a settled output the
compensator alone keeps the same step to 206.6 mV with phase peaks of 13.0 A to 15.9 A (the
``+TRN_OFF`` run above), so the limit is not reached from the balancing trims or the offsets of a
settled loop. The trims and offsets during the sag were not examined.

The part that belongs to the unit is therefore the late end of drive, the share that hold
removes and the pinned wait. A hold that removed 1.5 times its present share would have removed
62% and 63% of the swing in this trace, against the 64% and 60% that lie beyond the load, but
that factor comes from one operating point and has not been run.

Drive ends late because the clean stream lags the output while the phases are forced. The median
of three of ``qd_sample`` rejects every sample of a monotone swing, so in the 10 A to 50 A step of
``xient_repeat`` the clean stream repeated the entry code 2973 for two samples while the untainted
raw codes were 2984 and 2988. A drive that followed the raw stream ended 99 clocks after the entry
instead of 304, but then the error never went below zero, hold ended at once, and the release
handed back 36 A under the load. A handback at the first word of handback, with the compensator
running while the unit waits for the currents, brought every release of ``top_trn_step`` within
1% after at most 2.6 us when a second preload added the change of the load term, limited to the
handback duty of the new load. The releases at 36 V and 40 V then entered a second time, so the
change was not kept. The known issues list gives the figures of each try.

Interaction with qd_dpwm
------------------------

When ``qd_dpwm`` cuts a pulse at its current limit, it keeps the high side off until its next
scheduled turn-on (the truncation hold). A fresh ``force_on`` outranks that hold, so a phase that
reached its limit in drive starts its next forced pulse once its rest is over, after the minimum
off-time. A ``force_on`` that was already high in the clock of the cut is not fresh until it
falls, and the pulse timer of this unit always lowers ``force_on`` in the clock after the limit
is seen. The limit and the kill still win at every moment: ``qd_dpwm`` cuts a forced pulse at the
limit once the blanking has passed and does not start a forced pulse while the limit is high.
The kill turns both gates off in the next clock with no register in between, whatever the
forces (see the DPWM document, Gate sequencer).
