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
    """Exact periodic steady state of the switched array with Vout free (capacitor in the state)."""

    def __init__(self, mask, duties, offsets, vin=VIN_NOM, iload=IOUT_MAX, dead_rise=0.0,
                 dead_fall=0.0, temp=T_AMBIENT, period=PERIOD_CLOCKS):
        # Times are in clocks, duties are fractions of the period
        self.active = phases(mask)
        self.n = len(self.active)
        self.period = float(period)
        self.vin = vin
        self.iload = iload
        self.on = np.array([duties[k] for k in self.active]) * self.period
        self.start = np.array([offsets[k] for k in self.active], dtype=float) % self.period
        self.dead_rise = dead_rise
        self.dead_fall = dead_fall
        self.inv_l = np.linalg.inv(inductance()[np.ix_(self.active, self.active)])
        self.dcr = dcr(temp)[self.active]
        self.solve()

    def states(self, t):
        """Per phase: 0 low side, 1 high side, 2 dead."""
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

    def segment(self, state, diode_sign):
        n = self.n
        ones = np.ones(n)
        r = self.dcr + np.where(state == 1, R_HS, np.where(state == 0, R_LS, 0.0))
        src = np.where(state == 1, self.vin,
                       np.where(state == 0, 0.0,
                                np.where(diode_sign >= 0, -V_DIODE, self.vin + V_DIODE)))
        a = np.zeros((n + 2, n + 2))
        a[:n, :n] = -self.inv_l @ (np.diag(r) + ESR * np.outer(ones, ones))
        a[:n, n] = -self.inv_l @ ones
        a[n, :n] = 1.0 / C_OUT
        a[:n, n + 1] = self.inv_l @ (src + ESR * self.iload * ones)
        a[n, n + 1] = -self.iload / C_OUT
        return a * T_CLK

    def solve(self):
        pts = self.breakpoints()
        mids = 0.5 * (pts[:-1] + pts[1:])
        lengths = np.diff(pts)
        states = np.array([self.states(m) for m in mids])
        dead = states == 2
        sign = np.ones((len(mids), self.n))
        for _ in range(6):
            maps = [expm(self.segment(st, sg) * h) for st, sg, h in zip(states, sign, lengths)]
            total = np.eye(self.n + 2)
            for m in maps:
                total = m @ total
            phi = total[:self.n + 1, :self.n + 1]
            g = total[:self.n + 1, self.n + 1]
            x0 = np.linalg.solve(np.eye(self.n + 1) - phi, g)
            xs = [np.append(x0, 1.0)]
            for m in maps:
                xs.append(m @ xs[-1])
            xs = np.array(xs)
            new_sign = np.where(dead & (xs[:-1, :self.n] + xs[1:, :self.n] < 0), -1.0, 1.0)
            if np.array_equal(new_sign, sign):
                break
            sign = new_sign
        self.pts, self.maps, self.xs, self.sign = pts, maps, xs, sign
        self.mids, self.lengths = mids, lengths

    def at(self, t):
        """State [i_active..., vc] at time t in clocks."""
        t = t % self.period
        j = min(np.searchsorted(self.pts, t, side='right') - 1, len(self.maps) - 1)
        h = t - self.pts[j]
        seg = self.segment(self.states(self.mids[j]), self.sign[j])
        return (expm(seg * h) @ self.xs[j])[:self.n + 1]

    def vout(self, t):
        x = self.at(t)
        return x[self.n] + ESR * (x[:self.n].sum() - self.iload)

    def mean_currents(self):
        acc = np.zeros(self.n)
        for j, h in enumerate(self.lengths):
            acc += h / 6.0 * (self.xs[j, :self.n] + self.xs[j + 1, :self.n]
                              + 4.0 * self.at(self.mids[j])[:self.n])
        return acc / self.period

    def mean_vout(self):
        acc = 0.0
        for j, h in enumerate(self.lengths):
            ends = [self.xs[j], self.xs[j + 1]]
            v = [x[self.n] + ESR * (x[:self.n].sum() - self.iload) for x in ends]
            acc += h / 6.0 * (v[0] + v[1] + 4.0 * self.vout(self.mids[j]))
        return acc / self.period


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
