# Failed metadata write-backs, transient and persistent

import os
import random

import cocotb
from cocotb.triggers import with_timeout

from model import encoder
from model.errors import ErrorRegisters
from tb import Env, EnvConfig
from tb import regs as reg
from tb.env import build_parameters

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_LINES = 64
WAYS = 4
LONG_WAIT_NS = 400000

# The page under test, and how many pages of its set and of other sets the traffic touches
PAGE = 5
SET_PAGES = 2 * WAYS
OTHER_PAGES = 24


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def raw_line(rng):
    """A line that only RAW encodes, so a rewrite stays in its slot."""
    while True:
        line = bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))
        if encoder.choose(line) == encoder.RAW:
            return line


def check(failures):
    assert not failures, "; ".join(failures)


def entry_address(env, page):
    return env.config.meta_base + 128 * page


def set_pages(page, count):
    """Other pages that share the page's metadata set."""
    sets = build_parameters()["META_ENTRIES"] // WAYS
    return [page + sets * index for index in range(1, count + 1)]


async def started(dut, rng):
    """Bring-up with room for the set's pages, and the page under test written back once with one chunk."""
    sets = build_parameters()["META_ENTRIES"] // WAYS
    env = Env(dut, EnvConfig(seed=SEED, page_count=PAGE + sets * SET_PAGES + 1, pool_count=128))
    await env.reset()
    await env.bring_up()
    for line in range(8):
        await env.up.write(line_address(PAGE, line), raw_line(rng))
    await env.flush()
    return env


async def grow_and_rewrite(env, rng):
    """Take a second chunk for the page and rewrite line 0 in place, both after its last good write-back."""
    for line in range(8, 16):
        await env.up.write(line_address(PAGE, line), raw_line(rng))
    await env.up.write(line_address(PAGE, 0), raw_line(rng))
    await env.up.wait_idle()


async def flush_result(env):
    """FLUSH, returning True for CMD_DONE and False for CMD_ERROR."""
    await env.up.wait_idle()
    started = env.cycle()
    done = await env.regs.flush(allow_refusal=True)
    env.note(f"FLUSH ended with {'CMD_DONE' if done else 'CMD_ERROR'} after {env.cycle() - started} cycles")
    return done


async def traffic(env, rng, failures, what):
    """Reads of the page's set, writes and reads of other pages, and reads of the page, in bounded time.

    The reads of the set would push the page's entry out of the cache if its
    way could be replaced. Every beat is checked against the flat memory.
    """
    async def run():
        for page in set_pages(PAGE, SET_PAGES):
            await env.up.read(line_address(page, 3), LINE_BYTES)
        for page in range(PAGE + 1, PAGE + 1 + OTHER_PAGES):
            await env.up.write(line_address(page, page % PAGE_LINES), raw_line(rng), awid=page % 16)
            await env.up.read(line_address(page, page % PAGE_LINES), LINE_BYTES, arid=page % 16)
        for line in range(16):
            await env.up.read(line_address(PAGE, line), LINE_BYTES)
        await env.up.wait_idle()

    started = env.cycle()
    try:
        await with_timeout(run(), LONG_WAIT_NS, "ns")
    except Exception as error:
        failures.append(f"{what}: traffic did not finish ({type(error).__name__})")
        return
    env.note(f"{what}: traffic finished in {env.cycle() - started} cycles")


async def check_reports(env, errors, mark, failures, what):
    """One bit 7 report with the entry's address for every failed write-back request logged since a mark.

    Returns the number of failed requests and the new mark.
    """
    for _ in range(8):
        logged = len(env.dram.error_log)
        status, address, count = await env.regs.error_registers()
        if len(env.dram.error_log) == logged:
            break
    failed = env.dram.error_log[mark:logged]
    for _, kind, request, _ in failed:
        if kind != "write" or request != entry_address(env, PAGE):
            failures.append(f"{what}: unexpected failed {kind} at {request:#x}")
        errors.report([(reg.ERR_WRITEBACK, request)])
    env.note(f"{what}: {len(failed)} failed write-backs, ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, "
             f"ERR_COUNT {count}")
    failures += [f"{what}: {fault}" for fault in errors.check(status, address, count)]
    return len(failed), logged


async def clear_reports(env):
    await env.regs.clear_errors()
    await env.regs.probe(reg.ERR_COUNT, 0)
    return ErrorRegisters(), len(env.dram.error_log)


async def final_image(env, failures, what):
    """FLUSH with CMD_DONE, then the DRAM image and the pool accounting against the models."""
    if not await flush_result(env):
        failures.append(f"{what}: FLUSH ended with CMD_ERROR once the write-back works")
    report = await env.check_image()
    env.note(f"{what}: image checked, {report.summary()}")


@cocotb.test()
async def test_writeback_fails_once(dut):
    """A write-back that fails once: FLUSH ends with CMD_ERROR, the entry stays cached and is written back later."""
    rng = random.Random(SEED + 71)
    env = await started(dut, rng)
    failures = []
    address = entry_address(env, PAGE)
    before = env.dram.read(address, 128)

    # Grow the page and rewrite a line in place, then fail the entry's next write-back
    await grow_and_rewrite(env, rng)
    errors, mark = await clear_reports(env)
    env.dram.inject_error("write", address)
    if await flush_result(env):
        failures.append("FLUSH with a failed write-back ended with CMD_DONE")
    failed, mark = await check_reports(env, errors, mark, failures, "after the failed FLUSH")
    if failed != 1:
        failures.append(f"{failed} failed write-backs, expected exactly one")

    # The set's other pages come and go, and every line still reads as last written
    await traffic(env, rng, failures, "after one failure")
    await env.cycles(2 * build_parameters()["META_ENTRIES"])
    await check_reports(env, errors, mark, failures, "after the retry")
    if env.dram.read(address, 128) == before:
        failures.append("the entry was not written back again by itself")

    await final_image(env, failures, "one failure")
    env.finish()
    check(failures)


@cocotb.test()
async def test_writeback_fails_persistently(dut):
    """A write-back that keeps failing: no data or chunk is lost, no other page waits, and FLUSH keeps its error."""
    rng = random.Random(SEED + 72)
    env = await started(dut, rng)
    failures = []
    address = entry_address(env, PAGE)
    before = env.dram.read(address, 128)

    # Grow the page and rewrite a line in place with every write of the entry failing
    await grow_and_rewrite(env, rng)
    errors, mark = await clear_reports(env)
    env.dram.fail_always("write", address)
    for round_index in range(2):
        if await flush_result(env):
            failures.append(f"FLUSH {round_index} with a failing write-back ended with CMD_DONE")
        await traffic(env, rng, failures, f"persistent failure, round {round_index}")
    failed, mark = await check_reports(env, errors, mark, failures, "while the write-back fails")
    if failed < 2:
        failures.append(f"{failed} failed write-backs, expected one for each FLUSH at least")
    if env.dram.read(address, 128) != before:
        failures.append("the entry in DRAM changed although every write-back failed")

    # Once the write-back works the image holds every chunk exactly once
    env.dram.clear_errors("write", address)
    await final_image(env, failures, "persistent failure cleared")
    env.finish()
    check(failures)
