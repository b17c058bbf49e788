"""Integer helpers and packed record fields."""


def sat(value, bits):
    """Clamp to the bits-wide two's-complement range."""
    low, high = -(1 << (bits - 1)), (1 << (bits - 1)) - 1
    return max(low, min(high, value))


def clamp(value, low, high):
    return max(low, min(high, value))


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def to_unsigned(value, bits):
    return value & ((1 << bits) - 1)


def bits(value, high, low):
    """value[high:low] as an unsigned integer."""
    return (value >> low) & ((1 << (high - low + 1)) - 1)


class Layout:
    """Named fields of a packed word: (name, high bit, low bit, signed)."""

    def __init__(self, width, fields):
        self.width = width
        self.fields = fields
        self.names = [f[0] for f in fields]

    def unpack(self, word):
        out = {}
        for name, high, low, signed in self.fields:
            raw = bits(word, high, low)
            out[name] = to_signed(raw, high - low + 1) if signed else raw
        return out

    def pack(self, values, base=0):
        """Write the named values into base; fields not given keep base's bits.

        A value outside its field's range raises ValueError rather than being
        cut to the field width.
        """
        word = base
        for name, high, low, signed in self.fields:
            if name not in values:
                continue
            width = high - low + 1
            value = values[name]
            low_limit, high_limit = (-(1 << (width - 1)), (1 << (width - 1)) - 1) if signed else (0, (1 << width) - 1)
            if not low_limit <= value <= high_limit:
                raise ValueError(f"{name} = {value} does not fit its {width}-bit field")
            mask = ((1 << width) - 1) << low
            word = (word & ~mask) | (to_unsigned(values[name], width) << low)
        return word


def struct_layout(width, members):
    """Layout of a SystemVerilog packed struct: members listed first field first (MSB)."""
    fields = []
    high = width - 1
    for name, size, signed in members:
        fields.append((name, high, high - size + 1, signed))
        high -= size
    assert high == -1, "member widths do not add up"
    return Layout(width, fields)
