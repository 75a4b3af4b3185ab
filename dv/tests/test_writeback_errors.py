# Failed metadata write-backs, transient and persistent

import os
import random

import cocotb
from cocotb.triggers import with_timeout

from model import encoder
from model.errors import ErrorRegisters
from model.flatmem import SLVERR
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


async def check_reports(env, errors, mark, failures, what, reports, pages=(PAGE,)):
    """Failed write-backs of the pages' entries since a mark, and the bit 7 reports expected for them.

    Only tries made by a FLUSH or a miss report: an automatic retry tries an
    entry whose failure was reported already and stays silent. reports lists
    the pages whose entry is expected to report, once for each item. Returns
    the number of failed requests and the new mark.
    """
    for _ in range(8):
        logged = len(env.dram.error_log)
        status, address, count = await env.regs.error_registers()
        if len(env.dram.error_log) == logged:
            break
    failed = env.dram.error_log[mark:logged]
    allowed = {entry_address(env, page) for page in pages}
    for _, kind, request, _ in failed:
        if kind != "write" or request not in allowed:
            failures.append(f"{what}: unexpected failed {kind} at {request:#x}")
    for page in reports:
        errors.report([(reg.ERR_WRITEBACK, entry_address(env, page))])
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
    failed, mark = await check_reports(env, errors, mark, failures, "after the failed FLUSH", [PAGE])
    if failed != 1:
        failures.append(f"{failed} failed write-backs, expected exactly one")

    # The set's other pages come and go, and every line still reads as last written
    await traffic(env, rng, failures, "after one failure")
    await env.cycles(2 * build_parameters()["META_ENTRIES"])
    await check_reports(env, errors, mark, failures, "after the retry", [])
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
    failed, mark = await check_reports(env, errors, mark, failures, "while the write-back fails", [PAGE, PAGE])
    if failed < 2:
        failures.append(f"{failed} failed write-backs, expected one for each FLUSH at least")
    if env.dram.read(address, 128) != before:
        failures.append("the entry in DRAM changed although every write-back failed")

    # Once the write-back works the image holds every chunk exactly once
    env.dram.clear_errors("write", address)
    await final_image(env, failures, "persistent failure cleared")
    env.finish()
    check(failures)


def failed_tries(env, pages, since):
    """Cycle and address of every failed write of the pages' entries from a cycle on, in order."""
    addresses = {entry_address(env, page) for page in pages}
    return [(cycle, request) for cycle, kind, request, _ in env.dram.error_log
            if cycle >= since and kind == "write" and request in addresses]


async def failing_entry(env, rng, failures, pages):
    """Dirty the pages' entries, make every write of them fail, and report the failures with a FLUSH."""
    for page in pages:
        await env.up.write(line_address(page, 0), raw_line(rng))
    await env.up.wait_idle()
    errors, mark = await clear_reports(env)
    for page in pages:
        env.dram.fail_always("write", entry_address(env, page))
    if await flush_result(env):
        failures.append("FLUSH with failing write-backs ended with CMD_DONE")
    _, mark = await check_reports(env, errors, mark, failures, "after the failed FLUSH", list(pages), pages=pages)
    return errors, mark


def free_ring(env, ring):
    """The chunks that the ring in DRAM holds as free, given head, tail, free count and pool count."""
    head, _, free, _ = ring
    entries = env.config.ring_entries
    return sorted(int.from_bytes(env.dram.read(env.config.ring_base + 4 * ((head + index) % entries), 4), "little")
                  for index in range(free))


async def clear_failing(env, pages):
    for page in pages:
        env.dram.clear_errors("write", entry_address(env, page))


@cocotb.test()
async def test_set_of_dirty_ways_with_one_failing(dut):
    """Misses of a set whose other ways are dirty write those back and never wait on the failing way."""
    rng = random.Random(SEED + 73)
    env = await started(dut, rng)
    failures = []
    entries = build_parameters()["META_ENTRIES"]
    errors, mark = await failing_entry(env, rng, failures, [PAGE])

    # Fill the set's other three ways with dirty entries, then miss on further pages of the set
    neighbours = set_pages(PAGE, SET_PAGES)
    started_cycle = env.dram.cycle
    await traffic_of(env, failures, "dirty set", neighbours[:3], neighbours[3:], rng)
    elapsed = env.dram.cycle - started_cycle

    # Only automatic retries touched the failing entry, and they make no report
    tries = failed_tries(env, [PAGE], started_cycle)
    env.note(f"{len(tries)} tries of the failing entry in {elapsed} cycles")
    if len(tries) > elapsed // entries + 1:
        failures.append(f"{len(tries)} tries of the failing entry in {elapsed} cycles, "
                        f"at most {elapsed // entries + 1} automatic retries fit")
    _, mark = await check_reports(env, errors, mark, failures, "after the set traffic", [])

    await clear_failing(env, [PAGE])
    await final_image(env, failures, "dirty set")
    env.finish()
    check(failures)


async def traffic_of(env, failures, what, writes, reads, rng):
    """Writes to some pages and then reads of others, in bounded time."""
    async def run():
        for page in writes:
            await env.up.write(line_address(page, 9), raw_line(rng))
        await env.up.wait_idle()
        for page in reads:
            await env.up.read(line_address(page, 3), LINE_BYTES)
        for page in writes:
            await env.up.read(line_address(page, 9), LINE_BYTES)
        await env.up.wait_idle()

    try:
        await with_timeout(run(), LONG_WAIT_NS, "ns")
    except Exception as error:
        failures.append(f"{what}: traffic did not finish ({type(error).__name__})")


@cocotb.test()
async def test_retry_interval(dut):
    """Automatic retries run one for the block every META_ENTRIES cycles, in turn over the failed entries, silently."""
    rng = random.Random(SEED + 74)
    env = await started(dut, rng)
    failures = []
    entries = build_parameters()["META_ENTRIES"]
    pages = [PAGE, PAGE + 1]
    errors, mark = await failing_entry(env, rng, failures, pages)

    # Leave the block idle for several intervals
    since = env.dram.cycle
    await env.cycles(8 * entries)
    tries = failed_tries(env, pages, since)
    gaps = [later[0] - earlier[0] for earlier, later in zip(tries, tries[1:])]
    env.note(f"{len(tries)} automatic retries, gaps {sorted(set(gaps))}")
    if len(tries) < 6:
        failures.append(f"{len(tries)} automatic retries in {8 * entries} idle cycles")
    if any(gap != entries for gap in gaps):
        failures.append(f"retries {gaps} cycles apart, expected {entries}")
    if any(earlier[1] == later[1] for earlier, later in zip(tries, tries[1:])):
        failures.append("retries did not take the two failed entries in turn")
    _, mark = await check_reports(env, errors, mark, failures, "after the automatic retries", [], pages=pages)

    await clear_failing(env, pages)
    await final_image(env, failures, "automatic retries")
    env.finish()
    check(failures)


@cocotb.test()
async def test_retry_needs_enable(dut):
    """Automatic retries stop while ENABLE is 0 and start again once it is set."""
    rng = random.Random(SEED + 75)
    env = await started(dut, rng)
    failures = []
    entries = build_parameters()["META_ENTRIES"]
    errors, mark = await failing_entry(env, rng, failures, [PAGE])

    since = env.dram.cycle
    await env.cycles(2 * entries)
    if not failed_tries(env, [PAGE], since):
        failures.append("no automatic retry while enabled")

    # A retry already on its way may still reach the port just after ENABLE clears
    await env.enable(False)
    await env.cycles(16)
    quiet = env.dram.cycle
    await env.cycles(4 * entries)
    writes = env.dram.requests_since(quiet, "write")
    env.note(f"{len(writes)} downstream writes in {4 * entries} cycles with ENABLE at 0")
    if writes:
        failures.append(f"{len(writes)} downstream writes while ENABLE is 0, first at {writes[0][2]:#x}")

    await env.enable(True)
    since = env.dram.cycle
    await env.cycles(2 * entries)
    if not failed_tries(env, [PAGE], since):
        failures.append("no automatic retry once ENABLE is set again")
    _, mark = await check_reports(env, errors, mark, failures, "after the retries", [])

    await clear_failing(env, [PAGE])
    await final_image(env, failures, "retries and ENABLE")
    env.finish()
    check(failures)


@cocotb.test()
async def test_init_behind_retry(dut):
    """INIT right behind an automatic retry waits for its response, drops the entry, and nothing overwrites the zeros."""
    rng = random.Random(SEED + 76)
    env = await started(dut, rng)
    failures = []
    entries = build_parameters()["META_ENTRIES"]
    address = entry_address(env, PAGE)
    errors, mark = await failing_entry(env, rng, failures, [PAGE])

    # Wait for a retry to leave, let only that one fail, and INIT the page behind it
    since = env.dram.cycle
    for _ in range(2 * entries):
        if env.dram.requests_since(since, "write", address, address + 128):
            break
        await env.cycles(1)
    else:
        failures.append("no automatic retry to start INIT behind")
    await clear_failing(env, [PAGE])
    env.dram.inject_error("write", address)
    await env.enable(False)
    await env.init_pages(PAGE, 1)
    done = env.dram.cycle
    await env.enable(True)
    await env.cycles(4 * entries)

    # The entry holds INIT's zeros, and the page reads as zero
    late = env.dram.requests_since(done, "write", address, address + 128)
    if late:
        failures.append(f"{len(late)} writes of the entry after INIT ended")
    if env.dram.read(address, 128) != bytes(128):
        failures.append("the entry in DRAM is not zero after INIT")
    for line in range(4):
        await env.up.read(line_address(PAGE, line), LINE_BYTES)
    await env.up.wait_idle()
    _, mark = await check_reports(env, errors, mark, failures, "after INIT", [])
    if await flush_result(env) is False:
        failures.append("FLUSH after INIT ended with CMD_ERROR")
    env.finish()
    check(failures)


@cocotb.test()
async def test_flush_writes_the_rest(dut):
    """A FLUSH that ends with CMD_ERROR still writes every other entry and buffered free chunk.

    The second FLUSH, once the write-back works, is checked against the models, and the
    entries and free chunks it finds must be those that the first one left in DRAM.
    """
    rng = random.Random(SEED + 77)
    env = await started(dut, rng)
    failures = []
    address = entry_address(env, PAGE)
    before = env.dram.read(address, 128)
    others = list(range(PAGE + 1, PAGE + 1 + OTHER_PAGES))

    # Grow the failing page and dirty others, then FLUSH with the page's write-back failing
    await grow_and_rewrite(env, rng)
    for page in others:
        await env.up.write(line_address(page, page % PAGE_LINES), raw_line(rng))
    await env.up.wait_idle()
    errors, mark = await clear_reports(env)
    env.dram.fail_always("write", address)
    if await flush_result(env):
        failures.append("FLUSH with a failing write-back ended with CMD_DONE")
    _, mark = await check_reports(env, errors, mark, failures, "after the failed FLUSH", [PAGE])
    if env.dram.read(address, 128) != before:
        failures.append("the failing entry in DRAM is not its last successful write-back")
    images = {page: env.dram.read(entry_address(env, page), 128) for page in others}
    ring = await env.regs.ring_state()
    free = free_ring(env, ring)
    env.note(f"ring after the failed FLUSH: head, tail, free, pool {ring}")

    # With nothing left to write, a FLUSH that works changes no other entry and no ring pointer
    env.dram.clear_errors("write", address)
    await final_image(env, failures, "FLUSH with one entry failing")
    changed = [page for page in others if env.dram.read(entry_address(env, page), 128) != images[page]]
    if changed:
        failures.append(f"entries of pages {changed} were left for the second FLUSH")
    final_ring = await env.regs.ring_state()
    if free != free_ring(env, final_ring):
        failures.append(f"free chunks in the ring differ: {ring} after the failed FLUSH, "
                        f"{final_ring} after the second one")
    env.finish()
    check(failures)


@cocotb.test()
async def test_set_of_failing_ways(dut):
    """Every way of a set failing: a miss there tries one write-back at once, then ends like a failed fill."""
    rng = random.Random(SEED + 78)
    env = await started(dut, rng)
    failures = []
    others = set_pages(PAGE, SET_PAGES)
    failing = [PAGE] + others[:WAYS - 1]
    errors, mark = await failing_entry(env, rng, failures, failing)
    addresses = {entry_address(env, page) for page in failing}

    # A read of another page of the set gets SLVERR in bounded time, after one failed try
    victim = others[WAYS]
    since = env.dram.cycle
    env.memory.tolerate_errors = True
    try:
        response, _ = await with_timeout(env.up.read(line_address(victim, 3), LINE_BYTES), LONG_WAIT_NS, "ns")
    except Exception as error:
        response = None
        failures.append(f"read of page {victim} in the failing set did not finish ({type(error).__name__})")
    env.memory.tolerate_errors = False
    env.note(f"read of page {victim} in the failing set: response {response} after {env.dram.cycle - since} cycles")
    if response != SLVERR:
        failures.append(f"read of page {victim} in the failing set returned {response}, expected SLVERR")

    # Reads of other sets and a PAGE_OP of the set are not held up: the PAGE_OP ends with CMD_ERROR
    async def others_run():
        for page in range(PAGE + 1, PAGE + 1 + OTHER_PAGES):
            await env.up.read(line_address(page, 7), LINE_BYTES)
        await env.up.wait_idle()
    try:
        await with_timeout(others_run(), LONG_WAIT_NS, "ns")
    except Exception as error:
        failures.append(f"reads of other sets did not finish ({type(error).__name__})")
    try:
        done = await with_timeout(env.regs.page_op(victim, reg.OP_UNPACK, allow_refusal=True), LONG_WAIT_NS, "ns")
        if done:
            failures.append(f"PAGE_OP of page {victim} in the failing set ended with CMD_DONE")
    except Exception as error:
        failures.append(f"PAGE_OP of page {victim} in the failing set did not end ({type(error).__name__})")

    # Each miss's try reports its failure, and no fill error is reported
    tried = failed_tries(env, failing, since)
    env.note(f"{len(tried)} failed tries of the set's entries since the read")
    for _, kind, request, _ in env.dram.error_log[mark:]:
        if kind == "write" and request not in addresses:
            failures.append(f"failed write at {request:#x} outside the set's entries")
    for _ in range(8):
        logged = len(env.dram.error_log)
        status, address, count = await env.regs.error_registers()
        if len(env.dram.error_log) == logged:
            break
    if status & ~(1 << reg.ERR_WRITEBACK):
        failures.append(f"ERR_STATUS {status:#x} holds kinds other than the write-back error")
    if count is None or count < len(failing) + 2:
        failures.append(f"ERR_COUNT {count}, expected a report for the read's try and the PAGE_OP's try "
                        f"on top of the FLUSH's {len(failing)}")

    await clear_failing(env, failing)
    await final_image(env, failures, "failing set")
    env.finish()
    check(failures)


@cocotb.test()
async def test_miss_under_rewrites(dut):
    """A miss gets a way of a set whose dirty ways are rewritten without pause."""
    rng = random.Random(SEED + 79)
    env = await started(dut, rng)
    failures = []
    pages = set_pages(PAGE, SET_PAGES)
    busy = pages[:WAYS]
    for page in busy:
        await env.up.write(line_address(page, 0), raw_line(rng))
    await env.up.wait_idle()

    # Rewrite a line of every way in turn, one write in flight for each page, until told to stop
    stop = []

    async def rewrite(page, awid):
        while not stop:
            await env.up.write(line_address(page, 0), raw_line(rng), awid=awid)

    writers = [cocotb.start_soon(rewrite(page, index)) for index, page in enumerate(busy)]
    await env.cycles(200)

    # Misses of further pages of the set finish in bounded time
    since = env.dram.cycle
    for page in pages[WAYS:WAYS + 3]:
        try:
            await with_timeout(env.up.read(line_address(page, 3), LINE_BYTES, arid=8), LONG_WAIT_NS // 4, "ns")
        except Exception as error:
            failures.append(f"read of page {page} under rewrites did not finish ({type(error).__name__})")
            break
    env.note(f"three misses under rewrites took {env.dram.cycle - since} cycles")
    stop.append(True)
    for writer in writers:
        await writer
    await env.up.wait_idle()

    await final_image(env, failures, "misses under rewrites")
    env.finish()
    check(failures)


@cocotb.test()
async def test_write_during_retry(dut):
    """Chunks taken while a retry of the entry runs reach DRAM with a later write-back."""
    rng = random.Random(SEED + 80)
    env = await started(dut, rng)
    failures = []
    entries = build_parameters()["META_ENTRIES"]
    address = entry_address(env, PAGE)
    await env.up.write(line_address(PAGE, 0), raw_line(rng))
    await env.up.wait_idle()
    errors, mark = await clear_reports(env)
    env.dram.inject_error("write", address)
    flush_started = env.dram.cycle
    if await flush_result(env):
        failures.append("FLUSH with a failed write-back ended with CMD_DONE")
    _, mark = await check_reports(env, errors, mark, failures, "after the failed FLUSH", [PAGE])

    # Grow the page as soon as the automatic retry of its entry has left. The retry can start
    # in the cycle the FLUSH ends, before its CMD_ERROR is read, so look from the failed try on.
    tries = env.dram.requests_since(flush_started, "write", address, address + 128)
    since = tries[0][0] + 1 if tries else env.dram.cycle
    for _ in range(2 * entries):
        if env.dram.requests_since(since, "write", address, address + 128):
            break
        await env.cycles(1)
    else:
        failures.append("no automatic retry to write behind")
    for line in range(8, 16):
        await env.up.write(line_address(PAGE, line), raw_line(rng))
    await env.up.wait_idle()
    env.note(f"page grown {env.dram.cycle - since} cycles after the retry started")

    await final_image(env, failures, "write during a retry")
    env.finish()
    check(failures)
