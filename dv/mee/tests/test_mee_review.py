# Review findings E1 and E4

import random

import cocotb

from model.golden import OKAY
from tb import regs as reg
from scenarios import (SEED, check_failures, pages_outside, read, read_line, started_env, sweep, sweep_size, write,
                       write_line)
from traffic import RandomTraffic

TAG_FILL_LATENCIES = (0, 8, 40, 80, 200)
ATTEMPTS = 3


async def tag_miss_round(env, rng, page, extra):
    """Write a line, replace the caches, bring its leaf back, then read it and at once write it.

    Returns whether the read hit its counter and missed its tag block; the
    data checks hold either way.
    """
    geometry = env.geometry
    address = geometry.line_address(page, 20)
    older = rng.randbytes(64)
    await write(env, address, older)
    await env.flush()
    await sweep(env, pages_outside(geometry, page, sweep_size()))

    # Bring the leaf back through a line of another tag block of the page
    await read(env, geometry.line_address(page, 40))
    tag_block = geometry.tag_block_address(geometry.region_line(address) // 8)
    leaf = geometry.node_address(0, page)
    env.dram.extra_latency[tag_block] = extra
    since = env.cycle()
    reading = read_line(env, address, ident=1)
    while reading[1].address_cycle is None:
        await env.cycles(1)
    newer = rng.randbytes(64)
    writing = write_line(env, address, newer, ident=2)
    item = await env.master.finish_read(reading)
    response = await env.master.finish_write(writing)
    env.dram.extra_latency.pop(tag_block)
    reads = [entry[2] for entry in env.dram.requests_since(since, "read")]
    reached = tag_block in reads and leaf not in reads
    env.note(f"extra tag-fill latency {extra}: read at cycle {item.address_cycle}, write at "
             f"{writing[1].address_cycle}, downstream reads {[hex(a) for a in reads]}, case reached {reached}")
    env.check(item.response == OKAY and item.read_data[0] == older,
              f"latency {extra}: the read got {item.response} and "
              f"{'older' if item.read_data[0] == older else 'other'} data")
    env.check(response == OKAY, f"latency {extra}: the write got {response}")
    after = await read(env, address)
    env.check(after.read_data[0] == newer, f"latency {extra}: the line does not read back the write")
    status = await env.regs.read(reg.ERR_STATUS)
    env.check(status == 0, f"latency {extra}: ERR_STATUS {status:#x}")
    return reached


@cocotb.test()
async def test_tag_miss_then_write(dut):
    """Review finding E4: a read that hits its counter but misses its tag block, then at once a write of the line.

    The read must return the older data and the write complete, with no
    integrity failure, at every extra tag-fill latency.
    """
    rng = random.Random(SEED * 59)
    env = await started_env(dut, pages=sweep_size() + 200)
    geometry = env.geometry
    pages = iter(range(geometry.pages - 1, 0, -7))
    for extra in TAG_FILL_LATENCIES:
        # A sweep may leave the tag block cached by chance, so a round that misses the case is tried again
        for attempt in range(ATTEMPTS):
            reached = await tag_miss_round(env, rng, next(pages), extra)
            if reached:
                break
        env.check(reached, f"latency {extra}: no attempt of {ATTEMPTS} read missed its tag block and hit its counter")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_hot_line_reencryption(dut):
    """Review finding E1: one line written continuously re-encrypts its page every 63 writes while other lines of
    the page are read and written, with no integrity failure and every line intact."""
    rng = random.Random(SEED * 61)
    env = await started_env(dut, pages=16)
    geometry = env.geometry
    page = 6
    hot = geometry.line_address(page, 33)
    traffic = RandomTraffic(env, rng, [page], workers=6, kinds={"line": 3, "incr": 1}, hot_line=hot, hot_share=0.1)
    await traffic.run(260, hot_writes=140)
    rekeys = await env.regs.read(reg.CNT_REKEY)
    env.note(f"CNT_REKEY reads {rekeys}")
    await env.flush()
    report = await env.check_image()
    counter = report.counters[(page, 33)]
    env.check(counter[0] >= 2, f"hot line counter {counter} after at least 140 writes, expected two re-encryptions")
    await env.expect_no_errors()
    check_failures(env, [])
