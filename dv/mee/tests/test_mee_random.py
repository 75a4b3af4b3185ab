# Random traffic against the golden memory and the DRAM image

import random

import cocotb

from scenarios import SEED, check_failures, started_env
from traffic import RandomTraffic

ROUNDS = 3
BURSTS = 300


async def random_rounds(dut, kinds=None, seed_offset=0):
    """Three rounds of random traffic, each ending in FLUSH and the DRAM image check."""
    rng = random.Random(SEED * 101 + seed_offset)
    env = await started_env(dut, pages=600)
    geometry = env.geometry
    pages = rng.sample(range(geometry.pages), 24)
    hot_line = geometry.line_address(pages[0], rng.randrange(64))
    env.note(f"traffic over pages {sorted(pages)}, hot line {hot_line:#x}")
    for number in range(ROUNDS):
        env.note(f"round {number + 1} of {ROUNDS}")
        traffic = RandomTraffic(env, rng, pages, workers=12, hot_line=hot_line, hot_share=0.05, kinds=kinds)
        await traffic.run(BURSTS, hot_writes=30)
        env.note(f"burst shapes: {dict(sorted(traffic.shapes.items()))}")
        await env.flush()
        report = await env.check_image()
    hot_counter = report.counters.get((geometry.page_of(hot_line), geometry.line_of(hot_line)))
    env.note(f"hot line counter {hot_counter}")
    env.check(hot_counter is not None and hot_counter[0] >= 1,
              f"the hot line's page was never re-encrypted (counter {hot_counter})")
    rekeys = await env.regs.read(0x0B4)
    env.note(f"CNT_REKEY reads {rekeys}")
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_random_traffic(dut):
    """Random bursts of every type and size, full and partial, with a hot line that overflows its minor counter.

    Each round ends with FLUSH and the DRAM image check, so counters are also
    checked never to go down from one round to the next.
    """
    await random_rounds(dut)
