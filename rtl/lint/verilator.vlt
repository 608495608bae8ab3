`verilator_config

// Assertions name rst_n in their disable iff, which Verilator counts as a
// synchronous use of the asynchronous reset. No logic samples rst_n.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// The package holds the constants of every unit, and a build or a unit test
// that leaves units out does not read all of them.
lint_off -rule UNUSEDPARAM -file "*ajr_pkg.sv"

// Package functions take the whole configuration and read a few fields.
lint_off -rule UNUSEDSIGNAL -file "*ajr_pkg.sv" -match "*function variable*'cfg'*"

// The synchronized reset is the asynchronous reset of every unit, and the
// assertions of those units name it in their disable iff.
lint_off -rule SYNCASYNCNET -file "*" -match "*u_reset_sync.sync_q*"

// Lane-manager tables are indexed by PHYS_W-bit lane numbers. In builds with
// fewer than eight physical lanes the index is wider than the table, and a
// write through an index with no lane (0xF) is dropped, which is intended.
lint_off -rule WIDTHTRUNC -file "*ajr_lane_mgr*.sv" -match "*Bit extraction of var*requires*bit index*"
