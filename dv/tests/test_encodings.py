# Line encodings in the DRAM image

import os
import random

import cocotb

from model import encoder
from model.image import ENTRY_BYTES, PACKED, UNPACKED, parse_entry
from model.placement import PagePlacement
from tb import Env, EnvConfig
from tb import regs as reg
from tb.env import build_parameters

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_LINES = 64

PLAIN_CODES = [
    encoder.ZERO,
    encoder.REPEAT,
    encoder.B8D1,
    encoder.B8D2,
    encoder.B8D4,
    encoder.B4D1,
    encoder.B4D2,
    encoder.B2D1,
    encoder.RAW,
]
BASE_CODES = [encoder.BASE1, encoder.BASE2, encoder.BASE3]

# Differing bytes that each BASE code covers
BASE_DIFFERENCES = {encoder.BASE1: (0, 8), encoder.BASE2: (9, 24), encoder.BASE3: (25, 40)}

# Byte counts a line may differ from its base in, at the edges of the codes
EDGE_DIFFERENCES = [0, 8, 24, 40, 41]


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def check(failures):
    assert not failures, "; ".join(failures[:20])


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))


def base_differing(rng, base, count):
    """The base line with count bytes changed at random positions."""
    line = bytearray(base)
    for index in rng.sample(range(LINE_BYTES), count):
        line[index] ^= rng.randrange(1, 256)
    return bytes(line)


def _delta_candidate(rng, width, delta_width):
    bits = 8 * width
    modulus = 1 << bits
    base = rng.getrandbits(bits) | 1 << (bits - 1)
    low = 0 if delta_width == 1 else 1 << (8 * (delta_width // 2) - 1)
    high = (1 << (8 * delta_width - 1)) - 1
    elements = [base]
    for _ in range(LINE_BYTES // width - 1):
        if rng.random() < 0.25:
            value = rng.randrange(-(1 << (8 * delta_width - 1)), 1 << (8 * delta_width - 1)) % modulus
        else:
            magnitude = rng.randrange(low, high + 1)
            value = (base + (magnitude if rng.random() < 0.5 else -magnitude)) % modulus
        elements.append(value)
    return b"".join(value.to_bytes(width, "little") for value in elements)


def _candidate(rng, code, base):
    if code == encoder.ZERO:
        return bytes(LINE_BYTES)
    if code == encoder.REPEAT:
        return random_line(rng)[:8] * 8
    if code in encoder.BASE_DELTA:
        return _delta_candidate(rng, *encoder.BASE_DELTA[code])
    if code in BASE_DIFFERENCES:
        low, high = BASE_DIFFERENCES[code]
        return base_differing(rng, base, rng.randrange(low, high + 1))
    return random_line(rng)


def line_for_code(rng, code, base=None):
    """Random line that the compressor codes as code, against base when given."""
    for _ in range(2000):
        line = _candidate(rng, code, base)
        if encoder.choose(line, base, encoder.ALL_CODES) == code:
            return line
    raise ValueError(f"no line found for {encoder.name(code)}")


def packed_placement(codes):
    """Entry prediction of a page packed from scratch, lines placed in line order."""
    placement = PagePlacement()
    for line, code in enumerate(codes):
        placement.write(line, code)
    return placement


class PageBook:
    """Predicted entries and bases of the pages a test writes."""

    def __init__(self, env):
        self.env = env
        self.pages = {}
        self.bases = {}

    def placement(self, page):
        return self.pages.setdefault(page, PagePlacement())

    def base_line(self, page):
        index = self.bases.get(page)
        return None if index is None else self.env.base_lines[index]

    def code(self, page, line):
        data = self.env.memory.final_state(line_address(page, line))
        return encoder.choose(data, self.base_line(page), self.env.config.codes)

    async def write(self, page, line, data, ident=0):
        """Write one full line and place its code as a foreground write does."""
        response = await self.env.up.write(line_address(page, line), data, awid=ident)
        if self.placement(page).write(line, self.code(page, line)) == "unpacked":
            self.bases.pop(page, None)
        return response

    def repacked(self, page, base_index=None):
        """Predict a PACK or REPACK of the page with a base entry or none."""
        self.bases.pop(page, None)
        if base_index is not None:
            self.bases[page] = base_index
        codes = [self.code(page, line) for line in range(PAGE_LINES)]
        self.pages[page] = packed_placement(codes)
        if self.pages[page].chunks == 0:
            self.bases.pop(page, None)

    def unpacked(self, page):
        self.placement(page).unpack()
        self.bases.pop(page, None)

    async def page_op(self, page, kind, base_index=None):
        """Run PAGE_OP and predict it; an operation the page state makes meaningless changes nothing."""
        await self.env.regs.page_op(page, kind)
        state = self.placement(page).state
        if kind == reg.OP_UNPACK and state == PACKED:
            self.unpacked(page)
        elif (kind == reg.OP_PACK and state == UNPACKED) or (kind == reg.OP_REPACK and state == PACKED):
            self.repacked(page, base_index)

    def check_entries(self, failures):
        """Compare every predicted page with its entry in the DRAM image; call after FLUSH."""
        config = self.env.config
        for page, placement in sorted(self.pages.items()):
            raw = self.env.dram.read(config.meta_base + ENTRY_BYTES * page, ENTRY_BYTES)
            entry = parse_entry(raw)
            for text in placement.differences(entry)[:6]:
                failures.append(f"page {page} entry: {text}")
            base = self.bases.get(page) if placement.state == PACKED else None
            held = entry.base_index if entry.base_valid else None
            if held != base:
                failures.append(f"page {page} entry: base {held}, expected {base}")


async def read_pages(env, pages, workers=16):
    """Read every line of the pages back, a page per burst."""
    pages = list(pages)

    async def worker(index):
        for page in pages[index::workers]:
            await env.up.read(line_address(page, 0), PAGE_BYTES, arid=index)

    tasks = [cocotb.start_soon(worker(index)) for index in range(min(workers, len(pages)))]
    for task in tasks:
        await task


async def commit_regions(env, regions):
    """Write the shadow regions given as {index: (first, count, mode, base index or None)} and commit them."""
    for index in range(build_parameters()["REGIONS"]):
        first, count, mode, base = regions.get(index, (0, 0, reg.MODE_UNCOMPRESSED, None))
        await env.regs.write_region(index, first, count, mode, base_index=base or 0, base_enable=base is not None)
    started = env.cycle()
    done = await env.regs.command(reg.REGION_COMMIT, timeout=400000, allow_refusal=True)
    env.note(f"REGION_COMMIT {'completed' if done else 'refused'} after {env.cycle() - started} cycles")
    return done


def check_codes_seen(report, codes, failures, step):
    missing = [encoder.name(code) for code in codes if not report.code_counts.get(code)]
    if missing:
        failures.append(f"{step}: no line of {', '.join(missing)} in the image")


@cocotb.test()
async def test_every_plain_code(dut):
    """Foreground writes of lines chosen for each code without a base, then UNPACK and PACK, each checked byte by byte in the image."""
    rng = random.Random(SEED)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, pool_count=256, dn_accept_rate=0.9, dn_response_rate=0.9))
    await env.reset()
    await env.bring_up()
    book = PageBook(env)
    failures = []
    pages = list(range(8))

    # Write every code into each page, in a different order per page
    env.note("writing lines of every code")

    async def fill(page):
        order = [PLAIN_CODES[(page + line) % len(PLAIN_CODES)] for line in range(PAGE_LINES)]
        for line, code in enumerate(order):
            await book.write(page, line, line_for_code(rng, code), ident=page)

    tasks = [cocotb.start_soon(fill(page)) for page in pages]
    for task in tasks:
        await task

    # Rewrite some lines with other codes so slots shrink and move
    env.note("rewriting lines with other codes")

    async def rewrite(page):
        for _ in range(24):
            line = rng.randrange(PAGE_LINES)
            await book.write(page, line, line_for_code(rng, rng.choice(PLAIN_CODES)), ident=page)

    tasks = [cocotb.start_soon(rewrite(page)) for page in pages]
    for task in tasks:
        await task
    await read_pages(env, pages)

    # Check the foreground placement
    await env.flush()
    book.check_entries(failures)
    report = await env.check_image()
    check_codes_seen(report, PLAIN_CODES, failures, "after foreground writes")

    # Unpack half the pages and pack them again
    env.note("unpacking and packing pages 0 to 3")
    for page in pages[:4]:
        await book.page_op(page, reg.OP_UNPACK)
    await read_pages(env, pages[:4])
    await env.flush()
    book.check_entries(failures)
    await env.check_image()
    for page in pages[:4]:
        await book.page_op(page, reg.OP_PACK)
    for page in pages[4:]:
        await book.page_op(page, reg.OP_REPACK)
    await read_pages(env, pages)

    # Check the packed pages
    await env.flush()
    book.check_entries(failures)
    report = await env.check_image()
    check_codes_seen(report, PLAIN_CODES, failures, "after PACK and REPACK")
    env.finish()
    check(failures)


@cocotb.test()
async def test_base_codes(dut):
    """Pages packed against base lines at both ends of the base entries, then lines that differ from the base in 0 to 41 bytes."""
    rng = random.Random(SEED + 1)
    parameters = build_parameters()
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, pool_count=256, dn_accept_rate=0.9, dn_response_rate=0.9))
    await env.reset()
    await env.bring_up()
    book = PageBook(env)
    failures = []
    indices = [parameters["BASE_ENTRIES"] - 1, 0]
    groups = [list(range(0, 4)), list(range(4, 8))]
    pages = groups[0] + groups[1]

    # Give every page data, so it holds chunks
    env.note("writing plain lines")

    async def fill(page):
        for line in range(16):
            await book.write(page, line, line_for_code(rng, rng.choice(PLAIN_CODES[1:])), ident=page)

    tasks = [cocotb.start_soon(fill(page)) for page in pages]
    for task in tasks:
        await task

    # Load two bases and pack each group against its own
    bases = {}
    for index in indices:
        bases[index] = random_line(rng)
        if not await env.base_load(index, bases[index], allow_refusal=True):
            failures.append(f"BASE_LOAD of entry {index} refused")
    check(failures)
    regions = {number: (group[0], len(group), reg.MODE_COMPRESSED, index)
               for number, (group, index) in enumerate(zip(groups, indices))}
    if not await commit_regions(env, regions):
        failures.append("REGION_COMMIT refused")
    check(failures)
    for group, index in zip(groups, indices):
        for page in group:
            book.repacked(page, index)
    await env.flush()
    book.check_entries(failures)
    await env.check_image()

    # Write lines near the base, at the edges of each BASE code and inside
    env.note("writing lines that differ from the base")

    async def near_base(page, index):
        counts = EDGE_DIFFERENCES * 4 + [rng.randrange(0, 45) for _ in range(28)]
        rng.shuffle(counts)
        for line, count in zip(range(16, PAGE_LINES), counts):
            await book.write(page, line, base_differing(rng, bases[index], count), ident=page)
        for line in rng.sample(range(16, PAGE_LINES), 8):
            await book.write(page, line, base_differing(rng, bases[index], rng.choice(EDGE_DIFFERENCES)), ident=page)

    tasks = [cocotb.start_soon(near_base(page, index)) for group, index in zip(groups, indices) for page in group]
    for task in tasks:
        await task
    await read_pages(env, pages)
    await env.flush()
    book.check_entries(failures)
    report = await env.check_image()
    check_codes_seen(report, BASE_CODES + [encoder.RAW], failures, "after writes near the base")

    # Repack every page against its base
    env.note("repacking every page")
    for group, index in zip(groups, indices):
        for page in group:
            await book.page_op(page, reg.OP_REPACK, index)
    await read_pages(env, pages)
    await env.flush()
    book.check_entries(failures)
    report = await env.check_image()
    check_codes_seen(report, BASE_CODES, failures, "after REPACK")
    env.finish()
    check(failures)
