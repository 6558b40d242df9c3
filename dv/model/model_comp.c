/* Compensator model */

#include <string.h>

#include "qd_model.h"

#define ERROR_BITS 18
#define WHOLE_BITS 18
#define COEF_BITS 24
#define SUM_BITS 40
#define FRACTION 20
#define HISTORY_FRACTION 16

static int64_t floor_shift(int64_t value, int shift) {
  if (value >= 0) return value >> shift;
  return -(((-value) + (1LL << shift) - 1) >> shift);
}

/* ------------------------------------------------------------------------ */
/* Arithmetic                                                                */
/* ------------------------------------------------------------------------ */

/* sum of the window with the new code, which fills an empty window */
int64_t qd_comp_window_sum(const qd_comp_window_t *window, int64_t code) {
  int64_t sum = code;
  int i;

  if (!window->filled) return QD_COMP_WINDOW * code;
  for (i = 0; i < QD_COMP_WINDOW - 1; i++) sum += window->code[i];
  return sum;
}

void qd_comp_window_push(qd_comp_window_t *window, int64_t code) {
  int i;

  if (!window->filled) {
    for (i = 0; i < QD_COMP_WINDOW - 1; i++) window->code[i] = code;
    window->filled = 1;
    return;
  }
  for (i = QD_COMP_WINDOW - 2; i > 0; i--) window->code[i] = window->code[i - 1];
  window->code[0] = code;
}

int64_t qd_comp_window_error(int64_t vref, int64_t sum) {
  return floor_shift(QD_COMP_WINDOW * vref - 256 * sum, 3);
}

int64_t qd_comp_dead_band(int64_t error) {
  if (error > QD_COMP_DEAD_BAND) return error - QD_COMP_DEAD_BAND;
  if (error < -QD_COMP_DEAD_BAND) return error + QD_COMP_DEAD_BAND;
  return 0;
}

int64_t qd_comp_error(int64_t vref, int64_t sum) {
  return qd_saturate_signed(qd_comp_dead_band(qd_comp_window_error(vref, sum)), ERROR_BITS);
}

int64_t qd_comp_accumulate(const qd_comp_core_t *core, int64_t b0, int64_t error) {
  return qd_saturate_signed(b0 * error + core->sum, SUM_BITS);
}

int64_t qd_comp_unclamped(const qd_comp_core_t *core, int64_t b0, int64_t error) {
  int64_t acc = qd_comp_accumulate(core, b0, error);
  return floor_shift(acc + (1LL << (FRACTION - 1)), FRACTION);
}

int64_t qd_comp_clamp(int64_t y, int64_t duty_min, int64_t duty_max) {
  if (y > duty_max) return duty_max;
  if (y < duty_min) return duty_min;
  return y;
}

int64_t qd_comp_history(int64_t acc, int64_t duty_min, int64_t duty_max) {
  int64_t limited = acc;

  /* clamp the unrounded sum, upper limit first, then drop 4 of the 20 fraction bits */
  if (acc > duty_max * (1LL << FRACTION)) {
    limited = duty_max * (1LL << FRACTION);
  } else if (acc < duty_min * (1LL << FRACTION)) {
    limited = duty_min * (1LL << FRACTION);
  }
  return floor_shift(limited, FRACTION - HISTORY_FRACTION);
}

/* an older history value clamped to the limits of the newest one, upper limit first */
int64_t qd_comp_history_clamp(int64_t output, int64_t duty_min, int64_t duty_max) {
  if (output > duty_max * (1LL << HISTORY_FRACTION)) return duty_max * (1LL << HISTORY_FRACTION);
  if (output < duty_min * (1LL << HISTORY_FRACTION)) return duty_min * (1LL << HISTORY_FRACTION);
  return output;
}

/* While the state holds a limit and the error still points past it, the sample does not move
   u back from the held value */
int64_t qd_comp_hold_acc(const qd_comp_core_t *core, int64_t acc, int64_t error) {
  int64_t held = core->hold_duty * (1LL << FRACTION);

  if (core->hold == QD_COMP_HOLD_HIGH && error > 0 && acc < held) return held;
  if (core->hold == QD_COMP_HOLD_LOW && error < 0 && acc > held) return held;
  return acc;
}

/* a sample within the margin of a limit holds it, upper limit first; a lower limit of 0 is
   not held */
int qd_comp_hold_next(int64_t u, int64_t duty_min, int64_t duty_max) {
  if (u + QD_COMP_HOLD_MARGIN >= duty_max) return QD_COMP_HOLD_HIGH;
  if (duty_min != 0 && u <= duty_min + QD_COMP_HOLD_MARGIN) return QD_COMP_HOLD_LOW;
  return QD_COMP_HOLD_NONE;
}

/* a * U / 2^16 in 20 fraction bits, from the whole and the fraction part of U */
static int64_t pole_term_split(int64_t a_whole, int64_t a_fraction, int64_t output) {
  int64_t whole = floor_shift(output, HISTORY_FRACTION);
  int64_t fraction = output - whole * (1LL << HISTORY_FRACTION);

  return a_whole * whole + floor_shift(a_fraction * fraction, HISTORY_FRACTION);
}

int64_t qd_comp_pole_term(int64_t a, int64_t output) {
  return pole_term_split(a, a, output);
}

/* The coefficients of the whole and the fraction products are read in different clocks */
static int64_t precompute_split(const qd_comp_core_t *core, const int64_t coef[6],
                                const int64_t fraction_coef[3]) {
  int64_t sum = 0;
  int i;

  /* every term carries 20 fraction bits, the exact sum needs at most 44 bits */
  for (i = 0; i < 3; i++) sum += coef[i] * core->error[i];
  for (i = 0; i < 3; i++) sum -= pole_term_split(coef[3 + i], fraction_coef[i], core->output[i]);
  return qd_saturate_signed(sum, SUM_BITS);
}

int64_t qd_comp_precompute(const qd_comp_core_t *core, const int64_t coef[6]) {
  return precompute_split(core, coef, coef + 3);
}

void qd_comp_rewrite(qd_comp_core_t *core, const int64_t b[4], const int64_t coef[6],
                     int64_t duty, int64_t error) {
  int64_t total = 0;
  int64_t rounded;
  int64_t whole;
  int i;

  /* output at a constant error */
  for (i = 0; i < 4; i++) total += b[i] * error;
  rounded = floor_shift(total + (1LL << (FRACTION - 1)), FRACTION);

  /* fill both histories, the output history with a whole duty saturated to 18 bits */
  whole = qd_saturate_signed(duty - rounded, WHOLE_BITS);
  for (i = 0; i < 3; i++) {
    core->error[i] = error;
    core->output[i] = whole * (1LL << HISTORY_FRACTION);
  }
  core->sum = qd_comp_precompute(core, coef);
}

void qd_comp_shift(qd_comp_core_t *core, const int64_t coef[6], int64_t error, int64_t output) {
  core->error[2] = core->error[1];
  core->error[1] = core->error[0];
  core->error[0] = error;
  core->output[2] = core->output[1];
  core->output[1] = core->output[0];
  core->output[0] = output;
  core->sum = qd_comp_precompute(core, coef);
}

int64_t qd_comp_follow_ref(int64_t vref) {
  return floor_shift(vref * QD_COMP_FOLLOW_RECIP, QD_COMP_FOLLOW_SHIFT);
}

/* ------------------------------------------------------------------------ */
/* Input feed-forward                                                        */
/* ------------------------------------------------------------------------ */

/* 3000 * 2^16 / v rounded to nearest, halves up */
int64_t qd_comp_vin_entry(int index) {
  int64_t code = QD_COMP_VIN_FIRST + QD_COMP_VIN_STEP * (int64_t)index;

  return (2LL * QD_COMP_VIN_NOMINAL * QD_COMP_UNITY + code) / (2 * code);
}

int64_t qd_comp_vin_ratio(int64_t vin_used) {
  int64_t offset = vin_used - QD_COMP_VIN_FIRST;
  int64_t index = offset / QD_COMP_VIN_STEP;
  int64_t fraction = offset % QD_COMP_VIN_STEP;
  int64_t low = qd_comp_vin_entry((int)index);
  int64_t high = qd_comp_vin_entry((int)index + 1);

  return low - floor_shift((low - high) * fraction + 8, 4);
}

int64_t qd_comp_vin_gain(int64_t vin_used) {
  return floor_shift(vin_used * QD_COMP_GAIN_CONSTANT, 16);
}

static int64_t u_limit_of(int64_t product) {
  int64_t limit = floor_shift(product, 16);

  return limit > 65535 ? 65535 : limit;
}

int64_t qd_comp_u_limit(int64_t duty_limit, int64_t gain) {
  return u_limit_of(duty_limit * gain);
}

/* upper limit: the next code above the product and one more */
int64_t qd_comp_u_limit_max(int64_t duty_limit, int64_t gain) {
  return u_limit_of(duty_limit * gain + (2LL << 16) - 1);
}

int64_t qd_comp_scale(int64_t value, int64_t ratio) {
  return floor_shift(value * ratio + (1LL << 15), 16);
}

int64_t qd_comp_vin_trend(int64_t newer_step, int64_t older_step) {
  if ((newer_step < 0) != (older_step < 0)) return 0;
  if (newer_step >= 0) return newer_step < older_step ? newer_step : older_step;
  return newer_step > older_step ? newer_step : older_step;
}

int64_t qd_comp_vin_used(int64_t extrapolated, int64_t vin_low) {
  int64_t low = vin_low > QD_COMP_VIN_FIRST ? vin_low : QD_COMP_VIN_FIRST;

  if (low > QD_COMP_VIN_TOP) low = QD_COMP_VIN_TOP;
  if (extrapolated > QD_COMP_VIN_TOP) return QD_COMP_VIN_TOP;
  return extrapolated < low ? low : extrapolated;
}

static void feed_reset(qd_comp_feed_t *feed) {
  int i;

  memset(feed, 0, sizeof(*feed));
  for (i = 0; i < 3; i++) feed->tap[i] = QD_COMP_VIN_NOMINAL;
  feed->base = QD_COMP_VIN_NOMINAL;
  feed->low = QD_COMP_VIN_FIRST;
  feed->vin_used = QD_COMP_VIN_NOMINAL;
  feed->ratio = QD_COMP_UNITY;
  feed->gain = QD_COMP_UNITY;
}

/* Advance the Vin filter and the ratio pipelines by one clock */
static void feed_clock(qd_comp_feed_t *feed, const qd_comp_in_t *in) {
  int64_t next_tap[3];
  int64_t next_base;
  int64_t next_trend;
  int64_t next_low;
  int64_t next_used;
  int64_t next_ratio;
  int64_t next_gain;
  int64_t next_max;
  int64_t next_min;
  int64_t code = in->aux_code;
  int i;

  /* record this clock's Vu, G and duty limits */
  for (i = 2; i > 0; i--) {
    feed->vin_used_past[i] = feed->vin_used_past[i - 1];
    feed->gain_past[i] = feed->gain_past[i - 1];
    feed->duty_max_past[i] = feed->duty_max_past[i - 1];
    feed->duty_min_past[i] = feed->duty_min_past[i - 1];
  }
  feed->vin_used_past[0] = feed->vin_used;
  feed->gain_past[0] = feed->gain;
  feed->duty_max_past[0] = in->duty_max;
  feed->duty_min_past[0] = in->duty_min;
  if (feed->past_count < 3) feed->past_count++;

  /* registers of the next clock from this one */
  next_base = feed->tap[0];
  next_trend = qd_comp_vin_trend(feed->tap[0] - feed->tap[1], feed->tap[1] - feed->tap[2]);
  next_low = in->vin_low > QD_COMP_VIN_FIRST ? in->vin_low : QD_COMP_VIN_FIRST;
  if (next_low > QD_COMP_VIN_TOP) next_low = QD_COMP_VIN_TOP;
  /* the halving truncates toward zero, as C division does */
  next_used = qd_comp_vin_used(feed->base + feed->trend / 2, feed->low);

  /* the clocks of reset held Vu at 3000, so K and G stay at 1 until three clocks have passed */
  if (feed->past_count == 3) {
    next_ratio = qd_comp_vin_ratio(feed->vin_used_past[2]);
    next_gain = qd_comp_vin_gain(feed->vin_used_past[2]);
    next_max = qd_comp_u_limit_max(feed->duty_max_past[2], feed->gain_past[2]);
    next_min = qd_comp_u_limit(feed->duty_min_past[2], feed->gain_past[2]);
  } else {
    next_ratio = QD_COMP_UNITY;
    next_gain = QD_COMP_UNITY;
    next_max = 0;
    next_min = 0;
  }

  /* take a clean Vin sample into the taps */
  if (in->aux_valid && in->aux_chan == 0 && !in->aux_tainted && code != 0 &&
      code != QD_COMP_VIN_RAIL && !in->vin_hold) {
    int64_t step = code - feed->tap[0];

    if (step < 0) step = -step;
    if (!feed->loaded) {
      for (i = 0; i < 3; i++) next_tap[i] = code;
      feed->loaded = 1;
      feed->jump_count = 0;
    } else if (step <= in->vin_jump) {
      next_tap[2] = feed->tap[1];
      next_tap[1] = feed->tap[0];
      next_tap[0] = code;
      feed->jump_count = 0;
    } else if (++feed->jump_count >= QD_COMP_VIN_ESCAPE) {
      for (i = 0; i < 3; i++) next_tap[i] = code;
      feed->jump_count = 0;
    } else {
      for (i = 0; i < 3; i++) next_tap[i] = feed->tap[i];
    }
    for (i = 0; i < 3; i++) feed->tap[i] = next_tap[i];
  }

  feed->base = next_base;
  feed->trend = next_trend;
  feed->low = next_low;
  feed->vin_used = next_used;
  feed->ratio = next_ratio;
  feed->gain = next_gain;
  feed->u_max = next_max;
  feed->u_min = next_min;
}

/* ------------------------------------------------------------------------ */
/* Clock-level sequencing                                                    */
/* ------------------------------------------------------------------------ */

void qd_comp_reset(qd_comp_t *comp) {
  qd_comp_bank_t banks[2];
  long long clock = comp->clock;

  /* coefficients are configuration, not state */
  memcpy(banks, comp->banks, sizeof(banks));
  memset(comp, 0, sizeof(*comp));
  memcpy(comp->banks, banks, sizeof(banks));
  comp->clock = clock;
  feed_reset(&comp->feed);
  comp->out.vin_gain = QD_COMP_UNITY;
}

void qd_comp_set_coef(qd_comp_t *comp, int bank, int index, int value) {
  int64_t coef = qd_sign_extend(value, COEF_BITS);

  if (index < 4) {
    comp->banks[bank & 1].b[index] = coef;
  } else {
    comp->banks[bank & 1].a[index - 4] = coef;
  }
}

static int64_t precompute_coef(const qd_comp_bank_t *bank, int index) {
  return index < 3 ? bank->b[index + 1] : bank->a[index - 3];
}

static void start_run(qd_comp_t *comp, long long start, int from_commit, int rewrite,
                      int applies_preload, int64_t duty, int64_t error) {
  memset(&comp->run, 0, sizeof(comp->run));
  comp->run.active = 1;
  comp->run.from_commit = from_commit;
  comp->run.rewrite = rewrite;
  comp->run.applies_preload = applies_preload;
  comp->run.start = start;
  comp->run.length = rewrite ? QD_COMP_REWRITE_RUN : QD_COMP_SHIFT_RUN;
  comp->run.duty = duty;
  comp->run.error = error;
}

static int run_occupies(const qd_comp_t *comp, long long clock) {
  return comp->run.active && clock >= comp->run.start &&
         clock <= comp->run.start + comp->run.length - 1;
}

static void set_pending(qd_comp_t *comp, int64_t duty, int64_t error) {
  comp->pending = 1;
  comp->pending_duty = duty;
  comp->pending_error = error;
}

static void step_run(qd_comp_t *comp, long long clock) {
  qd_comp_run_t *run = &comp->run;
  const qd_comp_bank_t *bank = &comp->banks[comp->core.bank];
  long long step;

  if (!run_occupies(comp, clock)) return;
  step = clock - run->start;

  /* read the coefficients in their own clocks */
  if (run->rewrite) {
    if (step < 4) run->b[step] = bank->b[step];
    if (step >= 9 && step < 15) run->coef[step - 9] = precompute_coef(bank, (int)(step - 9));
  } else if (step < 3) {
    run->fraction_coef[step] = bank->a[step];
  } else if (step < 9) {
    run->coef[step - 3] = precompute_coef(bank, (int)(step - 3));
  }

  /* write the results together at the end */
  if (step == run->length - 1) {
    if (run->rewrite) {
      qd_comp_rewrite(&comp->core, run->b, run->coef, run->duty, run->error);
    } else {
      comp->core.sum = precompute_split(&comp->core, run->coef, run->fraction_coef);
    }
    /* a preload leaves no limit hold */
    if (run->applies_preload) {
      comp->core.hold = QD_COMP_HOLD_NONE;
      comp->preload_applied = 1;
    }
    run->active = 0;

    /* start a preload that waited for this run */
    if (comp->waiting) {
      comp->waiting = 0;
      start_run(comp, clock + 1, 0, 1, 1, comp->waiting_duty, comp->waiting_error);
    }
  }
}

void qd_comp_clock(qd_comp_t *comp, const qd_comp_in_t *in) {
  long long clock = comp->clock;
  int64_t vref;
  int follow;
  int accept;

  comp->out.valid = 0;
  comp->out.preload = 0;
  comp->out.scaled_valid = 0;

  /* the reference of the clock before; the caller does not step the model in reset, so the
     first clock after reset stands in for the last clock of reset */
  vref = comp->have_vref ? comp->vref_previous : in->vref;
  follow = comp->have_vref ? comp->follow_previous : 0;
  comp->vref_previous = in->vref;
  comp->follow_previous = in->follow;
  comp->have_vref = 1;

  /* accept a sample */
  accept = in->sample_valid &&
           (!comp->have_accept || clock - comp->last_accept >= QD_COMP_SPACING);
  if (in->sample_valid && !accept) comp->count_dropped++;
  if (accept) {
    int64_t b0 = comp->banks[comp->core.bank].b[0];

    comp->have_accept = 1;
    comp->last_accept = clock;
    comp->count_accepted++;

    /* abandon a preload run and apply it at this commit */
    if (comp->run.active && !comp->run.from_commit) {
      set_pending(comp, comp->run.duty, comp->run.error);
      comp->run.active = 0;
    }
    if (comp->waiting) {
      set_pending(comp, comp->waiting_duty, comp->waiting_error);
      comp->waiting = 0;
    }

    comp->in_flight = 1;
    comp->flight_clock = clock;
    comp->flight_error = qd_comp_error(vref, qd_comp_window_sum(&comp->window, in->code));
    qd_comp_window_push(&comp->window, in->code);
    comp->flight_acc = qd_comp_hold_acc(
        &comp->core, qd_comp_accumulate(&comp->core, b0, comp->flight_error), comp->flight_error);
    comp->flight_y = floor_shift(comp->flight_acc + (1LL << (FRACTION - 1)), FRACTION);
    comp->flight_tag = in->tag;
    comp->flight_fed = qd_comp_follow_ref(vref);
    comp->flight_follow = follow;
    comp->flight_preload = comp->preload_applied;
    comp->preload_applied = 0;
  }

  /* clamp with the limits of u of clock c + 5 */
  if (comp->in_flight && clock == comp->flight_clock + 5) {
    int64_t u_min = comp->feed.u_min;
    int64_t u_max = comp->feed.u_max;

    comp->flight_u = qd_comp_clamp(comp->flight_y, u_min, u_max);
    comp->flight_history = qd_comp_history(comp->flight_acc, u_min, u_max);
    comp->flight_hold = qd_comp_hold_next(comp->flight_u, u_min, u_max);
    comp->flight_u_min = u_min;
    comp->flight_u_max = u_max;
  }

  /* load the output register in clock c + 6, and scale u or the pinned value by K */
  if (comp->in_flight && clock == comp->flight_clock + 6) {
    int64_t value = in->pin ? (in->pin_duty & 0xFFFF) : comp->flight_u;

    comp->out.valid = 1;
    comp->out.duty = (int)comp->flight_u;
    comp->out.tag = comp->flight_tag;
    comp->out.preload = comp->flight_preload;
    comp->out.input_limited = comp->flight_u == comp->flight_u_max;
    comp->scale_active = 1;
    comp->scale_clock = comp->flight_clock;
    comp->scale_word = qd_comp_scale(value, comp->feed.ratio);
    comp->scale_tag = comp->flight_tag;
  }

  /* clamp the duty word to the duty limits of clock c + 9 */
  if (comp->scale_active && clock == comp->scale_clock + 9) {
    comp->out.scaled_valid = 1;
    comp->out.scaled_duty = (int)qd_comp_clamp(comp->scale_word, in->duty_min, in->duty_max);
    comp->out.scaled_tag = comp->scale_tag;
    comp->scale_active = 0;
  }

  /* take a preload request */
  if (in->preload_valid) {
    int64_t duty = in->preload_duty & 0xFFFF;
    int64_t error = qd_comp_dead_band(qd_sign_extend(in->preload_error, ERROR_BITS));

    if (comp->in_flight) {
      set_pending(comp, duty, error);
    } else if (comp->run.active && !comp->run.from_commit && run_occupies(comp, clock)) {
      start_run(comp, clock + 1, 0, 1, 1, duty, error);
    } else if (comp->run.active && !comp->run.from_commit) {
      /* a preload run that has not started yet is replaced */
      start_run(comp, clock + 1, 0, 1, 1, duty, error);
    } else if (comp->run.active && comp->run.from_commit &&
               comp->run.start + comp->run.length - 1 >= clock + 1) {
      comp->waiting = 1;
      comp->waiting_duty = duty;
      comp->waiting_error = error;
    } else {
      comp->waiting = 0;
      start_run(comp, clock + 1, 0, 1, 1, duty, error);
    }
  }

  /* step a run that occupies this clock */
  step_run(comp, clock);

  /* commit in clock c + 7 */
  if (comp->in_flight && clock == comp->flight_clock + QD_COMP_LATENCY) {
    int swap = in->bank_sel != comp->core.bank && !in->hold_swap && !in->freeze;
    int64_t step = comp->flight_follow && comp->fed_valid ? comp->flight_fed - comp->fed : 0;

    if (swap) comp->core.bank = in->bank_sel & 1;

    /* the hold follows every commit that keeps the filter running */
    if (!comp->pending && !in->freeze) {
      comp->core.hold = comp->flight_hold;
      comp->core.hold_duty = comp->flight_u;
    }
    if (comp->pending) {
      start_run(comp, clock + 1, 1, 1, 1, comp->pending_duty, comp->pending_error);
      comp->pending = 0;
    } else if (swap) {
      start_run(comp, clock + 1, 1, 1, 0, comp->flight_u, comp->flight_error);
    } else if (!in->freeze) {
      start_run(comp, clock + 1, 1, 0, 0, 0, 0);
      comp->core.error[2] = comp->core.error[1];
      comp->core.error[1] = comp->core.error[0];
      comp->core.error[0] = comp->flight_error;
      /* move every history value by the reference step, then clamp it */
      comp->core.output[2] = qd_comp_history_clamp(comp->core.output[1] + step,
                                                   comp->flight_u_min, comp->flight_u_max);
      comp->core.output[1] = qd_comp_history_clamp(comp->core.output[0] + step,
                                                   comp->flight_u_min, comp->flight_u_max);
      comp->core.output[0] = qd_comp_history_clamp(comp->flight_history + step,
                                                   comp->flight_u_min, comp->flight_u_max);
    }

    /* every commit takes the reference of its sample */
    comp->fed = comp->flight_fed;
    comp->fed_valid = comp->flight_follow;
    comp->in_flight = 0;
  }

  feed_clock(&comp->feed, in);
  comp->out.vin_gain = (int)comp->feed.gain;
  comp->out.bank = comp->core.bank;
  comp->clock = clock + 1;
}

/* ------------------------------------------------------------------------ */
/* DPI-C                                                                     */
/* ------------------------------------------------------------------------ */

#define QD_COMP_INSTANCES 4

static qd_comp_t comp_state[QD_COMP_INSTANCES];
static qd_comp_in_t comp_feed_in[QD_COMP_INSTANCES];

static qd_comp_t *comp_instance(int instance) {
  return &comp_state[(instance >= 0 && instance < QD_COMP_INSTANCES) ? instance : 0];
}

void qd_dpi_comp_reset(int instance) {
  qd_comp_reset(comp_instance(instance));
}

void qd_dpi_comp_coef(int instance, int bank, int index, int value) {
  qd_comp_set_coef(comp_instance(instance), bank, index, value);
}

static int instance_index(int instance) {
  return (instance >= 0 && instance < QD_COMP_INSTANCES) ? instance : 0;
}

void qd_dpi_comp_vin(int instance, int aux_valid, int aux_chan, int aux_code, int aux_tainted,
                     int vin_hold, int vin_low, int vin_jump, int pin, int pin_duty) {
  qd_comp_in_t *in = &comp_feed_in[instance_index(instance)];

  in->aux_valid = aux_valid;
  in->aux_chan = aux_chan;
  in->aux_code = aux_code & 0xFFF;
  in->aux_tainted = aux_tainted;
  in->vin_hold = vin_hold;
  in->vin_low = vin_low & 0xFFF;
  in->vin_jump = vin_jump & 0xFFF;
  in->pin = pin;
  in->pin_duty = pin_duty & 0xFFFF;
}

int qd_dpi_comp_out(int instance, int field) {
  const qd_comp_t *comp = comp_instance(instance);

  switch (field) {
    case 0: return comp->out.scaled_valid;
    case 1: return comp->out.scaled_duty;
    case 2: return comp->out.scaled_tag;
    case 3: return comp->out.input_limited;
    case 4: return comp->out.vin_gain;
    case 5: return (int)comp->feed.vin_used;
    case 6: return (int)comp->feed.ratio;
    case 7: return (int)comp->feed.u_max;
    case 8: return (int)comp->feed.u_min;
    default: return -1;
  }
}

long long qd_dpi_comp_feed_math(int function, long long a, long long b) {
  switch (function) {
    case 0: return qd_comp_vin_entry((int)a);
    case 1: return qd_comp_vin_ratio(a);
    case 2: return qd_comp_vin_gain(a);
    case 3: return qd_comp_vin_used(a, b);
    case 4: return qd_comp_u_limit(a, b);
    case 5: return qd_comp_scale(a, b);
    case 6: return qd_comp_vin_trend(a, b);
    case 7: return qd_comp_u_limit_max(a, b);
    default: return -1;
  }
}

void qd_dpi_comp_follow(int instance, int follow) {
  comp_feed_in[instance_index(instance)].follow = follow;
}

long long qd_dpi_comp_clock(int instance, int sample_valid, int code, int tag, int vref,
                            int preload_valid, int preload_duty, int preload_error,
                            int hold_swap, int freeze, int bank_sel, int duty_min,
                            int duty_max) {
  qd_comp_t *comp = comp_instance(instance);
  qd_comp_in_t in = comp_feed_in[instance_index(instance)];

  in.sample_valid = sample_valid;
  in.code = code & 0xFFF;
  in.tag = tag & 0xFF;
  in.vref = vref & 0xFFFFF;
  in.preload_valid = preload_valid;
  in.preload_duty = preload_duty;
  in.preload_error = preload_error;
  in.hold_swap = hold_swap;
  in.freeze = freeze;
  in.bank_sel = bank_sel & 1;
  in.duty_min = duty_min & 0xFFFF;
  in.duty_max = duty_max & 0xFFFF;
  qd_comp_clock(comp, &in);

  return (long long)comp->out.valid | ((long long)comp->out.preload << 1) |
         ((long long)comp->out.bank << 2) | ((long long)comp->out.tag << 8) |
         ((long long)comp->out.duty << 16);
}

long long qd_dpi_comp_rewrite_output(long long b0, long long b1, long long b2, long long b3,
                                     long long a1, long long a2, long long a3, int duty,
                                     int error) {
  qd_comp_core_t core;
  int64_t b[4];
  int64_t coef[6];

  memset(&core, 0, sizeof(core));
  b[0] = b0;
  b[1] = b1;
  b[2] = b2;
  b[3] = b3;
  coef[0] = b1;
  coef[1] = b2;
  coef[2] = b3;
  coef[3] = a1;
  coef[4] = a2;
  coef[5] = a3;
  qd_comp_rewrite(&core, b, coef, duty, error);
  return qd_comp_unclamped(&core, b0, error);
}
