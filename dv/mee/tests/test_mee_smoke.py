# Smoke test of the engine

import random

import cocotb

from model.golden import DECERR, OKAY, SLVERR
from tb import Env, EnvConfig
from tb import regs as reg
from scenarios import SEED, random_line, random_strobe


@cocotb.test()
async def test_smoke(dut):
    """Reset, identity, bring-up, zero, full and partial lines, a burst, FLUSH and the DRAM image."""
    rng = random.Random(SEED)
    env = Env(dut, EnvConfig(seed=SEED, pages=16))
    await env.reset()
    geometry = env.geometry

    # Read the identity and the state after reset
    env.note("reading identity and status")
    identity = await env.regs.read(reg.ID)
    env.check(identity == reg.ID_VALUE, f"ID reads {identity:#x}, expected {reg.ID_VALUE:#x}")
    status = await env.regs.status()
    env.check(status & (reg.ENABLED | reg.KEY_VALID | reg.KEY_FRESH | reg.INIT_DONE | reg.LOCKDOWN) == 0,
              f"STATUS reads {status:#x} after reset")
    control = await env.regs.control()
    env.check(control == reg.FAIL_LOCK, f"CTRL reads {control:#x} after reset, expected FAIL_LOCK only")
    pages = await env.regs.read(reg.DATA_PAGES)
    env.check(pages == 1, f"DATA_PAGES reads {pages} after reset, expected 1")
    share = await env.regs.read(reg.REKEY_SHARE)
    env.check(share == 2, f"REKEY_SHARE reads {share} after reset, expected 2")

    # Access while disabled
    env.note("accessing while disabled")
    line = geometry.line_address(1, 1)
    env.check(await env.up.write(line, random_line(rng)) == SLVERR, "write while disabled did not get SLVERR")
    response, _ = await env.up.read(line, 64)
    env.check(response == SLVERR, "read while disabled did not get SLVERR")

    await env.bring_up()
    env.note("engine enabled")

    # Never-written lines read zero. A read that misses its counter may send its data read alongside the
    # path fetch, so the lines checked for no DRAM access are read once the page's leaf block is cached.
    for page, index in ((0, 0), (3, 63), (15, 7)):
        await env.up.read(geometry.line_address(page, index), 64)
    started = env.cycle()
    for page, index in ((0, 1), (3, 62), (15, 8)):
        await env.up.read(geometry.line_address(page, index), 64)
    data_reads = env.dram.requests_since(started, "read", low=geometry.data_base,
                                         high=geometry.data_base + 4096 * geometry.pages)
    env.check(not data_reads, f"reads of never-written lines with cached counters went to DRAM: {data_reads[:3]}")

    # Full lines, then read back
    env.note("writing full lines")
    addresses = [geometry.line_address(page, index) for page, index in ((0, 0), (0, 1), (2, 9), (15, 63), (7, 32))]
    for address in addresses:
        env.check(await env.up.write(address, random_line(rng)) == OKAY, f"full write at {address:#x} failed")
    for address in addresses:
        await env.up.read(address, 64)

    # Partial writes over a written line and over a never-written one
    env.note("writing partial lines")
    await env.up.write(addresses[2] + 5, bytes([0xA5] * 9), size=0)
    await env.up.write(geometry.line_address(4, 4), random_line(rng), strobes=[random_strobe(rng)])
    for address in (addresses[2], geometry.line_address(4, 4)):
        await env.up.read(address, 64)
        await env.up.read(address + 8, 8, size=3)

    # Four-line burst and narrow reads across it
    env.note("writing a four-line burst")
    base = geometry.line_address(9, 4)
    await env.up.write(base, b"".join(random_line(rng) for _ in range(4)), awid=3)
    await env.up.read(base, 256, arid=5)
    await env.up.read(base + 0x20, 128, arid=6, size=4)

    # Exclusive access gets OKAY
    env.note("exclusive access")
    response = await env.up.write(base, random_line(rng), lock=1)
    env.check(response == OKAY, f"exclusive write got {response}, expected OKAY")

    # Outside every region without BYPASS_EN
    outside = geometry.data_base + 4096 * geometry.pages
    env.check(await env.up.write(outside, random_line(rng)) == DECERR, "write outside every region did not get DECERR")

    # FLUSH and the DRAM image
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    env.finish()
