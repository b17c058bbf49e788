# Spilled-symbol bound of the profile checker, below MAX_SYMS

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DGUARD_STRICT fol_pkg.sv fol_ilv_pkg.sv fol_ram_1r1w.sv fol_ilv_chk.sv m22_guard.sv --top fol_ilv_chk
prep -top fol_ilv_chk

[files]
../../../rtl/fol_pkg.sv
../../../rtl/fol_ilv_pkg.sv
../../../rtl/fol_ram_1r1w.sv
../../../rtl/fol_ilv_chk.sv
m22_guard.sv
