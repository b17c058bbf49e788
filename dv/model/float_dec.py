"""Floating-point max-log-MAP decoder."""

from dataclasses import dataclass, field

import numpy as np

from model.decoder import (
    CRC_BITS,
    Job,
    coded_length,
    crc_check,
    inner_plan,
    inner_tables,
    outer_tables,
    qpp_direct,
)

NEG = -1.0e30


def _forward(gamma, next_state, start):
    steps, states, _ = gamma.shape
    alpha = np.full((steps + 1, states), NEG)
    alpha[0] = start
    flat_next = next_state.ravel()
    for t in range(steps):
        cand = (alpha[t][:, None] + gamma[t]).ravel()
        metric = np.full(states, NEG)
        np.maximum.at(metric, flat_next, cand)
        alpha[t + 1] = metric - metric.max()
    return alpha


def _backward(gamma, next_state, end):
    steps, states, _ = gamma.shape
    beta = np.full((steps + 1, states), NEG)
    beta[steps] = end
    for t in range(steps - 1, -1, -1):
        metric = (gamma[t] + beta[t + 1][next_state]).max(axis=1)
        beta[t] = metric - metric.max()
    return beta


def _split_max(total, mask):
    """Per step, the max over branches with mask clear minus the max over those with it set."""
    flat = total.reshape(total.shape[0], -1)
    flat_mask = np.broadcast_to(mask, total.shape).reshape(total.shape[0], -1)
    zero = np.where(flat_mask, NEG, flat).max(axis=1)
    one = np.where(flat_mask, flat, NEG).max(axis=1)
    return zero - one


def plain_job(k, d, p, pilot_pat, start_state, gen0=0o23, gen1=0o35):
    n = coded_length(k)
    num_syms = n + p * (-(-n // d) - 1)
    return Job(k=k, num_syms=num_syms, d=d, p=p, pilot_pat=pilot_pat, start_state=start_state,
               gen0=gen0, gen1=gen1, f1=0, f2=0, iter_limit=1, isi_w=0)


def inner_half(llr, apriori, isi_weight, k, d, p, pilot_pat, start_state):
    """Inner four-state pass over the spilled symbols.

    llr holds one channel LLR per spilled symbol (positive for p = +1),
    isi_weight is w in LLR steps (a scalar or one value per symbol) and
    apriori one LLR per data position (positive for alpha = +1). Returns the
    extrinsic LLR of every data position.
    """
    job = plain_job(k, d, p, pilot_pat, start_state)
    plan = inner_plan(job)
    steps = job.num_syms
    llr = np.asarray(llr, dtype=float)[:steps]
    weight = np.broadcast_to(np.asarray(isi_weight, dtype=float), (steps,))
    next_state, p_now, p_old, alpha = inner_tables()
    data = plan.data_pos >= 0
    apri_sym = np.zeros(steps)
    apri_sym[data] = np.asarray(apriori, dtype=float)[plan.data_pos[data]]

    # Branch metrics without and with the a priori term
    chan = (llr[:, None, None] / 2.0) * p_now[None] + weight[:, None, None] * (p_now * p_old)[None]
    full = chan + (apri_sym[:, None, None] / 2.0) * alpha[None]

    # Keep only pilot branches that produce the known sign
    pilot = plan.pilot_sign != 0
    pilot_bad = pilot[:, None, None] & (p_now[None] != plan.pilot_sign[:, None, None])
    chan = np.where(pilot_bad, NEG, chan)
    full = np.where(pilot_bad, NEG, full)

    start = np.full(4, NEG)
    start[start_state] = 0.0
    fwd = _forward(full, next_state, start)
    bwd = _backward(full, next_state, np.zeros(4))

    # Extrinsic from branch metrics without the own a priori
    total = fwd[:-1, :, None] + chan + bwd[1:][:, next_state]
    ext_sym = _split_max(total, (alpha < 0)[None])
    ext = np.zeros(job.n)
    ext[plan.data_pos[data]] = ext_sym[data]
    return ext


def outer_half(apriori, k, gen0, gen1):
    """Outer 16-state pass; apriori and the result are per coded bit j."""
    steps = k + 20
    apriori = np.asarray(apriori, dtype=float).reshape(steps, 2)
    next_state, out0, out1 = outer_tables(gen0, gen1)
    sign0 = 1.0 - 2.0 * out0
    sign1 = 1.0 - 2.0 * out1
    part0 = (apriori[:, 0, None, None] / 2.0) * sign0[None]
    part1 = (apriori[:, 1, None, None] / 2.0) * sign1[None]
    full = part0 + part1

    start = np.full(16, NEG)
    start[0] = 0.0
    alpha = _forward(full, next_state, start)
    beta = _backward(full, next_state, start)
    around = alpha[:-1, :, None] + beta[1:][:, next_state]

    ext = np.zeros((steps, 2))
    ext[:, 0] = _split_max(around + part1, (out0 == 1)[None])
    ext[:, 1] = _split_max(around + part0, (out1 == 1)[None])
    app = _split_max(around + full, np.array([False, True])[None, None, :])
    decisions = (app < 0).astype(np.int64)
    return ext.reshape(-1), decisions, app


@dataclass
class FloatResult:
    decisions: np.ndarray
    iterations: int
    crc_ok: bool
    early_stop: bool
    inner_ext: list = field(default_factory=list)
    outer_ext: list = field(default_factory=list)


def decode(llr, isi_weight, k, d, p, pilot_pat, start_state, f1, f2, iter_limit, gen0=0o23, gen1=0o35):
    """Iterate inner and outer halves with the same stop rule as the fixed model."""
    n = coded_length(k)
    perm = qpp_direct(n, f1, f2)
    inner_apri = np.zeros(n)
    previous = None
    result = FloatResult(np.zeros(k + CRC_BITS, dtype=np.int64), 0, False, False)
    for iteration in range(1, iter_limit + 1):
        inner_ext = inner_half(llr, inner_apri, isi_weight, k, d, p, pilot_pat, start_state)
        outer_ext, decisions, _ = outer_half(inner_ext[perm], k, gen0, gen1)
        inner_apri = np.zeros(n)
        inner_apri[perm] = outer_ext
        result.inner_ext.append(inner_ext)
        result.outer_ext.append(outer_ext)
        crc_ok = crc_check(decisions, k)
        same = previous is not None and np.array_equal(decisions[: k + CRC_BITS], previous)
        result.decisions = decisions[: k + CRC_BITS]
        result.iterations = iteration
        result.crc_ok = crc_ok
        if iteration >= 2 and crc_ok and same:
            result.early_stop = True
            break
        previous = decisions[: k + CRC_BITS].copy()
    return result
