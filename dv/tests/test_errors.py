# Downstream errors, error status and interrupt

import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from model.flatmem import OKAY, SLVERR
from model.image import parse_entry, slot_address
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
