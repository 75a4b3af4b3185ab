# Region decode, bypass and accesses while disabled

import random

import cocotb

from model.bursts import INCR
from model.golden import DECERR, FULL_STROBE, OKAY, SLVERR, merge
from tb import regs as reg
from scenarios import SEED, check_failures, random_strobe, read, started_env, write


def requests_at(env, since, address):
    return [entry for entry in env.dram.requests_since(since) if entry[2] == address]


@cocotb.test()
async def test_metadata_and_outside(dut):
    """Counter, tag and tree lines get SLVERR, other addresses DECERR, and neither reaches DRAM."""
    rng = random.Random(SEED * 17)
    env = await started_env(dut, pages=100)
    geometry = env.geometry
    targets = [
        ("counter", geometry.node_address(0, 99), SLVERR),
        ("tag", geometry.tag_block_address(8 * 99 + 3), SLVERR),
        ("tree", geometry.node_address(1, 12), SLVERR),
        ("below data", geometry.data_base - 64, DECERR),
        ("above data", geometry.data_base + 4096 * geometry.pages, DECERR),
        ("past the tree", geometry.tree_base + geometry.tree_bytes, DECERR),
    ]
    for name, address, expected in targets:
        env.note(f"accessing the {name} line at {address:#x}")
        since = env.cycle()
        response = await write(env, address, rng.randbytes(64), ident=1)
        env.check(response == expected, f"write to the {name} line got {response}, expected {expected}")
        item = await read(env, address, ident=2)
        env.check(item.response == expected, f"read of the {name} line got {item.response}, expected {expected}")
        reached = requests_at(env, since, address)
        env.check(not reached, f"access to the {name} line reached DRAM: {reached}")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_bypass(dut):
    """With BYPASS_EN, lines outside every region are read and written in plaintext with the upstream strobes."""
    rng = random.Random(SEED * 19)
    env = await started_env(dut, pages=16, bypass=True)
    geometry = env.geometry
    base = 0x1_2000_0000
    operations = 0
    for index in range(24):
        address = base + 64 * rng.randrange(256)
        strobe = FULL_STROBE if index % 2 else random_strobe(rng)
        data = rng.randbytes(64)
        before = env.dram.peek(address)
        response = await write(env, address, data, strobe=strobe, ident=index % 4)
        env.check(response == OKAY, f"bypass write at {address:#x} got {response}")
        expected = merge(before, strobe, data)
        env.check(env.dram.peek(address) == expected, f"bypass write at {address:#x} left other data in DRAM")
        await read(env, address, ident=8)
        operations += 2

    # Same-line order on a bypassed line
    address = base + 64 * 300
    values = [rng.randbytes(64) for _ in range(6)]
    started = [env.master.start_write(address, 6, 1, INCR, [value], [FULL_STROBE], ident=index)
               for index, value in enumerate(values)]
    for item in started:
        await env.master.finish_write(item)
    item = await read(env, address, ident=9)
    env.check(item.read_data[0] == values[-1], "bypassed line does not hold its newest write")
    operations += 7
    bypassed = await env.regs.read(reg.CNT_BYPASS)
    env.check(bypassed == operations, f"CNT_BYPASS reads {bypassed}, {operations} bypassed line operations were sent")

    # Metadata stays refused with BYPASS_EN
    response = await write(env, geometry.node_address(0, 3), rng.randbytes(64))
    env.check(response == SLVERR, f"write to a leaf block with BYPASS_EN got {response}, expected SLVERR")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_disabled(dut):
    """Every access gets SLVERR while the engine is disabled, before and after it has run."""
    rng = random.Random(SEED * 23)
    env = await started_env(dut, pages=16, bypass=True)
    geometry = env.geometry
    address = geometry.line_address(3, 3)
    await write(env, address, rng.randbytes(64))
    await env.quiesce()
    await env.disable()
    since = env.cycle()
    for target in (address, geometry.node_address(0, 1), 0x1_0000_0000):
        response = await write(env, target, rng.randbytes(64))
        env.check(response == SLVERR, f"write to {target:#x} while disabled got {response}")
        item = await read(env, target)
        env.check(item.response == SLVERR, f"read of {target:#x} while disabled got {item.response}")
    requests = env.dram.requests_since(since)
    env.check(not requests, f"accesses while disabled reached DRAM: {requests[:4]}")
    await env.enable()
    item = await read(env, address)
    env.check(item.response == OKAY, "line written before disabling does not read back after enabling")
    await env.flush()
    await env.check_image()
    check_failures(env, [])
