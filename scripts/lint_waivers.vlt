`verilator_config
// The assertion macros use rst_ni in disable iff, a synchronous use of the
// asynchronous reset that every flop also uses. No logic depends on it.
lint_off -rule SYNCASYNCNET
// Package constants serve several units, the testbench and the register
// header, so a build of one unit leaves some of them unread.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/qd_pkg.sv"
