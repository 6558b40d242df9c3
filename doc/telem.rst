Telemetry
=========

``qd_telem`` turns the sample streams of ``qd_sample`` and the event pulses of
the control path into the values that software reads in the telemetry
registers: filtered Vout, Vin, temperature, per-phase and total current, the
minimum and maximum of Vout and total current, an energy accumulator and six
saturating event counters. It has no effect on the control loop. Its results
leave on one ``telem_t`` bundle, which ``qd_regs`` shows at ``0x300`` to
``0x354``. The register layout is given in the register map.

Filters
-------

Every filtered value is a first-order low-pass filter with 16 fraction bits.
The shift s is ``cfg_i.filter_shift`` (register ``TLM_CTRL.FILTER_SHIFT``,
reset 4) and is shared by all channels. For an accepted input sample x, the
state S becomes

    S' = S - floor(S / 2^s) + x * 2^(16 - s)

with the floor taken toward minus infinity for signed channels. The first
sample a channel accepts after reset loads S = x * 2^16 instead. Each update
uses the shift as it is in the clock in which its sample is accepted (for the
total current, the clock in which the sample is formed). For a constant input
x the state settles to a value between x * 2^16 and x * 2^16 + 2^s - 1, and
with s = 0 the state is simply the latest sample.

==============  =====================================================  ===========================
Channel         Accepted sample x                                      x format
==============  =====================================================  ===========================
Vout            every ``vout_i.valid``, x = ``vout_i.code``            12-bit unsigned code
Vin             ``aux_i.valid`` with ``chan == AuxVin`` and not        12-bit unsigned code
                ``tainted``, x = ``aux_i.code``
Temperature     as Vin with ``chan == AuxTemp``                        12-bit unsigned code
Phase k         ``iph_i[k].valid`` with neither ``valley_tainted``     11-bit signed, half codes
                nor ``peak_tainted``, x = valley + peak - 2 * 512
Total current   see below                                              14-bit signed, half codes
==============  =====================================================  ===========================

The Vout channel takes the clean stream, including substituted and missing
samples, because that is the value the compensator regulates. A phase sample
is the sum of the valley and peak codes less twice the zero code of the
offset-binary current ADC (512, the ``IphZero`` parameter), so it is twice the
mean phase current in ADC codes.

Each phase also keeps its latest accepted sample. In every clock in which at
least one phase sample is accepted, a total current sample is formed in the
next clock as the sum of the latest samples of the phases set in
``active_mask_i`` in the clock of acceptance. Samples of several phases in one
clock give one total sample.

A sample whose valid is high in clock t changes the filtered value seen on
``telem_o`` from clock t + 2, and for the total current from clock t + 3.

Minimum and maximum
-------------------

The block keeps the minimum and the maximum of the Vout codes and of the total
current samples (before filtering) since the last read. They are updated in
the same clock as the filter of that channel. ``clear_i.vout_minmax`` and
``clear_i.itot_minmax`` come from ``qd_regs`` in the clock in which it samples
the register for a read. In that clock ``telem_o`` still carries the old
interval, and at its end the interval restarts. A sample that updates the
channel at that same edge is the first sample of the new interval. An empty
interval shows minimum 4,095 and maximum 0 for Vout, and minimum 8,191 and
maximum -8,192 for the total current.

Energy
------

The energy accumulator is a 64-bit two's complement value. In every clock t in
which ``timebase_i.master_start`` is high, it adds the product of the latest
Vout code and the latest total current sample, a 27-bit signed term in units of
one Vout code times half a current code per master period. The latest Vout
code is that of the last ``vout_i.valid`` in clock t - 1 or earlier, and the
latest total current is the last total sample formed in clock t - 1 or
earlier (phase samples accepted in clock t - 2 or earlier). Both are 0 until
their first sample. The sum appears on ``telem_o`` from clock t + 3, both
halves in the same clock, and wraps at 2^64. ``master_start`` pulses must be
at least three clocks apart, as they always are from ``qd_dpwm``.

Counters
--------

Each counter is 32 bits and saturates at ``0xFFFFFFFF``. An event in clock t
is counted on ``telem_o`` from clock t + 2. The edge and change events compare
with the previous clock, and no such event is seen in the first clock after
reset.

=================  ==============================================================
Counter            Increment in clock t
=================  ==============================================================
CNT_REJECT         ``vout_reject`` + ``iph_reject`` + ``aux_reject`` of ``sample_event_i``
CNT_MISSED         number of bits set in ``missed_i``
CNT_TRANSIENT      1 if ``transient_i`` is 1 and was 0 in clock t - 1
CNT_PHASE_CHANGE   1 if ``active_mask_i`` differs from its value in clock t - 1
CNT_TAINT          ``vout_taint`` of ``sample_event_i``
CNT_MISSING        ``vout_missing`` of ``sample_event_i``
=================  ==============================================================

Reset
-----

Reset clears every filter state, minimum, maximum, the energy and every
counter, and the next sample of each filter channel seeds its state. An empty
minimum and maximum read as given above.

Ports
-----

All ports are synchronous to ``clk_i``. The types are in ``qd_pkg``.

====================  =====  =============================  =============================================
Port                  Dir    Type                           Description
====================  =====  =============================  =============================================
``clk_i``             in     1                              Clock
``rst_ni``            in     1                              Asynchronous reset, active low
``cfg_i``             in     ``cfg_telem_t``                Active telemetry configuration
``timebase_i``        in     ``timebase_t``                 Timebase, ``master_start`` used
``vout_i``            in     ``vout_sample_t``              Clean Vout stream from ``qd_sample``
``aux_i``             in     ``aux_sample_t``               Auxiliary stream (Vin, temperature)
``iph_i``             in     ``phase_current_t [5:0]``      Valley and peak of each phase
``active_mask_i``     in     ``phase_mask_t``               Active phases from ``qd_phase``
``sample_event_i``    in     ``sample_event_t``             Reject, taint and missing pulses
``missed_i``          in     ``phase_mask_t``               Missed-update pulses from ``qd_dpwm``
``transient_i``       in     1                              Transient mode from ``qd_transient``
``clear_i``           in     ``telem_clear_t``              Min/max read strobes from ``qd_regs``
``telem_o``           out    ``telem_t``                    Telemetry values to ``qd_regs``
====================  =====  =============================  =============================================

The fields of ``telem_t`` follow the register layout: ``vout``, ``vin`` and
``temp`` (28 bits), ``itotal`` (30 bits, signed), ``iph`` (six 27-bit signed
values), ``vout_min`` and ``vout_max`` (12 bits), ``itot_min`` and
``itot_max`` (14 bits, signed), ``energy`` (64 bits) and the six 32-bit
counters.
