"""Matched filter of many ideally synchronized bursts."""

from dataclasses import dataclass

import numpy as np

from . import frontend

# Real part after removing the quarter turn j^r, as weights of (re, im)
# First interpolant of the ideal-synchronization path (t = 36.5)
IDEAL_FIRST = 73

ROTATION = np.array([(1, 0), (0, 1), (-1, 0), (0, -1)], dtype=np.int64)

AMP_W = 12
POW_MAX = (1 << 18) - 1
Y_W = 10


@dataclass
class BurstBatch:
    """Spill of every burst of a batch; rows of unverified bursts hold zeros."""

    llrs: np.ndarray
    valid: np.ndarray
    snr_est: np.ndarray
    isi_w: np.ndarray
    llr_scale: np.ndarray
    fields: list

    def spilled(self):
        """SpilledBurst of every verified burst, in batch order."""
        bursts = []
        for index in np.flatnonzero(self.valid):
            fields = self.fields[index]
            bursts.append(frontend.SpilledBurst(ch=fields["ch"], seq=fields["seq"], llrs=self.llrs[index].tolist(),
                                                fields=fields, header=frontend.header_bytes(fields)))
        return bursts


def symbol_plan(profile):
    """Known sign of every burst strobe up to the last data symbol, 0 for a data symbol or no output."""
    known = [0] * frontend.MF_FIRST
    for c in range(frontend.MF_FIRST, profile.lead_len + 1):
        known.append(frontend.pattern_sign(profile.lead_pat, c - 1))
    j = 0
    while True:
        is_pilot, index, _ = frontend.spilled_position(j, profile)
        if is_pilot:
            known.append(frontend.pattern_sign(profile.pilot_pat, index))
        else:
            known.append(0)
            if index == profile.n - 1:
                break
        j += 1
    return np.array(known, dtype=np.int64)


def filter_outputs(cfg, profile, i_val, q_val, first, strobes, quadrature=False):
    """Matched-filter output y of strobes 0 to strobes - 1, as (bursts, strobes), and Q with quadrature."""
    taps = len(cfg.mf_coef)

    # Apply each burst's gain and quantize the interpolants to the window's five bits
    gains = [frontend.sync_gain(frontend.preamble_level(i_row, q_row)) for i_row, q_row in zip(i_val, q_val)]
    table = np.array([[t] for t, _ in gains], dtype=np.int64)
    scale = np.array([[1 << (e + 2)] for _, e in gains], dtype=np.int64)

    def window_values(values):
        x = np.clip((values[:, first:first + 2 * strobes] * table * scale + 64) >> 7, -32768, 32767)
        w = np.clip((x + 128) >> 8, -15, 15)
        return np.concatenate([np.zeros((len(values), taps), dtype=np.int64), w], axis=1)

    w_re, w_im = window_values(i_val), window_values(q_val)

    # Filter at every strobe (odd offsets from the first interpolant)
    at = taps + 2 * np.arange(strobes) + 1
    z_re = np.zeros((len(i_val), strobes), dtype=np.int64)
    z_im = np.zeros_like(z_re)
    for tap, coef in enumerate(cfg.mf_coef):
        z_re += coef * w_re[:, at - tap]
        z_im += coef * w_im[:, at - tap]

    # Rotate and round to ten bits
    rotation = ROTATION[np.arange(strobes) % 4]
    u_re = rotation[:, 0] * z_re + rotation[:, 1] * z_im
    low, high = -(1 << (Y_W - 1)), (1 << (Y_W - 1)) - 1
    y = np.clip((u_re + 256) >> 9, low, high)
    if not quadrature:
        return y
    u_im = rotation[:, 0] * z_im - rotation[:, 1] * z_re
    return y, np.clip((u_im + 256) >> 9, low, high)


def verification_sum(profile, known, y, q):
    """vfy after the last lead symbol, per burst."""
    tau = profile.verify_thr >> 8
    total = np.zeros(y.shape[0], dtype=np.int64)
    for c in range(frontend.MF_FIRST, profile.lead_len + 1):
        term = (256 * known[c] * y[:, c] - tau * (np.abs(y[:, c]) + np.abs(q[:, c])) + 1024) >> 11
        total = np.clip(total + term, -2048, 2047)
    return total


def statistics(cfg, known, y):
    """amp and pow as read at every strobe, as (strobes, bursts), and after the last update."""
    strobes, count = len(known), y.shape[0]
    decided = np.where(known[:, None] != 0, known[:, None], np.where(y.T >= 0, 1, -1))
    signal = np.ascontiguousarray(4 * decided * y.T)
    energy = np.ascontiguousarray((y * y).T)
    amp_read = np.zeros((strobes + 1, count), dtype=np.int64)
    pow_read = np.zeros_like(amp_read)
    amp = np.zeros(count, dtype=np.int64)
    power = np.zeros(count, dtype=np.int64)
    step = np.empty(count, dtype=np.int64)
    amp_low, amp_high = -(1 << (AMP_W - 1)), (1 << (AMP_W - 1)) - 1
    for s in range(frontend.MF_FIRST, strobes):
        shift = min(cfg.snr_shift, (s - frontend.MF_FIRST + 1).bit_length() - 1)
        half = (1 << shift) >> 1
        np.subtract(signal[s], amp, out=step)
        step += half
        step >>= shift
        amp += step
        np.clip(amp, amp_low, amp_high, out=amp)
        np.subtract(energy[s], power, out=step)
        step += half
        step >>= shift
        power += step
        np.clip(power, 0, POW_MAX, out=power)
        amp_read[s + 1] = amp
        pow_read[s + 1] = power
    return amp_read, pow_read


def mf_scale(amp, power, cfg):
    """frontend.mf_scale on arrays."""
    positive = amp > 0
    safe = np.where(positive, amp, 1)
    inverse = np.where(positive, np.minimum((1 << 20) // safe, 65535), 0)
    variance = np.maximum(16 * power - amp * amp, 1)
    m1 = np.where(positive, np.minimum((safe << 17) // variance, 65535), 0)
    cap = cfg.llr_scale_max if cfg.llr_scale_max else 255
    m2 = (cap * inverse) >> 8
    return inverse, m1, np.minimum(m1, m2)


def ideal_fixed_batch(cfg, profile, i_val, q_val):
    """Spill of link.common.ideal_fixed_job for bursts of equal length, as a BurstBatch.

    i_val and q_val hold one burst per row. A burst is flagged invalid where
    the one-burst path returns None.
    """
    i_val = np.asarray(i_val, dtype=np.int64)
    q_val = np.asarray(q_val, dtype=np.int64)
    count, length = i_val.shape

    # Start as the one-burst path does
    common = frontend.COMMON.unpack(0)
    common.update(mode=frontend.MODE_LEAD, hold=1)
    prof = frontend.record_profile(cfg, common)
    first = IDEAL_FIRST
    known = symbol_plan(prof)
    strobes = len(known)
    lead_end = prof.lead_len + 1
    spilled = strobes - lead_end
    empty = BurstBatch(llrs=np.zeros((count, spilled), dtype=np.int64), valid=np.zeros(count, dtype=bool),
                       snr_est=np.zeros(count, dtype=np.int64), isi_w=np.zeros(count, dtype=np.int64),
                       llr_scale=np.zeros(count, dtype=np.int64), fields=[None] * count)

    # Give up when the samples end before the last symbol
    if max(length - first, 0) // 2 < strobes:
        return empty

    y, q = filter_outputs(cfg, prof, i_val, q_val, first, strobes, quadrature=True)
    amp_read, pow_read = statistics(cfg, known, y)

    # Verify at the end of the lead
    valid = verification_sum(prof, known, y, q) > 0

    # Scale the spilled symbols
    amp, power = amp_read[lead_end:strobes].T, pow_read[lead_end:strobes].T
    _, m1, m = mf_scale(amp, power, cfg)
    llrs = np.clip((y[:, lead_end:] * m + 2048) >> 12, -31, 31)
    llr_scale = np.minimum((m[:, -1] * amp[:, -1] + 2048) >> 12, 255)
    snr_est = np.minimum((m1[:, -1] * amp[:, -1]) >> 9, 65535)
    isi_w = (llr_scale * 29 + 1024) >> 11

    # Build each header, closed with the next sequence number
    common.update(mode=frontend.MODE_SEARCH, hold=0, seq=(common["seq"] + 1) % 65536, sym_cnt=0)
    record = frontend.make_rec(common, 0)
    fields = [None] * count
    for index in np.flatnonzero(valid):
        tok = frontend.Token(valid=1, ch=0, rec=record, snr_est=int(snr_est[index]), isi_w=int(isi_w[index]),
                             llr_scale=int(llr_scale[index]))
        fields[index] = frontend.header_fields(tok, prof)
    llrs[~valid] = 0
    return BurstBatch(llrs=llrs, valid=valid, snr_est=np.where(valid, snr_est, 0), isi_w=np.where(valid, isi_w, 0),
                      llr_scale=np.where(valid, llr_scale, 0), fields=fields)
