[tasks]
kill
events
bound
retry
latch

[options]
mode prove

[engines]
abc pdr

[script]
kill: read_slang -DFORMAL -DFAULT_KILL -DQD_NO_ASSERT -I. qd_pkg.sv qd_fault_pkg.sv qd_fault_log.sv qd_fault_resp.sv qd_fault_formal.sv --top qd_fault_formal
events: read_slang -DFORMAL -DFAULT_EVENTS -DQD_NO_ASSERT -I. qd_pkg.sv qd_fault_pkg.sv qd_fault_log.sv qd_fault_resp.sv qd_fault_formal.sv --top qd_fault_formal
bound: read_slang -DFORMAL -DFAULT_BOUND -DQD_NO_ASSERT -I. qd_pkg.sv qd_fault_pkg.sv qd_fault_log.sv qd_fault_resp.sv qd_fault_formal.sv --top qd_fault_formal
retry: read_slang -DFORMAL -DFAULT_RETRY -DQD_NO_ASSERT -I. qd_pkg.sv qd_fault_pkg.sv qd_fault_log.sv qd_fault_resp.sv qd_fault_formal.sv --top qd_fault_formal
latch: read_slang -DFORMAL -DFAULT_LATCH -DQD_NO_ASSERT -I. qd_pkg.sv qd_fault_pkg.sv qd_fault_log.sv qd_fault_resp.sv qd_fault_formal.sv --top qd_fault_formal
prep -top qd_fault_formal

[files]
rtl/lib/qd_assert.svh
rtl/pkg/qd_pkg.sv
rtl/fault/qd_fault_pkg.sv
rtl/fault/qd_fault_log.sv
rtl/fault/qd_fault_resp.sv
dv/formal/qd_fault_formal.sv
