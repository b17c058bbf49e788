"""Top-level symbol-clock offset tests, bit-exact against the model"""

from dataclasses import dataclass
from unittest.mock import patch

import cocotb
import numpy as np

import fe_checks
import test_frontend
from fe_checks import ChannelPlan, Part
from model import burst, channel
from test_frontend import FrontEndCase, profile_with
from top_env import top_entries

# Edge of the symbol-clock range, and the carrier frequency edge of the acquisition range in cycles per symbol
CLOCK_EDGE = 100e-6
FREQ_EDGE = 0.019

# A K = 1,024 job decodes in about 12 cycles per bit and iteration, so the
# per-job decode allowance of the front-end case is raised for it
LONG_DECODE_CYCLES = 90_000


def long_profile():
    return profile_with(k=1024, f1=365, f2=522)


@dataclass
class ClockPart(Part):
    """A part whose transmitter symbol clock runs clock (relative) off the nominal rate."""

    clock: float = 0.0


def received(part, rng, level=fe_checks.LEVEL):
    """12-bit I and Q of one part from the model channel, with its clock offset."""
    bst = part.tx
    length = part.lead_in + fe_checks.SPS * len(bst.alpha) + part.tail
    impairments = channel.Impairments(delay=part.lead_in + part.frac, phase=part.phase, freq=part.freq,
                                      esn0_db=part.esn0_db, clock=part.clock)
    signal, _ = channel.receive(bst, length, impairments, rng, sps=fe_checks.SPS)
    return burst.quantize_iq(signal, level)


class ClockCase(FrontEndCase):
    """A front-end case whose streams carry a symbol-clock offset."""

    def __init__(self, *args, decode_cycles=test_frontend.DECODE_CYCLES_PER_JOB, **kwargs):
        super().__init__(*args, **kwargs)
        self.decode_cycles = decode_cycles

    def prepare(self):
        with patch.object(fe_checks, "received", received), \
                patch.object(test_frontend, "DECODE_CYCLES_PER_JOB", self.decode_cycles):
            super().prepare()

        # Report the offsets and the drift each burst gathers over its length
        for plan in self.plans:
            for part in plan.parts:
                drift = part.clock * len(part.tx.alpha)
                self.log.info("ch %d: K = %d, lead-in %d + %.2f samples, phase %+.2f rad, offset %+.4f cycle/symbol, "
                              "clock %+.0f ppm (drift %+.3f symbol over the burst), Es/N0 %.1f dB", plan.ch,
                              part.profile.k, part.lead_in, part.frac, part.phase, part.freq, part.clock * 1e6, drift,
                              part.esn0_db)

    async def wait_decoded(self):
        with patch.object(test_frontend, "DECODE_CYCLES_PER_JOB", self.decode_cycles):
            await super().wait_decoded()


@cocotb.test()
async def clock_edges_short(dut):
    """K = 64 bursts whose symbol clock runs +100 ppm and -100 ppm off the nominal rate.

    At Es/N0 = 10 dB both bursts must decode with CRC pass.
    """
    profile = profile_with()
    plans = [
        ChannelPlan(22, [ClockPart(profile, lead_in=80, frac=0.35, phase=1.2, freq=0.006, esn0_db=10.0,
                                   clock=CLOCK_EDGE)]),
        ChannelPlan(86, [ClockPart(profile, lead_in=90, frac=0.8, phase=-2.4, freq=-0.009, esn0_db=10.0,
                                   clock=-CLOCK_EDGE)]),
    ]
    case = ClockCase(dut, 51, plans, {0: profile}, require_ok=True)
    await case.run()


@cocotb.test()
async def clock_edges_long(dut):
    """K = 1,024 bursts at +100 ppm and -100 ppm, which drift 0.24 symbol over their length.

    At Es/N0 = 10 dB both bursts must decode with CRC pass.
    """
    profile = long_profile()
    plans = [
        ChannelPlan(23, [ClockPart(profile, lead_in=85, frac=0.6, phase=-0.7, freq=0.004, esn0_db=10.0,
                                   clock=CLOCK_EDGE)]),
        ChannelPlan(87, [ClockPart(profile, lead_in=75, frac=0.1, phase=2.9, freq=-0.012, esn0_db=10.0,
                                   clock=-CLOCK_EDGE)]),
    ]
    case = ClockCase(dut, 52, plans, {0: profile}, require_ok=True, decode_cycles=LONG_DECODE_CYCLES)
    await case.run()


@cocotb.test()
async def clock_and_frequency_edges(dut):
    """K = 1,024 bursts at the clock edge and the opposite frequency edge, +100 ppm with -0.019 and the reverse.

    At Es/N0 = 10 dB both bursts must decode with CRC pass.
    """
    profile = long_profile()
    plans = [
        ChannelPlan(24, [ClockPart(profile, lead_in=80, frac=0.9, phase=0.2, freq=-FREQ_EDGE, esn0_db=10.0,
                                   clock=CLOCK_EDGE)]),
        ChannelPlan(88, [ClockPart(profile, lead_in=95, frac=0.45, phase=-1.5, freq=FREQ_EDGE, esn0_db=10.0,
                                   clock=-CLOCK_EDGE)]),
    ]
    case = ClockCase(dut, 53, plans, {0: profile}, require_ok=True, decode_cycles=LONG_DECODE_CYCLES)
    await case.run()


# pytest entry points
TESTS = ["clock_edges_short", "clock_edges_long", "clock_and_frequency_edges"]


test_clock_top, test_clock_top_lean = top_entries("test_clock_top", TESTS)
