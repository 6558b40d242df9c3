// Conversion scheduling and sample filtering

`include "qd_assert.svh"

module qd_sample
  import qd_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  cfg_sample_t                    cfg_sample_i,
    input  cfg_dpwm_t                      cfg_dpwm_i,
    input  timebase_t                      timebase_i,
    input  phase_timing_t  [NumPhases-1:0] timing_i,
    input  phase_mask_t                    active_i,
    // Control value u of qd_comp, which stays put while the duty word follows Vin
    input  duty_word_t                     duty_i,
    input  logic                           duty_preload_i,
    input  ref_t                           vref_i,
    output logic                           vout_req_o,
    input  vout_code_t                     vout_data_i,
    input  logic                           vout_valid_i,
    output phase_mask_t                    iph_req_o,
    input  iph_code_t      [NumPhases-1:0] iph_data_i,
    input  phase_mask_t                    iph_valid_i,
    output logic                           aux_req_o,
    output aux_chan_e                      aux_chan_o,
    input  aux_code_t                      aux_data_i,
    input  logic                           aux_valid_i,
    input  logic                           inv_strobe_i,
    output vout_sample_t                   vout_sample_o,
    output vout_sample_t                   vout_raw_o,
    output phase_current_t [NumPhases-1:0] phase_current_o,
    output cluster_sum_t                   cluster_sum_o,
    output cluster_codes_t                 cluster_codes_o,
    output aux_sample_t                    aux_sample_o,
    output adc_fault_t                     adc_fault_o,
    output sample_event_t                  event_o,
    output due_tag_t                       due_tag_o
);

  logic                            own;
  logic          [2*NumPhases-1:0] edge_prev_valid;
  qd_fine_time_t [2*NumPhases-1:0] edge_prev_time;
  logic          [2*NumPhases-1:0] edge_recent_valid;
  qd_fine_time_t [2*NumPhases-1:0] edge_recent_time;
  logic                            inv_rise;
  logic                            inv_recent;

  phase_mask_t                     running;
  logic                            vout_req;
  tag_t                            vout_tag;
  logic                            vout_unaligned;
  logic                            point;
  logic                            point_drop;
  logic                            aux_req;
  aux_chan_e                       aux_chan;

  logic                            vout_reject;
  logic                            vout_taint;
  logic                            vout_missing;
  logic                            vout_stuck;
  logic                            taint_run;

  logic                            iph_req;
  phase_mask_t                     iph_mask;
  phase_mask_t                     iph_valley;
  phase_mask_t                     iph_peak;
  logic                            iph_after;
  qd_fine_time_t                   iph_at;
  qd_fine_time_t                   iph_edge;
  logic                            iph_reject;
  phase_mask_t                     iph_missing;
  phase_mask_t                     iph_stuck;

  logic                            aux_reject;
  logic                            aux_missing;
  logic                            aux_stuck;

  logic                            unused_inputs;

  // Blank own edges
  qd_sample_own u_own (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (timebase_i.now),
      .timing_i      (timing_i),
      .own_before_i  (cfg_sample_i.own_before),
      .own_after_i   (cfg_sample_i.own_after),
      .dead_rise_i   (cfg_dpwm_i.dead_rise),
      .dead_fall_i   (cfg_dpwm_i.dead_fall),
      .prev_valid_o  (edge_prev_valid),
      .prev_time_o   (edge_prev_time),
      .recent_valid_o(edge_recent_valid),
      .recent_time_o (edge_recent_time),
      .own_o         (own)
  );

  // Blank inverter edges
  qd_sample_strobe u_strobe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inv_strobe_i(inv_strobe_i),
      .inv_after_i (cfg_sample_i.inv_after),
      .rise_o      (inv_rise),
      .recent_o    (inv_recent)
  );

  // Collect the running channels
  always_comb begin
    for (int k = 0; k < NumPhases; k++) begin
      running[k] = timing_i[k].run;
    end
  end

  // Place the Vout grid and auxiliary requests
  qd_sample_grid u_grid (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .master_start_i(timebase_i.master_start),
      .period_i      (timebase_i.period),
      .grid_pos_i    (cfg_sample_i.grid_pos),
      .grid_min_i    (cfg_sample_i.grid_min),
      .grid_max_i    (cfg_sample_i.grid_max),
      .grid_auto_i   (cfg_sample_i.grid_auto),
      .temp_every_i  (cfg_sample_i.temp_every),
      .own_i         (own),
      .running_i     (running),
      .vout_req_o    (vout_req),
      .vout_tag_o    (vout_tag),
      .unaligned_o   (vout_unaligned),
      .point_o       (point),
      .point_drop_o  (point_drop),
      .aux_req_o     (aux_req),
      .aux_chan_o    (aux_chan),
      .due_tag_o     (due_tag_o)
  );

  // Filter the Vout stream
  qd_sample_vout u_vout (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .inv_late_i      (cfg_sample_i.inv_late),
      .slew_limit_i    (cfg_sample_i.slew_limit),
      .escape_run_i    (cfg_sample_i.escape_run),
      .rail_run_i      (cfg_sample_i.rail_run),
      .stuck_span_i    (cfg_sample_i.vout_stuck_span),
      .stuck_run_i     (cfg_sample_i.vout_stuck_run),
      .vref_i          (vref_i),
      .stuck_margin_i  (cfg_sample_i.vout_margin),
      .taint_warn_run_i(cfg_sample_i.taint_warn_run),
      .req_i           (vout_req),
      .tag_i           (vout_tag),
      .unaligned_i     (vout_unaligned),
      .point_drop_i    (point_drop),
      .own_i           (own),
      .inv_recent_i    (inv_recent),
      .inv_rise_i      (inv_rise),
      .active_i        (active_i),
      .duty_valid_i    (duty_i.valid),
      .duty_preload_i  (duty_preload_i),
      .duty_i          (duty_i.duty),
      .vout_data_i     (vout_data_i),
      .vout_valid_i    (vout_valid_i),
      .sample_o        (vout_sample_o),
      .raw_o           (vout_raw_o),
      .reject_o        (vout_reject),
      .taint_o         (vout_taint),
      .missing_o       (vout_missing),
      .stuck_o         (vout_stuck),
      .taint_run_o     (taint_run)
  );

  // Schedule current conversions
  qd_sample_sched u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .now_i         (timebase_i.now),
      .timing_i      (timing_i),
      .prev_valid_i  (edge_prev_valid),
      .prev_time_i   (edge_prev_time),
      .recent_valid_i(edge_recent_valid),
      .recent_time_i (edge_recent_time),
      .active_i      (active_i),
      .iph_lead_i    (cfg_sample_i.iph_lead),
      .own_after_i   (cfg_sample_i.own_after),
      .dead_fall_i   (cfg_dpwm_i.dead_fall),
      .req_o         (iph_req),
      .req_mask_o    (iph_mask),
      .valley_o      (iph_valley),
      .peak_o        (iph_peak),
      .after_o       (iph_after),
      .at_o          (iph_at),
      .edge_o        (iph_edge)
  );

  // Collect current conversions
  qd_sample_iph u_iph (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inv_late_i  (cfg_sample_i.inv_late),
      .rail_run_i  (cfg_sample_i.rail_run),
      .stuck_run_i (cfg_sample_i.iph_stuck_run),
      .stuck_on_i  (cfg_sample_i.iph_stuck_on),
      .timing_i    (timing_i),
      .req_i       (iph_req),
      .req_mask_i  (iph_mask),
      .valley_i    (iph_valley),
      .peak_i      (iph_peak),
      .after_i     (iph_after),
      .at_i        (iph_at),
      .edge_i      (iph_edge),
      .own_i       (own),
      .inv_recent_i(inv_recent),
      .inv_rise_i  (inv_rise),
      .iph_data_i  (iph_data_i),
      .iph_valid_i (iph_valid_i),
      .current_o   (phase_current_o),
      .sum_o       (cluster_sum_o),
      .codes_o     (cluster_codes_o),
      .reject_o    (iph_reject),
      .missing_o   (iph_missing),
      .stuck_o     (iph_stuck)
  );

  // Collect auxiliary conversions
  qd_sample_aux u_aux (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .inv_late_i  (cfg_sample_i.inv_late),
      .rail_run_i  (cfg_sample_i.rail_run),
      .req_i       (aux_req),
      .chan_i      (aux_chan),
      .own_i       (own),
      .inv_recent_i(inv_recent),
      .inv_rise_i  (inv_rise),
      .aux_data_i  (aux_data_i),
      .aux_valid_i (aux_valid_i),
      .sample_o    (aux_sample_o),
      .reject_o    (aux_reject),
      .missing_o   (aux_missing),
      .stuck_o     (aux_stuck)
  );

  // Drive the request ports
  assign vout_req_o = vout_req;
  assign iph_req_o = iph_mask;
  assign aux_req_o = aux_req;
  assign aux_chan_o = aux_chan;

  // Gather faults and events
  assign adc_fault_o = '{
          vout_stuck: vout_stuck,
          vout_missing: vout_missing,
          iph_stuck: iph_stuck,
          iph_missing: iph_missing,
          aux_stuck: aux_stuck,
          aux_missing: aux_missing,
          taint_run: taint_run
      };

  assign event_o = '{
          vout_reject: vout_reject,
          vout_taint: vout_taint,
          vout_missing: vout_missing,
          iph_reject: iph_reject,
          aux_reject: aux_reject
      };

  // Mark the fields this unit does not read
  assign unused_inputs = ^{cfg_dpwm_i, timebase_i.master_index, duty_i.tag, point};

  `QD_ASSERT(IphActiveOnly_A, (iph_req_o & ~$past(active_i)) == '0)
  `QD_ASSERT_KNOWN(VoutReqKnown_A, vout_req_o)
  `QD_ASSERT_KNOWN(IphReqKnown_A, iph_req_o)
  `QD_ASSERT_KNOWN(AuxReqKnown_A, aux_req_o)
  `QD_ASSERT_KNOWN(VoutSampleKnown_A, vout_sample_o)
  `QD_ASSERT_KNOWN(VoutRawKnown_A, vout_raw_o)
  `QD_ASSERT_KNOWN(CurrentKnown_A, phase_current_o)
  `QD_ASSERT_KNOWN(ClusterKnown_A, cluster_sum_o)
  `QD_ASSERT_KNOWN(CodesKnown_A, cluster_codes_o)
  `QD_ASSERT_KNOWN(AuxSampleKnown_A, aux_sample_o)
  `QD_ASSERT_KNOWN(FaultKnown_A, adc_fault_o)
  `QD_ASSERT_KNOWN(EventKnown_A, event_o)
  `QD_ASSERT_KNOWN(DueKnown_A, due_tag_o)

endmodule
