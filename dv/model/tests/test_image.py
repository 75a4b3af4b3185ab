# DRAM image checker tests

import random

from model import encoder as enc
from model.flatmem import POISONED, Choice
from model.image import (
    PACKED,
    UNPACKED,
    Entry,
    Geometry,
    ImageChecker,
    RingState,
    build_entry,
    parse_entry,
)

META_BASE = 0x10000
RING_BASE = 0x20000
RING_ENTRIES = 64
POOL = list(range(0x200, 0x200 + 40))


class Dram:
    def __init__(self):
        self.bytes = {}

    def write(self, address, data):
        for index, value in enumerate(data):
            self.bytes[address + index] = value

    def read(self, address, length):
        return bytes(self.bytes.get(address + index, 0xA5) for index in range(length))


def empty_entry():
    return Entry([0] * 64, [0] * 64, [0] * 8, PACKED, 0, 0, 0, 0, 0, 0)


def pack_page(dram, lines, free, codes, base_line=None):
    """Lay a page out with the placement rule, taking chunks from free."""
    entry = empty_entry()
    for index, line in enumerate(lines):
        code = enc.choose(line, base_line, codes)
        granules = enc.slot_granules(code)
        entry.codes[index] = code
        if granules == 0:
            continue
        if entry.bump % 4 + granules > 4:
            skip = 4 - entry.bump % 4
            entry.bump += skip
            entry.dead += skip
        if entry.bump // 32 == entry.chunks:
            entry.pointers[entry.chunks] = free.pop(0)
            entry.chunks += 1
        entry.offsets[index] = entry.bump
        address = 512 * entry.pointers[entry.bump >> 5] + 16 * (entry.bump & 31)
        dram.write(address, enc.slot_image(code, line, base_line))
        entry.bump += granules
    return entry


def unpack_page(dram, lines, free):
    entry = empty_entry()
    entry.state = UNPACKED
    entry.chunks = 8
    entry.bump = 256
    for k in range(8):
        entry.pointers[k] = free.pop(0)
    for index, line in enumerate(lines):
        entry.codes[index] = enc.RAW
        entry.offsets[index] = 4 * index
        dram.write(512 * entry.pointers[index // 8] + 64 * (index % 8), line)
    return entry


def random_lines(rng, zero_share):
    lines = []
    for _ in range(64):
        if rng.random() < zero_share:
            lines.append(bytes(64))
        else:
            lines.append(bytes(rng.randrange(256) for _ in range(64)))
    return lines


def build(codes=enc.BUILT_CODES):
    rng = random.Random(5)
    dram = Dram()
    free = list(POOL)
    pages = [random_lines(rng, 0.6), random_lines(rng, 1.0), random_lines(rng, 0.3)]
    entries = [pack_page(dram, pages[0], free, codes), pack_page(dram, pages[1], free, codes),
               unpack_page(dram, pages[2], free)]
    for page, entry in enumerate(entries):
        dram.write(META_BASE + 128 * page, build_entry(entry))
    head = 10
    for index, chunk in enumerate(free):
        dram.write(RING_BASE + 4 * ((head + index) % RING_ENTRIES), chunk.to_bytes(4, "little"))
    ring = RingState(head=head, tail=(head + len(free)) % RING_ENTRIES, free_chunks=len(free), pool_chunks=len(POOL))
    return dram, pages, entries, ring


def check(dram, pages, ring, codes=enc.BUILT_CODES, expected=None):
    geometry = Geometry(META_BASE, RING_BASE, RING_ENTRIES, len(pages))
    expected = expected or (lambda page, line: pages[page][line])
    return ImageChecker(dram.read, geometry, ring, POOL, expected, codes=codes).check()


def rewrite(dram, page, entry):
    dram.write(META_BASE + 128 * page, build_entry(entry))


def test_entry_round_trip():
    rng = random.Random(1)
    raw = bytes(rng.randrange(256) for _ in range(128))
    raw = raw[:127] + bytes([raw[127] & 0x3F])
    assert build_entry(parse_entry(raw)) == raw


def test_entry_field_positions():
    raw = bytearray(128)
    raw[0] = 0x34
    raw[1] = 0x0B
    raw[124:128] = (0x1 | 3 << 1 | 5 << 5 | 1 << 11 | 100 << 12 | 7 << 21).to_bytes(4, "little")
    raw[96:100] = (0x123).to_bytes(4, "little")
    entry = parse_entry(bytes(raw))
    assert entry.codes[0] == enc.RAW and entry.offsets[0] == 0x34
    assert entry.pointers[0] == 0x123
    assert (entry.state, entry.chunks, entry.base_index, entry.base_valid, entry.bump, entry.dead) == (1, 3, 5, 1, 100, 7)


def test_valid_image_passes():
    dram, pages, _, ring = build()
    report = check(dram, pages, ring)
    assert report.faults == []
    assert report.packed_pages == 2 and report.unpacked_pages == 1
    assert report.free_chunks == ring.free_chunks


def test_valid_image_with_every_code_passes():
    rng = random.Random(8)
    dram = Dram()
    free = list(POOL)
    lines = []
    for index in range(64):
        kind = index % 4
        if kind == 0:
            lines.append(bytes(rng.randrange(256) for _ in range(8)) * 8)
        elif kind == 1:
            lines.append(b"".join((0x1000 + rng.randrange(100)).to_bytes(8, "little") for _ in range(8)))
        elif kind == 2:
            lines.append(bytes(64))
        else:
            lines.append(bytes(rng.randrange(256) for _ in range(64)))
    entry = pack_page(dram, lines, free, enc.ALL_CODES)
    dram.write(META_BASE, build_entry(entry))
    for index, chunk in enumerate(free):
        dram.write(RING_BASE + 4 * index, chunk.to_bytes(4, "little"))
    ring = RingState(0, len(free), len(free), len(POOL))
    report = check(dram, [lines], ring, codes=enc.ALL_CODES)
    assert report.faults == []
    assert {enc.REPEAT, enc.B8D1, enc.ZERO, enc.RAW} <= set(report.code_counts)
    wrong = check(dram, [lines], ring, codes=frozenset({enc.ZERO, enc.RAW}))
    assert any("encoder chose" in fault for fault in wrong.faults)


def faults_after(mutate):
    dram, pages, entries, ring = build()
    ring = mutate(dram, pages, entries, ring) or ring
    return check(dram, pages, ring).faults


def test_wrong_code_is_found():
    def mutate(dram, pages, entries, ring):
        line = next(i for i in range(64) if entries[0].codes[i] == enc.ZERO)
        pages[0][line] = bytes([1]) + bytes(63)
    assert any("encoder chose" in f for f in faults_after(mutate))


def test_wrong_slot_data_is_found():
    def mutate(dram, pages, entries, ring):
        line = next(i for i in range(64) if entries[0].codes[i] == enc.RAW)
        pages[0][line] = bytes(64 - 1) + b"\x01"
    assert any("holds" in f for f in faults_after(mutate))


def test_dead_count_mismatch_is_found():
    def mutate(dram, pages, entries, ring):
        entries[0].dead += 1
        rewrite(dram, 0, entries[0])
    assert any("dead" in f for f in faults_after(mutate))


def test_slot_crossing_64_bytes_is_found():
    def mutate(dram, pages, entries, ring):
        line = next(i for i in range(64) if entries[0].codes[i] == enc.RAW)
        entries[0].offsets[line] += 1
        rewrite(dram, 0, entries[0])
    assert any("crosses 64 bytes" in f or "past bump" in f for f in faults_after(mutate))


def test_overlapping_slots_are_found():
    def mutate(dram, pages, entries, ring):
        raw = [i for i in range(64) if entries[0].codes[i] == enc.RAW]
        entries[0].offsets[raw[1]] = entries[0].offsets[raw[0]]
        entries[0].dead += 4
        rewrite(dram, 0, entries[0])
    assert any("overlaps" in f for f in faults_after(mutate))


def test_chunk_count_mismatch_is_found():
    def mutate(dram, pages, entries, ring):
        entries[0].chunks += 1
        rewrite(dram, 0, entries[0])
    assert any("chunk count" in f for f in faults_after(mutate))


def test_unpacked_offset_is_found():
    def mutate(dram, pages, entries, ring):
        entries[2].offsets[5] = 0
        rewrite(dram, 2, entries[2])
    assert any("offset" in f for f in faults_after(mutate))


def test_chunk_owned_twice_is_found():
    def mutate(dram, pages, entries, ring):
        dram.write(RING_BASE + 4 * ring.head, entries[2].pointers[3].to_bytes(4, "little"))
    faults = faults_after(mutate)
    assert any("owned twice" in f for f in faults)
    assert any("neither free nor referenced" in f for f in faults)


def test_ring_tail_mismatch_is_found():
    def mutate(dram, pages, entries, ring):
        return RingState(ring.head, (ring.tail + 1) % RING_ENTRIES, ring.free_chunks, ring.pool_chunks)
    assert any("tail" in f for f in faults_after(mutate))


def test_leaked_chunk_is_found():
    def mutate(dram, pages, entries, ring):
        return RingState(ring.head, (ring.tail - 1) % RING_ENTRIES, ring.free_chunks - 1, ring.pool_chunks)
    assert any("neither free nor referenced" in f for f in faults_after(mutate))


def test_nonzero_padding_is_found():
    rng = random.Random(2)
    dram = Dram()
    free = list(POOL)
    lines = [bytes(rng.randrange(256) for _ in range(8)) * 8 for _ in range(64)]
    entry = pack_page(dram, lines, free, enc.ALL_CODES)
    dram.write(512 * entry.pointers[0] + 16 * entry.offsets[0] + 12, b"\x01")
    dram.write(META_BASE, build_entry(entry))
    for index, chunk in enumerate(free):
        dram.write(RING_BASE + 4 * index, chunk.to_bytes(4, "little"))
    ring = RingState(0, len(free), len(free), len(POOL))
    report = check(dram, [lines], ring, codes=enc.ALL_CODES)
    assert any("REPEAT slot" in f for f in report.faults)


def test_poison_expectations():
    dram, pages, entries, ring = build()
    poisoned = lambda page, line: POISONED if (page, line) == (2, 3) else pages[page][line]
    assert any("poisoned" in f for f in check(dram, pages, ring, expected=poisoned).faults)
    entries[2].codes[3] = enc.POISON
    rewrite(dram, 2, entries[2])
    assert check(dram, pages, ring, expected=poisoned).faults == []
    assert any("POISON for a line" in f for f in check(dram, pages, ring).faults)


def test_choice_of_states():
    dram, pages, entries, ring = build()
    line = next(i for i in range(64) if entries[2].codes[i] == enc.RAW)
    other = bytes(64 - 1) + b"\x07"
    either = lambda page, index: Choice((other, pages[page][index])) if (page, index) == (2, line) else pages[page][index]
    assert check(dram, pages, ring, expected=either).faults == []
    neither = lambda page, index: Choice((other, POISONED)) if (page, index) == (2, line) else pages[page][index]
    assert any("matches none" in f for f in check(dram, pages, ring, expected=neither).faults)
