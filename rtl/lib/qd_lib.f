+incdir+rtl/lib
rtl/lib/qd_sync2.sv
rtl/lib/qd_rst_sync.sv
rtl/lib/qd_mul_2s.sv
rtl/lib/qd_ram_1p.sv
rtl/lib/qd_fakeram_model.sv
rtl/lib/qd_fakeram7_2048x39.sv
rtl/lib/qd_fakeram7_256x32.sv
