[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang fol_pkg.sv fol_ilv_pkg.sv fol_ram_1r1w.sv fol_ilv_chk.sv ilv_bij.sv --top ilv_bij_fv
bmc: read_slang -D FOL_BMC fol_pkg.sv fol_ilv_pkg.sv fol_ram_1r1w.sv fol_ilv_chk.sv ilv_bij.sv --top ilv_bij_fv
prep -top ilv_bij_fv
setundef -zero -init

[files]
../../../rtl/fol_pkg.sv
../../../rtl/fol_ilv_pkg.sv
../../../rtl/fol_ram_1r1w.sv
../../../rtl/fol_ilv_chk.sv
ilv_bij.sv
