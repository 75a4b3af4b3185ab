# Resets of one clock edge

import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from model.geometry import Geometry
from model.golden import SLVERR
from tb import Env, EnvConfig
from tb import regs as reg
from tb.bursts import BurstMaster
from tb.env import RESET_QUIET_OUTPUTS, layout
from scenarios import SEED, check_failures, read, read_line, write, write_line
from traffic import NO_WRAP, RandomTraffic

# IDs that the random traffic never uses, for the bursts of the first cycle after reset
FIRST_WRITE_ID = 0xE0
FIRST_READ_ID = 0xE1

APB_WAIT_STATES = 1
UPSTREAM_READY_RATE = 0.6
DOWNSTREAM_RATE = 0.8
TRAFFIC_WORKERS = 8

# Register values after reset, apart from DATA_PAGES and the tree shape, which the first access may change
RESET_VALUES = [
    ("ID", reg.ID, reg.ID_VALUE),
    ("CTRL", reg.CTRL, reg.FAIL_LOCK),
    ("STATUS", reg.STATUS, reg.IDLE),
    ("CMD_STATUS", reg.CMD_STATUS, 0),
    ("DATA_BASE_LO", reg.DATA_BASE_LO, 0),
    ("DATA_BASE_HI", reg.DATA_BASE_HI, 0),
    ("CTR_BASE_LO", reg.CTR_BASE_LO, 0),
    ("CTR_BASE_HI", reg.CTR_BASE_HI, 0),
    ("TAG_BASE_LO", reg.TAG_BASE_LO, 0),
    ("TAG_BASE_HI", reg.TAG_BASE_HI, 0),
    ("TREE_BASE_LO", reg.TREE_BASE_LO, 0),
    ("TREE_BASE_HI", reg.TREE_BASE_HI, 0),
    ("REKEY_SHARE", reg.REKEY_SHARE, 2),
    ("ERR_STATUS", reg.ERR_STATUS, 0),
    ("ERR_ADDR_LO", reg.ERR_ADDR_LO, 0),
    ("ERR_ADDR_HI", reg.ERR_ADDR_HI, 0),
    ("ERR_COUNT", reg.ERR_COUNT, 0),
    ("IRQ_EN", reg.IRQ_EN, 0),
    ("CNT_READS", reg.CNT_READS, 0),
    ("CNT_WRITES", reg.CNT_WRITES, 0),
    ("CNT_BYPASS", reg.CNT_BYPASS, 0),
    ("CNT_CTR_MISS", reg.CNT_CTR_MISS, 0),
    ("CNT_TAG_MISS", reg.CNT_TAG_MISS, 0),
    ("CNT_REKEY", reg.CNT_REKEY, 0),
] + [(f"KEY{index}", reg.KEY0 + 4 * index, 0) for index in range(8)]

RESET_PAGES = 1
RESET_REKEY_SHARE = 2
IRQ_EVERY_SOURCE = 0x11F


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


def shifted_layout(rng, pages):
    """A layout in which every layout register differs from its reset value: bases above 4 GiB, pages other than 1."""
    data_base = rng.randrange(0x10, 0x40) << 32 | rng.randrange(1, 1 << 19) << 12
    metadata_base = rng.randrange(0x40, 0x80) << 32 | rng.randrange(1, 1 << 19) << 12
    return layout(pages, data_base, metadata_base)


def layout_values(geometry):
    """What each layout register reads for a layout."""
    values = {}
    for address, name, mask in reg.LAYOUT_FIELDS:
        source = {
            "DATA_BASE": geometry.data_base,
            "CTR_BASE": geometry.counter_base,
            "TAG_BASE": geometry.tag_base,
            "TREE_BASE": geometry.tree_base,
        }
        if name == "DATA_PAGES":
            values[name] = (address, geometry.pages & mask)
        else:
            base = source[name[:-3]]
            values[name] = (address, (base if name.endswith("_LO") else base >> 32) & mask)
    return values


async def configure(env, rng, pages, bypass, fail_lock, enable=True):
    """Program a new key and layout, and bring the engine up unless enable is clear.

    REKEY_SHARE and IRQ_EN are moved away from their reset values as well.
    """
    geometry = shifted_layout(rng, pages)
    env.restart_model(rng.randbytes(32), geometry)
    env.bypass = bypass
    env.fail_lock = fail_lock
    env.note(f"bringing up {pages} pages at {geometry.data_base:#x}, metadata from {geometry.counter_base:#x}, "
             f"BYPASS_EN {int(bypass)}, FAIL_LOCK {int(fail_lock)}")
    if enable:
        await env.bring_up()
    else:
        await env.regs.write_geometry(geometry)
        await env.regs.set_control(fail_lock=fail_lock, bypass=bypass)
        await env.regs.write_key(env.config.key)
    await env.regs.write(reg.REKEY_SHARE, rng.choice([0, 1, 3, 4, 5, 6, 7]))
    await env.regs.write(reg.IRQ_EN, IRQ_EVERY_SOURCE)


async def check_configured(env):
    """Every layout register, REKEY_SHARE and IRQ_EN hold values other than their reset values."""
    same = []
    for name, (address, expected) in layout_values(env.geometry).items():
        value = await env.regs.read(address)
        env.check(value == expected, f"{name} reads {value:#x}, {expected:#x} was written")
        reset_value = RESET_PAGES if name == "DATA_PAGES" else 0
        if value == reset_value:
            same.append(name)
    if await env.regs.read(reg.REKEY_SHARE) == RESET_REKEY_SHARE:
        same.append("REKEY_SHARE")
    if await env.regs.read(reg.IRQ_EN) == 0:
        same.append("IRQ_EN")
    env.check(not same, f"not away from their reset values before the reset: {', '.join(same)}")


def start_traffic(env, rng, pages=None, count=100000):
    """Random traffic over some pages (default every page) until it is stopped; returns the traffic and its task."""
    pages = range(env.geometry.pages) if pages is None else pages
    traffic = RandomTraffic(env, rng, pages, workers=TRAFFIC_WORKERS, kinds=NO_WRAP)
    return traffic, cocotb.start_soon(traffic.run(count))


def check_in_flight(env):
    """The reset must find bursts open upstream and requests held downstream."""
    master = env.master
    upstream = sum(len(queue) for queue in master.writes.values()) + sum(len(queue) for queue in master.reads.values())
    downstream = env.dram.outstanding
    env.note(f"at the reset: {upstream} upstream bursts accepted and unanswered, "
             f"{downstream} downstream requests held")
    env.check(upstream and downstream, "traffic did not reach the state under test")


async def short_reset(env, edges, first_access):
    """Hold i_rst_n low at exactly edges rising edges, with the fabric and the DRAM model reset alongside.

    The APB access first_access, (address, None) for a read or (address,
    value) for a write, starts its setup phase in the first cycle after the
    reset, as do an upstream write and read. Returns the first cycle after
    the reset, the APB access's (data, PSLVERR, wait states) and the two
    bursts.
    """
    dut = env.dut
    clock = env.clock
    bus = env.regs.apb.bus
    address, value = first_access
    async with env.regs.lock:
        # Start half a cycle after the APB master has dropped PSEL
        await RisingEdge(clock)
        await FallingEdge(clock)
        env.note(f"reset asserted for {edges} clock edge{'s' if edges > 1 else ''}")
        env.reset_signal.value = 0
        env.dram.hold_reset(True)
        env.master.hold_reset(True)
        env.enabled = False
        env.locked = False
        env.integrity_failure_expected = False
        for edge in range(edges):
            await RisingEdge(clock)
            await FallingEdge(clock)
            driven = [name for name in RESET_QUIET_OUTPUTS if _high(getattr(dut, name))]
            env.check(not driven, f"after reset edge {edge + 1}: {', '.join(driven)} high while i_rst_n is low")

        # Restart the scoreboard, and count the DRAM model's W beats from the reset on
        env.restart_model(env.config.key)
        env.dram.beats_accepted = env.dram.addresses_accepted

        # Release, with the first bursts and the APB setup phase driven for the next edge
        line = env.geometry.line_address(0, 1)
        bursts = (write_line(env, line, env.rng.randbytes(64), ident=FIRST_WRITE_ID),
                  read_line(env, line, ident=FIRST_READ_ID))
        env.reset_signal.value = 1
        env.dram.hold_reset(False)
        env.master.hold_reset(False)
        bus.paddr.value = address
        bus.pwrite.value = 0 if value is None else 1
        bus.pwdata.value = 0 if value is None else value
        bus.pstrb.value = 0xF
        bus.psel.value = 1
        bus.penable.value = 0
        released = env.cycle() + 1
        await RisingEdge(clock)
        bus.penable.value = 1
        waits = 0
        await RisingEdge(clock)
        while not int(bus.pready.value) and waits <= 16:
            waits += 1
            await RisingEdge(clock)
        data = int(bus.prdata.value)
        error = bool(int(bus.pslverr.value))
        bus.psel.value = 0
        bus.penable.value = 0
        bus.pwrite.value = 0
    env.note(f"reset released; APB {'read' if value is None else 'write'} at {address:#05x} from the first cycle: "
             f"{waits} wait states, PRDATA {data:#x}, PSLVERR {int(error)}")
    return released, (data, error, waits), bursts


async def check_after_reset(env, released, apb, bursts, pages):
    """What the specification gives after reset: the first accesses, every register and a quiet downstream port.

    pages is what DATA_PAGES should read after the first access.
    """
    data, error, waits = apb
    env.check(waits == APB_WAIT_STATES and not error,
              f"APB access from the first cycle after reset: {waits} wait states, PSLVERR {int(error)}")
    write_response = await env.master.finish_write(bursts[0])
    item = await env.master.finish_read(bursts[1])
    env.check(write_response == SLVERR and item is not None and item.response == SLVERR,
              f"bursts from the first cycle after reset got B {write_response} and R "
              f"{None if item is None else item.response}, expected SLVERR while disabled")
    env.check(not _high(env.dut.o_irq), "o_irq high after reset")

    # Registers at their reset values
    wrong = []
    expected_shape = (Geometry(0, pages, 0, 0, 0).levels, Geometry(0, pages, 0, 0, 0).tree_bytes)
    checks = RESET_VALUES + [("DATA_PAGES", reg.DATA_PAGES, pages), ("TREE_LEVELS", reg.TREE_LEVELS, expected_shape[0]),
                             ("TREE_BYTES_LO", reg.TREE_BYTES_LO, expected_shape[1] & 0xFFFFFFFF),
                             ("TREE_BYTES_HI", reg.TREE_BYTES_HI, expected_shape[1] >> 32)]
    for name, address, expected in checks:
        value = await env.regs.read(address)
        if value != expected:
            wrong.append(f"{name} {value:#x} (expected {expected:#x})")
    root = await env.regs.root()
    if any(root):
        wrong.append(f"{sum(1 for counter in root if counter)} root counters not zero")
    env.check(not wrong, "after reset: " + ", ".join(wrong))
    env.note(f"{len(checks)} registers and the root checked after reset, {len(wrong)} differ")

    # Nothing downstream without a command
    requests = env.dram.requests_since(released)
    env.check(not requests, f"{len(requests)} downstream requests after reset before any command, first {requests[:2]}")
    env.check(env.dram.outstanding == 0, f"DRAM model holds {env.dram.outstanding} requests after reset")


async def finish_checked(env, rng, bursts=200):
    """Checked traffic, FLUSH, the DRAM image and the error registers."""
    traffic = RandomTraffic(env, rng, range(env.geometry.pages), workers=TRAFFIC_WORKERS, kinds=NO_WRAP)
    await traffic.run(bursts)
    for page in range(0, env.geometry.pages, 5):
        await read(env, env.geometry.line_address(page, rng.randrange(64)), ident=0x20)
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()


def new_env(dut):
    """Environment with backpressure on both sides; the caller resets the engine."""
    env = Env(dut, EnvConfig(seed=SEED, latency=80, jitter=20, dn_accept_rate=DOWNSTREAM_RATE,
                             dn_response_rate=DOWNSTREAM_RATE))
    env.master = BurstMaster(env, ready_rate=UPSTREAM_READY_RATE, seed=SEED)
    return env


async def reset_in_traffic(dut, edges, first_write):
    """Bring-up away from every reset value, traffic under backpressure, a reset of edges edges, and bring-up again."""
    rng = random.Random(SEED * 61 + edges)
    env = new_env(dut)
    await env.reset()
    await configure(env, rng, 40, bypass=True, fail_lock=False)
    traffic = RandomTraffic(env, rng, range(env.geometry.pages), workers=TRAFFIC_WORKERS, kinds=NO_WRAP)
    await traffic.run(150)
    await check_configured(env)
    env.check(_high(dut.o_irq), "o_irq low before the reset with IRQ_EN bit 8 and command done bits set")

    traffic, running = start_traffic(env, rng)
    await env.cycles(rng.randrange(100, 400))
    check_in_flight(env)
    traffic.remaining = 0
    pages = rng.randrange(2, 64)
    first = (reg.DATA_PAGES, pages) if first_write else (reg.STATUS, None)
    released, apb, bursts = await short_reset(env, edges, first)
    await running
    env.note(f"{env.master.aborted} bursts aborted by the reset")
    if not first_write:
        env.check(apb[0] == reg.IDLE, f"STATUS read from the first cycle after reset is {apb[0]:#x}, expected IDLE only")
    await check_after_reset(env, released, apb, bursts, pages if first_write else RESET_PAGES)

    await configure(env, rng, pages if first_write else 40, bypass=False, fail_lock=True)
    await finish_checked(env, rng)
    check_failures(env, [])


@cocotb.test()
async def test_one_edge_reset_in_traffic(dut):
    """A reset of one clock edge in mid-traffic, after a bring-up away from every reset value, returns the engine to
    its reset state, and it comes up again and carries checked traffic."""
    await reset_in_traffic(dut, 1, first_write=True)


@cocotb.test()
async def test_two_edge_reset_in_traffic(dut):
    """The same with a reset of two clock edges."""
    await reset_in_traffic(dut, 2, first_write=False)


# Points of the resets of one edge, each with its own fixed seed
RESET_POINTS = (
    ("INIT", 11),
    ("KEY_LOAD", 23),
    ("FLUSH", 37),
    ("lockdown", 41),
    ("traffic", 53),
)


async def command_busy(env, command):
    status = await env.regs.command_status()
    busy = bool(status >> reg.COMMAND_STATUS_SHIFT[command] & reg.BUSY)
    env.check(busy, f"{reg.COMMAND_NAMES[command]} not busy at the reset, CMD_STATUS {status:#x}")


async def reach_point(env, rng, point):
    """Bring the engine to a reset point; returns the traffic to stop at the reset, or None."""
    if point == "INIT":
        await configure(env, rng, rng.randrange(400, 700), bypass=rng.random() < 0.5, fail_lock=True, enable=False)
        await check_configured(env)
        await env.regs.command(reg.KEY_LOAD)
        await env.regs.start(reg.INIT)
        await env.cycles(rng.randrange(20, 200))
        await command_busy(env, reg.INIT)
        return None
    if point == "KEY_LOAD":
        await configure(env, rng, rng.randrange(2, 64), bypass=rng.random() < 0.5, fail_lock=True, enable=False)
        await check_configured(env)
        await env.regs.start(reg.KEY_LOAD)
        await env.cycles(rng.randrange(0, 4))
        await command_busy(env, reg.KEY_LOAD)
        return None

    fail_lock = point == "lockdown" or rng.random() < 0.5
    await configure(env, rng, rng.randrange(16, 64), bypass=rng.random() < 0.5, fail_lock=fail_lock)
    geometry = env.geometry
    victim_page = rng.randrange(geometry.pages)
    others = [page for page in range(geometry.pages) if page != victim_page]
    victim = geometry.line_address(victim_page, rng.randrange(64))
    await write(env, victim, rng.randbytes(64), ident=0x21)
    await RandomTraffic(env, rng, others, workers=TRAFFIC_WORKERS, kinds=NO_WRAP).run(100)
    await check_configured(env)

    # Tamper with a line no other traffic touches, so that its read fails
    if point == "lockdown":
        env.dram.flip_bit(victim, rng.randrange(512))
        env.integrity_failure_expected = True
        traffic, running = start_traffic(env, rng, others)
        item = await read(env, victim, ident=0x22)
        env.check(item.response == SLVERR, f"tampered read got {item.response}, expected SLVERR")
        state = await env.regs.status()
        env.check(state & reg.LOCKDOWN, f"STATUS {state:#x} lacks LOCKDOWN after a data tag mismatch")
        env.locked = True
        await env.cycles(rng.randrange(10, 200))
        return traffic, running

    traffic, running = start_traffic(env, rng)
    await env.cycles(rng.randrange(100, 300))
    if point == "FLUSH":
        await env.regs.start(reg.FLUSH)
        await env.cycles(rng.randrange(0, 30))
        await command_busy(env, reg.FLUSH)
    check_in_flight(env)
    return traffic, running


@cocotb.test()
async def test_one_edge_resets_at_many_points(dut):
    """Resets of one clock edge during INIT, during KEY_LOAD, during FLUSH under traffic, during lockdown under
    traffic and in plain traffic each return the engine to its reset state, and it comes up again after the last."""
    env = new_env(dut)
    await env.reset()
    for number, (point, seed) in enumerate(RESET_POINTS):
        rng = random.Random(seed)
        env.note(f"reset point {number}: {point}, seed {seed}")
        running = await reach_point(env, rng, point)
        if running is not None:
            running[0].remaining = 0
        pages = rng.randrange(2, 64)
        first = (reg.DATA_PAGES, pages) if number % 2 else (reg.STATUS, None)
        released, apb, bursts = await short_reset(env, 1, first)
        if running is not None:
            await running[1]
        if not number % 2:
            env.check(apb[0] == reg.IDLE, f"STATUS read from the first cycle after reset is {apb[0]:#x}, "
                                          "expected IDLE only")
        await check_after_reset(env, released, apb, bursts, pages if number % 2 else RESET_PAGES)

    rng = random.Random(59)
    await configure(env, rng, 40, bypass=True, fail_lock=True)
    await finish_checked(env, rng)
    check_failures(env, [])
