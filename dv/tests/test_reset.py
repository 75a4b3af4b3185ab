# Reset in mid-traffic, and the ports around reset

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadWrite, RisingEdge

from model.bursts import FIXED, INCR, WRAP, WRAP_LENGTHS
from model.flatmem import OKAY, SLVERR
from tb import Env, EnvConfig
from tb import regs as reg
from tb.bursts import BurstMaster, random_beats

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


class DownstreamActivity:
    """Count downstream request and W handshakes, and cycles with a request valid, while counting is on."""

    def __init__(self, env):
        self.env = env
        self.counting = False
        self.valid_cycles = 0
        self.handshakes = {"ar": 0, "aw": 0, "w last": 0}
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(self.env.clock)
        while True:
            await edge
            if not self.counting:
                continue
            if any(_high(getattr(dut, name)) for name in DOWNSTREAM_VALID):
                self.valid_cycles += 1
            if _high(dut.o_dn_arvalid) and _high(dut.i_dn_arready):
                self.handshakes["ar"] += 1
            if _high(dut.o_dn_awvalid) and _high(dut.i_dn_awready):
                self.handshakes["aw"] += 1
            if _high(dut.o_dn_wvalid) and _high(dut.i_dn_wready) and _high(dut.o_dn_wlast):
                self.handshakes["w last"] += 1


def random_burst(rng, pages):
    """A legal burst inside the given pages: (address, size, beats, type)."""
    size = rng.randrange(7)
    kind = rng.choice((INCR, INCR, WRAP, FIXED))
    page = rng.choice(pages)
    if kind == WRAP:
        beats = rng.choice(WRAP_LENGTHS)
        window = beats << size
        return page * PAGE_BYTES + rng.randrange(PAGE_BYTES // window) * window + (rng.randrange(beats) << size), size, beats, kind
    if kind == FIXED:
        return page * PAGE_BYTES + rng.randrange(PAGE_BYTES), size, rng.randrange(1, 9), kind
    beats = rng.randrange(1, 9)
    return page * PAGE_BYTES + rng.randrange(PAGE_BYTES - (beats << size) + 1), size, beats, kind


def random_job(port, rng, pages, ident):
    address, size, beats, kind = random_burst(rng, pages)
    if rng.random() < 0.5:
        data, strobes = random_beats(rng, address, size, beats, kind)
        return port.write(address, size, beats, kind, data, strobes, ident=ident)
    return port.read(address, size, beats, kind, ident=ident)


async def poll_registers(env):
    while True:
        await env.regs.counter(reg.FREE_CHUNKS)
        await env.regs.read(reg.CMD_BUSY)


def first_access_issuer(dut, port, rng, idents, apb_address, first):
    """Return a function that offers, for the first cycle after reset, an upstream write and read of
    one line (kept in first), the setup phase of an APB read of apb_address, and an R beat and a B
    on unknown IDs downstream."""
    def issue_first_accesses():
        address = 3 * PAGE_BYTES + 5 * LINE_BYTES
        data, strobes = random_beats(rng, address, 6, 1, INCR, strobe_rate=1.0)
        first["write"] = port.start_write(address, 6, 1, INCR, data, strobes, ident=idents[0])
        first["read"] = port.start_read(address, 6, 1, INCR, ident=idents[1])
        for name, value in (("i_apb_psel", 1), ("i_apb_penable", 0), ("i_apb_pwrite", 0),
                            ("i_apb_paddr", apb_address)):
            getattr(dut, name).value = value
        for name, value in (("i_dn_rvalid", 1), ("i_dn_rid", 7), ("i_dn_rresp", 0), ("i_dn_rlast", 1),
                            ("i_dn_bvalid", 1), ("i_dn_bid", 9), ("i_dn_bresp", 0)):
            getattr(dut, name).value = value
    return issue_first_accesses


async def check_quiet_after_reset(env, activity, released, quiet, failures):
    """Wait out the quiet period and 200 cycles more, with no downstream request before INIT."""
    while env.cycle() - released < quiet + 200:
        await RisingEdge(env.clock)
    env.note(f"first {env.cycle() - released} cycles after reset: {activity.valid_cycles} cycles with a downstream "
             f"request valid, handshakes {activity.handshakes}")
    if activity.valid_cycles or any(activity.handshakes.values()):
        failures.append(f"downstream requests before INIT after the reset: {activity.valid_cycles} valid cycles, "
                        f"{activity.handshakes}")


async def first_cycle_after_reset(env, dut, failures):
    """Check every ready in the first cycle after reset, then finish the APB read set up in it.

    Return PREADY of its access phase and PRDATA (None without PREADY)."""
    await FallingEdge(env.clock)
    ready = {name: _high(getattr(dut, name)) for name in UPSTREAM_READY + DOWNSTREAM_READY}
    env.note("first cycle after reset: " + ", ".join(f"{name} {int(value)}" for name, value in ready.items()))
    for name, value in ready.items():
        if not value:
            failures.append(f"{name} low in the first cycle after reset")
    await RisingEdge(env.clock)
    dut.i_dn_rvalid.value = 0
    dut.i_dn_bvalid.value = 0
    dut.i_apb_penable.value = 1
    await FallingEdge(env.clock)
    pready = _high(dut.o_apb_pready)
    prdata = int(dut.o_apb_prdata.value) if pready else None
    await RisingEdge(env.clock)
    dut.i_apb_psel.value = 0
    dut.i_apb_penable.value = 0
    return pready, prdata


@cocotb.test()
async def test_reset_with_neighbours(dut):
    """Reset of the block together with the fabric's master, the DRAM controller and the APB requester under full traffic.

    Every port takes a transfer in the first cycle after the reset, and nothing
    from before the reset reaches the block or the fabric afterwards.
    """
    rng = random.Random(SEED + 2)
    quiet = quiet_cycles(dut)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, latency=300, jitter=100))
    port = BurstMaster(env, seed=SEED)
    activity = DownstreamActivity(env)
    await env.reset(neighbours=True)
    await env.bring_up()
    failures = []
    pages = list(range(8))
    idents = list(range(8))

    read_pages = list(range(10, 14))

    # Data and flushed metadata from before the reset, so a stale response would carry content
    for page in pages + read_pages:
        data, strobes = random_beats(rng, page * PAGE_BYTES, 6, 4, INCR, strobe_rate=1.0)
        await port.write(page * PAGE_BYTES, 6, 4, INCR, data, strobes)
    await env.flush()

    # An upstream write that owes its W beats, so the writes queued behind it owe theirs too
    data, strobes = random_beats(rng, 9 * PAGE_BYTES, 6, 2, INCR, strobe_rate=1.0)
    owed = port.issue_write(idents[0], 9 * PAGE_BYTES, 6, 2, INCR, data, strobes, hold_data=True)

    # Full traffic on the IDs that the first accesses after the reset reuse, and register reads
    tasks = [cocotb.start_soon(random_job(port, rng, pages, idents[index % len(idents)])) for index in range(64)]
    poller = cocotb.start_soon(poll_registers(env))

    # A page operation whose writes owe their W beats downstream
    env.dram.hold_write_data = True
    await env.regs.write(reg.PAGE_OP_PAGE, 2)
    await env.regs.write(reg.PAGE_OP_KIND, reg.OP_UNPACK)
    await env.regs.start(reg.PAGE_OP)
    for _ in range(6000):
        await RisingEdge(env.clock)
        if owed.address_cycle is not None and env.dram.address_queue:
            break

    # Reads of pages no write touches, whose responses the DRAM model holds at the reset
    for index in range(16):
        tasks.append(cocotb.start_soon(port.read(rng.choice(read_pages) * PAGE_BYTES + LINE_BYTES * rng.randrange(4),
                                                 6, 1, INCR, ident=idents[index % len(idents)])))
    for _ in range(2000):
        await RisingEdge(env.clock)
        if env.dram.reads.outstanding >= 4:
            break
    await env.cycles(rng.randrange(1, 20))
    state = (f"upstream AW with W owed taken: {owed.address_cycle is not None}, downstream AWs without W "
             f"{len(env.dram.address_queue)}, downstream reads held {env.dram.reads.outstanding}, "
             f"writes held {env.dram.writes.outstanding}, upstream bursts open {sum(len(q) for q in port.writes.values()) + sum(len(q) for q in port.reads.values())}")
    env.note(f"at the reset: {state}")
    if owed.address_cycle is None or not env.dram.address_queue or env.dram.reads.outstanding == 0:
        failures.append(f"traffic did not reach the state under test: {state}")

    # Reset with the neighbours; the first accesses after it go out in its first cycle
    first = {}

    issue_first_accesses = first_access_issuer(dut, port, rng, idents, reg.ID, first)

    poller.cancel()
    env.dram.hold_write_data = False
    reset_task = cocotb.start_soon(env.reset(neighbours=True, before_release=issue_first_accesses))
    await FallingEdge(env.reset_signal)
    await RisingEdge(dut.i_rst_n)
    released = env.cycle()
    activity.counting = True

    # First cycle: APB setup phase, upstream AW, W and AR valid, a response on each downstream channel
    pready, prdata = await first_cycle_after_reset(env, dut, failures)
    await reset_task
    env.note(f"APB read of ID started in the first cycle: PREADY in its access phase {int(pready)}, PRDATA {prdata}")
    if not pready or prdata != reg.ID_VALUE:
        failures.append(f"APB read of ID started in the first cycle after reset: PREADY {int(pready)}, PRDATA {prdata}")

    write_response = await port.finish_write(first["write"])
    read_item = await port.finish_read(first["read"])
    write_item = first["write"][1]
    env.note(f"first write: AW in cycle {write_item.address_cycle - released}, last W in cycle "
             f"{write_item.data_cycle - released}, B {write_response}; first read: AR in cycle "
             f"{read_item.address_cycle - released}, R {read_item.response}")
    for what, cycle in (("AW", write_item.address_cycle), ("W", write_item.data_cycle), ("AR", read_item.address_cycle)):
        if cycle - released != 1:
            failures.append(f"upstream {what} driven from the first cycle after reset was taken in cycle {cycle - released}")
    if write_response != SLVERR or read_item.response != SLVERR:
        failures.append(f"first accesses while disabled got B {write_response} and R {read_item.response}")

    # Every burst from before the reset ended with it
    results = [await task for task in tasks]
    answered = sum(1 for result in results if result is not None)
    env.note(f"{port.aborted} bursts aborted by the reset, {answered} of the {len(tasks)} in flight were answered before it")
    if not owed.aborted:
        failures.append("the write whose W was owed at the reset was not aborted")

    # Nothing reset clears is left: commands, errors, counters
    registers = {name: await env.regs.read(address) for name, address in (
        ("CMD_BUSY", reg.CMD_BUSY), ("CMD_DONE", reg.CMD_DONE), ("CMD_ERROR", reg.CMD_ERROR),
        ("ERR_STATUS", reg.ERR_STATUS), ("CTRL", reg.CTRL))}
    env.note("after reset: " + ", ".join(f"{name} {value:#x}" for name, value in registers.items()))
    for name, value in registers.items():
        if value:
            failures.append(f"{name} reads {value:#x} after reset")

    # Quiet period, then no downstream request until firmware starts INIT
    await check_quiet_after_reset(env, activity, released, quiet, failures)

    # Bring the block up again and run checked traffic on the same IDs
    await env.bring_up()
    for page in pages:
        await port.read(page * PAGE_BYTES, 6, 4, INCR, ident=idents[page])
    for _ in range(3):
        jobs = [cocotb.start_soon(random_job(port, rng, pages, idents[index % len(idents)])) for index in range(48)]
        for job in jobs:
            await job
    activity.counting = False
    env.note(f"downstream since the reset: {activity.handshakes}")
    if activity.handshakes["aw"] != activity.handshakes["w last"]:
        failures.append(f"downstream AW and W bursts differ since the reset: {activity.handshakes}")
    dropped = await env.regs.counter(reg.DN_DROPPED)
    status = await env.regs.read(reg.ERR_STATUS)
    env.note(f"DN_DROPPED {dropped}, ERR_STATUS {status:#x}")
    if dropped or status:
        failures.append(f"responses from before the reset reached the block: DN_DROPPED {dropped}, ERR_STATUS {status:#x}")
    await env.flush()
    await env.check_image()
    env.finish()
    assert not failures, "; ".join(failures)
