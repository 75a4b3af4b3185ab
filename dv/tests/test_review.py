# Cases of the design review

import os
import random

import cocotb
from cocotb.triggers import RisingEdge, with_timeout

from model.errors import ErrorRegisters
from model.flatmem import OKAY, SLVERR
from model.image import UNPACKED
from tb import Env, EnvConfig
from tb import regs as reg
from tb.env import build_parameters
from test_corners import describe, fill_page, make_full_page_with_zero_line, page_entry, read_page
from test_errors import DownstreamWatch, in_pool, line_block, wait_w_handshake
from test_latency import RAW_TARGET, LatencyProbe
from test_reset import PinDriver, quiet_cycles, traffic

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
LONG_WAIT_NS = 400000

# Free-chunk prefetch buffer of the allocator, and the chunk entries of one ring line
PREFETCH_CHUNKS = 32
RING_LINE_CHUNKS = LINE_BYTES // 4


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def check(failures):
    assert not failures, "; ".join(failures)


async def started(dut, **options):
    env = Env(dut, EnvConfig(seed=SEED, **options))
    await env.reset()
    await env.bring_up()
    return env


async def wait_all(tasks, what, failures):
    try:
        return await with_timeout(run_all_tasks(tasks), LONG_WAIT_NS, "ns")
    except Exception as error:
        failures.append(f"{what} did not finish: {type(error).__name__}")
        return None


async def run_all_tasks(tasks):
    return [await task for task in tasks]


@cocotb.test()
async def test_finding1_raw_latency_under_packed_writes(dut):
    """Finding 1: RAW read latency on a metadata hit stays within target while packed writes change slot sizes."""
    rng = random.Random(SEED)
    env = await started(dut, page_count=16)
    probe = LatencyProbe(env)
    failures = []

    # RAW lines to read, and a packed page whose lines flip between ZERO and RAW
    page = 1
    for line in range(4):
        await env.up.write(line_address(page, line), random_line(rng))
    await env.up.read(line_address(page, 0), LINE_BYTES)
    busy = 2
    stop = []

    async def flip_writes():
        count = 0
        while not stop:
            line = rng.randrange(8)
            data = bytes(LINE_BYTES) if count % 2 else random_line(rng)
            await env.up.write(line_address(busy, line), data, awid=1 + count % 4)
            count += 1
        return count

    writer = cocotb.start_soon(flip_writes())
    await env.cycles(50)
    worst = 0
    for repeat in range(16):
        probe.clear()
        response, _ = await env.up.read(line_address(page, repeat % 4), LINE_BYTES, arid=0)
        await env.cycles(2)
        if response != OKAY or not probe.up_done or not probe.dn_done:
            failures.append(f"read {repeat}: response {response}, measured {list(probe.up_done)} {list(probe.dn_done)}")
            continue
        added = probe.up_done[-1] - probe.dn_done[-1]
        worst = max(worst, added)
        env.note(f"read {repeat}: AR to first R {probe.up_done[-1]}, downstream {probe.dn_done[-1]}, added {added}")
    stop.append(True)
    writes = await writer
    grows = await env.regs.counter(reg.GROW)
    env.note(f"worst added RAW latency {worst} cycles under {writes} packed writes ({grows} chunks grown), target {RAW_TARGET}")
    if worst > RAW_TARGET:
        failures.append(f"added RAW latency {worst} cycles under packed writes exceeds {RAW_TARGET}")
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding2_unpack_zero_lines_into_used_chunks(dut):
    """Finding 2: an unpack into chunks that hold other data writes ZERO lines as zero beats.

    The DRAM model fills memory never written with a non-zero pattern, so every fresh chunk holds other data.
    """
    rng = random.Random(SEED + 2)
    env = await started(dut, page_count=16)
    failures = []

    # A page with a few RAW lines and many ZERO lines
    page = 4
    for line in range(0, 64, 9):
        await env.up.write(line_address(page, line), random_line(rng))
    free = await env.regs.counter(reg.FREE_CHUNKS)
    env.note(f"FREE_CHUNKS {free} before the unpack")
    if not await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True):
        failures.append("PAGE_OP UNPACK was refused")
    responses = await read_page(env, page)
    if any(response != OKAY for response in responses):
        failures.append(f"reads after the unpack got {sorted(set(responses))}")
    entry = await page_entry(env, page)
    env.note(f"page {page} after the unpack: {describe(entry)}, chunks {[hex(p) for p in entry.pointers]}")
    if entry.state != UNPACKED:
        failures.append(f"page {page} is not unpacked: {describe(entry)}")
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding3_drained_ring_then_inflation(dut):
    """Finding 3: chunks freed by an unpack, with the ring drained, serve a later inflation that needs the reserve."""
    await unpack_then_inflation(dut, random.Random(SEED + 3), pool_count=24)


@cocotb.test()
async def test_finding3_frees_gather_with_prefetch_full(dut):
    """Finding 3: with the prefetch buffer full and the ring empty, chunks gathered in the free line serve allocations."""
    # Fill the prefetch buffer and put the rest in the gather line, short of a whole ring line
    pool_count = PREFETCH_CHUNKS + RING_LINE_CHUNKS // 2
    await unpack_then_inflation(dut, random.Random(SEED + 30), pool_count=pool_count)


async def unpack_then_inflation(dut, rng, pool_count):
    env = await started(dut, page_count=16, pool_count=pool_count, reserve=8)
    failures = []

    first = 6
    await fill_page(env, rng, first)
    env.note(f"FREE_CHUNKS {await env.regs.counter(reg.FREE_CHUNKS)} after filling page {first}")
    if not await env.regs.page_op(first, reg.OP_UNPACK, allow_refusal=True):
        failures.append("PAGE_OP UNPACK was refused")
    await env.cycles(4000)
    env.note(f"FREE_CHUNKS {await env.regs.counter(reg.FREE_CHUNKS)} after the unpack")

    # Another full page whose growing write needs an inflation from the freed chunks
    second = 7
    line = 3
    await make_full_page_with_zero_line(env, rng, second, line, failures)
    free = await env.regs.counter(reg.FREE_CHUNKS)
    env.note(f"FREE_CHUNKS {free} before the inflation")
    write = cocotb.start_soon(env.up.write(line_address(second, line), random_line(rng)))
    result = await wait_all([write], "growing write that needs an inflation", failures)
    if result is not None and result[0] != OKAY:
        failures.append(f"growing write got B {result[0]}")
    responses = await read_page(env, second)
    if any(response != OKAY for response in responses):
        failures.append(f"reads of page {second} got {sorted(set(responses))}")
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding4_two_inflations_pool_at_one_need(dut):
    """Finding 4: two concurrent inflations with the free pool at exactly one unpack's need both complete."""
    rng = random.Random(SEED + 4)
    env = await started(dut, page_count=16, pool_count=24, reserve=8)
    failures = []

    pages = [8, 9]
    line = 12
    for page in pages:
        await make_full_page_with_zero_line(env, rng, page, line, failures)
    free = await env.regs.counter(reg.FREE_CHUNKS)
    env.note(f"FREE_CHUNKS {free} with both pages full")
    writes = [cocotb.start_soon(env.up.write(line_address(page, line), random_line(rng), awid=page)) for page in pages]
    results = await wait_all(writes, "two inflating writes", failures)
    env.note(f"inflating writes: {results}")
    if results is not None and any(result != OKAY for result in results):
        failures.append(f"inflating writes got {results}")
    for page in pages:
        responses = await read_page(env, page)
        if any(response != OKAY for response in responses):
            failures.append(f"reads of page {page} got {sorted(set(responses))}")
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding5_missing_pages_and_unlocks(dut):
    """Finding 5: more missing pages than MSHRs, together with reads parked on a page lock, all complete."""
    rng = random.Random(SEED + 5)
    env = await started(dut, page_count=128, jitter=60)
    failures = []

    locked = 100
    for line in range(0, 64, 4):
        await env.up.write(line_address(locked, line), random_line(rng))
    for round_index in range(3):
        base = 10 + 30 * round_index
        kind = reg.OP_PACK if round_index % 2 else reg.OP_UNPACK
        command = cocotb.start_soon(env.regs.page_op(locked, kind, allow_refusal=True))
        tasks = []
        for index in range(24):
            tasks.append(cocotb.start_soon(env.up.read(line_address(base + index, index), LINE_BYTES, arid=index)))
            if index % 3 == 0:
                tasks.append(cocotb.start_soon(env.up.read(line_address(locked, index), LINE_BYTES, arid=24 + index)))
            await env.cycles(rng.randrange(0, 3))
        results = await wait_all(tasks, f"round {round_index} of missing-page reads", failures)
        done = await command
        env.note(f"round {round_index}: {len(tasks)} reads finished {results is not None}, PAGE_OP done {done}, "
                 f"META_MISS {await env.regs.counter(reg.META_MISS)}")
        if results is not None and any(response != OKAY for response, _ in results):
            failures.append(f"round {round_index}: reads got {sorted(set(r for r, _ in results))}")
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding6_page_operation_errors(dut):
    """Finding 6: downstream errors on an unpack's read and write poison one line each, and the unpack completes."""
    rng = random.Random(SEED + 6)
    env = await started(dut, page_count=16)
    watch = DownstreamWatch(env)
    failures = []

    # Failed read of one line during the unpack, with traffic on other lines
    page = 10
    for line in range(16):
        await env.up.write(line_address(page, line), random_line(rng))
    victim = 5
    block, _ = await line_block(env, line_address(page, victim))
    watch.arm("read", lambda ident, addr: addr == block, label="page operation read")
    env.memory.tolerate_errors = True
    command = cocotb.start_soon(env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True))
    tasks = [cocotb.start_soon(env.up.read(line_address(page, line), LINE_BYTES, arid=line)) for line in range(10, 16)]
    tasks += [cocotb.start_soon(env.up.write(line_address(page, line), random_line(rng), awid=line % 8))
              for line in range(20, 28)]
    await wait_all(tasks, "traffic during the unpack", failures)
    done = await with_timeout(command, LONG_WAIT_NS, "ns")
    status, recorded = await env.regs.error_status()
    env.note(f"unpack with a failed read: done {done}, ERR_STATUS {status:#x}, ERR_ADDR {recorded:#x}")
    if not done:
        failures.append("unpack with a failed line read did not complete")
    if not status >> reg.ERR_MIG_READ & 1 or recorded != line_address(page, victim):
        failures.append(f"ERR_STATUS {status:#x} and ERR_ADDR {recorded:#x} after a failed unpack read of line {victim}")
    response, data = await env.up.read(line_address(page, victim), LINE_BYTES)
    env.note(f"read of the line whose unpack read failed: {response}")
    if response != SLVERR or data != bytes(LINE_BYTES):
        failures.append(f"line {victim} after a failed unpack read returned resp {response}")

    # A full write replaces the POISON line, which the flat memory does not know about
    await env.up.write(line_address(page, victim), random_line(rng))
    env.memory.tolerate_errors = False
    await env.up.read(line_address(page, victim), LINE_BYTES)
    await env.regs.clear_errors()
    for line in range(16):
        if line != victim:
            await env.up.read(line_address(page, line), LINE_BYTES)

    # Failed write of one line during another unpack; ERR_ADDR names the line
    page = 11
    for line in range(8):
        await env.up.write(line_address(page, line), random_line(rng))
    await env.flush()
    watch.arm("write", lambda ident, addr: in_pool(env, addr), label="page operation write")
    env.memory.tolerate_errors = True
    done = await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True)
    status, recorded = await env.regs.error_status()
    env.note(f"unpack with a failed write: done {done}, ERR_STATUS {status:#x}, ERR_ADDR {recorded:#x}")
    if not done:
        failures.append("unpack with a failed line write did not complete")
    if not status >> reg.ERR_MIG_WRITE & 1 or recorded // PAGE_BYTES != page:
        failures.append(f"ERR_STATUS {status:#x} and ERR_ADDR {recorded:#x} after a failed unpack write")
    else:
        response, data = await env.up.read(recorded - recorded % LINE_BYTES, LINE_BYTES)
        env.note(f"read of the line whose unpack write failed: {response}")
        if response != SLVERR or data != bytes(LINE_BYTES):
            failures.append(f"line at {recorded:#x} after a failed unpack write returned resp {response}")
        await env.up.write(recorded - recorded % LINE_BYTES, random_line(rng))
    env.memory.tolerate_errors = False
    await env.regs.clear_errors()
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding7_partial_write_over_failed_read(dut):
    """Finding 7: a partial write whose line read fails gets SLVERR, writes nothing and forwards nothing."""
    rng = random.Random(SEED + 7)
    env = await started(dut, page_count=16)
    watch = DownstreamWatch(env)
    failures = []

    address = line_address(3, 33)
    old = random_line(rng)
    await env.up.write(address, old)
    block, _ = await line_block(env, address)
    watch.arm("read", lambda ident, addr: addr == block, label="read of a partial write")
    env.memory.tolerate_errors = True
    write = cocotb.start_soon(env.up.write(address, random_line(rng), strobes=[0xFF00_0000_0000_00FF]))
    await wait_w_handshake(env)
    reads = [cocotb.start_soon(env.up.read(address, LINE_BYTES, arid=index)) for index in range(3)]
    response = await write
    results = [await read for read in reads]
    env.memory.tolerate_errors = False
    env.note(f"partial write B {response}; reads behind it {[(r, d == old) for r, d in results]}")
    if response != SLVERR:
        failures.append(f"partial write over a failed read got B {response}")
    for read_response, data in results:
        if read_response != OKAY or data != old:
            failures.append(f"read behind the failed partial write: resp {read_response}, old data {data == old}")
    response, data = await env.up.read(address, LINE_BYTES)
    if data != old:
        failures.append("the line changed after a failed partial write")
    await env.regs.clear_errors()
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding8_reset_then_init(dut):
    """Finding 8: after a reset in mid-traffic the flat space starts again from INIT and POOL_ADD."""
    rng = random.Random(SEED + 8)
    env = await started(dut, page_count=16)
    failures = []

    pages = list(range(6))
    tasks = await traffic(env, rng, pages, 40, 0)
    await env.cycles(30)
    await env.reset()
    for task in tasks:
        await task
    await env.bring_up()
    for page in pages:
        for line in range(8):
            response, data = await env.up.read(line_address(page, line), LINE_BYTES)
            if response != OKAY or data != bytes(LINE_BYTES):
                failures.append(f"line {line} of page {page} after reset and INIT: resp {response}")
    tasks = await traffic(env, rng, pages, 40, 5)
    for task in tasks:
        await task
    await env.flush()
    report = await env.check_image()
    env.note(f"after reset, INIT and traffic: {report.summary()}")
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding9_stale_fills_after_reset(dut):
    """Finding 9: fills and reads outstanding at reset return during the quiet period and are never taken as new data."""
    rng = random.Random(SEED + 9)
    quiet = quiet_cycles(dut)
    env = await started(dut, page_count=16)
    failures = []

    # Non-zero entries in DRAM that are not cached: INIT of other pages drops the cache
    pages = list(range(8))
    for page in pages:
        for line in range(4):
            await env.up.write(line_address(page, line), random_line(rng))
    await env.flush()
    await env.enable(False)
    await env.init_pages(8, 8)
    await env.enable(True)

    # Reads that miss, so fills and then data reads are outstanding when reset comes
    env.dram.latency = quiet - 60
    tasks = [cocotb.start_soon(env.up.read(line_address(page, line), LINE_BYTES, arid=4 * page + line))
             for page in pages for line in range(4)]
    await env.cycles(40)
    env.note(f"resetting with {env.dram.outstanding} downstream requests outstanding")
    if env.dram.outstanding == 0:
        failures.append("nothing outstanding downstream at the reset")
    await env.reset()
    for task in tasks:
        await task
    env.dram.latency = env.config.latency

    # Bring-up at once, then the same pages read zero
    await env.bring_up()
    for page in pages:
        for line in range(4):
            response, data = await env.up.read(line_address(page, line), LINE_BYTES, arid=4 * page + line)
            if response != OKAY or data != bytes(LINE_BYTES):
                failures.append(f"page {page} line {line} after reset: resp {response}, zero {data == bytes(LINE_BYTES)}")
    dropped = await env.regs.counter(reg.DN_DROPPED)
    status, _ = await env.regs.error_status()
    env.note(f"DN_DROPPED {dropped}, ERR_STATUS {status:#x}")
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_second_review2_reset_between_aw_and_w(dut):
    """Second review case 2: reset while the DRAM model holds a write address without its data; later write data must not shift.

    The specification lists this as a system requirement (the controller is reset with the block), so the test may fail.
    """
    rng = random.Random(SEED + 12)
    env = await started(dut, page_count=16)
    failures = []

    # Hold WREADY low, wait for a write address to be taken, then reset with the controller not reset
    accept_data = env.dram._accept_write_data
    env.dram._accept_write_data = lambda: None
    pins = PinDriver(env)
    pins.set("i_dn_wready", 0)
    write = cocotb.start_soon(env.up.write(line_address(2, 3), random_line(rng)))
    taken = False
    for _ in range(400):
        await RisingEdge(env.clock)
        if _high(dut.o_dn_awvalid) and _high(dut.i_dn_awready):
            taken = True
            break
    await env.cycles(3)
    env.note(f"downstream write address taken without data: {taken}; "
             f"DRAM model holds {len(env.dram.address_queue)} addresses without data")
    if not taken:
        failures.append("no downstream write address was taken")
    env.dram.abandon_half_writes = lambda: 0
    await env.reset()
    pins.stop()
    await env.cycles(1)
    env.dram._accept_write_data = accept_data
    dut.i_dn_wready.value = env.dram.drive_w
    await write

    # Later writes must land at their own addresses
    await env.bring_up()
    for line in range(8):
        await env.up.write(line_address(4, line), random_line(rng))
    for line in range(8):
        await env.up.read(line_address(4, line), LINE_BYTES)
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_second_review4_failed_write_reads_slverr(dut):
    """Second review case 4: a failed foreground write leaves the line reading SLVERR, never old bytes under a new code."""
    rng = random.Random(SEED + 14)
    env = await started(dut, page_count=16)
    watch = DownstreamWatch(env)
    failures = []

    # ZERO line whose first RAW write fails, and RAW line whose in-place write fails
    cases = []
    fresh = line_address(6, 40)
    watch.arm("write", lambda ident, addr: in_pool(env, addr), label="new slot")
    env.memory.tolerate_errors = True
    cases.append(("ZERO line grown to RAW", fresh, await env.up.write(fresh, random_line(rng))))
    env.memory.tolerate_errors = False
    raw = line_address(6, 41)
    await env.up.write(raw, random_line(rng))
    block, _ = await line_block(env, raw)
    watch.arm("write", lambda ident, addr: addr == block, label="in place")
    env.memory.tolerate_errors = True
    cases.append(("RAW line rewritten in place", raw, await env.up.write(raw, random_line(rng))))
    for what, address, response in cases:
        read_response, data = await env.up.read(address, LINE_BYTES)
        env.note(f"{what}: write B {response}, then read {read_response}")
        if response != SLVERR:
            failures.append(f"{what}: failed write got B {response}")
        if read_response != SLVERR or data != bytes(LINE_BYTES):
            failures.append(f"{what}: read after the failed write got resp {read_response}")
    env.memory.tolerate_errors = False
    await env.regs.clear_errors()
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_second_review5_pool_add_past_ring(dut):
    """Second review case 5: POOL_ADD is refused when the chunks added since reset plus the new count exceed RING_ENTRIES."""
    rng = random.Random(SEED + 15)
    ring = 64
    config = dict(page_count=16, ring_entries=ring, pool_count=32)
    env = await started(dut, **config)
    failures = []
    base = 0x2000

    async def pool_chunks():
        return await env.regs.counter(reg.POOL_CHUNKS)

    steps = [(base + 32, 33, False), (base + 32, 32, True), (base + 64, 1, False)]
    for first, count, accepted in steps:
        before = await pool_chunks()
        done = await env.regs.pool_add(first, count, allow_refusal=True)
        after = await pool_chunks()
        error = await env.regs.read(reg.CMD_ERROR)
        env.note(f"POOL_ADD of {count} with {before} added: done {done}, POOL_CHUNKS {after}, CMD_ERROR {error:#x}")
        if done != accepted:
            failures.append(f"POOL_ADD of {count} chunks with {before} added and RING_ENTRIES {ring}: done {done}")
        if done:
            env.pool.update(range(first, first + count))
        elif after != before:
            failures.append(f"refused POOL_ADD changed POOL_CHUNKS from {before} to {after}")

    # After reset the count starts again
    await env.reset()
    await env.program_geometry()
    await env.init_pages(0, 16)
    done = await env.regs.pool_add(base, ring, allow_refusal=True)
    env.note(f"POOL_ADD of {ring} after reset: done {done}")
    if not done:
        failures.append(f"POOL_ADD of RING_ENTRIES chunks after reset was refused")
    else:
        env.pool.update(range(base, base + ring))
    await env.enable(True)
    await env.up.write(line_address(1, 1), random_line(rng))
    await env.up.read(line_address(1, 1), LINE_BYTES)
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


async def error_check(env, errors, mark, bit, what, failures):
    """Feed one report of a kind per failed downstream request since a mark, and compare the error registers."""
    logged = env.dram.error_log[mark:]
    for _, _, address, _ in logged:
        errors.report([(bit, address)])
    status, address, count = await env.regs.error_registers()
    env.note(f"{what}: {len(logged)} failed requests, ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count}")
    failures += [f"{what}: {fault}" for fault in errors.check(status, address, count)]
    return logged


@cocotb.test()
async def test_failed_entry_writes(dut):
    """Design review row 26: a failed metadata write-back (bit 7) and a failed INIT entry write (bit 6).

    The entry whose write-back failed stays cached and is written back again
    by the block, so the page reads as last written even once the cache is
    dropped. The page whose INIT entry write failed can be left partly
    written until a second INIT.
    """
    rng = random.Random(SEED + 26)
    page_count = 32
    env = await started(dut, page_count=page_count, pool_count=128)
    failures = []
    meta = env.config.meta_base
    page = 3
    zeroed = (2, 5)
    entry = meta + 128 * page

    # A packed page of RAW lines, written back
    lines = {line: random_line(rng) for line in range(8)}
    for line, data in lines.items():
        await env.up.write(line_address(page, line), data)
    await env.flush()
    before = env.dram.read(entry, 128)
    await env.regs.clear_errors()
    await env.regs.probe(reg.ERR_COUNT, 0)
    errors = ErrorRegisters()
    mark = len(env.dram.error_log)

    # Zero two lines, which changes the entry alone, and fail its write-back
    for line in zeroed:
        await env.up.write(line_address(page, line), bytes(LINE_BYTES))
    env.dram.inject_error("write", entry)
    flushed = await env.regs.flush(allow_refusal=True)
    logged = await error_check(env, errors, mark, reg.ERR_WRITEBACK, "failed write-back", failures)
    if flushed:
        failures.append("FLUSH with a failed write-back ended with CMD_DONE, expected CMD_ERROR")
    if [(kind, address) for _, kind, address, _ in logged] != [("write", entry)]:
        failures.append(f"failed requests {logged}, expected the write-back of page {page}'s entry alone")

    # The block writes the entry back again by itself, so dropping the cache keeps the zeroed lines
    await env.cycles(2 * build_parameters()["META_ENTRIES"])
    if env.dram.read(entry, 128) == before:
        failures.append(f"page {page}'s entry was not written back again after its failed write-back")
    await env.enable(False)
    await env.init_pages(page_count - 1, 1)
    await env.enable(True)
    for line in lines:
        await env.up.read(line_address(page, line), LINE_BYTES)

    # An INIT whose entry writes fail on the first half, the second half or both
    first, count = 20, 4
    halves = {20: (0,), 21: (64,), 22: (0, 64)}
    await env.flush()
    await env.enable(False)
    planted = {number: bytes(rng.randrange(256) for _ in range(128)) for number in range(first, first + count)}
    for number, data in planted.items():
        env.dram.write(meta + 128 * number, data)
    await env.regs.clear_errors()
    await env.regs.probe(reg.ERR_COUNT, 0)
    errors = ErrorRegisters()
    mark = len(env.dram.error_log)
    for number, offsets in halves.items():
        for offset in offsets:
            env.dram.inject_error("write", meta + 128 * number + offset)
    await env.regs.write(reg.INIT_FIRST, first)
    await env.regs.write(reg.INIT_COUNT, count)
    await env.regs.start(reg.INIT)
    await env.regs.wait(reg.INIT, timeout=20000)
    done = await env.regs.read(reg.CMD_DONE) >> reg.INIT & 1
    error = await env.regs.read(reg.CMD_ERROR) >> reg.INIT & 1
    env.note(f"INIT with failed entry writes: CMD_DONE {done}, CMD_ERROR {error}")
    if done + error != 1:
        failures.append(f"INIT with failed entry writes set CMD_DONE {done} and CMD_ERROR {error}")

    # One bit 6 report per failed request, each with the DRAM address of its entry
    logged = env.dram.error_log[mark:]
    for _, _, address, _ in logged:
        errors.report([(reg.ERR_MIG_WRITE, address - address % 128)])
    status, address, count_read = await env.regs.error_registers()
    env.note(f"failed INIT entry writes: {[hex(entry[2]) for entry in logged]}, ERR_STATUS {status:#x}, "
             f"ERR_ADDR {address:#x}, ERR_COUNT {count_read}")
    failures += [f"failed INIT entry writes: {fault}" for fault in errors.check(status, address, count_read)]
    if len(logged) != sum(len(offsets) for offsets in halves.values()):
        failures.append(f"{len(logged)} INIT entry writes failed, {sum(len(o) for o in halves.values())} were armed")
    # An entry whose write failed may be left partly written: each half holds its old bytes or zeros
    for number, data in planted.items():
        found = env.dram.read(meta + 128 * number, 128)
        if number not in halves:
            if found != bytes(128):
                failures.append(f"page {number}'s entry is not zero after an INIT whose writes succeeded")
            continue
        for half in (0, 64):
            if found[half:half + 64] not in (data[half:half + 64], bytes(64)):
                failures.append(f"page {number}'s entry half at offset {half} is neither its old bytes nor zero "
                                f"after an INIT whose writes failed at offsets {halves[number]}")

    # A second INIT of the pages zeroes them
    await env.init_pages(first, count)
    for number in range(first, first + count):
        if env.dram.read(meta + 128 * number, 128) != bytes(128):
            failures.append(f"page {number}'s entry is not zero after a second INIT")
    env.memory.init_pages(first, count)
    await env.enable(True)
    await env.regs.clear_errors()
    for number in range(first, first + count):
        await env.up.read(line_address(number, 0), PAGE_BYTES, arid=number % 16)
    await env.flush()
    await env.check_image()
    try:
        env.finish()
    except AssertionError as fault:
        failures.append(str(fault))
    check(failures)
