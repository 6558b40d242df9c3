Quilty-DPC interface
====================

Quilty-DPC is a six-phase digital buck controller for a coupled-inductor 48 V to 12 V, 60 A stage.
The block runs on one 480 MHz clock and places every gate edge to 1/16 of a clock (130.2 ps). The
ADCs, the fast comparators and the fine-delay edge cells are analog macros outside the block. This
document specifies everything that you can see at the ports of ``qd_top`` and in its registers.

Clocking and reset
------------------

Every port is synchronous to ``clk_i`` except ``rst_ni``, ``en_i``, ``ocp_cmp_i``, ``zcd_cmp_i``,
``ovp_cmp_i`` and ``inv_strobe_i``, which pass through two-flop synchronizers inside the block.
``rst_ni`` asserts asynchronously and is released synchronously to ``clk_i`` by a reset
synchronizer, so the logic leaves reset two clocks after ``rst_ni`` rises. The block has one clock
domain, so a reset always resets the whole block.

While the block is in reset (``rst_ni`` low, and the two clocks of release), the outputs are held as
follows.

============================  ===================================================
Output                        Value in reset
============================  ===================================================
``hs_o``, ``ls_o``            0 (both gates of every phase off)
``hs_fine_o``, ``ls_fine_o``  0
``drv_en_o``                  0
``vout_req_o``, ``iph_req_o``,  0 (no conversion is requested)
``aux_req_o``
``aux_chan_o``                0 (Vin)
``prdata_o``                  0
``pready_o``                  0 (no APB transfer is accepted)
``pslverr_o``                 0
``pgood_o``, ``fault_o``,     0
``irq_o``
``ocp_thr_o``, ``ovp_thr_o``  reset values of ``FLT_OCP.CODE`` and ``FLT_OVP.CODE``
============================  ===================================================

An APB transfer that is in its access phase while the block is in reset is not accepted and is not
completed. A transfer whose setup phase falls in the first clock after reset ends completes
normally.

Ports
-----

Clock, reset and system
~~~~~~~~~~~~~~~~~~~~~~~

=================  =====  =====  ==========================================================
Port               Dir    Width  Description
=================  =====  =====  ==========================================================
``clk_i``          in     1      480 MHz clock
``rst_ni``         in     1      Asynchronous active-low reset
``en_i``           in     1      Enable pin, asynchronous. The converter runs while
                                 ``en_i`` or ``CTRL.EN`` is set
``pgood_o``        out    1      Power good
``fault_o``        out    1      A fault with the latch or hiccup response is active
``irq_o``          out    1      Interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)`` registered
``track_code_i``   in     12     Tracking reference in Vout codes
``track_valid_i``  in     1      ``track_code_i`` is valid
=================  =====  =====  ==========================================================

APB4 slave
~~~~~~~~~~

=================  =====  =====  ==========================================================
Port               Dir    Width  Description
=================  =====  =====  ==========================================================
``paddr_i``        in     12     Byte address. Bits 1 and 0 are ignored
``psel_i``         in     1      Select
``penable_i``      in     1      Access phase
``pwrite_i``       in     1      Write
``pwdata_i``       in     32     Write data
``pstrb_i``        in     4      Write byte strobes, honoured on every writable register
``pprot_i``        in     3      Protection, ignored
``prdata_o``       out    32     Read data, valid while ``pready_o`` is high
``pready_o``       out    1      Transfer completes in this clock
``pslverr_o``      out    1      Error, valid while ``pready_o`` is high
=================  =====  =====  ==========================================================

Converters
~~~~~~~~~~

==================  =====  =====  =========================================================
Port                Dir    Width  Description
==================  =====  =====  =========================================================
``vout_req_o``      out    1      Vout conversion request, one clock
``vout_data_i``     in     12     Vout code, 4 mV per LSB
``vout_valid_i``    in     1      ``vout_data_i`` is valid, one clock
``iph_req_o``       out    6      Current conversion requests, one clock, per phase
``iph_data_i``      in     6x10   Current codes, offset binary
``iph_valid_i``     in     6      Current code valid, one clock, per phase
``aux_req_o``       out    1      Auxiliary conversion request, one clock
``aux_chan_o``      out    1      Channel of the request (0 Vin, 1 temperature)
``aux_data_i``      in     12     Auxiliary code
``aux_valid_i``     in     1      ``aux_data_i`` is valid, one clock
==================  =====  =====  =========================================================

Each ADC samples its input at the clock on which its request is high and returns the code later
with a one-clock valid. The codes and their scales are fixed in the plant description. The block
relies on the following macro limits, which the testbench models and checks.

=========================================  ===============================
Limit                                      Value
=========================================  ===============================
Vout ADC request spacing                   at least 96 clocks (5.0 MSPS)
Vout ADC nominal rate                      12 per master period, 4.8 MSPS
Current ADC request spacing                at least 16 clocks
Auxiliary ADC request spacing              at least 48 clocks
Latency from request to valid, every ADC   1 to 40 clocks
Valids per request                         at most one, in request order
=========================================  ===============================

A valid that does not arrive within 40 clocks of its request is treated as missing. A missing Vout
sample is replaced by the predictor on time, flagged missing and counted.

Comparators and inverter strobe
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================  =====  =====  ===========================================================
Port              Dir    Width  Description
================  =====  =====  ===========================================================
``ocp_cmp_i``     in     6      Overcurrent comparator per phase, asynchronous, active high
``zcd_cmp_i``     in     6      Zero-cross comparator per phase, asynchronous, high while the
                                phase current is negative
``ovp_cmp_i``     in     1      Fast overvoltage comparator, asynchronous, active high
``ocp_thr_o``     out    8      Overcurrent threshold code (``FLT_OCP.CODE``)
``ovp_thr_o``     out    12     Overvoltage threshold code in Vout codes (``FLT_OVP.CODE``)
``inv_strobe_i``  in     1      Inverter edge strobe, asynchronous, high for at least 3 clocks
                                per inverter edge
================  =====  =====  ===========================================================

The threshold codes use the scales of the converter codes. ``ovp_thr_o`` is a Vout code, and
the comparator trips while Vout is above it. ``ocp_thr_o`` is the upper eight bits of the 10-bit
offset-binary phase-current code, so one step is 0.25 A and code 128 is 0 A, and each overcurrent
comparator trips while its phase current is above the threshold. The reset value 200 stands for
18 A.

Gates
~~~~~

===============  =====  =====  ============================================================
Port             Dir    Width  Description
===============  =====  =====  ============================================================
``hs_o``         out    6      High-side gate per phase
``ls_o``         out    6      Low-side gate per phase
``hs_fine_o``    out    6x4    Fine delay of the next ``hs_o`` transition, in 1/16 clock
``ls_fine_o``    out    6x4    Fine delay of the next ``ls_o`` transition, in 1/16 clock
``drv_en_o``     out    6      Gate driver enable per phase
===============  =====  =====  ============================================================

The edge cell delays each transition of a gate by its fine code, so an edge that the block
places at fine time ``16 t + f`` leaves the coarse register at clock ``t`` with code ``f``. A fine
code is set at least one clock before its coarse transition and held at least one clock after it.
When a kill asserts, the fine codes freeze and the coarse edge goes out at once, so the fine delay
that the frozen code carries counts against the safe-state budget.

Main control path
-----------------

The Vout ADC converts on a uniform grid of 12 points per master period. The compensator runs
once per grid sample, and every active phase loads its next duty once per period at its update
point. The path from a Vout sample to the next-duty register of every active phase has a fixed
latency, which the testbench checks on every sample.

=============================================================  ==========  ===========
Stage                                                          Clocks      Cumulative
=============================================================  ==========  ===========
``vout_valid_i`` sampled high                                  0           0
Input register, taint check, median, slew, substitution        6           6
(``qd_sample``)
Error, b0 multiply in two stages, precomputed sum, round,      7           13
clamp and anti-windup (``qd_comp``)
Per-phase trim add and duty clamp into the next-duty           2           15
register (``qd_dpwm``)
=============================================================  ==========  ===========

The total is 15 clocks against a limit of 48. A Vout conversion whose valid has not arrived by
40 clocks after its request is declared missing at request plus 41 clocks and then takes the same
15 clocks with the predictor's value. Every grid request carries an 8-bit tag. The tag of a
request becomes due at request plus 57 clocks. At its update point a phase whose next-duty register
holds a tag older than the due tag keeps its previous duty, and the missed-update counter
(``CNT_MISSED``) increments.

Safe state
----------

The affected gates reach the safe state (both low) within 8 clocks. The time is counted from the
comparator pin or from the ``vout_valid_i`` of the faulting sample, and includes the fine delay of
the frozen code.

=====  ==================================  ==========================================
Clock  From a comparator pin               From a faulting Vout sample
=====  ==================================  ==========================================
1      First synchronizer flop             Input register
2      Second synchronizer flop            Threshold compare
3      Deglitch and flag register          Run counter
4      Fault response register (kill)      Fault response register (kill)
5      Gate output register, gates low     Gate output register, gates low
5-6    Frozen fine delay, at most 15/16    Frozen fine delay, at most 15/16
=====  ==================================  ==========================================

The budget leaves two clocks of margin. A deglitch count above its minimum of one clock adds its
extra clocks and is a programmed extension of the budget.

Registers
---------

.. include:: registers.rst
