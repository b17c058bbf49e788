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
wide_inner_base inner wide long base
wide_inner_range inner wide long step
wide_inner_branch inner wide long step
wide_inner_corr inner wide long step
wide_inner_fwd_floor inner wide long step
wide_inner_fwd_pair0 inner wide long step
wide_inner_fwd_pair1 inner wide long step
wide_inner_fwd_top inner wide long step
wide_inner_warm_floor inner wide long step
wide_inner_warm_pair0 inner wide long step
wide_inner_warm_pair1 inner wide long step
wide_inner_warm_high inner wide long step
wide_inner_warm_low inner wide long step
wide_inner_warm_top inner wide long step
wide_inner_bwd_floor inner wide long step
wide_inner_bwd_pair0 inner wide long step
wide_inner_bwd_pair1 inner wide long step
wide_inner_bwd_high inner wide long step
wide_inner_bwd_low inner wide long step
wide_inner_bwd_top inner wide long step
outer_base outer long base
outer_range outer long step
outer_branch outer long step
outer_corr outer long step
outer_fwd_floor outer long step
outer_fwd_level1 outer long step
outer_fwd_level2_1 outer long step
outer_fwd_level2_2 outer long step
outer_fwd_level2_3 outer long step
outer_fwd_level3_1 outer long step
outer_fwd_level3_2 outer long step
outer_fwd_level3_3 outer long step
outer_fwd_level3_4 outer long step
outer_fwd_level3_5 outer long step
outer_fwd_level3_6 outer long step
outer_fwd_level3_7 outer long step
outer_fwd_top outer long step
outer_warm_floor outer long step
outer_warm_level1 outer long step
outer_warm_level2_1 outer long step
outer_warm_level2_2 outer long step
outer_warm_level2_3 outer long step
outer_warm_level3_1 outer long step
outer_warm_level3_2 outer long step
outer_warm_level3_3 outer long step
outer_warm_level3_4 outer long step
outer_warm_level3_5 outer long step
outer_warm_level3_6 outer long step
outer_warm_level3_7 outer long step
outer_warm_top outer long step
outer_bwd_floor outer long step
outer_bwd_level1 outer long step
outer_bwd_level2_1 outer long step
outer_bwd_level2_2 outer long step
outer_bwd_level2_3 outer long step
outer_bwd_level3_1 outer long step
outer_bwd_level3_2 outer long step
outer_bwd_level3_3 outer long step
outer_bwd_level3_4 outer long step
outer_bwd_level3_5 outer long step
outer_bwd_level3_6 outer long step
outer_bwd_level3_7 outer long step
outer_bwd_top outer long step
outer_pair0 outer long step
outer_pair1 outer long step
outer_pair2 outer long step
outer_pair3 outer long step
outer_pair4 outer long step
outer_pair5 outer long step
outer_pair6 outer long step
outer_pair7 outer long step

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

# Width, branch width, L, I and C of each size
if "wide" in tags:
    half, sizes = "inner", (10, 10, 31, 4, 15)
elif "outer" in tags:
    half, sizes = "outer", (7, 7, 3, 1, 2)
else:
    half, sizes = "inner", (7, 7, 4, 1, 2)
width, branch, llr, isi, table = sizes
overrides = (f"-G OUTER={int(half == 'outer')} -G METRIC_W={width} -G BRANCH_W={branch} "
             f"-G LLR_LIMIT={llr} -G ISI_LIMIT={isi} -G TABLE_LIMIT={table}")

if "base" in tags:
    mode = ""
else:
    goal = task.partition(f"{half}_")[2]
    number = -1 if goal == "range" else goals[half].index(goal)
    mode = f"-D FOL_STEP -G GOAL={number}"
output(f"read_slang -D SYNTHESIS {mode} fol_pkg.sv fol_siso_pkg.sv fol_siso_acs.sv "
       f"fol_siso_out.sv fol_siso_dp.sv metric_range.sv --top metric_range_fv {overrides}")

# Stop unless the datapath was built at the task's widths
output(f"select -assert-count 1 w:u_dp.met_r s:{3 * 16 * width} %i")
output(f"select -assert-count 1 w:u_dp.s2_v_r s:{2 * 4 * branch} %i")
output("prep -top metric_range_fv")
output("setundef -zero -init" if "base" in tags else "setundef -zero")
--pycode-end--

[files]
../../../rtl/fol_pkg.sv
../../../rtl/fol_siso_pkg.sv
../../../rtl/fol_siso_acs.sv
../../../rtl/fol_siso_out.sv
../../../rtl/fol_siso_dp.sv
metric_range.sv
