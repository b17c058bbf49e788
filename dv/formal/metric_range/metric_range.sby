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
outer_base outer base
outer_range outer step
outer_branch outer step
outer_corr outer step
outer_fwd_floor outer step
outer_fwd_level1 outer step
outer_fwd_level2_1 outer step
outer_fwd_level2_2 outer step
outer_fwd_level2_3 outer step
outer_fwd_level3_1 outer step
outer_fwd_level3_2 outer step
outer_fwd_level3_3 outer step
outer_fwd_level3_4 outer step
outer_fwd_level3_5 outer step
outer_fwd_level3_6 outer step
outer_fwd_level3_7 outer step
outer_fwd_top outer step
outer_warm_floor outer step
outer_warm_level1 outer step
outer_warm_level2_1 outer step
outer_warm_level2_2 outer step
outer_warm_level2_3 outer step
outer_warm_level3_1 outer step
outer_warm_level3_2 outer step
outer_warm_level3_3 outer step
outer_warm_level3_4 outer step
outer_warm_level3_5 outer step
outer_warm_level3_6 outer step
outer_warm_level3_7 outer step
outer_warm_top outer step
outer_bwd_floor outer step
outer_bwd_level1 outer step
outer_bwd_level2_1 outer step
outer_bwd_level2_2 outer step
outer_bwd_level2_3 outer step
outer_bwd_level3_1 outer step
outer_bwd_level3_2 outer step
outer_bwd_level3_3 outer step
outer_bwd_level3_4 outer step
outer_bwd_level3_5 outer step
outer_bwd_level3_6 outer step
outer_bwd_level3_7 outer step
outer_bwd_top outer step
outer_pair0 outer step
outer_pair1 outer step
outer_pair2 outer step
outer_pair3 outer step
outer_pair4 outer step
outer_pair5 outer step
outer_pair6 outer step
outer_pair7 outer step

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
outer_set = ["floor", "level1", "level2_1", "level2_2", "level2_3"] + \
    [f"level3_{v}" for v in range(1, 8)] + ["top"]
goals = {
    "inner": ["branch", "corr", "fwd_floor", "fwd_pair0", "fwd_pair1", "fwd_top"] +
    [f"{r}_{g}" for r in ("warm", "bwd") for g in inner_set],
    "outer": ["branch", "corr"] + [f"{r}_{g}" for r in ("fwd", "warm", "bwd") for g in outer_set] +
    [f"pair{a}" for a in range(8)],
}
sizes = {
    "inner": "-G METRIC_W=7 -G BRANCH_W=7 -G LLR_LIMIT=4 -G ISI_LIMIT=1 -G TABLE_LIMIT=2",
    "outer": "-G OUTER=1 -G METRIC_W=7 -G BRANCH_W=7 -G LLR_LIMIT=3 -G ISI_LIMIT=1 -G TABLE_LIMIT=2",
}
half, _, goal = (task or "inner_base").partition("_")
if goal == "base":
    mode = ""
else:
    number = -1 if goal == "range" else goals[half].index(goal)
    mode = f"-D FOL_STEP -G GOAL={number}"
output(f"read_slang -D SYNTHESIS {mode} fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv "
       f"fol_siso_out.sv fol_siso_dp.sv metric_range.sv --top metric_range_fv {sizes[half]}")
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
