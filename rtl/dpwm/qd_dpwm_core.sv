// DPWM timebase, planner and duty path

`include "qd_assert.svh"

module qd_dpwm_core
  import qd_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  period_t                                  period_i,
    input  logic                                     dither_en_i,
    input  logic        [          5:0]              dither_amp_i,
    input  logic        [          5:0]              dither_step_i,
    input  logic        [          7:0]              update_lead_i,
    input  duty_t                                    duty_min_i,
    input  duty_t                                    duty_max_i,
    input  logic        [    TrimW-2:0]              trim_limit_i,
    input  duty_word_t                               duty_i,
    input  trim_t       [NumPhases-1:0]              trim_i,
    input  offset_t     [NumPhases-1:0]              offset_i,
    input  phase_mask_t                              kill_i,
    output timebase_t                                timebase_o,
    output qd_time_t                                 now_next_o,
    output phase_mask_t                              update_o,
    output phase_mask_t                              period_start_o,
    output qd_time_t    [NumPhases-1:0]              boundary_o,
    output period_t     [NumPhases-1:0]              period_o,
    output logic        [NumPhases-1:0][PeriodW+1:0] length_o,
    output duty_t       [NumPhases-1:0]              next_duty_o,
    output tag_t        [NumPhases-1:0]              next_tag_o,
    output phase_mask_t                              next_write_o
);

  // Timebase and planner links
  logic     wrap;
  logic     plan;
  logic     plan_ready;
  period_t  plan_period;
  period_t  plan_period_cur;
  qd_time_t plan_master;
  logic     plan_setting_changed;

  qd_dpwm_timebase u_timebase (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .period_i              (period_i),
      .dither_en_i           (dither_en_i),
      .dither_amp_i          (dither_amp_i),
      .dither_step_i         (dither_step_i),
      .timebase_o            (timebase_o),
      .now_next_o            (now_next_o),
      .wrap_o                (wrap),
      .plan_o                (plan),
      .plan_ready_o          (plan_ready),
      .plan_period_o         (plan_period),
      .plan_period_cur_o     (plan_period_cur),
      .plan_setting_changed_o(plan_setting_changed),
      .plan_master_o         (plan_master)
  );

  qd_dpwm_planner u_planner (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .update_lead_i         (update_lead_i),
      .offset_i              (offset_i),
      .now_next_i            (now_next_o),
      .wrap_i                (wrap),
      .plan_i                (plan),
      .plan_ready_i          (plan_ready),
      .plan_period_i         (plan_period),
      .plan_period_cur_i     (plan_period_cur),
      .plan_setting_changed_i(plan_setting_changed),
      .plan_master_i         (plan_master),
      .update_o              (update_o),
      .period_start_o        (period_start_o),
      .boundary_o            (boundary_o),
      .period_o              (period_o),
      .length_o              (length_o)
  );

  qd_dpwm_duty u_duty (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .duty_min_i  (duty_min_i),
      .duty_max_i  (duty_max_i),
      .trim_limit_i(trim_limit_i),
      .duty_i      (duty_i),
      .trim_i      (trim_i),
      .kill_i      (kill_i),
      .next_duty_o (next_duty_o),
      .next_tag_o  (next_tag_o),
      .next_write_o(next_write_o)
  );

  // Core checks
  `QD_ASSERT_KNOWN(CoreEventsKnown_A, {update_o, period_start_o, next_write_o})

endmodule
