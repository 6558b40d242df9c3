Phase manager
=============

``qd_phase`` decides which phases run. At light load fewer phases switch, which saves the
switching and gate losses of the others, and as the load rises the manager adds phases again. The
decision compares the total current with an add threshold and a shed threshold for each phase
count, with hysteresis between them and a dwell time after every change. A priority register
sets the order in which phases are shed, and a phase that the fault manager has removed is never
selected. Before a new mask reaches ``qd_dpwm`` the manager has the balancing matrix and the
offset banks of that mask loaded, and it applies the mask at a master period boundary. On a load
step ``qd_transient`` can make it add every allowed phase at once. Below a programmable total
current the manager also switches the active phases to diode emulation.

When ``PH_CTRL.EN`` is 0 the manager is transparent: the active mask is ``PWM_MODE.PHASE_EN``
less the phases that the fault manager has removed, and diode emulation stays off. This is the
reset state.

Everything runs on ``clk_i``, and every register is reset by ``rst_ni``. Clock t is the cycle that
ends with a rising edge of ``clk_i``. An input "seen in clock t" is its value during clock t,
captured by the edge that ends clock t, and a register "in clock t" holds its value during clock
t. A boundary clock is a clock in which ``timebase_i.master_start`` is high.

Ports
-----

=====================  ===  ======================  ============================================
Port                   Dir  Type or width           Description
=====================  ===  ======================  ============================================
``clk_i``              in   1                       Clock, 480 MHz
``rst_ni``             in   1                       Asynchronous active-low reset
``cfg_i``              in   ``cfg_phase_t``         Active phase manager configuration
``phase_en_i``         in   ``phase_mask_t``        Phases enabled by software
                                                    (``cfg.dpwm.phase_en``)
``timebase_i``         in   ``timebase_t``          Master timebase, ``master_start`` used
``current_i``          in   ``phase_current_t`` x6  Peak and valley per phase, from ``qd_sample``
``cluster_i``          in   ``cluster_sum_t``       Sum of the active currents per cluster
                                                    sample, from ``qd_sample``
``allowed_i``          in   ``phase_mask_t``        Phases not removed by ``qd_fault``
``enable_i``           in   1                       The converter regulates
``transient_add_i``    in   1                       Add every allowed phase at once
``zcd_i``              in   ``phase_mask_t``        Synchronized zero-cross comparators
``limit_i``            in   ``phase_mask_t``        Synchronized cycle-by-cycle current limit
                                                    comparators
``matrix_ready_i``     in   1                       ``qd_matrix`` holds the requested bank
``offset_ready_i``     in   1                       ``qd_offset`` holds the requested bank
``de_total_i``         in   ``phase_total_t``       Total current corrected for discontinuous
                                                    conduction, from ``qd_phase_duty``
``sag_i``              in   1                       Output sag, from ``qd_phase_duty``
``settled_i``          in   1                       Output settled, from ``qd_phase_duty``
``ctrl_o``             out  ``phase_ctrl_t``        Active mask, diode-emulation mask and flag
``total_o``            out  ``phase_total_t``       Midpoint total ``T``
``mean_total_o``       out  ``phase_total_t``       Block mean of the cluster total ``A``
``load_o``             out  ``bank_load_t``         Bank load request to ``qd_matrix`` and
                                                    ``qd_offset``
=====================  ===  ======================  ============================================

``ctrl_o.active`` drives ``qd_dpwm``, ``qd_sample``, ``qd_matrix``, ``qd_telem`` and
``STATUS.ACTIVE``. ``ctrl_o.diode_emulation`` is ``ctrl_o.active`` while ``ctrl_o.de_on`` is 1
and 0 otherwise. ``ctrl_o.de_on`` drives ``STATUS.DIODE_EMU`` and pauses ``qd_matrix``.
``load_o`` is a register. ``ctrl_o.active`` is the AND of a register with ``phase_en_i`` and
``allowed_i``, so a phase that is removed from either leaves the active mask in the same clock.

In the top level ``enable_i`` is the sequencer's regulate flag, ``transient_add_i`` is the add
request of ``qd_transient``, and ``limit_i`` is the synchronized ``ocp_cmp_i``, the same flags that
``qd_dpwm`` truncates on.

Configuration
-------------

==========================  =============  =========================================================
Field                       Register       Meaning
==========================  =============  =========================================================
``enable``                  PH_CTRL.EN     Phase management on
``de_enable``               PH_CTRL.DE_EN  Diode emulation allowed
``dwell_periods``           PH_CTRL.DWELL  Master periods to wait after a change before the count
                                           may change again
``add_thr_1`` .. ``_5``     PH_ADD12,      Add threshold at 1 to 5 active phases
                            PH_ADD34,
                            PH_ADD5
``shed_hyst``               PH_ADD5        Shed hysteresis below the add threshold
``priority_order``          PH_PRIORITY    Shedding order, six 3-bit phase numbers
``de_thr``, ``de_hyst``     PH_DE          Diode-emulation threshold and hysteresis
==========================  =============  =========================================================

Every current value is in half codes of the current ADC (31.25 mA per LSB), the unit of the total
current below, so a threshold of 320 stands for 10 A.

Total current
-------------

The unit forms two estimates of the total current of the active phases. The cluster total ``A``
follows the load in continuous conduction at any load and any active set. The midpoint total
``T`` is the sum of the midpoints of each phase's valley and peak, which is what diode emulation
needs. On the coupled array the midpoint of a phase reads well below its average current when the
ripple is large against that current, because the phase current changes slope at every edge of
the other phases (see the balancing matrix document). On the plant at 1.5 A with six phases ``T``
reads about 0.2 A. In diode emulation the total rises and falls between the edge clusters, so
``A`` no longer follows the load there, while each phase's own pulse starts from zero and its
midpoint is exact.

=============================================  ======================================
Rule                                           Estimate
=============================================  ======================================
Add and shed thresholds, diode emulation off   ``A``
Add and shed thresholds, diode emulation on    ``T``
Diode-emulation entry, ``0 < A < DE_THR``      ``A``
Entry duty (block mean M)                      ``A``
Diode-emulation exit, ``de_total_i``           ``T`` scaled by u
=============================================  ======================================

Midpoint total
~~~~~~~~~~~~~~

For each phase the unit keeps ``x_k = valley + peak - 1024``, the last clean sample of the phase
(``current_i[k].valid`` with neither taint flag set) in signed half codes. ``x_k`` is 0 after
reset, and a sample seen in clock t is in ``x_k`` from clock t + 1. The midpoint total ``T`` is a
14-bit signed register. In clock c + 1 it holds the sum of ``x_k`` in clock c over the phases set
in ``ctrl_o.active`` in clock c.

Cluster total
~~~~~~~~~~~~~

``A`` is the time mean of the total current over one period, formed from the cluster sums of
``qd_sample``. Every cluster of edges is sampled before its first edge and, when the next cluster
leaves room, after its last edge (see the sampling document, Clusters), and the unit takes both
kinds of sample. A sample is a clock in which ``cluster_i.valid`` is 1. Its value is
``cluster_i.sum - 512 P`` in codes, with P the number of phases in ``cluster_i.mask``, and its time
is its request clock ``cluster_i.at[19:4]``. It is clean when ``cluster_i.tainted`` is 0 and
``cluster_i.mask`` equals ``ctrl_o.active`` of that clock.

The closing phase is the lowest-numbered phase in ``ctrl_o.active``. A before-sample
(``cluster_i.after_edge`` 0) in whose clock ``current_i`` of the closing phase is valid closes a
window. The window starts at the sample that closed the window before and holds every later
sample up to this one, so it covers one period, and a closing sample ends one window and starts
the next. The unit joins each sample of the window to the sample before it by a straight line.
With ``v_i`` and ``t_i`` the value and time of sample i, and i - 1 the sample before it, the gap is
``g_i = t_i - t_(i-1)`` modulo 2^16, and the window gives

    S = sum over the window of (v_(i-1) + v_i) * g_i
    s = sum over the window of g_i

S is twice the area under the lines in code clocks, so S / s is the time mean in half codes, and s
is the span of the window in clocks. A window is spoiled when:

* it holds a sample that is not clean, or its starting sample is not clean,
* a gap is above 4095 clocks, or a sample arrives after 4095 clocks without a valid
  ``cluster_i``,
* s lies outside 16 to 4095,
* ``ctrl_o.active`` differs from its value in the clock before in any clock from the clock after
  the previous closing sample to the clock after its own.

The first window after reset is spoiled. A clean window gives, in half codes,

    n = index of the highest set bit of s (4 to 11)
    m = floor((s * 2^(11 - n) + 4) / 8), so 256 <= m <= 512
    A = floor((floor(S * R(m) / 2^(n - 4)) + 2^18) / 2^19)

where ``R(m) = round(2^23 / m)`` is a constant table of 257 entries, and ``A`` saturates at the
limits of ``phase_total_t``. This is S / s within 0.2%, rounded to half codes. A closing sample
seen in clock t gives ``A`` from clock t + 11. A spoiled window leaves ``A`` unchanged, and ``A``
is 0 after reset.

Between the after-sample of one cluster and the before-sample of the next, the total current runs
straight, so the lines follow it exactly there. Across a cluster the line from its before-sample to
its after-sample cuts the corner at each edge, and when the next cluster follows too closely the
after-sample is dropped and the line spans the edges and the run after them. What is left is the
area of these corners, which grows with the slope change of the total at an edge and so with the
number of coupled phases. Each before-sample is taken ``iph_lead`` clocks ahead of its edge, and
the lines carry that lead in time, so it adds no error of its own.

The table gives the error against the mean of the active phase currents of the plant over the
same time, in continuous conduction from 0.5 A to 10 A (0.5 A to 8 A at one phase) with
``SMP_LEAD`` at 12. It was measured in closed loop at 48 V with the settings of the
diode-emulation hold cases of the phase test and diode emulation off: start at 10 A (4 A for one
phase), the count held by the add thresholds, each load held for 250 us and then averaged over
200 master periods. ``T`` reads well below the load at every count, while ``A`` lies within
0.06 A of it. Neither error depends much on the load.

===============  =====================  =====================
Active phases    ``A`` minus the load   ``T`` minus the load
===============  =====================  =====================
1 (phase 0)      -0.003 to +0.006 A     -0.14 to -0.19 A
2 (0, 1)         -0.001 to -0.006 A     -0.38 to -0.40 A
3 (0 to 2)       -0.011 to -0.028 A     -0.61 to -0.68 A
4 (0 to 3)       -0.020 to -0.027 A     -0.80 to -0.83 A
5 (0 to 4)       -0.032 to -0.043 A     -0.98 to -1.11 A
6                -0.035 to -0.054 A     -1.13 to -1.22 A
===============  =====================  =====================

An estimate that reads low sheds a phase early and gives a low entry duty. At the entry of
``diode_emulation_hold_three`` (1.5 A on three phases) the block mean of ``A`` is 44 half codes
against the 48 of the load. Most of the difference is real, because the loop has not quite
settled after the ramp. The phase currents of the plant average 1.41 A over that block, and the
output capacitor supplies the rest. ``h`` is then 15 against 16, and the entry duty is 3% low.

``A`` is formed in its own module, ``qd_phase_load``, which ``qd_phase`` instantiates as
``u_load``. Its output is the register that holds ``A``.

=====================  ===  =================  ================================================
Port                   Dir  Type or width      Description
=====================  ===  =================  ================================================
``clk_i``              in   1                  Clock, 480 MHz
``rst_ni``             in   1                  Asynchronous active-low reset
``active_i``           in   ``phase_mask_t``   ``ctrl_o.active`` of ``qd_phase``
``current_valid_i``    in   ``phase_mask_t``   ``current_i[k].valid`` of each phase
``cluster_i``          in   ``cluster_sum_t``  Cluster sums from ``qd_sample``
``total_o``            out  ``phase_total_t``  Cluster total ``A``
=====================  ===  =================  ================================================

The module asserts that a closed clean window spans 16 to 4095 clocks, that its mantissa m lies in
256 to 512, and that ``A`` changes only six clocks after a clean window is closed.

Block mean
~~~~~~~~~~

The unit also averages ``A`` over blocks of 16 boundary clocks, counted from the first boundary
clock after reset. The block sum adds ``A`` of every boundary clock, and at the sixteenth it is
cleared and ``mean_total_o`` takes ``floor(sum / 16)`` from the next clock. ``mean_total_o`` is
0 after reset.

Candidates and shedding order
-----------------------------

The candidates are ``C = phase_en_i & allowed_i``. ``priority_order`` holds six slots, slot i in
bits ``3 i + 2 .. 3 i``, each naming a phase. Slot 0 names the phase that is shed first and slot 5
the phase that is shed last. The reset value ``0x14E5`` names phases 5, 4, 3, 2, 1 and 0 in slots
0 to 5, so phase 5 is shed first and phase 0 last.

The keep mask ``K(n)`` for n phases is found by going through the slots from 5 down to 0 and
taking the phase that a slot names when it is a candidate, it has not been taken yet, and fewer
than n phases have been taken. A slot naming 6 or 7 is skipped. A phase that no slot names is
never selected while phase management is on.

Phase count decisions
---------------------

With phase management on and ``enable_i`` high, the unit decides at every boundary clock b at
which it has no change in progress (see `Bank-load handshake`_). The comparisons and the shedding
order run in a two-stage pipeline ahead of the boundary, so the decision uses the values seen in
clock b - 2: the total E, the count n of the mask in use, the candidates ``C``, the thresholds
and the shedding order. The dwell count D, ``dwell_periods``, ``enable_i``, ``transient_add_i``
and the mask in use are those of clock b. E is ``T`` in a clock in which ``ctrl_o.de_on`` is 1
and ``A`` otherwise. The count n is the number of phases in ``ctrl_o.active``
plus those that a fault has removed since the last change, and never more than the number of
candidates (see `Faulted phases`_).

=====  ===============================  =================================================
n      Add one phase when               Shed one phase when
=====  ===============================  =================================================
0      there is a candidate             never
1      ``E > ADD1``                     never
2      ``E > ADD2``                     ``E < ADD1 - SHED_HYST``
3      ``E > ADD3``                     ``E < ADD2 - SHED_HYST``
4      ``E > ADD4``                     ``E < ADD3 - SHED_HYST``
5      ``E > ADD5``                     ``E < ADD4 - SHED_HYST``
6      never                            ``E < ADD5 - SHED_HYST``
=====  ===============================  =================================================

An add also needs more candidates than n. The comparisons are signed, and a shed threshold below
zero never sheds at a positive total. The new count is n + 1 on an add, n - 1 on a shed and n
otherwise. A change of the count is made only when ``D >= dwell_periods`` in clock b, and the
count stays n otherwise.

A shed is also held, and the count stays n, when ``limit_i`` of a phase in ``ctrl_o.active`` has
been seen high in a clock from the previous boundary clock to clock b - 1. A pulse that the
cycle-by-cycle limit truncates ends before its peak sample, which then lies on the falling slope,
so the total reads below the load. A shorted winding, for example, can pull the total of a
six-phase set at 45 A below 20 A, and shedding then would leave the load to fewer healthy phases
just before the fault manager removes the shorted one. An add is never held.

The target mask is ``K(new count)``, ranked over the candidates of clock b - 2. When it equals
the mask in use the boundary changes nothing. When it holds a phase that is no longer a candidate
in clock b, the boundary changes nothing either, and the next boundary decides again. Otherwise
the unit starts a change. Note that a target with the same count can differ from the
mask in use, when the shedding order or the candidates have changed, and this change is made
without waiting for the dwell.

The dwell count D is 0 after reset. It becomes 0 in the clock after a change is applied or a
transient add is seen with phase management on, and it counts every other boundary clock, up to
255.

Bank-load handshake
-------------------

The unit sends a load request whenever the bank it wants differs from the bank it last
requested, and once after reset. The wanted bank is the target mask while a change is in
progress and ``ctrl_o.active`` otherwise. When the wanted bank in clock c differs from the last
request, ``load_o.valid`` is high in clock c + 1 with ``load_o.bank`` equal to it. Both loading
units must answer with their ready input low from the clock after a request until they hold the
requested bank. A fault that removes a phase therefore reloads the banks for the remaining set
at once, in the background, and so does any change of the mask in transparent mode.

A change decided at boundary b runs as follows.

==============================  ==============================================================
Clock                           Event
==============================  ==============================================================
b                               Decision, change in progress from clock b + 1
b + 2                           ``load_o.valid`` with the target mask, unless the last request
                                already named it
first later boundary b' that    Applied when ``matrix_ready_i`` and ``offset_ready_i`` are
meets the conditions            seen high in clock b', ``load_o.valid`` is low in b' and the
                                last request named the target
b' + 1                          ``ctrl_o.active`` is the target, less any phase that has left
                                the candidates meanwhile
==============================  ==============================================================

The ready inputs are only looked at in boundary clocks, so a reload after a configuration commit,
which ``qd_regs`` issues in the clock after a boundary, delays nothing. The manager has no other
link to the configuration commit or to the compensator bank swap, so neither of them ever waits
for a phase change, and a phase change never waits for them. With the 20-clock loads of
``qd_matrix`` and a master period of at least 512 clocks, a change is applied at the boundary after
its decision. Added phases take their first pulse at their own next period boundary, and shed
phases finish the pulse in progress (see the DPWM document).

A change in progress is dropped, without changing the mask, in the first clock in which phase
management is off, ``enable_i`` is low or ``transient_add_i`` is high. The wanted bank then returns
to the mask in use, so a new request restores the banks.

Faulted phases
--------------

A phase that leaves ``allowed_i`` or ``phase_en_i`` leaves ``ctrl_o.active`` in the same clock,
at any time, and leaves the mask in use from the next clock. Its banks are reloaded for the
remaining set at once. The count n stays as it was, because the load has not changed, so the next
boundary takes the next candidate in the shedding order in place of the lost phase. A phase lost
in the two clocks before a boundary is still in that boundary's target, so the replacement then
comes one boundary later. That change
runs through the bank-load handshake like any other and does not wait for the dwell. Where no
candidate is left, n falls to C. A change in progress whose target has lost a phase is dropped,
and the next boundary decides again. A phase that returns to the candidates does not join until a
decision selects it.

Transient add
-------------

When ``transient_add_i`` is seen high in clock t with phase management on, the mask in use becomes
every candidate from clock t + 1, without waiting for a boundary or for the banks. A change in
progress is dropped, diode emulation turns off, and D becomes 0. While ``transient_add_i`` stays
high the mask follows the candidates and no decision is made. ``qd_dpwm`` lets ``qd_transient``
force an added phase on through the normal dead time at once. The banks of the new mask are
requested in clock t + 2 and load in the background, and the first decision after the flag falls
waits for the dwell.

Diode emulation
---------------

With phase management on, ``de_enable`` set and ``enable_i`` high, the unit decides at every
boundary clock b whether the active phases run in diode emulation:

* it turns on when the steady count S (below) has reached 31, ``0 < A < DE_THR``, the output is
  settled, the zero-cross comparator of an active phase has been seen high in a clock after the
  previous boundary clock and before b, and at least 48 boundary clocks lie between the last
  clock with ``ctrl_o.de_on`` high and b,
* from the third boundary clock after the one that turned it on, it turns off when ``sag_i`` is
  high, or when ``de_total_i > DE_THR + DE_HYST`` holds at b and at the two boundary clocks before
  it,
* otherwise it keeps its state.

Every condition is registered, so the unit uses ``A``, ``de_total_i``, ``sag_i``,
``settled_i`` and the thresholds seen in clock b - 1. The output is settled when ``settled_i``
is high. The change shows on ``ctrl_o.de_on`` in clock b + 1. ``ctrl_o.de_on`` becomes 0 in the
clock after one in which phase management is off, ``de_enable`` is 0, ``enable_i`` is low or
``transient_add_i`` is high. In diode emulation ``qd_dpwm`` turns the low side of each active
phase off at its zero-cross flag until the next high-side pulse. The zero-cross condition makes
sure that some phase current actually reverses before the low sides are turned off.

The steady count S is 0 after reset. It becomes 0 in every clock in which diode emulation is on
or not allowed, or in which ``ctrl_o.active`` differs from its value in the clock before. At
every other boundary clock it becomes 0 unless ``0 < A < DE_THR`` and the output is settled, and
otherwise it counts up to 31. An entry therefore needs 32 boundaries in a row (80 us at 400 kHz)
with a light total, the output within two codes of the reference and no change of the mask. The
entry duty follows the mean total of one block of 16 boundaries (see `Diode-emulation
duties`_), and the loop hardly moves u in discontinuous conduction, so the load must be steady
over that block. A load still ramping down, or an output that rings after a shed, would leave the
entry duty well above or below what the load needs. The run length is ``PhaseDeSteady`` and the
block length ``PhaseDeBlock`` of ``qd_pkg``.

In diode emulation the phase currents follow u and not the load, because nothing holds the output
voltage but the loop. A load that rises faster than the loop moves u is therefore seen only as a
sag of the output, and ``de_total_i`` stays near the old load. The sag exit ends diode
emulation when the window error of the output passes 20 codes (80 mV) below the reference, and
the exit preload then restores the continuous duty at once. Smaller errors are removed by steps
of u (see `Steps in diode emulation`_), because the loop alone moves u only a few LSB per
microsecond at light load.

The exit ignores both conditions at the first two boundaries. The first pulses after the entry
still run on the old duty, and the discontinuous model behind ``de_total_i`` holds only once the
currents of the phases no longer overlap, so a single reading can lie above the exit level while
the load is below it. For the same reason the total exit needs three readings in a row.

After an exit the first continuous periods reverse the phase currents, and the totals can read
near or below zero for a few boundaries. The entry therefore waits 48 boundaries (120 us at 400 kHz)
after diode emulation was last on, which is about one period of the output resonance with two
phases. The count is full after reset, so the first entry does not wait. The wait is the constant
``PhaseDeRetry`` of ``qd_pkg``.

Diode-emulation duties
----------------------

The duty that a phase needs changes by a large factor when its current stops reversing. In
continuous conduction it is close to Vout over Vin at any load. In discontinuous conduction it
grows with the square root of the load, and at a few amperes per phase it is a fraction of the
continuous duty. ``qd_phase_duty`` therefore preloads the compensator at both edges of
``ctrl_o.de_on``, so the loop does not have to integrate across the gap, and it steps u while
diode emulation lasts. Every preload and step is a value of u and passes through the bumpless
rewrite of ``qd_comp``, so the first value of u computed after one equals its duty at its error.
That value also restarts the span of the Vout stuck rule of ``qd_sample``, so the exit preload,
which moves u by several thousand LSB while the output code holds, is not taken for a frozen
converter (see the sampling document, Stuck and missing converters). The unit also supplies
``de_total_i``.

The unit sits beside ``qd_phase`` in ``qd_top`` and reads its outputs.

==================  ===  ===================  ==================================================
Port                Dir  Type or width        Description
==================  ===  ===================  ==================================================
``clk_i``           in   1                    Clock, 480 MHz
``rst_ni``          in   1                    Asynchronous active-low reset
``active_i``        in   ``phase_mask_t``     ``ctrl_o.active`` of ``qd_phase``
``de_on_i``         in   1                    ``ctrl_o.de_on`` of ``qd_phase``
``total_i``         in   ``phase_total_t``    ``total_o`` of ``qd_phase``
``mean_total_i``    in   ``phase_total_t``    ``mean_total_o`` of ``qd_phase``
``regulate_i``      in   1                    Regulate flag of ``qd_seq``
``stop_i``          in   1                    ``qd_seq`` is in ``SeqSoftStop``
``hold_i``          in   1                    ``qd_transient`` owns the gates (``active``)
``control_i``       in   ``duty_word_t``      u from ``qd_comp`` (``duty_o``)
``vref_i``          in   ``ref_t``            Reference of ``qd_seq``
``sample_i``        in   ``vout_sample_t``    Clean Vout stream
``de_total_o``      out  ``phase_total_t``    Total corrected for discontinuous conduction
``sag_o``           out  1                    The output sags below the reference
``settled_o``       out  1                    The output lies close to the reference
``preload_o``       out  ``preload_t``        Compensator preload, one clock per request
==================  ===  ===================  ==================================================

``preload_o`` reaches ``preload_i`` of ``qd_comp`` only when neither ``qd_seq`` nor
``qd_transient`` sends a preload in the same clock. It never meets either of them, because it is
sent only in regulate or as an exit preload in soft stop, where the sequencer sends none for an
output that was in regulate, and only while ``qd_transient`` does not own the gates. ``qd_top`` asserts
this. Every output is a register and is 0 after reset.

Entry duty
~~~~~~~~~~

In discontinuous conduction with the phases' pulses apart, each pulse charges one winding alone,
and a phase that carries ``I`` on average needs the duty
``D = sqrt(2 L f Vout I / (Vin (Vin - Vout)))``. With the self inductance of 2.0 uH, 400 kHz and
12 V from 48 V, this is u = ``sqrt(1491308 h)`` for ``h`` half codes of current per phase. The
unit forms ``h`` from the block mean M of the cluster total (``mean_total_i``) and the number of
active phases N:

    h = min(255, max(0, floor((M * R_N + 2^14) / 2^15)))
    entry duty = min(round(sqrt(1491308 * h)), C)

where ``R_N = round(2^15 / N)`` (0 for N = 0) and C is the continuous duty below. ``h`` is
rounded because a floor at a few half codes per phase would cost up to a whole half code, which is
12% of the load at 0.25 A per phase. The square root
is a constant table of 256 entries. A duty above C would mean that the current does not reach zero
in the period, so C bounds the entry duty. The formula holds at the nominal input and period. At
36 V and 60 V the u needed differs by up to 6%, and the loop removes the difference. M and
``active_i`` seen in clock t give the entry duty in clock t + 5, with C seen in clock t + 4.
The block mean is taken because a single reading of ``A`` carries the charging current of the
output capacitor.

Continuous duty and exit duty
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

C is the mean of the newest block of 16 consecutive values of u (``control_i.valid``), rounded
down. A block is collected only in regulate while ``de_on_i`` and ``hold_i`` are low, and
collection starts again after every clock in which this is not so. While ``regulate_i`` is low
every collected block is discarded. Until the first block is complete C is the newest value of u.

The unit also forms the reference as a duty at the nominal input, ``Ur = floor(vref * 22370 /
2^20)``, which gives 16384 at 12 V. ``vref`` seen in clock t gives ``Ur`` in clock t + 3. In the
clock in which the unit sees ``de_on_i`` rise, it keeps the load correction ``K = C - Ur``. The
resistive drops and the dead-time effect of the negative valleys are in K, and they cannot be
measured in diode emulation, whose currents never reverse. The exit duty is

    exit duty = min(65535, max(0, Ur + K))

so a reference that moves during diode emulation (margining, tracking) moves the exit duty with
it. K is 0 after reset.

Preload timing
~~~~~~~~~~~~~~

A rise of ``de_on_i`` seen in clock t makes an entry request from clock t + 1 and a fall makes an
exit request. A new edge replaces a request that has not been sent. An entry request is accepted
in a clock in which ``regulate_i`` is high and ``hold_i`` low, and an exit request also in one in
which ``stop_i`` is high and ``hold_i`` low. A request is sent after the first ``control_i.valid``
in a clock v > t in which it is accepted: ``preload_o.valid`` is high in clock v + 1 with the
entry or exit duty and the error ``e_h`` seen in clock v. A request is dropped in any clock in
which it is not accepted.

When the enable falls in regulate, ``regulate_i`` falls and ``stop_i`` rises in the same clock,
and ``ctrl_o.de_on`` falls one clock later. The exit request of that edge is accepted in soft
stop, so the channels leave diode emulation with the exit duty in u, as at any other exit. The
feed-forward of the soft-stop ramp then moves u from the continuous duty. A diode emulation that
ends because ``qd_transient`` adds phases sends no exit preload, because that unit preloads the
compensator itself.

``e_h`` is the handback error of ``qd_transient`` (see the transient document, Handback error),
formed by its own instance of the same window. It is the window error that the next sample has if
it repeats the newest code. The preload is sampled by ``qd_comp`` 8 clocks after its sample, so
the sample after it is computed from the preloaded state.

Output checks
~~~~~~~~~~~~~

``sag_o`` and ``settled_o`` compare the same ``e_h`` with the constants ``PhaseDeSag`` (7680,
20 codes) and ``PhaseDeSettle`` (768, 2 codes) of ``qd_pkg``. ``e_h`` is positive when the output
lies below the reference. ``e_h`` seen in clock t gives, in clock t + 1,

    sag_o     = e_h > 7680
    settled_o = -768 <= e_h <= 768

Both are 0 after reset.

Steps in diode emulation
~~~~~~~~~~~~~~~~~~~~~~~~

The gain from u to the output current falls with the load in discontinuous conduction, and at
light load the linear loop moves u by only a few LSB per microsecond. The entry duty, however,
can be several percent off, because the formula assumes the nominal input and the self inductance
of 2.0 uH, and ``A`` has its own small error. The unit therefore steps u
by a sixteenth of its value while diode emulation is on and the output has left a band of 8 codes
around the reference.

A step is sent in a clock v with ``control_i.valid`` in which ``de_on_i`` is high and was high in
the clock before, no entry or exit request waits, ``regulate_i`` is high, ``hold_i`` is low, the
step count W has reached 768, and ``e_h`` seen in clock v lies outside ``[-3072, 3072]``. Then
``preload_o.valid`` is high in clock v + 1 with the error ``e_h`` and the duty

    step duty = min(65535, u + floor(u / 16))   if e_h > 3072 (output low)
                u - floor(u / 16)               if e_h < -3072 (output high)

where u is ``control_i.duty`` of clock v. W counts the values of u (``control_i.valid``) up to
768, about 160 us at 4.8 MSPS, and is cleared in every clock in which ``de_on_i`` is low, in the
clock of the entry edge and in the clock of a step. The first step can therefore come 160 us
after the entry at the earliest, and the output has time to answer a step before the next. The
band is ``PhaseDeTrim`` (3072) and the count ``PhaseDeTrimWait`` (768) of ``qd_pkg``. W is 0 after
reset.

A step of a sixteenth changes the current of the discontinuous pulses by about an eighth, so the
output swings between the edges of the band at a steady load instead of resting inside it.

Total in diode emulation
~~~~~~~~~~~~~~~~~~~~~~~~

A pulse in discontinuous conduction rises for the on-time and falls for the on-time times
Vin / Vout, so the mean current of a phase is the mean of its peak and valley samples times
``D * Vin / Vout``. With u in place of ``D * Vin / 48 V`` and the output at 12 V,

    de_total_o = sat_14(floor(T * U / 2^14))

where U is the newest value of u. ``T`` seen in clock t gives ``de_total_o`` in clock t + 4, with
the last ``control_i.valid`` up to clock t. The value is meaningful only in diode emulation, and
``qd_phase`` uses it only there. In diode emulation the phase count decisions use ``T``, which
reads high there, so phases are shed later there and never earlier.

Transparent mode
----------------

While ``PH_CTRL.EN`` is 0, ``ctrl_o.active = phase_en_i & allowed_i`` in every clock,
``ctrl_o.de_on`` is 0, and the unit only requests the bank loads of the active mask. The mask in
use follows ``ctrl_o.active`` one clock later, so when phase management is turned on the active
mask does not change at that moment. When it is turned off, the active mask becomes the candidates
in the same clock.

Same-clock rules
----------------

============================================  ===================================================
Meeting in one clock                          Outcome
============================================  ===================================================
Transient add and a boundary                  The add wins, no decision is made
Transient add and a change being applied      The add wins, the mask is every candidate
A phase leaving the candidates and a change   The change is applied without that phase
being applied
``enable_i`` low and a boundary               No decision, a change in progress is dropped
Load request and a boundary                   No change is applied in that clock
Commit of a new shedding order or new         The decision uses the values seen in clock b - 2,
thresholds and a boundary                     so the commit counts from the next boundary
============================================  ===================================================

Reset
-----

After reset the mask in use is 0, no change is in progress, diode emulation is off, D is 0,
every ``x_k``, ``T``, ``A``, the block sum, ``mean_total_o`` and the steady count S are 0, the
first cluster window is spoiled, and
``load_o`` is 0. Phase management is off after reset, so
``ctrl_o.active`` is ``phase_en_i & allowed_i`` from the first clock, and the first load request
goes out in the clock after the first clock out of reset.

Properties
----------

The unit carries these concurrent assertions, which are also the properties for a formal proof:

* ``ctrl_o.active`` never holds a phase outside ``allowed_i`` or ``phase_en_i``,
* with phase management on and no transient add, a phase joins the active mask only in the clock
  after a boundary clock in which both ready inputs were high and the last request named the new
  mask,
* with phase management on, the mask in use changes only in the clock after a boundary clock,
  after a transient add, or by losing phases that left the candidates,
* two changes of the phase count are applied at least ``dwell_periods`` boundaries apart,
  unless a transient add lies between them,
* the count n is never below the number of phases in the mask in use,
* ``ctrl_o.diode_emulation`` is 0 whenever ``ctrl_o.de_on`` is 0 and never holds an inactive
  phase,
* ``ctrl_o.de_on`` rises only when ``A`` two clocks before was above 0, at least
  ``PhaseDeRetry`` boundaries lie between the rise and the last clock in which it was 1, and at
  least ``PhaseDeSteady - 1`` boundaries lie between the rise and the last change of
  ``ctrl_o.active``.
