# AES-256 against the published test vectors

import pathlib

import pytest

from model.crypto import Engine, key_registers

FIXTURE = pathlib.Path(__file__).resolve().parents[2] / "tests" / "fixtures" / "aes256_vectors.txt"


def load_vectors():
    """(kind, fields) of every vector line: E key plaintext ciphertext, or C key counter plaintext ciphertext."""
    if not FIXTURE.exists():
        pytest.fail(f"the AES-256 vector file {FIXTURE.name} is missing")
    vectors = []
    for raw in FIXTURE.read_text().splitlines():
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split()
        widths = {"E": [64, 32, 32], "C": [64, 32, 32, 32]}.get(fields[0])
        if widths is None or [len(field) for field in fields[1:]] != widths:
            pytest.fail(f"unparsed line in {FIXTURE.name}: {raw!r}")
        vectors.append((fields[0], [bytes.fromhex(field) for field in fields[1:]]))
    return vectors


def test_block_vectors():
    checked = 0
    for kind, (key, *rest) in load_vectors():
        if kind != "E":
            continue
        plaintext, ciphertext = rest
        engine = Engine(key)
        assert engine.encrypt_bytes(plaintext) == ciphertext
        assert engine.encrypt(int.from_bytes(plaintext, "big")) == int.from_bytes(ciphertext, "big")
        checked += 1
    assert checked > 0, "no single-block AES-256 vector found"


def test_counter_mode_vectors():
    checked = 0
    for kind, (key, *rest) in load_vectors():
        if kind != "C":
            continue
        counter, plaintext, ciphertext = rest
        keystream = Engine(key).encrypt_bytes(counter)
        assert bytes(a ^ b for a, b in zip(plaintext, keystream)) == ciphertext
        checked += 1
    assert checked >= 4, "fewer counter-mode AES-256 blocks than F.5.5 gives"


def test_counter_blocks_follow_each_other():
    # F.5.5 gives successive counter blocks, which the engine's keystream inputs also are
    counters = [int.from_bytes(rest[0], "big") for kind, (key, *rest) in load_vectors() if kind == "C"]
    assert counters == list(range(counters[0], counters[0] + len(counters)))


def test_keystream_byte_order():
    engine = Engine(bytes(range(32)))
    stream = engine.keystream(0x3_0000_0001, 5, 9)
    for block in range(4):
        value = 0x01 << 120 | block << 112 | 0x3_0000_0001 << 72 | 5 << 6 | 9
        output = engine.encrypt(value)
        for byte in range(16):
            assert stream[16 * block + byte] == output >> (120 - 8 * byte) & 0xFF
    line = bytes(range(64))
    assert engine.crypt_line(engine.crypt_line(line, 7, 1, 2), 7, 1, 2) == line


def test_key_registers():
    key = bytes(range(0xA0, 0xC0))
    words = key_registers(key)
    assert words[0] == 0xA0A1A2A3
    assert words[7] == 0xBCBDBEBF
    assert key_registers(int.from_bytes(key, "big")) == words
