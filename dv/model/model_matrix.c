/* Current balancing model */

#include <string.h>

#include "qd_model.h"

static const int64_t reciprocal[QD_PHASES + 1] = {0, 65536, 32768, 21845, 16384, 13107, 10923};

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
  return floor_shift(((int64_t)count * sum[phase] - total) * reciprocal[count], 16);
}

int64_t qd_matrix_row(const int coef[QD_PHASES][QD_PHASES], const int64_t error[QD_PHASES],
                      int row) {
  int64_t acc = 0;
  int j;

  for (j = 0; j < QD_PHASES; j++) acc += (int64_t)coef[row][j] * error[j];
  return floor_shift(acc, 15);
}

int qd_matrix_integrate_step(int trim, int64_t row_value, int gain, int gain_shift,
                             int trim_limit) {
  int64_t step = floor_shift(row_value * (int64_t)gain, gain_shift);
  return (int)qd_saturate((int64_t)trim - step, -trim_limit, trim_limit);
}

/* ------------------------------------------------------------------------ */
/* Transaction level                                                         */
/* ------------------------------------------------------------------------ */

void qd_matrix_reset(qd_matrix_t *state) { memset(state, 0, sizeof(*state)); }

void qd_matrix_load_word(qd_matrix_t *state, int row, int pair, uint32_t word) {
  state->coef[row][2 * pair] = (int)qd_sign_extend(word & 0xFFFF, 16);
  state->coef[row][2 * pair + 1] = (int)qd_sign_extend(word >> 16, 16);
}

int qd_matrix_current(qd_matrix_t *state, int phase, int valley, int peak, int valley_tainted,
                      int peak_tainted) {
  if (valley_tainted || peak_tainted) return 0;
  state->sum[phase] = (valley & QD_IPH_MAX) + (peak & QD_IPH_MAX);
  return 1;
}

int qd_matrix_update(qd_matrix_t *state, const qd_matrix_cfg_t *cfg, int active, int phase) {
  int64_t error[QD_PHASES];
  int64_t row_value;
  int k;

  for (k = 0; k < QD_PHASES; k++) error[k] = qd_matrix_error(state->sum, active, k);
  row_value = qd_matrix_row(state->coef, error, phase);
  state->last_row = row_value;
  state->trim[phase] = qd_matrix_integrate_step(state->trim[phase], row_value, cfg->gain,
                                                cfg->gain_shift, cfg->trim_limit);
  state->count_updates++;
  return state->trim[phase];
}

void qd_matrix_clear_inactive(qd_matrix_t *state, int active) {
  int k;

  for (k = 0; k < QD_PHASES; k++) {
    if (!((active >> k) & 1)) state->trim[k] = 0;
  }
}
