dv/unit/dpwm/tb_dpwm_pkg.sv
dv/unit/dpwm/tb_edge_cell.sv
dv/unit/dpwm/tb_phase_checker.sv
dv/unit/dpwm/tb_dpwm.sv
