# Page re-encryption steps

from collections import deque

import cocotb

from model.crypto import block_to_int
from model.formats import Leaf
from model.golden import FULL_STROBE, OKAY, POISONED, SLVERR
from tb import regs as reg
from tb.env import build_parameters
from scenarios import read_line, write_line

MINOR_LIMIT = 63


def page_lines(env, page):
    return [env.geometry.line_address(page, line) for line in range(64)]


def page_tag_blocks(env, page):
    geometry = env.geometry
    return [geometry.tag_block_address(geometry.region_line(geometry.line_address(page, 8 * block)) // 8)
            for block in range(8)]


def page_image(env, page):
    """DRAM copy of a page's data lines and tag blocks."""
    return {address: env.dram.peek(address) for address in page_lines(env, page) + page_tag_blocks(env, page)}


def dram_leaf(env, page):
    """The page's leaf block as DRAM holds it, which is current only after FLUSH."""
    return Leaf.unpack(block_to_int(env.dram.peek(env.geometry.node_address(0, page))))


def page_accesses(env, since, page, kind):
    """Downstream requests of one kind to the page's data lines from a cycle on, as (cycle, line address)."""
    low = env.geometry.line_address(page, 0)
    return [(entry[0], entry[2]) for entry in env.dram.requests_since(since, kind, low, low + 4096)]


async def rekey_count(env):
    return await env.regs.read(reg.CNT_REKEY)


async def wait_until(env, condition, limit, what):
    """Wait for condition() for at most limit cycles; a fault when it never holds."""
    for _ in range(limit):
        if condition():
            return True
        await env.cycles(1)
    env.fault(f"{what} did not happen within {limit} cycles")
    return False


async def finish_write_at(env, started):
    """Finish a write; returns (B response, cycle of the B)."""
    response = await env.master.finish_write(started)
    return response, env.cycle()


async def write_times(env, address, count, rng, in_flight=4, ident=0x30, strobes=None):
    """Write a line count times with up to in_flight of the writes outstanding, each on its own ID."""
    pending = deque()
    for number in range(count):
        if len(pending) >= in_flight:
            env.check(await env.master.finish_write(pending.popleft()) == OKAY, f"write of {address:#x} failed")
        strobe = FULL_STROBE if strobes is None else strobes(rng)
        pending.append(write_line(env, address, rng.randbytes(64), strobe=strobe, ident=ident + number % in_flight))
    while pending:
        env.check(await env.master.finish_write(pending.popleft()) == OKAY, f"write of {address:#x} failed")


async def write_lines_times(env, addresses, count, rng, in_flight=4):
    """Write several lines count times each, the lines side by side."""
    tasks = [cocotb.start_soon(write_times(env, address, count, rng, in_flight, ident=0x30 + 8 * index))
             for index, address in enumerate(addresses)]
    for task in tasks:
        await task


async def write_once(env, addresses, rng, strobes=None, ident=0x20):
    """Write each line once, all in flight together."""
    started = []
    for index, address in enumerate(addresses):
        strobe = FULL_STROBE if strobes is None else strobes(rng)
        started.append(write_line(env, address, rng.randbytes(64), strobe=strobe, ident=ident + index % 16))
    for item in started:
        env.check(await env.master.finish_write(item) == OKAY, "a preparing write failed")


async def read_lines(env, addresses, ident=0x60):
    """Read lines, all in flight together; each is checked against the golden memory. Returns the bursts."""
    started = [read_line(env, address, ident + index % 16) for index, address in enumerate(addresses)]
    return [await env.master.finish_read(item) for item in started]


def expect_plaintexts(env, items, expected, what):
    """Each read answered OKAY with exactly the plaintext expected."""
    wrong = [item.address for item, value in zip(items, expected)
             if item.response != OKAY or item.read_data[0] != value]
    env.check(not wrong, f"{what}: {len(wrong)} lines read back other data or an error, "
                         f"first {[hex(address) for address in wrong[:4]]}")


def golden_values(env, addresses):
    return [env.golden.value(address) for address in addresses]


def check_page_counters(env, report, page, major, minors):
    """Every line of the page at the major given, with minor 0 unless minors gives its choices."""
    wrong = []
    for line in range(64):
        counter = report.counters.get((page, line))
        allowed = [(major, minor) for minor in minors.get(line, (0,))]
        if counter not in allowed:
            wrong.append((line, counter, allowed))
    env.check(not wrong, f"page {page} counters after re-encryption, line, counter and expected: {wrong[:6]}")


async def overflow_and_fail(env, hot, rng, ident=0x7A):
    """Force the overflow of the hot line, whose re-encryption must be abandoned; returns the write's data."""
    data = rng.randbytes(64)
    env.integrity_failure_expected = True
    response = await env.master.finish_write(write_line(env, hot, data, ident=ident))
    env.integrity_failure_expected = False
    env.check(response == SLVERR, f"the write waiting on the abandoned re-encryption got {response}, expected SLVERR")
    return data


def settle_failed_line(env, address):
    env.golden.settle(address, POISONED)


async def evict_tags(env, pages, rng, factor=4, read_back=False, batch=128, latency=8):
    """Write one line in each tag block of the pages given, factor times as many blocks as the tag cache holds,
    and read the lines back when read_back is set.

    Consecutive tag blocks reach every set, so every cached block is
    replaced. The DRAM model answers at a short latency meanwhile, because
    this only prepares the test.
    """
    geometry = env.geometry
    blocks = factor * build_parameters()["TAG_ENTRIES"]
    lines = [geometry.line_address(page, 8 * block) for page in pages for block in range(8)][:blocks]
    env.check(len(lines) == blocks, f"{len(lines)} tag blocks to replace a tag cache of "
                                    f"{build_parameters()['TAG_ENTRIES']} entries, {blocks} needed")
    env.note(f"replacing the tag cache with writes of {len(lines)} lines in distinct tag blocks")
    kept = env.dram.latency
    env.dram.latency = latency
    for first in range(0, len(lines), batch):
        await write_once(env, lines[first:first + batch], rng, ident=0x80)
    if read_back:
        for first in range(0, len(lines), batch):
            await read_lines(env, lines[first:first + batch], ident=0x80)
    env.dram.latency = kept


def tag_pages_needed(factor=4):
    return factor * build_parameters()["TAG_ENTRIES"] // 8
