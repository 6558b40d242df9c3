#!/usr/bin/env python3
# Ripple estimate check, shed to four phases

import argparse
import os
import sys

# Keep BLAS on one thread, the matrices are tiny
os.environ.setdefault('OPENBLAS_NUM_THREADS', '1')
os.environ.setdefault('OMP_NUM_THREADS', '1')

import numpy as np

import offset_sweep as osw
import plant_model as pm

TARGET = 1.10
SUM_LSB = pm.IPH_LSB


MODES = (
    ('before', 'before the first edge only'),
    ('after', 'before, and after merged clusters'),
    ('extrapolate', 'before and after, extrapolated'),
)


def estimate_outcome(mask, duty, weights, best_true, mode, sampling):
    """True ripple where the estimate is at its minimum, exactly and within one current LSB."""
    count = len(pm.phases(mask))
    metric = lambda o: osw.estimate(o, duty, weights, mode=mode, sampling=sampling)
    points, values = osw.search(metric, count)
    low = values.min()
    offsets = np.concatenate([np.zeros((len(points), 1)), points], axis=1)
    exact = values <= low + 1e-9
    near = values <= low + SUM_LSB
    true_exact = osw.true_ripple(offsets[exact], duty, weights)
    true_near = osw.true_ripple(offsets[near], duty, weights)
    worst = int(np.argmax(true_exact))
    return {
        'estimate_min': low,
        'ties': int(exact.sum()),
        'true_worst': float(true_exact.max()),
        'true_best': float(true_exact.min()),
        'ratio': float(true_exact.max() / best_true),
        'ratio_lsb': float(true_near.max() / best_true),
        'offsets': offsets[exact][worst],
    }


def check_mask(mask, duty, sampling, verbose=True):
    weights = pm.slope_weights(mask)
    count = len(pm.phases(mask))
    points, values = osw.search(lambda o: osw.true_ripple(o, duty, weights), count)
    best = int(np.argmin(values))
    best_true = float(values[best])
    outcome = {'mask': mask, 'true_min': best_true, 'true_offsets': np.r_[0.0, points[best]]}
    for name, _ in MODES:
        outcome[name] = estimate_outcome(mask, duty, weights, best_true, name, sampling)
    if verbose:
        print(f'  brute-force minimum {best_true:.3f} A at offsets '
              + ', '.join(f'{x:g}' for x in outcome['true_offsets']))
        for name, label in MODES:
            item = outcome[name]
            verdict = 'within' if item['ratio'] <= TARGET else 'outside'
            print(f'  estimate sampled {label}: minimum {item["estimate_min"]:.3f} A ({item["ties"]} tied), '
                  f'true ripple there {item["true_best"]:.3f} to {item["true_worst"]:.3f} A, '
                  f'worst ratio {item["ratio"]:.3f} ({verdict} 10%), within one LSB {item["ratio_lsb"]:.3f}')
            print('    worst tied offsets ' + ', '.join(f'{x:g}' for x in item['offsets']))
    return outcome


def weakness(mask, sampling):
    """Evenly spaced offsets near 25% duty, where turn-offs meet the next turn-ons."""
    weights = pm.slope_weights(mask)
    count = len(pm.phases(mask))
    offsets = np.arange(count)[None, :] * pm.PERIOD_CLOCKS / count
    print(f'  even offsets, mask 0x{mask:02X}')
    print('  duty      true   ' + '  '.join(f'{name:>11}' for name, _ in MODES))
    for duty in (0.24, 0.245, 0.25, 0.2525, 0.255, 0.26, 0.265):
        true = osw.true_ripple(offsets, duty, weights)[0]
        read = [osw.estimate(offsets, duty, weights, mode=name, sampling=sampling)[0] for name, _ in MODES]
        print(f'  {duty * 100:6.2f}%  {true:6.3f}  ' + '  '.join(f'{value:11.3f}' for value in read))


def main():
    parser = argparse.ArgumentParser(description='Check the edge-sampled ripple estimate against a brute-force sweep')
    parser.add_argument('--mask', type=lambda text: int(text, 0), default=0x0F)
    parser.add_argument('--duty', type=float, default=0.25)
    parser.add_argument('--all-masks', action='store_true', help='also run every four-phase mask')
    parser.add_argument('--require', choices=[name for name, _ in MODES], default='before',
                        help='estimate whose miss fails the check')
    args = parser.parse_args()

    sampling = dict(osw.SAMPLING)
    print(f'ripple check: mask 0x{args.mask:02X}, duty {args.duty:g}, lead {sampling["lead"]:g}, '
          f'blank {sampling["blank"]:g}, merge below {sampling["merge"]:g} clocks')
    main_result = check_mask(args.mask, args.duty, sampling)

    print('weakness of the single sample per merged cluster')
    weakness(args.mask, sampling)

    print('sensitivity to lead and blanking (worst ratio per mode)')
    weights = pm.slope_weights(args.mask)
    for lead, blank in ((0.0, 0.0), (2.0, 8.0), (4.0, 16.0), (12.0, 32.0)):
        varied = dict(sampling, lead=lead, blank=blank)
        ratios = [estimate_outcome(args.mask, args.duty, weights, main_result['true_min'], name, varied)['ratio']
                  for name, _ in MODES]
        print(f'  lead {lead:4g} blank {blank:4g}: ' + '  '.join(f'{name} {r:.3f}' for (name, _), r in zip(MODES, ratios)))

    if args.all_masks:
        print('every four-phase mask')
        print('  mask  true min  ' + '  '.join(f'{name:>11}' for name, _ in MODES))
        for mask in range(64):
            if bin(mask).count('1') != 4:
                continue
            item = check_mask(mask, args.duty, sampling, verbose=False)
            print(f'  0x{mask:02X}  {item["true_min"]:8.3f}  '
                  + '  '.join(f'{item[name]["ratio"]:11.3f}' for name, _ in MODES))

    for name, label in MODES:
        ok = main_result[name]['ratio'] <= TARGET
        print(f'estimate sampled {label}: {"meets" if ok else "misses"} the 10% target')
    return 0 if main_result[args.require]['ratio'] <= TARGET else 1


if __name__ == '__main__':
    sys.exit(main())
