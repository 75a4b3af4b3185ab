# Review finding E5: read latency with the leaf block and every internal level missing, at T = 6

import random

import cocotb

from model.golden import OKAY
from scenarios import SEED, check_failures, pages_outside, read, started_env, sweep, sweep_size, write

LATENCY = 80
TARGET = 2 * LATENCY + 100
INIT_SLOPE = 1.25
INIT_OFFSET = 1000

# The least DATA_PAGES with six internal levels
PAGES = (1 << 21) + 1


@cocotb.test()
async def test_cold_path_latency(dut):
    """Cold read at T = 6 and L = 80 within 2L + 100 cycles, and INIT of 2.4 million nodes within its target.

    The DRAM model answers a read of a leaf block or node that nothing has
    written with its INIT image. During INIT it takes one write per cycle and
    answers each B a cycle later, checks every address and AWID, compares one
    write in 16 with the INIT image and stores none, so INIT runs at full size
    without holding millions of lines. A compared write that differs is
    stored and fails the check below.
    """
    rng = random.Random(SEED * 67)
    env = await started_env(dut, pages=PAGES, latency=LATENCY, lazy_init_image=True, check_init=False)
    geometry = env.geometry
    nodes = geometry.node_count
    env.check(geometry.levels == 6, f"{PAGES} pages give T = {geometry.levels}")

    # INIT wrote every node once, each equal to its image
    written = env.dram.stats["writes"]
    stored = [address for address in env.dram.touched if geometry.node_at(address) is not None]
    env.check(written == nodes, f"INIT sent {written} writes for {nodes} nodes")
    env.check(not stored, f"{len(stored)} INIT writes differ from the INIT image, first at {stored[:1]}")
    env.check(env.dram.lean_checked >= nodes // 16, f"only {env.dram.lean_checked} INIT writes were compared")
    target = INIT_SLOPE * nodes + INIT_OFFSET
    dut._log.info("figure (make mee-top ONLY=test_mee_cold_path): INIT of %d nodes took %d cycles, target %.0f "
                  "(cycles from the INIT write to the poll that saw INIT_DONE)", nodes, env.init_cycles, target)
    env.check(env.init_cycles <= target, f"INIT took {env.init_cycles} cycles, target {target:.0f}")

    # A line whose path is cold, written and flushed, then every cached entry replaced
    page = PAGES - 2
    address = geometry.line_address(page, 7)
    await write(env, address, rng.randbytes(64))
    await env.flush()
    await sweep(env, pages_outside(geometry, page, sweep_size()))
    path = [geometry.node_address(level, index) for level, index in geometry.path(page)]

    measured = []
    for name, target_address in (("written line", address), ("never-written line", geometry.line_address(page - 9, 1))):
        since = env.cycle()
        item = await read(env, target_address, ident=3)
        cycles = item.first_beat_cycle - item.address_cycle
        fetched = {entry[2] for entry in env.dram.requests_since(since, "read")}
        target_path = [geometry.node_address(level, index)
                       for level, index in geometry.path(geometry.page_of(target_address))]
        missing = [hex(node) for node in target_path if node not in fetched]
        env.note(f"{name}: AR to first R beat {cycles} cycles, nodes fetched {len(target_path) - len(missing)} "
                 f"of {len(target_path)}")
        env.check(item.response == OKAY, f"cold read of the {name} got {item.response}")
        if name == "written line":
            env.check(not missing, f"the cold read of the {name} found {missing} cached, so the path was not cold")
            measured.append(cycles)
        dut._log.info("figure (make mee-top ONLY=test_mee_cold_path): cold read of the %s at T = 6, L = %d: "
                      "%d cycles, target %d", name, LATENCY, cycles, TARGET)
        env.check(cycles <= TARGET, f"cold read of the {name} took {cycles} cycles, target {TARGET}")

    await env.flush()
    await env.check_image(sparse=True)
    await env.expect_no_errors()
    check_failures(env, [])
