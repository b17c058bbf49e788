"""Top-level link tests: fading, acquisition-range edges and Doppler rate, bit-exact against the model"""

import os
from dataclasses import dataclass

import cocotb
import numpy as np

import fe_checks
from fe_checks import ChannelPlan, Part
from model import burst, channel, frontend
from test_frontend import FrontEndCase, profile_with
from top_env import top_entries

FADE_EN = os.environ.get("FOL_FADE_EN", "1") == "1"

# Edges of the acquisition range: carrier frequency in cycles per symbol,
# and the sample fraction of the burst start just below one sample
FREQ_EDGE = 0.019
FRAC_EDGE = 0.97

# Largest Doppler rate the loop clamp allows at reset, in cycles per symbol²
RATE_MAX = 2.0 * frontend.DOPPLER_RATE_MAX / 2 ** 32


@dataclass
class LinkPart(Part):
    """A part with a carrier drift and an optional Clarke fade.

    rate is in cycles per symbol², doppler is the Clarke spread fd·T in
    cycles per symbol. The fade covers the whole part, noise lead-in
    included, at unit mean power. A part with must_decode set must give
    CRC pass when the case requires it.
    """

    rate: float = 0.0
    doppler: float = None
    must_decode: bool = True


def received(part, rng, level=fe_checks.LEVEL):
    """12-bit I and Q of one part, with its drift and fade."""
    bst = part.tx
    delay = part.lead_in + part.frac
    length = part.lead_in + fe_checks.SPS * len(bst.alpha) + part.tail
    t = (np.arange(length) - delay) / fe_checks.SPS
    carrier = np.exp(1j * (part.phase + 2 * np.pi * (part.freq * t + 0.5 * part.rate * t * t)))
    signal = burst.waveform(bst, t) * carrier
    if part.doppler is not None:
        signal = signal * channel.clarke_fading(length, part.doppler / fe_checks.SPS, rng)
    if part.esn0_db is not None:
        signal = channel.awgn(signal, part.esn0_db, rng)
    return burst.quantize_iq(signal, level)


class LinkCase(FrontEndCase):
    """A front-end case whose streams carry drift and fading."""

    def prepare(self):
        # Swap the part waveform for the call only, so every other check stays the shared one
        shared = fe_checks.received
        fe_checks.received = received
        try:
            super().prepare()
        finally:
            fe_checks.received = shared

        # Drop the CRC requirement on channels whose burst the model cannot be expected to decode
        loose = {plan.ch for plan in self.plans if not all(part.must_decode for part in plan.parts)}
        for job in self.jobs:
            if job.ch in loose:
                job.require = None
        for plan in self.plans:
            for part in plan.parts:
                self.log.info("ch %d: lead-in %d + %.2f samples, phase %+.2f rad, offset %+.4f cycle/symbol, "
                              "rate %.2e cycle/symbol², fade %s, Es/N0 %.1f dB", plan.ch, part.lead_in, part.frac,
                              part.phase, part.freq, part.rate, part.doppler, part.esn0_db)


@cocotb.test()
async def clarke_faded(dut):
    """Clarke-faded bursts at fd·T of 0.003 and 0.01 run through fade compensation and decode as the model does.

    At Es/N0 = 20 dB the burst at fd·T = 0.003 must decode with CRC pass. The one at 0.01 must only
    match the model, because a deep fade can fail its CRC or its lead verification.
    """
    profile = profile_with()
    plans = [
        ChannelPlan(12, [LinkPart(profile, lead_in=90, frac=0.4, phase=0.8, freq=0.006, esn0_db=20.0,
                                  doppler=0.003)]),
        ChannelPlan(13, [LinkPart(profile, lead_in=80, frac=0.7, phase=-2.1, freq=-0.011, esn0_db=20.0,
                                  doppler=0.01, must_decode=False)]),
    ]
    case = LinkCase(dut, 42, plans, {0: profile}, require_ok=True)
    await case.run()


@cocotb.test()
async def acquisition_edges(dut):
    """Offsets at the edges of the acquisition range: frequency at +-0.019, phase near +-pi, fraction 0 and 0.97.

    At Es/N0 = 10 dB on a static channel every burst must decode with CRC pass.
    """
    profile = profile_with()
    plans = [
        ChannelPlan(30, [LinkPart(profile, lead_in=80, frac=0.0, phase=3.1, freq=FREQ_EDGE, esn0_db=10.0)]),
        ChannelPlan(31, [LinkPart(profile, lead_in=85, frac=FRAC_EDGE, phase=-3.1, freq=-FREQ_EDGE,
                                  esn0_db=10.0)]),
        ChannelPlan(94, [LinkPart(profile, lead_in=90, frac=FRAC_EDGE, phase=0.0, freq=FREQ_EDGE, esn0_db=10.0)]),
        ChannelPlan(95, [LinkPart(profile, lead_in=75, frac=0.0, phase=1.6, freq=-FREQ_EDGE, esn0_db=10.0)]),
    ]
    case = LinkCase(dut, 42, plans, {0: profile}, require_ok=True)
    await case.run()


@cocotb.test()
async def doppler_rate_max(dut):
    """A carrier drifting at the largest rate the reset DOPPLER_RATE_MAX allows, from both ends of the range.

    At Es/N0 = 10 dB both bursts must decode with CRC pass.
    """
    profile = profile_with()
    plans = [
        ChannelPlan(60, [LinkPart(profile, lead_in=80, frac=0.3, phase=0.5, freq=-FREQ_EDGE, rate=RATE_MAX,
                                  esn0_db=10.0)]),
        ChannelPlan(61, [LinkPart(profile, lead_in=90, frac=0.8, phase=-1.0, freq=FREQ_EDGE, rate=-RATE_MAX,
                                  esn0_db=10.0)]),
    ]
    case = LinkCase(dut, 43, plans, {0: profile}, require_ok=True)
    await case.run()


# pytest entry points
FULL_TESTS = ["clarke_faded", "acquisition_edges", "doppler_rate_max"]
LEAN_TESTS = ["acquisition_edges", "doppler_rate_max"]


test_link_top, test_link_top_lean = top_entries("test_link_top", FULL_TESTS, LEAN_TESTS)
