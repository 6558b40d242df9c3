+incdir+rtl/lib
rtl/pkg/qd_pkg.sv
rtl/lib/qd_mul_2s.sv
rtl/matrix/qd_matrix_bank.sv
rtl/matrix/qd_matrix_row.sv
rtl/matrix/qd_matrix_window.sv
rtl/matrix/qd_matrix_ctrl.sv
rtl/matrix/qd_matrix.sv
