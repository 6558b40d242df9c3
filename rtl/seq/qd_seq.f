+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/seq/qd_seq_window.sv
rtl/seq/qd_seq_ramp.sv
rtl/seq/qd_seq_pgood.sv
rtl/seq/qd_seq_release.sv
rtl/seq/qd_seq.sv
