Sequencer
=========

``qd_seq`` decides when the converter runs and what reference the compensator regulates to. It
starts the converter into a prebiased output, ramps the reference up in soft start and down in
soft stop, applies tracking and margining, asserts power good, and restarts the converter after a
hiccup or a latched fault that ``qd_fault`` has ended. It holds no timer of its own besides the
power-good count. The ramps are paced by the master period, and the hiccup time and retry count
belong to ``qd_fault``.

The sequencer is the only source of ``run``. While ``run`` is low, ``qd_top`` kills every channel
of ``qd_dpwm`` and freezes ``qd_comp``. Before ``run`` rises, the sequencer measures the output,
preloads the compensator with a value of u that matches it (u is the duty at the nominal input of
48 V, see the compensator document), and waits until that value has reached the compensator
output. It then raises ``run`` and pulses ``rearm`` in the same clock, so every
channel is re-armed at its own update point with a duty computed from the preload. Soft start runs
in diode emulation. At its end the sequencer preloads the compensator a second time, with the duty
of continuous conduction, and takes each channel out of diode emulation during the first high-side
pulse on that duty.

This document gives every rule that a clock-exact model of the unit needs. Clock t is the cycle
that ends with a rising edge of ``clk_i``. An input "sampled in clock t" is captured by that
edge, and a register "in clock t" holds its value during the cycle. A master period start is a
clock with ``timebase_i.master_start`` high.

Ports
-----

=====================  ===  ====================  ======================================================
Port                   Dir  Type or width         Description
=====================  ===  ====================  ======================================================
``clk_i``              in   1                     Clock, 480 MHz
``rst_ni``             in   1                     Asynchronous active-low reset
``cfg_i``              in   ``cfg_seq_t``         Active sequencer configuration (``SEQ_RAMP``,
                                                  ``SEQ_PGOOD``, ``SEQ_MARGIN``)
``target_i``           in   ``ref_t``             Target reference, ``CMP_VREF`` (``cfg.comp.vref``)
``enable_i``           in   1                     Enable, synchronized ``en_i`` or ``CTRL.EN``
``fault_i``            in   ``fault_ctrl_t``      Kill, hiccup, restart, latched and fault from
                                                  ``qd_fault``
``vout_i``             in   ``vout_sample_t``     Clean Vout stream from ``qd_sample``
``aux_i``              in   ``aux_sample_t``      Auxiliary stream from ``qd_sample`` (a Vin code
                                                    is awaited)
``track_code_i``       in   ``vout_code_t``       Tracking code, Vout codes
``track_valid_i``      in   1                     ``track_code_i`` is valid
``timebase_i``         in   ``timebase_t``        Master timebase from ``qd_dpwm`` (``master_start``)
``timing_i``           in   ``phase_timing_t``    Timing bus of every channel from ``qd_dpwm`` (``run``,
                            x 6                   ``update`` and ``period_start`` are used)
``hs_i``               in   ``phase_mask_t``      High-side gates, ``hs_o``
``armed_i``            in   ``phase_mask_t``      Armed channels from ``qd_dpwm``
``duty_i``             in   ``duty_word_t``       Control value u of ``qd_comp`` (``duty_o``)
``transient_i``        in   1                     ``qd_transient`` owns the gates
``ctrl_o``             out  ``seq_ctrl_t``        State, run, reference, rearm, soft start, regulate,
                                                  power good and follow
``diode_emulation_o``  out  ``phase_mask_t``      Channels held in diode emulation by the sequencer
``preload_o``          out  ``preload_t``         Compensator preload, one clock per request
=====================  ===  ====================  ======================================================

Every output is a register, a decode of the state register or the AND of two registers, and every
output is 0 in reset.
``qd_top`` connects the outputs as follows.

======================  ===========================================================================
Output                  Use in ``qd_top``
======================  ===========================================================================
``ctrl_o.run``          ``gate_ctrl.kill`` is the fault kill ORed with ``~run`` on every phase, and
                        ``qd_comp`` ``freeze_i`` is ``~run``
``ctrl_o.vref``         ``qd_comp`` ``vref_i`` and ``qd_transient``
``ctrl_o.follow``       ``qd_comp`` ``follow_i``
``ctrl_o.rearm``        ``gate_ctrl.rearm``
``diode_emulation_o``   ORed into ``gate_ctrl.diode_emulation``
``ctrl_o.regulate``     Enables ``qd_transient``, phase add and shed, ``qd_matrix`` and ``qd_offset``
``ctrl_o.pgood``        ``pgood_o`` and ``STATUS.PGOOD``
``ctrl_o.state``        ``STATUS.SEQ_STATE``
``preload_o``           ``qd_comp`` ``preload_i``, ahead of the preload of ``qd_transient``
======================  ===========================================================================

Parameters
----------

==================  =======  ======================================================================
Parameter           Default  Meaning
==================  =======  ======================================================================
``FillSamples``     16       Clean samples since reset before the first prebias measurement
                             (1 to 16)
``PreloadWords``    2        Duty words after the preload before ``run`` rises (at least 2)
``PgoodCountW``     16       Width of the power-good count
==================  =======  ======================================================================

The defaults are the design. Proofs may lower ``FillSamples`` and ``PgoodCountW`` to keep their
depth small. ``PreloadWords`` must stay at 2 or more (see `Prebias`_).

States
------

The state is ``seq_state_e`` and is shown in ``STATUS.SEQ_STATE``.

=================  =====  ====  ==========  ==========  ===========================================
State              Code   run   soft_start  regulate    Meaning
=================  =====  ====  ==========  ==========  ===========================================
``SeqOff``         0      0     0           0           Disabled, gates off
``SeqPrebias``     1      0     0           0           Measuring the output and preloading
``SeqSoftStart``   2      1     1           0           Ramp in diode emulation, then handover
``SeqRegulate``    3      1     0           1           Normal regulation
``SeqSoftStop``    4      1     0           0           Reference ramps down to 0
``SeqHiccupWait``  5      0     0           0           ``qd_fault`` runs its hiccup wait
``SeqLatched``     6      0     0           0           ``qd_fault`` holds a latched fault
=================  =====  ====  ==========  ==========  ===========================================

``run``, ``soft_start`` and ``regulate`` are registers loaded with the decode of the next state,
so they change in the same clock as ``ctrl_o.state``. Code 7 is never used. After reset the state
is ``SeqOff``.

Transitions
~~~~~~~~~~~

The next state is decided in clock t from the state and the inputs sampled in clock t, and it is
the state from clock t + 1. The first row that matches decides. In the table, *latched* is
``fault_i.latched``, *hiccup* is ``fault_i.hiccup & ~fault_i.restart``, *wait over* is
``fault_i.restart | ~fault_i.hiccup``, and *enable* is ``enable_i``.

=================  ==================================================  ==================
From               Condition in clock t                                To, from t + 1
=================  ==================================================  ==================
any state          latched                                             ``SeqLatched``
``SeqOff``         enable and not ``fault_i.hiccup``                   ``SeqPrebias``
``SeqPrebias``     hiccup                                              ``SeqHiccupWait``
``SeqPrebias``     not enable                                          ``SeqOff``
``SeqPrebias``     the last preload word arrives (see `Prebias`_)      ``SeqSoftStart``
``SeqSoftStart``   hiccup                                              ``SeqHiccupWait``
``SeqSoftStart``   not enable                                          ``SeqSoftStop``
``SeqSoftStart``   handover done (see `Handover to regulation`_)       ``SeqRegulate``
``SeqRegulate``    hiccup                                              ``SeqHiccupWait``
``SeqRegulate``    not enable                                          ``SeqSoftStop``
``SeqSoftStop``    hiccup                                              ``SeqHiccupWait``
``SeqSoftStop``    enable                                              ``SeqSoftStart``
``SeqSoftStop``    level is 0 (see `Soft stop`_)                       ``SeqOff``
``SeqHiccupWait``  wait over and enable                                ``SeqPrebias``
``SeqHiccupWait``  wait over and not enable                            ``SeqOff``
``SeqLatched``     hiccup                                              ``SeqHiccupWait``
``SeqLatched``     enable                                              ``SeqPrebias``
``SeqLatched``     not enable                                          ``SeqOff``
=================  ==================================================  ==================

A state with no matching row stays. In ``SeqOff`` a hiccup request is ignored. ``SeqLatched``
leaves only when ``fault_i.latched`` is low, which ``qd_fault`` clears on ``CTRL.FAULT_CLR`` or an
enable toggle.

``ctrl_o.rearm`` is high for exactly one clock, the first clock of ``SeqSoftStart`` entered from
``SeqPrebias``. Soft start entered from soft stop does not rearm, because ``run`` never fell.

The sequencer makes no assumption about ``fault_i.hiccup`` in the clock after ``fault_i.restart``.
A hiccup fault that is still present trips again in the restart clock (see the fault manager
document, section Responses), so ``fault_i.hiccup`` is high again from the next clock, or
``fault_i.latched`` if the retries are used up. The sequencer has entered ``SeqPrebias`` by then,
and the hiccup takes it back to ``SeqHiccupWait`` one clock later. The preload words cannot arrive
that early, so ``run`` stays low and no channel is re-armed into a fault that is still present.
``SeqRestartRetrip_A`` checks this transition.

Reference
---------

The reference is built from three values, all in Vout codes with 8 fraction bits (``ref_t``).

=========  ========  ==============================================================================
Value      Bits      Meaning
=========  ========  ==============================================================================
goal       20        Target with margining, ``clamp(target_i + 256 * MARGIN, 0, 2^20 - 1)``
level      20        Ramp level. Starts at the prebias, ramps toward goal, or toward 0 in soft stop
vref       20        ``ctrl_o.vref``, the level limited by the tracking code
=========  ========  ==============================================================================

``MARGIN`` is ``SEQ_MARGIN.MARGIN``, a signed 12-bit count of Vout codes. goal is a register
loaded in every clock from ``target_i`` and ``cfg_i.margin`` of the clock before. level and vref
are 0 in ``SeqOff``, ``SeqHiccupWait`` and ``SeqLatched``. They are cleared at the edge into those
states, so they read 0 from the first clock of the state.

Ramp arithmetic
~~~~~~~~~~~~~~~

``SEQ_RAMP.SS_STEP`` (S) and ``SEQ_RAMP.STOP_STEP`` (P) are unsigned 16-bit steps in 1/256 Vout
code per master period. The reset value 960 is 3.75 codes (15 mV) per period, so at the nominal
period of 2.5 us the ramp from 0 to 12 V (3000 codes, 768,000) takes 800 periods, 2.0 ms. In a
master period start m, level steps once if the state in clock m allows it::

    toward(x, g, s) = min(x + s, g)   if x < g
                      max(x - s, g)   if x > g
                      x               if x = g

    SeqSoftStart, after the first armed channel:   level(m + 1) = toward(level(m), goal(m), S)
    SeqRegulate, transient_i low in clock m:        level(m + 1) = toward(level(m), goal(m), S)
    SeqSoftStop:                                    level(m + 1) = max(level(m) - P, 0)

The sums are exact (21 bits), so no step wraps. S and P are those of clock m - 1. Outside these
cases level keeps its value, except in the prebias measurement and the clearing above. A step of
0 holds the ramp. In soft start, level does not move until ``armed_i`` has been nonzero in an
earlier clock of the run states, so the ramp never runs ahead of channels that are still waiting
for their first duty.

vref follows its target T in small slews, one at each clean sample. T is level, limited by the
tracking code while tracking is active::

    T(t) = min(level(t), 256 * track_code)   if tracking is active in clock t - 1
           level(t)                          otherwise

Tracking is active in a clock when ``SEQ_MARGIN.TRACK_EN`` is 1 and ``track_valid_i`` is 1, both
sampled in that clock, and ``track_code`` is ``track_code_i`` of the same clock. The slew of a
rise is ``sigma(S)`` and the slew of a fall is ``sigma(P)`` in ``SeqSoftStop`` and ``sigma(S)``
otherwise, with::

    sigma(s) = floor(s / 16) + floor(s / 64) + floor(s / 128) + 1

which is just over s / 12. For every step from 640 up, and for most smaller ones, the 12 grid
samples of a master period move vref by at least one ramp step, so vref stays less than two steps
behind level. In a clock t with ``vout_i.valid`` high and
the state in clock t ``SeqSoftStart``, ``SeqRegulate`` or ``SeqSoftStop``::

    vref(t + 1) = min(vref(t) + sigma, T(t))   if vref(t) < T(t)
                  max(vref(t) - sigma, T(t))   if vref(t) > T(t)

The slew of clock t is computed from S and P of clocks t - 2 and t - 3. A valid in the clock right
after any change of vref is skipped, and the next sample makes up for it. A whole ramp step at the
master period start would instead change the error of one grid sample only, and the phase whose
update point takes that sample would get the extra on-time in every period of the ramp. At a step
of 3840 (24 V/ms) that kick is about 2,700 duty LSB, enough to drive one phase of a soft start
from 3 V at 5 A into the overcurrent limit while the others carry about 3 A.

vref is therefore the lower of the ramped target and the tracking code, and it follows a step of
the tracking code, up or down, at about S per master period, like a margin step. Without this
limit, a step would kick the duty by b0 times the step (about 1,800 for a step of 10 codes with
the coefficients of the top-level testbench), far more than the reset span of 256 of the Vout span
rule of ``qd_sample``, so an unchanged code under a step outside its band would come close to
being taken for a stuck converter, held off only by the rule's hold count. When
``track_valid_i`` drops or ``TRACK_EN`` is cleared, vref slews back to level in the same way.

Reference feed-forward
~~~~~~~~~~~~~~~~~~~~~~

``ctrl_o.follow`` is high in ``SeqRegulate`` and in ``SeqSoftStop`` outside the stop preload (see
`Soft stop`_), loaded like ``run`` from the next state. While it is high, ``qd_comp`` adds every move of vref to u at the duty of
the nominal input (see the compensator document, section Reference feed-forward), so a margin
step, a tracking move or the soft-stop ramp moves the duty at once and the loop corrects only
what the feed-forward misses. In ``SeqSoftStart`` the converter runs in diode emulation, where the
output does not follow the duty of continuous conduction, so the ramp is left to the loop there.
For the same reason ``qd_top`` holds ``follow_i`` of ``qd_comp`` low while ``ctrl_o.de_on`` of
``qd_phase`` is high. A move of the reference in diode emulation then reaches u only through the
loop and the steps of ``qd_phase_duty``, and the exit duty of that unit follows vref, so the
continuous duty is right when diode emulation ends (see the phase manager document, Continuous
duty and exit duty).

Margining and target changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A commit that changes ``CMP_VREF`` or ``SEQ_MARGIN.MARGIN`` changes goal from the second clock
after the copy. In ``SeqSoftStart`` and ``SeqRegulate`` level then ramps to the new goal at S per
master period, up or down, so a margin of +30 codes (120 mV) with the reset step takes 8 periods.
While ``transient_i`` is high in ``SeqRegulate`` the ramp holds, so the reference does not move
under a handback. goal is clamped to the 20-bit range, so a negative margin larger than the
target gives 0.

In regulation the reference feed-forward carries the move into u, so the output settles with the
ramp instead of on the slow tail of the loop. In case ``seq_track_margin`` of
``make run-top_seq`` (10 A, 48 V in), the output 200 us after the commit was 12.129 V for a margin
of +30 codes and 11.883 V for -30 codes, and 300 us after a tracking code of 2750 (11.0 V) it was
10.996 V. The phase currents stayed at or below 9.3 A from the first commit on.

Prebias
-------

The sequencer keeps a window of the 16 newest clean Vout codes, shifted by every ``vout_i.valid``
in every state, with two running sums: W16 over all 16 codes and W12 over the 12 newest. A code
with ``vout_i.valid`` in clock t is part of both sums from clock t + 1. It also keeps the newest
Vin code, taken from ``aux_i`` when ``valid`` is 1, ``chan`` is ``AuxVin`` and ``tainted`` is 0,
usable from the clock after it arrives.

In ``SeqPrebias`` the sequencer runs a fixed sequence of steps. Clock a is the first clock in
``SeqPrebias`` in which at least ``FillSamples`` clean samples have been seen since reset and a Vin
code has been taken since reset. Both are normally true long before the first enable, so a is
usually the first clock of the state.

=========  =====================================================================================
Clock      Step
=========  =====================================================================================
a          W16 is captured
a + 1      The product ``W16 * 22370`` is formed, level is loaded with ``min(16 * W16, goal)``
a + 2      vref is loaded with the level, limited by the tracking code (below)
a + 3      12 * vref is formed, and the product is cleared if ``16 * W16`` is above vref
a + 4      The preload error is formed from W12 as it is in clock a + 4
a + 5      ``preload_o.valid`` is high with the preload duty and error
after      ``duty_i.valid`` is counted in every clock after a + 5
=========  =====================================================================================

In clock a + 2 vref is loaded with ``min(level, 256 * track_code)`` if tracking is active in clock
a + 1 (sampled as above), and with level otherwise. level and vref then keep their values for
the rest of the state.

The ramp start is the mean of the 16 codes, ``16 * W16`` in vref units, which is exact. If the
prebias is above goal, level and vref start at goal, the preload duty is 0, and the output falls
to it in soft start. A tracking code below the prebias gives the same start, with vref at the
tracking code and level at the prebias.

Preload duty and error
~~~~~~~~~~~~~~~~~~~~~~

The preload duty is the prebias as a duty at the nominal input, because ``qd_comp`` scales its
output to the present Vin itself::

    D = floor(W16 * 22370 / 2^16)

22370 is ``round(2^26 / 3000)`` (``VinNominalRecip`` of ``qd_pkg``), the reciprocal of the nominal
Vin code. With 4 mV per Vout code and 16 mV per Vin code, the duty fraction Vout / 48 V is
``4 c / (16 * 3000)`` for a Vout code c. W16 is 16 c, so ``W16 * 22370 / 2^16`` is that fraction in
1/65536. For example, 16 codes of 3000 (12 V) give ``D = floor(48000 * 22370 / 65536) = 16384``
at every input voltage. The Vin code is still awaited before clock a, so that the feed-forward of
``qd_comp`` has a measured input before the first pulse.
D fits in 16 bits without a clamp, and ``qd_comp`` clamps its output to the duty limits.

When ``16 * W16`` is above vref in clock a + 3, that is above goal or above the tracking code,
the preload duty is 0 instead of D. In diode emulation at light load the conversion ratio is above the duty, so a
preload of the prebias over Vin lifts the output further and can reach the overvoltage
threshold. With a duty of 0 the converter delivers nothing and never sinks current, and the
load brings the output down to the reference, where the compensator takes over from its lower
duty limit. The preload error is formed as below in both cases.

The preload error is the error that ``qd_comp`` forms for a window sum W12 at the reference
vref::

    e_h = sat_18(floor((12 * vref - 256 * W12) / 8))

with vref as loaded in clock a + 2 and W12 as it is in clock a + 4 (codes with ``vout_i.valid``
up to clock a + 3).

Waiting for the preload
~~~~~~~~~~~~~~~~~~~~~~~

``qd_comp`` applies a preload at the commit of a sample in flight, or in a rewrite run of its own
that a sample can abandon (see the compensator document, section Preload). In both cases the
first duty word after the preload may still come from the old state, and the second is always
computed from the preloaded state. The sequencer therefore counts the clocks after a + 5 with
``duty_i.valid`` high (a word in clock a + 5 itself is not counted). In the clock w in which the
count reaches ``PreloadWords``, the next state is ``SeqSoftStart``. From clock w + 1 ``run`` is
high and ``rearm`` is high for that one clock. Because ``qd_dpwm`` writes the word of clock w into
the next-duty registers in clock w + 2, after the channels have seen ``rearm``, every channel is
armed by a word computed from the preload. It starts at its own update point after that.

The compensator stays frozen through ``SeqPrebias``. It applies the preload while frozen, and the
frozen words follow the preloaded state.

Soft start
----------

Soft start runs with every bit of ``diode_emulation_o`` high, so every channel runs in diode
emulation and a prebiased output is never discharged through the low side. The ramp is done in
clock t when, all in clock t:

* level equals goal,
* ``armed_i`` has been nonzero in an earlier clock of the run states,
* the newest clean sample was at or below the reference, that is ``256 * code <= vref`` for the
  sample with ``vout_i.valid`` in an earlier clock, compared with the vref of its valid clock, and
* the same sample was no more than 1/128 of the reference below it, that is
  ``256 * code >= vref_p - floor(vref_p / 128)`` with vref_p the vref of the clock before its
  valid, and
* no overshoot clamp (below) is running.

The handover to regulation then starts in clock t + 1. The third condition keeps diode emulation
on while a prebias above the target falls to it. The fourth keeps it on while the output still
lags a fast ramp, which happens at light load, where the discontinuous converter follows the
reference slowly (about 1.1 V behind a ramp of 24 V/ms at 1 A). A handover from such a lagging
output leaves the gap to the integral action of the compensator in continuous conduction, which
is slow for a gap of this size (0.34 V were still left 182 us later at power good).

With a ramp start B below goal (both in vref units), level reaches goal at the
``ceil((goal - B) / S)``-th master period start after a channel is armed, and the ramp is done two
clocks later if the newest sample is then within 1/128 below the reference. A cold start from 0 V to 12 V
with the reset step takes 800 periods (2.0 ms at the nominal period), and the handover adds one to
two periods.

The ramp is done only when a clean sample lies at or below the reference, so the duty must be
free to fall in soft start. Duty limits that hold the duty word above what the discontinuous
converter needs (for example ``PWM_DUTY_LIM`` with both fields at a quarter, 10 A and 48 V in)
lift the output past the reference, and soft start then never ends. Set such limits after the
state has reached ``SeqRegulate``.

A start into a load near full load is not covered. The channels start one by one at their own
update points, and each builds its share of the load current in its first pulses. The channels
that start first keep a larger share, and the split lasts as long as balancing is off. A start at
45 A from 12 V (case ``loop_steady`` of ``make run-top_loop`` with
``PLUSARGS="+CASE=loop_steady +SEQ_TRACE_FROM=0 +SEQ_TRACE_TO=40000"``) left phases 3 and 4, the
first to start, with peaks of 15.1 A and 15.4 A against 11.9 A to 12.6 A on the others, 48 us
into regulation. At 60 A (case ``seq_start_full_load`` of ``make run-top_seq``, constant current
from 12 V) these phases stay at the 18 A cycle-by-cycle limit for the overcurrent run, and the
start ends latched after three hiccups.

Overshoot in soft start
~~~~~~~~~~~~~~~~~~~~~~~

The preload duty of a prebias below goal is the duty of continuous conduction. At light load the
converter runs discontinuous in diode emulation, and that duty lifts the output faster than the
compensator, tuned for continuous conduction, can pull the duty down. From a 12 V prebias at 10 A
and 48 V in, the output would reach the overvoltage threshold (13.2 V) in about 70 us. The
sequencer therefore clamps an overshoot in soft start. A clean sample with its valid in
``SeqSoftStart`` is over the reference when::

    256 * code > vref_p + floor(vref_p / 32)

with vref_p the vref of the clock before its valid. The limit is 375 mV above a 12 V reference,
well below the overvoltage threshold and above the output of a start at heavy load. In a clock
of ``SeqSoftStart`` outside the handover, with no clamp running and the ramp not done, a newest
clean sample over the reference starts a clamp in the next clock. The flag of the newest sample
is cleared outside ``SeqSoftStart``, so a sample from an earlier state never starts a clamp.
The clamp runs the steps of `Prebias`_ from step a with a preload duty of 0, and level and vref
are not loaded. The preload error is formed as in the handover. The clamp ends in the clock w in
which the duty word count reaches ``PreloadWords``, and the next clamp can start from clock w + 1
if the newest sample is still over the reference. With a duty of 0 the converter delivers
nothing, and the load brings the output down.

A clamp leaves a restore pending. The compensator would raise the duty from 0 only slowly,
because the loop gain is low in discontinuous conduction, and the output would fall well below
the reference before the duty caught up (to about 9.5 V from a start at 11.3 V and 10 A). In a
clock of ``SeqSoftStart`` outside the handover, with a restore pending, no clamp running and the
ramp not done, a newest clean sample at or below the reference (as in the ramp-done rule) starts
a restore in the next clock. The restore runs the same steps as a clamp with the preload duty
``D = floor(W16 * 22370 / 2^16)`` of `Prebias`_, so the compensator continues from the duty of
the measured output. It ends like a clamp, and it clears the pending restore. A sample over the
reference starts a clamp first, and a ramp that is done starts the handover instead, which
clears the pending restore too.

While level is still below goal, the output can therefore swing between the reference and the
overshoot limit. The ramp is done at the first sample within 1/128 below the reference once level
has reached goal and no clamp or restore is running.

Handover to regulation
----------------------

At light load the converter runs discontinuous in diode emulation, and the duty that the
compensator holds at the end of soft start is far below Vout over Vin (for example 8841 at 11.76 V,
5 A and 48 V in, where continuous conduction needs about 16056). If diode emulation ended at that
duty, the low sides would sink current, the output would fall and overcurrent would trip. The
sequencer therefore stays in ``SeqSoftStart`` for a handover:

1. In the clock after the ramp is done, the measurement of `Prebias`_ runs again, from step a. The
   preload duty is ``D = floor(W16 * 22370 / 2^16)`` as in prebias, never 0, and
   level and vref are not loaded. The preload error is formed as in prebias, with vref of clock
   a + 3 and W12 of clock a + 4, and ``preload_o.valid`` is high in clock a + 5. When the newest
   value of u (the last ``duty_i`` with ``valid`` up to clock a + 1) is at or above D, no preload
   is sent. The converter then already conducts continuously, as at heavy load, and the
   compensator keeps its state.
2. The duty words after clock a + 5 are counted as in prebias. In the clock w in which the count
   reaches ``PreloadWords``, the release of the channels starts. The compensator runs through the
   handover, so these words already switch the channels, still in diode emulation.
3. From clock w + 4, each channel k waits for an update point (``timing_i[k].update``), then for
   its next period start (``timing_i[k].period_start``), then for the first clock of that period
   with ``hs_i[k]`` high. It is released in that clock. If a second period start comes first, the
   channel is released at the first clock with ``hs_i[k]`` high or at the period start after it,
   whichever comes first.
4. A channel that is not armed (``armed_i[k]`` low) or not running (``timing_i[k].run`` low) while
   it waits for its update point is released at once, and a channel that is not armed while it
   waits for its period start or pulse is released too. Such a channel starts at a later boundary
   with a duty computed from the preload.
5. ``diode_emulation_o[k]`` is low from the clock after channel k is released. When every channel
   is released in clock t, the state is ``SeqRegulate`` from clock t + 1.

The words written from clock w + 2 on carry the preloaded duty, so every channel's first update
point after clock w + 3 loads it. A channel released during its high-side pulse has its low side
off until the scheduled end of that pulse, so the release never starts or cuts a low-side pulse,
in every modulation mode. The handover takes one to two periods and moves no reference. With
phase management on, ``qd_phase`` can turn diode emulation on again in regulation at light load,
from its own thresholds.

Soft stop
---------

Soft stop is entered from ``SeqSoftStart`` or ``SeqRegulate`` when the enable falls. level ramps
down by P per master period to 0, and vref follows it as above. Soft stop does not run in diode
emulation once its preload is in u, so the low sides sink current and the output follows the
reference down. In the clock after level has reached 0, the state is ``SeqOff`` and ``run``
falls. From a regulated 12 V with the reset step soft stop takes 800 master periods.

Diode emulation must not end at a discontinuous duty (see `Handover to regulation`_), so both
ways into soft stop bring the continuous duty into u first:

* From ``SeqRegulate`` with ``qd_phase`` in diode emulation, ``ctrl_o.de_on`` falls in the clock
  after ``regulate`` falls, and ``qd_phase_duty`` sends its exit preload in soft stop as it does in
  regulate (see the phase manager document, Preload timing).
* From ``SeqSoftStart``, unless the handover has already reached its release, the sequencer runs
  a stop preload. It runs the steps of the handover preload (step 1 of `Handover to regulation`_)
  from step a in the first clock of ``SeqSoftStop``, with the same duty D and the same rule that
  sends no preload when u is already at or above D. Every bit of ``diode_emulation_o`` stays high
  and ``ctrl_o.follow`` stays low until the clock w in which the duty word count reaches
  ``PreloadWords``. From clock w + 1 both take their soft-stop values. level ramps down from the
  first clock of soft stop as usual. A stop entered during the release of the handover needs no
  stop preload, because u already holds D, and its remaining channels leave diode emulation at
  once.

The stop preload ends diode emulation on every channel in the same clock, not at a pulse as the
release of the handover does.

Soft stop runs with ``ctrl_o.follow`` high, so every slew of vref moves u at once by the duty of
the move, and the output follows the ramp while the compensator corrects only what the
feed-forward misses. Without it the output would follow only as fast as the integral path can
move u, and with the error saturated at 341 codes (1.37 V) the regulate bank of the top-level
testbench moves u by 52 LSB per master period, 15.2 V/ms at 48 V in. When the gates turn off,
the load discharges what is left. In ``make run-top_seq`` (case ``seq_cold_start``, P of 3840,
24 V/ms at 5 A) the output was at 0.651 V when ``run`` fell.

If the enable returns during soft stop, the state goes back to ``SeqSoftStart`` and level ramps
up again from where it is. There is no prebias measurement and no preload, because the channels
are still running.

Power good
----------

``ctrl_o.pgood`` is a register. A clean sample is inside the window when::

    vref - 256 * WINDOW <= 256 * code <= vref + 256 * WINDOW

with ``WINDOW`` from ``SEQ_PGOOD.WINDOW`` (unsigned Vout codes) and vref and ``WINDOW`` taken from
the clock before the sample's valid. The reset value 150 is 600 mV, 5% of 12 V. The window
follows vref, so a margin ramp keeps power good as long as the output follows the reference.

A fault is present in a clock when ``fault_i.fault``, ``fault_i.hiccup``, ``fault_i.latched`` or
any bit of ``fault_i.kill`` is 1. The power-good count N (``PgoodCountW`` bits) works as follows,
with the newest sample's flag I, seen from the clock after its valid.

=======================================================  ===================================
In clock t                                               Count from t + 1
=======================================================  ===================================
State is not ``SeqRegulate``, a fault, or I is 0         0
Master period start, N < ``DELAY`` and N below 2^W - 1   N + 1
Otherwise                                                N
=======================================================  ===================================

W is ``PgoodCountW``, so with the default of 16 the count always reaches ``DELAY``, and a
narrower count used in a proof stops at its largest value. ``ctrl_o.pgood`` is high in clock
t + 1 when, in clock t, the state is ``SeqRegulate`` and stays
so in t + 1, no fault is present, I is 1 and N is at least ``DELAY``. ``DELAY`` counts master
periods, and the reset value 400 is 1.0 ms at the nominal period. Power good therefore rises two
clocks after the ``DELAY``-th master period start with every sample inside the window, and falls
two clocks after the valid of a sample outside it, one clock after a fault, and in the clock in
which the state leaves ``SeqRegulate``. With ``DELAY`` 0 it rises in the second clock of
regulation if the newest sample is inside.

Hiccup and latch
----------------

``qd_fault`` owns every fault decision, the hiccup timer and the retry count. The sequencer holds
no retry count. It follows the levels of ``fault_ctrl_t`` as in the transition table:

1. A hiccup response kills the gates through ``fault_i.kill`` at once. The sequencer enters
   ``SeqHiccupWait`` in the clock after it sees ``fault_i.hiccup``, ``run`` falls, and the
   compensator freezes.
2. When the wait ends (``fault_i.restart``, or ``fault_i.hiccup`` low), the sequencer enters
   ``SeqPrebias`` if the enable is still set. It measures the output again, preloads the
   compensator and restarts with a new soft start from the measured output.
3. When ``qd_fault`` gives up after its retry limit it raises ``fault_i.latched``, which takes the
   sequencer to ``SeqLatched`` from any state.
4. When the latched fault is cleared, the sequencer enters ``SeqPrebias`` if the enable is set,
   and restarts as after a hiccup, otherwise ``SeqOff``.

A phase-off response only kills its phase. The sequencer stays in its state, but power good falls
while the kill bit is present and its count restarts.

Re-arm order
------------

After every restart (enable, hiccup end or latch release) the order is the same:

1. ``run`` is low, so every channel is killed. Killed channels hold next duty 0.
2. The sequencer sends the preload in clock a + 5 and counts two duty words.
3. ``run`` rises and ``rearm`` is high for one clock. The fault kill must be low by then. A channel
   still killed by ``qd_fault`` in that clock is not re-armed.
4. Each channel is armed by the first next-duty write after ``rearm``, which carries a duty
   computed from the preload, and it starts its first period at its own update point, so channels
   start one by one at their offsets.
5. Once any channel is armed, the soft-start ramp is allowed to move.

Same-clock rules
----------------

=========================================================  ========================================
Meeting in one clock                                       Outcome
=========================================================  ========================================
``fault_i.latched`` and anything else                      ``SeqLatched``
``fault_i.hiccup`` and ``fault_i.restart``                 Treated as the end of the wait, never as
                                                           a new hiccup
Enable falls in ``SeqPrebias``, at any step                ``SeqOff``. A preload already sent stays
                                                           in the frozen compensator
Enable falls and the last preload word arrives             ``SeqOff``, no rearm
Enable falls in ``SeqSoftStart``                           ``SeqSoftStop`` from the present level,
                                                           with the stop preload
Enable falls or a hiccup comes during the handover         The handover is abandoned, and a later
                                                           soft start runs it from the start. The
                                                           stop preload runs unless the release
                                                           had started
Enable returns during the stop preload                     ``SeqSoftStart``, the stop preload is
                                                           abandoned
Enable falls and the handover is done                      ``SeqSoftStop``
Enable returns in ``SeqSoftStop``                          ``SeqSoftStart`` from the present level,
                                                           no rearm
Enable returns and level reaches 0 in ``SeqSoftStop``      ``SeqSoftStart``
Hiccup in ``SeqSoftStop``                                  ``SeqHiccupWait``. At the end of the wait
                                                           the state is ``SeqOff`` if the enable is
                                                           low
Enable toggles during ``SeqHiccupWait``                    No effect until the wait ends. The
                                                           enable at that clock decides
Hiccup request in ``SeqOff``                               Ignored, and ``SeqOff`` holds while it
                                                           lasts
Master period start in the first clock of soft start       level holds until a channel is armed
Master period start with ``transient_i`` in regulation     level holds, vref still slews toward
                                                           the tracking code
``duty_i.valid`` in the preload clock                      Not counted
Commit of ``CMP_VREF`` or ``MARGIN`` in soft start         The ramp heads for the new goal, and
                                                           the ramp is done when level reaches it.
                                                           A handover under way goes on
``track_valid_i`` falls                                    vref rises to level by ``sigma(S)`` per
                                                           clean sample
Tracking code steps                                        vref follows by ``sigma(S)`` per clean
                                                           sample
Sample outside the window and a master period start        The count is 0
=========================================================  ========================================

Assertions
----------

=============================  ====================================================================
Assertion                      Property
=============================  ====================================================================
``SeqStateLegal_A``            The state is one of the seven codes
``SeqRunStates_A``             ``run`` is high exactly in soft start, regulate and soft stop
``SeqDecode_A``                ``soft_start`` and ``regulate`` are high exactly in their states
``SeqFollowStates_A``          ``follow`` is high exactly in ``SeqRegulate`` and in
                               ``SeqSoftStop`` outside the stop preload
``SeqPgoodRegulate_A``         ``pgood`` is high only in ``SeqRegulate``
``SeqRearmOnce_A``             ``rearm`` is high only in the first clock of soft start after
                               prebias
``SeqPreloadPrebias_A``        ``preload_o.valid`` is high only in ``SeqPrebias``, in the
                               handover, in an overshoot clamp or in the stop preload
``SeqClampAlone_A``            An overshoot clamp runs only in ``SeqSoftStart`` and never in the
                               handover
``SeqLatchedFollows_A``        ``fault_i.latched`` gives ``SeqLatched`` in the next clock
``SeqHiccupFollows_A``         A hiccup request outside ``SeqOff`` gives ``SeqHiccupWait`` or
                               ``SeqLatched`` in the next clock
``SeqRestartRetrip_A``         A hiccup in the clock after ``fault_i.restart``, found in
                               ``SeqPrebias``, gives ``SeqHiccupWait`` in the next clock
``SeqEmulationSoftStart_A``    ``diode_emulation_o`` is 0 outside ``SeqSoftStart`` and the stop
                               preload
``SeqRegulateReleased_A``      ``SeqRegulate`` follows ``SeqSoftStart`` only with every channel
                               released
``SeqReleaseLegal_A``          Every channel's release step is legal
``SeqReleaseCleared_A``        Every channel is held again outside ``SeqSoftStart``
``SeqReleaseAfterStart_A``     No channel leaves its hold before the release starts
``SeqLevelStep_A``             level changes only at a master period start, in prebias, or when
                               it is cleared
``SeqVrefStep_A``              vref changes only in the clock after a clean sample, in prebias,
                               or when it is cleared
``SeqVrefSlewUp_A``            A slew toward a higher target neither falls nor passes it
``SeqVrefSlewDown_A``          A slew toward a lower target neither rises nor passes it
``SeqLevelNoOvershoot_A``      A ramp step toward goal never passes it, from below
``SeqLevelNoUndershoot_A``     The same from above
``SeqLevelStepUp_A``           level never rises by more than S in one clock, apart from the
                               prebias load
``SeqVrefStepUp_A``            vref never rises by more than ``sigma(S)`` in one clock, apart from
                               the prebias load
``SeqWordsBound_A``            The preload word count never exceeds ``PreloadWords``
``SeqFillBound_A``             The fill count of the window never exceeds ``FillSamples``
``SeqSumOrder_A``              W12 is never above W16
``SeqPgoodNeedsRegulate_A``    ``pgood`` is low in the clock after the next state is not
                               ``SeqRegulate``
``SeqPgoodFault_A``            ``pgood`` is low in the clock after a fault is present
``SeqKnown_A``                 ``ctrl_o`` and ``preload_o`` are never unknown
=============================  ====================================================================

The unit also has cover points for a restart into soft start (``SeqRestartCover_C``), the end of
soft start (``SeqRegulateCover_C``), an overshoot clamp (``SeqClampCover_C``), a restore after it
(``SeqRestoreCover_C``), the end of soft stop (``SeqStopCover_C``), a return from soft stop to soft
start (``SeqStopReturnCover_C``), a restart after a hiccup (``SeqHiccupRestartCover_C``) and after
a latch release (``SeqLatchReleaseCover_C``), and power good (``SeqPgoodCover_C``).

``qd_top`` adds ``SeqGatesOff_A``: while ``run`` has been low for two clocks, both gates of every
phase are low.
