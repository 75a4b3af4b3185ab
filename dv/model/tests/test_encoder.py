# Encoder model tests

import random

import pytest

from model import encoder as enc


def elements(values, width):
    return b"".join((v % (1 << (8 * width))).to_bytes(width, "little") for v in values)


def test_zero_line():
    line = bytes(64)
    assert enc.choose(line, codes=enc.ALL_CODES) == enc.ZERO
    assert enc.encode(enc.ZERO, line) == b""
    assert enc.slot_granules(enc.ZERO) == 0


def test_repeat():
    line = bytes.fromhex("efcdab8967452301") * 8
    assert enc.choose(line, codes=enc.ALL_CODES) == enc.REPEAT
    assert enc.slot_image(enc.REPEAT, line) == bytes.fromhex("efcdab8967452301") + bytes(8)


def test_b8d1_against_explicit_base():
    line = elements([0x1000 + i for i in range(8)], 8)
    assert enc.choose(line, codes=enc.ALL_CODES) == enc.B8D1
    assert enc.encode(enc.B8D1, line) == bytes.fromhex("0010000000000000" "00" "0001020304050607")


def test_b8d2_with_implicit_zero_base():
    line = elements([5, -3, 0x1000, 0x1001, 0, 1, 2, 3], 8)
    assert enc.encode(enc.B8D1, line) is None
    assert enc.choose(line, codes=enc.ALL_CODES) == enc.B8D2
    assert enc.encode(enc.B8D2, line) == bytes.fromhex(
        "0500000000000000" "ff" "0500" "fdff" "0010" "0110" "0000" "0100" "0200" "0300"
    )


def test_b4d1():
    line = elements([0x7F000000 + i for i in range(16)], 4)
    assert enc.choose(line, codes=enc.ALL_CODES) == enc.B4D1
    assert enc.encode(enc.B4D1, line) == bytes.fromhex("0000007f" "0000") + bytes(range(16))


def test_b2d1_mixed_mask():
    values = [0x4000 + i if i % 2 == 0 else i - 16 for i in range(32)]
    line = elements(values, 2)
    assert enc.choose(line, codes=enc.ALL_CODES) == enc.B2D1
    deltas = bytes(i if i % 2 == 0 else (i - 16) & 0xFF for i in range(32))
    assert enc.encode(enc.B2D1, line) == bytes.fromhex("0040" "aaaaaaaa") + deltas


def test_delta_sign_limits():
    base = 0x5000_0000_0000_0000
    assert enc.encode(enc.B8D1, elements([base, base + 127] + [base] * 6, 8)) is not None
    assert enc.encode(enc.B8D1, elements([base, base - 128] + [base] * 6, 8)) is not None
    assert enc.encode(enc.B8D1, elements([base, base + 128] + [base] * 6, 8)) is None
    assert enc.encode(enc.B8D1, elements([base, 127, -128] + [base] * 5, 8)) is not None
    assert enc.encode(enc.B8D1, elements([base, 128] + [base] * 6, 8)) is None


def test_base_line_codes():
    rng = random.Random(3)
    base = bytes(rng.randrange(256) for _ in range(64))
    line = bytearray(base)
    for index in (1, 9, 60):
        line[index] ^= 0x5A
    line = bytes(line)
    assert enc.choose(line, codes=enc.ALL_CODES) == enc.RAW
    assert enc.choose(line, base, codes=enc.ALL_CODES) == enc.BASE1
    mask = (1 << 1) | (1 << 9) | (1 << 60)
    expected = mask.to_bytes(8, "little") + bytes([line[1], line[9], line[60]])
    assert enc.slot_image(enc.BASE1, line, base) == expected + bytes(16 - len(expected))


@pytest.mark.parametrize("code,limit", [(enc.BASE1, 8), (enc.BASE2, 24), (enc.BASE3, 40)])
def test_base_line_limits(code, limit):
    base = bytes(64)
    exact = bytes([1] * limit + [0] * (64 - limit))
    over = bytes([1] * (limit + 1) + [0] * (63 - limit))
    assert enc.encode(code, exact, base) is not None
    assert enc.encode(code, over, base) is None


def test_lowest_code_among_equal_slots():
    # REPEAT and BASE1 both take one granule
    line = bytes(range(8)) * 8
    assert enc.choose(line, line, codes=enc.ALL_CODES) == enc.REPEAT
    # B8D1 and BASE2 both take two granules
    base = bytes(64)
    line = elements([0x1000 + i for i in range(8)], 8)
    assert enc.encode(enc.BASE2, line, base) is not None
    assert enc.choose(line, base, codes=enc.ALL_CODES) == enc.B8D1


def test_built_codes():
    assert enc.BUILT_CODES == enc.ALL_CODES
    base = bytes(range(64))
    assert enc.choose(base, base) == enc.BASE1
    assert enc.choose(base) == enc.RAW
    assert enc.choose(bytes(range(8)) * 8) == enc.REPEAT
    assert enc.choose(bytes(range(8)) * 8, codes=frozenset({enc.ZERO, enc.RAW})) == enc.RAW
    assert enc.choose(bytes(64)) == enc.ZERO


def structured_line(rng):
    kind = rng.randrange(6)
    if kind == 0:
        return bytes(64)
    if kind == 1:
        return bytes(rng.randrange(256) for _ in range(8)) * 8
    if kind in (2, 3):
        width = rng.choice((2, 4, 8))
        spread = rng.choice((1, 100, 30000, 1 << 30))
        base = rng.randrange(1 << (8 * width))
        values = [base + rng.randrange(-spread, spread + 1) if rng.random() < 0.7 else rng.randrange(-spread, spread + 1)
                  for _ in range(64 // width)]
        return elements(values, width)
    return bytes(rng.randrange(256) for _ in range(64))


def test_round_trip_and_lengths():
    rng = random.Random(11)
    applied = set()
    for _ in range(3000):
        line = structured_line(rng)
        base = bytearray(line)
        for _ in range(rng.randrange(48)):
            base[rng.randrange(64)] = rng.randrange(256)
        base = bytes(base)
        for code in sorted(enc.ALL_CODES):
            encoded = enc.encode(code, line, base)
            if encoded is None:
                continue
            applied.add(code)
            assert len(encoded) == enc.ENCODED_BYTES[code]
            assert enc.decode(code, encoded, base) == line, enc.name(code)
        chosen = enc.choose(line, base, codes=enc.ALL_CODES)
        sizes = [enc.slot_granules(c) for c in enc.ALL_CODES if enc.encode(c, line, base) is not None]
        assert enc.slot_granules(chosen) == min(sizes)
    assert applied == set(enc.ALL_CODES)


def test_slot_sizes():
    expected = {0: 0, 1: 1, 2: 2, 3: 2, 4: 3, 5: 2, 6: 3, 7: 3, 8: 1, 9: 2, 10: 3, 11: 4, 15: 0}
    for code, granules in expected.items():
        assert enc.slot_granules(code) == granules
    for code in (12, 13, 14):
        assert not enc.is_valid(code)
        assert enc.slot_granules(code) == 0
