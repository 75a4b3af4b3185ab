# Every command completing and refused while traffic runs

import os
import random

import cocotb

from tb import regs as reg
from test_migration import PAGE_LINES, Traffic, fill_pages, settle, started

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGES = 64
TRAFFIC_PAGES = range(0, 16)
SPARE_POOL_BASE = 0x3000
UNMAPPED_REGISTER = 0x7FC


async def expect(env, failures, name, bit, completes):
    """Run a started command to its end and check CMD_DONE or CMD_ERROR against the command table."""
    done = await env.regs.wait(bit)
    env.note(f"{name}: {'CMD_DONE' if done else 'CMD_ERROR'}")
    if done != completes:
        failures.append(f"{name} ended with {'CMD_DONE' if done else 'CMD_ERROR'}, "
                        f"expected {'CMD_DONE' if completes else 'CMD_ERROR'}")


@cocotb.test()
async def test_commands_under_traffic(dut):
    """Each command completes once and is refused once with foreground bursts in flight."""
    rng = random.Random(SEED + 90)
    env = await started(dut, page_count=PAGES, pool_count=384)
    regs = env.regs
    failures = []
    await fill_pages(env, rng, range(40, PAGES), range(0, PAGE_LINES, 2))

    # Start foreground traffic on pages no command below touches
    traffic = Traffic(env, rng, TRAFFIC_PAGES, partial_share=0.1)
    traffic.start(4)
    await env.cycles(300)

    # Refuse POOL_ADD of zero chunks, then add spare chunks
    await regs.write(reg.POOL_BASE, SPARE_POOL_BASE)
    await regs.write(reg.POOL_COUNT, 0)
    await regs.start(reg.POOL_ADD)
    await expect(env, failures, "POOL_ADD of 0 chunks", reg.POOL_ADD, False)
    await regs.write(reg.POOL_COUNT, 32)
    await regs.start(reg.POOL_ADD)
    await expect(env, failures, "POOL_ADD of 32 chunks", reg.POOL_ADD, True)
    env.pool.update(range(SPARE_POOL_BASE, SPARE_POOL_BASE + 32))

    # Refuse INIT while ENABLE is 1
    await regs.write(reg.INIT_FIRST, 32)
    await regs.write(reg.INIT_COUNT, 4)
    await regs.start(reg.INIT)
    await expect(env, failures, "INIT while enabled", reg.INIT, False)

    # Load a base, refuse a second load of the same entry, retire it, and refuse a retirement of a free entry
    base = bytes(rng.randrange(256) for _ in range(64))
    if not await env.base_load(5, base, allow_refusal=True):
        failures.append("BASE_LOAD of a free entry was refused")
    await regs.write(reg.BASE_INDEX, 5)
    await regs.start(reg.BASE_LOAD)
    await expect(env, failures, "BASE_LOAD of a valid entry", reg.BASE_LOAD, False)
    await regs.write(reg.BASE_INDEX, 9)
    await regs.start(reg.BASE_RETIRE)
    await expect(env, failures, "BASE_RETIRE of a free entry", reg.BASE_RETIRE, False)
    await regs.write(reg.BASE_INDEX, 5)
    await regs.start(reg.BASE_RETIRE)
    await expect(env, failures, "BASE_RETIRE of an unused entry", reg.BASE_RETIRE, True)
    env.base_lines.pop(5, None)

    # Run PAGE_OP on a filled page, and refuse one past PAGE_COUNT
    await regs.write(reg.PAGE_OP_PAGE, 44)
    await regs.write(reg.PAGE_OP_KIND, reg.OP_PACK)
    await regs.start(reg.PAGE_OP)
    await expect(env, failures, "PAGE_OP PACK of page 44", reg.PAGE_OP, True)
    await regs.write(reg.PAGE_OP_PAGE, PAGES)
    await regs.start(reg.PAGE_OP)
    await expect(env, failures, f"PAGE_OP of page {PAGES}", reg.PAGE_OP, False)

    # Walk filled pages, and refuse a commit while the walk runs
    await regs.write_region(1, 40, 24, reg.MODE_COMPRESSED)
    await regs.write(reg.WALK_FIRST, 40)
    await regs.write(reg.WALK_COUNT, 24)
    await regs.start(reg.WALK)
    await regs.start(reg.REGION_COMMIT)
    await expect(env, failures, "REGION_COMMIT during a WALK", reg.REGION_COMMIT, False)
    await expect(env, failures, "WALK of pages 40 to 63", reg.WALK, True)

    # Commit the region, and refuse a WALK while its walk runs
    await regs.write_region(1, 40, 24, reg.MODE_UNCOMPRESSED)
    await regs.start(reg.REGION_COMMIT)
    await regs.start(reg.WALK)
    await expect(env, failures, "WALK during a commit's walk", reg.WALK, False)
    await expect(env, failures, "REGION_COMMIT of pages 40 to 63", reg.REGION_COMMIT, True)

    # Stop the traffic, then refuse a FLUSH started while one runs
    await traffic.stop(failures)
    await settle(env)
    await regs.start(reg.FLUSH)
    await regs.write(reg.CMD, 1 << reg.FLUSH)
    error = await regs.read(reg.CMD_ERROR)
    env.note(f"CMD_ERROR {error:#x} after a second FLUSH")
    if not error >> reg.FLUSH & 1:
        failures.append("FLUSH started while FLUSH runs was not refused")
    await regs.write(reg.CMD_ERROR, 1 << reg.FLUSH)
    await expect(env, failures, "FLUSH", reg.FLUSH, True)

    # Run INIT on the disabled block while upstream bursts get SLVERR
    await env.enable(False)
    traffic.start(2)
    await env.cycles(200)
    await regs.write(reg.INIT_FIRST, 32)
    await regs.write(reg.INIT_COUNT, 4)
    await regs.start(reg.INIT)
    await expect(env, failures, "INIT while disabled", reg.INIT, True)
    env.memory.init_pages(32, 4)
    await traffic.stop(failures)
    await env.enable(True)

    # An unmapped register answers PSLVERR
    await regs.read(UNMAPPED_REGISTER, error_expected=True)
    await regs.write(UNMAPPED_REGISTER, 0, error_expected=True)

    await env.flush()
    await env.check_image()
    for text in failures:
        env.fault(text)
    env.finish()
