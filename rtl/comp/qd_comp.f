+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/lib/qd_mul_2s.sv
rtl/comp/qd_comp_window.sv
rtl/comp/qd_comp_acc.sv
rtl/comp/qd_comp_follow.sv
rtl/comp/qd_comp_run.sv
rtl/comp/qd_comp_out.sv
rtl/comp/qd_comp_vin.sv
rtl/comp/qd_comp_scale.sv
rtl/comp/qd_comp.sv
