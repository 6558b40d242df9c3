/* Offset optimizer model */

#include <stdio.h>
#include <string.h>

#include "qd_model.h"

#define FINE_MASK 0xFFFFF
#define CHECK_CLOCKS 80
#define ESTIMATE_LATENCY 16
#define DISTANCE_MAX 8191
#define FRACTION_MAX 32767
#define GIVE_UP 16
#define NOMINAL_PERIOD 1200
#define SCALE_FIRST 1136
#define SCALE_LAST 1263

static const int even_offset[QD_PHASES] = {0, 10923, 21845, 32768, 43691, 54613};

static int64_t floor_shift(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -(((-value) + (1LL << shift) - 1) >> shift);
}

static int64_t positive_mod(int64_t value, int64_t modulus) {
  int64_t result = value % modulus;
  return result < 0 ? result + modulus : result;
}

/* ------------------------------------------------------------------------ */
/* Arithmetic                                                                */
/* ------------------------------------------------------------------------ */

int qd_offset_reciprocal(int m) { return (int)(((1 << 21) + m) / (2 * m)); }

/* Fraction of the run length, 12 fraction bits */
static int64_t run_fraction(int64_t distance, int span) {
  int n = 0;
  int m;
  int64_t fraction;

  while ((span >> (n + 1)) != 0) n++;
  m = n >= 7 ? span >> (n - 7) : span << (7 - n);
  fraction = (distance * qd_offset_reciprocal(m)) >> (n + 5);
  return fraction > FRACTION_MAX ? FRACTION_MAX : fraction;
}

int qd_offset_run(int sum_a, int at_a, int edge_a, int sum_b, int at_b, int edge_b,
                  int64_t *left, int64_t *right) {
  int span = ((at_b >> 4) - (at_a >> 4)) & 0xFFFF;
  int64_t distance_left;
  int64_t distance_right;
  int64_t diff;

  if (span < 16 || span > 2047) return 0;
  distance_left = qd_saturate(qd_sign_extend(at_a - edge_a, 20), 0, DISTANCE_MAX);
  distance_right = qd_saturate(qd_sign_extend(edge_b - at_b, 20), 0, DISTANCE_MAX);
  diff = (int64_t)sum_b - sum_a;
  *left = sum_a - floor_shift(diff * run_fraction(distance_left, span), 12);
  *right = sum_b + floor_shift(diff * run_fraction(distance_right, span), 12);
  return 1;
}

int qd_offset_scale(int period) {
  int length = period < SCALE_FIRST ? SCALE_FIRST : period > SCALE_LAST ? SCALE_LAST : period;

  return (int)((((int64_t)NOMINAL_PERIOD << 16) + length) / (2 * length));
}

/* Candidate rejection by the sample windows: an instant of one phase inside the widened
   blanking window of an edge of another phase, with the two edges in separate clusters */
int qd_offset_window_reject(const int offset[QD_PHASES], const int on_time[QD_PHASES], int active,
                            int moved, const qd_ofs_window_cfg_t *cfg) {
  int64_t span = 16LL * cfg->period;
  int64_t edge[QD_PHASES][2];
  int64_t rise_dead = cfg->dead_rise > 16 ? cfg->dead_rise : 16;
  int64_t fall_dead = cfg->dead_fall > 16 ? cfg->dead_fall : 16;
  int64_t apart = 16LL * (cfg->guard < 16 ? 16 - cfg->guard : 0);
  int64_t after = 16LL * (cfg->own_after + cfg->guard);
  int64_t before = 16LL * (cfg->own_before + cfg->guard);
  int j;
  int k;

  for (k = 0; k < QD_PHASES; k++) {
    int64_t start = ((int64_t)offset[k] * cfg->period) >> 16;
    int64_t relative = 0;

    if (cfg->mode == 1) relative = span - on_time[k];
    if (cfg->mode == 2) relative = 8LL * cfg->period - (on_time[k] >> 1);
    edge[k][0] = positive_mod(16 * start + relative, span);
    edge[k][1] = positive_mod(edge[k][0] + on_time[k], span);
  }
  for (j = 0; j < QD_PHASES; j++) {
    for (k = 0; k < QD_PHASES; k++) {
      int x;
      int z;

      if (j == k || !((active >> j) & 1) || !((active >> k) & 1)) continue;
      if (((moved >> j) & 1) == ((moved >> k) & 1)) continue;
      if (on_time[j] == 0 || on_time[k] == 0) continue;
      for (x = 0; x < 2; x++) {
        for (z = 0; z < 2; z++) {
          int64_t instant = positive_mod(edge[k][z] - 16LL * cfg->lead, span);
          int64_t distance = positive_mod(instant - edge[j][x], span);
          int64_t separation = positive_mod(edge[k][z] - edge[j][x], span);
          int inside;

          if (x == 0) inside = distance <= after || distance >= span - before - rise_dead;
          else inside = distance <= after + fall_dead || distance >= span - before;
          if (inside && separation >= apart && separation <= span - apart) return 1;
        }
      }
    }
  }
  return 0;
}

/* ------------------------------------------------------------------------ */
/* Clock level                                                               */
/* ------------------------------------------------------------------------ */

void qd_ofs_reset(qd_ofs_t *state) {
  int k;

  memset(state, 0, sizeof(*state));
  for (k = 0; k < QD_PHASES; k++) {
    state->offset[k] = even_offset[k];
    state->accepted[k] = even_offset[k];
    state->bank_offset[k] = even_offset[k];
  }
  state->period_index = -1;
  state->window_period = -1;
}

static int measuring(const qd_ofs_t *state) {
  return state->mode == QD_OFS_MEASURE && state->clock >= state->measure_begin;
}

static void target(const qd_ofs_t *state, int enable, int out[QD_PHASES]) {
  int k;

  for (k = 0; k < QD_PHASES; k++) {
    if (!state->loaded) out[k] = even_offset[k];
    else if (!enable) out[k] = state->bank_offset[k];
    else if (measuring(state)) out[k] = state->measure_offset[k];
    else out[k] = state->accepted[k];
  }
}

/* Write-back decision of a sequence, made in its first clock */
static int sequence_writes(const qd_ofs_t *state, const qd_ofs_in_t *in) {
  return in->writeback && state->sequence_from_load && state->loaded;
}

void qd_ofs_outputs(const qd_ofs_t *state, const qd_ofs_in_t *in, qd_ofs_out_t *out) {
  long long since = state->clock - state->sequence_start;
  int write = since == 0 ? sequence_writes(state, in) : state->sequence_write;
  int k;

  for (k = 0; k < QD_PHASES; k++) {
    out->offset[k] = state->offset[k];
    out->slope[k] = state->slope[k];
  }
  out->store_valid = 0;
  out->store_write = 0;
  out->store_addr = 0;
  out->store_wdata = 0;
  if (state->running) {
    if (write && since < 6) {
      out->store_valid = 1;
      out->store_write = 1;
      out->store_addr = state->bank * 6 + (int)since;
      out->store_wdata = ((long long)(state->slope[since] & 0xFFFF) << 16) |
                         (state->accepted[since] & 0xFFFF);
    } else {
      long long read = write ? since - 6 : since;
      if (read >= 0 && read < 6) {
        out->store_valid = 1;
        out->store_addr = state->sequence_bank * 6 + (int)read;
      }
    }
  }
  out->ready = !state->pending && !state->running;
}

/* Start a measurement of these offsets, shown from clock begin */
static void measure_start(qd_ofs_t *state, const int offsets[QD_PHASES], long long begin) {
  memcpy(state->measure_offset, offsets, sizeof(state->measure_offset));
  state->mode = QD_OFS_MEASURE;
  state->measure_begin = begin;
  state->apply_period = -1;
  state->measure_unclean = 0;
  state->measure_count = 0;
  state->measure_sum = 0;
}

static void sweep_start(qd_ofs_t *state, const qd_ofs_in_t *in) {
  int k;
  int first = -1;

  state->sweep_settle = in->settle_periods;
  state->sweep_measure = in->measure_periods == 0 ? 1 : in->measure_periods;
  state->sweep_active = in->active & 0x3F;
  state->free_count = 0;
  for (k = 0; k < QD_PHASES; k++) {
    if (!((state->sweep_active >> k) & 1)) continue;
    if (first < 0) first = k;
    else state->free_phase[state->free_count++] = k;
  }
  state->free_index = 0;
  state->sign = 0;
  state->group = 0;
  state->phase_better = 0;
  state->any_better = 0;
  state->baseline = 1;
  state->count_sweeps++;
  measure_start(state, state->accepted, state->clock + 1);
}

/* Move to the next candidate, or end the sweep; the next step starts in clock next */
static void advance(qd_ofs_t *state, const qd_ofs_in_t *in, int better, long long next) {
  if (state->baseline) {
    state->baseline = 0;
  } else if (state->sign == 0 && !better && !state->phase_better) {
    state->sign = 1;
    state->mode = QD_OFS_WAIT_CHECK;
    state->next_clock = next;
    return;
  } else if (!state->group && state->free_index + 1 < state->free_count) {
    state->group = 1;
    state->sign = 0;
    state->phase_better = 0;
    state->mode = QD_OFS_WAIT_CHECK;
    state->next_clock = next;
    return;
  } else {
    state->free_index++;
    state->group = 0;
    state->sign = 0;
    state->phase_better = 0;
  }
  if (state->free_index < state->free_count) {
    state->mode = QD_OFS_WAIT_CHECK;
    state->next_clock = next;
    return;
  }

  /* End of the sweep */
  if (!state->any_better && state->delta > in->delta_floor) {
    int half = state->delta >> 1;
    state->delta = half > in->delta_floor ? half : in->delta_floor;
    state->count_halvings++;
  }
  state->mode = QD_OFS_WAIT_SWEEP;
  state->next_clock = next;
}

static void check_start(qd_ofs_t *state, const qd_ofs_in_t *in) {
  int phase = state->free_phase[state->free_index];
  int step = state->delta < in->delta_init ? state->delta : in->delta_init;
  int candidate[QD_PHASES];
  int moved = 0;
  int reject = 0;
  int k;

  /* The cursor phase moves alone, or with every active phase above it */
  memcpy(candidate, state->accepted, sizeof(candidate));
  for (k = phase; k < QD_PHASES; k++) {
    int difference;

    if (!((state->sweep_active >> k) & 1)) continue;
    if (k != phase && !state->group) continue;
    moved |= 1 << k;
    candidate[k] = (state->accepted[k] + (state->sign ? -step : step)) & 0xFFFF;
    difference = (int)qd_sign_extend(candidate[k] - state->bank_offset[k], 16);
    if (difference < -in->bound || difference > in->bound) reject = 1;
  }
  if (step == 0) reject = 1;
  {
    qd_ofs_window_cfg_t window;

    window.period = in->period;
    window.mode = in->mode;
    window.lead = in->iph_lead;
    window.guard = in->window_guard;
    window.own_before = in->own_before;
    window.own_after = in->own_after;
    window.dead_rise = in->dead_rise;
    window.dead_fall = in->dead_fall;
    if (qd_offset_window_reject(candidate, in->on_time, state->sweep_active, moved, &window))
      reject = 1;
  }
  state->count_checks++;
  if (reject) {
    state->count_rejected++;
    state->mode = QD_OFS_CHECK;
    state->check_reject = 1;
  } else {
    state->mode = QD_OFS_CHECK;
    state->check_reject = 0;
    memcpy(state->candidate, candidate, sizeof(candidate));
  }
  state->check_start = state->clock;
}

/* Period index of a request clock, from the master starts seen */
static long long period_of(const qd_ofs_t *state, long long at_clock) {
  int i;

  for (i = 0; i < state->start_count && i < QD_OFS_STARTS; i++) {
    int slot = (state->start_count - 1 - i) % QD_OFS_STARTS;
    if (state->start_clock[slot] <= at_clock) return state->start_period[slot];
  }
  return -1;
}

/* Length of the master period of a request clock */
static int length_of(const qd_ofs_t *state, long long at_clock) {
  int i;

  for (i = 0; i < state->start_count && i < QD_OFS_STARTS; i++) {
    int slot = (state->start_count - 1 - i) % QD_OFS_STARTS;
    if (state->start_clock[slot] <= at_clock) return state->start_length[slot];
  }
  return NOMINAL_PERIOD;
}

static void window_close(qd_ofs_t *state, long long closing_period) {
  qd_ofs_result_t *result;
  int64_t estimate;

  if (state->result_count >= QD_OFS_RESULTS) {
    state->overflow = 1;
    return;
  }
  result = &state->result[state->result_count++];
  estimate = state->window_max - state->window_min;
  result->pass_clock = state->clock + ESTIMATE_LATENCY;
  result->period = state->window_period;
  result->clean = !state->window_tainted && state->window_values > 0 &&
                  closing_period == state->window_period + 1;
  if (estimate > 65535) estimate = 65535;
  estimate = (estimate * qd_offset_scale(state->window_length)) >> 15;
  result->estimate = (int)(estimate > 65535 ? 65535 : estimate);
  state->count_windows++;
  state->count_clean += result->clean;
}

static void window_add(qd_ofs_t *state, int64_t value) {
  if (state->window_values == 0 || value > state->window_max) state->window_max = value;
  if (state->window_values == 0 || value < state->window_min) state->window_min = value;
  state->window_values++;
}

static void estimate_clock(qd_ofs_t *state, const qd_ofs_in_t *in) {
  long long at_clock;
  long long period;
  int64_t left;
  int64_t right;

  if (!in->cluster_valid) return;
  at_clock = state->clock - ((in->now - (in->cluster_at >> 4)) & 0xFFFF);
  period = period_of(state, at_clock);

  /* Close the open window on the first sum of a later period */
  if (state->window_open && period > state->window_period) {
    window_close(state, period);
    state->window_open = 0;
  }
  if (!state->window_open) {
    state->window_open = 1;
    state->window_period = period;
    state->window_length = length_of(state, at_clock);
    state->window_tainted = 0;
    state->window_values = 0;
  }

  /* Contributions of this sum */
  if (in->cluster_tainted) {
    state->window_tainted = 1;
  } else {
    window_add(state, in->cluster_sum);
    if (!in->cluster_after && state->have_previous && !state->previous_tainted &&
        state->previous_after &&
        qd_offset_run(state->previous_sum, state->previous_at, state->previous_edge,
                      in->cluster_sum, in->cluster_at, in->cluster_edge, &left, &right)) {
      window_add(state, left);
      window_add(state, right);
      state->count_runs++;
    }
  }
  state->have_previous = 1;
  state->previous_sum = in->cluster_sum;
  state->previous_at = in->cluster_at;
  state->previous_edge = in->cluster_edge;
  state->previous_after = in->cluster_after;
  state->previous_tainted = in->cluster_tainted;
}

void qd_ofs_clock(qd_ofs_t *state, const qd_ofs_in_t *in) {
  long long t = state->clock;
  int target_now[QD_PHASES];
  int run_ok;
  int request;
  int load_enable;
  int k;
  int i;

  /* Outputs at the master start take the target of this clock */
  target(state, in->enable, target_now);
  if (in->master_start) memcpy(state->offset, target_now, sizeof(target_now));

  /* Window results passed in this clock */
  {
    int passed = 0;
    int kept = 0;
    int result_clean[QD_OFS_RESULTS];
    int result_estimate[QD_OFS_RESULTS];
    long long result_period[QD_OFS_RESULTS];

    for (i = 0; i < state->result_count; i++) {
      if (state->result[i].pass_clock == t) {
        result_clean[passed] = state->result[i].clean;
        result_estimate[passed] = state->result[i].estimate;
        result_period[passed] = state->result[i].period;
        passed++;
      } else {
        state->result[kept++] = state->result[i];
      }
    }
    state->result_count = kept;
    state->passed_count = passed;
    for (i = 0; i < passed; i++) {
      state->passed_clean[i] = result_clean[i];
      state->passed_estimate[i] = result_estimate[i];
      state->passed_period[i] = result_period[i];
    }
  }

  /* Descent */
  run_ok = in->enable && state->loaded && !state->pending && !state->running && !in->pause;
  /* A mask change stops the sweep and drops its trial */
  if (state->mode != QD_OFS_IDLE && (in->active & 0x3F) != state->sweep_active) run_ok = 0;
  if (!run_ok) {
    if (state->mode != QD_OFS_IDLE) state->count_stops++;
    state->mode = QD_OFS_IDLE;
  } else {
    if (state->mode == QD_OFS_IDLE) {
      sweep_start(state, in);
    } else if (state->mode == QD_OFS_WAIT_SWEEP && t == state->next_clock) {
      sweep_start(state, in);
    } else if (state->mode == QD_OFS_WAIT_CHECK && t == state->next_clock) {
      check_start(state, in);
    }
    if (state->mode == QD_OFS_CHECK && t == state->check_start + CHECK_CLOCKS - 1) {
      if (state->check_reject) advance(state, in, 0, t + 1);
      else measure_start(state, state->candidate, t + 1);
    }
    if (state->mode == QD_OFS_MEASURE && t >= state->measure_begin) {
      if (state->apply_period < 0 && in->master_start) state->apply_period = state->period_index + 1;
      for (i = 0; i < state->passed_count; i++) {
        if (state->apply_period < 0) continue;
        if (state->passed_period[i] < state->apply_period + 2 + state->sweep_settle) continue;
        if (state->measure_count >= state->sweep_measure || state->measure_unclean >= GIVE_UP)
          continue;
        if (!state->passed_clean[i]) {
          state->measure_unclean++;
          continue;
        }
        state->measure_sum += state->passed_estimate[i];
        state->measure_count++;
      }
      if (state->measure_unclean >= GIVE_UP && state->measure_count < state->sweep_measure) {
        state->count_give_ups++;
        if (state->trace) printf("    offset model clock %lld: %s gives up\n", t,
                                 state->baseline ? "baseline" : "candidate");
        if (state->baseline) {
          state->mode = QD_OFS_WAIT_SWEEP;
          state->next_clock = t + 1;
        } else {
          advance(state, in, 0, t + 1);
        }
      } else if (state->measure_count >= state->sweep_measure) {
        int better = !state->baseline && state->measure_sum < state->reference;
        int again = better && state->measure_sum + in->repeat_margin < state->reference;

        if (state->trace) {
          printf("    offset model clock %lld: %s", t, state->baseline ? "baseline" : "candidate");
          if (!state->baseline)
            printf(" phase %d%s %c", state->free_phase[state->free_index],
                   state->group ? " and above" : "", state->sign ? '-' : '+');
          printf(" measured %d over %d windows from period %lld, reference %d%s, offsets",
                 state->measure_sum, state->sweep_measure, state->apply_period,
                 state->baseline ? state->measure_sum : state->reference,
                 again ? ", better, repeated" : better ? ", better" : "");
          for (k = 0; k < QD_PHASES; k++) printf(" %d", state->measure_offset[k]);
          printf("\n");
        }
        state->count_measurements++;
        state->last_measurement = state->measure_sum;
        if (state->baseline) state->reference = state->measure_sum;
        if (better) {
          memcpy(state->accepted, state->measure_offset, sizeof(state->accepted));
          state->reference = state->measure_sum;
          state->any_better = 1;
          state->count_better++;
        }
        if (again) {
          state->phase_better = 1;
          state->mode = QD_OFS_WAIT_CHECK;
          state->next_clock = t + 1;
        } else {
          advance(state, in, better, t + 1);
        }
      }
    }
  }

  /* Estimate windows, after the master start of this clock is counted */
  if (in->master_start) {
    int slot = state->start_count % QD_OFS_STARTS;
    state->period_index++;
    state->start_clock[slot] = t;
    state->start_period[slot] = state->period_index;
    state->start_length[slot] = in->period;
    state->start_count++;
  }
  estimate_clock(state, in);

  /* Load requests and sequences */
  load_enable = in->enable || in->slope_load;
  request = load_enable && (in->load_valid || !state->enable_before);
  if (state->running) {
    long long since = t - state->sequence_start;
    long long read;
    int commit;

    if (since == 0) state->sequence_write = sequence_writes(state, in);
    read = state->sequence_write ? since - 8 : since - 2;
    commit = state->sequence_write ? 14 : 8;
    if (read >= 0 && read < 6 && in->store_valid) state->word[read] = in->store_data;
    if (since == commit) {
      for (k = 0; k < QD_PHASES; k++) {
        state->bank_offset[k] = (int)(state->word[k] & 0xFFFF);
        state->accepted[k] = state->bank_offset[k];
        state->slope[k] = (int)((state->word[k] >> 16) & 0xFFFF);
      }
      state->bank = state->sequence_bank;
      state->loaded = 1;
      state->delta = in->delta_init;
      state->running = 0;
      state->count_loads++;
    }
  }
  if (request) {
    state->pending = 1;
    state->pending_bank = in->load_valid ? (in->load_bank & 0x3F) : (in->active & 0x3F);
    state->pending_from_load = in->load_valid;
  }

  /* A pending request starts its sequence in the next clock when none runs then */
  if (state->pending && !state->running) {
    state->running = 1;
    state->sequence_start = t + 1;
    state->sequence_bank = state->pending_bank;
    state->sequence_from_load = state->pending_from_load;
    state->sequence_write = 0;
    state->pending = 0;
  }
  if (!in->enable && !state->running) {
    memcpy(state->accepted, state->bank_offset, sizeof(state->accepted));
  }
  state->enable_before = load_enable;
  state->clock = t + 1;
}

/* ------------------------------------------------------------------------ */
/* DPI-C                                                                     */
/* ------------------------------------------------------------------------ */

#define OFS_INSTANCES 2

static qd_ofs_t ofs_model[OFS_INSTANCES];
static qd_ofs_in_t ofs_in[OFS_INSTANCES];

void qd_dpi_ofs_reset(int instance) {
  int trace = ofs_model[instance].trace;

  qd_ofs_reset(&ofs_model[instance]);
  ofs_model[instance].trace = trace;
  memset(&ofs_in[instance], 0, sizeof(ofs_in[instance]));
}

void qd_dpi_ofs_config(int instance, int enable, int writeback, int settle_periods,
                       int measure_periods, int delta_init, int delta_floor, int bound,
                       int window_guard, int iph_lead, int mode, int own_before, int own_after,
                       int dead_rise, int dead_fall) {
  qd_ofs_in_t *in = &ofs_in[instance];

  in->own_before = own_before;
  in->own_after = own_after;
  in->dead_rise = dead_rise;
  in->dead_fall = dead_fall;
  in->enable = enable;
  in->writeback = writeback;
  in->settle_periods = settle_periods;
  in->measure_periods = measure_periods;
  in->delta_init = delta_init;
  in->delta_floor = delta_floor;
  in->bound = bound;
  in->window_guard = window_guard;
  in->iph_lead = iph_lead;
  in->mode = mode;
}

void qd_dpi_ofs_trace(int instance, int on) { ofs_model[instance].trace = on; }

void qd_dpi_ofs_margin(int instance, int repeat_margin) {
  ofs_in[instance].repeat_margin = repeat_margin;
}

void qd_dpi_ofs_slope_load(int instance, int on) { ofs_in[instance].slope_load = on; }

void qd_dpi_ofs_on_time(int instance, int phase, int on_time) {
  ofs_in[instance].on_time[phase] = on_time;
}

void qd_dpi_ofs_clock(int instance, int now, int master_start, int period, int active,
                      int cluster_valid, int cluster_sum, int cluster_after, int cluster_tainted,
                      int cluster_at, int cluster_edge, int load_valid, int load_bank, int pause,
                      int store_valid, long long store_data) {
  qd_ofs_in_t *in = &ofs_in[instance];

  in->now = now;
  in->master_start = master_start;
  in->period = period;
  in->active = active;
  in->cluster_valid = cluster_valid;
  in->cluster_sum = cluster_sum;
  in->cluster_after = cluster_after;
  in->cluster_tainted = cluster_tainted;
  in->cluster_at = cluster_at;
  in->cluster_edge = cluster_edge;
  in->load_valid = load_valid;
  in->load_bank = load_bank;
  in->pause = pause;
  in->store_valid = store_valid;
  in->store_data = store_data;
  qd_ofs_clock(&ofs_model[instance], in);
}

long long qd_dpi_ofs_out(int instance, int field) {
  qd_ofs_out_t out;
  const qd_ofs_t *state = &ofs_model[instance];

  qd_ofs_outputs(state, &ofs_in[instance], &out);
  if (field < QD_PHASES) return out.offset[field];
  if (field < 2 * QD_PHASES) return out.slope[field - QD_PHASES];
  if (field >= QD_OFS_OUT_ACCEPTED && field < QD_OFS_OUT_ACCEPTED + QD_PHASES)
    return state->accepted[field - QD_OFS_OUT_ACCEPTED];
  if (field == QD_OFS_OUT_TRIAL) return measuring(state) && !state->baseline;
  switch (field) {
    case QD_OFS_OUT_STORE:
      return (long long)out.store_valid | (long long)out.store_write << 1 |
             (long long)out.store_addr << 2 | (long long)out.ready << 15 |
             (long long)(out.store_wdata & 0xFFFFFFFFLL) << 16;
    case QD_OFS_OUT_DELTA: return state->delta;
    case QD_OFS_OUT_SWEEPS: return state->count_sweeps;
    case QD_OFS_OUT_CHECKS: return state->count_checks;
    case QD_OFS_OUT_REJECTED: return state->count_rejected;
    case QD_OFS_OUT_BETTER: return state->count_better;
    case QD_OFS_OUT_MEASUREMENTS: return state->count_measurements;
    case QD_OFS_OUT_WINDOWS: return state->count_windows;
    case QD_OFS_OUT_CLEAN: return state->count_clean;
    case QD_OFS_OUT_RUNS: return state->count_runs;
    case QD_OFS_OUT_LOADS: return state->count_loads;
    case QD_OFS_OUT_HALVINGS: return state->count_halvings;
    case QD_OFS_OUT_STOPS: return state->count_stops;
    case QD_OFS_OUT_LAST: return state->last_measurement;
    case QD_OFS_OUT_GIVE_UPS: return state->count_give_ups;
    default: return state->overflow;
  }
}

long long qd_dpi_ofs_run(int sum_a, int at_a, int edge_a, int sum_b, int at_b, int edge_b,
                         int right) {
  int64_t left_value = 0;
  int64_t right_value = 0;

  if (!qd_offset_run(sum_a, at_a, edge_a, sum_b, at_b, edge_b, &left_value, &right_value))
    return -1000000;
  return right ? right_value : left_value;
}
