# Review finding E5: read latency with the leaf block and every internal level missing, at T = 6

import random

import cocotb

from model.golden import OKAY
from tb import Env, EnvConfig
from tb.regs import INIT
from tb.bursts import BurstMaster
from scenarios import SEED, check_failures, pages_outside, read, sweep, sweep_size, write

LATENCY = 80
TARGET = 2 * LATENCY + 100

# The least DATA_PAGES with six internal levels
PAGES = (1 << 21) + 1
INIT_SLOPE = 1.25
INIT_OFFSET = 1000

# Above the 8 GiB data region
METADATA_BASE = 0x10_0000_0000


@cocotb.test()
async def test_cold_path_latency(dut):
    """A read whose leaf block and six internal levels all miss, at L = 80, within 2L + 100 cycles.

    INIT runs in full over 2,396,751 nodes. While it runs, the DRAM model
    takes one write per cycle and answers its B a cycle later, checks every
    address and AWID, compares one write in 16 with the INIT image and stores
    none. Afterwards it answers a read of a leaf block or node that nothing
    has written with its INIT image, so the tree costs no memory.
    """
    rng = random.Random(SEED * 67)
    env = Env(dut, EnvConfig(seed=SEED, pages=PAGES, latency=LATENCY, lazy_init_image=True,
                             metadata_base=METADATA_BASE))
    geometry = env.geometry
    nodes = geometry.node_count
    env.check(geometry.levels == 6, f"{PAGES} pages give T = {geometry.levels}")
    env.check(geometry.valid(), "the layout's regions overlap")
    await env.reset()

    # Full INIT, its writes taken cheaply
    regs = env.regs
    await regs.write_geometry(geometry)
    await regs.set_control(fail_lock=True)
    await regs.key_load(env.config.key)
    env.dram.start_lean_writes()
    started = env.cycle()
    await regs.start(INIT)
    completed = await regs.wait(INIT, timeout=4 * nodes, poll=1024, progress=100000)
    cycles = env.cycle() - started
    env.dram.stop_lean_writes()
    written = env.dram.stats["writes"]
    stored = [hex(address) for address in env.dram.touched]
    env.note(f"INIT of {nodes} nodes took {cycles} cycles, {written} writes, {env.dram.lean_checked} compared")
    env.check(completed, "INIT ended with its error bit")
    env.check(written == nodes, f"INIT sent {written} writes for {nodes} nodes")
    env.check(env.dram.lean_checked >= nodes // 16 - 1, f"only {env.dram.lean_checked} INIT writes were compared")
    env.check(not stored, f"{len(stored)} compared INIT writes differ from the INIT image: {stored[:4]}")
    target = INIT_SLOPE * nodes + INIT_OFFSET
    dut._log.info("figure (make mee-top ONLY=test_mee_cold_path): INIT of %d nodes took at most %d cycles, "
                  "target %.0f", nodes, cycles, target)
    env.check(cycles <= target, f"INIT took {cycles} cycles, target {target:.0f}")
    await env.enable()
    env.master = BurstMaster(env, seed=env.config.seed)

    # A line written and flushed, then every cached entry replaced from other top-level subtrees
    page = PAGES - 2
    address = geometry.line_address(page, 7)
    await write(env, address, rng.randbytes(64))
    await env.flush()
    await sweep(env, pages_outside(geometry, page, sweep_size()))
    path = [geometry.node_address(level, index) for level, index in geometry.path(page)]

    since = env.cycle()
    item = await read(env, address, ident=3)
    cycles = item.first_beat_cycle - item.address_cycle
    fetched = {entry[2] for entry in env.dram.requests_since(since, "read")}
    missing = [hex(node) for node in path if node not in fetched]
    env.note(f"cold read: AR to first R beat {cycles} cycles, {len(path) - len(missing)} of {len(path)} path nodes "
             f"fetched")
    env.check(item.response == OKAY, f"cold read got {item.response}")
    env.check(not missing, f"the cold read found {missing} cached, so its path was not cold")
    dut._log.info("figure (make mee-top ONLY=test_mee_cold_path): read with the leaf block and all %d internal "
                  "levels missing at L = %d: %d cycles, target %d", geometry.levels, LATENCY, cycles, TARGET)
    env.check(cycles <= TARGET, f"cold read took {cycles} cycles, target {TARGET}")

    await env.flush()
    await env.check_image(sparse=True)
    await env.expect_no_errors()
    check_failures(env, [])
