# Page operations meeting writes, errors, commits and a short pool

import os
import random

import cocotb
from cocotb.triggers import with_timeout

from model import encoder, pageops
from model.errors import ErrorRegisters
from model.flatmem import OKAY, SLVERR
from model.image import PACKED, UNPACKED, parse_entry, slot_address
from model.placement import PagePlacement
from tb import Env, EnvConfig
from tb import regs as reg
from tb.env import build_parameters
from test_errors import DownstreamWatch, in_pool
from test_migration import (
    LINE_BYTES,
    MODE_NAMES,
    PAGE_BYTES,
    PAGE_LINES,
    CommandTimer,
    Traffic,
    check,
    commit,
    describe,
    fill_pages,
    flush_entries,
    line_address,
    mark_poison,
    operation_counts,
    random_line,
    settle,
    started,
    state_faults,
)
from test_policy import bring_up_with_zeroed_table, drop_metadata_cache, sweep, touch

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

LONG_WAIT_NS = 200000
POISON_CODE = 15


async def wait_all(tasks, what, failures):
    async def gather():
        return [await task for task in tasks]

    try:
        return await with_timeout(gather(), LONG_WAIT_NS, "ns")
    except Exception as error:
        failures.append(f"{what} did not finish: {type(error).__name__}")
        return None


async def page_writes(env, rng, page, plan, stop, ident=0):
    """Write lines of a page until stopped; plan maps each line to 'data', 'zero' or 'partial'."""
    lines = sorted(plan)
    count = 0
    while not stop:
        line = rng.choice(lines)
        kind = plan[line]
        address = line_address(page, line)
        if kind == "zero":
            await env.up.write(address, bytes(LINE_BYTES), awid=ident)
        elif kind == "partial":
            await env.up.write(address, random_line(rng), awid=ident, strobes=[rng.getrandbits(64) | 1])
        else:
            await env.up.write(address, random_line(rng), awid=ident)
        count += 1
    return count


async def page_reads(env, rng, page, lines, stop, ident=8):
    count = 0
    while not stop:
        await env.up.read(line_address(page, rng.choice(lines)), LINE_BYTES, arid=ident)
        count += 1
    return count


@cocotb.test()
async def test_write_during_compaction(dut):
    """Writes and reads on a page while it is repacked and while it is packed stay correct."""
    rng = random.Random(SEED)
    env = await started(dut, page_count=16, jitter=20, dn_accept_rate=0.8)
    failures = []
    page = 3

    # Six chunks with 96 dead granules; the writes below can grow the page by 48 granules at most
    await fill_pages(env, rng, [page], range(48))
    for line in range(24):
        await env.up.write(line_address(page, line), bytes(LINE_BYTES))
    entry = (await flush_entries(env, [page]))[page]
    env.note(f"page {page} before the repack: {describe(entry)}")
    if (entry.state, entry.chunks, entry.bump, entry.dead) != (PACKED, 6, 192, 96):
        failures.append(f"page {page} before the repack is {describe(entry)}, expected 6 chunks, bump 192, dead 96")
    plan = {line: "data" for line in range(12)}
    plan.update({line: "partial" for line in range(24, 36)})
    plan.update({line: "zero" for line in range(36, 48)})

    for kind, name, counter in ((reg.OP_REPACK, "REPACK", 2), (reg.OP_PACK, "PACK", 1)):
        if kind == reg.OP_PACK:
            if not await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True):
                failures.append("PAGE_OP UNPACK before the PACK was refused")
        before = await operation_counts(env)
        stop = []
        tasks = [cocotb.start_soon(page_writes(env, rng, page, plan, stop, ident=index)) for index in range(4)]
        tasks += [cocotb.start_soon(page_reads(env, rng, page, range(PAGE_LINES), stop, ident=8 + index))
                  for index in range(4)]
        await env.cycles(200)
        timer = CommandTimer(env, reg.PAGE_OP)
        await env.regs.write(reg.PAGE_OP_PAGE, page)
        await env.regs.write(reg.PAGE_OP_KIND, kind)
        await timer.start()
        await timer.wait(timeout=100000)
        await env.cycles(500)
        stop.append(True)
        counts = await wait_all(tasks, f"traffic during the {name}", failures)
        after = await settle(env)
        entry = (await flush_entries(env, [page]))[page]
        env.note(f"{name} under {counts} writes and reads: done {timer.done} in {timer.cycles} cycles, "
                 f"UNPACK/PACK/REPACK {before} -> {after}, page {describe(entry)}")
        if not timer.done:
            failures.append(f"PAGE_OP {name} under writes did not complete")
        if after[counter] != before[counter] + 1:
            failures.append(f"{name} counter went {before[counter]} -> {after[counter]}")
        if entry.state != PACKED:
            failures.append(f"page {page} after {name} under writes is {describe(entry)}")
        await env.check_image()

    for line in range(0, PAGE_LINES, 16):
        await env.up.read(line_address(page, line), 16 * LINE_BYTES)
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding2_walker_unpack_zero_lines(dut):
    """Design review finding 2: the walker unpacks pages of ZERO lines into used chunks and every ZERO line still reads zero.

    A full page is zeroed and repacked first, so its chunks, which hold its
    old data, go back to the ring behind just enough fresh chunks for the
    unpacks to reach them.
    """
    rng = random.Random(SEED + 2)
    fresh = 29
    env = await started(dut, page_count=16, pool_count=8 + 4 + fresh, reserve=8)
    failures = []

    # Chunks full of old data back in the ring
    old = 1
    await fill_pages(env, rng, [old], range(PAGE_LINES))
    targets = [2, 3, 4, 5]
    for page in targets:
        await env.up.write(line_address(page, 7), random_line(rng))
    for line in range(PAGE_LINES):
        await env.up.write(line_address(old, line), bytes(LINE_BYTES))
    if not await env.regs.page_op(old, reg.OP_REPACK, allow_refusal=True):
        failures.append("PAGE_OP REPACK of the zeroed page was refused")
    await settle(env)
    entries = await flush_entries(env, [old] + targets)
    env.note(f"zeroed page {old}: {describe(entries[old])}, FREE_CHUNKS {await env.regs.counter(reg.FREE_CHUNKS)}")
    if entries[old].chunks != 0:
        failures.append(f"zeroed page {old} after REPACK is {describe(entries[old])}")

    # Unpack the four pages through a commit
    timer = await commit(env, {0: (targets[0], len(targets), reg.MODE_UNCOMPRESSED)}, timeout=200000)
    if not timer.done:
        failures.append("REGION_COMMIT to UNCOMPRESSED did not complete")
    await settle(env)
    entries = await flush_entries(env, targets)
    reused = set()
    pool_base = env.config.pool_base
    for page in targets:
        env.note(f"page {page}: {describe(entries[page])}, chunks {[hex(p) for p in entries[page].pointers]}")
        reused.update(p for p in entries[page].pointers if p - pool_base < 8)
        if entries[page].state != UNPACKED:
            failures.append(f"page {page} after the commit is {describe(entries[page])}")
    env.note(f"{len(reused)} chunks of the zeroed page reused by the unpacks")

    # Every ZERO line reads zero
    for page in targets:
        await env.up.read(line_address(page, 0), PAGE_BYTES, arid=page)
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding4_inflations_at_one_need(dut):
    """Design review finding 4: a write's unpack and a walker unpack start together with free chunks at one operation's need, and both complete."""
    rng = random.Random(SEED + 4)
    env = await started(dut, page_count=16, pool_count=32, reserve=8)
    failures = []
    pages = [8, 9]
    line = 12

    # Two full pages, each with one ZERO line
    for page in pages:
        await fill_pages(env, rng, [page], range(PAGE_LINES))
        await env.up.write(line_address(page, line), bytes(LINE_BYTES))
    entries = await flush_entries(env, pages)
    free = await env.regs.counter(reg.FREE_CHUNKS)
    env.note(f"pages {[describe(entries[page]) for page in pages]}, FREE_CHUNKS {free}")
    if free != 16 or any(entries[page].chunks != 8 or entries[page].bump != 256 for page in pages):
        failures.append(f"set-up: FREE_CHUNKS {free}, pages {[describe(entries[page]) for page in pages]}")

    # A growing write on one page and a commit that unpacks the other, with reads on both
    stop = []
    reads = [cocotb.start_soon(page_reads(env, rng, page, range(PAGE_LINES), stop, ident=4 + page)) for page in pages]
    write = cocotb.start_soon(env.up.write(line_address(pages[0], line), random_line(rng), awid=1))
    timer = await commit(env, {0: (pages[1], 1, reg.MODE_UNCOMPRESSED)}, timeout=200000)
    results = await wait_all([write], "growing write on a full page", failures)
    stop.append(True)
    await wait_all(reads, "reads on both pages", failures)
    env.note(f"growing write {results}, REGION_COMMIT done {timer.done} in {timer.cycles} cycles")
    if not timer.done:
        failures.append("REGION_COMMIT with the pool at one operation's need did not complete")
    if results is not None and results[0] != OKAY:
        failures.append(f"growing write got B {results[0]}")
    await settle(env)
    entries = await flush_entries(env, pages)
    free = await env.regs.counter(reg.FREE_CHUNKS)
    env.note(f"after: {[describe(entries[page]) for page in pages]}, FREE_CHUNKS {free}")
    for page in pages:
        if entries[page].state != UNPACKED:
            failures.append(f"page {page} is {describe(entries[page])}")
    if free != 16:
        failures.append(f"FREE_CHUNKS {free} after both unpacks, expected 16")
    for page in pages:
        await env.up.read(line_address(page, 0), PAGE_BYTES, arid=page)
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding6_page_operation_errors_under_traffic(dut):
    """Design review finding 6: a failed read of an UNPACK and a failed write of a PACK leave POISON lines while traffic runs on the page."""
    rng = random.Random(SEED + 6)
    env = await started(dut, page_count=16, jitter=10)
    watch = DownstreamWatch(env)
    failures = []
    page = 10
    victim = 5

    # Failed line read during an UNPACK, with reads of other lines and growing writes
    await fill_pages(env, rng, [page], range(32))
    entry = (await flush_entries(env, [page]))[page]
    slot = slot_address(entry, victim)
    block = slot - slot % LINE_BYTES
    await env.regs.clear_errors()
    env.memory.tolerate_errors = True
    watch.arm("read", lambda ident, address: address == block, label="unpack read")
    stop = []
    others = [line for line in range(PAGE_LINES) if line != victim]
    tasks = [cocotb.start_soon(page_reads(env, rng, page, others, stop, ident=8 + index)) for index in range(3)]
    tasks.append(cocotb.start_soon(page_writes(env, rng, page, {line: "data" for line in range(40, 48)}, stop)))
    done = await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True)
    await env.cycles(300)
    stop.append(True)
    await wait_all(tasks, "traffic during the UNPACK", failures)
    env.memory.tolerate_errors = False
    hits = [hit for hit in watch.hits if hit[3] == "unpack read"]
    status, recorded = await env.regs.error_status()
    env.note(f"UNPACK with a failed read: done {done}, errors injected {hits}, ERR_STATUS {status:#x}, ERR_ADDR {recorded:#x}")
    if not done:
        failures.append("UNPACK with a failed line read did not complete")
    if not hits:
        failures.append(f"no downstream read of line {victim}'s block {block:#x} was seen")
    if not status >> reg.ERR_MIG_READ & 1 or recorded != line_address(page, victim):
        failures.append(f"ERR_STATUS {status:#x}, ERR_ADDR {recorded:#x} after a failed read of line {victim}")
    mark_poison(env, line_address(page, victim))
    response, data = await env.up.read(line_address(page, victim), LINE_BYTES)
    env.note(f"poisoned line reads {response}; a partial write then a full write follow")
    await env.up.write(line_address(page, victim), random_line(rng), strobes=[0xFFFF])
    await env.up.read(line_address(page, victim), LINE_BYTES)
    await env.up.write(line_address(page, victim), random_line(rng))
    await env.up.read(line_address(page, victim), LINE_BYTES)
    await env.regs.clear_errors()

    # Failed block write during a PACK; the page holds data in lines 0 to 31 and 40 to 47
    entry = (await flush_entries(env, [page]))[page]
    if entry.state != UNPACKED:
        failures.append(f"page {page} before the PACK is {describe(entry)}")
    old_blocks = {slot_address(entry, line) for line in range(PAGE_LINES)}
    packed_order = list(range(32)) + list(range(40, 48))
    before = await operation_counts(env)
    env.memory.tolerate_errors = True
    watch.arm("write", lambda ident, address: in_pool(env, address) and address not in old_blocks, label="pack write")
    stop = []
    tasks = [cocotb.start_soon(page_reads(env, rng, page, range(PAGE_LINES), stop, ident=8 + index)) for index in range(3)]
    tasks.append(cocotb.start_soon(page_writes(env, rng, page, {line: "data" for line in range(40, 48)}, stop)))
    done = await env.regs.page_op(page, reg.OP_PACK, allow_refusal=True)
    await env.cycles(300)
    stop.append(True)
    await wait_all(tasks, "traffic during the PACK", failures)
    env.memory.tolerate_errors = False
    after = await settle(env)
    hits = [hit for hit in watch.hits if hit[3] == "pack write"]
    status, recorded = await env.regs.error_status()
    entry = (await flush_entries(env, [page]))[page]
    env.note(f"PACK with a failed write: done {done}, errors injected {hits}, ERR_STATUS {status:#x}, "
             f"ERR_ADDR {recorded:#x}, page {describe(entry)}")
    if not done or after[1] != before[1] + 1:
        failures.append(f"PACK with a failed block write: done {done}, PACK counter {before[1]} -> {after[1]}")
    if not hits:
        failures.append("no page operation write into a new chunk was seen")
    else:
        failed = hits[0][2]
        chunk = failed // 512
        pointers = entry.pointers[:entry.chunks]
        if chunk not in pointers:
            failures.append(f"failed write at {failed:#x} is in no chunk of the packed page {[hex(p) for p in pointers]}")
        else:
            # The n-th packed line sits in block n mod 8 of chunk n / 8, whatever the failure
            slot = 8 * pointers.index(chunk) + failed % 512 // LINE_BYTES
            line = packed_order[slot] if slot < len(packed_order) else None
            env.note(f"failed block {failed:#x} held slot {slot}, line {line}")
            if line is None:
                failures.append(f"failed block {failed:#x} lies past the packed lines")
            elif line >= 40:
                env.memory.mark_unknown(line_address(page, line))
                env.note(f"line {line} also takes traffic writes, so its state is not predicted")
            else:
                if entry.codes[line] != POISON_CODE:
                    failures.append(f"line {line} of the failed block has code {entry.codes[line]}, expected POISON")
                if entry.dead < 4:
                    failures.append(f"dead count {entry.dead} does not hold the poisoned line's granules")
                if not status >> reg.ERR_MIG_WRITE & 1 or recorded != line_address(page, line):
                    failures.append(f"ERR_STATUS {status:#x}, ERR_ADDR {recorded:#x} after a failed write of line {line}")
                mark_poison(env, line_address(page, line))
                await env.up.read(line_address(page, line), LINE_BYTES)
    await env.up.read(line_address(page, 0), PAGE_BYTES)
    await env.regs.clear_errors()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding10_commit_with_policy_queued(dut):
    """Design review finding 10: hot pages queue policy UNPACKs, then a commit to COMPRESSED; after the completion bit every page stays PACKED."""
    rng = random.Random(SEED + 10)
    env = await started(dut, page_count=64, pool_count=384)
    failures = []
    pages = list(range(24))

    await fill_pages(env, rng, pages, range(8))
    await env.regs.write(reg.HOT_THRESHOLD, 4)
    timer = await commit(env, {0: (0, 32, reg.MODE_ADAPTIVE)})
    if not timer.done:
        failures.append("REGION_COMMIT to ADAPTIVE did not complete")
    await drop_metadata_cache(env, 63)
    start = await operation_counts(env)

    # Make every page hot at once, so requests pile up behind the two running operations
    tasks = [cocotb.start_soon(touch(env, page, 6, line=page % 8)) for page in pages]
    await wait_all(tasks, "hot accesses", failures)
    queued = await operation_counts(env)
    timer = await commit(env, {0: (0, 32, reg.MODE_COMPRESSED)})
    at_done = await operation_counts(env)
    await env.cycles(6000)
    after = await settle(env)
    env.note(f"UNPACK/PACK/REPACK at start {start}, after the hot accesses {queued}, at the commit's completion "
             f"{at_done}, later {after}; commit done {timer.done} in {timer.cycles} cycles")
    if not timer.done:
        failures.append("REGION_COMMIT to COMPRESSED did not complete")
    if at_done[0] == start[0]:
        failures.append("no policy UNPACK ran before the commit completed, so the queue was never exercised")
    if after[0] != at_done[0]:
        failures.append(f"{after[0] - at_done[0]} UNPACKs completed after the commit's completion bit")
    entries = await flush_entries(env, pages)
    for text in state_faults(entries, reg.MODE_COMPRESSED):
        failures.append(text)
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding10_commit_with_evictions_queued(dut):
    """Design review finding 10: evicted unpacked pages queue policy PACKs, then a commit to UNCOMPRESSED; no PACK runs after the completion bit."""
    rng = random.Random(SEED + 11)
    pages = 1280
    env = await started(dut, page_count=pages, pool_count=320)
    failures = []
    unpacked = list(range(24))

    # Unpacked pages in a compressed region, cached with one access each
    timer = await commit(env, {0: (0, 256, reg.MODE_COMPRESSED)})
    if not timer.done:
        failures.append("REGION_COMMIT to COMPRESSED did not complete")
    await fill_pages(env, rng, unpacked, range(4))
    for page in unpacked:
        if not await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True):
            failures.append(f"PAGE_OP UNPACK of page {page} refused")
    await drop_metadata_cache(env, pages - 1)
    for page in unpacked:
        await touch(env, page, 1)
    start = await operation_counts(env)

    # Sweep other pages to evict them, and commit once the first PACK has run
    sweeper = cocotb.start_soon(sweep(env, range(256, pages - 1)))
    waited = 0
    while (await operation_counts(env))[1] == start[1] and waited < 40000:
        await env.cycles(50)
        waited += 50
    packing = await operation_counts(env)
    timer = await commit(env, {0: (0, 256, reg.MODE_UNCOMPRESSED)})
    at_done = await operation_counts(env)
    await wait_all([sweeper], "eviction sweep", failures)
    after = await settle(env)
    env.note(f"UNPACK/PACK/REPACK at start {start}, at the commit {packing}, at its completion {at_done}, later {after}; "
             f"commit done {timer.done} in {timer.cycles} cycles")
    if not timer.done:
        failures.append("REGION_COMMIT to UNCOMPRESSED did not complete")
    if packing[1] == start[1]:
        failures.append("no policy PACK ran before the commit, so the queue was never exercised")
    if after[1] != at_done[1]:
        failures.append(f"{after[1] - at_done[1]} PACKs completed after the commit's completion bit")
    entries = await flush_entries(env, unpacked)
    for text in state_faults(entries, reg.MODE_UNCOMPRESSED):
        failures.append(text)
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding13_base_retire_in_each_mode(dut):
    """Design review finding 13: a base still referenced by pages, among them an all-zero page, retires in every region mode.

    Base lines are not built yet, so BASE_LOAD is refused and the test fails
    with that reason.
    """
    rng = random.Random(SEED + 13)
    env = await started(dut, page_count=16)
    failures = []
    index = 3
    base = random_line(rng)
    pages = list(range(8))

    for mode in (reg.MODE_COMPRESSED, reg.MODE_UNCOMPRESSED, reg.MODE_ADAPTIVE):
        name = MODE_NAMES[mode]
        loaded = await env.base_load(index, base, allow_refusal=True)
        if not loaded:
            failures.append(f"BASE_LOAD of entry {index} refused: base lines are not built, so finding 13 is not exercised")
            break

        # Pages packed against the base, one of them all zero
        await env.regs.write_region(0, 0, len(pages), reg.MODE_COMPRESSED, base_index=index, base_enable=True)
        timer = CommandTimer(env, reg.REGION_COMMIT)
        await timer.start()
        await timer.wait()
        for page in pages[1:]:
            for line in range(8):
                data = bytearray(base)
                data[rng.randrange(LINE_BYTES)] ^= 0x5A
                await env.up.write(line_address(page, line), bytes(data))
        for page in pages:
            await env.regs.page_op(page, reg.OP_REPACK, allow_refusal=True)
        await env.regs.write_region(0, 0, len(pages), mode, base_index=index, base_enable=True)
        timer = CommandTimer(env, reg.REGION_COMMIT)
        await timer.start()
        await timer.wait()

        # Retire the base and drain its references with a walk
        retire = cocotb.start_soon(env.regs.base_retire(index, allow_refusal=True, timeout=100000))
        await env.regs.write(reg.WALK_FIRST, 0)
        await env.regs.write(reg.WALK_COUNT, len(pages))
        walk = await env.regs.command(reg.WALK, allow_refusal=True)
        retired = await retire
        env.note(f"{name}: WALK done {walk}, BASE_RETIRE done {retired}")
        if not retired:
            failures.append(f"BASE_RETIRE in a {name} region did not complete")
        await settle(env)
        entries = await flush_entries(env, pages)
        for page, entry in entries.items():
            if entry.base_valid and entry.base_index == index:
                failures.append(f"{name}: page {page} still holds retired base {index}")
        env.base_lines.pop(index, None)
        await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_finding14_commit_shrinks_and_moves(dut):
    """Design review finding 14: a commit that shrinks and moves a compressed region under traffic settles both the old and the new range."""
    rng = random.Random(SEED + 14)
    pages = 64
    env = await started(dut, page_count=pages, pool_count=640, jitter=8, dn_accept_rate=0.9)
    failures = []

    # Region 0 compressed over 0 to 31 inside region 1, uncompressed over all pages
    write_lines = range(16)
    await fill_pages(env, rng, range(pages), list(write_lines) + [63])
    timer = await commit(env, {0: (0, 32, reg.MODE_COMPRESSED), 1: (0, pages, reg.MODE_UNCOMPRESSED)})
    await settle(env)
    entries = await flush_entries(env, range(pages))
    env.note(f"first commit done {timer.done} in {timer.cycles} cycles")
    if not timer.done:
        failures.append("first REGION_COMMIT did not complete")
    for text in state_faults({p: e for p, e in entries.items() if p < 32}, reg.MODE_COMPRESSED):
        failures.append(f"first commit: {text}")
    for text in state_faults({p: e for p, e in entries.items() if p >= 32}, reg.MODE_UNCOMPRESSED):
        failures.append(f"first commit: {text}")

    # Shrink region 0 to eight pages and move it to 40, with traffic on every page
    traffic = Traffic(env, rng, range(pages), write_lines=write_lines, zero_share=0.2)
    traffic.mark_data(range(pages), write_lines)
    traffic.start(24)
    await env.cycles(300)
    timer = await commit(env, {0: (40, 8, reg.MODE_COMPRESSED), 1: (0, pages, reg.MODE_UNCOMPRESSED)})
    await traffic.stop(failures)
    await settle(env)
    env.note(f"second commit done {timer.done} in {timer.cycles} cycles, traffic {traffic.issued}")
    if not timer.done:
        failures.append("second REGION_COMMIT did not complete")
    excused = {page for page, count in traffic.growing.items() if count >= 44}
    entries = await flush_entries(env, range(pages))
    inside = {p: e for p, e in entries.items() if 40 <= p < 48}
    outside = {p: e for p, e in entries.items() if not 40 <= p < 48}
    for text in state_faults(inside, reg.MODE_COMPRESSED, excused):
        failures.append(f"second commit, new range: {text}")
    for text in state_faults(outside, reg.MODE_UNCOMPRESSED):
        failures.append(f"second commit, old range and the rest: {text}")
    await env.check_image()
    for page in range(0, pages, 4):
        await env.up.read(line_address(page, 0), PAGE_BYTES, arid=page % 16)
    env.finish()
    check(failures)


@cocotb.test()
async def test_many_page_operations(dut):
    """Random PAGE_OPs under traffic, then FLUSH and the image check with its chunk accounting."""
    rng = random.Random(SEED + 30)
    pages = 16
    env = await started(dut, page_count=pages, pool_count=200, jitter=16, dn_accept_rate=0.8)
    failures = []

    await fill_pages(env, rng, range(pages), range(0, PAGE_LINES, 3))
    kinds = {reg.OP_PACK: "PACK", reg.OP_UNPACK: "UNPACK", reg.OP_REPACK: "REPACK"}
    before = await operation_counts(env)
    traffic = Traffic(env, rng, range(pages), write_lines=range(32), zero_share=0.3, partial_share=0.1)
    traffic.start(12)
    outcomes = {}
    for _ in range(40):
        page = rng.randrange(pages)
        kind = rng.choice(list(kinds))
        done = await env.regs.page_op(page, kind, allow_refusal=True)
        outcomes[(kinds[kind], done)] = outcomes.get((kinds[kind], done), 0) + 1
        if not done:
            failures.append(f"PAGE_OP {kinds[kind]} of page {page} was refused")
    await traffic.stop(failures)
    after = await settle(env)
    env.note(f"page operations {outcomes}, UNPACK/PACK/REPACK {before} -> {after}, traffic {traffic.issued}")

    # Operations that the page state makes meaningless complete without a change
    entries = await flush_entries(env, range(pages))
    for page, entry in sorted(entries.items())[:6]:
        kind = reg.OP_UNPACK if entry.state == UNPACKED else reg.OP_PACK
        before = await operation_counts(env)
        done = await env.regs.page_op(page, kind, allow_refusal=True)
        after = await operation_counts(env)
        if not done or after != before:
            failures.append(f"PAGE_OP {kinds[kind]} of a page already {describe(entry)}: done {done}, "
                            f"counters {before} -> {after}")

    # Requests the specification refuses
    refused = [
        ("page at PAGE_COUNT", pages, reg.OP_PACK),
        ("kind 1", 0, 1),
        ("kind 5", 0, 5),
    ]
    for what, page, kind in refused:
        done = await env.regs.page_op(page, kind, allow_refusal=True)
        if done:
            failures.append(f"PAGE_OP with {what} was not refused")
    await env.flush()
    report = await env.check_image()
    env.note(f"after {sum(outcomes.values())} page operations: {report.summary()}")
    if report.faults:
        failures.append(f"image check found {len(report.faults)} faults")
    env.finish()
    check(failures)


@cocotb.test()
async def test_commit_and_walk_refusals(dut):
    """A commit or WALK started while a commit's walk runs is refused, both read busy, and the first commit completes."""
    rng = random.Random(SEED + 40)
    pages = 64
    env = await started(dut, page_count=pages, pool_count=640)
    failures = []

    await fill_pages(env, rng, range(48, pages), range(0, PAGE_LINES, 2))
    await env.regs.write_region(0, 48, 16, reg.MODE_UNCOMPRESSED)
    timer = CommandTimer(env, reg.REGION_COMMIT)
    await timer.start()
    await env.cycles(20)
    busy = await env.regs.read(reg.CMD_BUSY)

    # Start a WALK and a second commit while the walk runs
    await env.regs.write(reg.WALK_FIRST, 0)
    await env.regs.write(reg.WALK_COUNT, 8)
    await env.regs.start(reg.WALK)
    try:
        walk = await env.regs.wait(reg.WALK, timeout=2000)
    except Exception:
        walk = None
    await env.regs.start(reg.REGION_COMMIT)
    second = await env.regs.read(reg.CMD_ERROR)

    # Clear the refusal, so the first commit's completion is what ends the wait
    await env.regs.write(reg.CMD_ERROR, 1 << reg.REGION_COMMIT)
    await timer.wait(timeout=200000)
    env.note(f"CMD_BUSY {busy:#x} during the walk, WALK done {walk}, CMD_ERROR {second:#x} after a second commit, "
             f"first commit done {timer.done} in {timer.cycles} cycles")
    if busy & 0x18 != 0x18:
        failures.append(f"CMD_BUSY reads {busy:#x} while the commit's walk runs, expected REGION_COMMIT and WALK busy")
    if walk is not False:
        failures.append(f"WALK started during a commit's walk was not refused (wait returned {walk})")
    if not second >> reg.REGION_COMMIT & 1:
        failures.append("REGION_COMMIT started during a commit's walk was not refused")
    if not timer.done:
        failures.append("the first REGION_COMMIT did not complete")
    busy = await env.regs.read(reg.CMD_BUSY)
    if busy & 0x18:
        failures.append(f"CMD_BUSY reads {busy:#x} after the walk")
    await settle(env)
    entries = await flush_entries(env, range(48, pages))
    for text in state_faults(entries, reg.MODE_UNCOMPRESSED):
        failures.append(text)

    # WALK follows the active table, not an uncommitted shadow change
    await env.regs.write_region(0, 48, 16, reg.MODE_COMPRESSED)
    await env.regs.write(reg.WALK_FIRST, 48)
    await env.regs.write(reg.WALK_COUNT, 16)
    if not await env.regs.command(reg.WALK, allow_refusal=True):
        failures.append("WALK with no walk running was refused")
    await settle(env)
    entries = await flush_entries(env, range(48, pages))
    for text in state_faults(entries, reg.MODE_UNCOMPRESSED):
        failures.append(f"after a WALK with an uncommitted shadow change: {text}")

    # WALK brings a page packed by PAGE_OP back to its uncompressed region's target
    page = 50
    if not await env.regs.page_op(page, reg.OP_PACK, allow_refusal=True):
        failures.append(f"PAGE_OP PACK of page {page} was refused")
    entry = (await flush_entries(env, [page]))[page]
    env.note(f"page {page} after PAGE_OP PACK: {describe(entry)}")
    if entry.state != PACKED:
        failures.append(f"page {page} after PAGE_OP PACK in an uncompressed region is {describe(entry)}")
    await env.regs.write(reg.WALK_FIRST, 48)
    await env.regs.write(reg.WALK_COUNT, 16)
    if not await env.regs.command(reg.WALK, allow_refusal=True):
        failures.append("WALK was refused")
    await settle(env)
    entry = (await flush_entries(env, [page]))[page]
    env.note(f"page {page} after the WALK: {describe(entry)}")
    if entry.state != UNPACKED:
        failures.append(f"page {page} after a WALK of its uncompressed region is {describe(entry)}")
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_region_past_page_count(dut):
    """A region that reaches past PAGE_COUNT commits, and its walk leaves out the pages at and above PAGE_COUNT."""
    rng = random.Random(SEED + 41)
    pages = 64
    env = await started(dut, page_count=pages, pool_count=640)
    failures = []

    await fill_pages(env, rng, range(48, pages), range(0, PAGE_LINES, 2))
    timer = await commit(env, {0: (48, 100, reg.MODE_UNCOMPRESSED)}, timeout=100000)
    env.note(f"commit of a region past PAGE_COUNT: done {timer.done} in {timer.cycles} cycles")
    if not timer.done:
        failures.append("REGION_COMMIT of a region past PAGE_COUNT did not complete")
    await settle(env)
    entries = await flush_entries(env, range(48, pages))
    for text in state_faults(entries, reg.MODE_UNCOMPRESSED):
        failures.append(text)
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_random_errors_during_commits(dut):
    """Random downstream errors on chunk reads and writes while commits pack and unpack pages under traffic.

    Every commit must complete. Afterwards every line either reads its data
    or reads SLVERR with zero data, which marks it POISON for the image check.
    """
    rng = random.Random(SEED + 50)
    pages = 24
    env = await started(dut, page_count=pages, pool_count=400, jitter=8)
    watch = DownstreamWatch(env)
    failures = []

    write_lines = range(24)
    await fill_pages(env, rng, range(pages), list(write_lines) + [63])
    traffic = Traffic(env, rng, range(pages), write_lines=write_lines, zero_share=0.2, partial_share=0.1)
    traffic.mark_data(range(pages), write_lines)

    # Fail about one chunk access in three hundred
    errors = random.Random(SEED + 51)
    env.memory.tolerate_errors = True
    for kind in ("read", "write"):
        watch.arm(kind, lambda ident, address: in_pool(env, address) and errors.random() < 0.003,
                  count=1 << 30, label="random")
    traffic.start(16)
    for mode in (reg.MODE_UNCOMPRESSED, reg.MODE_COMPRESSED, reg.MODE_UNCOMPRESSED):
        timer = await commit(env, {0: (0, pages, mode)}, timeout=60000)
        env.note(f"commit to {MODE_NAMES[mode]} with errors: done {timer.done} in {timer.cycles} cycles")
        if not timer.done:
            failures.append(f"commit to {MODE_NAMES[mode]} with downstream errors did not complete")
    await traffic.stop(failures)
    watch.disarm()
    await settle(env)
    status, recorded = await env.regs.error_status()
    hits = {}
    for kind, _, _, _ in watch.hits:
        hits[kind] = hits.get(kind, 0) + 1
    env.note(f"errors injected {hits}, ERR_STATUS {status:#x}, traffic {traffic.issued}, responses {env.up.responses}")

    # Find the POISON lines by reading every line
    poisoned = []
    for page in range(pages):
        for line in range(PAGE_LINES):
            response, data = await env.up.read(line_address(page, line), LINE_BYTES, arid=line % 16)
            if response != OKAY:
                poisoned.append((page, line))
                mark_poison(env, line_address(page, line))
    env.memory.tolerate_errors = False
    env.note(f"{len(poisoned)} POISON lines: {poisoned[:12]}")
    for page, line in poisoned:
        await env.up.read(line_address(page, line), LINE_BYTES)
    await env.regs.clear_errors()
    await env.flush()
    await env.check_image()
    for page, line in poisoned[:8]:
        await env.up.write(line_address(page, line), random_line(rng))
        await env.up.read(line_address(page, line), LINE_BYTES)
    env.finish()
    check(failures)


# Refused page locks

FULL_PAGE_CYCLES = 40000
REPEAT_LINE = bytes(range(1, 9)) * 8


def entry_address(env, page):
    return env.config.meta_base + 128 * page


def failed_fills(env, mark, page):
    """Fill requests of a page's entry that got an error response since a mark in the DRAM model's error log."""
    return [entry for entry in env.dram.error_log[mark:] if entry[1] == "read" and entry[2] == entry_address(env, page)]


async def bounded(env, task, cycles, what, failures):
    """Wait for a started task for a number of cycles; a task still running is recorded as a hang."""
    try:
        return await with_timeout(task, cycles * env.config.period_ns, "ns")
    except Exception as error:
        failures.append(f"{what} did not finish within {cycles} cycles ({type(error).__name__})")
        return None


async def wait_command(env, bit, cycles, failures):
    """Wait for a started command: "done", "error", or None after a time-out."""
    try:
        completed = await env.regs.wait(bit, timeout=cycles)
    except reg.CommandError as error:
        failures.append(str(error))
        return None
    return "done" if completed else "error"


async def write_full_page(env, rng, page):
    """Lines 0 to 62 RAW, then line 63 REPEAT, so the page is PACKED and holds eight chunks with no room left."""
    placement = PagePlacement()
    lines = [random_line(rng) for _ in range(PAGE_LINES - 1)]
    for first in range(0, len(lines), 16):
        tasks = [cocotb.start_soon(env.up.write(line_address(page, line), lines[line], awid=line % 16))
                 for line in range(first, min(first + 16, len(lines)))]
        for task in tasks:
            await task
    for line, data in enumerate(lines):
        placement.write(line, encoder.choose(data))
    await env.up.write(line_address(page, PAGE_LINES - 1), REPEAT_LINE)
    placement.write(PAGE_LINES - 1, encoder.choose(REPEAT_LINE))
    return placement


async def refused_unpack_round(env, rng, pages, persistent, failures):
    """One write that grows a line of a full page, whose UNPACK's lock is refused on a failed fill."""
    full, first_op, second_op, other, sweep_pages = pages
    what = "persistent" if persistent else "one"
    ident = 5

    # Full page, and two unpacked pages whose packs will hold both operation slots
    placement = await write_full_page(env, rng, full)
    for page in (first_op, second_op):
        if not await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True):
            failures.append(f"{what} error: set-up UNPACK of page {page} did not complete")
    entry = (await flush_entries(env, [full]))[full]
    image = env.dram.read(entry_address(env, full), 128)
    fields = (entry.state, entry.chunks, entry.bump, entry.dead)
    wanted = (placement.state, placement.chunks, placement.bump, placement.dead)
    env.note(f"{what} error: full page {full} is {describe(entry)}")
    if fields != wanted or entry.chunks != 8:
        failures.append(f"{what} error: page {full} is {describe(entry)}, expected {wanted} with eight chunks")
    unpacks = await env.regs.counter(reg.UNPACK)
    await env.regs.clear_errors()
    await env.regs.probe(reg.ERR_COUNT, 0)
    errors = ErrorRegisters()
    mark = len(env.dram.error_log)

    # Hold downstream write data, so both page operations stop at their first block write
    env.dram.hold_write_data = True
    await env.regs.write(reg.PAGE_OP_PAGE, first_op)
    await env.regs.write(reg.PAGE_OP_KIND, reg.OP_PACK)
    await env.regs.start(reg.PAGE_OP)
    await env.regs.write(reg.WALK_FIRST, second_op)
    await env.regs.write(reg.WALK_COUNT, 1)
    await env.regs.start(reg.WALK)
    await env.cycles(400)

    # The growing write waits for the UNPACK, and a second write of its AWID waits behind it
    if persistent:
        env.memory.fail_fills(full)
    grow = cocotb.start_soon(env.up.write(line_address(full, PAGE_LINES - 1), random_line(rng), awid=ident))
    await env.cycles(20)
    behind = cocotb.start_soon(env.up.write(line_address(other, 0), random_line(rng), awid=ident))
    await env.cycles(400)

    # Push the full page's entry out of the metadata cache while the UNPACK waits for a slot
    started = env.cycle()
    swept = cocotb.start_soon(sweep(env, sweep_pages))
    await bounded(env, swept, FULL_PAGE_CYCLES, f"{what} error: read sweep with downstream writes held", failures)
    if not swept.done():
        env.dram.hold_write_data = False
        return False
    env.note(f"{what} error: swept {len(sweep_pages)} pages in {env.cycle() - started} cycles, "
             f"growing write open {not grow.done()}")
    if grow.done() or behind.done():
        failures.append(f"{what} error: a write finished while both operation slots were held")

    # Fail the entry's fill once or always, and let the operations go on
    if persistent:
        env.dram.fail_always("read", entry_address(env, full))
    else:
        env.dram.inject_error("read", entry_address(env, full))
    env.dram.hold_write_data = False
    grown = await bounded(env, grow, FULL_PAGE_CYCLES, f"{what} error: write growing page {full}", failures)
    second = await bounded(env, behind, FULL_PAGE_CYCLES, f"{what} error: second write of AWID {ident}", failures)
    pack = await wait_command(env, reg.PAGE_OP, FULL_PAGE_CYCLES, failures)
    walk = await wait_command(env, reg.WALK, FULL_PAGE_CYCLES, failures)
    if not (grow.done() and behind.done()):
        return False
    env.dram.clear_errors("read", entry_address(env, full))
    fills = failed_fills(env, mark, full)
    env.note(f"{what} error: growing write B {grown}, second write B {second}, PACK {pack}, WALK {walk}, "
             f"failed fills in cycles {[entry[0] for entry in fills]}")

    # The growing write ends by the specification, and the one behind it completes
    expected = SLVERR if persistent else OKAY
    if grown != expected:
        failures.append(f"{what} error: growing write got B {grown}, expected {expected}")
        # The line's content after the wrong response is not predicted, so the image check does not repeat the fault
        env.memory.mark_unknown(line_address(full, PAGE_LINES - 1))
    if second != OKAY:
        failures.append(f"{what} error: second write of AWID {ident} got B {second}")
    if pack != "done" or walk != "done":
        failures.append(f"{what} error: PAGE_OP PACK ended {pack}, WALK ended {walk}")
    if not fills:
        failures.append(f"{what} error: no fill of page {full}'s entry failed, so the UNPACK's lock was not refused "
                        f"(the entry stayed cached)")
    elif len(fills) != (2 if persistent else 1):
        failures.append(f"{what} error: {len(fills)} fills of page {full}'s entry failed, expected "
                        f"{2 if persistent else 1} (the UNPACK's, then the woken write's if the error persists)")

    # One fill report per failed fill, nothing for the refused lock
    for entry in env.dram.error_log[mark:]:
        errors.report([(reg.ERR_FILL, entry[2])])
    status, address, count = await env.regs.error_registers()
    env.note(f"{what} error: ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count}")
    failures += [f"{what} error: {fault}" for fault in errors.check(status, address, count)]

    # The page ends UNPACKED after one error, and keeps its entry under a persistent one
    if persistent:
        env.memory.fail_fills(full, False)
    entry = (await flush_entries(env, [full]))[full]
    after = await env.regs.counter(reg.UNPACK)
    env.note(f"{what} error: page {full} is {describe(entry)}, UNPACK counter {unpacks} -> {after}")
    if persistent:
        if env.dram.read(entry_address(env, full), 128) != image or after != unpacks:
            failures.append(f"{what} error: page {full} is {describe(entry)} and UNPACK counted {after - unpacks}, "
                            f"expected the entry unchanged")
        response = await bounded(env, cocotb.start_soon(env.up.write(line_address(full, PAGE_LINES - 1),
                                                                     random_line(rng), awid=ident)),
                                 FULL_PAGE_CYCLES, f"growing write to page {full} once its fill works", failures)
        if response != OKAY:
            failures.append(f"growing write to page {full} once its fill works got B {response}")
        entry = (await flush_entries(env, [full]))[full]
    elif after != unpacks + 1:
        failures.append(f"one error: UNPACK counter rose by {after - unpacks}, expected 1")
    if entry.state != UNPACKED:
        failures.append(f"{what} error: page {full} ends {describe(entry)}, expected UNPACKED")
    await env.regs.clear_errors()
    return True


@cocotb.test()
async def test_refused_unpack_wakes_write(dut):
    """Design review row 24: a write waiting for the UNPACK of its full page is woken when that lock is refused.

    With one failed fill the write looks its line up again and completes
    once a second UNPACK has run. With a persistent error it ends with
    SLVERR. A write of the same AWID behind it completes in both cases.
    """
    rng = random.Random(SEED + 60)
    entries = build_parameters()["META_ENTRIES"]
    sweep_first = 16
    env = Env(dut, EnvConfig(seed=SEED, page_count=sweep_first + 2 * entries, pool_count=256))
    await env.reset()
    await bring_up_with_zeroed_table(env, sweep_first)
    failures = []

    # Page 9 sits alone in a compressed region, so a WALK over it packs it
    await fill_pages(env, rng, [3, 4, 9, 10, 12], range(0, PAGE_LINES, 4))
    timer = await commit(env, {0: (9, 1, reg.MODE_COMPRESSED)})
    if not timer.done:
        failures.append("REGION_COMMIT of the set-up did not complete")
    sweep_pages = range(sweep_first, sweep_first + 2 * entries)
    for persistent, pages in ((False, (1, 3, 9, 10)), (True, (2, 4, 9, 12))):
        if not await refused_unpack_round(env, rng, pages + (sweep_pages,), persistent, failures):
            break
    else:
        await settle(env)
        await env.flush()
        await env.check_image()
    finish(env, failures)


def finish(env, failures):
    """Fail on the test's own findings and on the scoreboard's, both in one message."""
    try:
        env.finish()
    except AssertionError as error:
        failures.append(str(error))
    check(failures)


def model_walk(first, count, page_count, regions, pages, refused):
    """Run the model's walk over a range and carry the page states forward; returns the command result."""
    def region_of(page):
        for region_first, region_count, mode in regions:
            if region_first <= page < region_first + region_count:
                return mode, None
        return None

    result, states = pageops.walk(first, count, page_count, region_of, pages, refused=refused)
    for page, state in states.items():
        pages[page].state = state
    return result


def compare_pages(what, entries, pages, failures):
    for page, entry in sorted(entries.items()):
        if entry.state != pages[page].state:
            wanted = "UNPACKED" if pages[page].state == UNPACKED else "PACKED"
            failures.append(f"{what}: page {page} is {describe(entry)}, expected {wanted}")


@cocotb.test()
async def test_commit_failed_visit_then_walk(dut):
    """Design review row 27: a REGION_COMMIT whose visit is refused ends with CMD_ERROR with the table copied.

    A second commit then finds no change. A WALK over the old and then the
    new range brings every page to target once the fill works again.
    """
    rng = random.Random(SEED + 61)
    page_count = 32
    env = await started(dut, page_count=page_count, pool_count=256)
    failures = []
    unreadable = 6
    old = (0, 8, reg.MODE_UNCOMPRESSED)
    new = (4, 8, reg.MODE_COMPRESSED)
    modes = {reg.MODE_UNCOMPRESSED: pageops.UNCOMPRESSED, reg.MODE_COMPRESSED: pageops.COMPRESSED}
    pages_used = range(12)

    # Pages 0 to 7 unpacked by an uncompressed region, 8 to 11 packed
    await fill_pages(env, rng, pages_used, range(0, PAGE_LINES, 4))
    timer = await commit(env, {0: old})
    entries = await flush_entries(env, pages_used)
    if not timer.done:
        failures.append("first REGION_COMMIT did not complete")
    for text in state_faults({p: e for p, e in entries.items() if p < 8}, reg.MODE_UNCOMPRESSED):
        failures.append(f"first commit: {text}")
    pages = {page: pageops.Page(entry.state, entry.chunks) for page, entry in entries.items()}

    # Page 6's entry cannot be read from now on
    await drop_metadata_cache(env, page_count - 1)
    env.dram.fail_always("read", entry_address(env, unreadable))
    env.memory.fail_fills(unreadable)
    await env.regs.clear_errors()
    await env.regs.probe(reg.ERR_COUNT, 0)
    errors = ErrorRegisters()
    mark = len(env.dram.error_log)

    # The commit walks the old range, then the new one, under the new table
    regions = [(new[0], new[1], modes[new[2]])]
    expected = model_walk(old[0], old[1], page_count, regions, pages, {unreadable})
    if model_walk(new[0], new[1], page_count, regions, pages, {unreadable}) == "error":
        expected = "error"
    timer = await commit(env, {0: new}, timeout=100000)
    result = {True: "done", False: "error", None: "time-out"}[timer.done]
    active = await env.regs.read_region(0)
    env.note(f"commit with page {unreadable} unreadable: {result} in {timer.cycles} cycles, expected {expected}; "
             f"active region 0 {active[:3]}")
    if result != expected:
        failures.append(f"REGION_COMMIT with a refused visit ended {result}, expected {expected}")
    if active[:3] != new:
        failures.append(f"active region 0 reads {active[:3]} after the commit, expected {new} (the table is copied)")
    compare_pages("after the commit", await flush_entries(env, pages_used), pages, failures)

    # A second commit finds no change and walks nothing
    timer = await commit(env, {0: new}, timeout=100000)
    env.note(f"second commit: done {timer.done} in {timer.cycles} cycles")
    if timer.done is not True:
        failures.append(f"second REGION_COMMIT with no change ended done={timer.done}")
    compare_pages("after the second commit", await flush_entries(env, pages_used), pages, failures)

    # One fill report per failed fill, none for the refused visits themselves
    fills = failed_fills(env, mark, unreadable)
    for entry in env.dram.error_log[mark:]:
        errors.report([(reg.ERR_FILL, entry[2])])
    status, address, count = await env.regs.error_registers()
    env.note(f"{len(fills)} failed fills: ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count}")
    if not fills:
        failures.append(f"no fill of page {unreadable}'s entry was issued by the commit")
    failures += [f"after the commits: {fault}" for fault in errors.check(status, address, count)]

    # Once the fill works, a WALK over the old and one over the new range bring every page to target
    env.dram.clear_errors("read", entry_address(env, unreadable))
    env.memory.fail_fills(unreadable, False)
    for first, count, _ in (old, new):
        expected = model_walk(first, count, page_count, regions, pages, set())
        await env.regs.write(reg.WALK_FIRST, first)
        await env.regs.write(reg.WALK_COUNT, count)
        done = await env.regs.command(reg.WALK, timeout=100000, allow_refusal=True)
        env.note(f"WALK over pages {first} to {first + count - 1}: done {done}, expected {expected}")
        if (done and expected != "done") or (not done and expected == "done"):
            failures.append(f"WALK over pages {first} to {first + count - 1} ended done={done}, expected {expected}")
    entries = await flush_entries(env, pages_used)
    compare_pages("after the WALKs", entries, pages, failures)
    for text in state_faults({p: e for p, e in entries.items() if 4 <= p < 12}, reg.MODE_COMPRESSED):
        failures.append(f"after the WALKs: {text}")
    await env.regs.clear_errors()
    for page in pages_used:
        await env.up.read(line_address(page, 0), PAGE_BYTES, arid=page % 16)
    await env.check_image()
    finish(env, failures)
