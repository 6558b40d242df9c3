/* Current balancing model */

#include <stdio.h>
#include <string.h>

#include "qd_model.h"

static const int64_t reciprocal[QD_PHASES + 1] = {0, 65536, 32768, 21845, 16384, 13107, 10923};

#define WINDOW_COUNT_MAX 15

static const int64_t window_reciprocal[WINDOW_COUNT_MAX + 1] = {
    0, 65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282, 6554, 5958, 5461, 5041, 4681, 4369};

/* Half of one step after a shift, 0 for no shift */
static int64_t round_half(int shift) { return shift > 0 ? (1LL << (shift - 1)) : 0; }

static int64_t floor_shift(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -(((-value) + (1LL << shift) - 1) >> shift);
}

static int count_active(int active) {
  int count = 0;
  int k;

  for (k = 0; k < QD_PHASES; k++) count += (active >> k) & 1;
  return count;
}

/* ------------------------------------------------------------------------ */
/* Arithmetic                                                                */
/* ------------------------------------------------------------------------ */

int64_t qd_matrix_error(const int sum[QD_PHASES], int active, int phase) {
  int count = count_active(active & 0x3F);
  int64_t total = 0;
  int k;

  if (!((active >> phase) & 1)) return 0;
  for (k = 0; k < QD_PHASES; k++) {
    if ((active >> k) & 1) total += sum[k];
  }
  /* rounded, halves upward */
  return floor_shift((2 * ((int64_t)count * sum[phase] - total) + count) * reciprocal[count], 17);
}

int64_t qd_matrix_row(const int coef[QD_PHASES][QD_PHASES], const int64_t error[QD_PHASES],
                      int row) {
  int64_t acc = 0;
  int j;

  /* rounded, halves upward */
  for (j = 0; j < QD_PHASES; j++) acc += (int64_t)coef[row][j] * error[j];
  return floor_shift((1LL << 14) + acc, 15);
}

int64_t qd_matrix_blend(int64_t row_value, int64_t last_value) {
  return row_value + (row_value - last_value) * (1LL << QD_MTX_PROP_SHIFT);
}

int64_t qd_matrix_step(int64_t blend, int gain, int gain_shift) {
  return floor_shift(blend * (int64_t)gain + round_half(gain_shift), gain_shift);
}

int64_t qd_matrix_trim_mean(const int64_t integ[QD_PHASES], int active) {
  int64_t total = 0;
  int k;

  for (k = 0; k < QD_PHASES; k++) {
    if ((active >> k) & 1) total += integ[k];
  }
  return floor_shift(total * reciprocal[count_active(active & 0x3F)], 16);
}

void qd_matrix_write_set(int64_t integ[QD_PHASES], const int64_t before[QD_PHASES], int active,
                         int phase, int64_t step, int64_t mean, int trim_limit) {
  int64_t share = floor_shift(step * reciprocal[count_active(active & 0x3F)], 16);
  int64_t limit = (int64_t)trim_limit << QD_MTX_FRAC;
  int k;

  for (k = 0; k < QD_PHASES; k++) {
    if (!((active >> k) & 1)) continue;
    integ[k] = qd_saturate(before[k] - mean + share - (k == phase ? step : 0), -limit, limit);
  }
}

int qd_matrix_trim_of(int64_t integ) {
  /* rounded, halves upward */
  return (int)floor_shift(integ + (1LL << (QD_MTX_FRAC - 1)), QD_MTX_FRAC);
}

/* ------------------------------------------------------------------------ */
/* Transaction level                                                         */
/* ------------------------------------------------------------------------ */

void qd_matrix_reset(qd_matrix_t *state) { memset(state, 0, sizeof(*state)); }

void qd_matrix_load_word(qd_matrix_t *state, int row, int pair, uint32_t word) {
  state->coef[row][2 * pair] = (int)qd_sign_extend(word & 0xFFFF, 16);
  state->coef[row][2 * pair + 1] = (int)qd_sign_extend(word >> 16, 16);
}

int qd_matrix_window_mean(int total, int count) {
  /* rounded, halves upward */
  return (int)(((int64_t)total * window_reciprocal[count] + (1 << 14)) >> 15);
}

int qd_matrix_update(qd_matrix_t *state, const qd_matrix_cfg_t *cfg, int active, int phase) {
  int64_t error[QD_PHASES];
  int64_t row_value;
  int k;

  for (k = 0; k < QD_PHASES; k++) error[k] = qd_matrix_error(state->sum, active, k);
  row_value = qd_matrix_row(state->coef, error, phase);
  qd_matrix_write_set(state->integ, state->integ, active, phase,
                      qd_matrix_step(qd_matrix_blend(row_value, state->last[phase]), cfg->gain,
                                     cfg->gain_shift),
                      qd_matrix_trim_mean(state->integ, active), cfg->trim_limit);
  state->last[phase] = row_value;
  state->count_updates++;
  return qd_matrix_trim_of(state->integ[phase]);
}

void qd_matrix_clear_inactive(qd_matrix_t *state, int active) {
  int k;

  for (k = 0; k < QD_PHASES; k++) {
    if ((active >> k) & 1) continue;
    state->integ[k] = 0;
    state->last[k] = 0;
  }
}

/* ------------------------------------------------------------------------ */
/* Clock level                                                               */
/* ------------------------------------------------------------------------ */

#define ROW_SPACING 6
#define ROW_WRITE 21
#define ROW_SUM 16
#define ROW_GAIN 13
#define ROW_SHIFT 15
#define ROW_TRIM 20
#define LOAD_GAP 7
#define LOAD_WORDS 18
#define LOAD_FIRST_ANSWER 3
#define LOAD_VALID 21

void qd_mtx_reset(qd_mtx_t *state) {
  int k;

  memset(state, 0, sizeof(*state));
  state->last_issue = -1000;
  for (k = 0; k < QD_PHASES; k++) state->window_spoiled[k] = 1;
}

/* A row of phase k in the pipeline, or ending in this clock */
static int row_alive(const qd_mtx_row_t *row, long long clock) {
  if (!row->used || clock < row->issue) return 0;
  if (row->discarded) return clock <= row->discard_clock;
  return clock <= row->issue + ROW_WRITE;
}

static int row_in_pipeline(const qd_mtx_t *state, int phase, long long clock) {
  int i;

  for (i = 0; i < QD_MTX_ROWS; i++) {
    if (state->row[i].phase == phase && row_alive(&state->row[i], clock)) return 1;
  }
  return 0;
}

void qd_mtx_outputs(const qd_mtx_t *state, qd_mtx_out_t *out) {
  long long since = state->clock - state->load_start;
  int k;

  for (k = 0; k < QD_PHASES; k++) out->trim[k] = state->trim[k];
  out->store_valid = state->loading && since >= 1 && since <= LOAD_WORDS;
  out->store_addr = out->store_valid ? 18 * state->load_bank + (int)(since - 1) : 0;
  out->ready = state->bank_valid && state->bank_mask == state->requested && !state->waiting &&
               !state->loading;
  out->late = state->late;
}

void qd_mtx_clock(qd_mtx_t *state, const qd_mtx_in_t *in) {
  long long t = state->clock;
  int next_sum[QD_PHASES];
  int64_t next_integ[QD_PHASES];
  int64_t next_last[QD_PHASES];
  int next_trim[QD_PHASES];
  int next_pending[QD_PHASES];
  int fresh[QD_PHASES];
  int late = 0;
  int issue = -1;
  int loading_now;
  int clean;
  int ok;
  int k;
  int i;

  memcpy(next_sum, state->sum, sizeof(next_sum));
  memcpy(next_integ, state->integ, sizeof(next_integ));
  memcpy(next_last, state->last, sizeof(next_last));
  memcpy(next_pending, state->pending, sizeof(next_pending));

  /* Late rows at the update points */
  for (k = 0; k < QD_PHASES; k++) {
    if (!((in->update >> k) & 1)) continue;
    if (state->pending[k] || row_in_pipeline(state, k, t)) late |= 1 << k;
  }

  /* Discard pending and running rows */
  for (k = 0; k < QD_PHASES; k++) {
    ok = in->enable && !in->pause && ((in->active >> k) & 1);
    if (ok) continue;
    if (state->pending[k]) {
      next_pending[k] = 0;
      state->count_discarded++;
    }
    for (i = 0; i < QD_MTX_ROWS; i++) {
      qd_mtx_row_t *row = &state->row[i];
      if (row->phase == k && row_alive(row, t) && !row->discarded) {
        row->discarded = 1;
        row->discard_clock = t;
        state->count_discarded++;
      }
    }
  }

  /* Pipeline steps of the running rows */
  for (i = 0; i < QD_MTX_ROWS; i++) {
    qd_mtx_row_t *row = &state->row[i];
    long long age;

    if (!row->used) continue;
    age = t - row->issue;
    if (row->discarded) {
      if (t > row->discard_clock) row->used = 0;
      continue;
    }
    if (age == ROW_GAIN)
      row->product = qd_matrix_blend(row->value, state->last[row->phase]) * (int64_t)in->gain;
    if (age == ROW_SHIFT)
      row->step = floor_shift(row->product + round_half(in->gain_shift), in->gain_shift);
    if (age == ROW_SUM) row->mean = qd_matrix_trim_mean(state->integ, row->mask);
    if (age == ROW_TRIM) memcpy(row->integ_before, state->integ, sizeof(row->integ_before));
    if (age == ROW_WRITE) {
      if (!row->bank_ok) {
        row->discarded = 1;
        row->discard_clock = t;
        state->count_discarded++;
      } else {
        qd_matrix_write_set(next_integ, row->integ_before, row->mask, row->phase, row->step,
                            row->mean, in->trim_limit);
        next_last[row->phase] = row->value;
        state->count_written++;
      }
    }
    if (age > ROW_WRITE) row->used = 0;
  }

  /* Issue the lowest ready row */
  if (t - state->last_issue >= ROW_SPACING && !state->waiting && !state->loading) {
    for (k = 0; k < QD_PHASES && issue < 0; k++) {
      ok = in->enable && !in->pause && ((in->active >> k) & 1);
      if (state->pending[k] && ok && !row_in_pipeline(state, k, t)) issue = k;
    }
  }
  if (issue >= 0) {
    int64_t error[QD_PHASES];
    qd_mtx_row_t *row = NULL;

    for (i = 0; i < QD_MTX_ROWS && row == NULL; i++) {
      if (!state->row[i].used) row = &state->row[i];
    }
    if (row == NULL) {
      state->overflow = 1;
    } else {
      memset(row, 0, sizeof(*row));
      row->used = 1;
      row->phase = issue;
      row->issue = t;
      row->mask = state->snap_mask[issue];
      for (k = 0; k < QD_PHASES; k++)
        error[k] = qd_matrix_error(state->snap_sum[issue], row->mask, k);
      row->value = qd_matrix_row(state->coef, error, issue);
      row->bank_ok = state->bank_valid && state->bank_mask == row->mask;
    }
    next_pending[issue] = 0;
    state->last_issue = t;
    state->count_issued++;
  }

  /* Integrators of inactive phases and with balancing off; the trims follow the integrators a
     clock later */
  for (k = 0; k < QD_PHASES; k++) {
    int on = ((in->active >> k) & 1) && in->enable;

    next_trim[k] = on ? qd_matrix_trim_of(state->integ[k]) : 0;
    if (on) continue;
    next_integ[k] = 0;
    next_last[k] = 0;
  }

  /* Windows of before-samples, closed at each peak; the mean follows after the multiply */
  for (k = 0; k < QD_PHASES; k++) {
    int total = state->window_total[k];
    int count = state->window_count[k];
    int spoiled = state->window_spoiled[k];
    int d;

    if (in->codes_valid && !in->codes_after) {
      if (((in->codes_clean >> k) & 1) && count < WINDOW_COUNT_MAX) {
        total += in->code[k] & QD_IPH_MAX;
        count++;
      } else {
        spoiled = 1;
      }
    }
    fresh[k] = state->mean_valid[QD_MTX_MEAN_DELAY - 1][k];
    if (fresh[k]) next_sum[k] = state->mean_value[QD_MTX_MEAN_DELAY - 1][k];
    for (d = QD_MTX_MEAN_DELAY - 1; d > 0; d--) {
      state->mean_valid[d][k] = state->mean_valid[d - 1][k];
      state->mean_value[d][k] = state->mean_value[d - 1][k];
    }
    state->mean_valid[0][k] = in->current_valid[k] && !spoiled && count > 0;
    if (state->mean_valid[0][k]) state->mean_value[0][k] = qd_matrix_window_mean(total, count);
    if (in->current_valid[k]) {
      total = 0;
      count = 0;
      spoiled = 0;
    }
    state->window_total[k] = total;
    state->window_count[k] = count;
    state->window_spoiled[k] = spoiled;
  }

  /* Row acceptance */
  for (k = 0; k < QD_PHASES; k++) {
    clean = fresh[k];
    ok = in->enable && !in->pause && ((in->active >> k) & 1);
    if (!clean || !ok) continue;
    if (next_pending[k]) state->count_replaced++;
    next_pending[k] = 1;
    memcpy(state->snap_sum[k], next_sum, sizeof(next_sum));
    state->snap_mask[k] = in->active & 0x3F;
    state->count_accepted++;
  }

  /* Load answers, then the end and the start of a load; a load in progress in this clock
     keeps the next one waiting */
  loading_now = state->loading;
  if (state->loading) {
    long long since = t - state->load_start;
    if (since >= LOAD_FIRST_ANSWER && since < LOAD_FIRST_ANSWER + LOAD_WORDS && in->store_valid) {
      int n = (int)(since - LOAD_FIRST_ANSWER);
      uint32_t word = (uint32_t)in->store_data;
      state->coef[n / 3][2 * (n % 3)] = (int)qd_sign_extend(word & 0xFFFF, 16);
      state->coef[n / 3][2 * (n % 3) + 1] = (int)qd_sign_extend(word >> 16, 16);
    }
    if (since == LOAD_VALID - 1) {
      state->loading = 0;
      state->bank_valid = 1;
      state->bank_mask = state->load_bank;
      state->count_loads++;
    }
  }
  {
    int start = state->waiting && !loading_now && t - state->last_issue > LOAD_GAP;
    int waiting = state->waiting && !start;

    if (start) {
      state->loading = 1;
      state->load_start = t;
      state->load_bank = state->requested;
      state->bank_valid = 0;
    }
    if (in->load_valid) {
      state->requested = in->load_bank & 0x3F;
      state->requested_seen = 1;
      waiting = 1;
    } else if (in->reload && state->requested_seen) {
      waiting = 1;
    }
    state->waiting = waiting;
  }

  memcpy(state->sum, next_sum, sizeof(next_sum));
  memcpy(state->integ, next_integ, sizeof(next_integ));
  memcpy(state->last, next_last, sizeof(next_last));
  memcpy(state->trim, next_trim, sizeof(next_trim));
  memcpy(state->pending, next_pending, sizeof(next_pending));
  state->late = late;
  state->clock = t + 1;
}

/* ------------------------------------------------------------------------ */
/* DPI-C                                                                     */
/* ------------------------------------------------------------------------ */

#define MTX_INSTANCES 2

static qd_mtx_t mtx_model[MTX_INSTANCES];
static qd_mtx_in_t mtx_in[MTX_INSTANCES];

void qd_dpi_mtx_reset(int instance) {
  qd_mtx_reset(&mtx_model[instance]);
  memset(&mtx_in[instance], 0, sizeof(mtx_in[instance]));
}

void qd_dpi_mtx_current(int instance, int phase, int valid, int valley, int peak,
                        int valley_tainted, int peak_tainted) {
  qd_mtx_in_t *in = &mtx_in[instance];

  in->current_valid[phase] = valid;
  in->valley[phase] = valley;
  in->peak[phase] = peak;
  in->valley_tainted[phase] = valley_tainted;
  in->peak_tainted[phase] = peak_tainted;
}

void qd_dpi_mtx_codes(int instance, int valid, int after, int clean, int c0, int c1, int c2,
                      int c3, int c4, int c5) {
  qd_mtx_in_t *in = &mtx_in[instance];

  in->codes_valid = valid;
  in->codes_after = after;
  in->codes_clean = clean;
  in->code[0] = c0;
  in->code[1] = c1;
  in->code[2] = c2;
  in->code[3] = c3;
  in->code[4] = c4;
  in->code[5] = c5;
}

void qd_dpi_mtx_clock(int instance, int enable, int gain, int gain_shift, int trim_limit,
                      int pause, int active, int update, int reload, int load_valid,
                      int load_bank, int store_valid, long long store_data) {
  qd_mtx_in_t *in = &mtx_in[instance];

  in->enable = enable;
  in->gain = gain;
  in->gain_shift = gain_shift;
  in->trim_limit = trim_limit;
  in->pause = pause;
  in->active = active;
  in->update = update;
  in->reload = reload;
  in->load_valid = load_valid;
  in->load_bank = load_bank;
  in->store_valid = store_valid;
  in->store_data = store_data;
  qd_mtx_clock(&mtx_model[instance], in);
}

int qd_dpi_mtx_out(int instance, int phase) {
  qd_mtx_out_t out;

  qd_mtx_outputs(&mtx_model[instance], &out);
  if (phase >= 0) return out.trim[phase];
  return out.store_valid | out.ready << 1 | out.late << 2 | out.store_addr << 8;
}

long long qd_dpi_mtx_count(int instance, int which) {
  const qd_mtx_t *state = &mtx_model[instance];

  switch (which) {
    case 0: return state->count_accepted;
    case 1: return state->count_replaced;
    case 2: return state->count_issued;
    case 3: return state->count_written;
    case 4: return state->count_discarded;
    case 5: return state->count_loads;
    default: return state->overflow;
  }
}

int qd_dpi_mtx_error(int s0, int s1, int s2, int s3, int s4, int s5, int active, int phase) {
  int sum[QD_PHASES] = {s0, s1, s2, s3, s4, s5};

  return (int)qd_matrix_error(sum, active, phase);
}

void qd_dpi_mtx_trace(int instance) {
  const qd_mtx_t *state = &mtx_model[instance];
  int k;

  printf("    model clock %lld: waiting %d loading %d start %lld bank %d requested %d valid %d mask %d "
         "last issue %lld pending", state->clock, state->waiting, state->loading,
         state->load_start, state->load_bank, state->requested, state->bank_valid,
         state->bank_mask, state->last_issue);
  for (k = 0; k < QD_PHASES; k++) printf(" %d", state->pending[k]);
  printf("\n");
}
