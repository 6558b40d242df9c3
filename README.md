# Quilty-DPC

Quilty-DPC is a six-phase digital buck controller for a coupled-inductor 48 V to 12 V, 60 A rail.
It runs on one 480 MHz clock, places gate edges to 1/16 of a clock (130 ps) and is written in
synthesizable SystemVerilog for ASAP7. The ADCs, comparators and fine-delay edge cells are analog
macros outside the block.

```
   en_i  track_*        APB4                        ocp/zcd/ovp_cmp_i        inv_strobe_i
     |      |            |                                  |                      |
 +---v------v---+  +-----v------+  cfg, CRC, irq, log,      |                      |
 |    qd_seq    |  |  qd_regs   |  matrix and offset stores |                      |
 | soft start,  |  +-----^------+<----- qd_telem            |                      |
 | stop, pgood  |        |                                  |                      |
 +--+--------+--+  +-----+------+  kill, allowed      +-----v------+               |
    | vref   | run |  qd_fault  |<--------------------| sync2      |               |
    |        |     | detectors, |  raw Vout, aux,     +------------+               |
    |        |     | responses  |  currents, slopes                                |
    |        |     +-----+------+                                                  |
    |        |           | kill                                                    |
 +--v--------v--+  +-----v------+        +-------------+         +-----------------v-+
 |   qd_comp    |  |  qd_dpwm   |<-------+  qd_matrix  |<--------+     qd_sample     |<-- ADCs
 | 3p3z, banks, +->| timebase,  | trims  | balancing   | peak,   | schedule, taint,  |--> requests
 | preload      |  | 6 channels |        +-------------+ valley  | filter, predictor |
 +------^-------+  | fine edges |<-------+  qd_offset  |<--------+                   |
        |          +--+------+--+ offset | optimizer   | cluster +---------+---------+
 +------+-------+     |      |           +-------------+ sums              | clean Vout
 | qd_transient |-----+      +--> hs_o, ls_o, *_fine_o, drv_en_o           |
 | force, hand- |<--------------------------------------------------------+
 | back         |     qd_phase: active mask, bank loads, diode emulation
 +--------------+
```

## Features

Every unit of the architecture is built and runs at the top level. The features listed here are
run in the tests of `make test` and the proofs of `make formal`. Where a feature has open cases,
the known-issues list below names them.

- APB4 register block with shadowed configuration committed atomically at a master period
  boundary, configuration CRC-32, sticky interrupts, a 16-entry fault log and indirect access to
  the matrix and offset bank stores.
- Vout, current and auxiliary conversion scheduling aligned to the PWM edges, blanking around the
  converter's own edges and the inverter strobe, median and slew filters, a periodic predictor,
  before and after samples of every current edge cluster, and stuck and missing detection.
- 3-pole, 3-zero compensator on the mean of the last master period's Vout samples, with a dead
  band of half a code that keeps the loop free of limit cycles without dither, two coefficient
  banks, bumpless swap, preload and anti-windup.
- Six-channel DPWM with trailing, leading and dual-edge modulation, dead times, minimum on and off
  times, spread-spectrum dither and 1/16-clock edge placement.
- Current balancing through a 6x6 Q1.15 decoupling matrix with one bank per active phase set.
- Ripple-cancelling phase offsets by bounded coordinate descent on the peak-to-peak total current
  measured at the edge clusters.
- Load-step response that forces every phase on or off and hands back to the compensator by
  charge balance with a preload.
- Phase add and shed by load with hysteresis and dwell, bank reselection and diode emulation.
- Fault manager with cycle-by-cycle overcurrent runs, fast and sampled overvoltage, undervoltage,
  input undervoltage, over-temperature, inductor saturation, ADC and CRC faults, a response table
  (ignore, warn, phase-off, hiccup, latch) and the safe state within 8 clocks.
- Sequencer with prebias start, soft start in diode emulation with a handover to continuous
  conduction, soft stop, tracking, margining, power good and restart after a hiccup.
- Telemetry counters and filtered values.

## Use

| Command | What it does |
|---|---|
| `make test` | Unit and top-level tests, closing with `N passed, N failed` |
| `make formal` | SymbiYosys proofs of the sequencer, fault manager and phase manager, and the same properties in Verilator |
| `make mutants` | Runs the mutant rows of the units in `MUTANT_UNITS`, each against the case that kills it |
| `make builds` | Every simulation build, the top level first |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys elaboration of `qd_top`, failing on latches, loops and bad nets |
| `make ripple-check` | Ripple-estimate check against the plant's brute-force minimum |
| `make synth` | Synthesis in the OpenROAD flow and timing at both corners |

`bash .ci/run` installs what the checks need and runs lint, elab, formal and the simulation builds
side by side, then the mutants beside `make test`.
NumPy and SciPy come from PyPI into `build/venv`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, timing, macro limits, reset, safe state and the register map |
| `doc/overview.rst` | Units and the rules that span them |
| `doc/sample.rst`, `doc/comp.rst`, `doc/dpwm.rst`, `doc/matrix.rst`, `doc/offset.rst`, `doc/transient.rst`, `doc/phase.rst`, `doc/fault.rst`, `doc/seq.rst`, `doc/telem.rst`, `doc/lib.rst` | Units |
| `doc/plant.rst` | Plant parameters used by the closed-loop tests |
| `doc/verification.rst` | Test plan, proofs and results |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `sw/qd_regs.h` | C register header |

## Measured results

Figures from `make test` on seed 1, unless another target is named. The targets are those of the
requirements.

| Target | Figure | Measured by |
|---|---|---|
| Vout sample to next-duty register, at most 48 clocks | 15 clocks on every sample | `make test` (top_latency) |
| No missed update in fault-free tests | 0 in every fault-free top-level case | `make test` (top_*) |
| 10% full-scale spikes at inverter edges, Vout within 0.5% over 2 ms, no false trip | Vout 11.986 to 12.011 V (largest deviation 0.11%), no fault event, with `qd_fault` active | `make test` (top_fault_spike) |
| Real 15% overvoltage during spikes trips within 2 us | safe state 0.014 us after the onset, also with an inverter strobe at the same time | `make test` (top_fault_spike) |
| Steady-state duty within 2 LSB of the floating-point model | every duty latched over 120 master periods within 0.557 LSB (48 V, 45 A), 0.425 LSB (36 V) and 0.340 LSB (60 V) of the floating-point compensator fed with the same samples and preloads. Not measured at 10 A and 60 A, where the integrated design trips in the start (known issue) | `make test` (top_float_*) |
| 10 A to 50 A step at 100 A/us, at most 360 mV and within 1% in 30 us | not measured on the integrated design. The step cases now start the converter through enable, soft start and power good, and in their last run phase 1 latched an overcurrent in the soft start (known issue). Before the sequencer joined the top level, 104.7 mV and never outside 1% at 48 V, 178.0 mV and 58.5 us at 40 V | `make test` (top_trn_step) |
| Fault to safe state, at most 8 clocks from the pin or the sample's valid | fast overvoltage pin 65 to 80 fine steps (5.0 clocks), overcurrent pin 85 to 92 fine steps, overvoltage and undervoltage sample 80 fine steps | `make test` (top_fault) |
| Shed to four phases at 25% duty, ripple within 10% of the brute-force minimum within 300 periods | missed: 3.496 A, 1.467 times the minimum. Five phases 1.525 times (missed), three phases within the limit, four phases at 30% duty 1.123 times (missed) | `make test` (top_ripple) |
| 480 MHz at the slow ASAP7 corner | 190,309 cells, 31,016 um2; setup slack +376 ps at the slow corner and +1,106 ps at the fast corner, before placement with an ideal clock (hold -69 ps, not yet meaningful) | `make synth` |

## Known issues

Missed targets:

- The load-step target is not measured on the integrated design. The step cases
  (`trn_step_10_50`, `trn_step_36v`, `trn_step_60v`, `trn_step_40v_slow_adc`) now start the
  converter through the sequencer, drawing the start load in proportion to Vout. In all four,
  phase 1 trips overcurrent in the soft start at about 21 A and 5.5 V, three hiccup restarts trip
  the same way and the fourth latches, so no step is measured. The handback duty now follows the
  new load (see the transient document), which is not measured either.
- The shed-to-four ripple target is missed in closed loop on the RTL (1.467 times), and so are the
  five-phase case and the four-phase case at 30% duty. The descent steps at most 1/64 period and
  each trial takes about 11 periods, so 300 periods are too few to reach the minimum. The
  estimate rule itself meets the target on the plant model (`make ripple-check`, 1.013 times),
  where the estimate of the plan reached 1.531 times.

Open cases, all kept in `dv/known_issues.txt`:

- Sequencing at light load: an overshoot in diode emulation is clamped to duty 0, after which
  the output falls well below the reference (about 9.5 V from a start at 11.3 V and 10 A) and the ramp
  ends later than the 600 us the hiccup cases allow. A fast soft start from 3 V and a fast soft
  stop at 5 A trip overcurrent, and margining at 10 A misses its band by 4 mV and is followed by
  an overcurrent hiccup (`seq_cold_start`, `seq_stop_restart`, `seq_track_margin`,
  `hiccup_retry_latch`, `hiccup_clamp_restart`). The handover from soft start to regulation works
  in every case that reaches it.
- The Vout stuck rule trips on a regulated output whose duty moves for a lost phase or a Vin dip
  (`fault_faulted_phase`, `fault_vin_dip`), so a faulted phase in the coupled array ends latched
  instead of regulating on five phases. Behind it, the Vin dip case also shows a current ADC stuck
  trip and the faulted phase case an overcurrent cascade.
- The saturation cases do not program the expected-slope coefficients, which reach `qd_fault`
  only from the offset store while `OFS_CTRL.EN` is set, so the check stays off
  (`fault_sat_*`, `fault_saturation`).
- Balancing: nothing holds the common mode of the trims, and at the top level the trims of three
  phases run to the limit while the imbalance grows (`balance_natural`, `matrix_loop`).
- Diode emulation at light load was last run before the current sampling lead was raised
  (`diode_emulation_light`).
- With the reset value of `SMP_LEAD.IPH_LEAD` (8) every valley sample is tainted, so balancing,
  phase management, the optimizer and the current telemetry see no clean current. Set it to 11 or
  more.
- The loop checks that compare each duty with the plant's exact operating point (`loop_steady`,
  the largest-duty check of `loopsteady` and the settled duty of `loopcheck`) sit up to 13.65 LSB
  away, because the dead band lets the loop rest anywhere within half a code and a code change
  moves the duty word through the proportional path. They compare with a point the design is not
  meant to reach. `loop_settled` and the settled checks of `loopcheck` and `loopsteady` judge the
  band instead and pass, as does `loop_reference_step` 1.2 ms after each step, and the 2 LSB
  target is measured against the floating-point compensator.
- At 10 A and 60 A the floating-point comparison (`top_float_light`, `top_float_full`) finds
  `fault_o` raised in the start and the converter off, so it compares no duty there.
- `qd_fault` re-trips a present hiccup fault in the restart clock and starts the next wait, as its
  document says, while `qd_seq` asserts that hiccup is low in the clock after a restart
  (`fault_ot_hiccup`, `fault_otwarn_hiccup`, `fault_adciph_hiccup`).
- The `DwellRespected_A` assertion of `qd_phase` fires in the random simulation of its formal
  wrapper, and whether the assertion or the dwell count is wrong is not settled.
- The step from a shed state and a fault or bank commit during a transient are not tested.

Not done:

- Coverage is not measured and not in CI.
- `make pnr` has not been run. At 190,309 cells the design is far above the 40,000-cell limit
  for one layout, so the layout is to run unit by unit from one configuration and SDC. The
  per-unit cell, flop and area table and the worst path per unit are not produced yet, because
  `make synth` flattens the design.
- The mutant table has its 30 rows. `make mutants` runs the rows of `qd_dpwm`, `qd_regs`,
  `qd_comp`, `qd_sample`, `qd_telem`, `qd_matrix` and `qd_offset`. The rows of `qd_fault`,
  `qd_seq`, `qd_phase` and `qd_transient` are drawn but not run yet, because those units still
  have failing cases of their own. Rows 16 and 30 are waived as equivalent by argument, not by
  an eqy proof (row 30 changes a signal that feeds only a cover point).
