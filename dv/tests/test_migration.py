# Region commits under traffic and the migration target

import os
import random

import cocotb
from cocotb.triggers import RisingEdge, SimTimeoutError, with_timeout

from model import encoder
from model.flatmem import POISONED, _Version
from model.image import PACKED, UNPACKED, parse_entry
from tb import Env, EnvConfig
from tb import regs as reg
from tb.env import build_parameters
from tb.upstream import FIXED, INCR, WRAP

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_LINES = 64
ENTRY_BYTES = 128
MODE_NAMES = {reg.MODE_UNCOMPRESSED: "UNCOMPRESSED", reg.MODE_COMPRESSED: "COMPRESSED", reg.MODE_ADAPTIVE: "ADAPTIVE"}

# Migration target of the specification
SWITCH_PAGES = 64
SWITCH_CYCLE_LIMIT = 40000
SWITCH_FOREGROUND_RATE = 0.6


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))


def delta_line(rng):
    """A line of eight 8-byte values near a random base, which packs into a 2-granule slot."""
    while True:
        base = rng.getrandbits(64)
        values = [base] + [(base + rng.randrange(-100, 101)) % (1 << 64) for _ in range(7)]
        line = b"".join(value.to_bytes(8, "little") for value in values)
        if encoder.slot_granules(encoder.choose(line)) == 2:
            return line


def class_line(rng, kind):
    """New data of a line's class: None for zero, "delta" or "raw"."""
    if kind is None:
        return bytes(LINE_BYTES)
    if kind == "delta":
        return delta_line(rng)
    return random_line(rng)


def check(failures):
    assert not failures, "; ".join(failures)


def state_name(entry):
    return "UNPACKED" if entry.state == UNPACKED else "PACKED"


def describe(entry):
    return f"{state_name(entry)}, {entry.chunks} chunks, bump {entry.bump}, dead {entry.dead}"


async def started(dut, **options):
    env = Env(dut, EnvConfig(seed=SEED, **options))
    await env.reset()
    await env.bring_up()
    return env


def mark_poison(env, address):
    """Record in the flat memory that a page operation left a line POISON."""
    memory = env.memory
    line = memory._line(address - address % LINE_BYTES)
    stamp = memory._stamp()
    line.versions.append(_Version(POISONED, stamp, stamp))


def read_entries(env, pages):
    """Metadata entries of pages from the DRAM image; call after FLUSH."""
    base = env.config.meta_base
    return {page: parse_entry(env.dram.read(base + ENTRY_BYTES * page, ENTRY_BYTES)) for page in pages}


async def operation_counts(env):
    return tuple([await env.regs.counter(index) for index in (reg.UNPACK, reg.PACK, reg.REPACK)])


async def settle(env, quiet=2000, limit=200000):
    """Wait until the upstream master is idle and no page operation has completed for a while."""
    try:
        await with_timeout(env.up.wait_idle(), limit * env.config.period_ns, "ns")
    except SimTimeoutError:
        raise AssertionError(f"upstream bursts still open after {limit} cycles, the block hangs") from None
    waited = 0
    last = await operation_counts(env)
    while True:
        await env.cycles(quiet)
        waited += quiet
        now = await operation_counts(env)
        if now == last:
            return now
        if waited >= limit:
            env.fault(f"page operations still completing after {limit} cycles ({now})")
            return now
        last = now


async def flush_entries(env, pages):
    await env.flush()
    return read_entries(env, pages)


async def write_regions(env, regions):
    """Write shadow regions given as {index: (first, count, mode)}; the others are cleared."""
    for index in range(build_parameters()["REGIONS"]):
        first, count, mode = regions.get(index, (0, 0, reg.MODE_UNCOMPRESSED))
        await env.regs.write_region(index, first, count, mode)


class CommandTimer:
    """Start a command and poll its completion bits, noting the cycle they were first seen."""

    def __init__(self, env, bit):
        self.env = env
        self.bit = bit
        self.started = None
        self.finished = None
        self.done = None

    async def start(self):
        await self.env.regs.start(self.bit)
        self.started = self.env.cycle()

    async def wait(self, timeout=400000, poll=8):
        regs = self.env.regs
        while True:
            done = await regs.read(reg.CMD_DONE)
            error = await regs.read(reg.CMD_ERROR)
            if error >> self.bit & 1:
                self.done = False
                break
            if done >> self.bit & 1:
                self.done = True
                break
            if self.env.cycle() - self.started >= timeout:
                self.done = None
                break
            await self.env.cycles(poll)
        self.finished = self.env.cycle()
        return self.done

    @property
    def cycles(self):
        return self.finished - self.started


async def commit(env, regions, timeout=400000):
    """Write the shadow regions, run REGION_COMMIT and return its timer."""
    await write_regions(env, regions)
    timer = CommandTimer(env, reg.REGION_COMMIT)
    await timer.start()
    await timer.wait(timeout)
    return timer


class UpstreamMeter:
    """Count upstream R and W beats taken, which are line operations for 64-byte beats."""

    def __init__(self, env):
        self.env = env
        self.reads = 0
        self.writes = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(self.env.clock)
        while True:
            await edge
            if _high(dut.o_up_rvalid) and _high(dut.i_up_rready):
                self.reads += 1
            if _high(dut.i_up_wvalid) and _high(dut.o_up_wready):
                self.writes += 1

    @property
    def lines(self):
        return self.reads + self.writes


class Traffic:
    """Full-line random bursts on a set of pages, two reads to every write, until stopped.

    Writes go to write_lines only. zero_share of the written lines are zero,
    and classes, when given, fix each line's data class instead (see class_line).
    """

    def __init__(self, env, rng, pages, write_lines=range(PAGE_LINES), zero_share=0.25, partial_share=0.0,
                 max_beats=8, classes=None, ids=16, narrow_share=0.0):
        self.env = env
        self.rng = rng
        self.pages = list(pages)
        self.write_lines = list(write_lines)
        self.zero_share = zero_share
        self.partial_share = partial_share
        self.max_beats = max_beats
        self.classes = classes
        self.ids = ids
        self.narrow_share = narrow_share
        self.stopped = False
        self.tasks = []
        self.issued = {"read": 0, "write": 0}
        self.growing = {}
        self.maybe_small = {}
        self.data_in_flight = {}

    def line_data(self, page, line):
        if self.classes is not None:
            return class_line(self.rng, self.classes[page][line])
        if self.rng.random() < self.zero_share:
            return bytes(LINE_BYTES)
        return random_line(self.rng)

    def clear_counts(self):
        self.growing = {}

    def mark_data(self, pages, lines):
        """Note lines known to hold RAW data, so their first RAW write is not counted as growing."""
        for page in pages:
            for line in lines:
                self.maybe_small[(page, line)] = False

    def record_write(self, page, lines, data, full=True):
        """Count writes that may grow a line of a packed page.

        A full write of random data is RAW. It grows the line when the line
        may hold a smaller slot, which any zero, partial or narrow write can
        leave. Such a write also counts the RAW writes still in flight on its
        line, since the block may order them after it.
        """
        for index, line in enumerate(lines):
            key = (page, line)
            beat = data[LINE_BYTES * index:LINE_BYTES * (index + 1)]
            if full and encoder.choose(beat) == encoder.RAW:
                if self.maybe_small.get(key, True):
                    self.growing[page] = self.growing.get(page, 0) + 1
                self.maybe_small[key] = False
                self.data_in_flight[key] = self.data_in_flight.get(key, 0) + 1
            else:
                grows = 0 if full and not any(beat) else 1
                self.growing[page] = self.growing.get(page, 0) + self.data_in_flight.get(key, 0) + grows
                self.maybe_small[key] = True

    def retire_write(self, page, lines, data, full=True):
        for index, line in enumerate(lines):
            key = (page, line)
            if full and encoder.choose(data[LINE_BYTES * index:LINE_BYTES * (index + 1)]) == encoder.RAW:
                self.data_in_flight[key] -= 1

    async def one(self):
        rng = self.rng
        page = rng.choice(self.pages)
        ident = rng.randrange(self.ids)
        beats = rng.randrange(1, self.max_beats + 1)
        write = rng.random() < 1 / 3
        narrow = rng.random() < self.narrow_share
        if write and narrow:
            await self.narrow_write(page, ident)
        elif write:
            first = rng.choice(self.write_lines)
            lines = [line for line in range(first, first + beats) if line in self.write_lines]
            lines = lines[:next((i for i in range(1, len(lines)) if lines[i] != lines[i - 1] + 1), len(lines))]
            data = b"".join(self.line_data(page, line) for line in lines)
            strobes = None
            if rng.random() < self.partial_share:
                strobes = [rng.getrandbits(64) | 1 for _ in lines]
            self.issued["write"] += 1
            self.record_write(page, lines, data, full=strobes is None)
            await self.env.up.write(line_address(page, lines[0]), data, awid=ident, burst=INCR, strobes=strobes)
            self.retire_write(page, lines, data, full=strobes is None)
        elif narrow:
            await self.narrow_read(page, ident)
        else:
            first = rng.randrange(PAGE_LINES - beats + 1)
            self.issued["read"] += 1
            await self.env.up.read(line_address(page, first), beats * LINE_BYTES, arid=ident, burst=INCR)

    async def narrow_write(self, page, ident):
        """Write a few bytes of one line with a narrow INCR burst."""
        rng = self.rng
        line = rng.choice(self.write_lines)
        size = rng.randrange(6)
        width = 1 << size
        beats = rng.randrange(1, min(4, LINE_BYTES // width) + 1)
        offset = rng.randrange(LINE_BYTES // width - beats + 1) * width
        data = bytes(rng.randrange(1, 256) for _ in range(beats * width))
        self.issued["write"] += 1
        self.record_write(page, [line], bytes(LINE_BYTES), full=False)
        await self.env.up.write(line_address(page, line) + offset, data, awid=ident, burst=INCR, size=size)

    async def narrow_read(self, page, ident):
        """Read with a WRAP, FIXED or narrow INCR burst inside the page."""
        rng = self.rng
        size = rng.randrange(7)
        width = 1 << size
        kind = rng.choice((INCR, WRAP, FIXED))
        beats = rng.choice((2, 4, 8, 16)) if kind == WRAP else rng.randrange(1, 9)
        length = beats * width
        offset = rng.randrange((PAGE_BYTES - length) // width + 1) * width
        if kind == WRAP:
            offset = offset // length * length + rng.randrange(beats) * width
        self.issued["read"] += 1
        await self.env.up.read(line_address(page, 0) + offset, length, arid=ident, burst=kind, size=size)

    async def worker(self):
        while not self.stopped:
            await self.one()

    def start(self, workers):
        self.stopped = False
        self.tasks = [cocotb.start_soon(self.worker()) for _ in range(workers)]

    async def stop(self, failures=(), limit=50000):
        """Stop issuing and wait for the bursts in flight; a block that does not drain ends the test."""
        self.stopped = True

        if not await self.env.drained(self.tasks, limit):
            raise AssertionError("; ".join(list(failures) + [f"upstream bursts still open {limit} cycles after "
                                                             f"traffic stopped, the block hangs"]))
        self.tasks = []


async def report_progress(env, meter, timer, step=5000):
    """Log the foreground rate every few thousand cycles while a command runs."""
    lines = meter.lines
    while timer.finished is None:
        await env.cycles(step)
        env.note(f"{env.cycle() - timer.started} cycles into the command, "
                 f"foreground {(meter.lines - lines) / step:.3f} lines per cycle")
        lines = meter.lines


def state_faults(entries, mode, excused=()):
    """Pages whose state misses the region's target after a commit."""
    faults = []
    for page, entry in entries.items():
        if mode == reg.MODE_COMPRESSED and entry.state != PACKED and page not in excused:
            faults.append(f"page {page} is {describe(entry)} in a COMPRESSED region")
        if mode == reg.MODE_UNCOMPRESSED and entry.state == PACKED and entry.chunks:
            faults.append(f"page {page} is {describe(entry)} in an UNCOMPRESSED region")
    return faults


async def fill_pages(env, rng, pages, lines, classes=None, batch=16):
    """Write lines of pages with random data or their class, a batch of bursts at a time."""
    jobs = []
    for page in pages:
        for line in lines:
            kind = "raw" if classes is None else classes[page][line]
            if kind is not None:
                jobs.append((page, line, kind))
    for first in range(0, len(jobs), batch):
        tasks = [cocotb.start_soon(env.up.write(line_address(page, line), class_line(rng, kind), awid=index % 16))
                 for index, (page, line, kind) in enumerate(jobs[first:first + batch])]
        for task in tasks:
            await task


@cocotb.test()
async def test_mode_switch_pairs(dut):
    """Switch one region between every pair of modes under random traffic and check each page after the completion bit."""
    rng = random.Random(SEED)
    pages = 32
    env = await started(dut, page_count=pages, pool_count=480, latency=80, jitter=8, dn_accept_rate=0.85,
                        dn_response_rate=0.85)
    env.up.set_backpressure(random.Random(SEED + 1), 0.9)
    failures = []

    # Traffic writes lines 0 to 23; line 63 keeps data, so every page holds a chunk
    write_lines = range(24)
    await fill_pages(env, rng, range(pages), list(write_lines) + [63])
    env.note(f"filled {pages} pages")

    # Visit every ordered pair of modes
    sequence = [reg.MODE_UNCOMPRESSED, reg.MODE_COMPRESSED, reg.MODE_ADAPTIVE, reg.MODE_UNCOMPRESSED,
                reg.MODE_ADAPTIVE, reg.MODE_COMPRESSED, reg.MODE_UNCOMPRESSED]
    traffic = Traffic(env, rng, range(pages), write_lines=write_lines, zero_share=0.2, partial_share=0.1,
                      narrow_share=0.1)
    traffic.mark_data(range(pages), write_lines)
    previous = None
    for mode in sequence:
        name = MODE_NAMES[mode]
        step = f"{MODE_NAMES[previous]} to {name}" if previous is not None else f"no region to {name}"
        traffic.clear_counts()
        traffic.start(24)
        await env.cycles(300)
        before = await operation_counts(env)
        timer = await commit(env, {0: (0, pages, mode)}, timeout=60000)
        await traffic.stop(failures)
        after = await settle(env)
        env.note(f"{step}: REGION_COMMIT done {timer.done} after {timer.cycles} cycles, "
                 f"UNPACK/PACK/REPACK {before} -> {after}, traffic {traffic.issued}")
        if not timer.done:
            failures.append(f"{step}: REGION_COMMIT {'refused' if timer.done is False else 'timed out'}")

        # Packed pages hold no base, which no region enables, so nothing is repacked
        if after[2] != before[2]:
            failures.append(f"{step}: {after[2] - before[2]} REPACKs of pages without a base")
        active = await env.regs.read_region(0)
        if active[:3] != (0, pages, mode):
            failures.append(f"{step}: active region 0 reads {active}")

        # A page packed with at most 25 RAW lines fills, and is unpacked for a write, only after 39 growing writes
        excused = {page for page, count in traffic.growing.items() if count >= 39}
        entries = await flush_entries(env, range(pages))
        states = {"PACKED": 0, "UNPACKED": 0}
        for entry in entries.values():
            states[state_name(entry)] += 1
        env.note(f"{step}: {states}, excused {sorted(excused)}")
        for text in state_faults(entries, mode, excused):
            failures.append(f"{step}: {text}")
        report = await env.check_image()
        if report.faults:
            failures.append(f"{step}: image check found {len(report.faults)} faults")
        previous = mode

    # Read every line back
    for page in range(pages):
        await env.up.read(line_address(page, 0), PAGE_BYTES, arid=page % 16)
    env.finish()
    check(failures)


@cocotb.test()
async def test_switch_target(dut):
    """Switch 64 compressed pages to uncompressed under foreground traffic and hold the migration target (design review finding 11).

    Downstream latency is 80 cycles with random backpressure. The switch must
    finish within 40,000 cycles, with foreground traffic at 0.6 lines per cycle
    or more during it.
    """
    rng = random.Random(SEED + 20)
    pages = SWITCH_PAGES
    env = await started(dut, page_count=pages, pool_count=768, latency=80, dn_accept_rate=0.9,
                        dn_response_rate=0.9)
    meter = UpstreamMeter(env)
    failures = []

    # Compressible pages: a quarter of the lines zero, half near a base and a quarter raw, each keeping its class
    kinds = [None, "delta", "delta", "raw"]
    classes = {page: [rng.choice(kinds) for _ in range(PAGE_LINES)] for page in range(pages)}
    timer = await commit(env, {0: (0, pages, reg.MODE_COMPRESSED)})
    if not timer.done:
        failures.append("REGION_COMMIT to COMPRESSED did not complete")
    await fill_pages(env, rng, range(pages), range(PAGE_LINES), classes)
    entries = await flush_entries(env, range(pages))
    packed = sum(entry.state == PACKED for entry in entries.values())
    chunks = sum(entry.chunks for entry in entries.values())
    env.note(f"{packed} of {pages} pages PACKED with {chunks} chunks before the switch")
    if packed != pages:
        failures.append(f"only {packed} of {pages} pages PACKED before the switch")

    # Foreground rate before the switch
    traffic = Traffic(env, rng, range(pages), classes=classes, max_beats=4, ids=32)
    traffic.start(64)
    await env.cycles(1500)
    lines = meter.lines
    await env.cycles(3000)
    env.note(f"foreground before the switch: {(meter.lines - lines) / 3000:.3f} lines per cycle")

    # Switch to UNCOMPRESSED while traffic runs
    counters = [await env.regs.counter(reg.RD_LINES), await env.regs.counter(reg.WR_LINES)]
    unpacks = await env.regs.counter(reg.UNPACK)
    await write_regions(env, {0: (0, pages, reg.MODE_UNCOMPRESSED)})
    timer = CommandTimer(env, reg.REGION_COMMIT)
    lines = meter.lines
    await timer.start()
    progress = cocotb.start_soon(report_progress(env, meter, timer))
    await timer.wait(timeout=2 * SWITCH_CYCLE_LIMIT)
    progress.cancel()
    foreground = meter.lines - lines
    counted = await env.regs.counter(reg.RD_LINES) + await env.regs.counter(reg.WR_LINES) - sum(counters)
    await traffic.stop(failures)
    unpacked = await env.regs.counter(reg.UNPACK) - unpacks
    rate = foreground / max(timer.cycles, 1)
    env.note(f"switch of {pages} pages: done {timer.done} after {timer.cycles} cycles (target {SWITCH_CYCLE_LIMIT}), "
             f"{unpacked} unpacks, foreground {foreground} lines, {rate:.3f} per cycle (target {SWITCH_FOREGROUND_RATE}), "
             f"line counters {counted}, traffic {traffic.issued}, downstream {env.dram.stats}")
    if not timer.done:
        failures.append(f"REGION_COMMIT to UNCOMPRESSED not done after {timer.cycles} cycles")
    if timer.cycles > SWITCH_CYCLE_LIMIT:
        failures.append(f"switch took {timer.cycles} cycles, target {SWITCH_CYCLE_LIMIT}")
    if rate < SWITCH_FOREGROUND_RATE:
        failures.append(f"foreground {rate:.3f} lines per cycle during the switch, target {SWITCH_FOREGROUND_RATE}")
    if unpacked != pages:
        failures.append(f"{unpacked} unpacks counted for {pages} packed pages")

    # Every page now holds eight chunks
    await settle(env)
    entries = await flush_entries(env, range(pages))
    for text in state_faults(entries, reg.MODE_UNCOMPRESSED):
        failures.append(text)
    await env.check_image()
    env.finish()
    check(failures)
