# Lockdown on an integrity failure

import random

import cocotb

from model.golden import POISONED, SLVERR
from tb import regs as reg
from scenarios import SEED, check_failures, check_locked, read, read_line, started_env, write
from traffic import NO_WRAP, RandomTraffic


@cocotb.test()
async def test_lockdown_under_traffic(dut):
    """A tag mismatch under traffic locks the engine: every later answer is SLVERR and no new AW leaves, until reset."""
    rng = random.Random(SEED * 43)
    env = await started_env(dut, pages=64)
    geometry = env.geometry
    victim = geometry.line_address(3, 3)
    await write(env, victim, rng.randbytes(64))
    pages = [page for page in range(8, 40)]
    traffic = RandomTraffic(env, rng, pages, workers=8, kinds={"line": 3, "incr": 1})
    await traffic.run(60)

    # Tamper while traffic runs; answers around the lockdown may be either kind
    env.integrity_failure_expected = True
    running = cocotb.start_soon(traffic.run(300))
    await env.cycles(200)
    env.dram.flip_bit(victim, 5)
    item = await read(env, victim, ident=0x30)
    env.check(item.response == SLVERR and not any(item.read_data[0]), "tampered read was not SLVERR with zero data")
    locked_from = item.first_beat_cycle + 2
    await running
    env.locked = True
    env.integrity_failure_expected = False
    state = await env.regs.status()
    env.check(state & reg.LOCKDOWN, f"STATUS {state:#x} lacks LOCKDOWN after a data tag mismatch")
    status, address, count = await env.regs.error_registers()
    env.check(status & reg.ERR_DATA_TAG and address == victim and count >= 1,
              f"error registers read {status:#x}, {address:#x}, {count}")
    await check_locked(env, locked_from)

    # Disable and enable do not clear it
    await env.regs.set_control(enable=False)
    await env.regs.set_control(enable=True)
    state = await env.regs.status()
    env.check(state & reg.LOCKDOWN, "LOCKDOWN cleared by disable and enable")
    item = await read(env, geometry.line_address(9, 1))
    env.check(item.response == SLVERR, f"read after re-enable in lockdown got {item.response}")

    # Only reset clears it
    await env.reset()
    state = await env.regs.status()
    env.check(not state & reg.LOCKDOWN, f"STATUS {state:#x} still shows LOCKDOWN after reset")
    check_failures(env, [])


@cocotb.test()
async def test_no_lockdown_without_fail_lock(dut):
    """With FAIL_LOCK clear a tag mismatch answers only its own read and other traffic runs on."""
    rng = random.Random(SEED * 47)
    env = await started_env(dut, pages=64, fail_lock=False)
    geometry = env.geometry
    victim = geometry.line_address(3, 3)
    await write(env, victim, rng.randbytes(64))
    env.dram.flip_bit(victim, 300)
    env.integrity_failure_expected = True
    failing = read_line(env, victim, ident=0x31)
    traffic = RandomTraffic(env, rng, range(8, 40), workers=8, kinds=NO_WRAP)
    env.integrity_failure_expected = False
    await traffic.run(200)
    env.integrity_failure_expected = True
    item = await env.master.finish_read(failing)
    env.integrity_failure_expected = False
    env.check(item.response == SLVERR, f"tampered read got {item.response}")
    state = await env.regs.status()
    env.check(not state & reg.LOCKDOWN, "locked down with FAIL_LOCK clear")
    status, address, count = await env.regs.error_registers()
    env.check(status == reg.ERR_DATA_TAG and address == victim and count == 1,
              f"error registers read {status:#x}, {address:#x}, {count}; expected one data tag report")
    env.golden.settle(victim, POISONED)
    await env.flush()
    report = await env.check_image()
    env.check(report.faults == [], "DRAM image faults after a failure without lockdown")
    check_failures(env, [])
