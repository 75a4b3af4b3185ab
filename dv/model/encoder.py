# Line encoder model

LINE_BYTES = 64
GRANULE_BYTES = 16
LINE_GRANULES = 4

ZERO = 0
REPEAT = 1
B8D1 = 2
B8D2 = 3
B8D4 = 4
B4D1 = 5
B4D2 = 6
B2D1 = 7
BASE1 = 8
BASE2 = 9
BASE3 = 10
RAW = 11
POISON = 15

NAMES = {
    ZERO: "ZERO",
    REPEAT: "REPEAT",
    B8D1: "B8D1",
    B8D2: "B8D2",
    B8D4: "B8D4",
    B4D1: "B4D1",
    B4D2: "B4D2",
    B2D1: "B2D1",
    BASE1: "BASE1",
    BASE2: "BASE2",
    BASE3: "BASE3",
    RAW: "RAW",
    POISON: "POISON",
}

ENCODED_BYTES = {
    ZERO: 0,
    REPEAT: 8,
    B8D1: 17,
    B8D2: 25,
    B8D4: 41,
    B4D1: 22,
    B4D2: 38,
    B2D1: 38,
    BASE1: 16,
    BASE2: 32,
    BASE3: 48,
    RAW: 64,
}

# Element and delta widths in bytes of the base-plus-delta codes
BASE_DELTA = {
    B8D1: (8, 1),
    B8D2: (8, 2),
    B8D4: (8, 4),
    B4D1: (4, 1),
    B4D2: (4, 2),
    B2D1: (2, 1),
}

# Most differing bytes each base-line code holds
BASE_LINE_LIMIT = {BASE1: 8, BASE2: 24, BASE3: 40}

ALL_CODES = frozenset(range(RAW + 1))

# Codes the current build produces
BUILT_CODES = frozenset({ZERO, REPEAT, B8D1, B8D2, B8D4, B4D1, B4D2, B2D1, BASE1, BASE2, BASE3, RAW})


def name(code):
    return NAMES.get(code, f"INVALID{code}")


def is_valid(code):
    return code <= RAW or code == POISON


def slot_granules(code):
    """Granules a line of this code owns (0 for ZERO, POISON and invalid)."""
    if code not in ENCODED_BYTES:
        return 0
    return (ENCODED_BYTES[code] + GRANULE_BYTES - 1) // GRANULE_BYTES


def _signed(value, width):
    bits = 8 * width
    if value >= 1 << (bits - 1):
        return value - (1 << bits)
    return value


def _fits(value, width, delta_width):
    signed = _signed(value, width)
    limit = 1 << (8 * delta_width - 1)
    return -limit <= signed < limit


def _encode_base_delta(line, width, delta_width):
    count = LINE_BYTES // width
    elements = [int.from_bytes(line[width * i:width * (i + 1)], "little") for i in range(count)]
    base = elements[0]
    modulus = 1 << (8 * width)
    mask = 0
    deltas = bytearray()
    for index, element in enumerate(elements):
        if _fits(element, width, delta_width):
            mask |= 1 << index
            delta = element
        else:
            delta = (element - base) % modulus
            if not _fits(delta, width, delta_width):
                return None
        deltas += (delta & ((1 << (8 * delta_width)) - 1)).to_bytes(delta_width, "little")
    mask_bytes = (count + 7) // 8
    return base.to_bytes(width, "little") + mask.to_bytes(mask_bytes, "little") + bytes(deltas)


def _encode_base_line(line, base_line, limit):
    mask = 0
    differing = bytearray()
    for index in range(LINE_BYTES):
        if line[index] != base_line[index]:
            mask |= 1 << index
            differing.append(line[index])
    if len(differing) > limit:
        return None
    return mask.to_bytes(8, "little") + bytes(differing) + bytes(limit - len(differing))


def encode(code, line, base_line=None):
    """Encoded bytes of a line in one code, or None when the code does not apply."""
    line = bytes(line)
    assert len(line) == LINE_BYTES
    if code == ZERO:
        return b"" if not any(line) else None
    if code == REPEAT:
        return line[:8] if line == line[:8] * 8 else None
    if code in BASE_DELTA:
        return _encode_base_delta(line, *BASE_DELTA[code])
    if code in BASE_LINE_LIMIT:
        if base_line is None:
            return None
        return _encode_base_line(line, bytes(base_line), BASE_LINE_LIMIT[code])
    if code == RAW:
        return line
    raise ValueError(f"code {code} has no encoding")


def choose(line, base_line=None, codes=BUILT_CODES):
    """Code the compressor picks: smallest slot, then lowest code."""
    best = None
    for code in sorted(codes):
        if encode(code, line, base_line) is None:
            continue
        if best is None or slot_granules(code) < slot_granules(best):
            best = code
    return best


def slot_image(code, line, base_line=None):
    """Bytes of the whole slot: the encoding padded with zeros to the slot size."""
    encoded = encode(code, line, base_line)
    if encoded is None:
        raise ValueError(f"{name(code)} does not apply to this line")
    return encoded + bytes(slot_granules(code) * GRANULE_BYTES - len(encoded))


def decode(code, data, base_line=None):
    """Line held by a slot (the inverse of encode)."""
    data = bytes(data)
    if code == ZERO:
        return bytes(LINE_BYTES)
    if code == REPEAT:
        return data[:8] * 8
    if code in BASE_DELTA:
        width, delta_width = BASE_DELTA[code]
        count = LINE_BYTES // width
        mask_bytes = (count + 7) // 8
        base = int.from_bytes(data[:width], "little")
        mask = int.from_bytes(data[width:width + mask_bytes], "little")
        position = width + mask_bytes
        modulus = 1 << (8 * width)
        line = bytearray()
        for index in range(count):
            raw = int.from_bytes(data[position:position + delta_width], "little")
            position += delta_width
            value = _signed(raw, delta_width) % modulus
            if not (mask >> index) & 1:
                value = (value + base) % modulus
            line += value.to_bytes(width, "little")
        return bytes(line)
    if code in BASE_LINE_LIMIT:
        mask = int.from_bytes(data[:8], "little")
        line = bytearray(base_line)
        position = 8
        for index in range(LINE_BYTES):
            if (mask >> index) & 1:
                line[index] = data[position]
                position += 1
        return bytes(line)
    if code == RAW:
        return data[:LINE_BYTES]
    raise ValueError(f"code {code} has no decoding")
