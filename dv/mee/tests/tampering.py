# Tamper scenarios through the DRAM model

import random

from tb import regs as reg
from scenarios import (SEED, check_failures, expect_integrity_failure, pages_outside, read, started_env, sweep,
                       sweep_size, write)

# Victim line and the neighbours the scenarios need
PAGES = 4100
VICTIM_PAGE = 5
VICTIM_LINE = 10
NEIGHBOUR_LINE = 11
OTHER_BLOCK_LINE = 17
SIBLING_PAGE = 9


class Scene:
    """An engine with a victim line written and flushed, and the addresses around it."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        geometry = env.geometry
        self.geometry = geometry
        self.address = geometry.line_address(VICTIM_PAGE, VICTIM_LINE)
        self.neighbour = geometry.line_address(VICTIM_PAGE, NEIGHBOUR_LINE)
        self.other_block_line = geometry.line_address(VICTIM_PAGE, OTHER_BLOCK_LINE)
        self.sibling_line = geometry.line_address(SIBLING_PAGE, 3)
        self.far_line = geometry.line_address(geometry.pages - 1, 2)
        region_line = geometry.region_line(self.address)
        self.tag_block = geometry.tag_block_address(region_line // 8)
        self.other_tag_block = geometry.tag_block_address(geometry.region_line(self.other_block_line) // 8)
        self.tag_bit = 64 * (region_line % 8) + 13
        self.path = [geometry.node_address(level, index) for level, index in geometry.path(VICTIM_PAGE)]

    async def write_all(self):
        for address in (self.address, self.neighbour, self.other_block_line, self.sibling_line, self.far_line):
            await write(self.env, address, self.rng.randbytes(64))
        await self.env.flush()

    def snapshot(self, addresses):
        return {address: self.env.dram.peek(address) for address in addresses}

    def restore(self, images):
        for address, image in images.items():
            self.env.dram.poke(address, image)

    def swap(self, first, second):
        dram = self.env.dram
        first_image, second_image = dram.peek(first), dram.peek(second)
        dram.poke(first, second_image)
        dram.poke(second, first_image)

    async def evict(self):
        """Replace every cached entry by reading pages outside the victim's top-level subtree."""
        geometry = self.geometry
        await sweep(self.env, pages_outside(geometry, VICTIM_PAGE, sweep_size()))
        self.since = self.env.cycle()

    def refetched(self, addresses):
        """True when one of the addresses was read from DRAM since the sweep ended."""
        reads = self.env.dram.requests_since(self.since, "read")
        return any(entry[2] in addresses for entry in reads)

    async def expect_failure(self, bits, error_addresses, tampered=None):
        env = self.env
        await expect_integrity_failure(env, self.address, bits, error_addresses)
        if tampered is not None:
            env.check(self.refetched(tampered), "the tampered block was never read back, so the sweep left it cached")

    async def others_still_work(self):
        """With FAIL_LOCK clear, a line under another top-level node still reads back."""
        env = self.env
        state = await env.regs.status()
        env.check(not state & reg.LOCKDOWN, f"STATUS {state:#x} shows lockdown with FAIL_LOCK clear")
        item = await read(env, self.far_line)
        env.check(item.response == 0, f"read under another top-level node after the failure got {item.response}")


async def scene(dut, fail_lock=True, seed_offset=0):
    rng = random.Random(SEED * 1000 + seed_offset)
    env = await started_env(dut, pages=PAGES, fail_lock=fail_lock)
    stage = Scene(env, rng)
    await stage.write_all()
    return stage


def named_test(name, function, **arguments):
    """A cocotb test of its own for one scenario."""
    async def run(dut):
        await function(dut, **arguments)
    run.__name__ = name
    run.__qualname__ = name
    run.__doc__ = function.__doc__
    return run


def finish(stage):
    check_failures(stage.env, [])
