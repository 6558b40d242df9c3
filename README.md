# Quilty-DPC

Quilty-DPC is a six-phase digital buck controller for a coupled-inductor 48 V to 12 V, 60 A rail.
It runs on one 480 MHz clock, places gate edges to 1/16 of a clock (130 ps) and is written in
synthesizable SystemVerilog for ASAP7. The ADCs, comparators and fine-delay edge cells are analog
macros outside the block.

```
            en_i  APB4                                   ocp/zcd/ovp  inv_strobe_i
             |     |                                          |            |
        +----v-----v----+   cfg (committed at master boundary)|            |
        |    qd_regs    |---------------------------------+   |            |
        |  shadow, CRC, |                                 |   |            |
        |  irq, stores  |<--- qd_telem <---+              |   |            |
        +---------------+                  |              |   |            |
 vout ADC  ------------------------> +-----+------+       |   |            |
 iph ADCs  <-----------------------> | qd_sample  |<------+---+------------+
 aux ADC   <-----------------------> | schedule,  |       |
                                     | taint,     |  timing bus
                                     | filter     |<--------------+
                                     +-----+------+               |
                                           | clean Vout, tag      |
                                     +-----v------+        +------+-------+
                                     |  qd_comp   | duty   |   qd_dpwm    |--> hs_o, ls_o
                                     | 3p3z, two  +------->| timebase,    |--> hs_fine_o, ls_fine_o
                                     | banks      |        | 6 channels   |--> drv_en_o
                                     +------------+        +--------------+
```

## Features

The features listed here are built and run in the tests of `make test`.

- APB4 register block with shadowed configuration committed atomically at a master period
  boundary, configuration CRC-32, sticky interrupts and indirect access to the matrix and offset
  bank stores.
- Vout, current and auxiliary conversion scheduling aligned to the PWM edges, blanking around the
  converter's own edges and the inverter strobe, median and slew filters, a periodic predictor and
  stuck and missing detection.
- 3-pole, 3-zero compensator on the mean of the last master period's Vout samples, with two
  coefficient banks, bumpless swap, preload and anti-windup.
- Six-channel DPWM with trailing, leading and dual-edge modulation, dead times, minimum on and off
  times, spread-spectrum dither and 1/16-clock edge placement.
- Telemetry counters and filtered values.

## Use

| Command | What it does |
|---|---|
| `make test` | Unit and top-level tests, closing with `N passed, N failed` |
| `make mutants` | Runs every row of the mutant table against its test |
| `make synth` | Synthesis in the OpenROAD flow and timing at both corners |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys elaboration of `qd_top`, failing on latches, loops and bad nets |
| `make ripple-check` | Ripple-estimate check against the plant's brute-force minimum |

`bash .ci/run` installs what the checks need and runs lint, elab, mutants and test.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, timing, macro limits, reset and the register map |
| `doc/overview.rst` | Units, what is built, and what `qd_top` drives in place of the rest |
| `doc/dpwm.rst`, `doc/sample.rst`, `doc/comp.rst`, `doc/telem.rst`, `doc/lib.rst` | Units |
| `doc/plant.rst` | Plant parameters used by the closed-loop tests |
| `doc/verification.rst` | Test plan |
| `doc/design_review.rst` | Review findings and the tests that cover them |

## Measured results

Figures from `make test` on seed 1, unless another target is named. The targets are those of the
requirements.

| Target | Figure | Measured by |
|---|---|---|
| Vout sample to next-duty register, at most 48 clocks | 15 clocks on every one of 2,397 samples | `make test` (top_latency) |
| No missed update in fault-free tests | 0 in every top-level run | `make test` (top_*) |
| 10% full-scale spikes at inverter edges, Vout within 0.5% over 2 ms | 9.8% of 9,602 samples spiked, Vout 11.986 to 12.013 V (largest deviation 0.11%), no spike in the clean stream | `make test` (top_spike) |
| Steady-state duty within 2 LSB of the floating-point model | missed: mean duty 16,428.5 against 16,426.4, but single phase duties up to 74.7 LSB away at 45 A; 50 LSB phase spread in the floating-point loop on the plant | `make test` (top_loop, loopsteady) |
| 10 A to 50 A step, at most 360 mV and within 1% in 30 us | 192 mV and 13.8 us with the floating-point compensator on the C plant; not measured on the RTL, which lacks the transient unit | `make test` (loopcheck) |
| Kill to safe state, at most 8 clocks from the pin | 16 to 31 fine steps inside `qd_dpwm`, so at most 5.94 clocks with the 4 clocks before it | `make test` (dpwm) |
| Shed to four phases at 25% duty, ripple within 10% of the brute-force minimum | estimate of `qd_sample` and `qd_offset` 1.013 times at its worst tied minimum, with `SMP_LEAD.IPH_LEAD` 12 (estimate model on the plant); not yet measured in closed loop on the RTL | `make ripple-check` |
| 480 MHz at the slow ASAP7 corner | 103,263 cells, 18,676 um2; setup slack +669 ps at the slow corner and +1,181 ps at the fast corner, before placement with an ideal clock (hold -69 ps, not yet meaningful) | `make synth` |

## Known issues

Units not built yet, and the values that `qd_top` drives in their place:

- `qd_seq`: the converter runs while `en_i` or `CTRL.EN` is set, with no soft start, soft stop,
  tracking or margining. The reference is `CMP_VREF`. `pgood_o` is tied low and `STATUS.SEQ_STATE`
  shows only off or regulate.
- `qd_fault`: no fault is detected. `fault_o` is tied low, no kill comes from a fault, the fault
  log stays empty and `ovp_cmp_i` is not used. The configuration CRC error is reported in the
  registers but does not act on the gates.
- `qd_transient`: no force-on or force-off and no preload. Load steps are handled by the
  compensator alone.
- `qd_phase`: the active mask is `PWM_MODE.PHASE_EN`, the allowed mask equals it, and diode
  emulation is off.
- `qd_matrix`: every trim is zero and the matrix store is not read by any unit.
- `qd_offset`: bank loads are requested on a change of `PWM_MODE.PHASE_EN`, the optimizer pauses
  while the converter does not run, and its expected-slope coefficients have no consumer yet.
- `track_code_i` and `track_valid_i` are not used.

Missed targets and open cases:

- Steady-state duty within 2 LSB of the floating-point model is missed (cases `loop_steady`,
  `loop_reference_step`, `loop_load_step` and the two phase-duty checks of `loopsteady`, all kept
  in `dv/known_issues.txt`). The mean duty agrees within 2.1 LSB, but each phase loads the newest
  result, and one fine step of on-time is 3.4 duty LSB, so the loop moves between two fine steps
  and single duties spread by up to 75 LSB. Two attempts were made: a one-master-period window on
  the error took the spread from about 800 LSB to 75 LSB.
- The shed-to-four ripple target is checked only on the estimate model of `make ripple-check`
  (1.013 times the brute-force minimum at the worst point where the estimate is lowest, with
  `SMP_LEAD.IPH_LEAD` raised to 12). The closed-loop test of the optimizer on the plant is not
  written yet. By the blanking rule of `qd_sample`, with the reset value of `SMP_LEAD.IPH_LEAD` (8)
  every valley sample falls in the low-side turn-off window and is tainted, so the optimizer
  never completes a measurement.
- The 10 A to 50 A step target is not measured on the RTL, because the transient unit is not
  built. The compensator alone in floating point on the plant gives 192 mV and 13.8 us.
- Missed-update counting is shown at zero only at the top level. A missing Vout conversion is
  replaced before its result is due, so no port stimulus makes an update late. The DPWM bench
  shows exact counting of late results at the unit.
- `qd_dpwm` raises a dead time below 16 fine steps to 16, while `qd_sample` places its blanking
  windows from the programmed value, so a dead time below 16 gives a window up to one clock short.
- The register header has no access types and no reset values for the telemetry registers.
- The same-clock rules for the fault log and for a store access against a bank load are not
  reachable from the ports until the fault, matrix and offset units exist, and are not tested.
- `make pnr` has not been run. `make synth` times the netlist before placement with an ideal
  clock, so its hold figures say nothing yet.
- Coverage and formal proofs are not in CI yet. 16 of the 30 mutant rows are drawn, for the
  units that exist, and row 16 is waived as equivalent by argument, not by an eqy proof.
