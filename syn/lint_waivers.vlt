`verilator_config
// Lint waivers, each with its reason

// The configuration struct fans out to every unit, and each unit reads only
// the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*" -match "*i_cfg*"
