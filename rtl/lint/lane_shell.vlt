`verilator_config

// The lane's port shell in the lint of the shipped top has no body, so its
// outputs are undriven and its inputs unread. The lane itself is linted on
// its own.
lint_off -rule UNDRIVEN -file "*/lint/shell/ajr_lane.sv"
lint_off -rule UNUSEDSIGNAL -file "*/lint/shell/ajr_lane.sv"
