"""Register helper over the APB master."""

import re
from pathlib import Path

from cocotb.triggers import Timer

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "fol_regs.h"
RST = ROOT / "doc" / "interface" / "registers.rst"


class RegisterMapError(AssertionError):
    pass


def parse_header(path=HEADER):
    """Every object-like #define of the register header, by name."""
    values = {}
    pattern = re.compile(r"^\s*#define\s+(FOL_\w+)\s+\(?\s*(0[xX][0-9a-fA-F]+|\d+)[uU]?\s*\)?\s*$")
    shifted = re.compile(r"^\s*#define\s+(FOL_\w+)\s+\(\s*1[uU]?\s*<<\s*(\d+)\s*\)\s*$")
    for line in path.read_text().splitlines():
        match = pattern.match(line)
        if match:
            values[match.group(1)] = int(match.group(2), 0)
            continue
        match = shifted.match(line)
        if match:
            values[match.group(1)] = 1 << int(match.group(2))
    return values


def parse_rst(path=RST):
    """Register offsets, array counts, the ID value and counter indices from the specification's tables."""
    values = {}
    text = path.read_text()

    # Register map rows: offset, name with an optional element count, type, reset
    row = re.compile(r"^\s+\*\s+-\s+(0[xX][0-9a-fA-F_]+)\s*\n\s+-\s+``([A-Z][A-Z0-9_]*)(?:\[(\d+)\])?``\s*\n"
                     r"\s+-\s+([A-Z0-9]+)\s*\n\s+-\s+(\S+)", re.MULTILINE)
    for offset, name, count, _, reset in row.findall(text):
        values[f"FOL_REG_{name}"] = int(offset.replace("_", ""), 16)
        if count:
            values[f"FOL_{name}_COUNT"] = int(count)
        if name == "ID":
            values["FOL_ID_VALUE"] = int(reset.replace("_", ""), 0)

    # Event counter indices
    for index, name in re.findall(r"^\s+\*\s+-\s+(\d+)\s*\n\s+-\s+``(CNT_[A-Z_]+)``", text, re.MULTILINE):
        values[f"FOL_{name}"] = int(index)
    return values


def load_map():
    if HEADER.exists():
        return parse_header(HEADER)
    if RST.exists():
        return parse_rst(RST)
    raise RegisterMapError("no register map: neither sw/fol_regs.h nor doc/interface/registers.rst exists")


class Registers:
    """Named register access and block programming."""

    def __init__(self, apb, dut):
        self.apb = apb
        self.dut = dut
        self.map = load_map()

    def const(self, name):
        key = name if name.startswith("FOL_") else f"FOL_{name}"
        if key not in self.map:
            raise RegisterMapError(f"{key} is not in the register map")
        return self.map[key]

    def addr(self, name, index=0):
        base = self.const(f"REG_{name}")
        if index:
            stride = self.map.get(f"FOL_{name}_STRIDE", 4)
            count = self.map.get(f"FOL_{name}_COUNT")
            if count is not None and index >= count:
                raise RegisterMapError(f"{name}[{index}] is past its {count} words")
            base += index * stride
        return base

    async def write(self, name, value, index=0):
        await self.apb.write(self.addr(name, index), int(value) & 0xFFFFFFFF)

    async def read(self, name, index=0):
        value = await self.apb.read(self.addr(name, index))
        return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)

    async def write_addr(self, address, value):
        await self.apb.write(address, int(value) & 0xFFFFFFFF)

    async def read_addr(self, address):
        value = await self.apb.read(address)
        return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)

    async def counter(self, name):
        return await self.read("CNT_EVT", self.const(f"CNT_{name}"))

    # Memory layout
    async def set_layout(self, layout):
        for name, key in (("RING_BASE", "ring_base"), ("PAYLOAD_BASE", "payload_base"),
                          ("STATUS_BASE", "status_base"), ("COMP_BASE", "comp_base")):
            await self.write(f"{name}_LO", layout[key] & 0xFFFFFFFF)
            await self.write(f"{name}_HI", layout[key] >> 32)
        await self.write("RING_SIZE", layout["ring_size"])
        await self.write("COMP_LOG2", layout["comp_log2"])

    # Profiles
    def profile_words(self, profile):
        """Words of a profile block, by word offset."""
        c = self.const
        return {
            c("PROF_K"): profile.k,
            c("PROF_FRAME"): (profile.d << c("PROF_FRAME_D_SHIFT")) | (profile.p << c("PROF_FRAME_P_SHIFT"))
            | (profile.lead_len << c("PROF_FRAME_LEAD_LEN_SHIFT")),
            c("PROF_LEAD"): profile.lead_pat,
            c("PROF_PILOT"): profile.pilot_pat,
            c("PROF_CODE"): (profile.gen0 << c("PROF_CODE_GEN0_SHIFT")) | (profile.gen1 << c("PROF_CODE_GEN1_SHIFT"))
            | (profile.iter_limit << c("PROF_CODE_ITER_LIMIT_SHIFT")),
            c("PROF_QPP"): (profile.f1 << c("PROF_QPP_F1_SHIFT")) | (profile.f2 << c("PROF_QPP_F2_SHIFT")),
            c("PROF_VERIFY"): profile.verify_thr,
        }

    async def commit_profile(self, index, profile, max_polls=2000):
        """Write the shadow, commit it to profile index and return the commit result."""
        shadow = self.const("REG_PROF_SHADOW")
        for offset, word in self.profile_words(profile).items():
            await self.write_addr(shadow + offset, word)
        await self.write("COMMIT", index & self.const("COMMIT_PROF_MASK"))
        pending = self.const("STATUS_COMMIT_PENDING")
        mask = self.const("STATUS_COMMIT_RESULT_MASK")
        for _ in range(max_polls):
            status = await self.read("STATUS")
            result = (status & mask) >> self.const("STATUS_COMMIT_RESULT_SHIFT")
            if not status & pending and result != self.const("COMMIT_NONE"):
                return result
            await Timer(100, "ns")
        raise AssertionError(f"commit of profile {index} still pending after {max_polls} polls")

    async def set_channel_profile(self, ch, index):
        word = ch // 8
        shift = 4 * (ch % 8)
        value = await self.read("CH_PROFILE", word)
        value = (value & ~(self.const("CH_PROFILE_FIELD_MASK") << shift)) | ((index & 7) << shift)
        await self.write("CH_PROFILE", value, word)

    async def set_channels(self, channels):
        words = [0] * 4
        for ch in channels:
            words[ch // 32] |= 1 << (ch % 32)
        for index, word in enumerate(words):
            await self.write("CH_ENABLE", word, index)

    async def reset_channel(self, ch):
        await self.write("CH_RESET", 1 << (ch % 32), ch // 32)

    # Front end and decoder tables
    async def set_front_end(self, cfg, maxstar):
        c = self.const
        for word in range(16):
            value = 0
            for lane in range(4):
                # Put the real part in the low nibble as the register section
                # says, whatever the header's Q and I shift names suggest.
                re_part, im_part = cfg.acq_ref[4 * word + lane]
                value |= (re_part & 0xF) << (8 * lane)
                value |= (im_part & 0xF) << (8 * lane + 4)
            await self.write("ACQ_REF", value, word)
        await self.write("ACQ_THR", cfg.acq_thr)
        await self.write("NOISE_SHIFT", cfg.noise_shift)
        gains = ((cfg.carrier_kp << c("LOOP_GAIN_CARRIER_KP_SHIFT")) | (cfg.carrier_ki << c("LOOP_GAIN_CARRIER_KI_SHIFT"))
                 | (cfg.carrier_kr << c("LOOP_GAIN_CARRIER_KR_SHIFT")) | (cfg.timing_kp << c("LOOP_GAIN_TIMING_KP_SHIFT"))
                 | (cfg.timing_ki << c("LOOP_GAIN_TIMING_KI_SHIFT")))
        await self.write("LOOP_GAIN", gains)
        await self.write("DOPPLER_RATE_MAX", cfg.doppler_rate_max)
        await self.write("FADE_SHIFT", cfg.fade_shift)
        await self.write("FADE_SLOPE_MAX", cfg.fade_slope_max)
        await self.write("SNR_SHIFT", cfg.snr_shift)
        await self.write("LLR_SCALE_MAX", cfg.llr_scale_max)
        for index, coef in enumerate(cfg.mf_coef):
            await self.write("MF_COEF", coef & c("MF_COEF_MASK"), index)
        table = 0
        for index, entry in enumerate(maxstar or [0] * 8):
            table |= (entry & 0xF) << (4 * index)
        await self.write("MAXSTAR", table)
