// Offset optimizer observer

package tb_top_phase_pkg;
  import qd_pkg::*;

  int          offset_observers = 0;
  offset_t     offset_seen     [NumPhases];
  phase_mask_t offset_active = '0;
  logic        offset_ready = 1'b0;
  int          offset_accepted[NumPhases];
  bit          offset_trial = 1'b0;
  longint      offset_changes = 0;
  longint      offset_compared = 0;
  longint      offset_errors = 0;
  bit          offset_trace = 1'b0;

  int          matrix_observers = 0;
  trim_t       matrix_trim     [NumPhases];
  int          matrix_limit = 2048;
  longint      matrix_steps = 0;
  longint      matrix_late = 0;
  real         matrix_step_worst = 0.0;
  real         matrix_drift    [NumPhases];
  longint      matrix_outside = 0;
  real         matrix_excess = 0.0;
  longint      matrix_sum_outside = 0;
  int          matrix_sum_worst = 0;
  phase_mask_t matrix_bank_requested = '0;
  logic        matrix_ready_now = 1'b0;
  longint      matrix_loads = 0;
  longint      matrix_reloads = 0;
  longint      matrix_reads = 0;
  longint      matrix_answers = 0;
  longint      matrix_nonzero = 0;
  longint      matrix_ready_clocks = 0;
  longint      matrix_pause_clocks = 0;
  longint      matrix_enable_clocks = 0;
  longint      matrix_clean = 0;
  longint      matrix_windows = 0;
  // Sampled currents in codes over a window: the window means and the midpoints of valley and peak
  bit          matrix_mean_watch = 1'b0;
  real         matrix_window_mean_sum[NumPhases];
  real         matrix_midpoint_sum[NumPhases];
  longint      matrix_mean_count[NumPhases];
  // Floating-point integration of the matrix rows, fed with the snapshots of the written rows
  bit          matrix_float_watch = 1'b0;
  real         matrix_float_trim[NumPhases];
  longint      matrix_float_rows = 0;
  longint      matrix_float_skipped = 0;
  real         matrix_float_worst = 0.0;
endpackage

module tb_top_obs_offset
  import qd_pkg::*;
  import tb_top_phase_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input cfg_offset_t                     cfg_i,
    input cfg_sample_t                     cfg_sample_i,
    input cfg_dpwm_t                       cfg_dpwm_i,
    input timebase_t                       timebase_i,
    input phase_timing_t [NumPhases-1:0]   timing_i,
    input phase_mask_t                     active_i,
    input cluster_sum_t                    cluster_i,
    input bank_load_t                      load_i,
    input logic                            pause_i,
    input logic                            slope_load_i,
    input store_rsp_t                      store_i,
    input store_req_t                      store_o,
    input offset_t       [NumPhases-1:0]   offset_o,
    input slope_t        [NumPhases-1:0]   slope_o,
    input logic                            ready_o
);
  `include "qd_model_dpi.svh"

  // Publish the offsets in use, and compare every output with the model in every clock
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      qd_dpi_ofs_reset(0);
      qd_dpi_ofs_trace(0, int'(offset_trace));
    end else begin
      longint flags;
      bit     differ;
      for (int k = 0; k < NumPhases; k++) begin
        if (offset_seen[k] != offset_o[k]) offset_changes++;
        offset_seen[k] = offset_o[k];
      end
      offset_active = active_i;
      offset_ready  = ready_o;

      qd_dpi_ofs_margin(0, int'(cfg_i.repeat_margin));
      qd_dpi_ofs_config(0, int'(cfg_i.enable), int'(cfg_i.writeback), int'(cfg_i.settle_periods),
                        int'(cfg_i.measure_periods), int'(cfg_i.delta_init),
                        int'(cfg_i.delta_floor), int'(cfg_i.bound), int'(cfg_i.window_guard),
                        int'(cfg_sample_i.iph_lead), int'(cfg_dpwm_i.mode),
                        int'(cfg_sample_i.own_before), int'(cfg_sample_i.own_after),
                        int'(cfg_dpwm_i.dead_rise), int'(cfg_dpwm_i.dead_fall));
      qd_dpi_ofs_slope_load(0, int'(slope_load_i));
      for (int k = 0; k < NumPhases; k++) qd_dpi_ofs_on_time(0, k, int'(timing_i[k].on_time));
      differ = 1'b0;
      for (int k = 0; k < NumPhases; k++) begin
        if (longint'(offset_o[k]) != qd_dpi_ofs_out(0, k)) differ = 1'b1;
        if (longint'(slope_o[k]) != qd_dpi_ofs_out(0, 6 + k)) differ = 1'b1;
      end
      flags = qd_dpi_ofs_out(0, 12);
      if (store_o.valid != flags[0] || ready_o != flags[15]) differ = 1'b1;
      if (flags[0] && (store_o.write != flags[1] || longint'(store_o.addr) != ((flags >> 2) & 2047)))
        differ = 1'b1;
      offset_compared++;
      if (differ) begin
        offset_errors++;
        if (offset_errors <= 5)
          $display("  offset model mismatch at %0t: offsets %0d %0d %0d %0d %0d %0d, model %0d %0d %0d %0d %0d %0d, store %0b/%0b ready %0b/%0b",
                   $time, offset_o[0], offset_o[1], offset_o[2], offset_o[3], offset_o[4],
                   offset_o[5], qd_dpi_ofs_out(0, 0), qd_dpi_ofs_out(0, 1), qd_dpi_ofs_out(0, 2),
                   qd_dpi_ofs_out(0, 3), qd_dpi_ofs_out(0, 4), qd_dpi_ofs_out(0, 5),
                   store_o.valid, flags[0], ready_o, flags[15]);
      end
      qd_dpi_ofs_clock(0, int'(timebase_i.now), int'(timebase_i.master_start),
                       int'(timebase_i.period), int'(active_i), int'(cluster_i.valid),
                       int'(cluster_i.sum), int'(cluster_i.after_edge), int'(cluster_i.tainted),
                       int'(cluster_i.at), int'(cluster_i.edge_time), int'(load_i.valid),
                       int'(load_i.bank), int'(pause_i), int'(store_i.valid),
                       longint'(store_i.data));
      for (int k = 0; k < NumPhases; k++) offset_accepted[k] = int'(qd_dpi_ofs_out(0, 28 + k));
      offset_trial = qd_dpi_ofs_out(0, 34) != 0;
    end
  end

  initial begin
    offset_trace = $test$plusargs("OFFSET_TRACE");
    offset_observers++;
  end

endmodule
