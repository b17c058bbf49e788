"""Bit-exact decoder model."""

from dataclasses import dataclass, field

import numpy as np

CRC_POLY = 0x1021
CRC_INIT = 0xFFFF
CRC_BITS = 16
TAIL_BITS = 4
OUTER_STATES = 16
INNER_STATES = 4
WINDOW = 32

METRIC_MIN = -512
METRIC_MAX = 511
EXT_MAX = 31
MAXSTAR_ENTRIES = 8


def to_signed(value, bits):
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


# Code structure
def crc16_register(bits):
    """CRC register after feeding bits in order, MSB-first feedback form."""
    reg = CRC_INIT
    for bit in bits:
        feedback = ((reg >> 15) & 1) ^ (int(bit) & 1)
        reg = (reg << 1) & 0xFFFF
        if feedback:
            reg ^= CRC_POLY
    return reg


def crc_check(decisions, k):
    """The CRC passes when the register fed with u(0) to u(K+15) ends at 0."""
    return crc16_register(decisions[: k + CRC_BITS]) == 0


def coded_length(k):
    return 2 * (k + CRC_BITS + TAIL_BITS)


def qpp_direct(n, f1, f2):
    j = np.arange(n, dtype=np.int64)
    return (f1 * j + f2 * ((j * j) % n)) % n


def qpp_recurrence(n, f1, f2):
    """Add-only generator: pi(j+1) = pi(j) + g(j), g(j+1) = g(j) + 2 f2, mod n.

    Every term stays below n when f1 and f2 do, so one conditional
    subtraction reduces each sum.
    """
    out = np.zeros(n, dtype=np.int64)
    step = f1 + f2
    if step >= n:
        step -= n
    step_inc = 2 * f2
    if step_inc >= n:
        step_inc -= n
    position = 0
    for j in range(n):
        out[j] = position
        position += step
        if position >= n:
            position -= n
        step += step_inc
        if step >= n:
            step -= n
    return out


def is_bijection(perm):
    perm = np.asarray(perm)
    n = len(perm)
    return bool(np.all((perm >= 0) & (perm < n)) and len(np.unique(perm)) == n)


def sign_of_bit(pattern, index):
    return -1 if (pattern >> index) & 1 else 1


@dataclass
class Job:
    """Decoder fields of one job, cut to the widths the decoder uses."""

    k: int
    num_syms: int
    d: int
    p: int
    pilot_pat: int
    start_state: int
    gen0: int
    gen1: int
    f1: int
    f2: int
    iter_limit: int
    isi_w: int
    seq: int = 0
    ch: int = 0

    @property
    def n(self):
        return coded_length(self.k)

    @classmethod
    def from_header(cls, fields):
        """Take a parsed header (records.parse_header) or the 32 header bytes."""
        if isinstance(fields, (bytes, bytearray)):
            from model import records

            fields = records.parse_header(fields)
        iter_state = int(fields["iter_state"])
        return cls(
            k=int(fields["k"]) & 0x7FF,
            num_syms=int(fields["num_syms"]) & 0xFFF,
            d=int(fields["d"]) & 0xFF,
            p=int(fields["p"]) & 0x1F,
            pilot_pat=int(fields["pilot_pat"]) & 0xFFFF,
            start_state=(iter_state >> 4) & 3,
            gen0=int(fields["gen0"]) & 0x1F,
            gen1=int(fields["gen1"]) & 0x1F,
            f1=int(fields["f1"]) & 0xFFF,
            f2=int(fields["f2"]) & 0xFFF,
            iter_limit=iter_state & 0xF,
            isi_w=to_signed(fields.get("isi_w", 0), 8),
            seq=int(fields.get("seq", 0)),
            ch=int(fields.get("ch", 0)),
        )


@dataclass
class StepPlan:
    """Kind of every inner step: data position, or pilot sign."""

    data_pos: np.ndarray
    pilot_sign: np.ndarray


def inner_plan(job):
    """Classify spilled symbols 0 to S-1 by the burst format's D and P.

    Data steps are numbered in order. A step whose data position would reach
    N (only possible with an inconsistent header) has no store position.
    """
    data_pos = np.full(job.num_syms, -1, dtype=np.int64)
    pilot_sign = np.zeros(job.num_syms, dtype=np.int64)
    period = job.d + job.p
    m = 0
    for n in range(job.num_syms):
        phase = n % period if period else 0
        if phase < job.d or job.p == 0:
            data_pos[n] = m
            m += 1
        else:
            pilot_sign[n] = sign_of_bit(job.pilot_pat, phase - job.d)
    data_pos[data_pos >= job.n] = -1
    return StepPlan(data_pos, pilot_sign)


# Trellis tables
def inner_tables():
    """Inner branches, indexed by (state before, new sign).

    The state number at time n has bit 0 set when p(n) = -1 and bit 1 set
    when p(n-1) = -1, which matches the header's start state field.
    Input b selects p(n) = 1 - 2b.
    """
    shape = (INNER_STATES, 2)
    next_state = np.zeros(shape, dtype=np.int64)
    p_now = np.zeros(shape, dtype=np.int64)
    p_old = np.zeros(shape, dtype=np.int64)
    alpha = np.zeros(shape, dtype=np.int64)
    for state in range(INNER_STATES):
        p1 = -1 if state & 1 else 1
        p2 = -1 if state & 2 else 1
        for b in range(2):
            p0 = 1 - 2 * b
            next_state[state, b] = (p0 < 0) | ((p1 < 0) << 1)
            p_now[state, b] = p0
            p_old[state, b] = p2
            alpha[state, b] = p0 * p1
    return next_state, p_now, p_old, alpha


def inner_state_of(newest, older):
    return int(newest < 0) | (int(older < 0) << 1)


def outer_tables(gen0, gen1):
    """Outer branches, indexed by (state before, u(k)).

    The state number holds u(k-1) in bit 3 down to u(k-4) in bit 0, so the
    register (u(k), state) lines up with the generator bits.
    """
    shape = (OUTER_STATES, 2)
    next_state = np.zeros(shape, dtype=np.int64)
    c0 = np.zeros(shape, dtype=np.int64)
    c1 = np.zeros(shape, dtype=np.int64)
    for state in range(OUTER_STATES):
        for u in range(2):
            reg = (u << 4) | state
            next_state[state, u] = reg >> 1
            c0[state, u] = bin(reg & gen0).count("1") & 1
            c1[state, u] = bin(reg & gen1).count("1") & 1
    return next_state, c0, c1


def predecessors(next_state):
    """For every state, the two (state before, input) pairs that lead into it."""
    states = next_state.shape[0]
    pred = [[] for _ in range(states)]
    for state in range(states):
        for b in range(2):
            pred[int(next_state[state, b])].append((state, b))
    assert all(len(p) == 2 for p in pred)
    return np.array(pred, dtype=np.int64)


# Recursions
def _combine(s, valid, maxstar_table):
    """New (M, C) of every state from its two candidate sums s[:, 0:2]."""
    count = valid.sum(axis=1)
    both = count == 2
    best = np.where(valid[:, 0] & valid[:, 1], np.maximum(s[:, 0], s[:, 1]),
                    np.where(valid[:, 0], s[:, 0], s[:, 1]))
    metric = np.where(count == 0, METRIC_MIN, np.clip(best, METRIC_MIN, METRIC_MAX))
    correction = np.zeros(len(metric), dtype=np.int64)
    if maxstar_table is not None:
        table = np.asarray(maxstar_table, dtype=np.int64)
        index = np.minimum(np.abs(s[:, 0] - s[:, 1]) // 2, MAXSTAR_ENTRIES - 1)
        correction = np.where(both, table[index], 0)
    return metric.astype(np.int64), correction


def forward(gamma, valid, next_state, start, reference, maxstar_table):
    """Forward metrics at times -1 to T-1 (row t+1 is time t)."""
    steps, states, _ = gamma.shape
    pred = predecessors(next_state)
    from_state = pred[:, :, 0]
    inputs = pred[:, :, 1]
    metric = np.full((steps + 1, states), METRIC_MIN, dtype=np.int64)
    metric[0, start] = 0
    correction = np.zeros(states, dtype=np.int64)
    for t in range(steps):
        prev = metric[t]
        r = prev[reference[t]]
        s = prev[from_state] + correction[from_state] + gamma[t][from_state, inputs] - r
        metric[t + 1], correction = _combine(s, valid[t][from_state, inputs], maxstar_table)
    return metric


def backward(gamma, valid, next_state, first, last, end_metric, reference, maxstar_table):
    """Backward metrics after steps last down to first-1, from end_metric after step last.

    Returns {time: metrics}, time t being after step t.
    """
    states = gamma.shape[1]
    metric = np.asarray(end_metric, dtype=np.int64).copy()
    correction = np.zeros(states, dtype=np.int64)
    out = {last: metric.copy()}
    for t in range(last, first - 1, -1):
        r = metric[reference]
        s = metric[next_state] + correction[next_state] + gamma[t] - r
        metric, correction = _combine(s, valid[t], maxstar_table)
        out[t - 1] = metric.copy()
    return out


def _split(total, valid, mask):
    """(max over valid branches with mask clear) - (max over valid branches with mask set)."""
    neg = np.iinfo(np.int64).min // 4
    zero = np.where(valid & ~mask, total, neg).max()
    one = np.where(valid & mask, total, neg).max()
    return int(zero - one)


def extrinsic_of(difference):
    return max(-EXT_MAX, min(EXT_MAX, (difference + 1) // 2))


@dataclass
class HalfResult:
    """Outputs of one half iteration, indexed as the engine sees them."""

    outer: bool
    extrinsic: np.ndarray
    decisions: np.ndarray = None
    forward: np.ndarray = field(default=None, repr=False)
    difference: np.ndarray = field(default=None, repr=False)


def _windows(steps):
    for w in range(-(-steps // WINDOW)):
        first = WINDOW * w
        yield first, min(first + WINDOW - 1, steps - 1), min(first + 2 * WINDOW - 1, steps - 1)


def inner_half(job, llrs, apriori, iteration=1, maxstar_table=None):
    """Inner half over the spilled symbols.

    llrs are the channel LLRs of spilled symbols 0 to S-1, apriori the a
    priori LLRs by data position m. In iteration 0 the a priori is 0.
    Returns the extrinsic LLR of every data position.
    """
    plan = inner_plan(job)
    steps = job.num_syms
    next_state, p_now, p_old, alpha = inner_tables()
    llr = np.array([to_signed(v, 6) for v in llrs[:steps]], dtype=np.int64)
    apri = np.zeros(steps, dtype=np.int64)
    if iteration != 0:
        data = plan.data_pos >= 0
        store = np.array([to_signed(v, 6) for v in apriori], dtype=np.int64)
        apri[data] = store[plan.data_pos[data]]

    # Branch metrics, and the pilots' surviving branches
    channel = llr[:, None, None] * p_now[None] + job.isi_w * (p_now * p_old)[None]
    gamma = channel + apri[:, None, None] * alpha[None]
    pilot = plan.pilot_sign != 0
    valid = np.ones(gamma.shape, dtype=bool)
    valid[pilot] = p_now[None] == plan.pilot_sign[pilot][:, None, None]

    # Reference states of the forward recursion, by time n-1 for step n
    start_p1 = -1 if job.start_state & 1 else 1
    start_p2 = -1 if job.start_state & 2 else 1
    r = [start_p2, start_p1] + [int(s) if s else 1 for s in plan.pilot_sign]
    reference = np.array([inner_state_of(r[n + 1], r[n]) for n in range(steps)], dtype=np.int64)
    metric_f = forward(gamma, valid, next_state, job.start_state, reference, maxstar_table)

    # Windowed backward recursions and outputs
    back_reference = inner_state_of(1, 1)
    extrinsic = np.zeros(job.n, dtype=np.int64)
    difference = np.zeros(steps, dtype=np.int64)
    alpha_minus = alpha < 0
    for first, last, end in _windows(steps):
        back = backward(gamma, valid, next_state, first, end, np.zeros(INNER_STATES, dtype=np.int64),
                        back_reference, maxstar_table)
        for n in range(first, last + 1):
            if pilot[n]:
                continue
            total = metric_f[n][:, None] + channel[n] + back[n][next_state]
            difference[n] = _split(total, valid[n], alpha_minus)
            if plan.data_pos[n] >= 0:
                extrinsic[plan.data_pos[n]] = extrinsic_of(difference[n])
    return HalfResult(False, extrinsic, None, metric_f, difference)


def outer_half(job, apriori, maxstar_table=None):
    """Outer half over K+20 steps; apriori and the extrinsics are by coded bit j."""
    steps = job.k + CRC_BITS + TAIL_BITS
    next_state, c0, c1 = outer_tables(job.gen0, job.gen1)
    apri = np.array([to_signed(v, 6) for v in apriori[: 2 * steps]], dtype=np.int64).reshape(steps, 2)
    x0 = 1 - 2 * c0
    x1 = 1 - 2 * c1
    part0 = apri[:, 0, None, None] * x0[None]
    part1 = apri[:, 1, None, None] * x1[None]
    gamma = part0 + part1
    valid = np.ones(gamma.shape, dtype=bool)
    reference = np.zeros(steps, dtype=np.int64)
    metric_f = forward(gamma, valid, next_state, 0, reference, maxstar_table)

    end_metric = np.full(OUTER_STATES, METRIC_MIN, dtype=np.int64)
    end_metric[0] = 0
    extrinsic = np.zeros(2 * steps, dtype=np.int64)
    decisions = np.zeros(job.k + CRC_BITS, dtype=np.int64)
    difference = np.zeros((steps, 3), dtype=np.int64)
    u_one = np.array([[False, True]] * OUTER_STATES)
    c0_one = c0 == 1
    c1_one = c1 == 1
    for first, last, end in _windows(steps):
        start = end_metric if end == steps - 1 else np.zeros(OUTER_STATES, dtype=np.int64)
        back = backward(gamma, valid, next_state, first, end, start, 0, maxstar_table)
        for k in range(first, last + 1):
            around = metric_f[k][:, None] + back[k][next_state]
            d0 = _split(around + part1[k], valid[k], c0_one)
            d1 = _split(around + part0[k], valid[k], c1_one)
            du = _split(around + gamma[k], valid[k], u_one)
            difference[k] = (d0, d1, du)
            extrinsic[2 * k] = extrinsic_of(d0)
            extrinsic[2 * k + 1] = extrinsic_of(d1)
            if k < job.k + CRC_BITS:
                decisions[k] = int(du < 0)
    return HalfResult(True, extrinsic, decisions, metric_f, difference)


def run_half(job, half_outer, iteration, llrs, apriori, maxstar_table=None):
    """One half iteration as the engine runs it.

    apriori is indexed as the engine reads it: by data position m in the
    inner half and by coded bit j in the outer half (fol_ilv maps j to
    pi(j)). llrs is ignored in the outer half. Returns a HalfResult whose
    extrinsic is indexed the same way.
    """
    if half_outer:
        return outer_half(job, apriori, maxstar_table)
    return inner_half(job, llrs, apriori, iteration, maxstar_table)


@dataclass
class DecodeResult:
    decisions: np.ndarray
    iterations: int
    crc_ok: bool
    early_stop: bool
    halves: list = field(default_factory=list, repr=False)
    store: list = field(default_factory=list, repr=False)


def decode_job(header, llrs, maxstar_table=None):
    """Decode one job from its header (bytes or fields) and spilled LLRs.

    maxstar_table is the list of eight max* entries, or None for a build
    without the table. Every half's outputs are kept in halves, and the
    extrinsic store after every half, in data-position order, in store.
    """
    job = header if isinstance(header, Job) else Job.from_header(header)
    limit = max(1, job.iter_limit)
    perm = qpp_direct(job.n, job.f1, job.f2)
    store = np.zeros(job.n, dtype=np.int64)
    previous = None
    result = DecodeResult(np.zeros(job.k + CRC_BITS, dtype=np.int64), 0, False, False)
    for iteration in range(limit):
        inner = inner_half(job, llrs, store, iteration, maxstar_table)
        store = inner.extrinsic.copy()
        result.halves.append(inner)
        result.store.append(store.copy())

        outer = outer_half(job, store[perm], maxstar_table)
        store = np.zeros(job.n, dtype=np.int64)
        store[perm] = outer.extrinsic
        result.halves.append(outer)
        result.store.append(store.copy())

        crc_ok = crc_check(outer.decisions, job.k)
        repeat = previous is not None and np.array_equal(outer.decisions, previous)
        previous = outer.decisions
        result.decisions = outer.decisions
        result.iterations = iteration + 1
        result.crc_ok = crc_ok
        if iteration >= 1 and crc_ok and repeat:
            result.early_stop = True
            break
    return result


def isi_weight_value(isi_w):
    """The header's ISI weight as the floating-point w of the LLR metric, in LLR steps."""
    return to_signed(isi_w, 8) / 2.0
