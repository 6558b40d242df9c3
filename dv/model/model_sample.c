/* Sampling unit model */

#include <string.h>

#include "qd_model.h"

/* ------------------------------------------------------------------------ */
/* Grid                                                                      */
/* ------------------------------------------------------------------------ */

void qd_grid_offsets(int period, int offsets[QD_GRID_POINTS]) {
  int quotient = (period * 2731) >> 15;
  int remainder = period - 12 * quotient;
  int accumulator = 0;
  int start = 0;
  int j;

  /* walk the segments */
  for (j = 0; j < QD_GRID_POINTS; j++) {
    int carry = (accumulator + remainder >= 12) ? 1 : 0;
    offsets[j] = start;
    start += quotient + carry;
    accumulator = accumulator + remainder - 12 * carry;
  }
}

static int clamp_position(int value) {
  return (int)qd_saturate(value, QD_POS_MIN, QD_POS_MAX);
}

int qd_grid_choose(int current, const uint8_t record[QD_GRID_RECORD], int grid_auto,
                   int grid_pos, int grid_min, int grid_max) {
  int low;
  int high;
  int cur;
  int distance;

  if (!grid_auto) return clamp_position(grid_pos);

  /* clamp the range and the present position */
  low = clamp_position(grid_min);
  high = clamp_position(grid_max);
  if (high < low) high = low;
  cur = (int)qd_saturate(current, low, high);
  if (!record[cur]) return cur;

  /* search outwards, later position first on a tie */
  for (distance = 1; distance <= high - low; distance++) {
    if (cur + distance <= high && !record[cur + distance]) return cur + distance;
    if (cur - distance >= low && !record[cur - distance]) return cur - distance;
  }
  return cur;
}

int qd_sample_predictor_period(int active_count) {
  switch (active_count) {
    case 1:
    case 2:
    case 3:
    case 4:
    case 6:
      return 12 / active_count;
    default:
      return 12;
  }
}

/* ------------------------------------------------------------------------ */
/* Vout filter chain                                                         */
/* ------------------------------------------------------------------------ */

void qd_sample_reset(qd_sample_t *state) {
  memset(state, 0, sizeof(*state));
  state->tracking_empty = 1;
}

void qd_sample_duty(qd_sample_t *state, int duty) {
  state->duty_latest = duty;
  state->duty_seen = 1;

  /* the first word starts an empty tracking */
  if (state->tracking_empty) {
    state->tracking_empty = 0;
    state->duty_low = duty;
    state->duty_high = duty;
  }
  if (duty < state->duty_low) state->duty_low = duty;
  if (duty > state->duty_high) state->duty_high = duty;
}

static void push_slot(qd_sample_t *state, int code, int accepted) {
  memmove(&state->slot_code[1], &state->slot_code[0], sizeof(int) * (QD_HISTORY - 1));
  memmove(&state->slot_accepted[1], &state->slot_accepted[0], sizeof(int) * (QD_HISTORY - 1));
  state->slot_code[0] = code;
  state->slot_accepted[0] = accepted;
}

static int predict(const qd_sample_t *state, int active_count, int *periodic) {
  int period = qd_sample_predictor_period(active_count);
  int near_slot = period - 1;
  int far_slot = 2 * period - 1;

  *periodic = state->slot_accepted[near_slot] && state->slot_accepted[far_slot];
  if (*periodic) {
    int value = 2 * state->slot_code[near_slot] - state->slot_code[far_slot];
    return (int)qd_saturate(value, 0, QD_VOUT_MAX);
  }
  return state->have_reference ? state->reference : 0;
}

static int median_passes(const qd_sample_t *state, int code) {
  int w1 = state->window_newer;
  int w2 = state->window_older;
  int low = code < w1 ? code : w1;
  int high = code > w1 ? code : w1;
  int inner = high < w2 ? high : w2;
  int median = low > inner ? low : inner;

  if (state->window_count < 2) return 1;
  return code == median;
}

static int slew_passes(const qd_sample_t *state, const qd_sample_cfg_t *cfg, int code) {
  int step;

  if (!state->have_reference) return 1;
  step = code - state->reference;
  if (step < 0) step = -step;
  return step <= cfg->slew_limit;
}

static void reseed(qd_sample_t *state, int code) {
  int slot;

  state->window_newer = code;
  state->window_older = code;
  state->window_count = 2;
  state->have_reference = 1;
  state->reference = code;
  for (slot = 0; slot < QD_HISTORY; slot++) {
    state->slot_code[slot] = code;
    state->slot_accepted[slot] = 1;
  }
}

static void track_stuck(qd_sample_t *state, const qd_sample_cfg_t *cfg, int code) {
  /* count rail codes */
  if (code == 0 || code == QD_VOUT_MAX) {
    state->rail_count++;
  } else {
    state->rail_count = 0;
  }
  state->rail_flag = cfg->rail_run != 0 && state->rail_count >= cfg->rail_run;

  /* restart or test the duty span */
  if (!state->have_last_code || code != state->last_code) {
    state->have_last_code = 1;
    state->last_code = code;
    state->tracking_empty = !state->duty_seen;
    state->duty_low = state->duty_latest;
    state->duty_high = state->duty_latest;
    state->span_flag = 0;
  } else if (cfg->vout_stuck_span != 0 && !state->tracking_empty &&
             state->duty_high - state->duty_low > cfg->vout_stuck_span) {
    state->span_flag = 1;
  }
}

qd_vout_result_t qd_sample_vout(qd_sample_t *state, const qd_sample_cfg_t *cfg, int received,
                                int code, int tainted, int active_count) {
  qd_vout_result_t result;
  int periodic;
  int prediction = predict(state, active_count, &periodic);

  memset(&result, 0, sizeof(result));
  result.prediction = prediction;
  result.periodic = periodic;

  if (!received) {
    /* missing */
    result.kind = QD_VOUT_MISSING;
    result.code = prediction;
    result.substituted = 1;
    result.missing = 1;
    result.event_missing = 1;
    state->count_missing++;
    push_slot(state, prediction, 0);
  } else if (tainted) {
    /* tainted */
    result.kind = QD_VOUT_TAINTED;
    result.code = prediction;
    result.substituted = 1;
    result.event_taint = 1;
    state->count_taint++;
    state->taint_count++;
    push_slot(state, prediction, 0);
  } else {
    int median_ok = median_passes(state, code);
    int slew_ok = slew_passes(state, cfg, code);

    /* enter the median window */
    state->window_older = state->window_newer;
    state->window_newer = code;
    if (state->window_count < 2) state->window_count++;

    state->taint_count = 0;
    track_stuck(state, cfg, code);

    if (median_ok && slew_ok) {
      result.kind = QD_VOUT_ACCEPTED;
      result.code = code;
      state->reject_run = 0;
      state->have_reference = 1;
      state->reference = code;
      push_slot(state, code, 1);
    } else if (state->reject_run + 1 >= cfg->escape_run) {
      result.kind = QD_VOUT_ESCAPED;
      result.code = code;
      state->reject_run = 0;
      reseed(state, code);
      push_slot(state, code, 1);
    } else {
      result.kind = QD_VOUT_REJECTED;
      result.code = prediction;
      result.substituted = 1;
      result.event_reject = 1;
      state->count_reject++;
      state->reject_run++;
      push_slot(state, prediction, 0);
    }
  }

  result.vout_stuck = qd_sample_vout_stuck(state);
  result.taint_run = qd_sample_taint_run(state, cfg);
  return result;
}

void qd_sample_vout_dropped(qd_sample_t *state) {
  push_slot(state, 0, 0);
}

int qd_sample_vout_stuck(const qd_sample_t *state) {
  return state->rail_flag || state->span_flag;
}

int qd_sample_taint_run(const qd_sample_t *state, const qd_sample_cfg_t *cfg) {
  return state->taint_count > cfg->taint_warn_run;
}

/* ------------------------------------------------------------------------ */
/* DPI-C                                                                     */
/* ------------------------------------------------------------------------ */

#define QD_SAMPLE_INSTANCES 4

static qd_sample_t sample_state[QD_SAMPLE_INSTANCES];
static qd_sample_cfg_t sample_cfg[QD_SAMPLE_INSTANCES];

static int sample_index(int instance) {
  return (instance >= 0 && instance < QD_SAMPLE_INSTANCES) ? instance : 0;
}

void qd_dpi_sample_reset(int instance) {
  qd_sample_reset(&sample_state[sample_index(instance)]);
}

void qd_dpi_sample_config(int instance, int slew_limit, int escape_run, int taint_warn_run,
                          int rail_run, int vout_stuck_span) {
  qd_sample_cfg_t *cfg = &sample_cfg[sample_index(instance)];

  cfg->slew_limit = slew_limit;
  cfg->escape_run = escape_run;
  cfg->taint_warn_run = taint_warn_run;
  cfg->rail_run = rail_run;
  cfg->vout_stuck_span = vout_stuck_span;
}

void qd_dpi_sample_duty(int instance, int duty) {
  qd_sample_duty(&sample_state[sample_index(instance)], duty);
}

int qd_dpi_sample_vout(int instance, int received, int code, int tainted, int active_count) {
  int index = sample_index(instance);
  qd_vout_result_t result =
      qd_sample_vout(&sample_state[index], &sample_cfg[index], received, code, tainted,
                     active_count);

  return result.code | (result.substituted << 12) | (result.missing << 13) |
         (result.periodic << 14) | (result.kind << 16);
}

void qd_dpi_sample_dropped(int instance) {
  qd_sample_vout_dropped(&sample_state[sample_index(instance)]);
}

int qd_dpi_sample_vout_stuck(int instance) {
  return qd_sample_vout_stuck(&sample_state[sample_index(instance)]);
}

int qd_dpi_sample_taint_run(int instance) {
  int index = sample_index(instance);
  return qd_sample_taint_run(&sample_state[index], &sample_cfg[index]);
}

int qd_dpi_grid_offset(int period, int point) {
  int offsets[QD_GRID_POINTS];

  qd_grid_offsets(period, offsets);
  return offsets[point % QD_GRID_POINTS];
}

int qd_dpi_grid_choose(int current, long long record_low, long long record_high, int grid_auto,
                       int grid_pos, int grid_min, int grid_max) {
  uint8_t record[QD_GRID_RECORD];
  int bit;

  for (bit = 0; bit < QD_GRID_RECORD; bit++) {
    unsigned long long word = (unsigned long long)(bit < 64 ? record_low : record_high);
    record[bit] = (uint8_t)((word >> (bit % 64)) & 1ULL);
  }
  return qd_grid_choose(current, record, grid_auto, grid_pos, grid_min, grid_max);
}
