"""Transaction model of the spill rules."""

from dataclasses import dataclass, field

UNIT = 32
NUM_CH = 128

HDR_FIELDS = [
    ("reserved", 32), ("timing", 16), ("freq", 16), ("llr_scale", 8), ("isi_w", 8), ("snr", 16),
    ("pilot_pat", 16), ("f2", 16), ("f1", 16), ("gen1", 8), ("gen0", 8), ("iter_state", 8),
    ("lead_len", 8), ("p", 8), ("d", 8), ("k", 16), ("num_syms", 16), ("seq", 16), ("ch", 8),
    ("flags", 8),
]


def pack_header(values):
    word = 0
    lsb = 0
    for name, width in reversed(HDR_FIELDS):
        word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << lsb
        lsb += width
    return word.to_bytes(32, "little")


def burst_symbols(prof):
    """Spilled symbols S of a profile: N data symbols plus the pilot groups."""
    n = 2 * (prof["k"] + 20)
    if prof["p"] == 0:
        return n
    return n + prof["p"] * ((n - 1) // prof["d"])


def burst_units(syms):
    return 1 + (syms + UNIT - 1) // UNIT


def llr_byte(llr):
    return llr & 0xFF


@dataclass
class Burst:
    ch: int
    hdr_off: int
    size: int
    syms: int
    prof: dict
    llrs: list = field(default_factory=list)
    err: bool = False
    aborted: bool = False
    seq: int = 0
    header: bytes = b""


class SpillModel:
    """Ring state per channel and the placement of job entries."""

    def __init__(self, ring_size):
        self.units = 128 * ring_size
        self.wr = [0] * NUM_CH
        self.used = [0] * NUM_CH
        self.cur = [None] * NUM_CH
        self.waiting = [None] * NUM_CH  # job made at sym_last, awaiting its responses
        self.pending = {}
        self.offer = None  # pending slot whose entry is held on o_job
        self.rr = NUM_CH - 1
        self.expected = []  # entries expected to enter the queue, in order
        self.events = {"ring_full": 0, "pend_drop": 0, "spill_err": 0, "job_created": 0}
        self.aborts = []
        self.lose_finals = False
        self.queue_ready_now = True

    # Tokens, in slot order
    def token(self, tok, prof):
        ch = tok["ch"]
        if tok.get("is_reset") or tok.get("reset_ahead"):
            self.aborts.append(ch)
            burst = self.cur[ch]
            if burst is not None:
                self.wr[ch] = (self.wr[ch] - burst.size) % self.units
                self.used[ch] -= burst.size
                self.cur[ch] = None
            if self.waiting[ch] is not None:
                self.waiting[ch].aborted = True
            if ch in self.pending:
                self.pending[ch].aborted = True
        if tok.get("is_reset"):
            return
        if tok.get("verify_pass") and self.cur[ch] is None:
            syms = burst_symbols(prof)
            size = burst_units(syms)
            assert self.waiting[ch] is None, "test bug: verify_pass while a job awaits its responses"
            if size <= self.units - self.used[ch]:
                self.cur[ch] = Burst(ch, self.wr[ch], size, syms, dict(prof))
                self.wr[ch] = (self.wr[ch] + size) % self.units
                self.used[ch] += size
            else:
                self.events["ring_full"] += 1
        burst = self.cur[ch]
        if burst is None or not tok.get("sym_valid"):
            return
        if tok["sym_idx"] < burst.syms:
            assert tok["sym_idx"] == len(burst.llrs), "test bug: symbols out of order"
            burst.llrs.append(tok["llr"])
        else:
            burst.err = True
        if tok.get("sym_last"):
            prof = burst.prof
            lead = prof["lead_pat"]
            start = ((lead >> (prof["lead_len"] - 1)) & 1) | (((lead >> (prof["lead_len"] - 2)) & 1) << 1)
            burst.seq = tok["seq"]
            burst.header = pack_header({
                "flags": int(burst.err), "ch": ch, "seq": tok["seq"], "num_syms": burst.syms,
                "k": prof["k"], "d": prof["d"], "p": prof["p"], "lead_len": prof["lead_len"],
                "iter_state": prof["iter_limit"] | (start << 4), "gen0": prof["gen0"],
                "gen1": prof["gen1"], "f1": prof["f1"], "f2": prof["f2"],
                "pilot_pat": prof["pilot_pat"], "snr": tok["snr_est"], "isi_w": tok["isi_w"],
                "llr_scale": tok["llr_scale"], "freq": tok["freq_est"], "timing": tok["timing_est"],
            })
            self.waiting[ch] = burst
            self.cur[ch] = None
            if self.lose_finals:
                # No room for the last half and header: the entry is made at once
                burst.err = True
                self.job_made(ch, self.queue_ready_now)

    def write_error(self, ch):
        """An error response on a write of the channel's stored or waiting burst."""
        burst = self.cur[ch] or self.waiting[ch]
        assert burst is not None, "error injected outside a burst"
        burst.err = True

    def job_made(self, ch, queue_ready):
        """The header response arrived; place the entry by the pending-slot rule."""
        burst = self.waiting[ch]
        self.waiting[ch] = None
        if burst.err:
            self.events["spill_err"] += 1
        if queue_ready and not self.pending:
            self.events["job_created"] += 1
            self.expected.append(burst)
        elif ch not in self.pending:
            self.events["job_created"] += 1
            self.pending[ch] = burst
            if self.offer is None:
                self.offer = self.rr_pick()
        else:
            self.events["pend_drop"] += 1
            self.wr[ch] = (self.wr[ch] - burst.size) % self.units
            self.used[ch] -= burst.size
        return burst

    def rr_pick(self):
        order = list(range(self.rr + 1, NUM_CH)) + list(range(0, self.rr + 1))
        return next(c for c in order if c in self.pending)

    def admit_all(self):
        """The queue takes the held entry, then every other one round-robin."""
        while self.pending:
            ch = self.offer if self.offer is not None else self.rr_pick()
            self.expected.append(self.pending.pop(ch))
            self.rr = ch
            self.offer = None

    def mark_err(self, ch):
        """A staging overrun the test provokes on the channel's stored burst."""
        self.cur[ch].err = True

    def free(self, ch, size):
        self.used[ch] -= size
        assert self.used[ch] >= 0
