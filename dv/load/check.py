"""Load test checker and report."""

import json
import sys
from collections import defaultdict, deque
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen  # noqa: E402
from gen import REGS, counter_address  # noqa: E402
from model import records  # noqa: E402

CLOCK_HZ = 320e6
QUEUE_DEPTH = 64
COUNTERS = ["OVERFLOW", "DETECT", "FALSE_ALARM", "RING_FULL", "PEND_DROP", "SPILL_ERR", "JOB_CREATED",
            "ABORTED", "FETCH_ERR", "JOB_DONE", "OUT_ERR", "EARLY_STOP", "CRC_FAIL"]
# Counters that must stay at 0 in every case
LOSSES = ["OVERFLOW", "RING_FULL", "SPILL_ERR", "ABORTED", "FETCH_ERR", "OUT_ERR"]
# Decoder budget in engine cycles per information bit per iteration
ENGINE_BUDGET = 12.0
MISSED_TEXT = "bursts were missed"


class MissedBursts(AssertionError):
    """The only failures of a run are bursts that acquisition missed."""


def raise_failures(failures):
    """Raise MissedBursts if every failure is a missed burst, AssertionError for anything else."""
    if not failures:
        return
    summary = f"{len(failures)} failures, first: " + "; ".join(failures[:5])
    if all(MISSED_TEXT in text for text in failures):
        raise MissedBursts(summary)
    raise AssertionError(summary)


class Log:
    """Events of one simulation run."""

    def __init__(self, path):
        self.marks = defaultdict(list)
        self.reads = []
        self.writes = []
        self.reg_reads = defaultdict(dict)
        self.errors = []
        self.summary = None
        section = 0
        for line in Path(path).read_text().splitlines():
            kind, _, rest = line.partition(" ")
            fields = rest.split()
            if kind == "M":
                self.marks[int(fields[1])].append(int(fields[0]))
            elif kind == "A":
                self.reads.append((int(fields[0]), int(fields[1]), int(fields[2], 16), int(fields[3])))
            elif kind == "B":
                self.writes.append((int(fields[0]), int(fields[1]), int(fields[2], 16), int(fields[3])))
            elif kind == "R":
                self.reg_reads[section][int(fields[1], 16)] = (int(fields[2], 16), int(fields[0]))
            elif kind == "T":
                section = int(fields[1])
                self.reg_reads[section]["cycle"] = (int(fields[0]), int(fields[0]))
            elif kind == "E":
                self.errors.append(rest)
            elif kind == "Z":
                self.summary = dict(zip(("cycle", "sent", "stalls", "mem_errors", "apb_errors"),
                                        (int(f) for f in fields)))

    def register(self, section, address):
        value = self.reg_reads[section].get(address)
        return None if value is None else value[0]


def load_dump(path, start, length):
    memory = bytearray([gen.FILL]) * length
    for line in Path(path).read_text().splitlines():
        address, word = line.split()
        offset = int(address, 16) - start
        if 0 <= offset < length:
            memory[offset:offset + 8] = int(word, 16).to_bytes(8, "little")
    return bytes(memory)


def wide_counter(log, section, low_name):
    low = log.register(section, REGS[f"REG_{low_name}_LO"])
    high = log.register(section, REGS[f"REG_{low_name}_HI"])
    if low is None or high is None:
        return None
    return (high & 0xFFFF) << 32 | low


def fetch_backlog(log, layout):
    """Deepest count of headers written and not yet fetched, the headers never
    fetched and the headers fetched more than once.

    A header write is a job entry on its way to the queue, and the fetch read
    that starts at it takes the job out. A header written again at a position
    still waiting replaces a dropped burst.
    """
    ring_end = layout["ring_base"] + gen.NUM_CH * layout["ring_size"] * gen.PAGE
    events = []
    for cycle, ident, address, beats in log.writes:
        if ident != 0 or not layout["ring_base"] <= address < ring_end:
            continue
        kind = 0 if beats == records.HDR_BYTES // 8 else 2
        events.append((cycle, kind, address, beats))
    for cycle, ident, address, beats in log.reads:
        events.append((cycle, 1, address, beats))
    events.sort()
    waiting = {}
    fetched = {}
    twice = []
    deepest = 0
    for cycle, kind, address, beats in events:
        if kind == 0:
            waiting[address] = cycle
            fetched.pop(address, None)
        elif kind == 2:
            # A spill write over a fetched header ends it, so a later read there is a symbol burst
            start = address - address % records.HDR_BYTES
            for position in range(start, address + 8 * beats, records.HDR_BYTES):
                fetched.pop(position, None)
        elif address in waiting:
            waiting.pop(address)
            fetched[address] = cycle
        elif address in fetched:
            twice.append((cycle, address))
        deepest = max(deepest, len(waiting))
    return deepest, sorted((cycle, address) for address, cycle in waiting.items()), twice


def check(run_dir, mode="full"):
    """Compare a run with its expected results; returns (failures, report lines)."""
    run_dir = Path(run_dir)
    expected = json.loads((run_dir / "expected.json").read_text())
    layout = expected["layout"]
    log = Log(run_dir / "events.log")
    failures = []
    report = []

    # Simulation health
    failures += [f"testbench: {text}" for text in log.errors]
    if log.summary is None:
        failures.append("the simulation ended without its summary line")
        return failures, report
    if log.summary["stalls"]:
        failures.append(f"TREADY held the stream for {log.summary['stalls']} cycles")
    if log.summary["sent"] != expected["samples"]:
        failures.append(f"{log.summary['sent']} of {expected['samples']} samples were sent")

    # Counters
    counts = {name: log.register(3, counter_address(name)) for name in COUNTERS}
    if None in counts.values():
        failures.append("the final counter reads are missing")
        return failures, report
    sent = sum(expected["sent"].values())
    model_detects = sum(expected["model_detects"].values())
    jobs = {(job["ch"], job["seq"]): job for job in expected["jobs"]}
    for name in LOSSES:
        if counts[name]:
            failures.append(f"CNT_{name} is {counts[name]}")
    if mode != "mixed" and counts["PEND_DROP"]:
        failures.append(f"CNT_PEND_DROP is {counts['PEND_DROP']}")
    if counts["DETECT"] != model_detects or counts["FALSE_ALARM"] != expected["model_false_alarms"]:
        failures.append(f"CNT_DETECT {counts['DETECT']} and CNT_FALSE_ALARM {counts['FALSE_ALARM']} differ from "
                        f"the model's {model_detects} and {expected['model_false_alarms']}")
    verified = counts["DETECT"] - counts["FALSE_ALARM"]
    if verified < sent:
        failures.append(f"{sent - verified} of {sent} bursts were missed ({verified} detections passed "
                        f"verification, the model has {len(jobs)} jobs)")
    elif verified > sent:
        failures.append(f"{verified - sent} detections in noise passed verification")
    if counts["JOB_CREATED"] + counts["PEND_DROP"] != len(jobs):
        failures.append(f"CNT_JOB_CREATED {counts['JOB_CREATED']} and CNT_PEND_DROP {counts['PEND_DROP']} "
                        f"do not add up to the model's {len(jobs)} jobs")
    if counts["JOB_DONE"] != counts["JOB_CREATED"]:
        failures.append(f"CNT_JOB_DONE {counts['JOB_DONE']} differs from CNT_JOB_CREATED {counts['JOB_CREATED']}")
    for word in range(gen.NUM_CH // 32):
        overflow = log.register(3, REGS["REG_CH_OVERFLOW"] + 4 * word)
        if overflow:
            failures.append(f"CH_OVERFLOW[{word}] is {overflow:#x}")

    # Completions, status records and payloads
    memory = load_dump(run_dir / "dump.txt", layout["dump_start"], layout["dump_length"])

    def area(base, slot, size):
        offset = base - layout["dump_start"] + slot * size
        return memory[offset:offset + size]

    # Check as many completion slots as the model has jobs, less the drops the mixed case reports
    head = log.register(3, REGS["REG_COMP_HEAD"])
    slots = 1 << layout["comp_log2"]
    want_done = len(jobs) - (counts["PEND_DROP"] if mode == "mixed" else 0)
    if head != want_done or counts["JOB_DONE"] != want_done:
        failures.append(f"COMP_HEAD {head} and CNT_JOB_DONE {counts['JOB_DONE']}, expected {want_done} "
                        f"completions of the model's {len(jobs)} jobs")
    if want_done > slots:
        failures.append(f"{want_done} completions overrun the {slots}-entry ring of the run")
    seen = {}
    mismatches = 0
    last_seq = {}
    for slot in range(min(want_done, slots)):
        raw = area(layout["comp_base"], slot, records.COMP_BYTES)
        comp = records.parse_comp(raw)
        key = (comp["ch"], comp["seq"])
        job = jobs.get(key)
        tag = f"completion {slot} (ch {comp['ch']}, seq {comp['seq']})"
        if job is None:
            failures.append(f"{tag}: no such job in the model: {comp}")
            mismatches += 1
            continue
        if key in seen:
            failures.append(f"{tag}: completed twice, in slots {seen[key]} and {slot}")
        seen[key] = slot
        if comp["seq"] <= last_seq.get(comp["ch"], -1):
            failures.append(f"{tag}: out of order after seq {last_seq[comp['ch']]}")
        last_seq[comp["ch"]] = comp["seq"]
        problems = []
        want_comp = records.pack_comp(reserved_flags=job["comp_flags"], status=job["status"], ch=job["ch"],
                                      seq=job["seq"], slot=slot, phase=1)
        if raw != want_comp:
            problems.append(f"entry {comp}, expected {records.parse_comp(want_comp)}")
        status = area(layout["status_base"], slot, records.STATUS_BYTES)
        if status.hex() != job["status_record"]:
            problems.append(f"status record {records.parse_status(status)}, "
                            f"expected {records.parse_status(bytes.fromhex(job['status_record']))}")
        payload_slot = area(layout["payload_base"], slot, records.PAYLOAD_SLOT_BYTES)
        want = bytes.fromhex(job["payload"]) if job["payload"] else b""
        if payload_slot[:len(want)] != want:
            wrong = sum(bin(a ^ b).count("1") for a, b in zip(payload_slot, want))
            problems.append(f"payload differs from the model in {wrong} bits")
        if any(byte != gen.FILL for byte in payload_slot[len(want):]):
            problems.append(f"payload slot written past byte {len(want)}")
        if job["iterations"] != expected["iter_limit"][str(job["ch"])]:
            problems.append(f"the model ran {job['iterations']} iterations, the test needs the limit")
        if problems:
            mismatches += 1
            failures += [f"{tag}: {text}" for text in problems]
    missing = [key for key in jobs if key not in seen]
    if mode != "mixed" and missing:
        failures.append(f"{len(missing)} jobs never completed, first {missing[:4]}")
    elif len(missing) != counts["PEND_DROP"]:
        failures.append(f"{len(missing)} jobs never completed, CNT_PEND_DROP is {counts['PEND_DROP']}")

    # Every job entry must be fetched once, except a dropped one
    backlog, unfetched, twice = fetch_backlog(log, layout)
    ring_bytes = layout["ring_size"] * gen.PAGE

    def ring_names(found):
        return ", ".join(f"ch {(address - layout['ring_base']) // ring_bytes} at {address:#x}"
                         for _, address in found[:8])

    if len(unfetched) > counts["PEND_DROP"]:
        failures.append(f"{len(unfetched)} headers were written and never fetched: {ring_names(unfetched)}")
    if twice:
        failures.append(f"{len(twice)} headers were fetched twice: {ring_names(twice)}")

    # Latency from the burst's last symbol to its completion entry
    comp_end = layout["comp_base"] + slots * records.COMP_BYTES
    completed_at = {}
    for cycle, ident, address, beats in log.writes:
        if ident == 1 and layout["comp_base"] <= address < comp_end:
            first = (address - layout["comp_base"]) // records.COMP_BYTES
            for slot in range(first, first + beats):
                completed_at.setdefault(slot, cycle)
    latencies = []
    by_slot = {slot: key for key, slot in seen.items()}
    for slot, key in by_slot.items():
        job = jobs[key]
        marks = log.marks.get(job["ch"], [])
        if job["index"] < len(marks) and slot in completed_at:
            latencies.append((completed_at[slot] - marks[job["index"]], key))
    worst = max(latencies) if latencies else (0, None)

    # Engine load over one burst period
    busy = wide_counter(log, 2, "CNT_BUSY")
    iter_bits = wide_counter(log, 2, "CNT_ITER_BITS")
    window = None
    if 1 in log.reg_reads and 2 in log.reg_reads:
        window = log.reg_reads[2]["cycle"][0] - log.reg_reads[1]["cycle"][0]
    total_busy = wide_counter(log, 3, "CNT_BUSY")
    total_bits = wide_counter(log, 3, "CNT_ITER_BITS")
    if total_busy is None or not total_bits:
        failures.append("the engine cost could not be measured (CNT_BUSY or CNT_ITER_BITS missing or 0)")
    elif total_busy > ENGINE_BUDGET * total_bits:
        failures.append(f"engine cost {total_busy / total_bits:.2f} cycles per information bit per iteration, "
                        f"over the budget of {ENGINE_BUDGET:.0f}")

    report.append(f"case {expected['case']}: {sent} bursts sent, {model_detects} detected by the model, "
                  f"{counts['DETECT']} by the design")
    report.append(f"jobs: {len(jobs)} expected, {counts['JOB_CREATED']} created, {head} completed, "
                  f"{len(seen)} matched, {mismatches} mismatches")
    report.append("counters: " + ", ".join(f"{name} {counts[name]}" for name in COUNTERS))
    report.append(f"drops: overflow {counts['OVERFLOW']}, ring full {counts['RING_FULL']}, "
                  f"pending {counts['PEND_DROP']}, missed detections {max(0, sent - verified)}")
    if busy is not None and window:
        report.append(f"engine busy {busy} of {window} cycles in one burst period: {100.0 * busy / window:.1f}%")
    if total_busy is not None and total_bits:
        report.append(f"engine cost {total_busy / total_bits:.2f} cycles per information bit per iteration "
                      f"(budget {ENGINE_BUDGET:.0f}; {total_busy} busy cycles, {total_bits} bit iterations "
                      f"since the window start)")
    report.append(f"deepest backlog of created jobs not yet fetched: {backlog} "
                  f"(queue of {QUEUE_DEPTH}, the rest in pending slots)")
    if worst[1] is not None:
        report.append(f"worst burst end to completion: {worst[0]} cycles, {1e3 * worst[0] / CLOCK_HZ:.2f} ms "
                      f"(ch {worst[1][0]}, seq {worst[1][1]})")
    report.append(f"simulation: {log.summary['cycle']} cycles")
    return failures, report


if __name__ == "__main__":
    import argparse

    parser = argparse.ArgumentParser()
    parser.add_argument("run_dir")
    parser.add_argument("--mode", default="full")
    args = parser.parse_args()
    failures, report = check(args.run_dir, args.mode)
    for line in report:
        print(f"check: {line}")
    for line in failures[:40]:
        print(f"check: FAIL {line}")
    print(f"check: {'FAILED, ' + str(len(failures)) + ' failures' if failures else 'passed'}")
    sys.exit(1 if failures else 0)
