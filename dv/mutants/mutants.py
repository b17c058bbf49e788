#!/usr/bin/env python3
"""Mutation testing: draw RTL lines once, then run each mutant against its tests."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from collections import Counter
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
REMOVED = ROOT / "dv" / "mutants" / "removed.tsv"
BUILD = Path(os.environ.get("FOL_MUTANT_DIR", ROOT / "build" / "mutants")).resolve()
RESULTS = BUILD / "results.tsv"
CAMPAIGN = BUILD / "campaign.tsv"
SEED_TEXT = "foligno-rx mutant draw"

TABLE_NOTE = (
    "# Deliberate test bugs. Each row is a one-line fault applied to a copy of rtl/ "
    "and run against the named test and cocotb case; none of them is ever applied to the product."
)
COLUMNS = ["id", "unit", "kind", "operator", "file", "line", "old", "new", "test", "case", "known"]
REMOVED_NOTE = "# Rows that left mutants.tsv, with the reason. A row leaves only if it does not build or its line is gone."
REMOVED_COLUMNS = ["id", "unit", "file", "line", "old", "new", "reason"]

# Unit of each RTL file, by prefix; files of no unit are drawn as their own unit
UNITS = [
    "fol_ingress",
    "fol_acq",
    "fol_sync",
    "fol_fade",
    "fol_mf",
    "fol_spill",
    "fol_jobq",
    "fol_siso",
    "fol_ilv",
    "fol_out",
    "fol_regs",
]

# Units whose lines are drawn later, because their RTL is being reworked
LATER_UNITS = ["fol_acq", "fol_sync", "fol_fade", "fol_mf", "fol_cordic"]

# First stage: the tests of the unit itself, fast ones first
UNIT_TESTS = {
    "fol_ingress": ["dv/tests/ingress/test_ingress.py::test_ingress[5]", "dv/tests/ingress"],
    "fol_acq": ["dv/tests/acq"],
    "fol_sync": ["dv/tests/sync"],
    "fol_fade": ["dv/tests/fade"],
    "fol_mf": ["dv/tests/mf/test_div.py", "dv/tests/mf"],
    "fol_spill": ["dv/tests/spill"],
    "fol_jobq": ["dv/tests/jobq"],
    # The whole test_siso comes first although it is the longest node,
    # because its first case is the shortest, and CI runs only that case
    "fol_siso": ["dv/tests/siso"],
    "fol_ilv": ["dv/tests/ilv"],
    "fol_out": ["dv/tests/out"],
    "fol_regs": ["dv/tests/regs/test_regs_unit.py"],
    "fol_fifo": ["dv/tests/lib", "dv/tests/ingress/test_ingress.py::test_ingress[5]", "dv/tests/ingress"],
    "fol_div": ["dv/tests/mf/test_div.py"],
    "fol_cordic": ["dv/tests/acq"],
    "fol_slot_input": ["dv/tests/sync", "dv/tests/fade", "dv/tests/mf", "dv/tests/acq"],
    "fol_ram_sp": ["dv/tests/ingress/test_ingress.py::test_ingress[5]", "dv/tests/ingress", "dv/tests/jobq", "dv/tests/spill"],
    "fol_ram_1r1w": ["dv/tests/jobq", "dv/tests/ilv", "dv/tests/siso"],
    "fol_axi_wr_arb": [],
    "fol_top": [],
}

# Second stage, for survivors of the first: top-level tests in the full build
TOP = "dv/tests/top/"
TOP_INTERLEAVED = TOP + "test_top.py::test_top[interleaved_channels]"
TOP_DATA = [TOP_INTERLEAVED, TOP + "test_decode_stop.py::test_decode_stop[early_stop_and_limit]"]
TOP_MEMORY = [
    TOP_INTERLEAVED,
    TOP + "test_top.py::test_top[spill_slverr]",
    TOP + "test_axi_errors.py::test_axi_errors[axi_error_responses]",
]
TOP_AWGN = TOP + "test_frontend.py::test_frontend[interleaved_awgn]"
TOP_ACQUISITION = [
    TOP_INTERLEAVED,
    TOP_AWGN,
    TOP + "test_frontend.py::test_frontend[false_alarm]",
    TOP + "test_acquisition.py::test_acquisition[guard_range_edges]",
    TOP + "test_acquisition.py::test_acquisition[false_candidate_near]",
    TOP + "test_link_top.py::test_link_top[acquisition_edges]",
]
TOP_TESTS = {
    "fol_ingress": [TOP_INTERLEAVED, TOP + "test_resets.py::test_resets[channel_reset_in_burst]"],
    "fol_acq": TOP_ACQUISITION,
    "fol_cordic": TOP_ACQUISITION,
    "fol_slot_input": TOP_ACQUISITION,
    "fol_sync": [
        TOP_INTERLEAVED,
        TOP_AWGN,
        TOP + "test_link_top.py::test_link_top[acquisition_edges]",
        TOP + "test_link_top.py::test_link_top[doppler_rate_max]",
    ],
    "fol_fade": [TOP_INTERLEAVED, TOP_AWGN, TOP + "test_link_top.py::test_link_top[clarke_faded]"],
    "fol_mf": [TOP_INTERLEAVED, TOP_AWGN, TOP + "test_frontend.py::test_frontend[llr_saturation]"],
    "fol_spill": TOP_MEMORY,
    "fol_jobq": TOP_DATA + [TOP + "test_resets.py::test_resets[channel_reset_in_decoder]"],
    "fol_siso": TOP_DATA,
    "fol_ilv": TOP_DATA,
    "fol_out": TOP_MEMORY,
    "fol_regs": [
        "dv/tests/regs/test_regs_top.py::test_regs_top",
        TOP + "test_top.py::test_top[profile_commit]",
        "dv/tests/regs/test_regs_top.py::test_regs_top_commit",
    ],
    "fol_fifo": [TOP_INTERLEAVED],
    "fol_ram_sp": [TOP_INTERLEAVED],
    "fol_ram_1r1w": TOP_DATA,
    "fol_axi_wr_arb": TOP_MEMORY,
    "fol_top": TOP_MEMORY + [TOP + "test_resets.py::test_resets[channel_reset_in_decoder]"],
}

# Operator kinds, in the order a tie between them is broken
KINDS = ["relational", "logical", "arithmetic", "constant", "condition", "select", "dropped"]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|done|start|last|full|empty|count|ptr|pend|abort|"
    r"grant|owner|req|\bif\b|case|_en\b|wr_en|rd_en|slot|mode|hold|idle"
)

# Lines that hold no logic of their own
STRUCTURE = re.compile(
    r"^\s*(//|`|assert|assume|cover|input|output|inout|import|module|endmodule|"
    r"parameter|localparam|typedef|logic|bit\b|int\b|genvar|function|endfunction|"
    r"always_ff|always_comb|always_latch|initial|generate|endgenerate|"
    r"end\b|begin\b|endcase|else\s*(begin)?\s*$|\)\s*;|\);|\(|\)|#\(|[a-z_]+_t\s+\w)"
)
SYSTEM_TASK = re.compile(r"\$(display|error|fatal|finish|info|warning|write|stop)")

TOKEN = re.compile(
    r"(?P<ws>\s+)"
    r"|(?P<num>\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|\d+|'[01xXzZ](?!\w))"
    r"|(?P<id>[A-Za-z_][\w$]*|\$\w+)"
    r"|(?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|->|::|\+:|-:|\+\+|--|\+=|-=|\*\*|[-+*/%&|^~!<>=?:;,.()\[\]{}#@'])"
    r"|(?P<other>.)"
)


def unit_of(path):
    """Return the unit of an RTL file."""
    name = Path(path).stem
    for unit in sorted(UNITS, key=len, reverse=True):
        if name == unit or name.startswith(unit + "_"):
            return unit
    return name


def tokens_of(code):
    """Split a line of code into (kind, text, start) tokens, spaces left out."""
    result = []
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        if kind != "ws":
            result.append((kind, match.group(), match.start()))
    return result


def strip_comment(text):
    cut = text.find("//")
    return text if cut < 0 else text[:cut]


def operand_end(token):
    """True if a token can end an operand, so that the next operator is binary."""
    kind, text, _ = token
    return kind in ("id", "num") or text in (")", "]", "}")


def sites_of(text):
    """List every mutation of a line as (kind, start, end, replacement)."""
    code = strip_comment(text)
    toks = tokens_of(code)
    sites = []
    if not toks:
        return sites

    # Pair brackets and note the depth of every token
    depth = []
    stack = []
    partner = {}
    for index, (_, tok, _) in enumerate(toks):
        if tok in ("(", "[", "{"):
            stack.append(index)
            depth.append(len(stack) - 1)
        elif tok in (")", "]", "}"):
            depth.append(len(stack) - 1 if stack else 0)
            if stack:
                partner[stack.pop()] = index
        else:
            depth.append(len(stack))
    enclosing = []
    stack = []
    for index, (_, tok, _) in enumerate(toks):
        enclosing.append(stack[-1] if stack else None)
        if tok in ("(", "[", "{"):
            stack.append(index)
        elif tok in (")", "]", "}") and stack:
            stack.pop()

    def in_width(index):
        """True inside a cast width, a range select or a replication count."""
        outer = enclosing[index]
        while outer is not None:
            close = partner.get(outer)
            opener = toks[outer][1]
            if opener == "(" and close is not None and close + 1 < len(toks) and toks[close + 1][1] in ("'", "{"):
                return True
            if opener == "[" and close is not None:
                inner = [toks[k][1] for k in range(outer + 1, close) if depth[k] == depth[outer] + 1]
                if ":" in inner or "+:" in inner or "-:" in inner:
                    return True
            if opener == "{" and close is not None and close + 1 < len(toks) and toks[close + 1][1] == "{":
                return True
            outer = enclosing[outer]
        return False

    # Find the assignment operator of the statement
    assign_at = None
    for index, (kind, tok, _) in enumerate(toks):
        if depth[index] == 0 and tok in ("=", "<="):
            assign_at = index
            break
    nba_at = assign_at if assign_at is not None and toks[assign_at][1] == "<=" else None

    for index, (kind, tok, start) in enumerate(toks):
        end = start + len(tok)
        before = toks[index - 1] if index else None
        after = toks[index + 1] if index + 1 < len(toks) else None
        binary = before is not None and operand_end(before)

        # Relational and equality
        if kind == "op" and index != nba_at:
            swap = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">"}
            if tok in swap and binary:
                sites.append(("relational", start, end, swap[tok]))

        # Logical and bitwise
        if kind == "op":
            if tok in ("&&", "||"):
                sites.append(("logical", start, end, "||" if tok == "&&" else "&&"))
            elif tok in ("&", "|", "^") and binary:
                sites.append(("logical", start, end, {"&": "|", "|": "&", "^": "|"}[tok]))
            elif tok in ("!", "~") and after is not None and (after[0] == "id" or after[1] == "("):
                sites.append(("logical", start, end, ""))

        # Plus and minus
        if kind == "op" and tok in ("+", "-") and binary and not in_width(index):
            sites.append(("arithmetic", start, end, "-" if tok == "+" else "+"))

        # Constant off by one
        if kind == "num" and not in_width(index):
            if after is not None and after[1] in ("'", "{"):
                continue
            sized = re.fullmatch(r"(\d*)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)", tok)
            plain = re.fullmatch(r"\d+", tok)
            if sized:
                width = int(sized.group(1)) if sized.group(1) else 32
                radix = {"b": 2, "d": 10, "h": 16}[sized.group(3).lower()]
                value = int(sized.group(4).replace("_", ""), radix)
                new = value + 1 if value + 1 < (1 << width) else value - 1
                digits = {2: format(new, "b"), 10: str(new), 16: format(new, "x")}[radix]
                sites.append(("constant", start, end, f"{sized.group(1)}'{sized.group(2)}{sized.group(3)}{digits}"))
            elif plain:
                sites.append(("constant", start, end, str(int(tok) + 1)))

        # Condition forced true or false
        if tok == "if" and after is not None and after[1] == "(" and (index + 1) in partner:
            close = partner[index + 1]
            cond_start = toks[index + 1][2]
            cond_end = toks[close][2] + 1
            sites.append(("condition", cond_start, cond_end, "(1'b1)"))
            sites.append(("condition", cond_start, cond_end, "(1'b0)"))

        # Stuck select of a ternary
        if tok == "?":
            level = depth[index]
            first = index
            while first > 0:
                prev = toks[first - 1]
                if depth[first - 1] < level or (depth[first - 1] == level and prev[1] in ("=", "<=", ",", "?", ":", "return")):
                    if prev[1] == "<=" and first - 1 != nba_at:
                        first -= 1
                        continue
                    break
                first -= 1
            if first < index and not (first == 0 and toks[0][0] == "id" and assign_at is None and toks[0][1] not in ("assign",)):
                cond_start = toks[first][2]
                cond_end = toks[index - 1][2] + len(toks[index - 1][1])
                sites.append(("select", cond_start, cond_end, "1'b1"))
                sites.append(("select", cond_start, cond_end, "1'b0"))

        # Stuck index on the right-hand side
        if tok == "[" and assign_at is not None and index > assign_at and index in partner and before is not None:
            close = partner[index]
            inner = [toks[k] for k in range(index + 1, close)]
            words = [t[1] for t in inner]
            if inner and not any(w in (":", "+:", "-:") for w in words) and any(t[0] == "id" for t in inner):
                if not all(t[0] == "id" and t[1].isupper() for t in inner):
                    sites.append(("select", toks[index][2], toks[close][2] + 1, "[0]"))

    # Dropped non-blocking assignment of a whole line
    if nba_at is not None and toks[-1][1] == ";" and all(t[0] == "id" or t[1] in (".", "[", "]") or depth[k] > 0 for k, t in enumerate(toks[:nba_at])):
        if toks[0][0] == "id" and toks[0][1] not in ("if", "else", "assign", "for", "case"):
            sites.append(("dropped", 0, len(code.rstrip()), ";"))
    return sites


def apply_site(text, site):
    """Return the line with one site replaced, indentation kept."""
    _, start, end, new = site
    return text[:start] + new + text[end:]


def source_lines(path):
    """Yield (number, text, in_logic) for a file; checks, macro builds and enum lists are not logic."""
    skip_depth = 0
    stack = []
    in_enum = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if re.match(r"typedef\s+enum\b", stripped):
            in_enum = "}" not in stripped
            continue
        if in_enum:
            in_enum = "}" not in stripped
            continue
        if stripped.startswith("`ifndef SYNTHESIS") or stripped.startswith("`ifdef FOL_ASAP7_MACROS"):
            stack.append(True)
            skip_depth += 1
            continue
        if stripped.startswith("`ifdef") or stripped.startswith("`ifndef"):
            stack.append(False)
            continue
        if stripped.startswith("`else") and stack:
            # The else of a macro block is the simulated build
            if stack[-1]:
                skip_depth -= 1
                stack[-1] = False
            continue
        if stripped.startswith("`endif") and stack:
            if stack.pop():
                skip_depth -= 1
            continue
        yield number, text, skip_depth == 0


def logic_lines(path):
    """Count the lines of logic of a file; a port connection counts only with an operator in it."""
    count = 0
    for _, text, live in source_lines(path):
        if not live or not text.strip() or STRUCTURE.match(text) or SYSTEM_TASK.search(text):
            continue
        if re.match(r"\s*\.\w+\s*\(", text) and not sites_of(text):
            continue
        count += 1
    return count


def rtl_files():
    return [path for path in sorted((ROOT / "rtl").glob("fol_*.sv")) if not path.stem.endswith("_pkg")]


def candidate_lines():
    """List mutable lines of the RTL outside checks, each with its sites."""
    lines = []
    for path in rtl_files():
        unit = unit_of(path)
        for number, text, live in source_lines(path):
            if not live or STRUCTURE.match(text) and not text.strip().startswith(("end else if", "end else")):
                continue
            if SYSTEM_TASK.search(text) or text.strip().startswith(("//", "`")):
                continue
            sites = sites_of(text)
            if sites:
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                lines.append((unit, kind, path.relative_to(ROOT).as_posix(), number, text, sites))
    return lines


def shuf(items, count, seed):
    """Draw count items with shuf and a random source chained from seed."""
    if not items or count <= 0:
        return []
    block = seed.encode()
    data = bytearray()
    while len(data) < 1 << 16:
        block = hashlib.sha256(block).digest()
        data += block
    BUILD.mkdir(parents=True, exist_ok=True)
    source = BUILD / "draw.seed"
    source.write_bytes(bytes(data))
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=text,
        capture_output=True,
        text=True,
        check=True,
    )
    return [items[int(token)] for token in result.stdout.split()]


def digest(text):
    return int(hashlib.sha256(text.encode()).hexdigest(), 16)


def pick_site(ident, sites, used):
    """Pick the least used operator kind on the line, then one of its sites."""
    kinds = sorted({site[0] for site in sites}, key=lambda kind: (used[kind], (KINDS.index(kind) - digest(ident)) % len(KINDS)))
    kind = kinds[0]
    choices = [site for site in sites if site[0] == kind]
    return choices[digest(ident + "site") % len(choices)]


def classify(old, new):
    """Name the operator kind of a row drawn before the kinds were recorded."""
    if new.strip() == ";":
        return "dropped"
    before = [tok for _, tok, _ in tokens_of(old)]
    after = [tok for _, tok, _ in tokens_of(new)]
    if "if" in before and "1'b1" in after + ["1'b0"] and len(after) < len(before):
        return "condition"
    changed = [(left, right) for left, right in zip(before, after) if left != right]
    if len(before) == len(after) + 1:
        return "logical"
    if len(changed) != 1:
        return "other"
    left, right = changed[0]
    groups = {
        "relational": {"==", "!=", "<", "<=", ">", ">="},
        "logical": {"&&", "||", "&", "|", "^"},
        "arithmetic": {"+", "-"},
        "shift": {"<<", ">>"},
    }
    for name, group in groups.items():
        if left in group and right in group:
            return name
    if re.match(r"\d", left) and re.match(r"\d", right):
        return "constant"
    return "other"


def read_rows(path):
    if not path.exists():
        return []
    rows = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def read_table():
    rows = read_rows(TABLE)
    for row in rows:
        if not row.get("operator"):
            row["operator"] = classify(row["old"], row["new"])
    return rows


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write(TABLE_NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n", extrasaction="ignore")
        writer.writeheader()
        writer.writerows(rows)


def remove_rows(rows, gone, reason):
    """Move rows to the removed table with their reason."""
    kept = [row for row in rows if row["id"] not in gone]
    removed = read_rows(REMOVED)
    for row in rows:
        if row["id"] in gone:
            removed.append({**row, "reason": reason[row["id"]]})
    with REMOVED.open("w", newline="") as handle:
        handle.write(REMOVED_NOTE + "\n")
        writer = csv.DictWriter(handle, fieldnames=REMOVED_COLUMNS, delimiter="\t", lineterminator="\n", extrasaction="ignore")
        writer.writeheader()
        writer.writerows(removed)
    return kept


def unit_tests(unit):
    return UNIT_TESTS.get(unit, [])


def make_row(ident, item, used):
    unit, kind, file, number, text, sites = item
    site = pick_site(ident, sites, used)
    used[site[0]] += 1
    return {
        "id": ident,
        "unit": unit,
        "kind": kind,
        "operator": site[0],
        "file": file,
        "line": str(number),
        "old": text.strip(),
        "new": apply_site(text, site).strip(),
        "test": " ".join(unit_tests(unit) or TOP_TESTS.get(unit, [])),
        "case": "",
        "known": "",
    }


def next_number(rows):
    numbers = [int(row["id"][1:]) for row in rows]
    numbers += [int(row["id"][1:]) for row in read_rows(REMOVED)]
    return max(numbers, default=0) + 1


def quotas(units, total):
    """Share total among units in proportion to their lines of logic, at least two each."""
    weights = {unit: sum(logic_lines(path) for path in rtl_files() if unit_of(path) == unit) for unit in units}
    share = {unit: max(2, total * weights[unit] // sum(weights.values())) for unit in units}
    remainders = sorted(units, key=lambda unit: (-(total * weights[unit] % sum(weights.values())), unit))
    index = 0
    while sum(share.values()) < total:
        share[remainders[index % len(units)]] += 1
        index += 1
    return share, weights


def draw(args):
    """Add rows spread over units by lines of logic, never a line twice."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = [item for item in candidate_lines() if (item[2], str(item[3])) not in taken]
    units = args.units or sorted({item[0] for item in pool} - set(LATER_UNITS))
    share, weights = quotas(units, args.count)
    used = Counter()
    number = next_number(rows)
    drawn = 0
    for unit in units:
        lines = [item for item in pool if item[0] == unit]
        picked = shuf(lines, share[unit], f"{SEED_TEXT} {args.seed} {unit}")
        print(f"{unit}: {weights[unit]} lines of logic, {len(lines)} mutable, {len(picked)} drawn")
        for item in sorted(picked, key=lambda item: (item[2], item[3])):
            rows.append(make_row(f"M{number:02d}", item, used))
            number += 1
            drawn += 1
    write_table(rows)
    print("operators: " + ", ".join(f"{kind} {used[kind]}" for kind in KINDS))
    print(f"mutants: table has {len(rows)} rows, {drawn} drawn now")


def relocate(args):
    """Follow each row's line to where an edit moved it; rows whose line is gone leave."""
    rows = read_table()
    gone = {}
    moved = 0
    for row in rows:
        # Search the row's file first, then the other files of its unit
        first = ROOT / row["file"]
        unit_files = [path for path in rtl_files() if unit_of(path) == row["unit"]]
        files = ([first] if first.exists() else []) + [path for path in unit_files if path != first]
        found = None
        for path in files:
            texts = [text.strip() for text in path.read_text().splitlines()]
            hits = [number for number, text in enumerate(texts, start=1) if text == row["old"]]
            if hits:
                # Take the occurrence nearest the recorded line
                target = int(row["line"])
                nearest = min(hits, key=lambda number: abs(number - target))
                found = (path.relative_to(ROOT).as_posix(), str(nearest))
                break
        if found is None:
            gone[row["id"]] = f"line gone from {row['file']} after an edit, not found in its unit"
            continue
        if (row["file"], row["line"]) != found:
            print(f"{row['id']} moved from {row['file']}:{row['line']} to {found[0]}:{found[1]}")
            row["file"], row["line"] = found
            moved += 1
    for ident in gone:
        print(f"{ident} line gone, row removed")
    if gone and args.remove:
        rows = remove_rows(rows, set(gone), gone)
    write_table(rows)
    print(f"mutants: {moved} rows moved, {len(gone)} lines gone")
    return 1 if gone and not args.remove else 0


def closure(row):
    """Name how a row is closed: by its test, a proof, a waiver, or not yet."""
    known = row.get("known") or ""
    if known.startswith("equivalent: proved by"):
        return "proof"
    if known.startswith("waived:"):
        return "waiver"
    if known and not known.startswith("killed by"):
        return "open"
    return "test"


def run_stage(work, tests, env, log, timeout):
    """Run pytest -x on tests; return the outcome and the text it logged."""
    with log.open("a") as handle:
        handle.write(f"mutants: pytest -x {' '.join(tests)}\n")
        if env.get("FOL_TESTCASE"):
            handle.write(f"mutants: cocotb case {env['FOL_TESTCASE']}\n")
        handle.flush()
        start = len(log.read_text())
        process = subprocess.Popen(
            [env["FOL_PYTHON"], "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", *tests],
            cwd=ROOT,
            env=env,
            stdout=handle,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", ""
    text = ANSI.sub("", log.read_text()[start:])
    if code == 0:
        return "passed", text

    # A build that never finished is no kill; a failed test, assertion or
    # watchdog after a finished build is
    if text.count("runner: building") > text.count("runner: built"):
        return "build error", text
    if code != 1:
        return "pytest error", text
    return "failed", text


ANSI = re.compile(r"\x1b\[[0-9;]*m")
FAILED_NODE = re.compile(r"^FAILED (\S+)", re.MULTILINE)
FAILED_CASE = re.compile(r"cocotb\.regression\s+(\w+\.\w+) failed\b")


def first_failure(text):
    """Return the first failing pytest node and cocotb case of a log, or empty strings."""
    node = FAILED_NODE.search(text)
    case = FAILED_CASE.search(text)
    return (node.group(1) if node else ""), (case.group(1) if case else "")


def case_ran(text, case):
    return re.search(r"cocotb\.regression\s+" + re.escape(case) + r" (passed|failed)\b", text) is not None


_collected = {}
_collect_lock = threading.Lock()


def collect(tests, python):
    """Expand folders and files into pytest node ids, in the given order, each once.

    Each entry is collected on its own, because pytest puts the nodes of one
    file back into the file's order.
    """
    nodes = []
    for test in tests:
        with _collect_lock:
            if test not in _collected:
                result = subprocess.run(
                    [python, "-m", "pytest", "--collect-only", "-q", "-p", "no:cacheprovider", test],
                    cwd=ROOT,
                    capture_output=True,
                    text=True,
                )
                if result.returncode != 0:
                    raise SystemExit(f"mutants: pytest cannot collect {test}\n{result.stdout[-2000:]}")
                _collected[test] = [line.strip() for line in result.stdout.splitlines() if "::" in line]
        nodes += _collected[test]
    return list(dict.fromkeys(nodes))


def campaign_stages(row, top, python):
    """List the stages of a campaign row, each as pytest node ids.

    The first stage is the unit's own tests, fast ones first, then whatever
    the row's test column adds. The top stage goes only to a row with no
    written reason, and leaves out nodes the first stage already ran.
    """
    unit = row["unit"]
    first = collect(UNIT_TESTS.get(unit) or TOP_TESTS.get(unit, []), python)
    own = [node for node in collect(row["test"].split(), python) if node not in first] if row["test"] else []
    stages = [("unit", first + own)]
    if top and not row.get("known"):
        second = [node for node in collect(TOP_TESTS.get(unit, []), python) if node not in first + own]
        stages.append(("top", second))
    return [(name, nodes) for name, nodes in stages if nodes]


OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}
LEAD_WORDS = {"assign", "return", "begin", "else"}

# Select of the mutant copies that hold several rows; every module with a
# row reads it once from the plusarg that the runner passes
SELECT = "fol_mutant_id"
SELECT_DECLARATION = f' int unsigned {SELECT}; initial if (!$value$plusargs("fol_mutant=%d", {SELECT})) {SELECT} = 0;'


def guarded(text, old, new, select):
    """Return the line with the row's change behind select, or None when no whole expression on the line holds it.

    The change goes into a conditional operator around the smallest whole
    expression that holds it: an operand between brackets or commas, the
    right-hand side, a part of a conditional, a case label or, for a dropped
    statement, the statement itself. Old and new text keep their types, so
    with select false the line does what the old one did.
    """
    code = strip_comment(text)
    if code.strip() != strip_comment(old).strip():
        return None
    new_code = strip_comment(new)
    before = tokens_of(code)
    after = tokens_of(new_code)
    head = 0
    while head < min(len(before), len(after)) and before[head][1] == after[head][1]:
        head += 1
    tail = 0
    while tail < min(len(before), len(after)) - head and before[-1 - tail][1] == after[-1 - tail][1]:
        tail += 1
    first, last = head, len(before) - tail
    if first == len(before) and len(before) == len(after):
        return None

    # Keep a dropped statement inside begin and end, so that an else below
    # still belongs to the if above
    if new_code.strip() == ";":
        if before[-1][1] != ";":
            return None
        indent = code[: len(code) - len(code.lstrip())]
        return f"{indent}begin if (!{select}) {code.strip()} end" + text[len(code.rstrip()):]

    # Pair the brackets of the line
    stack = []
    partner = {}
    for index, (_, tok, _) in enumerate(before):
        if tok in OPENERS:
            stack.append(index)
        elif tok in CLOSERS and stack:
            partner[stack.pop()] = index
    opener_of = {close: opener for opener, close in partner.items()}

    def is_width(opener):
        """True for the width of a cast, a part select or a replication count, which must stay constant."""
        close = partner[opener]
        following = before[close + 1][1] if close + 1 < len(before) else ""
        if before[opener][1] == "(" and following == "'":
            return True
        if before[opener][1] == "{" and following == "{":
            return True
        if before[opener][1] != "[":
            return False
        index = opener + 1
        while index < close:
            if before[index][1] in (":", "+:", "-:"):
                return True
            index = partner[index] + 1 if index in partner else index + 1
        return False

    # Find the innermost group around the change that may hold any expression
    low, high = -1, len(before)
    for opener, close in partner.items():
        if opener < first and close >= last and opener > low and not is_width(opener):
            if not any(is_width(other) and other < first and partner[other] >= last and other > opener for other in partner):
                low, high = opener, close
    if any(is_width(opener) and opener < first and partner[opener] >= last and opener > low for opener in partner):
        # The change is inside a width: widen it to the whole cast or select
        widths = [opener for opener in partner if is_width(opener) and low < opener < first and partner[opener] >= last]
        outer = min(widths)
        first = outer
        last = partner[outer] + 1
        if last < len(before) and before[last][1] == "'" and last + 1 in partner:
            last = partner[last + 1] + 1

    in_for = low > 0 and before[low][1] == "(" and before[low - 1][1] == "for"

    def assignment(index):
        """True if an = or <= token assigns rather than compares."""
        tok = before[index][1]
        if in_for:
            return tok == "="
        if low >= 0:
            return False
        level = 0
        for k in range(index):
            word = before[k][1]
            if word in OPENERS:
                level += 1
            elif word in CLOSERS:
                level -= 1
            elif level == 0 and word in ("=", "<="):
                return False
        return level == 0

    # Walk out to the bounds of the operand at the group's level
    left = first - 1
    while left > low:
        tok = before[left][1]
        if tok in CLOSERS and left in opener_of:
            left = opener_of[left] - 1
            continue
        if tok in OPENERS or tok in (",", ";") or (tok in ("=", "<=") and assignment(left)):
            break
        if before[left][0] == "id" and tok in LEAD_WORDS:
            break
        left -= 1
    right = last
    while right < high:
        tok = before[right][1]
        if tok in OPENERS and right in partner:
            right = partner[right] + 1
            continue
        if tok in CLOSERS or tok in (",", ";") or (before[right][0] == "id" and tok == "begin"):
            break
        right += 1

    # Colons and question marks at the operand's level
    level_tokens = []
    index = left + 1
    while index < right:
        level_tokens.append(index)
        index = partner[index] + 1 if before[index][1] in OPENERS and index in partner else index + 1
    marks = [k for k in level_tokens if before[k][1] in ("?", ":")]
    label = bool(marks) and not any(before[k][1] == "?" for k in marks)

    # An operand that runs off either end of the line is part of a longer expression
    if low < 0 and not label:
        if right >= len(before):
            return None
        if left < 0 and not (before[0][0] == "id" and before[0][1] in LEAD_WORDS):
            return None

    start, end = left + 1, right
    if label:
        # Case label ahead of its colon
        if last > marks[0]:
            return None
        end = marks[0]
    elif marks:
        # Narrow to the condition or the branch of a conditional that holds the change
        while True:
            inside = [k for k in marks if start <= k < end]
            question = next((k for k in inside if before[k][1] == "?"), None)
            if question is None:
                break
            depth = 0
            colon = None
            for k in inside:
                if k <= question:
                    continue
                if before[k][1] == "?":
                    depth += 1
                elif before[k][1] == ":":
                    if depth == 0:
                        colon = k
                        break
                    depth -= 1
            if colon is None:
                return None
            if last <= question:
                end = question
                break
            if first > question and last <= colon:
                start, end = question + 1, colon
                continue
            if first > colon:
                start = colon + 1
                continue
            return None
    if start >= end or first < start or last > end:
        return None

    # Put old and new text of the operand behind the select
    shift = len(after) - len(before)
    old_from = before[start][2]
    old_to = before[end - 1][2] + len(before[end - 1][1])
    new_from = after[start][2]
    new_to = after[end - 1 + shift][2] + len(after[end - 1 + shift][1])
    return code[:old_from] + f"({select} ? ({new_code[new_from:new_to]}) : ({code[old_from:old_to]}))" + text[old_to:]


def select_of(row):
    return f"({SELECT} == {int(row['id'][1:])})"


def bank_copy(folder, rows):
    """Copy rtl/ and put every row behind its select; return the rows that could not be put there."""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    left_out = []
    by_file = {}
    for row in rows:
        by_file.setdefault(Path(row["file"]).name, []).append(row)
    for name, mine in by_file.items():
        target = folder / "rtl" / name
        lines = target.read_text().splitlines(keepends=True)
        placed = 0
        for row in mine:
            index = int(row["line"]) - 1
            text = lines[index].rstrip("\n") if index < len(lines) else ""
            wrapped = guarded(text, row["old"], row["new"], select_of(row)) if text.strip() == row["old"] else None
            if wrapped is None:
                left_out.append(row)
                continue
            lines[index] = wrapped + "\n"
            placed += 1
        if placed:
            # Declare the select on the line that closes the port list, so that line numbers stay
            header = next(k for k, line in enumerate(lines) if re.match(r"\s*\)\s*;", line))
            lines[header] = lines[header].rstrip("\n") + SELECT_DECLARATION + "\n"
        target.write_text("".join(lines))
    return left_out


LINT_ERROR = re.compile(r"%Error[^:]*: (\S+?\.sv):(\d+):")


def bank_lint(folder, rows):
    """Lint both builds of a bank copy and return the rows on lines that Verilator refuses."""
    refused = []
    for file_list, extra in (("fol.f", []), ("fol_lean.f", ["-GFADE_EN=0", "-GMAXSTAR_EN=0"])):
        sources = [str(folder / "rtl" / Path(line.strip()).name) for line in (ROOT / "rtl" / file_list).read_text().splitlines()
                   if line.strip() and not line.strip().startswith(("#", "-", "+"))]
        result = subprocess.run(
            ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "fol_top", *extra, *sources],
            capture_output=True,
            text=True,
        )
        errors = {(Path(name).name, int(line)) for name, line in LINT_ERROR.findall(result.stderr)}
        if result.returncode != 0 and not errors:
            raise SystemExit(f"mutants: verilator cannot read the bank copy in {folder}\n{result.stderr[-2000:]}")
        refused += [row for row in rows if (Path(row["file"]).name, int(row["line"])) in errors and row not in refused]
    return refused


def bank_of(row):
    """Rows that run on one testbench share a copy: a unit's own, or the top level's."""
    top = "dv/tests/top/" in row["test"] or "_top." in row["test"]
    return "top" if top else row["unit"]


def plan_banks(rows):
    """Build one copy per bank with its rows behind selects; return the banks and the rows left to copies of their own."""
    # Lint all rows behind their selects in one copy, and leave out the rows Verilator refuses
    alone = []
    folder = BUILD / "bank_lint"
    candidates = list(rows)
    for _ in range(len(rows) + 1):
        left_out = bank_copy(folder, candidates)
        for row in left_out:
            print(f"mutants: {row['id']} has no whole expression on its line, so it gets a copy of its own", flush=True)
        candidates = [row for row in candidates if row not in left_out]
        refused = bank_lint(folder, candidates)
        for row in refused:
            print(f"mutants: {row['id']} does not lint behind a select, so it gets a copy of its own", flush=True)
        alone += left_out + refused
        candidates = [row for row in candidates if row not in refused]
        if not refused:
            break
    shutil.rmtree(folder, ignore_errors=True)

    # Copy each bank with its rows
    banks = {}
    for row in candidates:
        banks.setdefault(bank_of(row), []).append(row)
    plans = {}
    for name, mine in sorted(banks.items()):
        folder = BUILD / f"bank_{name}"
        left_out = bank_copy(folder, mine)
        alone += left_out
        plans[name] = (folder, [row for row in mine if row not in left_out])
    return plans, alone


def prepare(row):
    """Copy rtl/ and apply the mutant; return the work folder, or None if its line is gone."""
    work = BUILD / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / "rtl" / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return work


def mutant_env(work, args):
    env = dict(
        os.environ,
        FOL_RTL_DIR=str(work / "rtl"),
        FOL_BUILD_DIR=str(work / "build"),
        FOL_PYTHON=args.python,
        TMPDIR="/tmp",
    )
    env.pop("FOL_COVERAGE_DIR", None)
    env.pop("FOL_TESTCASE", None)
    env.pop("FOL_MUTANT", None)

    # Stop the simulation at its first failing case, because one kills the row
    env["COCOTB_MAX_FAILURES"] = "1"

    # Share the compiled Verilator runtime between mutants through ccache when the machine has it
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_DIR=str(BUILD / "ccache"), CCACHE_SLOPPINESS="pch_defines,time_macros")
    return env


def check_test(work, tests, case, env, log, timeout):
    """Run a row's own test on its mutant; return killed or the reason it is not."""
    if case:
        env = dict(env, FOL_TESTCASE=case)
    outcome, text = run_stage(work, tests, env, log, timeout)
    if outcome == "passed":
        return "survived"
    if outcome != "failed":
        return outcome

    # A named case that never ran means the filter matched nothing, which is no kill
    if case and not case_ran(text, case):
        return "case not run"
    return "killed"


def check_one(row, args):
    """Close one row the way its table entry says: its own test, its proof or its waiver."""
    how = closure(row)
    if how == "waiver":
        return "waived", 0.0
    if how == "open":
        return "open", 0.0
    start = time.monotonic()
    if how == "proof":
        return ("proved" if prove(row) else "not proved"), time.monotonic() - start

    work = prepare(row)
    if work is None:
        return "line gone", 0.0
    log = work / "test.log"
    log.write_text(f"mutants: {row['id']} {row['file']}:{row['line']}\n")
    verdict = check_test(work, row["test"].split(), row.get("case", ""), mutant_env(work, args), log, args.timeout)
    if verdict == "killed" and not args.keep:
        shutil.rmtree(work / "build", ignore_errors=True)
    return verdict, time.monotonic() - start


def prove(row):
    """Run the row's equivalence proof."""
    folder = str(ROOT / "dv" / "mutants" / "equiv")
    if folder not in sys.path:
        sys.path.insert(0, folder)
    import equiv

    if row["id"] not in equiv.PROOFS:
        print(f"equiv: no proof set up for {row['id']}", flush=True)
        return False
    return equiv.prove(row)


def campaign_one(row, args, top_only=False):
    """Run one mutant through its unit tests, then its top-level tests if it survives."""
    work = prepare(row)
    if work is None:
        return {"verdict": "line gone", "stage": "", "test": "", "case": "", "seconds": 0.0}
    env = mutant_env(work, args)
    log = work / "test.log"
    log.write_text(f"mutants: {row['id']} {row['file']}:{row['line']}\n")
    start = time.monotonic()
    stages = campaign_stages(row, args.top, args.python)
    if top_only:
        stages = [stage for stage in stages if stage[0] == "top"]
    result = {"verdict": "survived", "stage": "", "test": "", "case": ""}

    # Run the nodes one at a time, because pytest runs the nodes of one file
    # in the file's order whatever the order they are given in
    for name, node in ((name, node) for name, nodes in stages for node in nodes):
        result["stage"] = name
        outcome, text = run_stage(work, [node], env, log, args.timeout)
        if outcome == "passed":
            continue
        result["verdict"] = "killed" if outcome == "failed" else outcome
        if outcome == "failed":
            result["test"], result["case"] = first_failure(text)
        break

    # Keep the case only if it kills on its own, as the row will run it in CI
    if args.record and result["verdict"] == "killed" and result["test"]:
        if not result["case"] or check_test(work, [result["test"]], result["case"], env, log, args.timeout) != "killed":
            result["case"] = ""
            if check_test(work, [result["test"]], "", env, log, args.timeout) != "killed":
                result["test"] = ""
    result["seconds"] = time.monotonic() - start
    if result["verdict"] == "killed" and not args.keep:
        shutil.rmtree(work / "build", ignore_errors=True)
    return result


def read_results(path):
    return {row["id"]: row for row in read_rows(path)}


def append_result(path, ident, result):
    new = not path.exists()
    with path.open("a") as handle:
        if new:
            handle.write("id\tverdict\tstage\ttest\tcase\tseconds\n")
        handle.write(
            f"{ident}\t{result['verdict']}\t{result.get('stage', '')}\t{result.get('test', '')}"
            f"\t{result.get('case', '')}\t{result['seconds']:.0f}\n"
        )


def select(rows, args):
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    return rows


def run(args):
    """Close every row of the table in CI: killed by its own test, proved, or waived.

    The rows closed by a test share one copy of rtl/ per bank, each row
    behind a select of its own, so that every testbench is built once per
    bank. Each bank first runs its rows' tests with no row selected, and a
    bank whose copy fails them hands its rows to copies of their own, as
    does a row whose line holds no whole expression or whose build fails.
    """
    rows = select(read_table(), args)
    if not rows:
        print("mutants: no row selected")
        return 1
    bad = [row["id"] for row in rows if row.get("case") in ("yes", "no")]
    if bad:
        print(f"mutants: the case column of {' '.join(bad)} holds yes or no, which is no cocotb case")
        return 1
    BUILD.mkdir(parents=True, exist_ok=True)
    RESULTS.unlink(missing_ok=True)
    start = time.monotonic()

    # Put the rows closed by a test into banks
    tested = [row for row in rows if closure(row) == "test"]
    plans, alone = plan_banks(tested) if args.banks else ({}, tested)
    print(f"mutants: {sum(len(mine) for _, mine in plans.values())} rows in {len(plans)} banks, "
          f"{len(alone)} rows on copies of their own", flush=True)

    # Check each bank with no row selected, which also builds its testbenches
    def control(name):
        folder, mine = plans[name]
        env = dict(mutant_env(folder, args), FOL_MUTANT="0")
        log = folder / "control.log"
        log.write_text(f"mutants: bank {name} with no row selected\n")
        runs = list(dict.fromkeys((row["test"], row.get("case", "")) for row in mine))
        began = time.monotonic()
        for test, case in runs:
            outcome, _ = run_stage(folder, test.split(), dict(env, FOL_TESTCASE=case) if case else env, log, args.timeout)
            if outcome != "passed":
                print(f"mutants: bank {name} {outcome} on {test} {case} with no row selected, see {log}", flush=True)
                return name, False
        print(f"mutants: bank {name} passed {len(runs)} tests with no row selected in {time.monotonic() - began:.0f} s", flush=True)
        return name, True

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        checked = dict(pool.map(control, sorted(plans, key=lambda name: -len(plans[name][1]))))
    for name, passed in checked.items():
        if not passed:
            alone += plans.pop(name)[1]

    # Start the top-level tests first and the proofs next, as they take longest
    def cost(row):
        top = closure(row) == "test" and bank_of(row) == "top"
        return (not top, closure(row) != "proof")

    bank = {row["id"]: name for name, (_, mine) in plans.items() for row in mine}
    todo = sorted(rows, key=cost)
    print(f"mutants: closing {len(todo)} rows on {args.jobs} workers", flush=True)

    def one(row):
        if row["id"] in bank:
            verdict, seconds = check_banked(row, plans[bank[row["id"]]][0], args)
            if verdict == "build error":
                print(f"mutants: {row['id']} does not build in bank {bank[row['id']]}, so it gets a copy of its own", flush=True)
                verdict, seconds = check_one(row, args)
        else:
            verdict, seconds = check_one(row, args)
        append_result(RESULTS, row["id"], {"verdict": verdict, "seconds": seconds})
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict} in {seconds:.0f} s", flush=True)
        return row["id"], verdict

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = dict(pool.map(one, todo))
    if not args.keep:
        for folder, _ in plans.values():
            shutil.rmtree(folder / "build", ignore_errors=True)
    print(f"mutants: {len(todo)} rows in {time.monotonic() - start:.0f} s", flush=True)
    return summary(rows, verdicts)


def check_banked(row, folder, args):
    """Run a row's own test on its bank with the row selected."""
    start = time.monotonic()
    log = folder / f"{row['id']}.log"
    log.write_text(f"mutants: {row['id']} {row['file']}:{row['line']} selected in {folder.name}\n")
    env = dict(mutant_env(folder, args), FOL_MUTANT=str(int(row["id"][1:])))
    verdict = check_test(folder, row["test"].split(), row.get("case", ""), env, log, args.timeout)
    return verdict, time.monotonic() - start


def summary(rows, verdicts):
    """Print the closure counts per unit and every row not closed; fail on any such row."""
    columns = ["killed", "proved", "waived", "not closed"]
    per_unit = {}
    unclosed = []
    for row in rows:
        verdict = verdicts.get(row["id"], "not run")
        counts = per_unit.setdefault(row["unit"], Counter())
        counts["rows"] += 1
        if verdict in ("killed", "proved", "waived"):
            counts[verdict] += 1
        else:
            counts["not closed"] += 1
            note = f" ({row['known']})" if row.get("known") else ""
            unclosed.append(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}{note}")
    total = Counter()
    print(f"{'unit':16} {'rows':>5} " + " ".join(f"{name:>10}" for name in columns))
    for unit in sorted(per_unit):
        total.update(per_unit[unit])
        print(f"{unit:16} {per_unit[unit]['rows']:5} " + " ".join(f"{per_unit[unit][name]:10}" for name in columns))
    print(f"{'all':16} {total['rows']:5} " + " ".join(f"{total[name]:10}" for name in columns))
    for line in unclosed:
        print(line)
    failed = bool(unclosed)
    if total["waived"] > MAX_WAIVED:
        print(f"mutants: {total['waived']} rows waived, more than the {MAX_WAIVED} allowed")
        failed = True
    print(
        f"mutants: {total['killed']} killed, {total['proved']} proved equivalent, "
        f"{total['waived']} waived, {total['not closed']} not closed"
    )
    return 1 if failed else 0


MAX_WAIVED = 2


def campaign(args):
    """Run the staged campaign; with --record, write each kill's test into the table."""
    rows = select(read_table(), args)
    BUILD.mkdir(parents=True, exist_ok=True)
    done = read_results(CAMPAIGN) if args.resume else {}
    if not args.resume:
        CAMPAIGN.unlink(missing_ok=True)

    # A unit-stage survivor of an earlier run goes on to the top stage
    def waiting(row):
        result = done.get(row["id"])
        if result is None:
            return True
        return args.top and not row.get("known") and result["verdict"] == "survived" and result["stage"] == "unit"

    # Take the units in turn, so that a stopped run has figures for each of them
    rank = {}
    seen = Counter()
    for row in rows:
        rank[row["id"]] = seen[row["unit"]]
        seen[row["unit"]] += 1
    todo = sorted((row for row in rows if waiting(row)), key=lambda row: rank[row["id"]])
    if not rows:
        print("mutants: no row selected")
        return 1
    print(f"mutants: running {len(todo)} mutants, {len(rows) - len(todo)} already run", flush=True)

    def one(row):
        result = campaign_one(row, args, top_only=row["id"] in done)
        append_result(CAMPAIGN, row["id"], result)
        verdict = result["verdict"]
        where = f" by {result['test'] or result['stage'] + ' tests'}" if verdict == "killed" else ""
        if result["case"]:
            where += f" ({result['case']})"
        print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}{where} in {result['seconds']:.0f} s", flush=True)
        if args.record and verdict == "killed" and result["test"]:
            record(row["id"], result["test"], result["case"])
        return row["id"], verdict

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = dict(pool.map(one, todo))

    # Move the rows that did not build out of the table, with the reason
    unbuilt = {ident: "does not build, see build/mutants/" + ident + "/test.log"
               for ident, verdict in verdicts.items() if verdict == "build error"}
    if unbuilt and args.remove:
        write_table(remove_rows(read_table(), set(unbuilt), unbuilt))
        for ident in unbuilt:
            print(f"{ident} does not build, row moved to {REMOVED.name}")
        rows = [row for row in rows if row["id"] not in unbuilt]
    return report(rows)


_table_lock = threading.Lock()


def record(ident, test, case):
    """Write a row's killing test and cocotb case into the table."""
    with _table_lock:
        rows = read_table()
        for row in rows:
            if row["id"] == ident:
                row["test"], row["case"] = test, case
        write_table(rows)


def report(rows):
    """Print the campaign's kill rate per unit and every row not killed."""
    results = read_results(CAMPAIGN)
    per_unit = {}
    failed = 0
    pending = []
    lines = []
    for row in rows:
        result = results.get(row["id"])
        if result is None:
            pending.append(row["id"])
            continue
        verdict = result["verdict"]
        counts = per_unit.setdefault(row["unit"], Counter())
        counts["run"] += 1
        counts[verdict] += 1
        if verdict == "killed":
            counts["killed " + result["stage"]] += 1
            continue
        note = row.get("known") or ""
        if verdict == "survived" and note:
            counts["explained"] += 1
        else:
            failed += 1
        lines.append(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {verdict}" + (f" ({note})" if note else ""))
    print(f"{'unit':16} {'run':>4} {'killed':>6} {'by unit':>7} {'by top':>6} {'survived':>8} {'explained':>9} {'other':>5} {'kill rate':>9}")
    total = Counter()
    for unit in sorted(per_unit):
        counts = per_unit[unit]
        total.update(counts)
        other = counts["run"] - counts["killed"] - counts["survived"]
        rate = 100.0 * counts["killed"] / max(1, counts["killed"] + counts["survived"])
        print(
            f"{unit:16} {counts['run']:4} {counts['killed']:6} {counts['killed unit']:7} {counts['killed top']:6} "
            f"{counts['survived']:8} {counts['explained']:9} {other:5} {rate:8.1f}%"
        )
    other = total["run"] - total["killed"] - total["survived"]
    rate = 100.0 * total["killed"] / max(1, total["killed"] + total["survived"])
    print(
        f"{'all':16} {total['run']:4} {total['killed']:6} {total['killed unit']:7} {total['killed top']:6} "
        f"{total['survived']:8} {total['explained']:9} {other:5} {rate:8.1f}%"
    )
    for line in lines:
        print(line)
    if pending:
        print(f"mutants: {len(pending)} rows not run yet: {' '.join(pending)}")
    print(f"mutants: {total['killed']} killed, {total['explained']} survivors explained in the table, {failed} not closed")
    return 1 if failed or pending else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw", help="add drawn rows to the table")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="1", help="text that seeds the draw")
    draw_parser.add_argument("--units", nargs="*", help="units to draw from; all but the later ones when empty")
    relocate_parser = sub.add_parser("relocate", help="follow rows whose lines an edit moved")
    relocate_parser.add_argument("--remove", action="store_true", help="move rows whose line is gone to removed.tsv")
    sub.add_parser("sites", help="count the mutable lines and sites per unit")
    run_parser = sub.add_parser("run", help="close every row: its own test, its proof or its waiver")
    campaign_parser = sub.add_parser("campaign", help="run the staged campaign over the unit and top-level tests")
    for each in (run_parser, campaign_parser):
        each.add_argument("--only", nargs="*", help="row ids to run")
        each.add_argument("--units", nargs="*", help="units to run")
        each.add_argument("--keep", action="store_true", help="keep the builds of killed mutants")
        each.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
        each.add_argument("--python", default=sys.executable)
    run_parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of one row's test in seconds")
    run_parser.add_argument("--no-banks", dest="banks", action="store_false",
                            help="give every row a copy of its own instead of sharing one copy per bank")
    campaign_parser.add_argument("--timeout", type=int, default=2400, help="wall-clock limit of one stage in seconds")
    campaign_parser.add_argument("--top", action="store_true", help="run the top-level tests on unit-stage survivors")
    campaign_parser.add_argument("--record", action="store_true", help="write the first failing test of each kill into the table")
    campaign_parser.add_argument("--resume", action="store_true", help="keep earlier results and run only the rest")
    campaign_parser.add_argument("--remove", action="store_true", help="move rows that do not build to removed.tsv")
    sub.add_parser("report", help="print the kill rates of the last campaign")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "relocate":
        return relocate(args)
    if args.command == "sites":
        lines = candidate_lines()
        for unit in sorted({item[0] for item in lines}):
            mine = [item for item in lines if item[0] == unit]
            weight = sum(logic_lines(path) for path in rtl_files() if unit_of(path) == unit)
            kinds = Counter(site[0] for item in mine for site in item[5])
            print(f"{unit:16} {weight:5} logic {len(mine):5} mutable  " + " ".join(f"{k}:{kinds[k]}" for k in KINDS))
        return 0
    if args.command == "report":
        return report(read_table())
    if args.command == "campaign":
        return campaign(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
