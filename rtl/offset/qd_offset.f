+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/offset/qd_offset_est.sv
rtl/offset/qd_offset_check.sv
rtl/offset/qd_offset_store.sv
rtl/offset/qd_offset.sv
