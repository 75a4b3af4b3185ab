# Second design review findings

import random

import cocotb

from model.geometry import Geometry
from model.golden import OKAY, POISONED, SLVERR
from tb import regs as reg
from tb.env import build_parameters
from tb.regs import DONE, ERROR, FLUSH, INIT, KEY_LOAD
from scenarios import SEED, check_failures, pages_outside, read, read_line, started_env, write, write_line
from traffic import RandomTraffic
from reencryption import (MINOR_LIMIT, check_page_counters, dram_leaf, evict_tags, expect_plaintexts,
                          finish_write_at, golden_values, page_accesses, page_lines, read_lines, rekey_count,
                          tag_pages_needed, wait_until, write_lines_times, write_once, write_times)

TWO_REKEYS_LIMIT = 1200
IDLE_LIMIT = 20000
COMMAND_SHIFT = {KEY_LOAD: 0, INIT: 4, FLUSH: 8}


async def refused(env, command, what):
    """Start a command that must be refused: only its error bit, at once."""
    await env.regs.start(command)
    status = await env.regs.command_status()
    bits = status >> COMMAND_SHIFT[command] & 0x7
    env.note(f"{what}: CMD_STATUS {status:#x}")
    env.check(bits == ERROR, f"{what}: CMD_STATUS {status:#x}, expected only the command's error bit")


async def enable_refused(env, what):
    await env.regs.write(reg.CMD_STATUS, reg.ENABLE_ERROR)
    await env.regs.set_control(enable=True, fail_lock=env.fail_lock)
    control = await env.regs.control()
    status = await env.regs.command_status()
    env.note(f"{what}: CTRL {control:#x}, CMD_STATUS {status:#x}")
    env.check(not control & reg.ENABLE, f"{what}: ENABLE was taken")
    env.check(status & reg.ENABLE_ERROR, f"{what}: ENABLE_ERROR not set, CMD_STATUS {status:#x}")


async def fresh_start(env, rng, geometry=None):
    """KEY_LOAD under a new key, INIT, the INIT image and ENABLE, with the model restarted."""
    key = rng.randbytes(32)
    await env.regs.key_load(key)
    await env.regs.init()
    env.restart_model(key, geometry)
    env.check_init_image()
    await env.enable()


async def round_trip(env, rng, page, what):
    """Write and read back two lines of a page, then FLUSH and check the DRAM image."""
    for line in (3, 44):
        address = env.geometry.line_address(page, line)
        data = rng.randbytes(64)
        env.check(await write(env, address, data) == OKAY, f"{what}: write of {address:#x} failed")
        item = await read(env, address)
        env.check(item.read_data[0] == data, f"{what}: line {address:#x} does not read back")
    await env.flush()
    await env.check_image()


@cocotb.test()
async def test_key_load_refused_while_busy(dut):
    """KEY_LOAD written at once after ENABLE is cleared, with writes parked on cold counter paths, is refused with
    KEY_ERROR; the writes finish under the old key, and after the next KEY_LOAD nothing is written before INIT."""
    rng = random.Random(SEED * 301)
    env = await started_env(dut, pages=600)
    geometry = env.geometry
    old_engine = env.engine
    pages = [100 + 37 * index for index in range(6)]
    for page in pages:
        env.dram.extra_latency[geometry.node_address(0, page)] = 1500
    env.note(f"writes to cold pages {pages}, whose leaf fills take 1,500 extra cycles")
    values = [rng.randbytes(64) for _ in pages]
    started = [write_line(env, geometry.line_address(page, 5), value, ident=index)
               for index, (page, value) in enumerate(zip(pages, values))]
    await wait_until(env, lambda: all(item[1].data_cycle is not None for item in started), 500,
                     "acceptance of the parked writes")
    await env.regs.set_control(enable=False, fail_lock=env.fail_lock)
    new_key = rng.randbytes(32)
    await env.regs.write_key(new_key)
    state = await env.regs.status()
    env.note(f"ENABLE cleared, STATUS {state:#x}")
    env.check(not state & reg.IDLE, f"STATUS {state:#x} shows IDLE with writes parked")
    await refused(env, KEY_LOAD, "KEY_LOAD with writes parked")
    state = await env.regs.status()
    env.check(state & (reg.KEY_VALID | reg.INIT_DONE) == reg.KEY_VALID | reg.INIT_DONE,
              f"STATUS {state:#x} after a refused KEY_LOAD lacks KEY_VALID or INIT_DONE")

    # The parked writes were accepted while enabled, so they complete as protected writes
    for index, item in enumerate(started):
        env.check(await env.master.finish_write(item) == OKAY, f"parked write {index} failed")
    env.enabled = False
    env.dram.extra_latency.clear()
    await env.wait_idle(IDLE_LIMIT)
    for page, value in zip(pages, values):
        address = geometry.line_address(page, 5)
        ciphertext, _ = old_engine.seal_line(value, address >> 6, 0, 1)
        env.check(env.dram.peek(address) == ciphertext, f"parked write to {address:#x} not encrypted under the old key")

    env.note("KEY_LOAD once idle, then 2,000 cycles with no downstream write before INIT")
    since = env.cycle()
    env.check(await env.regs.key_load(new_key, allow_refusal=True), "KEY_LOAD refused once idle")
    await env.cycles(2000)
    writes = env.dram.requests_since(since, "write")
    env.check(not writes, f"{len(writes)} downstream writes after KEY_LOAD before INIT, first {writes[:3]}")
    await env.regs.init()
    env.restart_model(new_key)
    env.check_init_image()
    await env.enable()
    items = await read_lines(env, [geometry.line_address(page, 5) for page in pages])
    env.check(all(item.read_data[0] == bytes(64) for item in items), "lines written before INIT do not read zero")
    await round_trip(env, rng, pages[0], "under the new key")
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_flush_refused_before_init(dut):
    """FLUSH after KEY_LOAD and before INIT is refused and writes nothing; after INIT it is taken."""
    rng = random.Random(SEED * 303)
    env = await started_env(dut, pages=40)
    for line in range(8):
        await write(env, env.geometry.line_address(3, line), rng.randbytes(64))
    await env.quiesce()
    await env.disable()
    await env.wait_idle(IDLE_LIMIT)
    key = rng.randbytes(32)
    await env.regs.key_load(key)
    since = env.cycle()
    await refused(env, FLUSH, "FLUSH after KEY_LOAD")
    await env.cycles(500)
    writes = env.dram.requests_since(since, "write")
    env.check(not writes, f"{len(writes)} downstream writes after the refused FLUSH, first {writes[:3]}")
    await env.regs.init()
    env.restart_model(key)
    completed = await env.regs.flush(allow_refusal=True)
    status = await env.regs.command_status()
    env.note(f"FLUSH after INIT: CMD_STATUS {status:#x}")
    env.check(completed, f"FLUSH after INIT not taken, CMD_STATUS {status:#x}")
    env.check_init_image()
    await env.enable()
    await round_trip(env, rng, 3, "after INIT")
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_geometry_write_after_init(dut):
    """Moving DATA_BASE by one page, or writing DATA_PAGES with its own value, after INIT clears INIT_DONE, so
    ENABLE fails with ENABLE_ERROR until a new KEY_LOAD and INIT."""
    rng = random.Random(SEED * 305)
    env = await started_env(dut, pages=40)
    geometry = env.geometry
    await round_trip(env, rng, 2, "before the layout changes")
    moved = Geometry(geometry.data_base + 4096, geometry.pages, geometry.counter_base, geometry.tag_base,
                     geometry.tree_base)
    for name, register, value, layout in (
            ("DATA_BASE moved by one page", reg.DATA_BASE_LO, moved.data_base & 0xFFFFFFFF, moved),
            ("DATA_PAGES written with its own value", reg.DATA_PAGES, moved.pages, moved)):
        env.note(name)
        await env.disable()
        await env.regs.write(register, value)
        state = await env.regs.status()
        env.check(not state & reg.INIT_DONE, f"{name}: STATUS {state:#x} still shows INIT_DONE")
        await enable_refused(env, name)
        await refused(env, INIT, f"{name}: INIT without a new KEY_LOAD")
        await enable_refused(env, f"{name}, after the refused INIT")
        await fresh_start(env, rng, layout)
        await round_trip(env, rng, 2, name)
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_two_overflows_in_consecutive_cycles(dut):
    """Two lines of one page at minor 63 written in consecutive cycles: exactly one re-encryption, both writes
    done, every line correct."""
    rng = random.Random(SEED * 307)
    env = await started_env(dut, pages=16)
    page, first_line, second_line = 4, 10, 50
    lines = page_lines(env, page)
    await write_once(env, lines[0:64:4], rng)
    await write_lines_times(env, [lines[first_line], lines[second_line]], MINOR_LIMIT, rng)
    await env.quiesce()
    rekeys = await rekey_count(env)
    first = write_line(env, lines[first_line], rng.randbytes(64), ident=1)
    second = write_line(env, lines[second_line], rng.randbytes(64), ident=2)
    env.check(await env.master.finish_write(first) == OKAY, f"write of line {first_line} failed")
    env.check(await env.master.finish_write(second) == OKAY, f"write of line {second_line} failed")
    env.note(f"AWs accepted at cycles {first[1].address_cycle} and {second[1].address_cycle}, "
             f"W at {first[1].data_cycle} and {second[1].data_cycle}")
    env.check(second[1].address_cycle - first[1].address_cycle == 1, "the two AWs were not accepted in consecutive cycles")
    count = await rekey_count(env) - rekeys
    env.check(count == 1, f"{count} re-encryptions, expected exactly one")
    items = await read_lines(env, lines)
    expect_plaintexts(env, items, golden_values(env, lines), "after two overflows")
    await env.flush()
    report = await env.check_image()
    check_page_counters(env, report, page, 1, {first_line: (1,), second_line: (1,)})
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_overflow_with_both_slots_busy(dut):
    """A write overflowing while both slots are busy, then a younger write of its line on another ID: after both
    B the line reads the younger write's data."""
    rng = random.Random(SEED * 309)
    env = await started_env(dut, pages=16)
    geometry = env.geometry
    busy_pages, page, line = (1, 2), 3, 5
    hot_lines = [geometry.line_address(number, line) for number in busy_pages + (page,)]
    slow = [geometry.line_address(number, 0) for number in busy_pages]
    await write_once(env, slow, rng)
    await write_lines_times(env, hot_lines, MINOR_LIMIT, rng)
    await env.quiesce()
    rekeys = await rekey_count(env)
    for address in slow:
        env.dram.extra_latency[address] = 1500

    since = env.cycle()
    holders = [write_line(env, address, rng.randbytes(64), ident=1 + index)
               for index, address in enumerate(hot_lines[:2])]
    await wait_until(env, lambda: all(any(entry[2] == address for entry in env.dram.requests_since(since, "read"))
                                      for address in slow), 3000, "both slots reading their pages")
    env.note(f"both slots busy at cycle {env.cycle()}: overflowing write of page {page} line {line}, then a "
             f"younger write of the line")
    younger = rng.randbytes(64)
    waiting = write_line(env, hot_lines[2], rng.randbytes(64), ident=3)
    behind = write_line(env, hot_lines[2], younger, ident=4)
    for index, started in enumerate(holders + [waiting, behind]):
        response, done = await finish_write_at(env, started)
        env.note(f"write {index}: AW at cycle {started[1].address_cycle}, B {response} at {done}")
        env.check(response == OKAY, f"write {index} got {response}")
    env.dram.extra_latency.clear()
    item = await read(env, hot_lines[2])
    env.check(item.read_data[0] == younger, "the line does not read the younger write's data")
    count = await rekey_count(env) - rekeys
    env.check(count == 3, f"{count} re-encryptions, expected 3")
    await env.flush()
    report = await env.check_image()
    check_page_counters(env, report, page, 1, {line: (2,)})
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_tag_miss_then_writes_to_overflow(dut):
    """A read that misses its tag block, then writes of the line up to an overflow, with the tag fill delayed."""
    rng = random.Random(SEED * 311)
    # Writes alone left some blocks cached in this build, so the lines are read back as well
    first_page = tag_pages_needed() + 2
    env = await started_env(dut, pages=first_page + 6)
    geometry = env.geometry
    latencies = (0, 80, 300)
    pages = [first_page + index for index in range(len(latencies))]
    targets = [geometry.line_address(page, 20) for page in pages]
    await write_once(env, [geometry.line_address(page, 40) for page in pages], rng)
    await write_lines_times(env, targets, MINOR_LIMIT - 3, rng)
    await env.flush()
    await evict_tags(env, range(tag_pages_needed()), rng, read_back=True)
    for page, address, extra in zip(pages, targets, latencies):
        await read(env, geometry.line_address(page, 40))
        tag_block = geometry.tag_block_address(geometry.region_line(address) // 8)
        env.dram.extra_latency[tag_block] = extra
        since = env.cycle()
        older = env.golden.value(address)
        reading = read_line(env, address, ident=1)
        await wait_until(env, lambda: reading[1].address_cycle is not None, 200, "acceptance of the read")
        values = [rng.randbytes(64) for _ in range(4)]
        writing = [write_line(env, address, value, ident=2 + index) for index, value in enumerate(values)]
        item = await env.master.finish_read(reading)
        responses = [await env.master.finish_write(started) for started in writing]
        env.dram.extra_latency.pop(tag_block)
        reads = [entry[2] for entry in env.dram.requests_since(since, "read")]
        env.note(f"tag fill {extra} cycles late: read {item.response}, writes {responses}")
        env.check(tag_block in reads, f"latency {extra}: the read did not miss its tag block")
        env.check(item.response == OKAY and item.read_data[0] == older, f"latency {extra}: the read got other data")
        env.check(responses == [OKAY] * 4, f"latency {extra}: writes answered {responses}")
        after = await read(env, address)
        env.check(after.read_data[0] == values[-1], f"latency {extra}: the line does not read the last write")
        status = await env.regs.read(reg.ERR_STATUS)
        env.check(status == 0, f"latency {extra}: ERR_STATUS {status:#x}")
    await env.flush()
    report = await env.check_image()
    for page in pages:
        env.check(report.counters[(page, 20)] == (1, 1), f"page {page} line 20 at {report.counters[(page, 20)]}")
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_flush_under_hot_increments(dut):
    """FLUSH repeated while a few pages take hot increments, then quiesce, FLUSH and the DRAM image, twice."""
    rng = random.Random(SEED * 313)
    env = await started_env(dut, pages=600)
    geometry = env.geometry
    pages = [17, 230, 231, 450]
    hot_line = geometry.line_address(pages[0], 9)
    for number in range(2):
        traffic = RandomTraffic(env, rng, pages, workers=10, read_share=0.3, kinds={"line": 4, "incr": 1},
                                hot_line=hot_line, hot_share=0.05)
        state = {"running": True}

        async def run():
            await traffic.run(300, hot_writes=70)
            state["running"] = False

        task = cocotb.start_soon(run())
        flushes = 0
        while state["running"]:
            completed = await env.regs.flush(allow_refusal=True)
            env.check(completed, f"FLUSH {flushes + 1} of round {number + 1} ended with its error bit")
            flushes += 1
            await env.cycles(100)
        await task
        env.note(f"round {number + 1}: {flushes} FLUSH commands under traffic")
        env.check(flushes >= 3, f"only {flushes} FLUSH commands ran under traffic")
        await env.flush()
        report = await env.check_image()
    env.note(f"hot line counter {report.counters[(pages[0], 9)]}")
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_bump_parent_read_error(dut):
    """The leaf bump refetches an evicted parent whose fill gets a read error: the waiting write gets SLVERR and
    every line of the page reads back as before."""
    rng = random.Random(SEED * 317)
    env = await started_env(dut, pages=600, fail_lock=False)
    geometry = env.geometry
    page, hot_line, slow_line = 300, 20, 62
    lines = page_lines(env, page)
    hot = lines[hot_line]
    await write_once(env, lines[0:64:2], rng)
    await write_times(env, hot, MINOR_LIMIT - 1, rng)
    await env.flush()
    leaf_address = geometry.node_address(0, page)
    parent = geometry.node_address(1, page >> 3)
    leaf = dram_leaf(env, page)
    plaintexts = golden_values(env, lines)
    rekeys = await rekey_count(env)
    await env.regs.clear_errors()
    env.dram.extra_latency[lines[slow_line]] = 3000
    env.dram.inject_error("read", parent)

    since = env.cycle()
    env.integrity_failure_expected = True
    overflow = write_line(env, hot, rng.randbytes(64), ident=1)
    await wait_until(env, lambda: any(address == lines[slow_line] for _, address in page_accesses(env, since, page, "read")),
                     3000, "the re-encryption's read of the slow line")
    thrash = pages_outside(geometry, page, 4 * build_parameters()["CTR_ENTRIES"])
    env.note(f"slot reading the page at cycle {env.cycle()}: reading {len(thrash)} never-written lines of other "
             f"pages to replace the counter cache")
    kept = env.dram.latency
    env.dram.latency = 8
    for first in range(0, len(thrash), 64):
        await read_lines(env, [geometry.line_address(number, 1) for number in thrash[first:first + 64]], ident=0x40)
    env.dram.latency = kept
    env.note(f"counter cache replaced at cycle {env.cycle()}")
    response, done = await finish_write_at(env, overflow)
    path_reads = [(entry[0], hex(entry[2])) for entry in env.dram.requests_since(since, "read")
                  if entry[2] in (leaf_address, parent)]
    env.note(f"overflowing write B at cycle {done}, reads of the leaf and its parent since the AW: {path_reads}")
    env.integrity_failure_expected = False
    env.dram.extra_latency.clear()
    env.check(any(entry[2] == parent for entry in env.dram.error_log),
              "the parent was never fetched again, so its read error went unused")
    env.check(response == SLVERR, f"waiting write got {response}, expected SLVERR")
    status, address, count = await env.regs.error_registers()
    env.note(f"ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count}")
    env.check(status & reg.ERR_REKEY and status & reg.ERR_READ, f"ERR_STATUS {status:#x} lacks REKEY or READ")
    env.check(address in (parent, leaf_address), f"ERR_ADDR {address:#x} is neither the parent nor the leaf")
    writes = page_accesses(env, since, page, "write")
    env.check(not writes, f"{len(writes)} lines of the page written by the failed re-encryption")
    env.check(await rekey_count(env) == rekeys, "CNT_REKEY counted the failed re-encryption")
    env.golden.settle(hot, plaintexts[hot_line])
    items = await read_lines(env, lines)
    expect_plaintexts(env, items, plaintexts, "after the failed leaf bump")
    await env.regs.clear_errors()
    await env.flush()
    after = dram_leaf(env, page)
    env.check((after.major, after.minors) == (leaf.major, leaf.minors), "the leaf changed")
    await env.check_image()
    check_failures(env, [])


@cocotb.test()
async def test_two_reencryptions_one_set(dut):
    """Re-encryptions of two fully written pages whose leaf blocks are 1,024 lines apart, so they share a counter
    cache set in every build, both finish within 1,200 cycles at L = 80."""
    rng = random.Random(SEED * 319)
    env = await started_env(dut, pages=1100, latency=80)
    geometry = env.geometry
    pages, hot_line = (5, 5 + 1024), 30
    await write_once(env, page_lines(env, pages[0]) + page_lines(env, pages[1]), rng)
    hots = [geometry.line_address(page, hot_line) for page in pages]
    await write_lines_times(env, hots, MINOR_LIMIT - 1, rng)
    await env.quiesce()
    await env.cycles(200)
    rekeys = await rekey_count(env)
    started = [write_line(env, address, rng.randbytes(64), ident=1 + index) for index, address in enumerate(hots)]
    finished = [await finish_write_at(env, item) for item in started]
    begin = min(item[1].address_cycle for item in started)
    span = max(done for _, done in finished) - begin
    dut._log.info("two re-encryptions of pages sharing a counter cache set at L = 80: %d cycles from the first AW to "
                  "the last B, limit %d", span, TWO_REKEYS_LIMIT)
    env.check(all(response == OKAY for response, _ in finished), f"overflowing writes answered {finished}")
    env.check(span <= TWO_REKEYS_LIMIT, f"two re-encryptions took {span} cycles, limit {TWO_REKEYS_LIMIT}")
    count = await rekey_count(env) - rekeys
    env.check(count == 2, f"{count} re-encryptions, expected 2")
    await env.flush()
    report = await env.check_image()
    for page in pages:
        check_page_counters(env, report, page, 1, {hot_line: (1,)})
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_forward_from_abandoned_write(dut):
    """A read behind a write that waits on a re-encryption that is then abandoned returns the write's data only if
    the write succeeded, and otherwise the data before it."""
    rng = random.Random(SEED * 321)
    env = await started_env(dut, pages=16, fail_lock=False)
    page, hot_line, victim_line = 7, 20, 41
    lines = page_lines(env, page)
    hot, victim = lines[hot_line], lines[victim_line]
    await write_once(env, lines[0:48], rng)
    await write_times(env, hot, MINOR_LIMIT - 1, rng)
    await env.quiesce()
    older = env.golden.value(hot)
    env.dram.flip_bit(victim, 77)
    env.note(f"line {victim_line} spoiled, then the overflowing write of line {hot_line} and a read behind it")
    newer = rng.randbytes(64)
    env.integrity_failure_expected = True
    writing = write_line(env, hot, newer, ident=1)
    reading = read_line(env, hot, ident=2)
    response = await env.master.finish_write(writing)
    item = await env.master.finish_read(reading)
    env.integrity_failure_expected = False
    behind = writing[1].address_cycle <= item.address_cycle
    env.note(f"write {response} (AW at cycle {writing[1].address_cycle}), read {item.response} "
             f"(AR at {item.address_cycle})")
    env.check(behind, "the read was accepted ahead of the write")
    env.check(response == SLVERR, f"write waiting on the abandoned re-encryption got {response}")
    expected = newer if response == OKAY else older
    env.check(item.response == OKAY and item.read_data[0] == expected,
              f"read behind the write got {item.response} and "
              f"{'the write' if item.read_data[0] == newer else 'older' if item.read_data[0] == older else 'other'} data")
    env.golden.settle(hot, expected)
    env.golden.settle(victim, POISONED)
    item = await read(env, hot)
    env.check(item.read_data[0] == expected, "the line does not read back afterwards")
    await env.regs.clear_errors()
    await env.flush()
    await env.check_image()
    check_failures(env, [])
