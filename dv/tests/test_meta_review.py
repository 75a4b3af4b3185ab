# Metadata cache ways under misses of one set

import os
import random

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

from tb import Env, EnvConfig
from tb.env import build_parameters

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
WAYS = 4

# Pages of the set that the reads go round, and the reads kept in flight on them
READ_PAGES = 19
READERS = 8
READ_ID = 16
WRITE_ID = 200

# Cycles of reads before the write, the longest the reads then run, and the drain after them
LEAD_CYCLES = 400
READ_WINDOW = 8000
DRAIN_CYCLES = 20000
LATENCY = 40


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


class SetReads:
    """Single-line reads that go round the pages of one set, each worker with one read in flight."""

    def __init__(self, env, pages):
        self.env = env
        self.pages = pages
        self.next = 0
        self.stop = False
        self.answered = 0

    async def worker(self, ident):
        while not self.stop:
            page = self.pages[self.next]
            self.next = (self.next + 1) % len(self.pages)
            await self.env.up.read(line_address(page, 0), LINE_BYTES, arid=ident)
            self.answered += 1


@cocotb.test()
async def test_write_among_set_read_misses(dut):
    """A write to a page of a set is answered while reads of other pages of the set keep missing."""
    rng = random.Random(SEED + 401)
    sets = build_parameters()["META_ENTRIES"] // WAYS
    target = rng.randrange(sets)
    pages = [target + sets * index for index in range(READ_PAGES + 1)]
    env = Env(dut, EnvConfig(seed=SEED, page_count=pages[-1] + 1, latency=LATENCY))
    await env.reset()
    await env.bring_up()
    env.note(f"{READERS} readers over {READ_PAGES} pages of set {target}, a write to page {pages[0]:#x}")

    # Start the reads, then the write once the set's ways are all taken by fills
    reads = SetReads(env, pages[1:])
    workers = [cocotb.start_soon(reads.worker(READ_ID + index)) for index in range(READERS)]
    await env.cycles(LEAD_CYCLES)
    issued = env.cycle()
    before = reads.answered
    write = cocotb.start_soon(env.up.write(line_address(pages[0], 0), rng.randbytes(LINE_BYTES), awid=WRITE_ID))

    # Keep the reads going until the write is answered or the window ends
    answered_at = None
    for _ in range(READ_WINDOW):
        await env.cycles(1)
        if write.done():
            answered_at = env.cycle()
            break
    during = reads.answered - before
    if answered_at is None:
        env.note(f"write unanswered after {READ_WINDOW} cycles, {during} reads of its set answered meanwhile")
    else:
        env.note(f"write answered after {answered_at - issued} cycles, {during} reads of its set answered meanwhile")

    # Stop the reads and let everything drain
    reads.stop = True
    try:
        await with_timeout(write, DRAIN_CYCLES * env.config.period_ns, "ns")
        for worker in workers:
            await with_timeout(worker, DRAIN_CYCLES * env.config.period_ns, "ns")
        late = env.cycle() - issued
        env.note(f"reads stopped; write done {late} cycles after it was issued")
    except SimTimeoutError:
        env.fault(f"operations unanswered {DRAIN_CYCLES} cycles after the reads stopped")

    # Read the written line back
    await env.up.read(line_address(pages[0], 0), LINE_BYTES, arid=READ_ID)
    env.finish()
    assert answered_at is not None, (
        f"write to page {pages[0]:#x} unanswered for {READ_WINDOW} cycles while {during} reads of "
        f"other pages of its set were answered")
