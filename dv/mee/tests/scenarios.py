# Shared steps of the engine's top-level tests

from model.bursts import INCR, lane_masks
from model.golden import FULL_STROBE, SLVERR
from tb import Env, EnvConfig
from tb import regs as reg
from tb.bursts import BurstMaster
from tb.env import build_parameters, test_seed

SEED = test_seed()


def random_line(rng):
    return rng.randbytes(64)


def random_strobe(rng):
    """A strobe with some lanes clear, never all or none."""
    while True:
        strobe = rng.getrandbits(64) & rng.getrandbits(64)
        if strobe not in (0, FULL_STROBE):
            return strobe


async def started_env(dut, check_init=True, master=True, **settings):
    """Reset the engine, bring it up and give it a burst master."""
    settings.setdefault("seed", SEED)
    env = Env(dut, EnvConfig(**settings))
    await env.reset()
    env.note(f"bringing up {env.geometry.pages} pages, T = {env.geometry.levels}, "
             f"build {build_parameters()}")
    await env.bring_up(check_init=check_init)
    if master:
        env.master = BurstMaster(env, seed=env.config.seed)
    return env


def write_line(env, address, data, strobe=FULL_STROBE, ident=0, hold_data=False):
    """Start a one-beat write; await env.master.finish_write() on what it returns."""
    return env.master.start_write(address, 6, 1, INCR, [data], [strobe], ident=ident, hold_data=hold_data)


def read_line(env, address, ident=0):
    return env.master.start_read(address - address % 64, 6, 1, INCR, ident=ident)


async def write(env, address, data, strobe=FULL_STROBE, ident=0):
    return await env.master.finish_write(write_line(env, address, data, strobe, ident))


async def read(env, address, ident=0):
    """Read one line; returns the finished burst."""
    return await env.master.finish_read(read_line(env, address, ident))


async def write_burst(env, address, size, beats, burst, rng, ident=0, strobe_rate=1.0):
    data = [random_line(rng) for _ in range(beats)]
    strobes = []
    for mask in lane_masks(address, size, beats, burst):
        if strobe_rate < 1.0:
            mask &= rng.getrandbits(64) | (rng.getrandbits(64) if strobe_rate > 0.5 else 0)
        strobes.append(mask)
    return await env.master.write(address, size, beats, burst, data, strobes, ident=ident)


def sweep_lines(env, pages):
    """One line of each page, taking the eight tag blocks of a page in turn so that every cache set is reached."""
    return [env.geometry.line_address(page, 8 * (index % 8)) for index, page in enumerate(pages)]


async def sweep(env, pages, ident_base=0x40, batch=128, latency=8):
    """Write and then read one line of each page, which replaces entries of both caches.

    A line whose counter is (0, 0) needs no tag, so the lines are written
    first to make their reads use the tag cache. The DRAM model answers the
    sweep at a short latency, because the sweep only prepares the test and its
    thousands of fills would otherwise take most of the run.
    """
    lines = sweep_lines(env, pages)
    env.note(f"sweeping the caches with writes and reads of {len(lines)} lines")
    kept = env.dram.latency
    env.dram.latency = latency
    for first in range(0, len(lines), batch):
        writes = [write_line(env, address, env.rng.randbytes(64), ident=ident_base + index % 32)
                  for index, address in enumerate(lines[first:first + batch])]
        for item in writes:
            await env.master.finish_write(item)
    for first in range(0, len(lines), batch):
        reads = [read_line(env, address, ident_base + index % 32)
                 for index, address in enumerate(lines[first:first + batch])]
        for item in reads:
            await env.master.finish_read(item)
    env.dram.latency = kept


def sweep_size():
    """Distinct pages that are sure to replace every entry of both caches: four times the larger cache."""
    build = build_parameters()
    return 4 * max(build["CTR_ENTRIES"], build["TAG_ENTRIES"])


async def expect_integrity_failure(env, address, bits, error_addresses, fail_lock=None, ident=0x11):
    """Read a tampered line: SLVERR with zero data, the error registers, and lockdown as FAIL_LOCK says."""
    fail_lock = env.fail_lock if fail_lock is None else fail_lock
    env.integrity_failure_expected = True
    item = await read(env, address, ident)
    env.integrity_failure_expected = False
    env.check(item.response == SLVERR, f"tampered read at {address:#x} got response {item.response}, expected SLVERR")
    env.check(not any(item.read_data[0]), f"tampered read at {address:#x} returned data that is not zero")
    status, error_address, count = await env.regs.error_registers()
    env.note(f"ERR_STATUS {status:#x}, ERR_ADDR {error_address:#x}, ERR_COUNT {count}")
    env.check(status & bits, f"ERR_STATUS {status:#x} lacks bits {bits:#x}")
    env.check(error_address in error_addresses,
              f"ERR_ADDR {error_address:#x} is not one of {[hex(a) for a in error_addresses]}")
    env.check(count >= 1, f"ERR_COUNT is {count} after an integrity failure")
    state = await env.regs.status()
    locked = bool(state & reg.LOCKDOWN)
    env.check(locked == fail_lock, f"STATUS.LOCKDOWN is {int(locked)} with FAIL_LOCK {int(fail_lock)}")
    env.locked = locked
    if locked:
        await check_locked(env, item.first_beat_cycle + 2)
    return item


async def check_locked(env, since):
    """After lockdown every access gets SLVERR and no new AW leaves the engine.

    The failing read's R beat leaves no earlier than the lockdown, and an AW
    already presented then may still be taken at the next edge, so writes are
    counted from two cycles after that beat.
    """
    env.note("checking lockdown")
    other = env.geometry.line_address(0, 5)
    response = await write(env, other, bytes(64))
    env.check(response == SLVERR, f"write after lockdown got {response}, expected SLVERR")
    item = await read(env, other)
    env.check(item.response == SLVERR, f"read after lockdown got {item.response}, expected SLVERR")
    writes = env.dram.requests_since(since, "write")
    env.check(not writes, f"{len(writes)} downstream writes after lockdown, first {writes[:2]}")


def subtree_pages(geometry, level, index):
    """Pages under node index of a level."""
    span = 8 ** level
    return range(index * span, min((index + 1) * span, geometry.pages))


def pages_outside(geometry, page, count, level=None):
    """count pages outside the subtree of page's node at level (default the top level), spread evenly."""
    level = geometry.levels if level is None else level
    inside = subtree_pages(geometry, level, page >> (3 * level))
    outside = geometry.pages - len(inside)
    count = min(count, outside)
    chosen = []
    for index in range(count):
        candidate = index * outside // count
        if candidate >= inside.start:
            candidate += len(inside)
        chosen.append(candidate)
    return chosen


def check_failures(env, failures):
    for text in failures:
        env.fault(text)
    env.finish()
