# Metric set reset of the engine datapath, gold against the copy in FOL_GATE

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS --blackboxed-module fol_siso_acs fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv fol_siso_out.sv fol_siso_ctrl.sv fol_siso_dp.sv fol_siso_dp_gate.sv dp_reset.sv --top siso_dp_reset_fv
hierarchy -top siso_dp_reset_fv
cutpoint -blackbox
prep -top siso_dp_reset_fv

[files]
../../../rtl/fol_pkg.sv
../../../rtl/fol_siso_pkg.sv
../../../rtl/fol_siso_acs.sv
../../../rtl/fol_siso_out.sv
../../../rtl/fol_siso_ctrl.sv
../../../rtl/fol_siso_dp.sv
fol_siso_dp_gate.sv ${FOL_GATE}
dp_reset.sv
