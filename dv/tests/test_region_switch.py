# Region switches under foreground traffic

import os
import random

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

from model import encoder
from model.bursts import FIXED, INCR, WRAP
from model.flatmem import FULL_STROBE
from model.image import PACKED
from tb import Env, EnvConfig
from tb import regs as reg
from tb.bursts import BurstMaster
from test_encodings import line_for_code
from test_migration import read_entries, state_faults, write_regions

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_LINES = 64
MODE_NAMES = {reg.MODE_UNCOMPRESSED: "UNCOMPRESSED", reg.MODE_COMPRESSED: "COMPRESSED"}

# Cycles without any upstream response, with bursts outstanding, that count as a hang
STALL_LIMIT = 20000

# Compressible codes of the mixed data, beside one line in ten ZERO and one in ten RAW
MIXED_CODES = [encoder.REPEAT, encoder.B8D1, encoder.B8D2, encoder.B8D4, encoder.B4D1, encoder.B4D2, encoder.B2D1]


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def check(failures):
    assert not failures, "; ".join(failures[:20])


class MixedData:
    """Full lines of mixed data: one in ten ZERO, one in ten RAW, the rest REPEAT or base-plus-delta."""

    def __init__(self, rng, pool=48):
        self.rng = rng
        self.lines = {code: [line_for_code(rng, code) for _ in range(pool)] for code in MIXED_CODES}

    def line(self):
        rng = self.rng
        draw = rng.random()
        if draw < 0.1:
            return bytes(LINE_BYTES)
        if draw < 0.2:
            return bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))
        return rng.choice(self.lines[rng.choice(MIXED_CODES)])


class Stream:
    """Upstream bursts on a set of pages from a number of workers, with a watchdog on the responses.

    read_share of the bursts are reads. Of the writes, burst_share are INCR,
    WRAP or FIXED bursts of up to max_beats full beats, the rest single beats.
    """

    def __init__(self, env, port, rng, data, pages, ids=16, read_share=0.0, burst_share=0.3, max_beats=8,
                 read_pages=None):
        self.env = env
        self.port = port
        self.rng = rng
        self.data = data
        self.pages = list(pages)
        self.read_pages = list(read_pages) if read_pages is not None else self.pages
        self.ids = ids
        self.read_share = read_share
        self.burst_share = burst_share
        self.max_beats = max_beats
        self.stopped = False
        self.tasks = []
        self.issued = {"read": 0, "write": 0}
        self.answered = {"read": 0, "write": 0}
        self.beats = {"read": 0, "write": 0}
        self.last_response = 0
        self.stall = None
        self.watchdog = None

    @property
    def outstanding(self):
        return sum(self.issued.values()) - sum(self.answered.values())

    def write_shape(self):
        rng = self.rng
        if rng.random() >= self.burst_share:
            return rng.randrange(PAGE_LINES), INCR, 1
        kind = rng.choice((INCR, WRAP, FIXED))
        if kind == WRAP:
            return rng.randrange(PAGE_LINES), WRAP, rng.choice([b for b in (2, 4, 8) if b <= self.max_beats])
        beats = rng.randrange(2, self.max_beats + 1)
        if kind == FIXED:
            return rng.randrange(PAGE_LINES), FIXED, beats
        return rng.randrange(PAGE_LINES - beats + 1), INCR, beats

    async def one(self):
        rng = self.rng
        ident = rng.randrange(self.ids)
        if rng.random() < self.read_share:
            page = rng.choice(self.read_pages)
            beats = rng.randrange(1, 5)
            line = rng.randrange(PAGE_LINES - beats + 1)
            self.issued["read"] += 1
            await self.port.read(line_address(page, line), 6, beats, INCR, ident=ident)
            self.answered["read"] += 1
            self.beats["read"] += beats
        else:
            page = rng.choice(self.pages)
            line, kind, beats = self.write_shape()
            data = [self.data.line() for _ in range(beats)]
            self.issued["write"] += 1
            await self.port.write(line_address(page, line), 6, beats, kind, data, [FULL_STROBE] * beats, ident=ident)
            self.answered["write"] += 1
            self.beats["write"] += beats
        self.last_response = self.env.cycle()

    async def worker(self):
        while not self.stopped:
            await self.one()

    def start(self, workers):
        self.stopped = False
        self.stall = None
        self.last_response = self.env.cycle()
        self.tasks = [cocotb.start_soon(self.worker()) for _ in range(workers)]
        self.watchdog = cocotb.start_soon(self._watch())

    async def _watch(self, step=1000, report=5000):
        env = self.env
        answered = sum(self.answered.values())
        since_report = 0
        while self.stall is None:
            await env.cycles(step)
            since_report += step
            if since_report >= report:
                now = sum(self.answered.values())
                env.note(f"traffic: {now - answered} bursts answered in the last {since_report} cycles, "
                         f"{self.outstanding} outstanding, downstream outstanding {env.dram.outstanding}")
                answered = now
                since_report = 0
            quiet = env.cycle() - self.last_response
            if self.outstanding and quiet >= STALL_LIMIT:
                self.stall = (f"no upstream response for {quiet} cycles since cycle {self.last_response}, "
                              f"{self.outstanding} bursts outstanding, downstream outstanding {env.dram.outstanding}")
                env.note(f"watchdog: {self.stall}")

    async def stop(self, limit=STALL_LIMIT):
        """Stop issuing and wait for every burst in flight; a block that does not drain fails the test."""
        self.stopped = True

        if not await self.env.drained(self.tasks, limit):
            raise AssertionError(f"{self.outstanding} upstream bursts still open {limit} cycles after traffic "
                                 f"stopped, downstream outstanding {self.env.dram.outstanding}, the block hangs")
        if self.watchdog is not None:
            self.watchdog.cancel()
        self.tasks = []


async def fill(env, port, data, pages, in_flight=32, beats=4):
    """Write every line of the pages once with mixed data, a few lines per burst."""
    jobs = [(page, first) for page in pages for first in range(0, PAGE_LINES, beats)]

    async def worker(index):
        for page, first in jobs[index::in_flight]:
            lines = [data.line() for _ in range(beats)]
            await port.write(line_address(page, first), 6, beats, INCR, lines, [FULL_STROBE] * beats,
                             ident=index % 16)

    async def every():
        for task in [cocotb.start_soon(worker(index)) for index in range(in_flight)]:
            await task

    try:
        await with_timeout(every(), STALL_LIMIT * len(pages) * env.config.period_ns, "ns")
    except SimTimeoutError:
        raise AssertionError(f"writing every line of {len(pages)} pages did not finish, the block hangs") from None
    env.note(f"wrote every line of {len(pages)} pages")


async def operation_counts(env):
    names = {"unpack": reg.UNPACK, "pack": reg.PACK, "repack": reg.REPACK, "grow": reg.GROW}
    return {name: await env.regs.counter(index) for name, index in names.items()}


async def run_commit(env, stream, step, limit):
    """Start REGION_COMMIT and wait for CMD_DONE or CMD_ERROR; a time-out or a stalled stream fails the test."""
    regs = env.regs
    await regs.start(reg.REGION_COMMIT)
    started = env.cycle()
    while True:
        done = await regs.read(reg.CMD_DONE)
        error = await regs.read(reg.CMD_ERROR)
        if error >> reg.REGION_COMMIT & 1:
            return False, env.cycle() - started
        if done >> reg.REGION_COMMIT & 1:
            return True, env.cycle() - started
        waited = env.cycle() - started
        if stream.stall is not None or waited >= limit:
            busy = await regs.read(reg.CMD_BUSY)
            why = stream.stall or f"REGION_COMMIT not done after {waited} cycles"
            raise AssertionError(f"seed {SEED}, commit {step} started at cycle {started}: {why}; CMD_BUSY {busy:#x}, "
                                 f"{stream.outstanding} upstream bursts outstanding, "
                                 f"downstream outstanding {env.dram.outstanding}, answered {stream.answered}")
        await env.cycles(32)


async def quiesce_and_check(env, port, stream, pages, mode, failures):
    """Drain the traffic, check the pages against the last region mode, the image and every line's data."""
    await stream.stop()
    await env.cycles(2000)
    await env.flush()
    entries = read_entries(env, pages)
    packed = sum(entry.state == PACKED for entry in entries.values())
    env.note(f"after the last commit to {MODE_NAMES[mode]}: {packed} pages PACKED, {len(entries) - packed} UNPACKED")
    failures += state_faults(entries, mode)
    report = await env.check_image()
    if report.faults:
        failures.append(f"image check found {len(report.faults)} faults")

    # Read every line back against the golden memory
    tasks = [cocotb.start_soon(port.read(line_address(page, 0), 6, PAGE_LINES, INCR, ident=page % 16))
             for page in pages]
    for task in tasks:
        await task
    env.note(f"read back every line of {len(pages)} pages")


async def started(dut, page_count, pool_count, latency=20):
    env = Env(dut, EnvConfig(seed=SEED, page_count=page_count, pool_count=pool_count, ring_entries=pool_count,
                             reserve=8, latency=latency))
    port = BurstMaster(env, seed=SEED)
    await env.reset()
    await env.bring_up()
    await env.regs.write(reg.MIG_SHARE, 2)
    return env, port


@cocotb.test()
async def test_commit_under_writes(dut):
    """Forty REGION_COMMITs of eight pages, alternating COMPRESSED and UNCOMPRESSED, under write bursts to those pages.

    Sixteen pages, 2,048 pool chunks, RESERVE 8, MIG_SHARE 2, downstream
    latency 20 with every ready high. Up to 32 write bursts of mixed data are
    in flight on 16 IDs. Every commit must end with CMD_DONE and every write
    must be answered; a hang ends the test through the watchdog.
    """
    traffic_seed = SEED + 52
    rng = random.Random(traffic_seed)
    env, port = await started(dut, page_count=16, pool_count=2048)
    data = MixedData(rng)
    pages = range(8)
    failures = []
    env.note(f"traffic seed {traffic_seed}")

    # Fill the region's pages, then start the writes
    await fill(env, port, data, pages)
    stream = Stream(env, port, rng, data, pages)
    stream.start(32)

    # Switch the region forty times, each commit waiting for its completion
    mode = None
    for step in range(40):
        mode = reg.MODE_COMPRESSED if step % 2 == 0 else reg.MODE_UNCOMPRESSED
        await write_regions(env, {0: (0, 8, mode)})
        done, cycles = await run_commit(env, stream, step, limit=60000)
        counts = await operation_counts(env)
        env.note(f"commit {step} to {MODE_NAMES[mode]}: {'CMD_DONE' if done else 'CMD_ERROR'} after {cycles} cycles, "
                 f"writes answered {stream.answered['write']} ({stream.beats['write']} beats), "
                 f"{stream.outstanding} outstanding, operations so far {counts}")
        if not done:
            failures.append(f"commit {step} to {MODE_NAMES[mode]} ended with CMD_ERROR")

    await quiesce_and_check(env, port, stream, pages, mode, failures)
    env.finish()
    check(failures)


@cocotb.test()
async def test_switch_with_reads(dut):
    """Switches of 64 pages between COMPRESSED and UNCOMPRESSED under 2:1 traffic to 64 other pages.

    The traffic reads and writes mixed data in pages outside the region, so
    that its pages fill and are unpacked for writes while the walker works.
    Every commit must end with CMD_DONE and every burst must be answered.
    """
    traffic_seed = SEED + 51
    rng = random.Random(traffic_seed)
    env, port = await started(dut, page_count=128, pool_count=2048)
    data = MixedData(rng)
    region = range(64)
    others = range(64, 128)
    failures = []
    env.note(f"traffic seed {traffic_seed}")

    # Fill both halves, and pack the region's pages
    await fill(env, port, data, list(region) + list(others))
    stream = Stream(env, port, rng, data, others, ids=32, read_share=2 / 3, burst_share=0.25, max_beats=4)
    stream.start(64)

    # Switch the region back and forth
    mode = None
    for step, mode in enumerate([reg.MODE_COMPRESSED, reg.MODE_UNCOMPRESSED] * 2):
        await write_regions(env, {0: (0, 64, mode)})
        done, cycles = await run_commit(env, stream, step, limit=100000)
        env.note(f"commit {step} of 64 pages to {MODE_NAMES[mode]}: {'CMD_DONE' if done else 'CMD_ERROR'} after "
                 f"{cycles} cycles, answered {stream.answered}, {stream.outstanding} outstanding")
        if not done:
            failures.append(f"commit {step} to {MODE_NAMES[mode]} ended with CMD_ERROR")

    await quiesce_and_check(env, port, stream, region, mode, failures)
    env.finish()
    check(failures)


@cocotb.test()
async def test_share_rewrite(dut):
    """REGION_COMMITs of 16 pages to UNCOMPRESSED and back under full-rate reads, with MIG_SHARE rewritten every few cycles.

    MIG_SHARE takes 8, 0, 1 and 2 in turn at random. The design's own
    assertions must stay quiet, so the simulator ends without an error,
    every command must complete and every read must return the last write.
    """
    traffic_seed = SEED + 52
    rng = random.Random(traffic_seed)
    env, port = await started(dut, page_count=32, pool_count=1024)
    data = MixedData(rng)
    region = range(16)
    others = range(16, 32)
    failures = []
    env.note(f"traffic seed {traffic_seed}")

    # Fill every page, then read the other half at full rate
    await fill(env, port, data, list(region) + list(others))
    stream = Stream(env, port, rng, data, others, ids=64, read_share=1.0)
    stream.start(96)

    # Rewrite MIG_SHARE every few cycles
    writes = {"count": 0, "stop": False}

    async def rewrite_share():
        while not writes["stop"]:
            await env.regs.write(reg.MIG_SHARE, rng.choice((8, 0, 1, 2)))
            writes["count"] += 1
            await env.cycles(rng.randrange(2, 9))

    rewriter = cocotb.start_soon(rewrite_share())

    # Walk the region to UNCOMPRESSED and back, twice
    mode = None
    for step, mode in enumerate([reg.MODE_COMPRESSED, reg.MODE_UNCOMPRESSED, reg.MODE_COMPRESSED,
                                 reg.MODE_UNCOMPRESSED, reg.MODE_COMPRESSED]):
        await write_regions(env, {0: (0, 16, mode)})
        done, cycles = await run_commit(env, stream, step, limit=100000)
        env.note(f"commit {step} of 16 pages to {MODE_NAMES[mode]}: {'CMD_DONE' if done else 'CMD_ERROR'} after "
                 f"{cycles} cycles, reads answered {stream.answered['read']}, MIG_SHARE written {writes['count']} times")
        if not done:
            failures.append(f"commit {step} to {MODE_NAMES[mode]} ended with CMD_ERROR")
    writes["stop"] = True
    await rewriter
    await env.regs.write(reg.MIG_SHARE, 2)

    await quiesce_and_check(env, port, stream, region, mode, failures)
    env.finish()
    check(failures)
