# Derotated sample hold of fol_sync

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS fol_pkg.sv fol_acq_pkg.sv fol_sync_pkg.sv fol_slot_input.sv fol_sync.sv m225_hold.sv --top fol_sync
prep -top fol_sync

[files]
../../../rtl/fol_pkg.sv
../../../rtl/fol_acq_pkg.sv
../../../rtl/fol_sync_pkg.sv
../../../rtl/fol_slot_input.sv
../../../rtl/fol_sync.sv
m225_hold.sv
