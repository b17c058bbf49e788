"""Profile commit rules and register encoding.

The rules are written from the interface specification.
"""

MAX_SPILLED = 2352

DEFAULT = {
    "k": 64,
    "d": 32,
    "p": 4,
    "lead_len": 24,
    "lead_pat": 0x00B5A6C3,
    "pilot_pat": 0x6,
    "gen0": 0o23,
    "gen1": 0o35,
    "f1": 101,
    "f2": 42,
    "iter_limit": 6,
    "verify_thr": 0x4000,
}

WIDTHS = {
    "k": 11,
    "d": 8,
    "p": 5,
    "lead_len": 6,
    "lead_pat": 32,
    "pilot_pat": 16,
    "gen0": 5,
    "gen1": 5,
    "f1": 12,
    "f2": 12,
    "iter_limit": 4,
    "verify_thr": 16,
}


def spilled_symbols(prof):
    """Data symbols plus one pilot group after every data segment but the last."""
    n = 2 * (prof["k"] + 20)
    groups = -(-n // prof["d"]) - 1 if prof["d"] else 0
    return n + prof["p"] * groups


def check(prof):
    """True when the checker must accept the profile."""
    k = prof["k"]
    if not (64 <= k <= 1024 and k % 8 == 0):
        return False
    n = 2 * (k + 20)
    if prof["f1"] >= n or prof["f2"] >= n:
        return False
    if prof["d"] < 1 or prof["d"] < 8 * prof["p"] or prof["p"] > 16:
        return False
    if not 24 <= prof["lead_len"] <= 32 or prof["iter_limit"] < 1:
        return False
    if spilled_symbols(prof) > MAX_SPILLED:
        return False
    image = {(prof["f1"] * j + prof["f2"] * j * j) % n for j in range(n)}
    return len(image) == n


def encode(prof):
    """Register words of a profile block."""
    return {
        "K": prof["k"],
        "FRAME": prof["d"] | (prof["p"] << 8) | (prof["lead_len"] << 16),
        "LEAD": prof["lead_pat"],
        "PILOT": prof["pilot_pat"],
        "CODE": prof["gen0"] | (prof["gen1"] << 8) | (prof["iter_limit"] << 16),
        "QPP": prof["f1"] | (prof["f2"] << 16),
        "VERIFY": prof["verify_thr"],
    }


def unpack(value):
    """Decode a packed prof_t, first field in the most significant bits."""
    prof = {}
    shift = sum(WIDTHS.values())
    for name, width in WIDTHS.items():
        shift -= width
        prof[name] = (value >> shift) & ((1 << width) - 1)
    return prof
