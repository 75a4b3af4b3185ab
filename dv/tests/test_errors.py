# Downstream errors, error status and interrupt

import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from model import encoder
from model.errors import ErrorRegisters
from model.flatmem import OKAY, POISONED, SLVERR, _Version
from model.image import UNPACKED, build_entry, parse_entry, slot_address
from model.placement import PagePlacement
from tb import Env, EnvConfig
from tb import regs as reg

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
ZERO_CODE = 0
POISON_CODE = 15
IRQ_ERROR = 1 << 2


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))


class DownstreamWatch:
    """Turn the response to a chosen downstream request into SLVERR once its address handshake is seen."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.channels = {
            "read": (dut.o_dn_arvalid, dut.i_dn_arready, dut.o_dn_arid, dut.o_dn_araddr),
            "write": (dut.o_dn_awvalid, dut.i_dn_awready, dut.o_dn_awid, dut.o_dn_awaddr),
        }
        self.plans = []
        self.hits = []
        self.requests = {"read": [], "write": []}
        self.recording = False
        cocotb.start_soon(self._run())

    def arm(self, kind, predicate, count=1, label=""):
        self.plans.append({"kind": kind, "predicate": predicate, "count": count, "label": label})

    def disarm(self):
        self.plans = []

    async def _run(self):
        edge = RisingEdge(self.env.clock)
        while True:
            await edge
            for kind, (valid, ready, ident, address) in self.channels.items():
                if not (_high(valid) and _high(ready)):
                    continue
                ident = int(ident.value)
                address = int(address.value)
                if self.recording:
                    self.requests[kind].append((self.env.cycle(), ident, address))
                for plan in self.plans:
                    if plan["kind"] == kind and plan["count"] > 0 and plan["predicate"](ident, address):
                        plan["count"] -= 1
                        self.env.dram.inject_error(kind, address)
                        self.hits.append((kind, ident, address, plan["label"]))
                        self.env.note(f"downstream {kind} id {ident:#04x} at {address:#x} will get SLVERR ({plan['label']})")
                        break


def in_pool(env, address):
    """True for a DRAM address inside the chunks added so far."""
    return address // 512 in env.pool


async def read_entry(env, page):
    """FLUSH, then parse the page's metadata entry from the DRAM image."""
    await env.flush()
    raw = env.dram.read(env.config.meta_base + 128 * page, 128)
    return parse_entry(raw)


async def line_block(env, address):
    """DRAM address of the 64-byte block that holds a flat line, from the image after FLUSH."""
    page = address // PAGE_BYTES
    line = address % PAGE_BYTES // LINE_BYTES
    entry = await read_entry(env, page)
    code = entry.codes[line]
    if code in (ZERO_CODE, POISON_CODE):
        return None, entry
    slot = slot_address(entry, line)
    return slot - slot % LINE_BYTES, entry


async def wait_w_handshake(env):
    dut = env.dut
    edge = RisingEdge(env.clock)
    while True:
        await edge
        if _high(dut.i_up_wvalid) and _high(dut.o_up_wready):
            return


async def expect_error_recorded(env, bit, address, failures, what):
    """Check ERR_STATUS, ERR_ADDR, IRQ_STATUS and o_irq after an error, then clear them."""
    status, recorded = await env.regs.error_status()
    irq_status = await env.regs.read(reg.IRQ_STATUS)
    irq = _high(env.dut.o_irq)
    env.note(f"{what}: ERR_STATUS {status:#05x}, ERR_ADDR {recorded:#x}, IRQ_STATUS {irq_status:#x}, o_irq {int(irq)}")
    if not status >> bit & 1:
        failures.append(f"{what}: ERR_STATUS bit {bit} not set ({status:#x})")
    if address is not None and recorded != address:
        failures.append(f"{what}: ERR_ADDR {recorded:#x}, expected {address:#x}")
    if not irq_status & IRQ_ERROR:
        failures.append(f"{what}: IRQ_STATUS bit 2 not set ({irq_status:#x})")
    if not irq:
        failures.append(f"{what}: o_irq low with the error interrupt enabled")

    # Clear the status and the interrupt
    await env.regs.clear_errors()
    await env.regs.write(reg.IRQ_STATUS, 0xF)
    await env.cycles(2)
    status = await env.regs.read(reg.ERR_STATUS)
    if status:
        failures.append(f"{what}: ERR_STATUS reads {status:#x} after clearing")
    if _high(env.dut.o_irq):
        failures.append(f"{what}: o_irq still high after IRQ_STATUS was cleared")


async def start_env(dut, **options):
    env = Env(dut, EnvConfig(seed=SEED, page_count=32, **options))
    watch = DownstreamWatch(env)
    await env.reset()
    await env.bring_up()
    await env.regs.write(reg.IRQ_ENABLE, IRQ_ERROR)
    return env, watch


def check(failures):
    assert not failures, "; ".join(failures)


@cocotb.test()
async def test_foreground_read_error(dut):
    """A downstream error on a foreground read gives SLVERR with zero data, error status and interrupt; the next read succeeds."""
    rng = random.Random(SEED)
    env, watch = await start_env(dut)
    failures = []

    address = 2 * PAGE_BYTES + 5 * LINE_BYTES
    await env.up.write(address, random_line(rng))
    block, _ = await line_block(env, address)
    env.note(f"line {address:#x} is stored at DRAM {block:#x}")
    if block is None:
        failures.append("a RAW line has no slot in the image")
        check(failures)

    watch.arm("read", lambda ident, addr: addr == block, label="foreground read")
    env.memory.tolerate_errors = True
    response, data = await env.up.read(address, LINE_BYTES)
    env.memory.tolerate_errors = False
    env.note(f"read with a downstream error: {response}, data zero {data == bytes(LINE_BYTES)}")
    if response != SLVERR or data != bytes(LINE_BYTES):
        failures.append(f"read with a downstream error returned resp {response}, data {data[:8].hex()}...")
    await expect_error_recorded(env, reg.ERR_FG_READ, block, failures, "foreground read error")

    # The line itself is intact
    response, _ = await env.up.read(address, LINE_BYTES)
    if response != OKAY:
        failures.append(f"second read got {response}")
    env.finish()
    check(failures)


@cocotb.test()
async def test_foreground_write_error(dut):
    """A downstream error on a foreground write gives SLVERR on B and leaves the line POISON until a full write."""
    rng = random.Random(SEED + 1)
    env, watch = await start_env(dut)
    failures = []

    # Raw line rewritten in place
    address = 3 * PAGE_BYTES + 9 * LINE_BYTES
    await env.up.write(address, random_line(rng))
    block, _ = await line_block(env, address)
    env.note(f"line {address:#x} is stored at DRAM {block:#x}")
    watch.arm("write", lambda ident, addr: addr == block, label="foreground write in place")
    env.memory.tolerate_errors = True
    response = await env.up.write(address, random_line(rng))
    env.note(f"write with a downstream error: B {response}")
    if response != SLVERR:
        failures.append(f"write with a downstream error got B {response}")
    await expect_error_recorded(env, reg.ERR_FG_WRITE, address, failures, "foreground write error")

    # Every later read and partial write gets SLVERR
    for attempt in range(2):
        response, data = await env.up.read(address, LINE_BYTES)
        env.note(f"read of the failed line: {response}")
        if response != SLVERR or data != bytes(LINE_BYTES):
            failures.append(f"read {attempt} of a line whose write failed returned resp {response}")
    response = await env.up.write(address + 8, bytes([0x5A] * 8), size=3)
    env.note(f"partial write over the failed line: B {response}")
    if response != SLVERR:
        failures.append(f"partial write over a POISON line got B {response}")
    response, _ = await env.up.read(address, LINE_BYTES)
    if response != SLVERR:
        failures.append(f"read after a partial write over a POISON line got {response}")
    env.memory.tolerate_errors = False

    # A full write replaces the line
    response = await env.up.write(address, random_line(rng))
    if response != OKAY:
        failures.append(f"full write over a POISON line got B {response}")
    response, _ = await env.up.read(address, LINE_BYTES)
    if response != OKAY:
        failures.append(f"read after the full write got {response}")

    # A ZERO line grown to RAW, whose new slot fails to write
    address = 4 * PAGE_BYTES + 12 * LINE_BYTES
    watch.arm("write", lambda ident, addr: in_pool(env, addr), label="foreground write of a new slot")
    env.memory.tolerate_errors = True
    response = await env.up.write(address, random_line(rng))
    env.note(f"growing write with a downstream error: B {response}")
    if response != SLVERR:
        failures.append(f"growing write with a downstream error got B {response}")
    response, data = await env.up.read(address, LINE_BYTES)
    env.note(f"read of the failed grown line: {response}")
    if response != SLVERR or data != bytes(LINE_BYTES):
        failures.append(f"read of a grown line whose write failed returned resp {response}, data {data[:8].hex()}...")
    env.memory.tolerate_errors = False
    await env.regs.clear_errors()

    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_fill_error(dut):
    """A downstream error on a metadata fill fails every read waiting on it; a later access fills again."""
    env, watch = await start_env(dut)
    failures = []

    # Page never touched since INIT, so its first access misses
    page = 9
    entry_address = env.config.meta_base + 128 * page
    watch.arm("read", lambda ident, addr: addr == entry_address, label="metadata fill")
    env.memory.tolerate_errors = True
    reads = [cocotb.start_soon(env.up.read(page * PAGE_BYTES + line * LINE_BYTES, LINE_BYTES, arid=line))
             for line in range(4)]
    results = [await task for task in reads]
    env.memory.tolerate_errors = False
    for line, (response, data) in enumerate(results):
        env.note(f"read of line {line} waiting on the failed fill: {response}")
        if response != SLVERR or data != bytes(LINE_BYTES):
            failures.append(f"read of line {line} waiting on a failed fill returned resp {response}")
    await expect_error_recorded(env, reg.ERR_FILL, entry_address, failures, "fill error")

    # A later access fills again
    response, _ = await env.up.read(page * PAGE_BYTES, LINE_BYTES)
    env.note(f"read after the failed fill: {response}")
    if response != OKAY:
        failures.append(f"read after a failed fill got {response}")
    rng = random.Random(SEED + 2)
    await env.up.write(page * PAGE_BYTES + 3 * LINE_BYTES, random_line(rng))
    await env.up.read(page * PAGE_BYTES + 3 * LINE_BYTES, LINE_BYTES)

    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


@cocotb.test()
async def test_partial_write_read_error(dut):
    """A partial write whose read of the line fails gets SLVERR, writes nothing, and a read behind it sees the old line."""
    rng = random.Random(SEED + 3)
    env, watch = await start_env(dut)
    failures = []

    address = 5 * PAGE_BYTES + 20 * LINE_BYTES
    old = random_line(rng)
    await env.up.write(address, old)
    block, _ = await line_block(env, address)
    env.note(f"line {address:#x} is stored at DRAM {block:#x}")

    # Partial write with the read of the line failing, and a read created behind it
    watch.arm("read", lambda ident, addr: addr == block, label="read of a partial write")
    env.memory.tolerate_errors = True
    strobes = [0x0000_FFFF_0000_FF00]
    write = cocotb.start_soon(env.up.write(address, random_line(rng), strobes=strobes))
    await wait_w_handshake(env)
    await env.cycles(2)
    read = cocotb.start_soon(env.up.read(address, LINE_BYTES, arid=7))
    response = await write
    read_response, data = await read
    env.memory.tolerate_errors = False
    env.note(f"partial write with a failed read: B {response}; read behind it: {read_response}, old data {data == old}")
    if response != SLVERR:
        failures.append(f"partial write whose read failed got B {response}")
    if read_response != OKAY or data != old:
        failures.append(f"read behind a failed partial write returned resp {read_response}, old data {data == old}")

    # Nothing was written
    response, data = await env.up.read(address, LINE_BYTES)
    if response != OKAY or data != old:
        failures.append(f"line after a failed partial write: resp {response}, old data {data == old}")
    status, recorded = await env.regs.error_status()
    # The specification gives no ERR_STATUS bit for this case, so the status is only reported
    env.note(f"ERR_STATUS {status:#05x}, ERR_ADDR {recorded:#x} after the failed partial write")
    await env.regs.clear_errors()

    await env.flush()
    await env.check_image()
    env.finish()
    check(failures)


# Error events, invalid codes and report timing

SPARE_PAGE = 31
PAGE_LINES = 64
IRQ_COMMAND_FAILED = 1 << 1
INVALID_CODES = (12, 13, 14)


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def entry_address(env, page):
    return env.config.meta_base + 128 * page


def poison(env, address):
    """Record in the flat memory that a line is POISON from now on."""
    memory = env.memory
    line = memory._line(address - address % LINE_BYTES)
    stamp = memory._stamp()
    line.versions.append(_Version(POISONED, stamp, stamp))


async def run_all(jobs):
    tasks = [cocotb.start_soon(job) for job in jobs]
    return [await task for task in tasks]


async def drop_cache(env):
    """Write back, then drop every cached entry with an INIT of a page never used, so the next access fills."""
    await env.flush()
    await env.enable(False)
    await env.init_pages(SPARE_PAGE, 1)
    await env.enable(True)


async def begin_errors(env):
    """Clear ERR_STATUS and ERR_COUNT; returns the register model and a mark in the DRAM model's error log."""
    await env.regs.clear_errors()
    await env.regs.probe(reg.ERR_COUNT, 0)
    return ErrorRegisters(), len(env.dram.error_log)


async def compare_errors(env, errors, what, failures):
    status, address, count = await env.regs.error_registers()
    faults = errors.check(status, address, count)
    env.note(f"{what}: ERR_STATUS {status:#05x}, ERR_ADDR {address:#x}, ERR_COUNT {count}"
             + (f"; {'; '.join(faults)}" if faults else ", as expected"))
    failures += [f"{what}: {fault}" for fault in faults]


def repeat_line(rng):
    """A line of one random 8-byte value repeated, which the compressor codes REPEAT."""
    while True:
        line = bytes(rng.randrange(1, 256) for _ in range(8)) * 8
        if encoder.choose(line) == encoder.REPEAT:
            return line


@cocotb.test()
async def test_error_count_granularity(dut):
    """Design review row 29: one report per downstream request with an error, per unmatched beat or B, per fill.

    A fill with an error on both beats waited on by four reads, a PACK block
    write of four lines, a two-beat unmatched R and an unmatched B, and a
    refused page lock on top of its fill.
    """
    rng = random.Random(SEED + 29)
    env, watch = await start_env(dut)
    failures = []

    # A fill whose two beats both fail, waited on by four reads: one bit 2 report
    page = 4
    for line in range(4):
        await env.up.write(line_address(page, line), random_line(rng))
    await drop_cache(env)
    errors, mark = await begin_errors(env)
    entry = entry_address(env, page)
    env.dram.inject_error("read", entry)
    env.dram.inject_error("read", entry + LINE_BYTES)
    env.memory.tolerate_errors = True
    results = await run_all(env.up.read(line_address(page, line), LINE_BYTES, arid=line) for line in range(4))
    env.memory.tolerate_errors = False
    logged = env.dram.error_log[mark:]
    left = [hex(address) for address in env.dram.error_plan["read"]]
    env.note(f"fill with both beats failing: reads got {[r for r, _ in results]}, failed requests {logged}, armed left {left}")
    if len(logged) != 1 or left:
        failures.append(f"the two failing beats of page {page}'s entry came in {len(logged)} requests, {left} left armed")
    if sum(response == SLVERR for response, _ in results) < 2:
        failures.append(f"fewer than two reads waited on the failed fill ({[r for r, _ in results]}), so the case was not reached")
    for _ in logged:
        errors.report([(reg.ERR_FILL, entry)])
    await compare_errors(env, errors, "one failed fill of two beats under four reads", failures)

    # A PACK whose block write of four REPEAT lines fails: one bit 6 report with the block's first line
    page = 6
    placement = PagePlacement()
    for line in range(PAGE_LINES):
        data = repeat_line(rng)
        await env.up.write(line_address(page, line), data)
        placement.write(line, encoder.choose(data))
    if not await env.regs.page_op(page, reg.OP_UNPACK, allow_refusal=True):
        failures.append(f"UNPACK of page {page} did not complete")
    old_chunks = set((await read_entry(env, page)).pointers)
    errors, mark = await begin_errors(env)
    hits = len(watch.hits)
    watch.arm("write", lambda ident, address: in_pool(env, address) and address // 512 not in old_chunks,
              label="pack block")
    done = await env.regs.page_op(page, reg.OP_PACK, allow_refusal=True)
    watch.disarm()
    packed = await read_entry(env, page)
    if not done or len(watch.hits) != hits + 1:
        failures.append(f"PACK of page {page}: done {done}, {len(watch.hits) - hits} block writes failed")
    else:
        address = watch.hits[-1][2]
        granule = 32 * packed.pointers.index(address // 512) + address % 512 // 16
        expected = PagePlacement()
        for line in range(PAGE_LINES):
            expected.write(line, placement.codes[line])
        block = [line for line in range(PAGE_LINES) if granule <= expected.offsets[line] < granule + 4]
        env.note(f"PACK block write at {address:#x} failed, holding lines {block}; page now has dead {packed.dead}")
        errors.report([(reg.ERR_MIG_WRITE, line_address(page, block[0]))])
        for line in block:
            poison(env, line_address(page, line))
            if packed.codes[line] != encoder.POISON:
                failures.append(f"line {line} of the failed block is {encoder.name(packed.codes[line])}, expected POISON")
        if len(block) != 4 or packed.dead != 4:
            failures.append(f"failed block holds lines {block}, dead count {packed.dead}, expected four lines and 4")
    await compare_errors(env, errors, "one failed PACK block write of four lines", failures)
    for line in range(PAGE_LINES):
        await env.up.read(line_address(page, line), LINE_BYTES)

    # An unmatched two-beat R and an unmatched B: three reports
    errors, _ = await begin_errors(env)
    dropped = await env.regs.counter(reg.DN_DROPPED)
    strays = len(env.dram.stray_log)
    env.dram.send_stray("read", 0xF5, beats=2)
    env.dram.send_stray("write", 0xF6)
    for _ in range(2000):
        if len(env.dram.stray_log) >= strays + 3:
            break
        await RisingEdge(env.clock)
    await env.cycles(20)
    taken = env.dram.stray_log[strays:]
    for _ in taken:
        errors.report([(reg.ERR_UNMATCHED, None)])
    await compare_errors(env, errors, f"unmatched two-beat R and B ({len(taken)} taken)", failures)
    dropped = await env.regs.counter(reg.DN_DROPPED) - dropped
    if len(taken) != 3 or dropped != 3:
        failures.append(f"{len(taken)} unmatched beats and Bs taken, DN_DROPPED rose by {dropped}, expected 3 and 3")

    # A refused page lock: the fill's report alone
    page = 8
    await env.up.write(line_address(page, 0), random_line(rng))
    await drop_cache(env)
    errors, mark = await begin_errors(env)
    env.dram.fail_always("read", entry_address(env, page))
    env.memory.fail_fills(page)
    done = await env.regs.page_op(page, reg.OP_REPACK, allow_refusal=True)
    env.dram.clear_errors("read", entry_address(env, page))
    env.memory.fail_fills(page, False)
    logged = env.dram.error_log[mark:]
    env.note(f"REPACK of a page whose fill fails: done {done}, failed requests {logged}")
    if done or len(logged) != 1:
        failures.append(f"REPACK of page {page} whose fill fails: done {done} with {len(logged)} failed fills")
    for _ in logged:
        errors.report([(reg.ERR_FILL, entry_address(env, page))])
    await compare_errors(env, errors, "refused lock", failures)
    await env.regs.clear_errors()
    await env.flush()
    await env.check_image()
    try:
        env.finish()
    except AssertionError as fault:
        failures.append(str(fault))
    check(failures)


def plant_invalid_codes(env, page, lines):
    """Give lines invalid codes in the page's entry in DRAM; in a packed page their slots become dead."""
    address = entry_address(env, page)
    entry = parse_entry(env.dram.read(address, 128))
    for index, line in enumerate(lines):
        entry.codes[line] = INVALID_CODES[index % len(INVALID_CODES)]
        if entry.state != UNPACKED:
            entry.dead += encoder.slot_granules(encoder.RAW)
            entry.offsets[line] = 0
        poison(env, line_address(page, line))
    env.dram.write(address, build_entry(entry))


@cocotb.test()
async def test_invalid_code_meets(dut):
    """Design review row 30: an invalid line code gives SLVERR on a read, and a page operation stores the line as POISON.

    Each meeting is one bit 3 report, which records no address.
    """
    rng = random.Random(SEED + 30)
    env, _ = await start_env(dut)
    failures = []
    planted = (1, 3, 5)
    read_page = 3
    operations = {4: (reg.OP_UNPACK, "UNPACK", UNPACKED), 5: (reg.OP_REPACK, "REPACK", 0), 6: (reg.OP_PACK, "PACK", 0)}

    # Pages of RAW lines, page 6 unpacked, then invalid codes written into their entries before any fill
    for page in (read_page, *operations):
        await run_all(env.up.write(line_address(page, line), random_line(rng), awid=line) for line in range(8))
    if not await env.regs.page_op(6, reg.OP_UNPACK, allow_refusal=True):
        failures.append("UNPACK of page 6 did not complete")
    await drop_cache(env)
    await env.enable(False)
    for page in (read_page, *operations):
        plant_invalid_codes(env, page, planted)
    await env.init_pages(SPARE_PAGE, 1)
    await env.enable(True)

    # Reads of the lines get SLVERR with zero data, one report each
    errors, _ = await begin_errors(env)
    results = await run_all(env.up.read(line_address(read_page, line), LINE_BYTES, arid=line) for line in range(8))
    got = [response for response, _ in results]
    env.note(f"reads of page {read_page} with invalid codes in lines {planted}: {got}")
    for line in planted:
        if got[line] != SLVERR:
            failures.append(f"read of line {line} with an invalid code got {got[line]}")
    errors.report([(reg.ERR_CODE, None)] * len(planted))
    await compare_errors(env, errors, f"{len(planted)} reads of invalid codes", failures)

    # Each page operation completes, stores the lines as POISON and reports each once
    for page, (kind, name, state) in operations.items():
        errors, _ = await begin_errors(env)
        done = await env.regs.page_op(page, kind, allow_refusal=True)
        if not done:
            failures.append(f"{name} of page {page} with invalid codes did not complete")
        errors.report([(reg.ERR_CODE, None)] * len(planted))
        await compare_errors(env, errors, f"{name} meeting {len(planted)} invalid codes", failures)
        entry = await read_entry(env, page)
        for line in range(8):
            offset = 4 * line if state == UNPACKED else 0
            if line in planted and (entry.codes[line], entry.offsets[line]) != (encoder.POISON, offset):
                failures.append(f"line {line} of page {page} after {name} is {encoder.name(entry.codes[line])} at "
                                f"{entry.offsets[line]}, expected POISON at {offset}")
            if line not in planted and entry.codes[line] == encoder.POISON:
                failures.append(f"line {line} of page {page} after {name} is POISON")
        if entry.state != state:
            failures.append(f"page {page} after {name} has state {entry.state}")
        for line in range(8):
            await env.up.read(line_address(page, line), LINE_BYTES, arid=line)

    # Full writes replace the POISON lines
    await env.regs.clear_errors()
    for page in (read_page, *operations):
        await run_all(env.up.write(line_address(page, line), random_line(rng), awid=line) for line in planted)
    await env.flush()
    await env.check_image()
    try:
        env.finish()
    except AssertionError as fault:
        failures.append(str(fault))
    check(failures)


class RegisterPoller:
    """Read registers back to back over APB, keeping (setup cycle, register, value) of every read."""

    def __init__(self, env, addresses):
        self.env = env
        self.addresses = addresses
        self.samples = []
        self.stopped = False
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while not self.stopped:
            for address in self.addresses:
                data, _ = await self.env.regs.probe(address)
                # With no wait state the setup phase was sampled one edge before the data
                self.samples.append((self.env.cycle() - 1, address, data))

    async def stop(self):
        self.stopped = True
        await self.task


class ResponseWatch:
    """First cycle in which o_irq is high, and first cycles of an upstream R beat or B with SLVERR."""

    def __init__(self, env):
        self.env = env
        self.irq = None
        self.r_error = None
        self.b_error = None
        cocotb.start_soon(self._run())

    def clear(self):
        self.irq = self.r_error = self.b_error = None

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(self.env.clock)
        while True:
            await edge
            cycle = self.env.cycle()
            if self.irq is None and _high(dut.o_irq):
                self.irq = cycle
            if self.r_error is None and _high(dut.o_up_rvalid) and int(dut.o_up_rresp.value) == SLVERR:
                self.r_error = cycle
            if self.b_error is None and _high(dut.o_up_bvalid) and int(dut.o_up_bresp.value) == SLVERR:
                self.b_error = cycle


def late_reads(samples, event, bit, what, failures):
    """Reads set up from the event's cycle on must show the report: its ERR_STATUS bit and a non-zero ERR_COUNT."""
    after = [(cycle, address, value) for cycle, address, value in samples if cycle >= event]
    if not any(cycle <= event + 8 for cycle, _, _ in after):
        failures.append(f"{what}: no register read was set up within 8 cycles of the event in cycle {event}")
        return
    first = {}
    for cycle, address, value in after:
        missing = (address == reg.ERR_STATUS and not value >> bit & 1) or (address == reg.ERR_COUNT and value == 0)
        first.setdefault(address, (cycle, value))
        if missing:
            failures.append(f"{what}: {'ERR_STATUS' if address == reg.ERR_STATUS else 'ERR_COUNT'} read set up in "
                            f"cycle {cycle} reads {value:#x}, {cycle - event} cycles after the event in cycle {event}")
            return
    shown = ", ".join(f"{reg_name(a)} {v:#x} set up {c - event} cycles after" for a, (c, v) in first.items())
    return shown


def reg_name(address):
    return {reg.ERR_STATUS: "ERR_STATUS", reg.ERR_COUNT: "ERR_COUNT", reg.CMD_ERROR: "CMD_ERROR"}[address]


@cocotb.test()
async def test_report_before_completion(dut):
    """Design review row 31: the report is in ERR_STATUS and ERR_COUNT by the time its CMD_ERROR bit or SLVERR response shows.

    Registers are read back to back while a refused page lock, a failed fill,
    a failed foreground read and a failed foreground write run.
    """
    rng = random.Random(SEED + 31)
    env, watch = await start_env(dut)
    responses = ResponseWatch(env)
    failures = []

    # Refused page lock: the command bit against o_irq with only the command-failed interrupt enabled
    page = 8
    await env.up.write(line_address(page, 0), random_line(rng))
    await drop_cache(env)
    await env.regs.write(reg.IRQ_ENABLE, IRQ_COMMAND_FAILED)
    await env.regs.write(reg.IRQ_STATUS, 0xF)
    await begin_errors(env)
    env.dram.fail_always("read", entry_address(env, page))
    env.memory.fail_fills(page)
    await env.regs.write(reg.PAGE_OP_PAGE, page)
    await env.regs.write(reg.PAGE_OP_KIND, reg.OP_REPACK)
    await env.regs.write(reg.CMD_ERROR, 1 << reg.PAGE_OP)
    responses.clear()
    poller = RegisterPoller(env, [reg.CMD_ERROR, reg.ERR_STATUS, reg.ERR_COUNT])
    await env.regs.write(reg.CMD, 1 << reg.PAGE_OP)
    await env.cycles(600)
    await poller.stop()
    env.dram.clear_errors("read", entry_address(env, page))
    env.memory.fail_fills(page, False)
    command = [cycle for cycle, address, value in poller.samples if address == reg.CMD_ERROR and value >> reg.PAGE_OP & 1]
    events = [cycle for cycle in (responses.irq, command[0] if command else None) if cycle is not None]
    if not events:
        failures.append("refused lock: CMD_ERROR never showed the PAGE_OP bit within 600 cycles")
    else:
        shown = late_reads(poller.samples, min(events), reg.ERR_FILL, "refused lock", failures)
        env.note(f"refused lock: o_irq high in cycle {responses.irq}, CMD_ERROR first read set in {command[:1]}; {shown}")
    await env.regs.write(reg.IRQ_ENABLE, 0)

    # The first SLVERR beat of reads waiting on a failed fill, of a failed read, and the SLVERR B of a failed write
    cases = []
    page = 9
    await env.up.write(line_address(page, 0), random_line(rng))
    await drop_cache(env)
    cases.append(("failed fill", reg.ERR_FILL, "read", lambda: env.dram.inject_error("read", entry_address(env, page)),
                  line_address(page, 0)))
    address = line_address(10, 3)
    await env.up.write(address, random_line(rng))
    block, _ = await line_block(env, address)
    cases.append(("failed read", reg.ERR_FG_READ, "read", lambda: env.dram.inject_error("read", block), address))
    cases.append(("failed write", reg.ERR_FG_WRITE, "write", lambda: env.dram.inject_error("write", block), address))
    for what, bit, kind, arm, target in cases:
        await begin_errors(env)
        arm()
        env.memory.tolerate_errors = True
        responses.clear()
        poller = RegisterPoller(env, [reg.ERR_STATUS, reg.ERR_COUNT])
        if kind == "read":
            response, _ = await env.up.read(target, LINE_BYTES)
        else:
            response = await env.up.write(target, random_line(rng))
        await env.cycles(10)
        await poller.stop()
        env.memory.tolerate_errors = False
        event = responses.r_error if kind == "read" else responses.b_error
        if response != SLVERR or event is None:
            failures.append(f"{what}: response {response}, SLVERR seen in cycle {event}")
            continue
        shown = late_reads(poller.samples, event, bit, what, failures)
        env.note(f"{what}: SLVERR in cycle {event}; {shown}")
    await env.up.write(address, random_line(rng))
    await env.regs.clear_errors()
    await env.flush()
    await env.check_image()
    try:
        env.finish()
    except AssertionError as fault:
        failures.append(str(fault))
    check(failures)
