/* DPWM reference model */

#ifndef MODEL_DPWM_H
#define MODEL_DPWM_H

#ifdef __cplusplus
extern "C" {
#endif

#define MODEL_DPWM_PHASES 6

/* Put every register in its reset value; the model then stands in clock 0 */
void model_dpwm_reset(void);

/* Inputs seen in the current clock */
void model_dpwm_cfg(int period, int dither_amp, int dither_step, int dither_en, int mode,
                    int phase_en, int dead_rise, int dead_fall, int min_on, int min_off,
                    int duty_min, int duty_max, int update_lead, int leb, int trim_limit);
void model_dpwm_duty(int valid, int duty, int tag, int due_valid, int due_tag);
void model_dpwm_phase(int phase, int trim, int offset);
void model_dpwm_gate(int kill, int cbc_limit, int force_on, int force_off,
                     int diode_emulation, int zero_cross, int rearm, int active);

/* Advance to the next clock */
void model_dpwm_step(void);

/* Clock number since reset */
long long model_dpwm_clock(void);

/* Timebase of the current clock */
int model_dpwm_now(void);
int model_dpwm_master_start(void);
int model_dpwm_period(void);
int model_dpwm_master_index(void);
int model_dpwm_master_count(void);

/* Gate registers of the current clock, masks over the phases */
int model_dpwm_hs(void);
int model_dpwm_ls(void);
int model_dpwm_hs_fine(int phase);
int model_dpwm_ls_fine(int phase);
int model_dpwm_drv_en(void);

/* Duty registers of the current clock */
int model_dpwm_next_duty(int phase);
int model_dpwm_next_tag(int phase);
int model_dpwm_next_write(void);
int model_dpwm_duty_in_use(int phase);
int model_dpwm_missed(void);
int model_dpwm_armed(void);

/* Timing bus of the current clock */
int model_dpwm_run(void);
int model_dpwm_period_start(void);
int model_dpwm_update(void);
int model_dpwm_rise_valid(int phase);
int model_dpwm_next_rise(int phase);
int model_dpwm_next_fall(int phase);
int model_dpwm_on_time(int phase);

/* Effective parameters of the current clock: 0 dr, 1 df, 2 on_min, 3 off_min, 4 blank */
int model_dpwm_effective(int phase, int which);

/* Cause of an HS turn-on in the current clock: 0 none, 1 scheduled, 2 force-on */
int model_dpwm_rise_cause(int phase);

/* Running totals since reset */
long long model_dpwm_missed_count(int phase);
long long model_dpwm_pulse_count(int phase);
long long model_dpwm_delayed_count(int phase);
long long model_dpwm_left_out_count(int phase);
long long model_dpwm_crowded_count(int phase);
long long model_dpwm_changed_count(int phase);

#ifdef __cplusplus
}
#endif

#endif
