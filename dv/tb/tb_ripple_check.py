#!/usr/bin/env python3
# Ripple after a shed against the brute-force offset sweep

import argparse
import os
import re
import sys

os.environ.setdefault('OPENBLAS_NUM_THREADS', '1')
os.environ.setdefault('OMP_NUM_THREADS', '1')

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'scripts'))

import numpy as np  # noqa: E402

import offset_sweep as osw  # noqa: E402
import plant_model as pm  # noqa: E402

TARGET = 1.10
CLOSING = re.compile(r'^(\d+) passed, (\d+) failed')


def main():
    parser = argparse.ArgumentParser(description='Compare the ripple of the shed cases with the sweep')
    parser.add_argument('results', help='figures written by the ripple test')
    parser.add_argument('log', help='log of the simulation, whose closing line is carried on')
    args = parser.parse_args()

    passed = failed = 0
    with open(args.log, errors='replace') as handle:
        totals = [CLOSING.match(line) for line in handle]
    totals = [match for match in totals if match]
    if totals:
        passed, failed = int(totals[-1].group(1)), int(totals[-1].group(2))
    else:
        print('FAIL ripple_sweep: the simulation left no closing line')
        failed += 1

    lines = []
    if os.path.exists(args.results):
        with open(args.results) as handle:
            lines = [line.split() for line in handle if line.strip()]
    if not lines:
        print('FAIL ripple_sweep: no ripple figures from the simulation')
        failed += 1

    for fields in lines:
        name, mask, vin, duty, even, at_target, at_end = fields[:7]
        words = [int(x) for x in fields[7:13]]
        mask, vin, duty = int(mask, 16), float(vin), float(duty)
        even, at_target, at_end = float(even), float(at_target), float(at_end)
        print(f'sweeping mask 0x{mask:02X} at duty {duty:.4f}, {vin:g} V for {name}')
        minimum, offsets = osw.min_ripple(mask, duty, vin)
        ratio = at_target / minimum
        good = ratio <= TARGET
        passed += good
        failed += not good
        print(f'  brute-force minimum {minimum:.3f} A at offsets (clocks) '
              + ', '.join(f'{x:g}' for x in offsets))

        # The same plant model at the offsets that the block reached and at the even ones
        active = pm.phases(mask)
        weights = pm.slope_weights(mask)
        reached = np.array([[words[k] * pm.PERIOD_CLOCKS / 65536.0 for k in active]])
        spaced = np.array([[i * pm.PERIOD_CLOCKS / len(active) for i in range(len(active))]])
        model_reached = osw.true_ripple(reached, duty, weights, vin=vin)[0]
        model_even = osw.true_ripple(spaced, duty, weights, vin=vin)[0]
        print(f'  plant model at the offsets reached by period 300: {model_reached:.3f} A; at even '
              f'offsets {model_even:.3f} A against {even:.3f} A measured after the shed')
        print(f'  {"PASS" if good else "FAIL"} {name} target: ripple {at_target:.3f} A at 300 periods, '
              f'{ratio:.3f} times the minimum (limit {TARGET:.2f}); at the bank offsets '
              f'{even:.3f} A ({even / minimum:.3f} times), at 400 periods {at_end:.3f} A '
              f'({at_end / minimum:.3f} times)')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
