# KEY_LOAD, INIT, ENABLE and FLUSH rules and the configuration registers

import random

import cocotb

from model.geometry import Geometry
from tb import Env, EnvConfig
from tb import regs as reg
from tb.regs import DONE, ERROR, FLUSH, INIT, KEY_LOAD
from scenarios import SEED, check_failures

INIT_TARGET_SLOPE = 1.25
INIT_TARGET_OFFSET = 1000


async def timed_command(env, command, limit):
    """Start a command and poll CMD_STATUS back to back; returns (cycles, completed without error)."""
    await env.regs.start(command)
    started = env.cycle()
    while True:
        status = await env.regs.command_status() >> {KEY_LOAD: 0, INIT: 4, FLUSH: 8}[command]
        if status & (DONE | ERROR):
            return env.cycle() - started, not status & ERROR
        if env.cycle() - started > limit:
            return None, False


async def refused(env, command, what):
    """Start a command that must be refused: its error bit at once and nothing else."""
    await env.regs.start(command)
    status = await env.regs.command_status()
    bits = status >> {KEY_LOAD: 0, INIT: 4, FLUSH: 8}[command] & 0x7
    env.check(bits == ERROR, f"{what}: CMD_STATUS {status:#x}, expected only the command's error bit")


async def enable_refused(env, what):
    await env.regs.write(reg.CMD_STATUS, reg.ENABLE_ERROR)
    await env.regs.set_control(enable=True)
    control = await env.regs.control()
    status = await env.regs.command_status()
    env.check(not control & reg.ENABLE, f"{what}: ENABLE was taken")
    env.check(status & reg.ENABLE_ERROR, f"{what}: ENABLE_ERROR not set, CMD_STATUS {status:#x}")


async def enable_taken(env, what):
    await env.regs.set_control(enable=True)
    state = await env.regs.status()
    env.check(state & reg.ENABLED, f"{what}: ENABLE refused, STATUS {state:#x}, "
                                   f"CMD_STATUS {await env.regs.command_status():#x}")


@cocotb.test()
async def test_key_init_enable_rules(dut):
    """Review finding E2: INIT and ENABLE are refused without a new KEY_LOAD, each with its error bit."""
    rng = random.Random(SEED * 41)
    env = Env(dut, EnvConfig(seed=SEED, pages=40))
    await env.reset()
    regs = env.regs
    await regs.write_geometry(env.geometry)

    env.note("after reset: INIT, FLUSH and ENABLE refused")
    await refused(env, INIT, "INIT before any KEY_LOAD")
    await refused(env, FLUSH, "FLUSH before any KEY_LOAD")
    await enable_refused(env, "ENABLE before any KEY_LOAD")

    env.note("KEY_LOAD, then ENABLE still refused until INIT")
    await regs.write_key(env.config.key)
    cycles, completed = await timed_command(env, KEY_LOAD, 2000)
    env.check(completed and cycles < 100, f"KEY_LOAD took {cycles} cycles (completed {completed}), target under 100")
    state = await regs.status()
    env.check(state & (reg.KEY_VALID | reg.KEY_FRESH) == reg.KEY_VALID | reg.KEY_FRESH,
              f"STATUS {state:#x} after KEY_LOAD lacks KEY_VALID or KEY_FRESH")
    await enable_refused(env, "ENABLE after KEY_LOAD without INIT")
    await regs.init()
    state = await regs.status()
    env.check(state & reg.INIT_DONE and not state & reg.KEY_FRESH, f"STATUS {state:#x} after INIT")
    env.check_init_image()
    await enable_taken(env, "ENABLE after KEY_LOAD and INIT")

    env.note("commands while enabled")
    await refused(env, KEY_LOAD, "KEY_LOAD while enabled")
    await refused(env, INIT, "INIT while enabled")

    env.note("configuration writes while enabled are ignored")
    await regs.write(reg.DATA_PAGES, 7)
    pages = await regs.read(reg.DATA_PAGES)
    env.check(pages == env.geometry.pages, f"DATA_PAGES reads {pages} after a write while enabled")
    await regs.write(reg.CTRL, reg.ENABLE | reg.BYPASS_EN)
    control = await regs.control()
    env.check(control == reg.ENABLE | reg.FAIL_LOCK, f"CTRL reads {control:#x} after BYPASS_EN and FAIL_LOCK changes while enabled")

    env.note("disable, then INIT again under the same key")
    await env.disable()
    await refused(env, INIT, "second INIT without a new KEY_LOAD")
    await enable_taken(env, "ENABLE again after the same INIT")
    await env.disable()

    env.note("a new KEY_LOAD clears INIT_DONE, so ENABLE waits for its INIT")
    await regs.key_load(rng.randbytes(32))
    await enable_refused(env, "ENABLE after a new KEY_LOAD without INIT")
    await regs.init()
    await enable_taken(env, "ENABLE after the new KEY_LOAD and INIT")
    check_failures(env, [])


@cocotb.test()
async def test_configuration_checks(dut):
    """TREE_LEVELS and TREE_BYTES follow DATA_PAGES, a layout change clears INIT_DONE, and ENABLE refuses overlapping
    regions, a region past 2^40 and DATA_PAGES of zero even after KEY_LOAD and INIT."""
    env = Env(dut, EnvConfig(seed=SEED, pages=100))
    await env.reset()
    regs = env.regs
    geometry = env.geometry
    await regs.write_geometry(geometry)
    await regs.key_load(env.config.key)
    await regs.init()

    for pages in (1, 64, 100, 513, (1 << 21) + 1, 1 << 24):
        await regs.write(reg.DATA_PAGES, pages)
        shape = await regs.tree_shape()
        expected = Geometry(0, pages, 0, 0, 0)
        env.check(shape == (expected.levels, expected.tree_bytes),
                  f"DATA_PAGES {pages}: TREE_LEVELS and TREE_BYTES read {shape}, "
                  f"expected {(expected.levels, expected.tree_bytes)}")
    state = await regs.status()
    env.check(not state & reg.INIT_DONE, f"STATUS {state:#x} keeps INIT_DONE after DATA_PAGES changed")
    await regs.write(reg.DATA_PAGES, geometry.pages)
    await enable_refused(env, "ENABLE after a layout change without a new INIT")

    bad = [
        ("data over the counter region", Geometry(geometry.counter_base - 4096, geometry.pages, geometry.counter_base,
                                                  geometry.tag_base, geometry.tree_base)),
        ("tag over the tree region", Geometry(geometry.data_base, geometry.pages, geometry.counter_base,
                                              geometry.tree_base - 64, geometry.tree_base)),
        ("tree past 2^40", Geometry(geometry.data_base, geometry.pages, geometry.counter_base, geometry.tag_base,
                                    (1 << 40) - 64)),
        ("zero pages", Geometry(geometry.data_base, 0, geometry.counter_base, geometry.tag_base, geometry.tree_base)),
    ]
    for name, layout in bad:
        env.check(not layout.valid(), f"the model accepts the layout with {name}")
        await regs.write_geometry(layout)
        await regs.key_load(env.rng.randbytes(32))
        await regs.init(allow_refusal=True)
        await enable_refused(env, name)
    await regs.write_geometry(geometry)
    await regs.key_load(env.config.key)
    await regs.init()
    await enable_taken(env, "ENABLE with the valid layout after KEY_LOAD and INIT")
    check_failures(env, [])


@cocotb.test()
async def test_register_access(dut):
    """Key registers read zero, unlisted addresses read zero with PSLVERR, a write to ID is ignored, and of several
    command bits written at once only the lowest is taken."""
    env = Env(dut, EnvConfig(seed=SEED, pages=8))
    await env.reset()
    regs = env.regs
    for index in range(8):
        await regs.write(reg.KEY0 + 4 * index, 0xA5A5A5A5)
        value, error = await regs.probe(reg.KEY0 + 4 * index)
        env.check(value == 0 and not error, f"KEY{index} reads {value:#x} (PSLVERR {int(error)})")
    for address in (0x014, 0x074, 0x0B8, 0x7FC, 0xC00):
        value, error = await regs.probe(address)
        env.check(value == 0 and error, f"unlisted register {address:#05x} reads {value:#x}, PSLVERR {int(error)}")
        _, error = await regs.probe(address, 0xFFFFFFFF)
        env.check(error, f"write to unlisted register {address:#05x} did not get PSLVERR")
    await regs.write(reg.ID, 0)
    identity = await regs.read(reg.ID)
    env.check(identity == reg.ID_VALUE, f"ID reads {identity:#x} after a write")

    # Several command bits at once: the lowest is taken and the others refused
    await regs.write_key(env.config.key)
    await regs.write(reg.CMD, 1 << KEY_LOAD | 1 << INIT | 1 << FLUSH)
    completed = await regs.wait(KEY_LOAD)
    status = await regs.command_status()
    env.check(completed, f"KEY_LOAD written with INIT and FLUSH did not complete, CMD_STATUS {status:#x}")
    env.check(status >> 4 & ERROR and status >> 8 & ERROR and not status >> 4 & DONE,
              f"INIT and FLUSH written with KEY_LOAD were not refused, CMD_STATUS {status:#x}")
    check_failures(env, [])


@cocotb.test()
async def test_init_cycles(dut):
    """INIT of 4,700 nodes ends within 1.25 x nodes + 1,000 cycles, with the exact INIT image."""
    env = Env(dut, EnvConfig(seed=SEED, pages=4100, latency=80))
    await env.reset()
    await env.regs.write_geometry(env.geometry)
    await env.regs.key_load(env.config.key)
    nodes = env.geometry.node_count
    cycles, completed = await timed_command(env, INIT, 10 * nodes)
    env.check(cycles is not None, f"INIT did not end within {10 * nodes} cycles")
    env.check(completed, "INIT ended with its error bit")
    target = INIT_TARGET_SLOPE * nodes + INIT_TARGET_OFFSET
    dut._log.info("figure (make mee-top ONLY=test_mee_commands): INIT of %d nodes took %s cycles, "
                  "target %.0f", nodes, cycles, target)
    env.check(cycles is not None and cycles <= target, f"INIT took {cycles} cycles, target {target:.0f}")
    env.check_init_image()
    check_failures(env, [])
