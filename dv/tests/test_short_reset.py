# Reset of one clock edge

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from model.bursts import INCR
from model.flatmem import SLVERR
from tb import Env, EnvConfig
from tb import regs as reg
from tb.bursts import BurstMaster, random_beats
from tb.env import RESET_QUIET_OUTPUTS
from test_reset import (DownstreamActivity, _high, check_quiet_after_reset, first_access_issuer,
                        first_cycle_after_reset, quiet_cycles, random_job)

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
STRAY_WRITE_ID = 0x55
BASE_SLOT = 3

# Registers moved away from their reset values before the reset of one edge: name, address, value written
MOVED_REGISTERS = [
    ("MIG_SHARE", reg.MIG_SHARE, 5),
    ("HOT_THRESHOLD", reg.HOT_THRESHOLD, 100),
    ("COLD_THRESHOLD", reg.COLD_THRESHOLD, 7),
    ("DEAD_THRESHOLD", reg.DEAD_THRESHOLD, 80),
    ("INIT_FIRST", reg.INIT_FIRST, 2),
    ("WALK_FIRST", reg.WALK_FIRST, 3),
    ("WALK_COUNT", reg.WALK_COUNT, 5),
    ("PAGE_OP_PAGE", reg.PAGE_OP_PAGE, 6),
    ("PAGE_OP_KIND", reg.PAGE_OP_KIND, reg.OP_REPACK),
    ("IRQ_ENABLE", reg.IRQ_ENABLE, 0x7),
]

COUNTER_NAMES = ["RD_LINES", "WR_LINES", "META_HIT", "META_MISS", "GROW", "UNPACK", "PACK", "REPACK",
                 "FREE_CHUNKS", "POOL_CHUNKS", "RING_HEAD", "RING_TAIL", "DN_DROPPED"]

# Register values after reset; STATUS is read in the first cycle after it, and RD_LINES and WR_LINES may count the
# beats refused after it, so those are left out here
RESET_VALUES = [
    ("ID", reg.ID, reg.ID_VALUE),
    ("VERSION", reg.VERSION, reg.VERSION_VALUE),
    ("CTRL", reg.CTRL, 0),
    ("META_BASE_LO", reg.META_BASE_LO, 0),
    ("META_BASE_HI", reg.META_BASE_HI, 0),
    ("RING_BASE_LO", reg.RING_BASE_LO, 0),
    ("RING_BASE_HI", reg.RING_BASE_HI, 0),
    ("RING_ENTRIES", reg.RING_ENTRIES, 0),
    ("PAGE_COUNT", reg.PAGE_COUNT, 0),
    ("RESERVE", reg.RESERVE, 8),
    ("MIG_SHARE", reg.MIG_SHARE, 2),
    ("HOT_THRESHOLD", reg.HOT_THRESHOLD, 64),
    ("COLD_THRESHOLD", reg.COLD_THRESHOLD, 4),
    ("DEAD_THRESHOLD", reg.DEAD_THRESHOLD, 64),
    ("CMD_BUSY", reg.CMD_BUSY, 0),
    ("CMD_DONE", reg.CMD_DONE, 0),
    ("CMD_ERROR", reg.CMD_ERROR, 0),
    ("INIT_FIRST", reg.INIT_FIRST, 0),
    ("INIT_COUNT", reg.INIT_COUNT, 0),
    ("POOL_BASE", reg.POOL_BASE, 0),
    ("POOL_COUNT", reg.POOL_COUNT, 0),
    ("WALK_FIRST", reg.WALK_FIRST, 0),
    ("WALK_COUNT", reg.WALK_COUNT, 0),
    ("PAGE_OP_PAGE", reg.PAGE_OP_PAGE, 0),
    ("PAGE_OP_KIND", reg.PAGE_OP_KIND, 0),
    ("BASE_INDEX", reg.BASE_INDEX, 0),
    ("ERR_STATUS", reg.ERR_STATUS, 0),
    ("ERR_ADDR_LO", reg.ERR_ADDR_LO, 0),
    ("ERR_ADDR_HI", reg.ERR_ADDR_HI, 0),
    ("ERR_COUNT", reg.ERR_COUNT, 0),
    ("IRQ_ENABLE", reg.IRQ_ENABLE, 0),
    ("IRQ_STATUS", reg.IRQ_STATUS, 0x8),
] + [(f"BASE_DATA{word}", reg.BASE_DATA + 4 * word, 0) for word in range(16)] \
  + [(name, reg.COUNTERS + 4 * index, 0) for index, name in enumerate(COUNTER_NAMES) if index >= reg.META_HIT] \
  + [(f"{kind} region {region} word {word}", base + 16 * region + 4 * word, 0)
     for kind, base in (("shadow", reg.SHADOW_REGIONS), ("active", reg.ACTIVE_REGIONS))
     for region in range(8) for word in range(4)]

# Registers that the bring-up, the moves above, REGION_COMMIT, the traffic and an unmatched B leave away from reset
MOVED_BEFORE_RESET = [
    "CTRL", "META_BASE_LO", "META_BASE_HI", "RING_BASE_LO", "RING_BASE_HI", "RING_ENTRIES", "PAGE_COUNT",
    "RESERVE", "CMD_DONE", "INIT_COUNT", "POOL_BASE", "POOL_COUNT", "BASE_INDEX", "ERR_STATUS", "ERR_COUNT",
    "IRQ_STATUS", "META_HIT", "FREE_CHUNKS", "POOL_CHUNKS", "DN_DROPPED", "BASE_DATA0", "shadow region 0 word 1",
    "active region 0 word 1", "active region 1 word 2",
] + [name for name, _, _ in MOVED_REGISTERS]

RESET_STATUS = reg.STATUS_POOL_LOW | reg.STATUS_QUIET


@cocotb.test()
async def test_one_edge_reset(dut):
    """Reset of exactly one clock edge in mid-traffic, with the configuration away from its reset values and neighbours
    reset alongside: the block is quiet in the reset cycle, every port accepts in the first cycle after it, every
    register reads its reset value, the downstream port stays quiet, and the block comes up again."""
    rng = random.Random(SEED + 3)
    quiet = quiet_cycles(dut)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, latency=300, jitter=100, reserve=12,
                             meta_base=0x3_0010_0000, ring_base=0x2_0020_0000))
    port = BurstMaster(env, seed=SEED)
    activity = DownstreamActivity(env)
    await env.reset(neighbours=True)
    await env.bring_up()
    failures = []
    pages = list(range(16))
    idents = list(range(8))

    # Move the configuration away from its reset values: thresholds, command registers, a base line, two regions
    env.note("moving every register away from its reset value")
    for name, address, value in MOVED_REGISTERS:
        await env.regs.write(address, value)
    base_line = bytes(rng.randrange(256) for _ in range(LINE_BYTES))
    await env.base_load(BASE_SLOT, base_line)
    await env.regs.write_region(0, 0, 8, reg.MODE_COMPRESSED, BASE_SLOT, True)
    await env.regs.write_region(1, 8, 4, reg.MODE_ADAPTIVE)
    await env.regs.command(reg.REGION_COMMIT)

    # Data and flushed metadata from before the reset, then an unmatched B for ERR_STATUS and DN_DROPPED
    for page in pages:
        data, strobes = random_beats(rng, page * PAGE_BYTES, 6, 4, INCR, strobe_rate=1.0)
        await port.write(page * PAGE_BYTES, 6, 4, INCR, data, strobes)
    await env.flush()
    env.dram.send_stray("write", STRAY_WRITE_ID)
    await env.cycles(20)
    before = {name: (await env.regs.read(address), value) for name, address, value in RESET_VALUES}
    unmoved = [name for name in MOVED_BEFORE_RESET if before[name][0] == before[name][1]]
    moved = sum(1 for value, reset_value in before.values() if value != reset_value)
    env.note(f"before the reset: CTRL {before['CTRL'][0]:#x}, ERR_STATUS {before['ERR_STATUS'][0]:#x}, "
             f"{moved} of {len(RESET_VALUES)} registers away from their reset values")
    if unmoved:
        failures.append(f"registers at their reset values before the reset: {', '.join(unmoved)}")
    if not env.irq():
        failures.append("o_irq low before the reset with IRQ_ENABLE set and command bits set")

    # Traffic, with reads held downstream at the reset
    tasks = [cocotb.start_soon(random_job(port, rng, pages, idents[index % len(idents)])) for index in range(64)]
    for _ in range(2000):
        await RisingEdge(env.clock)
        if env.dram.reads.outstanding >= 4:
            break
    await env.cycles(rng.randrange(1, 20))
    held = (env.dram.reads.outstanding, env.dram.writes.outstanding,
            sum(len(queue) for queue in port.writes.values()) + sum(len(queue) for queue in port.reads.values()))
    env.note(f"at the reset: downstream reads held {held[0]}, writes held {held[1]}, upstream bursts open {held[2]}")
    if not held[0] or not held[2]:
        failures.append(f"traffic did not reach the state under test: {held}")

    # Reset for one edge; the first accesses after it go out in its first cycle
    first = {}

    issue_first_accesses = first_access_issuer(dut, port, rng, idents, reg.STATUS, first)

    await RisingEdge(env.clock)
    reset_task = cocotb.start_soon(env.reset(cycles=1, neighbours=True, before_release=issue_first_accesses))
    await FallingEdge(env.clock)
    driven = [name for name in RESET_QUIET_OUTPUTS if _high(getattr(dut, name))]
    env.note(f"in the reset cycle: i_rst_n {dut.i_rst_n.value}, ready and valid outputs high: {driven or 'none'}")
    if driven:
        failures.append(f"high while i_rst_n is low: {', '.join(driven)}")
    await RisingEdge(dut.i_rst_n)
    released = env.cycle()
    activity.counting = True

    # First cycle: APB setup phase of a STATUS read, upstream AW, W and AR valid, a response on each downstream channel
    pready, status = await first_cycle_after_reset(env, dut, failures)
    await reset_task
    env.note(f"APB read of STATUS started in the first cycle: PREADY in its access phase {int(pready)}, "
             f"PRDATA {status}")
    if not pready or status != RESET_STATUS:
        failures.append(f"APB read of STATUS started in the first cycle after reset: PREADY {int(pready)}, "
                        f"PRDATA {status}, expected {RESET_STATUS:#x}")

    write_response = await port.finish_write(first["write"])
    read_item = await port.finish_read(first["read"])
    write_item = first["write"][1]
    for what, cycle in (("AW", write_item.address_cycle), ("W", write_item.data_cycle), ("AR", read_item.address_cycle)):
        if cycle - released != 1:
            failures.append(f"upstream {what} driven from the first cycle after reset was taken in cycle {cycle - released}")
    if write_response != SLVERR or read_item.response != SLVERR:
        failures.append(f"first accesses while disabled got B {write_response} and R {read_item.response}")
    results = [await task for task in tasks]
    env.note(f"{port.aborted} bursts aborted by the reset, "
             f"{sum(1 for result in results if result is not None)} of {len(tasks)} answered before it")
    if env.irq():
        failures.append("o_irq high after reset")

    # Every register at its reset value
    wrong = []
    for name, address, value in RESET_VALUES:
        read_value = await env.regs.read(address)
        if read_value != value:
            wrong.append(f"{name} {read_value:#x} (reset value {value:#x})")
    env.note(f"{len(RESET_VALUES)} registers read after reset, {len(wrong)} differ from their reset values")
    if wrong:
        failures.append("after reset: " + ", ".join(wrong))

    # Quiet period, then no downstream request until firmware starts INIT
    await check_quiet_after_reset(env, activity, released, quiet, failures)

    # Bring the block up again and run checked traffic
    await env.bring_up()
    for page in pages:
        await port.read(page * PAGE_BYTES, 6, 4, INCR, ident=idents[page % len(idents)])
    for _ in range(3):
        jobs = [cocotb.start_soon(random_job(port, rng, pages, idents[index % len(idents)])) for index in range(48)]
        for job in jobs:
            await job
    activity.counting = False
    if activity.handshakes["aw"] != activity.handshakes["w last"]:
        failures.append(f"downstream AW and W bursts differ since the reset: {activity.handshakes}")
    dropped = await env.regs.counter(reg.DN_DROPPED)
    status = await env.regs.read(reg.ERR_STATUS)
    env.note(f"DN_DROPPED {dropped}, ERR_STATUS {status:#x}")
    if dropped or status:
        failures.append(f"responses from before the reset reached the block: DN_DROPPED {dropped}, "
                        f"ERR_STATUS {status:#x}")
    await env.flush()
    await env.check_image()
    env.finish()
    assert not failures, "; ".join(failures)
