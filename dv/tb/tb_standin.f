rtl/pkg/qd_pkg.sv
dv/tb/tb_top_pkg.sv
dv/tb/tb_top_apb_if.sv
dv/tb/tb_top_adc.sv
dv/tb/tb_top_gates.sv
dv/tb/tb_top_comparators.sv
dv/tb/tb_top_inverter.sv
dv/tb/tb_top_standin.sv
dv/tb/tb_top.sv
dv/tb/tb_top_dpi.cc
dv/plant/qd_plant.c
