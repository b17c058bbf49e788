"""Load test: generate, build, simulate and check one case."""

import fcntl
import os
import subprocess
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import check  # noqa: E402
import gen  # noqa: E402

ROOT = gen.ROOT
BUILD = Path(os.environ.get("FOL_BUILD_DIR", ROOT / "build")).resolve() / "load"
BENCH = ["fol_load_mem.sv", "fol_load_source.sv", "fol_load_apb.sv", "fol_load_tb.sv"]
MACRO_MODELS = ROOT / "dv" / "tests" / "ram" / "fol_tb_macros.sv"
VERILATOR_ARGS = [
    "--binary", "--assert", "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-UNUSEDSIGNAL", "-Wno-UNUSEDPARAM", "-Wno-DECLFILENAME",
    "-O3", "-MAKEFLAGS", "OPT_FAST=-O2",
]


def rtl_sources(file_list="fol.f"):
    names = []
    for line in (ROOT / "rtl" / file_list).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "-", "+")):
            names.append(str(ROOT / line))
    return names


def build(jobs, lean=False, macros=False):
    """Verilate the bench once per build folder; make skips an up-to-date model.

    lean sets FADE_EN and MAXSTAR_EN to 0, and macros maps the RAM wrappers
    to the macro models as in synthesis.
    """
    obj = BUILD / ("obj" + ("_lean" if lean else "") + ("_macros" if macros else ""))
    obj.mkdir(parents=True, exist_ok=True)
    sources = rtl_sources("fol_lean.f" if lean else "fol.f") + [str(ROOT / "dv" / "load" / f) for f in BENCH]
    options = ["-GFADE_EN=0", "-GMAXSTAR_EN=0"] if lean else []
    if macros:
        sources.append(str(MACRO_MODELS))
        options += ["-DFOL_ASAP7_MACROS", "-Wno-MULTITOP"]
    command = ["verilator", *VERILATOR_ARGS, *options, "-j", str(jobs), "--Mdir", str(obj), "-o", "Vfol_load_tb",
               "--top-module", "fol_load_tb", *sources]
    started = time.time()
    print(f"load: building the bench in {obj}", flush=True)
    with open(obj / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode:
        sys.stdout.write(result.stdout[-4000:] + result.stderr[-4000:])
        raise SystemExit("load: verilator failed")
    print(f"load: bench built in {time.time() - started:.0f} s", flush=True)
    return obj / "Vfol_load_tb"


def simulate(binary, run_dir, expected):
    command = [str(binary), f"+stim={run_dir / 'stimulus.txt'}", f"+apb={run_dir / 'apb.txt'}",
               f"+log={run_dir / 'events.log'}", f"+dump={run_dir / 'dump.txt'}",
               f"+spacing={gen.SAMPLE_CYCLES}", f"+max_cycles={expected['max_cycles']}",
               "+verilator+rand+reset+2", "+verilator+seed+1"]
    started = time.time()
    print(f"load: simulating {expected['samples']} samples", flush=True)
    with open(run_dir / "sim.log", "w") as out:
        process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        for line in process.stdout:
            out.write(line)
            if line.startswith("load:") or "Error" in line or "Assertion" in line:
                print(line.rstrip(), flush=True)
        process.wait()
    print(f"load: simulation took {time.time() - started:.0f} s, exit {process.returncode}", flush=True)
    return process.returncode


def run(case, mode=None, workers=None, case_path=gen.CASES, macros=False):
    """Run one case of a case file and return (failures, report).

    A case that turns off fade compensation and the max* table runs on the
    lean build of the bench.
    """
    mode = mode or ("mixed" if case.startswith("mixed") else "full")
    workers = workers or min(8, os.cpu_count() or 2)
    run_dir = BUILD / (f"{case}_macros" if macros else case)
    started = time.time()
    expected = gen.generate(case, run_dir, workers, case_path)
    settings = gen.load_case(case, case_path)
    features = (settings.get("fade_en", True), settings.get("maxstar_en", True))
    if features[0] != features[1]:
        raise SystemExit(f"load: case [{case}] turns off only one of fade_en and maxstar_en, and no bench build has that")
    lean = not features[0]
    binary = build(workers, lean=lean, macros=macros)
    for stale in ("events.log", "dump.txt"):
        (run_dir / stale).unlink(missing_ok=True)
    code = simulate(binary, run_dir, expected)
    failures, report = check.check(run_dir, mode)
    if code:
        failures.insert(0, f"the simulation exited with {code}, see {run_dir / 'sim.log'}")
    report.append(f"run time {time.time() - started:.0f} s")
    return failures, report


def main():
    import argparse

    parser = argparse.ArgumentParser()
    parser.add_argument("case", help="case name in dv/tests/cases/load.toml")
    parser.add_argument("--cases", default=gen.CASES, help="case file")
    parser.add_argument("--workers", type=int)
    parser.add_argument("--macros", action="store_true", help="map the RAM wrappers to the macro models")
    args = parser.parse_args()
    failures, report = run(args.case, workers=args.workers, case_path=args.cases, macros=args.macros)
    for line in report:
        print(f"load: {line}")
    for line in failures[:40]:
        print(f"load: FAIL {line}")
    if len(failures) > 40:
        print(f"load: ... {len(failures) - 40} more failures")
    print(f"load: {args.case} {'FAILED' if failures else 'passed'}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
