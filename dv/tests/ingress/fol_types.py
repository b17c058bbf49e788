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
    ("valid", 1), ("is_reset", 1), ("reset_ahead", 1), ("ch", 7), ("prof_sel", 3), ("re", 12), ("im", 12),
    ("interp_cnt", 2), ("interp_strobe", 2), ("interp", 64), ("freq_est", 16), ("timing_est", 16), ("sym_valid", 1),
    ("llr", 6), ("sym_idx", 12), ("sym_last", 1), ("verify_pass", 1), ("verify_fail", 1),
    ("snr_est", 16), ("isi_w", 8), ("llr_scale", 8), ("hold_in", 1), ("hold_in_prof", 3),
    ("hold_in_copy", 1), ("rec", REC_W),
])

NUM_PROFILES = 8

INGRESS_CFG = Layout([
    ("enable", 1), ("quiesce", 1), ("ch_enable", NUM_CH), ("ch_profile", NUM_CH * 3),
])

SPILL_PROF = Layout([
    ("k", 11), ("d", 8), ("p", 5), ("lead_len", 6), ("lead_pat", 32), ("pilot_pat", 16),
    ("gen0", 5), ("gen1", 5), ("f1", 12), ("f2", 12), ("iter_limit", 4),
])
SPILL_CFG = Layout([
    ("ring_base", 40), ("ring_size", 9), ("prof", NUM_PROFILES * 2 * SPILL_PROF.width),
])


def ingress_cfg_word(enable=1, quiesce=0, ch_enable=(1 << NUM_CH) - 1, ch_profile=None):
    """ingress_cfg_t word; ch_profile lists the profile select of every channel."""
    select = 0
    for ch, index in enumerate(ch_profile or []):
        select |= (index & 7) << (3 * ch)
    return INGRESS_CFG.pack(enable=enable, quiesce=quiesce, ch_enable=ch_enable, ch_profile=select)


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
