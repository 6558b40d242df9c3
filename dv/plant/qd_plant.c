/* Coupled buck plant */

#include "qd_plant.h"

#include <limits.h>
#include <math.h>
#include <stdint.h>
#include <string.h>

#define NP PLANT_PHASES
#define MASKS (1 << NP)
#define T_CLK (1.0 / PLANT_CLOCK_HZ)
#define T_FINE (T_CLK / PLANT_FINE_STEPS)
#define MAX_EDGES 512
#define MAX_BURST 16
#define NEVER (LLONG_MIN / 4)

enum { MODE_LS, MODE_HS, MODE_DIODE_LS, MODE_DIODE_HS, MODE_FLOAT };

static const plant_params_t params = {
    .l_nh = {{2000, -405, -218, -121, -70, -50},
             {-405, 2050, -441, -184, -141, -81},
             {-218, -441, 1960, -379, -236, -99},
             {-121, -184, -379, 2030, -421, -202},
             {-70, -141, -236, -421, 1980, -360},
             {-50, -81, -99, -202, -360, 2020}},
    .dcr = {1.00e-3, 1.06e-3, 0.95e-3, 1.03e-3, 0.98e-3, 1.10e-3},
    .dcr_tempco = 0.00393,
    .r_hs = 4.0e-3,
    .r_ls = 1.8e-3,
    .v_diode = 0.7,
    .sat_knee = 12.0,
    .sat_full = 16.0,
    .sat_floor = 0.30,
    .c_out = 800e-6,
    .esr = 1.5e-3,
    .vin_nom = 48.0,
    .r_src = 20e-3,
    .c_in = 50e-6,
    .t_ambient = 25.0,
    .r_th = 6.0,
    .tau_th = 50e-3,
    .vout_lsb = 4e-3,
    .iph_lsb = 0.0625,
    .iph_zero = 512,
    .vin_lsb = 16e-3,
    .temp_lsb = 1.0 / 16.0,
    .temp_zero = -64.0,
    .strobe_clocks = 4,
};

typedef struct {
    double i[NP];
    double vc;
    double vin;
} state_t;

typedef struct {
    double from;
    double to;
    double slew;
    double t0;
} ramp_t;

static struct {
    int options;
    int sat_phase;
    double l[NP][NP];
    double linv[MASKS][NP][NP];

    state_t x;
    double t;
    long long clock;
    int hs[NP];
    int ls[NP];

    ramp_t load;
    ramp_t ambient;
    double vin_set;
    double dip_depth;
    double dip_t0;
    double dip_fall;
    double dip_hold;
    double dip_rise;
    double rise;

    int wound_phase;
    double wound_factor;
    double series[NP];
    ramp_t ov;
    double ov_ohms;

    uint64_t rng;
    double rate;
    double burst_prob;
    double burst_spacing;
    double fraction;
    double run_fraction;
    double before;
    double after;
    double next_event;
    double edges[MAX_EDGES];
    int edge_count;
    int last_spike[PLANT_CHANNELS];
    int spikes[PLANT_CHANNELS];
    int samples[PLANT_CHANNELS];

    int shoot;
    long long hs_rise[NP];
    long long hs_fall[NP];
    long long ls_fall[NP];
    int min_dead[NP][2];
    int min_on[NP];
    double energy_in;
    double energy_out;
} st;

/* Random numbers */

static double uniform(void)
{
    st.rng ^= st.rng >> 12;
    st.rng ^= st.rng << 25;
    st.rng ^= st.rng >> 27;
    return (double)((st.rng * 0x2545F4914F6CDD1DULL) >> 11) * (1.0 / 9007199254740992.0);
}

/* Matrix inverse by Gauss-Jordan with partial pivoting */

static void invert(int n, double a[NP][NP], double out[NP][NP])
{
    double work[NP][2 * NP];
    for (int r = 0; r < n; r++) {
        for (int c = 0; c < n; c++) {
            work[r][c] = a[r][c];
            work[r][n + c] = (r == c) ? 1.0 : 0.0;
        }
    }
    for (int c = 0; c < n; c++) {
        int pivot = c;
        for (int r = c + 1; r < n; r++)
            if (fabs(work[r][c]) > fabs(work[pivot][c])) pivot = r;
        for (int k = 0; k < 2 * n; k++) {
            double swap = work[c][k];
            work[c][k] = work[pivot][k];
            work[pivot][k] = swap;
        }
        double scale = 1.0 / work[c][c];
        for (int k = 0; k < 2 * n; k++) work[c][k] *= scale;
        for (int r = 0; r < n; r++) {
            if (r == c) continue;
            double factor = work[r][c];
            for (int k = 0; k < 2 * n; k++) work[r][k] -= factor * work[c][k];
        }
    }
    for (int r = 0; r < n; r++)
        for (int c = 0; c < n; c++) out[r][c] = work[r][n + c];
}

/* Inverse of every principal block, one per conducting set */

static void build_inverses(void)
{
    for (int mask = 1; mask < MASKS; mask++) {
        int index[NP];
        int n = 0;
        double block[NP][NP];
        double inv[NP][NP];
        for (int k = 0; k < NP; k++)
            if ((mask >> k) & 1) index[n++] = k;
        for (int r = 0; r < n; r++)
            for (int c = 0; c < n; c++) block[r][c] = st.l[index[r]][index[c]];
        invert(n, block, inv);
        for (int r = 0; r < n; r++)
            for (int c = 0; c < n; c++) st.linv[mask][index[r]][index[c]] = inv[r][c];
    }
}

/* Stimulus profiles */

static double ramp_at(const ramp_t *ramp, double t)
{
    if (ramp->slew <= 0.0) return ramp->to;
    double moved = ramp->slew * (t - ramp->t0);
    if (ramp->to >= ramp->from) return fmin(ramp->from + moved, ramp->to);
    return fmax(ramp->from - moved, ramp->to);
}

static void ramp_set(ramp_t *ramp, double to, double slew)
{
    ramp->from = ramp_at(ramp, st.t);
    ramp->to = to;
    ramp->slew = slew;
    ramp->t0 = st.t;
}

static double source_at(double t)
{
    double tau = t - st.dip_t0;
    double depth = 0.0;
    if (st.dip_depth == 0.0 || tau < 0.0) return st.vin_set;
    if (tau < st.dip_fall)
        depth = st.dip_depth * tau / st.dip_fall;
    else if (tau < st.dip_fall + st.dip_hold)
        depth = st.dip_depth;
    else if (tau < st.dip_fall + st.dip_hold + st.dip_rise)
        depth = st.dip_depth * (1.0 - (tau - st.dip_fall - st.dip_hold) / st.dip_rise);
    return st.vin_set - depth;
}

static double temperature(void)
{
    return ramp_at(&st.ambient, st.t) + st.rise;
}

/* Winding scale for the saturating phase, one over the root of the inductance factor */

static double sat_scale(int k, double amps)
{
    double wound = (k == st.wound_phase) ? 1.0 / sqrt(st.wound_factor) : 1.0;
    if (!(st.options & PLANT_OPT_SAT) || k != st.sat_phase) return wound;
    double mag = fabs(amps);
    double factor = 1.0;
    if (mag >= params.sat_full)
        factor = params.sat_floor;
    else if (mag > params.sat_knee)
        factor = 1.0 - (1.0 - params.sat_floor) * (mag - params.sat_knee) / (params.sat_full - params.sat_knee);
    return wound / sqrt(factor);
}

/* Circuit equations */

/* Current of the overvoltage source into the output node, through its resistance and a diode */

static double source_into(double vc, double net)
{
    if (st.ov_ohms <= 0.0) return 0.0;
    double amps = (ramp_at(&st.ov, st.t) - vc - params.esr * net) / (st.ov_ohms + params.esr);
    return amps > 0.0 ? amps : 0.0;
}

static double vin_of(const state_t *x, double t)
{
    return (st.options & PLANT_OPT_VIN_RES) ? x->vin : source_at(t);
}

static double node_voltage(int mode, double amps, double vin)
{
    switch (mode) {
        case MODE_HS: return vin - amps * params.r_hs;
        case MODE_LS: return -amps * params.r_ls;
        case MODE_DIODE_LS: return -params.v_diode;
        case MODE_DIODE_HS: return vin + params.v_diode;
        default: return 0.0;
    }
}

static void derivative(const state_t *x, double t, const int *mode, int active, state_t *dx, double *pin,
                       double *pout)
{
    double iload = ramp_at(&st.load, t);
    double vin = vin_of(x, t);
    double heat = 1.0 + params.dcr_tempco * (temperature() - 25.0);
    double sum = 0.0;
    double iin = 0.0;
    double rhs[NP];
    double scale[NP];

    for (int k = 0; k < NP; k++) sum += x->i[k];
    double net = sum - iload;
    net += source_into(x->vc, net);
    double vout = x->vc + params.esr * net;

    /* Form the winding voltages */
    for (int k = 0; k < NP; k++) {
        scale[k] = sat_scale(k, x->i[k]);
        rhs[k] = (node_voltage(mode[k], x->i[k], vin) - vout - (params.dcr[k] * heat + st.series[k]) * x->i[k]) *
                 scale[k];
        if (mode[k] == MODE_HS || mode[k] == MODE_DIODE_HS) iin += x->i[k];
    }

    /* Solve the conducting block through its inverse */
    for (int r = 0; r < NP; r++) {
        double acc = 0.0;
        if ((active >> r) & 1)
            for (int c = 0; c < NP; c++) acc += st.linv[active][r][c] * rhs[c];
        dx->i[r] = acc * scale[r];
    }
    dx->vc = net / params.c_out;
    dx->vin = 0.0;
    if (st.options & PLANT_OPT_VIN_RES) dx->vin = ((source_at(t) - x->vin) / params.r_src - iin) / params.c_in;
    *pin = vin * iin;
    *pout = vout * iload;
}

/* Switch states, with open windings checked against the body diodes */

static int classify(int *mode)
{
    int active = 0;
    for (int k = 0; k < NP; k++) {
        double amps = st.x.i[k];
        if (st.hs[k])
            mode[k] = MODE_HS;
        else if (st.ls[k])
            mode[k] = MODE_LS;
        else if (amps > 0.0)
            mode[k] = MODE_DIODE_LS;
        else if (amps < 0.0)
            mode[k] = MODE_DIODE_HS;
        else
            mode[k] = MODE_FLOAT;
        if (mode[k] != MODE_FLOAT) active |= 1 << k;
    }

    /* An open winding carries no current until its induced voltage forward-biases a diode */
    for (int pass = 0; pass < NP && active != MASKS - 1; pass++) {
        state_t dx;
        double pin, pout, sum = 0.0;
        int changed = 0;
        derivative(&st.x, st.t, mode, active, &dx, &pin, &pout);
        for (int k = 0; k < NP; k++) sum += st.x.i[k];
        double net = sum - ramp_at(&st.load, st.t);
        double vout = st.x.vc + params.esr * (net + source_into(st.x.vc, net));
        double vin = vin_of(&st.x, st.t);
        for (int f = 0; f < NP; f++) {
            if (mode[f] != MODE_FLOAT) continue;
            double across = 0.0;
            for (int a = 0; a < NP; a++)
                if ((active >> a) & 1) across += st.l[f][a] * dx.i[a] / sat_scale(a, st.x.i[a]);

            /* A scaled open winding (shorted turns) couples by its own scale as well */
            double induced = vout + across / sat_scale(f, st.x.i[f]);
            if (induced < -params.v_diode) {
                mode[f] = MODE_DIODE_LS;
                changed = 1;
            } else if (induced > vin + params.v_diode) {
                mode[f] = MODE_DIODE_HS;
                changed = 1;
            }
        }
        if (!changed) break;
        active = 0;
        for (int k = 0; k < NP; k++)
            if (mode[k] != MODE_FLOAT) active |= 1 << k;
    }
    return active;
}

/* Heun step with fixed switch states */

static void advance(state_t *x, double t, double h, const int *mode, int active)
{
    state_t k1, k2, mid;
    double pin1, pout1, pin2, pout2;
    derivative(x, t, mode, active, &k1, &pin1, &pout1);
    for (int k = 0; k < NP; k++) mid.i[k] = x->i[k] + h * k1.i[k];
    mid.vc = x->vc + h * k1.vc;
    mid.vin = x->vin + h * k1.vin;
    derivative(&mid, t + h, mode, active, &k2, &pin2, &pout2);
    for (int k = 0; k < NP; k++) x->i[k] += 0.5 * h * (k1.i[k] + k2.i[k]);
    x->vc += 0.5 * h * (k1.vc + k2.vc);
    x->vin += 0.5 * h * (k1.vin + k2.vin);
    st.energy_in += 0.5 * h * (pin1 + pin2);
    st.energy_out += 0.5 * h * (pout1 + pout2);
}

static int crossed(int mode, double amps)
{
    return (mode == MODE_DIODE_LS && amps < 0.0) || (mode == MODE_DIODE_HS && amps > 0.0);
}

/* Integrate one interval, splitting it where a diode current reaches zero */

static void integrate(double h)
{
    for (int k = 0; k < NP; k++)
        if (st.hs[k] && st.ls[k]) st.shoot++;

    for (int guard = 0; guard < 4 * NP && h > 0.0; guard++) {
        int mode[NP];
        int active = classify(mode);
        state_t start = st.x;
        state_t x = st.x;
        double energy_in = st.energy_in, energy_out = st.energy_out;
        double part[NP];
        double theta = 1.0;
        advance(&x, st.t, h, mode, active);
        for (int k = 0; k < NP; k++) {
            part[k] = 2.0;
            if (crossed(mode[k], x.i[k])) part[k] = start.i[k] / (start.i[k] - x.i[k]);
            if (part[k] < theta) theta = part[k];
        }
        if (theta >= 1.0) {
            st.x = x;
            st.t += h;
            return;
        }

        /* Redo up to the first zero crossing and open that winding */
        x = start;
        st.energy_in = energy_in;
        st.energy_out = energy_out;
        if (theta > 0.0) advance(&x, st.t, theta * h, mode, active);
        for (int k = 0; k < NP; k++)
            if (part[k] <= theta * (1.0 + 1e-9) || crossed(mode[k], x.i[k])) x.i[k] = 0.0;
        st.x = x;
        st.t += theta * h;
        h -= theta * h;
    }

    /* Give up splitting and clamp, only reached with pathological inputs */
    if (h > 0.0) {
        int mode[NP];
        int active = classify(mode);
        advance(&st.x, st.t, h, mode, active);
        for (int k = 0; k < NP; k++)
            if (crossed(mode[k], st.x.i[k])) st.x.i[k] = 0.0;
        st.t += h;
    }
}

/* Gate edge records at fine resolution */

static void record_edge(int k, int high_side, int level, long long when)
{
    if (high_side && level) {
        if (st.ls_fall[k] != NEVER) {
            int gap = st.ls[k] ? 0 : (int)(when - st.ls_fall[k]);
            if (gap < st.min_dead[k][PLANT_EDGE_RISE]) st.min_dead[k][PLANT_EDGE_RISE] = gap;
        }
        st.hs_rise[k] = when;
    } else if (high_side) {
        if (st.hs_rise[k] != NEVER) {
            int width = (int)(when - st.hs_rise[k]);
            if (width < st.min_on[k]) st.min_on[k] = width;
        }
        st.hs_fall[k] = when;
    } else if (level) {
        if (st.hs_fall[k] != NEVER) {
            int gap = st.hs[k] ? 0 : (int)(when - st.hs_fall[k]);
            if (gap < st.min_dead[k][PLANT_EDGE_FALL]) st.min_dead[k][PLANT_EDGE_FALL] = gap;
        }
    } else {
        st.ls_fall[k] = when;
    }
}

/* Inverter edge queue, edge times in clocks */

static void add_edge(double when)
{
    if (st.edge_count == MAX_EDGES) {
        memmove(st.edges, st.edges + 1, (MAX_EDGES - 1) * sizeof(double));
        st.edge_count--;
    }
    int pos = st.edge_count;
    while (pos > 0 && st.edges[pos - 1] > when) {
        st.edges[pos] = st.edges[pos - 1];
        pos--;
    }
    st.edges[pos] = when;
    st.edge_count++;
}

static void add_burst(double when)
{
    int count = 1;
    while (count < MAX_BURST && uniform() < st.burst_prob) count++;
    for (int j = 0; j < count; j++) add_edge(when + j * st.burst_spacing);
}

static void update_edges(void)
{
    double now = (double)st.clock;
    double horizon = now + st.after + MAX_BURST * st.burst_spacing + 2.0;
    while (st.rate > 0.0 && st.next_event < horizon) {
        add_burst(st.next_event);
        st.next_event += -log(1.0 - uniform()) / st.rate;
    }
    double keep = now - fmax(st.before, (double)params.strobe_clocks) - 2.0;
    int drop = 0;
    while (drop < st.edge_count && st.edges[drop] < keep) drop++;
    if (drop) {
        memmove(st.edges, st.edges + drop, (st.edge_count - drop) * sizeof(double));
        st.edge_count -= drop;
    }
}

/* Public interface */

void plant_init(int seed, int options)
{
    memset(&st, 0, sizeof(st));
    st.options = options;
    st.sat_phase = (options >> 1) & 7;
    if (st.sat_phase >= NP) st.sat_phase = 0;
    for (int r = 0; r < NP; r++)
        for (int c = 0; c < NP; c++) st.l[r][c] = params.l_nh[r][c] * 1e-9;
    build_inverses();

    st.vin_set = params.vin_nom;
    st.x.vin = params.vin_nom;
    st.ambient.from = st.ambient.to = params.t_ambient;
    st.wound_phase = -1;
    st.wound_factor = 1.0;
    st.rng = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(unsigned)seed * 0xBF58476D1CE4E5B9ULL);
    if (st.rng == 0) st.rng = 1;
    for (int k = 0; k < NP; k++) {
        st.hs_rise[k] = st.hs_fall[k] = st.ls_fall[k] = NEVER;
        st.min_dead[k][0] = st.min_dead[k][1] = INT_MAX;
        st.min_on[k] = INT_MAX;
    }
}

void plant_set_load(double amps, double slew_a_per_us)
{
    ramp_set(&st.load, amps, slew_a_per_us * 1e6);
}

void plant_set_vin(double volts)
{
    st.vin_set = volts;
    st.dip_depth = 0.0;
    if (!(st.options & PLANT_OPT_VIN_RES)) st.x.vin = volts;
}

void plant_vin_dip(double depth_v, double fall_us, double hold_us, double rise_us)
{
    st.dip_depth = depth_v;
    st.dip_t0 = st.t;
    st.dip_fall = fmax(fall_us, 1e-6) * 1e-6;
    st.dip_hold = fmax(hold_us, 0.0) * 1e-6;
    st.dip_rise = fmax(rise_us, 1e-6) * 1e-6;
}

void plant_set_vout(double volts)
{
    double sum = 0.0;
    for (int k = 0; k < NP; k++) sum += st.x.i[k];
    st.x.vc = volts - params.esr * (sum - ramp_at(&st.load, st.t));
}

void plant_set_saturation(int phase)
{
    if (phase < 0 || phase >= NP) {
        st.options &= ~PLANT_OPT_SAT;
        return;
    }
    st.options |= PLANT_OPT_SAT;
    st.sat_phase = phase;
}

void plant_set_winding_fault(int phase, double factor)
{
    st.wound_phase = (phase >= 0 && phase < NP && factor > 0.0) ? phase : -1;
    st.wound_factor = st.wound_phase >= 0 ? factor : 1.0;
}

void plant_set_series_resistance(int phase, double ohms)
{
    /* Clear every phase on a phase outside the array */
    if (phase < 0 || phase >= NP) {
        for (int k = 0; k < NP; k++) st.series[k] = 0.0;
        return;
    }
    st.series[phase] = fmax(ohms, 0.0);
}

double plant_series_resistance(int phase)
{
    return (phase >= 0 && phase < NP) ? st.series[phase] : 0.0;
}

void plant_set_overvoltage(double volts, double ohms)
{
    plant_overvoltage_ramp(volts, volts, 0.0, ohms);
}

void plant_overvoltage_ramp(double from_volts, double to_volts, double volts_per_us, double ohms)
{
    st.ov.from = from_volts;
    st.ov.to = to_volts;
    st.ov.slew = volts_per_us * 1e6;
    st.ov.t0 = st.t;
    st.ov_ohms = (to_volts > 0.0 && ohms > 0.0) ? ohms : 0.0;
}

double plant_source_current(void)
{
    double net = plant_itotal() - ramp_at(&st.load, st.t);
    return source_into(st.x.vc, net);
}

void plant_set_ambient(double celsius, double slew_c_per_ms)
{
    ramp_set(&st.ambient, celsius, slew_c_per_ms * 1e3);
}

void plant_set_strobes(double rate_hz, double burst_prob, double burst_spacing_ns)
{
    st.rate = rate_hz * T_CLK;
    st.burst_prob = burst_prob;
    st.burst_spacing = burst_spacing_ns * 1e-9 / T_CLK;
    if (st.rate > 0.0) st.next_event = (double)st.clock - log(1.0 - uniform()) / st.rate;
    update_edges();
}

void plant_set_spikes(double fraction, double run_fraction, double before_ns, double after_ns)
{
    st.fraction = fraction;
    st.run_fraction = run_fraction;
    st.before = before_ns * 1e-9 / T_CLK;
    st.after = after_ns * 1e-9 / T_CLK;
}

void plant_strobe_burst(double delay_ns, int count, double spacing_ns)
{
    for (int j = 0; j < count; j++) add_edge((double)st.clock + (delay_ns + j * spacing_ns) * 1e-9 / T_CLK);
}

void plant_step(int hs_mask, int ls_mask, int hs_fine, int ls_fine)
{
    int fine[2 * NP], phase[2 * NP], side[2 * NP], level[2 * NP];
    int count = 0;

    /* Collect this clock's edges */
    for (int k = 0; k < NP; k++) {
        int hs = (hs_mask >> k) & 1;
        int ls = (ls_mask >> k) & 1;
        if (hs != st.hs[k]) {
            fine[count] = (hs_fine >> (4 * k)) & 15;
            phase[count] = k;
            side[count] = 1;
            level[count++] = hs;
        }
        if (ls != st.ls[k]) {
            fine[count] = (ls_fine >> (4 * k)) & 15;
            phase[count] = k;
            side[count] = 0;
            level[count++] = ls;
        }
    }

    /* Sort them by fine time, turn-offs first at a tie */
    for (int a = 1; a < count; a++) {
        for (int b = a; b > 0; b--) {
            int later = fine[b - 1] > fine[b] || (fine[b - 1] == fine[b] && level[b - 1] > level[b]);
            if (!later) break;
            int swap;
            swap = fine[b], fine[b] = fine[b - 1], fine[b - 1] = swap;
            swap = phase[b], phase[b] = phase[b - 1], phase[b - 1] = swap;
            swap = side[b], side[b] = side[b - 1], side[b - 1] = swap;
            swap = level[b], level[b] = level[b - 1], level[b - 1] = swap;
        }
    }

    /* Integrate between edges */
    int pos = 0;
    for (int e = 0; e < count; e++) {
        if (fine[e] > pos) {
            integrate((fine[e] - pos) * T_FINE);
            pos = fine[e];
        }
        record_edge(phase[e], side[e], level[e], st.clock * PLANT_FINE_STEPS + fine[e]);
        if (side[e])
            st.hs[phase[e]] = level[e];
        else
            st.ls[phase[e]] = level[e];
    }
    if (pos < PLANT_FINE_STEPS) integrate((PLANT_FINE_STEPS - pos) * T_FINE);
    st.clock++;
    st.t = st.clock * T_CLK;

    /* Heat the windings from conduction losses */
    double heat = 1.0 + params.dcr_tempco * (temperature() - 25.0);
    double loss = 0.0;
    for (int k = 0; k < NP; k++) {
        double amps = st.x.i[k];
        double r = params.dcr[k] * heat + st.series[k] + (st.hs[k] ? params.r_hs : st.ls[k] ? params.r_ls : 0.0);
        loss += amps * amps * r;
        if (!st.hs[k] && !st.ls[k]) loss += fabs(amps) * params.v_diode;
    }
    st.rise += (params.r_th * loss - st.rise) * T_CLK / params.tau_th;

    if (!(st.options & PLANT_OPT_VIN_RES)) st.x.vin = source_at(st.t);
    update_edges();
}

double plant_vout(void)
{
    double net = plant_itotal() - ramp_at(&st.load, st.t);
    return st.x.vc + params.esr * (net + source_into(st.x.vc, net));
}

double plant_iph(int phase)
{
    return (phase >= 0 && phase < NP) ? st.x.i[phase] : 0.0;
}

double plant_itotal(void)
{
    double sum = 0.0;
    for (int k = 0; k < NP; k++) sum += st.x.i[k];
    return sum;
}

double plant_iload(void)
{
    return ramp_at(&st.load, st.t);
}

double plant_vin(void)
{
    return vin_of(&st.x, st.t);
}

double plant_temp(void)
{
    return temperature();
}

double plant_time(void)
{
    return st.t;
}

long long plant_clock(void)
{
    return st.clock;
}

int plant_strobe(void)
{
    double now = (double)st.clock;
    for (int e = 0; e < st.edge_count && st.edges[e] <= now; e++)
        if (now < st.edges[e] + params.strobe_clocks) return 1;
    return 0;
}

int plant_spike_due(int channel)
{
    double now = (double)st.clock;
    int near = 0;
    int spike = 0;
    if (channel < 0 || channel >= PLANT_CHANNELS) return 0;
    for (int e = 0; e < st.edge_count && !near; e++)
        near = st.edges[e] >= now - st.before && st.edges[e] <= now + st.after;

    /* Draw the spike, more likely right after a spiked sample */
    if (near) spike = uniform() < (st.last_spike[channel] ? st.run_fraction : st.fraction);
    st.last_spike[channel] = spike;
    st.samples[channel]++;
    st.spikes[channel] += spike;
    return spike;
}

int plant_spike_code(int channel)
{
    return (channel >= PLANT_CHAN_IPH(0) && channel <= PLANT_CHAN_IPH(NP - 1)) ? 1023 : 4095;
}

int plant_spike_count(int channel)
{
    return (channel >= 0 && channel < PLANT_CHANNELS) ? st.spikes[channel] : 0;
}

int plant_sample_count(int channel)
{
    return (channel >= 0 && channel < PLANT_CHANNELS) ? st.samples[channel] : 0;
}

static int clamp_code(double value, int top)
{
    if (value < 0.0) return 0;
    if (value > top) return top;
    return (int)lround(value);
}

int plant_adc_vout_code(double volts)
{
    return clamp_code(volts / params.vout_lsb, 4095);
}

int plant_adc_iph_code(double amps)
{
    return clamp_code(params.iph_zero + amps / params.iph_lsb, 1023);
}

int plant_adc_vin_code(double volts)
{
    return clamp_code(volts / params.vin_lsb, 4095);
}

int plant_adc_temp_code(double celsius)
{
    return clamp_code((celsius - params.temp_zero) / params.temp_lsb, 4095);
}

int plant_shoot_through(void)
{
    return st.shoot;
}

int plant_min_dead(int phase, int edge)
{
    if (phase < 0 || phase >= NP || edge < 0 || edge > 1) return -1;
    return st.min_dead[phase][edge] == INT_MAX ? -1 : st.min_dead[phase][edge];
}

int plant_min_on(int phase)
{
    if (phase < 0 || phase >= NP) return -1;
    return st.min_on[phase] == INT_MAX ? -1 : st.min_on[phase];
}

double plant_energy_in(void)
{
    return st.energy_in;
}

double plant_energy_out(void)
{
    return st.energy_out;
}

const plant_params_t *plant_params(void)
{
    return &params;
}
