/* Plant self-test */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "qd_plant.h"

#define NP PLANT_PHASES
#define FINE PLANT_FINE_STEPS
#define T_CLK (1.0 / PLANT_CLOCK_HZ)
#define PERIOD 1200

static int passed;
static int failed;
static const plant_params_t *par;

static void check(int ok, const char *name, double got, double want)
{
    if (ok)
        passed++;
    else
        failed++;
    printf("  %-4s %-44s got %12.6g  want %12.6g\n", ok ? "ok" : "FAIL", name, got, want);
}

static void check_near(const char *name, double got, double want, double tol)
{
    check(fabs(got - want) <= tol, name, got, want);
}

/* Solve L x = b on the active block of the scaled inductance by Cholesky, independent of the plant */

static void solve_block(int mask, const double scale[NP], const double b[NP], double x[NP])
{
    double a[NP][NP], low[NP][NP] = {{0}}, y[NP];
    int index[NP], n = 0;
    for (int k = 0; k < NP; k++) {
        x[k] = 0.0;
        if ((mask >> k) & 1) index[n++] = k;
    }
    for (int r = 0; r < n; r++)
        for (int c = 0; c < n; c++)
            a[r][c] = par->l_nh[index[r]][index[c]] * 1e-9 * scale[index[r]] * scale[index[c]];
    for (int r = 0; r < n; r++) {
        for (int c = 0; c <= r; c++) {
            double sum = a[r][c];
            for (int k = 0; k < c; k++) sum -= low[r][k] * low[c][k];
            low[r][c] = (r == c) ? sqrt(sum) : sum / low[c][c];
        }
    }
    for (int r = 0; r < n; r++) {
        double sum = b[index[r]];
        for (int k = 0; k < r; k++) sum -= low[r][k] * y[k];
        y[r] = sum / low[r][r];
    }
    for (int r = n - 1; r >= 0; r--) {
        double sum = y[r];
        for (int k = r + 1; k < n; k++) sum -= low[k][r] * x[index[k]];
        x[index[r]] = sum / low[r][r];
    }
}

static void solve_l(const double scale[NP], const double b[NP], double x[NP])
{
    solve_block((1 << NP) - 1, scale, b, x);
}

/* Gate pattern of one phase in fine steps within its period */

typedef struct {
    long start;
    long hs_on;
    long on_time;
    long dead_rise;
    long dead_fall;
} pattern_t;

static int hs_level(const pattern_t *p, long t)
{
    if (t < PERIOD * FINE + p->start + p->hs_on) return 0;
    long rel = ((t - p->start - p->hs_on) % (PERIOD * FINE) + PERIOD * FINE) % (PERIOD * FINE);
    return rel < p->on_time;
}

static int ls_level(const pattern_t *p, long t)
{
    if (t < PERIOD * FINE + p->start + p->hs_on) return 0;
    long rel = ((t - p->start - p->hs_on) % (PERIOD * FINE) + PERIOD * FINE) % (PERIOD * FINE);
    return rel >= p->on_time + p->dead_fall && rel < PERIOD * FINE - p->dead_rise;
}

/* Drive one clock from the patterns and return the per-phase fine-step counts of each state */

static void drive_clock(const pattern_t *pat, int count, long clock, int hs_steps[NP], int ls_steps[NP])
{
    int hs_mask = 0, ls_mask = 0, hs_fine = 0, ls_fine = 0;
    for (int k = 0; k < count; k++) {
        hs_steps[k] = ls_steps[k] = 0;
        for (int f = 0; f < FINE; f++) {
            long t = clock * FINE + f;
            int hs = hs_level(&pat[k], t), ls = ls_level(&pat[k], t);
            hs_steps[k] += hs;
            ls_steps[k] += ls;
            if (hs != hs_level(&pat[k], t - 1)) hs_fine |= f << (4 * k);
            if (ls != ls_level(&pat[k], t - 1)) ls_fine |= f << (4 * k);
        }
        hs_mask |= hs_level(&pat[k], clock * FINE + FINE - 1) << k;
        ls_mask |= ls_level(&pat[k], clock * FINE + FINE - 1) << k;
    }
    plant_step(hs_mask, ls_mask, hs_fine, ls_fine);
}

static void test_codes(void)
{
    printf("ADC codes\n");
    check_near("vout 12.000 V", plant_adc_vout_code(12.0), 3000, 0);
    check_near("vout 12.002 V rounds up", plant_adc_vout_code(12.002), 3001, 0);
    check_near("vout above full scale", plant_adc_vout_code(20.0), 4095, 0);
    check_near("vout below zero", plant_adc_vout_code(-1.0), 0, 0);
    check_near("current zero", plant_adc_iph_code(0.0), 512, 0);
    check_near("current 10 A", plant_adc_iph_code(10.0), 672, 0);
    check_near("current -40 A clamps", plant_adc_iph_code(-40.0), 0, 0);
    check_near("current 40 A clamps", plant_adc_iph_code(40.0), 1023, 0);
    check_near("vin 48 V", plant_adc_vin_code(48.0), 3000, 0);
    check_near("temperature 25 C", plant_adc_temp_code(25.0), 1424, 0);
    check_near("spike code vout", plant_spike_code(PLANT_CHAN_VOUT), 4095, 0);
    check_near("spike code current", plant_spike_code(PLANT_CHAN_IPH(3)), 1023, 0);
}

static void test_fine_edges(void)
{
    printf("Sub-clock edges on one winding\n");
    double l00 = par->l_nh[0][0] * 1e-9;
    double worst = 0.0, step_err = 0.0, prev = 0.0;
    for (int f = 0; f < FINE; f++) {
        plant_init(1, 0);
        plant_set_vout(12.0);

        /* Build a positive current, then open both switches for one clock */
        for (int n = 0; n < 20; n++) plant_step(1, 0, 0, 0);
        plant_step(0, 0, 0, 0);
        double i0 = plant_iph(0), v0 = plant_vout();
        plant_step(1, 0, f, 0);
        double i1 = plant_iph(0), v1 = plant_vout();

        double vout = 0.5 * (v0 + v1), amps = 0.5 * (i0 + i1);
        double r = par->dcr[0];
        double diode = -par->v_diode - vout - r * amps;
        double high = par->vin_nom - amps * par->r_hs - vout - r * amps;
        double want = (f * diode + (FINE - f) * high) / FINE * T_CLK / l00;
        double err = fabs((i1 - i0) - want) / fabs(want);
        if (err > worst) worst = err;
        if (f > 0) {
            double step = prev - (i1 - i0);
            double ideal = (high - diode) / FINE * T_CLK / l00;
            if (fabs(step - ideal) / ideal > step_err) step_err = fabs(step - ideal) / ideal;
        }
        prev = i1 - i0;
    }
    check(worst < 1e-3, "current step vs fine code, worst rel. error", worst, 1e-3);
    check(step_err < 2e-3, "change per fine step, worst rel. error", step_err, 2e-3);
}

static void test_diode(void)
{
    printf("Body diode and open winding\n");
    plant_init(2, 0);
    plant_set_vout(12.0);
    plant_set_load(1.0, 0.0);
    for (int n = 0; n < 40; n++) plant_step(1, 0, 0, 0);
    double i0 = plant_iph(0), lowest = i0;
    double load_energy = 0.0, out0 = plant_energy_out();
    int zero_at = -1;
    for (int n = 0; n < 400; n++) {
        double v0 = plant_vout();
        plant_step(0, 0, 0, 0);
        load_energy += 0.5 * (v0 + plant_vout()) * plant_iload() * T_CLK;
        if (plant_iph(0) < lowest) lowest = plant_iph(0);
        if (zero_at < 0 && plant_iph(0) == 0.0) zero_at = n + 1;
    }
    double want = i0 * par->l_nh[0][0] * 1e-9 / (par->v_diode + plant_vout()) / T_CLK;
    check(lowest >= 0.0, "current never negative", lowest, 0.0);
    check_near("current held at zero", plant_iph(0), 0.0, 0.0);
    check_near("clocks to zero", zero_at, want, 2.0);
    check_near("other windings stay open", fabs(plant_itotal() - plant_iph(0)), 0.0, 0.0);
    check_near("load energy across the zero crossing (rel.)", (plant_energy_out() - out0) / load_energy, 1.0, 1e-5);
}

static void test_induced(void)
{
    printf("Diode conduction induced in open windings\n");
    plant_init(12, 0);
    plant_set_vout(1.0);
    double ones[NP] = {1, 1, 1, 1, 1, 1};
    double worst = 0.0, range_err = 0.0;
    for (int n = 0; n < 60; n++) {
        double before[NP], v[NP], want[NP];
        double vout = plant_vout();
        int mask = 1;
        for (int k = 0; k < NP; k++) before[k] = plant_iph(k);
        plant_step(1, 0, 0, 0);

        /* Take the conducting set from the currents, diode windings at -Vf */
        for (int k = 1; k < NP; k++)
            if (before[k] > 0.0 && plant_iph(k) > 0.0) mask |= 1 << k;
        for (int k = 0; k < NP; k++) {
            double mid = 0.5 * (before[k] + plant_iph(k));
            double node = (k == 0) ? par->vin_nom - mid * par->r_hs : -par->v_diode;
            v[k] = node - 0.5 * (vout + plant_vout()) - par->dcr[k] * mid;
        }
        solve_block(mask, ones, v, want);
        if (n < 5 || n == 59) continue;
        for (int k = 0; k < NP; k++) {
            if (!((mask >> k) & 1)) {
                double induced = 0.5 * (vout + plant_vout());
                for (int a = 0; a < NP; a++) induced += par->l_nh[k][a] * 1e-9 * want[a];
                if (induced < -par->v_diode - 1e-6 && -par->v_diode - induced > range_err)
                    range_err = -par->v_diode - induced;
                continue;
            }
            double got = (plant_iph(k) - before[k]) / T_CLK;
            double err = fabs(got - want[k]) / fabs(want[0]);
            if (err > worst) worst = err;
        }
    }
    check(plant_iph(1) > 0.1, "neighbour current from its low-side diode", plant_iph(1), 0.1);
    check(worst < 1e-3, "slopes of the conducting set, worst rel.", worst, 1e-3);
    check(range_err == 0.0, "open windings within the diode clamps (V)", range_err, 0.0);
}

static void test_saturation(void)
{
    printf("Saturating winding (phase 2)\n");
    plant_init(3, PLANT_OPT_SAT | PLANT_OPT_SAT_PHASE(2));
    plant_set_vout(12.0);
    double worst = 0.0, slope_low = 0.0, slope_high = 0.0;
    for (int n = 0; n < 4000 && plant_iph(2) < 17.5; n++) {
        double before[NP], scale[NP], v[NP], want[NP];
        double vout = plant_vout();
        for (int k = 0; k < NP; k++) before[k] = plant_iph(k);
        plant_step(1 << 2, 0x3F & ~(1 << 2), 0, 0);

        /* Expect the slope of the scaled matrix at the mid-clock current */
        for (int k = 0; k < NP; k++) {
            double mid = 0.5 * (before[k] + plant_iph(k));
            double factor = 1.0, mag = fabs(mid);
            if (k == 2 && mag >= par->sat_full)
                factor = par->sat_floor;
            else if (k == 2 && mag > par->sat_knee)
                factor = 1.0 - (1.0 - par->sat_floor) * (mag - par->sat_knee) / (par->sat_full - par->sat_knee);
            scale[k] = sqrt(factor);
            double node = (k == 2) ? par->vin_nom - mid * par->r_hs : -mid * par->r_ls;
            v[k] = node - 0.5 * (vout + plant_vout()) - par->dcr[k] * mid;
        }
        solve_l(scale, v, want);
        double got = (plant_iph(2) - before[2]) / T_CLK;
        double err = fabs(got - want[2]) / fabs(want[2]);

        /* Skip the two clocks that straddle a corner of the inductance curve */
        int corner = (before[2] < par->sat_knee && plant_iph(2) > par->sat_knee)
                     || (before[2] < par->sat_full && plant_iph(2) > par->sat_full);
        if (!corner && err > worst) worst = err;
        if (before[2] > 8.0 && slope_low == 0.0) slope_low = got;
        if (before[2] > 17.0 && slope_high == 0.0) slope_high = got;
    }
    check(worst < 2e-3, "phase 2 slope vs scaled matrix, worst rel.", worst, 2e-3);
    check(slope_high > 2.0 * slope_low, "saturated slope over unsaturated slope", slope_high / slope_low, 2.0);
}

static void test_fault_injection(void)
{
    printf("Fault injection: shorted turns, saturation set at run time, overvoltage source\n");

    /* Shorted turns on phase 4 scale its winding by a quarter of the inductance */
    plant_init(7, 0);
    plant_set_vout(12.0);
    plant_set_winding_fault(4, 0.25);
    double worst = 0.0;
    for (int n = 0; n < 200; n++) {
        double before[NP], scale[NP], v[NP], want[NP];
        double vout = plant_vout();
        for (int k = 0; k < NP; k++) before[k] = plant_iph(k);
        plant_step(1 << 4, 0x3F & ~(1 << 4), 0, 0);
        for (int k = 0; k < NP; k++) {
            double mid = 0.5 * (before[k] + plant_iph(k));
            scale[k] = (k == 4) ? 0.5 : 1.0;
            double node = (k == 4) ? par->vin_nom - mid * par->r_hs : -mid * par->r_ls;
            v[k] = node - 0.5 * (vout + plant_vout()) - par->dcr[k] * mid;
        }
        solve_l(scale, v, want);
        double err = fabs((plant_iph(4) - before[4]) / T_CLK - want[4]) / fabs(want[4]);
        if (err > worst) worst = err;
    }
    check(worst < 2e-3, "phase 4 slope with shorted turns, worst rel.", worst, 2e-3);

    /* Saturation switched on at run time matches the option of plant_init */
    double with_option = 0.0, at_run_time = 0.0;
    for (int pass = 0; pass < 2; pass++) {
        plant_init(3, pass ? 0 : PLANT_OPT_SAT | PLANT_OPT_SAT_PHASE(2));
        if (pass) plant_set_saturation(2);
        plant_set_vout(12.0);
        for (int n = 0; n < 2000; n++) plant_step(1 << 2, 0x3F & ~(1 << 2), 0, 0);
        if (pass)
            at_run_time = plant_iph(2);
        else
            with_option = plant_iph(2);
    }
    check_near("saturation set at run time, phase 2 current", at_run_time, with_option, 1e-12);

    /* An overvoltage source charges the idle output through its resistance */
    const double source = 14.0, ohms = 1e-3;
    plant_init(8, 0);
    plant_set_vout(12.0);
    plant_set_overvoltage(source, ohms);
    double tau = (ohms + par->esr) * par->c_out;
    worst = 0.0;
    for (int n = 1; n <= 2400; n++) {
        plant_step(0, 0, 0, 0);
        double vc = source - (source - 12.0) * exp(-plant_time() / tau);
        double want = vc + par->esr * (source - vc) / (ohms + par->esr);
        double err = fabs(plant_vout() - want);
        if (err > worst) worst = err;
    }
    check(worst < 1e-4, "overvoltage source charge curve, worst error (V)", worst, 1e-4);
    check_near("source current after 5 us (A)", plant_source_current(),
               (source - 12.0) * exp(-plant_time() / tau) / (ohms + par->esr), 0.5);
    plant_set_overvoltage(0.0, 0.0);
    double held = plant_vout();
    for (int n = 0; n < 100; n++) plant_step(0, 0, 0, 0);
    check_near("source off, output holds (V)", plant_vout(), held, 1e-9);
}

/* Five phases at the six-phase offsets with phase 4 open, its winding scaled by factor */

static void five_phase_run(double factor, double peak[NP], double *open_max)
{
    const int offsets[NP] = {0, 200, 400, 600, 800, 1000};
    plant_init(9, 0);
    plant_set_vout(12.0);
    plant_set_load(45.0, 0.0);
    plant_set_winding_fault(4, factor);
    *open_max = 0.0;
    for (int k = 0; k < NP; k++) peak[k] = 0.0;
    for (long n = 0; n < 300L * PERIOD; n++) {
        int hs = 0, ls = 0;
        for (int k = 0; k < NP; k++) {
            int at = (int)((n - offsets[k] + PERIOD) % PERIOD);
            if (k == 4) continue;
            if (at < PERIOD / 4)
                hs |= 1 << k;
            else if (at >= PERIOD / 4 + 3 && at < PERIOD - 2)
                ls |= 1 << k;
        }
        plant_step(hs, ls, 0, 0);
        if (fabs(plant_iph(4)) > *open_max) *open_max = fabs(plant_iph(4));
        if (n < 200L * PERIOD) continue;
        for (int k = 0; k < NP; k++)
            if (plant_iph(k) > peak[k]) peak[k] = plant_iph(k);
    }
}

static void test_open_shorted(void)
{
    printf("Open winding with shorted turns (phase 4 off, five phases at 45 A)\n");
    double healed[NP], shorted[NP], healed_open, shorted_open, worst = 0.0;
    five_phase_run(1.0, healed, &healed_open);
    five_phase_run(0.15, shorted, &shorted_open);
    for (int k = 0; k < NP; k++)
        if (fabs(shorted[k] - healed[k]) > worst) worst = fabs(shorted[k] - healed[k]);
    check_near("shorted winding current while open (A)", shorted_open, 0.0, 0.0);
    check(worst < 0.1, "phase peaks against the healed winding (A)", worst, 0.1);
}

static void test_stimulus(void)
{
    printf("Load, source, temperature, prebias\n");
    plant_init(4, 0);
    plant_set_vout(5.0);
    check_near("prebias", plant_vout(), 5.0, 1e-12);
    plant_set_load(10.0, 0.0);
    check_near("load step", plant_iload(), 10.0, 1e-12);
    plant_set_load(50.0, 100.0);
    for (int n = 0; n < 100; n++) plant_step(0, 0, 0, 0);
    check_near("load at 100 clocks, 100 A/us", plant_iload(), 10.0 + 100e6 * 100 * T_CLK, 1e-9);
    for (int n = 0; n < 300; n++) plant_step(0, 0, 0, 0);
    check_near("load reaches target", plant_iload(), 50.0, 1e-12);
    double ramp = 40.0 / 100e6 / T_CLK;
    double dv = -(10.0 * 400 + 40.0 * (400 - 0.5 * ramp)) * T_CLK / par->c_out;
    check_near("capacitor discharged by load", plant_vout(), 5.0 + dv - 50.0 * par->esr, 2e-3);

    plant_init(5, 0);
    plant_vin_dip(12.0, 10.0, 20.0, 10.0);
    double at[4] = {5e-6, 20e-6, 35e-6, 45e-6}, want[4] = {42.0, 36.0, 42.0, 48.0};
    for (int j = 0; j < 4; j++) {
        while (plant_time() < at[j] - 0.5 * T_CLK) plant_step(0, 0, 0, 0);
        char name[64];
        snprintf(name, sizeof name, "vin dip at %.0f us", at[j] * 1e6);
        check_near(name, plant_vin(), want[j], 0.01);
    }

    plant_init(6, 0);
    plant_set_ambient(85.0, 10.0);
    while (plant_time() < 0.5e-3) plant_step(0, 0, 0, 0);
    check_near("ambient ramp after 0.5 ms", plant_temp(), 30.0, 0.01);
}

static void test_noise(void)
{
    printf("Inverter strobes and spikes\n");
    plant_init(7, 0);
    plant_strobe_burst(10.0, 3, 100.0);
    int high = 0, first = -1;
    for (int n = 0; n < 200; n++) {
        if (plant_strobe()) {
            high++;
            if (first < 0) first = n;
        }
        plant_step(0, 0, 0, 0);
    }
    check_near("strobe clocks high", high, 3 * par->strobe_clocks, 0);
    check_near("first strobe clock", first, ceil(10e-9 / T_CLK), 0);

    /* Count spikes from isolated Poisson edges */
    double fractions[2] = {1.0, 0.5};
    for (int j = 0; j < 2; j++) {
        plant_init(8 + j, 0);
        plant_set_strobes(1e6, 0.0, 0.0);
        plant_set_spikes(fractions[j], fractions[j], 50.0, 50.0);
        int samples = 20000;
        for (long n = 0; n < 100L * samples; n++) {
            if (n % 100 == 0) plant_spike_due(PLANT_CHAN_VOUT);
            plant_step(0, 0, 0, 0);
        }
        double window = 100e-9 / T_CLK, rate = 1e6 * T_CLK;
        double want = fractions[j] * (1.0 - exp(-rate * window));
        double got = (double)plant_spike_count(PLANT_CHAN_VOUT) / plant_sample_count(PLANT_CHAN_VOUT);
        double sigma = sqrt(want * (1.0 - want) / samples);
        char name[64];
        snprintf(name, sizeof name, "spiked fraction, fraction %.1f", fractions[j]);
        check_near(name, got, want, 4.0 * sigma);
    }

    /* Measure runs from bursts at the sample spacing */
    plant_init(10, 0);
    plant_set_strobes(2e5, 0.8, 100 * T_CLK * 1e9);
    plant_set_spikes(1.0, 1.0, 50.0, 50.0);
    int run = 0, runs = 0, total = 0, long_runs = 0;
    for (long n = 0; n < 100L * 40000; n++) {
        if (n % 100 == 0) {
            if (plant_spike_due(PLANT_CHAN_VOUT)) {
                run++;
            } else if (run) {
                runs++;
                total += run;
                long_runs += run >= 4;
                run = 0;
            }
        }
        plant_step(0, 0, 0, 0);
    }
    double mean = runs ? (double)total / runs : 0.0;
    double want = 0.0, p = 1.0;
    for (int k = 1; k <= 16; k++, p *= 0.8) want += k * p * (k < 16 ? 0.2 : 1.0);
    check_near("mean run length of bursts", mean, want, 0.1 * want);
    check(long_runs > 0, "runs of four or more spikes", long_runs, 1);
}

/* Six phases at 25% duty and 60 degree offsets, open loop */

static void test_open_loop(int options)
{
    const double iload = 60.0;
    const long dead_rise = 6, dead_fall = 10;
    pattern_t pat[NP];
    for (int k = 0; k < NP; k++) {
        pat[k].start = (long)k * 200 * FINE;
        pat[k].hs_on = 3;
        pat[k].on_time = PERIOD * FINE / 4;
        pat[k].dead_rise = dead_rise;
        pat[k].dead_fall = dead_fall;
    }

    /* Solve the DC operating point independently */
    double d_hs = 0.25, d_dead = (double)(dead_rise + dead_fall) / (PERIOD * FINE), d_ls = 1.0 - d_hs - d_dead;
    double sum_g = 0.0, sum_v = 0.0;
    for (int k = 0; k < NP; k++) {
        double rt = par->dcr[k] + d_hs * par->r_hs + d_ls * par->r_ls;
        sum_g += 1.0 / rt;
        sum_v += (d_hs * par->vin_nom - d_dead * par->v_diode) / rt;
    }
    double vout_dc = (sum_v - iload) / sum_g;

    plant_init(11, options);
    plant_set_load(iload, 0.0);
    plant_set_vout(vout_dc);
    int hs_steps[NP], ls_steps[NP];
    long clock = 0;
    printf("  settling 3 ms\n");
    for (; clock < 1440000; clock++) drive_clock(pat, NP, clock, hs_steps, ls_steps);

    /* Measure over 40 periods with an independent energy account */
    double e_in = 0.0, e_out = 0.0, e_loss = 0.0, vsum = 0.0, vinsum = 0.0, iinsum = 0.0, isum[NP] = {0};
    double plant_in0 = plant_energy_in();
    double stored0 = 0.0, stored1 = 0.0;
    double hi[NP], lo[NP];
    for (int k = 0; k < NP; k++) hi[k] = lo[k] = plant_iph(k);
    for (int pass = 0; pass < 2; pass++) {
        double *stored = pass ? &stored1 : &stored0;
        double icap = plant_itotal() - plant_iload();
        double vc = plant_vout() - par->esr * icap;
        *stored = 0.5 * par->c_out * vc * vc;
        for (int r = 0; r < NP; r++)
            for (int c = 0; c < NP; c++) *stored += 0.5 * par->l_nh[r][c] * 1e-9 * plant_iph(r) * plant_iph(c);
        if (pass) break;
        long stop = clock + 40L * PERIOD;
        for (; clock < stop; clock++) {
            double a[NP], vin0 = plant_vin(), vout0 = plant_vout(), cap0 = plant_itotal() - plant_iload();
            double heat = 1.0 + par->dcr_tempco * (plant_temp() - 25.0);
            for (int k = 0; k < NP; k++) a[k] = plant_iph(k);
            drive_clock(pat, NP, clock, hs_steps, ls_steps);
            double vin1 = plant_vin(), vout1 = plant_vout(), cap1 = plant_itotal() - plant_iload();
            for (int k = 0; k < NP; k++) {
                double b = plant_iph(k);
                double mean = 0.5 * (a[k] + b), square = (a[k] * a[k] + a[k] * b + b * b) / 3.0;
                double hs = hs_steps[k] / (double)FINE, ls = ls_steps[k] / (double)FINE;
                e_in += 0.5 * (vin0 + vin1) * hs * mean * T_CLK;
                iinsum += hs * mean;
                e_loss += ((hs * par->r_hs + ls * par->r_ls + par->dcr[k] * heat) * square
                           + (1.0 - hs - ls) * par->v_diode * fabs(mean)) * T_CLK;
                isum[k] += mean;
                if (b > hi[k]) hi[k] = b;
                if (b < lo[k]) lo[k] = b;
            }
            e_loss += par->esr * (cap0 * cap0 + cap0 * cap1 + cap1 * cap1) / 3.0 * T_CLK;
            e_out += 0.5 * (vout0 + vout1) * iload * T_CLK;
            vsum += 0.5 * (vout0 + vout1);
            vinsum += 0.5 * (vin0 + vin1);
        }
    }
    long clocks = 40L * PERIOD;
    double vout_mean = vsum / clocks;
    if (options & PLANT_OPT_VIN_RES) {
        double droop = par->r_src * iinsum / clocks;
        check_near("vin droop over source resistance (V)", par->vin_nom - vinsum / clocks, droop, 0.02 * droop);
        return;
    }

    check_near("mean vout vs DC solution (V)", vout_mean, vout_dc, 3e-3);
    double total = 0.0;
    for (int k = 0; k < NP; k++) total += isum[k] / clocks;
    check_near("sum of phase currents (A)", total, iload, 0.05);

    /* Integrate the analytic coupled ripple from the ideal switch nodes */
    double worst = 0.0;
    double cur[NP] = {0}, top[NP], bottom[NP];
    for (int k = 0; k < NP; k++) top[k] = bottom[k] = 0.0;
    double ones[NP] = {1, 1, 1, 1, 1, 1};
    for (long t = 2 * PERIOD * FINE; t < 3 * PERIOD * FINE; t++) {
        double v[NP], slope[NP];
        for (int k = 0; k < NP; k++) {
            int hs = hs_level(&pat[k], t), ls = ls_level(&pat[k], t);
            v[k] = (hs ? par->vin_nom : ls ? 0.0 : -par->v_diode) - vout_mean;
        }
        solve_l(ones, v, slope);
        for (int k = 0; k < NP; k++) {
            cur[k] += slope[k] * T_CLK / FINE;
            if (cur[k] > top[k]) top[k] = cur[k];
            if (cur[k] < bottom[k]) bottom[k] = cur[k];
        }
    }
    for (int k = 0; k < NP; k++) {
        double want = top[k] - bottom[k], got = hi[k] - lo[k];
        double err = fabs(got - want) / want;
        if (err > worst) worst = err;
        printf("  phase %d ripple %.3f A, analytic %.3f A\n", k, got, want);
    }
    check(worst < 0.02, "phase ripple vs analytic, worst rel.", worst, 0.02);

    double balance = e_in - e_out - e_loss - (stored1 - stored0);
    check(fabs(balance) < 5e-3 * e_in, "energy balance residual / input", balance / e_in, 5e-3);
    check_near("plant input energy vs own account (rel.)", (plant_energy_in() - plant_in0) / e_in, 1.0, 5e-3);

    int dead_ok = 1, on_ok = 1;
    for (int k = 0; k < NP; k++) {
        dead_ok &= plant_min_dead(k, PLANT_EDGE_RISE) == dead_rise && plant_min_dead(k, PLANT_EDGE_FALL) == dead_fall;
        on_ok &= plant_min_on(k) == PERIOD * FINE / 4;
    }
    check(dead_ok, "recorded dead times (fine steps)", plant_min_dead(0, PLANT_EDGE_FALL), (double)dead_fall);
    check(on_ok, "recorded minimum on-time (fine steps)", plant_min_on(0), PERIOD * FINE / 4);
    check_near("shoot-through intervals", plant_shoot_through(), 0, 0);
}

/* Programmed imbalance from added series resistance */

static void series_run(const double extra[NP], double mean[NP], double *vout_mean, double *lowest)
{
    pattern_t pat[NP];
    for (int k = 0; k < NP; k++) {
        pat[k].start = (long)k * 200 * FINE;
        pat[k].hs_on = 3;
        pat[k].on_time = PERIOD * FINE / 4;
        pat[k].dead_rise = 6;
        pat[k].dead_fall = 10;
    }
    plant_init(11, 0);
    for (int k = 0; k < NP; k++) plant_set_series_resistance(k, extra[k]);
    plant_set_load(45.0, 0.0);
    plant_set_vout(11.5);
    int hs_steps[NP], ls_steps[NP];
    long clock = 0;
    for (; clock < 1440000; clock++) drive_clock(pat, NP, clock, hs_steps, ls_steps);
    double vsum = 0.0;
    *lowest = plant_iph(0);
    for (int k = 0; k < NP; k++) mean[k] = 0.0;
    for (long n = 0; n < 40L * PERIOD; n++, clock++) {
        double before[NP];
        for (int k = 0; k < NP; k++) before[k] = plant_iph(k);
        drive_clock(pat, NP, clock, hs_steps, ls_steps);
        for (int k = 0; k < NP; k++) {
            mean[k] += 0.5 * (before[k] + plant_iph(k)) / (40.0 * PERIOD);
            if (plant_iph(k) < *lowest) *lowest = plant_iph(k);
        }
        vsum += plant_vout();
    }
    *vout_mean = vsum / (40.0 * PERIOD);
}

static void test_series(void)
{
    printf("Programmed imbalance: 0.75 mOhm added to phase 2, 1.5 mOhm to phase 5, 45 A at 25%% duty\n");
    const double none[NP] = {0};
    const double extra[NP] = {0, 0, 0.75e-3, 0, 0, 1.5e-3};
    double base[NP], moved[NP], vout_base, vout_moved, low_base, low_moved;
    printf("  settling 3 ms without, then with the added resistance\n");
    series_run(none, base, &vout_base, &low_base);
    series_run(extra, moved, &vout_moved, &low_moved);

    /* A phase current below zero in a dead time flips its diode and moves its mean drive by up to
       48.7 V times the dead time over the period, which the DC prediction below leaves out */
    check(fmin(low_base, low_moved) > 0.0, "lowest phase current, both runs (A)", fmin(low_base, low_moved), 0.0);

    /* Predict each change from the DC conductances, each phase path held at its own mean drive */
    double worst = 0.0, largest = 0.0;
    for (int k = 0; k < NP; k++) {
        double d_hs = 0.25, d_ls = 1.0 - d_hs - 16.0 / (PERIOD * FINE);
        double rt = par->dcr[k] + d_hs * par->r_hs + d_ls * par->r_ls;
        double drive = vout_base + base[k] * rt;
        double want = (drive - vout_moved) / (rt + extra[k]) - base[k];
        double got = moved[k] - base[k];
        printf("  phase %d: %.3f A to %.3f A, change %+.3f A, predicted %+.3f A\n", k, base[k], moved[k], got, want);
        if (fabs(got - want) > worst) worst = fabs(got - want);
        if (fabs(want) > largest) largest = fabs(want);
    }
    check(largest > 1.0, "largest predicted change of a phase (A)", largest, 1.0);
    check(worst < 0.05 * largest, "phase current change vs DC prediction (A)", worst, 0.05 * largest);
    check(plant_series_resistance(5) == 1.5e-3, "series resistance read back (Ohm)", plant_series_resistance(5),
          1.5e-3);
    plant_set_series_resistance(-1, 0.0);
    check(plant_series_resistance(5) == 0.0, "series resistance cleared (Ohm)", plant_series_resistance(5), 0.0);
}

/* Parameter listing for comparison with the Python model */

static void print_params(void)
{
    for (int r = 0; r < NP; r++)
        for (int c = 0; c < NP; c++) printf("l_nh_%d%d %.9g\n", r, c, par->l_nh[r][c]);
    for (int k = 0; k < NP; k++) printf("dcr_%d %.9g\n", k, par->dcr[k]);
    printf("dcr_tempco %.9g\nr_hs %.9g\nr_ls %.9g\nv_diode %.9g\n", par->dcr_tempco, par->r_hs, par->r_ls,
           par->v_diode);
    printf("sat_knee %.9g\nsat_full %.9g\nsat_floor %.9g\n", par->sat_knee, par->sat_full, par->sat_floor);
    printf("c_out %.9g\nesr %.9g\nvin_nom %.9g\nr_src %.9g\nc_in %.9g\n", par->c_out, par->esr, par->vin_nom,
           par->r_src, par->c_in);
    printf("t_ambient %.9g\nr_th %.9g\ntau_th %.9g\n", par->t_ambient, par->r_th, par->tau_th);
    printf("vout_lsb %.9g\niph_lsb %.9g\niph_zero %d\nvin_lsb %.9g\ntemp_lsb %.9g\ntemp_zero %.9g\n", par->vout_lsb,
           par->iph_lsb, par->iph_zero, par->vin_lsb, par->temp_lsb, par->temp_zero);
}

int main(int argc, char **argv)
{
    par = plant_params();
    if (argc > 1 && strcmp(argv[1], "--params") == 0) {
        print_params();
        return 0;
    }
    test_codes();
    test_fine_edges();
    test_diode();
    test_induced();
    test_saturation();
    test_fault_injection();
    test_open_shorted();
    test_stimulus();
    test_noise();
    test_series();

    printf("Open loop, six phases at 25%% duty, 60 A\n");
    test_open_loop(0);
    printf("Open loop with source resistance\n");
    test_open_loop(PLANT_OPT_VIN_RES);

    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
