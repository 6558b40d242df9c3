-f rtl/qd_top.f
dv/tb/tb_top_pkg.sv
dv/tb/tb_top_apb_if.sv
dv/tb/tb_top_adc.sv
dv/tb/tb_top_gates.sv
dv/tb/tb_top_comparators.sv
dv/tb/tb_top_inverter.sv
dv/tb/tb_top_obs_regs.sv
dv/tb/tb_top_obs_comp.sv
dv/tb/tb_top_obs_dpwm.sv
dv/tb/tb_top_obs_sample.sv
dv/tb/tb_top_seq_expect.sv
dv/tb/tb_top_obs_offset.sv
dv/tb/tb_top_obs_matrix.sv
dv/tb/tb_top.sv
dv/tb/tb_top_dpi.cc
dv/model/model_comp.c
dv/model/model_duty.c
dv/model/model_sample.c
dv/model/model_offset.c
dv/plant/qd_plant.c
