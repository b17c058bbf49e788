"""Register map of the tests.

Offsets and reset values come from sw/fol_regs.h. Access types and writable
bits come from the register map of the interface specification.
"""

import re
from dataclasses import dataclass
from pathlib import Path

HEADER = Path(__file__).resolve().parents[3] / "sw" / "fol_regs.h"

# Access type and writable bits of each register, as the register map gives them
ACCESS = {
    "ID": ("RO", 0),
    "FEATURE": ("RO", 0),
    "CTRL": ("RW", 0x3),
    "STATUS": ("RO", 0),
    "COMMIT": ("CMD", 0),
    "INT_STATUS": ("W1C", 0x1FF),
    "INT_ENABLE": ("RW", 0x1FF),
    "OUT_ERR_IDX": ("RO", 0),
    "ACQ_THR": ("RW", 0xFFFF),
    "NOISE_SHIFT": ("RW", 0xF),
    "LOOP_GAIN": ("RW", 0x00FF0FFF),
    "DOPPLER_RATE_MAX": ("RW", 0xFFFF),
    "FADE_SHIFT": ("RW", 0xF),
    "FADE_SLOPE_MAX": ("RW", 0xFFFF),
    "SNR_SHIFT": ("RW", 0xF),
    "LLR_SCALE_MAX": ("RW", 0xFF),
    "MAXSTAR": ("RW", 0xFFFFFFFF),
    "RING_BASE_LO": ("RW", 0xFFFFF000),
    "RING_BASE_HI": ("RW", 0xFF),
    "RING_SIZE": ("RW", 0x1FF),
    "PAYLOAD_BASE_LO": ("RW", 0xFFFFFF80),
    "PAYLOAD_BASE_HI": ("RW", 0xFF),
    "STATUS_BASE_LO": ("RW", 0xFFFFFFE0),
    "STATUS_BASE_HI": ("RW", 0xFF),
    "COMP_BASE_LO": ("RW", 0xFFFFFFF8),
    "COMP_BASE_HI": ("RW", 0xFF),
    "COMP_LOG2": ("RW", 0xF),
    "COMP_HEAD": ("RO", 0),
    "COMP_TAIL": ("RW", 0xFFFF),
    "CH_ENABLE": ("RW", 0xFFFFFFFF),
    "CH_RESET": ("W1P", 0xFFFFFFFF),
    "CH_OVERFLOW": ("W1C", 0xFFFFFFFF),
    "CH_PROFILE": ("RW", 0x77777777),
    "PROF_HOLD": ("RO", 0),
    "MF_COEF": ("RW", 0xFFF),
    "ACQ_REF": ("RW", 0xFFFFFFFF),
    "CNT_EVT": ("CNT", 0),
    "CNT_BUSY_LO": ("CNT", 0),
    "CNT_BUSY_HI": ("CNT", 0),
    "CNT_ITER_BITS_LO": ("CNT", 0),
    "CNT_ITER_BITS_HI": ("CNT", 0),
}

PROF_WORDS = {
    "K": 0x7FF,
    "FRAME": 0x003F1FFF,
    "LEAD": 0xFFFFFFFF,
    "PILOT": 0xFFFF,
    "CODE": 0x000F1F1F,
    "QPP": 0x0FFF0FFF,
    "VERIFY": 0xFFFF,
}

# STATUS.INIT_DONE follows fol_ingress, so a reset-value check leaves it out
VOLATILE = {"STATUS": 0x2}


@dataclass
class Reg:
    name: str
    offset: int
    reset: int
    access: str
    mask: int


def parse_header(path=HEADER):
    """Return the object-like #define values of the header as integers."""
    defines = {}
    pattern = re.compile(r"^#define\s+(FOL_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")
    shifted = re.compile(r"^#define\s+(FOL_\w+)\s+\(1u << (\d+)\)\s*$")
    for line in path.read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            defines[match.group(1)] = int(match.group(2), 0)
        match = shifted.match(line.strip())
        if match:
            defines[match.group(1)] = 1 << int(match.group(2))
    return defines


def registers(lean=False, path=HEADER):
    """Every register the header names, one entry per word."""
    d = parse_header(path)
    regs = []
    for key, offset in d.items():
        if not key.startswith("FOL_REG_"):
            continue
        name = key[len("FOL_REG_"):]
        if name in ("PROF_SHADOW", "PROF_COPY"):
            continue
        access, mask = ACCESS[name]
        if name == "ID":
            reset = d["FOL_ID_VALUE"]
        elif name == "FEATURE":
            reset = d["FOL_FEATURE_LEAN_RESET" if lean else "FOL_FEATURE_RESET"]
        else:
            reset = d.get(f"FOL_{name}_RESET", d["FOL_TABLE_RESET"])
        count = d.get(f"FOL_{name}_COUNT", 1)
        stride = d.get(f"FOL_{name}_STRIDE", 4)
        for n in range(count):
            label = f"{name}[{n}]" if count > 1 else name
            regs.append(Reg(label, offset + n * stride, reset, access, mask))

    # Profile shadow and copies
    blocks = [("PROF_SHADOW", d["FOL_REG_PROF_SHADOW"], "RW")]
    for b in range(d["FOL_PROF_COPY_COUNT"]):
        blocks.append(
            (f"PROF_COPY[{b // 2}][{b % 2}]", d["FOL_REG_PROF_COPY"] + b * d["FOL_PROF_COPY_STRIDE"], "RO")
        )
    for label, base, access in blocks:
        for word, mask in PROF_WORDS.items():
            regs.append(
                Reg(
                    f"{label}.{word}",
                    base + d[f"FOL_PROF_{word}"],
                    d[f"FOL_PROF_{word}_RESET"],
                    access,
                    mask if access == "RW" else 0,
                )
            )
    return sorted(regs, key=lambda r: r.offset)
