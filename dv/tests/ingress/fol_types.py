"""Packed-struct layouts of the fol_pkg types that the front-end tests drive."""

REC_W = 512
NUM_CH = 128


class Layout:
    """A packed struct given as (name, width) pairs, most significant first."""

    def __init__(self, fields):
        self.fields = list(fields)
        self.offsets = {}
        lsb = 0
        for name, width in reversed(self.fields):
            self.offsets[name] = (lsb, width)
            lsb += width
        self.width = lsb

    def pack(self, **values):
        word = 0
        for name, value in values.items():
            lsb, width = self.offsets[name]
            value = int(value) & ((1 << width) - 1)
            word |= value << lsb
        return word

    def unpack(self, word):
        word = int(word)
        return {name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in self.offsets.items()}

    def get(self, word, name):
        lsb, width = self.offsets[name]
        return (int(word) >> lsb) & ((1 << width) - 1)


COMMON = Layout([
    ("mode", 2), ("hold", 1), ("prof_idx", 3), ("prof_copy", 1), ("seq", 16), ("sym_cnt", 12),
    ("level", 12), ("noise", 16), ("err_carrier", 10), ("err_timing", 10), ("err_valid", 1),
    ("spare", 12),
])
REC = Layout([("common", COMMON.width), ("view", REC_W - COMMON.width)])

TOK = Layout([
    ("valid", 1), ("is_reset", 1), ("ch", 7), ("re", 12), ("im", 12), ("interp_cnt", 2),
    ("interp_strobe", 2), ("interp", 64), ("freq_est", 16), ("timing_est", 16), ("sym_valid", 1),
    ("llr", 6), ("sym_idx", 12), ("sym_last", 1), ("verify_pass", 1), ("verify_fail", 1),
    ("snr_est", 16), ("isi_w", 8), ("llr_scale", 8), ("hold_in", 1), ("hold_in_prof", 3),
    ("hold_in_copy", 1), ("rec", REC_W),
])

PROF = Layout([
    ("k", 11), ("d", 8), ("p", 5), ("lead_len", 6), ("lead_pat", 32), ("pilot_pat", 16),
    ("gen0", 5), ("gen1", 5), ("f1", 12), ("f2", 12), ("iter_limit", 4), ("verify_thr", 16),
])
NUM_PROFILES = 8

CFG = Layout([
    ("enable", 1), ("quiesce", 1), ("ch_enable", NUM_CH), ("ch_profile", NUM_CH * 3),
    ("preamble", 32), ("acq_ref", 64 * 2 * 4), ("acq_thr", 16), ("noise_shift", 4),
    ("mf_coef", 16 * 12), ("maxstar", 8 * 4), ("carrier_kp", 4), ("carrier_ki", 4),
    ("carrier_kr", 4), ("timing_kp", 4), ("timing_ki", 4), ("doppler_rate_max", 16),
    ("fade_shift", 4), ("fade_slope_max", 16), ("snr_shift", 4), ("llr_scale_max", 8),
    ("ring_base", 40), ("ring_size", 9), ("payload_base", 40), ("status_base", 40),
    ("comp_base", 40), ("comp_log2", 4), ("comp_tail", 16),
    ("prof", NUM_PROFILES * 2 * PROF.width), ("prof_cur", NUM_PROFILES),
])


def cfg_word(enable=1, quiesce=0, ch_enable=(1 << NUM_CH) - 1, ring_base=0, ring_size=1,
             profiles=None):
    """Configuration word; profiles maps (index, copy) to a dict of prof_t fields."""
    prof = 0
    for (index, copy), fields in (profiles or {}).items():
        prof |= PROF.pack(**fields) << ((index * 2 + copy) * PROF.width)
    return CFG.pack(enable=enable, quiesce=quiesce, ch_enable=ch_enable, ring_base=ring_base,
                    ring_size=ring_size, prof=prof)


SPILL_PROF = Layout([
    ("k", 11), ("d", 8), ("p", 5), ("lead_len", 6), ("lead_pat", 32), ("pilot_pat", 16),
    ("gen0", 5), ("gen1", 5), ("f1", 12), ("f2", 12), ("iter_limit", 4),
])
SPILL_CFG = Layout([
    ("ring_base", 40), ("ring_size", 9), ("prof", NUM_PROFILES * 2 * SPILL_PROF.width),
])


def spill_cfg_word(ring_base=0, ring_size=1, profiles=None):
    """spill_cfg_t word; profiles maps (index, copy) to a dict of prof_t fields."""
    prof = 0
    for (index, copy), fields in (profiles or {}).items():
        values = {name: value for name, value in fields.items() if name in SPILL_PROF.offsets}
        prof |= SPILL_PROF.pack(**values) << ((index * 2 + copy) * SPILL_PROF.width)
    return SPILL_CFG.pack(ring_base=ring_base, ring_size=ring_size, prof=prof)


def rec_word(**common):
    return REC.pack(common=COMMON.pack(**common))


def tok_word(**fields):
    return TOK.pack(**fields)


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value
