+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/phase/qd_phase.sv
