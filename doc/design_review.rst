Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only the requirements and
the plan. Each finding below was worked through as a concrete case and the plan was fixed. The
last column names the test or run that shows the fix. Where that test does not exist yet, the row
says so.

Review of the plan
------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 1
     - Vout grid points moved to just before an own-edge window come closer than the ADC limit
       (P = 1200, D = 0.29, six 89-clock gaps per period, any move at P = 1152, a commit that
       lowers the grid position).
     - high
     - The grid stays uniform. Its position is chosen at master boundaries, and a move earlier
       drops one conversion. A point inside a window converts on time and is tainted. The macro
       limit is 96 clocks, so the grid follows dither.
     - Request-spacing assertion in ``qd_sample`` and in the ADC models. Unit test of the Vin
       sweep across one grid step with dither and a commit that lowers the position
       (``make test``, sample unit bench).
   * - 2
     - A healthy loop reads one Vout code for thousands of samples, and Vin and temperature are
       steady, so a repeated-code rule raises a false ADC fault.
     - high
     - Stuck means a rail code for a run, or Vout unchanged outside a band around the reference
       while the duty moved more than a span, or every code of a current ADC between two peaks
       of its phase unchanged while the on-time is above a minimum (see rows 23 and 28). Tainted
       samples neither count nor reset.
     - Sample unit bench: noiseless steady code for 2 ms of samples (no fault) and a stuck
       mid-code while the duty moves (fault). Top level: ``fault_adc_steady``, 2 ms of noiseless
       closed loop with the fault manager at its reset configuration (no ADC fault), then a Vout
       code stuck at mid-scale under a reference step (Vout ADC fault, latch).
   * - 3
     - A run of four tainted full-scale spikes reaches the escape limit, the filter accepts 4095
       and reseeds, and the loop sees 16 V for about 1.5 us.
     - high
     - Tainted samples never enter the median, never count toward the escape run and never
       reseed. A long tainted run raises a warning.
     - Sample unit bench with runs of 4 to 8 tainted spikes. Top-level spike test.
   * - 4
     - A one-step linear predictor is wrong by four times the ripple amplitude at six phases and
       three times at four phases.
     - high
     - Periodic predictor ``2x[n-L] - x[n-2L]`` with ``L = 12/N`` where N divides 12, else 12.
     - Sample unit bench, predictor against periodic ripple plus a ramp at 1 to 6 phases.
   * - 5
     - A handback preload that clears the error history makes the first output ``D + b0 e``,
       about 48 fine steps away from the handback duty.
     - medium-high
     - The preload fills the error history with the present error and rewrites the output history
       so that the next output equals the preload duty at that error.
     - Comp unit bench, preload cases (first output equals the preload duty). At the top level
       the compensator observer checks every preload and the duty words after it against the
       model in ``top_trn_step``, and ``xient_handback`` checks the first word after each
       handback against the rewrite. Every load-step case of ``top_trn_step`` and ``top_xient``
       checks one transient entry per step, up to 100 us after its last step.
   * - 6
     - A hiccup release at a clock that is not a period boundary starts a short pulse, then a full
       pulse at a stale clamp duty into a discharged output.
     - high
     - A kill resets the channel to off with a zero next duty and cleared timers. The channel is
       re-armed only at its own boundary after a new duty has arrived. The high side rises only
       at a scheduled turn-on or a force-on (assertion).
     - DPWM unit bench, kill released off a boundary with the duty at its clamp. Top level:
       ``hiccup_clamp_restart`` (duty at its clamp at 16 V input, cycle-by-cycle trip, restart
       with every channel's first pulse at its own period start, one clock apart at least, and
       below the stale clamp duty, every gate invariant checked) and ``hiccup_retry_latch``.
   * - 7
     - The 8-clock safe-state budget counted from the synchronized flag reaches 12 clocks from the
       pin, and an unscheduled kill edge meets the fine-code setup rule.
     - high
     - The budget is counted from the pin or from ``vout_valid_i`` and includes the synchronizer,
       the minimum deglitch and the frozen fine delay.
     - DPWM unit bench measures kill to gate in fine steps. Top level: ``fault_pin_to_gate``
       (fast overvoltage pin at each of the 16 fine steps of a clock, minimum deglitch, and a
       deglitch of 4 as a stated extension) and the safe-state time of every table row with a
       budget (overcurrent pin, overvoltage and undervoltage samples), at most 128 fine steps.
       During a transient: ``xient_fault`` (fast overvoltage pin 48 clocks into a forced drive)
       and ``audit_xient_ov_sample`` and ``audit_xient_uv_sample`` (sample faults, counted from
       the faulting sample's valid). After a load step in soft start, ``audit_soft_start_pin``
       and ``audit_soft_start_sample``, and in load steps 10 us apart, ``audit_repeat_pin``. The
       overcurrent pin with the phase-off response on every phase, ``audit_ocp_every_phase``.
   * - 8
     - Phases added for a load step wait for bank loads and two boundaries, about 4.8 us against a
       0.4 us load ramp.
     - high
     - On the transient flag every allowed phase joins the force-on at once. Banks load in the
       background and offsets are taken at handback.
     - ``xient_two_phases`` in ``top_xient``: phase management sheds to two phases at 10 A,
       and the 10 A to 50 A step from that set has every allowed phase active one clock after
       the entry, deviates 102.1 mV and never leaves 1%.
   * - 9
     - A continuous configuration CRC raises a false fault on an ordinary commit.
     - high
     - The expected CRC is shadowed and committed with the set. A commit restarts the pass, and
       the comparison is made only at the end of a full pass.
     - Top-level register test: back-to-back commits with CRC checking on (no mismatch) and a
       corrupted active word (mismatch). ``fault_crc_commit``: twelve back-to-back commits with
       the converter running give no fault event, and a flipped active bit gives the CRC fault
       with its latch response and the gates in the safe state.
   * - 10
     - A ripple estimate built from each phase's own peak minus valley moves away from the optimum
       on a coupled array.
     - high
     - Every active current ADC converts at every edge instant, and the estimate is the
       peak-to-peak of the measured total current.
     - ``make ripple-check`` (Python, plant inductance matrix). ``top_ripple`` runs the
       shed-to-four target on the RTL in closed loop, which is met (1.073 times the
       brute-force minimum at period 300).
   * - 11
     - One saturation slope for all active sets trips falsely or misses, because the current rise
       on a coupled array depends on the active set.
     - medium-high
     - A per-bank expected-slope coefficient for each phase, stored with the offsets, times
       (Vin - Vout) times the on-time.
     - ``fault_saturation``: at six phases (72 A, balancing on) and at four phases (48 A), with
       each phase's coefficient computed from the plant's own current rise, a ratio of 1.25 gives
       no trip, and phase 2 with a saturating inductor is turned off.

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 12
     - With five phases a grid slot can be blanked in every period. Its predictor sources are then
       earlier predictions of the same slot, so it drifts by the last measured slope each period.
     - high
     - The predictor extrapolates only from two accepted measurements. Otherwise it holds the
       newest accepted sample of any slot, and a prediction never becomes a predictor source.
     - Sample unit bench, a slot blanked every period at five phases.
   * - 13
     - A shadow write after the commit bit is set, and before the master boundary, mixes two sets
       into the active configuration.
     - high
     - A shadow write while a commit is pending waits with ``pready_o`` low until the copy.
     - Top-level register test, write during a pending commit.
   * - 14
     - At four phases and 25 % duty every edge cluster is merged and sampled only before its first
       edge, so the ripple estimate misses the extremes inside the clusters.
     - high
     - Every cluster is sampled again after its last edge, once blanking ends, and each straight
       run between two clusters is extended from its two samples to the edges that bound it.
     - ``make ripple-check`` tests this rule against the brute-force sweep and reports the
       simpler variants. The shed-to-four target is a top-level test.
   * - 15
     - Handback on voltage alone leaves a large current excess, so the rail bounces between
       force-on and force-off.
     - high
     - Force-on ends by charge balance, then the phases are held off until the inductor current
       matches the load, and only then is the loop handed back. The same applies to overshoot.
     - ``top_trn_step``: 10 A to 50 A and back at 36 V, 48 V, 60 V and 40 V, with the
       compensator observer checking every duty word and preload (see rows 27 to 29).
   * - 16
     - The automatic grid choice can only move later, so the grid stays on switching edges although
       a clear gap exists earlier.
     - medium
     - The automatic choice may also move earlier, dropping one conversion, with hysteresis.
     - Sample unit bench, grid choice across a Vin sweep at six phases.

Findings from the first closed-loop runs
----------------------------------------

These faults were found by the top-level closed-loop tests against the plant, after the review.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 17
     - The coefficient design took the error as an integer in 1/256 code, while the compensator
       shifted every b product right by 8, so the loop gain was 256 times too low and Vout
       collapsed to 0.78 V.
     - high
     - The b products are not shifted. A b coefficient is in duty LSB per 1/256 code.
     - Model self-test cases of the unshifted product. Top-level steady-state case.
   * - 18
     - An output history of whole duty LSBs drops the integrator's increment (0.0076 LSB per
       sample for a one-code error), so the loop stalls up to 66 codes off the reference.
     - high
     - The output history keeps 16 fraction bits and takes the clamped accumulator.
     - Comp unit bench, integrator case (the duty first moves at sample 67).
   * - 19
     - The output ripple has a master-period component on an unequally coupled array. Each phase
       loads the result of its own grid point, so the duties spread by about 800 LSB and the
       phase currents range from -1.6 A to 12 A.
     - high
     - The error is taken from the mean of the last 12 grid samples, one master period, which
       has a notch at every multiple of 400 kHz. The banks are designed with it in the loop.
     - Comp unit bench, periodic-ripple case. Top-level steady-state case (phase duties
       within 2 LSB).

Findings from the integrated runs
---------------------------------

These faults were found once every unit ran at the top level, by the top-level tests, the formal
proofs and the review of the code.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 20
     - The one-period window resolves the error to a fraction of a code, finer than one DPWM step,
       so no duty on the fine-step grid zeroes it and the integrator hunts between two steps.
     - high
     - A dead band of half a code on the window error restores a zero bin wider than one DPWM
       step up to 76 V.
     - ``top_float_*`` (every latched duty against the floating-point compensator fed with the
       same samples) and ``loop_constant_on_time`` in ``top_loop``.
   * - 21
     - ``qd_dpwm`` raised a dead time below 16 fine steps to 16 while ``qd_sample`` placed its
       blanking from the programmed value, so a window could be one clock short.
     - medium
     - One rule, ``dead_time_effective`` in ``qd_pkg``, used by every unit.
     - ``top_dead``: dead times of 7 and 0 fine steps give 16 at the gates.
   * - 22
     - A clear or an enable fall while the latch is set or a hiccup wait runs re-trips a present
       hiccup fault as "no action", and the same edge clears the latch or ends the wait, so the
       fault stays present with no kill.
     - high
     - The response is decided on the latch, wait and retry count as they are after that edge,
       so the re-trip starts a new wait or latches at once.
     - ``make formal`` (``formal_fault_kill``, unbounded) and the same property in the Verilator
       run of the formal wrapper.
   * - 23
     - The Vout stuck rule (code unchanged while the duty moves by a span) trips on a healthy
       regulated output whose duty moves for a lost phase or a Vin dip.
     - high
     - The span counts only while the code lies more than ``SMP_STUCK_ON.VOUT_MARGIN`` codes
       from the reference in use, where a healthy loop must be correcting an error and so changes
       the code. The code must also hold for ``SMP_STUCK.VOUT_RUN`` x 8 clean samples, and u
       must move from its value at the last change by more than the span in one direction, so
       the few held samples at the turning point of an undershoot and a swing of u both ways do
       not count. A rule that needs the duty at a clamp was tried and dropped, because an
       overcurrent trips before the duty winds up when the converter is stuck. A code frozen
       inside the band is found only when the reference moves. The first duty word after a
       compensator preload starts the span again. A preload such as the exit from diode
       emulation moves u by about 6,900 LSB in one sample, which would count as travel if the
       code had already held for the hold count.
     - ``fault_faulted_phase`` and ``fault_vin_dip`` (no stuck trip while Vout is regulated,
       and ``fault_vin_dip`` still fails for another cause in the known issues),
       ``fault_adc_steady`` (code frozen under a reference step of 100 codes, found 36.41 us after the step), sample
       unit bench ``stuck`` (edge of the band and one code past it), ``stuck_hold`` (a code
       that steps every 24 samples while u climbs is not stuck, one that steps every 48 is),
       ``stuck_preload`` (preload jumps are no travel, a creep past the span after one is) and
       ``diode_emulation_light`` (no stuck trip at the exit preload).
   * - 24
     - At light load the soft start in diode emulation lifts a prebias above the target, and it
       ends at a duty far below Vout over Vin, so leaving diode emulation sinks current and trips
       an overcurrent.
     - high
     - The preload duty is 0 for a prebias above the target (done). At the end of the ramp the
       sequencer preloads the continuous-conduction duty and releases each channel from diode
       emulation during its first high-side pulse on that duty (done). The prebias preload of
       Vout over Vin below the target still lifts the output in diode emulation at light load
       (open).
     - ``seq_prebias_above``, ``seq_cold_start``, ``reset_closed_loop``, and the other sequencing
       cases (known issues).
   * - 25
     - With the reset values of ``SMP_LEAD.IPH_LEAD``, ``SMP_BLANK.OWN_BEFORE`` and
       ``PWM_DEAD.RISE`` every valley sample falls in the low-side turn-off window, so balancing,
       phase management, the optimizer and the current telemetry see no clean current.
     - medium
     - ``SMP_LEAD.IPH_LEAD`` resets to 12. The window opens 4 + 6 clocks before the turn-on
       with the reset values, so the lead must be 11 or more (see the interface specification).
     - ``top_regs`` and ``macro_regs`` check the reset value. Every coupled top-level case counts
       clean samples.
   * - 26
     - Floors in the matrix row result and step move every trim by up to one LSB per period at
       zero error, so the trims drift together to the limit.
     - medium
     - The error, the row result and the step are rounded. Each row spreads its step over the
       active set and takes the mean of the trims out of every trim of the set, so the sum of
       the trims stays within N LSB of zero.
     - ``matrix_s1``, ``matrix_s2`` (bit-exact), ``matrix_loop`` (headroom and balance of every
       set) and ``balance_natural`` (sum of the set after every row, plant currents within
       0.125 A of their mean).
   * - 27
     - The handback duty is the duty of the old load. On this stage the dead time before the
       high-side turn-on raises the effective duty by 327 LSB where the valley current is below
       zero, which holds at 10 A and not at 50 A, so the compensator had to make up about 350 LSB
       after each handback and the step at 40 V and the release at 48 V stayed outside 1% for
       58.5 us and 45.9 us.
     - high
     - The handback duty is the old duty plus the change of a load term since the old duty's
       block. The term is formed from the newest untainted phase currents and Vin: the resistive
       drop over Vin through an interpolated table of reciprocals, less the dead-time duty of
       every phase with a negative valley. Handback waits until every active phase has delivered
       two clean samples after the hold.
     - ``top_trn_step``: steps and releases at 36 V, 48 V and 60 V, and at 40 V with the slowest
       Vout conversion.
   * - 28
     - The truncation hold of ``qd_dpwm`` outranked the force-on, so a phase cut at its current
       limit in drive rested until its next scheduled turn-on, up to a period, instead of the
       minimum off-time.
     - medium
     - A fresh force-on outranks the truncation hold. A force-on held across a cut stays blocked
       until it falls, and a forced turn-on waits while the limit is high. The kill path is
       unchanged.
     - DPWM unit bench, ``force_on_off``: a force held across a cut, a new force after a cut and
       a force under a high limit, every clock against the model.
   * - 29
     - The gates were released at the end of hold, and the phases then ran at pinned compensator
       words, which differ from the handback duty by b0 times the change of the error between
       samples, so the first duties after handback were not the handback duty.
     - medium
     - While the unit is active, ``qd_top`` replaces the duty of the words into ``qd_dpwm`` with
       the handback duty, so every phase takes exactly that duty at its update points. The forces
       still end with the hold, because holding them to the update points would move the current
       away from the load.
     - ``top_trn_step``, with the DPWM observer checking every next-duty write against the words
       that ``qd_dpwm`` receives. Assertion ``TrnPreloadPin_A``.
   * - 30
     - A load step that comes while a phase shed is pending must not wait for the shed, and the
       shed must not be applied under the step.
     - high
     - The transient add aborts a change in progress and makes every candidate active at once
       (phase manager document, Transient add).
     - ``xient_shed`` in ``top_xient``: the step comes once the bank load of the shed to two
       phases is requested, from three active phases. The shed is never applied, every allowed
       phase is active one clock after the entry, and the step deviates 107.3 mV.
   * - 31
     - A compensator bank commit whose copy lands inside a transient must not change the
       coefficients under the pinned duty.
     - high
     - ``hold_swap`` holds the swap until the handback, and the swap is applied at the commit of
       the first sample after it (compensator document, Commit).
     - ``xient_commit`` in ``top_xient``: the copy is timed into the transient from a trial step.
       Bank 0 stays until the handback, and bank 1 is taken at the commit of the first sample
       after it.
   * - 32
     - The expected-slope coefficients reach the fault manager only through bank loads of the
       offset optimizer, which it makes only while ``OFS_CTRL.EN`` is set, so the saturation
       check cannot be used without running the descent.
     - medium-high
     - The optimizer also loads banks while ``FLT_OT_HYST.SAT_FACTOR`` is below 255, which is how
       the check is programmed. The descent still follows ``OFS_CTRL.EN``.
     - ``fault_saturation`` and the ``fault_sat_*`` rows, which program the store and the factor
       with the optimizer off.
   * - 33
     - On a coupled array the rise of a phase over its own on-time depends on the other phases
       and can come close to zero, so a current peak equal to its valley is not a stuck
       converter.
     - medium
     - The flat rule needs every untainted code of the converter since its phase's last counted
       peak to repeat. Every active current ADC converts at every cluster, and a switching
       current changes slope at every edge of the array.
     - ``fault_iph_stuck``: a current code frozen in closed loop turns its phase off 41.5 us
       later (limit 50 us). The rule only counts periods with clean valley samples, so it needs
       the raised sampling lead of row 25.
   * - 34
     - A source step from 48 V to 40 V at 5 A drops Vout past the entry threshold. The handback
       duty was the old duty plus the change of the load term, which does not follow Vout/Vin,
       so the unit handed back 16047 where 40 V needs about 19,300 and power good was lost.
     - high
     - The part of the duty reference that stands for Vout/Vin (the duty less its load term) is
       scaled by the ratio of the Vin code kept with its block to the newest Vin code, through
       the reciprocal table of the load term and a two-stage multiply.
     - ``trn_step_40v_slow_adc``: power good held through the source step, 12.004 V at 10 A.
       The first preload after each entry is checked against the idle words scaled to the
       present source.
   * - 35
     - At the release from 50 A to 10 A at 48 V, drive ends with the plant's Vout 44 mV below
       12 V and the current 64 A below the load. The ESR share of hold took the error to follow
       the current and removed 25% of the drive volt-seconds, so handback came with the current
       39 A below the load, Vout fell to 237 mV below 12 V and stayed outside 1% for 33.4 us.
       The output filter's time constant (1.2 us) is as long as drive, so the capacitor still
       holds charge that the ESR drop hides.
     - high
     - None yet. A hold that removed at least half of the drive volt-seconds once the error went
       below zero settled every release within 1.5 us, but after a 10 A to 50 A step it also took
       away half of the rise the load needs, and phases tripped overcurrent after the handback
       (``trn_step_40v_slow_adc``, ``xient_handback``), so it was dropped. The trace at 48 V
       shows three parts that belong to the unit (transient document, Excess current and Release
       recovery). Drive on the release ends 277 clocks after the plant passes the balance point,
       with the current 69 A under the load. Hold removes 41% of the swing where 64% lies beyond
       the load (42% where 60% lies beyond on the step). The handback then pins the duty for
       5.0 us with the current 25 A short, and Vout sags to 11.89 V before the compensator
       takes over.
     - ``top_trn_step`` release figures at 36 V, 40 V, 48 V and 60 V (within 1% after 2.8 to
       25.8 us) and the releases of ``top_xient``, which stay outside 1% for longer. With
       ``+TRN_OFF`` the compensator alone settles the 48 V release after 17.3 us, against
       23.3 us with the unit (``trn_step_10_50``).

Review of the input feed-forward
--------------------------------

A reviewer who had no part in the change read the requirements and the revised plan, which adds
the input feed-forward of the compensator.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 36
     - Settled at code 3000, Vin droops from 48 V to 44 V. The feed-forward moves the duty by
       about 1,489 LSB while Vout stays put, so the Vout stuck span of ``qd_sample`` (code
       unchanged while the duty moves) raises a false ADC fault, restarts and latches.
     - high
     - Every rule that watches the loop's activity takes the compensator output u, which does not
       move with Vin.
     - ``vin_ramp`` in ``top_vin``: 36 V to 60 V and back at 80 mV/us in regulation with a
       noiseless Vout converter, no ADC fault, the duty word follows Vin while u stays put. It
       passes: no ADC fault, and the mean of u over a master period moved by 182.7 LSB against
       a derived bound of 188.
   * - 37
     - Vin dips with the duty at its clamp. Vout sags, ``qd_transient`` enters on the undershoot
       and forces pulses past the clamp, hands back at the clamp and enters again, which can end
       in an overcurrent fault.
     - high
     - ``qd_comp`` flags the loop as input-limited while u sits at its upper limit and holds u
       there while the error still asks for more (compensator document, Limit hold), and
       ``qd_transient`` neither enters on an undershoot nor forces pulses while the flag is set.
     - ``vin_dip`` in ``top_vin``: 48 V to 16.5 V and back at 45 A, no transient entry, the flag
       clears within 20 us and Vout is within 1% within 100 us of Vin's return. Unit bench
       ``input_limited`` and ``limit_hold`` pass. ``vin_dip`` fails: u is held at its limit
       through the dip and Vout falls only to 11.2 V, and with Vin converted at every Vout
       conversion the return of Vin passes with no fault event, but the unit enters twice in the
       fall and Vout is back within 1% only 298.7 us after the return (known issue).
   * - 38
     - The Vin converter sticks at 4095 while Vin is 48 V. The rail codes pass the filter, the
       ratio falls to about 0.6 and the duty drops like a 40% line step, and the hold then keeps
       the rail value.
     - medium
     - Rail codes and implausible jumps never enter the Vin filter, the value used is clamped to
       the input range, and the last good value is held while the auxiliary ADC is faulted.
     - ``vin_rail_high`` and ``vin_rail_low`` in ``top_vin``: the auxiliary ADC fault is raised
       and Vout stays within 1%, which both cases meet. Unit bench ``vin_rails``, ``vin_jumps``,
       ``vin_hold`` and ``vin_sweep``.

Review of the offset-transition and trial-budget changes
--------------------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 39
     - Spread-spectrum dither from 1152 to 1248 clocks scales the ripple estimate with the period,
       so consecutive trials differ by about 1% and the repeat rule follows the dither instead of
       the ripple.
     - medium
     - Each window's peak-to-peak is scaled to the 1200-clock period by a constant table of its
       period before it is summed, and only an improvement larger than ``OFS_CTRL.MARGIN`` is
       repeated.
     - ``shed_to_four_ripple_dither``, ``shed_to_five_ripple_dither`` and
       ``shed_to_four_ripple_40v_dither`` in ``top_ripple``. The offset unit bench compares the
       scaled estimate with the model under dither (``taint_dither``).
   * - 40
     - A load step adds every phase in mid-trial, and the write-back stores the unmeasured trial
       offsets, which moves the bank and its bound.
     - medium-low
     - A change of the active set stops the sweep at once, so the trial is reverted before the
       load request, and only the accepted (measured) offsets are written back.
     - ``offset_mask_revert`` in ``top_ripple``: every phase is added back while a candidate is
       measured, and after the same shed again the offsets equal the accepted offsets of the
       model. The unit bench case ``pause_mask`` checks the write-back words clock by clock.

Findings from the descent model
-------------------------------

This fault was found by the Python model of the descent on the plant, before the RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 41
     - Shed to four at 25% duty from the even bank: the optimum moves phases 2 and 3 together by
       about 20 clocks, so a descent that steps one phase at a time stops at 1.48 times the
       minimum however many trials it gets.
     - high
     - Each free phase is stepped alone and then with every active phase above it, which changes
       one gap between neighbours. The window guard resets to 0, because a guard of 4 clocks
       rejects every point better than 1.164 times the minimum in this case.
     - ``make ripple-check`` (trial counts 25, 24 and 17 of 60). In ``top_ripple`` the
       shed-to-four case reaches 1.073 times the minimum by period 300 and the 40 V case 1.072
       times, but the shed-to-five case stays at 1.774 times (known issue).

Findings from the repeated load steps
-------------------------------------

This fault was found by the top-level case of five load steps 10 us apart.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 42
     - Steps 10 us apart between 10 A and 50 A at 48 V. The handback of the first release comes
       with the current 27 A under the load and pins the duty for 5.25 us, so Vout leaves the
       transient at 11.84 V and still falling. The next step, 2.7 us later, finds the unit
       unarmed, and the compensator alone must make up the sag and the step together, which runs
       the phases into their cycle-by-cycle limit until they hiccup.
     - high
     - None yet. An entry at twice the enter threshold while the unit is not armed entered on
       the 203 mV undershoot after the release and made both ``xient_repeat`` and
       ``xient_handback`` worse, so it was dropped. The fix belongs to the hold share and the
       pinned handback wait of row 35.
     - ``xient_repeat`` in ``top_xient`` (known issue). ``xient_handback`` checks one entry per
       step.

Review of the reference feed-forward
------------------------------------

The change feeds every move of the reference forward into u and slews the reference once per
clean sample. It was checked against the requirements and the plan alone (the compensator,
sequencer and interface documents, and the parts of the phase manager and transient documents
that they point to), without the RTL. The cases of the rows below were worked through those
documents, and the three top-level cases named in them were written from the documents and run.
The other cases worked showed no fault: the constant of ``R(vref)`` (5.461 LSB
of u per Vout code, right at every Vin because u is Vout-referred and the duty word is u times K),
the worked step of -139,812, the telescoping of the floored steps between rewrites (no drift),
a step with u at either limit (the shifted history is clamped and the hold discards the step, so
nothing winds up), the follow flag at a hiccup, a latch and the end of soft stop (the commit is
frozen and the next sample has the flag low), a tainted or substituted sample (it slews and steps
like any other), the slew figures (``sigma(960)`` is 83, and every step from 640 up moves vref by
at least one step in 12 samples) and the latency (the step is registered in clock c + 4 and
applied at the commit, so the path stays at 18 of 48 clocks).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - 43
     - Regulation at 1.5 A and 48 V with phase management holding one phase in diode emulation
       (u 9041), then the enable falls. Leaving regulate ends diode emulation with no exit
       preload, because the phase document leaves that preload to the sequencer, and the
       sequencer sends none on entering soft stop (it preloads only in prebias, the handover
       and an overshoot clamp). The channel runs in continuous conduction at the discontinuous
       duty, which the handover section of the sequencer document says must not happen, and the
       follow flag moves that duty down with the ramp. The soft stop section expects the output
       to follow the reference down to ``SeqOff``. In the run the phase current fell to -79.9 A,
       Vout fell 5.4 V below the reference, and an overcurrent hiccup of phase 0 ended the soft
       stop after 60 of its 200 master periods.
     - high
     - ``qd_phase_duty`` owns the exit preload and now accepts its exit request in soft stop
       (new input ``stop_i``), so the diode emulation that ends when regulate falls is followed
       by the exit duty at the first value of u, as at any other exit. The phase manager document
       (Preload timing) and the sequencer document (Soft stop) say so.
     - ``review_stop_from_diode_emulation`` in ``top_audit`` passes.
   * - 44
     - Cold start at 5 A and 48 V with the reset soft-start step, enable cleared when vref
       passes 11.6 V. Soft stop clears ``diode_emulation_o`` at once with u at 8,874, against
       15,548 for continuous conduction at the 11.39 V output, and raises the follow flag on that
       value. The same handover rule applies, but soft stop has no handover. In the run the output
       fell from 11.39 V to 5.97 V within 40 us while the reference was still at 10.65 V, the
       phase peaks reached the 18 A cycle-by-cycle limit, and the output stayed up to 4.8 V below
       the reference for the rest of the stop. No fault tripped.
     - high
     - Soft stop entered from soft start runs a stop preload, the steps of the handover preload
       with the duty from W16, unless the handover has reached its release. ``diode_emulation_o``
       stays high and ``ctrl_o.follow`` low until the duty word count reaches ``PreloadWords``.
       The state goes to ``SeqSoftStop`` at once, so the bound from a low enable to ``SeqOff``
       (formal task ``stop``) still holds. ``SeqFollowStates_A``, ``SeqPreloadPrebias_A``,
       ``SeqEmulationSoftStart_A`` and the formal property on diode emulation outside soft
       start take in the stop preload.
     - ``review_stop_from_soft_start`` in ``top_audit`` passes. ``seq_stop_restart`` in
       ``top_seq`` drops the enable earlier in the ramp, at about 5 V.
   * - 45
     - The follow flag stays high in ``SeqRegulate`` while ``qd_phase`` runs diode emulation,
       although the sequencer document keeps it low in soft start because the output does not
       follow the duty of continuous conduction there. In discontinuous conduction u grows with
       the square root of Vout over (Vin - Vout), so at 12 V and 48 V a move needs
       ``(2/3) * u`` times the relative move, and the feed-forward gives
       ``24576 / u`` times that (2.7 at u 9041). A margin of +30 codes adds 164 LSB where about
       60 are needed. In the run of a +30 code margin at 1.5 A in diode emulation, diode
       emulation ended during the ramp (u 9041 to 16,391), the peak was 12.164 V with no
       transient entry, and 200 us after the commit Vout was 12.071 V, outside the 40 mV that
       ``seq_track_margin`` allows. The overshoot expected from the gain ratio was not seen, and
       why diode emulation ended was not traced.
     - medium
     - ``qd_top`` holds ``follow_i`` low while ``ctrl_o.de_on`` of ``qd_phase`` is high, and the
       exit duty of ``qd_phase_duty`` carries the moves of vref. The case still ends diode
       emulation during the ramp, at nearly the same figures (u 9041 to 16,403, peak 12.1655 V,
       12.0709 V 200 us after the commit), so the feed-forward was not what moved the output.
       A trace of the case shows the sag exit ending diode emulation about 12 us after the
       commit (``e_h`` 8672 against 7680, Vout 12.010 V), after one step of ``qd_phase_duty``
       (u 9862). The exit preload set u to 16,212. In continuous conduction on the one active
       phase the output then swung slowly, from 11.99 V to a peak of 12.165 V about 130 us after
       the commit and down to 12.073 V at 200 us, so the check fails on the settling of the
       continuous loop after the exit, which the row does not address.
     - ``review_margin_in_diode_emulation`` in ``top_audit`` fails (known issue). It does not
       isolate the feed-forward, and no test does yet.
   * - 46
     - Margin ramp in regulation at a step of 3840, with the error in the dead band, and a bank
       swap at sample n. The swap rewrites with D = u of sample n, which does not yet hold that
       sample's step F (it reaches u only from the next sample), and ``Rc`` then takes
       ``R(vref)``, so the step of 331/256 code (F = 462,779, 7.06 LSB of u) is lost. The output
       after the swap stays 7.06 LSB below the path without the swap, against the 2 LSB of a
       bumpless swap, and the claim that a series of moves adds ``R(B) - R(A)`` unless a clamp
       cuts it does not hold. At the reset step the loss is 1.77 LSB, inside the dead band, so
       the loop never removes it. The step-sized preloads of ``qd_phase_duty`` lose the step in
       the same way.
     - low
     - None yet. The swap rewrites with ``D = u + floor((F + 2^15) / 2^16)``, and the document
       lists the rewrites that drop a step.
     - No test covers it yet.
   * - 47
     - The compensator document gives two quantities the name F: the reference step of
       Reference feed-forward and the window term ``vref + floor(vref / 2) - 32 * V`` that
       Implementation notes register in every clock, in reset too. "Registers F in clock
       c + 4" and ``CompWindowSettled_A`` ("V or F is settling") can be read as either, and a
       model written from the document can give the step the timing of the window term. R is
       likewise both the rounded rewrite sum and ``R(vref)``.
     - low
     - The compensator document now calls the reference step ``Dref``, the reference duty
       ``Uref(vref)`` and its committed value ``Uc``. Rows 43 to 46 keep the earlier names ``F``,
       ``R(vref)`` and ``Rc``.
     - Not a test matter.
