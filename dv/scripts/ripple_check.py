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
P = pm.PERIOD_CLOCKS

# Sampling registers (SMP_LEAD, SMP_BLANK, PWM_DEAD). IPH_LEAD is raised from its reset value of 8
# to 12, above OWN_BEFORE plus the rise dead time (10 clocks), because a valley sample inside the
# low-side turn-off window is tainted and the optimizer then never gets a clean period.
RTL_SAMPLING = {'lead': 12, 'own_after': 24, 'dead_fall': 64}

# Constants of the offset optimizer estimate
SPACING = 16
DIST_MAX = 8191
RATIO_MAX = 32767
RATIO_FRAC = 12
SPAN_MAX = 2047
RECIP = np.array([((1 << 21) + m) // (2 * m) for m in range(128, 256)], dtype=np.int64)

MODES = (
    ('before', 'before the first edge only'),
    ('after', 'before, and after merged clusters'),
    ('extrapolate', 'before and after, extrapolated'),
)
RULE = ('rtl', 'as qd_sample and qd_offset do it')


def rtl_estimate(offsets, duty, weights, sampling=RTL_SAMPLING, **kw):
    """Estimate of the offset optimizer, in amperes, for trailing-edge pulses.

    Clusters, sample clocks and bounding edges follow the sampling unit, and the run
    extension uses the integer arithmetic of the offset optimizer. The total current is
    quantized to one current LSB per sample.
    """
    _, points, slopes, current = osw.waveform(offsets, duty, weights, **kw)
    rows, count = offsets.shape
    lead = sampling['lead']
    own_after = sampling['own_after']
    dead_fall = max(sampling['dead_fall'], 16)
    period_fine = 16 * P

    # Place the edges in fine steps, rise then fall
    on = offsets % P
    off = on + duty * P
    off = np.where(off >= P, off - P, off)
    fine = np.floor(np.concatenate([on, off], axis=1) * 16).astype(np.int64) % period_fine
    fall = np.concatenate([np.zeros_like(on, dtype=bool), np.ones_like(off, dtype=bool)], axis=1)
    order = np.argsort(fine, axis=1, kind='stable')
    fine = np.take_along_axis(fine, order, axis=1)
    fall = np.take_along_axis(fall, order, axis=1)
    edges = fine.shape[1]

    # Start after the widest gap, where the clusters of the steady state begin
    gap = np.diff(np.concatenate([fine, fine[:, :1] + period_fine], axis=1), axis=1)
    start = (np.argmax(gap, axis=1) + 1) % edges
    index = (start[:, None] + np.arange(edges)[None, :]) % edges
    fine = np.take_along_axis(fine, index, axis=1) + np.where(index < start[:, None], period_fine, 0)
    fall = np.take_along_axis(fall, index, axis=1)
    coarse = fine >> 4
    instant = coarse - lead
    ending = coarse + own_after + 1 + np.where(fall, ((fine & 15) + dead_fall) >> 4, 0)

    def code_at(clock):
        amps = osw._value_at(points, slopes, current, clock.astype(float)[:, None])[:, 0]
        return np.floor(amps / SUM_LSB + 0.5).astype(np.int64)

    # Group the instants into clusters
    opens = np.zeros((rows, edges), dtype=bool)
    first = np.zeros((rows, edges), dtype=np.int64)
    last_end = np.zeros((rows, edges), dtype=np.int64)
    open_at = np.full(rows, np.iinfo(np.int64).min // 2)
    run_end = np.zeros(rows, dtype=np.int64)
    for j in range(edges):
        opening = instant[:, j] >= open_at + SPACING
        opens[:, j] = opening
        open_at = np.where(opening, instant[:, j], open_at)
        run_end = np.where(opening, ending[:, j], np.maximum(run_end, ending[:, j]))
        first[:, j] = open_at
        last_end[:, j] = run_end

    high = np.full(rows, np.iinfo(np.int64).min)
    low = np.full(rows, np.iinfo(np.int64).max)

    def fold(value, mask):
        nonlocal high, low
        high = np.where(mask, np.maximum(high, value), high)
        low = np.where(mask, np.minimum(low, value), low)

    for j in range(edges):
        # Before-sample of an opening instant
        fold(code_at(instant[:, j]), opens[:, j])

        # After-sample of the last instant of a cluster, and the run that follows it
        closes = opens[:, j + 1] if j + 1 < edges else np.ones(rows, dtype=bool)
        nxt = j + 1 if j + 1 < edges else 0
        wrap = 0 if j + 1 < edges else P
        next_open = instant[:, nxt] + wrap
        next_edge = fine[:, nxt] + 16 * wrap
        after_at = np.maximum(last_end[:, j], first[:, j] + SPACING)
        taken = closes & (next_open > after_at + SPACING - 1)
        after_code = code_at(after_at)
        fold(after_code, taken)

        before_code = code_at(next_open)
        span = next_open - after_at
        usable = taken & (span >= SPACING) & (span <= SPAN_MAX)
        span = np.clip(span, SPACING, SPAN_MAX)
        left = np.clip(16 * after_at - fine[:, j], 0, DIST_MAX)
        right = np.clip(next_edge - 16 * next_open, 0, DIST_MAX)
        msb = np.floor(np.log2(span)).astype(np.int64)
        mant = np.where(msb >= 7, span >> np.maximum(msb - 7, 0), span << np.maximum(7 - msb, 0))
        recip = RECIP[mant - 128]
        left_ratio = np.minimum((left * recip) >> (msb + 5), RATIO_MAX)
        right_ratio = np.minimum((right * recip) >> (msb + 5), RATIO_MAX)
        diff = before_code - after_code
        fold(after_code - ((diff * left_ratio) >> RATIO_FRAC), usable)
        fold(before_code + ((diff * right_ratio) >> RATIO_FRAC), usable)

    return np.minimum(high - low, 65535) * SUM_LSB


def metric_for(mode, duty, weights, sampling):
    if mode == RULE[0]:
        return lambda o: rtl_estimate(o, duty, weights)
    return lambda o: osw.estimate(o, duty, weights, mode=mode, sampling=sampling)


def estimate_outcome(mask, duty, weights, best_true, mode, sampling):
    """True ripple where the estimate is at its minimum, exactly and within one current LSB."""
    count = len(pm.phases(mask))
    metric = metric_for(mode, duty, weights, sampling)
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
    for name, _ in (RULE,) + MODES:
        outcome[name] = estimate_outcome(mask, duty, weights, best_true, name, sampling)
    if verbose:
        print(f'  brute-force minimum {best_true:.3f} A at offsets '
              + ', '.join(f'{x:g}' for x in outcome['true_offsets']))
        for name, label in (RULE,) + MODES:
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
    print('  duty      true   ' + '  '.join(f'{name:>11}' for name, _ in (RULE,) + MODES))
    for duty in (0.24, 0.245, 0.25, 0.2525, 0.255, 0.26, 0.265):
        true = osw.true_ripple(offsets, duty, weights)[0]
        read = [metric_for(name, duty, weights, sampling)(offsets)[0] for name, _ in (RULE,) + MODES]
        print(f'  {duty * 100:6.2f}%  {true:6.3f}  ' + '  '.join(f'{value:11.3f}' for value in read))


# Shed cases of the trial budget: name, mask, duty, input voltage
DESCENT_CASES = (
    ('shed_to_four', 0x0F, 0.25, 48.0),
    ('shed_to_five', 0x1F, 0.25, 48.0),
    ('shed_to_four_40v', 0x0F, 0.30, 40.0),
)
BUDGET_PERIODS = 300


def descent_case(name, mask, duty, vin):
    """Trials of the descent from the even bank until the true ripple is within the target."""
    settings = pm.DESCENT
    period_count = pm.trial_periods(settings['settle'], settings['measure'])
    budget = BUDGET_PERIODS // period_count
    active = pm.phases(mask)
    weights = pm.slope_weights(mask)
    count = len(active)
    bank = {k: (i * 65536 + count // 2) // count for i, k in enumerate(active)}
    on_time = int(duty * pm.FINE_STEPS * P)

    def clocks(offsets):
        return np.array([[offsets[k] * P / 65536.0 for k in active]])

    def estimate(offsets):
        return int(round(rtl_estimate(clocks(offsets), duty, weights, vin=vin)[0] / SUM_LSB))

    minimum, _ = osw.min_ripple(mask, duty, vin)
    history = pm.descend(estimate, active, bank, on_time, budget, settings)
    ratios = [osw.true_ripple(clocks(offsets), duty, weights, vin=vin)[0] / minimum for offsets in history]
    reached = next((index + 1 for index, ratio in enumerate(ratios) if ratio <= TARGET), None)
    text = f'after {reached} trials' if reached else f'not within {budget} trials'
    print(f'  {name}: mask 0x{mask:02X}, duty {duty:g}, {vin:g} V, bank {ratios[0]:.3f} times the '
          f'minimum {minimum:.3f} A, within 10% {text}, {ratios[-1]:.3f} times after {budget} trials')
    print('    accepted offsets ' + ', '.join(str(history[-1][k]) for k in active))
    return reached is not None


def main():
    parser = argparse.ArgumentParser(description='Check the edge-sampled ripple estimate against a brute-force sweep')
    parser.add_argument('--mask', type=lambda text: int(text, 0), default=0x0F)
    parser.add_argument('--duty', type=float, default=0.25)
    parser.add_argument('--all-masks', action='store_true', help='also run every four-phase mask')
    parser.add_argument('--sensitivity', action='store_true',
                        help='also sweep the lead and blanking of the simpler variants')
    parser.add_argument('--require', choices=[name for name, _ in (RULE,) + MODES], default=RULE[0],
                        help='estimate whose miss fails the check')
    args = parser.parse_args()

    sampling = dict(osw.SAMPLING)
    print(f'ripple check: mask 0x{args.mask:02X}, duty {args.duty:g}')
    print(f'  rule {RULE[0]}: iph_lead {RTL_SAMPLING["lead"]}, own_after {RTL_SAMPLING["own_after"]} clocks, '
          f'dead_fall {RTL_SAMPLING["dead_fall"]} fine steps, clusters of {SPACING} clocks')
    print(f'  variants: lead {sampling["lead"]:g}, blank {sampling["blank"]:g}, '
          f'merge below {sampling["merge"]:g} clocks')
    main_result = check_mask(args.mask, args.duty, sampling)

    print('weakness of the single sample per merged cluster')
    weakness(args.mask, sampling)

    weights = pm.slope_weights(args.mask)
    sweep = ((0.0, 0.0), (2.0, 8.0), (4.0, 16.0), (12.0, 32.0)) if args.sensitivity else ()
    if sweep:
        print('sensitivity of the variants to lead and blanking (worst ratio per mode)')
    for lead, blank in sweep:
        varied = dict(sampling, lead=lead, blank=blank)
        ratios = [estimate_outcome(args.mask, args.duty, weights, main_result['true_min'], name, varied)['ratio']
                  for name, _ in MODES]
        print(f'  lead {lead:4g} blank {blank:4g}: ' + '  '.join(f'{name} {r:.3f}' for (name, _), r in zip(MODES, ratios)))

    if args.all_masks:
        print('every four-phase mask')
        print('  mask  true min  ' + '  '.join(f'{name:>11}' for name, _ in (RULE,) + MODES))
        for mask in range(64):
            if bin(mask).count('1') != 4:
                continue
            item = check_mask(mask, args.duty, sampling, verbose=False)
            print(f'  0x{mask:02X}  {item["true_min"]:8.3f}  '
                  + '  '.join(f'{item[name]["ratio"]:11.3f}' for name, _ in (RULE,) + MODES))

    for name, label in (RULE,) + MODES:
        ok = main_result[name]['ratio'] <= TARGET
        print(f'estimate sampled {label}: {"meets" if ok else "misses"} the 10% target')
    ok = main_result[args.require]['ratio'] <= TARGET
    print(f'ripple check {"passed" if ok else "FAILED"}: estimate {args.require}, worst ratio '
          f'{main_result[args.require]["ratio"]:.3f} against {TARGET:.2f}')

    settings = pm.DESCENT
    period_count = pm.trial_periods(settings['settle'], settings['measure'])
    print(f'descent from the even bank: settle {settings["settle"]}, measure {settings["measure"]}, '
          f'{period_count} periods a trial, {BUDGET_PERIODS // period_count} trials in {BUDGET_PERIODS} periods')
    reached = [descent_case(*case) for case in DESCENT_CASES]
    missed = [case[0] for case, done in zip(DESCENT_CASES, reached) if not done]
    print(f'descent check {"FAILED" if missed else "passed"}: '
          + (', '.join(missed) + ' outside 10% within the budget' if missed else 'every case within 10%'))
    return 0 if ok and not missed else 1


if __name__ == '__main__':
    sys.exit(main())
