[tasks]
inner_base inner base
inner_range inner step
inner_branch inner step
inner_corr inner step
inner_fwd_floor inner step
inner_fwd_pair0 inner step
inner_fwd_pair1 inner step
inner_fwd_top inner step
inner_warm_floor inner step
inner_warm_pair0 inner step
inner_warm_pair1 inner step
inner_warm_high inner step
inner_warm_low inner step
inner_warm_top inner step
inner_bwd_floor inner step
inner_bwd_pair0 inner step
inner_bwd_pair1 inner step
inner_bwd_high inner step
inner_bwd_low inner step
inner_bwd_top inner step

[options]
base: mode bmc
base: depth 5
step: mode bmc
step: depth 2

[engines]
smtbmc bitwuzla

[script]
--pycode-begin--
# Goal numbers follow the lemma order of the harness
inner_set = ["floor", "pair0", "pair1", "high", "low", "top"]
goals = ["branch", "corr", "fwd_floor", "fwd_pair0", "fwd_pair1", "fwd_top"] + \
    [f"{r}_{g}" for r in ("warm", "bwd") for g in inner_set]
goal = (task or "inner_base").partition("_")[2]
if goal == "base":
    mode = ""
else:
    number = -1 if goal == "range" else goals.index(goal)
    mode = f"-D FOL_STEP -G GOAL={number}"
output(f"read_slang -D SYNTHESIS {mode} fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv "
       f"fol_siso_out.sv fol_siso_dp.sv metric_range.sv --top metric_range_fv")
output("prep -top metric_range_fv")
output("setundef -zero -init" if goal == "base" else "setundef -zero")
--pycode-end--

[files]
../../../rtl/fol_pkg.sv
../../../rtl/fol_siso_pkg.sv
../../../rtl/fol_siso_acs.sv
../../../rtl/fol_siso_out.sv
../../../rtl/fol_siso_dp.sv
metric_range.sv
