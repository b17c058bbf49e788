#!/usr/bin/env python3
"""RAM inventory of the Foligno-RX builds against the SRAM budget."""

import argparse
import json
import math
import os
import subprocess
import sys

BUDGET_BITS = 160_000
FLOP_MAX_BITS = 4_096
FLOP_ARRAY_LIMIT = 512
WRAPPERS = ("fol_ram_sp", "fol_ram_1r1w")

# Single-port macros (depth, width), no write mask
SP_SHAPES = {
    "fakeram7_128x64": (128, 64),
    "fakeram7_2048x39": (2048, 39),
    "fakeram7_256x256": (256, 256),
    "fakeram7_256x32": (256, 32),
    "fakeram7_256x34": (256, 34),
    "fakeram7_64x21": (64, 21),
    "fakeram7_64x25": (64, 25),
    "fakeram7_64x256": (64, 256),
    "fakeram7_64x28": (64, 28),
    "fakeram_256x128": (256, 128),
    "fakeram_256x64": (256, 64),
    "fakeram_32x46": (32, 46),
    "fakeram_512x8": (512, 8),
    "fakeram_64x20": (64, 20),
    "fakeram_64x22": (64, 22),
}

# One-read one-write macros (depth, width), bit write mask
RF_SHAPES = {
    "fakeregfile_128x64": (128, 64),
    "fakeregfile_32x46": (32, 46),
    "fakeregfile_64x64": (64, 64),
}


def sp_tiling(depth, width):
    """Pick the single-port shape with the fewest macro bits, then macros."""
    best = None
    for name, (mdepth, mwidth) in SP_SHAPES.items():
        rows = math.ceil(depth / mdepth)
        cols = math.ceil(width / mwidth)
        bits = rows * cols * mdepth * mwidth
        key = (bits, rows * cols)
        if best is None or key < best[0]:
            best = (key, name, rows, cols, 1)
    return best


def rf_tiling(depth, width):
    """Pick the register-file shape and words per row with the fewest bits.

    Same search order and tie rule as fol_ram_1r1w, so the first of equal
    choices wins in both.
    """
    best = None
    for name, (mdepth, mwidth) in RF_SHAPES.items():
        for fold in range(1, max(1, mwidth // width) + 1):
            rows = math.ceil(math.ceil(depth / fold) / mdepth)
            cols = math.ceil(width * fold / mwidth)
            bits = rows * cols * mdepth * mwidth
            key = (bits, rows * cols)
            if best is None or key < best[0]:
                best = (key, name, rows, cols, fold)
    return best


def elaborate(file_list, params, workdir, tag):
    """Elaborate one build with Yosys and return the JSON netlist."""
    json_path = os.path.join(workdir, f"ram_{tag}.json")
    log_path = os.path.join(workdir, f"ram_{tag}.log")
    gen = " ".join(f"-G {p}" for p in params)
    script = (
        f"read_slang -f {file_list} --top fol_top --keep-hierarchy {gen}; "
        "hierarchy -check -top fol_top; proc; opt_clean; memory_collect; "
        f"json -o {json_path}"
    )
    with open(log_path, "w") as log:
        result = subprocess.run(["yosys", "-q", "-p", script], stdout=log,
                                stderr=subprocess.STDOUT, check=False)
    if result.returncode != 0:
        sys.exit(f"ram-report: yosys failed on {file_list}, see {log_path}")
    with open(json_path) as handle:
        return json.load(handle)


def base_name(module):
    return module.split("$", 1)[0].lstrip("\\")


def walk(netlist):
    """Yield (path, module, unit) for every instance below fol_top."""
    modules = netlist["modules"]
    stack = [("fol_top", "fol_top", "fol_top")]
    while stack:
        path, module, unit = stack.pop()
        yield path, module, unit
        for cell_name, cell in modules[module]["cells"].items():
            if cell["type"] in modules:
                child = cell["type"]
                name = cell_name.lstrip("\\")
                child_unit = base_name(child) if module == "fol_top" else unit
                stack.append((f"{path}.{name}", child, child_unit))


def memories(netlist, module):
    for cell_name, cell in netlist["modules"][module]["cells"].items():
        if cell["type"] == "$mem_v2":
            params = cell["parameters"]
            yield (cell_name.lstrip("\\"), int(params["SIZE"], 2),
                   int(params["WIDTH"], 2), int(params["WR_PORTS"], 2))


def inventory(netlist):
    """Return the wrapper rows and the unwrapped flop arrays of one build."""
    rows = []
    failures = []
    for path, module, unit in sorted(walk(netlist)):
        kind = base_name(module)
        for name, depth, width, wr_ports in memories(netlist, module):
            bits = depth * width
            if kind in WRAPPERS:
                rows.append((unit, path, kind, depth, width, bits))
            elif wr_ports > 0 and bits >= FLOP_ARRAY_LIMIT:
                failures.append((unit, f"{path}.{name}", depth, width, bits))
    return rows, failures


def macro_fit(kind, depth, width):
    """Return (macro text, macro bits) for one wrapper instance."""
    bits = depth * width
    if bits <= FLOP_MAX_BITS:
        return "flops", bits
    if kind == "fol_ram_sp":
        key, name, rows, cols, fold = sp_tiling(depth, width)
    else:
        key, name, rows, cols, fold = rf_tiling(depth, width)
    macro_bits = key[0]
    text = f"{rows * cols} x {name}"
    if fold > 1:
        text += f" ({fold} words a row)"
    return text, macro_bits


def report(title, rows, failures, out):
    """Print one build's table and return its logical total."""
    out.append(f"\n{title}\n")
    header = (f"{'unit':<12} {'instance':<38} {'type':<6} {'depth':>6} "
              f"{'width':>6} {'bits':>8} {'macro bits':>10}  mapping")
    out.append(header)
    out.append("-" * len(header))
    total = 0
    macro_total = 0
    flop_total = 0
    for unit, path, kind, depth, width, bits in rows:
        text, macro_bits = macro_fit(kind, depth, width)
        port = "sp" if kind == "fol_ram_sp" else "1r1w"
        inst = path.removeprefix("fol_top.")
        out.append(f"{unit:<12} {inst:<38} {port:<6} {depth:>6} {width:>6} "
                   f"{bits:>8} {macro_bits:>10}  {text}")
        total += bits
        macro_total += macro_bits
        if text == "flops":
            flop_total += bits
    out.append("-" * len(header))
    out.append(f"{'total':<66} {total:>8} {macro_total:>10}")
    in_macros = macro_total - flop_total
    out.append(f"after rounding: {in_macros} bits in macros "
               f"and {flop_total} bits in flops")
    verdict = "PASS" if total <= BUDGET_BITS else "FAIL"
    out.append(f"budget: {total} of {BUDGET_BITS} logical bits, {verdict}")
    fit = "within" if in_macros <= BUDGET_BITS else "above"
    out.append(f"macro bits: {in_macros} of {BUDGET_BITS}, {fit} the budget "
               "(reported, not judged)")
    if failures:
        for unit, path, depth, width, bits in failures:
            out.append(f"FAIL flop array outside the wrappers: {unit} "
                       f"{path.removeprefix('fol_top.')} {depth} x {width} "
                       f"= {bits} bits")
    else:
        out.append(f"flop arrays of {FLOP_ARRAY_LIMIT} bits or more outside "
                   "the wrappers: none")
    return total <= BUDGET_BITS and not failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--out", default="build/synth/ram_report.txt")
    args = parser.parse_args()
    workdir = os.path.dirname(os.path.abspath(args.out))
    os.makedirs(workdir, exist_ok=True)

    builds = [
        ("default build (fol.f)", "fol.f", [], "default"),
        ("lean build (fol_lean.f, FADE_EN=0, MAXSTAR_EN=0)", "fol_lean.f",
         ["FADE_EN=0", "MAXSTAR_EN=0"], "lean"),
    ]
    lines = ["RAM inventory"]
    passed = True
    for title, file_list, params, tag in builds:
        print(f"ram-report: elaborating the {title}", flush=True)
        netlist = elaborate(os.path.join(args.rtl, file_list), params,
                            workdir, tag)
        rows, failures = inventory(netlist)
        if not rows:
            sys.exit(f"ram-report: no RAM wrapper found in the {title}")
        passed &= report(title, rows, failures, lines)

    text = "\n".join(lines) + "\n"
    with open(args.out, "w") as handle:
        handle.write(text)
    print(text, end="")
    print(f"ram-report: {'PASS' if passed else 'FAIL'}, written to {args.out}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
