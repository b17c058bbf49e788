`verilator_config
// Lint waivers, each with its reason

// The configuration struct fans out to every unit, and each unit reads only
// the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*" -match "*i_cfg*"

// The lean build reads the fade package only for the configuration type of
// the fade stage it leaves out
lint_off -rule UNUSEDPARAM -file "*rtl/fol_fade_pkg.sv"
