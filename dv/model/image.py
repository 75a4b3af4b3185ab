# DRAM image checker

from dataclasses import dataclass, field

from . import encoder
from .flatmem import POISONED, UNKNOWN, Choice

ENTRY_BYTES = 128
PAGE_LINES = 64
PAGE_CHUNKS = 8
CHUNK_BYTES = 512
CHUNK_GRANULES = 32
PAGE_GRANULES = PAGE_CHUNKS * CHUNK_GRANULES
GRANULE_BYTES = 16
LINE_GRANULES = 4
CHUNK_MASK = (1 << 28) - 1

PACKED = 0
UNPACKED = 1


@dataclass
class Entry:
    codes: list
    offsets: list
    pointers: list
    state: int
    chunks: int
    base_index: int
    base_valid: int
    bump: int
    dead: int
    reserved: int

    def referenced_chunks(self):
        count = PAGE_CHUNKS if self.state == UNPACKED else min(self.chunks, PAGE_CHUNKS)
        return self.pointers[:count]


def parse_entry(raw):
    """Split a 128-byte metadata entry into its fields."""
    assert len(raw) == ENTRY_BYTES
    bits = int.from_bytes(raw, "little")
    codes = []
    offsets = []
    for line in range(PAGE_LINES):
        value = (bits >> (12 * line)) & 0xFFF
        codes.append(value >> 8)
        offsets.append(value & 0xFF)
    pointers = [(bits >> (768 + 28 * k)) & CHUNK_MASK for k in range(PAGE_CHUNKS)]
    header = bits >> 992
    return Entry(
        codes=codes,
        offsets=offsets,
        pointers=pointers,
        state=header & 1,
        chunks=(header >> 1) & 0xF,
        base_index=(header >> 5) & 0x3F,
        base_valid=(header >> 11) & 1,
        bump=(header >> 12) & 0x1FF,
        dead=(header >> 21) & 0x1FF,
        reserved=(header >> 30) & 0x3,
    )


def build_entry(entry):
    """Pack an Entry back into 128 bytes (for tests of the checker)."""
    bits = 0
    for line in range(PAGE_LINES):
        bits |= ((entry.codes[line] << 8) | entry.offsets[line]) << (12 * line)
    for k in range(PAGE_CHUNKS):
        bits |= (entry.pointers[k] & CHUNK_MASK) << (768 + 28 * k)
    header = (
        entry.state
        | entry.chunks << 1
        | entry.base_index << 5
        | entry.base_valid << 11
        | entry.bump << 12
        | entry.dead << 21
        | entry.reserved << 30
    )
    bits |= header << 992
    return bits.to_bytes(ENTRY_BYTES, "little")


def slot_address(entry, line):
    offset = entry.offsets[line]
    return CHUNK_BYTES * entry.pointers[offset >> 5] + GRANULE_BYTES * (offset & 0x1F)


@dataclass
class Geometry:
    meta_base: int
    ring_base: int
    ring_entries: int
    page_count: int


@dataclass
class RingState:
    head: int
    tail: int
    free_chunks: int
    pool_chunks: int


@dataclass
class ImageReport:
    faults: list = field(default_factory=list)
    packed_pages: int = 0
    unpacked_pages: int = 0
    referenced_chunks: int = 0
    free_chunks: int = 0
    code_counts: dict = field(default_factory=dict)

    def fault(self, text):
        self.faults.append(text)

    def summary(self):
        codes = ", ".join(f"{encoder.name(c)} {n}" for c, n in sorted(self.code_counts.items()))
        return (
            f"{self.packed_pages} packed and {self.unpacked_pages} unpacked pages, "
            f"{self.referenced_chunks} chunks referenced, {self.free_chunks} free, "
            f"lines by code: {codes or 'none'}, {len(self.faults)} faults"
        )


class ImageChecker:
    """Check the DRAM image after FLUSH against the flat memory and the encoder model.

    read(address, length) returns DRAM bytes. expected(page, line) returns the
    line's settled content: 64 bytes, POISONED or UNKNOWN. pool is the set of
    chunk indices added with POOL_ADD.
    """

    def __init__(self, read, geometry, ring, pool, expected, base_lines=None, codes=encoder.BUILT_CODES,
                 max_faults=50):
        self.read = read
        self.geometry = geometry
        self.ring = ring
        self.pool = set(pool)
        self.expected = expected
        self.base_lines = base_lines or {}
        self.codes = codes
        self.max_faults = max_faults

    def check(self):
        report = ImageReport()
        owners = {}
        for page in range(self.geometry.page_count):
            raw = self.read(self.geometry.meta_base + ENTRY_BYTES * page, ENTRY_BYTES)
            entry = parse_entry(raw)
            self._check_page(page, entry, report)
            for k, chunk in enumerate(entry.referenced_chunks()):
                self._claim(owners, chunk, f"page {page} pointer {k}", report)
            if len(report.faults) >= self.max_faults:
                report.fault("too many faults, page walk stopped")
                return report
        report.referenced_chunks = len(owners)
        self._check_ring(owners, report)
        return report

    def _claim(self, owners, chunk, owner, report):
        if chunk not in self.pool:
            report.fault(f"{owner} references chunk {chunk:#x}, which is not in the pool")
        if chunk in owners:
            report.fault(f"chunk {chunk:#x} owned twice: {owners[chunk]} and {owner}")
        else:
            owners[chunk] = owner

    def _check_page(self, page, entry, report):
        if entry.reserved:
            report.fault(f"page {page}: reserved header bits {entry.reserved:#x}")
        if entry.state == UNPACKED:
            report.unpacked_pages += 1
            self._check_unpacked(page, entry, report)
        else:
            report.packed_pages += 1
            self._check_packed(page, entry, report)

    def _check_unpacked(self, page, entry, report):
        where = f"page {page} (UNPACKED)"
        if entry.chunks != PAGE_CHUNKS:
            report.fault(f"{where}: chunk count {entry.chunks}")
        if entry.bump != PAGE_GRANULES or entry.dead != 0 or entry.base_valid:
            report.fault(f"{where}: bump {entry.bump}, dead {entry.dead}, base valid {entry.base_valid}")
        for line in range(PAGE_LINES):
            code = entry.codes[line]
            report.code_counts[code] = report.code_counts.get(code, 0) + 1
            if code not in (encoder.RAW, encoder.POISON):
                report.fault(f"{where} line {line}: code {encoder.name(code)}")
                continue
            if entry.offsets[line] != LINE_GRANULES * line:
                report.fault(f"{where} line {line}: offset {entry.offsets[line]}")
                continue
            self._check_line_data(page, line, entry, code, None, where, report)

    def _check_packed(self, page, entry, report):
        where = f"page {page} (PACKED)"
        if entry.bump > PAGE_GRANULES:
            report.fault(f"{where}: bump {entry.bump}")
            return
        chunks_needed = (entry.bump + CHUNK_GRANULES - 1) // CHUNK_GRANULES
        if entry.chunks != chunks_needed:
            report.fault(f"{where}: chunk count {entry.chunks} for bump {entry.bump}")
        if entry.chunks == 0 and entry.base_valid:
            report.fault(f"{where}: holds base {entry.base_index} with no chunks")
        base_line = None
        if entry.base_valid:
            base_line = self.base_lines.get(entry.base_index)
            if base_line is None:
                report.fault(f"{where}: base {entry.base_index} is not a loaded base line")
        used = 0
        owned = {}
        for line in range(PAGE_LINES):
            code = entry.codes[line]
            offset = entry.offsets[line]
            report.code_counts[code] = report.code_counts.get(code, 0) + 1
            if not encoder.is_valid(code):
                report.fault(f"{where} line {line}: invalid code {code}")
                continue
            granules = encoder.slot_granules(code)
            if granules == 0:
                if offset != 0:
                    report.fault(f"{where} line {line}: {encoder.name(code)} at offset {offset}")
                self._check_line_data(page, line, entry, code, base_line, where, report)
                continue
            used += granules
            if offset + granules > entry.bump:
                report.fault(f"{where} line {line}: slot {offset}+{granules} past bump {entry.bump}")
                continue
            if offset % LINE_GRANULES + granules > LINE_GRANULES:
                report.fault(f"{where} line {line}: slot {offset}+{granules} crosses 64 bytes")
                continue
            overlap = [owned[g] for g in range(offset, offset + granules) if g in owned]
            if overlap:
                report.fault(f"{where} line {line}: slot {offset}+{granules} overlaps line {overlap[0]}")
                continue
            for granule in range(offset, offset + granules):
                owned[granule] = line
            self._check_line_data(page, line, entry, code, base_line, where, report)
        if used + entry.dead != entry.bump:
            report.fault(f"{where}: {used} granules used plus dead {entry.dead} is not bump {entry.bump}")

    def _check_line_data(self, page, line, entry, code, base_line, where, report):
        expected = self.expected(page, line)
        if isinstance(expected, Choice):
            trials = []
            for option in expected.options:
                trial = ImageReport()
                self._check_option(page, line, entry, code, base_line, where, trial, option)
                if not trial.faults:
                    return
                trials.append(trial.faults[0])
            report.fault(f"{where} line {line}: matches none of the states a failed write may leave: {'; '.join(trials)}")
            return
        self._check_option(page, line, entry, code, base_line, where, report, expected)

    def _check_option(self, page, line, entry, code, base_line, where, report, expected):
        if expected is UNKNOWN:
            return
        if expected is POISONED:
            if code != encoder.POISON:
                report.fault(f"{where} line {line}: {encoder.name(code)} for a poisoned line")
            return
        if code == encoder.POISON:
            report.fault(f"{where} line {line}: POISON for a line the flat memory holds")
            return
        if entry.state == PACKED:
            wanted = encoder.choose(expected, base_line, self.codes)
            if code != wanted:
                report.fault(f"{where} line {line}: code {encoder.name(code)}, encoder chose {encoder.name(wanted)}")
                return
        if code == encoder.ZERO:
            return
        image = encoder.slot_image(code, expected, base_line)
        stored = self.read(slot_address(entry, line), len(image))
        if stored != image:
            report.fault(
                f"{where} line {line}: {encoder.name(code)} slot at {slot_address(entry, line):#x} "
                f"holds {stored.hex()}, expected {image.hex()}"
            )

    def _check_ring(self, owners, report):
        ring = self.ring
        entries = self.geometry.ring_entries
        if entries == 0:
            report.fault("ring has no entries")
            return
        if ring.head >= entries or ring.tail >= entries:
            report.fault(f"ring head {ring.head} or tail {ring.tail} past {entries} entries")
            return
        if ring.tail != (ring.head + ring.free_chunks) % entries:
            report.fault(f"ring tail {ring.tail} is not head {ring.head} plus {ring.free_chunks} free")
        free = set()
        for index in range(ring.free_chunks):
            position = (ring.head + index) % entries
            raw = self.read(self.geometry.ring_base + 4 * position, 4)
            chunk = int.from_bytes(raw, "little")
            if chunk in free:
                report.fault(f"chunk {chunk:#x} twice in the free ring")
            free.add(chunk)
            self._claim(owners, chunk, f"ring position {position}", report)
        report.free_chunks = len(free)
        if len(owners) != ring.pool_chunks:
            report.fault(f"{len(owners)} chunks free or referenced, pool counter says {ring.pool_chunks}")
        missing = self.pool - set(owners)
        if missing:
            shown = ", ".join(f"{c:#x}" for c in sorted(missing)[:8])
            report.fault(f"{len(missing)} pool chunks neither free nor referenced: {shown}")
