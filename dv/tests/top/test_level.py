"""Top-level tests at the edges of the input level range"""

import cocotb
import numpy as np

from fe_checks import ChannelPlan
from model import burst
from test_acquisition import AcqPart, AcquisitionCase
from test_frontend import profile_with
from top_env import top_entries

# Complex-envelope amplitudes at the two edges of the level range, in LSB of the 12-bit samples
LOW_LEVEL = 32.0
HIGH_LEVEL = 1024.0

# Es/N0 of every burst at its own level. At 12 dB the model decodes a K = 64
# burst at the nominal level with a wide margin, and the noise peaks of a
# 1,024 LSB burst stay inside the 12-bit range.
ESN0_DB = 12.0

# Gain of the strong burst over the weak one when both share the weak one's noise
STRONG_GAIN_DB = 20 * np.log10(HIGH_LEVEL / LOW_LEVEL)

# Seeds of the stimuli, each checked against the model in both builds
LOW_SEED = 101
HIGH_SEED = 102
BEHIND_SEED = 103


def one_burst(ch, level, lead_in, frac, phase, freq):
    profile = profile_with()
    part = AcqPart(profile, lead_in=lead_in, frac=frac, phase=phase, freq=freq, esn0_db=ESN0_DB, level=level)
    return [ChannelPlan(ch, [part])], {0: profile}


@cocotb.test()
async def low_level(dut):
    """A burst at 32 LSB (-36 dBFS) decodes bit-exact against the model with its CRC passing."""
    plans, profiles = one_burst(7, LOW_LEVEL, lead_in=90, frac=0.35, phase=0.9, freq=0.006)
    dut._log.info("ch 7: one burst at %.0f LSB, Es/N0 %.1f dB", LOW_LEVEL, ESN0_DB)
    case = AcquisitionCase(dut, LOW_SEED, plans, profiles)
    await case.run_checked()


@cocotb.test()
async def high_level(dut):
    """A burst at 1,024 LSB (-6 dBFS) decodes bit-exact against the model with its CRC passing."""
    plans, profiles = one_burst(100, HIGH_LEVEL, lead_in=110, frac=0.8, phase=-2.4, freq=-0.013)
    dut._log.info("ch 100: one burst at %.0f LSB, Es/N0 %.1f dB", HIGH_LEVEL, ESN0_DB)
    case = AcquisitionCase(dut, HIGH_SEED, plans, profiles)
    await case.run_checked()


@cocotb.test()
async def low_behind_high(dut):
    """A 32 LSB burst one minimum guard behind a 1,024 LSB burst on the same channel, in the same noise.

    Both bursts must be detected and decoded bit-exact with their CRC
    passing. The strong burst is the weak one's signal raised by 30.1 dB,
    so it sees Es/N0 of 42.1 dB.
    """
    profile = profile_with()
    strong = {"esn0_db": ESN0_DB, "gain_db": STRONG_GAIN_DB, "level": LOW_LEVEL, "tail": 0}
    weak = {"esn0_db": ESN0_DB, "level": LOW_LEVEL, "lead_in": 0}
    plans = [ChannelPlan(54, [AcqPart(profile, lead_in=80, frac=0.5, phase=0.2, freq=0.003, **strong),
                              AcqPart(profile, phase=2.1, freq=-0.006, **weak)])]
    dut._log.info("ch 54: %.0f LSB burst, %d symbols of guard, then a %.0f LSB burst", HIGH_LEVEL,
                  burst.GUARD_MIN, LOW_LEVEL)
    case = AcquisitionCase(dut, BEHIND_SEED, plans, {0: profile})
    await case.run_checked()


# pytest entry points
TESTS = ["low_level", "high_level", "low_behind_high"]

test_level, test_level_lean = top_entries("test_level", TESTS)
