# Way reservations of dirty metadata sets

import os
import random

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

from tb import Env, EnvConfig
from tb import regs as reg
from tb.env import DEFAULT_PARAMETERS, build_parameters

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_LINES = 64
WAYS = 4
FULL_STROBE = (1 << LINE_BYTES) - 1

# Every upstream burst must be answered this many cycles after it is issued
WATCHDOG_CYCLES = 20000

# Directed trials: sets run side by side, traffic beside them, and the spread of the reads that miss
TRIALS = 64
GROUP_SETS = 8
SET_PAGES = WAYS + 1
TRAFFIC_PAGES = 16
TRAFFIC_CYCLES = 300
READ_DELAY = 64
IN_FLIGHT = 32
WRITE_SHARE = 0.8
PARTIAL_SHARE = 0.3
READ_ID = 64
SET_ID = 128

# Random traffic over many pages per set
RANDOM_PAGES = 1088
RANDOM_PHASES = 16
PHASE_OPERATIONS = 192
HOT_SETS = 4
HOT_SET_PAGES = 8
HOT_SHARE = 0.8
WRITE_CHANCE = 2 / 3

# Thrashed sets: the report's four first, taken modulo the set count, then the rest in rounds
THRASH_SETS = (42, 114, 81, 57)
THRASH_ROUNDS = 8
THRASH_PAGES = 8
PAGE_WRITES = 4
THRASH_LATENCY = 16
BACKGROUND_WORKERS = 8
FILL_WINDOW = 2000


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def set_count():
    return build_parameters()["META_ENTRIES"] // WAYS


def line_data(rng):
    """A line that is random, sparse or one repeated value, so pages pack to different sizes."""
    draw = rng.random()
    if draw < 0.5:
        return rng.randbytes(LINE_BYTES)
    if draw < 0.75:
        data = bytearray(LINE_BYTES)
        for _ in range(rng.randrange(1, 6)):
            data[rng.randrange(LINE_BYTES)] = rng.randrange(1, 256)
        return bytes(data)
    return rng.randbytes(8) * (LINE_BYTES // 8)


def partial_strobe(rng):
    """A lane mask with at least one lane set and at least one clear."""
    strobe = rng.getrandbits(LINE_BYTES) | 1 << rng.randrange(LINE_BYTES)
    if strobe == FULL_STROBE:
        strobe ^= 1 << rng.randrange(LINE_BYTES)
    return strobe


def pooled_config(pages, **options):
    """Bring-up with a pool that holds every page at eight chunks beside the reserve and two page operations."""
    chunks = pages * 8 + 64
    ring = -(-chunks // 1024) * 1024
    return EnvConfig(seed=SEED, page_count=pages, pool_count=chunks, ring_entries=ring, **options)


class Watchdog:
    """Upstream bursts that must be answered within WATCHDOG_CYCLES, and those that were not."""

    def __init__(self, env):
        self.env = env
        self.stops = []
        self.longest = 0

    async def _run(self, burst, label, what, results=None):
        env = self.env
        issued = env.cycle()
        try:
            result = await with_timeout(burst, WATCHDOG_CYCLES * env.config.period_ns, "ns")
        except SimTimeoutError:
            busy = await env.regs.read(reg.CMD_BUSY)
            text = (f"{label}: {what} issued at cycle {issued} got no response within {WATCHDOG_CYCLES} cycles, "
                    f"{env.dram.outstanding} downstream requests outstanding, CMD_BUSY {busy:#x}")
            env.log.error("cycle %d: %s", env.cycle(), text)
            self.stops.append((issued, text))
            return False
        self.longest = max(self.longest, env.cycle() - issued)
        if results is not None:
            results.append(result)
        return True

    def first_stop(self, since=0):
        """The earliest unanswered burst from an index of stops on, since a stuck write holds up later bursts."""
        return min(self.stops[since:], default=(0, None))[1]

    async def write(self, label, page, line, data, ident, strobe=None):
        strobes = None if strobe is None else [strobe]
        what = f"write of page {page:#x} line {line}"
        return await self._run(self.env.up.write(line_address(page, line), data, awid=ident, strobes=strobes),
                               label, what)

    async def read(self, label, page, line, ident, results=None):
        """A checked read; results, when given, receives its response and data."""
        what = f"read of page {page:#x} line {line}"
        return await self._run(self.env.up.read(line_address(page, line), LINE_BYTES, arid=ident), label, what,
                               results)


async def all_answered(tasks):
    answered = True
    for task in tasks:
        answered &= await task
    return answered


class SetTrial:
    """The sequence on one set: its pages, when its reads start and how far apart they are."""

    def __init__(self, label, rng, sets, target, number):
        self.label = label
        self.target = target
        self.number = number
        self.pages = [target + sets * way for way in range(SET_PAGES)]
        self.delay = rng.randrange(READ_DELAY)
        self.gaps = [rng.randrange(16) for _ in range(rng.choice((1, 2)))]
        self.rng = random.Random(rng.getrandbits(32))
        self.written = []

    async def fill(self, watchdog):
        """Write a full line of each of the first four pages, one at a time."""
        for page in self.pages[:WAYS]:
            if not await self.write(watchdog, page):
                return False
        return True

    async def miss(self, env, watchdog):
        """Read lines of the fifth page, the reads a few cycles apart."""
        missing = self.pages[WAYS]
        ident = READ_ID + 4 * self.number
        await env.cycles(self.delay)
        reads = [cocotb.start_soon(watchdog.read(self.label, missing, self.rng.randrange(PAGE_LINES), ident))]
        for gap in self.gaps:
            await env.cycles(gap)
            ident += 1
            reads.append(cocotb.start_soon(watchdog.read(self.label, missing, self.rng.randrange(PAGE_LINES), ident)))
        return await all_answered(reads)

    async def rewrite(self, watchdog):
        """Write each of the four pages once more, one at a time, then read back every line written."""
        for page in self.pages[1:WAYS] + self.pages[:1]:
            if not await self.write(watchdog, page):
                return False
        ident = SET_ID + GROUP_SETS + 8 * self.number
        reads = [cocotb.start_soon(watchdog.read(self.label, page, line, ident + index))
                 for index, (page, line) in enumerate(self.written)]
        return await all_answered(reads)

    async def write(self, watchdog, page):
        line = self.rng.randrange(PAGE_LINES)
        self.written.append((page, line))
        return await watchdog.write(self.label, page, line, self.rng.randbytes(LINE_BYTES), SET_ID + self.number)


class Trial:
    """Sets that run the sequence side by side under one downstream latency, and the traffic beside them."""

    def __init__(self, index, rng, sets, targets, traffic_sets):
        self.index = index
        self.latency = rng.randint(10, 60)
        self.sets = [SetTrial(f"trial {index} set {target} (latency {self.latency})", rng, sets, target, number)
                     for number, target in enumerate(targets)]
        others = [page for page in range(sets * SET_PAGES) if page % sets in traffic_sets]
        self.traffic_pages = rng.sample(others, TRAFFIC_PAGES)
        self.rng = random.Random(rng.getrandbits(32))

    def describe(self):
        return f"trial {self.index} (latency {self.latency}, sets {[one.target for one in self.sets]})"

    async def traffic(self, watchdog, ident, stop):
        """Single-beat bursts to the other pages until stopped, one in flight."""
        rng = random.Random(self.rng.getrandbits(32))
        label = f"trial {self.index} traffic (latency {self.latency})"
        while not stop:
            if not await random_access(watchdog, label, rng, rng.choice(self.traffic_pages), ident, WRITE_SHARE):
                return False
        return True

    async def run(self, env, watchdog):
        """Dirty every set, miss on each beside other traffic, then write each way's page; False on a stop."""
        if not await all_answered([cocotb.start_soon(one.fill(watchdog)) for one in self.sets]):
            return False

        # Start traffic to pages of other sets
        stop = []
        workers = [cocotb.start_soon(self.traffic(watchdog, ident, stop)) for ident in range(IN_FLIGHT)]
        await env.cycles(TRAFFIC_CYCLES)

        # Miss on each set's fifth page, then stop the traffic and drain it
        answered = await all_answered([cocotb.start_soon(one.miss(env, watchdog)) for one in self.sets])
        stop.append(True)
        if not await all_answered(workers) or not answered:
            return False

        return await all_answered([cocotb.start_soon(one.rewrite(watchdog)) for one in self.sets])


@cocotb.test()
async def test_reservation_after_last_miss(dut):
    """A dirty set's ways take writes again once the misses that reserved them have claimed a way."""
    rng = random.Random(SEED + 281)
    sets = set_count()
    round_sets = sets // 2
    env = Env(dut, pooled_config(sets * SET_PAGES))
    watchdog = Watchdog(env)
    env.note(f"{TRIALS} trials of {GROUP_SETS} sets out of {sets} sets of {SET_PAGES} pages, "
             f"watchdog {WATCHDOG_CYCLES} cycles")

    # Sets of one bring-up are used once, and the traffic keeps off all of them
    targets = []
    stopped = []
    started = env.cycle()
    for index in range(TRIALS):
        fresh = not targets
        if fresh:
            targets = rng.sample(range(sets), round_sets)
            traffic_sets = [number for number in range(sets) if number not in targets]
        trial = Trial(index, rng, sets, targets[:GROUP_SETS], traffic_sets)
        targets = targets[GROUP_SETS:]
        env.dram.latency = trial.latency
        if fresh:
            await env.reset(neighbours=index > 0)
            await env.bring_up()
        trial_start = env.cycle()
        stops = len(watchdog.stops)
        if await trial.run(env, watchdog):
            env.note(f"{trial.describe()}: passed in {env.cycle() - trial_start} cycles")
            continue

        # Bring the block up again after a stop, since the stuck burst is never answered
        stopped.append(watchdog.first_stop(stops))
        env.note(f"{trial.describe()}: STOPPED, first at {stopped[-1]}")
        targets = []

    env.note(f"{TRIALS} trials in {env.cycle() - started} cycles, {len(stopped)} stopped on an unanswered burst, "
             f"{env.up.writes_done} writes and {env.up.reads_done} reads answered")
    env.finish()
    assert not stopped, f"{len(stopped)} of {TRIALS} trials stopped. " + "; ".join(stopped)


async def random_access(watchdog, label, rng, page, ident, write_share):
    """One single-beat read or write of a random line of the page, some writes partial; False on a stop."""
    line = rng.randrange(PAGE_LINES)
    if rng.random() < write_share:
        strobe = partial_strobe(rng) if rng.random() < PARTIAL_SHARE else None
        return await watchdog.write(label, page, line, line_data(rng), ident, strobe)
    return await watchdog.read(label, page, line, ident)


async def random_worker(watchdog, label, rng, pick_page, count, ident, touched):
    """Random single-beat bursts, two writes to every read, some of them partial."""
    for _ in range(count):
        page = pick_page(rng)
        touched[page] = watchdog.env.cycle()
        if not await random_access(watchdog, label, rng, page, ident, WRITE_CHANCE):
            return False
    return True


async def rewrite_pages(watchdog, label, rng, pages, ident):
    for page in pages:
        if not await watchdog.write(label, page, rng.randrange(PAGE_LINES), line_data(rng), ident):
            return False
    return True


@cocotb.test()
async def test_random_dirty_sets(dut):
    """Random traffic over 1,088 pages whose hot sets move, each hot set written again once its misses stop."""
    rng = random.Random(SEED + 282)
    sets = set_count()
    env = Env(dut, EnvConfig(seed=SEED, page_count=RANDOM_PAGES, ring_entries=4096, pool_count=4096))
    watchdog = Watchdog(env)
    await env.reset()
    await env.bring_up()
    env.note(f"{RANDOM_PHASES} phases of {PHASE_OPERATIONS} bursts on {IN_FLIGHT} workers, "
             f"{RANDOM_PAGES} pages in {sets} sets, watchdog {WATCHDOG_CYCLES} cycles")

    for phase in range(RANDOM_PHASES):
        hot = rng.sample(range(sets), HOT_SETS)
        hot_pages = [page for number in hot
                     for page in rng.sample(range(number, RANDOM_PAGES, sets), HOT_SET_PAGES)]
        env.dram.latency = rng.randint(10, 60)
        label = f"phase {phase} (hot sets {hot}, latency {env.dram.latency})"

        def pick_page(worker_rng):
            if worker_rng.random() < HOT_SHARE:
                return worker_rng.choice(hot_pages)
            return worker_rng.randrange(RANDOM_PAGES)

        # Run the phase's traffic
        started = env.cycle()
        touched = {}
        workers = [cocotb.start_soon(random_worker(watchdog, label, random.Random(rng.getrandbits(32)), pick_page,
                                                   PHASE_OPERATIONS // IN_FLIGHT, ident, touched))
                   for ident in range(IN_FLIGHT)]
        if not await all_answered(workers):
            break
        env.note(f"{label}: traffic finished in {env.cycle() - started} cycles")

        # Write every page of each hot set again, one at a time and the most recently used first
        writers = []
        for number, ident in zip(hot, range(SET_ID, SET_ID + HOT_SETS)):
            ranked = sorted((page for page in hot_pages if page % sets == number),
                            key=lambda page: touched.get(page, -1), reverse=True)
            writers.append(cocotb.start_soon(rewrite_pages(watchdog, label, random.Random(rng.getrandbits(32)),
                                                           ranked, ident)))
        if not await all_answered(writers):
            break
        env.note(f"{label}: {len(hot_pages)} pages of the hot sets written again")

    stop = watchdog.first_stop()
    if stop is None:
        await env.flush()
        await env.check_image()
    env.note(f"{env.up.writes_done} writes and {env.up.reads_done} reads answered, "
             f"{len(watchdog.stops)} unanswered")
    env.finish()
    assert stop is None, stop


async def read_and_compare(watchdog, label, page, line, ident, expected):
    """A read that must return OKAY and the expected line; False when it is not answered in time."""
    results = []
    if not await watchdog.read(label, page, line, ident, results):
        return False
    response, data = results[0]
    if response != 0 or data != expected:
        watchdog.env.fault(f"{label}: read of page {page:#x} line {line} got response {response} and {data.hex()}, "
                           f"last written {expected.hex()}")
    return True


async def background_traffic(watchdog, label, rng, pages, ident, stop):
    """Random single-beat bursts to other pages until stopped, two writes to every read."""
    while not stop:
        if not await random_access(watchdog, label, rng, rng.choice(pages), ident, WRITE_CHANCE):
            return False
    return True


def metadata_traffic(env, since, pages):
    """Fills of each of some pages' metadata entries from a downstream model cycle on, and their write-backs."""
    base = env.config.meta_base
    fills = {}
    write_backs = 0
    for _, kind, address, _ in env.dram.requests_since(since, low=base, high=base + 128 * env.config.page_count):
        page = (address - base) // 128
        if page not in pages:
            continue
        if kind == "read":
            fills[page] = fills.get(page, 0) + 1
        else:
            write_backs += 1
    return fills, write_backs


@cocotb.test()
async def test_set_thrash(dut):
    """Writes to eight pages of each of four metadata sets issued at once, then reads of every line.

    Every burst must be answered within WATCHDOG_CYCLES cycles of its issue.
    """
    rng = random.Random(SEED + 283)
    sets = set_count()
    pages = RANDOM_PAGES * sets // (DEFAULT_PARAMETERS["META_ENTRIES"] // WAYS)
    first = [number % sets for number in THRASH_SETS]
    order = first + rng.sample([number for number in range(sets) if number not in first], sets - len(first))
    round_sets = len(THRASH_SETS)
    env = Env(dut, pooled_config(pages, latency=THRASH_LATENCY))
    watchdog = Watchdog(env)
    await env.reset()
    await env.bring_up()
    env.note(f"{THRASH_ROUNDS} rounds of {PAGE_WRITES} writes to each of {THRASH_PAGES} pages of {round_sets} "
             f"sets out of {sets}, {pages} pages, downstream latency {THRASH_LATENCY}, "
             f"watchdog {WATCHDOG_CYCLES} cycles")

    for number in range(THRASH_ROUNDS):
        targets = order[number * round_sets:(number + 1) * round_sets]
        label = f"round {number} (sets {targets})"
        started = env.cycle()

        # Issue four writes to every page of the round in one cycle, each page on its own ID
        writes = []
        for index, target in enumerate(targets):
            for way in range(THRASH_PAGES):
                page = target + sets * way
                ident = index * THRASH_PAGES + way
                writes += [(page, line, line_data(rng), ident) for line in rng.sample(range(PAGE_LINES), PAGE_WRITES)]
        tasks = [cocotb.start_soon(watchdog.write(label, page, line, data, ident))
                 for page, line, data, ident in writes]

        # Keep traffic going to pages of other sets while the round runs
        others = [page for page in range(pages) if page % sets not in targets]
        finished = []
        traffic = [cocotb.start_soon(background_traffic(watchdog, label, random.Random(rng.getrandbits(32)), others,
                                                        round_sets * THRASH_PAGES + worker, finished))
                   for worker in range(BACKGROUND_WORKERS)]
        answered = await all_answered(tasks)
        written = env.cycle()

        # Read every line back, again all at once; no other burst writes these sets
        if answered:
            answered = await all_answered([
                cocotb.start_soon(read_and_compare(watchdog, label, page, line, ident, data))
                for page, line, data, ident in writes])
        finished.append(True)
        answered &= await all_answered(traffic)
        if not answered:
            break
        env.note(f"{label}: writes answered in {written - started} cycles, reads in "
                 f"{env.cycle() - written}, longest wait so far {watchdog.longest} cycles")

    # Show the metadata traffic of the stuck round's sets, else check the image
    stop = watchdog.first_stop()
    if stop is None:
        await env.flush()
        await env.check_image()
    else:
        for target in targets:
            fills, write_backs = metadata_traffic(env, env.dram.cycle - FILL_WINDOW,
                                                  {target + sets * way for way in range(THRASH_PAGES)})
            counts = ", ".join(f"{page:#x} {count}" for page, count in sorted(fills.items()))
            text = (f"set {target} had {sum(fills.values())} metadata fills ({counts}) and {write_backs} "
                    f"write-backs in the last {FILL_WINDOW} cycles")
            env.note(text)
            if fills:
                stop += f"; {text}"
    env.finish()
    assert stop is None, stop
