# Base-line loads and retirements under traffic

import os
import random

import cocotb

from model import encoder, pageops
from model.errors import ErrorRegisters
from model.image import ENTRY_BYTES, PACKED, UNPACKED, parse_entry
from tb import Env, EnvConfig
from tb import regs as reg
from tb.env import build_parameters
from tb.upstream import INCR
from test_encodings import base_differing, commit_regions, line_for_code, random_line
from test_policy import bring_up_with_zeroed_table, sweep

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_LINES = 64
MODE_NAMES = {reg.MODE_UNCOMPRESSED: "UNCOMPRESSED", reg.MODE_COMPRESSED: "COMPRESSED", reg.MODE_ADAPTIVE: "ADAPTIVE"}

# Codes that stand for each class of line data
CLASS_CODES = {
    "repeat": encoder.REPEAT,
    "delta": encoder.B8D1,
    "wide": encoder.B8D4,
    "raw": encoder.RAW,
}
CLASS_WEIGHTS = {"zero": 1, "repeat": 1, "delta": 3, "wide": 1, "base": 3, "raw": 1}


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def check(failures):
    assert not failures, "; ".join(failures[:20])


def read_entries(env, pages):
    """Metadata entries of pages from the DRAM image; call after FLUSH."""
    base = env.config.meta_base
    return {page: parse_entry(env.dram.read(base + ENTRY_BYTES * page, ENTRY_BYTES)) for page in pages}


def describe(entry):
    state = "UNPACKED" if entry.state == UNPACKED else "PACKED"
    base = f"base {entry.base_index}" if entry.base_valid else "no base"
    return f"{state}, {entry.chunks} chunks, {base}"


class ClassTraffic:
    """Random full-line bursts, two reads to every write, in which every line keeps its data class.

    A class is zero, repeat (REPEAT), delta (B8D1), wide (B8D4), raw, or base:
    a line within 8 bytes of base_line, so BASE1 while the page holds that
    base. Each write keeps the line's class, so its slot keeps its size.
    """

    def __init__(self, env, rng, pages, base_line=None, ids=64, max_beats=4, weights=None, pool=32):
        self.env = env
        self.rng = rng
        self.pages = list(pages)
        self.base_line = base_line or random_line(rng)
        self.ids = ids
        self.max_beats = max_beats
        weights = weights or CLASS_WEIGHTS
        kinds = list(weights)
        self.classes = {page: rng.choices(kinds, [weights[k] for k in kinds], k=PAGE_LINES) for page in self.pages}
        self.lines = {kind: [line_for_code(rng, code) for _ in range(pool)] for kind, code in CLASS_CODES.items()}
        self.stopped = False
        self.tasks = []
        self.window = None
        self.completed = {"read": 0, "write": 0}
        self.bursts = {"read": 0, "write": 0}

    def data(self, page, line):
        kind = self.classes[page][line]
        if kind == "zero":
            return bytes(LINE_BYTES)
        if kind == "base":
            return base_differing(self.rng, self.base_line, self.rng.randrange(0, 9))
        return self.rng.choice(self.lines[kind])

    async def fill(self, workers=32, beats=4):
        """Write every line of every page once, a few lines per burst."""
        jobs = [(page, first) for page in self.pages for first in range(0, PAGE_LINES, beats)]
        self.rng.shuffle(jobs)

        async def worker(index):
            for page, first in jobs[index::workers]:
                data = b"".join(self.data(page, line) for line in range(first, first + beats))
                await self.env.up.write(line_address(page, first), data, awid=index % self.ids)

        tasks = [cocotb.start_soon(worker(index)) for index in range(workers)]
        for task in tasks:
            await task

    def _count(self, kind, beats):
        cycle = self.env.cycle()
        if self.window is not None and self.window[0] <= cycle <= self.window[1]:
            self.completed[kind] += beats
            self.bursts[kind] += 1

    async def one(self):
        rng = self.rng
        page = rng.choice(self.pages)
        beats = rng.randrange(1, self.max_beats + 1)
        first = rng.randrange(PAGE_LINES - beats + 1)
        ident = rng.randrange(self.ids)
        if rng.random() < 1 / 3:
            data = b"".join(self.data(page, line) for line in range(first, first + beats))
            await self.env.up.write(line_address(page, first), data, awid=ident, burst=INCR)
            self._count("write", beats)
        else:
            await self.env.up.read(line_address(page, first), beats * LINE_BYTES, arid=ident, burst=INCR)
            self._count("read", beats)

    async def worker(self):
        while not self.stopped:
            await self.one()

    def start(self, workers, report_every=5000):
        self.stopped = False
        self.tasks = [cocotb.start_soon(self.worker()) for _ in range(workers)]
        cocotb.start_soon(self.report(report_every))

    async def report(self, step):
        """Log the upstream bursts completed every few thousand cycles while traffic runs."""
        up = self.env.up
        done = up.reads_done + up.writes_done
        while not self.stopped:
            await self.env.cycles(step)
            now = up.reads_done + up.writes_done
            self.env.note(f"traffic: {now - done} bursts completed in {step} cycles")
            done = now

    async def stop(self, limit=60000):
        """Stop issuing and wait for the bursts in flight; a block that does not drain fails the test."""
        self.stopped = True

        if not await self.env.drained(self.tasks, limit):
            raise AssertionError(f"upstream bursts still open {limit} cycles after traffic stopped, the block hangs")
        self.tasks = []


class Commands:
    """Start commands and sample CMD_DONE and CMD_ERROR for several of them at once."""

    def __init__(self, env):
        self.env = env

    async def start(self, bit):
        await self.env.regs.start(bit)

    async def sample(self):
        done = await self.env.regs.read(reg.CMD_DONE)
        error = await self.env.regs.read(reg.CMD_ERROR)
        return done, error

    async def wait(self, bit, timeout=400000, poll=16):
        """True when done, False when refused, None on a time-out."""
        started = self.env.cycle()
        while self.env.cycle() - started < timeout:
            done, error = await self.sample()
            if error >> bit & 1:
                return False
            if done >> bit & 1:
                return True
            await self.env.cycles(poll)
        return None


async def pack_with_base(env, pages, failures, index):
    """Pack every page of the region against its base with PAGE_OP and check the entries."""
    await env.flush()
    for page, entry in read_entries(env, pages).items():
        kind = reg.OP_PACK if entry.state == UNPACKED else reg.OP_REPACK
        await env.regs.page_op(page, kind)
    await env.flush()
    for page, entry in read_entries(env, pages).items():
        if entry.state != PACKED or not entry.base_valid or entry.base_index != index:
            failures.append(f"page {page} is {describe(entry)} after PAGE_OP with base {index} enabled")


@cocotb.test()
async def test_retire_referenced_base_under_traffic(dut):
    """Retire a base that packed pages still reference, in each region mode, while traffic runs on them.

    BASE_RETIRE must not complete until a WALK has repacked or unpacked every
    page that uses the base, and a BASE_LOAD into the retiring entry must be
    refused until then. The entry is at the top of the base-line range.
    """
    rng = random.Random(SEED + 20)
    parameters = build_parameters()
    env = Env(dut, EnvConfig(seed=SEED, page_count=32, pool_count=512, dn_accept_rate=0.85, dn_response_rate=0.9,
                             jitter=8))
    await env.reset()
    await env.bring_up()
    await env.regs.write(reg.HOT_THRESHOLD, 0xFFFF)
    commands = Commands(env)
    failures = []
    index = parameters["BASE_ENTRIES"] - 1
    region_pages = list(range(16))
    traffic = ClassTraffic(env, rng, range(32), weights={"zero": 1, "delta": 2, "base": 4, "raw": 1})

    for mode in (reg.MODE_COMPRESSED, reg.MODE_UNCOMPRESSED, reg.MODE_ADAPTIVE):
        name = MODE_NAMES[mode]
        env.note(f"{name}: loading base {index}")
        base = random_line(rng)
        traffic.base_line = base
        if not await env.base_load(index, base, allow_refusal=True):
            failures.append(f"{name}: BASE_LOAD of entry {index} refused")
            break

        # Pack the region's pages against the base
        await traffic.fill()
        if not await commit_regions(env, {0: (0, len(region_pages), mode, index)}):
            failures.append(f"{name}: REGION_COMMIT refused")
            break
        await pack_with_base(env, region_pages, failures, index)

        # Retire with traffic on every page, and hold off the walk
        traffic.start(48)
        await env.cycles(500)
        env.note(f"{name}: retiring base {index} while pages reference it")
        await env.regs.write(reg.BASE_INDEX, index)
        await commands.start(reg.BASE_RETIRE)
        retire_started = env.cycle()
        await env.cycles(3000)
        done, error = await commands.sample()
        if done >> reg.BASE_RETIRE & 1 or error >> reg.BASE_RETIRE & 1:
            failures.append(f"{name}: BASE_RETIRE ended (done {done >> reg.BASE_RETIRE & 1}, error "
                            f"{error >> reg.BASE_RETIRE & 1}) {env.cycle() - retire_started} cycles after its start, "
                            f"with pages still referencing the base")
        if await env.regs.base_load(index, random_line(rng), allow_refusal=True):
            failures.append(f"{name}: BASE_LOAD into retiring entry {index} was accepted")

        # Walk the region and watch both completion bits
        await env.regs.write(reg.WALK_FIRST, region_pages[0])
        await env.regs.write(reg.WALK_COUNT, len(region_pages))
        await commands.start(reg.WALK)
        walk_started = env.cycle()
        walk_done = None
        retire_done = None
        while env.cycle() - walk_started < 200000 and (walk_done is None or retire_done is None):
            done, error = await commands.sample()
            if error >> reg.WALK & 1:
                failures.append(f"{name}: WALK refused")
                break
            if error >> reg.BASE_RETIRE & 1:
                failures.append(f"{name}: BASE_RETIRE failed")
                break
            if walk_done is None and done >> reg.WALK & 1:
                walk_done = env.cycle()
            if retire_done is None and done >> reg.BASE_RETIRE & 1:
                retire_done = env.cycle()
                if walk_done is None:
                    failures.append(f"{name}: BASE_RETIRE completed before the WALK over its pages")
            await env.cycles(8)
        env.note(f"{name}: WALK done after {None if walk_done is None else walk_done - walk_started} cycles, "
                 f"BASE_RETIRE after {None if retire_done is None else retire_done - walk_started}")
        if walk_done is None or retire_done is None:
            failures.append(f"{name}: WALK done at {walk_done}, BASE_RETIRE done at {retire_done}, "
                            f"not both within 200000 cycles")
            break
        await traffic.stop()

        # Check that no page holds the retired base
        await env.flush()
        for page, entry in read_entries(env, range(env.config.page_count)).items():
            if entry.base_valid and entry.base_index == index:
                failures.append(f"{name}: page {page} is {describe(entry)} after the retirement")
            if mode == reg.MODE_UNCOMPRESSED and page in region_pages and entry.state == PACKED and entry.chunks:
                failures.append(f"{name}: page {page} is {describe(entry)} after the WALK of an UNCOMPRESSED region")
        env.base_lines.pop(index, None)
        await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_bases_regions_and_pool_under_load(dut):
    """Load and retire bases, switch regions between modes and add chunks, all at once under full traffic."""
    rng = random.Random(SEED + 21)
    parameters = build_parameters()
    entries = parameters["BASE_ENTRIES"]
    regions = min(3, parameters["REGIONS"])
    env = Env(dut, EnvConfig(seed=SEED, page_count=64, pool_count=480, ring_entries=1024, dn_accept_rate=0.85,
                             dn_response_rate=0.9, jitter=8))
    await env.reset()
    await env.bring_up()
    commands = Commands(env)
    failures = []
    traffic = ClassTraffic(env, rng, range(64))
    await traffic.fill()
    traffic.start(64)

    # Add chunks in steps while the rest goes on
    pool_next = env.config.pool_base + env.config.pool_count
    pool_steps = 8

    async def add_chunks():
        nonlocal pool_next
        for _ in range(pool_steps):
            await env.cycles(rng.randrange(1500, 4000))
            await env.pool_add(pool_next, 32)
            pool_next += 32

    adder = cocotb.start_soon(add_chunks())

    # Load a base per round, commit regions that use it, retire the last one
    order = [position // 2 if position % 2 == 0 else entries - 1 - position // 2 for position in range(entries)]
    loaded = []
    for round_number in range(6):
        index = order[round_number % entries]
        base = random_line(rng)
        traffic.base_line = base
        if not await env.base_load(index, base, allow_refusal=True):
            failures.append(f"round {round_number}: BASE_LOAD of free entry {index} refused")
            break
        loaded.append(index)

        # Retire the previous base while pages still use it
        old = loaded.pop(0) if len(loaded) > 1 else None
        if old is not None:
            await env.regs.write(reg.BASE_INDEX, old)
            await commands.start(reg.BASE_RETIRE)
        table = {}
        for region in range(regions):
            mode = rng.choice(list(MODE_NAMES))
            table[region] = (16 * region, 16, mode, index if rng.random() < 0.8 else None)
        env.note(f"round {round_number}: base {index}, regions "
                 + ", ".join(f"{MODE_NAMES[mode]} base {base_index}" for _, _, mode, base_index in table.values()))
        if not await commit_regions(env, table):
            failures.append(f"round {round_number}: REGION_COMMIT refused")
            break

        # Drain the retiring base with a walk over every page
        if old is not None:
            await env.regs.write(reg.WALK_FIRST, 0)
            await env.regs.write(reg.WALK_COUNT, env.config.page_count)
            walk = await env.regs.command(reg.WALK, timeout=400000, allow_refusal=True)
            retire = await commands.wait(reg.BASE_RETIRE, timeout=100000)
            env.note(f"round {round_number}: WALK {'done' if walk else 'refused'}, BASE_RETIRE of {old} {retire}")
            if not walk:
                failures.append(f"round {round_number}: WALK refused")
            if not retire:
                failures.append(f"round {round_number}: BASE_RETIRE of entry {old} "
                                f"{'refused' if retire is False else 'not complete'} after the WALK")
                break
            env.base_lines.pop(old, None)

    await adder
    await traffic.stop()
    await env.cycles(2000)

    # Check the image with the bases still loaded
    await env.flush()
    for page, entry in read_entries(env, range(env.config.page_count)).items():
        if entry.base_valid and entry.base_index not in env.base_lines:
            failures.append(f"page {page} is {describe(entry)}, a base that is not loaded")
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_base_entries_at_range_ends(dut):
    """Load every base entry, refuse loads into used entries and INIT while any is loaded, and pack against the last entry."""
    rng = random.Random(SEED + 22)
    entries = build_parameters()["BASE_ENTRIES"]
    env = Env(dut, EnvConfig(seed=SEED, page_count=8, pool_count=64))
    await env.reset()
    await env.bring_up()
    failures = []
    bases = {}

    # Fill every entry, then try each end again
    env.note(f"loading all {entries} base entries")
    for index in range(entries):
        bases[index] = random_line(rng)
        if not await env.base_load(index, bases[index], allow_refusal=True):
            failures.append(f"BASE_LOAD of free entry {index} refused")
    for index in (0, entries - 1):
        if await env.regs.base_load(index, random_line(rng), allow_refusal=True):
            failures.append(f"BASE_LOAD into loaded entry {index} accepted")
            bases[index] = None
    check(failures)

    # Pack a page against the last entry and one against the first
    for page, index in ((1, entries - 1), (2, 0)):
        for line in range(PAGE_LINES):
            data = base_differing(rng, bases[index], rng.randrange(0, 30)) if line % 4 else bytes(LINE_BYTES)
            await env.up.write(line_address(page, line), data)
    if not await commit_regions(env, {0: (1, 1, reg.MODE_COMPRESSED, entries - 1), 1: (2, 1, reg.MODE_COMPRESSED, 0)}):
        failures.append("REGION_COMMIT refused")
    await env.flush()
    for page, index in ((1, entries - 1), (2, 0)):
        entry = read_entries(env, [page])[page]
        if not entry.base_valid or entry.base_index != index:
            failures.append(f"page {page} is {describe(entry)} in a COMPRESSED region with base {index}")
    report = await env.check_image()
    if not any(report.code_counts.get(code) for code in (encoder.BASE1, encoder.BASE2, encoder.BASE3)):
        failures.append("no BASE code in the image of pages packed against a base")

    # Try INIT while bases are loaded
    await env.enable(False)
    if await env.regs.init(7, 1, allow_refusal=True):
        failures.append(f"INIT accepted with {entries} base lines loaded")
    await env.enable(True)

    # Retire an unused entry, which completes without a walk, and load it again
    middle = entries // 2
    if not await env.regs.base_retire(middle, allow_refusal=True, timeout=50000):
        failures.append(f"BASE_RETIRE of unreferenced entry {middle} refused")
    env.base_lines.pop(middle, None)
    if not await env.base_load(middle, random_line(rng), allow_refusal=True):
        failures.append(f"BASE_LOAD into retired entry {middle} refused")

    # Retire the entries in use after emptying their regions, then every other one
    if not await commit_regions(env, {}):
        failures.append("REGION_COMMIT of an empty table refused")
    for index in range(entries):
        await env.regs.write(reg.BASE_INDEX, index)
        await env.regs.start(reg.BASE_RETIRE)
        await env.regs.write(reg.WALK_FIRST, 0)
        await env.regs.write(reg.WALK_COUNT, env.config.page_count)
        if index in (0, entries - 1):
            await env.regs.command(reg.WALK, allow_refusal=True)
        if not await env.regs.wait(reg.BASE_RETIRE, timeout=50000):
            failures.append(f"BASE_RETIRE of entry {index} refused")
        env.base_lines.pop(index, None)
    await env.flush()
    for page, entry in read_entries(env, range(env.config.page_count)).items():
        if entry.base_valid:
            failures.append(f"page {page} is {describe(entry)} after every base retired")
    await env.check_image()

    # Run INIT with no base loaded
    await env.enable(False)
    if not await env.regs.init(7, 1, allow_refusal=True):
        failures.append("INIT refused with no base line loaded")
    env.memory.init_pages(7, 1)
    await env.enable(True)
    env.finish()
    check(failures)


@cocotb.test()
async def test_retire_with_unreadable_page(dut):
    """Design review row 25: BASE_RETIRE waits for a page whose entry cannot be read, and completes once a WALK rewrites it.

    The WALK that meets the page while its fill fails ends with CMD_ERROR,
    and other commands go on meanwhile.
    """
    rng = random.Random(SEED + 23)
    entries = build_parameters()["META_ENTRIES"]
    sweep_first = 16
    env = Env(dut, EnvConfig(seed=SEED, page_count=sweep_first + 2 * entries, pool_count=128))
    await env.reset()
    await bring_up_with_zeroed_table(env, sweep_first)
    commands = Commands(env)
    failures = []
    index = 3
    unreadable, readable, other = 5, 6, 2
    walked = [unreadable, readable]
    entry_address = env.config.meta_base + ENTRY_BYTES * unreadable

    # Two pages packed against the base by a compressed region's walk, and one page outside it
    base = random_line(rng)
    if not await env.base_load(index, base, allow_refusal=True):
        check([f"BASE_LOAD of entry {index} refused"])
    for page in (other, unreadable, readable):
        for line in range(0, PAGE_LINES, 2):
            await env.up.write(line_address(page, line), base_differing(rng, base, rng.randrange(0, 8)))
    if not await commit_regions(env, {0: (unreadable, len(walked), reg.MODE_COMPRESSED, index)}):
        failures.append("REGION_COMMIT refused")
    await env.flush()
    found = read_entries(env, walked)
    env.note("before the retirement: " + ", ".join(f"page {p} {describe(e)}" for p, e in found.items()))
    for page, entry in found.items():
        if entry.state != PACKED or not entry.base_valid or entry.base_index != index:
            failures.append(f"page {page} is {describe(entry)} after the walk of its region with base {index}")
    check(failures)
    image = env.dram.read(entry_address, ENTRY_BYTES)

    # Push the entries out of the metadata cache, then fail every fill of one of them
    await sweep(env, range(sweep_first, sweep_first + 2 * entries))
    env.dram.fail_always("read", entry_address)
    env.memory.fail_fills(unreadable)
    await env.regs.clear_errors()
    await env.regs.probe(reg.ERR_COUNT, 0)
    errors = ErrorRegisters()
    mark = len(env.dram.error_log)

    # The retirement waits while both pages hold the base
    await env.regs.write(reg.BASE_INDEX, index)
    await commands.start(reg.BASE_RETIRE)
    await env.cycles(2000)
    done, error = await commands.sample()
    if (done | error) >> reg.BASE_RETIRE & 1:
        failures.append(f"BASE_RETIRE ended (done {done >> reg.BASE_RETIRE & 1}) while two pages held the base")

    # A WALK over both pages rewrites the readable one and ends with CMD_ERROR
    pages = {page: pageops.Page(PACKED, entry.chunks, base=index, base_retiring=True) for page, entry in found.items()}
    expected, states = pageops.walk(unreadable, len(walked), env.config.page_count,
                                    lambda page: (pageops.COMPRESSED, None), pages, refused={unreadable})
    await env.regs.write(reg.WALK_FIRST, unreadable)
    await env.regs.write(reg.WALK_COUNT, len(walked))
    await commands.start(reg.WALK)
    walk = {True: "done", False: "error", None: "time-out"}[await commands.wait(reg.WALK, timeout=100000)]
    env.note(f"WALK with page {unreadable} unreadable: {walk}, expected {expected}")
    if walk != expected:
        failures.append(f"WALK over pages {unreadable} and {readable} with page {unreadable} unreadable ended {walk}, "
                        f"expected {expected}")

    # The retirement still waits, and later commands on other pages complete
    await env.cycles(2000)
    done, error = await commands.sample()
    if (done | error) >> reg.BASE_RETIRE & 1:
        failures.append(f"BASE_RETIRE ended (done {done >> reg.BASE_RETIRE & 1}) while page {unreadable} "
                        f"could not be read and still held the base")
    if not await env.regs.page_op(other, reg.OP_REPACK, allow_refusal=True):
        failures.append(f"PAGE_OP REPACK of page {other} did not complete while the retirement waited")
    if await env.regs.base_load(index, random_line(rng), allow_refusal=True):
        failures.append(f"BASE_LOAD into retiring entry {index} was accepted")
    await env.flush()
    now = read_entries(env, walked)
    env.note("while the retirement waits: " + ", ".join(f"page {p} {describe(e)}" for p, e in now.items()))
    if now[readable].base_valid and now[readable].base_index == index:
        failures.append(f"page {readable} is {describe(now[readable])} after a WALK over its retiring base")
    if now[readable].state != states[readable]:
        failures.append(f"page {readable} is {describe(now[readable])} after the WALK")
    if env.dram.read(entry_address, ENTRY_BYTES) != image:
        failures.append(f"page {unreadable}'s entry in DRAM changed while it could not be read")

    # Once the fill works, a WALK rewrites the page and the retirement completes
    env.dram.clear_errors("read", entry_address)
    env.memory.fail_fills(unreadable, False)
    fills = [entry for entry in env.dram.error_log[mark:] if entry[2] == entry_address]
    for entry in env.dram.error_log[mark:]:
        errors.report([(reg.ERR_FILL, entry[2])])
    status, address, count = await env.regs.error_registers()
    env.note(f"{len(fills)} failed fills: ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count}")
    if not fills:
        failures.append(f"no fill of page {unreadable}'s entry failed, so the WALK did not meet the error")
    failures += errors.check(status, address, count)
    await env.regs.clear_errors()
    await env.regs.write(reg.WALK_FIRST, unreadable)
    await env.regs.write(reg.WALK_COUNT, len(walked))
    await commands.start(reg.WALK)
    walk = await commands.wait(reg.WALK, timeout=100000)
    retired = await commands.wait(reg.BASE_RETIRE, timeout=50000)
    env.note(f"WALK once the fill works: done {walk}; BASE_RETIRE done {retired}")
    if walk is not True:
        failures.append(f"WALK once the fill works ended done={walk}")
    if retired is not True:
        failures.append(f"BASE_RETIRE ended done={retired} after the WALK that rewrote page {unreadable}")
    env.base_lines.pop(index, None)
    await env.flush()
    for page, entry in read_entries(env, walked).items():
        if entry.base_valid and entry.base_index == index or entry.state != PACKED:
            failures.append(f"page {page} is {describe(entry)} after the retirement")
    for page in (other, unreadable, readable):
        await env.up.read(line_address(page, 0), PAGE_BYTES, arid=page)
    await env.check_image()
    env.finish()
    check(failures)
