# Error reports back to back: ERR_STATUS, ERR_ADDR and ERR_COUNT

import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from model.errors import ErrorRegisters
from model.flatmem import SLVERR
from model.image import UNPACKED, build_entry, parse_entry, slot_address
from tb import Env, EnvConfig
from tb.env import build_parameters
from tb import regs as reg
from test_errors import DownstreamWatch

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
CHUNK_BYTES = 512
PAGE_COUNT = 32
ROUNDS = (2, 3, 16)
ALL_BITS = (1 << 9) - 1
INVALID_CODES = (12, 13, 14)


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


class Reports:
    """The error registers of the block beside the model, fed from the DRAM model's log of injected errors."""

    def __init__(self, env):
        self.env = env
        self.model = ErrorRegisters()
        self.mark = 0

    async def clear(self):
        dram = self.env.dram
        left = {kind: len(plan) for kind, plan in dram.error_plan.items() if plan}
        if left:
            # An error left armed would hit a later access to a reused chunk, so drop it
            self.env.note(f"errors armed but never hit: {left}")
            dram.error_plan = {"read": {}, "write": {}}
        await self.env.regs.write(reg.ERR_STATUS, ALL_BITS)
        await self.env.regs.probe(reg.ERR_COUNT, 0)
        self.model = ErrorRegisters()
        self.mark = len(self.env.dram.error_log)

    def take(self):
        """Injected errors since the last call, in the order the DRAM model presented them."""
        errors = self.env.dram.error_log[self.mark:]
        self.mark = len(self.env.dram.error_log)
        return errors

    async def check(self, what, failures):
        status, address, count = await self.env.regs.error_registers()
        faults = self.model.check(status, address, count)
        shown = "PSLVERR" if count is None else count
        self.env.note(f"{what}: ERR_STATUS {status:#05x}, ERR_ADDR {address:#x}, ERR_COUNT {shown}"
                      + (f"; {'; '.join(faults)}" if faults else ", as expected"))
        failures += [f"{what}: {fault}" for fault in faults]


async def started(dut, seed, **options):
    env = Env(dut, EnvConfig(seed=seed, page_count=PAGE_COUNT, **options))
    await env.reset()
    await env.bring_up()
    return env, Reports(env), DownstreamWatch(env)


async def raw_lines(env, rng, page, count):
    """Write RAW lines 0 to count - 1 of a page and return the DRAM block of each, after FLUSH."""
    await run_all(env.up.write(line_address(page, line), random_line(rng), awid=line % 8) for line in range(count))
    await env.flush()
    entry = parse_entry(env.dram.read(env.config.meta_base + 128 * page, 128))
    blocks = []
    for line in range(count):
        slot = slot_address(entry, line)
        blocks.append(slot - slot % LINE_BYTES)
    if len(set(blocks)) != count:
        raise AssertionError(f"RAW lines of page {page} share DRAM blocks: {[hex(b) for b in blocks]}")
    return blocks


async def run_all(jobs):
    tasks = [cocotb.start_soon(job) for job in jobs]
    return [await task for task in tasks]


async def drop_cached_entries(env):
    """INIT of pages never used drops every cached entry, so the next access to a page fills it."""
    await env.flush()
    await env.enable(False)
    await env.init_pages(PAGE_COUNT - 2, 2)
    await env.enable(True)


def check(failures):
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_foreground_read_reports(dut):
    """Two, three and sixteen foreground reads whose DRAM reads fail back to back: one bit 0 report each."""
    rng = random.Random(SEED)
    env, reports, _ = await started(dut, SEED)
    failures = []
    for round_index, count in enumerate(ROUNDS):
        blocks = await raw_lines(env, rng, round_index, count)
        await reports.clear()
        for block in blocks:
            env.dram.inject_error("read", block)
        env.memory.tolerate_errors = True
        results = await run_all(env.up.read(line_address(round_index, line), LINE_BYTES, arid=line)
                                for line in range(count))
        env.memory.tolerate_errors = False
        for line, (response, data) in enumerate(results):
            if response != SLVERR or data != bytes(LINE_BYTES):
                failures.append(f"read of line {line} whose DRAM read failed got resp {response}")
        for _, _, address, _ in reports.take():
            reports.model.report([(reg.ERR_FG_READ, address)])
        await reports.check(f"{count} foreground read errors", failures)
    check(failures)


@cocotb.test()
async def test_foreground_write_reports(dut):
    """Foreground writes whose DRAM writes fail back to back: one bit 1 report each, with the line's flat address."""
    rng = random.Random(SEED + 1)
    env, reports, _ = await started(dut, SEED + 1)
    failures = []
    for round_index, count in enumerate(ROUNDS):
        page = round_index
        blocks = await raw_lines(env, rng, page, count)
        flat = {block: line_address(page, line) for line, block in enumerate(blocks)}
        await reports.clear()
        for block in blocks:
            env.dram.inject_error("write", block)
        env.memory.tolerate_errors = True
        responses = await run_all(env.up.write(line_address(page, line), random_line(rng), awid=line)
                                  for line in range(count))
        if any(response != SLVERR for response in responses):
            failures.append(f"writes whose DRAM writes failed got B {responses}")
        for _, _, address, _ in reports.take():
            reports.model.report([(reg.ERR_FG_WRITE, flat.get(address, address))])
        await reports.check(f"{count} foreground write errors", failures)

        # Full writes replace the POISON lines
        await run_all(env.up.write(line_address(page, line), random_line(rng), awid=line) for line in range(count))
        env.memory.tolerate_errors = False
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_partial_write_read_reports(dut):
    """Partial writes whose reads of the line fail back to back: one bit 0 report each, with the read's DRAM address."""
    rng = random.Random(SEED + 2)
    env, reports, _ = await started(dut, SEED + 2)
    failures = []
    for round_index, count in enumerate(ROUNDS):
        page = round_index
        blocks = await raw_lines(env, rng, page, count)
        await reports.clear()
        for block in blocks:
            env.dram.inject_error("read", block)
        env.memory.tolerate_errors = True
        responses = await run_all(env.up.write(line_address(page, line), random_line(rng), awid=line,
                                               strobes=[rng.getrandbits(64) | 1 << 63])
                                  for line in range(count))
        env.memory.tolerate_errors = False
        if any(response != SLVERR for response in responses):
            failures.append(f"partial writes whose reads failed got B {responses}")
        for _, _, address, _ in reports.take():
            reports.model.report([(reg.ERR_FG_READ, address)])
        await reports.check(f"{count} partial writes with failed reads", failures)
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_fill_reports(dut):
    """Fills that fail back to back, each waited on by two reads: one bit 2 report per fill."""
    rng = random.Random(SEED + 3)
    env, reports, _ = await started(dut, SEED + 3)
    failures = []
    first_page = 0
    for count in ROUNDS:
        pages = list(range(first_page, first_page + count))
        first_page += count
        for page in pages:
            await env.up.write(line_address(page, 1), random_line(rng))
        await drop_cached_entries(env)
        await reports.clear()
        for page in pages:
            env.dram.inject_error("read", env.config.meta_base + 128 * page)
        env.memory.tolerate_errors = True
        results = await run_all([env.up.read(line_address(page, line), LINE_BYTES, arid=2 * index + line)
                                 for index, page in enumerate(pages) for line in (0, 1)])
        env.memory.tolerate_errors = False
        if any(response != SLVERR for response, _ in results):
            failures.append(f"reads waiting on failed fills got {sorted(set(r for r, _ in results))}")
        for _, _, address, _ in reports.take():
            reports.model.report([(reg.ERR_FILL, address)])
        await reports.check(f"{count} failed fills", failures)
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


async def unpack_with_errors(env, reports, watch, rng, page, count, kind, failures):
    """UNPACK a packed page of RAW lines with count failed reads or writes, and check the reports."""
    blocks = await raw_lines(env, rng, page, 16)
    flat = {block: line_address(page, line) for line, block in enumerate(blocks)}
    await reports.clear()
    if kind == "read":
        for block in blocks[:count]:
            env.dram.inject_error("read", block)
    else:
        pool = env.pool
        watch.arm("write", lambda ident, address: address // CHUNK_BYTES in pool, count=count, label="unpack write")
    env.memory.tolerate_errors = True
    done = await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True)
    if not done:
        failures.append(f"UNPACK of page {page} with {count} failed {kind}s did not complete")
    errors = reports.take()
    if kind == "read":
        for _, _, address, _ in errors:
            reports.model.report([(reg.ERR_MIG_READ, flat.get(address, address))])
        await reports.check(f"UNPACK with {count} failed line reads", failures)
    else:
        await env.flush()
        entry = parse_entry(env.dram.read(env.config.meta_base + 128 * page, 128))
        if entry.state != UNPACKED:
            failures.append(f"page {page} is not UNPACKED after its UNPACK")
        written = {}
        for line in range(64):
            written[512 * entry.pointers[line // 8] + LINE_BYTES * (line % 8)] = line_address(page, line)
        for _, _, address, _ in errors:
            reports.model.report([(reg.ERR_MIG_WRITE, written.get(address, address))])
        await reports.check(f"UNPACK with {count} failed line writes", failures)

    # Full writes replace the POISON lines
    for line in range(64):
        await env.up.write(line_address(page, line), random_line(rng), awid=line % 8)
    env.memory.tolerate_errors = False


@cocotb.test()
async def test_page_operation_reports(dut):
    """Page operations with back-to-back failed line reads (bit 5) and block writes (bit 6), each with the line's flat address."""
    rng = random.Random(SEED + 4)
    env, reports, watch = await started(dut, SEED + 4)
    failures = []
    page = 0
    for kind in ("read", "write"):
        for count in ROUNDS:
            await unpack_with_errors(env, reports, watch, rng, page, count, kind, failures)
            page += 1
    watch.disarm()
    await reports.clear()
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_unmatched_reports(dut):
    """Unmatched R beats and Bs back to back and in the same cycle: one bit 4 report and one DN_DROPPED count each."""
    env, reports, _ = await started(dut, SEED + 5)
    failures = []
    for count in ROUNDS:
        await reports.clear()
        dropped = await env.regs.counter(reg.DN_DROPPED)
        mark = len(env.dram.stray_log)
        env.dram.send_stray("read", 0xF0, count)
        env.dram.send_stray("write", 0xF1, count)
        while len(env.dram.stray_log) < mark + 2 * count:
            await RisingEdge(env.clock)
        await env.cycles(20)
        cycles = sorted({cycle for cycle, _, _ in env.dram.stray_log[mark:]})
        env.note(f"{2 * count} unmatched responses in {len(cycles)} cycles")
        for _ in range(2 * count):
            reports.model.report([(reg.ERR_UNMATCHED, None)])
        await reports.check(f"{count} unmatched R beats and {count} unmatched Bs", failures)
        after = await env.regs.counter(reg.DN_DROPPED)
        if after - dropped != 2 * count:
            failures.append(f"DN_DROPPED rose by {after - dropped} for {2 * count} unmatched responses")

    # Unmatched Bs sent once the first failed read is presented, so the two sources report in the same cycles
    rng = random.Random(SEED + 5)
    blocks = await raw_lines(env, rng, 3, 8)
    await reports.clear()
    for block in blocks:
        env.dram.inject_error("read", block)
    env.memory.tolerate_errors = True
    mark = len(env.dram.stray_log)
    reads = cocotb.start_soon(run_all(env.up.read(line_address(3, line), LINE_BYTES, arid=line) for line in range(8)))
    while len(env.dram.error_log) == reports.mark:
        await RisingEdge(env.clock)
    env.dram.send_stray("write", 0xF2, 8)
    await reads
    env.memory.tolerate_errors = False
    while len(env.dram.stray_log) < mark + 8:
        await RisingEdge(env.clock)
    await env.cycles(20)
    errors = reports.take()
    strays = env.dram.stray_log[mark:]
    env.note(f"failed reads presented in cycles {[e[0] for e in errors]}, unmatched Bs taken in {[e[0] for e in strays]}")
    reports.model.report([(reg.ERR_UNMATCHED, None), (reg.ERR_FG_READ, errors[0][2])])
    for _ in errors[1:]:
        reports.model.report([(reg.ERR_FG_READ, 0)])
    for _ in strays[1:]:
        reports.model.report([(reg.ERR_UNMATCHED, None)])
    await reports.check(f"{len(strays)} unmatched Bs among {len(errors)} failed reads", failures)
    check(failures)


@cocotb.test()
async def test_status_address_and_count_rules(dut):
    """ERR_STATUS clears bit by bit, ERR_ADDR keeps the first report until ERR_STATUS is 0, ERR_COUNT takes a written value."""
    rng = random.Random(SEED + 6)
    env, reports, _ = await started(dut, SEED + 6)
    failures = []
    blocks = await raw_lines(env, rng, 4, 4)
    await reports.clear()

    # An unmatched B first, then a failed read with the bit 4 still set
    env.dram.send_stray("write", 0xF3)
    await env.cycles(40)
    reports.model.report([(reg.ERR_UNMATCHED, None)])
    env.dram.inject_error("read", blocks[0])
    env.memory.tolerate_errors = True
    await env.up.read(line_address(4, 0), LINE_BYTES)
    for _, _, address, _ in reports.take():
        reports.model.report([(reg.ERR_FG_READ, address)])
    await reports.check("unmatched B then a failed read", failures)

    # Clear bit 4 alone: bit 0 and the address stay
    await env.regs.write(reg.ERR_STATUS, 1 << reg.ERR_UNMATCHED)
    reports.model.write_status(1 << reg.ERR_UNMATCHED)
    await reports.check("bit 4 cleared", failures)

    # A write to ERR_COUNT sets it, and reports count on from there
    await env.regs.probe(reg.WALK_FIRST, 0x55)
    written = await env.regs.read(reg.WALK_FIRST)
    if written != 0x55:
        failures.append(f"testbench: WALK_FIRST reads {written:#x} after an APB write of 0x55")
    await env.regs.probe(reg.ERR_COUNT, 1000)
    reports.model.write_count(1000)
    env.dram.inject_error("read", blocks[1])
    await env.up.read(line_address(4, 1), LINE_BYTES)
    for _, _, address, _ in reports.take():
        reports.model.report([(reg.ERR_FG_READ, address)])
    await reports.check("ERR_COUNT written with 1000, then a failed read", failures)

    # Clear the rest: the next report records its own address
    await env.regs.write(reg.ERR_STATUS, 1 << reg.ERR_FG_READ)
    reports.model.write_status(1 << reg.ERR_FG_READ)
    env.dram.inject_error("read", blocks[2])
    await env.up.read(line_address(4, 2), LINE_BYTES)
    for _, _, address, _ in reports.take():
        reports.model.report([(reg.ERR_FG_READ, address)])
    await reports.check("status cleared, then a failed read", failures)
    env.memory.tolerate_errors = False
    await env.regs.probe(reg.ERR_COUNT, 0)
    reports.model.write_count(0)
    await env.regs.write(reg.ERR_STATUS, ALL_BITS)
    reports.model.write_status(ALL_BITS)
    await reports.check("all cleared", failures)
    check(failures)


@cocotb.test()
async def test_ring_and_writeback_reports(dut):
    """Failed free-ring writes (bit 8) and metadata write-backs (bit 7) back to back, with their DRAM addresses."""
    rng = random.Random(SEED + 7)
    env, reports, watch = await started(dut, SEED + 7, pool_count=64)
    failures = []
    ring_low = env.config.ring_base
    ring_high = ring_low + 4 * env.config.ring_entries
    meta_low = env.config.meta_base
    meta_high = meta_low + 128 * PAGE_COUNT

    # Write-backs: dirty entries of many pages, written back by FLUSH with their writes failing.
    # The automatic retries of the previous round, one every META_ENTRIES cycles, are let to
    # succeed first, so that none of them cleans an entry that the round has written again.
    entries = build_parameters()["META_ENTRIES"]
    failed = 0
    for count in ROUNDS:
        await env.cycles((failed + 1) * entries)
        failed = count
        pages = list(range(count))
        for page in pages:
            await env.up.write(line_address(page, 2 + count), random_line(rng))
        await reports.clear()
        watch.arm("write", lambda ident, address: meta_low <= address < meta_high, count=count, label="write-back")
        done = await env.regs.flush(allow_refusal=True)
        watch.disarm()
        if done:
            failures.append(f"FLUSH with {count} failed write-backs ended with CMD_DONE, expected CMD_ERROR")
        errors = reports.take()
        for _, _, address, _ in errors:
            reports.model.report([(reg.ERR_WRITEBACK, address)])
        if len(errors) != count:
            failures.append(f"{len(errors)} write-backs failed of {count} armed")
        await reports.check(f"{count} failed write-backs", failures)

    # Ring writes: POOL_ADD and FLUSH with ring writes failing
    for count in ROUNDS:
        await reports.clear()
        watch.arm("write", lambda ident, address: ring_low <= address < ring_high, count=count, label="ring write")
        await env.regs.pool_add(0x3000 + 0x100 * ROUNDS.index(count), 256, allow_refusal=True)
        await env.regs.flush(allow_refusal=True)
        watch.disarm()
        errors = reports.take()
        for _, _, address, _ in errors:
            reports.model.report([(reg.ERR_RING, address)])
        env.note(f"{len(errors)} ring writes failed of {count} armed")
        if not errors:
            failures.append("no ring write was issued")
        await reports.check(f"{len(errors)} failed ring writes", failures)

    # Ring reads: unpacks take chunks until the prefetch buffer refills from the ring, whose reads fail
    page = 16
    for count in ROUNDS:
        await reports.clear()
        watch.arm("read", lambda ident, address: ring_low <= address < ring_high, count=count, label="ring read")
        errors = []
        while len(errors) < count and page < PAGE_COUNT - 2:
            await env.up.write(line_address(page, 0), random_line(rng))
            if not await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True):
                failures.append(f"UNPACK of page {page} during failed ring reads did not complete")
            page += 1
            errors = env.dram.error_log[reports.mark:]
        watch.disarm()
        errors = reports.take()
        for _, _, address, _ in errors:
            reports.model.report([(reg.ERR_RING, address)])
        env.note(f"{len(errors)} ring reads failed of {count} armed, by page {page}")
        if not errors:
            failures.append("no ring read was issued")
        await reports.check(f"{len(errors)} failed ring reads", failures)
    check(failures)


async def plant_invalid_codes(env, rng, page, count):
    """Write RAW lines, FLUSH, then give lines 0 to count - 1 invalid codes in the entry in DRAM and drop the cache."""
    await run_all(env.up.write(line_address(page, line), random_line(rng), awid=line % 8) for line in range(count))
    await env.flush()
    address = env.config.meta_base + 128 * page
    entry = parse_entry(env.dram.read(address, 128))
    for line in range(count):
        entry.codes[line] = INVALID_CODES[line % len(INVALID_CODES)]
        env.memory.mark_unknown(line_address(page, line))

    # An invalid code owns no slot, so the RAW slot it replaced counts as dead
    entry.dead += 4 * count
    env.dram.write(address, build_entry(entry))
    await drop_cached_entries(env)


@cocotb.test()
async def test_invalid_code_reports(dut):
    """Reads of lines with invalid codes back to back, and an UNPACK that meets them: one bit 3 report per line, no address."""
    rng = random.Random(SEED + 8)
    env, reports, _ = await started(dut, SEED + 8)
    failures = []
    for page, count in enumerate(ROUNDS):
        await plant_invalid_codes(env, rng, page, count)
        await reports.clear()
        results = await run_all(env.up.read(line_address(page, line), LINE_BYTES, arid=line) for line in range(count))
        if any(response != SLVERR or data != bytes(LINE_BYTES) for response, data in results):
            failures.append(f"reads of lines with invalid codes got {sorted(set(r for r, _ in results))}")
        for _ in range(count):
            reports.model.report([(reg.ERR_CODE, None)])
        await reports.check(f"{count} reads of lines with invalid codes", failures)
        await run_all(env.up.write(line_address(page, line), random_line(rng), awid=line) for line in range(count))
    await env.regs.clear_errors()
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_invalid_code_in_page_operation(dut):
    """An UNPACK that meets three invalid codes stores the lines as POISON and makes one bit 3 report for each."""
    rng = random.Random(SEED + 10)
    env, reports, _ = await started(dut, SEED + 10)
    failures = []
    page = 4
    await plant_invalid_codes(env, rng, page, 3)
    await reports.clear()
    done = await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True)
    if not done:
        failures.append("UNPACK of a page with invalid codes did not complete")
    for _ in range(3):
        reports.model.report([(reg.ERR_CODE, None)])
    await reports.check("UNPACK of a page with 3 invalid codes", failures)
    env.memory.tolerate_errors = True
    results = await run_all(env.up.read(line_address(page, line), LINE_BYTES, arid=line) for line in range(3))
    env.memory.tolerate_errors = False
    if any(response != SLVERR for response, _ in results):
        failures.append(f"lines with invalid codes after UNPACK read {[r for r, _ in results]}, expected POISON")
    await run_all(env.up.write(line_address(page, line), random_line(rng), awid=line) for line in range(3))
    await env.regs.clear_errors()
    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_count_write_strobes(dut):
    """A register write whose PSTRB is not all ones writes the whole word, in ERR_COUNT and in a plain register."""
    env, reports, _ = await started(dut, SEED + 9)
    failures = []
    await reports.clear()
    for address, name in ((reg.ERR_COUNT, "ERR_COUNT"), (reg.WALK_FIRST, "WALK_FIRST")):
        for strobe in (0x0, 0x1, 0x6):
            # The value as the register holds it, after a write with every strobe set
            value = 0x1234_5678 + strobe
            await env.regs.probe(address, value)
            expected = await env.regs.read(address)
            await env.regs.probe(address, 0xA5A5_A5A5)
            await env.regs.probe(address, value, strobe=strobe)
            got = await env.regs.read(address)
            env.note(f"{name} written with {value:#010x} and PSTRB {strobe:#x} reads {got:#010x}, {expected:#010x} with every strobe")
            if got != expected:
                failures.append(f"{name} written with {value:#010x} and PSTRB {strobe:#x} reads {got:#010x}, "
                                f"expected {expected:#010x}")
    check(failures)
