+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/lib/qd_sync2.sv
rtl/lib/qd_rst_sync.sv
rtl/lib/qd_mul_2s.sv
rtl/lib/qd_ram_1p.sv
rtl/lib/qd_fakeram_model.sv
rtl/lib/qd_fakeram7_2048x39.sv
rtl/lib/qd_fakeram7_256x32.sv
rtl/regs/qd_regs_pkg.sv
rtl/regs/qd_regs_apb.sv
rtl/regs/qd_regs_cfg.sv
rtl/regs/qd_regs_crc.sv
rtl/regs/qd_regs_irq.sv
rtl/regs/qd_regs_log.sv
rtl/regs/qd_regs_store.sv
rtl/regs/qd_regs.sv
rtl/dpwm/qd_dpwm_timebase.sv
rtl/dpwm/qd_dpwm_planner.sv
rtl/dpwm/qd_dpwm_queue.sv
rtl/dpwm/qd_dpwm_duty.sv
rtl/dpwm/qd_dpwm_gate.sv
rtl/dpwm/qd_dpwm_channel.sv
rtl/dpwm/qd_dpwm_core.sv
rtl/dpwm/qd_dpwm.sv
rtl/sample/qd_sample_own.sv
rtl/sample/qd_sample_strobe.sv
rtl/sample/qd_sample_gridpick.sv
rtl/sample/qd_sample_grid.sv
rtl/sample/qd_sample_vfilter.sv
rtl/sample/qd_sample_vcheck.sv
rtl/sample/qd_sample_track.sv
rtl/sample/qd_sample_vout.sv
rtl/sample/qd_sample_sched.sv
rtl/sample/qd_sample_iph.sv
rtl/sample/qd_sample_aux.sv
rtl/sample/qd_sample.sv
rtl/offset/qd_offset_est.sv
rtl/offset/qd_offset_check.sv
rtl/offset/qd_offset_store.sv
rtl/offset/qd_offset.sv
rtl/comp/qd_comp_window.sv
rtl/comp/qd_comp_acc.sv
rtl/comp/qd_comp_follow.sv
rtl/comp/qd_comp_run.sv
rtl/comp/qd_comp_out.sv
rtl/comp/qd_comp_vin.sv
rtl/comp/qd_comp_scale.sv
rtl/comp/qd_comp.sv
rtl/transient/qd_transient_error.sv
rtl/transient/qd_transient_load.sv
rtl/transient/qd_transient_duty.sv
rtl/transient/qd_transient_balance.sv
rtl/transient/qd_transient_pulse.sv
rtl/transient/qd_transient.sv
rtl/telem/qd_telem_filter.sv
rtl/telem/qd_telem_count.sv
rtl/telem/qd_telem.sv
rtl/matrix/qd_matrix_bank.sv
rtl/matrix/qd_matrix_row.sv
rtl/matrix/qd_matrix_window.sv
rtl/matrix/qd_matrix_ctrl.sv
rtl/matrix/qd_matrix.sv
rtl/phase/qd_phase.sv
rtl/phase/qd_phase_load.sv
rtl/phase/qd_phase_duty.sv
rtl/seq/qd_seq_window.sv
rtl/seq/qd_seq_ramp.sv
rtl/seq/qd_seq_pgood.sv
rtl/seq/qd_seq_release.sv
rtl/seq/qd_seq.sv
rtl/fault/qd_fault_pkg.sv
rtl/fault/qd_fault_fast.sv
rtl/fault/qd_fault_vout.sv
rtl/fault/qd_fault_aux.sv
rtl/fault/qd_fault_sat.sv
rtl/fault/qd_fault_adc.sv
rtl/fault/qd_fault_log.sv
rtl/fault/qd_fault_resp.sv
rtl/fault/qd_fault.sv
rtl/top/qd_top.sv
