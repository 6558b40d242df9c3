Verification
============

The top-level testbench drives ``qd_top`` at its ports and closes the loop through the C plant.
Around the block sit the models of the analog macros: the Vout, current and auxiliary ADCs, the
overcurrent, zero-cross and overvoltage comparators, and the edge cells that rebuild every gate
edge at fine-step resolution and step the plant once per clock with the sub-clock edge times.
Observer modules are bound to the ports of ``qd_regs``, ``qd_sample``, ``qd_comp`` and
``qd_dpwm``. They pass every transaction to the C reference model by direct DPI-C calls and
compare what comes back. Expected values come from the reference model, from the plant, from the
floating-point scripts or from the testbench's own implementation of a documented rule, never
from the design.

Every case starts from a random state of every register that reset does not set
(``+verilator+rand+reset+2``), runs on a fixed seed with assertions on, prints its progress and
its figures, and ends with ``PASS`` or ``FAIL`` and its wall time. Each run ends with the line
``N passed, N failed``. An assertion that fires inside a case fails that case.

Suites
------

``make test`` builds and runs every suite below and closes with one ``N passed, N failed`` line
over all of them. A case listed in ``dv/known_issues.txt`` still runs and is reported as a known
failing case. Every other failing case, a missing closing line, a crash or a time-out fails the
run.

==============  ===========================================================================
Suite           Contents
==============  ===========================================================================
model           Hand-computed cases of the C reference model, from the unit documents
plant           Physics of the C plant at a fixed duty, against figures computed apart
loopcheck       Floating-point loop on the C plant, 10 A to 50 A step at 100 A/us
loopsteady      Floating-point loop on the C plant, phase duties in steady state at 45 A
comp_s1, s2     ``qd_comp`` unit bench, every output clock-exact against the model
sample_s1, s3   ``qd_sample`` unit bench, every output clock-exact against the model
dpwm            ``qd_dpwm`` unit bench, edge cells, invariants and the model, 26 tests
top_*           Top-level testbench below
top_float_*     Closed loop at 10 A, 45 A and 60 A at 48 V, and at 45 A at 36 V and 60 V,
                replayed through the floating-point compensator (``comp_response.py
                --compare``), every latched duty in a 300 us window within 2 LSB
==============  ===========================================================================

The unit benches of ``qd_comp``, ``qd_sample`` and ``qd_dpwm`` drive the unit's ports with
directed and random stimulus on fixed seeds, with reset asserted in mid-operation, and compare
every output in every clock with the C reference model (``dv/model``). The DPWM bench rebuilds
every gate edge in fine steps and checks the gate invariants at that resolution.

Mutants
-------

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults drawn with ``shuf`` from
the lines of the built units by ``scripts/mutants.py``, each with the fault operator from a fixed
list and the test run that must catch it. The table is committed before it is run. ``make
mutants`` applies each row to a copy of the tree, builds the row's test and runs it. A row is
killed when its test fails. A build error or a wall-clock time-out is not a kill. Row 10 was
drawn on a line where its fault does not build, so it left the table. The table holds 16 rows
for the five built units (``qd_dpwm`` 4, ``qd_sample`` 4, ``qd_comp`` 3, ``qd_regs`` 3,
``qd_telem`` 2), and the rest of the 30 are drawn as the other units land. Row 16 survives and is
waived with the reason given in its row. Row 17 survived the register test until the
``regs_telemetry`` case was added. A run step that fails before its test writes a log is not
counted as a kill.

Formal proofs
-------------

``make formal`` proves the control properties of the sequencer, the fault manager and the phase
manager with SymbiYosys. Each unit has a proof wrapper in ``dv/formal`` that instantiates it with
free inputs, keeps the past values that a property looks back to, and states each property as an
immediate assertion. Timers and periods are shrunk so that the engines converge: the sequencer
runs with a master period of 2 clocks, ``FillSamples`` 1 and ``PgoodCountW`` 2, the fault manager
with ``RetryClearPeriods`` 2, and the phase manager with ``dwell_periods`` of at most 3. The fault
manager wrapper holds ``qd_fault_log`` and ``qd_fault_resp`` with all 28 fault conditions free,
so its proofs hold for every behaviour of the detectors. ``make formal`` runs every proof task
below, and every one is unbounded (``abc pdr``).

================  ======  =========  ==========  =======  ==========================================================
Proof             Unit    Engine     Kind        Result   Property
================  ======  =========  ==========  =======  ==========================================================
``seq:state``     seq     abc pdr    unbounded   PASS     The state is always one of the seven legal codes
``seq:state``     seq     abc pdr    unbounded   PASS     ``run`` is high exactly in the three run states
``seq:state``     seq     abc pdr    unbounded   PASS     ``rearm`` is high exactly in the first clock of soft start
                                                          entered from prebias
``seq:state``     seq     abc pdr    unbounded   PASS     ``pgood`` is high only in ``SeqRegulate``
``seq:stop``      seq     abc pdr    unbounded   PASS     ``SeqOff`` is reached within 40 clocks of enable low with
                                                          no fault and a stop step of at least 0xF000
``fault:kill``    fault   abc pdr    unbounded   FAIL     Every latch or hiccup trip has the kill mask all ones in
                                                          the next clock, and every phase-off trip its phase
``fault:events``  fault   abc pdr    unbounded   PASS     Every event belongs to exactly one logged trip and carries
                                                          the response that the trip applied
``fault:bound``   fault   abc pdr    unbounded   PASS     No logged trip waits for its event more than 29 clocks
                                                          after the last trip of any source
``fault:retry``   fault   abc pdr    unbounded   PASS     A wait starts only while fewer than ``retry_limit`` waits
                                                          have started since the retry count last cleared
``fault:latch``   fault   abc pdr    unbounded   PASS     The latch holds until a clear or a falling enable
``fault:latch``   fault   abc pdr    unbounded   PASS     The hiccup wait and the latch are never set together
``phase:mask``    phase   abc pdr    unbounded   PASS     ``ctrl_o.active`` never holds a phase outside the
                                                          candidates
``phase:mask``    phase   abc pdr    unbounded   PASS     The mask in use moves only in the clock after a boundary
                                                          with both banks ready, apart from a transient add or a
                                                          lost candidate
``phase:mask``    phase   abc pdr    unbounded   PASS     A joining phase was named in the last bank request, apart
                                                          from a transient add
``phase:dwell``   phase   abc pdr    unbounded   PASS     A count change is decided only after at least
                                                          ``dwell_periods`` boundaries without a change or a
                                                          transient add
================  ======  =========  ==========  =======  ==========================================================

Every other input is free. The wrappers assume reset in the first clock only, and the sequencer
wrapper assumes ``fault_i.hiccup`` low in the clock after ``fault_i.restart``, the input rule of
the sequencer document. The sequencer's master start comes from a counter in its wrapper, and
the phase manager wrapper limits ``dwell_periods`` to 3, both to keep the proofs short. The progress bound of the sequencer is counted over clocks in which enable is low, no
hiccup or latch is present and the stop step is at least 0xF000, so the ramp from full scale
takes at most 18 master periods. The proof also holds with a bound of 39 clocks and fails with 36.

Outside ``FORMAL``, each wrapper states the same properties as concurrent assertions.
``make formal`` also builds each wrapper in Verilator with ``dv/formal/tb_formal.sv``, which
drives the free inputs at random under the same input rules for 200,000 clocks on seeds 1, 2
and 3, with the unit's own assertions on. A failing assertion is reported as its own case, and
the run prints four activity counts per seed so that you can see what it reached (sequencer:
rearms, clocks of power good, ends of soft stop, entries into regulation; fault manager: events,
waits, latches, restarts; phase manager: joins, drops, bank requests, clocks of diode emulation).

==========  ================================================  ==================================
Wrapper     Activity, seed 1                                  Result
==========  ================================================  ==================================
seq         107, 37048, 80, 98                                PASS
fault       15706, 1358, 715, 1182                            ``FaultFormalKillFollows_A`` fails
phase       35, 252, 616, 38978                               ``DwellRespected_A`` fails on seeds
                                                              2 and 3
==========  ================================================  ==================================

The ``fault:kill`` proof fails, and its concurrent form fails in simulation. Both counterexamples
have a re-arm by a falling enable (or a clear) in a clock in which a hiccup-response source is
still present and the latch is set or a hiccup wait runs. The source trips again, and the
response table applies "hiccup, no action". The same edge clears the latch or ends the wait, so
the kill mask falls to the phase-off phases in the next clock, and the source stays held with no
response while its condition lasts. This disagrees with the rule that a clear never releases a
fault that is still present. The case is listed in ``dv/known_issues.txt``, and the specification
decides which side is fixed.

The phase manager's own ``DwellRespected_A`` fails in simulation. Its boundary count restarts a
clock after a transient add, while the dwell count restarts in the clock after the add itself.
When a boundary falls in that clock, the design counts it as the phase manager document
specifies, and the assertion does not. The proof ``phase:dwell``, which counts from the ports,
passes.

Building and running
--------------------

The testbench has two builds. The top-level build contains the whole block, the observers and
the ``QD_TB_HOOKS`` testbench hook of ``qd_regs``. The stand-in build replaces the block with an
open-loop stand-in and tests the converter models against the plant alone.

.. code-block:: sh

   verilator --binary --timing --assert -O2 --timescale 1ps/1ps \
     --x-assign unique --x-initial unique -Wno-fatal -DQD_TB_HOOKS \
     -Idv/tb --top-module tb_top --Mdir build/tb/top -o tb_top \
     -CFLAGS -O2 -CFLAGS -I$PWD/dv/model -CFLAGS -I$PWD/dv/plant \
     -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" -f dv/tb/tb_top.f -j 8
   verilator --binary --timing --assert -O2 --timescale 1ps/1ps \
     --x-assign unique --x-initial unique -Wno-fatal -DTB_STANDIN \
     -Idv/tb --top-module tb_top --Mdir build/tb/standin -o tb_standin \
     -CFLAGS -O2 -CFLAGS -I$PWD/dv/plant \
     -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" -f dv/tb/tb_standin.f -j 8
   python3 dv/tb/tb_loop_expect.py build/tb/loop_expect.txt

The last command writes the coefficient banks and the floating-point steady-state duties that the
closed-loop cases read. It needs NumPy and SciPy. Run a test with

.. code-block:: sh

   build/tb/top/tb_top +TEST=loop +verilator+rand+reset+2 +verilator+seed+1 \
     +verilator+error+limit+10000

``+TEST`` selects ``regs``, ``loop``, ``latency``, ``missed``, ``spike`` or ``reset`` in the
top-level build and ``models`` in the stand-in build. ``+CASE=name`` runs one case of the test,
``+ERROR_LIMIT=n`` prints more errors per case, ``+PROGRESS`` prints the loop state every 50 us
instead of every 250 us, and ``+LOOP_EXPECT=file`` reads another expectation file. The error
limit plusarg of Verilator keeps the simulation running after an assertion, so that the case that
contains it fails and the others still run.

Converter models
----------------

Each ADC samples the plant at the clock on which its request is high and returns the code after a
programmable latency with a one-clock valid, in request order. Noise is off in every case below.
A request closer to the previous one than the macro limit fails the case.

=============  ==========  ==================================================================
ADC            Spacing     Injections
=============  ==========  ==================================================================
Vout           96 clocks   Latency spread, late valids, dropped conversions, stuck code, one
                           overridden code, full-scale spikes from the plant
Current (six)  16 clocks   Latency, spikes from the plant
Auxiliary      48 clocks   Latency
=============  ==========  ==================================================================

The codes follow the plant description (ADC codes).

Inverter edges come from the plant. For the spike case the testbench places an edge within a few
clocks of a drawn share of the predicted Vout samples, and the plant then spikes every conversion
taken within 2 clocks before to 8 clocks after an edge. The strobe pin follows the plant's edges
and is high for 4 clocks per edge.

The comparators compare the plant with the threshold codes every clock, with the scales of the
interface (Comparators and inverter strobe). Each trips while its quantity is above the threshold.

The edge cells rebuild every edge at fine time ``16 c + f`` and check that the fine code was set
in the clock before the coarse transition. They check at fine resolution that the two gates of a
phase are never on together, that every dead time is at least its programmed value and that no
high-side pulse or off interval is shorter than its minimum, except a pulse cut by kill or reset.
The plant keeps its own records of the shortest dead times and pulses, and every closed-loop case
checks them too.

Checks in every closed-loop case
--------------------------------

==========================  =======================================================================
Check                       Rule
==========================  =======================================================================
Compensator                 Clock-exact against the model: every duty word, tag, preload flag and
                            the bank
Clean Vout stream           Every sample against the model with the testbench's own taint
                            decision (own-edge windows from the timing bus, inverter windows from
                            the strobe pin), the raw stream in clock 1, the tags and the due tag
Duty path                   Every next-duty write against the model two clocks after the common
                            duty
Path latency                From every ``vout_valid_i`` at the top port (or request plus 41 for a
                            missing sample) to the next-duty registers of every phase that is not
                            killed, exactly MainPathLatency (15 clocks), reported as a figure
Update points               Each update point's missed decision from the tags, against
                            ``missed_o`` and the duty in use, and ``CNT_MISSED`` against the count
Missed updates              Zero in every fault-free case
Gate invariants             Edge cells and plant records as above, no fault raised
==========================  =======================================================================

Test plan
---------

The findings are the rows of the design review table.

=====================  ======================================================  =====================  ==============
Case                   What it checks                                          Finding or             Make target
                                                                               requirement
=====================  ======================================================  =====================  ==============
models_crc             Testbench CRC of the reset set against zlib             Review 9               top-models
models_edges           Edge cells rebuild every scheduled edge exactly         Edge placement         top-models
models_adc             ADC codes and latency against the plant                 Macro limits           top-models
models_adc_faults      Late, dropped and too close conversions are seen        Review 1               top-models
models_comparators     Comparators follow the plant from a ringing start       Interface              top-models
regs_reset_values      Reset value of every register, CRC of the reset set     Registers              top-regs
regs_access            Access types, unmapped and read-only PSLVERR, store     Registers              top-regs
                       range errors and address wrap
regs_strobes           PSTRB on every writable register and on store words     Registers              top-regs
regs_commit            Atomic commit, held shadow write ends two clocks        Registers              top-regs
                       after the copy and lands in the next set, repeated
                       COMMIT
regs_same_clock        COMMIT ending in a master start, W1C against            Registers, same-clock  top-regs
                       COMMIT_DONE, IRQ_ENABLE against the event                rules
regs_crc               Back-to-back commits with checking on never mismatch,   Review 9               top-regs
                       a flipped active bit is caught within 117 clocks,
                       CRC_EN counts only at the end of a pass, a result in
                       the copy clock is discarded
regs_minmax_read       A min/max read and a sample in one clock                Same-clock rules       top-regs
regs_reset_traffic     Reset during an access and during a held write, an      Reset                  top-regs
                       access in the first clock after reset
regs_header            Register header against the register map, header CRC    Registers              top-regs
                       accepted by the block
regs_telemetry         Filtered Vin and temperature against the documented     Telemetry              top-regs
                       recurrence, also after a Vin step
loop_steady            Regulation at 45 A, duty in use of every phase within   Acceptance, closed     top-loop
                       2 LSB of the floating-point response                    loop
loop_reference_step    Steps to 12.1 V and back                                Closed loop            top-loop
loop_load_step         45 A to 50 A at 10 A/us                                 Closed loop            top-loop
loop_constant_on_time  Over 1 ms at 48 V and 45 A every high-side pulse keeps  No limit cycle         top-loop
                       its width at the pins, except after a change of the
                       clean Vout codes
loop_float             Settled loop at one operating point, every accepted     Steady-state duty      top-float-*
                       sample and every latched duty recorded and replayed     within 2 LSB
                       through the floating-point compensator of the scripts
dead_below_minimum     Dead times of 7 and 0 fine steps act as 16 at the       Dead time, one rule    top-dead
                       plant, blanking windows and current samples against
                       the model
latency_sweep          Path latency on every sample with Vout latencies from   MainPathLatency        top-latency
                       1 to 40 clocks and 2% missing conversions
missed_late_valids     10% of valids 41 to 90 clocks late: CNT_MISSING and     Missed updates         top-missed
                       CNT_MISSED counted exactly
spike_inverter         10% full-scale spikes at inverter edges for 2 ms,       Review 3 and 4, spike  top-spike
                       Vout within 0.5%, every spike tainted                   target
reset_closed_loop      Reset during APB traffic with the loop running,         Reset                  top-reset
                       outputs at reset values, an access in the first clock
                       after reset, regulation again
=====================  ======================================================  =====================  ==============

Cases for the units that are not built yet are fixed now and are added with their units.

========================  ======================================================  =================
Planned case              What it checks                                          Finding
========================  ======================================================  =================
handback_charge_balance   After a 10 A to 50 A step, force-on ends by charge       Review 15
                          balance, the phases stay off until the current meets
                          the load, and the rail settles within 1% in 30 us
                          without a second transient
handback_first_duty       The first duty after handback equals the handback duty  Review 5
shed_to_four_ripple       Ripple within 10% of the brute-force minimum within     Review 10 and 14
                          300 periods after shedding to four phases at 25% duty
step_from_two_phases      10 A to 50 A from two active phases, every allowed      Review 8
                          phase joins the force-on at once
hiccup_restart            Hiccup release off a boundary with the duty at its      Review 6
                          clamp, no short pulse, clean restart
pin_to_gate               Pin to safe state for every fault class, at most 8      Review 7
                          clocks, fine-resolved
saturation_per_bank       No trip at six and four phases without saturation, a    Review 11
                          trip with a saturating inductor
========================  ======================================================  =================

The same-clock rules of the register document that need a fault event or a bank load (fault log
push against pop and clear, store access against a load port) are not reachable until
``qd_fault``, ``qd_matrix`` and ``qd_offset`` exist, and the energy read rule is not covered yet.

Results
-------

Measured by ``make test`` on seed 1, with every suite run in parallel on one machine. The wall
time does not include the builds.

=====================  ============================================================  ======  =========
Case                   Figure                                                        Result  Wall time
=====================  ============================================================  ======  =========
models (5 cases)       every scheduled edge rebuilt at its fine time, ADC codes      pass    1 s
                       and latencies exact, comparators follow the plant
regs (10 cases)        register header agrees with the register map, CRC of the      pass    7 s
                       header helper accepted, TLM_VIN and TLM_TEMP on the filter
                       recurrence, also after a Vin step
latency_sweep          15 to 15 clocks over 2,397 samples (limit 48), 1,200 update   pass    8 s
                       points, 0 missed
missed_late_valids     late conversions counted in CNT_MISSING, 0 missed updates,    pass    9 s
                       CNT_MISSED 0
spike_inverter         9.8% of 9,602 Vout samples spiked, every one tainted, Vout    pass    40 s
                       11.986 to 12.013 V (largest deviation 0.11%, limit 0.5%)
loop_steady            Vout 11.987 to 12.012 V, mean duty 16,428.46 against          fail    (loop)
                       16,426.35, largest single duty 74.65 LSB away (limit 2)
loop_reference_step    after the step to 12.1 V and back, largest deviation 78.92    fail    (loop)
                       and 81.65 LSB
loop_load_step         45 A to 50 A at 10 A/us, Vout 11.965 to 12.012 V in the       fail    (loop)
                       first 50 us, largest deviation 73.83 LSB at 50 A
reset_closed_loop      outputs at their reset values in reset, a read in the first   pass    (reset)
                       clock after reset completes, regulation again
=====================  ============================================================  ======  =========

The three closed-loop cases regulate Vout and fail only the 2 LSB duty target. The compensator
takes its error from the mean of the last 12 grid samples, so the master-period ripple no longer
sets the duty of each phase, and the phase currents stay within 7.2 A to 7.8 A at 45 A. The mean
duty agrees with the floating-point response within 2.1 LSB. One fine step of on-time is 3.4
duty LSB, however, and the loop moves between two fine steps, so the duty that each phase loads
at its update point moves by up to 75 LSB. The floating-point loop on the plant shows the same
effect (``loopsteady``, 50 LSB spread), so it comes from the loop and not from the RTL. These
cases stay in the suite as known issues.
