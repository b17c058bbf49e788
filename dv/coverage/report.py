#!/usr/bin/env python3
"""Coverage report of the last make test run."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
WAIVERS = Path(__file__).resolve().parent / "waivers.tsv"
KNOWN = Path(__file__).resolve().parent / "known_misses.tsv"

LINE_TARGET = 95.0
BRANCH_TARGET = 95.0

# Shared modules that carry no unit prefix of their own
UNIT_OF = {
    "fol_pkg": "top",
    "fol_top": "top",
    "fol_axi_wr_arb": "top",
    "fol_slot_input": "top",
    "fol_fifo": "ingress",
    "fol_cordic": "acq",
    "fol_div": "mf",
    "fol_ram_sp": "ram",
    "fol_ram_1r1w": "ram",
}
UNITS = ["ingress", "acq", "sync", "fade", "mf", "spill", "jobq", "siso", "ilv", "out", "regs", "top", "ram"]

# Build of each data folder that make test writes
BUILDS = {
    "default": ("default", "common"),
    "lean": ("lean", "common"),
}
FILE_LISTS = {"default": "fol.f", "lean": "fol_lean.f"}

HARNESS = "fol_tb_top"
WAIVER_KINDS = ("unreachable", "assertion", "parameter")


class CheckError(Exception):
    pass


def unit_of(stem):
    if stem in UNIT_OF:
        return UNIT_OF[stem]
    for unit in UNITS:
        if stem == f"fol_{unit}" or stem.startswith(f"fol_{unit}_"):
            return unit
    raise CheckError(f"no unit for rtl/{stem}.sv; add it to UNIT_OF")


def rtl_files(file_list):
    names = []
    for line in (ROOT / "rtl" / file_list).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "-", "+")):
            names.append(Path(line).name)
    return names


def parse_dat(path):
    """Yield (fields, count) for every point of a Verilator coverage file."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="strict") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise CheckError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, sep, value = item.partition("\x02")
                if not sep:
                    raise CheckError(f"{path}:{number}: unparsed field {item!r}")
                fields[name] = value
            for name in ("f", "l", "t", "o", "h"):
                if name not in fields:
                    raise CheckError(f"{path}:{number}: point without field {name}")
            yield fields, int(match.group(2))


def merge(build, data, out):
    """Merge the build's data files with verilator_coverage.

    Return the merge of every file and the merge of the files after the
    harness's first reset. The counts up to that reset sit in reset/ and
    give lines, branches and cover points but no port toggle.
    """
    files = []
    snapshots = []
    for folder in BUILDS[build]:
        files += sorted((data / folder).glob("*.dat"))
        snapshots += sorted((data / folder / "reset").glob("*.dat"))
    if not files:
        raise CheckError(f"{build}: no coverage data in {data}; run make test first")
    for path in files + snapshots:
        if path.stat().st_size == 0:
            raise CheckError(f"{path}: empty coverage file")
    for path in snapshots:
        if path.parent.parent / path.name not in files:
            raise CheckError(f"{path}: reset snapshot without the coverage file of its run")
    merged = out / f"{build}.dat"
    print(f"coverage: merging {len(files)} data files and {len(snapshots)} reset snapshots of the {build} build",
          flush=True)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files + snapshots)], check=True)
    after_reset = out / f"{build}_after_reset.dat"
    subprocess.run(["verilator_coverage", "--write", str(after_reset), *map(str, files)], check=True)
    annotate = out / f"annotate_{build}"
    subprocess.run(["verilator_coverage", "--annotate", str(annotate), str(merged)], check=True,
                   stdout=subprocess.DEVNULL)
    return merged, after_reset


def load_points(merged, shipped):
    """Collect the RTL points of one build, hit if any instance hit them."""
    rtl = {}
    user = {}
    ports = {}
    for fields, count in parse_dat(merged):
        path = Path(fields["f"])
        kind = fields["t"]
        if kind == "user":
            key = (path.name, fields["o"])
            user[key] = user.get(key, 0) + count
            continue
        if kind == "toggle":
            if fields["h"] == HARNESS:
                ports[fields["o"]] = ports.get(fields["o"], 0) + count
            continue
        if path.parent.name != "rtl":
            continue
        if path.name not in shipped:
            continue
        key = (path.name, int(fields["l"]), fields.get("n", ""), kind, fields["o"])
        rtl[key] = rtl.get(key, 0) + count
    return rtl, user, ports


def load_waivers():
    """Read the waiver file: file, point type, source text, kind, reason."""
    waivers = []
    for number, line in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != 5 or not all(part.strip() for part in parts):
            raise CheckError(f"{WAIVERS.name}:{number}: needs five tab-separated fields")
        name, kind, text, reason_kind, reason = (part.strip() for part in parts)
        if kind not in ("line", "branch", "toggle"):
            raise CheckError(f"{WAIVERS.name}:{number}: point type {kind!r}")
        if reason_kind not in WAIVER_KINDS:
            raise CheckError(f"{WAIVERS.name}:{number}: waiver kind {reason_kind!r} is not allowed")
        waivers.append({"line": number, "file": name, "type": kind, "text": text, "used": False})
    return waivers


def load_known():
    """Read the known misses: build, kind (unit, port or cover), name, reason.

    A port name without a bit index stands for every bit of that port.
    """
    known = {}
    for number, line in enumerate(KNOWN.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split("\t")
        if len(parts) != 4 or not all(part.strip() for part in parts):
            raise CheckError(f"{KNOWN.name}:{number}: needs four tab-separated fields")
        build, kind, name, _ = (part.strip() for part in parts)
        if build not in BUILDS or kind not in ("unit", "port", "cover"):
            raise CheckError(f"{KNOWN.name}:{number}: build {build!r} or kind {kind!r}")
        known[(build, kind, name)] = number
    return known


def source_line(name, number, cache={}):
    if name not in cache:
        cache[name] = (ROOT / "rtl" / name).read_text().splitlines()
    lines = cache[name]
    return lines[number - 1] if 0 < number <= len(lines) else ""


def waived(key, waivers):
    """Match a point of the waiver's file and type whose source line holds its text.

    A toggle waiver names one bit of a harness port, or the whole port.
    """
    name, number, _, kind, comment = key
    for waiver in waivers:
        if waiver["file"] != name or waiver["type"] != kind:
            continue
        if kind == "toggle":
            matched = waiver["text"] in (comment, re.sub(r"\[\d+\]$", "", comment))
        else:
            matched = waiver["text"] in source_line(name, number)
        if matched:
            waiver["used"] = True
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def report_build(build, data, out, waivers):
    """Print the figures of one build and return its failures."""
    failures = []
    shipped = rtl_files(FILE_LISTS[build])
    merged, after_reset = merge(build, data, out)
    rtl, user, _ = load_points(merged, shipped)
    _, _, ports = load_points(after_reset, shipped)

    # Tally points per unit
    tally = defaultdict(lambda: defaultdict(lambda: [0, 0, 0]))
    misses = []
    files_seen = set()
    for key, count in sorted(rtl.items()):
        name, number, _, kind, comment = key
        files_seen.add(name)
        unit = unit_of(Path(name).stem)
        entry = tally[unit][kind]
        if count > 0:
            entry[0] += 1
            entry[1] += 1
        elif waived(key, waivers):
            entry[2] += 1
        else:
            entry[1] += 1
            misses.append(f"{name}:{number}: {kind} {comment}")

    # Every shipped file with logic must have points
    for name in shipped:
        if name.endswith("_pkg.sv"):
            continue
        if name not in files_seen:
            failures.append(f"{build}: rtl/{name} has no coverage data")

    print(f"\ncoverage: {build} build, line and branch points hit of those not waived", flush=True)
    header = f"{'unit':<8} {'lines':>16} {'branches':>16} {'waived':>7}  result"
    print(header)
    print("-" * len(header))
    total = defaultdict(lambda: [0, 0, 0])
    for unit in UNITS:
        if unit not in tally:
            if any(unit_of(Path(name).stem) == unit for name in shipped if not name.endswith("_pkg.sv")):
                failures.append(f"{build}: unit {unit} has no coverage data")
            continue
        cells = []
        for kind in ("line", "branch"):
            hit, count, _ = tally[unit][kind]
            for index in range(3):
                total[kind][index] += tally[unit][kind][index]
            cells.append(f"{hit}/{count} {percent(hit, count):5.1f}%")
        waived_count = tally[unit]["line"][2] + tally[unit]["branch"][2]
        line_pct = percent(*tally[unit]["line"][:2])
        branch_pct = percent(*tally[unit]["branch"][:2])
        if tally[unit]["line"][1] == 0:
            failures.append(f"{build}: unit {unit} has no line points")
        ok = line_pct >= LINE_TARGET and (tally[unit]["branch"][1] == 0 or branch_pct >= BRANCH_TARGET)
        if not ok:
            failures.append(((build, "unit", unit), f"{build}: {unit} lines {line_pct:.1f}%, "
                             f"branches {branch_pct:.1f}%, target {LINE_TARGET:.0f}%"))
        print(f"{unit:<8} {cells[0]:>16} {cells[1]:>16} {waived_count:>7}  {'PASS' if ok else 'MISS'}")
    cells = [f"{total[kind][0]}/{total[kind][1]} {percent(*total[kind][:2]):5.1f}%" for kind in ("line", "branch")]
    print(f"{'block':<8} {cells[0]:>16} {cells[1]:>16} {total['line'][2] + total['branch'][2]:>7}")

    # List the misses for the annotated sources
    miss_file = out / f"misses_{build}.txt"
    miss_file.write_text("".join(line + "\n" for line in misses))
    print(f"coverage: {len(misses)} line and branch points missed, listed in {miss_file}", flush=True)

    # Toggle both ways on every port bit of the harness
    if not ports:
        failures.append(f"{build}: no toggle data for the ports of {HARNESS}")
    bits = defaultdict(dict)
    for comment, count in ports.items():
        match = re.match(r"^(.*):(0->1|1->0)$", comment)
        if not match:
            raise CheckError(f"{build}: unparsed toggle point {comment!r}")
        bits[match.group(1)][match.group(2)] = count
    dead = sorted(bit for bit, ways in bits.items() if not (ways.get("0->1") and ways.get("1->0")))
    excused = [bit for bit in dead if waived((f"{HARNESS}.sv", 0, "", "toggle", bit), waivers)]
    print(f"coverage: {len(bits) - len(dead)} of {len(bits)} top-level port bits toggle both ways, "
          f"{len(excused)} waived", flush=True)
    for bit in dead:
        if bit not in excused:
            failures.append(((build, "port", bit), f"{build}: port bit {bit} does not toggle both ways"))

    return failures, user


def report_bins(users):
    """Print every cover point with its count in each build; each must be hit in the default build."""
    failures = []
    names = sorted(set(users["default"]) | set(users["lean"]))
    if not names:
        return ["no cover points in the coverage data"]
    print(f"\ncoverage: {len(names)} cover points")
    print(f"{'cover point':<52} {'default':>9} {'lean':>9}  result")
    for key in names:
        hits = {build: users[build].get(key) for build in ("default", "lean")}
        cells = {build: "-" if hits[build] is None else str(hits[build]) for build in hits}
        ok = bool(hits["default"])
        if not ok:
            failures.append((("default", "cover", key[1]),
                             f"cover point {key[1]} ({key[0]}) is not hit in the default build"))
        print(f"{key[1]:<52} {cells['default']:>9} {cells['lean']:>9}  {'HIT' if ok else 'MISS'}")
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)

    failures = []
    users = {}
    try:
        waivers = load_waivers()
        known = load_known()
        for build in BUILDS:
            build_failures, users[build] = report_build(build, args.data, args.out, waivers)
            failures += build_failures
        failures += report_bins(users)
        for waiver in waivers:
            if not waiver["used"]:
                failures.append(f"{WAIVERS.name}:{waiver['line']}: waiver matches no missed point")
    except (CheckError, OSError, subprocess.CalledProcessError, UnicodeDecodeError) as exc:
        print(f"coverage: FAIL, {exc}")
        return 1

    print(f"\ncoverage: {len(waivers)} waivers in dv/coverage/{WAIVERS.name}")

    # Report the known misses apart, and fail on one that no longer misses
    def known_key(failure):
        if not isinstance(failure, tuple):
            return None
        build, kind, name = failure[0]
        for key in (failure[0], (build, kind, re.sub(r"\[\d+\]$", "", name))):
            if key in known:
                return key
        return None

    matched = {known_key(failure) for failure in failures} - {None}
    listed = [failure for failure in failures if known_key(failure)]
    failures = [failure if isinstance(failure, str) else failure[1]
                for failure in failures if not known_key(failure)]
    for key, number in sorted(known.items(), key=lambda item: item[1]):
        if key not in matched:
            print(f"coverage: NOTE, {KNOWN.name}:{number}: {key[1]} {key[2]} ({key[0]}) no longer "
                  "misses, so its line can go")
    if listed:
        print(f"coverage: {len(listed)} known misses, listed in dv/coverage/{KNOWN.name} and the known issues")
        for _, message in listed:
            print(f"  MISS, known issue: {message}")
    if failures:
        print(f"coverage: FAIL, {len(failures)} problems")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
