[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 12

[engines]
smtbmc yices

[script]
prove: read_slang fol_pkg.sv fol_siso_pkg.sv fol_siso_out.sv siso_ext.sv --top siso_ext_fv
bmc: read_slang -D FOL_BMC fol_pkg.sv fol_siso_pkg.sv fol_siso_out.sv siso_ext.sv --top siso_ext_fv
prep -top siso_ext_fv
setundef -zero -init

[files]
../../../rtl/fol_pkg.sv
../../../rtl/fol_siso_pkg.sv
../../../rtl/fol_siso_out.sv
siso_ext.sv
