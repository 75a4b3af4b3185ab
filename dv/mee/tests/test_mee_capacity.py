# Cache sizes and read trackers at the ends of their ranges

import random

import cocotb

from model.bursts import INCR
from model.golden import FULL_STROBE, OKAY
from tb.env import build_parameters
from scenarios import SEED, check_failures, started_env
from traffic import RandomTraffic


@cocotb.test()
async def test_working_set_beyond_caches(dut):
    """Traffic over twice as many pages as the counter cache holds leaf blocks and twice the tag blocks it holds,
    then FLUSH and the DRAM image."""
    build = build_parameters()
    rng = random.Random(SEED * 89)
    pages = max(2 * build["CTR_ENTRIES"], build["TAG_ENTRIES"] // 4)
    env = await started_env(dut, pages=pages + 64)
    env.note(f"build {build}: traffic over {pages} pages")
    for number in range(2):
        traffic = RandomTraffic(env, rng, range(pages), workers=16, kinds={"line": 4, "incr": 1, "narrow": 1})
        await traffic.run(5 * pages // 2)
        await env.flush()
        await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_read_trackers(dut):
    """Twice READ_TRACKERS one-line reads issued at once over written lines all return their data."""
    build = build_parameters()
    rng = random.Random(SEED * 97)
    env = await started_env(dut, pages=16)
    geometry = env.geometry
    count = 2 * build["READ_TRACKERS"]
    addresses = [geometry.line_address(index % 16, index // 16) for index in range(count)]
    for address in addresses:
        await env.master.finish_write(env.master.start_write(address, 6, 1, INCR, [rng.randbytes(64)], [FULL_STROBE],
                                                             ident=address >> 6 & 0xFF))
    await env.quiesce()
    started = [env.master.start_read(address, 6, 1, INCR, ident=index % 256) for index, address in enumerate(addresses)]
    responses = [(await env.master.finish_read(item)).response for item in started]
    env.check(all(response == OKAY for response in responses), f"responses {set(responses)}")
    env.note(f"build {build}: {count} reads, at most {env.dram.stats['max_reads']} downstream reads outstanding")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])
