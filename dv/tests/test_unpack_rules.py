# Write unpacks beside waiting page operations

import os
import random

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

from model import encoder
from model.flatmem import OKAY
from model.image import PACKED
from tb import Env, EnvConfig
from tb import regs as reg
from test_mig_corners import bounded, write_full_page
from test_migration import (
    LINE_BYTES,
    PAGE_BYTES,
    PAGE_LINES,
    CommandTimer,
    check,
    describe,
    flush_entries,
    line_address,
    operation_counts,
    random_line,
    settle,
)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Free chunks above RESERVE while an operation waits for its claim
MARGIN = 3

# Cycles a write's unpack, a released command and a whole test may take
UNPACK_BOUND = 10000
COMMAND_BOUND = 20000
TEST_BOUND = 400000

# Cycles from a command's start to the write, and from the write to the POOL_ADD that releases the command
WRITE_DELAY = 300
RELEASE_DELAY = 600

# Cycles of quiet after the completion bit before the FLUSH
QUIET_AFTER_DONE = 4000

CHUNK_LINES = 8
ZEROED_LINES = range(16)
DELAYS = (20, 100, 300, 1000)


class Progress:
    """The step a test is in, logged as it changes and named by the watchdog."""

    def __init__(self, env):
        self.env = env
        self.step = "start"

    def __call__(self, step):
        self.step = step
        self.env.note(step)


async def watched(env, body, progress, failures):
    """Run a test body under a cycle watchdog; a hang or an exception becomes a failure."""
    task = cocotb.start_soon(body)
    try:
        await with_timeout(task, TEST_BOUND * env.config.period_ns, "ns")
    except SimTimeoutError:
        task.cancel()
        failures.append(f"test did not end within {TEST_BOUND} cycles, stuck at: {progress.step}")
    except (AssertionError, reg.CommandError) as error:
        failures.append(f"at {progress.step}: {error}")


def finish(env, failures):
    try:
        env.finish()
    except AssertionError as error:
        failures.append(str(error))
    check(failures)


class FreeChunks:
    """Brings FREE_CHUNKS to a target with POOL_ADD, or with RAW lines written into spare pages."""

    def __init__(self, env, rng, spare_pages):
        self.env = env
        self.rng = rng
        self.spare = list(spare_pages)
        self.line = 0

    async def add(self, count):
        await self.env.pool_add(max(self.env.pool) + 1, count)

    async def take(self):
        """Write eight RAW lines at a chunk boundary of a spare page, which takes one chunk."""
        env = self.env
        page = self.spare[0]
        lines = range(self.line, self.line + CHUNK_LINES)
        tasks = [cocotb.start_soon(env.up.write(line_address(page, line), random_line(self.rng), awid=line % 16))
                 for line in lines]
        for task in tasks:
            await task
        self.line += CHUNK_LINES
        if self.line == PAGE_LINES:
            self.spare.pop(0)
            self.line = 0

    async def set(self, target):
        free = await self.env.regs.counter(reg.FREE_CHUNKS)
        if free < target:
            await self.add(target - free)
        for _ in range(free - target):
            await self.take()
        return await self.env.regs.counter(reg.FREE_CHUNKS)


async def snapshot(env):
    """FREE_CHUNKS, STATUS and CMD_BUSY, for the log."""
    return {
        "free": await env.regs.counter(reg.FREE_CHUNKS),
        "status": await env.regs.read(reg.STATUS),
        "busy": await env.regs.read(reg.CMD_BUSY),
    }


def layout_faults(placement, entry):
    """Header fields and codes that differ from the model; offsets follow the order in which W beats were taken."""
    found = [text for text in placement.differences(entry) if not text.startswith("line ")]
    found += [f"line {line} {encoder.name(code)}, expected {encoder.name(placement.codes[line])}"
              for line, code in enumerate(entry.codes) if code != placement.codes[line]]
    return found


def show(state):
    return f"FREE_CHUNKS {state['free']}, STATUS {state['status']:#x}, CMD_BUSY {state['busy']:#x}"


# Write unpack beside an operation waiting for its claim


async def start_walk(env, page, timer):
    await env.regs.write(reg.WALK_FIRST, page)
    await env.regs.write(reg.WALK_COUNT, 1)
    await timer.start()


async def start_repack(env, page, timer):
    await env.regs.write(reg.PAGE_OP_PAGE, page)
    await env.regs.write(reg.PAGE_OP_KIND, reg.OP_REPACK)
    await timer.start()


async def start_commit(env, page, timer):
    await env.regs.write_region(1, page, 1, reg.MODE_UNCOMPRESSED)
    await timer.start()


async def claim_round(env, rng, free_chunks, name, bit, start, page, neighbour, progress, failures):
    """A write that needs room on a full page while an operation on that page waits for chunks above the reserve."""
    reserve = env.config.reserve
    ident = 7
    line = PAGE_LINES - 1

    # Full page with no room, and free chunks a few above the reserve
    progress(f"{name}: filling page {page}")
    await free_chunks.set(reserve + MARGIN + 8)
    placement = await write_full_page(env, rng, page)
    await settle(env)
    free = await free_chunks.set(reserve + MARGIN)
    entry = (await flush_entries(env, [page]))[page]
    progress(f"{name}: page {page} is {describe(entry)}, FREE_CHUNKS {free}, RESERVE {reserve}")
    wrong = layout_faults(placement, entry)
    if entry.chunks != 8 or wrong:
        failures.append(f"{name}: set-up page {page} is {describe(entry)}, {wrong[:4]}")
    if free != reserve + MARGIN:
        failures.append(f"{name}: set-up FREE_CHUNKS is {free}, expected {reserve + MARGIN}")

    # The operation on the page waits for chunks
    timer = CommandTimer(env, bit)
    await start(env, page, timer)
    await env.cycles(WRITE_DELAY)
    before = await snapshot(env)
    progress(f"{name}: {env.cycle() - timer.started} cycles after the start, {show(before)}")
    if not before["busy"] >> bit & 1:
        failures.append(f"{name}: the command ended with FREE_CHUNKS at RESERVE + {MARGIN}, so it did not wait")

    # A write that needs room, and one of the same AWID behind it
    data = random_line(rng)
    outcome = placement.write(line, encoder.choose(data))
    if outcome != "unpacked":
        failures.append(f"{name}: the model places the write {outcome}, not by an unpack")
    issued = env.cycle()
    write = cocotb.start_soon(env.up.write(line_address(page, line), data, awid=ident))
    behind = cocotb.start_soon(env.up.write(line_address(neighbour, 0), random_line(rng), awid=ident))
    progress(f"{name}: write to line {line} of page {page} issued, waiting up to {UNPACK_BOUND} cycles for its B")
    response = await bounded(env, write, UNPACK_BOUND, f"{name}: write needing room on page {page}", failures)
    waited = env.cycle() - issued
    during = await snapshot(env)
    progress(f"{name}: write B {response} after {waited} cycles, {show(during)}")
    if response is None:
        failures[-1] += (f" (issued at cycle {issued} with {show(before)}; {name} waiting for its claim, "
                         f"now {show(during)})")
    elif response != OKAY:
        failures.append(f"{name}: write needing room got B {response}")

    # More chunks let the command claim and end
    await free_chunks.add(CHUNK_LINES)
    progress(f"{name}: added {CHUNK_LINES} chunks, waiting for the command")
    done = await timer.wait(timeout=COMMAND_BOUND)
    if response is None:
        response = await bounded(env, write, UNPACK_BOUND, f"{name}: write after the POOL_ADD", failures)
    second = await bounded(env, behind, UNPACK_BOUND, f"{name}: write of the same AWID behind it", failures)
    progress(f"{name}: command done {done} {timer.cycles} cycles after its start, "
             f"write B {response}, second write B {second}")
    if not done:
        failures.append(f"{name}: command ended {done} within {COMMAND_BOUND} cycles of the POOL_ADD")
    if second is not None and second != OKAY:
        failures.append(f"{name}: write behind it got B {second}")

    # The page is unpacked with the new line in place
    await settle(env)
    entry = (await flush_entries(env, [page]))[page]
    progress(f"{name}: page {page} ends {describe(entry)}")
    wrong = placement.differences(entry)
    if wrong:
        failures.append(f"{name}: page {page} ends {describe(entry)}: {'; '.join(wrong[:4])}")
    await env.up.read(line_address(page, 0), PAGE_BYTES, arid=ident)


@cocotb.test()
async def test_write_unpack_beside_waiting_claim(dut):
    """A write needing room on a full page completes while a WALK, PAGE_OP or REGION_COMMIT of that page waits for chunks.

    FREE_CHUNKS stays a few above RESERVE, which is below what the command's
    claim needs but enough for the write's full-page unpack.
    """
    rng = random.Random(SEED)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, pool_count=16))
    failures = []
    progress = Progress(env)
    neighbour = 1
    rounds = (
        ("WALK", reg.WALK, start_walk, 2),
        ("PAGE_OP REPACK", reg.PAGE_OP, start_repack, 3),
        ("REGION_COMMIT", reg.REGION_COMMIT, start_commit, 4),
    )

    async def body():
        await env.reset()
        await env.bring_up()
        free_chunks = FreeChunks(env, rng, range(8, 16))

        # Page 2 in an uncompressed region, and a neighbour with line 0 RAW
        await env.regs.write_region(0, 2, 1, reg.MODE_UNCOMPRESSED)
        if not await env.regs.command(reg.REGION_COMMIT, allow_refusal=True):
            failures.append("set-up REGION_COMMIT did not complete")
        await env.up.write(line_address(neighbour, 0), random_line(rng))

        for name, bit, start, page in rounds:
            await claim_round(env, rng, free_chunks, name, bit, start, page, neighbour, progress, failures)

        progress("final FLUSH and image check")
        await settle(env)
        await env.flush()
        await env.check_image()
        for page in (neighbour,) + tuple(page for _, _, _, page in rounds):
            await env.up.read(line_address(page, 0), PAGE_BYTES)

    await watched(env, body(), progress, failures)
    finish(env, failures)


# Write unpack beside a visit that repacks its page


async def repack_round(env, rng, free_chunks, region, page, delay, base_index, progress, failures):
    """REGION_COMMIT makes a page's region COMPRESSED with a base; its visit repacks the page while a write asks for room."""
    reserve = env.config.reserve
    line = ZEROED_LINES[0]
    what = f"write {delay} cycles after the commit"

    # Full page with dead granules and no room at the bump
    progress(f"{what}: filling page {page}")
    await free_chunks.set(reserve + MARGIN + 8)
    placement = await write_full_page(env, rng, page)
    for zeroed in ZEROED_LINES:
        await env.up.write(line_address(page, zeroed), bytes(LINE_BYTES))
        placement.write(zeroed, encoder.ZERO)
    await settle(env)
    free = await free_chunks.set(reserve + MARGIN)
    entry = (await flush_entries(env, [page]))[page]
    progress(f"{what}: page {page} is {describe(entry)}, base valid {entry.base_valid}, FREE_CHUNKS {free}")
    wrong = layout_faults(placement, entry)
    if entry.chunks != 8 or not entry.dead or entry.base_valid or wrong:
        failures.append(f"{what}: set-up page {page} is {describe(entry)}, base valid {entry.base_valid}, {wrong[:4]}")
    if free != reserve + MARGIN:
        failures.append(f"{what}: set-up FREE_CHUNKS is {free}, expected {reserve + MARGIN}")
    start_counts = await operation_counts(env)

    # The commit's visit waits for chunks, and the write asks for room meanwhile
    await env.regs.write_region(region, page, 1, reg.MODE_COMPRESSED, base_index=base_index, base_enable=True)
    timer = CommandTimer(env, reg.REGION_COMMIT)
    await timer.start()
    await env.cycles(delay)
    data = random_line(rng)
    write = cocotb.start_soon(env.up.write(line_address(page, line), data, awid=3))
    issued = env.cycle()
    await env.cycles(RELEASE_DELAY)
    state = await snapshot(env)
    progress(f"{what}: write issued at cycle {issued}, {issued - timer.started} cycles into the "
             f"commit; {env.cycle() - issued} cycles later the write is done {write.done()}, {show(state)}")

    # More chunks let the visit claim
    await free_chunks.add(CHUNK_LINES)
    done = await timer.wait(timeout=COMMAND_BOUND)
    done_cycle = env.cycle()
    response = await bounded(env, write, COMMAND_BOUND, f"{what}: write needing room on page {page}", failures)
    at_done = await operation_counts(env)
    progress(f"{what}: REGION_COMMIT done {done} at cycle {done_cycle}, write B {response}, "
             f"UNPACK/PACK/REPACK {start_counts} -> {at_done}")
    if not done:
        failures.append(f"{what}: REGION_COMMIT ended {done}")
    if response is not None and response != OKAY:
        failures.append(f"{what}: write got B {response}")

    # Nothing runs on the page once the commit and the write are done
    await env.cycles(QUIET_AFTER_DONE)
    later = await operation_counts(env)
    entry = (await flush_entries(env, [page]))[page]
    progress(f"{what}: {QUIET_AFTER_DONE} cycles later UNPACK/PACK/REPACK {later}, page {page} is {describe(entry)}, "
             f"base valid {entry.base_valid} index {entry.base_index}")
    if later != at_done:
        failures.append(f"{what}: UNPACK/PACK/REPACK went {at_done} -> {later} after the completion bit and the "
                        f"write's B (seed {SEED}, commit at cycle {timer.started}, done at cycle {done_cycle})")
    if entry.state != PACKED:
        failures.append(f"{what}: page {page} of a COMPRESSED region is {describe(entry)} after the commit's "
                        f"completion bit, the write's B and {QUIET_AFTER_DONE} quiet cycles")
    elif entry.chunks and (not entry.base_valid or entry.base_index != base_index):
        failures.append(f"{what}: page {page} holds base valid {entry.base_valid} index {entry.base_index}, "
                        f"expected the region's base {base_index}")

    # The FLUSH image and every line
    report = await env.check_image()
    if report.faults:
        failures.append(f"{what}: image check found {len(report.faults)} faults")
    await env.up.read(line_address(page, 0), PAGE_BYTES)


@cocotb.test()
async def test_write_unpack_not_after_repack(dut):
    """A write's unpack that a commit's REPACK has made unneeded does not run once the commit is done.

    The write's start is swept against the commit's start. Each step takes a
    new page in a region of its own, so the commit visits that page alone.
    """
    rng = random.Random(SEED + 1)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, pool_count=16))
    failures = []
    progress = Progress(env)
    base_index = 3

    async def body():
        await env.reset()
        await env.bring_up()
        free_chunks = FreeChunks(env, rng, range(10, 16))
        if not await env.base_load(base_index, random_line(rng), allow_refusal=True):
            failures.append(f"BASE_LOAD of entry {base_index} was refused")
            return
        for step, delay in enumerate(DELAYS):
            await repack_round(env, rng, free_chunks, step, 4 + step, delay, base_index, progress, failures)

    await watched(env, body(), progress, failures)
    finish(env, failures)
