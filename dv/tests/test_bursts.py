# Upstream bursts of every type and size, and bursts across 4 KiB

import os
import random

import cocotb

from model.bursts import FIXED, FIXED_MAX_BEATS, INCR, MAX_SIZE, PAGE_BYTES, WRAP, WRAP_LENGTHS, beat_addresses
from model.flatmem import DECERR, OKAY
from tb import Env, EnvConfig
from tb.bursts import BurstMaster, random_beats

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_COUNT = 16
IN_FLIGHT = 8


async def started(dut, seed, ready_rate=1.0, **options):
    env = Env(dut, EnvConfig(seed=seed, page_count=PAGE_COUNT, latency=30, jitter=10, **options))
    port = BurstMaster(env, ready_rate=ready_rate, seed=seed)
    await env.reset()
    await env.bring_up()
    return env, port


async def run_batches(jobs, size=IN_FLIGHT):
    """Run coroutines a batch at a time and return their results in order."""
    results = []
    for first in range(0, len(jobs), size):
        tasks = [cocotb.start_soon(job) for job in jobs[first:first + size]]
        results += [await task for task in tasks]
    return results


async def write_then_read(env, port, rng, bursts, strobe_rate=0.7):
    """Write every burst with random data and strobes, a batch at a time, then read each back with the same burst."""
    writes = []
    for index, (address, size, beats, burst) in enumerate(bursts):
        data, strobes = random_beats(rng, address, size, beats, burst, strobe_rate)
        writes.append(port.write(address, size, beats, burst, data, strobes, ident=index % IN_FLIGHT,
                                 sideband=rng.getrandbits(12)))
    responses = await run_batches(writes)
    reads = [port.read(address, size, beats, burst, ident=16 + index % IN_FLIGHT, sideband=rng.getrandbits(12))
             for index, (address, size, beats, burst) in enumerate(bursts)]
    results = await run_batches(reads)
    return responses, [result.response for result in results]


async def finish(env):
    await env.flush()
    await env.check_image()
    env.finish()


@cocotb.test()
async def test_wrap_every_length_and_offset(dut):
    """WRAP writes and reads of every size, every legal length and every start offset in the window, with random strobes."""
    rng = random.Random(SEED)
    env, port = await started(dut, SEED)
    for size in range(MAX_SIZE + 1):
        bursts = []
        for beats in WRAP_LENGTHS:
            window = beats << size
            for offset in range(beats):
                page = rng.randrange(PAGE_COUNT)
                lower = page * PAGE_BYTES + rng.randrange(PAGE_BYTES // window) * window
                bursts.append((lower + (offset << size), size, beats, WRAP))
        rng.shuffle(bursts)
        writes, reads = await write_then_read(env, port, rng, bursts)
        env.note(f"WRAP size {1 << size}: {len(bursts)} bursts, B {sorted(set(writes))}, R {sorted(set(reads))}")
    await finish(env)


@cocotb.test()
async def test_incr_and_fixed_every_size(dut):
    """INCR and FIXED writes and reads of every size, from unaligned starts, with random strobes and R and B backpressure."""
    rng = random.Random(SEED + 1)
    env, port = await started(dut, SEED + 1, ready_rate=0.7)
    for size in range(MAX_SIZE + 1):
        width = 1 << size
        bursts = []
        for beats in (1, 2, 3, rng.randrange(4, 17), rng.randrange(17, 65)):
            span = beats * width
            page = rng.randrange(PAGE_COUNT)
            start = page * PAGE_BYTES + rng.randrange(PAGE_BYTES - span)
            bursts.append((start, size, beats, INCR))
        for beats in (1, 2, rng.randrange(3, FIXED_MAX_BEATS + 1), FIXED_MAX_BEATS):
            page = rng.randrange(PAGE_COUNT)
            bursts.append((page * PAGE_BYTES + rng.randrange(PAGE_BYTES), size, beats, FIXED))
        rng.shuffle(bursts)
        writes, reads = await write_then_read(env, port, rng, bursts)
        env.note(f"INCR and FIXED size {width}: {len(bursts)} bursts, B {sorted(set(writes))}, R {sorted(set(reads))}")

    # Full strobes on narrow FIXED bursts, whose beats overwrite one another
    bursts = [(page * PAGE_BYTES + rng.randrange(PAGE_BYTES), rng.randrange(MAX_SIZE), FIXED_MAX_BEATS, FIXED)
              for page in range(4)]
    await write_then_read(env, port, rng, bursts, strobe_rate=1.0)

    # The longest INCR bursts, one narrow and one a whole page
    bursts = [(3 * PAGE_BYTES + 5, 0, 256, INCR), (7 * PAGE_BYTES, 4, 256, INCR)]
    writes, reads = await write_then_read(env, port, rng, bursts)
    env.note(f"256-beat INCR bursts: B {writes}, R {reads}")
    await finish(env)


@cocotb.test()
async def test_bursts_across_4k(dut):
    """INCR bursts that run past the end of a page go on into the next one, and beats at or past PAGE_COUNT get DECERR."""
    rng = random.Random(SEED + 2)
    env, port = await started(dut, SEED + 2)
    failures = []
    last = (PAGE_COUNT - 1) * PAGE_BYTES
    cases = [
        ("full lines into the next page", 3 * PAGE_BYTES + 0xF80, 6, 4, OKAY),
        ("narrow unaligned into the next page", 4 * PAGE_BYTES + 0xFFE, 2, 4, OKAY),
        ("bytes into the next page", 5 * PAGE_BYTES + 0xFF9, 0, 16, OKAY),
        ("four pages of full lines", 8 * PAGE_BYTES + 0x800, 6, 256, OKAY),
        ("full lines into PAGE_COUNT", last + 0xF80, 6, 4, DECERR),
        ("narrow into PAGE_COUNT", last + 0xFF8, 0, 16, DECERR),
        ("halfwords from PAGE_COUNT into the next page", PAGE_COUNT * PAGE_BYTES + 0xFFC, 1, 8, DECERR),
        ("full lines past the top of the address space", (1 << 40) - 0x80, 6, 4, DECERR),
    ]
    for what, address, size, beats, expected in cases:
        data, strobes = random_beats(rng, address, size, beats, INCR)
        pages = sorted({beat // PAGE_BYTES for beat in beat_addresses(address, size, beats, INCR)})
        response = await port.write(address, size, beats, INCR, data, strobes, ident=3)
        item = await port.read(address, size, beats, INCR, ident=4)
        env.note(f"{what}: pages {pages}, B {response}, R {item.response}, beat responses {sorted(set(item.beat_responses))}")
        if response != expected or item.response != expected:
            failures.append(f"{what}: B {response} and R {item.response}, expected {expected}")

    # The lines in range were written, and a beat past the top of the address space did not wrap into page 0
    for address in (3 * PAGE_BYTES + 0xF80, 4 * PAGE_BYTES + 0xFC0, 5 * PAGE_BYTES, last + 0xFC0, last + 0xF80, 0x0, 0x40):
        await port.read(address - address % 64, 6, 1, INCR, ident=5)
    await finish(env)
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_random_bursts(dut):
    """Random legal bursts of every type, with IDs shared across bursts in flight, R and B backpressure."""
    rng = random.Random(SEED + 3)
    env, port = await started(dut, SEED + 3, ready_rate=0.8)
    jobs = []
    for index in range(240):
        size = rng.randrange(MAX_SIZE + 1)
        kind = rng.choice((INCR, INCR, WRAP, FIXED))
        page = rng.randrange(PAGE_COUNT)
        if kind == WRAP:
            beats = rng.choice(WRAP_LENGTHS)
            window = beats << size
            address = page * PAGE_BYTES + rng.randrange(PAGE_BYTES // window) * window + (rng.randrange(beats) << size)
        elif kind == FIXED:
            beats = rng.randrange(1, FIXED_MAX_BEATS + 1)
            address = page * PAGE_BYTES + rng.randrange(PAGE_BYTES)
        else:
            beats = rng.randrange(1, 33)
            address = page * PAGE_BYTES + rng.randrange(PAGE_BYTES - (beats << size) + 1)
        ident = rng.randrange(4)
        if rng.random() < 0.5:
            data, strobes = random_beats(rng, address, size, beats, kind)
            jobs.append(port.write(address, size, beats, kind, data, strobes, ident=ident))
        else:
            jobs.append(port.read(address, size, beats, kind, ident=ident))
    await run_batches(jobs, size=16)
    env.note(f"{len(jobs)} random bursts done")
    await finish(env)
