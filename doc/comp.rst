Compensator
===========

``qd_comp`` is the voltage compensator of the main control path. It is a direct-form 3-pole,
3-zero filter that turns each clean Vout sample into a control value u, the duty that the stage
would need at the nominal input of 48 V. An output stage multiplies u by the ratio of the nominal
input to the present one and clamps the product to the duty limits, which gives the common duty
word of the phases (see Input feed-forward). The loop gain and the coefficients therefore do not
depend on Vin. The error is taken from a boxcar of one master period (the 12 newest samples), so
output ripple that repeats every master period gives every grid sample the same error, and it
passes a dead band of half a Vout code before it reaches the filter (see Dead band). Two
coefficient banks are held in the configuration, and a swap between them is bumpless. A preload
port lets the transient handler, the sequencer, the fault restart and the diode-emulation entry
and exit set the next value of u.

One two-stage 24 x 18 multiplier is shared by every product of the unit. Only the product of b0
and the new error lies on the latency path. The history products (three for the error history
and two for each of the three output history values) are summed into a 40-bit partial sum after
each sample, well before the next one arrives, so u leaves exactly 7 clocks after its sample
and the duty word 10 clocks after it. The output history keeps 16 fraction bits, so the small increments of the integrator
accumulate from sample to sample instead of being rounded away.

This document gives every rule that a bit-exact, clock-exact model of the unit needs. Clock c is
the cycle that ends with a rising edge of ``clk_i``. An input "sampled in clock c" is captured by
that edge, and a register "in clock c" holds its value during the cycle.

Ports
-----

====================  ===  ==================  ====================================================
Port                  Dir  Type or width       Description
====================  ===  ==================  ====================================================
``clk_i``             in   1                   Clock, 480 MHz
``rst_ni``            in   1                   Asynchronous active-low reset
``cfg_i``             in   ``cfg_comp_t``      Active compensator configuration (``bank_sel``,
                                               ``vin_jump``, ``bank0`` and ``bank1``, but not
                                               ``vref``)
``vref_i``            in   ``ref_t``           Reference, Vout codes with 8 fraction bits
``follow_i``          in   1                   Feeds reference moves forward into u
``duty_min_i``        in   ``duty_t``          Lower duty clamp (``cfg.dpwm.duty_min``)
``duty_max_i``        in   ``duty_t``          Upper duty clamp (``cfg.dpwm.duty_max``)
``vin_low_i``         in   ``aux_code_t``      Input undervoltage threshold
                                               (``cfg.fault.vin_uv_thr``)
``sample_i``          in   ``vout_sample_t``   Clean Vout stream (``valid``, ``code``, ``tag``)
``aux_i``             in   ``aux_sample_t``    Auxiliary stream of ``qd_sample``, Vin is used
``vin_hold_i``        in   1                   Auxiliary ADC fault (``adc_fault.aux_stuck``)
``preload_i``         in   ``preload_t``       Preload request in u, one clock per request
``hold_swap_i``       in   1                   Holds a pending bank swap
``freeze_i``          in   1                   Gates are in the safe state, state does not advance
``pin_i``             in   1                   Replaces u in the output stage (``transient.pin``)
``pin_duty_i``        in   ``duty_t``          Value of u used while pinned (``transient.pin_duty``)
``duty_o``            out  ``duty_word_t``     Control value u and its sample's tag
``duty_preload_o``    out  1                   ``duty_o`` is the first word computed after a preload
``scaled_duty_o``     out  ``duty_word_t``     Duty word of the phases and its sample's tag
``input_limited_o``   out  1                   u sits at its upper limit
``vin_gain_o``        out  ``vin_gain_t``      Gain G of the present input over the nominal one
``bank_o``            out  1                   Active coefficient bank
====================  ===  ==================  ====================================================

``qd_top`` connects ``vref_i`` to the reference of the sequencer, ``follow_i`` to its follow flag
held low while ``qd_phase`` runs diode emulation, and ``scaled_duty_o`` to ``qd_dpwm``. The users that watch the loop (the stuck-span rule of ``qd_sample``, ``qd_seq`` and
the handback of ``qd_transient``) take ``duty_o``, because u does not move with Vin.
Every output is driven from a register. ``vin_gain_o`` is 65536 in reset and every other output
is 0. The duty and tag of ``duty_o`` and ``scaled_duty_o`` hold their last values between valid
clocks. ``duty_preload_o`` is high only together with ``duty_o.valid``. The flags ``substituted`` and ``missing`` of ``sample_i`` are not used.

Arithmetic
----------

All values are two's complement integers. ``floor(x / 2^k)`` is an arithmetic right shift by
``k``. ``sat_n(x)`` limits ``x`` to ``[-2^(n-1), 2^(n-1) - 1]``. Every sum below is exact (no
wrap) unless it is saturated explicitly.

=================  ==========  ================================================================
Quantity           Format      Meaning
=================  ==========  ================================================================
``vref``           20 bits     Unsigned, Vout LSBs with 8 fraction bits
``code``           12 bits     Unsigned clean Vout code of the sample
``C1`` .. ``C11``  12 bits     Codes of the 11 samples accepted before it, ``C1`` the newest
``W``              16 bits     Unsigned sum of the error window
``x``              integer     Window error, in units of 1/256 Vout LSB
``e``              18 bits     Signed filter error, ``x`` after the dead band, same units
``b0`` .. ``b3``   24 bits     Signed Q4.20, duty LSBs per error LSB, active bank
``a1`` .. ``a3``   24 bits     Signed Q4.20, dimensionless, active bank
``U``              34 bits     Signed output history value, duty LSBs with 16 fraction bits
``Uh``, ``Ul``     18, 16      Whole part ``floor(U / 2^16)`` (signed) and fraction part
                               ``U - 2^16 * Uh`` (unsigned) of a history value
``H``              40 bits     Signed precomputed history sum, 20 fraction bits
``acc``            40 bits     Signed accumulator, 20 fraction bits
``y``              integer     Rounded filter output before the clamp
``u``              16 bits     Clamped control value, duty at the nominal input
``u_min``          16 bits     Lower limit of u, ``duty_min`` carried back through the ratio
``u_max``          16 bits     Upper limit of u, ``duty_max`` carried back through the ratio
``D``              16 bits     Unsigned duty, fraction of the period in 1/65536
=================  ==========  ================================================================

The unit holds this state: the error history ``E1``, ``E2``, ``E3`` (18-bit signed), the output
history ``U1``, ``U2``, ``U3`` (34-bit signed, 16 fraction bits), the precomputed sum ``H``,
the active bank ``bank``, and the limit hold ``hold`` (none, high or low, ``comp_hold_e``) with
its held value ``P`` (16 bits, see Limit hold). ``E1`` and ``U1`` are the newest. The error window (see Error
window) is kept apart from this state.

For each accepted sample the output is computed as follows::

    W   = code + C1 + C2 + ... + C11
    x   = floor((12 * vref - 256 * W) / 2^3)
    e   = sat_18(band(x))
    acc = sat_40(b0 * e + H)
    a   = P * 2^20  if hold = high and e > 0 and acc < P * 2^20
          P * 2^20  else if hold = low and e < 0 and acc > P * 2^20
          acc       otherwise
    y   = floor((a + 2^19) / 2^20)
    u   = u_max  if y > u_max
          u_min  else if y < u_min
          y      otherwise
    c   = u_max * 2^20  if a > u_max * 2^20
          u_min * 2^20  else if a < u_min * 2^20
          a             otherwise
    U   = floor(c / 2^4)

``band`` is defined in Dead band, ``u_min`` and ``u_max`` in Input feed-forward, and the hold
in Limit hold.
``duty_o.duty`` is ``u``, rounded to the nearest duty LSB with half rounded up. The value ``U``
that enters the output history is not rounded. It is the held accumulator ``a`` clamped to the same limits
and truncated (rounded toward minus infinity) from 20 to 16 fraction bits. Both clamps compare
against ``u_max`` first, so with ``u_min > u_max`` a value above ``u_max`` gives
``u_max`` and every other value gives ``u_min``. Clamping the history value is the
anti-windup. Note that ``y`` and ``U`` are clamped separately, so ``a`` just above
``u_max * 2^20`` gives ``u = u_max`` from the rounding and ``U = u_max * 2^16`` from the
clamp. With ``u_min <= u_max`` the whole part of ``U`` is always ``u`` or ``u - 1``.

When the history shifts, every value is moved by the reference step ``Dref`` of the sample (0
unless the reference is fed forward, see Reference feed-forward) and clamped to the same ``u_min``
and ``u_max``, upper limit first::

    U3 = clamp(U2 + Dref),  U2 = clamp(U1 + Dref),  U1 = clamp(U + Dref)
    clamp(V) = u_max * 2^16  if V > u_max * 2^16
               u_min * 2^16  else if V < u_min * 2^16
               V             otherwise

With ``Dref = 0`` and ``u_min <= u_max``, ``U`` already lies within the limits, so ``U1 = U``.

The output history therefore holds only values within the limits of the newest sample, which is
what the stage could apply. This matters when Vin falls and ``u_max`` drops in one sample. Older
values left at the old limit would act as a step of the history. With a bank whose a2 and a3 are
not 0, they would pull the next output below the new limit by (a2 + a3) times the step and the
outputs after it further, while the error still asks for a larger duty. A preload above
``u_max`` is brought to the limit in the same way at the first shift after it.

The precomputed sum for the next sample is formed from the state as follows::

    T(a, U) = a * Uh + floor(a * Ul / 2^16)
    S = b1 * E1 + b2 * E2 + b3 * E3 - T(a1, U1) - T(a2, U2) - T(a3, U3)
    H = sat_40(S)

``T(a, U)`` is ``a * U / 2^16`` with 20 fraction bits. Its whole product is exact and its
fraction product is truncated (rounded toward minus infinity) by 16 bits, so ``T`` lies less
than one LSB below the exact value. ``S`` is the exact sum of the nine terms, so the order of
accumulation does not matter, and ``H`` is saturated once. Because ``e`` is an integer, every b
product carries the 20 fraction bits of its coefficient and is not shifted. The output is
therefore the direct-form filter output, rounded once at ``y``, with two saturation points, on
``H`` and on ``acc``. A b0 of 0.70 (734003), for example, gives 0.70 duty
LSB per 1/256 code, which is about 180 duty LSBs per Vout code.

Take a bank with the integrator pole (see Bumpless rewrite), a flat state (``U1 = U2 = U3 = U``
and ``E1 = E2 = E3 = e``) and a sample at the same error ``e``. Then ``acc`` is
``16 * U + sum(b) * e`` plus 0 to 2 LSBs from the truncation of the three ``T`` terms, and the
history value grows by ``sum(b) * e / 16``, truncated, unless a clamp applies. A bank with
``sum(b) = 31`` at a mean error of one code (``x = 384``, ``e = 192``) adds 372 to ``U``, which
is 0.0057 duty LSB. With ``a1 = -2^20`` and ``a2 = a3 = 0`` every ``T`` is exact, so after a
preload to ``D`` at ``e_h = 384`` sample ``k`` gives ``acc = D * 2^20 + 5952 * k``. Its output
first reaches ``D + 1`` at ``k = 89``, the first ``k`` with ``5952 * k >= 2^19``, and ``D + 2``
at ``k = 265``.

Error window
------------

The error window holds the newest 12 accepted clean codes, which is one master period of the
grid of ``qd_sample``. These are the code of the sample itself and the codes ``C1`` to ``C11``
of the 11 samples accepted before it. A ripple component that repeats every master period adds
the same amount to ``W`` at every grid point, so each phase sees the same error whichever grid
sample its update point takes. The factor 12 / 8 keeps the error at a resolution finer than
1/256 code. ``x`` is 1.5 times the error of the window mean, so a mean error of one code gives
``x = 384``, and the bank coefficients are designed for that scale and for the delay of the
window.

Every accepted sample shifts its code into the window once its error is formed (``C11`` is
dropped and ``C1`` takes the code). The window is a measurement and not filter state, so it
shifts while ``freeze_i`` is high and at a preload or a swap as well. A dropped sample does not
enter it.

After reset the window is empty. The first accepted sample fills ``C1`` to ``C11`` with its own
code before its error is formed, so its ``W`` is 12 times its code. Each later sample replaces
one of the copies, and the window holds 12 measured codes from the twelfth sample on. The
following samples, all with ``vref = 768101`` (3000 codes and 101/256), show the fill and the
rounding toward minus infinity.

=============================================  ====  =====  =====================  ======
Sample                                         Code  W      x                      e
=============================================  ====  =====  =====================  ======
First after reset                              2990  35880  3991 (from 3991.5)     3799
Second                                         2978  35868  4375 (from 4375.5)     4183
Twelfth, 2978 from the second on               2978  35748  8215 (from 8215.5)     8023
Thirteenth                                     2978  35736  8599 (from 8599.5)     8407
First after reset                              3001  36012  -233 (from -232.5)     -41
=============================================  ====  =====  =====================  ======

Dead band
---------

The filter sees only the part of the window error that lies outside a band of half a code on
either side of the reference::

    band(x) = x - 192   if x > 192
              x + 192   if x < -192
              0         otherwise

The band keeps the loop free of limit cycles without dither. An integrating loop settles only
where its error is zero, so at least one on-time that the DPWM can place must give a zero error.
One fine step of on-time moves Vout by Vin / 19200 at the nominal period, which is 2.5 mV at 48 V
and 3.1 mV at 60 V, the top of the input range. A single ADC sample has a zero bin one code
(4 mV) wide, wider than the step. The window mean, however, resolves 1/12 code, and the Vout
ripple spreads the 12 codes over several values, so the bin of the mean is far narrower than a
fine step. In general no on-time then gives zero error, and the integrator keeps moving the
on-time between the two fine steps around the set point. With the band, every window sum whose mean lies
within half a code of the reference gives ``e = 0``. That zero bin is 12 or 13 consecutive values
of ``W``, at least one code of Vout, so it holds at least one fine step of on-time at every
input voltage up to 76 V.

The band subtracts its width instead of cutting the error to zero below it, so ``e`` is
continuous in ``x``. Each step of ``W`` changes ``e`` by at most 32, as it did without the band,
and the proportional part of the filter never jumps when the error leaves the band. Outside the
band the loop gain is unchanged. In steady state the mean of the grid samples sits anywhere within
half a code (2 mV) of the reference, and the duty then stays constant until the clean codes
change.

Limit hold
----------

The clamp alone does not keep u at a limit. While the loop is input-limited the error is large
and positive, but the clean codes reach the filter in steps, and the b products answer every
fall of the error with a dip of about b0 times the fall (about 180 LSB of u per Vout code of the
window mean for a b0 of 0.70). A rise is clipped at ``u_max`` while a fall enters the output
history, so u would ratchet several hundred LSB below the limit, and the small integral gain of
the banks in use would not bring it back. The unit therefore holds u at a limit that the last
sample reached or came close to, for as long as the error still points past that limit.

A sample applies the hold through ``a`` (see Arithmetic). With ``hold`` high and ``e > 0``, u and
``U`` do not fall below ``P``, and with ``hold`` low and ``e < 0`` they do not rise above it. The
clamps act after the hold, so a fall of ``u_max`` below ``P`` still brings u down to the new
limit. The dead band is the threshold, so the hold is not applied to a sample whose window error
lies within half a code of the reference or beyond it on the other side (``e = 0`` or of the
other sign). That sample gives the filter's own output, which leaves the limit when the filter
turns downward.

Each commit under rule 2 or 3 (see Commit) sets the hold from its sample, upper limit first,
with the margin ``M`` of 256 LSB of u (``CompHoldMargin``):

==========  ==================================================================================
``hold``    Condition on the sample
==========  ==================================================================================
high        ``u + M >= u_max``
low         otherwise ``u_min > 0`` and ``u <= u_min + M``
none        otherwise
==========  ==================================================================================

``P`` takes the sample's u at the same commit. The margin keeps the hold when the Vin code in use
moves up by a few codes. At the reset ``duty_max`` one Vin code moves ``u_max`` by about 15 LSB,
and at the end of a fall the code in use moves up by half a step of the source when the
extrapolation stops (about 10 codes for the fall of ``vin_dip``). A hold that ended at such a step
would let the next falls of the error in again. Within the margin, u cannot fall while ``e > 0``,
and the rises of the filter take it up to the raised limit. In regulation u lies far outside both
margins.

A preload starts the filter afresh, so its rewrite sets ``hold`` to none when it writes the
state, at a commit under rule 1 as well as in a preload run of its own. A commit
under rule 4 (frozen) leaves ``hold`` and ``P`` as they are, and a frozen sample still applies
the hold to its own output.

Note that the held value is ``P`` and not the limit of the present sample. When Vin returns while
``hold`` is high, ``u_max`` rises by more than ``M`` within a few Vin samples. The next sample
then gives at least ``P`` and less than ``u_max - M`` unless the filter reaches it, so
``input_limited_o`` clears, the hold ends, and the filter continues from ``P`` with both signs of
its answer. Following the raised limit instead would apply ``duty_max`` at the higher input until
the error reached the band, and holding ``P`` further would keep every rise of the filter and
drop every fall, which ratchets u upward.

A lower limit of 0 (``duty_min`` of 0, the reset value) is not held. The sequencer preloads
u = 0 into a prebias above the target, and holding u there until Vout reached the band changed
the start of every closed-loop case, so that ``vin_source_load_step`` of ``make run-top_vin``
failed its 360 mV limit (378.0 mV). At a lower limit of 0 the rises of the filter therefore still
enter the history while Vout lies above the reference, and in that start u creeps up to 918 LSB
within 30 us before the sequencer hands over.

In the unit bench case ``limit_hold`` of ``make run-comp_s1`` (regulate bank, Vin code 1150,
``u_max`` 17,587), a window error that falls from 60 codes to 4 codes in steps over 20 samples
leaves u at 17,587 with the flag set for every sample. In closed loop at 16.5 V in and 5 A, all
240 duty words over 50 us are exactly ``duty_max`` (45,875) and input-limited
(``hiccup_clamp_restart`` of ``make run-top_hiccup``).

Note that a held clamp stays in force at the start of a return of Vin until the Vin in use
follows, which takes about two Vin samples. In ``vin_dip`` of ``make run-top_vin`` (16.5 V back
to 48 V in 20 us at 45 A) the Vin in use was 20.448 V at 20.441 V, and the rise passed with no
overcurrent event. The recovery is still too slow for its figure (see Recovery after an input
dip). The held u (15,767) lies 653 LSB below the u before the dip (16,420). The hold ends at the
first rise of ``u_max``, the filter then answers the rising Vout with a fall of u to about 13,930
within 5 us, and the small integral gain of the banks in use brings Vout back within 1% only
293.3 us after the end of the rise (266.8 us in ``fault_vin_dip``). Both cases are listed as known issues.

Input feed-forward
------------------

The filter output u is the duty that the stage needs at the nominal input, Vin code 3000
(``VinNominal``, 48 V at 16 mV per code). The output stage turns u into the duty word by one
multiply with the ratio K of the nominal input to the present one, so the loop gain stays the
same over the input range and a step of Vin moves the duty at once. The Vin channel of the
auxiliary ADC must therefore read 16 mV per code. At Vin code 3000 the ratio is exactly 1 and
the duty word equals u.

The limits of u are the duty limits carried back through the gain G, the inverse of K, so the
output history holds the value that was applied. The clamp on the duty word stays in place for
the small differences between K and 1 / G.

================  ===========  ===============================================================
Quantity          Format       Meaning
================  ===========  ===============================================================
``A0`` to ``A2``  12 bits      Taps of the Vin filter, ``A0`` the newest
``M``             13 bits      Signed trend of the taps, Vin codes per sample
``Vu``            12 bits      Vin code in use, extrapolated and clamped
``K``             18 bits      Ratio ``3000 / Vu``, unsigned with 16 fraction bits
``G``             17 bits      Gain ``Vu / 3000``, unsigned with 16 fraction bits
                               (``vin_gain_t``)
``J``             12 bits      Largest plausible change of the Vin code per sample
                               (``cfg_i.vin_jump``, ``CMP_CTRL.VIN_JUMP``, reset 1500)
================  ===========  ===============================================================

Vin filter
~~~~~~~~~~

A Vin sample is a candidate when, in clock a, ``aux_i.valid`` is 1, ``aux_i.chan`` is
``AuxVin``, ``aux_i.tainted`` is 0, the code x is neither 0 nor 4095, and ``vin_hold_i`` is 0.
Other samples change nothing, so rail codes never enter the filter and the last good value is
held while the auxiliary ADC is faulted. A candidate updates the taps by the first rule that
applies:

1. The first candidate after reset loads x into all three taps.
2. A candidate with ``|x - A0| <= J`` (J of clock a) shifts into the taps (``A2 = A1``,
   ``A1 = A0``, ``A0 = x``) and clears the jump count.
3. Any other candidate increments the jump count. When the count reaches 3
   (``VinEscapeRun``), x is loaded into all three taps and the count is cleared. Otherwise the
   taps keep their values.

The taps hold their new values from clock a + 1. The escape makes sure that a real step of Vin
larger than J is followed after three Vin samples, a quarter of a master period. The reset value of
J, 1500 codes (24 V), is the width of the specification's input range from 36 V to 60 V, so any
step of the source within that range is taken at once. A rejected step leaves the duty word on the
old input for three samples, which after a step from 40 V to 60 V is half as large again as the
input needs.

Reset sets every tap to 3000 and clears the jump count. The value in use follows the taps
through two registers, with these values in clock t::

    M(t)   = trend(A0 - A1, A1 - A2)                taps of clock t - 1
    N(t)   = A0                                     taps of clock t - 1
    L(t)   = min(max(vin_low_i, 1016), 3750)        vin_low_i of clock t - 1
    Vu(t)  = min(max(N(t - 1) + trunc(M(t - 1) / 2), L(t - 1)), 3750)

    trend(n, o) = min(n, o)   if n >= 0 and o >= 0
                  max(n, o)   if n < 0 and o < 0
                  0           otherwise

``trunc`` rounds toward zero, so a rise and a fall of the same rate are carried forward by the
same amount. The lower limit is the input undervoltage threshold, and never below 1016 (16.3 V),
the first entry of the table. The upper limit, 3750, is the top of the specification's input
range (60 V). Reset loads M with 0, N with 3000, L with 1016 and Vu with 3000.

The newest clean sample is used, carried forward by half a sample of its trend. ``qd_sample``
converts Vin with every Vout conversion, about 100 clocks apart (see the sampling unit document),
so a sample is between 0 and about P / 12 old when a duty word uses it, half of that on average. On
a steady ramp both steps are equal and the extrapolation removes that average lag, so the duty word
follows a ramp of Vin without the loop having to move u. The trend is the smaller of the two newest
steps and is zero when they point in opposite directions. A single step of the source (one step and
one flat step) and a code that alternates between neighbouring values are therefore not
extrapolated, and the first sample after the end of a ramp ends the extrapolation.

Ratio and gain
~~~~~~~~~~~~~~

K comes from one constant table of 172 entries, spaced 16 codes apart from code 1016, and from
linear interpolation between two neighbouring entries::

    v(i) = 1016 + 16 i                                   i = 0 .. 171
    T(i) = floor((2 * 3000 * 2^16 + v(i)) / (2 * v(i)))
    i    = floor((Vu - 1016) / 16)
    f    = (Vu - 1016) mod 16
    K    = T(i) - floor(((T(i) - T(i + 1)) * f + 8) / 16)

``T(i)`` is ``3000 * 2^16 / v(i)`` rounded to the nearest integer with halves rounded up, which
``vin_ratio_entry`` of ``qd_pkg`` gives. ``T(0)`` is 193512, ``T(124)`` is 65536 (code 3000)
and ``T(171)`` is 52401. Code 3000 falls on entry 124 with f = 0, so K is exactly 65536 there.
The relative error of K is below 2.1 x 10^-5 from 36 V to 60 V and below 6.3 x 10^-5 over the
whole table.

The gain is a multiply by the Vin code with the constant ``1431656 = ceil(2^32 / 3000)``::

    G = floor(Vu * 1431656 / 2^16)

G is exactly 65536 at code 3000 and 81920 at 3750. The limits of u follow from G::

    u_max = min(65535, floor((duty_max * G + 2^17 - 1) / 2^16))
    u_min = min(65535, floor(duty_min * G / 2^16))

The upper limit is raised to the next code and one more because K and G are exact only to about
6 x 10^-5, and the floor alone left the duty word of u at ``u_max`` up to 4 LSB below
``duty_max`` at 1,749 of the table's codes. With the raise the duty word of ``u_max`` is at or
above ``duty_max`` at every code from 1016 to 3750 for the reset ``duty_max``, so the duty clamp
holds the word exactly at its limit. At code 3000 ``u_min`` equals ``duty_min`` and ``u_max`` is
``duty_max + 1``. Each quantity is a register with these values in clock
t:

==============  ===========================================================================
Register        Value in clock t
==============  ===========================================================================
K               K of ``Vu`` of clock t - 3
G               G of ``Vu`` of clock t - 3 (``vin_gain_o``)
u_max, u_min    Limits from ``duty_max_i``, ``duty_min_i`` and G of clock t - 3
==============  ===========================================================================

Reset loads K and G with 65536 and the limits with 0. The limits then follow the formula from
the third clock after reset, which is before any sample can read them.

Duty word
~~~~~~~~~

For the sample accepted in clock c, with ``p`` equal to ``pin_duty_i`` if ``pin_i`` is 1 and to
u otherwise, both sampled in clock c + 6, and K of clock c + 6::

    w = floor((p * K + 2^15) / 2^16)
    D = duty_max  if w > duty_max
        duty_min  else if w < duty_min
        w         otherwise

with ``duty_min_i`` and ``duty_max_i`` sampled in clock c + 9. ``scaled_duty_o`` carries D and
the tag of the sample in clock c + 10. Pinning changes only the duty word. u, the histories and
``duty_o`` keep following the filter.

Input-limited flag
~~~~~~~~~~~~~~~~~~

``input_limited_o`` takes a new value in clock c + 7 for every accepted sample and holds it
until the next one. It is 1 when u equals ``u_max`` of clock c + 5, that is when the filter
output sits at its upper limit, and 0 otherwise. Reset clears it. ``qd_transient`` forces no
pulse while the flag is 1, and it makes no entry while the flag is 1 or the Vin in use moves and
for 136.5 us after (see the transient document, Input hold-off), so a dip of Vin that holds the
duty at its clamp is left to the compensator.

Recovery after an input dip
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a dip of Vin has held the duty word at its clamp, the loop must come back without windup
once Vin has returned. The recovery is the 100 us that follow the end of the rise of Vin. Counted
from the end of the rise, ``input_limited_o`` must clear within 20 us and Vout must be back
within 1% of the reference by the end of the recovery, without rising more than 1% above it. The
transient unit must not enter from the start of the fall to the end of the recovery (see the
transient document, Input hold-off), and no fault may be raised while Vin stays above the input
undervoltage threshold. These rules hold for a fall and a rise of Vin of up to 1.575 V/us, the
rate of a dip from 48 V to 16.5 V in 20 us. A duty word acts on pulses up to a period after its
Vin sample, so a faster fall can take Vout below the output undervoltage threshold, and FaultUv then
trips as the fault document specifies. ``vin_dip`` of
``make run-top_vin`` (45 A, 48 V to 16.5 V and back) and ``fault_vin_dip`` of
``make run-top_fault_long`` check these figures. With Vin converted at every Vout conversion they
measure as follows, and both cases fail the 100 us figure.

=================  ==========  ==================  ===========  ===============  ==============
Case               Lowest      Fault events in     Flag clear   Within 1% after  Transient
                   Vout        dip and recovery                 the rise         entries
=================  ==========  ==================  ===========  ===============  ==============
``vin_dip``        11.141 V    none                0.0 us       293.3 us         none
``fault_vin_dip``  11.150 V    none                0.0 us       266.8 us         unit off
=================  ==========  ==================  ===========  ===============  ==============

In the fall of ``vin_dip`` u rises from 16,420 to about 17,600 to hold Vout up, and Vout still
sags to about 11.73 V before the duty word reaches its clamp 18.7 us into the fall, far past the
entry threshold of the transient unit. The Vin in use is then within 0.35 V (1.5%) of Vin, so the
sag does not come from the conversion rate. A duty word acts on pulses that start up to a period
after its Vin sample and last up to 0.7 of a period, and on a falling input these pulses see less
voltage than the word was computed for.

Timing of a sample
------------------

A sample with ``sample_i.valid`` high in clock c is accepted if no sample was accepted in clocks
c - 31 to c - 1 (``MinSampleSpacing`` is 32). A sample that is not accepted is dropped. It gives
no output and changes nothing, and an assertion flags it. The grid of ``qd_sample`` never comes
closer than 55 clocks, so no sample is dropped in operation.

``sample_i.code`` and b0 of the active bank are sampled in clock c, and ``vref_i`` and
``follow_i`` in clock c - 1. The reference is taken one clock early because it enters the part of the error that is
formed before the sample arrives. This holds also when clock c - 1 is in reset, so a sample in
the first clock after reset uses the reference of the last clock of reset, with a follow flag of
0. ``u_min`` and
``u_max`` are read in clock c + 5. ``duty_o.valid`` is high in clock c + 7 (``ControlLatency``)
and ``scaled_duty_o.valid`` in clock c + 10 (``CompLatency``). Both carry the tag of the
sample.

=======  ========================================================================
Clock    Step
=======  ========================================================================
c        Sample accepted, error formed from the window and loaded into the multiplier
         operands
c + 1    First multiplier stage
c + 2    Second multiplier stage
c + 3    Low 20 bits of the sum with ``H``
c + 4    High part of the sum, ``y`` and ``floor(acc / 2^20)`` registered
c + 5    Limit hold, clamp of ``u`` and of the history value ``U``
c + 6    Output register of u loaded, first stage of the output multiplier on u (or
         ``pin_duty_i``) and the ratio K
c + 7    ``duty_o.valid`` high, commit, ``input_limited_o`` of this sample, second stage
         of the output multiplier
c + 8    Rounded product registered
c + 9    Clamp to ``duty_min_i`` and ``duty_max_i``, duty register loaded
c + 10   ``scaled_duty_o.valid`` high
=======  ========================================================================

``H`` is read in clocks c + 3 and c + 4, and nothing writes it while a sample is in flight.

Commit
------

The state advances once per accepted sample, at its commit in clock c + 7. ``freeze_i``,
``hold_swap_i``, ``cfg_i.bank_sel`` and ``preload_i`` are sampled in that clock. A preload is
pending at the commit if its ``preload_i.valid`` was sampled in any clock from c to c + 7, or if
the sample abandoned its run (see Preload). When several are pending, the last one counts.

First, a swap is due when ``cfg_i.bank_sel`` differs from ``bank`` while ``hold_swap_i`` and
``freeze_i`` are both low, and ``bank`` then takes the new value. The state is then updated by
the first of these rules that applies.

1. With a preload pending, the unit rewrites the state with the preload's duty and error, using
   the new bank if a swap was just made, and clears the hold.
2. With a swap due, the unit rewrites the state with ``D = u`` and ``e_r = e`` of this sample,
   so the filter continues from its last output, and sets the hold from the sample.
3. With ``freeze_i`` low, the histories shift (``E3 = E2``, ``E2 = E1``, ``E1 = e``, and
   likewise the output history with the history value ``U`` of this sample, moved by the
   reference step and clamped as in Arithmetic), the hold is set from the sample, and ``H`` is
   recomputed.
4. With ``freeze_i`` high, nothing changes.

A held swap stays due and is applied at the first commit at which ``hold_swap_i`` and
``freeze_i`` are low and the configuration still selects the other bank. After reset ``bank`` is
0, so a configuration that selects bank 1 swaps at the first commit.

Bumpless rewrite
----------------

A rewrite with duty ``D`` and filter error ``e_r`` uses the coefficients of the active bank::

    B  = b0 * e_r + b1 * e_r + b2 * e_r + b3 * e_r
    R  = floor((B + 2^19) / 2^20)
    Ur = sat_18(D - R)
    E1 = E2 = E3 = e_r
    U1 = U2 = U3 = Ur * 2^16

``R`` is rounded to the nearest duty LSB with half rounded up, and the history is rewritten with
a whole duty. ``H`` is then recomputed from the new state with the formula above, in which every
``Ul`` is 0. ``|R|`` can reach ``2^22`` with extreme coefficients, so ``Ur`` is saturated to the
18 bits of the whole part. For a preload, ``e_h`` is a window error in the units of ``x``
(384 per code of mean error), so a handback at the present error passes the window error of the
newest sample and not the error of one sample. The unit passes it through the band, and the
rewrite uses ``e_r = band(e_h)``. A swap rewrites with the filter error ``e_r = e`` of its
sample, which has passed the band already.

Every bank must have an integrator pole at exactly z = 1, that is ``a1 + a2 + a3 = -2^20`` in
coefficient LSBs. Then ``T(a, Ur * 2^16) = a * Ur`` and ``S = B - b0 * e_r + 2^20 * Ur``, and if
neither ``Ur`` nor ``H`` is saturated, the next sample at filter error ``e_r`` gives
``y = Ur + R = D`` exactly, before the clamp.
Both hold at every error when ``|b0 + b1 + b2 + b3|`` is at most ``2^19`` and
``|b1 + b2 + b3|`` at most ``2^20`` (0.5 and 1.0), which the banks of the coefficient script
meet with a wide margin. A bank that violates the integrator condition is still rewritten by the
same formulas, but that output then differs from ``D``. The coefficient script must produce
banks that meet it.

Reference feed-forward
----------------------

u is the duty at the nominal input, so a move of the output voltage by one Vout code needs a
move of u by ``65536 * 4 mV / 48 V``, about 5.46 LSB, at every input voltage. While ``follow_i``
is high, every move of the reference is added to the output history, so it reaches u at once and
the integrator does not have to build it up. This matters for the banks in use, whose zeros nearly
cancel the integrator and leave a slow tail after every reference move, and for a fast soft stop,
in which the error saturates and u falls only at the rate of the integral path. The sequencer
raises ``follow_i`` in regulation and soft stop.

The reference of a sample is taken into u as::

    Uref(vref) = floor(vref * 22370 / 2^4)

22370 is ``round(2^26 / 3000)`` (``VinNominalRecip`` of ``qd_pkg``), the same reciprocal of the
nominal Vin code that gives the preload duty of the sequencer, so ``Uref`` is the duty of the
reference at the nominal input with the 16 fraction bits of the output history. The unit keeps
the value ``Uc`` and the follow flag of the last committed sample. Each sample takes ``vref_i``
and ``follow_i`` of clock c - 1, as the error does, and its step is::

    Dref = Uref(vref) - Uc   if follow_i of this sample and of the last committed sample are both 1
           0                 otherwise

At a commit under rule 3 every output history value is moved by ``Dref`` and clamped (see
Arithmetic), and ``H`` is recomputed from the moved history as usual, so the state stays exactly
the one that the formulas give. At every commit, under any rule, ``Uc`` takes ``Uref(vref)`` and
the flag takes ``follow_i`` of the sample. A step is therefore dropped by a preload, a swap or a
frozen commit, which start the filter afresh or hold it, and the first sample after the flag
rises only takes the reference. Reset clears the flag. Because the steps telescope, a series of
moves from vref A to vref B adds ``Uref(B) - Uref(A)`` to u in total, unless a clamp cuts it.

With the integrator pole, a move of all three history values by ``Dref`` moves the next output by
``Dref / 2^16`` at a constant error, and every output after it by the same amount. For example, a
move from 768100 down to 768000 gives ``Dref = 1073760000 - 1073899812 = -139812``, -2.13 LSB. From
a flat state at 20000 with the error in the dead band, the first sample at the new reference
still gives 20000 and the next one 19998 (case ``follow`` of ``make run-comp_s1``). A sample
whose error still changes adds the usual b products on top.

Freeze
------

While ``freeze_i`` is high at a commit, the state does not advance and no swap is applied. The
samples are still accepted, still shift the error window and still produce a valid, tagged duty
word, computed with the frozen ``H`` from the new error and clamped as usual. A preload is
applied while frozen, because the restart after a fault preloads the compensator before the
gates are released. The outputs after
such a preload follow the preloaded state.

Preload
-------

The preload duty is a value of u, so a preload for an output voltage is the duty of that output
at the nominal input. Three units send preloads, and ``qd_top`` passes the one of ``qd_seq``
first, then that of ``qd_transient``, then that of ``qd_phase_duty`` (the entry to diode
emulation and the return to continuous conduction). The three never send in the same clock, and
every one of them takes the same bumpless rewrite below, so the first u after it equals the
preload duty at its error. The state is replaced by runs of a small sequencer that shares the
multiplier with the sample path. The results of a run are written together at its end.

===========  =====================================================  ======  =======================
Run          Started by                                             Clocks  Result visible from
===========  =====================================================  ======  =======================
Shift        Commit under rule 3                                    14      s + 14 (histories at s)
Rewrite      Commit under rule 1 or 2, or a preload                 20      s + 20
===========  =====================================================  ======  =======================

A run occupies clocks s to s + L - 1. A run started by a commit in clock c + 7 has s = c + 8. It
always completes before the next sample is accepted, because a shift run ends in clock c + 21
and a rewrite run in clock c + 27, and the next sample comes no earlier than c + 32. A shift
run shifts the histories in clock s and writes ``H`` at its end. A rewrite run writes the
histories and ``H`` at its end. A shift run forms nine products, and a rewrite run forms the
four of ``B`` and six for ``H``, because every ``Ul`` is 0 after a rewrite and its three
fraction products would add nothing.

A preload whose ``preload_i.valid`` is sampled in clock t while no sample is in flight (no sample
accepted in clocks t - 7 to t) starts a rewrite run of its own.

* It starts in clock s = t + 1. If a run started by a commit is still running in clock t + 1,
  the preload waits and starts in the clock after that run's last clock.
* A sample accepted in clock s + 20 or later is computed from the preloaded state.
* A new preload sampled in clock t' while the rewrite run of a preload occupies clock t'
  abandons that run and starts its own in clock t' + 1. A waiting preload is replaced in the same
  way.
* A sample accepted while the rewrite run of a preload occupies its clock abandons the run. The
  sample is computed from the state before the preload, and the preload is applied at that
  sample's commit, so the sample after it sees the preloaded state.

A preload sampled while a sample is in flight (clocks c to c + 7) is applied at that sample's
commit, as above. Note that the in-flight sample's own duty word does not reflect the preload.

With the grid spacing of at least 55 clocks, a preload sampled no later than clock c + 27 after
a sample accepted in clock c is always visible to the next sample, because its run ends by clock
c + 47.

``duty_preload_o`` is high with the first duty word whose sample was accepted after a run that
applied a preload. You can hand the gates back to the compensator on that word. For a preload
sampled during the flight of the handback sample, it is the word of the next sample. ``qd_top``
also passes it to ``qd_sample``, whose Vout span rule starts again at that word.

A swap and a preload at the same commit are applied in that order, so the bank changes and the
preload's rewrite uses the new bank. The swap's own rewrite is then not made. A preload started
outside a commit uses ``bank`` as it is and never applies a swap.

Run schedule
------------

Both runs follow one schedule of 20 steps. A rewrite run starts at step 0 and a shift run at
step 6, and both end at step 19. A product issued to the multiplier in step k is added to the
44-bit accumulator in step k + 3, and the high half of the last addition settles one step later.
The names are those of ``comp_step_e`` in ``qd_pkg``.

====  ====================  ==========================================  ==============================
Step  Name                  Rewrite run                                 Shift run
====  ====================  ==========================================  ==============================
0     ``StepRewriteB0``     Clear to 2^19, issue b0 with ``e_r``
1     ``StepRewriteB1``     Issue b1 with ``e_r``
2     ``StepRewriteB2``     Issue b2 with ``e_r``
3     ``StepRewriteB3``     Issue b3 with ``e_r``, add b0
4     ``StepRewriteAddB1``  Add b1
5     ``StepRewriteAddB2``  Add b2
6     ``StepShiftA1``       Add b3                                      Clear to 0, issue a1 with Ul1
7     ``StepShiftA2``                                                   Issue a2 with Ul2
8     ``StepRound``         ``Ur`` from the settled sum                 Issue a3 with Ul3
9     ``StepSumB1``         Clear to 0, issue b1 with ``e_r``           Issue b1 with E1, add a1 Ul1
10    ``StepSumB2``         Issue b2 with ``e_r``                       Issue b2 with E2, add a2 Ul2
11    ``StepSumB3``         Issue b3 with ``e_r``                       Issue b3 with E3, add a3 Ul3
12    ``StepSumA1``         Issue a1 with ``Ur``, add b1                Issue a1 with Uh1, add b1
13    ``StepSumA2``         Issue a2 with ``Ur``, add b2                Issue a2 with Uh2, add b2
14    ``StepSumA3``         Issue a3 with ``Ur``, add b3                Issue a3 with Uh3, add b3
15    ``StepAddA1``         Add a1                                      Add a1
16    ``StepAddA2``         Add a2                                      Add a2
17    ``StepAddA3``         Add a3                                      Add a3
18    ``StepSettle``        High half settles                           High half settles
19    ``StepLast``          Write ``H`` and the histories               Write ``H``
====  ====================  ==========================================  ==============================

Every a product is subtracted, and a fraction product is shifted right by 16 bits before it is
subtracted.

Coefficient reads
-----------------

The coefficients come from ``cfg_i.bank0`` or ``cfg_i.bank1`` as selected by ``bank`` and are read
when their product enters the multiplier. A configuration commit that changes the active bank
therefore takes effect at once and is not bumpless. To change coefficients without a bump, write
the inactive bank and swap. A model that needs the exact clocks can use these.

=====================================  =====================================================
Product                                Clock in which the coefficient and operand are read
=====================================  =====================================================
b0 of a sample                         c
Rewrite, b0 to b3 with ``e_r``         s to s + 3
Precompute in a rewrite run            s + 9 to s + 14 (b1, b2, b3, a1, a2, a3)
Fraction products in a shift run       s to s + 2 (a1, a2, a3 with ``Ul``)
Precompute in a shift run              s + 3 to s + 8 (b1, b2, b3, a1, a2, a3 with ``Uh``)
=====================================  =====================================================

Reset
-----

Reset clears the histories, ``H``, ``bank``, the hold and ``P``, any pending preload, the sample
spacing, the error window, and ``Uc`` with its follow flag. The first sample after reset is therefore accepted, fills the window, and gives
``sat_40(b0 * e)`` rounded and clamped, with ``W`` equal to 12 times its code. The reset of the
feed-forward is given in Input feed-forward. K and G start at exactly 1, so until the first good
Vin sample the duty word equals u.

Implementation notes
--------------------

The 24 x 18 multiplier (``qd_mul_2s``) splits the 18-bit operand into two 9-bit halves in its
first stage and adds the partial products in its second, so no stage holds a carry chain longer
than 33 bits. The fraction part ``Ul`` enters the multiplier zero-extended to 18 bits.

The sum with ``H`` is split at bit 20 over clocks c + 3 and c + 4. The low half forms the low 20
bits of ``acc`` and a carry. In clock c + 4 two 23-bit adders work side by side on the upper 22
bits of the product and the upper 20 bits of ``H``. One adds the carry and forms
``floor(acc / 2^20)``. The other also adds bit 19 of the low half, which is the carry of the
rounding constant, and forms ``y``. In clock c + 5, ``acc > u_max * 2^20`` is decided from
``floor(acc / 2^20)`` and whether the low 20 bits are zero, and ``acc < u_min * 2^20`` from
``floor(acc / 2^20)`` alone. The hold compares ``acc`` with ``P * 2^20`` in the same way, side by
side with these, and ``P`` is clamped to the limits in parallel, so the hold adds one multiplexer
level after the compares and no carry chain. Whether the hold applies (``hold`` and the sign of
``e``) is registered with the low half of the sum (in clock c + 4). The hold that the sample
leaves is formed from u and its limits as registered in clock c + 6, a 17-bit add and compare in
a clock of its own, and written at the commit. The latencies of 7 and 10 clocks are unchanged.
The unsaturated sum is used throughout, which gives the same ``u`` and ``U`` as the saturated
``acc`` because both clamp limits and ``P`` lie inside ``[0, 2^16)``. The history value from the
sample path is therefore never negative and fits in 32 bits.

The error window is 11 code registers and a running sum ``V = C1 + ... + C11``. At an accepted
sample the registers shift, and ``code - C11`` is registered and added to ``V`` in the next
clock. The first sample after reset loads its code into all 11 registers, sets ``V`` to 10 times
its code and registers the code itself as the difference, so ``V`` holds 11 times the code one
clock later. Because ``256 * W`` is a multiple of 8, the window error equals
``floor(3 * vref / 2) - 32 * W``. In every clock, in reset too, the unit registers
``F = vref + floor(vref / 2) - 32 * V`` from the reference of that clock. The accept stage then
forms ``x - 192`` and ``x + 192`` side by side, each as ``F - 32 * code`` (or
``F - 256 * code - 128 * code`` for the first sample after reset, when ``V`` is 0) with the band
as a fourth term. Each of these sums is one compressor level and one 22-bit carry chain. The
band picks the first sum when it is above zero, the second when it is below zero, and 0
otherwise, and the saturation follows. The preload error passes the same band in the run
sequencer, with a 19-bit adder on each side, as it is loaded for a run. ``V`` and ``F`` are settled from clock a + 3 after a sample accepted in
clock a, long before the next sample can be accepted.

The reference feed-forward (``qd_comp_follow``) multiplies the reference of each sample by the
constant in its own two-stage ``qd_mul_2s`` and registers ``Dref`` in clock c + 4. The three moved
history values are added in every clock and registered, so at the commit in clock c + 7 they are
only compared with the limits and selected, as the clamp alone was before. The values that they
are formed from hold from clock c + 6 until the commit, because no run writes the histories
between a sample's accept and its commit.

The run sequencer accumulates its terms in 44 bits with the carry registered between two 22-bit
halves, one term per clock, and saturates once at the end. A fraction product is shifted right
by 16 bits before it is added. The six whole products lie within ``+-2^40`` and the three
fraction terms within ``+-2^23``, so the exact sum always fits in 44 bits. The rewrite forms
``D - R`` in 24 bits and saturates it to 18.

The feed-forward uses four more two-stage multipliers. The output multiplier takes u
zero-extended to 17 bits and K to 19 bits. G is formed from ``Vu`` and the constant 1431656, and
each limit of u from a duty limit and G, each in one ``qd_mul_2s``. The Vin pipelines run in every
clock and are not on the path of a sample. The table lookup, the interpolation step and the final
subtraction of K take one clock each. In the output stage the rounding add and the clamp sit in
clocks of their own, so no stage holds more than one carry chain of about 20 bits after the
multiplier.

Assertions
----------

The unit checks these properties in simulation.

==========================  ===================================================================
Assertion                   Property
==========================  ===================================================================
``CompControlLatency_A``    ``duty_o.valid`` follows each accepted sample by exactly 7 clocks
``CompLatency_A``           ``scaled_duty_o.valid`` follows each accepted sample by exactly 10
                            clocks
``CompScaledSource_A``      Every ``scaled_duty_o.valid`` has a ``duty_o.valid`` 3 clocks earlier
                            with the same tag
``CompScaledClamp_A``       The duty word lies within ``[duty_min, duty_max]`` when
                            ``duty_min <= duty_max``
``CompLimitedAtMax_A``      ``input_limited_o`` is 1 only while u equals the ``u_max`` that
                            clamped it
``CompVinHeld_A``           The Vin taps do not change in a clock after ``vin_hold_i`` was 1
``CompVinTrend_A``          The trend is 0 or has the sign of both tap steps
``CompVinRange_A``          ``Vu`` lies within ``[max(vin_low, 1016), 3750]``, or is 3750 when
                            that range is empty
``CompRatioNominal_A``      K and G are 65536 three clocks after ``Vu`` was 3000
``CompValidSource_A``       Every ``duty_o.valid`` has an accepted sample 7 clocks earlier
``CompSpacing_A``           No input sample is dropped
``CompClamp_A``             u lies within ``[u_min, u_max]`` when ``u_min <= u_max``
``CompHistoryClamp_A``      The history value lies within ``[u_min, u_max] * 2^16`` when
                            ``u_min <= u_max``
``CompHistoryNearDuty_A``   The whole part of the history value is ``u`` or ``u - 1`` when
                            ``u_min <= u_max``
``CompHoldHigh_A``          With ``hold`` high and ``e > 0``, u is not below ``P`` clamped to the
                            limits, when ``u_min <= u_max``
``CompHoldLow_A``           With ``hold`` low and ``e < 0``, u is not above ``P`` clamped to the
                            limits, when ``u_min <= u_max``
``CompHistoryAllClamp_A``   After a shift, all three output history values lie within the
                            limits of the sample when ``u_min <= u_max``
``CompFollowQuiet_A``       The reference step is 0 for a sample with ``follow_i`` low
``CompMulShare_A``          The sample path and the run sequencer never load the multiplier in
                            the same clock
``CompRunQuiet_A``          No run is active while a sample is in flight
``CompSumStable_A``         ``H`` is never written while a sample reads it
``CompKnown_A``             ``duty_o`` is never unknown
``CompWindowSum_A``         ``V`` equals the sum of the stored codes when no update is pending
``CompWindowSettled_A``     No sample is accepted while ``V`` or ``F`` is settling
``CompWindowEmpty_A``       ``V`` is 0 while the window is empty
==========================  ===================================================================

Bank design
-----------

``dv/scripts/comp_design.py`` designs both banks in u. A source voltage then changes only the
delay from a sample to the trailing edge that it moves (the duty is Vout / Vin), so the script
checks the margins at 36 V, 48 V and 60 V with the loop gain of 48 V. It keeps the designs with
at least 55 degrees and 10 dB at the design point and 30 degrees and 6 dB at every other phase
count, and it takes the one whose slowest closed-loop pole is fastest. Only poles that carry more
than 1% of a reference step into Vout count, because the differential modes of the array (about
0.7 ms) hardly reach Vout under a common duty. The regulate bank is judged at two to six phases
and needs only 15 degrees at one phase, because a zero fast enough to settle a reference step lies
above the one-phase crossover.

The figures below are at 48 V in u, with the worst margin from 36 V to 60 V in brackets. The
settling time is that of a 30-code reference step on the sampled linear loop, to within one code.

=====  ===========================================  ===========================================
Phase  Bank 0 in use (zeros 3 and 4 kHz):           Bank 0 of the script (zeros 5 and 5 kHz):
count  margins, slowest pole, settling              margins, slowest pole, settling
=====  ===========================================  ===========================================
1      33.0 (32.8) deg, 35.2 dB, 184 us, 561 us     15.8 (15.5) deg, 35.2 dB, 321 us, 593 us
2      53.4 (52.7) deg, 27.4 dB, 170 us, 481 us     40.0 (39.3) deg, 27.4 dB, 97 us, 237 us
3      63.0 (61.9) deg, 21.9 dB, 170 us, 480 us     53.2 (52.1) deg, 21.9 dB, 95 us, 257 us
4      66.5 (64.9) deg, 18.2 dB, 169 us, 480 us     59.1 (57.5) deg, 18.1 dB, 95 us, 256 us
5      67.1 (64.8) deg, 14.7 dB, 169 us, 480 us     61.6 (59.3) deg, 14.7 dB, 94 us, 256 us
6      65.4 (62.5) deg, 12.2 dB, 169 us, 479 us     61.2 (58.2) deg, 12.1 dB, 94 us, 256 us
=====  ===========================================  ===========================================

=====  ===========================================  ===========================================
Phase  Bank 1 in use (zeros 1.5 and 4 kHz)          Bank 1 of the script (zeros 1.5 and 3 kHz)
=====  ===========================================  ===========================================
1      44.3 (44.1) deg, 32.4 dB, 232 us, 600 us     43.3 (43.1) deg, 30.1 dB, 148 us, 416 us
2      59.9 (59.2) deg, 24.5 dB, 231 us, 600 us     57.9 (57.2) deg, 22.3 dB, 145 us, 437 us
3      65.0 (63.8) deg, 19.0 dB, 230 us, 600 us     58.5 (57.2) deg, 16.8 dB, 144 us, 436 us
4      64.8 (63.0) deg, 15.3 dB, 230 us, 600 us     53.9 (52.0) deg, 13.0 dB, 143 us, 436 us
5      61.3 (58.6) deg, 11.8 dB, 230 us, 600 us     45.4 (42.8) deg, 9.6 dB, 143 us, 436 us
6      55.8 (52.3) deg, 9.3 dB, 230 us, 600 us      36.4 (33.1) deg, 7.0 dB, 143 us, 435 us
=====  ===========================================  ===========================================

Bank 1 in use does not reach one code within the 600 us that the script simulates. The 10 A to
50 A step of the targets on the sampled loop gives 176 mV and 11.2 us at 48 V with bank 0 of the
script (183 mV and 11.2 us at 36 V, 172 mV and 11.5 us at 60 V), against 178 mV and 12.9 us with
bank 0 in use.

The generated files that the testbench reads (``dv/scripts/gen/comp_coeffs.*``) still hold the
banks in use, which an earlier revision of the script designed for the largest integral gain
with the sweep in duty terms. In u, ``--objective integral`` now gives zeros at 2 and 6 kHz for
bank 0. Regenerate the files with the script's default once the closed-loop cases have run with
its banks.
