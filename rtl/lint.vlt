`verilator_config
// Lint waivers, each below a comment that gives its reason

// Each unit reads only its own fields of the two active bank vectors
lint_off -rule UNUSEDSIGNAL -file "*" -match "*cfg*"

// The newest event time of each tag is read only by the engine's bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/gsn_top.v" -match "*newest_event*"
