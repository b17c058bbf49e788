"""Decoder model tests."""

import numpy as np
import pytest

from model import burst, decoder, float_dec, records

SEED = 20260
PROFILE = burst.DEFAULT_PROFILE


def clean_llrs(bst, amplitude):
    """Channel LLRs of a noiseless burst after the h0 matched filter, in LLR units."""
    p = bst.p.astype(float)
    start = bst.spill_start
    stop = start + bst.num_syms
    padded = np.concatenate([p, np.ones(2)])
    y = padded[start:stop] - 0.25 * (padded[start - 2:stop - 2] + padded[start + 2:stop + 2])
    return y * amplitude


def header_fields(bst, llrs, isi_w=3, seq=0, ch=0):
    profile = bst.profile
    return {
        "flags": 0,
        "ch": ch,
        "seq": seq,
        "num_syms": bst.num_syms,
        "k": profile.k,
        "d": profile.d,
        "p": profile.p,
        "lead_len": profile.lead_len,
        "iter_state": profile.iter_limit | (bst.start_state << 4),
        "gen0": profile.gen0,
        "gen1": profile.gen1,
        "f1": profile.f1,
        "f2": profile.f2,
        "pilot_pat": profile.pilot_pat,
        "isi_w": isi_w,
    }


@pytest.mark.parametrize("n, f1, f2", [(168, 5, 42), (2088, 17, 174), (248, 7, 62), (2088, 2087, 2086)])
def test_qpp_recurrence_matches_formula(n, f1, f2):
    print(f"QPP n={n} f1={f1} f2={f2}")
    assert np.array_equal(decoder.qpp_recurrence(n, f1, f2), decoder.qpp_direct(n, f1, f2))


def test_qpp_recurrence_random_coefficients():
    rng = np.random.default_rng(SEED)
    for _ in range(200):
        k = 8 * int(rng.integers(8, 129))
        n = decoder.coded_length(k)
        f1 = int(rng.integers(0, n))
        f2 = int(rng.integers(0, n))
        assert np.array_equal(decoder.qpp_recurrence(n, f1, f2), decoder.qpp_direct(n, f1, f2)), (n, f1, f2)


def test_records_round_trip():
    rng = np.random.default_rng(SEED)
    for layout, width in ((records.HDR_LAYOUT, records.HDR_WIDTH),
                          (records.STATUS_LAYOUT, records.STATUS_WIDTH),
                          (records.COMP_LAYOUT, records.COMP_WIDTH)):
        values = {name: int(rng.integers(0, 1 << min(bits, 62))) for name, (_, bits) in layout.items()}
        data = records.pack(layout, width, values)
        assert records.parse(layout, width, data) == values
    header = records.pack_header(flags=1, ch=0x12, seq=0x3456, k=0x40, iter_state=0x26)
    assert header[0] == 1 and header[1] == 0x12 and header[2:4] == b"\x56\x34"
    assert header[6:8] == b"\x40\x00" and header[11] == 0x26
    comp = records.pack_comp(status=3, phase=1, ch=5, seq=7, slot=9)
    assert comp == bytes([0x83, 5, 7, 0, 9, 0, 0, 0])


def test_noiseless_burst_decodes():
    rng = np.random.default_rng(SEED)
    bst = burst.random_burst(rng, PROFILE)
    llrs = np.clip(np.round(clean_llrs(bst, 12)), -31, 31).astype(int)
    fields = header_fields(bst, llrs)
    result = decoder.decode_job(fields, llrs)
    print(f"iterations {result.iterations}, crc {result.crc_ok}, early stop {result.early_stop}")
    assert result.crc_ok
    assert result.early_stop
    assert result.iterations == 2
    assert np.array_equal(result.decisions[: bst.profile.k], bst.info)


def test_float_and_fixed_agree_on_clean_input():
    rng = np.random.default_rng(SEED + 1)
    for trial in range(3):
        profile = burst.with_profile(PROFILE, pilot_pat=int(rng.integers(0, 1 << 16)), gen0=0o25, gen1=0o37) \
            if trial == 2 else PROFILE
        bst = burst.random_burst(rng, profile)
        soft = clean_llrs(bst, 12)
        llrs = np.clip(np.round(soft), -31, 31).astype(int)
        fields = header_fields(bst, llrs)
        fixed = decoder.decode_job(fields, llrs)
        weight = decoder.isi_weight_value(fields["isi_w"])
        floating = float_dec.decode(soft, weight, profile.k, profile.d, profile.p, profile.pilot_pat,
                                    bst.start_state, profile.f1, profile.f2, profile.iter_limit,
                                    profile.gen0, profile.gen1)
        print(f"trial {trial}: fixed {fixed.iterations} iterations, float {floating.iterations}")
        k = profile.k
        assert np.array_equal(fixed.decisions[: k + 16], floating.decisions[: k + 16])
        assert np.array_equal(floating.decisions[:k], bst.info)


@pytest.mark.parametrize("half", ["inner", "outer"])
def test_extrinsic_excludes_own_apriori(half):
    rng = np.random.default_rng(SEED + 2)
    bst = burst.random_burst(rng, PROFILE)
    profile = bst.profile
    noisy = clean_llrs(bst, 6) + rng.normal(0, 4, bst.num_syms)
    llrs = np.clip(np.round(noisy), -31, 31).astype(int)
    fields = header_fields(bst, llrs)
    job = decoder.Job.from_header(fields)
    n = profile.n
    apriori = rng.integers(-20, 21, n)
    positions = rng.choice(n, 12, replace=False)
    for position in positions:
        changed = apriori.copy()
        changed[position] = -apriori[position] + (7 if apriori[position] <= 0 else -7)
        if half == "inner":
            base = decoder.inner_half(job, llrs, apriori)
            other = decoder.inner_half(job, llrs, changed)
        else:
            base = decoder.outer_half(job, apriori)
            other = decoder.outer_half(job, changed)
        assert base.extrinsic[position] == other.extrinsic[position], f"{half} position {position}"
        assert not np.array_equal(base.extrinsic, other.extrinsic), "a priori change had no effect at all"
    print(f"{half}: {len(positions)} positions unchanged by their own a priori")


def test_zero_llrs_fail_crc():
    rng = np.random.default_rng(SEED + 3)
    bst = burst.random_burst(rng, PROFILE)
    llrs = np.zeros(bst.num_syms, dtype=int)
    fields = header_fields(bst, llrs)
    result = decoder.decode_job(fields, llrs, maxstar_table=[5, 4, 3, 2, 2, 1, 1, 0])
    print(f"zero LLRs: {result.iterations} iterations, crc {result.crc_ok}")
    assert not result.crc_ok
    assert not result.early_stop
    assert result.iterations == bst.profile.iter_limit
    expect = records.expected_job(records.pack_header(**fields), llrs)
    assert expect.status == records.STATUS_CRC_FAIL


def test_iteration_limit_zero_runs_once():
    rng = np.random.default_rng(SEED + 4)
    bst = burst.random_burst(rng, PROFILE)
    llrs = np.clip(np.round(clean_llrs(bst, 12)), -31, 31).astype(int)
    fields = header_fields(bst, llrs)
    fields["iter_state"] &= 0xF0
    result = decoder.decode_job(fields, llrs)
    assert result.iterations == 1 and not result.early_stop


def test_maxstar_table_decodes_noisy_burst():
    rng = np.random.default_rng(SEED + 5)
    bst = burst.random_burst(rng, PROFILE)
    noisy = clean_llrs(bst, 8) + rng.normal(0, 3, bst.num_syms)
    llrs = np.clip(np.round(noisy), -32, 31).astype(int)
    fields = header_fields(bst, llrs, isi_w=2)
    plain = decoder.decode_job(fields, llrs)
    table = decoder.decode_job(fields, llrs, maxstar_table=[5, 4, 3, 2, 2, 1, 1, 0])
    print(f"plain {plain.iterations} iterations, max* {table.iterations} iterations")
    assert plain.crc_ok and table.crc_ok
    assert np.array_equal(table.decisions[: bst.profile.k], bst.info)
    for half in table.halves:
        assert half.forward.min() >= decoder.METRIC_MIN and half.forward.max() <= decoder.METRIC_MAX
        assert np.abs(half.extrinsic).max() <= decoder.EXT_MAX
