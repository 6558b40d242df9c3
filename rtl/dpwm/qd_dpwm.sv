// DPWM unit top

`include "qd_assert.svh"

module qd_dpwm
  import qd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfg_dpwm_t                     cfg_i,
    input  duty_word_t                    duty_i,
    input  trim_t         [NumPhases-1:0] trim_i,
    input  offset_t       [NumPhases-1:0] offset_i,
    input  phase_mask_t                   active_i,
    input  due_tag_t                      due_i,
    input  gate_ctrl_t                    gate_i,
    output timebase_t                     timebase_o,
    output phase_timing_t [NumPhases-1:0] timing_o,
    output phase_mask_t                   hs_o,
    output phase_mask_t                   ls_o,
    output fine_t         [NumPhases-1:0] hs_fine_o,
    output fine_t         [NumPhases-1:0] ls_fine_o,
    output phase_mask_t                   drv_en_o,
    output duty_t         [NumPhases-1:0] next_duty_o,
    output tag_t          [NumPhases-1:0] next_tag_o,
    output phase_mask_t                   next_write_o,
    output duty_t         [NumPhases-1:0] duty_o,
    output phase_mask_t                   missed_o,
    output phase_mask_t                   armed_o
);

  // Shared timebase, planner and duty path
  qd_time_t                                 now_next;
  phase_mask_t                              update;
  phase_mask_t                              period_start;
  qd_time_t    [NumPhases-1:0]              boundary;
  period_t     [NumPhases-1:0]              period;
  logic        [NumPhases-1:0][PeriodW+1:0] length;

  qd_dpwm_core u_core (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .period_i      (cfg_i.period),
      .dither_en_i   (cfg_i.dither_en),
      .dither_amp_i  (cfg_i.dither_amp),
      .dither_step_i (cfg_i.dither_step),
      .update_lead_i (cfg_i.update_lead),
      .duty_min_i    (cfg_i.duty_min),
      .duty_max_i    (cfg_i.duty_max),
      .trim_limit_i  (cfg_i.trim_limit),
      .duty_i        (duty_i),
      .trim_i        (trim_i),
      .offset_i      (offset_i),
      .kill_i        (gate_i.kill),
      .timebase_o    (timebase_o),
      .now_next_o    (now_next),
      .update_o      (update),
      .period_start_o(period_start),
      .boundary_o    (boundary),
      .period_o      (period),
      .length_o      (length),
      .next_duty_o   (next_duty_o),
      .next_tag_o    (next_tag_o),
      .next_write_o  (next_write_o)
  );

  for (genvar k = 0; k < NumPhases; k++) begin : gen_channel
    qd_dpwm_channel u_channel (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .now_i         (timebase_o.now),
        .now_next_i    (now_next),
        .mode_i        (cfg_i.mode),
        .dead_rise_i   (cfg_i.dead_rise),
        .dead_fall_i   (cfg_i.dead_fall),
        .min_on_i      (cfg_i.min_on),
        .min_off_i     (cfg_i.min_off),
        .leb_i         (cfg_i.leb),
        .phase_en_i    (cfg_i.phase_en[k]),
        .active_i      (active_i[k]),
        .due_i         (due_i),
        .kill_i        (gate_i.kill[k]),
        .cbc_i         (gate_i.cbc_limit[k]),
        .force_on_i    (gate_i.force_on[k]),
        .force_off_i   (gate_i.force_off[k]),
        .de_i          (gate_i.diode_emulation[k]),
        .zero_cross_i  (gate_i.zero_cross[k]),
        .rearm_i       (gate_i.rearm),
        .next_duty_i   (next_duty_o[k]),
        .next_tag_i    (next_tag_o[k]),
        .next_write_i  (next_write_o[k]),
        .update_i      (update[k]),
        .period_start_i(period_start[k]),
        .boundary_i    (boundary[k]),
        .period_i      (period[k]),
        .length_i      (length[k]),
        .hs_o          (hs_o[k]),
        .ls_o          (ls_o[k]),
        .hs_fine_o     (hs_fine_o[k]),
        .ls_fine_o     (ls_fine_o[k]),
        .drv_en_o      (drv_en_o[k]),
        .timing_o      (timing_o[k]),
        .duty_o        (duty_o[k]),
        .missed_o      (missed_o[k]),
        .armed_o       (armed_o[k])
    );
  end

  // Unit checks
  `QD_ASSERT(DpwmNoShootThrough_A, (hs_o & ls_o) == '0)
  `QD_ASSERT_NEXT(DpwmKillOneRegister_A, gate_i.kill != '0, ((hs_o | ls_o) & $past(gate_i.kill)
                  ) == '0)
  `QD_ASSERT_KNOWN(DpwmGatesKnown_A, {hs_o, ls_o, hs_fine_o, ls_fine_o, drv_en_o})

endmodule
