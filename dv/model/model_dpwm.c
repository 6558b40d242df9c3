/* DPWM reference model */

#include "model_dpwm.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define NP MODEL_DPWM_PHASES
#define QUEUE_MAX 8
#define PLAN_MAX 4

#define PERIOD_AFTER_RESET 1200
#define PERIOD_MIN 512
#define PERIOD_MAX 2047
#define DITHER_MAX 48
#define PLAN_COUNT 2
#define UPDATE_LEAD_MIN 32
#define DEAD_MIN 16
#define PULSE_MIN 32
#define SCHEDULE_LATENCY 6
#define FINE_MASK 0xFFFFF
#define QUEUE_DEPTH 6
#define QUEUE_SCHEDULE_LIMIT 4

enum { STATE_ARMED, STATE_KILLED, STATE_REARMED };

typedef struct {
  long long update;
  long long boundary;
  int period;
  int length;
} plan_t;

typedef struct {
  long long time[QUEUE_MAX];
  int level[QUEUE_MAX];
  int count;
} queue_t;

typedef struct {
  int dr;
  int df;
  int on_min;
  int off_min;
  int blank;
} effective_t;

typedef struct {
  /* inputs of the previous clock */
  int trim_prev;

  /* planned boundaries */
  plan_t plan[PLAN_MAX];
  int plan_count;
  long long last_start;
  int last_had;
  int offset_prev;
  int prior_valid;
  long long prior_boundary;
  int prior_period;

  /* next-duty register and its write stage */
  int stage_valid;
  int stage_duty;
  int stage_tag;
  int next_duty;
  int next_tag;
  int next_write;
  int duty_use;
  int missed;

  /* channel state */
  int state;
  int running;

  /* commit waiting for its schedule clock */
  int pending;
  int pending_run;
  int pending_pulse;
  int pending_discard;
  long long pending_update;
  long long pending_rise;
  long long pending_fall;
  effective_t pending_params;

  /* effective parameters */
  effective_t eff;
  effective_t eff_new;
  int eff_waiting;
  long long eff_at;

  int flast_valid;
  long long flast;
  long long llast;

  /* queues and scheduled levels */
  queue_t hs_queue;
  queue_t ls_queue;
  int sh;
  int sl;

  /* gate registers */
  int hs;
  int ls;
  int hs_fine;
  int ls_fine;
  int hr_valid;
  int hf_valid;
  int lf_valid;
  long long hr;
  long long hf;
  long long lf;
  int trunc_hold;
  int force_cut;
  int de_hold;
  int drv_en;
  int rise_cause;

  /* timing bus */
  int bus_update;
  int bus_start;
  int bus_valid;
  long long bus_rise;
  long long bus_fall;
  int bus_on_time;

  /* totals */
  long long missed_count;
  long long pulse_count;
  long long delayed_count;
  long long left_out_count;
  long long crowded_count;
  long long changed_count;
} phase_t;

typedef struct {
  int period;
  int dither_amp;
  int dither_step;
  int dither_en;
  int mode;
  int phase_en;
  int dead_rise;
  int dead_fall;
  int min_on;
  int min_off;
  int duty_min;
  int duty_max;
  int update_lead;
  int leb;
  int trim_limit;
} config_t;

typedef struct {
  config_t cfg;
  int duty_valid;
  int duty;
  int tag;
  int due_valid;
  int due_tag;
  int trim[NP];
  int offset[NP];
  int kill;
  int cbc_limit;
  int force_on;
  int force_off;
  int diode_emulation;
  int zero_cross;
  int rearm;
  int active;
} inputs_t;

typedef struct {
  long long clock;
  int master_count;
  int period;
  int master_index;
  int master_start;
  int planned_period;
  int dither;
  int dither_down;
  int period_setting_prev;
  int trim_limit_prev;
  phase_t phase[NP];
} model_t;

static model_t model;
static inputs_t in;

/* Take the smaller or larger of two numbers */
static long long min_ll(long long a, long long b) { return a < b ? a : b; }
static long long max_ll(long long a, long long b) { return a > b ? a : b; }

/* Stop on a broken model invariant */
static void model_fail(const char *text) {
  fprintf(stderr, "model_dpwm: %s at clock %lld\n", text, model.clock);
  abort();
}

/* Append an edge to a queue */
static void queue_push(queue_t *queue, long long time, int level) {
  if (queue->count >= QUEUE_DEPTH) model_fail("edge queue overflow");
  queue->time[queue->count] = time;
  queue->level[queue->count] = level;
  queue->count++;
}

/* Drop the head of a queue */
static void queue_pop(queue_t *queue) {
  memmove(&queue->time[0], &queue->time[1], sizeof(long long) * (QUEUE_MAX - 1));
  memmove(&queue->level[0], &queue->level[1], sizeof(int) * (QUEUE_MAX - 1));
  queue->count--;
}

/* Widen sampled parameters to placeable values */
static effective_t widen(const config_t *cfg) {
  effective_t e;
  e.dr = (int)max_ll(cfg->dead_rise, DEAD_MIN);
  e.df = (int)max_ll(cfg->dead_fall, DEAD_MIN);
  e.on_min = (int)max_ll(cfg->min_on, PULSE_MIN);
  e.off_min = (int)max_ll(cfg->min_off, e.dr + e.df + PULSE_MIN);
  e.blank = (int)max_ll(cfg->leb, e.on_min);
  return e;
}

void model_dpwm_reset(void) {
  int k;
  config_t zero;
  memset(&model, 0, sizeof(model));
  memset(&zero, 0, sizeof(zero));
  model.master_count = PERIOD_AFTER_RESET - 1;
  model.period = PERIOD_AFTER_RESET;
  model.planned_period = PERIOD_AFTER_RESET;
  model.master_index = 15;
  for (k = 0; k < NP; k++) {
    model.phase[k].state = STATE_ARMED;
    model.phase[k].eff = widen(&zero);
  }
}

void model_dpwm_cfg(int period, int dither_amp, int dither_step, int dither_en, int mode,
                    int phase_en, int dead_rise, int dead_fall, int min_on, int min_off,
                    int duty_min, int duty_max, int update_lead, int leb, int trim_limit) {
  in.cfg.period = period;
  in.cfg.dither_amp = dither_amp;
  in.cfg.dither_step = dither_step;
  in.cfg.dither_en = dither_en;
  in.cfg.mode = mode;
  in.cfg.phase_en = phase_en;
  in.cfg.dead_rise = dead_rise;
  in.cfg.dead_fall = dead_fall;
  in.cfg.min_on = min_on;
  in.cfg.min_off = min_off;
  in.cfg.duty_min = duty_min;
  in.cfg.duty_max = duty_max;
  in.cfg.update_lead = update_lead;
  in.cfg.leb = leb;
  in.cfg.trim_limit = trim_limit;
}

void model_dpwm_duty(int valid, int duty, int tag, int due_valid, int due_tag) {
  in.duty_valid = valid;
  in.duty = duty & 0xFFFF;
  in.tag = tag & 0xFF;
  in.due_valid = due_valid;
  in.due_tag = due_tag & 0xFF;
}

void model_dpwm_phase(int phase, int trim, int offset) {
  if (phase < 0 || phase >= NP) return;
  in.trim[phase] = (short)trim;
  in.offset[phase] = offset & 0xFFFF;
}

void model_dpwm_gate(int kill, int cbc_limit, int force_on, int force_off,
                     int diode_emulation, int zero_cross, int rearm, int active) {
  in.kill = kill;
  in.cbc_limit = cbc_limit;
  in.force_on = force_on;
  in.force_off = force_off;
  in.diode_emulation = diode_emulation;
  in.zero_cross = zero_cross;
  in.rearm = rearm;
  in.active = active;
}

/* Plan the next master period */
static void plan_next(void) {
  int amp = (int)min_ll(in.cfg.dither_amp, DITHER_MAX);
  int step = in.cfg.dither_step;
  int lead = (int)max_ll(in.cfg.update_lead, UPDATE_LEAD_MIN);
  long long next_start = model.clock - PLAN_COUNT + model.period;
  int next_period;
  int k;

  /* Move the dither one step */
  if (!in.cfg.dither_en) {
    model.dither = 0;
    model.dither_down = 0;
  } else if (!model.dither_down) {
    if (model.dither + step >= amp) {
      model.dither = amp;
      model.dither_down = 1;
    } else {
      model.dither += step;
    }
  } else {
    if (model.dither - step <= -amp) {
      model.dither = -amp;
      model.dither_down = 0;
    } else {
      model.dither -= step;
    }
  }
  model.dither = (int)max_ll(min_ll(model.dither, amp), -amp);
  next_period = (int)max_ll(min_ll(in.cfg.period + model.dither, PERIOD_MAX), PERIOD_MIN);
  model.planned_period = next_period;

  /* Place each phase boundary, leaving out one that would give a short period */
  for (k = 0; k < NP; k++) {
    phase_t *p = &model.phase[k];
    long long start = ((long long)in.offset[k] * next_period) >> 16;
    int left_out = p->last_had && (model.period + start - p->last_start < model.period / 2);
    if (left_out) {
      p->left_out_count++;
    } else {
      long long boundary = next_start + start;
      int length = next_period;

      /* Give a changed boundary the excess of the interval that ends at it */
      if (p->prior_valid && (in.offset[k] != p->offset_prev ||
                             in.cfg.period != model.period_setting_prev || !p->last_had)) {
        length = (int)(next_period + (boundary - p->prior_boundary) - p->prior_period);
        p->changed_count++;
      }
      if (p->plan_count >= PLAN_MAX) model_fail("plan list overflow");
      p->plan[p->plan_count].update = boundary - lead;
      p->plan[p->plan_count].boundary = boundary;
      p->plan[p->plan_count].period = next_period;
      p->plan[p->plan_count].length = length;
      p->plan_count++;
      p->prior_valid = 1;
      p->prior_boundary = boundary;
      p->prior_period = next_period;
    }
    p->last_start = start;
    p->last_had = !left_out;
    p->offset_prev = in.offset[k];
  }
  model.period_setting_prev = in.cfg.period;
}

/* Schedule the pulse of a committed run period */
static void schedule_pulse(phase_t *p, const plan_t *plan, const effective_t *e, int duty) {
  long long period = plan->period;
  long long boundary = plan->boundary;
  long long on, rise, fall;
  int mode = in.cfg.mode;

  if (duty == 0) {
    p->pending_pulse = 0;
    return;
  }
  on = max_ll(min_ll(((long long)duty * max_ll(plan->length, 0)) >> 12, 16 * period - e->off_min),
              e->on_min);
  if (mode == 1) {
    rise = 16 * (boundary + period) - on;
    fall = 16 * (boundary + period);
  } else if (mode == 2) {
    rise = 16 * boundary + 8 * period - on / 2;
    fall = rise + on;
  } else {
    rise = 16 * boundary;
    fall = rise + on;
  }

  /* Delay the turn-on to keep the off-time minimum and the LS order */
  if (p->flast_valid) {
    long long earliest = max_ll(p->flast + e->off_min, p->llast + e->dr + PULSE_MIN);
    if (rise < earliest) {
      rise = earliest;
      fall = max_ll(fall, rise + e->on_min);
      p->delayed_count++;
    }
  }
  p->pending_pulse = 1;
  p->pending_rise = rise;
  p->pending_fall = fall;
}

/* Advance one channel by one clock; p is the clock t state, n becomes clock t + 1 */
static void phase_step(int k, const phase_t *p, phase_t *n) {
  long long t = model.clock;
  int kill = (in.kill >> k) & 1;
  int act = ((in.active >> k) & 1) && ((in.cfg.phase_en >> k) & 1);
  int cbc = (in.cbc_limit >> k) & 1;
  int force_on = (in.force_on >> k) & 1;
  int force_off = (in.force_off >> k) & 1;
  int de_in = (in.diode_emulation >> k) & 1;
  int zero_cross = (in.zero_cross >> k) & 1;
  int rearm = in.rearm;
  int armed = p->state == STATE_ARMED;
  int running = p->running && act;
  int hs_head_valid = p->hs_queue.count > 0;
  int ls_head_valid = p->ls_queue.count > 0;
  int hs_head_fine = hs_head_valid ? (int)(p->hs_queue.time[0] & 15) : 0;
  int ls_head_fine = ls_head_valid ? (int)(p->ls_queue.time[0] & 15) : 0;
  int turn_on_left = 0;
  int shed = 0;
  int hs_req, hs_off_ok, ls_req, hs_next, ls_next, de_on, row2, force_row;
  long long x, y;
  effective_t e;
  int i;

  n->rise_cause = 0;
  n->missed = 0;

  e = p->eff;

  /* Commit at the update point */
  for (i = 0; i < p->plan_count; i++) {
    if (p->plan[i].update == t) break;
  }
  if (i < p->plan_count) {
    int run = armed && act && !kill;
    n->eff_new = widen(&in.cfg);
    n->eff_waiting = 1;
    n->eff_at = t + 1;
    n->pending = 1;
    n->pending_run = run;
    n->pending_pulse = 0;
    n->pending_discard = 0;
    n->pending_update = t;
    n->pending_params = n->eff_new;
    if (run) {
      if (in.due_valid && (signed char)(p->next_tag - in.due_tag) < 0) {
        n->missed = 1;
        n->missed_count++;
      } else {
        n->duty_use = p->next_duty;
      }
      schedule_pulse(n, &p->plan[i], &n->eff_new, n->duty_use);
      n->running = 1;
    }
  }

  /* Drop a commit that meets kill or an inactive clock */
  if (n->pending && t >= n->pending_update && t <= n->pending_update + SCHEDULE_LATENCY - 1) {
    if (kill || !act) n->pending_discard = 1;
  }

  /* Release every edge due by the next clock */
  while (n->hs_queue.count > 0 && (n->hs_queue.time[0] >> 4) <= t + 1) {
    n->sh = n->hs_queue.level[0];
    if (n->hs_queue.level[0]) turn_on_left = 1;
    queue_pop(&n->hs_queue);
  }
  while (n->ls_queue.count > 0 && (n->ls_queue.time[0] >> 4) <= t + 1) {
    n->sl = n->ls_queue.level[0];
    queue_pop(&n->ls_queue);
  }

  x = 16 * (t + 1) + p->hs_fine;
  y = 16 * (t + 1) + p->ls_fine;

  /* Choose the HS request */
  hs_off_ok = 1;
  row2 = 0;
  force_row = 0;
  if (kill) {
    hs_req = 0;
  } else if (p->hs && cbc && (!p->hr_valid || x >= p->hr + e.blank)) {
    hs_req = 0;
    row2 = 1;
  } else if (force_off) {
    hs_req = 0;
    hs_off_ok = !p->hr_valid || x >= p->hr + e.on_min;
  } else if (force_on && armed && act && !p->force_cut) {
    hs_req = 1;
    force_row = 1;
  } else if (p->trunc_hold && !turn_on_left) {
    hs_req = 0;
    hs_off_ok = !p->hr_valid || x >= p->hr + e.on_min;
  } else if (running) {
    hs_req = n->sh;
    hs_off_ok = !p->hr_valid || x >= p->hr + e.on_min;
  } else {
    hs_req = p->hs && n->sh;
    hs_off_ok = !p->hr_valid || x >= p->hr + e.on_min;
  }

  /* Grant the HS request */
  if (p->hs) {
    hs_next = (hs_req == 0 && hs_off_ok) ? 0 : 1;
  } else {
    hs_next = hs_req && !p->ls && (!p->lf_valid || x >= p->lf + e.dr) &&
              (!p->hf_valid || x >= p->hf + e.off_min) && !(force_row && cbc);
  }
  if (!p->hs && hs_next) n->rise_cause = force_row ? 2 : 1;

  /* Choose the LS request */
  de_on = de_in && (p->de_hold || (zero_cross && !p->hs));
  if (kill) {
    ls_req = 0;
  } else if (force_off && running) {
    ls_req = 1;
  } else if (force_on && armed && act) {
    ls_req = 0;
  } else if (de_on) {
    ls_req = 0;
  } else if (running) {
    ls_req = n->sl;
  } else {
    ls_req = 0;
  }

  /* Grant the LS request */
  if (p->ls) {
    ls_next = ls_req;
  } else {
    ls_next = ls_req && !p->hs && !hs_next && (!p->hf_valid || y >= p->hf + e.df);
  }

  /* Update the holds */
  n->de_hold = !kill && de_on && !(!p->hs && hs_next);
  n->force_cut = !kill && force_on && (row2 || p->force_cut);
  if (kill) {
    n->trunc_hold = 0;
  } else if (row2) {
    n->trunc_hold = 1;
  } else if (turn_on_left) {
    n->trunc_hold = 0;
  }

  /* Update the fine codes */
  if (!kill && hs_next == p->hs && hs_head_valid) n->hs_fine = hs_head_fine;
  if (!kill && ls_next == p->ls && ls_head_valid) n->ls_fine = ls_head_fine;

  /* Record the physical edge times */
  if (hs_next && !p->hs) {
    n->hr = x;
    n->hr_valid = 1;
  }
  if (!hs_next && p->hs) {
    n->hf = x;
    n->hf_valid = 1;
  }
  if (!ls_next && p->ls) {
    n->lf = y;
    n->lf_valid = 1;
  }
  n->hs = hs_next;
  n->ls = ls_next;

  /* Driver enable */
  n->drv_en = !kill && armed && (act || p->hs || p->ls);

  /* Shed or kill */
  shed = !kill && p->running && !act;
  if (kill) {
    n->state = STATE_KILLED;
    n->running = 0;
    n->hs_queue.count = 0;
    n->ls_queue.count = 0;
    n->sh = 0;
    n->sl = 0;
    n->trunc_hold = 0;
    n->force_cut = 0;
    n->de_hold = 0;
    n->flast_valid = 0;
    n->duty_use = 0;
    n->bus_valid = 0;
    n->bus_on_time = 0;
    n->pending_discard = 1;
  } else {
    if (shed) {
      queue_t keep;
      keep.count = 0;
      if (n->sh) {
        for (i = 0; i < n->hs_queue.count; i++) {
          if (!n->hs_queue.level[i]) {
            queue_push(&keep, n->hs_queue.time[i], 0);
            break;
          }
        }
      }
      n->hs_queue = keep;
      n->ls_queue.count = 0;
      n->sl = 0;
      n->running = 0;
      n->bus_valid = 0;
      n->bus_on_time = 0;
    }
    if (p->state == STATE_KILLED && rearm) n->state = STATE_REARMED;
    if (p->state == STATE_REARMED && p->next_write) n->state = STATE_ARMED;
  }

  /* Schedule the committed period */
  if (n->pending && t == n->pending_update + SCHEDULE_LATENCY - 1) {
    int crowded = n->hs_queue.count > QUEUE_SCHEDULE_LIMIT ||
                  n->ls_queue.count > QUEUE_SCHEDULE_LIMIT;
    if (!n->pending_discard && n->pending_run) {
      if (n->pending_pulse && !crowded) {
        const effective_t *pe = &n->pending_params;
        if ((n->pending_rise >> 4) <= t + 1 || (n->pending_rise - pe->dr) >> 4 <= t + 1)
          model_fail("scheduled edge already passed");
        queue_push(&n->hs_queue, n->pending_rise, 1);
        queue_push(&n->hs_queue, n->pending_fall, 0);
        queue_push(&n->ls_queue, n->pending_rise - pe->dr, 0);
        queue_push(&n->ls_queue, n->pending_fall + pe->df, 1);
        n->flast = n->pending_fall;
        n->llast = n->pending_fall + pe->df;
        n->flast_valid = 1;
        n->bus_valid = 1;
        n->bus_rise = n->pending_rise;
        n->bus_fall = n->pending_fall;
        n->bus_on_time = (int)(n->pending_fall - n->pending_rise);
        n->pulse_count++;
      } else {
        if (n->pending_pulse) n->crowded_count++;
        n->bus_valid = 0;
        n->bus_on_time = 0;
      }
    }
    n->pending = 0;
  }

  /* Apply the parameters of the latest update point */
  if (n->eff_waiting && n->eff_at == t + 1) {
    n->eff = n->eff_new;
    n->eff_waiting = 0;
  }

  /* Timing events of the next clock */
  while (n->plan_count > 0 && n->plan[0].boundary < t + 1) {
    memmove(&n->plan[0], &n->plan[1], sizeof(plan_t) * (PLAN_MAX - 1));
    n->plan_count--;
  }
  n->bus_update = 0;
  n->bus_start = 0;
  for (i = 0; i < n->plan_count; i++) {
    if (n->plan[i].update == t + 1) n->bus_update = 1;
    if (n->plan[i].boundary == t + 1) n->bus_start = 1;
  }
}

/* Advance the next-duty register of one phase; the clamp takes the limits of clock v + 1 */
static void duty_step(int k, const phase_t *p, phase_t *n) {
  int kill = (in.kill >> k) & 1;
  int limit = model.trim_limit_prev;
  int trim = p->trim_prev;
  long long sum;

  n->next_write = 0;
  if (p->stage_valid && !kill) {
    sum = min_ll(p->stage_duty, in.cfg.duty_max);
    sum = max_ll(sum, in.cfg.duty_min);
    n->next_duty = (int)sum;
    n->next_tag = p->stage_tag;
    n->next_write = 1;
  } else if (kill) {
    n->next_duty = 0;
    n->next_tag = 0;
  }

  n->stage_valid = in.duty_valid;
  if (in.duty_valid) {
    if (trim > limit) trim = limit;
    if (trim < -limit) trim = -limit;
    n->stage_duty = in.duty + trim;
    n->stage_tag = in.tag;
  }
  n->trim_prev = in.trim[k];
}

void model_dpwm_step(void) {
  phase_t next[NP];
  int k;

  /* Plan the next master period */
  if (model.master_count == PLAN_COUNT) plan_next();

  for (k = 0; k < NP; k++) {
    next[k] = model.phase[k];
    phase_step(k, &model.phase[k], &next[k]);
    duty_step(k, &model.phase[k], &next[k]);
  }
  memcpy(model.phase, next, sizeof(next));
  model.trim_limit_prev = in.cfg.trim_limit;

  /* Advance the master counter */
  if (model.master_count >= model.period - 1) {
    model.master_count = 0;
    model.period = model.planned_period;
    model.master_index = (model.master_index + 1) & 15;
    model.master_start = 1;
  } else {
    model.master_count++;
    model.master_start = 0;
  }
  model.clock++;
}

long long model_dpwm_clock(void) { return model.clock; }
int model_dpwm_now(void) { return (int)(model.clock & 0xFFFF); }
int model_dpwm_master_start(void) { return model.master_start; }
int model_dpwm_period(void) { return model.period; }
int model_dpwm_master_index(void) { return model.master_index; }
int model_dpwm_master_count(void) { return model.master_count; }

/* Gather one flag of every phase into a mask */
#define PHASE_MASK(field)                                   \
  int k, mask = 0;                                          \
  for (k = 0; k < NP; k++) mask |= (model.phase[k].field ? 1 : 0) << k; \
  return mask

/* Check a phase number */
static int phase_ok(int phase) { return phase >= 0 && phase < NP; }

int model_dpwm_hs(void) { PHASE_MASK(hs); }
int model_dpwm_ls(void) { PHASE_MASK(ls); }
int model_dpwm_drv_en(void) { PHASE_MASK(drv_en); }
int model_dpwm_next_write(void) { PHASE_MASK(next_write); }
int model_dpwm_missed(void) { PHASE_MASK(missed); }
int model_dpwm_run(void) { PHASE_MASK(running); }
int model_dpwm_period_start(void) { PHASE_MASK(bus_start); }
int model_dpwm_update(void) { PHASE_MASK(bus_update); }

int model_dpwm_armed(void) {
  int k, mask = 0;
  for (k = 0; k < NP; k++) mask |= (model.phase[k].state == STATE_ARMED) << k;
  return mask;
}

int model_dpwm_hs_fine(int phase) { return phase_ok(phase) ? model.phase[phase].hs_fine : 0; }
int model_dpwm_ls_fine(int phase) { return phase_ok(phase) ? model.phase[phase].ls_fine : 0; }
int model_dpwm_next_duty(int phase) { return phase_ok(phase) ? model.phase[phase].next_duty : 0; }
int model_dpwm_next_tag(int phase) { return phase_ok(phase) ? model.phase[phase].next_tag : 0; }
int model_dpwm_duty_in_use(int phase) { return phase_ok(phase) ? model.phase[phase].duty_use : 0; }
int model_dpwm_rise_valid(int phase) { return phase_ok(phase) ? model.phase[phase].bus_valid : 0; }
int model_dpwm_on_time(int phase) { return phase_ok(phase) ? model.phase[phase].bus_on_time : 0; }
int model_dpwm_rise_cause(int phase) { return phase_ok(phase) ? model.phase[phase].rise_cause : 0; }

int model_dpwm_next_rise(int phase) {
  return phase_ok(phase) ? (int)(model.phase[phase].bus_rise & FINE_MASK) : 0;
}

int model_dpwm_next_fall(int phase) {
  return phase_ok(phase) ? (int)(model.phase[phase].bus_fall & FINE_MASK) : 0;
}

int model_dpwm_effective(int phase, int which) {
  const effective_t *e;
  if (!phase_ok(phase)) return 0;
  e = &model.phase[phase].eff;
  switch (which) {
    case 0: return e->dr;
    case 1: return e->df;
    case 2: return e->on_min;
    case 3: return e->off_min;
    default: return e->blank;
  }
}

long long model_dpwm_missed_count(int phase) {
  return phase_ok(phase) ? model.phase[phase].missed_count : 0;
}

long long model_dpwm_pulse_count(int phase) {
  return phase_ok(phase) ? model.phase[phase].pulse_count : 0;
}

long long model_dpwm_delayed_count(int phase) {
  return phase_ok(phase) ? model.phase[phase].delayed_count : 0;
}

long long model_dpwm_left_out_count(int phase) {
  return phase_ok(phase) ? model.phase[phase].left_out_count : 0;
}

long long model_dpwm_crowded_count(int phase) {
  return phase_ok(phase) ? model.phase[phase].crowded_count : 0;
}

long long model_dpwm_changed_count(int phase) {
  return phase_ok(phase) ? model.phase[phase].changed_count : 0;
}
