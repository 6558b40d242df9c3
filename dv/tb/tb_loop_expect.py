#!/usr/bin/env python3
# Closed-loop expectations for the top-level testbench

import json
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', 'scripts'))

import comp_response as cr  # noqa: E402

# Operating points of the closed-loop tests: name, Vin, load, Vout target
POINTS = [
    ('steady', 48.0, 45.0, 12.0),
    ('reference', 48.0, 45.0, 12.1),
    ('load', 48.0, 50.0, 12.0),
]

# Dead times of the register reset values, in clocks
DEAD_RISE = 96 / 16
DEAD_FALL = 64 / 16


def main():
    out = sys.argv[1]
    with open(os.path.join(HERE, '..', 'scripts', 'gen', 'comp_coeffs.json')) as handle:
        banks = json.load(handle)['banks']
    with open(out, 'w') as handle:
        for index, bank in enumerate(banks[:2]):
            codes = list(bank['b_code']) + list(bank['a_code'])
            print(f'writing bank {index}')
            handle.write(f'bank {index} ' + ' '.join(str(int(c)) for c in codes) + '\n')
        for name, vin, load, vref in POINTS:
            print(f'computing operating point {name}: {vin:g} V, {load:g} A, {vref:g} V')
            state = cr.steady_state(vin, load, vref, 0x3F, None, DEAD_RISE, DEAD_FALL,
                                    balance=False)
            handle.write(f'point {name} {vin} {load} {vref} {state["mean_duty_code"]:.4f}\n')
    return 0


if __name__ == '__main__':
    sys.exit(main())
