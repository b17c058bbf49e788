#!/usr/bin/env python3
"""Mutation testing: draw RTL lines once, then run each mutant against its test."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
BUILD = ROOT / "build" / "mutants"
SEED_FILE = BUILD / "draw.seed"
SEED_TEXT = b"foligno-rx mutant draw"

TABLE_NOTE = (
    "# Deliberate test bugs. Each row is a one-line fault applied to a copy of rtl/ "
    "and run against the named test; none of them is ever applied to the product."
)
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "in_ci", "known"]

# Units and the test that must catch a fault in them
UNIT_TESTS = {
    "fol_ingress": "dv/tests/ingress",
    "fol_acq": "dv/tests/acq",
    "fol_sync": "dv/tests/sync",
    "fol_fade": "dv/tests/fade",
    "fol_mf": "dv/tests/mf",
    "fol_spill": "dv/tests/spill",
    "fol_jobq": "dv/tests/jobq",
    "fol_siso": "dv/tests/siso",
    "fol_ilv": "dv/tests/ilv",
    "fol_out": "dv/tests/out",
    "fol_regs": "dv/tests/regs",
}

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?=[\w(])", ""),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<![<>])<<(?![<=])", ">>"),
    (r"(?<![<>])>>(?![>=])", "<<"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|done|start|last|full|empty|count|ptr|pend|abort|"
    r"grant|owner|req|\bif\b|case|_en\b|wr_en|rd_en|slot|mode|hold|idle"
)
SKIP = re.compile(
    r"^\s*(//|`|assert|assume|cover|input|output|import|module|endmodule|"
    r"parameter|localparam|typedef|logic|end|begin|else\s*$)"
)


def unit_of(path):
    """Return the unit a file belongs to, or None for shared files."""
    name = path.stem
    for unit in sorted(UNIT_TESTS, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return None


def candidate_lines():
    """List mutable lines of unit RTL, outside assertions."""
    lines = []
    for path in sorted((ROOT / "rtl").glob("fol_*.sv")):
        unit = unit_of(path)
        if unit is None or path.stem.endswith("_pkg"):
            continue
        in_checks = False
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if text.startswith("`ifndef SYNTHESIS"):
                in_checks = True
            if in_checks:
                if text.startswith("`endif"):
                    in_checks = False
                continue
            if SKIP.match(text) or "$" in text:
                continue
            if any(re.search(op, text) for op, _ in OPERATORS):
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                lines.append((unit, kind, path.relative_to(ROOT).as_posix(), number, text))
    return lines


def write_seed():
    """Write shuf's random source, a SHA-256 chain from a fixed text."""
    block = SEED_TEXT
    data = bytearray()
    while len(data) < 1 << 16:
        block = hashlib.sha256(block).digest()
        data += block
    BUILD.mkdir(parents=True, exist_ok=True)
    SEED_FILE.write_bytes(bytes(data))


def shuf(items, count):
    """Draw count items with shuf and the fixed random source."""
    if not items:
        return []
    write_seed()
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={SEED_FILE}"],
        input=text,
        capture_output=True,
        text=True,
        check=True,
    )
    return [items[int(token)] for token in result.stdout.split()]


def mutate(text, salt):
    """Apply one operator to the line; salt picks among those that match."""
    matching = [(op, new) for op, new in OPERATORS if re.search(op, text)]
    op, new = matching[salt % len(matching)]
    return re.sub(op, new, text, count=1)


def read_table():
    if not TABLE.exists():
        return []
    rows = [line for line in TABLE.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write(TABLE_NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    """Add rows: half control lines, half data lines, never a line twice."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [item for item in candidate_lines() if (item[2], str(item[3])) not in taken]
    control = [item for item in pool if item[1] == "control"]
    data = [item for item in pool if item[1] == "data"]
    # Replace a gone row with one of its own kind to keep the halves even
    if args.kind == "control":
        picked = shuf(control, args.count)
    elif args.kind == "data":
        picked = shuf(data, args.count)
    else:
        half = args.count // 2
        picked = shuf(control, half) + shuf(data, args.count - half)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for offset, (unit, kind, file, number, text) in enumerate(picked):
        new = mutate(text, next_id + offset)
        rows.append(
            {
                "id": f"M{next_id + offset:02d}",
                "unit": unit,
                "kind": kind,
                "file": file,
                "line": str(number),
                "old": text.strip(),
                "new": new.strip(),
                "test": UNIT_TESTS[unit],
                "in_ci": "no",
            }
        )
    write_table(rows)
    print(f"mutants: table has {len(rows)} rows, {len(picked)} drawn now")


def relocate(args):
    """Follow each row's line to where an edit moved it; report lines that are gone."""
    rows = read_table()
    gone = []
    moved = 0
    for row in rows:
        # Search the row's file first, then the other files of its unit
        unit_files = sorted((ROOT / "rtl").glob(row["unit"] + "*.sv"))
        first = ROOT / row["file"]
        files = ([first] if first.exists() else []) + [path for path in unit_files if path != first]
        found = None
        for path in files:
            texts = [text.strip() for text in path.read_text().splitlines()]
            hits = [number for number, text in enumerate(texts, start=1) if text == row["old"]]
            if len(hits) == 1:
                found = (path.relative_to(ROOT).as_posix(), str(hits[0]))
                break
            if len(hits) > 1:
                # Take the occurrence nearest the recorded line in its own file
                target = int(row["line"])
                nearest = min(hits, key=lambda number: abs(number - target))
                found = (path.relative_to(ROOT).as_posix(), str(nearest))
                break
        if found is None:
            gone.append(row["id"])
            continue
        if (row["file"], row["line"]) != found:
            print(f"{row['id']} moved from {row['file']}:{row['line']} to {found[0]}:{found[1]}")
            row["file"], row["line"] = found
            moved += 1
    write_table(rows)
    for ident in gone:
        print(f"{ident} line gone")
    print(f"mutants: {moved} rows moved, {len(gone)} lines gone")
    return 1 if gone else 0


def run_one(row, python):
    """Apply one mutant to a copy of rtl/ and run its test; return the verdict."""
    work = BUILD / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / "rtl" / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row["id"], "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    env = dict(os.environ, FOL_RTL_DIR=str(work / "rtl"), FOL_BUILD_DIR=str(work / "build"))
    log = work / "test.log"
    with log.open("w") as handle:
        result = subprocess.run(
            [python, "-m", "pytest", "-q", "-x", row["test"]],
            cwd=ROOT,
            env=env,
            stdout=handle,
            stderr=subprocess.STDOUT,
            timeout=1800,
        )
    text = log.read_text()
    if result.returncode == 0:
        return row["id"], "survived"

    # A build that never finished is no kill; a failed test, assertion or
    # watchdog after a finished build is
    if text.count("runner: building") > text.count("runner: built"):
        return row["id"], "build error"
    return row["id"], "killed"


def run(args):
    rows = [row for row in read_table() if args.all or row["in_ci"] == "yes"]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        print("mutants: no row is enabled for this run")
        return 1
    print(f"mutants: running {len(rows)} mutants", flush=True)
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = dict(pool.map(lambda row: run_one(row, args.python), rows))
    failed = 0
    known = 0
    for row in rows:
        verdict = verdicts[row["id"]]
        note = row.get("known") or ""
        print(f"{row['id']} {row['file']}:{row['line']} {verdict}" + (f" ({note})" if note else ""))
        if verdict == "killed":
            continue
        if note and verdict == "survived":
            known += 1
        else:
            failed += 1
    killed = sum(1 for verdict in verdicts.values() if verdict == "killed")
    print(f"mutants: {killed} killed, {known} known survivors listed in the table")
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="add drawn rows to the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--kind", choices=["control", "data", "both"], default="both")
    sub.add_parser("relocate", help="follow rows whose lines an edit moved")
    run_parser = sub.add_parser("run", help="run the mutants enabled for CI")
    run_parser.add_argument("--all", action="store_true", help="run every row")
    run_parser.add_argument("--only", nargs="*", help="row ids to run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--python", default=sys.executable)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "relocate":
        return relocate(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
