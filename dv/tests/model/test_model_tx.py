"""Model self-tests: pulses, coding and burst assembly."""

import numpy as np
import pytest

from model import burst, channel, float_rx, gmsk


def test_isi_term_matches_thesis():
    isi = gmsk.isi_term()
    print(f"ISI term {isi:.5f} Eb")
    assert abs(isi - 0.057) < 0.0005


def test_h0_energy_share():
    energy = gmsk.h0_energy()
    print(f"h0 holds {100 * energy:.2f}% of the signal energy")
    assert abs(energy - 0.997) < 0.0015


def test_laurent_form_matches_modulator():
    rng = np.random.default_rng(11)
    alpha = rng.choice([-1, 1], 300)
    p = np.cumprod(alpha)
    t = np.arange(600) / 2
    exact = gmsk.modulate(alpha, 600)
    linear = sum((1j) ** (n + 1) * p[n] * gmsk.laurent_h0(t - n) for n in range(300))

    # Compare away from the burst edges, where h0 alone is incomplete
    residual = np.mean(np.abs(exact[20:580] - linear[20:580]) ** 2)
    print(f"residual power outside h0 {residual:.5f}")
    assert residual < 0.006


def test_phase_advance_per_symbol():
    alpha = np.ones(10)
    phi = gmsk.gmsk_phase(alpha, np.array([0.0, 3.0, 10.0, 13.0]))
    assert phi[0] == 0.0
    assert phi[3] == pytest.approx(10 * np.pi / 2, abs=1e-12)


@pytest.mark.parametrize("text,expected", [(b"123456789", 0x29B1), (b"", 0xFFFF), (b"A", 0xB915)])
def test_crc_known_vectors(text, expected):
    assert burst.crc16_of_bytes(text) == expected


def test_crc_bits_close_the_register():
    rng = np.random.default_rng(5)
    info = rng.integers(0, 2, 128)
    assert burst.crc16_register(np.concatenate([info, burst.crc16_bits(info)])) == 0


@pytest.mark.parametrize("gens", [(0o23, 0o35), (0o31, 0o27), (0o7, 0o5), (0o37, 0o21)])
def test_terminated_trellis_ends_in_zero(gens):
    rng = np.random.default_rng(gens[0])
    u = burst.encoder_input(rng.integers(0, 2, 64))
    coded, states = burst.encode(u, *gens)
    assert len(coded) == 2 * (64 + 20)
    assert states[-1] == 0


def test_encoder_default_impulse_response():
    u = np.zeros(8, dtype=np.int64)
    u[0] = 1
    coded, _ = burst.encode(u, 0o23, 0o35)
    gen0 = [int(b) for b in format(0o23, "05b")]
    gen1 = [int(b) for b in format(0o35, "05b")]
    assert list(coded[0:10:2]) == gen0
    assert list(coded[1:10:2]) == gen1


def test_default_profile_interleaver_is_bijection():
    profile = burst.DEFAULT_PROFILE
    perm = burst.qpp_permutation(profile.n, profile.f1, profile.f2)
    assert burst.is_bijection(perm)


def test_pattern_positions_carry_programmed_signs():
    rng = np.random.default_rng(21)
    profile = burst.with_profile(pilot_pat=0x0000, lead_pat=0x5A5A5A, lead_len=24)
    for trial in range(4):
        b = burst.random_burst(rng, profile)
        assert np.array_equal(b.p[:32], burst.pattern_signs(b.preamble, 32))
        lead = b.p[32:32 + profile.lead_len]
        assert np.array_equal(lead, burst.pattern_signs(profile.lead_pat, profile.lead_len))
        pilots = b.spilled_p[b.spilled_kind == burst.KIND_PILOT].reshape(-1, profile.p)
        assert np.all(pilots == burst.pattern_signs(profile.pilot_pat, profile.p))
        assert np.array_equal(b.p, np.cumprod(b.alpha))


def test_data_symbols_carry_interleaved_code():
    rng = np.random.default_rng(8)
    b = burst.random_burst(rng)
    data_alpha = b.alpha[b.kind == burst.KIND_DATA]
    assert np.array_equal(data_alpha[b.perm], 1 - 2 * b.coded)
    assert b.num_syms == b.profile.num_syms


def test_noiseless_float_llr_signs():
    rng = np.random.default_rng(2)
    b = burst.random_burst(rng)
    impairments = channel.Impairments(delay=23.6, phase=2.1, freq=0.013, rate=1e-6)
    samples, fade = channel.receive(b, 2 * len(b.alpha) + 80, impairments, rng)
    result = float_rx.front_end(samples, b, impairments, fade)
    assert np.array_equal(np.sign(result.llr), b.spilled_p)


def test_clarke_fading_power_and_spectrum():
    rng = np.random.default_rng(4)
    doppler = 0.01
    fade = channel.clarke_fading(200_000, doppler, rng)
    power = np.mean(np.abs(fade) ** 2)
    spectrum = np.abs(np.fft.fft(fade)) ** 2
    freqs = np.abs(np.fft.fftfreq(len(fade)))
    outside = spectrum[freqs > 1.2 * doppler].sum() / spectrum.sum()
    print(f"fade power {power:.3f}, power outside the Doppler band {outside:.2e}")
    assert abs(power - 1) < 0.1
    assert outside < 1e-3


def test_float_llrs_are_consistent():
    # A true LLR has mean equal to half its variance once its sign is removed.
    rng = np.random.default_rng(6)
    values = []
    for _ in range(24):
        b = burst.random_burst(rng)
        impairments = channel.Impairments(delay=10.0, esn0_db=-2.0)
        samples, fade = channel.receive(b, 2 * len(b.alpha) + 40, impairments, rng)
        result = float_rx.front_end(samples, b, impairments, fade)
        values.append(result.llr * b.spilled_p)
    signed = np.concatenate(values)
    ratio = np.mean(signed) / (np.var(signed) / 2)
    print(f"LLR mean over half variance {ratio:.3f} from {len(signed)} symbols")
    assert abs(ratio - 1) < 0.1
