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
``allowed_i``          in   ``phase_mask_t``        Phases not removed by ``qd_fault``
``enable_i``           in   1                       The converter regulates
``transient_add_i``    in   1                       Add every allowed phase at once
``zcd_i``              in   ``phase_mask_t``        Synchronized zero-cross comparators
``limit_i``            in   ``phase_mask_t``        Synchronized cycle-by-cycle current limit
                                                    comparators
``matrix_ready_i``     in   1                       ``qd_matrix`` holds the requested bank
``offset_ready_i``     in   1                       ``qd_offset`` holds the requested bank
``ctrl_o``             out  ``phase_ctrl_t``        Active mask, diode-emulation mask and flag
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

For each phase the unit keeps ``x_k = valley + peak - 1024``, the last clean sample of the phase
(``current_i[k].valid`` with neither taint flag set) in signed half codes. ``x_k`` is 0 after
reset, and a sample seen in clock t is in ``x_k`` from clock t + 1. The total current ``T`` is a
14-bit signed register. In clock c + 1 it holds the sum of ``x_k`` in clock c over the phases set
in ``ctrl_o.active`` in clock c.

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
clock b - 2: the total ``T``, the count n of the mask in use, the candidates ``C``, the thresholds
and the shedding order. The dwell count D, ``dwell_periods``, ``enable_i``, ``transient_add_i``
and the mask in use are those of clock b. The count n is the number of phases in ``ctrl_o.active``
plus those that a fault has removed since the last change, and never more than the number of
candidates (see `Faulted phases`_).

=====  ===============================  =================================================
n      Add one phase when               Shed one phase when
=====  ===============================  =================================================
0      there is a candidate             never
1      ``T > ADD1``                     never
2      ``T > ADD2``                     ``T < ADD1 - SHED_HYST``
3      ``T > ADD3``                     ``T < ADD2 - SHED_HYST``
4      ``T > ADD4``                     ``T < ADD3 - SHED_HYST``
5      ``T > ADD5``                     ``T < ADD4 - SHED_HYST``
6      never                            ``T < ADD5 - SHED_HYST``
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

* it turns on when ``T < DE_THR`` and the zero-cross comparator of an active phase has been seen
  high in a clock after the previous boundary clock and before b,
* it turns off when ``T > DE_THR + DE_HYST``,
* otherwise it keeps its state.

Both comparisons are registered, so they use ``T`` and the thresholds seen in clock b - 1. The
zero-cross condition makes sure that some phase current actually reverses before the low
sides are turned off. The change shows on ``ctrl_o.de_on`` in clock b + 1. ``ctrl_o.de_on``
becomes 0 in the clock after one in which phase management is off, ``de_enable`` is 0,
``enable_i`` is low or ``transient_add_i`` is high. In diode emulation ``qd_dpwm`` turns the low
side of each active phase off at its zero-cross flag until the next high-side pulse.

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
every ``x_k`` and ``T`` is 0, and ``load_o`` is 0. Phase management is off after reset, so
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
  phase.
