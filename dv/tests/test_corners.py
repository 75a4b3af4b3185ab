# Corner cases of placement, the pool, the metadata cache and line order

import os
import random

import cocotb
from cocotb.triggers import with_timeout

from model.flatmem import OKAY
from model.image import PACKED, UNPACKED, parse_entry
from tb import Env, EnvConfig
from tb import regs as reg

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_LINES = 64
CLOCK_NS = 2


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


async def run_all(jobs):
    tasks = [cocotb.start_soon(job) for job in jobs]
    return [await task for task in tasks]


async def fill_page(env, rng, page, batch=16):
    """Write every line of a page RAW, a batch of lines at a time."""
    responses = []
    for first in range(0, PAGE_LINES, batch):
        jobs = [env.up.write(line_address(page, line), random_line(rng), awid=line % 16)
                for line in range(first, first + batch)]
        responses += await run_all(jobs)
    return responses


async def read_page(env, page, batch=16):
    responses = []
    for first in range(0, PAGE_LINES, batch):
        jobs = [env.up.read(line_address(page, line), LINE_BYTES, arid=line % 16)
                for line in range(first, first + batch)]
        responses += [result[0] for result in await run_all(jobs)]
    return responses


async def page_entry(env, page):
    await env.flush()
    return parse_entry(env.dram.read(env.config.meta_base + 128 * page, 128))


def describe(entry):
    state = "UNPACKED" if entry.state == UNPACKED else "PACKED"
    return f"{state}, {entry.chunks} chunks, bump {entry.bump}, dead {entry.dead}"


def check(failures):
    assert not failures, "; ".join(failures)


async def make_full_page_with_zero_line(env, rng, page, line, failures):
    """Fill a page with RAW lines, then zero one line, so growing that line needs a ninth chunk."""
    responses = await fill_page(env, rng, page)
    if any(response != OKAY for response in responses):
        failures.append(f"filling page {page} got B {sorted(set(responses))}")
    await env.up.write(line_address(page, line), bytes(LINE_BYTES))
    entry = await page_entry(env, page)
    env.note(f"page {page} before the growing write: {describe(entry)}")
    if entry.state != PACKED or entry.chunks != 8 or entry.bump != 256:
        failures.append(f"page {page} is not a full packed page before the test: {describe(entry)}")
    return entry


@cocotb.test()
async def test_partial_write_inflates_full_page(dut):
    """A partial-strobe write that turns a zero line raw in a full packed page unpacks the page and then lands."""
    rng = random.Random(SEED)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16))
    await env.reset()
    await env.bring_up()
    failures = []

    page = 5
    line = 10
    await make_full_page_with_zero_line(env, rng, page, line, failures)
    unpacks = await env.regs.counter(reg.UNPACK)

    # Grow the zero line with a partial write
    response = await with_timeout(
        env.up.write(line_address(page, line), random_line(rng), strobes=[0x00FF_0000_0F00_00F0]),
        200000, "ns")
    env.note(f"partial write into the zero line: B {response}")
    if response != OKAY:
        failures.append(f"partial write that inflates the page got B {response}")
    after = await env.regs.counter(reg.UNPACK)
    env.note(f"UNPACK counter {unpacks} before, {after} after")
    if after != unpacks + 1:
        failures.append(f"UNPACK counter went from {unpacks} to {after}, expected one unpack")

    # Every line reads back, and the page is unpacked
    responses = await read_page(env, page)
    if any(response != OKAY for response in responses):
        failures.append(f"reads of the inflated page got {sorted(set(responses))}")
    entry = await page_entry(env, page)
    env.note(f"page {page} after the write: {describe(entry)}")
    if entry.state != UNPACKED:
        failures.append(f"page {page} after the inflating write: {describe(entry)}")
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_inflation_waits_on_empty_pool(dut):
    """Two full pages inflate while the free pool holds one unpack's worth; POOL_ADD lets the second finish."""
    rng = random.Random(SEED + 1)
    reserve = 8
    config = EnvConfig(seed=SEED, page_count=16, pool_count=16 + reserve, reserve=reserve)
    env = Env(dut, config)
    await env.reset()
    await env.bring_up()
    failures = []

    pages = [2, 3]
    line = 7
    for page in pages:
        await make_full_page_with_zero_line(env, rng, page, line, failures)
    free = await env.regs.counter(reg.FREE_CHUNKS)
    env.note(f"FREE_CHUNKS {free} with both pages full")

    # Both growing writes at once
    writes = [cocotb.start_soon(env.up.write(line_address(page, line), random_line(rng), awid=page))
              for page in pages]
    lowest = free
    pool_low_seen = False
    for _ in range(200):
        await env.cycles(20)
        free = await env.regs.counter(reg.FREE_CHUNKS)
        status = await env.regs.read(reg.STATUS)
        lowest = min(lowest, free)
        pool_low_seen = pool_low_seen or bool(status & reg.STATUS_POOL_LOW)
        if free == 0 or all(write.done() for write in writes):
            break
    env.note(f"lowest FREE_CHUNKS seen {lowest}, pool low seen {pool_low_seen}, "
             f"writes done {[write.done() for write in writes]}")

    # Add chunks while the second inflation may still wait
    await env.pool_add(config.pool_base + config.pool_count, 8)
    for page, write in zip(pages, writes):
        response = await with_timeout(write, 400000, "ns")
        env.note(f"growing write to page {page}: B {response}")
        if response != OKAY:
            failures.append(f"growing write to page {page} got B {response}")
    for page in pages:
        responses = await read_page(env, page)
        if any(response != OKAY for response in responses):
            failures.append(f"reads of page {page} got {sorted(set(responses))}")
        entry = await page_entry(env, page)
        env.note(f"page {page} at the end: {describe(entry)}")
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_victim_with_reads_in_flight(dut):
    """Evict a metadata entry while reads resolved through it are still in flight downstream."""
    rng = random.Random(SEED + 2)
    sets = 128
    env = Env(dut, EnvConfig(seed=SEED, page_count=3 + sets * 9))
    await env.reset()
    await env.bring_up()
    failures = []

    # Lines of the page whose entry will be evicted
    page = 3
    for line in range(8):
        await env.up.write(line_address(page, line), random_line(rng))

    # Write the entry back first, so that its way can be taken while the reads are out
    await env.flush()
    misses = await env.regs.counter(reg.META_MISS)

    # Slow reads of that page, then misses to pages that map to the same set under any index of low page bits
    env.dram.latency = 300
    reads = [cocotb.start_soon(env.up.read(line_address(page, line), LINE_BYTES, arid=line)) for line in range(8)]
    await env.cycles(20)
    others = [page + sets * k for k in range(1, 9)]
    jobs = [env.up.write(line_address(other, 0), random_line(rng), awid=8 + k % 8) for k, other in enumerate(others)]
    await run_all(jobs)
    results = [await read for read in reads]
    env.dram.latency = env.config.latency
    missed = await env.regs.counter(reg.META_MISS) - misses
    env.note(f"{missed} metadata misses while 8 reads were in flight; read responses {[r for r, _ in results]}")
    if any(response != OKAY for response, _ in results):
        failures.append(f"reads in flight across an eviction got {[r for r, _ in results]}")

    # The page fills again and reads back
    for line in range(8):
        await env.up.read(line_address(page, line), LINE_BYTES)
    for other in others:
        await env.up.read(line_address(other, 0), LINE_BYTES)
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_more_missing_pages_than_mshrs(dut):
    """Reads and writes to more missing pages than there are MSHRs, all at once, all complete."""
    rng = random.Random(SEED + 3)
    env = Env(dut, EnvConfig(seed=SEED, page_count=64, jitter=40))
    await env.reset()
    await env.bring_up()
    failures = []

    # Reads of fresh pages, each a miss
    started = env.cycle()
    jobs = [env.up.read(line_address(page, page % PAGE_LINES), LINE_BYTES, arid=page % 32) for page in range(24)]
    results = await with_timeout(run_all(jobs), 400000, "ns")
    env.note(f"24 reads of missing pages took {env.cycle() - started} cycles")
    if any(response != OKAY for response, _ in results):
        failures.append(f"reads of missing pages got {sorted(set(r for r, _ in results))}")

    # Writes to other fresh pages, then reads behind them on the same pages
    started = env.cycle()
    jobs = []
    for page in range(24, 48):
        jobs.append(env.up.write(line_address(page, 1), random_line(rng), awid=page % 16))
        jobs.append(env.up.read(line_address(page, 1), LINE_BYTES, arid=page % 32))
    await with_timeout(run_all(jobs), 400000, "ns")
    env.note(f"24 writes and 24 reads on missing pages took {env.cycle() - started} cycles")
    misses = await env.regs.counter(reg.META_MISS)
    env.note(f"META_MISS {misses}")

    for page in range(24, 48):
        await env.up.read(line_address(page, 1), LINE_BYTES)
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_same_line_chains(dut):
    """Chains of reads, full writes and partial writes on one line, issued back to back."""
    rng = random.Random(SEED + 4)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, jitter=30, dn_accept_rate=0.7))
    await env.reset()
    await env.bring_up()
    env.up.set_backpressure(rng, 0.8)

    kinds = {"read": 0, "write": 0, "partial": 0, "zero": 0}
    for round_index in range(12):
        address = line_address(rng.randrange(4), rng.randrange(4))
        tasks = []
        for position in range(10):
            kind = rng.choice(["read", "read", "write", "partial", "zero"])
            kinds[kind] += 1
            ident = rng.randrange(4)
            if kind == "read":
                job = env.up.read(address, LINE_BYTES, arid=ident)
            elif kind == "write":
                job = env.up.write(address, random_line(rng), awid=ident)
            elif kind == "zero":
                job = env.up.write(address, bytes(LINE_BYTES), awid=ident)
            else:
                job = env.up.write(address, random_line(rng), awid=ident, strobes=[rng.getrandbits(64) | 1])
            tasks.append(cocotb.start_soon(job))
            await env.cycles(rng.randrange(0, 3))
        for task in tasks:
            await task
        await env.up.read(address, LINE_BYTES)
    env.note(f"operations issued: {kinds}")
    env.up.set_backpressure(rng, 1.0)
    await env.flush()
    await env.check_image()
    env.finish()


@cocotb.test()
async def test_reads_across_unpack(dut):
    """Reads resolved before PAGE_OP UNPACK frees their chunk return the old line while another page grows into freed chunks."""
    rng = random.Random(SEED + 5)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, pool_count=24, reserve=8))
    await env.reset()
    await env.bring_up()
    failures = []

    page = 6
    for line in range(8):
        await env.up.write(line_address(page, line), random_line(rng))

    # Slow reads in flight, then the unpack, then growth of another page
    env.dram.latency = 400
    reads = [cocotb.start_soon(env.up.read(line_address(page, line), LINE_BYTES, arid=line)) for line in range(8)]
    await env.cycles(30)
    command = cocotb.start_soon(env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True))
    other = 7
    writes = [cocotb.start_soon(env.up.write(line_address(other, line), random_line(rng), awid=line % 8))
              for line in range(0, 64, 8)]
    results = [await read for read in reads]
    done = await with_timeout(command, 400000, "ns")
    growth = [await write for write in writes]
    env.dram.latency = env.config.latency
    grown = await env.regs.counter(reg.GROW)
    free = await env.regs.counter(reg.FREE_CHUNKS)
    env.note(f"reads {[r for r, _ in results]}, PAGE_OP done {done}, growing writes {growth}, GROW {grown}, FREE_CHUNKS {free}")
    if any(response != OKAY for response, _ in results):
        failures.append(f"reads across the unpack got {[r for r, _ in results]}")
    if not done:
        failures.append("PAGE_OP UNPACK was refused")

    # Both pages read back, and the image holds every chunk once
    await read_page(env, page)
    for line in range(0, 64, 8):
        await env.up.read(line_address(other, line), LINE_BYTES)
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_row_neighbours(dut):
    """Back-to-back field updates of lines that share a field-bank row, under steady lookups of that bank."""
    rng = random.Random(SEED + 6)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, latency=30))
    await env.reset()
    await env.bring_up()
    failures = []

    # Lines 0, 4, 8 and 12 share a row when the banks interleave by line index
    page = 8
    row = [0, 4, 8, 12]
    busy_lines = [16, 20, 24, 28]
    for line in busy_lines:
        await env.up.write(line_address(page, line), random_line(rng))
    stop = []

    async def steady_reads():
        count = 0
        while not stop:
            await env.up.read(line_address(page, busy_lines[count % 4]), LINE_BYTES, arid=8 + count % 4)
            count += 1
        return count

    readers = [cocotb.start_soon(steady_reads()) for _ in range(4)]
    for round_index in range(10):
        jobs = []
        for index, line in enumerate(row):
            data = bytes(LINE_BYTES) if (round_index + index) % 2 else random_line(rng)
            jobs.append(env.up.write(line_address(page, line), data, awid=index))

        # Same-line writes back to back on the first line of the row
        jobs.append(env.up.write(line_address(page, row[0]), random_line(rng), awid=0))
        jobs.append(env.up.write(line_address(page, row[0]), bytes(LINE_BYTES), awid=0))
        try:
            await with_timeout(run_all(jobs), 200000, "ns")
        except Exception as error:
            failures.append(f"round {round_index}: writes did not finish ({type(error).__name__})")
            break
        for line in row:
            await env.up.read(line_address(page, line), LINE_BYTES, arid=4)
    stop.append(True)
    counts = [await reader for reader in readers]
    env.note(f"rounds done; {sum(counts)} steady reads of the same bank ran beside them")
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)
