"""Bit-exact front end: acquisition, synchronization, fade, matched filter, spill."""

from dataclasses import dataclass, field, replace

import numpy as np

from . import burst as tx
from . import gmsk, records
from .fixed import Layout, bits, clamp, sat, struct_layout, to_signed, to_unsigned

NUM_CH = 128
REC_W = 512
VIEW_W = 416
COMMON_W = 96

MODE_SEARCH = 0
MODE_VERIFY = 1
MODE_TRACK = 2
MODE_LEAD = 3

COMMON = struct_layout(COMMON_W, [
    ("mode", 2, False),
    ("hold", 1, False),
    ("prof_idx", 3, False),
    ("prof_copy", 1, False),
    ("seq", 16, False),
    ("sym_cnt", 12, False),
    ("level", 12, False),
    ("noise", 16, False),
    ("err_carrier", 10, True),
    ("err_timing", 10, True),
    ("err_valid", 1, False),
    ("vfy", 12, True),
])

SEARCH_VIEW = Layout(VIEW_W, [
    ("marker", 415, 415, False),
    ("hist", 414, 159, False),
    ("fill", 158, 151, False),
    ("level_frac", 150, 146, False),
    ("warm", 145, 145, False),
    ("cand_valid", 144, 144, False),
    ("cand_age", 143, 140, False),
    ("cand_h", 139, 137, False),
    ("prev_metric", 136, 121, False),
    ("cand_metric", 120, 105, False),
    ("cand_minus", 104, 89, False),
    ("cand_plus", 88, 73, False),
    ("cand_lo", 72, 57, False),
    ("cand_hi", 56, 41, False),
    ("cand_v_re", 40, 27, True),
    ("cand_v_im", 26, 13, True),
    ("noise_frac", 12, 6, False),
    ("cand_quiet", 5, 5, False),
    ("reserved", 4, 0, False),
])

SYNC_BASE = 256
SYNC_SLICE = Layout(160, [
    ("marker", 159, 159, False),
    ("sym_next", 158, 158, False),
    ("reserved", 157, 156, False),
    ("phase", 155, 132, False),
    ("freq", 131, 104, True),
    ("rate", 103, 92, True),
    ("pos", 91, 72, False),
    ("trate", 71, 60, True),
    ("h1", 59, 40, False),
    ("h2", 39, 20, False),
    ("h3", 19, 0, False),
])

CORDIC_TABLE = [8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5, 3, 1]
COS_TABLE = [int(np.floor(16383 * np.cos(2 * np.pi * i / 256) + 0.5)) for i in range(256)]
SIN_TABLE = [int(np.floor(16383 * np.sin(2 * np.pi * i / 256) + 0.5)) for i in range(256)]
INTERP_ONE = 1 << 19

# Per-burst gain T * 2^e / 128 by the three bits under the leading one of the
# level estimate, T = round(3712 / (17 + 2f)), unity for L = 448 to 479
GAIN_TABLE = [218, 195, 177, 161, 148, 137, 128, 120]
GAIN_LEVEL_MIN = 16
GAIN_UNITY_MSB = 8


# ---------------------------------------------------------------------------
# Configuration, record and token
# ---------------------------------------------------------------------------

# Tracking settings at reset
CARRIER_KP = 4
CARRIER_KI = 10
CARRIER_KR = 14
TIMING_KP = 6
TIMING_KI = 10
DOPPLER_RATE_MAX = 64
FADE_SHIFT = 10
FADE_GAIN = 3
FADE_SLOPE_MAX = FADE_GAIN << 8
SNR_SHIFT = 6
LLR_SCALE_MAX = 96

# Carrier loop narrowing, in symbols after the first error term
LOOP_FIRST_ERR = 8
LOOP_NARROW = (128, 256)


ACQ_THR_RESET = 49
NOISE_SHIFT_RESET = 8

# Candidate hold in samples, and the strong-signal floor 13/32
ACQ_HOLD = 12
ACQ_STRONG = 13

# Level hold after a clean start in samples, floor level shift while a burst
# is in sight, and the floor level's extra fraction bits
ACQ_LEVEL_HOLD = 8
ACQ_SLOW_SHIFT = 15
ACQ_NOISE_FRAC = 7

# Hypothesis bank: h from -4 to 4, h = -3 .. 3 eligible, W(a) at a*3/128 cycle
ACQ_HYP = 4
ACQ_HYP_MAX = 3
ACQ_FREQ_STEP = 393216
ACQ_W = {a: (int(np.floor(128 * np.cos(2 * np.pi * 3 * a / 128) + 0.5)),
             int(np.floor(128 * np.sin(2 * np.pi * 3 * a / 128) + 0.5))) for a in (1, 2, 3, 4, 6, 9, 12)}

# Phase carry from the preamble centre to the commit sample, in half samples
ACQ_CARRY = 87

# Lead mode: first strobe at lead symbol 3, first matched-filter output at
# strobe 6
LEAD_FIRST = 3
MF_FIRST = 6


def default_acq_ref(preamble=tx.DEFAULT_PREAMBLE):
    return gmsk.acq_reference(tx.pattern_signs(preamble, tx.PREAMBLE_LEN))


@dataclass
class Config:
    """Fields of cfg_t that the front end reads, with the same names.

    The defaults are the settings the tests load. The acquisition settings
    equal their reset values, the others differ from them (see reset_config).
    """

    enable: int = 1
    ch_enable: list = field(default_factory=lambda: [1] * NUM_CH)
    ch_profile: list = field(default_factory=lambda: [0] * NUM_CH)
    acq_ref: list = field(default_factory=default_acq_ref)
    acq_thr: int = ACQ_THR_RESET
    noise_shift: int = NOISE_SHIFT_RESET
    mf_coef: list = field(default_factory=gmsk.mf_table)
    carrier_kp: int = CARRIER_KP
    carrier_ki: int = CARRIER_KI
    carrier_kr: int = CARRIER_KR
    timing_kp: int = TIMING_KP
    timing_ki: int = TIMING_KI
    doppler_rate_max: int = DOPPLER_RATE_MAX
    fade_shift: int = FADE_SHIFT
    fade_slope_max: int = FADE_SLOPE_MAX
    snr_shift: int = SNR_SHIFT
    llr_scale_max: int = LLR_SCALE_MAX
    prof: list = field(default_factory=lambda: [[tx.DEFAULT_PROFILE, tx.DEFAULT_PROFILE]
                                                 for _ in range(8)])
    prof_cur: list = field(default_factory=lambda: [0] * 8)
    fade_en: bool = True

    def candidate_profile(self, ch):
        index = self.ch_profile[ch]
        return self.prof[index][self.prof_cur[index]]

    def set_profile(self, index, profile):
        """Load a profile into both copies."""
        self.prof[index] = [profile, profile]


def reset_config(fade_en=True):
    """cfg_t after reset: every profile copy the default profile.

    The loop, fade and LLR settings reset to the defaults above, the
    tables and the other settings to 0.
    """
    return Config(enable=0, ch_enable=[0] * NUM_CH, acq_ref=[(0, 0)] * 64, acq_thr=ACQ_THR_RESET,
                  noise_shift=NOISE_SHIFT_RESET, mf_coef=[0] * 16, fade_en=fade_en)


def profile_words(profile):
    """The seven profile words (offsets 0x00 to 0x18 of a profile block)."""
    return [
        profile.k,
        profile.d | (profile.p << 8) | (profile.lead_len << 16),
        profile.lead_pat,
        profile.pilot_pat,
        profile.gen0 | (profile.gen1 << 8) | (profile.iter_limit << 16),
        profile.f1 | (profile.f2 << 16),
        profile.verify_thr,
    ]


def register_writes(cfg):
    """APB writes (address, data) that load the front-end settings and tables of cfg."""
    writes = [
        (0x044, cfg.acq_thr), (0x048, cfg.noise_shift),
        (0x04C, cfg.carrier_kp | (cfg.carrier_ki << 4) | (cfg.carrier_kr << 8)
         | (cfg.timing_kp << 16) | (cfg.timing_ki << 20)),
        (0x050, cfg.doppler_rate_max), (0x054, cfg.fade_shift), (0x058, cfg.fade_slope_max),
        (0x05C, cfg.snr_shift), (0x060, cfg.llr_scale_max),
    ]
    writes += [(0x180 + 4 * n, to_unsigned(c, 12)) for n, c in enumerate(cfg.mf_coef)]
    for n in range(16):
        word = 0
        for i in range(4):
            re, im = cfg.acq_ref[4 * n + i]
            word |= (to_unsigned(re, 4) | (to_unsigned(im, 4) << 4)) << (8 * i)
        writes.append((0x200 + 4 * n, word))
    return writes


def rec_common(rec):
    return COMMON.unpack(rec >> VIEW_W)


def rec_view(rec):
    return rec & ((1 << VIEW_W) - 1)


def make_rec(common, view):
    return (COMMON.pack(common) << VIEW_W) | view


def with_common(rec, **values):
    common = COMMON.pack(values, rec >> VIEW_W)
    return (common << VIEW_W) | rec_view(rec)


def sync_slice(view):
    return bits(view, SYNC_BASE + 159, SYNC_BASE)


def with_sync_slice(view, word):
    mask = ((1 << 160) - 1) << SYNC_BASE
    return (view & ~mask) | (word << SYNC_BASE)


@dataclass
class Token:
    """Slot token, fe_tok_t, with rec as a 512-bit integer and interp as two (re, im) pairs."""

    valid: int = 0
    is_reset: int = 0
    reset_ahead: int = 0
    ch: int = 0
    prof_sel: int = 0
    sample: tuple = (0, 0)
    interp_cnt: int = 0
    interp_strobe: int = 0
    interp: list = field(default_factory=lambda: [(0, 0), (0, 0)])
    freq_est: int = 0
    timing_est: int = 0
    sym_valid: int = 0
    llr: int = 0
    sym_idx: int = 0
    sym_last: int = 0
    verify_pass: int = 0
    verify_fail: int = 0
    snr_est: int = 0
    isi_w: int = 0
    llr_scale: int = 0
    hold_in: int = 0
    hold_in_prof: int = 0
    hold_in_copy: int = 0
    rec: int = 0
    # Model-only observations, not part of fe_tok_t
    detect: bool = False
    extra: dict = field(default_factory=dict)


TOKEN_MEMBERS = [
    ("valid", 1, False), ("is_reset", 1, False), ("reset_ahead", 1, False), ("ch", 7, False),
    ("prof_sel", 3, False),
    ("sample_re", 12, True), ("sample_im", 12, True),
    ("interp_cnt", 2, False), ("interp_strobe", 2, False),
    ("interp1_re", 16, True), ("interp1_im", 16, True),
    ("interp0_re", 16, True), ("interp0_im", 16, True),
    ("freq_est", 16, True), ("timing_est", 16, True),
    ("sym_valid", 1, False), ("llr", 6, True), ("sym_idx", 12, False),
    ("sym_last", 1, False), ("verify_pass", 1, False), ("verify_fail", 1, False),
    ("snr_est", 16, False), ("isi_w", 8, False), ("llr_scale", 8, False),
    ("hold_in", 1, False), ("hold_in_prof", 3, False), ("hold_in_copy", 1, False),
    ("rec", REC_W, False),
]
TOKEN_W = sum(m[1] for m in TOKEN_MEMBERS)
TOKEN = struct_layout(TOKEN_W, TOKEN_MEMBERS)


def pack_token(tok):
    """fe_tok_t as an integer."""
    values = {name: getattr(tok, name) for name, _, _ in TOKEN_MEMBERS if hasattr(tok, name)}
    values["sample_re"], values["sample_im"] = tok.sample
    values["interp0_re"], values["interp0_im"] = tok.interp[0]
    values["interp1_re"], values["interp1_im"] = tok.interp[1]
    return TOKEN.pack(values)


def unpack_token(word):
    values = TOKEN.unpack(word)
    tok = Token()
    for name, _, _ in TOKEN_MEMBERS:
        if hasattr(tok, name):
            setattr(tok, name, values[name])
    tok.sample = (values["sample_re"], values["sample_im"])
    tok.interp = [(values["interp0_re"], values["interp0_im"]),
                  (values["interp1_re"], values["interp1_im"])]
    return tok


def sample_token(ch, re, im, rec, prof_sel=0):
    """Token of a sample, with the channel's profile select as fol_ingress looks it up."""
    common = rec_common(rec)
    return Token(valid=1, ch=ch, prof_sel=prof_sel, sample=(re, im), rec=rec, hold_in=common["hold"],
                 hold_in_prof=common["prof_idx"], hold_in_copy=common["prof_copy"])


def reset_sample_token(ch, re, im, stored_rec, prof_sel=0):
    """Token of a sample that carries its channel's reset: idle record, stored hold fields."""
    common = rec_common(stored_rec)
    return Token(valid=1, reset_ahead=1, ch=ch, prof_sel=prof_sel, sample=(re, im), rec=0, hold_in=common["hold"],
                 hold_in_prof=common["prof_idx"], hold_in_copy=common["prof_copy"])


def reset_token(ch, stored_rec, prof_sel=0):
    common = rec_common(stored_rec)
    return Token(valid=1, is_reset=1, ch=ch, prof_sel=prof_sel, rec=0, hold_in=common["hold"],
                 hold_in_prof=common["prof_idx"], hold_in_copy=common["prof_copy"])


# ---------------------------------------------------------------------------
# Acquisition
# ---------------------------------------------------------------------------

def hist_value(code):
    """Complex value (re, im) of a 4-bit history entry."""
    i_sign, i_mag, q_sign, q_mag = (code >> 3) & 1, (code >> 2) & 1, (code >> 1) & 1, code & 1
    return (1 - 2 * i_sign) * (1 + 2 * i_mag), (1 - 2 * q_sign) * (1 + 2 * q_mag)


def hist_entries(hist_word):
    return [(hist_word >> (4 * j)) & 0xF for j in range(64)]


def acq_correlate(entries, acq_ref):
    """Segment correlations C_0 .. C_3 as (re, im) pairs."""
    segments = []
    for s in range(4):
        c_re = c_im = 0
        for k in range(16 * s, 16 * s + 16):
            r_re, r_im = acq_ref[k]
            q_re, q_im = hist_value(entries[63 - k])
            c_re += r_re * q_re + r_im * q_im
            c_im += r_re * q_im - r_im * q_re
        segments.append((c_re, c_im))
    return segments


def hist_energy(entries):
    """Sum of |q|^2 over the history, 128 to 1,152."""
    return sum(re * re + im * im for re, im in map(hist_value, entries))


def ref_energy(acq_ref):
    return sum(re * re + im * im for re, im in acq_ref)


def hypothesis_bank(segments):
    """Vq of every hypothesis h = -4 .. 4, as a dict of (re, im)."""
    (c0r, c0i), (c1r, c1i), (c2r, c2i), (c3r, c3i) = segments
    a_re, a_im = c0r + c3r, c0i + c3i
    b_re, b_im = c0r - c3r, c0i - c3i
    e_re, e_im = c1r + c2r, c1i + c2i
    g_re, g_im = c1r - c2r, c1i - c2i
    bank = {0: ((128 * (a_re + e_re)) >> 7, (128 * (a_im + e_im)) >> 7)}
    for h in range(1, ACQ_HYP + 1):
        c1, s1 = ACQ_W[h]
        c3, s3 = ACQ_W[3 * h]
        common_re = c3 * a_re + c1 * e_re
        common_im = c3 * a_im + c1 * e_im
        turn_re = s3 * b_im + s1 * g_im
        turn_im = s3 * b_re + s1 * g_re
        bank[h] = ((common_re - turn_re) >> 7, (common_im + turn_im) >> 7)
        bank[-h] = ((common_re + turn_re) >> 7, (common_im - turn_im) >> 7)
    return bank


def bank_metrics(bank):
    return {h: (re * re + im * im) >> 11 for h, (re, im) in bank.items()}


def best_hypothesis(metrics):
    """(M, h*): the largest metric of h = -3 .. 3, the lowest h on a tie."""
    best = -ACQ_HYP_MAX
    for h in range(-ACQ_HYP_MAX + 1, ACQ_HYP_MAX + 1):
        if metrics[h] > metrics[best]:
            best = h
    return metrics[best], best


def parabola_offset(minus, centre, plus):
    """Peak offset in 1/32 step from three metrics, clamped to half a step."""
    num = plus - minus
    den = 2 * (2 * centre - minus - plus)
    if num == 0:
        q = 0
    elif den < 2:
        q = 16
    else:
        q = min((32 * abs(num)) // den, 16)
    return q if num >= 0 else -q


def floor_shift(noise_shift, fill, warm):
    """Averaging shift of the floor level, a running mean while warm is 0."""
    return noise_shift if warm else min(noise_shift, fill.bit_length() - 1)


def floor_level(noise):
    """F, the floor level rounded to whole LSB, since rounding down would leave it up to 1 LSB low."""
    return (noise + 8) >> 4


def burst_in_sight(warm_as_read, level, floor):
    """The level is more than 3 dB above the floor level on a settled search view."""
    return warm_as_read and level * level > 2 * floor * floor


def crosses(metric, x, level, floor, acq_thr):
    """Detection threshold and strong-signal floor of step 6."""
    level_sq, floor_sq = level * level, floor * floor
    return (metric << 19) >= (acq_thr & 0xFF) * x and \
        (metric << 16) * level_sq >= ACQ_STRONG * x * max(level_sq - floor_sq, 0)


def cordic_angle(x_in, y_in):
    """Angle of (x_in, y_in) in 2^-16 cycle, as the 14-step vectoring CORDIC computes it."""
    x, y, z = 4 * x_in, 4 * y_in, 0
    if x_in < 0:
        x, y = -x, -y
        z = 32768 if y_in >= 0 else -32768
    for i, step in enumerate(CORDIC_TABLE):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    return to_signed(z, 16)


def detection_sync_slice(cand):
    """Sync slice written at detection, and the values it was computed from."""
    delta_f = parabola_offset(cand["cand_lo"], cand["cand_metric"], cand["cand_hi"])
    freq = (32 * (cand["cand_h"] - ACQ_HYP_MAX) + delta_f) * ACQ_FREQ_STEP
    phase_angle = cordic_angle(cand["cand_v_re"], cand["cand_v_im"])
    phase = (phase_angle * 256 + ((freq * ACQ_CARRY) >> 9)) % (1 << 24)
    delta = parabola_offset(cand["cand_minus"], cand["cand_metric"], cand["cand_plus"])
    pos = 16384 * delta if delta >= 0 else 16384 * (32 + delta)

    word = SYNC_SLICE.pack({
        "marker": 1, "sym_next": 1 if delta < 0 else 0, "phase": phase, "freq": freq,
        "rate": 0, "pos": pos, "trate": 0, "h1": 0, "h2": 0, "h3": 0,
    })
    return word, {"delta": delta, "delta_f": delta_f, "freq": freq, "phase": phase,
                  "phase_angle": phase_angle, "hyp": cand["cand_h"] - ACQ_HYP_MAX}


def acq_step(tok, cfg):
    """fol_acq on one token; returns the outgoing token."""
    if not tok.valid or tok.is_reset:
        return tok
    rec = tok.rec
    common = rec_common(rec)
    if common["mode"] != MODE_SEARCH:
        return tok

    view = rec_view(rec)
    sv = SEARCH_VIEW.unpack(view)
    if sv["marker"]:
        sv = SEARCH_VIEW.unpack(0)
        sv["warm"] = 1

        # Restart the level from the floor, since the level of the last burst
        # would hide a weak burst behind it
        common["level"] = common["noise"] >> 4
    extra = {}

    # Quantize to two bits
    x_re, x_im = tok.sample
    level = common["level"]
    level_as_read = level
    mag_re, mag_im = min(abs(x_re), 2047), min(abs(x_im), 2047)
    code = ((x_re < 0) << 3) | ((mag_re >= level) << 2) | ((x_im < 0) << 1) | (mag_im >= level)

    # Track the level, held over the guard tone that follows a clean start
    m = (mag_re + mag_im) >> 1
    lx = level * 32 + sv["level_frac"]
    if not (sv["warm"] and sv["fill"] + 1 < ACQ_LEVEL_HOLD):
        lx = lx + ((32 * m - lx) >> 5)
    level = lx >> 5
    common["level"] = level
    sv["level_frac"] = lx % 32

    # Shift the history
    hist = ((sv["hist"] << 4) | code) & ((1 << 256) - 1)
    sv["hist"] = hist
    fill = min(sv["fill"] + 1, 128)
    sv["fill"] = fill
    warm_as_read = sv["warm"] == 1
    warm = warm_as_read or fill == 128
    sv["warm"] = int(warm)
    held_as_read = sv["cand_valid"] == 1

    metric = 0
    if fill >= 64:
        # Correlate the segments and combine them per hypothesis
        entries = hist_entries(hist)
        segments = acq_correlate(entries, cfg.acq_ref)
        x = ref_energy(cfg.acq_ref) * hist_energy(entries)
        bank = hypothesis_bank(segments)
        metrics = bank_metrics(bank)
        metric, hyp = best_hypothesis(metrics)
        extra.update(metric=metric, hyp=hyp, x=x, segments=segments)

        # Age the candidate and commit it after the hold
        held = held_as_read
        if held:
            age = sv["cand_age"] + 1
            if age == ACQ_HOLD and sv["cand_quiet"] and level_as_read > 2 * floor_level(common["noise"]):
                # Drop a candidate captured in quiet once a burst has come
                # into sight, because the burst's own peak is still to come
                sv["cand_valid"] = 0
                held = False
                extra["dropped"] = True
            else:
                sv["cand_age"] = age
                if age == 1:
                    sv["cand_plus"] = metric
                if age == ACQ_HOLD:
                    return _commit(tok, cfg, common, sv, extra)

        # Compare with the threshold and the strong-signal floor
        floor = floor_level(common["noise"])
        crossing = warm and fill >= 65 and crosses(metric, x, level, floor, cfg.acq_thr)
        extra["crossing"] = crossing
        if crossing and (not held or metric > sv["cand_metric"]):
            v_re, v_im = bank[hyp]
            sv.update(cand_valid=1, cand_age=0, cand_metric=metric, cand_minus=sv["prev_metric"], cand_plus=0,
                      cand_h=hyp + ACQ_HYP_MAX, cand_lo=metrics[hyp - 1], cand_hi=metrics[hyp + 1],
                      cand_v_re=v_re, cand_v_im=v_im,
                      cand_quiet=int(level * level <= 2 * floor * floor))
            extra["captured"] = True

    # Track the noise floor while no candidate is held. After a clean start
    # out of a burst, wait for fill' = 128, since the history may hold the
    # next preamble before then.
    if not held_as_read and (fill == 128 or not warm_as_read):
        # Average on the wide accumulator, since the four fraction bits of
        # noise alone would leave the floor up to 2^(shift - 4) LSB low
        if burst_in_sight(warm_as_read, level, floor_level(common["noise"])):
            shift = ACQ_SLOW_SHIFT
        else:
            shift = floor_shift(cfg.noise_shift, fill, warm)
        nx = (common["noise"] << ACQ_NOISE_FRAC) + sv["noise_frac"]
        nx = nx + ((((16 * level) << ACQ_NOISE_FRAC) - nx) >> shift)
        common["noise"] = nx >> ACQ_NOISE_FRAC
        sv["noise_frac"] = nx % (1 << ACQ_NOISE_FRAC)
    sv["prev_metric"] = metric

    return replace(tok, rec=make_rec(common, SEARCH_VIEW.pack(sv)), extra=extra)


def _commit(tok, cfg, common, sv, extra):
    index = cfg.ch_profile[tok.ch]
    copy = cfg.prof_cur[index]
    word, info = detection_sync_slice(sv)
    common.update(mode=MODE_LEAD, hold=1, prof_idx=index, prof_copy=copy, sym_cnt=0,
                  err_carrier=0, err_timing=0, err_valid=0, vfy=0)
    extra.update(info)
    return replace(tok, rec=make_rec(common, with_sync_slice(0, word)), detect=True, extra=extra)


# ---------------------------------------------------------------------------
# Synchronization
# ---------------------------------------------------------------------------

def pack_iq10(re, im):
    return (to_unsigned(re, 10) << 10) | to_unsigned(im, 10)


def unpack_iq10(word):
    return to_signed(word >> 10, 10), to_signed(word, 10)


def farrow(s0, s1, s2, s3, mu):
    """Cubic interpolant between s1 and s2 at mu/1024, scaled by 16."""
    a3 = -s0 + 3 * s1 - 3 * s2 + s3
    a2 = 3 * s0 - 6 * s1 + 3 * s2
    a1 = -2 * s0 - 3 * s1 + 6 * s2 - s3
    v2 = ((a3 * mu) >> 10) + a2
    v1 = ((v2 * mu) >> 10) + a1
    return sat(16 * s1 + ((v1 * mu * 2731 + (1 << 19)) >> 20), 16)


def sync_gain(level):
    """(T, e) of the gain T * 2^e / 128 that fol_sync applies for a level estimate."""
    value = max(level, GAIN_LEVEL_MIN)
    msb = value.bit_length() - 1
    return GAIN_TABLE[(value >> (msb - 3)) & 7], GAIN_UNITY_MSB - msb


def preamble_level(i_val, q_val):
    """Mean of (|I| + |Q|) / 2 over the 64 preamble samples, the level an ideal acquisition settles on."""
    mags = (np.minimum(np.abs(np.asarray(i_val[:64], dtype=np.int64)), 2047)
            + np.minimum(np.abs(np.asarray(q_val[:64], dtype=np.int64)), 2047)) >> 1
    return int(mags.sum()) // 64


def ideal_interp(value, table, exponent):
    """An input sample part at unit NCO gain times the gain, as fol_sync would interpolate it."""
    return (value * table * (1 << (exponent + 2)) + 64) >> 7


def loop_step(sym_cnt):
    """Narrowing steps of the carrier loop at a symbol count."""
    return sum(sym_cnt >= LOOP_FIRST_ERR + length for length in LOOP_NARROW)


def sync_step(tok, cfg):
    """fol_sync on one token; returns the outgoing token."""
    cleared = dict(interp_cnt=0, interp_strobe=0, interp=[(0, 0), (0, 0)], freq_est=0, timing_est=0)
    if not tok.valid or tok.is_reset:
        return replace(tok, **cleared)
    common = rec_common(tok.rec)
    if common["mode"] not in (MODE_LEAD, MODE_VERIFY, MODE_TRACK):
        return replace(tok, **cleared)

    view = rec_view(tok.rec)
    st = SYNC_SLICE.unpack(sync_slice(view))

    # Apply the error terms of the previous sample
    if common["err_valid"]:
        ec, et = common["err_carrier"], common["err_timing"]
        limit = min(cfg.doppler_rate_max, 2047)
        step = loop_step(common["sym_cnt"])
        kp = min(cfg.carrier_kp + step, 15)
        ki = min(cfg.carrier_ki + 2 * step, 15)
        kr = cfg.carrier_kr + 3 * step
        st["rate"] = clamp(st["rate"] + ((ec << 14) >> kr), -limit, limit)
        st["freq"] = sat(st["freq"] + ((ec << 22) >> ki) + st["rate"], 28)
        st["phase"] = (st["phase"] + ((ec << 14) >> kp)) % (1 << 24)
        st["trate"] = sat(st["trate"] + ((et << 10) >> cfg.timing_ki), 12)
        st["pos"] = clamp(st["pos"] + ((et << 10) >> cfg.timing_kp), 0, (1 << 20) - 1)
        common["err_valid"] = 0

    # Derotate with the burst's gain
    index = bits(st["phase"], 23, 16)
    table, exponent = sync_gain(common["level"])
    c = (COS_TABLE[index] * table + 64) >> 7
    s = (SIN_TABLE[index] * table + 64) >> 7
    shift = 16 - exponent
    x_re, x_im = tok.sample
    d_re = sat((x_re * c + x_im * s + (1 << (shift - 1))) >> shift, 10)
    d_im = sat((x_im * c - x_re * s + (1 << (shift - 1))) >> shift, 10)

    # Interpolate up to two points
    window = [unpack_iq10(st["h3"]), unpack_iq10(st["h2"]), unpack_iq10(st["h1"]), (d_re, d_im)]
    step = INTERP_ONE + st["trate"]
    interp = [(0, 0), (0, 0)]
    strobe = 0
    count = 0
    pos = st["pos"]
    while pos < INTERP_ONE and count < 2:
        mu = bits(pos, 18, 9)
        interp[count] = tuple(farrow(*(w[part] for w in window), mu) for part in (0, 1))
        strobe |= st["sym_next"] << count
        st["sym_next"] ^= 1
        count += 1
        pos += step
    if pos >= INTERP_ONE:
        pos -= INTERP_ONE
    st["pos"] = pos

    # Advance the NCO and the sample history
    st["phase"] = (st["phase"] + (st["freq"] >> 8)) % (1 << 24)
    st["h3"], st["h2"], st["h1"] = st["h2"], st["h1"], pack_iq10(d_re, d_im)
    st["marker"], st["reserved"] = 1, 0

    freq_est = to_signed(bits(to_unsigned(st["freq"], 28), 27, 12), 16)
    view = with_sync_slice(view, SYNC_SLICE.pack(st))
    return replace(tok, rec=make_rec(common, view), interp_cnt=count, interp_strobe=strobe,
                   interp=interp, freq_est=freq_est, timing_est=st["trate"])


# ---------------------------------------------------------------------------
# Symbol positions shared by fade and matched filter
# ---------------------------------------------------------------------------

FADE_BASE = 192
FADE_SLICE = Layout(64, [
    ("g_re", 63, 51, True),
    ("g_im", 50, 38, True),
    ("slope_re", 37, 31, True),
    ("slope_im", 30, 24, True),
    ("acc_re", 23, 12, True),
    ("acc_im", 11, 0, True),
])
FADE_UNIT = 1024

MF_SLICE = Layout(192, [
    ("hist", 191, 42, False),
    ("amp", 41, 30, True),
    ("pow", 29, 12, False),
    ("q_prev", 11, 2, True),
    ("d_prev", 1, 1, False),
    ("d_prev2", 0, 0, False),
])

RECIP = [0, 4096, 2048, 1365, 1024, 819, 683, 585, 512, 455, 410, 372, 341, 315, 293, 273, 256]


def pattern_sign(pattern, index):
    return 1 - 2 * ((pattern >> index) & 1)


def spilled_position(j, profile):
    """(is_pilot, pilot index or data position, seg) of spilled symbol j."""
    seg = j // (profile.d + profile.p)
    pos = j - seg * (profile.d + profile.p)
    if pos >= profile.d:
        return True, pos - profile.d, seg
    return False, seg * profile.d + pos, seg


def rotate(v_re, v_im, r):
    """Remove the quarter turn j^r."""
    return [(v_re, v_im), (v_im, -v_re), (-v_re, -v_im), (-v_im, v_re)][r]


def record_profile(cfg, common):
    return cfg.prof[common["prof_idx"]][common["prof_copy"]]


def _slice(view, base, width):
    return bits(view, base + width - 1, base)


def _with_slice(view, base, width, word):
    mask = ((1 << width) - 1) << base
    return (view & ~mask) | (word << base)


# ---------------------------------------------------------------------------
# Fade compensation
# ---------------------------------------------------------------------------

def _fade_known(s, profile, every_pilot=True):
    """(c, e, n, last) of a strobe on a known symbol that the estimate uses, or None.

    Lead strobes 1 to 8 and the pilots of a group that data follow: every
    pilot, or only the interior ones (1 to P - 2) when every_pilot is false.
    A data neighbour of a pilot is unknown and counts as 0 in e.
    """
    if 1 <= s <= 8:
        lead = profile.lead_len - 10 + s
        c = pattern_sign(profile.lead_pat, lead)
        e = pattern_sign(profile.lead_pat, lead + 1) - pattern_sign(profile.lead_pat, lead - 1)
        return c, e, s, False
    if s >= 10:
        is_pilot, index, seg = spilled_position(s - 10, profile)
        if is_pilot and (seg + 1) * profile.d < profile.n:
            if not every_pilot:
                if not 1 <= index <= profile.p - 2:
                    return None
                c = pattern_sign(profile.pilot_pat, index)
                e = pattern_sign(profile.pilot_pat, index + 1) - pattern_sign(profile.pilot_pat, index - 1)
                return c, e, index, index == profile.p - 2
            c = pattern_sign(profile.pilot_pat, index)
            after = pattern_sign(profile.pilot_pat, index + 1) if index + 1 < profile.p else 0
            before = pattern_sign(profile.pilot_pat, index - 1) if index > 0 else 0
            return c, after - before, index + 1, index == profile.p - 1
    return None


def edge_term(e, q):
    """Neighbour term e*q/4 of the pilot waveform, e from -2 to 2."""
    return (e // 2) * (q >> 1) if e % 2 == 0 else e * (q >> 2)


def fade_gain(cfg):
    return (cfg.fade_slope_max >> 8) & 0xF


def fade_slope_limit(cfg):
    return min(cfg.fade_slope_max & 0xFF, 63)


def round_shift(value, shift):
    """value / 2^shift rounded to nearest, halves up."""
    return (value + ((1 << shift) >> 1)) >> shift


def fade_step(tok, cfg):
    """fol_fade on one token; returns the outgoing token."""
    if not tok.valid or tok.is_reset or tok.interp_cnt == 0:
        return tok
    common = rec_common(tok.rec)
    if common["mode"] not in (MODE_VERIFY, MODE_TRACK):
        return tok

    profile = record_profile(cfg, common)
    s = common["sym_cnt"]
    r = (s + profile.lead_len + 3) % 4
    view = rec_view(tok.rec)
    st = FADE_SLICE.unpack(_slice(view, FADE_BASE, 64))
    interp = list(tok.interp)

    for k in range(tok.interp_cnt):
        x_re, x_im = tok.interp[k]

        # Premultiply by the conjugate gain
        g_re, g_im = (st["g_re"], st["g_im"]) if (st["g_re"], st["g_im"]) != (0, 0) else (FADE_UNIT, 0)
        interp[k] = (sat((g_re * x_re + g_im * x_im + 512) >> 10, 16),
                     sat((g_re * x_im - g_im * x_re + 512) >> 10, 16))
        if not (tok.interp_strobe >> k) & 1:
            continue

        # Correlate a known symbol
        v_re, v_im = rotate(x_re, x_im, r)
        q_re = clamp((v_re + 64) >> 7, -63, 63)
        q_im = clamp((v_im + 64) >> 7, -63, 63)
        known = _fade_known(s, profile, fade_gain(cfg) > 0)
        big_g = None
        if known is not None:
            c, e, n, _ = known
            st["acc_re"] = sat(st["acc_re"] + c * q_re + edge_term(e, q_im), 12)
            st["acc_im"] = sat(st["acc_im"] + c * q_im - edge_term(e, q_re), 12)
            big_g = (sat((st["acc_re"] * RECIP[n] + 32) >> 6, 13),
                     sat((st["acc_im"] * RECIP[n] + 32) >> 6, 13))

        # Move the estimate
        if s == 0:
            pass
        elif s <= 8:
            st["g_re"], st["g_im"] = big_g
            st["slope_re"] = st["slope_im"] = 0
            if s == 8:
                st["acc_re"] = st["acc_im"] = 0
        else:
            h_re = sat(st["g_re"] + st["slope_re"], 13)
            h_im = sat(st["g_im"] + st["slope_im"], 13)
            if known is not None and known[3]:
                limit = fade_slope_limit(cfg)
                gain = fade_gain(cfg)
                r_re, r_im = big_g[0] - h_re, big_g[1] - h_im
                st["slope_re"] = clamp(st["slope_re"] + round_shift(r_re, cfg.fade_shift), -limit, limit)
                st["slope_im"] = clamp(st["slope_im"] + round_shift(r_im, cfg.fade_shift), -limit, limit)
                st["g_re"] = sat(h_re + round_shift(r_re, gain), 13)
                st["g_im"] = sat(h_im + round_shift(r_im, gain), 13)
                st["acc_re"] = st["acc_im"] = 0
            else:
                st["g_re"], st["g_im"] = h_re, h_im

    view = _with_slice(view, FADE_BASE, 64, FADE_SLICE.pack(st))
    return replace(tok, interp=interp, rec=make_rec(common, view))


# ---------------------------------------------------------------------------
# Matched filter
# ---------------------------------------------------------------------------

MF_OUTPUTS = dict(sym_valid=0, llr=0, sym_idx=0, sym_last=0, verify_pass=0, verify_fail=0,
                  snr_est=0, isi_w=0, llr_scale=0)


def _pack_w(re, im):
    return (to_unsigned(re, 5) << 5) | to_unsigned(im, 5)


def mf_scale(amp, pow_, cfg):
    """I, M1 and M from the SNR statistics as read."""
    inverse = min((1 << 20) // amp, 65535) if amp > 0 else 0
    variance = max(16 * pow_ - amp * amp, 1)
    m1 = min((amp << 17) // variance, 65535) if amp > 0 else 0
    cap = cfg.llr_scale_max if cfg.llr_scale_max else 255
    m2 = (cap * inverse) >> 8
    return inverse, m1, min(m1, m2)


def mf_step(tok, cfg):
    """fol_mf on one token; returns the outgoing token."""
    if not tok.valid or tok.is_reset or tok.interp_cnt == 0:
        return replace(tok, **MF_OUTPUTS)
    common = rec_common(tok.rec)
    if common["mode"] not in (MODE_LEAD, MODE_VERIFY, MODE_TRACK):
        return replace(tok, **MF_OUTPUTS)

    profile = record_profile(cfg, common)
    view = rec_view(tok.rec)
    st = MF_SLICE.unpack(_slice(view, 0, 192))
    window = [(to_signed(st["hist"] >> (10 * i + 5), 5), to_signed(st["hist"] >> (10 * i), 5))
              for i in range(15)]
    out = dict(MF_OUTPUTS)
    extra = {}

    for k in range(tok.interp_cnt):
        x_re, x_im = tok.interp[k]
        window = [(clamp((x_re + 128) >> 8, -15, 15), clamp((x_im + 128) >> 8, -15, 15))] + window[:15]
        if not (tok.interp_strobe >> k) & 1:
            continue
        mode, count = common["mode"], common["sym_cnt"]
        strobe = count if mode == MODE_LEAD else count + profile.lead_len - 13
        if strobe >= MF_FIRST:
            _mf_output(strobe, window, st, common, profile, cfg, out, extra)
        if common["mode"] == MODE_LEAD and count == profile.lead_len - 14:
            common.update(mode=MODE_VERIFY, sym_cnt=0)
        elif common["mode"] != MODE_SEARCH:
            common["sym_cnt"] = count + 1

    st["hist"] = sum(_pack_w(*window[i]) << (10 * i) for i in range(15))
    view = _with_slice(view, 0, 192, MF_SLICE.pack(st))
    return replace(tok, rec=make_rec(common, view), extra={**tok.extra, **extra}, **out)


def verify_term(d, y, q, tau):
    """One lead symbol's term of the verification sum."""
    return (256 * d * y - tau * (abs(y) + abs(q)) + 1024) >> 11


def _mf_output(strobe, window, st, common, profile, cfg, out, extra):
    """Output of burst strobe c (0 at the first strobe after detection).

    Output c belongs to lead symbol c - 1 up to c = LEAD_LEN, and to spilled
    symbol c - LEAD_LEN - 1 after that.
    """
    # Filter and rotate
    z_re = sum(c * w[0] for c, w in zip(cfg.mf_coef, window))
    z_im = sum(c * w[1] for c, w in zip(cfg.mf_coef, window))
    u_re, u_im = rotate(z_re, z_im, strobe % 4)
    y = sat((u_re + 256) >> 9, 10)
    q = sat((u_im + 256) >> 9, 10)

    # Decide
    last = False
    lead = strobe <= profile.lead_len
    if lead:
        d = pattern_sign(profile.lead_pat, strobe - 1)
    else:
        j = strobe - profile.lead_len - 1
        is_pilot, index, _ = spilled_position(j, profile)
        if is_pilot:
            d = pattern_sign(profile.pilot_pat, index)
        else:
            d = 1 if y >= 0 else -1
            last = index == profile.n - 1
    extra.update(y=y, q=q, d=d, strobe=strobe)

    # Scale to an LLR
    amp, pow_ = st["amp"], st["pow"]
    inverse, m1, m = mf_scale(amp, pow_, cfg)
    if not lead:
        llr_scale = min((m * amp + 2048) >> 12, 255)
        out.update(sym_valid=1, sym_idx=strobe - profile.lead_len - 1, sym_last=int(last),
                   llr=clamp((y * m + 2048) >> 12, -31, 31), llr_scale=llr_scale,
                   snr_est=min((m1 * amp) >> 9, 65535), isi_w=(llr_scale * 29 + 1024) >> 11)

    # Update the statistics
    count = strobe - MF_FIRST + 1
    shift = min(cfg.snr_shift, count.bit_length() - 1)
    half = (1 << shift) >> 1
    st["amp"] = sat(amp + ((4 * d * y - amp + half) >> shift), 12)
    st["pow"] = clamp(pow_ + ((y * y - pow_ + half) >> shift), 0, (1 << 18) - 1)

    # Write error terms for the previous symbol
    if count >= 3:
        d_prev = -1 if st["d_prev"] else 1
        d_prev2 = -1 if st["d_prev2"] else 1
        r1 = (amp * 131 + 512) >> 10
        common["err_carrier"] = sat((d_prev * (st["q_prev"] - r1 * (d - d_prev2)) * inverse * 652 + (1 << 19)) >> 20, 10)
        common["err_timing"] = sat(-((st["q_prev"] * (d + d_prev2) * inverse * 1459 + (1 << 19)) >> 20), 10)
        common["err_valid"] = 1
    st["q_prev"] = q
    st["d_prev2"] = st["d_prev"]
    st["d_prev"] = int(d < 0)

    # Add the lead symbol to the verification sum and decide after the last
    if lead:
        common["vfy"] = sat(common["vfy"] + verify_term(d, y, q, profile.verify_thr >> 8), 12)
        extra["vfy"] = common["vfy"]
    if strobe == profile.lead_len:
        if common["vfy"] > 0:
            out["verify_pass"] = 1
            common["mode"] = MODE_TRACK
        else:
            out["verify_fail"] = 1
            common.update(mode=MODE_SEARCH, hold=0, sym_cnt=0, err_carrier=0, err_timing=0, err_valid=0)

    # Close the burst
    if last:
        common.update(mode=MODE_SEARCH, hold=0, seq=(common["seq"] + 1) % 65536, sym_cnt=0,
                      err_carrier=0, err_timing=0, err_valid=0)


# ---------------------------------------------------------------------------
# Spill formatting
# ---------------------------------------------------------------------------

def spilled_count(profile):
    n = profile.n
    return n + profile.p * ((n - 1) // profile.d) if profile.p > 0 else n


def reservation_units(profile):
    return 1 + -(-spilled_count(profile) // 32)


def start_state_bits(profile):
    """Start state (bit 0 for the last lead symbol, bit 1 for the one before), 1 meaning p = -1."""
    last = (profile.lead_pat >> (profile.lead_len - 1)) & 1
    before = (profile.lead_pat >> (profile.lead_len - 2)) & 1
    return last | (before << 1)


def header_fields(tok, profile, error_flag=0):
    common = rec_common(tok.rec)
    return {
        "flags": error_flag & 1, "ch": tok.ch, "seq": common["seq"], "num_syms": spilled_count(profile),
        "k": profile.k, "d": profile.d, "p": profile.p, "lead_len": profile.lead_len,
        "iter_state": (profile.iter_limit & 0xF) | (start_state_bits(profile) << 4),
        "gen0": profile.gen0, "gen1": profile.gen1, "f1": profile.f1, "f2": profile.f2,
        "pilot_pat": profile.pilot_pat, "snr": tok.snr_est, "isi_w": tok.isi_w,
        "llr_scale": tok.llr_scale, "freq": tok.freq_est, "timing": tok.timing_est, "reserved": 0,
    }


def header_bytes(fields):
    return records.pack_header(**fields)


def parse_header(data):
    fields = records.parse_header(data)
    for name, width in (("freq", 16), ("timing", 16), ("isi_w", 8)):
        fields[name] = to_signed(fields[name], width)
    return fields


def llr_bytes(llrs):
    return records.llr_bytes(llrs)


def burst_writes(position, ring_units, llrs, header):
    """Spill writes of one burst as (byte offset in the ring, data), in queue order.

    position is the header unit H. Halves carry their 16 symbols, zero-filled
    after the last symbol. The header comes last.
    """
    writes = []
    for half in range(-(-len(llrs) // 16)):
        chunk = list(llrs[16 * half:16 * half + 16])
        data = llr_bytes(chunk) + bytes(16 - len(chunk))
        unit = (position + 1 + half // 2) % ring_units
        writes.append((32 * unit + 16 * (half % 2), data))
    writes.append((32 * (position % ring_units), header))
    return writes


@dataclass
class SpilledBurst:
    ch: int
    seq: int
    llrs: list
    fields: dict
    header: bytes
    position: int = None
    size: int = 0
    writes: list = None
    detect_sample: int = None
    verify_sample: int = None
    last_sample: int = None


class Spill:
    """Ring accounting of fol_spill for ideal AXI timing (no busy channel, no write errors)."""

    def __init__(self, ring_size_pages):
        self.units = 128 * ring_size_pages
        self.write = {}
        self.used = {}
        self.current = {}
        self.ring_full = 0

    def token(self, tok, cfg, sample_index=None):
        """Process one token from fol_mf; returns a SpilledBurst at its last symbol."""
        if not tok.valid:
            return None
        ch = tok.ch
        if tok.is_reset or tok.reset_ahead:
            burst = self.current.pop(ch, None)
            if burst is not None:
                self.write[ch] = (self.write.get(ch, 0) - burst.size) % self.units
                self.used[ch] = self.used.get(ch, 0) - burst.size
        if tok.is_reset:
            return None
        common = rec_common(tok.rec)
        profile = cfg.prof[common["prof_idx"]][common["prof_copy"]]

        # Reserve at verification
        if tok.verify_pass and ch not in self.current:
            size = reservation_units(profile)
            if self.units > 0 and size <= self.units - self.used.get(ch, 0):
                position = self.write.get(ch, 0)
                self.write[ch] = (position + size) % self.units
                self.used[ch] = self.used.get(ch, 0) + size
                self.current[ch] = SpilledBurst(ch=ch, seq=None, llrs=[], fields=None, header=None,
                                                position=position, size=size, verify_sample=sample_index)
            else:
                self.ring_full += 1

        # Stage symbols and close the burst
        burst = self.current.get(ch)
        if burst is None or not tok.sym_valid:
            return None
        assert tok.sym_idx == len(burst.llrs), "symbols out of order"
        burst.llrs.append(tok.llr)
        if not tok.sym_last:
            return None
        del self.current[ch]
        burst.fields = header_fields(tok, profile)
        burst.seq = burst.fields["seq"]
        burst.header = header_bytes(burst.fields)
        burst.writes = burst_writes(burst.position, self.units, burst.llrs, burst.header)
        burst.last_sample = sample_index
        return burst

    def free(self, ch, size):
        self.used[ch] -= size


# ---------------------------------------------------------------------------
# Whole channels
# ---------------------------------------------------------------------------

STAGES = ("acq", "sync", "fade", "mf")


def slot_pass(tok, cfg):
    """One token through acquisition, sync, fade (default build) and matched filter.

    Returns the incoming token ("in") and the token after each stage as a dict.
    """
    out = {"in": tok}
    tok = acq_step(tok, cfg)
    out["acq"] = tok
    tok = sync_step(tok, cfg)
    out["sync"] = tok
    if cfg.fade_en:
        tok = fade_step(tok, cfg)
    out["fade"] = tok
    tok = mf_step(tok, cfg)
    out["mf"] = tok
    return out


@dataclass
class ChannelRun:
    ch: int
    bursts: list
    record: int
    detects: list
    false_alarms: list
    detect_info: list
    ring_full: int
    trace: list = None


def run_channel(ch, samples, cfg, record=0, spill=None, trace=False):
    """Run one channel's samples through the front end, in order.

    samples holds (I, Q) pairs. An item None stands for a channel reset token
    at that point of the channel's sequence. Returns the spilled bursts, the
    sample indices of detections and false alarms, the final record and, with
    trace, every stage's token per item.
    """
    spill = spill or Spill(ring_size_pages=16)
    ring_full_before = spill.ring_full
    bursts, detects, false_alarms, history, detect_info = [], [], [], [], []
    detect_at = None
    for index, item in enumerate(samples):
        if item is None:
            tok = reset_token(ch, record, cfg.ch_profile[ch])
        else:
            tok = sample_token(ch, int(item[0]), int(item[1]), record, cfg.ch_profile[ch])
        stages = slot_pass(tok, cfg)
        if trace:
            history.append(stages)
        tok = stages["mf"]
        if stages["acq"].detect:
            detects.append(index)
            detect_info.append(stages["acq"].extra)
            detect_at = index
        if tok.verify_fail:
            false_alarms.append(index)
        done = spill.token(tok, cfg, index)
        if done is not None:
            done.detect_sample = detect_at
            bursts.append(done)
        record = 0 if tok.is_reset else tok.rec
    return ChannelRun(ch=ch, bursts=bursts, record=record, detects=detects, false_alarms=false_alarms,
                      detect_info=detect_info, ring_full=spill.ring_full - ring_full_before,
                      trace=history if trace else None)


def stage_pairs(run, stage):
    """(input token, output token) of one stage for every item of a traced run."""
    order = ("in",) + STAGES
    before = order[order.index(stage) - 1]
    return [(stages[before], stages[stage]) for stages in run.trace]


def split_stream(stream):
    """Group an interleaved stream of (ch, I, Q) items by channel, keeping each channel's order.

    An item (ch, None, None) is a reset of ch at that point.
    """
    channels = {}
    for ch, i_val, q_val in stream:
        channels.setdefault(ch, []).append(None if i_val is None else (i_val, q_val))
    return channels


def expected_front_end(streams, cfg, ring_size_pages=16, records=None):
    """Expected spill of several channels.

    streams is either a dict from channel to its (I, Q) samples in arrival
    order, or one interleaved list of (ch, I, Q) items as sent on the stream.
    Every sample is taken as accepted (no overflow). Returns a ChannelRun per
    channel, whose bursts carry the LLRs, header fields and bytes, ring
    position and spill writes (byte offsets in the channel's ring).
    """
    if not isinstance(streams, dict):
        streams = split_stream(streams)
    spill = Spill(ring_size_pages)
    records = records or {}
    return {ch: run_channel(ch, samples, cfg, records.get(ch, 0), spill) for ch, samples in streams.items()}
