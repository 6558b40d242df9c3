#!/usr/bin/env python3
# Brute-force phase offset sweep

import argparse
import itertools
import os
import sys

# Keep BLAS on one thread, the matrices are tiny
os.environ.setdefault('OPENBLAS_NUM_THREADS', '1')
os.environ.setdefault('OMP_NUM_THREADS', '1')

import numpy as np

import plant_model as pm

P = float(pm.PERIOD_CLOCKS)
CHUNK = 100000

# Current sampling assumed by the estimate, in clocks
SAMPLING = {'lead': 8.0, 'blank': 24.0, 'merge': 16.0}


def waveform(offsets, duty, weights, vin=pm.VIN_NOM, vout=None):
    """Total current of each offset row at its breakpoints.

    Offsets are in clocks with one column per active phase. The total current is piecewise
    linear with slope sum(w_k (v_k - vout)), so its extremes lie at the edges.
    Returns sorted edge times, breakpoint times, segment slopes (A per clock) and currents.
    """
    vout = duty * vin if vout is None else vout
    rows, count = offsets.shape
    on = offsets % P
    off = on + duty * P
    wrap = off > P
    off = np.where(wrap, off - P, off)
    times = np.concatenate([on, off], axis=1)
    step = np.broadcast_to(weights * vin * pm.T_CLK, (rows, count))
    delta = np.concatenate([step, -step], axis=1)
    start = (wrap * weights * vin).sum(axis=1) * pm.T_CLK - weights.sum() * vout * pm.T_CLK
    order = np.argsort(times, axis=1, kind='stable')
    times = np.take_along_axis(times, order, axis=1)
    delta = np.take_along_axis(delta, order, axis=1)
    points = np.concatenate([np.zeros((rows, 1)), times, np.full((rows, 1), P)], axis=1)
    slopes = np.concatenate([start[:, None], start[:, None] + np.cumsum(delta, axis=1)], axis=1)
    current = np.concatenate([np.zeros((rows, 1)), np.cumsum(slopes * np.diff(points, axis=1), axis=1)], axis=1)
    return times, points, slopes, current


def true_ripple(offsets, duty, weights, **kw):
    _, _, _, current = waveform(offsets, duty, weights, **kw)
    return current.max(axis=1) - current.min(axis=1)


def _value_at(points, slopes, current, when):
    when = when % P
    index = (points[:, None, 1:-1] <= when[:, :, None]).sum(axis=-1)
    base = np.take_along_axis(points, index, axis=1)
    return np.take_along_axis(current, index, axis=1) + np.take_along_axis(slopes, index, axis=1) * (when - base)


def _next_start(first):
    """Index of the next cluster start after each edge, circularly."""
    rows, count = first.shape
    index = np.arange(count)
    result = np.full((rows, count), -1)
    for shift in range(count, 0, -1):
        ahead = (index + shift) % count
        result = np.where(np.take_along_axis(first, np.broadcast_to(ahead, (rows, count)), axis=1), ahead, result)
    return result


def estimate(offsets, duty, weights, mode='before', sampling=SAMPLING, **kw):
    """Peak-to-peak of the total current sampled at the edge clusters.

    Edges closer than the merge distance form one cluster. Modes:
    before       one sample at the lead before each cluster's first edge
    after        also one sample once the blanking after the last edge of a merged cluster ends
    extrapolate  samples before and after every cluster, and each straight run between two
                 clusters extended from its two samples to its end edges
    """
    times, points, slopes, current = waveform(offsets, duty, weights, **kw)
    gap_next = np.diff(np.concatenate([times, times[:, :1] + P], axis=1), axis=1)
    gap_prev = np.roll(gap_next, 1, axis=1)
    first = gap_prev >= sampling['merge']
    last = gap_next >= sampling['merge']
    at_before = times - sampling['lead']
    at_after = times + sampling['blank']
    before = _value_at(points, slopes, current, at_before)
    after = _value_at(points, slopes, current, at_after)
    if mode == 'before':
        picks = [(before, first)]
    elif mode == 'after':
        picks = [(before, first), (after, last & ~first)]
    else:
        start = _next_start(first)
        ahead = np.take_along_axis(at_before, np.maximum(start, 0), axis=1)
        ahead = np.where(ahead < at_after, ahead + P, ahead)
        span = ahead - at_after
        usable = last & (start >= 0) & (span > 0)
        slope = (np.take_along_axis(before, np.maximum(start, 0), axis=1) - after) / np.where(usable, span, 1.0)
        left = np.where(usable, after - slope * sampling['blank'], after)
        right = np.where(usable, after + slope * (span + sampling['lead']), after)
        picks = [(before, first), (left, last), (right, last)]
    top = np.max([np.where(mask, value, -np.inf).max(axis=1) for value, mask in picks], axis=0)
    bottom = np.min([np.where(mask, value, np.inf).min(axis=1) for value, mask in picks], axis=0)
    # A ring of edges with no gap anywhere has no cluster start, read it as unmeasured
    return np.where(np.isfinite(top), top - bottom, np.inf)


def _evaluate(metric, free):
    count = free.shape[1] + 1
    result = np.empty(len(free))
    for begin in range(0, len(free), CHUNK):
        part = free[begin:begin + CHUNK]
        offsets = np.concatenate([np.zeros((len(part), 1)), part], axis=1)
        result[begin:begin + CHUNK] = metric(offsets)
    return result


def search(metric, count, coarse=None, keep=12, final=1.0 / pm.FINE_STEPS):
    """Minimize a metric over offsets with the first active phase at zero.

    A full grid at the coarse step is followed by finer local grids around the best distinct
    points, down to one fine step. Returns every evaluated point and its value.
    """
    dims = count - 1
    if dims == 0:
        free = np.zeros((1, 0))
        return free, _evaluate(metric, free)
    if coarse is None:
        coarse = max(1.0, np.ceil(P / (2e6 ** (1.0 / dims))))
    axis = np.arange(0.0, P, coarse)
    free = np.array(list(itertools.product(axis, repeat=dims)))
    values = _evaluate(metric, free)
    seen_points, seen_values = [free], [values]
    centers = free[np.argsort(values, kind='stable')[:keep]]
    step = coarse
    while step > final:
        span = step
        step = max(final, step / 4.0)
        local = np.arange(-span, span + 1e-9, step)
        offsets = np.array(list(itertools.product(local, repeat=dims)))
        trial = (centers[:, None, :] + offsets[None, :, :]).reshape(-1, dims) % P
        trial = np.unique(np.round(trial * pm.FINE_STEPS) / pm.FINE_STEPS, axis=0)
        values = _evaluate(metric, trial)
        seen_points.append(trial)
        seen_values.append(values)
        centers = trial[np.argsort(values, kind='stable')[:keep]]
    return np.concatenate(seen_points), np.concatenate(seen_values)


def min_ripple(mask, duty, vin=pm.VIN_NOM, vout=None):
    """Brute-force minimum of the peak-to-peak total current for an active mask and duty.

    Returns the ripple in amperes and the offsets in clocks (zero for inactive phases).
    """
    weights = pm.slope_weights(mask)
    active = pm.phases(mask)
    points, values = search(lambda o: true_ripple(o, duty, weights, vin=vin, vout=vout), len(active))
    best = int(np.argmin(values))
    offsets = np.zeros(pm.NUM_PHASES)
    offsets[active[1:]] = points[best]
    return float(values[best]), offsets


def main():
    parser = argparse.ArgumentParser(description='Minimum output current ripple over phase offsets')
    parser.add_argument('--mask', type=lambda text: int(text, 0), default=0x0F)
    parser.add_argument('--duty', type=float, default=0.25)
    parser.add_argument('--vin', type=float, default=pm.VIN_NOM)
    args = parser.parse_args()
    print(f'sweeping mask 0x{args.mask:02X} at duty {args.duty:g}, {args.vin:g} V')
    ripple, offsets = min_ripple(args.mask, args.duty, args.vin)
    print(f'minimum peak-to-peak total current {ripple:.4f} A')
    print('offsets (clocks): ' + ', '.join(f'{x:.4f}' for x in offsets))
    return 0


if __name__ == '__main__':
    sys.exit(main())
