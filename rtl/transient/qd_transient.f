+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/lib/qd_mul_2s.sv
rtl/transient/qd_transient_error.sv
rtl/transient/qd_transient_load.sv
rtl/transient/qd_transient_duty.sv
rtl/transient/qd_transient_balance.sv
rtl/transient/qd_transient_pulse.sv
rtl/transient/qd_transient.sv
