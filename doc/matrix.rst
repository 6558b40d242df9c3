Balancing matrix
================

``qd_matrix`` balances the phase currents of the coupled array. On a coupled array a duty trim on
one phase moves the current of every other phase, so each trim is driven by one row of a
decoupling matrix times the whole current-error vector rather than by the phase's own error. Each
phase current is the mean of that phase's codes over every cluster sample of its last period, and
the error of an active phase is its current minus the mean of the active phases. When the peak
sample of phase k closes its period, row k of the working bank is multiplied by the error vector
in six multiply-accumulates and the result is integrated into trim k with a programmable gain and
clamp. Every active phase therefore gets a new trim once per period. The trims go to ``qd_dpwm``,
which adds them to the common duty.

The midpoint of a phase's own valley and peak is not its average current on this array, because
the phase current changes slope at every edge of the other phases. On the plant of the
specification at 45 A the midpoints of the six phases lie between 0.91 A below and 0.50 A above
their average currents, and balancing the midpoints spreads the average currents by about 1.4 A.
``qd_sample`` converts every active current ADC at every edge cluster of the period, and the mean
of one phase's codes over those samples lies within 0.02 A of its average current in every active
set of the plant.

Only the differences between the trims move current from one phase to another, because the
compensator sets the common duty. A step of one trim also moves the mean of the trims, and with
nothing to hold it the mean walks with every bias of the rounding until each trim sits at its
limit. Each row therefore spreads its step over the whole active set so that the sum of the trims
does not change, and it also subtracts the mean of the trims of the set from every trim of the
set, which removes what the rounding and the clamp leave. The trims keep their full range for the
differences.

The matrix store in ``qd_regs`` holds one bank of 36 Q1.15 coefficients for each of the 64 active
masks. The unit copies the bank of the requested mask into 36 working registers through the
matrix load port, on a request from ``qd_phase`` or after a configuration commit. The rows only
ever read the working registers, so a software write to the store never changes the running bank.

Everything runs on ``clk_i``, and every register is reset by ``rst_ni``. This document gives every
rule that a bit-exact, clock-exact model of the unit needs. Clock t is the cycle that ends with a
rising edge of ``clk_i``. An input "seen in clock t" is its value during clock t, captured by the
edge that ends clock t, and a register "in clock t" holds its value during clock t.

Ports
-----

==================  ===  ======================  ===============================================
Port                Dir  Type or width           Description
==================  ===  ======================  ===============================================
``clk_i``           in   1                       Clock, 480 MHz
``rst_ni``          in   1                       Asynchronous active-low reset
``cfg_i``           in   ``cfg_matrix_t``        ``enable``, ``gain``, ``gain_shift``
                                                 (``MTX_CTRL``)
``trim_limit_i``    in   15                      Trim clamp (``cfg.dpwm.trim_limit``,
                                                 ``PWM_TRIM_LIM``)
``timing_i``        in   ``phase_timing_t`` x6   Timing bus of ``qd_dpwm``, ``update`` used
``active_i``        in   ``phase_mask_t``        Active phases, from ``qd_phase``
``current_i``       in   ``phase_current_t`` x6  Peak and valley per phase, from ``qd_sample``
``codes_i``         in   ``cluster_codes_t``     Codes of every current ADC at each cluster
                                                 sample, from ``qd_sample``
``load_i``          in   ``bank_load_t``         Bank load request from ``qd_phase``
``reload_i``        in   1                       Reload of the requested bank (``cfg_commit``)
``pause_i``         in   1                       Balancing paused
``store_i``         in   ``store_rsp_t``         Matrix load port answer (``matrix_load_o``)
``store_o``         out  ``store_req_t``         Matrix load port request (``matrix_load_i``)
``trim_o``          out  ``trim_t`` x6           Duty trim per phase, signed duty LSBs
``ready_o``         out  1                       Working bank holds the requested bank
``late_o``          out  ``phase_mask_t``        One-clock pulse per row late for its update
                                                 point
==================  ===  ======================  ===============================================

Arrays are packed, and element k belongs to phase k. ``qd_top`` drives ``pause_i`` high while
``qd_transient`` owns the gates, while diode emulation is on and while the converter does not
regulate, and ORs ``late_o`` into the missed-update pulses that go to ``CNT_MISSED`` and
``IRQ_STATUS.MISSED_UPDATE``. ``trim_o`` and ``store_o`` are registers. ``ready_o`` and
``late_o`` are decoded from registers.

Arithmetic
----------

All values are two's complement integers, ``floor(x / 2^n)`` is an arithmetic right shift by n,
and every sum and product below is exact.

======================  ==========  =============================================================
Quantity                Format      Meaning
======================  ==========  =============================================================
``s_k``                 11 bits     Unsigned window mean of phase k, in half codes
``N``                   3 bits      Number of phases in the row's active mask
``S``                   14 bits     Unsigned sum of ``s_k`` over the row's active mask
``R_N``                 17 bits     Reciprocal table, ``round(2^16 / N)``
``d_j``                 15 bits     Signed ``N * s_j - S``
``e_j``                 12 bits     Signed current error of phase j, in half codes
``M[k][j]``             16 bits     Signed Q1.15 coefficient, row k, column j of the working bank
``a_k``                 31 bits     Signed row sum ``sum_j M[k][j] * e_j``
``u_k``                 16 bits     Signed row result, ``a_k / 2^15`` rounded
``G``, ``sh``           16, 4 bits  ``cfg_i.gain`` (unsigned) and ``cfg_i.gain_shift``
``p_k``                 33 bits     Signed integration step of row k
``T``                   19 bits     Signed sum of the trims of the row's active mask
``m``                   17 bits     Signed mean of those trims
``q_k``                 33 bits     Signed share of the step of row k for each trim of the set
``L``                   15 bits     ``trim_limit_i`` (unsigned)
``trim_k``              16 bits     Signed trim of phase k
======================  ==========  =============================================================

The reciprocal table is:

===  ========
N    R_N
===  ========
1    65536
2    32768
3    21845
4    16384
5    13107
6    10923
===  ========

For a row of phase k with active mask A (N phases):

#. ``S = sum of s_j for j in A``.
#. ``e_j = floor((2 * (N * s_j - S) + N) * R_N / 2^17)`` for j in A, and ``e_j = 0`` for j not in
   A.
#. ``u_k = floor((2^14 + sum over j = 0..5 of M[k][j] * e_j) / 2^15)``.
#. ``p_k = floor((u_k * G + h) / 2^sh)``, with ``h = 2^(sh - 1)`` for ``sh > 0`` and ``h = 0`` for
   ``sh = 0``.
#. ``T = sum of trim_j for j in A`` and ``m = floor(T * R_N / 2^16)``, with the trims as they are
   before this row is written.
#. ``q_k = floor(p_k * R_N / 2^16)``.
#. For every j in A, ``trim_j = clamp(trim_j - m + q_k - p_k, -L, +L)`` for j = k and
   ``trim_j = clamp(trim_j - m + q_k, -L, +L)`` otherwise.

``e_j`` is the error of phase j in half codes, ``s_j - S / N`` rounded to the nearest integer.
The error, the row result and the integration step are rounded, halves upward, because with the
small gains that the loop needs (see `Choosing the gain`_) a floor in any of these places moves
the trims by up to one LSB per period at zero error. A phase whose current is above the mean has a
positive error, and with a positive diagonal the row lowers its trim.

Row k therefore moves trim k by ``p_k`` against the other trims of the set, and the sum of the
trims of A after the write-back is ``T - N m + N q_k - p_k``, which lies between ``-N`` and ``N``
unless a trim was clamped. At zero steps the trims stand still. Note that the clamp applies to
every trim of A when a row is written, so a lower ``L`` takes effect at the next row. ``qd_dpwm``
clamps every trim it uses to its own ``trim_limit`` in any case.

The rounding bounds how far a step can lie from the exact value ``G / 2^sh`` times
``sum_j M[k][j] * x_j / 2^15``, with ``x_j = s_j - S / N``. Each ``e_j`` lies within
``1/2 + (|x_j| + 1) / 32768`` of ``x_j``, where the second term comes from the reciprocal table.
``u_k`` adds one half and the step adds one half, so a step lies within
``(sum_j |M[k][j]| * (1/2 + (|x_j| + 1) / 32768) / 2^15 + 1/2) * G / 2^sh + 1/2`` LSB of the
exact value. Against the exact window means, each ``s_j`` adds up to 5/8 of a half code (the
rounding and the table of ``W_c``), so ``x_j`` moves by up to 5/4 and the term 1/2 in the sum
becomes 7/4. The top-level balancing case checks every step against this wider bound, with
``x_j`` taken from the exact means of the windows.

Choosing the gain
-----------------

A trim integrates the current error, and each phase current in turn follows its trim with the
time constant of its path, hundreds of periods here. One trim LSB moves the steady current of a
phase by about 0.2 A at 48 V (48 V / 65,536 over about 3.4 mOhm of path resistance), which is about
six half codes of error, so the step that one half code of row result gives must stay near one LSB.
With ``G / 2^sh = 1`` (``G = 256``, ``sh = 8``) the averaged loop of the unit testbench
(``matrix_loop``) brings every active set of two or more phases within 0.125 A of balance in 3,000
periods. At ``G / 2^sh = 4`` the trims hunt around the balanced point and 12 of the 57 sets end
above 0.125 A, and at ``G / 2^sh = 0.25`` 7 sets are still above it after 3,000 periods.

Because the step is rounded, a row result whose step is below one half LSB
(``|u_k| * G < 2^(sh - 1)``) leaves the trim unchanged, so the gain also sets a dead band around
the balanced point.

Window means
------------

Each phase keeps a window total (14 bits), a window count (4 bits) and a spoiled flag. After reset
every window is spoiled. A cluster sample is a clock in which ``codes_i.valid`` is 1 and
``codes_i.after_edge`` is 0. In a cluster sample, phase k adds ``codes_i.code[k]`` to its total and
1 to its count when ``codes_i.clean[k]`` is 1 and the count is below 15, and otherwise its window
becomes spoiled. The peak of phase k (``current_i[k].valid``) closes its window, its own cluster
sample of that clock included, and starts an empty, unspoiled one. The taint flags of
``current_i`` are not used, since the window already holds the valley and peak samples.

A window that closes in clock t unspoiled with a count c of at least 1 gives
``s_k = floor((total * W_c + 2^14) / 2^15)``, where ``W_c = round(2^16 / c)`` for c = 1 to 15
(65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282, 6554, 5958, 5461, 5041, 4681, 4369).
The product runs in a two-stage multiplier from clock t + 1, and ``s_k`` holds the new value
from clock t + 4. Clock t + 3 is the window-mean clock of phase k. A spoiled window leaves ``s_k``
unchanged and requests no row. ``s_k`` is 0 after reset. The windows are kept for every phase,
active or not, and whatever the enable and pause inputs.

In normal operation a window holds one before-sample of every edge cluster of the period, 2N or
fewer. A window of an inactive phase is spoiled by the first cluster sample, because its ADC is
not requested, so the first window after a phase becomes active is never used.

Rows
----

Acceptance
~~~~~~~~~~

The window-mean clock t of phase k requests row k. The row is accepted when, in clock t,
``cfg_i.enable`` is 1, ``pause_i`` is 0 and ``active_i[k]`` is 1. An accepted row takes a
snapshot of the six window means as they are in clock t + 1 (so every window mean of clock t,
including its own, is in it) and of ``active_i`` seen in clock t, which is the mask A of the row.
Rows of several phases accepted in one clock share the same window means.

An accepted row is pending from clock t + 1 until it issues. If row k is accepted again while it
is still pending, the new snapshot replaces the old one and only one row is computed. If row k is
accepted while an earlier row k is in the pipeline, the new row stays pending until the earlier
one is written back or discarded.

Issue
~~~~~

At most one row issues per clock. A row issues in clock t when all of the following hold:

* it is pending in clock t and no row of the same phase is in the pipeline,
* no row issued in clocks t - 5 to t - 1,
* no bank load is waiting or in progress in clock t (see `Bank loads`_),
* ``cfg_i.enable`` is 1, ``pause_i`` is 0 and ``active_i[k]`` is 1 in clock t.

Among the rows that meet these conditions the lowest phase number issues. The row is no longer
pending from clock t + 1. A row issued in clock i reads the working bank in clocks i + 5 to
i + 10, which a bank load never changes (see `Bank loads`_). If the working bank
is not valid or was loaded for a mask other than A in clock i, the row runs through the pipeline
but is not written back.

Pipeline
~~~~~~~~

For a row issued in clock i:

==============  ==================================================================================
Clock           Step
==============  ==================================================================================
i               Row selected, snapshot moved into the row registers
i + 1, i + 2    ``N``, ``R_N`` and ``S`` formed
i + 3 + j       ``d_j`` formed for column j = 0 to 5, one column per clock
i + 4 + j       ``d_j * R_N`` in the two-stage multiplier (clocks i + 4 + j and i + 5 + j)
i + 5 + j       ``M[k][j]`` read from the working bank
i + 6 + j       ``e_j`` taken from the product, multiplied by ``M[k][j]``
i + 7 + j       Product added to the row sum (column 0 starts a new sum at 2^14)
i + 13          ``u_k`` taken from the row sum, multiplied by ``G`` seen in clock i + 12 (two
                stages, clocks i + 13 and i + 14)
i + 15          ``h`` added, with ``sh`` seen in clock i + 14
i + 15          Trims of A, as they are in this clock, added in pairs
i + 16          ``T`` formed, the rounded product shifted by ``sh`` and saturated, ``R_N`` of A
                formed
i + 17          ``T * R_N`` and ``p_k * R_N`` in two two-stage multipliers (clocks i + 17 and
                i + 18)
i + 19          ``m`` and ``q_k`` taken from the products, ``trim_j - m + q_k`` formed for every
                trim of A as it is in this clock, less ``p_k`` for j = k
i + 20          Clamp with ``L`` seen in this clock, write-back of every trim of A
i + 21          New trims on ``trim_o``
==============  ==================================================================================

``G`` and ``sh`` pass through registers of the unit ahead of the stages that use them, so each
is seen one clock before its stage. The rounding add and the shift take a clock each, because the
33-bit add alone fills most of a clock at the slow corner.

The step enters the share multiply and the write-back saturated to 22 bits (-2^21 to 2^21 - 1).
This changes no result. With one phase ``q_k`` equals ``p_k`` and the two cancel, and with two or
more phases a step of that size drives every trim of the set to the same limit, saturated or not.

A row accepted in clock t and issued at once therefore changes ``trim_o`` in clock t + 22. The
previous row writes back in clock i + 14 at the latest, so ``T`` always holds its result.
When rows of several phases are accepted together they issue six clocks apart, in phase order.

Write-back and discard
~~~~~~~~~~~~~~~~~~~~~~

The row of phase k writes every trim of its mask A in clock i + 20 unless it is discarded. A row is discarded, pending
or in the pipeline, in the first clock from its acceptance to its write-back in which
``cfg_i.enable`` is 0, ``pause_i`` is 1 or ``active_i[k]`` is 0. A row issued on a bank that does
not belong to its mask is discarded in its write-back clock.

Trims
-----

Every trim is 0 after reset. In every clock t in which ``active_i[k]`` is 0 or ``cfg_i.enable``
is 0, ``trim_k`` becomes 0 from clock t + 1. While ``pause_i`` is 1 the trims of the active phases
hold their values. Otherwise a trim changes only at the write-back of a row whose mask holds its
phase.

Late rows
---------

Row k is outstanding from the clock after its acceptance through its write-back clock, or through
the clock in which it is discarded. When ``timing_i[k].update`` is seen in clock u while row k is
outstanding, ``late_o[k]`` is high in clock u + 1 for one clock. The row is still written back,
because the trim serves every later duty write. ``qd_top`` counts the pulse as a missed update.

With three clocks from the peak to the window mean, a row latency of 22 clocks and one row every
six clocks, all six rows of a period are written back within 55 clocks of their peak samples. A
late row can only occur when a peak sample arrives less than about 56 clocks before its own
phase's update point.

Bank loads
----------

Working bank
~~~~~~~~~~~~

The working bank is 36 signed 16-bit registers, 0 after reset, with a valid flag and the mask it
was loaded for. The flag is clear after reset, so no row is written until the first load has
completed. Bank b of the store is the bank of active mask b. Its word ``18 b + n`` (n = 0 to 17)
holds row ``floor(n / 3)``: columns ``2 (n mod 3)`` in bits 15:0 and ``2 (n mod 3) + 1`` in bits
31:16.

Requests
~~~~~~~~

``load_i.valid`` seen in clock t makes ``load_i.bank`` the requested bank from clock t + 1 and
sets a waiting load. ``reload_i`` seen in clock t sets a waiting load of the requested bank,
provided that a bank has been requested since reset. A request or a reload that arrives while a
load waits merges into it, the latest bank winning. One that arrives while a load is in progress
waits for it to end.

A waiting load starts in clock s when no load is in progress in clock s and no row issued in
clocks s - 7 to s - 1. Rows do not issue while a load waits or is in progress, so the last bank
read of the previous row (clock i + 10) always comes before the first write of the load. The load
of bank b started in clock s then runs as follows.

==================  ========================================================================
Clock               Event
==================  ========================================================================
s                   Load starts, bank b taken from the requested bank
s + 1 to s + 20     Load in progress. The working bank is not valid
s + 1 + n           ``store_o`` reads word ``18 b + n``, n = 0 to 17 (18 consecutive clocks)
s + 3 + n           ``store_i`` returns the word, written into the working bank
s + 21              Working bank valid for mask b
==================  ========================================================================

``store_o.write`` is always 0, and ``store_o.valid`` is high only in the 18 request clocks. The
load port is served in every clock in which it requests, so the load always takes exactly 20
clocks. A response that arrives outside clocks s + 3 to s + 20 is ignored.

Ready
~~~~~

``ready_o`` is high in clock c when, in clock c, the working bank is valid, its mask equals the
requested bank, and no load waits or is in progress. After ``load_i.valid`` in clock t,
``ready_o`` is therefore low from clock t + 1, and with no row in the way the load starts in clock
t + 1 and ``ready_o`` rises in clock t + 22.

Same-clock rules
----------------

=================================================  ==================================================
Meeting in one clock                               Outcome
=================================================  ==================================================
Window means of several phases                     Every row is accepted with the same sums and they
                                                   issue in phase order, six clocks apart
Acceptance of row k and write-back of row k        The new row waits for the write-back and uses the
                                                   trim it wrote
Window mean of phase k and a pending row k         The snapshot is replaced
``load_i`` and ``reload_i``                        One load, of the bank of ``load_i``
``load_i`` and a load starting                     The starting load keeps its bank, the new request
                                                   waits for it to end
Update point of phase k and write-back of row k    ``late_o[k]`` pulses, the row is written
Update point of phase k and acceptance of row k    No ``late_o[k]``, the row is not yet outstanding
Pause or disable and write-back                    The row is discarded
``active_i[k]`` low and write-back of row k        The row is discarded and ``trim_k`` becomes 0
``active_i[j]`` low and write-back of a row of     The row writes the other trims of its set and
another phase k, with j in its set                 ``trim_j`` becomes 0
APB store access and a load request                The load port is served and the APB access waits
=================================================  ==================================================

Reset
-----

In reset every output is 0. The sums, the window totals and counts, the trims and the working
bank are 0, every window is spoiled, no row is pending or
in the pipeline, no bank has been requested and the working bank is not valid, so ``ready_o``
stays low until the first load has completed.

Assertions
----------

The unit carries concurrent assertions that check:

* the load port requests in at most 18 consecutive clocks, never writes, and stays below word
  1,152,
* every load port answer arrives in a clock in which the unit expects one,
* no working bank register changes while a row reads the bank,
* every trim stays within ``-L`` to ``+L`` after its write-back and is 0 while its phase is
  inactive,
* a row's own phase is in its mask, and the mean fits its 17 bits,
* rows issue at least six clocks apart and never for a phase with a row in the pipeline,
* ``ready_o`` is never high while a load waits or is in progress.
