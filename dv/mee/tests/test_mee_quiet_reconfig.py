# Layout changes beside refused and held upstream accesses

import random
from collections import deque

import cocotb

from model.geometry import OUTSIDE, Geometry
from model.golden import DECERR, OKAY, SLVERR
from tb import regs as reg
from tb.bursts import BurstMaster
from tb.regs import DONE, ERROR, KEY_LOAD
from scenarios import SEED, check_failures, random_strobe, read, read_line, started_env, write, write_line

HOLD_CYCLES = 3000
SLOW_READ_CYCLES = 2500
IDLE_LIMIT = 20000

NAMES = {register: name for register, name, _ in reg.LAYOUT_FIELDS}
MASKS = {register: mask for register, _, mask in reg.LAYOUT_FIELDS}

# Layout with every region above 4 GiB and clear of the default one
FAR_LAYOUT = Geometry(0x5A_C000_0000, 100, 0x3C_1234_5640, 0x3C_2000_0100, 0x7E_0000_00C0)


class HoldingMaster(BurstMaster):
    """Burst master whose RREADY and BREADY can be held low."""

    def __init__(self, env, seed=1):
        self.hold_read_response = False
        self.hold_write_response = False
        super().__init__(env, seed=seed)

    def _drive(self):
        super()._drive()
        if self.hold_read_response:
            self.drive_r = 0
        if self.hold_write_response:
            self.drive_b = 0

    def _set(self, name, value):
        if name == "rready" and self.hold_read_response:
            value = 0
        if name == "bready" and self.hold_write_response:
            value = 0
        super()._set(name, value)


class StrayTraffic:
    """Single-line reads and writes sent back to back to the disabled engine, each expecting SLVERR."""

    def __init__(self, env, rng, addresses):
        self.env = env
        self.rng = rng
        self.addresses = list(addresses)
        self.running = True
        self.counts = {"read": 0, "write": 0}
        self.answers = []
        self.tasks = [cocotb.start_soon(self._reads()), cocotb.start_soon(self._writes())]

    def answered_between(self, first, last):
        return sum(1 for cycle in self.answers if first <= cycle <= last)

    async def _reads(self):
        env = self.env
        while self.running:
            address = self.rng.choice(self.addresses)
            item = await read(env, address, ident=0x71)
            env.check(item.response == SLVERR, f"stray read at {address:#x} got {item.response}, expected SLVERR")
            self.counts["read"] += 1
            self.answers.append(env.cycle())

    async def _writes(self):
        env = self.env
        while self.running:
            address = self.rng.choice(self.addresses)
            response = await write(env, address, self.rng.randbytes(64), ident=0x72)
            env.check(response == SLVERR, f"stray write at {address:#x} got {response}, expected SLVERR")
            self.counts["write"] += 1
            self.answers.append(env.cycle())

    async def stop(self):
        self.running = False
        for task in self.tasks:
            await task
        self.env.note(f"stray traffic stopped after {self.counts['read']} reads and {self.counts['write']} writes")


def layout_values(geometry):
    """Value of each layout register for a layout."""
    return {
        reg.DATA_BASE_LO: geometry.data_base & MASKS[reg.DATA_BASE_LO],
        reg.DATA_BASE_HI: geometry.data_base >> 32 & 0xFF,
        reg.DATA_PAGES: geometry.pages,
        reg.CTR_BASE_LO: geometry.counter_base & MASKS[reg.CTR_BASE_LO],
        reg.CTR_BASE_HI: geometry.counter_base >> 32 & 0xFF,
        reg.TAG_BASE_LO: geometry.tag_base & MASKS[reg.TAG_BASE_LO],
        reg.TAG_BASE_HI: geometry.tag_base >> 32 & 0xFF,
        reg.TREE_BASE_LO: geometry.tree_base & MASKS[reg.TREE_BASE_LO],
        reg.TREE_BASE_HI: geometry.tree_base >> 32 & 0xFF,
    }


async def write_register(env, register, value, what):
    """One layout register write, which gets no PSLVERR whether it is taken or ignored."""
    _, error = await env.regs.probe(register, value)
    env.check(not error, f"{what}: the write of {NAMES[register]} got PSLVERR")


async def write_layout(env, geometry, what):
    for register, value in layout_values(geometry).items():
        await write_register(env, register, value, what)


async def check_layout(env, geometry, what):
    """Every layout register, TREE_LEVELS and TREE_BYTES read as the layout gives them; True when all match."""
    matched = True
    for register, value in layout_values(geometry).items():
        seen = await env.regs.read(register) & MASKS[register]
        matched &= env.check(seen == value, f"{what}: {NAMES[register]} reads {seen:#x}, expected {value:#x}")
    shape = await env.regs.tree_shape()
    matched &= env.check(shape == (geometry.levels, geometry.tree_bytes),
                         f"{what}: TREE_LEVELS and TREE_BYTES read {shape}, "
                         f"expected {(geometry.levels, geometry.tree_bytes)}")
    return matched


async def wait_for(env, condition, limit):
    for _ in range(limit):
        if condition():
            return True
        await env.cycles(1)
    return condition()


async def expect_idle(env, what):
    state = await env.regs.status()
    return env.check(state & reg.IDLE, f"{what}: STATUS {state:#x} has IDLE clear")


async def key_load_taken(env, key, what):
    """KEY_LOAD must end with KEY_DONE and without KEY_ERROR."""
    await env.regs.key_load(key, allow_refusal=True)
    status = await env.regs.command_status()
    env.note(f"{what}: KEY_LOAD ended with CMD_STATUS {status:#x}")
    return env.check(status & DONE and not status & ERROR,
                     f"{what}: KEY_LOAD not taken, CMD_STATUS {status:#x}")


async def init_taken(env, what):
    completed = await env.regs.init(allow_refusal=True)
    return env.check(completed, f"{what}: INIT refused or failed, CMD_STATUS {await env.regs.command_status():#x}")


async def round_trip(env, rng, pages, what):
    """Full and partial writes over some pages, read back, then FLUSH and the DRAM image."""
    geometry = env.geometry
    env.note(f"{what}: writes and reads over pages {list(pages)}")
    addresses = []
    for page in pages:
        for line in (0, 9, 37, 63):
            address = geometry.line_address(page, line)
            addresses.append(address)
            env.check(await write(env, address, rng.randbytes(64)) == OKAY, f"{what}: write of {address:#x} failed")
    for address in addresses[::3]:
        strobe = random_strobe(rng)
        env.check(await write(env, address, rng.randbytes(64), strobe) == OKAY,
                  f"{what}: partial write of {address:#x} failed")
    for address in addresses + [geometry.line_address(pages[0], 20)]:
        item = await read(env, address)
        env.check(item.response == OKAY, f"{what}: read of {address:#x} got {item.response}")
    await env.flush()
    report = await env.check_image()
    env.check(not report.faults, f"{what}: DRAM image differs from the model")


def check_requests_in_layout(env, since, geometry, what):
    """Every downstream AR and AW since a cycle falls in one of the layout's regions."""
    requests = env.dram.requests_since(since)
    kinds = {kind: sum(1 for entry in requests if entry[1] == kind) for kind in ("read", "write")}
    stray = [(cycle, kind, hex(address)) for cycle, kind, address, _ in requests
             if geometry.region_of(address) == OUTSIDE]
    env.note(f"{what}: {kinds['read']} downstream reads and {kinds['write']} writes, {len(stray)} outside the layout")
    env.check(kinds["read"] and kinds["write"], f"{what}: too few downstream requests to check, {kinds}")
    env.check(not stray, f"{what}: {len(stray)} downstream requests outside the layout, first {stray[:4]}")


@cocotb.test()
async def test_reconfigure_under_stray_traffic(dut):
    """With the engine disabled, flushed and idle, all nine layout registers, KEY_LOAD and INIT are taken while
    single reads and writes keep arriving and get SLVERR; the new layout then runs against the model, and every
    downstream request from the change on falls in the new layout."""
    rng = random.Random(SEED * 401)
    env = await started_env(dut, pages=40)
    old = env.geometry
    new = FAR_LAYOUT
    env.check(new.valid(), "the new layout is not valid")
    for _, base, size in old.regions():
        env.check(all(new.region_of(address) == OUTSIDE for address in range(base, base + size, 64)),
                  f"the new layout overlaps the old region at {base:#x}")

    # Traffic under the old layout
    await round_trip(env, rng, (1, 17, 39), "old layout")

    # Disable, flush and wait for idle
    await env.disable()
    await env.flush()
    status = await env.regs.command_status()
    env.check(status & reg.command_bits(reg.FLUSH, DONE), f"FLUSH_DONE clear, CMD_STATUS {status:#x}")
    waited = await env.wait_idle(IDLE_LIMIT)
    env.note(f"disabled and flushed, STATUS.IDLE set after {waited} cycles")

    # Keep every request from here on
    env.dram.request_log = deque()
    since = env.cycle()
    targets = [old.line_address(page, line) for page in (0, 20, 39) for line in (2, 50)]
    targets += [new.line_address(page, line) for page in (0, 55, 99) for line in (3, 61)]
    targets += [old.node_address(0, 5), old.tag_block_address(9), new.node_address(1, 2), new.tag_block_address(7)]
    targets += [rng.randrange(1 << 34) << 6 for _ in range(6)]
    stray = StrayTraffic(env, rng, targets)
    await env.cycles(100)
    env.note(f"stray traffic running, {stray.counts['read']} reads and {stray.counts['write']} writes so far")

    # New layout, written under stray traffic
    first = env.cycle()
    for _ in range(3):
        await expect_idle(env, "under stray traffic, before the layout writes")
    await write_layout(env, new, "under stray traffic")
    last = env.cycle()
    answered = stray.answered_between(first, last)
    env.note(f"nine layout registers written in cycles {first} to {last}, {answered} stray responses meanwhile")
    env.check(answered >= 4, f"only {answered} stray responses during the layout writes")
    taken = await check_layout(env, new, "after the layout writes under stray traffic")
    state = await env.regs.status()
    env.check(not state & reg.INIT_DONE, f"STATUS {state:#x} keeps INIT_DONE after the layout writes")
    if not taken:
        await stray.stop()
        check_failures(env, [])

    # Key and INIT, still under stray traffic
    key = rng.randbytes(32)
    await expect_idle(env, "under stray traffic, before KEY_LOAD")
    await key_load_taken(env, key, "under stray traffic")
    init_started = env.cycle()
    early = env.dram.requests_since(since)
    env.check(not early, f"{len(early)} downstream requests between the layout change and INIT, first {early[:3]}")
    await init_taken(env, "under stray traffic")
    env.note(f"INIT under stray traffic took {env.cycle() - init_started} cycles")
    await env.wait_idle(IDLE_LIMIT)
    await stray.stop()
    env.check(stray.counts["read"] and stray.counts["write"], f"stray traffic incomplete: {stray.counts}")

    # New layout in use
    env.restart_model(key, new)
    env.check_init_image()
    await env.enable()
    await round_trip(env, rng, (0, 8, 64, 99), "new layout")
    env.note("old data region now outside every region, new metadata refused")
    item = await read(env, old.line_address(20, 2))
    env.check(item.response == DECERR, f"read of the old data region got {item.response}, expected DECERR")
    item = await read(env, new.tag_block_address(3))
    env.check(item.response == SLVERR, f"read of the new tag region got {item.response}, expected SLVERR")
    check_requests_in_layout(env, since, new, "since the layout change")
    await env.expect_no_errors()
    check_failures(env, [])


async def reconfigure_while_held(env, rng, what, register, value, held_since, still_held):
    """STATUS.IDLE, a layout write and KEY_LOAD while an upstream access is held; returns the new key."""
    env.note(f"{what}: reconfiguring while the access is held")
    state = await env.regs.status()
    env.check(state & reg.IDLE, f"{what}: STATUS {state:#x} has IDLE clear")
    env.check(state & reg.INIT_DONE, f"{what}: STATUS {state:#x} lacks INIT_DONE before the layout write")
    await write_register(env, register, value, what)
    seen = await env.regs.read(register) & MASKS[register]
    env.check(seen == value, f"{what}: {NAMES[register]} reads {seen:#x} after writing {value:#x}")
    state = await env.regs.status()
    env.check(not state & reg.INIT_DONE, f"{what}: STATUS {state:#x} keeps INIT_DONE after the layout write")
    key = rng.randbytes(32)
    await key_load_taken(env, key, what)
    await env.wait_idle(1000)

    # Hold to the end, checking idle
    samples = 0
    while env.cycle() < held_since + HOLD_CYCLES:
        await env.cycles(min(250, max(1, held_since + HOLD_CYCLES - env.cycle())))
        await expect_idle(env, f"{what}, {env.cycle() - held_since} cycles into the hold")
        samples += 1
    env.check(still_held(), f"{what}: the access was no longer held after {HOLD_CYCLES} cycles")
    env.note(f"{what}: held {env.cycle() - held_since} cycles, STATUS.IDLE sampled {samples} times")
    return key


@cocotb.test()
async def test_held_response_does_not_block(dut):
    """With the engine disabled and idle, a refused read whose RREADY is held low, an AW whose W is withheld and a
    refused write whose BREADY is held low, each for 3,000 cycles, leave STATUS.IDLE set, and a layout write and
    KEY_LOAD are taken meanwhile; the last layout then runs against the model."""
    rng = random.Random(SEED * 403)
    env = await started_env(dut, pages=16, master=False)
    master = HoldingMaster(env, seed=env.config.seed)
    env.master = master
    geometry = env.geometry
    await round_trip(env, rng, (2, 11), "first layout")
    await env.disable()
    await env.flush()
    await env.wait_idle(IDLE_LIMIT)

    # Refused read, RREADY held low
    what = "R held"
    address = geometry.line_address(2, 9)
    master.hold_read_response = True
    reading = read_line(env, address, ident=0x21)
    presented = await wait_for(env, lambda: int(dut.o_up_rvalid.value) == 1, 500)
    env.check(presented, f"{what}: no R presented within 500 cycles")
    held_since = env.cycle()
    moved = Geometry(geometry.data_base + 0x10_0000, geometry.pages, geometry.counter_base, geometry.tag_base,
                     geometry.tree_base)
    key = await reconfigure_while_held(env, rng, what, reg.DATA_BASE_LO, moved.data_base & 0xFFFFF000, held_since,
                                       lambda: int(dut.o_up_rvalid.value) == 1 and not reading[1].finished.is_set())
    master.hold_read_response = False
    item = await env.master.finish_read(reading)
    env.check(item.response == SLVERR, f"{what}: the held read got {item.response}, expected SLVERR")
    await init_taken(env, what)
    env.restart_model(key, moved)
    env.check_init_image()
    await env.wait_idle(IDLE_LIMIT)

    # AW taken, W withheld
    what = "W withheld"
    geometry = env.geometry
    writing = write_line(env, geometry.line_address(3, 4), rng.randbytes(64), ident=0x22, hold_data=True)
    accepted = await wait_for(env, lambda: writing[1].address_cycle is not None, 500)
    env.note(f"{what}: AW {'accepted at cycle ' + str(writing[1].address_cycle) if accepted else 'still waiting'}")
    held_since = env.cycle()
    shrunk = Geometry(geometry.data_base, 12, geometry.counter_base, geometry.tag_base, geometry.tree_base)
    key = await reconfigure_while_held(env, rng, what, reg.DATA_PAGES, shrunk.pages, held_since,
                                       lambda: not writing[1].finished.is_set())
    master.release_data(writing[1])
    response = await env.master.finish_write(writing)
    env.check(response == SLVERR, f"{what}: the write got {response}, expected SLVERR")
    await init_taken(env, what)
    env.restart_model(key, shrunk)
    env.check_init_image()
    await env.wait_idle(IDLE_LIMIT)

    # Refused write, BREADY held low
    what = "B held"
    geometry = env.geometry
    master.hold_write_response = True
    writing = write_line(env, geometry.line_address(5, 60), rng.randbytes(64), ident=0x23)
    presented = await wait_for(env, lambda: int(dut.o_up_bvalid.value) == 1, 500)
    env.check(presented, f"{what}: no B presented within 500 cycles")
    held_since = env.cycle()
    raised = Geometry(geometry.data_base, geometry.pages, geometry.counter_base, geometry.tag_base | 0x02_0000_0000,
                      geometry.tree_base)
    key = await reconfigure_while_held(env, rng, what, reg.TAG_BASE_HI, raised.tag_base >> 32, held_since,
                                       lambda: int(dut.o_up_bvalid.value) == 1 and not writing[1].finished.is_set())
    master.hold_write_response = False
    response = await env.master.finish_write(writing)
    env.check(response == SLVERR, f"{what}: the held write got {response}, expected SLVERR")
    await init_taken(env, what)
    env.restart_model(key, raised)
    env.check_init_image()

    # Last layout in use
    env.check(raised.valid(), "the last layout is not valid")
    await check_layout(env, raised, "last layout")
    await env.enable()
    await round_trip(env, rng, (0, 7, 11), "last layout")
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_idle_clear_while_reads_in_flight(dut):
    """Reads held in slow DRAM keep STATUS.IDLE clear, before and after ENABLE is cleared; until they are answered
    and STATUS.IDLE is set, layout writes are ignored and KEY_LOAD is refused, and afterwards the layout is taken."""
    rng = random.Random(SEED * 405)
    env = await started_env(dut, pages=40)
    old = env.geometry
    new = FAR_LAYOUT

    # Lines with counters, so their reads need DRAM
    lines = [old.line_address(3 + 4 * index, 5 + index) for index in range(8)]
    for address in lines:
        env.check(await write(env, address, rng.randbytes(64)) == OKAY, f"write of {address:#x} failed")
    await env.quiesce()

    # Reads held in slow DRAM
    for address in lines:
        env.dram.extra_latency[address] = SLOW_READ_CYCLES
    since = env.cycle()
    reads = [read_line(env, address, ident=0x30 + index) for index, address in enumerate(lines)]

    def requested():
        seen = {entry[2]: entry[0] for entry in env.dram.requests_since(since, "read")}
        return {address: seen[address] for address in lines if address in seen}

    sent = await wait_for(env, lambda: len(requested()) == len(lines), 1000)
    env.check(sent, f"only {len(requested())} of {len(lines)} slow reads reached DRAM")
    due = min(requested().values(), default=env.cycle()) + SLOW_READ_CYCLES
    env.note(f"{len(lines)} reads waiting in DRAM, the first due at cycle {due}")

    state = await env.regs.status()
    env.check(state & reg.ENABLED and not state & reg.IDLE, f"enabled with reads in flight: STATUS {state:#x}")
    await env.regs.set_control(enable=False, fail_lock=env.fail_lock)
    state = await env.regs.status()
    env.check(not state & reg.ENABLED and not state & reg.IDLE and state & reg.INIT_DONE,
              f"ENABLE cleared with reads in flight: STATUS {state:#x}")

    # Layout writes and KEY_LOAD while the reads wait
    await write_layout(env, new, "with reads in flight")
    await check_layout(env, old, "layout written with reads in flight")
    state = await env.regs.status()
    env.check(state & reg.INIT_DONE, f"STATUS {state:#x} lost INIT_DONE to an ignored layout write")
    await env.regs.start(KEY_LOAD)
    status = await env.regs.command_status()
    env.check(status & 0x7 == ERROR, f"KEY_LOAD with reads in flight: CMD_STATUS {status:#x}, expected KEY_ERROR alone")
    state = await env.regs.status()
    env.check(state & reg.KEY_VALID and state & reg.INIT_DONE, f"STATUS {state:#x} after the refused KEY_LOAD")

    # Repeat until the reads are nearly due
    attempts = 0
    while env.cycle() + 300 < due:
        state = await env.regs.status()
        env.check(not state & reg.IDLE, f"STATUS {state:#x} has IDLE set with reads in flight")
        await write_register(env, reg.DATA_PAGES, new.pages, "with reads in flight")
        pages = await env.regs.read(reg.DATA_PAGES)
        env.check(pages == old.pages, f"DATA_PAGES reads {pages} after a write with reads in flight")
        attempts += 1
        await env.cycles(200)
    state = await env.regs.status()
    env.note(f"{attempts} ignored DATA_PAGES writes while the reads waited, STATUS {state:#x}")
    env.check(attempts >= 4, f"only {attempts} layout writes were tried while the reads waited")
    env.check(state & reg.INIT_DONE, f"STATUS {state:#x} lost INIT_DONE while the reads waited")

    # Reads answered under the state they were split in
    for index, started in enumerate(reads):
        item = await env.master.finish_read(started)
        env.check(item.response == OKAY, f"slow read {index} got {item.response}")
    answered = env.cycle()
    env.enabled = False
    env.dram.extra_latency.clear()
    waited = await env.wait_idle(IDLE_LIMIT)
    env.note(f"reads answered by cycle {answered}, STATUS.IDLE set {waited} cycles later")

    # Layout taken once idle
    await write_layout(env, new, "once idle")
    await check_layout(env, new, "layout written once idle")
    state = await env.regs.status()
    env.check(not state & reg.INIT_DONE, f"STATUS {state:#x} keeps INIT_DONE after the layout write")
    key = rng.randbytes(32)
    await key_load_taken(env, key, "once idle")
    await init_taken(env, "once idle")
    env.restart_model(key, new)
    env.check_init_image()
    await env.enable()
    await round_trip(env, rng, (4, 50, 98), "new layout")
    await env.expect_no_errors()
    check_failures(env, [])
