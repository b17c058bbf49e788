"""Carrier and timing loop budget at the normalized input level."""

import argparse
import math
import sys
from fractions import Fraction

import numpy as np

import common
from common import burst, channel, frontend
from model import gmsk

# Operating points: ideal synchronization at BER 1e-4 plus 0.5 dB
OPERATING_POINT = {1024: 4.50, 64: 7.80}

# Loop constants per symbol update, each a sum of at most two powers of two
CARRIER_KP = Fraction(3, 256)
CARRIER_KI = Fraction(3, 65536)
TIMING_KT = Fraction(1, 64)
PILOT_WEIGHT = 4
LEAD_WEIGHT = 1
LEAD_FREQ_WEIGHT = 1

# Wide stage up to the end of a pilot group, at the gains of the earlier
# loops' first stage
WIDE_KP = Fraction(1, 16)
WIDE_KI = Fraction(1, 1024)
WIDE_PILOT_WEIGHT = 2
SWITCH_GROUP = 4

# Matched-filter delay from the symbol an error term measures to the first
# sample it corrects, in symbol updates
LOOP_DELAY = 6

# Slip correction in the narrow stage: a leaky sum of the pilot-group vectors
# with decay 1/2, which fires at 3/16 cycle and steps the phase by the
# nearest quarter cycle
SLIP_DECAY = 0.5
SLIP_THRESHOLD = 3 / 16

# Pilot verification: real part of the sum over the first groups against a
# fraction of its noise-free value
VERIFY_GROUPS = 4
VERIFY_FRACTION = 0.25

# Specification limits
FREQ_RANGE = 0.02
ACQ_FREQ_RMS = 0.0022
ACQ_PHASE_RMS = 0.02
DOPPLER_RATE = 2 * 2047 / 2 ** 32
DOPPLER_RATE_RESET = 2 * 64 / 2 ** 32
CLOCK_PPM = 100e-6


def known_kinds(bst, index):
    """Class of the symbol an error term measures: known with known neighbours, pilot edge or data."""
    kinds = bst.kind[index - 1:index + 2]
    if kinds[1] == burst.KIND_DATA:
        return "data"
    return "known" if np.all(kinds != burst.KIND_DATA) else "edge"


def detector_run(profile, esn0_db, rng, phase=0.0, timing=0.0):
    """Error terms and outputs of fol_mf on one ideally synchronized burst with a static offset.

    phase is in cycles and timing in symbols (positive: the burst arrives late).
    """
    bst = burst.random_burst(rng, profile)
    impairments = channel.Impairments(delay=2 * timing, phase=2 * np.pi * phase, esn0_db=esn0_db)
    samples, _ = channel.receive(bst, 2 * len(bst.alpha), impairments, rng)
    i_val, q_val = burst.quantize_iq(samples, common.LEVEL)
    cfg = common.link_config(profile, False, {})
    state = frontend.COMMON.unpack(0)
    state.update(mode=frontend.MODE_LEAD, hold=1)
    record = frontend.make_rec(state, 0)
    terms, outputs = [], []
    for m in range(73, len(i_val)):
        tok = frontend.Token(valid=1, rec=record, interp_cnt=1, interp_strobe=int(m % 2 == 0),
                             interp=[(4 * int(i_val[m]), 4 * int(q_val[m])), (0, 0)])
        count = frontend.rec_common(record)["sym_cnt"]
        tok = frontend.mf_step(tok, cfg)
        record = tok.rec

        # Keep tracking past a failed verification, since a static offset is measured
        if tok.verify_fail:
            record = frontend.with_common(record, mode=frontend.MODE_TRACK, hold=1, sym_cnt=count + 1)
        state = frontend.rec_common(record)
        if "strobe" in tok.extra and tok.extra["strobe"] >= frontend.MF_FIRST:
            out = tok.extra["strobe"]
            symbol = 32 + out - 1 if out <= profile.lead_len else bst.spill_start + out - profile.lead_len - 1
            outputs.append((symbol, tok.extra["y"], tok.extra["q"], tok.extra["d"]))
            if out >= frontend.MF_FIRST + 2:
                terms.append((known_kinds(bst, symbol - 1), state["err_carrier"], state["err_timing"]))
        if state["mode"] == frontend.MODE_SEARCH:
            break
    return bst, terms, outputs


def detector_means(profile, esn0_db, rng, bursts, **offset):
    """Mean and variance of each error term by symbol class."""
    sums = {}
    for _ in range(bursts):
        _, terms, _ = detector_run(profile, esn0_db, rng, **offset)
        for kind, carrier, timing in terms:
            sums.setdefault(kind, []).append((carrier, timing))
    return {kind: (np.mean(values, axis=0), np.var(values, axis=0)) for kind, values in sums.items()}


def group_vectors(profile, bst, outputs):
    """Pilot-group vectors (sum of d·y, sum of d·(Q - neighbour term)) in y units."""
    by_symbol = {symbol: (y, q, d) for symbol, y, q, d in outputs}
    amplitude = np.mean([d * y for symbol, y, q, d in outputs if bst.kind[symbol] != burst.KIND_DATA])
    r1 = 0.512 * amplitude
    vectors = []
    start = bst.spill_start
    for first in range(start + profile.d, start + bst.num_syms, profile.d + profile.p):
        if first + profile.p >= start + bst.num_syms:
            break
        re = im = 0.0
        for n in range(first, first + profile.p):
            if n - 1 not in by_symbol or n + 1 not in by_symbol:
                continue
            y, q, d = by_symbol[n]
            before, after = by_symbol[n - 1][2], by_symbol[n + 1][2]
            re += d * y
            im += d * (q - r1 * (after - before))
        vectors.append((re, im))
    return np.array(vectors), amplitude


def update_matrix(gain_p, gain_i, delay):
    """One loop update on the state (e(n), e(n-1) .. e(n-D), frequency error)."""
    size = delay + 2
    matrix = np.zeros((size, size))
    matrix[1:delay + 1, 0:delay] = np.eye(delay)
    matrix[delay + 1, delay] = -gain_i
    matrix[delay + 1, delay + 1] = 1.0
    matrix[0, 0] = 1.0
    matrix[0, delay] = -gain_p - gain_i
    matrix[0, delay + 1] = 1.0
    return matrix


def period_radius(schedule, delay):
    """Spectral radius over one pilot period of a loop whose gains change per update."""
    product = np.eye(delay + 2)
    for gain_p, gain_i in schedule:
        product = update_matrix(gain_p, gain_i, delay) @ product

    # Leave out the frequency state of a first-order loop, whose eigenvalue is 1
    if all(gain_i == 0 for _, gain_i in schedule):
        product = product[:-1, :-1]
    return max(abs(np.linalg.eigvals(product))) ** (1 / len(schedule))


def noise_run(schedule, gain_p, gain_i, delay, rng, periods=2000):
    """RMS loop error, RMS frequency and RMS of the frequency averaged over 32 updates.

    schedule holds (detector gain, weighted noise) per update.
    """
    gains = np.array([g for g, _ in schedule])
    noises = np.array([n for _, n in schedule])
    error = [0.0] * (delay + 1)
    freq = 0.0
    values, freqs = [], []
    for _ in range(periods):
        draws = rng.standard_normal(len(schedule)) * noises
        for gain, noise in zip(gains, draws):
            measured = gain * error[-1] + noise
            freq -= gain_i * measured
            error = [error[0] + freq - gain_p * measured] + error[:-1]
            values.append(error[0])
            freqs.append(freq)
    skip = len(schedule) * 50
    freqs = np.array(freqs[skip:])
    means = freqs[:len(freqs) // 32 * 32].reshape(-1, 32).mean(axis=1)
    return float(np.std(values[skip:])), float(np.std(freqs)), float(np.std(means))


def loop_response(gain_p, gain_i, delay, length=4000):
    """Impulse response of the NCO phase to a unit measurement, and the closed-loop poles."""
    phase = np.zeros(length + 1)
    freq = 0.0
    error = np.zeros(length + delay + 1)
    for n in range(length):
        measured = -phase[n - delay] if n >= delay else 0.0
        if n == 0:
            measured += 1.0
        freq += gain_i * measured
        phase[n + 1] = phase[n] + freq + gain_p * measured
    # Characteristic polynomial of (z - 1)^2 z^D + (Gp (z - 1) + Gi z) = 0
    poly = np.zeros(delay + 3)
    poly[0], poly[1], poly[2] = 1.0, -2.0, 1.0
    poly[-2] += gain_p + gain_i
    poly[-1] += -gain_p
    return phase[1:], np.roots(poly)


def first_order_response(gain, delay, length=4000):
    value = np.zeros(length + 1)
    for n in range(length):
        measured = -value[n - delay] if n >= delay else 0.0
        if n == 0:
            measured += 1.0
        value[n + 1] = value[n] + gain * measured
    poly = np.zeros(delay + 2)
    poly[0], poly[1] = 1.0, -1.0
    poly[-1] += gain
    return value[1:], np.roots(poly)


def damping(poles):
    """Damping of the two slowest poles, and the largest pole radius."""
    slow = sorted(poles, key=abs)[-2:]
    s1, s2 = (np.log(z) for z in slow)
    omega = np.sqrt(s1 * s2)
    return float(np.real(-(s1 + s2) / (2 * omega))), abs(slow[-1])


def passage_time(curve, rho, bandwidth, barrier):
    """Mean time in symbols for the loop error to reach +-barrier from 0.

    curve(x) is the loop's S-curve normalized to unit slope at 0, rho the
    linear loop SNR and bandwidth the one-sided noise bandwidth BL·T. This is
    the first-passage time of the first-order loop. For a sine S-curve and a
    barrier of pi it is half of the standard pi^2 rho I0(rho)^2 / (2 BL T),
    which is the mean time to a slip of a whole cycle.
    """
    x = np.linspace(0, barrier, 4001)
    potential = np.concatenate([[0.0], np.cumsum((curve(x[1:]) + curve(x[:-1])) / 2 * np.diff(x))]) * rho
    inner = np.concatenate([[0.0], np.cumsum((np.exp(-potential[1:]) + np.exp(-potential[:-1])) / 2 * np.diff(x))])
    outer = np.exp(potential) * inner
    return rho / (4 * bandwidth) * np.sum((outer[1:] + outer[:-1]) / 2 * np.diff(x))


def phase_loss(sigma):
    """Loss in dB of the mean amplitude cos(phi) for a Gaussian phase error of sigma cycles."""
    return -20 * math.log10(math.exp(-(2 * math.pi * sigma) ** 2 / 2))


def timing_loss(sigma, rng):
    """Loss in dB of the mean h0 autocorrelation for a Gaussian timing error of sigma symbols."""
    offsets = np.abs(rng.normal(0.0, sigma, 400))
    peak = gmsk.pulse_correlation(0.0)
    return -20 * math.log10(np.mean([gmsk.pulse_correlation(x) for x in offsets]) / peak)


def q_func(x):
    return 0.5 * math.erfc(x / math.sqrt(2))


def table(title, rows):
    print(f"\n{title}", flush=True)
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"  {name:{width}s}  {value}", flush=True)


def main():
    global CARRIER_KP, CARRIER_KI, TIMING_KT, PILOT_WEIGHT, LEAD_WEIGHT, LEAD_FREQ_WEIGHT, WIDE_KP, WIDE_KI
    global WIDE_PILOT_WEIGHT
    parser = argparse.ArgumentParser(description="Loop budget of the carrier and timing loops")
    parser.add_argument("--bursts", type=int, default=3, help="K = 1,024 bursts per offset of the S-curves")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kp", type=Fraction, default=CARRIER_KP, help="carrier proportional gain, as a fraction")
    parser.add_argument("--ki", type=Fraction, default=CARRIER_KI, help="carrier integral gain")
    parser.add_argument("--kt", type=Fraction, default=TIMING_KT, help="timing gain")
    parser.add_argument("--weight", type=int, default=PILOT_WEIGHT, help="pilot weight of the carrier loop")
    parser.add_argument("--lead-weight", type=int, default=LEAD_WEIGHT, help="lead weight of the carrier loop")
    parser.add_argument("--lead-freq-weight", type=int, default=LEAD_FREQ_WEIGHT,
                        help="lead weight of the carrier loop's frequency path")
    parser.add_argument("--wide", help="wide-stage Kp, Ki and pilot weight, comma-separated fractions")
    parser.add_argument("--k", type=int, choices=sorted(OPERATING_POINT), action="append", help="burst lengths")
    args = parser.parse_args()
    CARRIER_KP, CARRIER_KI, TIMING_KT = float(args.kp), float(args.ki), float(args.kt)
    PILOT_WEIGHT, LEAD_WEIGHT, LEAD_FREQ_WEIGHT = args.weight, args.lead_weight, args.lead_freq_weight
    if args.wide:
        WIDE_KP, WIDE_KI, WIDE_PILOT_WEIGHT = (Fraction(v) for v in args.wide.split(","))
    rng = np.random.default_rng(args.seed)
    print(f"loop budget: level {common.LEVEL:.0f} LSB, {args.bursts} bursts per offset, seed {args.seed}", flush=True)

    for k in args.k or sorted(OPERATING_POINT, reverse=True):
        ebn0 = OPERATING_POINT[k]
        profile = common.link_profile(k)
        esn0 = common.esn0_of(ebn0, profile)
        spacing = profile.d + profile.p
        bursts = args.bursts if k == 1024 else 8 * args.bursts
        symbols = common.burst_symbols(profile)
        groups = profile.segments - 1
        print(f"\nK = {k}: Eb/N0 {ebn0:.2f} dB, Es/N0 {esn0:.2f} dB, {symbols} symbols, {groups} pilot groups",
              flush=True)

        # Measure the detectors' S-curves, gains and noise
        phases = np.arange(-12, 13) / 24
        timings = np.arange(-8, 9) / 8
        carrier_curve = {kind: [] for kind in ("known", "edge", "data")}
        timing_curve = {kind: [] for kind in ("known", "edge", "data")}
        for phase in phases:
            stats = detector_means(profile, esn0, rng, bursts, phase=phase)
            for kind in carrier_curve:
                carrier_curve[kind].append(stats[kind][0][0] / 1024)
        for timing in timings:
            stats = detector_means(profile, esn0, rng, bursts, timing=timing)
            for kind in timing_curve:
                timing_curve[kind].append(stats[kind][0][1] / 1024)
        zero = detector_means(profile, esn0, rng, 2 * bursts)
        gain_c = {kind: (np.interp(1 / 24, phases, c) - np.interp(-1 / 24, phases, c)) / (2 / 24)
                  for kind, c in carrier_curve.items()}
        gain_t = {kind: (np.interp(1 / 8, timings, c) - np.interp(-1 / 8, timings, c)) / (2 / 8)
                  for kind, c in timing_curve.items()}
        noise_c = {kind: math.sqrt(zero[kind][1][0]) / 1024 for kind in zero}
        noise_t = {kind: math.sqrt(zero[kind][1][1]) / 1024 for kind in zero}
        share = {"known": (profile.p - 2) / spacing, "edge": 2 / spacing, "data": profile.d / spacing}
        weight = {"known": PILOT_WEIGHT, "edge": PILOT_WEIGHT, "data": 1}
        table(f"K = {k}: error detectors (err_carrier in cycles, err_timing in symbols, per term)",
              [(f"{kind} symbols, share {share[kind]:.3f}",
                f"carrier gain {gain_c[kind]:.3f} noise {noise_c[kind]:.4f}   "
                f"timing gain {gain_t[kind]:.3f} noise {noise_t[kind]:.4f}") for kind in ("known", "edge", "data")])
        table(f"K = {k}: carrier S-curve, mean term (cycle) against phase error (cycle)",
              [(f"{phase:+.3f}", "  ".join(f"{kind} {carrier_curve[kind][n]:+.4f}" for kind in carrier_curve)
                + f"  weighted {sum(share[kd] * weight[kd] * carrier_curve[kd][n] for kd in share):+.4f}")
               for n, phase in enumerate(phases)])
        table(f"K = {k}: timing S-curve, mean term (symbol) against timing error (symbol)",
              [(f"{timing:+.3f}", "  ".join(f"{kind} {timing_curve[kind][n]:+.4f}" for kind in timing_curve)
                + f"  average {sum(share[kd] * timing_curve[kd][n] for kd in share):+.4f}")
               for n, timing in enumerate(timings)])

        # Average gain and noise per symbol with the pilot weight
        rows = []
        results = {}
        for name, gains, noises, curve, axis in (("carrier", gain_c, noise_c, carrier_curve, phases),
                                                  ("timing", gain_t, noise_t, timing_curve, timings)):
            for label, weights in (("every term at weight 1", {"known": 1, "edge": 1, "data": 1}),
                                   (f"pilot weight {PILOT_WEIGHT}", weight)):
                mean_gain = sum(share[kd] * weights[kd] * gains[kd] for kd in share)
                variance = sum(share[kd] * (weights[kd] * noises[kd]) ** 2 for kd in share)
                total = np.array([sum(share[kd] * weights[kd] * curve[kd][n] for kd in share)
                                  for n in range(len(axis))])
                results[(name, label)] = (mean_gain, variance / mean_gain ** 2, total / mean_gain)
                crossings = [f"{(axis[n] + axis[n + 1]) / 2:+.3f}" for n in range(len(axis) - 1)
                             if total[n] < 0 <= total[n + 1]]
                rows.append((f"{name}, {label}",
                             f"gain {mean_gain:.3f} per symbol, measurement variance {variance / mean_gain ** 2:.4f} "
                             f"per symbol, stable points near {', '.join(crossings)}"))
        table(f"K = {k}: average detector per symbol", rows)

        # Carrier loop with the delay counted
        mean_gain, _, curve = results[("carrier", f"pilot weight {PILOT_WEIGHT}")]
        gp, gi = CARRIER_KP * mean_gain, CARRIER_KI * mean_gain
        response, poles = loop_response(gp, gi, LOOP_DELAY)
        bandwidth = 0.5 * np.sum(response ** 2)
        zeta, radius = damping(poles)
        period = ["data"] * profile.d + ["edge"] + ["known"] * (profile.p - 2) + ["edge"]
        kp, ki = float(CARRIER_KP), float(CARRIER_KI)
        period_pole = period_radius([(kp * weight[kd] * gain_c[kd], ki * weight[kd] * gain_c[kd]) for kd in period],
                                    LOOP_DELAY)
        lead_gain = LEAD_WEIGHT * gain_c["known"]
        lead_pole = period_radius([(kp * lead_gain, ki * LEAD_FREQ_WEIGHT * gain_c["known"])], LOOP_DELAY)
        sigma, _, _ = noise_run([(weight[kd] * gain_c[kd], weight[kd] * noise_c[kd]) for kd in period], kp, ki,
                                LOOP_DELAY, rng)
        omega_n = math.sqrt(gi)
        rho = 1 / (2 * math.pi * sigma) ** 2
        curve_x = 2 * math.pi * phases

        def carrier_shape(x):
            return 2 * math.pi * np.interp(x, curve_x, curve)

        quarter = passage_time(carrier_shape, rho, bandwidth, math.pi / 2)
        standard = math.pi ** 2 * rho * np.i0(rho) ** 2 / (2 * bandwidth)
        dd_gain, dd_var, _ = results[("carrier", "every term at weight 1")]
        dd_sigma = math.sqrt(dd_var * np.sum(loop_response(CARRIER_KP * dd_gain, CARRIER_KI * dd_gain,
                                                           LOOP_DELAY)[0] ** 2))
        dd_rho = 1 / (2 * math.pi * dd_sigma) ** 2
        dd_standard = math.pi ** 2 * (dd_rho / 4) * np.i0(dd_rho / 4) ** 2 / (2 * bandwidth)
        rate_lag = 2 * math.pi * DOPPLER_RATE / gi
        # Pull-in from a frequency error with the burst's own term kinds and no noise
        kinds = ["lead"] * (profile.lead_len - frontend.MF_FIRST - 2)
        for segment in range(groups + 1):
            kinds += ["data"] * profile.d
            if segment < groups:
                kinds += ["edge"] + ["known"] * (profile.p - 2) + ["edge"]
        # Carry the acquisition's errors and the lead's noise through the lead updates
        lead_terms = profile.lead_len - frontend.MF_FIRST - 2
        covariance = np.zeros((LOOP_DELAY + 2, LOOP_DELAY + 2))
        covariance[:LOOP_DELAY + 1, :LOOP_DELAY + 1] = ACQ_PHASE_RMS ** 2
        covariance[-1, -1] = ACQ_FREQ_RMS ** 2
        lead_p, lead_i = kp * LEAD_WEIGHT * gain_c["known"], ki * LEAD_FREQ_WEIGHT * gain_c["known"]
        inject = np.zeros(LOOP_DELAY + 2)
        inject[0], inject[-1] = -kp * LEAD_WEIGHT, -ki * LEAD_FREQ_WEIGHT
        for _ in range(lead_terms):
            matrix = update_matrix(lead_p, lead_i, LOOP_DELAY)
            covariance = matrix @ covariance @ matrix.T + np.outer(inject, inject) * noise_c["known"] ** 2
        lead_freq = math.sqrt(covariance[-1, -1])
        lead_phase = math.sqrt(covariance[0, 0])

        def pull_in(start):
            """Peak phase error and settling from a frequency error left after the lead, noise-free."""
            phase_err, freq_err, settle, peak = 0.0, start, 0, 0.0
            history = [0.0] * LOOP_DELAY
            for n, kind in enumerate(kinds[lead_terms:]):
                term = weight[kind] * np.interp(((history[0] + 0.5) % 1) - 0.5, phases, carrier_curve[kind])
                history = history[1:] + [phase_err]
                freq_err -= ki * term
                phase_err += freq_err - kp * term
                peak = max(peak, abs(phase_err))
                if abs(phase_err) >= 1 / 36:
                    settle = n + 1
            return settle, peak

        pull = [(start, *pull_in(start)) for start in (lead_freq, 3 * lead_freq)]

        # Find the start that reaches a quarter cycle, and a quarter less two noise deviations
        limits = []
        for margin in (0.0, 2 * sigma):
            low, high = 0.0, FREQ_RANGE
            for _ in range(30):
                middle = (low + high) / 2
                low, high = (middle, high) if pull_in(middle)[1] < 0.25 - margin else (low, middle)
            limits.append(low)
        pull_slips = [2 * q_func(limit / lead_freq) for limit in limits]
        table(f"K = {k}: carrier loop, Kp {CARRIER_KP:.5f} and Ki {CARRIER_KI:.3e} per update, delay "
              f"{LOOP_DELAY} updates", [
                  ("loop gains Gp, Gi per symbol", f"{gp:.5f}, {gi:.3e}"),
                  ("natural frequency (rad per symbol)", f"{omega_n:.4f}"),
                  ("damping with the delay", f"{zeta:.2f}"),
                  ("largest pole radius (stable under 1)", f"{radius:.4f}"),
                  ("pole radius per update over a pilot period", f"{period_pole:.4f}"),
                  (f"pole radius per update in the lead, weight {LEAD_WEIGHT}", f"{lead_pole:.4f}"),
                  ("noise bandwidth BL·T of the average loop", f"{bandwidth:.4f}"),
                  ("residual phase error RMS over a pilot period", f"{sigma:.4f} cycle ({360 * sigma:.1f} degrees)"),
                  ("loop SNR rho", f"{rho:.1f}"),
                  ("SNR loss from the residual phase error", f"{phase_loss(sigma):.2f} dB"),
                  ("quarter-cycle excursions per burst", f"{symbols / quarter:.2e} (mean time {quarter:.3g} symbols)"),
                  ("standard formula, full cycle, per burst", f"{symbols / standard:.2e}"),
                  ("weight 1, half-cycle symmetry (rho / 4), per burst", f"{symbols / dd_standard:.2e}"),
                  ("phase lag at the Doppler-rate limit", f"{rate_lag / (2 * math.pi):.2e} cycle"),
                  ("phase lag at the reset Doppler-rate clamp",
                   f"{DOPPLER_RATE_RESET / gi:.2e} cycle"),
                  ("lag of a frequency step at the range edge", "0 (type 2 loop)"),
                  ("left after the lead, RMS", f"frequency {lead_freq:.4f} cycle per symbol, phase "
                   f"{lead_phase:.3f} cycle"),
              ] + [(f"pull-in from {start:.4f} cycle per symbol", f"within 10 degrees after {settle} data-segment "
                    f"symbols, peak phase error {peak:.3f} cycle") for start, settle, peak in pull]
              + [("start that reaches a quarter cycle, noise-free", f"{limits[0]:.4f} cycle per symbol, "
                  f"{pull_slips[0]:.2e} of bursts (Gaussian)"),
                 ("start that reaches a quarter less two deviations", f"{limits[1]:.4f} cycle per symbol, "
                  f"{pull_slips[1]:.2e} of bursts")])

        # Check the period radius over the profile range, at one more update of delay too
        worst = 0.0
        for p_len in (1, 2, 4, 8, 16, 31):
            for d_len in (8, 32, 128):
                pilots = ["edge"] + ["known"] * (p_len - 2) + ["edge"] if p_len >= 2 else ["edge"]
                for stage_kp, stage_ki, stage_w in ((kp, ki, PILOT_WEIGHT), (float(WIDE_KP), float(WIDE_KI),
                                                                            WIDE_PILOT_WEIGHT)):
                    schedule = [(stage_kp * (1 if kd == "data" else stage_w) * gain_c[kd],
                                 stage_ki * (1 if kd == "data" else stage_w) * gain_c[kd])
                                for kd in ["data"] * d_len + pilots]
                    worst = max(worst, period_radius(schedule, LOOP_DELAY), period_radius(schedule, LOOP_DELAY + 1))
        print(f"  largest period radius over P = 1 to 31 and D = 8 to 128, both stages, delay {LOOP_DELAY} and "
              f"{LOOP_DELAY + 1}: {worst:.4f}", flush=True)

        # Wide stage up to the switch, and the frequency that the switch hands over
        wide_weight = {"known": WIDE_PILOT_WEIGHT, "edge": WIDE_PILOT_WEIGHT, "data": 1}
        wide_kp, wide_ki = float(WIDE_KP), float(WIDE_KI)
        wide_gain = sum(share[kd] * wide_weight[kd] * gain_c[kd] for kd in share)
        wide_response, wide_poles = loop_response(wide_kp * wide_gain, wide_ki * wide_gain, LOOP_DELAY)
        wide_bandwidth = 0.5 * np.sum(wide_response ** 2)
        wide_zeta, wide_radius = damping(wide_poles)
        wide_period = period_radius([(wide_kp * wide_weight[kd] * gain_c[kd], wide_ki * wide_weight[kd] * gain_c[kd])
                                     for kd in period], LOOP_DELAY)
        wide_sigma, wide_freq, wide_mean = noise_run(
            [(wide_weight[kd] * gain_c[kd], wide_weight[kd] * noise_c[kd]) for kd in period], wide_kp, wide_ki,
            LOOP_DELAY, rng)
        wide_rho = 1 / (2 * math.pi * wide_sigma) ** 2
        wide_curve = np.array([sum(share[kd] * wide_weight[kd] * carrier_curve[kd][n] for kd in share)
                               for n in range(len(phases))]) / wide_gain

        def wide_shape(x):
            return 2 * math.pi * np.interp(x, curve_x, wide_curve)

        wide_quarter = passage_time(wide_shape, wide_rho, wide_bandwidth, math.pi / 2)
        stage = min(SWITCH_GROUP * spacing, profile.num_syms) + profile.lead_len

        def wide_pull(start):
            phase_err, freq_err, peak = 0.0, start, 0.0
            history = [0.0] * LOOP_DELAY
            for kind in kinds[:lead_terms + SWITCH_GROUP * spacing]:
                scale = 1 if kind == "lead" else wide_weight[kind]
                term = scale * np.interp(((history[0] + 0.5) % 1) - 0.5, phases,
                                         carrier_curve["known" if kind == "lead" else kind])
                history = history[1:] + [phase_err]
                freq_err -= wide_ki * term
                phase_err += freq_err - wide_kp * term
                peak = max(peak, abs(phase_err))
            return peak, freq_err

        wide_peaks = [wide_pull(start) for start in (ACQ_FREQ_RMS, 3 * ACQ_FREQ_RMS)]
        wide_limits = []
        for margin in (0.0, 2 * wide_sigma):
            low, high = 0.0, FREQ_RANGE
            for _ in range(30):
                middle = (low + high) / 2
                low, high = (middle, high) if wide_pull(middle)[0] < 0.25 - margin else (low, middle)
            wide_limits.append(low)
        wide_slips = [2 * q_func(limit / ACQ_FREQ_RMS) for limit in wide_limits]
        handed = math.sqrt(wide_mean ** 2 + wide_peaks[0][1] ** 2)
        narrow_peak = pull_in(3 * handed)[1]
        table(f"K = {k}: wide stage to pilot group {SWITCH_GROUP}, Kp {wide_kp:.4f}, Ki {wide_ki:.3e}, pilot weight "
              f"{WIDE_PILOT_WEIGHT}, lead weight 1", [
                  ("loop gains Gp, Gi per symbol", f"{wide_kp * wide_gain:.4f}, {wide_ki * wide_gain:.3e}"),
                  ("damping with the delay", f"{wide_zeta:.2f}"),
                  ("pole radius, averaged loop and pilot period", f"{wide_radius:.4f}, {wide_period:.4f}"),
                  ("noise bandwidth BL·T", f"{wide_bandwidth:.4f}"),
                  ("residual phase error RMS", f"{wide_sigma:.4f} cycle ({360 * wide_sigma:.1f} degrees)"),
                  ("SNR loss from the residual phase error", f"{phase_loss(wide_sigma):.2f} dB"),
                  ("quarter-cycle excursions in the stage", f"{stage / wide_quarter:.2e} ({stage} symbols)"),
                  ("pull-in from 1 and 3 times the acquisition RMS, peak",
                   f"{wide_peaks[0][0]:.3f} and {wide_peaks[1][0]:.3f} cycle"),
                  ("start that reaches a quarter cycle, noise-free",
                   f"{wide_limits[0]:.4f} cycle per symbol, {wide_slips[0]:.2e} of bursts"),
                  ("start that reaches a quarter less two deviations",
                   f"{wide_limits[1]:.4f} cycle per symbol, {wide_slips[1]:.2e} of bursts"),
                  ("frequency noise RMS, per update and averaged over 32",
                   f"{wide_freq:.2e} and {wide_mean:.2e} cycle per symbol"),
                  ("frequency handed to the narrow stage, RMS", f"{handed:.2e} cycle per symbol"),
                  ("narrow-stage peak phase error from 3 times that", f"{narrow_peak:.3f} cycle"),
              ])

        # Timing loop, first order
        t_gain, _, t_curve = results[("timing", "every term at weight 1")]
        gt = TIMING_KT * t_gain
        t_response, t_poles = first_order_response(gt, LOOP_DELAY)
        t_bandwidth = 0.5 * np.sum(t_response ** 2)
        t_sigma, _, _ = noise_run([(gain_t[kd], noise_t[kd]) for kd in period], float(TIMING_KT), 0.0, LOOP_DELAY, rng)
        t_period_pole = period_radius([(float(TIMING_KT) * gain_t[kd], 0.0) for kd in period], LOOP_DELAY)
        t_rho = 1 / (2 * math.pi * t_sigma) ** 2

        def timing_shape(x):
            return 2 * math.pi * np.interp(x / (2 * math.pi), timings, t_curve)

        half = passage_time(timing_shape, t_rho, t_bandwidth, math.pi)
        table(f"K = {k}: timing loop, first order, Kt {TIMING_KT:.5f} per update", [
            ("loop gain Gt per symbol", f"{gt:.5f}"),
            ("largest pole radius (stable under 1)", f"{max(abs(t_poles)):.4f}"),
            ("pole radius per update over a pilot period", f"{t_period_pole:.4f}"),
            ("noise bandwidth BL·T", f"{t_bandwidth:.4f}"),
            ("residual timing error RMS over a pilot period", f"{t_sigma:.4f} symbol"),
            ("SNR loss from the residual timing error", f"{timing_loss(t_sigma, rng):.3f} dB"),
            ("half-symbol excursions per burst", f"{symbols / half:.2e} (mean time {half:.3g} symbols)"),
            ("lag at a clock offset of 100 ppm", f"{CLOCK_PPM / gt:.4f} symbol"),
            ("drift of 100 ppm over the burst", f"{CLOCK_PPM * symbols:.3f} symbol"),
        ])

        # Pilot-group statistic: slip correction and verification
        vectors, amplitudes = [], []
        for _ in range(bursts):
            bst, _, outputs = detector_run(profile, esn0, rng)
            found, amplitude = group_vectors(profile, bst, outputs)
            vectors.append(found)
            amplitudes.append(amplitude)
        vectors = np.concatenate(vectors)
        mean = np.mean(vectors[:, 0])
        spread = math.sqrt((np.var(vectors[:, 0]) + np.var(vectors[:, 1])) / 2)
        snr = mean / spread
        single = np.mean(np.abs(np.arctan2(vectors[:, 1], vectors[:, 0])) >= 2 * math.pi * SLIP_THRESHOLD)
        leak = SLIP_DECAY
        effective = (1 / (1 - leak)) ** 2 / (1 / (1 - leak ** 2))
        false_group = 2 * q_func(math.sqrt(effective) * snr * math.sin(2 * math.pi * SLIP_THRESHOLD))

        # Convolve the loop's own phase error, held over the memory of the sum
        def false_rate(phase_rms):
            offsets = np.linspace(-6, 6, 241) * phase_rms
            density = np.exp(-0.5 * (offsets / phase_rms) ** 2)
            rates = [q_func(math.sqrt(effective) * snr * math.sin(2 * math.pi * (SLIP_THRESHOLD - abs(e))))
                     + q_func(math.sqrt(effective) * snr * math.sin(2 * math.pi * (SLIP_THRESHOLD + abs(e))))
                     for e in offsets]
            return float(np.sum(density * rates) / np.sum(density))

        false_narrow, false_wide = false_rate(sigma), false_rate(wide_sigma)
        false_burst = false_narrow * max(groups - SWITCH_GROUP, 0)
        false_if_wide = false_wide * min(SWITCH_GROUP, groups)
        quarter_groups = 1
        while math.degrees(math.atan2(1 - leak ** quarter_groups, leak ** quarter_groups)) < 360 * SLIP_THRESHOLD:
            quarter_groups += 1
        # A noise commit is brought to the same level, so its noise takes the whole power
        noise_only = spread * math.sqrt(1 + 10 ** (esn0 / 10))
        threshold = VERIFY_FRACTION * VERIFY_GROUPS * mean
        verify_miss = q_func((VERIFY_GROUPS * mean - threshold) / (math.sqrt(VERIFY_GROUPS) * spread))

        # Count the pull-in of the wide stage: the error at each group end, and the loop noise
        def group_errors(start):
            phase_err, freq_err, ends = 0.0, start, []
            history = [0.0] * LOOP_DELAY
            for n, kind in enumerate(kinds[:lead_terms + VERIFY_GROUPS * spacing]):
                scale = 1 if kind == "lead" else wide_weight[kind]
                term = scale * np.interp(((history[0] + 0.5) % 1) - 0.5, phases,
                                         carrier_curve["known" if kind == "lead" else kind])
                history = history[1:] + [phase_err]
                freq_err -= wide_ki * term
                phase_err += freq_err - wide_kp * term
                if n >= lead_terms and (n - lead_terms) % spacing == spacing - 1:
                    ends.append(phase_err)
            return ends

        starts = np.linspace(-5, 5, 81) * ACQ_FREQ_RMS
        weights = np.exp(-0.5 * (starts / ACQ_FREQ_RMS) ** 2)
        shrink = math.exp(-(2 * math.pi * wide_sigma) ** 2 / 2)
        misses = [q_func((sum(mean * shrink * math.cos(2 * math.pi * e) for e in group_errors(f)) - threshold)
                         / (math.sqrt(VERIFY_GROUPS) * spread)) for f in starts]
        verify_miss_pull = float(np.sum(weights * misses) / np.sum(weights))
        noise_pass = q_func(threshold / (math.sqrt(VERIFY_GROUPS) * noise_only))
        table(f"K = {k}: pilot-group statistic, {len(vectors)} groups", [
            ("group vector mean / spread per part", f"{mean:.1f} / {spread:.1f} y units, ratio {snr:.2f}"),
            (f"single group at {SLIP_THRESHOLD:.4f} cycle or more, measured",
             f"{single:.2e} per group, {single * groups:.2e} per burst"),
            (f"leaky sum, decay {leak}, false corrections at zero loop error",
             f"{false_group:.2e} per group, {false_group * groups:.2e} per burst"),
            ("same with the loop's phase error, wide / narrow stage",
             f"{false_wide:.2e} / {false_narrow:.2e} per group"),
            ("false corrections per burst, narrow stage only / wide stage too",
             f"{false_burst:.2e} / {false_burst + false_if_wide:.2e}"),
            ("groups to correct a quarter-cycle slip", f"{quarter_groups} ({quarter_groups * spacing} symbols)"),
            (f"pilot verification over {VERIFY_GROUPS} groups at {VERIFY_FRACTION} of the mean",
             f"real bursts dropped {verify_miss:.2e}, noise tracks kept {noise_pass:.2e}"),
            ("real bursts dropped with the pull-in and noise of the wide stage", f"{verify_miss_pull:.2e}"),
            ("symbols before the verification decision", f"{profile.d + VERIFY_GROUPS * spacing}"),
        ])
    return 0


if __name__ == "__main__":
    sys.exit(main())
