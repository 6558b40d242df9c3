#!/usr/bin/env python3
# Ripple after a shed against the brute-force offset sweep

import argparse
import os
import re
import sys

os.environ.setdefault('OPENBLAS_NUM_THREADS', '1')
os.environ.setdefault('OMP_NUM_THREADS', '1')

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'scripts'))

import offset_sweep as osw  # noqa: E402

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

    for name, mask, vin, duty, even, at_target, at_end in lines:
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
        print(f'  {"PASS" if good else "FAIL"} {name} target: ripple {at_target:.3f} A at 300 periods, '
              f'{ratio:.3f} times the minimum (limit {TARGET:.2f}); at the bank offsets '
              f'{even:.3f} A ({even / minimum:.3f} times), at 400 periods {at_end:.3f} A '
              f'({at_end / minimum:.3f} times)')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
