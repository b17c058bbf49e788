"""Pilot-anchored loops on a copy of the front-end model, paired with the present loops."""

import math
import multiprocessing
import sys
import time
from dataclasses import dataclass, field, replace

import numpy as np

import common
import sync_paired
from common import burst, channel, frontend
from model.fixed import bits, clamp, sat, to_signed

# Loop updates in record units (architecture, Tracking loop budget)
PHASE_GAIN = 192
FREQ_GAIN = 96
TIMING_GAIN = 16
PILOT_SHIFT = 2
LEAD_SHIFT = 1

# Wide stage up to the end of a pilot group, which then loads the mean
# frequency of its last data segment into the narrow stage
WIDE = (1024, 2048, 1, 0)
SWITCH_GROUP = 4

# Slip correction in the narrow stage: leaky group sum with decay 1/2,
# threshold 3/16 cycle (tan 67.5° is about 77/32), step of a quarter cycle
# in 2^-24 cycle
SLIP_TAN = (77, 32)
QUARTER = 1 << 22
CORRECT_FROM = SWITCH_GROUP + 1

# Pilot verification after four groups, at a quarter of the expected real sum
VERIFY_GROUPS = 4
VERIFY_MIN = 272

OPERATING_POINT = {(1024, "default"): 4.50, (1024, "lean"): 4.46, (64, "default"): 7.80, (64, "lean"): 7.81}
LOOPS = ("present", "float", "fixed")


@dataclass
class Channel:
    """State of the new loops that the prototype keeps beside the record."""

    shift: int = 0
    narrow: bool = False
    freq_sum: int = 0
    freq_count: int = 0
    phase_fraction: float = 0.0
    prev: tuple = None
    group: list = field(default_factory=lambda: [0, 0])
    slip_sum: list = field(default_factory=lambda: [0, 0])
    verify_sum: int = 0
    groups: int = 0
    corrections: int = 0
    dropped: bool = False


def symbol_kind(profile, strobe):
    """Kind of the symbol of matched-filter output strobe, and its pilot index."""
    if strobe <= profile.lead_len:
        return burst.KIND_LEAD, None
    is_pilot, index, seg = frontend.spilled_position(strobe - profile.lead_len - 1, profile)
    if is_pilot and (seg + 1) * profile.d < profile.n:
        return burst.KIND_PILOT, index
    return burst.KIND_DATA, None


def fade_angle(view, cfg):
    """Phase in cycles that fol_fade's premultiply takes off, 0 without fade or estimate."""
    if not cfg.fade_en:
        return 0.0
    gain = frontend.FADE_SLICE.unpack(bits(view, frontend.FADE_BASE + 63, frontend.FADE_BASE))
    if gain["g_re"] == 0 and gain["g_im"] == 0:
        return 0.0
    return math.atan2(gain["g_im"], gain["g_re"]) / (2 * math.pi)


def sync_step(tok, cfg, loops, chan, sample, probe):
    """fol_sync with the present loop update or the new one; probe collects strobe times and NCO phases."""
    cleared = dict(interp_cnt=0, interp_strobe=0, interp=[(0, 0), (0, 0)], freq_est=0, timing_est=0)
    if not tok.valid or tok.is_reset:
        return replace(tok, **cleared)
    state = frontend.rec_common(tok.rec)
    if state["mode"] not in (frontend.MODE_LEAD, frontend.MODE_VERIFY, frontend.MODE_TRACK):
        return replace(tok, **cleared)
    view = frontend.rec_view(tok.rec)
    st = frontend.SYNC_SLICE.unpack(frontend.sync_slice(view))

    # Apply the error terms of the previous sample
    if state["err_valid"]:
        ec, et = state["err_carrier"], state["err_timing"]
        if loops == "present":
            limit = min(cfg.doppler_rate_max, 2047)
            step = frontend.loop_step(state["sym_cnt"])
            kp = min(cfg.carrier_kp + step, 15)
            ki = min(cfg.carrier_ki + 2 * step, 15)
            kr = cfg.carrier_kr + 3 * step
            st["rate"] = clamp(st["rate"] + ((ec << 14) >> kr), -limit, limit)
            st["freq"] = sat(st["freq"] + ((ec << 22) >> ki) + st["rate"], 28)
            st["phase"] = (st["phase"] + ((ec << 14) >> kp)) % (1 << 24)
            st["trate"] = sat(st["trate"] + ((et << 10) >> cfg.timing_ki), 12)
            st["pos"] = clamp(st["pos"] + ((et << 10) >> cfg.timing_kp), 0, (1 << 20) - 1)
        else:
            if chan.narrow or not SWITCH_GROUP:
                weighted = ec << chan.shift
                st["phase"] = (st["phase"] + PHASE_GAIN * weighted) % (1 << 24)
                st["freq"] = sat(st["freq"] + FREQ_GAIN * weighted, 28)
            else:
                phase_gain, freq_gain, pilot_shift, lead_shift = WIDE
                shift = {PILOT_SHIFT: pilot_shift, LEAD_SHIFT: lead_shift}.get(chan.shift, 0)
                weighted = ec << shift
                st["phase"] = (st["phase"] + phase_gain * weighted) % (1 << 24)
                st["freq"] = sat(st["freq"] + freq_gain * weighted, 28)
                if chan.shift == 0:
                    chan.freq_sum += st["freq"]
                    chan.freq_count += 1
            st["pos"] = clamp(st["pos"] + TIMING_GAIN * et, 0, (1 << 20) - 1)
        state["err_valid"] = 0

    # Derotate
    index = bits(st["phase"], 23, 16)
    c, s = frontend.COS_TABLE[index], frontend.SIN_TABLE[index]
    x_re, x_im = tok.sample
    d_re = sat((x_re * c + x_im * s + (1 << 15)) >> 16, 10)
    d_im = sat((x_im * c - x_re * s + (1 << 15)) >> 16, 10)

    # Interpolate up to two points
    window = [frontend.unpack_iq10(st["h3"]), frontend.unpack_iq10(st["h2"]), frontend.unpack_iq10(st["h1"]),
              (d_re, d_im)]
    step = frontend.INTERP_ONE + st["trate"]
    interp = [(0, 0), (0, 0)]
    strobe = 0
    count = 0
    pos = st["pos"]
    while pos < frontend.INTERP_ONE and count < 2:
        mu = bits(pos, 18, 9)
        interp[count] = tuple(frontend.farrow(*(w[part] for w in window), mu) for part in (0, 1))
        if st["sym_next"] and probe is not None:
            at = sample - 2 + pos / frontend.INTERP_ONE
            nco = st["phase"] / 2 ** 24 - (sample - at) * st["freq"] / 2 ** 32
            probe.append((state["mode"], state["sym_cnt"], at, nco + fade_angle(view, cfg)))
        strobe |= st["sym_next"] << count
        st["sym_next"] ^= 1
        count += 1
        pos += step
    if pos >= frontend.INTERP_ONE:
        pos -= frontend.INTERP_ONE
    st["pos"] = pos

    # Advance the NCO; the floating-point loop keeps the bits that the shift drops
    if loops == "float":
        advance = st["freq"] / 256 + chan.phase_fraction
        whole = math.floor(advance)
        chan.phase_fraction = advance - whole
        st["phase"] = (st["phase"] + whole) % (1 << 24)
    else:
        st["phase"] = (st["phase"] + (st["freq"] >> 8)) % (1 << 24)
    st["h3"], st["h2"], st["h1"] = st["h2"], st["h1"], frontend.pack_iq10(d_re, d_im)
    st["marker"], st["reserved"] = 1, 0

    freq_est = to_signed(bits(st["freq"] % (1 << 28), 27, 12), 16)
    view = frontend.with_sync_slice(view, frontend.SYNC_SLICE.pack(st))
    return replace(tok, rec=frontend.make_rec(state, view), interp_cnt=count, interp_strobe=strobe,
                   interp=interp, freq_est=freq_est, timing_est=st["trate"])


def slip_test(chan, loops):
    """Quarter-cycle steps that the leaky group sum asks for (0 when it stays within 3/16 cycle)."""
    re, im = chan.slip_sum
    if loops == "float":
        angle = math.atan2(im, re) / (2 * math.pi)
        return int(round(4 * angle)) if abs(angle) >= 3 / 16 else 0
    num, den = SLIP_TAN
    if re > 0 and abs(im) * den < num * re:
        return 0
    if re < -abs(im):
        return 2
    return 1 if im > 0 else -1


def anchor(tok, cfg, loops, chan, spill):
    """Pilot-group vectors, slip correction and pilot verification after fol_mf."""
    extra = tok.extra
    if "strobe" not in extra or extra["strobe"] < frontend.MF_FIRST:
        return tok
    state = frontend.rec_common(tok.rec)
    profile = frontend.record_profile(cfg, state)
    strobe, y, q, d = extra["strobe"], extra["y"], extra["q"], extra["d"]
    kind, index = symbol_kind(profile, strobe)

    # Weight the error term just written, which measures the previous symbol
    before = chan.prev
    shifts = {burst.KIND_LEAD: LEAD_SHIFT, burst.KIND_PILOT: PILOT_SHIFT, burst.KIND_DATA: 0}
    chan.shift = shifts[before[0]] if before is not None else LEAD_SHIFT
    mf = frontend.MF_SLICE.unpack(frontend.rec_view(tok.rec) & ((1 << 192) - 1))
    r1 = (mf["amp"] * 131 + 512) >> 10
    if before is not None and before[0] == burst.KIND_PILOT:
        _, pilot, y_prev, q_prev, d_prev, d_prev2 = before
        chan.group[0] += d_prev * y_prev
        chan.group[1] += d_prev * (q_prev - r1 * (d - d_prev2))

        # Close the group after its last pilot
        if pilot == profile.p - 1:
            chan.groups += 1
            gre, gim = chan.group
            if loops == "float":
                chan.slip_sum = [chan.slip_sum[0] / 2 + gre, chan.slip_sum[1] / 2 + gim]
            else:
                chan.slip_sum = [(chan.slip_sum[0] >> 1) + gre, (chan.slip_sum[1] >> 1) + gim]
            chan.verify_sum += gre
            chan.group = [0, 0]
            steps = slip_test(chan, loops) if chan.groups >= CORRECT_FROM else 0
            rec = tok.rec
            view = frontend.rec_view(rec)
            st = frontend.SYNC_SLICE.unpack(frontend.sync_slice(view))
            if chan.groups == SWITCH_GROUP and chan.freq_count:
                chan.narrow = True
                if loops == "float":
                    st["freq"] = int(round(chan.freq_sum / chan.freq_count))
                else:
                    st["freq"] = (chan.freq_sum + chan.freq_count // 2) // chan.freq_count
            chan.freq_sum = chan.freq_count = 0
            if steps:
                chan.corrections += 1
                st["phase"] = (st["phase"] + steps * QUARTER) % (1 << 24)
                for _ in range(steps % 4):
                    chan.slip_sum = [chan.slip_sum[1], -chan.slip_sum[0]]
            rec = frontend.make_rec(state, frontend.with_sync_slice(view, frontend.SYNC_SLICE.pack(st)))
            if chan.groups == VERIFY_GROUPS and chan.verify_sum < VERIFY_MIN and state["mode"] != frontend.MODE_SEARCH:
                chan.dropped = True
                state.update(mode=frontend.MODE_SEARCH, hold=0, sym_cnt=0, err_carrier=0, err_timing=0,
                             err_valid=0)
                rec = frontend.make_rec(state, frontend.rec_view(rec))
                drop_current(spill, tok.ch)
            tok = replace(tok, rec=rec)
    d_before = before[4] if before is not None else 1
    chan.prev = (kind, index, y, q, d, d_before)
    return tok


def drop_current(spill, ch):
    """Rewind the ring write position of the burst being stored, as a channel reset does."""
    current = spill.current.pop(ch, None)
    if current is not None:
        spill.write[ch] = (spill.write.get(ch, 0) - current.size) % spill.units
        spill.used[ch] = spill.used.get(ch, 0) - current.size


@dataclass
class Run:
    bursts: list
    probe: list
    corrections: int = 0
    drops: int = 0


def run_channel(samples, cfg, loops):
    """One channel's samples through acquisition, the chosen loops, fade and matched filter."""
    spill = frontend.Spill(ring_size_pages=16)
    record = 0
    chan = Channel()
    result = Run(bursts=[], probe=[])
    probe = None
    for sample, (i_val, q_val) in enumerate(samples):
        tok = frontend.sample_token(0, i_val, q_val, record, cfg.ch_profile[0])
        tok = frontend.acq_step(tok, cfg)
        if tok.detect:
            result.corrections += chan.corrections
            result.drops += int(chan.dropped)
            chan = Channel()
            probe = []
            result.probe.append(probe)
        tok = sync_step(tok, cfg, loops, chan, sample, probe)
        if cfg.fade_en:
            tok = frontend.fade_step(tok, cfg)
        tok = frontend.mf_step(tok, cfg)
        if loops != "present":
            tok = anchor(tok, cfg, loops, chan, spill)
        done = spill.token(tok, cfg, sample)
        if done is not None:
            done.probe = probe
            result.bursts.append(done)
        record = tok.rec
    result.corrections += chan.corrections
    result.drops += int(chan.dropped)
    return result


def carrier_phase(impairments, t_rx, step):
    """Carrier phase in cycles at receiver time t_rx (symbols), with an optional (time, cycles) step."""
    phase = impairments.phase / (2 * np.pi) + impairments.freq * t_rx + 0.5 * impairments.rate * t_rx ** 2
    if step is not None:
        phase = phase + np.where(t_rx >= step[0], step[1], 0.0)
    return phase


def receive(bst, total, impairments, clock, rng, step=None):
    """Received samples with a symbol-clock offset, and the ideally synchronized twin from the same noise."""
    k = np.arange(total)
    t_rx = (k - impairments.delay) / 2
    carrier = np.exp(2j * np.pi * carrier_phase(impairments, t_rx, step))
    clean = burst.waveform(bst, t_rx * (1 + clock)) * carrier
    noise = channel.awgn(np.zeros(total, dtype=complex), impairments.esn0_db, rng)
    samples = clean + noise
    start = int(math.floor(impairments.delay))
    length = 2 * len(bst.alpha)
    twin = burst.waveform(bst, np.arange(length) / 2) + (noise * np.conj(carrier))[start:start + length]
    return burst.quantize_iq(samples, common.LEVEL), burst.quantize_iq(twin, common.LEVEL)


def truth_errors(probe, impairments, clock, profile, step=None):
    """Carrier error (cycle, wrapped) and timing error (symbol) of each strobe of a burst."""
    errors = []
    for mode, count, at, nco in probe:
        t_rx = (at - impairments.delay) / 2
        claimed = 37 + count if mode == frontend.MODE_LEAD else 24 + profile.lead_len + count
        carrier = float(carrier_phase(impairments, t_rx, step))
        phase = (nco - carrier + 0.5) % 1 - 0.5
        errors.append((mode, count, phase, t_rx * (1 + clock) - claimed))
    return errors


def slipped(errors, profile):
    """A group end where the carrier is a quarter cycle or the strobe half a symbol off, and the worst errors."""
    period = profile.d + profile.p
    worst = [0.0, 0.0]
    slip = False
    for n, (mode, count, phase, timing) in enumerate(errors):
        if mode == frontend.MODE_LEAD or count < 10:
            continue
        if (count - 10) % period == period - 1 or n == len(errors) - 1:
            worst = [max(worst[0], abs(phase)), max(worst[1], abs(timing))]
            slip = slip or abs(phase) >= 0.25 or abs(timing) >= 0.5
    return slip, worst


def paired_task(task):
    """Every loop version on the same bursts; counts per version."""
    rng = np.random.default_rng(task["seed"])
    profile = task["profile"]
    esn0_db = common.esn0_of(task["ebn0"], profile)
    cfg = common.link_config(profile, task["fade_en"], {})
    if task.get("tau") is not None:
        cfg = common.link_config(replace(profile, verify_thr=task["tau"] << 8), task["fade_en"], {})
    rate_max = task.get("rate_max", 2.0 * min(cfg.doppler_rate_max, 2047) / 2 ** 32)
    loops = task["loops"]
    tally = {name: dict(missed=0, false_jobs=0, detected=0, slips=0, sync_failures=0, failures=0,
                        corrections=0, drops=0, false_drops=0) for name in loops}
    jobs = {name: [] for name in loops}
    for _ in range(task["count"]):
        bst = burst.random_burst(rng, profile)
        freq = task.get("freq")
        impairments = channel.random_impairments(rng, max_freq=common.ACQ_FREQ_RANGE, max_rate=rate_max,
                                                 delay_range=common.LEAD_IN, esn0_db=esn0_db)
        if freq is not None:
            impairments.freq = freq * (1 if rng.random() < 0.5 else -1)
        if task.get("rate_edge"):
            impairments.rate = rate_max * (1 if rng.random() < 0.5 else -1)
        clock = task.get("clock", 0.0) * (1 if rng.random() < 0.5 else -1)
        step = None
        if task.get("step"):
            first = burst.PREAMBLE_LEN + profile.lead_len + (SWITCH_GROUP + 1) * (profile.d + profile.p)
            step = (rng.uniform(first, len(bst.alpha) - 40), task["step"] * (1 if rng.random() < 0.5 else -1))
        total = int(impairments.delay) + 2 * len(bst.alpha) + 32
        (i_val, q_val), twin = receive(bst, total, impairments, clock, rng, step)
        items = list(zip(i_val.tolist(), q_val.tolist()))
        for name in loops:
            run = run_channel(items, cfg, name)
            good = [n for n, b in enumerate(run.bursts) if common.aligned(b, bst)]
            tally[name]["false_jobs"] += len(run.bursts) - len(good)
            tally[name]["corrections"] += run.corrections
            tally[name]["drops"] += run.drops
            if not good:
                tally[name]["missed"] += 1
                continue
            errors = truth_errors(run.bursts[good[0]].probe, impairments, clock, profile, step)
            slip, _ = slipped(errors, profile)
            tally[name]["slips"] += int(slip)
            jobs[name].append((bst.info, run.bursts[good[0]], twin))

    # Decode every job and, where it fails, its ideally synchronized twin
    for name in loops:
        if not jobs[name]:
            continue
        infos = [job[0] for job in jobs[name]]
        decided = common.decode_fixed(profile, [job[1] for job in jobs[name]], task["table"])
        failed = [n for n, info in enumerate(infos) if np.any(decided[n] != info)]
        twins = sync_paired.ideal_twins(profile, [jobs[name][n][2] for n in failed])
        usable = [(n, spill) for n, spill in zip(failed, twins) if spill is not None]
        again = common.decode_fixed(profile, [spill for _, spill in usable], task["table"])
        tally[name]["detected"] += len(infos)
        tally[name]["failures"] += len(failed)
        tally[name]["sync_failures"] += sum(int(not np.any(b != infos[n])) for (n, _), b in zip(usable, again))
    return tally


def main():
    global PHASE_GAIN, FREQ_GAIN, TIMING_GAIN, PILOT_SHIFT, LEAD_SHIFT, VERIFY_MIN, SWITCH_GROUP, CORRECT_FROM
    parser = common.link_parser("Pilot-anchored loops against the present loops on paired bursts")
    parser.set_defaults(chunk=4)
    parser.add_argument("--bursts", type=int, default=200, help="bursts per point")
    parser.add_argument("--k", type=int, choices=[64, 1024], action="append", help="burst lengths (default both)")
    parser.add_argument("--loops", default=",".join(LOOPS), help="loop versions, comma-separated")
    parser.add_argument("--edge", choices=["none", "clock", "freq", "rate", "step"], default="none",
                        help="put every burst at an edge: 100 ppm clock, 0.02 cycle per symbol, the largest "
                             "Doppler-rate clamp, or a quarter-cycle carrier step in the narrow stage")
    parser.add_argument("--gains", help="phase, frequency and timing gains and pilot and lead shifts, "
                                        "comma-separated, in record units (default 192,96,16,2,1)")
    parser.add_argument("--switch", type=int, default=SWITCH_GROUP,
                        help="pilot group that ends the wide stage (0: one bandwidth)")
    parser.add_argument("--correct-from", type=int, default=CORRECT_FROM,
                        help="first pilot group at which the slip correction may fire")
    parser.add_argument("--verify-min", type=int, default=VERIFY_MIN, help="pilot verification threshold")
    parser.add_argument("--tau", type=int, help="lead verification weight tau (default: the profile's)")
    args = parser.parse_args()
    loops = args.loops.split(",")
    if args.gains:
        PHASE_GAIN, FREQ_GAIN, TIMING_GAIN, PILOT_SHIFT, LEAD_SHIFT = (int(v) for v in args.gains.split(","))
    VERIFY_MIN, SWITCH_GROUP, CORRECT_FROM = args.verify_min, args.switch, args.correct_from
    edge = {"none": {}, "clock": dict(clock=100e-6), "freq": dict(freq=0.02),
            "rate": dict(rate_max=2.0 * 2047 / 2 ** 32, rate_edge=True), "step": dict(step=0.25)}[args.edge]
    print(f"track-paired: {args.bursts} bursts a point, loops {', '.join(loops)}, edge {args.edge}, gains "
          f"{PHASE_GAIN},{FREQ_GAIN},{TIMING_GAIN},{PILOT_SHIFT},{LEAD_SHIFT}, wide stage to group {SWITCH_GROUP}, "
          f"corrections from group {CORRECT_FROM}, "
          f"pilot verification {VERIFY_MIN}, "
          f"jobs {args.jobs}", flush=True)
    started = time.time()
    for k in args.k or [1024, 64]:
        profile = common.link_profile(k)
        for build in common.builds(args):
            ebn0 = OPERATING_POINT[(k, build)]
            base = dict(profile=profile, fade_en=build == "default", ebn0=ebn0, loops=loops, tau=args.tau,
                        table=common.maxstar_table() if build == "default" else None, **edge)
            chunks = -(-args.bursts // args.chunk)
            tasks = [dict(base, count=args.chunk, seed=[args.seed, k, int(round(1000 * ebn0)), n])
                     for n in range(chunks)]
            total = {name: {} for name in loops}
            with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
                for done, tally in enumerate(pool.imap_unordered(paired_task, tasks), 1):
                    for name in loops:
                        for key, value in tally[name].items():
                            total[name][key] = total[name].get(key, 0) + value
                    if done % 10 == 0 or done == chunks:
                        print(f"  K = {k}, {build}: {done * args.chunk} bursts, slips "
                              + ", ".join(f"{name} {total[name]['slips']}" for name in loops)
                              + f", {time.time() - started:.0f} s", flush=True)
            bursts = chunks * args.chunk
            for name in loops:
                counts = total[name]
                print(f"K = {k}, {build} build, Eb/N0 {ebn0:.2f} dB, {name} loops: slips {counts['slips']} of "
                      f"{counts['detected']} detected, synchronization failures {counts['sync_failures']}, "
                      f"decoding failures {counts['failures']}, missed {counts['missed']} of {bursts}, "
                      f"jobs off the first data symbol {counts['false_jobs']}, corrections {counts['corrections']}, "
                      f"pilot-verification drops {counts['drops']}", flush=True)
    print(f"track-paired: wall time {time.time() - started:.0f} s", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
