# Adaptive policy and eviction requests

import os
import random

import cocotb

from model.image import PACKED, UNPACKED
from tb import regs as reg
from test_migration import (
    LINE_BYTES,
    PAGE_LINES,
    check,
    commit,
    describe,
    fill_pages,
    flush_entries,
    line_address,
    operation_counts,
    settle,
    started,
)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


async def drop_metadata_cache(env, spare_page):
    """Write back and then drop every cached entry, so access counts start from zero.

    INIT drops the whole cache, so a spare page that holds no data is zeroed.
    """
    await env.flush()
    await env.enable(False)
    await env.init_pages(spare_page, 1)
    await env.enable(True)


async def touch(env, page, count, line=0):
    """Read one line of a page count times, one read after another."""
    for index in range(count):
        await env.up.read(line_address(page, (line + index) % PAGE_LINES), LINE_BYTES)


async def sweep(env, pages, workers=32):
    """Read one line of each page, to push other pages out of the metadata cache."""
    pages = list(pages)

    async def worker(index):
        for page in pages[index::workers]:
            await env.up.read(line_address(page, page % PAGE_LINES), LINE_BYTES, arid=index % 16)

    tasks = [cocotb.start_soon(worker(index)) for index in range(workers)]
    for task in tasks:
        await task


async def bring_up_with_zeroed_table(env, initialised):
    """Bring-up that INITs the first pages and writes zero entries for the rest straight into the DRAM image.

    Pages that only a sweep reads need no INIT, and an INIT of a thousand
    pages costs more than ten thousand cycles.
    """
    config = env.config
    await env.program_geometry()
    for page in range(initialised, config.page_count):
        env.dram.write(config.meta_base + 128 * page, bytes(128))
    await env.init_pages(0, initialised)
    await env.pool_add(config.pool_base, config.pool_count)
    await env.enable(True)


async def zero_lines(env, page, lines):
    for line in lines:
        await env.up.write(line_address(page, line), bytes(LINE_BYTES))


async def wait_counter(env, index, target, limit=40000, step=200):
    waited = 0
    value = await env.regs.counter(index)
    while value < target and waited < limit:
        await env.cycles(step)
        waited += step
        value = await env.regs.counter(index)
    return value


@cocotb.test()
async def test_hot_page_unpacks(dut):
    """A packed page of an adaptive region unpacks once it reaches HOT_THRESHOLD accesses while cached.

    The same accesses leave a page of a compressed region packed. Whether the
    access that fills the entry counts is not pinned down, so the page is
    checked two accesses short of the threshold and one past it.
    """
    rng = random.Random(SEED)
    env = await started(dut, page_count=64)
    failures = []
    threshold = 16
    hot = 5
    compressed = 40
    idle = 6

    await fill_pages(env, rng, [hot, compressed, idle], range(16))
    await env.regs.write(reg.HOT_THRESHOLD, threshold)
    timer = await commit(env, {0: (0, 32, reg.MODE_ADAPTIVE), 1: (32, 32, reg.MODE_COMPRESSED)})
    if not timer.done:
        failures.append("REGION_COMMIT did not complete")
    await drop_metadata_cache(env, 63)
    entries = await flush_entries(env, [hot, compressed, idle])
    for page, entry in entries.items():
        env.note(f"page {page} before the accesses: {describe(entry)}")
        if entry.state != PACKED or entry.chunks != 2:
            failures.append(f"page {page} is {describe(entry)} before the accesses, expected PACKED with 2 chunks")
    await drop_metadata_cache(env, 63)
    start = await operation_counts(env)

    # Two accesses short of the threshold: nothing happens
    await touch(env, hot, threshold - 2)
    await touch(env, compressed, threshold - 2)
    await env.cycles(3000)
    short = await operation_counts(env)
    env.note(f"after {threshold - 2} accesses: UNPACK/PACK/REPACK {start} -> {short}")
    if short != start:
        failures.append(f"page operations ran before the threshold was reached: {start} -> {short}")

    # Past the threshold: the adaptive page unpacks, the compressed one stays
    await touch(env, hot, 3, line=20)
    await touch(env, compressed, threshold + 8, line=20)
    unpacks = await wait_counter(env, reg.UNPACK, start[0] + 1)
    await settle(env)
    after = await operation_counts(env)
    env.note(f"after {threshold + 1} accesses: UNPACK counter {unpacks}, UNPACK/PACK/REPACK {after}")
    if after[0] != start[0] + 1 or after[1:] != start[1:]:
        failures.append(f"expected exactly one UNPACK, counters went {start} -> {after}")
    entries = await flush_entries(env, [hot, compressed, idle])
    for page, entry in entries.items():
        env.note(f"page {page} after the accesses: {describe(entry)}")
    if entries[hot].state != UNPACKED:
        failures.append(f"hot page {hot} of the adaptive region is {describe(entries[hot])}")
    if entries[compressed].state != PACKED:
        failures.append(f"page {compressed} of the compressed region is {describe(entries[compressed])}")
    if entries[idle].state != PACKED:
        failures.append(f"untouched page {idle} is {describe(entries[idle])}")
    await env.up.read(line_address(hot, 0), 4096)
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_eviction_requests(dut):
    """Evictions queue PACK, UNPACK and REPACK by region mode, access count and dead granules, and nothing outside every region."""
    rng = random.Random(SEED + 1)
    pages = 1280
    env = await started(dut, page_count=pages, pool_count=256)
    failures = []
    cold_threshold = 4
    dead_threshold = 16

    # Pages and what their eviction must do
    cold = 5
    warm = 6
    uncompressed = 7
    compressed = 8
    dead = 10
    few_dead = 11
    outside = 1100
    spare = 1279

    await fill_pages(env, rng, [cold, warm, compressed, outside], range(8))
    await fill_pages(env, rng, [dead, few_dead], range(16))
    for page in (cold, warm, outside):
        if not await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True):
            failures.append(f"PAGE_OP UNPACK of page {page} refused")
    await zero_lines(env, dead, range(8))
    await zero_lines(env, few_dead, range(2))
    await env.regs.write(reg.COLD_THRESHOLD, cold_threshold)
    await env.regs.write(reg.DEAD_THRESHOLD, dead_threshold)
    regions = {
        0: (uncompressed, 1, reg.MODE_UNCOMPRESSED),
        1: (compressed, 1, reg.MODE_COMPRESSED),
        2: (0, 256, reg.MODE_ADAPTIVE),
    }
    timer = await commit(env, regions)
    if not timer.done:
        failures.append("REGION_COMMIT did not complete")
    await settle(env)

    # States the walk would undo: a packed page with chunks in the uncompressed region, an unpacked one in the compressed
    await fill_pages(env, rng, [uncompressed], range(8))
    if not await env.regs.page_op(compressed, reg.OP_UNPACK, allow_refusal=True):
        failures.append(f"PAGE_OP UNPACK of page {compressed} refused")
    await settle(env)
    watched = [cold, warm, uncompressed, compressed, dead, few_dead, outside]
    entries = await flush_entries(env, watched)
    for page, entry in entries.items():
        env.note(f"page {page} before eviction: {describe(entry)}")
    await drop_metadata_cache(env, spare)
    start = await operation_counts(env)

    # Access counts while cached, then evict everything with a sweep
    await touch(env, outside, 1)
    await touch(env, cold, 1)
    await touch(env, warm, 3 * cold_threshold)
    for page in (uncompressed, compressed, dead, few_dead):
        await touch(env, page, 1)
    env.note("sweeping 1000 other pages through the metadata cache")
    await sweep(env, [page for page in range(256, spare) if page != outside])
    await settle(env)
    after = await operation_counts(env)
    expected = (start[0] + 1, start[1] + 2, start[2] + 1)
    env.note(f"UNPACK/PACK/REPACK {start} -> {after}, expected {expected}")
    if after != expected:
        failures.append(f"UNPACK/PACK/REPACK went {start} -> {after}, expected {expected}")

    entries = await flush_entries(env, watched)
    for page, entry in entries.items():
        env.note(f"page {page} after eviction: {describe(entry)}")
    wanted = {
        cold: (PACKED, 1, 0),
        warm: (UNPACKED, 8, 0),
        uncompressed: (UNPACKED, 8, 0),
        compressed: (PACKED, 1, 0),
        dead: (PACKED, 1, 0),
        few_dead: (PACKED, 2, 8),
        outside: (UNPACKED, 8, 0),
    }
    for page, (state, chunks, dead_granules) in wanted.items():
        entry = entries[page]
        if (entry.state, entry.chunks, entry.dead) != (state, chunks, dead_granules):
            failures.append(f"page {page} after eviction is {describe(entry)}, expected "
                            f"{'UNPACKED' if state else 'PACKED'} with {chunks} chunks and {dead_granules} dead")
    for page in watched:
        await env.up.read(line_address(page, 0), 1024, arid=page % 16)
    await env.check_image()
    env.finish()
    check(failures)
