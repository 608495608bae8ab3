`verilator_config

// Assertions name rst_n in their disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic samples rst_n.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"
