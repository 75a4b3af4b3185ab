# Downstream error responses on data reads, fills, data writes and write-backs

import random

import cocotb

from model.golden import OKAY, POISONED, SLVERR
from tb import regs as reg
from scenarios import (SEED, check_failures, pages_outside, read, started_env, sweep, sweep_size, write)


async def expect_report(env, bit, address, what):
    status, error_address, count = await env.regs.error_registers()
    env.note(f"{what}: ERR_STATUS {status:#x}, ERR_ADDR {error_address:#x}, ERR_COUNT {count}")
    env.check(status & bit, f"{what}: ERR_STATUS {status:#x} lacks {bit:#x}")
    env.check(error_address == address, f"{what}: ERR_ADDR {error_address:#x}, expected {address:#x}")
    env.check(count >= 1, f"{what}: ERR_COUNT is {count}")
    state = await env.regs.status()
    env.check(not state & reg.LOCKDOWN, f"{what}: locked down with FAIL_LOCK clear")
    await env.regs.clear_errors()


async def failed_read(env, address, what):
    env.integrity_failure_expected = True
    item = await read(env, address, ident=0x21)
    env.integrity_failure_expected = False
    env.check(item.response == SLVERR, f"{what}: read got {item.response}, expected SLVERR")
    env.check(not any(item.read_data[0]), f"{what}: failed read returned data")
    return item


@cocotb.test()
async def test_data_read_error(dut):
    """SLVERR on a data read fails that read only, reported as READ at the line's address."""
    rng = random.Random(SEED * 29)
    env = await started_env(dut, pages=16, fail_lock=False)
    address = env.geometry.line_address(5, 9)
    await write(env, address, rng.randbytes(64))
    env.dram.inject_error("read", address)
    await failed_read(env, address, "data read error")
    await expect_report(env, reg.ERR_READ, address, "data read error")
    await read(env, address)
    await env.flush()
    await env.check_image()
    check_failures(env, [])


@cocotb.test()
async def test_fill_errors(dut):
    """SLVERR on a leaf block fill and on a node fill fails the reads that waited, reported as READ."""
    env = await started_env(dut, pages=600, fail_lock=False)
    geometry = env.geometry
    for page, level in ((100, 0), (300, 1)):
        node = geometry.path(page)[level]
        node_address = geometry.node_address(*node)
        address = geometry.line_address(page, 3)
        env.dram.inject_error("read", node_address)
        await failed_read(env, address, f"level {level} fill error")
        await expect_report(env, reg.ERR_READ, node_address, f"level {level} fill error")
        item = await read(env, address)
        env.check(item.response == OKAY, f"read after the level {level} fill error got {item.response}")
    await env.flush()
    await env.check_image()
    check_failures(env, [])


@cocotb.test()
async def test_data_write_error(dut):
    """SLVERR on a data write: B SLVERR, WRITE at the line, and the line fails its next read."""
    rng = random.Random(SEED * 31)
    env = await started_env(dut, pages=16, fail_lock=False)
    address = env.geometry.line_address(7, 20)
    await write(env, address, rng.randbytes(64))
    env.dram.inject_error("write", address)
    env.write_errors_expected = True
    response = await write(env, address, rng.randbytes(64))
    env.write_errors_expected = False
    env.check(response == SLVERR, f"write whose downstream B failed got {response}, expected SLVERR")
    await expect_report(env, reg.ERR_WRITE, address, "data write error")
    await failed_read(env, address, "read after a failed write")
    status, error_address, _ = await env.regs.error_registers()
    env.check(status & reg.ERR_DATA_TAG and error_address == address,
              f"read after a failed write reported ERR_STATUS {status:#x} at {error_address:#x}")
    await env.regs.clear_errors()
    env.golden.settle(address, POISONED)
    newest = rng.randbytes(64)
    env.check(await write(env, address, newest) == OKAY, "full write over the failed line failed")
    item = await read(env, address)
    env.check(item.read_data[0] == newest, "line does not read back after a new full write")
    await env.flush()
    await env.check_image()
    check_failures(env, [])


@cocotb.test()
async def test_write_back_error(dut):
    """SLVERR on a leaf write-back during FLUSH: FLUSH_ERROR, WRITE at the leaf, and the leaf fails its next fill."""
    rng = random.Random(SEED * 37)
    env = await started_env(dut, pages=sweep_size() + 100, fail_lock=False)
    geometry = env.geometry
    page = 2
    address = geometry.line_address(page, 1)
    await write(env, address, rng.randbytes(64))
    leaf = geometry.node_address(0, page)
    env.dram.inject_error("write", leaf)
    await env.quiesce()
    completed = await env.regs.flush(allow_refusal=True)
    env.check(not completed, "FLUSH with a failed write-back ended without its error bit")
    command_status = await env.regs.command_status()
    env.check(command_status >> 8 & 0x6 == 0x6, f"CMD_STATUS {command_status:#x} lacks FLUSH_DONE and FLUSH_ERROR")
    await expect_report(env, reg.ERR_WRITE, leaf, "write-back error")

    # Replace every cached entry, then the stale leaf must fail its fill
    await sweep(env, pages_outside(geometry, page, sweep_size()))
    since = env.cycle()
    env.integrity_failure_expected = True
    item = await read(env, address, ident=0x22)
    env.integrity_failure_expected = False
    fetched = [entry for entry in env.dram.requests_since(since, "read") if entry[2] == leaf]
    env.check(fetched, "the sweep left the leaf block cached, so its stale image was never read")
    env.check(item.response == SLVERR, f"read over a stale leaf block got {item.response}, expected SLVERR")
    status, error_address, _ = await env.regs.error_registers()
    env.check(status & reg.ERR_NODE_TAG and error_address == leaf,
              f"stale leaf reported ERR_STATUS {status:#x} at {error_address:#x}")
    check_failures(env, [])
