`verilator_config
// Lint waivers, each below a comment that gives its reason

// Each unit reads only its own fields of the two active bank vectors
lint_off -rule UNUSEDSIGNAL -file "*" -match "*cfg*"
