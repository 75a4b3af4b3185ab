# Way reservations of dirty metadata sets

import os
import random

import cocotb
from cocotb.triggers import SimTimeoutError, with_timeout

from tb import Env, EnvConfig
from tb import regs as reg
from tb.env import build_parameters

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_LINES = 64
WAYS = 4
FULL_STROBE = (1 << LINE_BYTES) - 1

# Every upstream burst must be answered this many cycles after it is issued
WATCHDOG_CYCLES = 20000

# Directed trials: pages per set, traffic beside the set, and the reads that miss
TRIALS = 160
SET_PAGES = WAYS + 1
TRAFFIC_PAGES = 16
TRAFFIC_CYCLES = 300
IN_FLIGHT = 32
WRITE_SHARE = 0.8
PARTIAL_SHARE = 0.3
READ_ID = 40
SET_ID = 48

# Random traffic over many pages per set
RANDOM_PAGES = 1088
RANDOM_PHASES = 16
PHASE_OPERATIONS = 192
HOT_SETS = 4
HOT_SET_PAGES = 8
HOT_SHARE = 0.8
WRITE_CHANCE = 2 / 3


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


class Watchdog:
    """Upstream bursts that must be answered within WATCHDOG_CYCLES, and those that were not."""

    def __init__(self, env):
        self.env = env
        self.stops = []
        self.label = ""

    async def _run(self, burst, what):
        env = self.env
        issued = env.cycle()
        try:
            await with_timeout(burst, WATCHDOG_CYCLES * env.config.period_ns, "ns")
        except SimTimeoutError:
            busy = await env.regs.read(reg.CMD_BUSY)
            text = (f"{self.label}: {what} issued at cycle {issued} got no response within {WATCHDOG_CYCLES} cycles, "
                    f"{env.dram.outstanding} downstream requests outstanding, CMD_BUSY {busy:#x}")
            env.log.error("cycle %d: %s", env.cycle(), text)
            self.stops.append((self.label, issued, text))
            return False
        return True

    def first_stops(self):
        """The earliest unanswered burst of each label, since a stuck write holds up the bursts behind it."""
        first = {}
        for label, issued, text in self.stops:
            if label not in first or issued < first[label][0]:
                first[label] = (issued, text)
        return [text for _, text in sorted(first.values())]

    async def write(self, page, line, data, ident, strobe=None):
        strobes = None if strobe is None else [strobe]
        what = f"write of page {page:#x} line {line}"
        return await self._run(self.env.up.write(line_address(page, line), data, awid=ident, strobes=strobes), what)

    async def read(self, page, line, ident):
        what = f"read of page {page:#x} line {line}"
        return await self._run(self.env.up.read(line_address(page, line), LINE_BYTES, arid=ident), what)


class Trial:
    """One pass of the directed sequence on one set, with its latency, reads and traffic drawn from rng."""

    def __init__(self, index, rng, sets, target, traffic_sets):
        self.index = index
        self.target = target
        self.pages = [target + sets * way for way in range(SET_PAGES)]
        self.latency = rng.randint(10, 60)
        self.gaps = [rng.randrange(16) for _ in range(rng.choice((1, 2)))]
        others = [page for page in range(sets * SET_PAGES) if page % sets in traffic_sets]
        self.traffic_pages = rng.sample(others, TRAFFIC_PAGES)
        self.rng = random.Random(rng.getrandbits(32))

    def describe(self):
        return (f"trial {self.index} (set {self.target}, latency {self.latency}, "
                f"{len(self.gaps) + 1} reads {self.gaps} cycles apart)")


async def traffic_worker(watchdog, trial, ident, stop):
    """Single-beat bursts to the trial's other pages until stopped, one in flight."""
    rng = random.Random(trial.rng.getrandbits(32))
    while not stop:
        page = rng.choice(trial.traffic_pages)
        line = rng.randrange(PAGE_LINES)
        if rng.random() < WRITE_SHARE:
            strobe = partial_strobe(rng) if rng.random() < PARTIAL_SHARE else None
            answered = await watchdog.write(page, line, line_data(rng), ident, strobe)
        else:
            answered = await watchdog.read(page, line, ident)
        if not answered:
            return False
    return True


async def all_answered(tasks):
    answered = True
    for task in tasks:
        answered &= await task
    return answered


async def run_trial(env, watchdog, trial):
    """Dirty the set, miss on it beside other traffic, then write each way's page; False on a stop."""
    rng = trial.rng
    stops = len(watchdog.stops)
    written = []

    # Fill the set's four ways with dirty entries
    for page in trial.pages[:WAYS]:
        line = rng.randrange(PAGE_LINES)
        if not await watchdog.write(page, line, rng.randbytes(LINE_BYTES), SET_ID):
            return False
        written.append((page, line))

    # Start traffic to pages of other sets
    stop = []
    workers = [cocotb.start_soon(traffic_worker(watchdog, trial, ident, stop)) for ident in range(IN_FLIGHT)]
    await env.cycles(TRAFFIC_CYCLES)

    # Miss on the set's fifth page with reads close together
    missing = trial.pages[WAYS]
    reads = [cocotb.start_soon(watchdog.read(missing, rng.randrange(PAGE_LINES), READ_ID))]
    for number, gap in enumerate(trial.gaps, start=1):
        await env.cycles(gap)
        reads.append(cocotb.start_soon(watchdog.read(missing, rng.randrange(PAGE_LINES), READ_ID + number)))
    await all_answered(reads)

    # Stop the traffic and drain it
    stop.append(True)
    await all_answered(workers)
    if len(watchdog.stops) > stops:
        return False

    # Write each way's page once, one at a time
    for page in trial.pages[1:WAYS] + trial.pages[:1]:
        line = rng.randrange(PAGE_LINES)
        if not await watchdog.write(page, line, rng.randbytes(LINE_BYTES), SET_ID):
            return False
        written.append((page, line))

    # Read back what the set's pages hold
    reads = [cocotb.start_soon(watchdog.read(page, line, SET_ID + number))
             for number, (page, line) in enumerate(written)]
    return await all_answered(reads)


@cocotb.test()
async def test_reservation_after_last_miss(dut):
    """A dirty set's ways take writes again once the misses that reserved them have claimed a way."""
    rng = random.Random(SEED + 281)
    sets = set_count()
    round_trials = sets // 2
    env = Env(dut, EnvConfig(seed=SEED, page_count=sets * SET_PAGES, pool_count=512))
    watchdog = Watchdog(env)
    env.note(f"{TRIALS} trials over {sets} sets of {SET_PAGES} pages, up to {round_trials} to a bring-up, "
             f"watchdog {WATCHDOG_CYCLES} cycles")

    # Trials of one bring-up share no set, and their traffic keeps off every one of their sets
    left = 0
    started = env.cycle()
    for index in range(TRIALS):
        if left == 0:
            targets = rng.sample(range(sets), round_trials)
            traffic_sets = [number for number in range(sets) if number not in targets]
            left = round_trials
            await env.reset(neighbours=index > 0)
            await env.bring_up()
        trial = Trial(index, rng, sets, targets[round_trials - left], traffic_sets)
        watchdog.label = trial.describe()
        env.dram.latency = trial.latency
        trial_start = env.cycle()
        finished = await run_trial(env, watchdog, trial)
        env.note(f"{trial.describe()}: {'passed' if finished else 'STOPPED'} in {env.cycle() - trial_start} cycles")

        # Bring the block up again after a stop, since the stuck burst is never answered
        left = left - 1 if finished else 0

    stops = watchdog.first_stops()
    env.note(f"{TRIALS} trials in {env.cycle() - started} cycles, {len(stops)} stopped on an unanswered burst, "
             f"{env.up.writes_done} writes and {env.up.reads_done} reads answered")
    env.finish()
    assert not stops, f"{len(stops)} of {TRIALS} trials stopped. " + "; ".join(stops)


async def random_worker(watchdog, rng, pick_page, count, ident, touched):
    """Random single-beat bursts, two writes to every read, some of them partial."""
    for _ in range(count):
        page = pick_page(rng)
        line = rng.randrange(PAGE_LINES)
        touched[page] = watchdog.env.cycle()
        if rng.random() < WRITE_CHANCE:
            strobe = partial_strobe(rng) if rng.random() < PARTIAL_SHARE else None
            answered = await watchdog.write(page, line, line_data(rng), ident, strobe)
        else:
            answered = await watchdog.read(page, line, ident)
        if not answered:
            return False
    return True


async def rewrite_pages(watchdog, rng, pages, ident):
    for page in pages:
        if not await watchdog.write(page, rng.randrange(PAGE_LINES), line_data(rng), ident):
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
        watchdog.label = f"phase {phase} (hot sets {hot}, latency {env.dram.latency})"

        def pick_page(worker_rng):
            if worker_rng.random() < HOT_SHARE:
                return worker_rng.choice(hot_pages)
            return worker_rng.randrange(RANDOM_PAGES)

        # Run the phase's traffic
        started = env.cycle()
        touched = {}
        workers = [cocotb.start_soon(random_worker(watchdog, random.Random(rng.getrandbits(32)), pick_page,
                                                   PHASE_OPERATIONS // IN_FLIGHT, ident, touched))
                   for ident in range(IN_FLIGHT)]
        await all_answered(workers)
        env.note(f"{watchdog.label}: traffic finished in {env.cycle() - started} cycles")
        if watchdog.stops:
            break

        # Write every page of each hot set again, one at a time and the most recently used first
        writers = []
        for number, ident in zip(hot, range(SET_ID, SET_ID + HOT_SETS)):
            ranked = sorted((page for page in hot_pages if page % sets == number),
                            key=lambda page: touched.get(page, -1), reverse=True)
            writers.append(cocotb.start_soon(rewrite_pages(watchdog, random.Random(rng.getrandbits(32)),
                                                           ranked, ident)))
        if not await all_answered(writers):
            break
        env.note(f"{watchdog.label}: {len(hot_pages)} pages of the hot sets written again")

    if not watchdog.stops:
        await env.flush()
        await env.check_image()
    env.note(f"{env.up.writes_done} writes and {env.up.reads_done} reads answered, "
             f"{len(watchdog.stops)} unanswered")
    env.finish()
    assert not watchdog.stops, "; ".join(watchdog.first_stops())
