#!/usr/bin/env python3
# Coupled buck plant model

import os
import sys

# Keep BLAS on one thread, the matrices are tiny
os.environ.setdefault('OPENBLAS_NUM_THREADS', '1')
os.environ.setdefault('OMP_NUM_THREADS', '1')

import numpy as np
from scipy.linalg import expm

# Timebase
F_CLK = 480e6
T_CLK = 1.0 / F_CLK
FINE_STEPS = 16
PERIOD_CLOCKS = 1200
GRID_POINTS = 12
NUM_PHASES = 6

# Operating point
VIN_NOM = 48.0
VOUT_NOM = 12.0
IOUT_MAX = 60.0

# Inductance matrix in nH, inverse coupled (negative mutual terms)
L_NH = np.array([
    [2000, -405, -218, -121, -70, -50],
    [-405, 2050, -441, -184, -141, -81],
    [-218, -441, 1960, -379, -236, -99],
    [-121, -184, -379, 2030, -421, -202],
    [-70, -141, -236, -421, 1980, -360],
    [-50, -81, -99, -202, -360, 2020],
], dtype=float)

# Winding and switch resistances in ohms
DCR = np.array([1.00, 1.06, 0.95, 1.03, 0.98, 1.10]) * 1e-3
DCR_TEMPCO = 0.00393
R_HS = 4.0e-3
R_LS = 1.8e-3
V_DIODE = 0.7

# Saturating winding option
SAT_KNEE = 12.0
SAT_FULL = 16.0
SAT_FLOOR = 0.30

# Output filter
C_OUT = 800e-6
ESR = 1.5e-3

# Input source option
R_SRC = 20e-3
C_IN = 50e-6

# Thermal
T_AMBIENT = 25.0
R_TH = 6.0
TAU_TH = 50e-3

# ADC scales
VOUT_LSB = 4e-3
IPH_LSB = 0.0625
IPH_ZERO = 512
VIN_LSB = 16e-3
TEMP_LSB = 1.0 / 16.0
TEMP_ZERO_C = -64.0

# Controller number formats
DUTY_ONE = 65536
ERR_FRAC = 256
COEF_ONE = 1 << 20

# Winding conduction in a periodic state
MODE_LS = 0
MODE_HS = 1
MODE_DIODE_LS = 2
MODE_DIODE_HS = 3
MODE_OPEN = 4


def inductance():
    return L_NH * 1e-9


def phases(mask):
    return [k for k in range(NUM_PHASES) if (mask >> k) & 1]


def dcr(temp=T_AMBIENT):
    return DCR * (1.0 + DCR_TEMPCO * (temp - 25.0))


def slope_weights(mask):
    """Column sums of the inverse of the active inductance block."""
    active = phases(mask)
    block = inductance()[np.ix_(active, active)]
    return np.linalg.inv(block).sum(axis=0)


def total_inductance(mask):
    return 1.0 / slope_weights(mask).sum()


def adc_vout(volts):
    return int(np.clip(np.round(volts / VOUT_LSB), 0, 4095))


def adc_iph(amps):
    return int(np.clip(IPH_ZERO + np.round(amps / IPH_LSB), 0, 1023))


def adc_vin(volts):
    return int(np.clip(np.round(volts / VIN_LSB), 0, 4095))


def adc_temp(celsius):
    return int(np.clip(np.round((celsius - TEMP_ZERO_C) / TEMP_LSB), 0, 4095))


def averaged_matrices(mask, vin, duty, temp=T_AMBIENT):
    """Small-signal model around a duty: x = [i_active, vc], u = [duty_k..., i_load], y = vout."""
    active = phases(mask)
    n = len(active)
    inv_l = np.linalg.inv(inductance()[np.ix_(active, active)])
    r_eff = dcr(temp)[active] + duty * R_HS + (1.0 - duty) * R_LS
    ones = np.ones(n)
    a = np.zeros((n + 1, n + 1))
    a[:n, :n] = -inv_l @ (np.diag(r_eff) + ESR * np.outer(ones, ones))
    a[:n, n] = -inv_l @ ones
    a[n, :n] = 1.0 / C_OUT
    b = np.zeros((n + 1, n + 1))
    b[:n, :n] = inv_l * vin
    b[:n, n] = inv_l @ ones * ESR
    b[n, n] = -1.0 / C_OUT
    c = np.zeros((1, n + 1))
    c[0, :n] = ESR
    c[0, n] = 1.0
    d = np.zeros((1, n + 1))
    d[0, n] = -ESR
    return a, b, c, d


class PeriodicState:
    """Exact periodic steady state of the switched array with Vout free (capacitor in the state).

    A winding with both gates off conducts through the body diode that its current selects, opens
    when that current reaches zero and conducts again when the voltage induced by the other
    windings passes a diode clamp, as in the C plant.
    """

    def __init__(self, mask, duties, offsets, vin=VIN_NOM, iload=IOUT_MAX, dead_rise=0.0,
                 dead_fall=0.0, temp=T_AMBIENT, period=PERIOD_CLOCKS, guess=None):
        # Times are in clocks, duties are fractions of the period, guess is a start state x0
        self.active = phases(mask)
        self.n = len(self.active)
        self.period = float(period)
        self.vin = vin
        self.iload = iload
        self.on = np.array([duties[k] for k in self.active]) * self.period
        self.start = np.array([offsets[k] for k in self.active], dtype=float) % self.period
        self.dead_rise = dead_rise
        self.dead_fall = dead_fall
        self.l_block = inductance()[np.ix_(self.active, self.active)]
        self.dcr = dcr(temp)[self.active]
        self._inverses = {}
        self.solve(guess)

    def states(self, t):
        """Gates per phase: 0 low side, 1 high side, 2 dead."""
        rel = (t - self.start) % self.period
        hs = rel < self.on
        ls = (rel >= self.on + self.dead_fall) & (rel < self.period - self.dead_rise)
        return np.where(hs, 1, np.where(ls, 0, 2))

    def breakpoints(self):
        pts = [0.0, self.period]
        for edge in (self.start, self.start + self.on, self.start + self.on + self.dead_fall,
                     self.start - self.dead_rise):
            pts.extend(list(edge % self.period))
        return np.unique(np.round(np.array(pts), 9))

    def inverse(self, conducting):
        key = conducting.tobytes()
        if key not in self._inverses:
            inv = np.zeros((self.n, self.n))
            index = np.where(conducting)[0]
            if len(index):
                inv[np.ix_(index, index)] = np.linalg.inv(self.l_block[np.ix_(index, index)])
            self._inverses[key] = inv
        return self._inverses[key]

    def segment(self, mode):
        """Augmented system [i, vc, 1] for fixed winding modes, per clock."""
        n = self.n
        ones = np.ones(n)
        inv = self.inverse(mode != MODE_OPEN)
        r = self.dcr + np.where(mode == MODE_HS, R_HS, np.where(mode == MODE_LS, R_LS, 0.0))
        src = np.select([mode == MODE_HS, mode == MODE_DIODE_LS, mode == MODE_DIODE_HS],
                        [self.vin, -V_DIODE, self.vin + V_DIODE], 0.0)
        a = np.zeros((n + 2, n + 2))
        a[:n, :n] = -inv @ (np.diag(r) + ESR * np.outer(ones, ones))
        a[:n, n] = -inv @ ones
        a[n, :n] = 1.0 / C_OUT
        a[:n, n + 1] = inv @ (src + ESR * self.iload * ones)
        a[n, n + 1] = -self.iload / C_OUT
        return a * T_CLK

    def induced(self, mode, x):
        """Switch node voltage that the conducting windings induce in every winding."""
        di = (self.segment(mode) @ x)[:self.n] / T_CLK
        vout = x[self.n] + ESR * (x[:self.n].sum() - self.iload)
        return vout + self.l_block @ di

    def modes(self, gates, x):
        amps = x[:self.n]
        mode = np.select([gates == 1, gates == 0, amps > 0.0, amps < 0.0],
                         [MODE_HS, MODE_LS, MODE_DIODE_LS, MODE_DIODE_HS], MODE_OPEN)
        for _ in range(self.n):
            floating = np.where(mode == MODE_OPEN)[0]
            if len(floating) == 0:
                break
            volts = self.induced(mode, x)
            changed = False
            for j in floating:
                if volts[j] < -V_DIODE:
                    mode[j], changed = MODE_DIODE_LS, True
                elif volts[j] > self.vin + V_DIODE:
                    mode[j], changed = MODE_DIODE_HS, True
            if not changed:
                break
        return mode

    def events(self, mode, x):
        """Signed distances to the next conduction change, negative once it has happened."""
        amps = x[:self.n]
        dist = np.full(self.n, np.inf)
        dist = np.where(mode == MODE_DIODE_LS, amps, dist)
        dist = np.where(mode == MODE_DIODE_HS, -amps, dist)
        if np.any(mode == MODE_OPEN):
            volts = self.induced(mode, x)
            margin = np.minimum(volts + V_DIODE, self.vin + V_DIODE - volts)
            dist = np.where(mode == MODE_OPEN, margin, dist)
        return dist

    def advance(self, x, t0, t1, pieces=None):
        """Carry x from t0 to t1 (one gate interval), splitting where a winding changes conduction."""
        gates = self.states(0.5 * (t0 + t1))
        t = t0
        for _ in range(4 * self.n + 4):
            if t1 - t <= 1e-12:
                break
            mode = self.modes(gates, x)
            a = self.segment(mode)
            end = expm(a * (t1 - t)) @ x
            dist = self.events(mode, end)
            if np.all(dist >= 0.0):
                if pieces is not None:
                    pieces.append((t, t1, a, x.copy()))
                return end

            # Find the first crossing by bisection, then pin that winding at zero
            low, high = 0.0, t1 - t
            for _ in range(60):
                mid = 0.5 * (low + high)
                if np.all(self.events(mode, expm(a * mid) @ x) >= 0.0):
                    low = mid
                else:
                    high = mid
                if high - low < 1e-10:
                    break
            if pieces is not None:
                pieces.append((t, t + high, a, x.copy()))
            x = expm(a * high) @ x
            amps = x[:self.n]
            amps[((mode == MODE_DIODE_LS) & (amps <= 0.0)) | ((mode == MODE_DIODE_HS) & (amps >= 0.0))] = 0.0
            t += high
        if pieces is not None and t1 - t > 1e-12:
            mode = self.modes(gates, x)
            a = self.segment(mode)
            pieces.append((t, t1, a, x.copy()))
            x = expm(a * (t1 - t)) @ x
        return x

    def cycle(self, x0, pieces=None):
        x = np.append(x0, 1.0)
        pts = self.breakpoints()
        for t0, t1 in zip(pts[:-1], pts[1:]):
            x = self.advance(x, t0, t1, pieces)
        return x[:self.n + 1]

    def linear_start(self):
        """Periodic solution with every dead winding on its low-side diode."""
        pts = self.breakpoints()
        total = np.eye(self.n + 2)
        for t0, t1 in zip(pts[:-1], pts[1:]):
            gates = self.states(0.5 * (t0 + t1))
            mode = np.where(gates == 2, MODE_DIODE_LS, gates)
            total = expm(self.segment(mode) * (t1 - t0)) @ total
        phi, g = total[:self.n + 1, :self.n + 1], total[:self.n + 1, self.n + 1]
        return np.linalg.solve(np.eye(self.n + 1) - phi, g)

    def solve(self, guess=None):
        x0 = self.linear_start() if guess is None else np.array(guess, dtype=float)

        # Newton steps on the period map, which is linear between conduction changes. The slow
        # differential modes make a full step overshoot where a winding starts or stops opening,
        # so the step is halved until the residual falls.
        size = self.n + 1
        residual = self.cycle(x0) - x0
        for _ in range(60):
            if np.max(np.abs(residual)) < 1e-10:
                break
            jac = np.empty((size, size))
            for j in range(size):
                probe = x0.copy()
                step = 1e-6 * max(1.0, abs(x0[j]))
                probe[j] += step
                jac[:, j] = (self.cycle(probe) - probe - residual) / step
            delta = np.linalg.solve(jac, residual)
            scale = 1.0
            while True:
                trial = x0 - scale * delta
                trial_residual = self.cycle(trial) - trial
                if np.max(np.abs(trial_residual)) < np.max(np.abs(residual)) or scale < 1e-4:
                    break
                scale *= 0.5
            x0, residual = trial, trial_residual
        else:
            raise RuntimeError('periodic state did not converge')
        self.pieces = []
        self.cycle(x0, self.pieces)
        self.x0 = x0

    def at(self, t):
        """State [i_active..., vc] at time t in clocks."""
        t = t % self.period
        starts = [piece[0] for piece in self.pieces]
        j = max(0, min(int(np.searchsorted(starts, t, side='right')) - 1, len(self.pieces) - 1))
        t0, _, a, x = self.pieces[j]
        return (expm(a * (t - t0)) @ x)[:self.n + 1]

    def output(self, x):
        return x[self.n] + ESR * (x[:self.n].sum() - self.iload)

    def vout(self, t):
        return self.output(self.at(t))

    def open_clocks(self):
        """Clocks per period that each winding spends open."""
        spent = np.zeros(self.n)
        for t0, t1, a, _ in self.pieces:
            spent += np.all(a[:self.n, :] == 0.0, axis=1) * (t1 - t0)
        return spent

    def mean_currents(self):
        acc = np.zeros(self.n)
        for t0, t1, a, x in self.pieces:
            h = t1 - t0
            i = [(expm(a * s) @ x)[:self.n] for s in (0.0, 0.5 * h, h)]
            acc += h / 6.0 * (i[0] + 4.0 * i[1] + i[2])
        return acc / self.period

    def mean_vout(self):
        acc = 0.0
        for t0, t1, a, x in self.pieces:
            h = t1 - t0
            v = [self.output(expm(a * s) @ x) for s in (0.0, 0.5 * h, h)]
            acc += h / 6.0 * (v[0] + 4.0 * v[1] + v[2])
        return acc / self.period


# Offset optimizer reset settings (OFS_CTRL, OFS_STEP, OFS_BOUND) and the sampling it relies on
DESCENT = {'delta_init': 1023, 'delta_floor': 64, 'bound': 4096, 'guard': 0, 'margin': 4,
           'settle': 0, 'measure': 2, 'kinds': ('single', 'group')}
DESCENT_SAMPLING = {'lead': 12, 'own_before': 4, 'own_after': 24, 'dead_rise': 96, 'dead_fall': 64}


def trial_periods(settle, measure):
    """Master periods per trial: apply, one settle period, the extra settle, measure, decide."""
    return 3 + settle + max(measure, 1)


def window_reject(offsets, on_time, active, moved, period=PERIOD_CLOCKS, guard=DESCENT['guard'],
                  sampling=DESCENT_SAMPLING):
    """Sample-window rule of a candidate, trailing-edge pulses, times in fine steps."""
    span = FINE_STEPS * period
    rise_dead = max(sampling['dead_rise'], 16)
    fall_dead = max(sampling['dead_fall'], 16)
    merge = FINE_STEPS * max(16 - guard, 0)
    after = FINE_STEPS * (sampling['own_after'] + guard)
    before = FINE_STEPS * (sampling['own_before'] + guard)
    edges = {}
    for k in active:
        rise = (FINE_STEPS * ((offsets[k] * period) >> 16)) % span
        edges[k] = (rise, (rise + on_time) % span)
    for j in active:
        for k in active:
            if j == k or ((moved >> j) & 1) == ((moved >> k) & 1):
                continue
            for x in range(2):
                for z in range(2):
                    instant = (edges[k][z] - FINE_STEPS * sampling['lead']) % span
                    distance = (instant - edges[j][x]) % span
                    apart = (edges[k][z] - edges[j][x]) % span
                    if x == 0:
                        inside = distance <= after or distance >= span - before - rise_dead
                    else:
                        inside = distance <= after + fall_dead or distance >= span - before
                    if inside and merge <= apart <= span - merge:
                        return True
    return False


def descend(estimate, active, bank, on_time, trials, settings=DESCENT):
    """Bounded coordinate descent of the offset optimizer on a noiseless estimate.

    estimate maps a dict of 16-bit offsets to one period's estimate in current LSBs. Every free
    phase is stepped twice in a sweep, first alone and then together with every active phase
    above it, which changes one gap between neighbours. Returns the accepted offsets after every
    trial, baselines included.
    """
    accepted = dict(bank)
    kinds = settings['kinds']
    delta = settings['delta_init']
    measure = max(settings['measure'], 1)
    history = []
    while len(history) < trials:
        reference = measure * estimate(accepted)
        history.append(dict(accepted))
        improved = False
        # The highest phase moves alone either way, so it is stepped once
        steps = [(index, kind) for index in range(1, len(active)) for kind in kinds
                 if kind == 'single' or index < len(active) - 1]
        for index, kind in steps:
            if len(history) >= trials:
                break
            sign = 1
            phase_better = False
            while len(history) < trials:
                stepped = active[index:] if kind == 'group' else [active[index]]
                moved = sum(1 << k for k in stepped)
                candidate = dict(accepted)
                for k in stepped:
                    candidate[k] = (accepted[k] + sign * delta) % 65536
                outside = any(abs(((candidate[k] - bank[k] + 32768) % 65536) - 32768) > settings['bound']
                              for k in active)
                if not outside and not window_reject(candidate, on_time, active, moved,
                                                     guard=settings['guard']):
                    value = measure * estimate(candidate)
                    history.append(dict(accepted))
                    if value < reference:
                        again = value + settings['margin'] < reference
                        accepted, reference, improved = candidate, value, True
                        history[-1] = dict(accepted)
                        if again:
                            phase_better = True
                            continue
                        break
                if sign > 0 and not phase_better:
                    sign = -1
                    continue
                break
        if not improved and delta > settings['delta_floor']:
            delta = max(delta >> 1, settings['delta_floor'])
    return history


def parameter_table():
    """Parameters by the names of the C plant listing."""
    table = {f'l_nh_{r}{c}': L_NH[r, c] for r in range(NUM_PHASES) for c in range(NUM_PHASES)}
    table.update({f'dcr_{k}': DCR[k] for k in range(NUM_PHASES)})
    table.update({
        'dcr_tempco': DCR_TEMPCO, 'r_hs': R_HS, 'r_ls': R_LS, 'v_diode': V_DIODE,
        'sat_knee': SAT_KNEE, 'sat_full': SAT_FULL, 'sat_floor': SAT_FLOOR,
        'c_out': C_OUT, 'esr': ESR, 'vin_nom': VIN_NOM, 'r_src': R_SRC, 'c_in': C_IN,
        't_ambient': T_AMBIENT, 'r_th': R_TH, 'tau_th': TAU_TH,
        'vout_lsb': VOUT_LSB, 'iph_lsb': IPH_LSB, 'iph_zero': IPH_ZERO, 'vin_lsb': VIN_LSB,
        'temp_lsb': TEMP_LSB, 'temp_zero': TEMP_ZERO_C,
    })
    return table


def main():
    if len(sys.argv) != 3 or sys.argv[1] != '--compare':
        print('usage: plant_model.py --compare LISTING (from plant_selftest --params)')
        return 2
    table = parameter_table()
    seen = set()
    failed = 0
    with open(sys.argv[2]) as handle:
        for line in handle:
            name, value = line.split()
            seen.add(name)
            if name not in table or abs(float(value) - table[name]) > 1e-9 * max(1.0, abs(table[name])):
                print(f'mismatch {name}: C {value}, Python {table.get(name)}')
                failed += 1
    for name in sorted(set(table) - seen):
        print(f'missing in C listing: {name}')
        failed += 1
    print(f'{len(table) - failed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    raise SystemExit(main())
