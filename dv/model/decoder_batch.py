"""Batch decoders for link measurements."""

from dataclasses import dataclass

import numpy as np

from model.decoder import (
    CRC_BITS,
    CRC_INIT,
    CRC_POLY,
    EXT_MAX,
    INNER_STATES,
    MAXSTAR_ENTRIES,
    METRIC_MAX,
    METRIC_MIN,
    OUTER_STATES,
    TAIL_BITS,
    WINDOW,
    Job,
    inner_plan,
    inner_state_of,
    inner_tables,
    outer_tables,
    predecessors,
    qpp_direct,
)

FLOAT_NEG = -1.0e30


@dataclass
class BatchResult:
    decisions: np.ndarray
    iterations: np.ndarray
    crc_ok: np.ndarray
    early_stop: np.ndarray


def crc_ok_batch(decisions, k):
    """CRC check of every row of decisions (bursts by bits)."""
    register = np.full(decisions.shape[0], CRC_INIT, dtype=np.int64)
    for i in range(k + CRC_BITS):
        feedback = ((register >> 15) & 1) ^ (decisions[:, i] & 1)
        register = ((register << 1) & 0xFFFF) ^ np.where(feedback == 1, CRC_POLY, 0)
    return register == 0


def window_bounds(steps):
    """First, last output step and end of the warm-up of every window."""
    count = -(-steps // WINDOW)
    first = WINDOW * np.arange(count)
    last = np.minimum(first + WINDOW - 1, steps - 1)
    end = np.minimum(first + 2 * WINDOW - 1, steps - 1)
    return first, last, end


# Fixed-point recursions
def _combine(s0, s1, v0, v1, table):
    """New metric and correction from two candidate sums and their validity (None when all valid)."""
    if v0 is None:
        metric = np.maximum(np.minimum(np.maximum(s0, s1), METRIC_MAX), METRIC_MIN)
        if table is None:
            return metric, 0
        return metric, table[np.minimum(np.abs(s0 - s1) >> 1, MAXSTAR_ENTRIES - 1)]
    best = np.where(v0 & v1, np.maximum(s0, s1), np.where(v0, s0, s1))
    metric = np.where(v0 | v1, np.maximum(np.minimum(best, METRIC_MAX), METRIC_MIN), METRIC_MIN)
    if table is None:
        return metric, np.zeros_like(metric)
    index = np.minimum(np.abs(s0 - s1) >> 1, MAXSTAR_ENTRIES - 1)
    return metric, np.where(v0 & v1, table[index], 0)


def _forward(gamma, valid, next_state, start, reference, table):
    """Forward metrics, row t+1 at time t; gamma is (steps, bursts, states, 2)."""
    steps, bursts, states, _ = gamma.shape
    pred = predecessors(next_state)
    from_state, inputs = pred[:, :, 0], pred[:, :, 1]
    gamma_in = gamma[:, :, from_state, inputs]
    valid_in = valid[:, 0, from_state, inputs]
    restricted = ~valid_in.all(axis=(1, 2))
    rows = np.arange(bursts)
    metric = np.full((steps + 1, bursts, states), METRIC_MIN, dtype=np.int64)
    metric[0, rows, start] = 0
    correction = 0
    for t in range(steps):
        prev = metric[t]
        s = (prev + correction)[:, from_state] + gamma_in[t] - prev[rows, reference[:, t]][:, None, None]
        if restricted[t]:
            v = np.broadcast_to(valid_in[t], s.shape)
            metric[t + 1], correction = _combine(s[..., 0], s[..., 1], v[..., 0], v[..., 1], table)
        else:
            metric[t + 1], correction = _combine(s[..., 0], s[..., 1], None, None, table)
    return metric


def _backward_windows(gamma, valid, next_state, end_metric, reference, table):
    """Metric after every step n, from its own window's backward recursion.

    All windows run side by side. end_metric(last window) is the start of
    every window whose warm-up reaches the last step, zeros the others.
    """
    steps, bursts, states, _ = gamma.shape
    first, last, end = window_bounds(steps)
    count = len(first)
    terminated = end == steps - 1
    metric = np.zeros((count, bursts, states), dtype=np.int64)
    metric[terminated] = end_metric
    correction = np.zeros_like(metric)
    after = np.zeros((steps, bursts, states), dtype=np.int64)
    own = end <= last
    after[end[own]] = metric[own]
    for i in range(2 * WINDOW):
        t = end - i
        active = t >= first
        if not active.any():
            break
        rows = np.flatnonzero(active)
        step = t[rows]
        current = metric[rows]
        s = (current + correction[rows])[:, :, next_state] + gamma[step]
        s = s - current[:, :, reference][:, :, None, None]
        v = np.broadcast_to(valid[step], s.shape)
        metric[rows], correction[rows] = _combine(s[..., 0], s[..., 1], v[..., 0], v[..., 1], table)
        keep = (step - 1 >= first[rows]) & (step - 1 <= last[rows])
        after[step[keep] - 1] = metric[rows[keep]]
    return after


def _split(total, mask):
    """Max over branches with mask clear minus max over those with it set, by step and burst."""
    flat = total.reshape(total.shape[:2] + (-1,))
    flat_mask = np.broadcast_to(mask, total.shape[2:]).reshape(-1)
    return flat[..., ~flat_mask].max(axis=-1) - flat[..., flat_mask].max(axis=-1)


def _extrinsic(difference):
    return np.clip((difference + 1) // 2, -EXT_MAX, EXT_MAX)


def inner_half_batch(job, llrs, apriori, isi_w, start_state, iteration, table):
    """Inner half of every burst; llrs (bursts, S), apriori (bursts, N) by data position."""
    plan = inner_plan(job)
    steps = job.num_syms
    bursts = llrs.shape[0]
    next_state, p_now, p_old, alpha = inner_tables()
    data = np.flatnonzero(plan.data_pos >= 0)
    pilot = plan.pilot_sign != 0

    # Branch metrics by step and burst
    llr = llrs[:, :steps].T
    apri = np.zeros((steps, bursts), dtype=np.int64)
    if iteration != 0:
        apri[data] = apriori[:, plan.data_pos[data]].T
    channel = (llr[:, :, None, None] * p_now + isi_w[None, :, None, None] * (p_now * p_old))
    gamma = channel + apri[:, :, None, None] * alpha
    valid = np.ones((steps, 1, INNER_STATES, 2), dtype=bool)
    valid[pilot, 0] = p_now[None] == plan.pilot_sign[pilot][:, None, None]

    # Forward references from the start state and the pilots
    signs = np.where(pilot, plan.pilot_sign, 1)
    reference = np.empty((bursts, steps), dtype=np.int64)
    reference[:, 2:] = (signs[1:-1] < 0) | ((signs[:-2] < 0) << 1)
    first_sign = np.where(start_state & 1, -1, 1)
    second_sign = np.where(start_state & 2, -1, 1)
    reference[:, 0] = (first_sign < 0) | ((second_sign < 0) << 1)
    if steps > 1:
        reference[:, 1] = (signs[0] < 0) | ((first_sign < 0) << 1)
    metric_f = _forward(gamma, valid, next_state, start_state, reference, table)

    # Windowed backward and outputs
    end_metric = np.zeros(INNER_STATES, dtype=np.int64)
    after = _backward_windows(gamma, valid, next_state, end_metric, inner_state_of(1, 1), table)
    total = metric_f[data][..., None] + channel[data] + after[data][:, :, next_state]
    extrinsic = np.zeros((bursts, job.n), dtype=np.int64)
    extrinsic[:, plan.data_pos[data]] = _extrinsic(_split(total, alpha < 0)).T
    return extrinsic


def outer_half_batch(job, apriori, table):
    """Outer half; apriori (bursts, N) by coded bit. Returns extrinsics and decisions."""
    steps = job.k + CRC_BITS + TAIL_BITS
    bursts = apriori.shape[0]
    next_state, c0, c1 = outer_tables(job.gen0, job.gen1)
    apri = apriori[:, :2 * steps].reshape(bursts, steps, 2).transpose(1, 0, 2)
    part0 = apri[:, :, 0, None, None] * (1 - 2 * c0)
    part1 = apri[:, :, 1, None, None] * (1 - 2 * c1)
    gamma = part0 + part1
    valid = np.ones((steps, 1, OUTER_STATES, 2), dtype=bool)
    reference = np.zeros((bursts, steps), dtype=np.int64)
    metric_f = _forward(gamma, valid, next_state, np.zeros(bursts, dtype=np.int64), reference, table)

    end_metric = np.full(OUTER_STATES, METRIC_MIN, dtype=np.int64)
    end_metric[0] = 0
    after = _backward_windows(gamma, valid, next_state, end_metric, 0, table)
    around = metric_f[:-1][..., None] + after[:, :, next_state]
    d0 = _split(around + part1, c0 == 1)
    d1 = _split(around + part0, c1 == 1)
    du = _split(around + gamma, np.array([[False, True]] * OUTER_STATES))
    extrinsic = np.stack([_extrinsic(d0), _extrinsic(d1)], axis=-1).transpose(1, 0, 2).reshape(bursts, -1)
    decisions = (du[: job.k + CRC_BITS] < 0).astype(np.int64).T
    return extrinsic, decisions


def _per_burst(value, default, bursts):
    if value is None:
        value = default
    return np.broadcast_to(np.asarray(value, dtype=np.int64), (bursts,)).copy()


def decode_batch(job, llrs, isi_w=None, start_state=None, maxstar_table=None):
    """Decode bursts that share a job's format, as decoder.decode_job does one by one.

    llrs holds the signed 6-bit channel LLRs, one burst a row. isi_w and
    start_state may differ by burst and default to the job's.
    """
    job = job if isinstance(job, Job) else Job.from_header(job)
    llrs = ((np.asarray(llrs, dtype=np.int64) + 32) & 63) - 32
    bursts = llrs.shape[0]
    isi_w = _per_burst(isi_w, job.isi_w, bursts)
    start_state = _per_burst(start_state, job.start_state, bursts)
    table = None if maxstar_table is None else np.asarray(maxstar_table, dtype=np.int64)
    limit = max(1, job.iter_limit)
    perm = qpp_direct(job.n, job.f1, job.f2)

    store = np.zeros((bursts, job.n), dtype=np.int64)
    result = BatchResult(np.zeros((bursts, job.k + CRC_BITS), dtype=np.int64), np.zeros(bursts, dtype=np.int64),
                         np.zeros(bursts, dtype=bool), np.zeros(bursts, dtype=bool))
    active = np.arange(bursts)
    previous = None
    for iteration in range(limit):
        inner = inner_half_batch(job, llrs[active], store[active], isi_w[active], start_state[active],
                                 iteration, table)
        outer, decisions = outer_half_batch(job, inner[:, perm], table)
        store[active[:, None], perm[None, :]] = outer

        # Stop bursts that pass the CRC and repeat their decisions
        crc_ok = crc_ok_batch(decisions, job.k)
        repeat = np.zeros(len(active), dtype=bool) if previous is None else (decisions == previous).all(axis=1)
        result.decisions[active] = decisions
        result.iterations[active] = iteration + 1
        result.crc_ok[active] = crc_ok
        stop = crc_ok & repeat if iteration >= 1 else np.zeros(len(active), dtype=bool)
        result.early_stop[active[stop]] = True
        active, previous = active[~stop], decisions[~stop]
        if len(active) == 0:
            break
    return result


# Floating-point recursions
def _float_forward(gamma, next_state, start):
    steps, bursts, states, _ = gamma.shape
    pred = predecessors(next_state)
    from_state, inputs = pred[:, :, 0], pred[:, :, 1]
    metric = np.empty((steps + 1, bursts, states))
    metric[0] = start
    for t in range(steps):
        s = metric[t][:, from_state] + gamma[t][:, from_state, inputs]
        new = s.max(axis=-1)
        metric[t + 1] = new - new.max(axis=-1, keepdims=True)
    return metric


def _float_backward(gamma, next_state, end):
    steps, bursts, states, _ = gamma.shape
    metric = np.empty((steps + 1, bursts, states))
    metric[steps] = end
    for t in range(steps - 1, -1, -1):
        new = (gamma[t] + metric[t + 1][:, next_state]).max(axis=-1)
        metric[t] = new - new.max(axis=-1, keepdims=True)
    return metric


def float_inner_half_batch(job, llr, apriori, isi_weight, start_state):
    """Floating-point inner half; llr (bursts, S), isi_weight (bursts, S) in LLR steps."""
    plan = inner_plan(job)
    steps = job.num_syms
    bursts = llr.shape[0]
    next_state, p_now, p_old, alpha = inner_tables()
    data = np.flatnonzero(plan.data_pos >= 0)
    apri = np.zeros((steps, bursts))
    apri[data] = apriori[:, plan.data_pos[data]].T

    # Branch metrics without and with the a priori term
    chan = (llr[:, :steps].T / 2.0)[:, :, None, None] * p_now + isi_weight[:, :steps].T[:, :, None, None] * (p_now * p_old)
    full = chan + (apri / 2.0)[:, :, None, None] * alpha
    pilot = plan.pilot_sign != 0
    bad = np.zeros((steps, 1, INNER_STATES, 2), dtype=bool)
    bad[pilot, 0] = p_now[None] != plan.pilot_sign[pilot][:, None, None]
    chan = np.where(bad, FLOAT_NEG, chan)
    full = np.where(bad, FLOAT_NEG, full)

    start = np.full((bursts, INNER_STATES), FLOAT_NEG)
    start[np.arange(bursts), start_state] = 0.0
    fwd = _float_forward(full, next_state, start)
    bwd = _float_backward(full, next_state, np.zeros((bursts, INNER_STATES)))
    total = fwd[data][..., None] + chan[data] + bwd[data + 1][:, :, next_state]
    extrinsic = np.zeros((bursts, job.n))
    extrinsic[:, plan.data_pos[data]] = _split(total, alpha < 0).T
    return extrinsic


def float_outer_half_batch(job, apriori):
    steps = job.k + CRC_BITS + TAIL_BITS
    bursts = apriori.shape[0]
    next_state, c0, c1 = outer_tables(job.gen0, job.gen1)
    apri = apriori[:, :2 * steps].reshape(bursts, steps, 2).transpose(1, 0, 2)
    part0 = (apri[:, :, 0, None, None] / 2.0) * (1.0 - 2.0 * c0)
    part1 = (apri[:, :, 1, None, None] / 2.0) * (1.0 - 2.0 * c1)
    full = part0 + part1
    edge = np.full((bursts, OUTER_STATES), FLOAT_NEG)
    edge[:, 0] = 0.0
    fwd = _float_forward(full, next_state, edge)
    bwd = _float_backward(full, next_state, edge)
    around = fwd[:-1][..., None] + bwd[1:][:, :, next_state]
    ext0 = _split(around + part1, c0 == 1)
    ext1 = _split(around + part0, c1 == 1)
    app = _split(around + full, np.array([[False, True]] * OUTER_STATES))
    extrinsic = np.stack([ext0, ext1], axis=-1).transpose(1, 0, 2).reshape(bursts, -1)
    decisions = (app[: job.k + CRC_BITS] < 0).astype(np.int64).T
    return extrinsic, decisions


def float_decode_batch(job, llr, isi_weight, start_state=None):
    """Floating-point max-log-MAP decoding of bursts sharing a job's format.

    llr are exact channel LLRs (positive for p = +1), one burst a row, and
    isi_weight the ISI weight w in LLR steps, by burst or by burst and symbol.
    The stop rule is the fixed-point decoder's.
    """
    llr = np.asarray(llr, dtype=float)
    bursts = llr.shape[0]
    weight = np.asarray(isi_weight, dtype=float)
    weight = np.broadcast_to(weight[:, None] if weight.ndim == 1 else weight, llr.shape)
    start_state = _per_burst(start_state, job.start_state, bursts)
    limit = max(1, job.iter_limit)
    perm = qpp_direct(job.n, job.f1, job.f2)

    store = np.zeros((bursts, job.n))
    result = BatchResult(np.zeros((bursts, job.k + CRC_BITS), dtype=np.int64), np.zeros(bursts, dtype=np.int64),
                         np.zeros(bursts, dtype=bool), np.zeros(bursts, dtype=bool))
    active = np.arange(bursts)
    previous = None
    for iteration in range(limit):
        inner = float_inner_half_batch(job, llr[active], store[active], weight[active], start_state[active])
        outer, decisions = float_outer_half_batch(job, inner[:, perm])
        store[active[:, None], perm[None, :]] = outer

        crc_ok = crc_ok_batch(decisions, job.k)
        repeat = np.zeros(len(active), dtype=bool) if previous is None else (decisions == previous).all(axis=1)
        result.decisions[active] = decisions
        result.iterations[active] = iteration + 1
        result.crc_ok[active] = crc_ok
        stop = crc_ok & repeat if iteration >= 1 else np.zeros(len(active), dtype=bool)
        result.early_stop[active[stop]] = True
        active, previous = active[~stop], decisions[~stop]
        if len(active) == 0:
            break
    return result
