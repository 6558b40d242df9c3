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
- 3-pole, 3-zero compensator with two coefficient banks, bumpless swap, preload and anti-windup.
- Six-channel DPWM with trailing, leading and dual-edge modulation, dead times, minimum on and off
  times, spread-spectrum dither and 1/16-clock edge placement.
- Telemetry counters and filtered values.

## Use

| Command | What it does |
|---|---|
| `make test` | Unit and top-level tests, closing with `N passed, N failed` |
| `make lint` | Verilator `-Wall` and slang on every shipped build |
| `make elab` | Yosys elaboration of `qd_top`, failing on latches, loops and bad nets |
| `make ripple-check` | Ripple-estimate check against the plant's brute-force minimum |

`bash .ci/run` installs what the checks need and runs lint, elab and test.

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
- `qd_offset`: every phase uses the evenly spaced offset k/6 of the period, and the offset store
  is not read by any unit.
- `track_code_i` and `track_valid_i` are not used.
