/* Reference model self-test */

#include <stdio.h>
#include <string.h>

#include "qd_model.h"

static int passed;
static int failed;

static void check(int condition, const char *name, long long seen, long long expected) {
  if (condition) {
    passed++;
  } else {
    failed++;
    printf("FAIL %s: seen %lld expected %lld\n", name, seen, expected);
  }
}

#define CHECK_EQ(name, seen, expected) \
  check((long long)(seen) == (long long)(expected), name, (long long)(seen), (long long)(expected))

static qd_sample_cfg_t default_sample_cfg(void) {
  qd_sample_cfg_t cfg;

  cfg.slew_limit = 32;
  cfg.escape_run = 3;
  cfg.taint_warn_run = 8;
  cfg.rail_run = 16;
  cfg.vout_stuck_span = 1024;
  return cfg;
}

static void test_grid(void) {
  int offsets[QD_GRID_POINTS];
  int expected_1210[QD_GRID_POINTS] = {0, 100, 201, 302, 403, 504, 605, 705, 806, 907, 1008, 1109};
  uint8_t record[QD_GRID_RECORD];
  int period;
  int j;
  int walk_errors = 0;
  int quotient_errors = 0;

  printf("grid offsets and position choice\n");

  /* compare the walk with floor(j P / 12) */
  qd_grid_offsets(1210, offsets);
  for (j = 0; j < QD_GRID_POINTS; j++) CHECK_EQ("grid 1210", offsets[j], expected_1210[j]);
  for (period = 0; period < 2048; period++) {
    if (((period * 2731) >> 15) != period / 12) quotient_errors++;
    if (period < 512) continue;
    qd_grid_offsets(period, offsets);
    for (j = 0; j < QD_GRID_POINTS; j++) {
      if (offsets[j] != j * period / 12) walk_errors++;
    }
  }
  CHECK_EQ("quotient by 2731", quotient_errors, 0);
  CHECK_EQ("segment walk", walk_errors, 0);

  /* choose positions from hand-made records */
  memset(record, 0, sizeof(record));
  CHECK_EQ("manual clamps high", qd_grid_choose(50, record, 0, 120, 0, 95), 95);
  CHECK_EQ("manual clamps low", qd_grid_choose(50, record, 0, 0, 0, 95), 1);
  CHECK_EQ("auto clear stays", qd_grid_choose(50, record, 1, 0, 0, 95), 50);
  CHECK_EQ("auto clamps current", qd_grid_choose(50, record, 1, 0, 60, 70), 60);
  record[50] = 1;
  record[51] = 1;
  record[49] = 1;
  CHECK_EQ("tie goes later", qd_grid_choose(50, record, 1, 0, 0, 95), 52);
  record[52] = 1;
  CHECK_EQ("nearest earlier", qd_grid_choose(50, record, 1, 0, 0, 95), 48);
  CHECK_EQ("range bounds search", qd_grid_choose(50, record, 1, 0, 49, 52), 50);
  CHECK_EQ("high below low", qd_grid_choose(50, record, 1, 0, 30, 10), 30);
}

static void test_filter(void) {
  qd_sample_t state;
  qd_sample_cfg_t cfg = default_sample_cfg();
  qd_vout_result_t result;
  int n;

  printf("median, slew and escape\n");
  qd_sample_reset(&state);

  /* first codes pass with an empty window */
  result = qd_sample_vout(&state, &cfg, 1, 3000, 0, 6);
  CHECK_EQ("first accepted", result.kind, QD_VOUT_ACCEPTED);
  result = qd_sample_vout(&state, &cfg, 1, 3010, 0, 6);
  CHECK_EQ("second accepted", result.kind, QD_VOUT_ACCEPTED);

  /* 3040: median of (3040, 3010, 3000) is 3010, rejected, output R = 3010 */
  result = qd_sample_vout(&state, &cfg, 1, 3040, 0, 6);
  CHECK_EQ("median fails", result.kind, QD_VOUT_REJECTED);
  CHECK_EQ("rejected outputs R", result.code, 3010);
  CHECK_EQ("rejected is substituted", result.substituted, 1);
  CHECK_EQ("reject event", result.event_reject, 1);

  /* window now (3040, 3010); 3020 is the median and within the slew of 3010 */
  result = qd_sample_vout(&state, &cfg, 1, 3020, 0, 6);
  CHECK_EQ("median passes", result.kind, QD_VOUT_ACCEPTED);
  CHECK_EQ("accepted outputs raw", result.code, 3020);

  /* four tainted spikes never enter the window or the run */
  for (n = 0; n < 4; n++) {
    result = qd_sample_vout(&state, &cfg, 1, 4095, 1, 6);
    CHECK_EQ("tainted kind", result.kind, QD_VOUT_TAINTED);
    CHECK_EQ("tainted output", result.code == 4095, 0);
  }
  CHECK_EQ("window untouched", state.window_newer, 3020);
  CHECK_EQ("run untouched", state.reject_run, 0);

  /* slew step of 100 codes: rejected twice, escaped on the third (escape_run 3) */
  result = qd_sample_vout(&state, &cfg, 1, 3120, 0, 6);
  CHECK_EQ("step 1 rejected", result.kind, QD_VOUT_REJECTED);
  result = qd_sample_vout(&state, &cfg, 1, 3120, 0, 6);
  CHECK_EQ("step 2 rejected", result.kind, QD_VOUT_REJECTED);
  CHECK_EQ("run is two", state.reject_run, 2);
  result = qd_sample_vout(&state, &cfg, 1, 3120, 0, 6);
  CHECK_EQ("step 3 escaped", result.kind, QD_VOUT_ESCAPED);
  CHECK_EQ("escaped outputs raw", result.code, 3120);
  CHECK_EQ("escape reseeds R", state.reference, 3120);
  CHECK_EQ("escape reseeds slots", state.slot_code[23], 3120);
  CHECK_EQ("escape reseeds bits", state.slot_accepted[23], 1);

  /* missing sample: prediction 2 * 3120 - 3120 from reseeded slots */
  result = qd_sample_vout(&state, &cfg, 0, 0, 0, 6);
  CHECK_EQ("missing kind", result.kind, QD_VOUT_MISSING);
  CHECK_EQ("missing code", result.code, 3120);
  CHECK_EQ("missing flag", result.missing, 1);
  CHECK_EQ("missing event", result.event_missing, 1);
}

static void test_predictor(void) {
  qd_sample_t state;
  qd_sample_cfg_t cfg = default_sample_cfg();
  qd_vout_result_t result;
  int n;

  printf("periodic predictor\n");
  CHECK_EQ("L at 1", qd_sample_predictor_period(1), 12);
  CHECK_EQ("L at 4", qd_sample_predictor_period(4), 3);
  CHECK_EQ("L at 5", qd_sample_predictor_period(5), 12);
  CHECK_EQ("L at 6", qd_sample_predictor_period(6), 2);

  /* six phases, L = 2: alternating ripple of +-4 codes is accepted throughout */
  qd_sample_reset(&state);
  for (n = 0; n < 4; n++) {
    result = qd_sample_vout(&state, &cfg, 1, (n % 2) ? 2996 : 3004, 0, 6);
    CHECK_EQ("alternating accepted", result.kind, QD_VOUT_ACCEPTED);
  }
  result = qd_sample_vout(&state, &cfg, 1, 4095, 1, 6);
  CHECK_EQ("prediction along the ripple", result.code, 3004);

  /* four phases, L = 3: a monotone step fails the median once */
  qd_sample_reset(&state);
  result = qd_sample_vout(&state, &cfg, 1, 3000, 0, 4);
  result = qd_sample_vout(&state, &cfg, 1, 3000, 0, 4);
  result = qd_sample_vout(&state, &cfg, 1, 3030, 0, 4);
  CHECK_EQ("step rejected", result.kind, QD_VOUT_REJECTED);
  CHECK_EQ("step replaced by R", result.code, 3000);
  result = qd_sample_vout(&state, &cfg, 1, 3030, 0, 4);
  CHECK_EQ("repeat accepted", result.kind, QD_VOUT_ACCEPTED);
  result = qd_sample_vout(&state, &cfg, 1, 3010, 0, 4);
  CHECK_EQ("fall rejected", result.kind, QD_VOUT_REJECTED);
  CHECK_EQ("fall replaced by R", result.code, 3030);
  result = qd_sample_vout(&state, &cfg, 1, 3010, 0, 4);
  CHECK_EQ("repeat accepted", result.kind, QD_VOUT_ACCEPTED);

  /* n = 6: 2 x[3] - x[0] = 3060, not R = 3010 */
  result = qd_sample_vout(&state, &cfg, 1, 4095, 1, 4);
  CHECK_EQ("prediction from slots 3 and 6", result.code, 3060);

  /* n = 7: x[4] was rejected, so R */
  result = qd_sample_vout(&state, &cfg, 1, 4095, 1, 4);
  CHECK_EQ("no prediction from a prediction", result.code, 3010);

  /* saturation at both ends: the jump is rejected once, then accepted */
  qd_sample_reset(&state);
  cfg.slew_limit = 4095;
  cfg.escape_run = 15;
  for (n = 0; n < 3; n++) qd_sample_vout(&state, &cfg, 1, 100, 0, 6);
  result = qd_sample_vout(&state, &cfg, 1, 4000, 0, 6);
  CHECK_EQ("jump rejected", result.kind, QD_VOUT_REJECTED);
  for (n = 0; n < 2; n++) qd_sample_vout(&state, &cfg, 1, 4000, 0, 6);
  result = qd_sample_vout(&state, &cfg, 1, 0, 1, 6);
  CHECK_EQ("prediction saturates high", result.code, 4095);
  qd_sample_reset(&state);
  for (n = 0; n < 3; n++) qd_sample_vout(&state, &cfg, 1, 4000, 0, 6);
  for (n = 0; n < 3; n++) qd_sample_vout(&state, &cfg, 1, 100, 0, 6);
  result = qd_sample_vout(&state, &cfg, 1, 0, 1, 6);
  CHECK_EQ("prediction saturates low", result.code, 0);

  /* dropped slot: no accepted source, so R */
  qd_sample_reset(&state);
  qd_sample_vout(&state, &cfg, 1, 2000, 0, 6);
  qd_sample_vout_dropped(&state);
  result = qd_sample_vout(&state, &cfg, 1, 0, 1, 6);
  CHECK_EQ("dropped slot gives R", result.code, 2000);

  /* nothing accepted since reset */
  qd_sample_reset(&state);
  result = qd_sample_vout(&state, &cfg, 0, 0, 0, 6);
  CHECK_EQ("empty prediction", result.code, 0);
}

static void test_stuck(void) {
  qd_sample_t state;
  qd_sample_cfg_t cfg = default_sample_cfg();
  qd_vout_result_t result;
  int n;

  printf("stuck and taint runs\n");

  /* steady code with a steady duty never trips */
  qd_sample_reset(&state);
  qd_sample_duty(&state, 20000);
  for (n = 0; n < 10000; n++) {
    qd_sample_duty(&state, 20000 + (n % 3));
    result = qd_sample_vout(&state, &cfg, 1, 3000, 0, 6);
  }
  CHECK_EQ("steady code no stuck", result.vout_stuck, 0);

  /* duty moves by more than the span while the code stays */
  for (n = 0; n < 20; n++) {
    qd_sample_duty(&state, 20000 + 100 * n);
    result = qd_sample_vout(&state, &cfg, 1, 3000, 0, 6);
  }
  CHECK_EQ("span trips", result.vout_stuck, 1);
  result = qd_sample_vout(&state, &cfg, 1, 3001, 0, 6);
  CHECK_EQ("code change clears", result.vout_stuck, 0);

  /* rail run of 16 untainted codes, with tainted samples in between */
  qd_sample_reset(&state);
  for (n = 0; n < 15; n++) {
    qd_sample_vout(&state, &cfg, 1, 4095, 0, 6);
    result = qd_sample_vout(&state, &cfg, 1, 1234, 1, 6);
  }
  CHECK_EQ("rail 15 not yet", result.vout_stuck, 0);
  result = qd_sample_vout(&state, &cfg, 1, 4095, 0, 6);
  CHECK_EQ("rail 16 trips", result.vout_stuck, 1);

  /* no duty word yet: the tracking stays empty and never trips */
  qd_sample_reset(&state);
  result = qd_sample_vout(&state, &cfg, 1, 3000, 0, 6);
  qd_sample_duty(&state, 20000);
  for (n = 0; n < 5; n++) {
    qd_sample_duty(&state, 20000 + n);
    result = qd_sample_vout(&state, &cfg, 1, 3000, 0, 6);
  }
  CHECK_EQ("first word starts the tracking", result.vout_stuck, 0);

  /* a span of 0 disables the rule */
  cfg.vout_stuck_span = 0;
  qd_sample_duty(&state, 60000);
  result = qd_sample_vout(&state, &cfg, 1, 3000, 0, 6);
  CHECK_EQ("span 0 disabled", result.vout_stuck, 0);
  cfg.vout_stuck_span = 1024;
  result = qd_sample_vout(&state, &cfg, 1, 3000, 0, 6);
  CHECK_EQ("span over 1024 trips", result.vout_stuck, 1);

  /* taint_warn_run 0 warns on every tainted sample */
  cfg.taint_warn_run = 0;
  result = qd_sample_vout(&state, &cfg, 1, 0, 1, 6);
  CHECK_EQ("warn run 0", result.taint_run, 1);
  cfg.taint_warn_run = 8;

  /* taint run warns above taint_warn_run */
  qd_sample_reset(&state);
  for (n = 0; n < 8; n++) result = qd_sample_vout(&state, &cfg, 1, 0, 1, 6);
  CHECK_EQ("taint 8 no warn", result.taint_run, 0);
  result = qd_sample_vout(&state, &cfg, 0, 0, 0, 6);
  CHECK_EQ("missing keeps taint run", result.taint_run, 0);
  result = qd_sample_vout(&state, &cfg, 1, 0, 1, 6);
  CHECK_EQ("taint 9 warns", result.taint_run, 1);
  result = qd_sample_vout(&state, &cfg, 1, 100, 0, 6);
  CHECK_EQ("untainted clears warn", result.taint_run, 0);
}

static void test_duty(void) {
  printf("duty path\n");
  CHECK_EQ("trim limited", qd_duty_phase(20000, 5000, 2048, 0, 45875), 22048);
  CHECK_EQ("negative trim", qd_duty_phase(20000, -3000, 2048, 0, 45875), 17952);
  CHECK_EQ("max clamp", qd_duty_phase(45000, 2000, 2048, 0, 45875), 45875);
  CHECK_EQ("min clamp", qd_duty_phase(100, -2000, 2048, 500, 45875), 500);
  CHECK_EQ("min wins when crossed", qd_duty_phase(30000, 0, 2048, 40000, 20000), 40000);
}

static uint64_t random_state = 12345;

static int64_t random_range(int64_t low, int64_t high) {
  random_state = random_state * 6364136223846793005ULL + 1442695040888963407ULL;
  return low + (int64_t)((random_state >> 17) % (uint64_t)(high - low + 1));
}

static void comp_set_bank(qd_comp_t *comp, int bank, const int values[7]) {
  int i;

  for (i = 0; i < 7; i++) qd_comp_set_coef(comp, bank, i, values[i] & 0xFFFFFF);
}

static qd_comp_in_t comp_idle(void) {
  qd_comp_in_t in;

  memset(&in, 0, sizeof(in));
  in.vref = 3000 * 256;
  in.duty_max = 45875;
  return in;
}

static void test_comp(void) {
  /* integrator pole at z = 1: a1 + a2 + a3 = -2^20 */
  static const int bank_a[7] = {4 << 20, -(3 << 20), 1 << 19, 0, -1835008, 917504, -131072};
  qd_comp_t comp;
  qd_comp_in_t in;
  int clock;
  int n;
  int bump_errors = 0;

  printf("compensator arithmetic and timing\n");
  memset(&comp, 0, sizeof(comp));
  comp_set_bank(&comp, 0, bank_a);
  comp_set_bank(&comp, 1, bank_a);
  qd_comp_reset(&comp);

  /* error of one code: 4 * 256 * 2^20 / 2^8 rounds to 4 */
  CHECK_EQ("error sign", qd_comp_error(3000 * 256, 2999), 256);
  CHECK_EQ("error saturates", qd_comp_error(0, 4095), -131072);
  in = comp_idle();
  in.sample_valid = 1;
  in.code = 2999;
  in.tag = 77;
  for (clock = 0; clock < 8; clock++) {
    qd_comp_clock(&comp, &in);
    in.sample_valid = 0;
    if (clock < 6) CHECK_EQ("no early output", comp.out.valid, 0);
  }
  CHECK_EQ("output in clock 7", clock, 8);
  qd_comp_reset(&comp);
  in = comp_idle();
  in.sample_valid = 1;
  in.code = 2999;
  in.tag = 77;
  for (clock = 0; clock < 7; clock++) {
    qd_comp_clock(&comp, &in);
    in.sample_valid = 0;
  }
  CHECK_EQ("valid at c + 7", comp.out.valid, 1);
  CHECK_EQ("first output", comp.out.duty, 4);
  CHECK_EQ("tag carried", comp.out.tag, 77);

  /* clamp at the minimum with a negative error */
  CHECK_EQ("clamp low", qd_comp_clamp(-5, 0, 45875), 0);
  CHECK_EQ("clamp high first", qd_comp_clamp(50000, 40000, 30000), 30000);
  CHECK_EQ("clamp crossed", qd_comp_clamp(25000, 40000, 30000), 40000);

  /* a sample 20 clocks after the last one is dropped */
  qd_comp_reset(&comp);
  for (clock = 0; clock < 60; clock++) {
    in = comp_idle();
    in.sample_valid = (clock == 0 || clock == 20 || clock == 32);
    in.code = 3000;
    qd_comp_clock(&comp, &in);
  }
  CHECK_EQ("spacing accepted", comp.count_accepted, 2);
  CHECK_EQ("spacing dropped", comp.count_dropped, 1);

  /* bumpless rewrite: next output at e_h equals D for random integrator banks */
  for (n = 0; n < 200000; n++) {
    int64_t b0 = random_range(-(1 << 23), (1 << 23) - 1);
    int64_t b1 = random_range(-(1 << 23), (1 << 23) - 1);
    int64_t b2 = random_range(-(1 << 23), (1 << 23) - 1);
    int64_t b3 = random_range(-(1 << 23), (1 << 23) - 1);
    int64_t a1 = random_range(-(1 << 22), (1 << 22) - 1);
    int64_t a2 = random_range(-(1 << 22), (1 << 22) - 1);
    int64_t a3 = -(1 << 20) - a1 - a2;
    int duty = (int)random_range(0, 65535);
    int error = (int)random_range(-(1 << 17), (1 << 17) - 1);

    if (qd_dpi_comp_rewrite_output(b0, b1, b2, b3, a1, a2, a3, duty, error) != duty) {
      bump_errors++;
    }
  }
  CHECK_EQ("bumpless rewrite", bump_errors, 0);

  /* preload in flight: applied at the commit, next word flagged and equal to D */
  qd_comp_reset(&comp);
  for (clock = 0; clock < 200; clock++) {
    in = comp_idle();
    in.sample_valid = (clock % 60) == 0;
    in.code = (clock < 60) ? 2990 : 2998;
    in.preload_valid = clock == 63;
    in.preload_duty = 20000;
    in.preload_error = 512;
    qd_comp_clock(&comp, &in);
    if (comp.out.valid && clock == 126) {
      CHECK_EQ("preload output", comp.out.duty, 20000);
      CHECK_EQ("preload flag", comp.out.preload, 1);
    }
    if (comp.out.valid && clock == 66) CHECK_EQ("in-flight word not flagged", comp.out.preload, 0);
  }
}

int main(void) {
  test_grid();
  test_filter();
  test_predictor();
  test_stuck();
  test_duty();
  test_comp();
  printf("%d passed, %d failed\n", passed, failed);
  return failed != 0;
}
