+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/dpwm/qd_dpwm_timebase.sv
rtl/dpwm/qd_dpwm_planner.sv
rtl/dpwm/qd_dpwm_duty.sv
rtl/dpwm/qd_dpwm_queue.sv
rtl/dpwm/qd_dpwm_gate.sv
rtl/dpwm/qd_dpwm_channel.sv
rtl/dpwm/qd_dpwm_core.sv
rtl/dpwm/qd_dpwm.sv
