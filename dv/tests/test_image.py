# Directed fill of pages and check of the DRAM image

import os
import random

import cocotb

from model import encoder
from model.image import ENTRY_BYTES, parse_entry
from model.placement import PagePlacement
from tb import Env, EnvConfig
from tb import regs as reg

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
PAGE_BYTES = 4096


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(64))


class Filler:
    """Writes whole lines one at a time and predicts each page's entry."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.pages = {}

    def page(self, number):
        return self.pages.setdefault(number, PagePlacement())

    async def write_line(self, page, line, data, strobe=None):
        address = page * PAGE_BYTES + 64 * line
        await self.env.up.write(address, data, strobes=None if strobe is None else [strobe])
        self.page(page).write(line, encoder.choose(self.env.memory.final_state(address), codes=self.env.config.codes))

    async def check_counters(self, step):
        grow = await self.env.regs.counter(reg.GROW)
        unpack = await self.env.regs.counter(reg.UNPACK)
        taken = sum(p.chunks_taken for p in self.pages.values())
        unpacks = sum(p.unpacks for p in self.pages.values())
        if (grow, unpack) != (taken, unpacks):
            self.env.fault(f"{step}: GROW {grow} and UNPACK {unpack}, expected {taken} and {unpacks}")
        else:
            self.env.note(f"{step}: GROW {grow}, UNPACK {unpack}")

    def check_entries(self):
        config = self.env.config
        for number, page in sorted(self.pages.items()):
            raw = self.env.dram.read(config.meta_base + ENTRY_BYTES * number, ENTRY_BYTES)
            for text in page.differences(parse_entry(raw))[:8]:
                self.env.fault(f"page {number} entry: {text}")


@cocotb.test()
async def test_image(dut):
    """Grow pages from zero to raw lines until chunks are added and a full page unpacks, then check the image."""
    rng = random.Random(SEED)
    env = Env(dut, EnvConfig(seed=SEED, page_count=8, pool_count=48, latency=80, dn_accept_rate=0.8,
                             dn_response_rate=0.8))
    await env.reset()
    await env.bring_up()
    filler = Filler(env, rng)
    pool = await env.regs.counter(reg.POOL_CHUNKS)
    if pool != env.config.pool_count:
        env.fault(f"POOL_CHUNKS {pool} after bring-up, expected {env.config.pool_count}")

    # Grow page 0 raw line by line past one chunk
    env.note("filling page 0 with raw lines")
    for line in range(10):
        await filler.write_line(0, line, random_line(rng))
    await filler.check_counters("page 0 with ten raw lines")

    # Zero lines take no chunk
    env.note("writing zero lines to page 1")
    for line in range(0, 64, 3):
        await filler.write_line(1, line, bytes(64))
    await filler.check_counters("page 1 with zero lines")

    # Partial writes turn zero lines raw
    env.note("partial writes to page 1")
    await filler.write_line(1, 3, random_line(rng), strobe=0xFF00)
    await filler.write_line(1, 40, random_line(rng), strobe=1 << 63)
    await filler.check_counters("page 1 after partial writes")

    # Shrink a line in place and grow it again at the bump
    env.note("shrinking and regrowing lines of page 0")
    await filler.write_line(0, 2, bytes(64))
    await filler.write_line(0, 2, random_line(rng))
    await filler.write_line(0, 7, bytes(64))
    await filler.check_counters("page 0 after regrowth")

    # Fill page 2, then grow a line of the full page so it unpacks
    env.note("filling page 2")
    for line in range(64):
        await filler.write_line(2, line, random_line(rng))
    await filler.check_counters("page 2 full")
    await filler.write_line(2, 10, bytes(64))
    await filler.write_line(2, 10, random_line(rng))
    await filler.check_counters("page 2 after unpack")

    # Read every line back
    env.note("reading pages back")
    for page in range(3):
        await env.up.read(page * PAGE_BYTES, PAGE_BYTES, arid=page)

    # Flush and check the image with exact entries
    await env.flush()
    head, tail, free, pool = await env.regs.ring_state()
    env.note(f"ring head {head}, tail {tail}, free {free}, pool {pool}")
    filler.check_entries()
    report = await env.check_image()
    in_use = sum(p.chunks for p in filler.pages.values())
    if report.referenced_chunks + report.free_chunks != env.config.pool_count or report.free_chunks != env.config.pool_count - in_use:
        env.fault(f"{report.referenced_chunks} chunks referenced and {report.free_chunks} free, "
                  f"expected {in_use} and {env.config.pool_count - in_use}")
    env.finish()
