# AES-256 against the published test vectors

import pathlib
import re

import pytest

from model.crypto import Engine, key_registers

FIXTURE = pathlib.Path(__file__).resolve().parents[2] / "tests" / "fixtures" / "aes256_vectors.txt"


def load_records():
    """Records of the vector file as dictionaries of lower-case field names to hex strings.

    A record is a run of "name = value" lines; a blank line or a line in
    brackets ends it.
    """
    if not FIXTURE.exists():
        pytest.fail(f"the AES-256 vector file {FIXTURE.name} is missing")
    records = []
    record = {}
    for raw in FIXTURE.read_text().splitlines():
        text = raw.split("#", 1)[0].strip()
        if not text or text.startswith("["):
            if record:
                records.append(record)
                record = {}
            continue
        match = re.fullmatch(r"([A-Za-z][A-Za-z0-9 ._-]*?)\s*[=:]\s*([0-9A-Fa-f ]+)", text)
        if match is None:
            pytest.fail(f"unparsed line in {FIXTURE.name}: {raw!r}")
        record[match.group(1).strip().lower()] = match.group(2).replace(" ", "").lower()
    if record:
        records.append(record)
    return records


def field(record, *names):
    for name in names:
        if name in record:
            return record[name]
    return None


def test_block_vectors():
    checked = 0
    for record in load_records():
        key = field(record, "key")
        plaintext = field(record, "plaintext", "input", "pt")
        ciphertext = field(record, "ciphertext", "output", "ct")
        if key is None or plaintext is None or ciphertext is None or field(record, "counter", "iv", "init. counter block"):
            continue
        engine = Engine(bytes.fromhex(key))
        assert engine.encrypt_bytes(bytes.fromhex(plaintext)).hex() == ciphertext
        assert engine.encrypt(int(plaintext, 16)) == int(ciphertext, 16)
        checked += 1
    assert checked > 0, "no single-block AES-256 vector found"


def test_counter_mode_vectors():
    checked = 0
    for record in load_records():
        counter = field(record, "counter", "iv", "init. counter block", "initial counter")
        if counter is None:
            continue
        engine = Engine(bytes.fromhex(field(record, "key")))
        plaintext = bytes.fromhex(field(record, "plaintext", "pt"))
        ciphertext = bytes.fromhex(field(record, "ciphertext", "ct"))
        start = int(counter, 16)
        stream = b"".join(((start + block) % (1 << 128)).to_bytes(16, "big")
                          for block in range((len(plaintext) + 15) // 16))
        keystream = engine.encrypt_bytes(stream)
        assert bytes(a ^ b for a, b in zip(plaintext, keystream)) == ciphertext
        checked += 1
    assert checked > 0, "no counter-mode AES-256 vector found"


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
