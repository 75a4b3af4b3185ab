# Lockdown on an integrity failure

import random

import cocotb

from model.crypto import Engine
from model.golden import OKAY, POISONED, SLVERR, GoldenMemory
from tb import regs as reg
from scenarios import SEED, check_failures, check_locked, read, read_line, started_env, write, write_line
from traffic import NO_WRAP, RandomTraffic
from reencryption import MINOR_LIMIT, page_lines, page_tag_blocks, write_times

HELD_LATENCY = 60
HELD_ADDRESS_PERIOD = 5
LOCKDOWN_ROUNDS = 12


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


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


async def first_write_presented(env, addresses, limit):
    """Cycle in which the engine first presents a downstream AW to one of the line addresses, or None."""
    dut = env.dut
    for _ in range(limit):
        await env.cycles(1)
        if _high(dut.o_dn_awvalid) and (int(dut.o_dn_awaddr.value) & ~63) in addresses:
            return env.cycle()
    env.fault(f"no downstream AW to the {len(addresses)} addresses within {limit} cycles")
    return None


async def drain_downstream(env, limit=5000):
    """Wait until the DRAM model owes no response and holds no write address."""
    for _ in range(limit):
        if env.dram.outstanding == 0:
            return
        await env.cycles(1)
    env.fault(f"DRAM model still has {env.dram.outstanding} requests outstanding after {limit} cycles")


def check_downstream_clean(env, locked_from):
    """Every downstream response was OKAY, every AW got its W, and no AW was taken after lockdown but the one
    already presented, which the slow AWREADY may take a few cycles late."""
    stats = env.dram.stats
    env.check(stats["write_errors"] == 0 and stats["read_errors"] == 0,
              f"downstream answered {stats['write_errors']} writes and {stats['read_errors']} reads with an error")
    env.check(env.dram.addresses_accepted == env.dram.beats_accepted,
              f"{env.dram.addresses_accepted} downstream AWs taken but {env.dram.beats_accepted} W beats")
    period = env.dram.address_ready_period or 1
    late = env.dram.requests_since(locked_from, "write")
    env.check(len(late) <= 1 and all(entry[0] < locked_from + period for entry in late),
              f"{len(late)} downstream writes taken after lockdown, first {late[:3]}")


async def check_single_report(env, victim, what):
    """ERR_STATUS holds DATA_TAG alone, ERR_ADDR the victim and ERR_COUNT one report.

    Only the mismatch is a report. The errors table gives the SLVERR that
    lockdown answers with no ERR_STATUS bit, no downstream response was an
    error, and nothing else was read that could fail its check.
    """
    status, address, count = await env.regs.error_registers()
    env.note(f"{what}: ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count}")
    env.check(status & reg.ERR_DATA_TAG, f"{what}: ERR_STATUS {status:#x} lacks DATA_TAG")
    env.check(not status & reg.ERR_WRITE, f"{what}: ERR_STATUS {status:#x} has WRITE with every downstream B OKAY")
    env.check(status == reg.ERR_DATA_TAG, f"{what}: ERR_STATUS {status:#x}, expected DATA_TAG alone")
    env.check(address == victim, f"{what}: ERR_ADDR {address:#x}, expected {victim:#x}")
    env.check(count == 1, f"{what}: ERR_COUNT {count}, expected 1 for the one mismatch")


@cocotb.test()
async def test_held_writes_not_reported(dut):
    """A data tag mismatch while a page re-encryption waits on a slow AWREADY locks the engine down, and the
    re-encryption writes held back are answered without a report: ERR_STATUS lacks WRITE and ERR_COUNT is 1."""
    rng = random.Random(SEED * 53)
    env = await started_env(dut, pages=64)
    geometry = env.geometry
    victim = geometry.line_address(10, 10)
    hot = geometry.line_address(3, 5)

    # Victim once, then the hot line up to minor 63
    env.check(await write(env, victim, rng.randbytes(64)) == OKAY, "write of the victim line failed")
    env.note(f"writing {hot:#x} {MINOR_LIMIT} times")
    await write_times(env, hot, MINOR_LIMIT, rng)
    await env.quiesce()

    # Slow DRAM write addresses, and flip bit 2 of byte 9 of the victim's ciphertext
    env.dram.latency = HELD_LATENCY
    env.dram.address_ready_period = HELD_ADDRESS_PERIOD
    env.dram.flip_bit(victim, 8 * 9 + 2)

    # Overflow the hot line, then read the victim once the re-encryption's first write shows
    env.integrity_failure_expected = True
    rewrites = set(page_lines(env, 3) + page_tag_blocks(env, 3))
    overflow = write_line(env, hot, rng.randbytes(64), ident=0x7A)
    shown = await first_write_presented(env, rewrites, 5000)
    env.note(f"first re-encryption write presented in cycle {shown}, reading {victim:#x}")
    item = await read(env, victim, ident=0x11)
    response = await env.master.finish_write(overflow)
    env.integrity_failure_expected = False
    env.locked = True
    locked_from = item.first_beat_cycle + 2
    taken = [entry for entry in env.dram.requests_since(shown or 0, "write") if entry[2] in rewrites]
    env.note(f"lockdown from cycle {locked_from}, {len(taken)} of {len(rewrites)} re-encryption writes taken")

    env.check(item.response == SLVERR and not any(item.read_data[0]),
              f"tampered read got {item.response}, expected SLVERR with zero data")
    env.check(response == SLVERR, f"write waiting on the re-encryption got {response}, expected SLVERR")
    state = await env.regs.status()
    env.check(state & reg.LOCKDOWN, f"STATUS {state:#x} lacks LOCKDOWN after a data tag mismatch")
    env.check(len(taken) < len(rewrites), "the re-encryption finished before the lockdown, so no write was held")

    # Downstream settles with every response OKAY
    await env.quiesce()
    await drain_downstream(env)
    check_downstream_clean(env, locked_from)
    await check_single_report(env, victim, "lockdown during a re-encryption")
    check_failures(env, [])


@cocotb.test()
async def test_lockdown_amid_writes_reported_once(dut):
    """Lockdowns amid write traffic, with a slow AWREADY holding writes back, each report the data tag mismatch
    alone: ERR_STATUS is DATA_TAG and ERR_COUNT is 1, with every downstream B OKAY. Reset starts each round."""
    rng = random.Random(SEED * 59)
    env = await started_env(dut, pages=64)
    geometry = env.geometry
    victim = geometry.line_address(3, 3)
    for number in range(LOCKDOWN_ROUNDS):
        env.note(f"round {number}")
        if number:
            key = rng.randbytes(32)
            await env.reset()
            env.config.key = key
            env.engine = Engine(key)
            env.golden = GoldenMemory(env.kind_of, env._initial_line)
            env.master.memory = env.golden
            env.up.memory = env.golden
            env.dram.address_ready_period = 0
            await env.bring_up()
        env.check(await write(env, victim, rng.randbytes(64)) == OKAY, f"round {number}: write of the victim failed")
        traffic = RandomTraffic(env, rng, range(8, 40), workers=16, read_share=0.1, kinds=NO_WRAP)
        await traffic.run(40)

        # Tamper and read amid writes, with AWREADY on one cycle in a few
        env.dram.address_ready_period = 2 + number % 4
        env.integrity_failure_expected = True
        running = cocotb.start_soon(traffic.run(400))
        await env.cycles(150 + rng.randrange(100))
        env.dram.flip_bit(victim, rng.randrange(512))
        item = await read(env, victim, ident=0x30)
        await running
        env.locked = True
        env.integrity_failure_expected = False
        env.check(item.response == SLVERR and not any(item.read_data[0]),
                  f"round {number}: tampered read got {item.response}, expected SLVERR with zero data")
        state = await env.regs.status()
        env.check(state & reg.LOCKDOWN, f"round {number}: STATUS {state:#x} lacks LOCKDOWN")

        await env.quiesce()
        await drain_downstream(env)
        check_downstream_clean(env, item.first_beat_cycle + 2)
        await check_single_report(env, victim, f"round {number}")
    check_failures(env, [])
