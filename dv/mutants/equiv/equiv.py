#!/usr/bin/env python3
"""Equivalence proofs for mutants that no test can kill."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))

import mutants  # noqa: E402

BUILD = ROOT / "build" / "equiv"

# Module under proof, signals left unmatched, observers and induction depth.
# An observer is a kept wire added to gold and gate alike. It drives nothing,
# so it only adds its own equality to the induction hypothesis. A proof that
# needs an invariant of the original design alone runs as an sby job instead.
# An sby job with gate set compares the design against the mutated file, which
# it reads from FOL_GATE with the module renamed to <module>_gate.
PROOFS = {
    "M07": {
        "module": "fol_spill",
        "unmatched": ["b_valid_r"],
        "observers": [],
        "seq": 1,
    },
    "M14": {
        "module": "fol_spill",
        "unmatched": ["b_valid_r"],
        "observers": [],
        "seq": 1,
    },
    "M17": {
        "module": "fol_siso_ctrl",
        "unmatched": ["lq_sign_r"],
        "observers": [],
        "seq": 1,
    },
    "M22": {
        "module": "fol_ilv_chk",
        "sby": "m22.sby",
    },
    "M24": {
        "module": "fol_spill",
        "unmatched": [],
        "observers": [],
        "seq": 1,
    },
    "M26": {
        "module": "fol_out",
        "unmatched": ["w_sent_r", "w_sent_nxt", "burst_done"],
        "observers": [
            "(* keep *) logic w_sent_live;",
            "assign w_sent_live = ((state_r == OUT_PAYLOAD) || (state_r == OUT_STATUS)"
            " || (state_r == OUT_DATA_B)) && w_sent_r;",
        ],
        "seq": 1,
    },
    "M27": {
        "module": "fol_acq",
        "unmatched": ["u_vertex_timing.neg_r", "u_vertex_freq.neg_r"],
        "observers": [
            "(* keep *) logic neg_live;",
            "assign neg_live = (busy_r || (quotient != '0)) && neg_r;",
        ],
        "seq": 1,
    },
    "M29": {
        "module": "fol_acq",
        "unmatched": ["cross_r", "capture", "view_next"],
        "observers": [
            "(* keep *) logic cross_live;",
            "assign cross_live = (cyc_r > CYC_CROSS) && (cyc_r < CYC_LAST) && cross_r;",
        ],
        "seq": 1,
    },
    "M40": {
        "module": "fol_ilv",
        "unmatched": ["wr_idx_exp_r"],
        "observers": [
            "(* keep *) logic [CODED_W-1:0] wr_idx_seen;",
            "assign wr_idx_seen = wr_top_r ? '0 : wr_idx_exp_r;",
        ],
        "seq": 1,
    },
    "M47": {
        "module": "fol_ilv",
        "unmatched": ["fl_done_cnt_r"],
        "observers": [
            "(* keep *) logic [BYTE_W:0] fl_done_live;",
            "assign fl_done_live = (fl_busy_r || fl_chk_r) ? fl_done_cnt_r : '0;",
        ],
        "seq": 1,
    },
    "M89": {
        "module": "fol_out",
        "unmatched": ["comp_err_r", "comp_err_nxt"],
        "observers": [],
        "seq": 1,
    },
    "M49": {
        "module": "fol_ilv",
        "unmatched": ["crc_r"],
        "observers": [
            "(* keep *) logic [15:0] crc_live;",
            "assign crc_live = (outer_r || done_pend_r) ? crc_r : '0;",
        ],
        "seq": 1,
    },
    "M50": {
        "module": "fol_ilv_chk",
        "sby": "m50.sby",
    },
    "M125": {
        "module": "fol_siso_ctrl",
        "unmatched": ["lq_pilot_r", "o_buf_wr_data"],
        "observers": [
            "(* keep *) entry_t buf_wr_data_live;",
            "assign buf_wr_data_live = o_buf_wr_en ? o_buf_wr_data : '0;",
        ],
        "seq": 1,
    },
    "M128": {
        "module": "fol_siso",
        "sby": "m128.sby",
    },
    "M129": {
        "module": "fol_siso_ctrl",
        "unmatched": ["lane_buf_r", "o_tag"],
        "observers": [
            "(* keep *) tag_t [NUM_LANES-1:0] tag_live;",
            "(* keep *) logic [NUM_LANES-1:0] lane_buf_live;",
            "for (genvar l = 0; l < NUM_LANES; l++) begin : g_live",
            "  assign tag_live[l] = o_tag[l].valid ? o_tag[l] : '0;",
            "  assign lane_buf_live[l] = lane_busy_r[l] && lane_buf_r[l];",
            "end",
        ],
        "seq": 1,
    },
    "M77": {
        "module": "fol_jobq",
        "unmatched": ["u_head.u_fetch.err_r", "u_head.u_fetch.o_err", "u_head.fetch_err"],
        "observers": [
            "(* keep *) logic err_live;",
            "assign err_live = busy_r && err_r;",
        ],
        "seq": 1,
    },
    "M176": {
        "module": "fol_spill_ring",
        "unmatched": ["op_ch_r"],
        "observers": [
            "(* keep *) logic [CH_W-1:0] op_ch_live;",
            "assign op_ch_live = (op_step_r != '0) ? op_ch_r : '0;",
        ],
        "seq": 1,
    },
    "M151": {
        "module": "fol_siso_out",
        "unmatched": ["ou3_a1_r", "ou4_a1_r", "ou5_a1_r", "ou6_diff0_r", "ou6_diff0_nxt",
                      "ou6_diff_u_r", "ou6_diff_u_nxt"],
        "observers": [
            "(* keep *) logic signed [LLR_W-1:0] ou3_a1_live;",
            "assign ou3_a1_live = ou3_valid_r ? ou3_a1_r : '0;",
            "(* keep *) logic signed [LLR_W-1:0] ou4_a1_live;",
            "assign ou4_a1_live = ou4_valid_r ? ou4_a1_r : '0;",
            "(* keep *) logic signed [LLR_W-1:0] ou5_a1_live;",
            "assign ou5_a1_live = ou5_valid_r ? ou5_a1_r : '0;",
            "(* keep *) out_t ou6_diff0_live;",
            "assign ou6_diff0_live = ou6_valid_r ? ou6_diff0_r : '0;",
            "(* keep *) out_t ou6_diff_u_live;",
            "assign ou6_diff_u_live = ou6_valid_r ? ou6_diff_u_r : '0;",
        ],
        "seq": 1,
    },
    "M140": {
        "module": "fol_siso_dp",
        "sby": "dp_reset.sby",
        "gate": True,
    },
    "M141": {
        "module": "fol_siso_dp",
        "sby": "dp_reset.sby",
        "gate": True,
    },
    "M152": {
        "module": "fol_siso_out",
        "unmatched": ["ou4_last_r", "ou5_last_r", "ou6_last_r"],
        "observers": [
            "(* keep *) logic ou4_last_live;",
            "assign ou4_last_live = ou4_valid_r && ou4_last_r;",
            "(* keep *) logic ou5_last_live;",
            "assign ou5_last_live = ou5_valid_r && ou5_last_r;",
            "(* keep *) logic ou6_last_live;",
            "assign ou6_last_live = ou6_valid_r && ou6_last_r;",
        ],
        "seq": 1,
    },
    "M219": {
        "module": "fol_sync",
        "unmatched": [],
        "observers": [],
        "seq": 1,
    },
    "M224": {
        "module": "fol_sync",
        "unmatched": [],
        "observers": [],
        "seq": 1,
    },
    "M232": {
        "module": "fol_fade",
        "unmatched": ["run_r", "tok_out"],
        "observers": [
            "(* keep *) logic run_live;",
            "assign run_live = (cyc_r != CYC_W'(SLOT_CYCLES - 1)) && (cyc_r != '0) && run_r;",
        ],
        "seq": 1,
    },
    "M225": {
        "module": "fol_sync",
        "sby": "m225.sby",
    },
    "M199": {
        "module": "fol_acq",
        "unmatched": ["floor_warm_r", "floor_in_sight"],
        "observers": [
            "(* keep *) logic floor_warm_live;",
            "assign floor_warm_live = (cyc_r != CYC_LAST) && (cyc_r != '0) && floor_warm_r;",
        ],
        "seq": 1,
    },
    "M203": {
        "module": "fol_acq",
        "unmatched": ["noise_new_r", "tok_next", "o_tok"],
        "observers": [
            "(* keep *) logic [ACQ_NOISE_W-1:0] noise_new_live;",
            "assign noise_new_live = (run_r && cyc_r > CYC_STRONG_DIFF) ? noise_new_r : '0;",
            "(* keep *) fe_tok_t tok_live;",
            "assign tok_live = (cyc_r == CYC_LAST) ? o_tok : '0;",
        ],
        "seq": 1,
    },
    "M254": {
        "module": "fol_mf",
        "unmatched": ["vfy_new_r", "verify_ok", "verify_fail", "tok_out"],
        "observers": [
            "(* keep *) logic signed [MF_VFY_W-1:0] vfy_new_live;",
            "assign vfy_new_live = (cyc_r > MF_CYC_INV && cyc_r <= MF_CYC_OUT) ? vfy_new_r : '0;",
        ],
        "seq": 2,
    },
    "M214": {
        "module": "fol_acq",
        "unmatched": ["metric_level_r"],
        "observers": [
            "(* keep *) logic [ACQ_METRIC_W+SQ_W-1:0] metric_level_live;",
            "assign metric_level_live = (cyc_r > CYC_TEST && cyc_r != CYC_LAST) ? metric_level_r : '0;",
        ],
        "seq": 1,
    },
    "M217": {
        "module": "fol_acq",
        "unmatched": ["u_vertex_timing.step_r", "u_vertex_freq.step_r"],
        "observers": [
            "(* keep *) logic [STEP_W-1:0] step_live;",
            "assign step_live = busy_r ? step_r : '0;",
        ],
        "seq": 1,
    },
    "M227": {
        "module": "fol_sync",
        "sby": "m227.sby",
    },
}


# Cut every RAM wrapper out of both copies. Its read data becomes a primary
# input that gold and gate share, fresh in every cycle, and its address,
# enables and write data become outputs compared in every cycle. While those
# inputs agree, the two RAMs hold the same words and return the same data, so
# a proof holds for every RAM content and every read.
RAMS = {"fol_ram_sp": "o_rdata", "fol_ram_1r1w": "o_rd_data"}

# Instance of a RAM wrapper, as written in the unit sources
RAM_INSTANCE = re.compile(r"\b(" + "|".join(RAMS) + r")\s*#\s*\(.*?\)\s*(\w+)\s*\(", re.S)


def source_files(rtl):
    """List the default build's sources, rooted at rtl."""
    names = (ROOT / "rtl" / "fol.f").read_text().split()
    return [str(rtl / Path(name).name) for name in names]


def ram_instances(rtl):
    """List the wrapper and instance name of every RAM wrapper in the sources."""
    found = set()
    for path in source_files(rtl):
        for match in RAM_INSTANCE.finditer(Path(path).read_text()):
            found.add((match.group(1), match.group(2)))
    return sorted(found)


def ram_cut_commands(rtl):
    """Turn every RAM read data into a primary input and the RAM inputs into outputs."""
    instances = ram_instances(rtl)
    if not instances:
        return []
    reads = []
    inputs = []
    arrays = []
    for wrapper, instance in instances:
        for prefix in (f"{instance}.", f"*.{instance}."):
            reads.append(f"w:{prefix}{RAMS[wrapper]}")
            inputs.append(f"w:{prefix}i_*")
        arrays.append(f"r:MEMID=*{instance}.*")
    return [
        f"select -set ram_reads {' '.join(reads)}",
        f"select -set ram_inputs {' '.join(inputs)}",
        "select -set ram_inputs @ram_inputs w:*.i_clk %d",
        f"select -set ram_arrays {' '.join(arrays)}",
        "expose -input @ram_reads",
        "expose @ram_inputs",
        "opt_clean",

        # Check that no wrapper array is left
        "select -assert-none @ram_arrays t:$mem* %i",
    ]


def add_observers(path, lines):
    """Insert observer lines ahead of the last endmodule."""
    if not lines:
        return
    text = path.read_text()
    cut = text.rindex("endmodule")
    body = "".join(f"  {line}\n" for line in lines)
    path.write_text(text[:cut] + body + "\n" + text[cut:])


def prepare(row, proof, work):
    """Make the gold and gate copies of rtl/ and the proof script."""
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(ROOT / "rtl", work / side)
        add_observers(work / side / Path(row["file"]).name, proof["observers"])

    # Apply the mutant line to the gate copy only
    target = work / "gate" / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"]:
        raise SystemExit(f"equiv: {row['id']} line {row['line']} no longer holds the old text")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    (work / "unmatched.txt").write_text("".join(name + "\n" for name in proof["unmatched"]))
    module = proof["module"]
    script = []
    for side in ("gold", "gate"):
        script += [
            f"read_slang {' '.join(source_files(work / side))} --top {module} -DSYNTHESIS",
            f"hierarchy -top {module}",
            "proc",
            "flatten",
            *ram_cut_commands(work / side),
            "memory_map",
            "opt_clean",
            f"rename {module} {side}",
            f"design -stash {side}",
        ]
    script += [
        "design -copy-from gold -as gold gold",
        "design -copy-from gate -as gate gate",
        "equiv_make -blacklist unmatched.txt gold gate equiv",
        "hierarchy -top equiv",
        "opt_merge",

        # Cut the multipliers that both copies share, each one free value seen by both
        "cutpoint t:$mul c:*_gold c:*_gate %u %d",
        f"equiv_induct -ignore-unknown-cells -seq {proof['seq']}",
        "equiv_status -assert",
    ]
    (work / "proof.ys").write_text("\n".join(script) + "\n")


def write_gate(row, proof, path):
    """Write the row's file with the mutant applied and the module renamed."""
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    text, count = re.subn(rf"^module {proof['module']}$", f"module {proof['module']}_gate",
                          "".join(lines), flags=re.M)
    if count != 1:
        raise SystemExit(f"equiv: {row['id']} has no module {proof['module']} to rename")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(text)


def prove(row):
    proof = PROOFS[row["id"]]
    work = BUILD / row["id"]
    print(f"equiv: {row['id']} {row['file']}:{row['line']} on {proof['module']}", flush=True)

    # Refuse a row whose line has moved, as its proof no longer applies
    lines = (ROOT / row["file"]).read_text().splitlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        print(f"equiv: {row['id']} line {row['line']} no longer holds the old text", flush=True)
        return False

    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()

    # Run either the sby job or the induction on gold and gate
    if "sby" in proof:
        shutil.rmtree(work, ignore_errors=True)
        work.parent.mkdir(parents=True, exist_ok=True)
        if proof.get("gate"):
            gate = BUILD / f"{row['id']}_gate" / f"{proof['module']}_gate.sv"
            write_gate(row, proof, gate)
            env["FOL_GATE"] = str(gate)
        command = ["sby", "-f", "-d", str(work), proof["sby"]]
        log = work / "logfile.txt"
        cwd = Path(__file__).resolve().parent
    else:
        prepare(row, proof, work)
        command = ["yosys", "-q", "-l", "proof.log", "proof.ys"]
        log = work / "proof.log"
        cwd = work
    result = subprocess.run(command, cwd=cwd, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, env=env)

    seconds = time.monotonic() - start
    verdict = "proved" if result.returncode == 0 else "not proved"
    print(f"equiv: {row['id']} {verdict} in {seconds:.0f} s (log {log})", flush=True)
    return result.returncode == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids; every row the table marks as proved when empty")
    parser.add_argument("--all", action="store_true", help="also the proofs of rows the table does not mark as proved")
    args = parser.parse_args()
    rows = {row["id"]: row for row in mutants.read_table()}
    proved = [name for name, row in rows.items() if mutants.closure(row) == "proof"]
    extra = [name for name in PROOFS if args.all and name in rows and name not in proved]
    ids = args.ids or sorted(proved + extra, key=lambda name: int(name[1:]))

    # Name the proofs whose row has left the table, as they prove nothing now
    for name in PROOFS:
        if name not in rows and not args.ids:
            print(f"equiv: {name} has no row in the table, its proof is not run")

    unknown = [name for name in ids if name not in PROOFS or name not in rows]
    if unknown:
        print(f"equiv: no proof set up for {' '.join(unknown)}")
        return 1
    start = time.monotonic()
    failed = [name for name in ids if not prove(rows[name])]
    print(f"equiv: {len(ids)} proofs in {time.monotonic() - start:.0f} s")
    print(f"{len(ids) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
