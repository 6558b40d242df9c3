Converter plant
===============

The plant is a C model of the power stage that the testbench closes the loop around. It holds six
inversely coupled windings with unequal coupling, their switches and body diodes, the output
capacitor, a programmable load, the input source and the inverter that disturbs the converters. It
advances once per 480 MHz clock and places every gate edge at its fine step (130.2 ps), so you can
drive it from ``hs_o``, ``ls_o`` and the fine codes as the edge cells deliver them.

The parameters in this document were fixed before any closed-loop target was measured. They are
not changed to make a target pass.

Power stage
-----------

======================================  ============================
Quantity                                Value
======================================  ============================
Input voltage, nominal                  48 V
Output voltage                          12 V
Output current, full load               60 A
Phases                                  6, each at 400 kHz
Clock                                   480 MHz, 1,200 counts a period
Fine step                               1/16 clock (130.2 ps)
======================================  ============================

Inductance matrix
~~~~~~~~~~~~~~~~~

The windings sit on a ladder core. Neighbours couple most strongly and the end windings least, so
the coupling is unequal and the offsets that cancel the output ripple depend on which phases are
active. The mutual terms are negative (inverse coupling). Values are in nH.

=======  ======  ======  ======  ======  ======  ======
Phase    0       1       2       3       4       5
=======  ======  ======  ======  ======  ======  ======
0        2000    -405    -218    -121    -70     -50
1        -405    2050    -441    -184    -141    -81
2        -218    -441    1960    -379    -236    -99
3        -121    -184    -379    2030    -421    -202
4        -70     -141    -236    -421    1980    -360
5        -50     -81     -99     -202    -360    2020
=======  ======  ======  ======  ======  ======  ======

The quantities below follow from the matrix. The total inductance is the inverse of the sum of all
entries of the inverse of the active block, and it sets how fast the sum of the phase currents can
move when every active phase gets the same duty.

===================================================  ==========================================
Quantity                                             Value
===================================================  ==========================================
Eigenvalues                                          0.830, 1.721, 2.142, 2.336, 2.461, 2.550 uH
Transient inductance per phase (row sum)             1.136, 0.798, 0.587, 0.723, 0.752, 1.228 uH
Total inductance, six phases                         140.9 nH
Total inductance, phases 0 to 3                      280.8 nH
Phase ripple at 25% duty, 60 degree offsets          10.8, 11.6, 12.3, 11.8, 11.7, 10.6 A
Total current ripple at 25% duty, 60 degree offsets  14.35 A
Total current ripple at 25% duty, best offsets       5.93 A
===================================================  ==========================================

Resistances and diodes
~~~~~~~~~~~~~~~~~~~~~~

==========================  ====================================================
Quantity                    Value
==========================  ====================================================
Winding resistance at 25 C  1.00, 1.06, 0.95, 1.03, 0.98, 1.10 mOhm (phases 0 to 5)
Winding temperature coeff.  0.393 % per K
High-side switch            4.0 mOhm
Low-side switch             1.8 mOhm
Body diode                  0.7 V, both switches
==========================  ====================================================

You can add a series resistance to any phase path with ``plant_set_series_resistance``, as a
narrow trace, a poor solder joint or a sense resistor out of tolerance would on a board. It is 0
after ``plant_init``, it does not heat with the winding, and it programs a current imbalance that
balancing must remove. At 45 A and 25% duty in open loop, 0.75 mOhm on phase 2 and 1.5 mOhm on
phase 5 lower those phases by 0.87 A and 1.72 A and raise each other phase by about 0.65 A.

Saturating winding
~~~~~~~~~~~~~~~~~~

With the saturation option, the self inductance of one chosen phase falls above a current knee.
Its inductance factor k is 1 up to 12 A, falls linearly to 0.30 at 16 A and stays there above
16 A (the current magnitude counts in both directions). The plant scales the row and the column of
that winding by the square root of k, so the matrix stays positive definite and its inverse is the
stored inverse scaled the same way.

Output filter, source and temperature
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===============================  =========================================================
Quantity                         Value
===============================  =========================================================
Output capacitance               800 uF
Output capacitor ESR             1.5 mOhm (zero at 133 kHz)
Output LC resonance, six phases  15.0 kHz
Input source                     ideal by default, 20 mOhm and 50 uF with the source option
Ambient temperature              25 C, programmable with a slew
Thermal resistance               6 K/W from conduction losses
Thermal time constant            50 ms
===============================  =========================================================

Choice of the output capacitance
--------------------------------

The load step target is a 40 A step at 100 A/us with a deviation of at most 360 mV, back within
1% (120 mV) in 30 us. With a voltage loop crossover fc, the deviation is roughly the step over
2 pi fc C. At fc = 40 kHz the deviation target alone needs C of at least
40 A / (2 pi x 40 kHz x 0.36 V) = 442 uF. With 800 uF the capacitive part is 199 mV, and the ESR
adds at most 40 A x 1.5 mOhm = 60 mV, which leaves margin for the loop's peaking.

The array itself is not the limit. With all six phases on, the sum of the currents rises at
(48 V - 12 V) / 140.9 nH = 255 A/us, faster than the load. If the transient response forces every
phase on 0.5 us after the step begins, the capacitor supplies 8 uC during the ramp, 4 uC until the
phases turn on and 3 uC while they catch up, so 15 uC or 19 mV, plus the ESR drop. A crossover of
40 kHz corresponds to a time constant near 4 us, so settling within 30 us is reachable too.

The floating-point loop of bank 0 (see Compensator banks), with the window error, gives these
figures for the step from 10 A to 50 A at 100 A/us.

============================================================  ===========  =============
Run                                                           Deviation    Within 1%
============================================================  ===========  =============
Sampled linear loop, no ripple (``comp_response.py``)         178 mV       12.9 us
Switched array model, clock steps (``comp_response.py``)      191 mV       13.4 us
C plant, fine edges and dead times (``plant_loopcheck``)      192 mV       13.8 us
============================================================  ===========  =============

How the plant is solved
-----------------------

The state is the six phase currents, the capacitor voltage and, with the source option, the input
node voltage. Over an interval in which the switch states do not change, the conducting windings A
follow

    di_A/dt = (L_AA)^-1 (v_sw - v_out - R i)_A,  v_out = v_C + ESR (sum(i) - I_load)

where R is the winding resistance (with its temperature coefficient), the added series resistance
of the phase and the resistance of the switch that conducts. The plant keeps the inverse of every principal block of L, one for each of
the 64 conducting sets. The switch node of each phase follows its gates.

====================================  ===================================================
Gates                                 Switch node
====================================  ===================================================
High side on                          Vin - i R_hs
Low side on                           -i R_ls, current in either direction
Both off, current positive            -0.7 V (low-side body diode)
Both off, current negative            Vin + 0.7 V (high-side body diode)
Both off, no current                  open, the winding carries no current
====================================  ===================================================

An open winding stays open as long as the voltage induced in it by the other windings lies between
the two diode clamps. When it would pass a clamp, that body diode conducts and the winding joins the
conducting set. This matters on a coupled array, because a shed phase can pick up current from its
neighbours at high duty. A scaled winding (shorted turns or saturation) couples to the others by
the root of its inductance factor in both directions, so the voltage induced in it while it is
open is scaled by that root too.

Each call of ``plant_step`` covers one clock. The plant splits the clock at the fine edges of that
clock (turn-offs first where two edges share a fine step) and takes one Heun step per interval.
When a diode current reaches zero inside an interval, the interval is split again at the crossing
and the winding opens, so current never reverses through a diode. Diode emulation and shed phases
rely on this. The plant also records, per phase and at fine resolution, the shortest dead time of
each kind, the shortest high-side pulse and any interval with both switches on, so that a test can
check the gate invariants independently of the design.

Stimulus
--------

==========================  ==================================================================
Call                        Effect
==========================  ==================================================================
``plant_set_load``          Load current ramps to the given amperes at the given A/us. A slew
                            of zero steps at once, and a negative load drives current into the
                            output
``plant_set_vin``           Source voltage steps to the given volts and any dip ends
``plant_vin_dip``           Trapezoidal dip of the given depth, with fall, hold and rise times
                            in us, starting now
``plant_set_vout``          Sets the capacitor so that Vout reads the given volts (prebias)
``plant_set_ambient``       Ambient temperature ramps to the given value at the given C/ms.
                            The sensed temperature is ambient plus the self-heating rise
==========================  ==================================================================

Inverter noise
--------------

Inverter edges arrive as a Poisson process of events at a programmable rate. Each event is a burst:
after its first edge, another follows at the burst spacing with the burst probability, up to 16
edges. ``plant_strobe()`` is high for 4 clocks from every edge, so you can drive ``inv_strobe_i``
from it directly. ``plant_strobe_burst`` adds a burst at a chosen delay for directed tests.

A conversion is near an edge when the edge lies between ``before`` ahead of its sampling instant
and ``after`` behind it. ``plant_spike_due(channel)`` draws, for a conversion sampled at the present
clock, whether it is replaced by a full-scale code (4095 on the Vout and auxiliary channels, 1023 on
a current channel). A near conversion spikes with the spike fraction, or with the run fraction when
the previous conversion of the same channel spiked. Conversions that are not near never spike, so
every spike comes with a strobe that the blanking can see, provided ``after`` does not exceed the
late strobe window that you program in the block.

With single edges (burst probability 0), the spiked fraction of a channel sampled less often than
once per window is the spike fraction times 1 - exp(-rate x (before + after)). The self-test
measures 0.0936 against 0.0952 for 1 MHz and 50 ns on each side.

==================================================  =====================================
Setting for 10% of Vout samples spiked              Value
==================================================  =====================================
Edge rate                                           1.054 MHz
Burst probability                                   0
``before``, ``after``                               50 ns, 50 ns
Spike fraction, run fraction                        1.0, 1.0
==================================================  =====================================

For correlated runs, set the burst spacing to the Vout sample spacing (208.3 ns) and the burst
probability p, and runs of spiked Vout samples then have a mean length near 1 / (1 - p).

.. _plant-adc-codes:

ADC codes
---------

The testbench converts the plant's analog values into ADC words with these scales. Every code is
rounded to the nearest integer and clamped to its range.

=============  ======  ========================  ==============  =================================
Channel        Bits    Code                      LSB             Range
=============  ======  ========================  ==============  =================================
Vout           12      round(V / 4 mV)           4 mV            0 to 16.380 V
Phase current  10      512 + round(I / 62.5 mA)  62.5 mA         -32.000 to +31.9375 A, 512 is 0 A
Vin            12      round(V / 16 mV)          16 mV           0 to 65.520 V
Temperature    12      round((T + 64 C) x 16)    1/16 C          -64.0 to +191.9375 C
=============  ======  ========================  ==============  =================================

At nominal conditions the codes are 3000 for 12 V, 672 for 10 A, 3000 for 48 V and 1424 for 25 C.
The sum of six current codes needs 13 bits.

Plant interface
---------------

Every function takes and returns ``int``, ``long long`` or ``double``, so you can import it into
SystemVerilog with DPI-C unchanged (``int``, ``longint`` and ``real``).

==========================================  ===================================================
Function                                    Use
==========================================  ===================================================
``plant_init(seed, options)``               Reset the plant. Options: ``0x01`` saturation, bits
                                            3 to 1 the saturating phase, ``0x10`` source
                                            resistance
``plant_step(hs, ls, hs_fine, ls_fine)``    Advance one clock. The masks hold the gate levels
                                            after this clock edge, and the fine codes are packed
                                            four bits per phase (phase k in bits 4k+3 to 4k)
``plant_vout()``, ``plant_iph(k)``          Values at the present clock edge
``plant_itotal()``, ``plant_iload()``       Values at the present clock edge
``plant_vin()``, ``plant_temp()``           Values at the present clock edge
``plant_time()``, ``plant_clock()``         Time in seconds and in clocks
``plant_strobe()``                          Inverter strobe pin level
``plant_set_strobes``                       Edge rate (Hz), burst probability, burst spacing (ns)
``plant_set_spikes``                        Spike fraction, run fraction, ``before`` and
                                            ``after`` (ns)
``plant_strobe_burst``                      Delay (ns), edge count, spacing (ns)
``plant_spike_due(channel)``                Spike draw for a conversion sampled now (channel 0
                                            Vout, 1 to 6 currents, 7 auxiliary)
``plant_spike_code(channel)``               Full-scale code of the channel
``plant_spike_count(channel)``              Spikes drawn on the channel
``plant_sample_count(channel)``             Conversions drawn on the channel
``plant_adc_vout_code`` and the others      Codes of the table above
``plant_min_dead(k, edge)``                 Shortest dead time seen, in fine steps, or -1. Edge
                                            0 ends before the high side rises, edge 1 before
                                            the low side rises
``plant_min_on(k)``                         Shortest high-side pulse seen, in fine steps, or -1
``plant_shoot_through()``                   Intervals with both switches of a phase on
``plant_set_series_resistance(k, ohms)``    Added series resistance of phase k, replacing its
                                            earlier value. Phase -1 clears every phase
``plant_series_resistance(k)``              Added series resistance of phase k (Ohm)
``plant_energy_in()``                       Energy taken from the source (J)
``plant_energy_out()``                      Energy delivered to the load (J)
==========================================  ===================================================

Compensator banks
-----------------

The compensator filters a window error. With S the sum of the newest 12 clean Vout codes (the new
one and the 11 before it) and vref the 20-bit reference (Vout codes with 8 fraction bits), the
error and the filter are

    e[n] = sat_18((12 vref - 256 S) >>> 3)

    u[n] = b0 e[n] + b1 e[n-1] + b2 e[n-2] + b3 e[n-3] - a1 u[n-1] - a2 u[n-2] - a3 u[n-3]

so e is 1.5 times the reference minus the mean code of one master period, in 1/256 code. The first
sample after reset fills the 11 older window entries with its own code. u is the duty in 1/65536
of the period. Coefficients are 24-bit signed Q4.20, with b in duty LSB per error LSB. Every bank
has its integrator pole exactly at z = 1, that is a1 + a2 + a3 = -2^20 in coefficient LSBs, and
``comp_design.py`` forces it by computing a3 from the rounded a1 and a2.

The window has a zero at every multiple of 400 kHz. The grid samples the Vout ripple at the same
12 points of every master period, and on this unequally coupled array the ripple has a strong
400 kHz part, which would otherwise give each phase the duty of its own point of the ripple. The
window adds 5.5 samples of delay, 16.5 degrees at 40 kHz.

The design model is the averaged array with every active phase at the same duty, sampled at
4.8 MHz. A duty change on a trailing edge adds its volt-seconds at the edge, so each duty sample
enters the model as an impulse of one grid interval of duty, delayed from its Vout sample to the
turn-off of the phase that takes it. Each phase takes the newest result due at its update point.

================================================  ===================
Loop timing of the model                          Clocks
================================================  ===================
ADC latency                                       40
Sample valid to next-duty register                15
First grid point after the master period start    50
Update point ahead of the period start            48
Grid sample to the period start that takes it     150 on average
Period start to the turn-off                      1200 Vout / Vin
Modulation                                        trailing edge
================================================  ===================

With six phases, every update lead from 32 to 95 clocks takes the same sample. Over the load step
the sampled model stays within 3 mV of the switched array (``SwitchedLoop``, averaged over a
period) at one, four and six phases and at 36 V, 48 V and 60 V.

The prototype is an integrator with two zeros and two poles, mapped with the bilinear transform,
which adds the third zero at z = -1. A grid search judges every candidate by its quantized
coefficients. It keeps the designs with at least 55 degrees of phase margin and 10 dB of gain
margin at the design point and at least 30 degrees and 6 dB at every phase count at 36 V, 48 V and
60 V. For bank 0 the step from 10 A to 50 A on the sampled model must also stay within 300 mV and
settle within 1% in 20 us. Among those designs it takes the one with the largest integral gain.

========================  ==================================  ==================================
Bank                      0, regulate                         1, light load
========================  ==================================  ==================================
Design point              six phases, 48 V                    phases 0 and 3, 48 V
Zeros                     3 kHz, 4 kHz, Nyquist               1.5 kHz, 4 kHz, Nyquist
Poles                     0, 600 kHz, 1.6 MHz                 0, 250 kHz, 600 kHz
Crossover                 39.9 kHz                            9.9 kHz
Phase margin              65.4 degrees                        57.5 degrees
Gain margin               12.2 dB                             25.9 dB
b0, b1, b2, b3            490237, -485755, -490227, 485765    166120, -164927, -166118, 164929
a1, a2, a3                -1481644, 422526, 10542             -2259501, 1539576, -328651
Integral gain, sum(b)     20                                  4
Duty step per code        21.3 LSB                            11.1 LSB
========================  ==================================  ==================================

The duty step per code is the largest duty change after S steps by one code, which is an
error step of 32.

The margins with the quantized coefficients at each phase count (phases 0 up to k-1) at 48 V are
listed below.

======  ===============================  ===============================
Phases  Bank 0: crossover, PM, GM        Bank 1: crossover, PM, GM
======  ===============================  ===============================
1       5.9 kHz, 33.0 deg, 35.2 dB       6.1 kHz, 44.3 deg, 32.4 dB
2       10.3 kHz, 53.4 deg, 27.4 dB      11.1 kHz, 59.9 deg, 24.5 dB
3       16.0 kHz, 63.0 deg, 21.9 dB      17.9 kHz, 65.0 deg, 19.0 dB
4       22.3 kHz, 66.5 deg, 18.2 dB      25.4 kHz, 64.8 deg, 15.3 dB
5       30.9 kHz, 67.1 deg, 14.7 dB      35.9 kHz, 61.3 deg, 11.8 dB
6       39.9 kHz, 65.4 deg, 12.2 dB      46.7 kHz, 55.8 deg, 9.3 dB
======  ===============================  ===============================

The crossover rises with Vin. From 36 V to 60 V the lowest margins of bank 0 are 30.9 degrees (one
phase at 36 V) and 11.5 dB (six phases at 60 V), and those of bank 1 are 42.4 degrees (one phase
at 36 V) and 8.4 dB (six phases at 60 V). Every case is stable. ``comp_coeffs.json`` holds the
whole sweep.

The integral gain of a bank is the sum of its b coefficients. A mean error of one Vout code is an
error of 384, which moves the output of bank 0 by 20 x 384 / 2^20 = 0.0073 duty LSB per sample,
so the output history must keep fraction bits for the integrator to act on small errors. From an
empty history at 45 A, with the plant prebiased at 12 V, bank 0 brings Vout within 1 mV of 12 V
after 2.0 ms.

Steady-state duty
-----------------

``comp_response.py`` gives the duty that the loop settles to at an operating point, from the exact
periodic steady state of the switched array (winding and switch resistances, dead times with their
diode drops, the output capacitor, and even offsets for the active mask). The loop regulates the
mean of the 12 grid samples of a master period, not the mean of Vout, so the model solves for the
mean grid sample equal to the reference. Dead times are given in clocks, and the duty is the
high-side on-time as a fraction of the period, with the dead times taken from the low-side on-time.

In a dead time a winding conducts through the body diode that its current selects. When that
current reaches zero the winding opens, and it conducts again only when the voltage induced by the
other windings passes a diode clamp, as in the C plant. The model finds these instants inside each
interval and solves for the periodic state by Newton steps on the map of one period. At 30 A with
6 and 4 clocks of dead time the valley currents are negative, so the high-side diode carries them
in the dead time before each turn-on. The duty is then 16077.96, 348 LSB below the 45 A value, and
phase 5 opens for 0.04 clocks a period.

``plant_loopcheck --open`` drives the C plant open loop at the model duty, with the on-time
dithered over the periods so that its mean equals that duty, and checks that the mean grid sample
lies within 0.5 mV of the reference.

========================  ==========  =================  ==================
Load, dead times          Duty        Mean grid sample   Phase currents
========================  ==========  =================  ==================
10 A, 1 and 1 clocks      16337.06    12.00000 V         1.48 A to 1.86 A
30 A, 6 and 4 clocks      16077.96    11.99999 V         4.41 A to 5.27 A
45 A, 6 and 4 clocks      16426.35    11.99998 V         7.18 A to 7.73 A
========================  ==========  =================  ==================

With balancing, the per-phase duties also make the mean of each phase's valley and peak samples
equal (samples 8 clocks ahead of the high-side edges). On this array that midpoint is not the
phase's mean current, because each phase current changes slope at the other phases' edges. At
60 A the balanced mean currents still range from 9.34 A to 10.75 A.

One fine step of on-time is 3.41 duty LSB and moves Vout by 2.5 mV at 48 V, while the window sum
resolves 1/12 code (0.33 mV). Without a dead band no fine step in general puts the window sum
exactly on the reference, and the loop moved the on-time between the two fine steps on either side
of the model duty, with phase duties spread by 42 to 50 LSB at 10 A to 50 A. The compensator
therefore ignores window errors within half a code of the reference (see the compensator
document, Dead band), and the loop rests where the window mean lies inside that band.

``plant_loopcheck --steady`` closes the loop on the C plant with the floating-point bank 0 and the
same band, 12 grid samples per master period and each phase loading the newest result at its
update point. After the settling time it records the duty of every phase at each of its period
starts over 200 us. At 45 A with 6 and 4 clocks of dead time every one of the 480 phase duties is
16431, the mean on-time is 16428.37 duty LSB against the model's 16426.35, and the mean grid sample
is 12.00147 V. The duty lies 4.65 LSB from the model, because the band lets the loop rest up to
2.7 duty LSB from the model's operating point and the truncation of the on-time adds up to
3.4 LSB. The other operating points were not run again with the band. The 2 LSB target itself is
measured against the floating-point compensator fed with the samples of the RTL loop (see the
verification document).

Decoupling matrix banks
-----------------------

A duty trim dd_j on phase j adds Vin dd_j T of volt-seconds to winding j in one period. With the
inactive windings open, the active currents then move by

    di_A = (L_AA)^-1 Vin T dd_A

A trim on one phase therefore moves every active phase current. To remove a current error vector e
(each active phase current minus the active mean) in one period without disturbing the others,
the trims must be

    dd_A = -L_AA e_A / (Vin T)

which moves the currents by exactly -e_A. The sum of e is zero, so the total current, which the
voltage loop owns, does not move. The bank for an active mask is therefore L_AA divided by
2500 nH, in Q1.15, with the rows and columns of inactive phases zero. A positive product of a row
and the error vector means that phase runs hot, so its trim must decrease by the gain times the
product. The programmable gain carries the rest of the scale: full correction in one period
corresponds to 2500 nH x 65536 x 62.5 mA / (48 V x 2.5 us) = 85.3 duty LSB per current LSB.

The store holds 64 banks of 18 words, one bank per active mask (bank index equals the mask). Word
18 m + 3 r + j of bank m holds row r, with column 2j in bits 15 to 0 and column 2j+1 in bits 31 to
16. ``matrix_banks.hex`` has one 32-bit word per line in hexadecimal after a comment line, in the
form that ``$readmemh`` reads. The full bank (mask 0x3F) in codes is:

=====  ======  ======  ======  ======  ======  ======
Row    0       1       2       3       4       5
=====  ======  ======  ======  ======  ======  ======
0      26214   -5308   -2857   -1586   -918    -655
1      -5308   26870   -5780   -2412   -1848   -1062
2      -2857   -5780   25690   -4968   -3093   -1298
3      -1586   -2412   -4968   26608   -5518   -2648
4      -918    -1848   -3093   -5518   25952   -4719
5      -655    -1062   -1298   -2648   -4719   26477
=====  ======  ======  ======  ======  ======  ======

The rounding leaves L^-1 times the bank within 2.7e-5 of the identity in every bank.

Phase offsets and the ripple estimate
-------------------------------------

The total inductor current is piecewise linear, with slope sum(w_k (v_k - Vout)) where w_k is the
column sum of the inverse of the active block, so its extremes lie at the high-side edges. The
offset sweep fixes the lowest active phase at zero, evaluates every offset set on a full grid (10
clocks for four phases) and then refines around the 12 best points on grids of a quarter of the
previous step, down to one fine step. ``offset_sweep.min_ripple(mask, duty)`` returns the minimum
and its offsets.

The estimate of the offset optimizer samples the total current at the edge instants. Edges closer
than 16 clocks form one cluster. The check compares three ways of sampling a cluster.

============  ====================================================================================
Mode          Samples
============  ====================================================================================
before        once, 8 clocks before the first edge of every cluster
after         as before, and once 24 clocks after the last edge of every merged cluster
extrapolate   before and after every cluster, with each straight run between two clusters extended
              from its two samples to its end edges
============  ====================================================================================

For each mode the check minimizes the estimate over the offsets with the same search and reports
the true ripple at the worst offset set among those that tie at the estimate's minimum, over the
brute-force minimum. The figures below are from ``make ripple-check`` for phases 0 to 3 at 25%
duty and 48 V.

============  =================  ====================  =====================  =========
Mode          Estimate minimum   True ripple there     Ratio to 2.430 A       10% target
============  =================  ====================  =====================  =========
before        0.780 A            3.719 A               1.531                  missed
after         1.650 A            2.868 to 2.969 A      1.222                  missed
extrapolate   2.430 A            2.430 A               1.000                  met
============  =================  ====================  =====================  =========

The brute-force minimum is 2.430 A at offsets 0, 300, 620 and 920 clocks, against 3.808 A with even
offsets. With the single sample before each merged cluster, the estimate stops following the true
ripple once the turn-off of one phase and the turn-on of the next merge. At even offsets it reads
3.707 A from 25% to 26% duty while the true ripple rises from 3.808 A to 4.834 A.

=======  ==========  ========  ========  ============
Duty     True        before    after     extrapolate
=======  ==========  ========  ========  ============
24.00%   4.681 A     3.554 A   4.392 A   4.681 A
24.50%   4.256 A     3.631 A   4.023 A   4.256 A
25.00%   3.808 A     3.707 A   3.707 A   3.808 A
25.25%   4.073 A     3.707 A   3.813 A   4.073 A
25.50%   4.332 A     3.707 A   4.043 A   4.332 A
26.00%   4.834 A     3.707 A   4.489 A   4.834 A
26.50%   5.315 A     4.566 A   4.566 A   5.315 A
=======  ==========  ========  ========  ============

The second sample after each merged cluster removes most of the hidden excursion, but the 8-clock
lead and the 24-clock blanking still bias every sample by the current slope times that distance.
The ratio of the after mode falls as the two distances shrink, and the extrapolated mode does not
depend on them.

=====================  ========  ========  ============
Lead, blanking         before    after     extrapolate
=====================  ========  ========  ============
0, 0 clocks            1.531     1.000     1.000
2, 8 clocks            1.531     1.017     1.000
4, 16 clocks           1.531     1.110     1.000
8, 24 clocks           1.531     1.222     1.000
12, 32 clocks          1.531     1.382     1.000
=====================  ========  ========  ============

Within one current LSB (62.5 mA) of the extrapolated estimate's minimum, the true ripple stays
within 2.5% of the brute-force minimum. The figures ignore ADC quantization and noise.

The other four-phase masks behave alike (``ripple_check.py --all-masks``, about 17 minutes). The
table gives the brute-force minimum and the worst ratio of each mode.

=====  ========  ======  ======  ===========
Mask   Minimum   before  after   extrapolate
=====  ========  ======  ======  ===========
0x0F   2.430 A   1.531   1.222   1.000
0x17   2.841 A   1.224   1.180   1.000
0x1B   0.588 A   1.663   1.029   1.000
0x1D   3.011 A   1.261   1.179   1.000
0x1E   2.245 A   1.600   1.282   1.000
0x27   3.620 A   1.131   1.131   1.000
0x2B   1.611 A   1.357   1.289   1.000
0x2D   2.006 A   1.494   1.196   1.000
0x2E   2.994 A   1.345   1.152   1.000
0x33   0.610 A   1.647   1.009   1.000
0x35   1.705 A   1.476   1.235   1.000
0x36   1.477 A   1.736   1.357   1.000
0x39   3.021 A   1.235   1.157   1.000
0x3A   2.777 A   1.372   1.171   1.000
0x3C   2.184 A   1.535   1.243   1.000
=====  ========  ======  ======  ===========

Running the checks
------------------

The plant and its programs build with any C99 compiler and the scripts need Python 3 with NumPy and
SciPy. Put every output under your own build folder.

::

    gcc -O2 -std=c99 -o build/plant/plant_selftest dv/plant/plant_selftest.c dv/plant/qd_plant.c -lm
    build/plant/plant_selftest
    build/plant/plant_selftest --params > build/plant/params.txt
    python3 dv/scripts/plant_model.py --compare build/plant/params.txt
    python3 dv/scripts/comp_design.py
    python3 dv/scripts/matrix_design.py
    gcc -O2 -std=c99 -Idv/plant -Idv/scripts/gen -o build/plant/plant_loopcheck \
        dv/plant/plant_loopcheck.c dv/plant/qd_plant.c -lm
    build/plant/plant_loopcheck $(python3 dv/scripts/comp_response.py --load 10 \
        --dead-rise 1 --dead-fall 1 --no-balance --print-duty)
    build/plant/plant_loopcheck --open 30 6 4 $(python3 dv/scripts/comp_response.py --load 30 \
        --dead-rise 6 --dead-fall 4 --no-balance --print-duty)
    build/plant/plant_loopcheck --steady 45 6 4 $(python3 dv/scripts/comp_response.py --load 45 \
        --dead-rise 6 --dead-fall 4 --no-balance --print-duty)
    python3 dv/scripts/ripple_check.py
    python3 dv/scripts/offset_sweep.py --mask 0x0F --duty 0.25
    python3 dv/scripts/comp_response.py --vin 48 --load 30 --vref 12
    python3 dv/scripts/comp_response.py --step 10 50

The self-test checks the ADC codes, the current change against the fine code of an edge, the body
diode and open windings, diode conduction induced in an open winding, the saturating winding
against the scaled matrix, an open winding with shorted turns beside five switching phases (it
stays open and the other phases match a run with the winding healed), the stimulus profiles, the strobe and spike statistics, the added series resistance, and an open-loop
run of six phases at 25% duty and 60 A with 6 and 10 fine steps of dead time. In that run the mean
Vout matches the DC solution (11.9657 V), the phase ripple is within 0.5% of the analytic coupled
value, and the energy from the source equals the load energy, the losses and the change in stored
energy to within 2e-9 of the input. For the series resistance it runs six phases at 25% duty and
45 A for 3 ms without and then with 0.75 mOhm on phase 2 and 1.5 mOhm on phase 5, and checks the
change of every phase mean current against the DC prediction of each phase path (within 5% of the
largest change, 12 mA seen). The prediction leaves out the body diode in the dead times, so the
check also requires every phase current to stay above zero. It passes 61 checks. ``plant_loopcheck`` runs the floating-point
bank 0 with the window error on the plant with one clock of dead time, checks the load step against
the target and the settled duty against ``comp_response.py``, and passes 4 checks. With
``--open`` it passes its 2 checks at 10 A, 30 A and 45 A. With ``--steady`` (load, dead times in
clocks, model duty and an optional settling time in ms, 3 by default) the spread of the phase
duties and the largest duty from the model fail against their 2 LSB limits, and the shoot-through
check passes. ``plant_model.py --compare`` checks that the Python model uses the same parameters
as the C plant. ``ripple_check.py`` exits with an error while the before mode misses the target
(``--require`` selects another mode).
