#!/usr/bin/env python3
"""Write the compressor's directed test vectors from the encoder model.

Each vector is one hex word: base index (8 bits), base valid (4 bits), code
(4 bits), line (512 bits) and the expected encoded bytes (512 bits), most
significant first. Lines and encodings hold byte 0 in their lowest bits.
"""

import argparse
import pathlib
import random
import sys

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[2]))

from model import encoder as enc  # noqa: E402

BASE_ENTRIES = 64
SEED = 20261

# Delta variants: element bytes and delta bytes
VARIANTS = [enc.BASE_DELTA[code] for code in sorted(enc.BASE_DELTA)]


def pack(values, width):
    return b"".join((value % (1 << (8 * width))).to_bytes(width, "little") for value in values)


def random_bytes(rng, count):
    return bytes(rng.randrange(256) for _ in range(count))


def base_table(rng):
    """Base lines: all zero, all ones, a repeated word, then random lines."""
    table = [bytes(64), bytes([0xFF]) * 64, bytes.fromhex("0123456789abcdef") * 8]
    while len(table) < BASE_ENTRIES:
        table.append(random_bytes(rng, 64))
    return table


def sign_limits(delta_width):
    limit = 1 << (8 * delta_width - 1)
    return [limit - 1, limit, -limit, -limit - 1, 0, 1, -1]


def delta_lines(rng):
    """Lines at the sign limits of every delta width, against both bases."""
    lines = []
    for width, delta_width in VARIANTS:
        count = 64 // width
        modulus = 1 << (8 * width)
        small = 1 << (8 * delta_width - 2)
        far = [1 << (8 * width - 2), modulus - (1 << (8 * width - 2)), modulus - 1 - small,
               rng.randrange(modulus)]
        for value in sign_limits(delta_width):
            # Every element near zero, the limit in each place
            for place in (0, 1, count - 1):
                values = [rng.randrange(-small, small) for _ in range(count)]
                values[place] = value
                lines.append(pack(values, width))

            # Every element near a far base, the limit as a difference
            for base in far:
                for place in (1, count // 2, count - 1):
                    values = [base + rng.randrange(-small, small) for _ in range(count)]
                    values[0] = base
                    values[place] = base + value
                    lines.append(pack(values, width))

            # Mixed zero-base and explicit-base elements
            base = far[rng.randrange(len(far))]
            values = []
            for index in range(count):
                if index == 0:
                    values.append(base)
                elif rng.randrange(2):
                    values.append(rng.randrange(-small, small))
                else:
                    values.append(base + rng.randrange(-small, small))
            values[rng.randrange(1, count)] = value
            lines.append(pack(values, width))
            values[rng.randrange(1, count)] = base + value
            lines.append(pack(values, width))
    return lines


def differing(rng, base, count, where):
    """A copy of the base line with count bytes changed."""
    if where == "low":
        places = list(range(count))
    elif where == "high":
        places = list(range(64 - count, 64))
    else:
        places = rng.sample(range(64), count)
    line = bytearray(base)
    for place in places:
        line[place] = (line[place] + rng.randrange(1, 256)) % 256
    return bytes(line)


def base_line_cases(rng, table):
    """Lines with a given number of bytes that differ from a base line."""
    cases = []
    counts = [0, 1, 7, 8, 9, 16, 23, 24, 25, 32, 39, 40, 41, 48, 63, 64]
    for index in range(len(table)):
        for count in counts:
            for where in ("low", "high", "spread"):
                if index >= 3 and where != "spread" and count not in (0, 8, 24, 40, 41):
                    continue
                line = differing(rng, table[index], count, where)
                cases.append((line, index, True))
                if count in (8, 24, 40, 41) and where == "spread":
                    cases.append((line, index, False))
    return cases


def other_lines(rng):
    """Zero, repeated and random lines, and single bytes set."""
    lines = [bytes(64), bytes([0xFF]) * 64, bytes.fromhex("8000000000000000") * 8]
    for _ in range(16):
        lines.append(random_bytes(rng, 8) * 8)
        lines.append(random_bytes(rng, 64))
    for place in (0, 7, 8, 31, 63):
        line = bytearray(64)
        line[place] = rng.randrange(1, 256)
        lines.append(bytes(line))
    return lines


def vector(line, base_idx, base_valid, table):
    base = table[base_idx] if base_valid else None
    code = enc.choose(line, base, codes=enc.ALL_CODES)
    encoded = enc.encode(code, line, base)
    assert len(encoded) == enc.ENCODED_BYTES[code]
    line_value = int.from_bytes(line, "little")
    encoded_value = int.from_bytes(encoded, "little")
    return f"{base_idx:02x}{int(base_valid):x}{code:x}{line_value:0128x}{encoded_value:0128x}", code


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=pathlib.Path, default=HERE)
    args = parser.parse_args()
    rng = random.Random(SEED)
    table = base_table(rng)

    cases = []
    for line in other_lines(rng) + delta_lines(rng):
        base_idx = rng.randrange(BASE_ENTRIES)
        cases.append((line, base_idx, rng.randrange(4) == 0))
    cases += base_line_cases(rng, table)

    words = []
    counts = {}
    for line, base_idx, base_valid in cases:
        word, code = vector(line, base_idx, base_valid, table)
        words.append(word)
        counts[code] = counts.get(code, 0) + 1

    header = [
        "// Generated by gen_cases.py from the encoder model in dv/model/encoder.py. Do not edit.",
        f"// {len(words)} vectors: "
        + ", ".join(f"{enc.name(code)} {counts[code]}" for code in sorted(counts)),
    ]
    (args.out / "comp_vectors.hex").write_text("\n".join(header + words) + "\n")

    base_header = [
        "// Generated by gen_cases.py: base lines of the compressor vectors. Do not edit.",
    ]
    base_words = [f"{int.from_bytes(line, 'little'):0128x}" for line in table]
    (args.out / "base_lines.hex").write_text("\n".join(base_header + base_words) + "\n")

    print(f"gen_cases: {len(words)} vectors, codes " + ", ".join(
        f"{enc.name(code)} {counts[code]}" for code in sorted(counts)))
    missing = sorted(set(enc.ALL_CODES) - set(counts))
    if missing:
        sys.exit("gen_cases: no vector for " + ", ".join(enc.name(code) for code in missing))


if __name__ == "__main__":
    main()
