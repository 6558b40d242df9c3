+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/telem/qd_telem_filter.sv
rtl/telem/qd_telem_count.sv
rtl/telem/qd_telem.sv
