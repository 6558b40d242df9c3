+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/lib/qd_mul_2s.sv
rtl/fault/qd_fault_pkg.sv
rtl/fault/qd_fault_fast.sv
rtl/fault/qd_fault_vout.sv
rtl/fault/qd_fault_aux.sv
rtl/fault/qd_fault_sat.sv
rtl/fault/qd_fault_adc.sv
rtl/fault/qd_fault_log.sv
rtl/fault/qd_fault_resp.sv
rtl/fault/qd_fault.sv
