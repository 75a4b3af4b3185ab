# Every burst type and size

import random

import cocotb

from model.bursts import FIXED, INCR, WRAP, beat_addresses, illegal, lane_masks
from model.golden import DECERR, OKAY, SLVERR
from scenarios import SEED, check_failures, started_env


async def burst(env, rng, address, size, beats, kind, ident, partial=False):
    data = [rng.randbytes(64) for _ in range(beats)]
    strobes = [mask & (rng.getrandbits(64) if partial else mask) for mask in lane_masks(address, size, beats, kind)]
    response = await env.master.write(address, size, beats, kind, data, strobes, ident=ident)
    item = await env.master.read(address, size, beats, kind, ident=ident + 1)
    return response, item


@cocotb.test()
async def test_burst_types(dut):
    """INCR, WRAP and FIXED at every size, written and read back, full and partial."""
    rng = random.Random(SEED * 7)
    env = await started_env(dut, pages=32)
    geometry = env.geometry
    cases = 0
    for kind, lengths in ((INCR, (1, 2, 3, 4, 7, 16)), (WRAP, (2, 4, 8, 16)), (FIXED, (1, 2, 5))):
        for size in range(7):
            for beats in lengths:
                page = rng.randrange(geometry.pages)
                offset = rng.randrange(4096 - 64 * 16)
                if kind == WRAP:
                    offset &= ~((1 << size) - 1)
                address = geometry.data_base + 4096 * page + offset
                if illegal(address, size, beats, kind):
                    continue
                addresses = beat_addresses(address, size, beats, kind)
                if any(beat // 4096 != address // 4096 for beat in addresses):
                    continue
                await burst(env, rng, address, size, beats, kind, ident=2 * (cases % 60), partial=cases % 3 == 2)
                cases += 1
    env.note(f"{cases} bursts written and read back")
    env.check(cases > 60, f"only {cases} burst shapes were legal")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_incr_across_4k(dut):
    """An INCR burst running past a 4 KiB boundary takes the addresses of AXI4's formula, into the next page."""
    rng = random.Random(SEED * 11)
    env = await started_env(dut, pages=8)
    geometry = env.geometry
    for size, beats in ((6, 4), (5, 6), (3, 20)):
        address = geometry.line_address(2, 63) + 64 - (1 << size) * (beats // 2)
        env.note(f"INCR of {beats} beats of {1 << size} bytes from {address:#x}")
        response, item = await burst(env, rng, address, size, beats, INCR, ident=4)
        env.check(response == OKAY and item.response == OKAY, f"burst across 4 KiB got {response}, {item.response}")
    await env.flush()
    await env.check_image()
    check_failures(env, [])


@cocotb.test()
async def test_burst_across_regions(dut):
    """A burst from the last data line into the counter region and one from outside into the data region.

    Each line gets its own region's answer, and a write burst's B is the worst of its lines.
    """
    rng = random.Random(SEED * 13)
    env = await started_env(dut, pages=4, data_base=0x4000_0000, metadata_base=0x4000_4000)
    geometry = env.geometry
    last = geometry.line_address(geometry.pages - 1, 62)
    env.check(geometry.region_of(last + 128) == "counter", "layout does not put the counter region after the data")
    response, item = await burst(env, rng, last, 6, 4, INCR, ident=8)
    env.check(response == SLVERR, f"write from data into the counter region got {response}, expected SLVERR")
    env.check(item.beat_responses == [OKAY, OKAY, SLVERR, SLVERR],
              f"read from data into the counter region got beats {item.beat_responses}")
    start = geometry.data_base - 128
    response, item = await burst(env, rng, start, 6, 4, INCR, ident=10)
    env.check(response == DECERR, f"write from outside into data got {response}, expected DECERR")
    env.check(item.beat_responses == [DECERR, DECERR, OKAY, OKAY],
              f"read from outside into data got beats {item.beat_responses}")
    await env.flush()
    await env.check_image()
    check_failures(env, [])
