/* Floating-point loop on the plant */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "comp_coeffs.h"
#include "qd_plant.h"

#define NP PLANT_PHASES
#define FINE PLANT_FINE_STEPS
#define PERIOD 1200
#define GRID_STEP 100
#define GRID_POS 50
#define RESULT_LATENCY 55
#define UPDATE_LEAD 32
#define DEAD_RISE 16
#define DEAD_FALL 16
#define DUTY_MAX 58982.0
#define VREF_CODE 3000

static int passed;
static int failed;

static void check(int ok, const char *name, double got, double limit)
{
    if (ok)
        passed++;
    else
        failed++;
    printf("  %-4s %-40s got %10.4f  limit %10.4f\n", ok ? "ok" : "FAIL", name, got, limit);
}

typedef struct {
    double b[4];
    double a[4];
    double e_hist[3];
    double u_hist[3];
    double newest;
    long ready_at[64];
    double ready_duty[64];
    int head;
    int tail;
    double pending[NP];
    double duty[NP];
} loop_t;

/* One clock of the loop: grid sample, result queue, update points, gates */

static double loop_clock(loop_t *loop, long clock)
{
    double vout = plant_vout();

    /* Run the compensator on a grid sample */
    if ((clock - GRID_POS) % GRID_STEP == 0) {
        double err = (VREF_CODE - plant_adc_vout_code(vout)) * 256.0;
        double u = loop->b[0] * err;
        for (int j = 0; j < 3; j++) u += loop->b[j + 1] * loop->e_hist[j] - loop->a[j + 1] * loop->u_hist[j];
        u = fmin(fmax(u, 0.0), DUTY_MAX);
        for (int j = 2; j > 0; j--) {
            loop->e_hist[j] = loop->e_hist[j - 1];
            loop->u_hist[j] = loop->u_hist[j - 1];
        }
        loop->e_hist[0] = err;
        loop->u_hist[0] = u;
        loop->ready_at[loop->tail % 64] = clock + RESULT_LATENCY;
        loop->ready_duty[loop->tail % 64] = u;
        loop->tail++;
    }
    while (loop->head < loop->tail && loop->ready_at[loop->head % 64] <= clock) {
        loop->newest = loop->ready_duty[loop->head % 64];
        loop->head++;
    }

    /* Load duties and place the edges in fine steps */
    int hs_mask = 0, ls_mask = 0, hs_fine = 0, ls_fine = 0;
    for (int k = 0; k < NP; k++) {
        long start = (long)k * PERIOD / NP;
        long rel = ((clock - start) % PERIOD + PERIOD) % PERIOD;
        if (rel == PERIOD - UPDATE_LEAD) loop->pending[k] = floor(loop->newest + 0.5);
        if (rel == 0) loop->duty[k] = loop->pending[k];
        long on = (long)floor(loop->duty[k] * PERIOD * FINE / 65536.0);
        for (int f = 0; f < FINE; f++) {
            long now = (rel * FINE + f) % (PERIOD * FINE);
            long was = (now + PERIOD * FINE - 1) % (PERIOD * FINE);
            int hs = now < on, ls = now >= on + DEAD_FALL && now < PERIOD * FINE - DEAD_RISE;
            int hs_was = was < on, ls_was = was >= on + DEAD_FALL && was < PERIOD * FINE - DEAD_RISE;
            if (hs != hs_was) hs_fine |= f << (4 * k);
            if (ls != ls_was) ls_fine |= f << (4 * k);
            if (f == FINE - 1) {
                hs_mask |= hs << k;
                ls_mask |= ls << k;
            }
        }
    }
    plant_step(hs_mask, ls_mask, hs_fine, ls_fine);
    return vout;
}

int main(int argc, char **argv)
{
    double expect = argc > 1 ? atof(argv[1]) : -1.0;
    loop_t loop = {0};
    double start_duty = 0.2505 * 65536.0;
    for (int j = 0; j < 4; j++) loop.b[j] = qd_comp_coeffs[0][j] / 1048576.0;
    loop.a[0] = 1.0;
    for (int j = 0; j < 3; j++) loop.a[j + 1] = qd_comp_coeffs[0][4 + j] / 1048576.0;
    for (int j = 0; j < 3; j++) loop.u_hist[j] = start_duty;
    loop.newest = start_duty;
    for (int k = 0; k < NP; k++) loop.pending[k] = loop.duty[k] = start_duty;

    plant_init(1, 0);
    plant_set_load(10.0, 0.0);
    plant_set_vout(12.0);

    /* Settle at 10 A, long enough for the slow differential modes of the array */
    long step_at = (long)(4e-3 * PLANT_CLOCK_HZ);
    double vsum = 0.0, usum = 0.0;
    long count = 0;
    printf("settling at 10 A for 4 ms, bank 0\n");
    for (long clock = 0; clock < step_at; clock++) {
        double vout = loop_clock(&loop, clock);
        if (clock >= step_at - (long)(1e-3 * PLANT_CLOCK_HZ)) {
            vsum += vout;
            usum += loop.newest;
            count++;
        }
    }
    double mean_duty = usum / count;
    printf("  mean duty %.2f LSB, mean vout %.5f V\n", mean_duty, vsum / count);

    /* Step the load and measure */
    printf("stepping 10 A to 50 A at 100 A/us\n");
    plant_set_load(50.0, 100.0);
    double lowest = 1e9;
    long last_out = -1, stop = step_at + (long)(60e-6 * PLANT_CLOCK_HZ);
    for (long clock = step_at; clock < stop; clock++) {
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
    if (expect >= 0.0)
        check(fabs(mean_duty - expect - truncation) <= 4.0, "settled duty vs model (LSB)", mean_duty,
              expect + truncation);
    check(plant_shoot_through() == 0, "shoot-through intervals", plant_shoot_through(), 0.0);
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
