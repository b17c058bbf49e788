`verilator_config
// Lint waivers, each with its reason

// The lean build reads the fade package only for the configuration type of
// the fade stage it leaves out
lint_off -rule UNUSEDPARAM -file "*rtl/fol_fade_pkg.sv"
