# Page re-encryption

import random

import cocotb

from model.bursts import INCR
from model.golden import FULL_STROBE, OKAY, POISONED, merge
from tb import regs as reg
from scenarios import SEED, check_failures, random_strobe, read, read_line, started_env, write_line
from reencryption import (MINOR_LIMIT, check_page_counters, dram_leaf, evict_tags, expect_plaintexts,
                          finish_write_at, golden_values, overflow_and_fail, page_accesses, page_image, page_lines,
                          read_lines, rekey_count, tag_pages_needed, wait_until, write_once, write_times)

REKEY_TIME_TARGET = 600
FOREGROUND_TARGET = 0.6
LATENCY = 80
TARGET_NAME = "make mee-top ONLY=test_mee_reencrypt"


async def prepared_page(env, rng, page, hot_line, written, partial=()):
    """Write some lines of a page once and take the hot line to minor 63; returns the page's line addresses."""
    lines = page_lines(env, page)
    await write_once(env, [lines[line] for line in written], rng)
    if partial:
        await write_once(env, [lines[line] for line in partial], rng, strobes=random_strobe)
    count = MINOR_LIMIT - (1 if hot_line in written else 0)
    env.note(f"writing line {hot_line} of page {page} {count} times, up to minor {MINOR_LIMIT}")
    await write_times(env, lines[hot_line], count, rng)
    await env.quiesce()
    return lines


@cocotb.test()
async def test_reencrypt_page(dut):
    """A 64th write of one line re-encrypts its page, whose lines are written in full, in part, twice, never, or
    have a write in flight that younger reads forward; every line reads back and the leaf is at major + 1."""
    rng = random.Random(SEED * 211)
    env = await started_env(dut, pages=16)
    page, hot_line, forwarded_line = 5, 20, 7
    await env.regs.write(reg.CNT_REKEY, 0)
    lines = await prepared_page(env, rng, page, hot_line, written=list(range(16)) + [33], partial=range(16, 20))
    await write_once(env, [lines[33]], rng)
    hot, forwarded = lines[hot_line], lines[forwarded_line]

    env.note(f"write of line {forwarded_line} with two reads behind it, then the overflowing write of line "
             f"{hot_line} with a read behind it")
    newer = rng.randbytes(64)
    writing = write_line(env, forwarded, newer, ident=1)
    reads = [read_line(env, forwarded, ident=2), read_line(env, forwarded, ident=3)]
    overflow_data = rng.randbytes(64)
    overflow = write_line(env, hot, overflow_data, ident=4)
    behind = read_line(env, hot, ident=5)
    env.check(await env.master.finish_write(writing) == OKAY, f"write of line {forwarded_line} failed")
    forwarded_reads = 0
    for started in reads:
        item = await env.master.finish_read(started)
        if writing[1].address_cycle <= item.address_cycle:
            forwarded_reads += 1
            env.check(item.response == OKAY and item.read_data[0] == newer,
                      f"read of line {forwarded_line} behind its in-flight write did not return that write's data")
    env.check(forwarded_reads > 0, f"no read of line {forwarded_line} was accepted behind its write")
    response, done = await finish_write_at(env, overflow)
    env.check(response == OKAY, f"overflowing write got {response}")
    env.note(f"overflowing write: AW at cycle {overflow[1].address_cycle}, B at {done}")
    item = await env.master.finish_read(behind)
    if overflow[1].address_cycle <= item.address_cycle:
        env.check(item.read_data[0] == overflow_data, "read behind the overflowing write did not return its data")
    rekeys = await rekey_count(env)
    env.note(f"CNT_REKEY reads {rekeys}")
    env.check(rekeys == 1, f"CNT_REKEY reads {rekeys} after one re-encryption")

    env.note("reading every line of the page")
    items = await read_lines(env, lines)
    expect_plaintexts(env, items, golden_values(env, lines), "after the re-encryption")
    await env.flush()
    report = await env.check_image()
    check_page_counters(env, report, page, 1, {hot_line: (1,), forwarded_line: (0, 1)})
    env.note(f"leaf after FLUSH: major {dram_leaf(env, page).major}, line {hot_line} at "
             f"{report.counters[(page, hot_line)]}, line {forwarded_line} at {report.counters[(page, forwarded_line)]}")
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_write_during_reencryption(dut):
    """A write to the page issued while its re-encryption runs waits for it and completes after, with its data."""
    rng = random.Random(SEED * 213)
    env = await started_env(dut, pages=16)
    page, hot_line, late_line = 9, 12, 30
    lines = await prepared_page(env, rng, page, hot_line, written=range(32))
    hot, late = lines[hot_line], lines[late_line]
    readers = set(lines[:32]) - {hot}

    since = env.cycle()
    overflow = write_line(env, hot, rng.randbytes(64), ident=4)
    running = await wait_until(env, lambda: any(address in readers
                                                for _, address in page_accesses(env, since, page, "read")),
                               4000, "the re-encryption's first line read")
    env.note(f"re-encryption running at cycle {env.cycle()}: writing line {late_line} and reading it behind")
    newer = rng.randbytes(64)
    writing = write_line(env, late, newer, ident=6)
    reading = read_line(env, late, ident=7)
    response, late_done = await finish_write_at(env, writing)
    env.check(response == OKAY, f"write during the re-encryption got {response}")
    item = await env.master.finish_read(reading)
    if writing[1].address_cycle <= item.address_cycle:
        env.check(item.read_data[0] == newer, "read behind the write during the re-encryption got other data")
    response, overflow_done = await finish_write_at(env, overflow)
    env.check(response == OKAY, f"overflowing write got {response}")

    first_writes = {}
    for cycle, address in page_accesses(env, since, page, "write"):
        first_writes.setdefault(address, cycle)
    env.check(len(first_writes) == 64, f"{len(first_writes)} lines of the page written since the overflow, expected 64")
    if running and first_writes:
        last = max(first_writes.values())
        env.note(f"re-encryption's last line write at cycle {last}, B of the late write at {late_done}, "
                 f"of the overflowing write at {overflow_done}")
        env.check(late_done > last, f"the write issued during the re-encryption completed at cycle {late_done}, "
                                    f"before the re-encryption's last line write at {last}")
    env.check(await rekey_count(env) == 1, "CNT_REKEY does not read 1")
    await env.flush()
    report = await env.check_image()
    check_page_counters(env, report, page, 1, {hot_line: (1,), late_line: (1,)})
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_overflow_on_partial_write(dut):
    """A partial write to a line at minor 63 re-encrypts the page and then merges into the line's plaintext."""
    rng = random.Random(SEED * 217)
    env = await started_env(dut, pages=16)
    page, hot_line = 3, 40
    lines = await prepared_page(env, rng, page, hot_line, written=range(8))
    hot = lines[hot_line]
    older = env.golden.value(hot)
    strobe = random_strobe(rng)
    data = rng.randbytes(64)
    env.note(f"partial write of line {hot_line} at minor 63, strobes {strobe:#018x}")
    response = await env.master.finish_write(write_line(env, hot, data, strobe=strobe, ident=3))
    env.check(response == OKAY, f"partial overflowing write got {response}")
    item = await read(env, hot, ident=4)
    env.check(item.read_data[0] == merge(older, strobe, data), "line does not read back the merged plaintext")
    items = await read_lines(env, lines)
    expect_plaintexts(env, items, golden_values(env, lines), "after the re-encryption")
    env.check(await rekey_count(env) == 1, "CNT_REKEY does not read 1")
    await env.flush()
    report = await env.check_image()
    check_page_counters(env, report, page, 1, {hot_line: (1,)})
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_hot_line(dut):
    """One line written continuously re-encrypts its page every 63 writes while reads and writes of the page run."""
    rng = random.Random(SEED * 219)
    env = await started_env(dut, pages=16, latency=40)
    page, hot_line, rekeys_wanted, line_write_cap = 6, 33, 4, 50
    lines = page_lines(env, page)
    hot = lines[hot_line]
    others = [address for address in lines if address != hot]
    await write_once(env, others[::3], rng)
    writes_of = {address: 1 if index % 3 == 0 else 0 for index, address in enumerate(others)}
    await env.regs.write(reg.CNT_REKEY, 0)
    hot_writes = rekeys_wanted * MINOR_LIMIT + 1
    busy = set()
    state = {"running": True, "reads": 0, "writes": 0}

    async def hot_writer():
        for number in range(hot_writes):
            strobe = FULL_STROBE if rng.random() < 0.7 else random_strobe(rng)
            busy.add(hot)
            response = await env.master.finish_write(write_line(env, hot, rng.randbytes(64), strobe=strobe,
                                                                ident=0x70))
            busy.discard(hot)
            env.check(response == OKAY, f"hot write {number} got {response}")
            if number % MINOR_LIMIT == 0:
                env.note(f"hot write {number} of {hot_writes} done")
        state["running"] = False

    async def worker(number):
        while state["running"]:
            if rng.random() < 0.5:
                await env.master.finish_read(read_line(env, rng.choice(lines), ident=0x40 + number))
                state["reads"] += 1
                continue
            address = rng.choice(others)
            if address in busy or writes_of[address] >= line_write_cap:
                await env.cycles(1)
                continue
            busy.add(address)
            writes_of[address] += 1
            strobe = FULL_STROBE if rng.random() < 0.6 else random_strobe(rng)
            response = await env.master.finish_write(write_line(env, address, rng.randbytes(64), strobe=strobe,
                                                                ident=0x50 + number))
            busy.discard(address)
            env.check(response == OKAY, f"write of {address:#x} got {response}")
            state["writes"] += 1

    env.note(f"{hot_writes} writes of line {hot_line} with four workers reading and writing page {page}")
    tasks = [cocotb.start_soon(hot_writer())] + [cocotb.start_soon(worker(number)) for number in range(4)]
    for task in tasks:
        await task
    rekeys = await rekey_count(env)
    env.note(f"{state['reads']} reads and {state['writes']} other writes of the page ran, CNT_REKEY reads {rekeys}")
    status, address, count = await env.regs.error_registers()
    env.note(f"ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count}, STATUS {await env.regs.status():#x}")
    env.check(rekeys == rekeys_wanted, f"CNT_REKEY reads {rekeys}, expected {rekeys_wanted}")
    items = await read_lines(env, lines)
    expect_plaintexts(env, items, golden_values(env, lines), "after the hot line")
    await env.flush()
    report = await env.check_image()
    counter = report.counters[(page, hot_line)]
    env.check(counter == (rekeys_wanted, 1), f"hot line counter {counter}, expected ({rekeys_wanted}, 1)")
    majors = {report.counters[(page, line)][0] for line in range(64)}
    env.check(majors == {rekeys_wanted}, f"page majors {majors}, expected {rekeys_wanted}")
    await env.expect_no_errors()
    check_failures(env, [])


async def abandoned(dut, cause):
    """Line 41 fails while the page re-encrypts: the waiting write gets SLVERR, the report names REKEY and the
    cause, nothing is rewritten and every other line reads back as before."""
    rng = random.Random(SEED * 223 + len(cause))
    pages = tag_pages_needed() + 4 if cause == "tag" else 16
    page, hot_line, victim_line = pages - 2, 20, 41
    env = await started_env(dut, pages=pages, fail_lock=False)
    geometry = env.geometry
    lines = await prepared_page(env, rng, page, hot_line, written=range(48))
    hot, victim = lines[hot_line], lines[victim_line]
    region_line = geometry.region_line(victim)
    tag_block = geometry.tag_block_address(region_line // 8)
    await env.flush()
    if cause == "tag":
        await evict_tags(env, range(tag_pages_needed()), rng)
        await env.flush()
    leaf = dram_leaf(env, page)
    plaintexts = golden_values(env, lines)
    rekeys = await rekey_count(env)
    await env.regs.clear_errors()

    env.note(f"{cause} of line {victim_line} spoiled, then the overflowing write of line {hot_line}")
    if cause == "ciphertext":
        env.dram.flip_bit(victim, 200)
    elif cause == "tag":
        env.dram.flip_bit(tag_block, 64 * (region_line % 8) + 13)
    else:
        env.dram.inject_error("read", victim)
    spoiled = page_image(env, page)
    since = env.cycle()
    await overflow_and_fail(env, hot, rng)

    status, address, count = await env.regs.error_registers()
    env.note(f"ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count}")
    cause_bit = reg.ERR_READ if cause == "read error" else reg.ERR_DATA_TAG
    env.check(status & reg.ERR_REKEY and status & cause_bit,
              f"ERR_STATUS {status:#x} lacks REKEY or the cause's bit {cause_bit:#x}")
    env.check(address == victim, f"ERR_ADDR {address:#x}, expected line {victim_line} at {victim:#x}")
    writes = page_accesses(env, since, page, "write")
    env.check(not writes, f"{len(writes)} lines of the page written by the abandoned re-encryption")
    env.check(await rekey_count(env) == rekeys, "CNT_REKEY counted the abandoned re-encryption")
    if cause == "tag":
        fetched = [entry for entry in env.dram.requests_since(since, "read") if entry[2] == tag_block]
        env.check(fetched, "line 41's tag block was still cached, so the spoiled tag was never read")
    if cause == "read error":
        env.check(any(entry[2] == victim for entry in env.dram.error_log), "the read error was never answered")

    env.note("reading every other line of the page")
    env.golden.settle(hot, plaintexts[hot_line])
    others = [address for address in lines if address != victim]
    items = await read_lines(env, others)
    expect_plaintexts(env, items, [value for address, value in zip(lines, plaintexts) if address != victim],
                      "after the abandoned re-encryption")
    if cause == "read error":
        item = await read(env, victim)
        env.check(item.read_data[0] == plaintexts[victim_line], f"line {victim_line} does not read back")
    else:
        env.integrity_failure_expected = True
        item = await read(env, victim)
        env.integrity_failure_expected = False
        env.check(item.response != OKAY, f"spoiled line {victim_line} read back OKAY")
        env.golden.settle(victim, POISONED)
    env.check(page_image(env, page) == spoiled, "the page's lines or tag blocks changed in DRAM")
    await env.regs.clear_errors()
    await env.flush()
    after = dram_leaf(env, page)
    env.check((after.major, after.minors) == (leaf.major, leaf.minors),
              f"leaf changed: major {leaf.major} to {after.major}, minors {leaf.minors} to {after.minors}")
    await env.check_image()
    check_failures(env, [])


def abandoned_test(name, cause):
    async def run(dut):
        await abandoned(dut, cause)
    run.__name__ = name
    run.__qualname__ = name
    run.__doc__ = f"Re-encryption abandoned on a {cause} of line 41: " + abandoned.__doc__.split(": ", 1)[1]
    return cocotb.test()(run)


test_abandoned_on_ciphertext = abandoned_test("test_abandoned_on_ciphertext", "ciphertext")
test_abandoned_on_tag = abandoned_test("test_abandoned_on_tag", "tag")
test_abandoned_on_read_error = abandoned_test("test_abandoned_on_read_error", "read error")


@cocotb.test()
async def test_reencryption_time(dut):
    """Re-encryption of a fully written page alone at L = 80: the overflowing write's extra time over an ordinary
    write of the page."""
    rng = random.Random(SEED * 227)
    env = await started_env(dut, pages=16, latency=LATENCY)
    page, hot_line = 2, 10
    lines = await prepared_page(env, rng, page, hot_line, written=range(64))
    await env.cycles(200)

    ordinary = write_line(env, lines[0], rng.randbytes(64), ident=1)
    response, done = await finish_write_at(env, ordinary)
    env.check(response == OKAY, f"ordinary write got {response}")
    base = done - ordinary[1].address_cycle
    await env.cycles(200)
    since = env.cycle()
    overflow = write_line(env, lines[hot_line], rng.randbytes(64), ident=2)
    response, done = await finish_write_at(env, overflow)
    env.check(response == OKAY, f"overflowing write got {response}")
    total = done - overflow[1].address_cycle
    alone = total - base
    reads = page_accesses(env, since, page, "read")
    writes = page_accesses(env, since, page, "write")
    if reads and writes:
        env.note(f"first line read {reads[0][0] - overflow[1].address_cycle} cycles after the AW, "
                 f"{len(reads)} line reads, last of {len(writes)} line writes at "
                 f"{writes[-1][0] - overflow[1].address_cycle}")
    dut._log.info("figure (%s): page re-encryption alone at L = %d: %d cycles (overflowing write %d, ordinary "
                  "write %d), target at most %d", TARGET_NAME, LATENCY, alone, total, base, REKEY_TIME_TARGET)
    env.check(alone <= REKEY_TIME_TARGET, f"re-encryption took {alone} cycles, target {REKEY_TIME_TARGET}")
    env.check(await rekey_count(env) == 1, "CNT_REKEY does not read 1")
    await env.flush()
    report = await env.check_image()
    check_page_counters(env, report, page, 1, {hot_line: (1,)})
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_foreground_throughput(dut):
    """2:1 one-line reads to full writes over 32 resident pages at L = 80 while one line of another page is written
    continuously, eight writes of it in flight, so its page re-encrypts during the window."""
    rng = random.Random(SEED * 229)
    foreground_pages, hot_page, hot_writers, warm_up, window = 32, 40, 8, 400, 6000
    env = await started_env(dut, pages=48, latency=LATENCY)
    geometry = env.geometry
    master = env.master
    env.note(f"writing every line of {foreground_pages} pages")
    addresses = [geometry.line_address(page, line) for page in range(foreground_pages) for line in range(64)]

    # Prepare at a short latency, which leaves every counter and tag resident all the same
    env.dram.latency = 8
    for first in range(0, len(addresses), 512):
        await write_once(env, addresses[first:first + 512], rng)
    hot = geometry.line_address(hot_page, 17)
    await write_once(env, page_lines(env, hot_page), rng)
    await env.quiesce()
    env.dram.latency = LATENCY
    running = {"on": True}
    hot_done = []

    async def hot_writer(number):
        while running["on"]:
            response = await env.master.finish_write(write_line(env, hot, rng.randbytes(64), ident=0xE0 + number))
            env.check(response == OKAY, f"hot write got {response}")
            hot_done.append(env.cycle())

    async def pump():
        in_flight = []
        while running["on"]:
            while len(master.ar_queue) + len(master.aw_queue) < 24:
                address = geometry.line_address(rng.randrange(foreground_pages), rng.randrange(64))
                ident = rng.randrange(64)
                if rng.random() < 2 / 3:
                    in_flight.append(("read", master.start_read(address, 6, 1, INCR, ident=ident)))
                else:
                    in_flight.append(("write", master.start_write(address, 6, 1, INCR, [rng.randbytes(64)],
                                                                  [FULL_STROBE], ident=ident)))
            await env.cycles(1)
            while len(in_flight) > 1024:
                kind, started = in_flight.pop(0)
                await (master.finish_read(started) if kind == "read" else master.finish_write(started))
        for kind, started in in_flight:
            await (master.finish_read(started) if kind == "read" else master.finish_write(started))

    tasks = [cocotb.start_soon(hot_writer(number)) for number in range(hot_writers)] + [cocotb.start_soon(pump())]
    await env.cycles(warm_up)
    rekeys_before = await rekey_count(env)
    start_lines = master.lines_completed
    start = env.cycle()
    await env.cycles(window)
    end = env.cycle()
    lines = master.lines_completed - start_lines - sum(1 for cycle in hot_done if start <= cycle < end)
    rekeys = await rekey_count(env) - rekeys_before
    running["on"] = False
    for task in tasks:
        await task
    rate = lines / (end - start)
    dut._log.info("figure (%s): foreground throughput while one line is written continuously: %.3f lines per cycle "
                  "(%d lines in %d cycles, %d re-encryptions), target at least %.2f",
                  TARGET_NAME, rate, lines, end - start, rekeys, FOREGROUND_TARGET)
    env.check(rekeys >= 2, f"only {rekeys} re-encryptions in the window")
    env.check(rate >= FOREGROUND_TARGET, f"{rate:.3f} lines per cycle, target {FOREGROUND_TARGET}")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])
