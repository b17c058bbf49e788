"""Build and run one cocotb test module on Verilator."""

import fcntl
import os
import re
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("FOL_BUILD_DIR", ROOT / "build")).resolve()
RTL = ROOT / "rtl"

# A mutant run points FOL_RTL_DIR at a patched copy of rtl/
RTL_OVERRIDE = os.environ.get("FOL_RTL_DIR")

# Assertion modules bound into units from outside rtl/
SVA = ROOT / "dv" / "sva"

# make test sets this folder, and every simulation then writes its line,
# branch, toggle and cover-point counts there for make coverage
COVERAGE_DIR = os.environ.get("FOL_COVERAGE_DIR")
# Split functions, because the one that registers the top level's coverage
# points otherwise takes g++ about 8 CPU minutes at -O2 instead of 30 s
COVERAGE_ARGS = ["--coverage-line", "--coverage-user", "--output-split-cfuncs", "1000"]

# Toggle coverage is counted on the ports of the top-level harness only.
# Toggle points on every signal of the block (about 38,000 bits) made its
# simulation 2.1 to 2.4 times slower, and make coverage reads none of them.
TOGGLE_HARNESS = "fol_tb_top"
# The harness writes the counts up to its first reset apart through this
# DPI-C function, and make coverage takes no port toggle from them
RESET_SNAPSHOT = ROOT / "dv" / "tb" / "fol_tb_reset.cpp"

# A signal declaration without an initializer, which holds no line or branch point
DECLARATION = re.compile(r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|(\w+::)?\w+_[te])\b[^=?']*$")


class ModelOutcomeMiss(AssertionError):
    """The design matched the model in every check, and only the model's own outcome misses the test's requirement.

    A cocotb test raises it for such a verdict, and run() raises it again
    when it is the only failure of the simulation, so that an expected
    failure can name it and still fail on any other.
    """


def failure_types(results_xml):
    """Exception type and message of every failed test case of a cocotb results file."""
    failures = []
    for case in ElementTree.parse(results_xml).getroot().iter("testcase"):
        for failure in list(case.iter("failure")) + list(case.iter("error")):
            failures.append((case.get("name"), failure.get("type", ""), failure.get("message", "")))
    return failures


# Parameters that tell the lean build from the default one
BUILD_PARAMETERS = ("FADE_EN", "MAXSTAR_EN")

VERILATOR_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-UNUSEDSIGNAL",
    "-Wno-UNUSEDPARAM",
    "-Wno-DECLFILENAME",
    "-O2",
]


def rtl_files(file_list="fol.f"):
    """Return the sources named in an rtl/ file list, in order."""
    names = []
    for line in (ROOT / "rtl" / file_list).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "-", "+")):
            names.append(ROOT / line)
    return names


def sva_binds(sources):
    """Assertion (_sva) and cover (_cov) bind files of dv/sva/ whose unit is among the sources."""
    units = {Path(source).stem for source in sources}
    binds = []
    for path in sorted(SVA.glob("*.sv")):
        unit, _, kind = path.stem.rpartition("_")
        if kind in ("sva", "cov") and unit in units:
            binds.append(path)
    return binds


def toggle_control(build_dir, sources):
    """Write the control file that turns coverage off on the declarations outside the harness.

    Verilator takes a signal's toggle coverage from the line that declares
    it, so switching coverage off on those lines leaves every line, branch
    and cover point in place. The file is rewritten only when it changes, to
    keep the build up to date.
    """
    lines = ["`verilator_config"]
    for source in sources:
        path = Path(source)
        if path.stem == TOGGLE_HARNESS:
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if DECLARATION.match(text):
                lines.append(f'coverage_off -file "*/{path.name}" -lines {number}')
    control = build_dir / "toggle_ports.vlt"
    text = "\n".join(lines) + "\n"
    if not control.exists() or control.read_text() != text:
        control.write_text(text)
    return control


def _redirect(source):
    """Map a file under rtl/ to the mutant copy when one is active."""
    path = Path(source).resolve()
    if RTL_OVERRIDE and path.is_relative_to(RTL):
        return Path(RTL_OVERRIDE) / path.relative_to(RTL)
    return path


# Verilator options of the port-only builds of fol_tb_top. The runner of
# cocotb makes every signal public, and the later --no-public-flat-rw takes
# that back. The generated C++ is compiled with -O2 instead of the -Os of
# Verilator, which simulates about 1.5 times faster for a build of about the
# same time.
PORTS_ONLY_ARGS = ["--no-public-flat-rw", str(ROOT / "dv" / "tb" / "fol_tb_top.vlt"), "-CFLAGS", "-O2"]


def coverage_build(toplevel, sources, parameters):
    """Name the product build that a simulation's coverage counts for.

    A testbench whose top carries the build parameters counts for the build
    they select. Any other testbench runs the same RTL in both builds.
    """
    if any(str(parameters.get(name, 1)) == "0" for name in BUILD_PARAMETERS):
        return "lean"
    for source in sources:
        path = Path(source)
        if path.stem == toplevel:
            text = path.read_text()
            if any(f"parameter bit {name}" in text for name in BUILD_PARAMETERS):
                return "default"
    return "common"


_coverage_runs = 0


def coverage_plusargs(toplevel, sources, parameters, build_name, test_module, testcase):
    """Return the plusarg that names this simulation's own coverage file."""
    global _coverage_runs
    _coverage_runs += 1
    folder = Path(COVERAGE_DIR).resolve() / coverage_build(toplevel, sources, parameters)
    folder.mkdir(parents=True, exist_ok=True)
    # A list of test cases is named by its first one
    cases = [testcase] if isinstance(testcase, str) else list(testcase or ["all"])
    stem = "-".join([build_name.replace("/", "_"), test_module, cases[0], str(os.getpid()), str(_coverage_runs)])
    (folder / "reset").mkdir(exist_ok=True)
    return [f"+verilator+coverage+file+{folder / stem}.dat"]


def reset_snapshot(plusargs):
    """Path of the harness's coverage snapshot of its first reset, from the coverage plusarg."""
    prefix = "+verilator+coverage+file+"
    path = Path(next(arg for arg in plusargs if arg.startswith(prefix)).removeprefix(prefix))
    return path.parent / "reset" / path.name


def run(
    toplevel,
    sources,
    test_module,
    test_dir,
    build_name,
    parameters=None,
    testcase=None,
    seed=1,
    extra_env=None,
    extra_args=None,
    coverage=True,
):
    """Build toplevel into build/<build_name> and run test_module against it.

    With coverage False the simulation counts no coverage, even in make test.
    """
    # A mutant run may name the one case (module.case) that kills its mutant
    only = os.environ.get("FOL_TESTCASE", "")
    if only.rpartition(".")[0] == test_module:
        testcase = [only.rpartition(".")[2]]

    counted = bool(COVERAGE_DIR) and coverage
    build_dir = BUILD / "cov" / build_name if counted else BUILD / build_name
    build_args = VERILATOR_ARGS + list(extra_args or [])
    if toplevel == TOGGLE_HARNESS:
        build_args.append(str(RESET_SNAPSHOT))
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]

    # A copy that holds several mutants behind a select runs the one named
    if os.environ.get("FOL_MUTANT"):
        plusargs.append(f"+fol_mutant={int(os.environ['FOL_MUTANT'])}")
    if counted:
        build_args += COVERAGE_ARGS
        plusargs += coverage_plusargs(toplevel, sources, parameters or {}, build_name, test_module, testcase)
    runner = get_runner("verilator")
    print(f"runner: building {toplevel} in {build_dir}", flush=True)
    build_sources = [str(_redirect(s)) for s in sources] + [str(s) for s in sva_binds(sources)]
    build_start = time.monotonic()

    # Serialize builds of one folder, because pytest-xdist may run several
    # tests of the same build at once; the later ones find it up to date
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / ".build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if counted and toplevel == TOGGLE_HARNESS:
            build_args += ["--coverage-toggle", str(toggle_control(build_dir, build_sources))]
        runner.build(
            sources=build_sources,
            hdl_toplevel=toplevel,
            build_dir=str(build_dir),
            parameters=parameters or {},
            build_args=build_args,
            timescale=("1ns", "1ps"),
        )
    print(f"runner: built {toplevel} in {time.monotonic() - build_start:.0f} s", flush=True)
    env = {"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(test_dir)])}

    # Rewrite the assertions of the testbench's own modules only. By default
    # cocotb rewrites every module it imports, NumPy and SciPy included, which
    # recompiles them from source in each simulation when bytecode is not
    # written (PYTHONDONTWRITEBYTECODE) and took about 12 s a start.
    env["COCOTB_REWRITE_ASSERTION_FILES"] = f"{ROOT / 'dv'}{os.sep}*.py"
    env.update(extra_env or {})
    print(f"running {test_module} on {toplevel} in {build_dir}", flush=True)
    # Keep the results file in the build folder, one per process, so parallel
    # and mutant runs never read each other's verdicts
    results_xml = build_dir / f"results-{os.getpid()}-{test_module}.xml"
    results_xml.unlink(missing_ok=True)

    # The cocotb runner exits under pytest when a test fails, so read its results file here
    exit_code = 0
    try:
        runner.test(
            results_xml=str(results_xml),
            test_module=test_module,
            hdl_toplevel=toplevel,
            build_dir=str(build_dir),
            test_dir=str(test_dir),
            testcase=testcase,
            seed=seed,
            plusargs=plusargs,
            extra_env=env,
        )
    except SystemExit as exc:
        exit_code = exc.code
        if not results_xml.exists():
            raise AssertionError(f"{test_module}: the simulation exited with {exit_code} and left no results") from exc
    # A harness run that never reset would count its random initial state as port toggles
    if counted and toplevel == TOGGLE_HARNESS and not reset_snapshot(plusargs).exists():
        raise AssertionError(f"{test_module}: no coverage snapshot of the first reset at {reset_snapshot(plusargs)}")
    total, failed = get_results(results_xml)
    print(f"{test_module}: {total - failed} of {total} cocotb tests passed", flush=True)
    assert total > 0, f"{test_module} ran no test"
    assert failed or not exit_code, f"{test_module}: the simulation exited with {exit_code}"
    if not failed:
        return

    # Tell a miss of the model's own outcome from every other failure
    failures = failure_types(results_xml)
    for name, kind, message in failures:
        print(f"{test_module}.{name}: {kind}: {message[:2000]}", flush=True)
    summary = f"{test_module}: {failed} of {total} cocotb tests failed"
    if failures and len(failures) == failed and all(kind == ModelOutcomeMiss.__name__ for _, kind, _ in failures):
        raise ModelOutcomeMiss(f"{summary}, each only on the model's own outcome")
    raise AssertionError(summary)
