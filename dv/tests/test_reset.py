# Reset in mid-traffic, and the ports around reset

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge

from model.flatmem import OKAY, SLVERR
from tb import Env, EnvConfig
from tb import regs as reg

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
QUIET_CYCLES = 512

# IDs the bus master never uses, for requests the test drives itself
WRITE_ID = 0xA5
READ_ID = 0xA6

UPSTREAM_READY = ["o_up_awready", "o_up_wready", "o_up_arready"]
DOWNSTREAM_READY = ["o_dn_rready", "o_dn_bready"]
DOWNSTREAM_VALID = ["o_dn_arvalid", "o_dn_awvalid", "o_dn_wvalid"]


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))


def quiet_cycles(dut):
    """DN_QUIET_CYCLES of the build, or the specification's default when the simulator hides parameters."""
    try:
        return int(dut.DN_QUIET_CYCLES.value)
    except (AttributeError, ValueError, TypeError):
        return QUIET_CYCLES


async def traffic(env, rng, pages, count, tag):
    """Random full writes, partial writes and reads on a few lines of some pages, several at once."""
    tasks = []
    for index in range(count):
        page = rng.choice(pages)
        line = rng.randrange(8)
        address = page * PAGE_BYTES + line * LINE_BYTES
        kind = rng.random()
        if kind < 0.4:
            job = env.up.write(address, random_line(rng), awid=(tag + index) % 16)
        elif kind < 0.55:
            job = env.up.write(address, random_line(rng), awid=(tag + index) % 16,
                               strobes=[rng.getrandbits(64) | 1])
        else:
            job = env.up.read(address, LINE_BYTES, arid=(tag + index) % 16)
        tasks.append(cocotb.start_soon(job))
        await env.cycles(rng.randrange(1, 4))
    return tasks


class QuietWatch:
    """Count downstream request valids in the quiet period after each reset release."""

    def __init__(self, env, length):
        self.env = env
        self.length = length
        self.valid_cycles = 0
        self.responses_seen = 0
        self.watched = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(self.env.clock)
        while True:
            await RisingEdge(dut.i_rst_n)
            for _ in range(self.length):
                await edge
                if str(dut.i_rst_n.value) != "1":
                    break
                self.watched += 1
                if any(_high(getattr(dut, name)) for name in DOWNSTREAM_VALID):
                    self.valid_cycles += 1
                if _high(dut.i_dn_rvalid) and _high(dut.o_dn_rready):
                    self.responses_seen += 1
                if _high(dut.i_dn_bvalid) and _high(dut.o_dn_bready):
                    self.responses_seen += 1


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset in mid-traffic with late downstream responses, then INIT, POOL_ADD and traffic (review findings 8 and 9)."""
    rng = random.Random(SEED)
    quiet = quiet_cycles(dut)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, latency=quiet - 120, jitter=80))
    watch = QuietWatch(env, quiet)
    await env.reset()
    await env.bring_up()
    failures = []

    # Data and flushed metadata from before the reset, so a stale response would carry real content
    pages = list(range(8))
    for page in pages:
        await env.up.write(page * PAGE_BYTES, random_line(rng))
    await env.flush()

    # Traffic, then reset while the DRAM model holds responses
    tasks = await traffic(env, rng, pages, 60, 0)
    await env.cycles(40)
    late = env.dram.outstanding
    env.note(f"resetting with {late} downstream requests outstanding")
    if late == 0:
        failures.append("no downstream request was outstanding at the reset")
    await env.reset()
    for task in tasks:
        await task

    # The quiet period: STATUS says so and nothing is issued downstream
    status = await env.regs.read(reg.STATUS)
    env.note(f"STATUS after reset {status:#x}")
    if not status & reg.STATUS_QUIET:
        failures.append(f"STATUS quiet bit not set right after reset ({status:#x})")
    await env.bring_up()
    env.note(f"bring-up done; {watch.valid_cycles} cycles with a downstream request valid and "
             f"{watch.responses_seen} responses accepted in the first {watch.watched} cycles")
    if watch.valid_cycles:
        failures.append(f"downstream request valid in {watch.valid_cycles} cycles of the quiet period")
    dropped = await env.regs.counter(reg.DN_DROPPED)
    env.note(f"DN_DROPPED {dropped}, DRAM model outstanding {env.dram.outstanding}")

    # The flat space starts from zero: every line reads zero, then traffic
    for page in pages:
        response, data = await env.up.read(page * PAGE_BYTES, LINE_BYTES)
        if response != OKAY or data != bytes(LINE_BYTES):
            failures.append(f"page {page} line 0 after reset and INIT: resp {response}, zero {data == bytes(LINE_BYTES)}")
    tasks = await traffic(env, rng, pages, 60, 3)
    for task in tasks:
        await task
    for page in pages:
        for line in range(8):
            await env.up.read(page * PAGE_BYTES + line * LINE_BYTES, LINE_BYTES)

    await env.flush()
    await env.check_image()
    env.finish()
    assert not failures, "; ".join(failures)


class PinDriver:
    """Drive chosen inputs after the bus agents in every cycle, so the test owns them exactly."""

    def __init__(self, env):
        self.env = env
        self.values = {}
        self.running = True
        cocotb.start_soon(self._run())

    def set(self, name, value):
        self.values[name] = value
        getattr(self.env.dut, name).value = value

    def stop(self):
        self.running = False

    async def _run(self):
        dut = self.env.dut
        while self.running:
            await RisingEdge(self.env.clock)
            await ReadWrite()
            if not self.running:
                break
            for name, value in self.values.items():
                getattr(dut, name).value = value


def drive_requests(pins, address, data, valid):
    """Hold an upstream write, a read and an APB read of ID on the ports."""
    pins.set("i_up_awid", WRITE_ID)
    pins.set("i_up_awaddr", address)
    pins.set("i_up_awlen", 0)
    pins.set("i_up_awsize", 6)
    pins.set("i_up_awburst", 1)
    pins.set("i_up_awvalid", valid)
    pins.set("i_up_wdata", int.from_bytes(data, "little"))
    pins.set("i_up_wstrb", (1 << 64) - 1)
    pins.set("i_up_wlast", 1)
    pins.set("i_up_wvalid", valid)
    pins.set("i_up_arid", READ_ID)
    pins.set("i_up_araddr", address)
    pins.set("i_up_arlen", 0)
    pins.set("i_up_arsize", 6)
    pins.set("i_up_arburst", 1)
    pins.set("i_up_arvalid", valid)
    pins.set("i_up_bready", 1)
    pins.set("i_up_rready", 1)
    pins.set("i_apb_psel", valid)
    pins.set("i_apb_penable", 0)
    pins.set("i_apb_pwrite", 0)
    pins.set("i_apb_paddr", reg.ID)
    pins.set("i_apb_pwdata", 0)
    pins.set("i_apb_pstrb", 0xF)


async def watch_handshakes(env, seen, cycles):
    """Record the first cycle after reset (1 is the first) of each upstream handshake with the forced IDs."""
    dut = env.dut
    edge = RisingEdge(env.clock)
    for cycle in range(1, cycles + 1):
        await edge
        if "aw" not in seen and _high(dut.i_up_awvalid) and _high(dut.o_up_awready):
            seen["aw"] = (cycle, None)
        if "w" not in seen and _high(dut.i_up_wvalid) and _high(dut.o_up_wready):
            seen["w"] = (cycle, None)
        if "ar" not in seen and _high(dut.i_up_arvalid) and _high(dut.o_up_arready):
            seen["ar"] = (cycle, None)
        if "b" not in seen and _high(dut.o_up_bvalid) and _high(dut.i_up_bready) and int(dut.o_up_bid.value) == WRITE_ID:
            seen["b"] = (cycle, int(dut.o_up_bresp.value))
        if "r" not in seen and _high(dut.o_up_rvalid) and _high(dut.i_up_rready) and int(dut.o_up_rid.value) == READ_ID:
            seen["r"] = (cycle, (int(dut.o_up_rresp.value), int(dut.o_up_rdata.value)))


@cocotb.test()
async def test_ports_around_reset(dut):
    """No port accepts while reset is asserted, and every port accepts in the first cycle after it ends."""
    rng = random.Random(SEED + 1)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16))
    await env.reset()
    await env.bring_up()
    failures = []

    # Traffic in flight, so the DRAM model presents responses during and after the reset
    tasks = await traffic(env, rng, [0, 1, 2], 20, 0)
    await env.cycles(30)

    # Assert reset with requests held on every port
    edge = RisingEdge(env.clock)
    await edge
    env.in_reset = True
    env.reset_signal.value = 0
    address = 1 * PAGE_BYTES + 2 * LINE_BYTES
    data = random_line(rng)
    pins = PinDriver(env)
    drive_requests(pins, address, data, 1)
    env.note("reset asserted with requests held on AW, W, AR and APB")
    accepted_in_reset = []
    for cycle in range(12):
        await FallingEdge(env.clock)
        if cycle == 0:
            # APB access phase from the second cycle on
            pins.set("i_apb_penable", 1)
        if cycle >= 1:
            for name in UPSTREAM_READY + ["o_apb_pready"] + DOWNSTREAM_READY:
                if _high(getattr(dut, name)):
                    accepted_in_reset.append(f"{name} in reset cycle {cycle}")
        await edge
    if accepted_in_reset:
        failures.append("ready while reset is asserted: " + ", ".join(accepted_in_reset[:6]))

    # Release reset and hold fresh requests from the first cycle on
    drive_requests(pins, address, data, 0)
    env.dram.abandon_half_writes()
    env.up.reset()
    env.memory.clear()
    env.memory.enabled = False
    env.pool = set()
    await edge
    env.reset_signal.value = 1
    env.in_reset = False
    drive_requests(pins, address, data, 1)

    # Let the bus master accept the responses to requests it did not send
    env.up.master.write_if.active_id[WRITE_ID] += 1
    env.up.master.read_if.active_id[READ_ID] += 1
    await FallingEdge(env.clock)
    first_cycle = {name: _high(getattr(dut, name)) for name in UPSTREAM_READY + DOWNSTREAM_READY}
    env.note("first cycle after reset: " + ", ".join(f"{n} {int(v)}" for n, v in first_cycle.items()))
    for name, value in first_cycle.items():
        if not value:
            failures.append(f"{name} low in the first cycle after reset")
    handshakes = {}
    cocotb.start_soon(watch_handshakes(env, handshakes, 400))
    await edge
    aw_taken = _high(dut.o_up_awready)
    ar_taken = _high(dut.o_up_arready)
    w_taken = _high(dut.o_up_wready)

    # Hold each request until it is taken; APB access phase in the second cycle
    pins.set("i_apb_penable", 1)
    apb_cycles = 0
    apb_value = None
    for cycle in range(64):
        if aw_taken:
            pins.set("i_up_awvalid", 0)
        if ar_taken:
            pins.set("i_up_arvalid", 0)
        if w_taken:
            pins.set("i_up_wvalid", 0)
        await FallingEdge(env.clock)
        if apb_value is None:
            apb_cycles += 1
            if _high(dut.o_apb_pready):
                apb_value = int(dut.o_apb_prdata.value)
        await edge
        aw_taken = aw_taken or _high(dut.o_up_awready)
        ar_taken = ar_taken or _high(dut.o_up_arready)
        w_taken = w_taken or _high(dut.o_up_wready)
        if apb_value is not None:
            pins.set("i_apb_psel", 0)
            pins.set("i_apb_penable", 0)
        if aw_taken and ar_taken and w_taken and apb_value is not None:
            break
    pins.set("i_up_awvalid", 0)
    pins.set("i_up_arvalid", 0)
    pins.set("i_up_wvalid", 0)
    env.note(f"APB read of ID took {apb_cycles} access cycles and returned {apb_value:#x}" if apb_value is not None
             else "APB read of ID got no PREADY")
    if apb_value != reg.ID_VALUE:
        failures.append(f"APB read of ID in the first cycles after reset returned {apb_value}")
    if apb_cycles != 1:
        failures.append(f"APB access after reset took {apb_cycles} access cycles, the registers have no wait state")

    # Collect the B and R of the upstream requests, which get SLVERR while disabled
    for _ in range(400):
        if "b" in handshakes and "r" in handshakes:
            break
        await edge
    env.note("handshakes after reset, in cycles from its end: "
             + ", ".join(f"{name} {value[0]}" for name, value in sorted(handshakes.items())))
    for name in ("aw", "w", "ar"):
        if name not in handshakes:
            failures.append(f"upstream {name.upper()} held from the first cycle after reset was never taken")
        elif handshakes[name][0] != 1:
            failures.append(f"upstream {name.upper()} held from the first cycle after reset was taken in cycle {handshakes[name][0]}")
    b_resp = handshakes.get("b", (None, None))[1]
    r_resp, r_data = handshakes.get("r", (None, (None, None)))[1]
    env.note(f"first-cycle write got B {b_resp}, read got R {r_resp} with data zero {r_data == 0}")
    if b_resp != SLVERR:
        failures.append(f"write in the first cycle after reset got B {b_resp}, expected SLVERR while disabled")
    if r_resp != SLVERR or r_data != 0:
        failures.append(f"read in the first cycle after reset got R {r_resp}, data zero {r_data == 0}")
    pins.stop()
    for name in ("i_up_awvalid", "i_up_wvalid", "i_up_arvalid", "i_apb_psel", "i_apb_penable"):
        getattr(dut, name).value = 0
    await env.cycles(2)
    for task in tasks:
        await task

    # The block comes up normally afterwards
    await env.bring_up()
    await env.up.write(address, random_line(rng))
    await env.up.read(address, LINE_BYTES)
    await env.flush()
    await env.check_image()
    env.finish()
    assert not failures, "; ".join(failures)
