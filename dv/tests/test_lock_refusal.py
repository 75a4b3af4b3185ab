# Page operations on a page whose metadata entry cannot be read

import os
import random

import cocotb
from cocotb.triggers import with_timeout

from model import pageops
from model.errors import ErrorRegisters
from model.image import PACKED, UNPACKED, parse_entry
from tb import Env, EnvConfig
from tb import regs as reg

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_COUNT = 16
PAGES = list(range(8))
VICTIM = 5
COMMAND_CYCLES = 40000
CLOCK_NS = 2
STATE_NAMES = {PACKED: "PACKED", UNPACKED: "UNPACKED"}


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def entry_address(env, page):
    return env.config.meta_base + 128 * page


async def entries(env, pages):
    """FLUSH, then parse the entries of some pages from DRAM."""
    await env.flush()
    return {page: parse_entry(env.dram.read(entry_address(env, page), 128)) for page in pages}


async def drop_cached_entries(env):
    """INIT of pages never used drops every cached entry, so the next access to a page fills it."""
    await env.flush()
    await env.enable(False)
    await env.init_pages(12, 4)
    await env.enable(True)


async def traffic(env, rng, count):
    """Writes and reads on the other pages, and reads of the page whose fills fail."""
    tasks = []
    others = [page for page in PAGES if page != VICTIM]
    for index in range(count):
        if index % 5 == 4:
            job = env.up.read(line_address(VICTIM, rng.randrange(16)), LINE_BYTES, arid=8 + index % 4)
        elif rng.random() < 0.5:
            job = env.up.write(line_address(rng.choice(others), rng.randrange(16)), random_line(rng), awid=index % 8)
        else:
            job = env.up.read(line_address(rng.choice(others), rng.randrange(16)), LINE_BYTES, arid=index % 8)
        tasks.append(cocotb.start_soon(job))
        await env.cycles(rng.randrange(2, 12))
    return tasks


class Hang(Exception):
    pass


async def finish_traffic(env, started):
    """Wait for a traffic task and the bursts it started, within a cycle budget."""
    try:
        tasks = await with_timeout(started, COMMAND_CYCLES * CLOCK_NS, "ns")
        for task in tasks:
            await with_timeout(task, COMMAND_CYCLES * CLOCK_NS, "ns")
    except Exception as error:
        raise Hang(f"upstream traffic did not finish within {COMMAND_CYCLES} cycles ({type(error).__name__})")


async def bounded(coroutine, what):
    try:
        return await with_timeout(cocotb.start_soon(coroutine), COMMAND_CYCLES * CLOCK_NS, "ns")
    except Exception as error:
        raise Hang(f"{what} did not finish within {COMMAND_CYCLES} cycles ({type(error).__name__})")


async def page_op(env, page, kind):
    """Run PAGE_OP and return "done" or "error"."""
    await env.regs.write(reg.PAGE_OP_PAGE, page)
    await env.regs.write(reg.PAGE_OP_KIND, kind)
    return await run_command(env, reg.PAGE_OP)


async def run_command(env, bit):
    await env.regs.start(bit)
    try:
        completed = await env.regs.wait(bit, timeout=COMMAND_CYCLES)
    except reg.CommandError as error:
        raise Hang(str(error))
    done = await env.regs.read(reg.CMD_DONE) >> bit & 1
    error = await env.regs.read(reg.CMD_ERROR) >> bit & 1
    if done and error:
        env.fault(f"{reg.COMMAND_NAMES[bit]} set both CMD_DONE and CMD_ERROR")
    return "done" if completed else "error"


def model_pages(found):
    return {page: pageops.Page(entry.state, entry.chunks) for page, entry in found.items()}


def compare_states(what, found, expected, failures):
    for page, state in sorted(expected.items()):
        if found[page].state != state:
            failures.append(f"{what}: page {page} is {STATE_NAMES[found[page].state]}, expected {STATE_NAMES[state]}")


@cocotb.test()
async def test_refused_lock_on_failed_fill(dut):
    """A page operation whose page's entry cannot be filled ends with CMD_ERROR and changes nothing; later commands complete."""
    rng = random.Random(SEED)
    env = Env(dut, EnvConfig(seed=SEED, page_count=PAGE_COUNT))
    await env.reset()
    await env.bring_up()
    failures = []
    try:
        await refused_lock_steps(env, rng, failures)
    except Hang as hang:
        fills = sum(1 for entry in env.dram.error_log if entry[2] == entry_address(env, VICTIM))
        failures.append(f"hang: {hang}")
        env.note(f"stopped: {hang}; {fills} fills of page {VICTIM}'s entry failed so far")
    else:
        await env.flush()
        await env.check_image()
        env.finish()
    assert not failures, "; ".join(failures)


async def refused_lock_steps(env, rng, failures):
    victim_entry = entry_address(env, VICTIM)

    # Pages with data, two of them unpacked
    for page in PAGES:
        for line in range(12):
            await env.up.write(line_address(page, line), random_line(rng) if line % 3 else bytes([line]) * LINE_BYTES)
    for page in (2, 6):
        if await page_op(env, page, reg.OP_UNPACK) != "done":
            failures.append(f"UNPACK of page {page} during set-up did not complete")
    before = await entries(env, PAGES)
    victim_image = env.dram.read(victim_entry, 128)
    env.note("pages before: " + ", ".join(f"{page} {STATE_NAMES[entry.state]}" for page, entry in before.items()))
    await drop_cached_entries(env)

    # Every read of the page's entry fails from now on
    env.dram.fail_always("read", victim_entry)
    env.memory.fail_fills(VICTIM)
    errors = ErrorRegisters()
    await env.regs.write(reg.ERR_STATUS, 0x1FF)
    await env.regs.probe(reg.ERR_COUNT, 0)
    mark = len(env.dram.error_log)

    # PAGE_OP on the page under traffic to other pages
    tasks = cocotb.start_soon(traffic(env, rng, 60))
    await env.cycles(100)
    result = await page_op(env, VICTIM, reg.OP_UNPACK)
    expected, _ = pageops.page_op(pageops.UNPACK, VICTIM, PAGE_COUNT, before[VICTIM].state, lock_refused=True)
    env.note(f"UNPACK of page {VICTIM} with its fills failing: {result}, expected {expected}")
    if result != expected:
        failures.append(f"UNPACK of page {VICTIM} whose fill fails ended with {result}, expected {expected}")
    await finish_traffic(env, tasks)

    # One fill report per failed fill request, with the entry's DRAM address
    failed = env.dram.error_log[mark:]
    errors.report([(reg.ERR_FILL, victim_entry)])
    for _ in failed[1:]:
        errors.report([(reg.ERR_FILL, victim_entry)])
    status, address, count = await env.regs.error_registers()
    env.note(f"{len(failed)} failed fills: ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count}")
    if not failed:
        failures.append("no fill of the page's entry was issued")
    failures += [f"after the refused lock: {fault}" for fault in errors.check(status, address, count)]

    # A refused lock returns its claimed chunks
    await env.cycles(200)
    free_before = await env.regs.counter(reg.FREE_CHUNKS)
    result = await page_op(env, VICTIM, reg.OP_REPACK)
    await env.cycles(50)
    free_after = await env.regs.counter(reg.FREE_CHUNKS)
    env.note(f"REPACK of page {VICTIM}: {result}, FREE_CHUNKS {free_before} before and {free_after} after")
    if result != "error":
        failures.append(f"REPACK of page {VICTIM} whose fill fails ended with {result}")
    if free_after != free_before:
        failures.append(f"FREE_CHUNKS went from {free_before} to {free_after} over a refused lock")

    # PAGE_OP on other pages completes
    now = await entries(env, PAGES)
    for page, kind in ((3, pageops.UNPACK), (2, pageops.PACK), (VICTIM, pageops.PACK)):
        result = await page_op(env, page, kind)
        expected, state = pageops.page_op(kind, page, PAGE_COUNT, now[page].state, lock_refused=page == VICTIM)
        env.note(f"PAGE_OP kind {kind} on page {page}: {result}, expected {expected}")
        if result != expected:
            failures.append(f"PAGE_OP kind {kind} on page {page} ended with {result}, expected {expected}")
    found = await entries(env, PAGES)
    compare_states("after PAGE_OP on other pages", found, {3: UNPACKED, 2: PACKED}, failures)

    # REGION_COMMIT of a compressed region over every page walks them; the page whose fill fails is skipped
    await env.regs.write_region(0, 0, len(PAGES), reg.MODE_COMPRESSED)
    found = await entries(env, PAGES)
    result = await run_command(env, reg.REGION_COMMIT)
    expected, states = pageops.walk(0, len(PAGES), PAGE_COUNT, lambda page: (pageops.COMPRESSED, None),
                                    model_pages(found), refused={VICTIM})
    env.note(f"REGION_COMMIT over pages 0 to {len(PAGES) - 1}: {result}, expected {expected}")
    if result != expected:
        failures.append(f"REGION_COMMIT whose walk meets the page ended with {result}, expected {expected}")
    compare_states("after REGION_COMMIT", await entries(env, PAGES), states, failures)

    # WALK over a range that holds the page, with another page to bring to target
    if await page_op(env, 1, reg.OP_UNPACK) != "done":
        failures.append("UNPACK of page 1 did not complete")
    walked = list(range(len(PAGES) + 2))
    found = await entries(env, walked)
    await env.regs.write(reg.WALK_FIRST, 0)
    await env.regs.write(reg.WALK_COUNT, len(walked))
    tasks = cocotb.start_soon(traffic(env, rng, 30))
    result = await run_command(env, reg.WALK)
    await finish_traffic(env, tasks)
    expected, states = pageops.walk(0, len(walked), PAGE_COUNT,
                                    lambda page: (pageops.COMPRESSED, None) if page < len(PAGES) else None,
                                    model_pages(found), refused={VICTIM})
    env.note(f"WALK over pages 0 to {len(walked) - 1}: {result}, expected {expected}")
    if result != expected:
        failures.append(f"WALK over the page ended with {result}, expected {expected}")
    compare_states("after WALK", await entries(env, walked), states, failures)

    # Foreground reads and writes of the page get SLVERR
    for line in (0, 1, 7):
        await bounded(env.up.read(line_address(VICTIM, line), LINE_BYTES, arid=line), f"read of page {VICTIM}")
    await bounded(env.up.write(line_address(VICTIM, 2), random_line(rng)), f"write to page {VICTIM}")

    # The page comes back as it was once its entry can be read
    env.dram.clear_errors("read", victim_entry)
    env.memory.fail_fills(VICTIM, False)
    await env.flush()
    image = env.dram.read(victim_entry, 128)
    if image != victim_image:
        failures.append(f"page {VICTIM}'s entry in DRAM changed while its fills failed")
    for line in range(16):
        await bounded(env.up.read(line_address(VICTIM, line), LINE_BYTES), f"read of page {VICTIM}")
    await env.regs.write(reg.ERR_STATUS, 0x1FF)


@cocotb.test()
async def test_refused_lock_without_traffic(dut):
    """The smallest case: PAGE_OP on a page whose every fill fails, with nothing else running, ends with CMD_ERROR."""
    rng = random.Random(SEED + 1)
    env = Env(dut, EnvConfig(seed=SEED + 1, page_count=PAGE_COUNT))
    await env.reset()
    await env.bring_up()
    failures = []
    victim_entry = entry_address(env, VICTIM)
    for line in range(4):
        await env.up.write(line_address(VICTIM, line), random_line(rng))
    await drop_cached_entries(env)
    env.dram.fail_always("read", victim_entry)
    env.memory.fail_fills(VICTIM)
    try:
        for kind in (reg.OP_UNPACK, reg.OP_REPACK):
            started = env.cycle()
            result = await page_op(env, VICTIM, kind)
            fills = sum(1 for entry in env.dram.error_log if entry[2] == victim_entry)
            env.note(f"PAGE_OP kind {kind} on page {VICTIM}: {result} after {env.cycle() - started} cycles, "
                     f"{fills} failed fills so far")
            if result != "error":
                failures.append(f"PAGE_OP kind {kind} on page {VICTIM} whose fill fails ended with {result}")
    except Hang as hang:
        fills = sum(1 for entry in env.dram.error_log if entry[2] == victim_entry)
        failures.append(f"hang: {hang}")
        env.note(f"stopped: {hang}; {fills} fills of page {VICTIM}'s entry failed so far")
    assert not failures, "; ".join(failures)
