# Smoke test of the top level

import os
import random

import cocotb

from model.flatmem import DECERR, OKAY
from tb import Env, EnvConfig
from tb.env import build_parameters
from tb import regs as reg

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def random_line(rng):
    return bytes(rng.randrange(256) for _ in range(64))


@cocotb.test()
async def test_smoke(dut):
    """Reset, identity registers, bring-up, full, zero and partial lines, then the DRAM image."""
    rng = random.Random(SEED)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, pool_count=64))
    await env.reset()

    # Read the identity and build parameters
    env.note("reading identity registers")
    build = build_parameters()
    expected = {
        reg.ID: reg.ID_VALUE,
        reg.VERSION: reg.VERSION_VALUE,
        reg.PARAMS0: build["WRITE_TRACKERS"] << 24 | build["READ_TRACKERS"] << 16 | build["META_ENTRIES"],
        reg.PARAMS1: build["PAGE_BITS"] << 16 | build["REGIONS"] << 8 | build["BASE_ENTRIES"],
        reg.STATUS: 0,
    }
    for address, value in expected.items():
        got = await env.regs.read(address)
        if address == reg.STATUS:
            # Pool low may already be set, because the empty pool is below RESERVE
            got &= reg.STATUS_ENABLED
        if got != value:
            env.fault(f"register {address:#05x} reads {got:#010x}, expected {value:#010x}")

    # Access while disabled
    env.note("accessing while disabled")
    await env.up.write(0x40, random_line(rng))
    await env.up.read(0x40, 64)

    await env.bring_up()
    env.note("block enabled")

    # Never-written lines read zero
    for address in (0x0, 0x1FC0, 0x5000):
        await env.up.read(address, 64)

    # Full lines, then read them back
    env.note("writing full lines")
    addresses = [0x0, 0x40, 0x1000, 0x1FC0, 0x3000 + 64 * 7]
    for address in addresses:
        response = await env.up.write(address, random_line(rng))
        if response != OKAY:
            env.fault(f"full write at {address:#x} got {response}")
    for address in addresses:
        await env.up.read(address, 64)

    # Zero lines over raw ones and over never-written ones
    env.note("writing zero lines")
    chunks = env.config.pool_base * 512
    for address in (0x40, 0x2000):
        await env.up.write(address, bytes(64))
        started = env.cycle()
        await env.up.read(address, 64)
        data_reads = env.dram.requests_since(started, "read", low=chunks)
        if data_reads:
            env.fault(f"read of the zero line at {address:#x} went to DRAM: {data_reads}")

    # Partial writes: one over a raw line, one that makes a zero line raw
    env.note("writing partial lines")
    await env.up.write(0x1000 + 5, bytes([0xA5] * 9), size=0)
    await env.up.write(0x2000, random_line(rng), strobes=[0x00F0_0000_0000_F00F])
    for address in (0x1000, 0x2000):
        await env.up.read(address, 64)
        await env.up.read(address + 8, 8, size=3)

    # A burst of four lines and a narrow read across them
    env.note("writing a four-line burst")
    await env.up.write(0x4000, b"".join(random_line(rng) for _ in range(4)), awid=3)
    await env.up.read(0x4000, 256, arid=5)
    await env.up.read(0x4020, 128, arid=6, size=4)

    # Pages past PAGE_COUNT get DECERR
    env.note("accessing past PAGE_COUNT")
    beyond = env.config.page_count * 4096
    if await env.up.write(beyond, random_line(rng)) != DECERR:
        env.fault("write past PAGE_COUNT did not get DECERR")
    response, _ = await env.up.read(beyond, 64)
    if response != DECERR:
        env.fault("read past PAGE_COUNT did not get DECERR")

    # Flush and check the image
    await env.flush()
    await env.check_image()
    env.finish()
