# Review finding E5: read latency with the leaf block and every internal level missing, at T = 6

import random

import cocotb

from model.geometry import Geometry
from model.golden import OKAY
from tb import Env, EnvConfig
from tb import regs as reg
from tb.bursts import BurstMaster
from scenarios import SEED, check_failures, pages_outside, read, sweep, sweep_size, write

LATENCY = 80
TARGET = 2 * LATENCY + 100

# The least DATA_PAGES with six internal levels, and a layout of the same bases whose INIT is short
PAGES = (1 << 21) + 1
INIT_PAGES = 65

# Above the 8 GiB data region
METADATA_BASE = 0x10_0000_0000


async def bring_up_large_tree(env):
    """Leave the engine exactly as INIT of the large tree would, without simulating millions of INIT writes.

    INIT runs on INIT_PAGES pages at the same bases. Its leaf blocks and
    level-1 nodes sit at the addresses of the large tree's first nodes, and
    their INIT images are the same, because a node's image depends only on
    its level and index. The DRAM model answers every other leaf block and
    node with its INIT image. DATA_PAGES is then raised, which the
    configuration rules allow while disabled, and ENABLE finds root and
    caches as INIT left them.
    """
    geometry = env.geometry
    regs = env.regs
    small = Geometry(geometry.data_base, INIT_PAGES, geometry.counter_base, geometry.tag_base, geometry.tree_base)
    await regs.write_geometry(small)
    await regs.set_control(fail_lock=True)
    await regs.key_load(env.config.key)
    await regs.init()
    written = env.dram.stats["writes"]
    differing = [hex(address) for address in env.dram.touched]
    env.note(f"INIT of {small.node_count} nodes at {INIT_PAGES} pages sent {written} writes")
    env.check(written == small.node_count, f"INIT sent {written} writes for {small.node_count} nodes")
    env.check(not differing, f"INIT wrote {len(differing)} lines that differ from the large tree's image: "
                             f"{differing[:4]}")
    await regs.write(reg.DATA_PAGES, geometry.pages)
    levels, tree_bytes = await regs.tree_shape()
    env.check((levels, tree_bytes) == (geometry.levels, geometry.tree_bytes),
              f"TREE_LEVELS and TREE_BYTES read {levels}, {tree_bytes} after raising DATA_PAGES")
    await env.enable()


@cocotb.test()
async def test_cold_path_latency(dut):
    """A read whose leaf block and six internal levels all miss, at L = 80, within 2L + 100 cycles."""
    rng = random.Random(SEED * 67)
    env = Env(dut, EnvConfig(seed=SEED, pages=PAGES, latency=LATENCY, lazy_init_image=True,
                             metadata_base=METADATA_BASE))
    geometry = env.geometry
    env.check(geometry.levels == 6, f"{PAGES} pages give T = {geometry.levels}")
    env.check(geometry.valid(), "the layout's regions overlap")
    await env.reset()
    await bring_up_large_tree(env)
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
