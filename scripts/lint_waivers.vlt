`verilator_config
// The assertion macros use rst_ni in disable iff, a synchronous use of the
// asynchronous reset that every flop also uses. No logic depends on it.
lint_off -rule SYNCASYNCNET
