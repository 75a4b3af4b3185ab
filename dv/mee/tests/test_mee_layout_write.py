# Region registers written while the engine is busy

import random

import cocotb

from model.bursts import FIXED, INCR, lane_masks
from model.geometry import COUNTER, OUTSIDE, TAG, TREE
from tb import Env, EnvConfig
from tb import regs as reg
from tb.bursts import BurstMaster
from tb.regs import BUSY, FLUSH, INIT, COMMAND_NAMES, CommandError, command_bits
from scenarios import SEED, check_failures, random_strobe, read_line, write_line

PAGES = 600
WRITE_CYCLES = 4000
WRITE_WORKERS = 64
MOVED_PAGES = 40
MOVED_BIT = 1 << 39

# Two neighbouring lines at each of four tag block boundaries, so every tag block of a page is written
PAGE_LINES = (7, 8, 23, 24, 39, 40, 55, 56)
PAIR_STARTS = (7, 23, 39, 55)

# Region registers: name, low half, field mask of the low half, Geometry attribute
BASES = (
    ("DATA_BASE", reg.DATA_BASE_LO, 0xFFFFF000, "data_base"),
    ("CTR_BASE", reg.CTR_BASE_LO, 0xFFFFFFC0, "counter_base"),
    ("TAG_BASE", reg.TAG_BASE_LO, 0xFFFFFFC0, "tag_base"),
    ("TREE_BASE", reg.TREE_BASE_LO, 0xFFFFFFC0, "tree_base"),
)
PAGES_MASK = 0x1FFFFFF
HIGH_MASK = 0xFF

COMMAND_BUSY = command_bits(reg.KEY_LOAD, BUSY) | command_bits(INIT, BUSY) | command_bits(FLUSH, BUSY)
IDLE_LIMIT = 60000
WRITE_GAP = 6


class AccessLog:
    """Every AR and AW the DRAM model takes, as (cycle, kind, address)."""

    def __init__(self, env):
        self.entries = []
        dram = env.dram
        take_read = dram._accept_read
        take_write = dram._accept_write_address

        def read(cycle):
            self.entries.append((dram.cycle, "read", int(dram.araddr.value)))
            take_read(cycle)

        def write():
            self.entries.append((dram.cycle, "write", int(dram.awaddr.value)))
            take_write()

        dram._accept_read = read
        dram._accept_write_address = write

    def since(self, cycle, kind=None, until=None):
        return [entry for entry in self.entries
                if entry[0] >= cycle and (until is None or entry[0] < until) and (kind is None or entry[1] == kind)]


def describe(entries):
    return ", ".join(f"{kind} of {address:#x} at cycle {cycle}" for cycle, kind, address in entries)


def check_inside(env, entries, geometry, what, kinds=None):
    """Every access inside the regions of the layout, or inside the region kinds given."""
    where = "the regions of the layout INIT used"
    if kinds is not None:
        where = f"the {', '.join(kinds[:-1])} and {kinds[-1]} regions INIT used"
    stray = [entry for entry in entries
             if geometry.region_of(entry[2]) == OUTSIDE
             or (kinds is not None and geometry.region_of(entry[2]) not in kinds)]
    env.note(f"{what}: {len(entries)} DRAM accesses, {len(stray)} outside {where}"
             + (f", first {describe(stray[:1])}" if stray else ""))
    env.check(not stray, f"{what}: {len(stray)} of {len(entries)} DRAM accesses outside {where}, "
                         f"first {describe(stray[:4])}")


# DRAM speed

def slow_dram(env, slow_reads=False):
    """AW and W taken on one cycle in five, and with slow_reads late and sparse R beats."""
    dram = env.dram
    dram.accept_rate = 0.2
    dram.address_ready_period = 5
    if slow_reads:
        dram.latency = 240
        dram.response_rate = 0.3


def fast_dram(env, latency=80):
    dram = env.dram
    dram.accept_rate = 1.0
    dram.address_ready_period = 0
    dram.response_rate = 1.0
    dram.latency = latency


# Layout registers

async def read_address(env, low_register, mask):
    low = await env.regs.read(low_register) & mask
    high = await env.regs.read(low_register + 4) & HIGH_MASK
    return high << 32 | low


async def check_layout_registers(env, geometry, what):
    """Bases, DATA_PAGES and the tree shape read back as the layout given."""
    for name, low_register, mask, field in BASES:
        value = await read_address(env, low_register, mask)
        expected = getattr(geometry, field)
        env.check(value == expected, f"{what}: {name} reads {value:#x}, expected its old value {expected:#x}")
    pages = await env.regs.read(reg.DATA_PAGES) & PAGES_MASK
    env.check(pages == geometry.pages, f"{what}: DATA_PAGES reads {pages}, expected its old value {geometry.pages}")
    shape = await env.regs.tree_shape()
    env.check(shape == (geometry.levels, geometry.tree_bytes),
              f"{what}: TREE_LEVELS and TREE_BYTES read {shape}, expected {(geometry.levels, geometry.tree_bytes)}")


def single_writes(geometry):
    """One APB write per region register, each moving its layout: (name, register, value written, old value, mask)."""
    writes = []
    for name, low_register, _, field in BASES:
        old = getattr(geometry, field) >> 32 & HIGH_MASK
        writes.append((f"{name}_HI", low_register + 4, old ^ (MOVED_BIT >> 32), old, HIGH_MASK))
    writes.append(("DATA_PAGES", reg.DATA_PAGES, MOVED_PAGES, geometry.pages, PAGES_MASK))
    # Counter and tag bases first, because the work in flight uses them most
    return [writes[1], writes[2], writes[3], writes[4], writes[0]]


# Bring-up

async def start(dut, pages=PAGES, bring_up=True):
    """Reset with every DRAM access logged from the first, then the layout, KEY_LOAD, INIT and ENABLE."""
    env = Env(dut, EnvConfig(seed=SEED, pages=pages))
    log = AccessLog(env)
    await env.reset()
    env.master = BurstMaster(env, seed=SEED)
    # Start the master's progress watch now, because it counts from cycle 0 and earlier tests ran in this simulation
    env.master.last_progress = env.cycle()
    if bring_up:
        env.note(f"bringing up {pages} pages, T = {env.geometry.levels}")
        await env.bring_up()
    return env, log


# Traffic

def write_shape(rng, geometry):
    """A random write over the chosen lines of a random page: (kind, address, size, beats, burst, lines)."""
    page = rng.randrange(geometry.pages)
    kind = rng.choices(("full line", "partial line", "pair", "narrow", "fixed"), weights=(3, 2, 2, 2, 1))[0]
    if kind == "pair":
        address = geometry.line_address(page, rng.choice(PAIR_STARTS))
        return kind, address, 6, 2, INCR, {address, address + 64}
    line = geometry.line_address(page, rng.choice(PAGE_LINES))
    if kind in ("full line", "partial line"):
        return kind, line, 6, 1, INCR, {line}
    if kind == "fixed":
        return kind, line, 6, rng.randint(2, 3), FIXED, {line}
    size = rng.randint(2, 5)
    offset = rng.randrange(64 >> size) << size
    beats = rng.randint(1, min(8, (64 - offset) >> size))
    return kind, line + offset, size, beats, INCR, {line}


def write_strobes(rng, kind, address, size, beats, burst):
    masks = lane_masks(address, size, beats, burst)
    if kind == "full line":
        return masks
    if kind == "partial line":
        return [random_strobe(rng)]
    return [mask if rng.random() < 0.5 else mask & random_strobe(rng) or mask for mask in masks]


async def random_writes(env, rng, cycles, workers=WRITE_WORKERS):
    """Writes over the chosen lines of every page for a number of cycles, at most one write per line in flight."""
    geometry = env.geometry
    deadline = env.cycle() + cycles
    busy = set()
    shapes = {}
    env.note(f"random writes over {len(PAGE_LINES)} lines of each of {geometry.pages} pages for {cycles} cycles")

    async def worker():
        while env.cycle() < deadline:
            kind, address, size, beats, burst, lines = write_shape(rng, geometry)
            if lines & busy:
                await env.cycles(1)
                continue
            busy.update(lines)
            data = [rng.randbytes(64) for _ in range(beats)]
            strobes = write_strobes(rng, kind, address, size, beats, burst)
            await env.master.write(address, size, beats, burst, data, strobes, ident=rng.randrange(16))
            busy.difference_update(lines)
            shapes[kind] = shapes.get(kind, 0) + 1

    tasks = [cocotb.start_soon(worker()) for _ in range(workers)]
    while env.cycle() < deadline:
        await env.cycles(1000)
        env.note(f"random writes: {sum(shapes.values())} answered so far")
    for task in tasks:
        await task
    env.note(f"random writes: every write answered, {shapes}, {len(env.golden.written)} distinct lines written")


async def read_back(env, batch=64, latency=16):
    """Read every line written and compare it with the reference model."""
    lines = sorted(env.golden.written)
    env.note(f"reading back {len(lines)} lines")
    kept = env.dram.latency
    env.dram.latency = latency
    for first in range(0, len(lines), batch):
        items = [read_line(env, address, ident=index % 32) for index, address in enumerate(lines[first:first + batch])]
        for item in items:
            await env.master.finish_read(item)
        if (first // batch) % 8 == 7:
            env.note(f"read back {first + batch} of {len(lines)} lines")
    env.dram.latency = kept
    env.note(f"read back every line written, {env.golden.reads_checked} reads checked in all")


async def wait_command(env, command, timeout):
    """Wait for a command to end; True when it ended without its error bit."""
    name = COMMAND_NAMES[command]
    try:
        completed = await env.regs.wait(command, timeout=timeout, progress=2000)
    except CommandError:
        env.fault(f"{name} still busy after {timeout} cycles")
        return False
    env.check(completed, f"{name} ended with its error bit")
    return completed


async def check_state(env, what, init_done=True):
    state = await env.regs.status()
    env.note(f"{what}: STATUS {state:#x}")
    env.check(bool(state & reg.INIT_DONE) == init_done,
              f"{what}: STATUS {state:#x} has INIT_DONE {int(bool(state & reg.INIT_DONE))}, expected {int(init_done)}")
    env.check(not state & reg.LOCKDOWN, f"{what}: STATUS {state:#x} shows a lockdown")
    return state


# A register write during FLUSH

async def move_base(env, low_register, address):
    await env.regs.write_address(low_register, address ^ MOVED_BIT)


async def flush_with_layout_write(dut, what, move, rng):
    """The write-back case: random writes, ENABLE clear, slow DRAM writes, FLUSH and a layout write during it."""
    env, log = await start(dut)
    old = env.geometry
    await random_writes(env, rng, WRITE_CYCLES)
    await env.quiesce()
    await env.disable()
    slow_dram(env)
    env.note("ENABLE clear, DRAM takes AW and W on one cycle in five, FLUSH started")

    flush_started = env.cycle()
    await env.regs.start(FLUSH)
    status = await env.regs.command_status()
    env.note(f"CMD_STATUS {status:#x} after FLUSH was written")
    env.check(status & command_bits(FLUSH, BUSY),
              f"FLUSH not busy when the layout was to be written (CMD_STATUS {status:#x}), so the case was not reached")
    env.note(f"writing {what} while FLUSH runs")
    await move(env, old)
    status = await env.regs.command_status()
    env.note(f"CMD_STATUS {status:#x} after the write")
    env.check(status & command_bits(FLUSH, BUSY),
              f"FLUSH no longer busy after {what} was written (CMD_STATUS {status:#x}), so the case was not reached")
    await wait_command(env, FLUSH, 40000)
    flush_ended = env.cycle()
    env.note(f"FLUSH took {flush_ended - flush_started} cycles")
    fast_dram(env)

    writes = log.since(flush_started, "write", flush_ended)
    env.check(writes, "FLUSH wrote nothing back, so the case was not reached")
    check_inside(env, writes, old, "writes from the start of FLUSH to its end", kinds=(COUNTER, TAG, TREE))
    await check_layout_registers(env, old, f"after {what} during FLUSH")
    await check_state(env, f"after {what} during FLUSH")
    await env.check_image()

    await env.enable()
    if env.enabled:
        await read_back(env)
    else:
        env.note("ENABLE refused, so the lines cannot be read back")
    await check_state(env, "after the read-back")
    await env.expect_no_errors()
    check_inside(env, log.since(0), old, "every access of the test")
    check_failures(env, [])


@cocotb.test()
async def test_ctr_base_written_during_flush(dut):
    """Both halves of CTR_BASE written with bit 39 flipped while FLUSH runs: every write-back lands in the layout of
    INIT, the write is ignored, INIT_DONE stays set, and the flushed image and every line written read back."""
    await flush_with_layout_write(dut, "CTR_BASE with bit 39 flipped",
                                  lambda env, old: move_base(env, reg.CTR_BASE_LO, old.counter_base),
                                  random.Random(SEED * 101))


@cocotb.test()
async def test_tag_base_written_during_flush(dut):
    """As the CTR_BASE case, with TAG_BASE moved."""
    await flush_with_layout_write(dut, "TAG_BASE with bit 39 flipped",
                                  lambda env, old: move_base(env, reg.TAG_BASE_LO, old.tag_base),
                                  random.Random(SEED * 103))


@cocotb.test()
async def test_tree_base_written_during_flush(dut):
    """As the CTR_BASE case, with TREE_BASE moved."""
    await flush_with_layout_write(dut, "TREE_BASE with bit 39 flipped",
                                  lambda env, old: move_base(env, reg.TREE_BASE_LO, old.tree_base),
                                  random.Random(SEED * 107))


@cocotb.test()
async def test_data_pages_written_during_flush(dut):
    """As the CTR_BASE case, with DATA_PAGES written with 40, which would take the tree from T = 2 to T = 0."""
    await flush_with_layout_write(dut, f"DATA_PAGES {MOVED_PAGES}",
                                  lambda env, old: env.regs.write(reg.DATA_PAGES, MOVED_PAGES),
                                  random.Random(SEED * 109))


# Register writes while line operations are in flight

async def wait_accepted(env, items, limit=20000):
    """Wait until every burst has its address and data handshakes."""
    started = env.cycle()
    while env.cycle() - started < limit:
        if all(item.address_cycle is not None and (item.kind == "read" or item.data_cycle is not None)
               for _, item in items):
            return True
        await env.cycles(1)
    env.fault(f"bursts not accepted within {limit} cycles")
    return False


async def wait_finished(env, items, limit=IDLE_LIMIT):
    started = env.cycle()
    while env.cycle() - started < limit:
        if all(item.finished.is_set() for _, item in items):
            return True
        await env.cycles(16)
    env.fault(f"{sum(not item.finished.is_set() for _, item in items)} bursts unanswered after {limit} cycles")
    return False


@cocotb.test()
async def test_layout_writes_while_work_in_flight(dut):
    """Reads and writes that miss both caches are in flight over a slow DRAM when ENABLE is cleared, and region
    registers are written at once and every few cycles until STATUS.IDLE is set: every DRAM access lies in the
    layout of INIT, each write before IDLE is ignored, and a write once idle is taken and clears INIT_DONE."""
    rng = random.Random(SEED * 113)
    env, log = await start(dut)
    old = env.geometry

    # Give line 5 of every page a counter, so the reads below need their tags and data
    env.note("writing line 5 of every page, which leaves the caches holding the last pages")
    kept = env.dram.latency
    env.dram.latency = 16
    items = [write_line(env, old.line_address(page, 5), rng.randbytes(64), ident=page % 16) for page in range(old.pages)]
    for number, item in enumerate(items):
        await env.master.finish_write(item)
        if number % 100 == 99:
            env.note(f"{number + 1} of {old.pages} lines written")
    env.dram.latency = kept
    await env.quiesce()
    counter_misses = await env.regs.read(reg.CNT_CTR_MISS)
    tag_misses = await env.regs.read(reg.CNT_TAG_MISS)

    # Reads and writes of the first pages, whose leaf blocks and tag blocks have been replaced since
    slow_dram(env, slow_reads=True)
    env.note("DRAM slow, sending reads and writes that miss the caches")
    items = [read_line(env, old.line_address(page, 5), ident=page % 16) for page in range(48)]
    for page in range(48, 96):
        if page % 2:
            items.append(write_line(env, old.line_address(page, 5), rng.randbytes(64), random_strobe(rng),
                                    ident=16 + page % 16))
        else:
            items.append(write_line(env, old.line_address(page, 30), rng.randbytes(64), ident=16 + page % 16))
    await wait_accepted(env, items)
    await env.cycles(32)
    in_flight = sum(not item.finished.is_set() for _, item in items)

    # ENABLE cleared with the model still enabled, because these operations finish under the state they were split in
    await env.regs.set_control(enable=False, fail_lock=env.fail_lock, bypass=env.bypass)
    disabled = env.cycle()
    env.note(f"ENABLE cleared with {in_flight} of {len(items)} bursts unanswered")
    env.check(in_flight > 0, "every burst was answered before ENABLE was cleared, so the case was not reached")

    # Region registers written until STATUS.IDLE is set
    rotation = single_writes(old)
    ignored = 0
    idle_seen = False
    edge_taken = False
    while env.cycle() - disabled < IDLE_LIMIT:
        if ignored and await env.regs.status() & reg.IDLE:
            idle_seen = True
            break
        name, register, value, old_value, mask = rotation[ignored % len(rotation)]
        await env.regs.write(register, value)
        state = await env.regs.status()
        read_value = await env.regs.read(register) & mask
        if state & reg.IDLE:
            # IDLE came between the two STATUS reads, so either answer is right for this write
            idle_seen = True
            edge_taken = read_value == value
            env.note(f"{name} was written as STATUS.IDLE was set, and was {'' if edge_taken else 'not '}taken")
            break
        env.check(read_value == old_value, f"{name} written with {value:#x} at cycle {env.cycle()} while STATUS.IDLE "
                                           f"was clear reads {read_value:#x}, expected its old value {old_value:#x}")
        env.check(state & reg.INIT_DONE, f"STATUS {state:#x} lost INIT_DONE after {name} was written while not idle")
        ignored += 1
        if ignored % 20 == 0:
            env.note(f"{ignored} register writes while not idle, {sum(not item.finished.is_set() for _, item in items)} "
                     f"bursts unanswered")
        await env.cycles(WRITE_GAP)
    env.check(idle_seen, f"STATUS.IDLE not set within {IDLE_LIMIT} cycles of ENABLE being cleared")
    env.note(f"STATUS.IDLE set at cycle {env.cycle()}, {env.cycle() - disabled} cycles after ENABLE was cleared, "
             f"{ignored} writes made while not idle")
    env.check(ignored > 0, "STATUS.IDLE was set before any register write, so the case was not reached")

    # The work in flight ends as it was split, under the old layout
    if await wait_finished(env, items):
        for item in items:
            if item[1].kind == "read":
                await env.master.finish_read(item)
            else:
                await env.master.finish_write(item)
    env.enabled = False
    fast_dram(env)
    after = log.since(disabled)
    env.note(f"{len(after)} DRAM accesses after ENABLE was cleared")
    env.check(after, "no DRAM access after ENABLE was cleared, so the case was not reached")
    counter_misses = await env.regs.read(reg.CNT_CTR_MISS) - counter_misses
    tag_misses = await env.regs.read(reg.CNT_TAG_MISS) - tag_misses
    env.note(f"the bursts in flight missed the counter cache {counter_misses} times and the tag cache {tag_misses} times")
    env.check(counter_misses > 0 and tag_misses > 0, "the bursts in flight did not miss both caches")

    # A write once idle, with no command busy, is taken
    status = await env.regs.command_status()
    env.check(not status & COMMAND_BUSY, f"CMD_STATUS {status:#x} shows a command busy while idle")
    if edge_taken:
        # Restore the layout and INIT again after a write taken as IDLE was set, so the next write must clear INIT_DONE
        await check_state(env, "after the write taken as IDLE was set", init_done=False)
        env.note("the layout is written back and KEY_LOAD and INIT run again")
        await env.regs.write_geometry(old)
        await env.regs.key_load(rng.randbytes(32))
        await env.regs.init()
    await check_state(env, "idle, before the write")
    high = old.counter_base >> 32 & HIGH_MASK
    taken = high ^ (1 << 6)
    await env.regs.write(reg.CTR_BASE_HI, taken)
    value = await env.regs.read(reg.CTR_BASE_HI) & HIGH_MASK
    env.check(value == taken, f"CTR_BASE_HI written with {taken:#x} while idle reads {value:#x}")
    await check_state(env, "after the write while idle", init_done=False)
    await env.cycles(64)
    check_inside(env, log.since(0), old, "every access of the test")
    check_failures(env, [])


# Register writes while INIT runs

@cocotb.test()
async def test_layout_writes_while_init_runs(dut):
    """Region registers written while INIT is busy are ignored, INIT writes exactly the nodes of the layout it started
    with, each once, and the engine then runs that layout."""
    rng = random.Random(SEED * 127)
    env, log = await start(dut, bring_up=False)
    old = env.geometry
    regs = env.regs
    await regs.write_geometry(old)
    await regs.set_control(fail_lock=env.fail_lock, bypass=env.bypass)
    await regs.key_load(env.config.key)
    slow_dram(env)
    env.note(f"DRAM takes AW and W on one cycle in five, INIT of {old.node_count} nodes started")

    init_started = env.cycle()
    await regs.start(INIT)
    writes = single_writes(old)
    for number in range(2 * len(writes)):
        name, register, value, old_value, mask = writes[number % len(writes)]
        await regs.write(register, value)
        status = await regs.command_status()
        read_value = await regs.read(register) & mask
        if not status & command_bits(INIT, BUSY):
            env.fault(f"INIT no longer busy after {name} was written (CMD_STATUS {status:#x}), "
                      "so the case was not reached")
            break
        env.check(read_value == old_value, f"{name} written with {value:#x} while INIT was busy reads {read_value:#x}, "
                                           f"expected its old value {old_value:#x}")
        await env.cycles(WRITE_GAP)
    env.note(f"{2 * len(writes)} register writes made while INIT was busy")
    completed = await wait_command(env, INIT, 10 * old.node_count + 2000)
    init_ended = env.cycle()
    env.note(f"INIT took {init_ended - init_started} cycles")
    fast_dram(env)

    # Exactly the nodes of the old layout, each once
    entries = log.since(init_started, until=init_ended)
    addresses = [address for _, _, address in entries]
    expected = {old.node_address(level, index) for level in range(old.levels + 1) for index in range(old.counts[level])}
    reads = [entry for entry in entries if entry[1] == "read"]
    stray = [entry for entry in entries if entry[2] not in expected]
    repeated = len(addresses) - len(set(addresses))
    missing = expected - set(addresses)
    env.note(f"INIT: {len(entries)} DRAM accesses, {len(stray)} not at a node of the layout, {repeated} repeated, "
             f"{len(missing)} nodes not written")
    env.check(not reads, f"INIT read DRAM: {describe(reads[:4])}")
    env.check(not stray, f"{len(stray)} INIT writes not at a node of the layout INIT started with, "
                         f"first {describe(stray[:4])}")
    env.check(not repeated, f"INIT wrote {repeated} nodes more than once")
    env.check(not missing, f"INIT left {len(missing)} nodes unwritten, first {sorted(missing)[:4]}")
    await check_layout_registers(env, old, "after the writes during INIT")
    await check_state(env, "after INIT")
    env.check_init_image()
    if not completed:
        check_failures(env, [])

    # The layout INIT wrote runs, pages past the moved DATA_PAGES included
    await env.enable()
    env.note("writing and reading back a line in every tenth page")
    items = [write_line(env, old.line_address(page, page % 64), rng.randbytes(64), ident=page % 16)
             for page in range(0, old.pages, 10)]
    for item in items:
        await env.master.finish_write(item)
    await read_back(env)
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_inside(env, log.since(0), old, "every access of the test")
    check_failures(env, [])
