#!/usr/bin/env python3
# Balancing loop with the committed matrix banks

import argparse
import os
import sys

os.environ.setdefault('OPENBLAS_NUM_THREADS', '1')
os.environ.setdefault('OMP_NUM_THREADS', '1')

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
SCRIPTS = os.path.join(HERE, '..', '..', 'scripts')
sys.path.insert(0, SCRIPTS)

import plant_model as pm  # noqa: E402

RECIPROCAL = [0, 65536, 32768, 21845, 16384, 13107, 10923]
FRAC = 8
PROP_SHIFT = 6
PERIOD_S = pm.PERIOD_CLOCKS * pm.T_CLK
VOUT = 12.0
RIPPLE_A = 2.0
LIMIT = 2048

# Two current LSB
BALANCED_A = 0.125

# Duty error of each phase in duty LSB, as driver delays would give it
SKEW = np.array([9, -6, 4, -8, 2, 5])


def read_banks(path):
    words = []
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith('//'):
                words.append(int(line, 16))
    banks = np.zeros((64, 6, 6), dtype=np.int64)
    for mask in range(64):
        for row in range(6):
            for pair in range(3):
                word = words[18 * mask + 3 * row + pair]
                low, high = word & 0xFFFF, word >> 16
                banks[mask, row, 2 * pair] = low - 0x10000 if low & 0x8000 else low
                banks[mask, row, 2 * pair + 1] = high - 0x10000 if high & 0x8000 else high
    return banks


def trims_step(integ, last, sums, mask, bank, gain, shift, limit):
    """One row of every active phase in phase order, with the fixed-point rules of the matrix unit."""
    active = np.array([(mask >> k) & 1 for k in range(6)], dtype=bool)
    count = int(active.sum())
    total = int(sums[active].sum())

    # Rounded error of each active phase against the active mean
    error = np.where(active, ((2 * (count * sums - total) + count) * RECIPROCAL[count]) >> 17, 0)
    integ = integ.copy()
    last = last.copy()
    for k in np.flatnonzero(active):
        # Rounded row result, its blend with the change since the last row, and the step
        row = ((1 << 14) + int(bank[k] @ error)) >> 15
        blend = row + ((row - int(last[k])) << PROP_SHIFT)
        step = (blend * gain + ((1 << (shift - 1)) if shift > 0 else 0)) >> shift
        last[k] = row

        # Mean of the set taken out, the step spread over the set
        mean = (int(integ[active].sum()) * RECIPROCAL[count]) >> 16
        share = (step * RECIPROCAL[count]) >> 16
        integ[active] += share - mean
        integ[k] -= step
        integ[active] = np.clip(integ[active], -(limit << FRAC), limit << FRAC)
    return integ, last


def trims_of(integ):
    """Integrators rounded to whole duty LSBs."""
    return (integ + (1 << (FRAC - 1))) >> FRAC


def open_loop(mask, load=40.0):
    """Steady imbalance without trims: every winding voltage averages to zero."""
    active = pm.phases(mask)
    resistance = pm.dcr()[active] + 0.25 * pm.R_HS + 0.75 * pm.R_LS
    skew = pm.VIN_NOM * SKEW[active] / 65536.0 - VOUT
    common = (load - (skew / resistance).sum()) / (pm.VIN_NOM / resistance).sum()
    current = (pm.VIN_NOM * common + skew) / resistance
    return float(np.abs(current - current.mean()).max())


def run(mask, bank, gain, shift, periods, limit=LIMIT, load=40.0, balance=True):
    active = pm.phases(mask)
    n = len(active)
    inv_l = np.linalg.inv(pm.inductance()[np.ix_(active, active)])
    resistance = pm.dcr()[active] + 0.25 * pm.R_HS + 0.75 * pm.R_LS
    current = np.full(n, load / n)
    common = VOUT / pm.VIN_NOM
    integ = np.zeros(6, dtype=np.int64)
    last = np.zeros(6, dtype=np.int64)
    trim = np.zeros(6, dtype=np.int64)
    sums = np.zeros(6, dtype=np.int64)
    history = []
    for _ in range(periods):
        # Integrate the trims, one row per phase, from the codes of the period before
        if balance:
            integ, last = trims_step(integ, last, sums, mask, bank, gain, shift, limit)
            trim = trims_of(integ)

        # Take the peak and valley codes of every active phase
        valley = np.clip(pm.IPH_ZERO + np.round((current - RIPPLE_A / 2) / pm.IPH_LSB), 0, 1023)
        peak = np.clip(pm.IPH_ZERO + np.round((current + RIPPLE_A / 2) / pm.IPH_LSB), 0, 1023)
        sums[active] = (valley + peak).astype(np.int64)

        # Average the winding voltages over the period, the common duty holds the load
        duty = common + (SKEW[active] + trim[active]) / 65536.0
        volts = pm.VIN_NOM * duty - VOUT - resistance * current
        current = current + inv_l @ volts * PERIOD_S
        common += 2e-6 * (load - current.sum())
        history.append(current.copy())
    spread = [float(np.abs(h - h.mean()).max()) for h in history]
    return spread, trim


def main():
    parser = argparse.ArgumentParser(description='Balancing loop on the averaged coupled array')
    parser.add_argument('--banks', default=os.path.join(SCRIPTS, 'gen', 'matrix_banks.hex'))
    parser.add_argument('--gain', type=int, default=1024)
    parser.add_argument('--shift', type=int, default=8)
    parser.add_argument('--periods', type=int, default=3000)
    args = parser.parse_args()

    banks = read_banks(args.banks)
    passed = failed = 0
    print(f'balancing loop, gain {args.gain} shift {args.shift}, {args.periods} periods, '
          f'duty skew {SKEW.tolist()} LSB')
    for mask in range(1, 64):
        if bin(mask).count('1') < 2:
            continue
        spread, trim = run(mask, banks[mask], args.gain, args.shift, args.periods)
        final = max(spread[-200:])
        opened = open_loop(mask)
        settled = next((i for i, s in enumerate(spread) if max(spread[i:]) <= BALANCED_A), None)
        common = float(trim[pm.phases(mask)].mean())
        clamped = int((np.abs(trim[pm.phases(mask)]) >= LIMIT).sum())
        good = final <= BALANCED_A and settled is not None
        passed += good
        failed += not good
        print(f'{"PASS" if good else "FAIL"} matrix_loop balance mask 0x{mask:02X}: imbalance '
              f'{opened:.3f} A open, {final:.4f} A balanced after {settled} periods')
        good = clamped == 0
        passed += good
        failed += not good
        print(f'{"PASS" if good else "FAIL"} matrix_loop headroom mask 0x{mask:02X}: mean trim '
              f'{common:.1f}, {clamped} at the limit of {LIMIT}, trims '
              + ' '.join(str(int(t)) for t in trim))
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
