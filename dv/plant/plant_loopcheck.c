/* Floating-point loop on the plant */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "comp_coeffs.h"
#include "qd_plant.h"

#define NP PLANT_PHASES
#define FINE PLANT_FINE_STEPS
#define PERIOD 1200
#define GRID_POINTS 12
#define GRID_STEP 100
#define GRID_POS 50
#define RESULT_LATENCY 55
#define UPDATE_LEAD 48
#define DUTY_MAX 45875.0
#define VREF_CODE 3000
#define ERR_LIMIT 131071
#define DEAD_BAND 192
#define QUEUE 64

static int passed;
static int failed;

static void check(int ok, const char *name, double got, double limit)
{
    if (ok)
        passed++;
    else
        failed++;
    printf("  %-4s %-44s got %10.4f  limit %10.4f\n", ok ? "ok" : "FAIL", name, got, limit);
}

typedef struct {
    double b[4];
    double a[4];
    int window[GRID_POINTS];
    int filled;
    double e_hist[3];
    double u_hist[3];
    double newest;
    long ready_at[QUEUE];
    double ready_duty[QUEUE];
    int head;
    int tail;
    double pending[NP];
    double duty[NP];
    int dead_rise;
    int dead_fall;

    /* Open loop: fixed duty, on-time dithered over periods to the exact value */
    int open;
    double open_duty;
    double carry[NP];
    long on[NP];

    /* Figures of a window */
    int watch;
    double duty_min[NP];
    double duty_max[NP];
    double duty_sum[NP];
    double on_sum;
    long loads[NP];
    double grid_sum;
    double code_sum;
    long grid_count;
    double iph_sum[NP];
    double vout_sum;
    long clocks;
} loop_t;

static void loop_init(loop_t *loop, int bank, double start_duty, int dead_rise, int dead_fall)
{
    memset(loop, 0, sizeof(*loop));
    for (int j = 0; j < 4; j++) loop->b[j] = qd_comp_coeffs[bank][j] / 1048576.0;
    loop->a[0] = 1.0;
    for (int j = 0; j < 3; j++) loop->a[j + 1] = qd_comp_coeffs[bank][4 + j] / 1048576.0;
    for (int j = 0; j < 3; j++) loop->u_hist[j] = start_duty;
    loop->newest = start_duty;
    for (int k = 0; k < NP; k++) {
        loop->pending[k] = loop->duty[k] = start_duty;
        loop->on[k] = (long)floor(start_duty * PERIOD * FINE / 65536.0);
    }
    loop->dead_rise = dead_rise;
    loop->dead_fall = dead_fall;
}

static void watch_start(loop_t *loop)
{
    for (int k = 0; k < NP; k++) {
        loop->duty_min[k] = 1e9;
        loop->duty_max[k] = -1e9;
        loop->duty_sum[k] = 0.0;
        loop->loads[k] = 0;
        loop->iph_sum[k] = 0.0;
    }
    loop->on_sum = 0.0;
    loop->grid_sum = loop->code_sum = loop->vout_sum = 0.0;
    loop->grid_count = loop->clocks = 0;
    loop->watch = 1;
}

/* Filter error as the block forms it: (12 vref - 256 S) >>> 3 through the dead band of half a
   code, saturated to 18 bits */

static double window_error(const loop_t *loop)
{
    long sum = 0;
    for (int j = 0; j < GRID_POINTS; j++) sum += loop->window[j];
    long scaled = GRID_POINTS * (long)VREF_CODE * 256 - 256 * sum;
    long err = scaled >= 0 ? scaled / 8 : -((-scaled + 7) / 8);
    if (err > DEAD_BAND)
        err -= DEAD_BAND;
    else if (err < -DEAD_BAND)
        err += DEAD_BAND;
    else
        err = 0;
    if (err > ERR_LIMIT) err = ERR_LIMIT;
    if (err < -ERR_LIMIT - 1) err = -ERR_LIMIT - 1;
    return (double)err;
}

/* Run the compensator on one clean code */

static void loop_sample(loop_t *loop, long clock, int code)
{
    if (!loop->filled) {
        for (int j = 0; j < GRID_POINTS; j++) loop->window[j] = code;
        loop->filled = 1;
    } else {
        memmove(&loop->window[1], &loop->window[0], (GRID_POINTS - 1) * sizeof(int));
        loop->window[0] = code;
    }
    double err = window_error(loop);
    double u = loop->b[0] * err;
    for (int j = 0; j < 3; j++) u += loop->b[j + 1] * loop->e_hist[j] - loop->a[j + 1] * loop->u_hist[j];
    u = fmin(fmax(u, 0.0), DUTY_MAX);
    for (int j = 2; j > 0; j--) {
        loop->e_hist[j] = loop->e_hist[j - 1];
        loop->u_hist[j] = loop->u_hist[j - 1];
    }
    loop->e_hist[0] = err;
    loop->u_hist[0] = u;
    loop->ready_at[loop->tail % QUEUE] = clock + RESULT_LATENCY;
    loop->ready_duty[loop->tail % QUEUE] = u;
    loop->tail++;
}

/* One clock of the loop: grid sample, result queue, update points, gates */

static double loop_clock(loop_t *loop, long clock)
{
    double vout = plant_vout();

    /* Sample the grid */
    if ((clock - GRID_POS) % GRID_STEP == 0) {
        int code = plant_adc_vout_code(vout);
        if (!loop->open) loop_sample(loop, clock, code);
        if (loop->watch) {
            loop->grid_sum += vout;
            loop->code_sum += code;
            loop->grid_count++;
        }
    }
    while (loop->head < loop->tail && loop->ready_at[loop->head % QUEUE] <= clock) {
        loop->newest = loop->ready_duty[loop->head % QUEUE];
        loop->head++;
    }

    /* Load duties and place the edges in fine steps */
    int hs_mask = 0, ls_mask = 0, hs_fine = 0, ls_fine = 0;
    for (int k = 0; k < NP; k++) {
        long start = (long)k * PERIOD / NP;
        long rel = ((clock - start) % PERIOD + PERIOD) % PERIOD;
        if (rel == PERIOD - UPDATE_LEAD) loop->pending[k] = floor(loop->newest + 0.5);
        if (rel == 0) {
            if (loop->open) {
                double exact = loop->open_duty * PERIOD * FINE / 65536.0 + loop->carry[k];
                loop->on[k] = (long)floor(exact);
                loop->carry[k] = exact - loop->on[k];
            } else {
                loop->duty[k] = loop->pending[k];
                loop->on[k] = (long)floor(loop->duty[k] * PERIOD * FINE / 65536.0);
            }
            if (loop->watch) {
                double used = loop->duty[k];
                if (used < loop->duty_min[k]) loop->duty_min[k] = used;
                if (used > loop->duty_max[k]) loop->duty_max[k] = used;
                loop->duty_sum[k] += used;
                loop->on_sum += loop->on[k] * 65536.0 / (PERIOD * FINE);
                loop->loads[k]++;
            }
        }
        long on = loop->on[k], ls_on = on + loop->dead_fall, ls_off = PERIOD * FINE - loop->dead_rise;
        for (int f = 0; f < FINE; f++) {
            long now = (rel * FINE + f) % (PERIOD * FINE);
            long was = (now + PERIOD * FINE - 1) % (PERIOD * FINE);
            int hs = now < on, ls = now >= ls_on && now < ls_off;
            int hs_was = was < on, ls_was = was >= ls_on && was < ls_off;
            if (hs != hs_was) hs_fine |= f << (4 * k);
            if (ls != ls_was) ls_fine |= f << (4 * k);
            if (f == FINE - 1) {
                hs_mask |= hs << k;
                ls_mask |= ls << k;
            }
        }
    }
    if (loop->watch) {
        loop->vout_sum += vout;
        for (int k = 0; k < NP; k++) loop->iph_sum[k] += plant_iph(k);
        loop->clocks++;
    }
    plant_step(hs_mask, ls_mask, hs_fine, ls_fine);
    return vout;
}

static long run_for(loop_t *loop, long clock, double seconds)
{
    long stop = clock + (long)(seconds * PLANT_CLOCK_HZ);
    for (; clock < stop; clock++) loop_clock(loop, clock);
    return clock;
}

static void print_window(const loop_t *loop)
{
    printf("  mean vout %.5f V, mean grid sample %.5f V, mean code %.3f\n", loop->vout_sum / loop->clocks,
           loop->grid_sum / loop->grid_count, loop->code_sum / loop->grid_count);
    for (int k = 0; k < NP; k++)
        printf("  phase %d: current %7.3f A", k, loop->iph_sum[k] / loop->clocks);
    printf("\n");
}

/* The dead band stops the integrator wherever the window mean lies within half a code of the
   reference, so the settled loop is judged by the codes it rests at and by the on-time the plant
   sees, which may lie up to half a code of Vout (Vin / 65536 per duty LSB) from the model. */

static void settled_checks(const loop_t *loop, double expect, double vin)
{
    long loads = 0;
    for (int k = 0; k < NP; k++) loads += loop->loads[k];
    double code_error = loop->code_sum / loop->grid_count - VREF_CODE;
    double on_error = loop->on_sum / loads - expect;
    double band = 0.5 * 4e-3 / vin * 65536.0;
    printf("  mean code %+.3f codes from the reference, mean on-time %+.2f duty LSB from the model\n",
           code_error, on_error);
    check(fabs(code_error) <= 0.5, "settled mean code vs reference (codes)", fabs(code_error), 0.5);
    check(fabs(on_error) <= band, "settled on-time vs model (LSB)", fabs(on_error), band);
}

/* Load step at 10 A with one clock of dead time, and the settled duty against the model */

static void test_step(double expect)
{
    loop_t loop;
    double start_duty = 0.2505 * 65536.0;
    loop_init(&loop, 0, start_duty, 16, 16);
    plant_init(1, 0);
    plant_set_load(10.0, 0.0);
    plant_set_vout(12.0);

    /* Settle at 10 A, long enough for the slow differential modes of the array */
    printf("settling at 10 A for 4 ms, bank 0\n");
    long clock = run_for(&loop, 0, 3e-3);
    watch_start(&loop);
    clock = run_for(&loop, clock, 1e-3);
    loop.watch = 0;
    double mean_duty = 0.0;
    for (int k = 0; k < NP; k++) mean_duty += loop.duty_sum[k] / loop.loads[k] / NP;
    printf("  mean duty %.2f LSB, mean vout %.5f V\n", mean_duty, loop.vout_sum / loop.clocks);

    /* Step the load and measure */
    printf("stepping 10 A to 50 A at 100 A/us\n");
    plant_set_load(50.0, 100.0);
    double lowest = 1e9;
    long step_at = clock, last_out = -1, stop = clock + (long)(60e-6 * PLANT_CLOCK_HZ);
    for (; clock < stop; clock++) {
        double vout = loop_clock(&loop, clock);
        if (vout < lowest) lowest = vout;
        if (fabs(vout - 12.0) > 0.12) last_out = clock;
    }
    double deviation = 12.0 - lowest;
    double settle = last_out < 0 ? 0.0 : (last_out + 1 - step_at) / PLANT_CLOCK_HZ;
    check(deviation <= 0.36, "deviation (V)", deviation, 0.36);
    check(settle <= 30e-6, "time to stay within 1% (us)", settle * 1e6, 30.0);

    /* The on-time is truncated to whole fine steps, half a step is 1.7 duty LSB on average */
    double truncation = 0.5 * 65536.0 / (PERIOD * FINE);
    if (expect >= 0.0) {
        check(fabs(mean_duty - expect - truncation) <= 4.0, "settled duty vs model (LSB)",
              fabs(mean_duty - expect - truncation), 4.0);
        settled_checks(&loop, expect, 48.0);
    }
    check(plant_shoot_through() == 0, "shoot-through intervals", plant_shoot_through(), 0.0);
}

/* Closed loop at a load: the duty of every phase at its period starts against the model */

static void test_steady(double load, int dead_rise, int dead_fall, double expect, double settle_ms)
{
    loop_t loop;
    loop_init(&loop, 0, expect, dead_rise, dead_fall);
    plant_init(1, 0);
    plant_set_load(load, 0.0);
    plant_set_vout(12.0);
    printf("closed loop at %.1f A, dead times %d and %d fine steps, settling %.1f ms\n", load, dead_rise,
           dead_fall, settle_ms);
    long clock = run_for(&loop, 0, settle_ms * 1e-3);
    printf("measuring the duties in use over 200 us\n");
    watch_start(&loop);
    run_for(&loop, clock, 200e-6);
    loop.watch = 0;
    print_window(&loop);

    double lowest = 1e9, highest = -1e9, mean = 0.0, worst = 0.0;
    long loads = 0;
    for (int k = 0; k < NP; k++) {
        double phase_mean = loop.duty_sum[k] / loop.loads[k];
        printf("  phase %d: %ld duties from %.0f to %.0f, mean %.2f\n", k, loop.loads[k], loop.duty_min[k],
               loop.duty_max[k], phase_mean);
        if (loop.duty_min[k] < lowest) lowest = loop.duty_min[k];
        if (loop.duty_max[k] > highest) highest = loop.duty_max[k];
        mean += loop.duty_sum[k];
        loads += loop.loads[k];
        worst = fmax(worst, fmax(fabs(loop.duty_min[k] - expect), fabs(loop.duty_max[k] - expect)));
    }
    mean /= loads;
    double on_mean = loop.on_sum / loads;
    printf("  mean duty %.2f, mean on-time %.2f duty LSB, model %.2f\n", mean, on_mean, expect);
    check(highest - lowest <= 2.0, "spread of the phase duties (LSB)", highest - lowest, 2.0);
    check(worst <= 2.0, "largest duty from the model (LSB)", worst, 2.0);
    settled_checks(&loop, expect, 48.0);
    check(plant_shoot_through() == 0, "shoot-through intervals", plant_shoot_through(), 0.0);
}

/* Open loop at the model duty: the mean grid sample must sit on the reference */

static void test_open(double load, int dead_rise, int dead_fall, double duty)
{
    loop_t loop;
    loop_init(&loop, 0, duty, dead_rise, dead_fall);
    loop.open = 1;
    loop.open_duty = duty;
    plant_init(1, 0);
    plant_set_load(load, 0.0);
    plant_set_vout(12.0);
    printf("open loop at %.1f A, duty %.2f, dead times %d and %d fine steps, settling 4 ms\n", load, duty,
           dead_rise, dead_fall);
    long clock = run_for(&loop, 0, 4e-3);
    printf("measuring over 1 ms\n");
    watch_start(&loop);
    run_for(&loop, clock, 1e-3);
    loop.watch = 0;
    print_window(&loop);

    /* One duty LSB moves Vout by Vin / 65536, 0.73 mV at 48 V */
    double error = (loop.grid_sum / loop.grid_count - VREF_CODE * 4e-3) * 1e3;
    check(fabs(error) <= 0.5, "mean grid sample minus reference (mV)", error, 0.5);
    check(plant_shoot_through() == 0, "shoot-through intervals", plant_shoot_through(), 0.0);
}

static void usage(void)
{
    printf("usage: plant_loopcheck [DUTY]\n"
           "       plant_loopcheck --steady LOAD DEAD_RISE DEAD_FALL DUTY [SETTLE_MS]\n"
           "       plant_loopcheck --open LOAD DEAD_RISE DEAD_FALL DUTY\n"
           "dead times in clocks, duties in LSB from comp_response.py\n");
}

int main(int argc, char **argv)
{
    if (argc > 1 && (strcmp(argv[1], "--steady") == 0 || strcmp(argv[1], "--open") == 0)) {
        if (argc < 6) {
            usage();
            return 2;
        }
        double load = atof(argv[2]);
        int rise = (int)lround(atof(argv[3]) * FINE), fall = (int)lround(atof(argv[4]) * FINE);
        double duty = atof(argv[5]);
        if (strcmp(argv[1], "--open") == 0)
            test_open(load, rise, fall, duty);
        else
            test_steady(load, rise, fall, duty, argc > 6 ? atof(argv[6]) : 3.0);
    } else if (argc > 1 && argv[1][0] == '-' && argv[1][1] == '-') {
        usage();
        return 2;
    } else {
        test_step(argc > 1 ? atof(argv[1]) : -1.0);
    }
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
