[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang fol_pkg.sv fol_siso_pkg.sv fol_siso_out.sv siso_ext.sv --top siso_ext_fv
prep -top siso_ext_fv
setundef -zero -init

[files]
../../../rtl/fol_pkg.sv
../../../rtl/fol_siso_pkg.sv
../../../rtl/fol_siso_out.sv
siso_ext.sv
