# FLUSH under traffic

import random

import cocotb

from tb import regs as reg
from tb.regs import FLUSH, command_bits, BUSY, DONE, ERROR
from scenarios import SEED, check_failures, started_env
from traffic import NO_WRAP, RandomTraffic


@cocotb.test()
async def test_flush_under_traffic(dut):
    """FLUSH runs while traffic flows and ends without error; a FLUSH while one is busy is refused."""
    rng = random.Random(SEED * 53)
    env = await started_env(dut, pages=600)
    pages = rng.sample(range(env.geometry.pages), 48)
    traffic = RandomTraffic(env, rng, pages, workers=12, kinds=NO_WRAP)
    running = cocotb.start_soon(traffic.run(600))
    refusals_seen = 0
    for number in range(4):
        await env.cycles(300)
        env.note(f"FLUSH {number + 1} under traffic")
        await env.regs.start(FLUSH)
        await env.regs.write(reg.CMD, 1 << FLUSH)
        status = await env.regs.command_status()
        if status & command_bits(FLUSH, BUSY) and not status & command_bits(FLUSH, DONE):
            # The first FLUSH was still busy when the second was written, so the second was refused
            refusals_seen += 1
            env.check(status & command_bits(FLUSH, ERROR), f"FLUSH while busy not refused, CMD_STATUS {status:#x}")
        while status & command_bits(FLUSH, BUSY):
            status = await env.regs.command_status()
        env.check(status & command_bits(FLUSH, DONE), f"FLUSH {number + 1} did not set FLUSH_DONE")
    await running
    env.note(f"{refusals_seen} FLUSH commands were refused while busy")
    env.check(refusals_seen > 0, "no FLUSH was still busy when the next was written, so refusal went untested")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])
