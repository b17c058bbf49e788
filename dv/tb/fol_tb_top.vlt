`verilator_config
// Harness ports visible to cocotb

// Only the ports of the harness are public in the port-only builds. With every
// signal public, Verilator evaluates most of the design's logic on each call
// from cocotb, which makes the simulation about six times slower.
public_flat_rw -module "fol_tb_top" -var "*"

// The channel reset strobes, which the register tests check per channel
public_flat_rw -module "fol_top" -var "ch_reset"

// The profile copy release, which the reprofile test times its commit against
public_flat_rw -module "fol_top" -var "hold_rel_valid"
public_flat_rw -module "fol_top" -var "hold_rel_prof"
