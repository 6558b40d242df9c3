#!/usr/bin/env python3
# Voltage loop response model

import argparse
import bisect
import json
import os
import re
import sys

# Keep BLAS on one thread, the matrices are tiny
os.environ.setdefault('OPENBLAS_NUM_THREADS', '1')
os.environ.setdefault('OMP_NUM_THREADS', '1')

import numpy as np
from scipy.linalg import expm

import plant_model as pm

FS = pm.F_CLK / (pm.PERIOD_CLOCKS / pm.GRID_POINTS)
TS = 1.0 / FS
GRID_STEP = pm.PERIOD_CLOCKS // pm.GRID_POINTS
PLANT_GAIN = (pm.ERR_FRAC / pm.VOUT_LSB) / pm.DUTY_ONE

# Error of the compensator: the newest 12 clean codes summed, e = (12 vref - 256 S) >>> 3
WINDOW = pm.GRID_POINTS
ERR_SHIFT = 3
ERR_SCALE = WINDOW / (1 << ERR_SHIFT)
ERR_LIMIT = (1 << 17) - 1

# Dead band of the filter error, half a code
DEAD_BAND = 192


def dead_band(error):
    """Part of a window error outside the band of half a code on either side of zero."""
    if error > DEAD_BAND:
        return error - DEAD_BAND
    if error < -DEAD_BAND:
        return error + DEAD_BAND
    return 0


# Loop timing assumed by the model, in clocks
TIMING = {
    'adc_latency': 40,
    'path': 15,
    'grid_pos': 50,
    'update_lead': 48,
}

# Duty clamp of the model, in duty LSB (PWM_DUTY_LIM reset value)
DUTY_LIMITS = (0, 45875)

GEN_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'gen')


def even_offsets(mask, period=pm.PERIOD_CLOCKS):
    active = pm.phases(mask)
    offsets = [0.0] * pm.NUM_PHASES
    for rank, k in enumerate(active):
        offsets[k] = rank * period / len(active)
    return offsets


def vref_code(volts):
    """CMP_VREF value for a target voltage, Vout codes with 8 fraction bits."""
    return int(np.floor(volts / pm.VOUT_LSB * pm.ERR_FRAC + 0.5))


def window_error(vref, codes):
    """Filter error from the reference code and the newest 12 codes, as the block forms it."""
    value = dead_band((WINDOW * vref - pm.ERR_FRAC * int(sum(codes))) >> ERR_SHIFT)
    return max(-ERR_LIMIT - 1, min(ERR_LIMIT, value))


def update_sources(mask=0x3F, timing=TIMING):
    """Clocks from its grid sample to each period start of a master period, with even offsets."""
    ready = timing['adc_latency'] + timing['path']
    count = len(pm.phases(mask))
    delays = []
    for rank in range(count):
        start = rank * pm.PERIOD_CLOCKS // count + pm.PERIOD_CLOCKS
        newest = (start - timing['update_lead'] - ready - timing['grid_pos']) // GRID_STEP
        delays.append(start - timing['grid_pos'] - newest * GRID_STEP)
    return np.array(delays, dtype=float)


def loop_delay(duty=0.25, timing=TIMING, mask=0x3F):
    """Mean delay from a Vout sample to the trailing edge it moves, in seconds."""
    return (np.mean(update_sources(mask, timing)) + duty * pm.PERIOD_CLOCKS) * pm.T_CLK


def sampled_plant(mask=0x3F, vin=pm.VIN_NOM, duty=None, timing=TIMING):
    """Averaged array sampled on the grid, with each duty sample acting at its trailing edge.

    A duty step on a trailing edge adds Vin dd T of volt-seconds at the edge, so each sample
    enters as an impulse of one grid interval of common duty at the mean edge delay. Returns
    Ad, the impulse input, the output row and the whole samples of delay.
    """
    duty = pm.VOUT_NOM / vin if duty is None else duty
    a, b, c, _ = pm.averaged_matrices(mask, vin, duty)
    count = len(pm.phases(mask))
    drive = b[:, :count].sum(axis=1)
    delay = loop_delay(duty, timing, mask) / TS
    whole = int(np.floor(delay))
    part = delay - whole
    ad = expm(a * TS)
    impulse = expm(a * (1.0 - part) * TS) @ drive * TS
    return ad, impulse, c[0], whole


def plant_response(freq, mask=0x3F, vin=pm.VIN_NOM, duty=None, timing=TIMING):
    """Sampled Vout error over common duty, in error LSB per duty LSB, before the window."""
    ad, impulse, out, whole = sampled_plant(mask, vin, duty, timing)
    z = np.exp(2j * np.pi * np.asarray(freq, dtype=float) * TS)
    size = ad.shape[0]
    systems = z[:, None, None] * np.eye(size)[None] - ad[None]
    states = np.linalg.solve(systems, np.broadcast_to(impulse, (len(z), size))[..., None])[..., 0]
    return PLANT_GAIN * (states @ out) * z ** (-whole)


def error_response(freq):
    """Window sum and scale of the error, 1.5 times the mean of 12 samples."""
    zinv = np.exp(-2j * np.pi * np.asarray(freq, dtype=float) * TS)
    return ERR_SCALE * sum(zinv ** j for j in range(WINDOW)) / WINDOW


def comp_response(b, a, freq):
    zinv = np.exp(-2j * np.pi * np.asarray(freq, dtype=float) * TS)
    return np.polyval(np.asarray(b)[::-1], zinv) / np.polyval(np.asarray(a)[::-1], zinv)


def loop_response(b, a, freq, mask=0x3F, vin=pm.VIN_NOM, duty=None, timing=TIMING):
    return plant_response(freq, mask, vin, duty, timing) * error_response(freq) * comp_response(b, a, freq)


MARGIN_FREQ = np.logspace(2, np.log10(0.4999 * FS), 6000)
_plant_cache = {}


def margins(b, a, mask=0x3F, vin=pm.VIN_NOM, duty=None):
    """Crossover (highest), phase margin (worst crossing) and gain margin in dB."""
    key = (mask, vin, duty)
    if key not in _plant_cache:
        _plant_cache[key] = plant_response(MARGIN_FREQ, mask, vin, duty) * error_response(MARGIN_FREQ)
    freq = MARGIN_FREQ
    loop = _plant_cache[key] * comp_response(b, a, freq)
    mag = np.abs(loop)
    phase = np.angle(loop, deg=True)
    cross = np.where(np.diff(np.sign(mag - 1.0)) != 0)[0]
    if len(cross) == 0:
        return None, None, None
    pmargin = min(180.0 - abs(phase[k]) for k in cross)
    turn = np.where(np.diff(np.sign(np.sin(np.radians(phase)))) != 0)[0]
    gains = [-20 * np.log10(mag[k]) for k in turn if np.cos(np.radians(phase[k])) < 0]
    return freq[cross[-1]], pmargin, (min(gains) if gains else 99.0)


def closed_loop(b, a, mask=0x3F, vin=pm.VIN_NOM, duty=None, timing=TIMING, reference=False):
    """Sampled closed loop x' = m x + n i_load, Vout deviation = out x + feed i_load.

    The state holds the plant, the duty delay line, the 11 older window codes, three errors and
    three duties. The load is held over each grid interval. With reference, the input is a step
    of the reference in volts instead of the load.
    """
    duty = pm.VOUT_NOM / vin if duty is None else duty
    ad, impulse, out, whole = sampled_plant(mask, vin, duty, timing)
    cont, inputs, _, _ = pm.averaged_matrices(mask, vin, duty)
    plant = ad.shape[0]
    aug = np.zeros((plant + 1, plant + 1))
    aug[:plant, :plant] = cont
    aug[:plant, plant] = inputs[:, -1]
    held = expm(aug * TS)[:plant, plant]
    start_window = plant + whole
    start_err = start_window + WINDOW - 1
    start_u = start_err + 3
    size = start_u + 3

    # Form the sensed error, the window error and the duty as rows of the state and the load
    sensed = np.zeros(size + 1)
    sensed[:plant] = -PLANT_GAIN * out
    sensed[size] = PLANT_GAIN if reference else PLANT_GAIN * pm.ESR
    err = sensed.copy()
    err[start_window:start_err] += 1.0
    err *= ERR_SCALE / WINDOW
    duty_row = b[0] * err
    duty_row[start_err:start_err + 3] += b[1:4]
    duty_row[start_u:start_u + 3] -= a[1:4]

    m = np.zeros((size, size + 1))
    m[:plant, :plant] = ad
    if not reference:
        m[:plant, size] = held
    if whole == 0:
        m[:plant] += np.outer(impulse, duty_row)
    else:
        m[:plant, plant + whole - 1] = impulse
        m[plant] = duty_row
        for i in range(1, whole):
            m[plant + i, plant + i - 1] = 1.0
    m[start_window] = sensed
    for i in range(1, WINDOW - 1):
        m[start_window + i, start_window + i - 1] = 1.0
    m[start_err] = err
    m[start_err + 1, start_err] = 1.0
    m[start_err + 2, start_err + 1] = 1.0
    m[start_u] = duty_row
    m[start_u + 1, start_u] = 1.0
    m[start_u + 2, start_u + 1] = 1.0
    out_row = np.zeros(size)
    out_row[:plant] = out
    return m[:, :size], m[:, size], out_row, 0.0 if reference else -pm.ESR


def closed_loop_radius(b, a, mask=0x3F, vin=pm.VIN_NOM, duty=None, timing=TIMING):
    """Largest closed-loop pole radius of the sampled loop."""
    return float(np.max(np.abs(np.linalg.eigvals(closed_loop(b, a, mask, vin, duty, timing)[0]))))


def slowest_pole(b, a, mask=0x3F, vin=pm.VIN_NOM, duty=None, timing=TIMING, share=0.01):
    """Slowest closed-loop pole that carries a share of a reference step into Vout.

    The differential modes of the array barely reach Vout under a common duty, and their winding
    time constant (about 0.7 ms) would otherwise hide the compensator's own slow pole. Returns the
    pole radius and its time constant in seconds.
    """
    m, n, out, _ = closed_loop(b, a, mask, vin, duty, timing, reference=True)
    poles, right = np.linalg.eig(m)
    left = np.linalg.inv(right)
    # A bank whose b coefficients sum to zero leaves a pole at z = 1, which always counts
    with np.errstate(divide='ignore', invalid='ignore'):
        weight = (out @ right) * (left @ n) / (1.0 - poles)
    if not np.all(np.isfinite(weight)):
        return 1.0, float('inf')
    total = abs(np.sum(weight))
    radius = max(abs(p) for p, w in zip(poles, weight) if abs(w) > share * total)
    return float(radius), float(-TS / np.log(radius)) if radius < 1.0 else float('inf')


def reference_step(b, a, mask=0x3F, vin=pm.VIN_NOM, duty=None, codes=30, band_codes=1.0,
                   after_us=600.0, timing=TIMING):
    """Vout after a reference step on the sampled linear loop: overshoot and time to stay within
    band_codes of the new reference."""
    m, n, out, _ = closed_loop(b, a, mask, vin, duty, timing, reference=True)
    step = codes * pm.VOUT_LSB
    x = np.zeros(m.shape[0])
    vout = []
    for _ in range(int(after_us * 1e-6 / TS)):
        vout.append(out @ x)
        x = m @ x + n * step
    vout = np.array(vout)
    outside = np.where(np.abs(vout - step) > band_codes * pm.VOUT_LSB)[0]
    return {'overshoot': float(max(0.0, vout.max() - step)),
            'settle': (outside[-1] + 1) * TS if len(outside) else 0.0,
            'final': float(vout[-1])}


def linear_step(b, a, i0=10.0, i1=50.0, slew=100.0, vin=pm.VIN_NOM, vref=pm.VOUT_NOM, mask=0x3F,
                after_us=60.0, duty=None):
    """Load step on the sampled linear loop: deviation and time to stay within 1%, without ripple."""
    m, n, out, feed = closed_loop(b, a, mask, vin, duty)
    x = np.zeros(m.shape[0])
    ramp = abs(i1 - i0) / (slew * 1e6)
    dev = []
    for k in range(int(after_us * 1e-6 / TS)):
        load = (i1 - i0) * min(1.0, k * TS / ramp)
        dev.append(out @ x + feed * load)
        x = m @ x + n * load
    dev = np.abs(np.array(dev))
    outside = np.where(dev > 0.01 * vref)[0]
    return {'deviation': float(dev.max()), 'settle': (outside[-1] + 1) * TS if len(outside) else 0.0}


def load_banks(path=None):
    path = path or os.path.join(GEN_DIR, 'comp_coeffs.json')
    with open(path) as handle:
        data = json.load(handle)
    banks = []
    for bank in data['banks']:
        banks.append({
            'b': np.array(bank['b_code'], dtype=float) / pm.COEF_ONE,
            'a': np.r_[1.0, np.array(bank['a_code'], dtype=float) / pm.COEF_ONE],
            'duty_min': DUTY_LIMITS[0],
            'duty_max': DUTY_LIMITS[1],
        })
    return banks


def steady_state(vin=pm.VIN_NOM, iload=30.0, vref=pm.VOUT_NOM, mask=0x3F, offsets=None,
                 dead_rise=0.0, dead_fall=0.0, temp=pm.T_AMBIENT, balance=True, lead=8.0,
                 timing=TIMING):
    """Per-phase duties at which the mean grid sample equals vref.

    With balance, the duties also equalize the mean of each phase's valley and peak samples.
    Dead times and the current sample lead are in clocks.
    """
    offsets = even_offsets(mask) if offsets is None else offsets
    active = pm.phases(mask)
    grid = timing['grid_pos'] + GRID_STEP * np.arange(pm.GRID_POINTS)
    guess = [None]

    def run(duties):
        full = np.zeros(pm.NUM_PHASES)
        full[active] = duties
        state = pm.PeriodicState(mask, full, offsets, vin, iload, dead_rise, dead_fall, temp,
                                 guess=guess[0])
        guess[0] = state.x0
        return state

    def sensed(state, duties):
        mids = []
        for rank, k in enumerate(active):
            start = offsets[k]
            valley = state.at(start - dead_rise - lead)[rank]
            peak = state.at(start + duties[rank] * pm.PERIOD_CLOCKS - lead)[rank]
            mids.append(0.5 * (valley + peak))
        return np.array(mids)

    def residual(duties):
        state = run(duties)
        out = [np.mean([state.vout(t) for t in grid]) - vref]
        if balance:
            mids = sensed(state, duties)
            out.extend(list(mids[1:] - mids[0]))
        return np.array(out)

    # Solve by Newton steps, halved while the residual grows. The residual bends where a winding
    # starts to open in a dead time.
    duties = np.full(len(active), (vref + iload * 3e-3 / len(active)) / vin)
    base = residual(duties)
    for _ in range(20):
        if np.max(np.abs(base)) < 1e-7:
            break
        if balance:
            jac = np.empty((len(active), len(active)))
            for j in range(len(active)):
                probe = duties.copy()
                probe[j] += 1e-6
                jac[:, j] = (residual(probe) - base) / 1e-6
            delta = np.linalg.solve(jac, base)
        else:
            delta = base[0] / ((residual(duties + 1e-6)[0] - base[0]) / 1e-6)
        scale = 1.0
        while True:
            trial = duties - scale * delta
            trial_base = residual(trial)
            if np.max(np.abs(trial_base)) < np.max(np.abs(base)) or scale < 1e-3:
                break
            scale *= 0.5
        duties, base = trial, trial_base
    if np.max(np.abs(base)) > 1e-6:
        raise RuntimeError('steady state did not converge')
    state = run(duties)
    vgrid = np.array([state.vout(t) for t in grid])

    # The loop moves the on-time between the fine steps on either side of the duty, so the duty
    # codes in use gather at the lowest code that reaches the upper step
    fine = pm.PERIOD_CLOCKS * pm.FINE_STEPS
    in_use = np.ceil(np.mean(duties) * fine) * pm.DUTY_ONE / fine
    return {
        'phases': active,
        'duty': duties,
        'duty_code': duties * pm.DUTY_ONE,
        'mean_duty_code': float(np.mean(duties) * pm.DUTY_ONE),
        'code_in_use': float(in_use),
        'currents': state.mean_currents(),
        'open_clocks': state.open_clocks(),
        'vout_mean': state.mean_vout(),
        'vout_grid': vgrid,
        'lsb_per_code': pm.VOUT_LSB / vin * pm.DUTY_ONE,
    }


class SwitchedLoop:
    """Clock-by-clock switched simulation of the array under the floating-point loop."""

    def __init__(self, bank, mask=0x3F, vin=pm.VIN_NOM, vref=pm.VOUT_NOM, offsets=None,
                 quantize=True, timing=TIMING):
        self.bank = bank
        self.mask = mask
        self.active = pm.phases(mask)
        self.vin = vin
        self.vref = vref
        self.offsets = np.array(even_offsets(mask) if offsets is None else offsets)[self.active]
        self.quantize = quantize
        self.timing = timing
        count = len(self.active)
        a, b, _, _ = pm.averaged_matrices(mask, vin, pm.VOUT_NOM / vin)
        aug = np.zeros((count + 1 + count + 1, count + 1 + count + 1))
        aug[:count + 1, :count + 1] = a
        aug[:count + 1, count + 1:] = b
        step = expm(aug * pm.T_CLK)
        self.ad = step[:count + 1, :count + 1]
        self.bd = step[:count + 1, count + 1:]

    def error(self, window):
        """Window error in 1/256 code, exact in the quantized run."""
        if self.quantize:
            return float(window_error(vref_code(self.vref), window))
        return ERR_SCALE * pm.ERR_FRAC * (self.vref / pm.VOUT_LSB - np.mean(window))

    def run(self, load, clocks, start_duty, start_state):
        count = len(self.active)
        period = pm.PERIOD_CLOCKS
        x = start_state.copy()
        b, a = self.bank['b'], self.bank['a']
        u_hist = [start_duty * pm.DUTY_ONE] * 3
        e_hist = [0.0] * 3
        window = []
        ready = []
        newest = start_duty * pm.DUTY_ONE
        duty = np.full(count, start_duty)
        pending = duty.copy()
        vout = np.zeros(clocks)
        latency = self.timing['adc_latency'] + self.timing['path']
        for n in range(clocks):
            iload = load(n)
            v = x[count] + pm.ESR * (x[:count].sum() - iload)
            vout[n] = v

            # Sample the grid and form the window error
            if (n - self.timing['grid_pos']) % GRID_STEP == 0:
                code = np.clip(np.round(v / pm.VOUT_LSB), 0, 4095) if self.quantize else v / pm.VOUT_LSB
                window = [code] * WINDOW if not window else [code] + window[:WINDOW - 1]
                err = self.error(window)
                u = b[0] * err + sum(b[j + 1] * e_hist[j] for j in range(3))
                u -= sum(a[j + 1] * u_hist[j] for j in range(3))
                u = min(max(u, self.bank['duty_min']), self.bank['duty_max'])
                e_hist = [err] + e_hist[:2]
                u_hist = [u] + u_hist[:2]
                ready.append((n + latency, u))
            while ready and ready[0][0] <= n:
                newest = ready.pop(0)[1]

            # Load duties at update points and apply gates
            rel = (n - self.offsets) % period
            for k in range(count):
                if rel[k] == period - self.timing['update_lead']:
                    pending[k] = (np.floor(newest + 0.5) if self.quantize else newest) / pm.DUTY_ONE
                if rel[k] == 0:
                    duty[k] = pending[k]
            on = np.floor(duty * period * pm.FINE_STEPS) / pm.FINE_STEPS if self.quantize else duty * period
            frac = np.clip(on - rel, 0.0, 1.0)
            drive = np.r_[frac, iload]
            x = self.ad @ x + self.bd @ drive
        return vout


def step_response(bank, i0=10.0, i1=50.0, slew=100.0, vin=pm.VIN_NOM, vref=pm.VOUT_NOM, mask=0x3F,
                  before_us=20.0, after_us=60.0, quantize=True):
    """Vout after a load step from i0 to i1 at slew A/us: deviation and time to stay within 1%."""
    state = steady_state(vin, i0, vref, mask, balance=False)
    loop = SwitchedLoop(bank, mask, vin, vref, quantize=quantize)
    ps = pm.PeriodicState(mask, np.r_[[state['duty'][0]] * pm.NUM_PHASES], even_offsets(mask), vin, i0)
    start = ps.at(0.0)
    t_step = int(before_us * 1e-6 / pm.T_CLK)
    ramp = abs(i1 - i0) / (slew * 1e6) / pm.T_CLK

    def load(n):
        if n < t_step:
            return i0
        return i0 + (i1 - i0) * min(1.0, (n - t_step) / ramp)

    clocks = t_step + int(after_us * 1e-6 / pm.T_CLK)
    vout = loop.run(load, clocks, state['duty'][0], start)
    after = vout[t_step:]
    deviation = np.max(np.abs(after - vref))
    outside = np.where(np.abs(after - vref) > 0.01 * vref)[0]
    settle = (outside[-1] + 1) * pm.T_CLK if len(outside) else 0.0
    return {
        'time': (np.arange(clocks) - t_step) * pm.T_CLK,
        'vout': vout,
        'deviation': deviation,
        'settle': settle,
        'final': np.mean(after[-pm.PERIOD_CLOCKS:]),
    }


# Input feed-forward: nominal Vin code, range of the code in use, and the Vin filter's escape run
VIN_NOMINAL = 3000
VIN_FLOOR = 1016
VIN_TOP = 3750
VIN_ESCAPE = 3
AUX_VIN = 0


class VinFilter:
    """Vin filter of the compensator: the newest tap carried forward by half the smaller of the
    last two steps when both point the same way. The taps are a measurement like the error
    window, so their rules are followed exactly, and only the ratio is taken in floating point."""

    def __init__(self):
        self.taps = [VIN_NOMINAL] * 3
        self.loaded = False
        self.jumps = 0

    def take(self, chan, code, tainted, hold, jump):
        if chan != AUX_VIN or tainted or hold or code in (0, 4095):
            return
        if not self.loaded:
            self.taps = [code] * 3
            self.loaded = True
            self.jumps = 0
        elif abs(code - self.taps[0]) <= jump:
            self.taps = [code] + self.taps[:2]
            self.jumps = 0
        else:
            self.jumps += 1
            if self.jumps >= VIN_ESCAPE:
                self.taps = [code] * 3
                self.jumps = 0

    def used(self, low):
        newer = self.taps[0] - self.taps[1]
        older = self.taps[1] - self.taps[2]
        trend = 0
        if (newer < 0) == (older < 0):
            trend = min(newer, older) if newer >= 0 else max(newer, older)
        value = self.taps[0] + int(trend / 2)
        low = min(max(low, VIN_FLOOR), VIN_TOP)
        return min(max(value, low), VIN_TOP)


# Distance of u from a limit within which a sample keeps the limit hold
HOLD_MARGIN = 256

# Reference feed-forward, duty LSB of u per reference LSB (1/256 Vout code)
FOLLOW_GAIN = 22370 / (1 << 20)


class FloatCompensator:
    """The compensator of doc/comp.rst with the filter in floating point.

    The window error and its dead band are integer measurements and are formed exactly, and so is
    the bumpless rewrite of a preload, which sets the history to a whole duty. The filter, its
    clamp, the limit hold and the clamped output history are floating point, with no rounding.
    """

    def __init__(self, bank):
        self.b = bank['b']
        self.a = bank['a']
        self.reset()

    def reset(self):
        self.window = []
        self.e_hist = [0.0] * 3
        self.u_hist = [0.0] * 3
        self.hold = 'none'
        self.hold_duty = 0.0

    def output(self, code, vref, duty_min, duty_max):
        """Control value u of one accepted sample from the present state, clamped to the limits
        of u, and its filter error."""
        if not self.window:
            self.window = [code] * (WINDOW - 1)
        err = float(window_error(vref, [code] + self.window))
        self.window = [code] + self.window[:WINDOW - 2]
        u = self.b[0] * err + sum(self.b[j + 1] * self.e_hist[j] - self.a[j + 1] * self.u_hist[j] for j in range(3))

        # Keep the held value while the error still points past its limit
        if self.hold == 'high' and err > 0 and u < self.hold_duty:
            u = self.hold_duty
        elif self.hold == 'low' and err < 0 and u > self.hold_duty:
            u = self.hold_duty
        if u > duty_max:
            u = float(duty_max)
        elif u < duty_min:
            u = float(duty_min)
        return u, err

    def shift(self, u, err, u_min, u_max, step=0.0):
        """Shift the histories, every output moved by the reference step of the sample. The
        outputs are clamped to the limits of the new one, as the output history holds only values
        within the present limits of u. A sample within HOLD_MARGIN of a limit leaves the state
        holding its u, except at a lower limit of 0."""
        if u + HOLD_MARGIN >= u_max:
            self.hold = 'high'
        elif u_min > 0 and u <= u_min + HOLD_MARGIN:
            self.hold = 'low'
        else:
            self.hold = 'none'
        self.hold_duty = u
        moved = [value + step for value in [u] + self.u_hist[:2]]
        self.e_hist = [err] + self.e_hist[:2]
        self.u_hist = [u_max if value > u_max else u_min if value < u_min else value
                       for value in moved]

    def rewrite(self, duty, error):
        """Preload to duty at a window error: the next output at that error is the duty."""
        err = float(max(-ERR_LIMIT - 1, min(ERR_LIMIT, dead_band(error))))
        whole = int(np.floor(float(np.sum(self.b)) * err + 0.5))
        history = max(-(1 << 17), min((1 << 17) - 1, duty - whole))
        self.e_hist = [err] * 3
        self.u_hist = [float(history)] * 3
        self.hold = 'none'


# Clocks from a sample's accept to its duty word, and the rewrite run of a preload. A preload
# sampled in clock t reaches a sample accepted in clock t + 21 or later. An earlier sample, in
# flight or accepted during the run, is computed from the old state, and the preload replaces
# its history shift at its commit.
COMP_LATENCY = 7
COMP_LATENCY_SCALED = 10
PRELOAD_RUN = 20
FLAG_REACH = 128


def error_field(text):
    """Preload error of a record, the low 18 bits as two's complement. The simulator may print the
    field with the bits of the duty above it."""
    value = int(text) & ((1 << 18) - 1)
    return value - (1 << 18) if value >> 17 else value


def read_record(path):
    """Events of a closed-loop record in clock order, and the lines it could not use."""
    events = []
    latches = []
    scaled = []
    window = None
    point = ('unknown', 0.0, 0.0)
    problems = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            field = line.split()
            if not field:
                continue
            try:
                if field[0] == 'point':
                    point = (field[1], float(field[2]), float(field[3]))
                elif field[0] == 'reset':
                    events.append((int(field[1]), 0, 'reset', ()))
                elif field[0] == 'sample':
                    clock, tag, code, vref, freeze, dmin, dmax, duty, other, follow = (
                        int(v) for v in field[1:11])
                    events.append((clock - COMP_LATENCY, 2, 'sample',
                                   (clock, tag, code, vref, freeze, dmin, dmax, duty, other, follow)))
                elif field[0] == 'preload':
                    events.append((int(field[1]), 1, 'preload', (int(field[2]), error_field(field[3]))))
                elif field[0] == 'swap':
                    events.append((int(field[1]), 1, 'swap', ()))
                elif field[0] == 'latch':
                    latches.append(tuple(int(v) for v in field[1:7]))
                elif field[0] == 'window' and len(field) == 3:
                    window = (int(field[1]), int(field[2]))
                elif field[0] == 'aux':
                    events.append((int(field[1]), 0, 'aux', tuple(int(v) for v in field[2:8])))
                elif field[0] == 'scaled':
                    scaled.append(tuple(int(v) for v in field[1:4]))
                elif field[0] == 'pin':
                    events.append((int(field[1]), 0, 'pin', (int(field[2]),)))
                else:
                    raise ValueError
            except (ValueError, IndexError):
                problems.append(f'line {number}: cannot parse "{line.strip()}"')
    events.sort(key=lambda event: (event[0], event[1]))
    return point, events, latches, scaled, window, problems


def replay(events, bank, problems):
    """Run the floating-point compensator over the record. Returns the duty words by tag, with
    the clock of their valid and whether the word was pinned, the number of preloads applied and
    the clock of the last one.

    u is clamped to the duty limits times Vu / 3000 and the duty word is u times 3000 / Vu,
    clamped to the duty limits. A Vin sample reaches the ratio of a sample accepted in the same
    clock and the limits of u of one accepted four clocks later.
    """
    comp = FloatCompensator(bank)
    vin = VinFilter()
    vin_history = [(-1, VIN_NOMINAL)]
    vin_low = 0
    pinned = False
    by_tag = {}
    pending = None
    applied = 0
    last_preload = None
    flagged = []
    fed = None

    def vin_at(clock):
        index = bisect.bisect_right(vin_history, (clock, float('inf'))) - 1
        return vin_history[max(index, 0)][1]

    for accept, _, kind, data in events:
        if kind == 'reset':
            comp.reset()
            vin = VinFilter()
            vin_history = [(accept, VIN_NOMINAL)]
            by_tag = {}
            pending = None
            fed = None
            continue
        if kind == 'aux':
            chan, code, tainted, hold, jump, vin_low = data
            vin.take(chan, code, tainted, hold, jump)
            vin_history.append((accept, vin.used(vin_low)))
            continue
        if kind == 'pin':
            pinned = bool(data[0])
            continue
        if kind == 'swap':
            problems.append(f'clock {accept}: a bank swap, which the replay does not model')
            continue
        if kind == 'preload':
            pending = (accept, data)
            continue

        # Apply a preload whose run ended before this sample, else at its commit
        clock, tag, code, vref, freeze, dmin, dmax, duty, other, follow = data
        if pending and pending[0] + PRELOAD_RUN < accept:
            comp.rewrite(*pending[1])
            applied += 1
            last_preload = pending[0]
            pending = None
        limit_vin = vin_at(accept - 4)
        ratio_vin = vin_at(accept)
        u_min = dmin * limit_vin / VIN_NOMINAL
        u_max = min(65535.0, dmax * limit_vin / VIN_NOMINAL)
        u, err = comp.output(code, vref, u_min, u_max)
        word = min(max(u * VIN_NOMINAL / ratio_vin, dmin), dmax)
        if pending:
            comp.rewrite(*pending[1])
            applied += 1
            last_preload = pending[0]
            pending = None
        elif not freeze:
            step = (vref - fed) * FOLLOW_GAIN if follow and fed is not None else 0.0
            comp.shift(u, err, u_min, u_max, step)
        fed = vref if follow else None
        if other:
            flagged.append(clock)
        by_tag.setdefault(tag, []).append((clock + COMP_LATENCY_SCALED - COMP_LATENCY, word, pinned))

    # Each word flagged by the observer must follow a recorded preload or swap within one grid
    # interval and the latency
    changes = [event[0] for event in events if event[2] in ('preload', 'swap')]
    for clock in flagged:
        if not any(clock - FLAG_REACH <= at <= clock for at in changes):
            problems.append(f'clock {clock}: a preload flag with no preload in the record')
    return by_tag, applied, last_preload


def compare_record(path, sv_log=None, bank_index=0, limit=2.0):
    """Replay the samples of a closed-loop record through the floating-point compensator and
    compare every duty latched in the steady-state window with it. Returns the number of
    failures, and prints the case result and the closing line."""
    bank = load_banks()[bank_index]
    point, events, latches, scaled, window, problems = read_record(path)
    print(f'operating point {point[0]}: {point[1]:g} V, {point[2]:g} A')
    if window is None:
        problems.append('no steady-state window in the record')

    # Replay every accepted sample from reset on, with the preloads
    samples = sum(1 for event in events if event[2] == 'sample')
    print(f'replaying {samples} accepted samples')
    by_tag, applied, last_preload = replay(events, bank, problems)
    print(f'{applied} preloads applied, the last in clock {last_preload}')
    if window and last_preload is not None and last_preload >= window[0]:
        problems.append(f'preload in clock {last_preload} inside the window')
    in_window = []
    for clock, tag, duty in scaled:
        if window and window[0] <= clock <= window[1]:
            same = [word for at, word, _ in by_tag.get(tag, []) if at == clock]
            if same:
                in_window.append(duty - same[-1])
            else:
                problems.append(f'clock {clock}: duty word of tag {tag} with no replayed sample')

    # Compare each latched duty with the floating-point duty of its sample
    worst = 0.0
    compared = 0
    over = 0
    for clock, phase, duty, tag, missed, _ in latches:
        if not window or not window[0] <= clock <= window[1]:
            continue
        if missed:
            problems.append(f'clock {clock}: phase {phase} missed its update')
            continue
        earlier = [(word, pin) for at, word, pin in by_tag.get(tag, []) if at <= clock]
        if not earlier:
            problems.append(f'clock {clock}: phase {phase} latched tag {tag} with no sample')
            continue
        if earlier[-1][1]:
            problems.append(f'clock {clock}: phase {phase} latched a pinned duty word')
            continue
        deviation = abs(duty - earlier[-1][0])
        compared += 1
        worst = max(worst, deviation)
        if deviation > limit:
            over += 1
            if over <= 10:
                print(f'  clock {clock}: phase {phase} latched {duty}, floating point {earlier[-1][0]:.3f}')
    if window:
        periods = (window[1] - window[0]) / pm.PERIOD_CLOCKS
        print(f'window of {window[1] - window[0]} clocks, about {periods:.0f} master periods')
    if in_window:
        print(f'{len(in_window)} duty words in the window, RTL minus floating point from '
              f'{min(in_window):.3f} to {max(in_window):.3f} LSB')
    print(f'{compared} latched duties compared, largest deviation {worst:.3f} LSB (limit {limit:g}), '
          f'{over} over the limit')
    if compared == 0:
        problems.append('no latched duty in the window')
    for problem in problems[:10]:
        print(f'  {problem}')

    ok = not problems and over == 0
    print(f'{"PASS" if ok else "FAIL"} float_{point[0]}: steady-state duty word against the floating-point compensator')

    # Add the testbench's own totals
    passed, failed = (1, 0) if ok else (0, 1)
    if sv_log:
        closing = None
        with open(sv_log, errors='replace') as handle:
            for line in handle:
                match = re.match(r'^(?:\w+:\s*)?(\d+) passed, (\d+) failed', line)
                if match:
                    closing = match
                elif re.match(r'^\s*FAIL\s', line):
                    print(line.rstrip())
        if closing is None:
            print(f'{sv_log}: no closing line')
            failed += 1
        else:
            passed += int(closing.group(1))
            failed += int(closing.group(2))
    print(f'{passed} passed, {failed} failed')
    return failed


def main():
    parser = argparse.ArgumentParser(description='Floating-point response of the voltage loop')
    parser.add_argument('--vin', type=float, default=pm.VIN_NOM)
    parser.add_argument('--load', type=float, default=30.0)
    parser.add_argument('--vref', type=float, default=pm.VOUT_NOM)
    parser.add_argument('--mask', type=lambda text: int(text, 0), default=0x3F)
    parser.add_argument('--dead-rise', type=float, default=0.0, help='clocks')
    parser.add_argument('--dead-fall', type=float, default=0.0, help='clocks')
    parser.add_argument('--temp', type=float, default=pm.T_AMBIENT)
    parser.add_argument('--no-balance', action='store_true')
    parser.add_argument('--step', nargs=2, type=float, metavar=('FROM', 'TO'))
    parser.add_argument('--slew', type=float, default=100.0, help='A/us')
    parser.add_argument('--bank', type=int, default=0)
    parser.add_argument('--print-duty', action='store_true', help='print only the mean duty code')
    parser.add_argument('--compare', metavar='RECORD',
                        help='replay a closed-loop record and compare its latched duties')
    parser.add_argument('--sv-log', help='testbench log whose totals join those of --compare')
    args = parser.parse_args()

    if args.compare:
        return 1 if compare_record(args.compare, args.sv_log, args.bank) else 0

    if args.step:
        bank = load_banks()[args.bank]
        print(f'step {args.step[0]:g} A to {args.step[1]:g} A at {args.slew:g} A/us, bank {args.bank}')
        result = step_response(bank, args.step[0], args.step[1], args.slew, args.vin, args.vref, args.mask)
        print(f'deviation {result["deviation"] * 1e3:.1f} mV')
        print(f'within 1% after {result["settle"] * 1e6:.2f} us')
        print(f'final mean {result["final"]:.4f} V')
        return 0

    result = steady_state(args.vin, args.load, args.vref, args.mask, None, args.dead_rise,
                          args.dead_fall, args.temp, not args.no_balance)
    if args.print_duty:
        print(f'{result["mean_duty_code"]:.2f}')
        return 0
    print(f'operating point {args.vin:g} V, {args.load:g} A, {args.vref:g} V, mask 0x{args.mask:02X}')
    for k, duty, code, amps, idle in zip(result['phases'], result['duty'], result['duty_code'],
                                         result['currents'], result['open_clocks']):
        print(f'phase {k}: duty {duty:.6f} code {code:.2f} current {amps:.3f} A, open {idle:.2f} clocks')
    print(f'mean duty code {result["mean_duty_code"]:.2f}, '
          f'codes in use gather at {result["code_in_use"]:.2f}')
    print(f'mean vout {result["vout_mean"]:.5f} V, mean of grid samples {np.mean(result["vout_grid"]):.5f} V')
    print(f'one Vout code is {result["lsb_per_code"]:.2f} duty LSB at this Vin')
    step = pm.DUTY_ONE / (pm.PERIOD_CLOCKS * pm.FINE_STEPS)
    print(f'the on-time is truncated to fine steps of {step:.2f} duty LSB')
    return 0


if __name__ == '__main__':
    sys.exit(main())
