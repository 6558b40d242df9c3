[tasks]
state
stop

[options]
mode prove

[engines]
abc pdr

[script]
stop: read_slang -DFORMAL -DSEQ_STOP -DQD_NO_ASSERT -I. qd_pkg.sv qd_seq_window.sv qd_seq_ramp.sv qd_seq_pgood.sv qd_seq_release.sv qd_seq.sv qd_seq_formal.sv --top qd_seq_formal
state: read_slang -DFORMAL -DQD_NO_ASSERT -I. qd_pkg.sv qd_seq_window.sv qd_seq_ramp.sv qd_seq_pgood.sv qd_seq_release.sv qd_seq.sv qd_seq_formal.sv --top qd_seq_formal
prep -top qd_seq_formal

[files]
rtl/lib/qd_assert.svh
rtl/pkg/qd_pkg.sv
rtl/seq/qd_seq_window.sv
rtl/seq/qd_seq_ramp.sv
rtl/seq/qd_seq_pgood.sv
rtl/seq/qd_seq_release.sv
rtl/seq/qd_seq.sv
dv/formal/qd_seq_formal.sv
