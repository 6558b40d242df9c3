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
- Input-voltage feed-forward: the compensator output u is the duty at 48 V and is scaled to the
  present input through one interpolated reciprocal table of the newest clean Vin sample,
  carried forward by its trend. Rail codes and implausible jumps are rejected, and the value
  holds while the Vin converter is faulted. The duty clamps are
  carried back to u, u is held at its upper limit while the error still asks for more, and the
  transient unit holds off its entries while the Vin in use moves or u sits at its limit, and for
  136.5 us after. At 16.5 V in, all 240 duty words over 50 us sit exactly at the clamp
  (`hiccup_clamp_restart`, `make run-top_hiccup`).
- Six-channel DPWM with trailing, leading and dual-edge modulation, dead times, minimum on and off
  times, spread-spectrum dither and 1/16-clock edge placement. Offset and period changes are
  volt-second neutral over the changed period and the one after it.
- Current balancing through a 6x6 Q1.15 decoupling matrix with one bank per active phase set, on
  each phase's mean over every edge-cluster sample of its period, with a proportional-integral
  trim that damps the loop through the winding inductance.
- Ripple-cancelling phase offsets by bounded coordinate descent on the peak-to-peak total current
  measured at the edge clusters, scaled to the nominal period, with repeated improving steps, a
  revert of the trial in progress at a mask change and a serial candidate check.
- Load-step response that forces every phase on or off and hands back to the compensator by
  charge balance, with a preload given in u. It arms once power good has been seen.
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
| `make test` | Every simulation build and the unit and top-level tests in one pool of job slots, each test once its own build is done, longest first, closing with `N passed, N failed` |
| `make formal` | SymbiYosys proofs of the sequencer, fault manager and phase manager, and the same properties in Verilator |
| `make mutants` | Runs every row of the mutant table against the case that kills it, or its equivalence proof, and ends with the counts of killed, proved, waived and survived rows (after `make builds` or `make test`, so that the copies find the cache warm) |
| `make builds` | Every simulation build, the top level first |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys elaboration of `qd_top`, failing on latches, loops and bad nets |
| `make ripple-check` | Ripple-estimate check against the plant's brute-force minimum |
| `make coverage` | Line, branch and cover-point coverage of the RTL over the runs of the last `make test` |
| `make synth` | Synthesis in the OpenROAD flow with the units kept, per-unit figures and timing at both corners |
| `make pnr` | Layout of the 16 layout units, two at a time (`PNR_JOBS`), each checked for routing, constraints and slack at both corners (`PNR_UNIT=<name>` for one) |

`bash .ci/run` installs what the checks need and starts `make test` beside lint, elab and formal.
`make test` runs the builds and the tests in one pool of job slots, so the unit benches run while
the top level compiles. The mutants start once the top-level testbench is linked and run beside
the tests, then `make coverage` follows, and the log ends with the start, run time and exit status
of every check. The last run on a clean clone with an empty home directory, on eight cores with
no other load, passed in 1,545 s: setup 12 s, lint 10 s, elab 7 s and formal 76 s beside
`make test` 1,539 s, the mutants 789 s from 331 s, coverage 6 s, with 1,012 cases passed,
0 failed and the 13 listed cases failing as listed.
Every mutant copy finds its unchanged objects in the compiler cache, except row 17, which changes
a parameter and compiles at -O0. Python is kept from setting `LC_CTYPE` for the copies, because
ccache hashes the locale.
NumPy and SciPy come from PyPI into `build/venv`.

`qd_top` has about 257,000 cells, past the 40,000 cells that one layout may hold, so `make pnr`
lays it out unit by unit from one configuration and one SDC. Each unit of `qd_top` is a layout
unit, except `qd_dpwm` and `qd_matrix`, which are over the limit and are laid out by their
submodules (`qd_dpwm_core` and `qd_dpwm_channel`, and `qd_matrix_window`, `qd_matrix_ctrl`,
`qd_matrix_bank` and `qd_matrix_row`). The glue logic of `qd_top` itself (reset and input
synchronizers, the kill register of the fault release and the gates between the units) is in no
layout unit. `make synth` times the whole design before placement. Detailed routing of the
largest units takes up to 11.6 GB, so with two units at once the layout needs about 22 GB of
memory (`PNR_JOBS=1` halves that). `doc/synthesis.rst` lists the units and their results.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, timing, macro limits, reset, safe state and the register map |
| `doc/overview.rst` | Units and the rules that span them |
| `doc/sample.rst`, `doc/comp.rst`, `doc/dpwm.rst`, `doc/matrix.rst`, `doc/offset.rst`, `doc/transient.rst`, `doc/phase.rst`, `doc/fault.rst`, `doc/seq.rst`, `doc/telem.rst`, `doc/lib.rst` | Units |
| `doc/plant.rst` | Plant parameters used by the closed-loop tests |
| `doc/verification.rst` | Test plan, proofs and results |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/synthesis.rst` | Synthesis, constraints, per-unit results and the layout plan |
| `sw/qd_regs.h` | C register header |

## Measured results

Figures from `make test` on seed 1, unless another target is named. The targets are those of the
requirements.

| Target | Figure | Measured by |
|---|---|---|
| Vout sample to next-duty register, at most 48 clocks | 18 clocks on every sample | `make test` (top_latency) |
| No missed update in fault-free tests | 0 in every fault-free top-level case | `make test` (top_*) |
| 10% full-scale spikes at inverter edges, Vout within 0.5% over 2 ms, no false trip | Vout 11.986 to 12.011 V (largest deviation 0.12%), no fault event, with `qd_fault` active | `make test` (top_fault_spike) |
| Real 15% overvoltage during spikes trips within 2 us | fast comparator: safe state 0.014 us after a 15 V source is connected, also with an inverter strobe at the same time (`fault_spike_target`). Raw-sample rule alone, with the fast comparator out of reach and Vout rising through 13.8 V behind a 1 V/us source: safe state 0.409 us after the crossing, 0.562 us with inverter edges at the crossing, and no trip with Vout held at 13.60 to 13.73 V for 50 us (`fault_ov_sampled_*`) | `make run-top_fault_spike` |
| Steady-state duty within 2 LSB of the floating-point model | with the input feed-forward, every duty word latched over 120 master periods within 0.568 LSB (48 V, 10 A), 0.559 LSB (48 V, 45 A), 0.551 LSB (36 V, 45 A), 0.739 LSB (60 V, 45 A), 0.454 LSB (36 V, 10 A) and 0.170 LSB (60 V, 10 A) of the floating-point compensator and feed-forward fed with the same samples, Vin samples and preloads, and within 0.360 LSB at 48 V and 60 A, which the case reaches by a load ramp from 45 A | `make test` (top_float_*) |
| Balancing trims within 2 LSB of the floating-point matrix integration of the same rows | 0.85 LSB with 0.75 mOhm added to phase 2 and 1.5 mOhm to phase 5 at 45 A, the phases 0.006 A from their mean (2.062 A with balancing off, limit 0.125 A), and 0.62 LSB at 45 A with the plant as it is (0.013 A, 0.352 A off); the trims move by at most 3 LSB over the 400 us window. A forced trim moves its phase by 0.219 A per LSB after 3 ms (time constant 700 us) | `make run-top_balance` (balance_programmed, balance_natural, balance_trim_gain) |
| 10 A to 50 A step at 100 A/us, at most 360 mV and within 1% in 30 us | 101.1 mV at 48 V, 114.5 mV at 36 V, 116.1 mV at 60 V and 119.1 mV at 40 V with the slowest Vout conversion (after a source step from 48 V, with the extrapolating Vin filter), and 102.1 mV at 48 V from two active phases (`xient_two_phases`), Vout never outside 1%. The 50 A to 10 A release, which the cases hold to the same limits: 141.4 mV and 23.3 us at 48 V, 211.0 mV and 21.6 us at 36 V, 187.1 mV and 23.4 us at 60 V, 134.0 mV and 2.8 us at 40 V. The xient cases, which do not hold the release to 30 us, saw releases outside 1% for up to 43.3 us at 48 V (`xient_handback`) and 38.3 us at 60 V (`xient_vin_high`), the reasons being given in the transient document under Release recovery | `make test` (top_trn_step, top_xient) |
| Fault to safe state, at most 8 clocks from the pin or the sample's valid | fast overvoltage pin 65 to 80 fine steps (5.0 clocks), overcurrent pin 85 to 92 fine steps, overvoltage and undervoltage sample 80 fine steps. After a load step in soft start 84 fine steps from the pin and 92 from the faulting sample's valid, 88 from the pin in load steps 10 us apart. The overcurrent kill with the low side on when it is due: 82 to 96 fine steps from the pin on every phase (`audit_resp_ocp_*`). Trips that the plant drives in closed loop: overcurrent 111 and fast overvoltage 85 fine steps from the pin, 149 with a 4-clock strobe blanking against 192 (`audit_plant_*`) | `make test` (top_fault, top_audit) |
| Shed to four phases at 25% duty, ripple within 10% of the brute-force minimum within 300 periods | missed: 2.676 A, 1.123 times the minimum (1.055 times with dither, met). Four phases at 40 V 1.056 times, 1.108 times with dither (missed), three phases 1.003 times. Five phases 1.179 times and 1.800 times with dither (missed). On the tree of the descent and DPWM changes alone the same cases gave 1.073, 1.055, 1.072, 1.087, 1.774 and 1.367 times | `make run-top_ripple` (last `.ci/run`) |
| Coverage: 90% of the RTL's lines and branches, every cover point | lines 98.1% (5,227 of 5,327), branches 97.4% (9,268 of 9,519), 35 of 35 cover points hit | `make coverage` after `make test` |
| Every mutant row killed or proved equal, at most two waived | 31 killed, 3 proved equal by `make mutant-equiv`, 1 waived (row 32), 0 survived of 35 rows | `make mutants` (last `.ci/run`) |
| 480 MHz at the slow ASAP7 corner | 256,989 cells with the units kept, 38,679.0 um2 with the three bank macros; setup slack +372.5 ps at the slow corner and +1,041.5 ps at the fast corner before placement with an ideal clock, no endpoint below 208 ps (hold -18.9 ps and -30.6 ps, not meaningful before the clock tree). `qd_matrix` lies 127.5 ps below the 500 ps pipelining line of `doc/synthesis.rst`, on the path from the mean multiplier of its row into the integrator update. Per-unit table and worst path per unit in the same document | `make synth` |
| Layout, unit by unit below 40,000 cells, routed with no DRC violation and no negative slack at both corners | All 16 layout units pass, with 0 routing violations, no open net and no unconstrained or unclocked timing check. Worst setup slack +36.1 ps at the slow corner and worst hold slack +2.9 ps at the fast corner, both in `qd_matrix_row`. `qd_regs` passed on its third layout (4,230 hold buffers, hold +6.2 ps at the fast corner). Eight units were not laid out again after the last changes, on unchanged RTL, as the synthesis document lists with the figures of every unit | `make pnr PNR_UNIT=<unit>` for each unit |

## Known issues

Missed targets:

- The ripple target is missed in the last CI run of the merged tree after a shed to four phases
  (1.123 times the brute-force minimum at period 300, 1.077 times at period 400) and at 40 V with
  dither (1.108 times), and met with dither (1.055 times), at 40 V (1.056 times) and after a shed to
  three (1.003 times). On the tree of the descent and DPWM changes alone the four-phase cases met
  it (1.073, 1.055, 1.072 and 1.087 times), so at 25% duty the descent ends close to the limit and
  the plant noise and the start of the descent decide the case. After a shed to five phases it is
  missed (1.179 times, 1.800 times with dither). The Python model of the descent needs 41 of the 60
  trials at the five-phase duty of 0.2454 without noise, and in closed loop too few steps are
  accepted. At 25% duty the shed-to-four optimum lies next to the sample-window rule, so the
  target is reached there only with `OFS_BOUND.GUARD` at 0, and the descent steps each phase alone
  and then with every active phase above it. Both departures from the architecture's one-phase
  descent are written up in the offset optimizer document, "Trial budget", and have not had the
  review that the requirements ask for a change of the architecture.
- An offset or period change is volt-second neutral over two periods, not one: the period that
  starts at the changed boundary carries the duty times the actual length of the changed period
  plus the nominal one, because a period's on-time is fixed at its update point, before the plan
  that places the changed boundary. The phase is off by the duty times the change for one period
  before it is made up. The largest change of a phase's mean current over the ten periods after a
  1/64-period step fell from 0.900 A to 0.384 A (`offset_step_current`, see the DPWM document).

- `qd_matrix` has 127.5 ps less than the 500 ps of setup slack at the slow corner before
  placement that the synthesis document asks of a unit (+372.5 ps, `make synth`), on the path
  from the mean multiplier of its row into the integrator update. It has not been pipelined. Its
  routed row unit passes with +36.1 ps at the slow corner (`make pnr PNR_UNIT=matrix_row`).

Open cases, all kept in `dv/known_issues.txt`:

- Input feed-forward (`top_vin`): in a dip from 48 V to 16.5 V in 20 us at 45 A the duty word
  reaches its clamp with the input-limited flag set and u is held at its limit through the dip,
  so Vout falls only to 11.1 V. Vin is converted with every Vout conversion, so the Vin in use
  follows the fall and the return within about 0.35 V and the return passes with no fault event.
  The transient unit makes no entry in the dip or the recovery, but Vout is back within 1% only
  293.3 us after the return against 100 us, because u held in the dip lies 653 LSB below its
  value before the dip and the banks in use have a small integral gain (`vin_dip`). The 36 V to 60 V ramp
  (`vin_ramp`), the source steps in regulation (`vin_source_steps`, 65.1 mV for 48 V to 40 V and
  142.7 mV and 9.7 us for 40 V to 60 V) and during load steps (`vin_source_load_step`, 160.5 mV
  and 28.3 us against 30 us for the release with the source to 60 V) pass, and so does the Vin
  converter stuck at a rail (`vin_rail_high`, `vin_rail_low`).
- Sequencing: margining, tracking and the fast soft stop pass (`seq_track_margin`,
  `seq_cold_start`). The sequencer slews the tracking reference at every clean sample, and in
  regulation and soft stop the compensator adds every reference move to u (`doc/comp.rst`,
  Reference feed-forward), so the output follows without the slow tail that the regulate bank's
  zeros at 3 and 4 kHz leave after a reference move. Margining gives 12.129 V and 11.883 V
  200 us after +30 and -30 codes (bands of 40 mV), tracking at 11.0 V gives 10.996 V with the
  phase currents at or below 9.3 A, and the soft stop at 24 V/ms leaves 0.651 V when the gates
  turn off. Faster banks had been tried for the same tail first: a version of
  `dv/scripts/comp_design.py` that also searches the crossover gave zeros at 4.5 and 6.5 kHz and a
  slowest closed-loop pole of 79 to 81 us, but each of the seven banks run (40 or 48 kHz, slowest
  pole 79 to 134 us) failed at least one of `vin_ramp`, `vin_source_load_step`,
  `trn_step_40v_slow_adc`, `loop_load_step` and `fault_ov_sampled_below`, so none was adopted and
  neither that version nor its banks is committed. `seq_stop_restart` passes:
  the tainted samples of the first periods after a start, while the Vout grid has not yet seen
  every running channel, no longer count toward the taint-run warning (`doc/sample.rst`, Grid
  alignment), and the grid itself and every other start are unchanged. A start into a 60 A constant-current load from a 12 V output, which the load discharges
  before the first pulse, runs phases 3 and 4 into the 18 A cycle-by-cycle limit until the fault
  latches (`seq_start_full_load`). The phases that start first keep a larger share of the load
  current, and balancing, which is off at its reset value and paused in soft start, does not even
  it out. The same split is seen at 45 A, about 3 A above the other phases (`doc/seq.rst`, Soft
  start). The floating-point comparison at 60 A therefore starts at 45 A and ramps the load.
- Load transients: `qd_transient` re-arms only inside its exit window, so of five steps 10 us
  apart the third is left to the compensator, and overcurrent hiccups follow (`xient_repeat`).
  The release handback before it leaves the current 27 A under the load and pins the duty for
  5.25 us, so Vout is still falling when that step comes. The same handback makes the 48 V
  release slower with the unit (23.3 us) than without it (17.3 us, `trn_step_10_50` with
  `+TRN_OFF`), as the transient document explains under Release recovery.
  The expectation FSM now agrees with the restart ramp starts of that case.
- Protection: in `fault_vin_dip` the duty word reaches its clamp 18.7 us into the fall to
  16.5 V and Vout falls only to 11.150 V, and the return of Vin passes with no fault event, but
  Vout is back within 1% only 266.8 us after it, for the reason given for `vin_dip`.
- A dip of Vin from 48 V to 16.5 V that falls and rises in 5 us at 20 A
  (`vin_clamp_dip_fast`): the transient unit makes no entry, but the output, which the clamped
  duty cannot hold at 16.5 V in, rings down to 9.947 V and the undervoltage fault starts a hiccup.
  The compensator document bounds its no-entry and no-fault rules at 1.575 V/us and says that a
  faster fall can trip FaultUv, so the case's no-fault check at 6.3 V/us asks for more than the
  specification. The case is kept as it is and listed.
  The dips in 20 us at 20 A and 45 A pass with no entry and no fault (`vin_clamp_dip_20a`,
  `vin_clamp_dip_45a`).
- Light-load margining: a +30 code margin at 1.5 A with one phase in diode emulation ends
  diode emulation on the sag exit about 12 us after the commit, and the output then settles slowly
  on one phase in continuous conduction, 12.071 V 200 us after the commit against 12.12 V +-40 mV
  (`review_margin_in_diode_emulation`, row 45 of the design review). The two soft stops that the
  same review found (an enable falling in regulation with a phase in diode emulation, and late in
  a light-load soft start) bring the continuous duty into u before diode emulation ends and pass.
- The loop checks that compare each duty with the plant's exact operating point (`loop_steady`,
  the largest-duty check of `loopsteady` and the settled duty of `loopcheck`) sit up to 14.35 LSB
  away, because the dead band lets the loop rest anywhere within half a code. They compare with a
  point the design is not meant to reach. `loop_settled`, `loop_reference_step` and the settled
  checks of `loopcheck` and `loopsteady` judge the band instead and pass, and the 2 LSB target is
  measured against the floating-point compensator.

Not done:

- The glue logic of `qd_top` is in no layout unit, so the reset tree from its synchronizer into
  the units is never built, and the paths between units are timed whole only before placement
  (`make synth`). Each unit sees its neighbours through the SDC's 600 ps port delays with no
  driving cell or output load. The flow's own final report gives 0.6 to 4.1 ps less hold slack at
  the fast corner than the sign-off timing of `make pnr` on the same layouts, for a reason not
  yet found (`dv/known_issues.txt`).
- The netlist has not been simulated (one top-level test and the Icarus start from X).
- Row 32 of the mutant table is waived: it changes the sequencer's preload error only at the one
  value -131071, which no case reaches, and `qd_seq` has no unit bench. Every other row of the
  35 is killed (31) or proved equal to the design by `make mutant-equiv` (rows 11, 16 and 30) in
  the last `.ci/run`.

Weaknesses of passing cases, each with its reason in `dv/known_issues.txt`:

- Below PERIOD - A of 1,152 clocks the Vout grid position must be set below
  floor((PERIOD - A) / 12) (interface specification, Configuration registers), because an
  automatic grid position past the end of the shorter segments is never converted.
- That the bank store logic, which resets two clock edges after `rst_ni` falls, can never write a
  torn word rests on the reasoning in the interface specification (Reset). RTL simulation shows
  only that the store pins hold until the next edge and that no other word changes.
- A load step within 136.5 us after the Vin in use moves by more than 1.5 V is left to the
  compensator, and no case places one there.
