+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/lib/qd_sync2.sv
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
