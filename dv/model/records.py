"""Memory records of the block."""

from dataclasses import dataclass

# Status codes
STATUS_OK = 0
STATUS_CRC_FAIL = 1
STATUS_SPILL_ERROR = 2
STATUS_ABORTED = 3
STATUS_FETCH_ERROR = 4
# WRITE_ERROR is carried in a completion entry only; its code is taken from the
# specification when it names one.
STATUS_NAMES = {
    STATUS_OK: "OK",
    STATUS_CRC_FAIL: "CRC_FAIL",
    STATUS_SPILL_ERROR: "SPILL_ERROR",
    STATUS_ABORTED: "ABORTED",
    STATUS_FETCH_ERROR: "FETCH_ERROR",
}

HDR_FLAG_SPILL_ERR = 0
STS_FLAG_CRC_OK = 0
STS_FLAG_EARLY_STOP = 1

HDR_BYTES = 32
STATUS_BYTES = 32
COMP_BYTES = 8
PAYLOAD_SLOT_BYTES = 128
RING_UNIT_BYTES = 32

# Struct fields in declaration order, most significant first, as in the
# package. The last field of a struct sits at byte 0.
HDR_FIELDS = [
    ("reserved", 32),
    ("timing", 16),
    ("freq", 16),
    ("llr_scale", 8),
    ("isi_w", 8),
    ("snr", 16),
    ("pilot_pat", 16),
    ("f2", 16),
    ("f1", 16),
    ("gen1", 8),
    ("gen0", 8),
    ("iter_state", 8),
    ("lead_len", 8),
    ("p", 8),
    ("d", 8),
    ("k", 16),
    ("num_syms", 16),
    ("seq", 16),
    ("ch", 8),
    ("flags", 8),
]

STATUS_FIELDS = [
    ("reserved", 128),
    ("num_syms", 16),
    ("timing", 16),
    ("freq", 16),
    ("snr", 16),
    ("k", 16),
    ("flags", 8),
    ("iterations", 8),
    ("seq", 16),
    ("ch", 8),
    ("status", 8),
]

COMP_FIELDS = [
    ("reserved", 16),
    ("slot", 16),
    ("seq", 16),
    ("ch", 8),
    ("phase", 1),
    ("reserved_flags", 3),
    ("status", 4),
]


def _layout(fields):
    """Return {name: (lsb, width)} and the total width of a packed struct."""
    offsets = {}
    lsb = 0
    for name, width in reversed(fields):
        offsets[name] = (lsb, width)
        lsb += width
    return offsets, lsb


HDR_LAYOUT, HDR_WIDTH = _layout(HDR_FIELDS)
STATUS_LAYOUT, STATUS_WIDTH = _layout(STATUS_FIELDS)
COMP_LAYOUT, COMP_WIDTH = _layout(COMP_FIELDS)
assert HDR_WIDTH == 8 * HDR_BYTES
assert STATUS_WIDTH == 8 * STATUS_BYTES
assert COMP_WIDTH == 8 * COMP_BYTES


def pack(layout, width, values):
    """Pack a field dictionary into little-endian bytes; missing fields are 0."""
    word = 0
    for name, value in values.items():
        if name not in layout:
            raise KeyError(f"unknown field {name}")
        lsb, bits = layout[name]
        value = int(value)
        if value < 0:
            value &= (1 << bits) - 1
        if value >> bits:
            raise ValueError(f"{name} = {value:#x} does not fit {bits} bits")
        word |= value << lsb
    return word.to_bytes(width // 8, "little")


def parse(layout, width, data):
    """Parse little-endian bytes into a field dictionary."""
    data = bytes(data)
    if len(data) != width // 8:
        raise ValueError(f"expected {width // 8} bytes, got {len(data)}")
    word = int.from_bytes(data, "little")
    return {name: (word >> lsb) & ((1 << bits) - 1) for name, (lsb, bits) in layout.items()}


def pack_header(**fields):
    return pack(HDR_LAYOUT, HDR_WIDTH, fields)


def parse_header(data):
    return parse(HDR_LAYOUT, HDR_WIDTH, data)


def pack_status(**fields):
    return pack(STATUS_LAYOUT, STATUS_WIDTH, fields)


def parse_status(data):
    return parse(STATUS_LAYOUT, STATUS_WIDTH, data)


def pack_comp(**fields):
    return pack(COMP_LAYOUT, COMP_WIDTH, fields)


def parse_comp(data):
    return parse(COMP_LAYOUT, COMP_WIDTH, data)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def llr_bytes(llrs):
    """Spilled LLRs as ring bytes, one signed byte per symbol."""
    return bytes(int(v) & 0xFF for v in llrs)


def parse_llrs(data, count):
    """Ring bytes back to signed LLRs."""
    return [to_signed(b, 8) for b in bytes(data)[:count]]


def ring_bytes(num_syms):
    """Ring space of one burst: header plus symbols, rounded up to 32 bytes."""
    total = HDR_BYTES + num_syms
    return -(-total // RING_UNIT_BYTES) * RING_UNIT_BYTES


def payload_bytes(bits):
    """Information bits to payload bytes, u(8b) in bit 0 of byte b."""
    bits = [int(b) & 1 for b in bits]
    if len(bits) % 8:
        raise ValueError("payload length must be a multiple of 8 bits")
    out = bytearray(len(bits) // 8)
    for index, bit in enumerate(bits):
        out[index // 8] |= bit << (index % 8)
    return bytes(out)


def payload_bits(data, k):
    return [(data[i // 8] >> (i % 8)) & 1 for i in range(k)]


@dataclass
class JobExpect:
    """Everything the block must write for one job."""

    ch: int
    seq: int
    status: int
    payload: bytes | None
    status_fields: dict
    decode: object | None = None
    comp_flags: int = 0

    def status_record(self):
        return pack_status(**self.status_fields)

    def comp_fields(self, slot, phase):
        return {"status": self.status, "ch": self.ch, "seq": self.seq, "slot": slot, "phase": phase}

    def comp_entry(self, slot, phase):
        return pack_comp(reserved_flags=self.comp_flags, **self.comp_fields(slot, phase))


def expected_job(header, llrs, status=None, maxstar_table=None, ch=None):
    """Expected payload, status record and completion fields of one job.

    header is the 32-byte header or its parsed fields and llrs the spilled
    LLRs. status forces ABORTED or FETCH_ERROR, which the ring content cannot
    show, and ch overrides the header's channel (the decoder takes the
    channel from the job entry). A header with the spill error flag gives
    SPILL_ERROR. A job that is not decoded reports only its status, channel
    and sequence number.
    """
    from model import decoder

    fields = parse_header(header) if isinstance(header, (bytes, bytearray)) else dict(header)
    ch = fields["ch"] if ch is None else ch

    # Report jobs that never reach the engine
    spill_error = (fields.get("flags", 0) >> HDR_FLAG_SPILL_ERR) & 1
    if status is None and spill_error:
        status = STATUS_SPILL_ERROR
    if status is not None:
        seq = fields.get("seq", 0)
        return JobExpect(ch, seq, status, None, {"status": status, "ch": ch, "seq": seq})

    # Decode and fold the result into the records
    job = decoder.Job.from_header(fields)
    result = decoder.decode_job(job, llrs, maxstar_table=maxstar_table)
    status = STATUS_OK if result.crc_ok else STATUS_CRC_FAIL
    flags = (int(result.crc_ok) << STS_FLAG_CRC_OK) | (int(result.early_stop) << STS_FLAG_EARLY_STOP)
    sts = {
        "status": status,
        "ch": ch,
        "seq": fields["seq"],
        "iterations": result.iterations,
        "flags": flags,
        "k": job.k,
        "snr": fields.get("snr", 0),
        "freq": fields.get("freq", 0),
        "timing": fields.get("timing", 0),
        "num_syms": job.num_syms,
    }
    payload = payload_bytes(result.decisions[: job.k])
    return JobExpect(ch, fields["seq"], status, payload, sts, result)
