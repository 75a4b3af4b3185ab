# Layout changes while disabled

import random

import cocotb

from model.geometry import Geometry
from model.golden import OKAY
from tb import regs as reg
from tb.env import layout
from scenarios import SEED, check_failures, started_env, write
from traffic import NO_WRAP, RandomTraffic

DWELL = 400


async def change_pages_disabled(env, pages):
    """Write DATA_PAGES while disabled and let the engine run; INIT_DONE must be clear and the shape follow."""
    env.note(f"DATA_PAGES {pages} written while disabled")
    await env.regs.write(reg.DATA_PAGES, pages)
    await env.cycles(DWELL)
    state = await env.regs.status()
    env.check(not state & reg.INIT_DONE, f"DATA_PAGES {pages}: STATUS {state:#x} keeps INIT_DONE")
    if pages:
        shape = await env.regs.tree_shape()
        expected = Geometry(0, pages, 0, 0, 0)
        env.check(shape == (expected.levels, expected.tree_bytes),
                  f"DATA_PAGES {pages}: TREE_LEVELS and TREE_BYTES read {shape}, "
                  f"expected {(expected.levels, expected.tree_bytes)}")


async def enable_refused(env, what):
    await env.regs.write(reg.CMD_STATUS, reg.ENABLE_ERROR)
    await env.regs.set_control(enable=True, fail_lock=env.fail_lock)
    control = await env.regs.control()
    status = await env.regs.command_status()
    env.check(not control & reg.ENABLE, f"{what}: ENABLE was taken")
    env.check(status & reg.ENABLE_ERROR, f"{what}: ENABLE_ERROR not set, CMD_STATUS {status:#x}")


async def start_tree(env, rng, geometry):
    """KEY_LOAD under a new key, INIT and ENABLE, with the reference model restarted on the layout given."""
    key = rng.randbytes(32)
    await env.regs.key_load(key)
    await env.regs.init()
    env.restart_model(key, geometry)
    env.check_init_image()
    await env.enable()


async def traffic_and_image(env, rng, what):
    """Random traffic over every page, then FLUSH and the DRAM image against the model."""
    pages = env.geometry.pages
    env.note(f"{what}: traffic over {pages} pages, T = {env.geometry.levels}")
    traffic = RandomTraffic(env, rng, range(pages), workers=8, kinds=NO_WRAP)
    await traffic.run(300)
    await env.flush()
    report = await env.check_image()
    env.check(report.faults == [], f"{what}: DRAM image faults")


@cocotb.test()
async def test_depth_change_while_disabled(dut):
    """DATA_PAGES written while disabled with values that change the tree's depth, while nodes of the old tree are
    still cached: 300 pages (T = 1) to 40 (T = 0) and to 0, then 40 to 600 (T = 2). Each write clears INIT_DONE and
    trips no assertion, and KEY_LOAD, INIT and ENABLE then run the new tree, checked against the model."""
    rng = random.Random(SEED * 61)
    env = await started_env(dut, pages=300)
    old = env.geometry

    # Old tree with lines spread over its pages, flushed and disabled
    for page in range(0, old.pages, 7):
        address = old.line_address(page, page % 64)
        env.check(await write(env, address, rng.randbytes(64)) == OKAY, f"write of {address:#x} failed")
    await env.flush()
    await env.disable()

    # Shallower tree, and zero pages
    await change_pages_disabled(env, 40)
    await change_pages_disabled(env, 0)
    await enable_refused(env, "ENABLE with DATA_PAGES 0")
    await env.regs.write(reg.DATA_PAGES, 40)
    shallow = Geometry(old.data_base, 40, old.counter_base, old.tag_base, old.tree_base)
    await start_tree(env, rng, shallow)
    await traffic_and_image(env, rng, "40 pages")

    # Deeper tree
    await env.disable()
    await change_pages_disabled(env, 600)
    deep = layout(600)
    await env.regs.write_geometry(deep)
    await start_tree(env, rng, deep)
    await traffic_and_image(env, rng, "600 pages")
    await env.expect_no_errors()
    check_failures(env, [])
