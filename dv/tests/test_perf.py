# Throughput and read latency targets

import os
import random

import cocotb
from cocotb.triggers import RisingEdge

from model import encoder
from model.flatmem import OKAY
from model.image import PACKED
from tb import Env, EnvConfig
from tb import regs as reg
from test_base import ClassTraffic, describe, read_entries
from test_encodings import base_differing, commit_regions, line_for_code, random_line
from test_latency import LatencyProbe, measure_read
from test_migration import Traffic, UpstreamMeter

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64

# Targets of the specification
THROUGHPUT_TARGET = 0.9
RAW_LATENCY_TARGET = 6
COMPRESSED_LATENCY_TARGET = 10

# Throughput run: pages, downstream model and measuring window
PAGES = 64
LATENCY = 80
ACCEPT_RATE = 0.9
RESPONSE_RATE = 0.9
WORKERS = 128
IDS = 64
WARM_UP = 2000
WINDOW = 6000

# Compressible classes only, so every page stays PACKED
COMPRESSIBLE = {"zero": 1, "repeat": 1, "delta": 4, "wide": 2}


class OfferMonitor:
    """Count cycles in which the testbench offers an AR or W beat, and how many of them the block takes."""

    def __init__(self, env):
        self.env = env
        self.counts = {"cycles": 0, "offered": 0, "ar offered": 0, "w offered": 0, "ar taken": 0, "w taken": 0}
        self.running = False
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(self.env.clock)
        counts = self.counts
        while True:
            await edge
            if not self.running:
                continue
            ar = _high(dut.i_up_arvalid)
            w = _high(dut.i_up_wvalid)
            counts["cycles"] += 1
            counts["offered"] += ar or w
            counts["ar offered"] += ar
            counts["w offered"] += w
            counts["ar taken"] += ar and _high(dut.o_up_arready)
            counts["w taken"] += w and _high(dut.o_up_wready)

    def summary(self):
        counts = self.counts
        cycles = max(counts["cycles"], 1)
        return (f"AR valid on {counts['ar offered'] / cycles:.3f} of cycles and taken on {counts['ar taken'] / cycles:.3f}, "
                f"W valid on {counts['w offered'] / cycles:.3f} and taken on {counts['w taken'] / cycles:.3f}, "
                f"neither valid on {1 - counts['offered'] / cycles:.3f}")


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


def check(failures):
    assert not failures, "; ".join(failures[:20])


async def counters(env):
    names = {"grow": reg.GROW, "unpack": reg.UNPACK, "pack": reg.PACK, "repack": reg.REPACK}
    return {name: await env.regs.counter(index) for name, index in names.items()}


def difference(after, before):
    return {name: (after[name] - before[name]) % (1 << 32) for name in after}


async def perf_env(dut):
    env = Env(dut, EnvConfig(seed=SEED, page_count=PAGES, pool_count=640, latency=LATENCY,
                             dn_accept_rate=ACCEPT_RATE, dn_response_rate=RESPONSE_RATE))
    await env.reset()
    await env.bring_up()
    return env


@cocotb.test()
async def test_throughput_target(dut):
    """Throughput of random 2:1 read/write traffic over 64 metadata-resident compressible pages (design review finding 12).

    Data model: every line of the 64 pages gets a class once (zero, REPEAT,
    B8D1 or B8D4 data) and every later write of the line carries new data of
    that class, so a line keeps its slot size and no write grows. Bursts are
    full 64-byte beats, one to four long, on 64 IDs. The downstream model
    answers after 80 cycles, and at random holds back its ready signals and
    its responses on one cycle in ten. Lines of bursts that complete inside
    the window count, and the test fails below 0.9 lines per cycle. The
    window's grow rate, compactions and unpacks are reported, and every page
    must still be PACKED at the end.
    """
    rng = random.Random(SEED + 30)
    env = await perf_env(dut)
    failures = []
    traffic = ClassTraffic(env, rng, range(PAGES), ids=IDS, max_beats=4, weights=COMPRESSIBLE)
    meter = UpstreamMeter(env)
    offers = OfferMonitor(env)

    # Write every line once, which also caches every entry
    env.note("writing every line of the 64 pages")
    await traffic.fill(workers=64)
    env.note("pages written, starting traffic")

    # Warm up, then measure a window
    traffic.start(WORKERS)
    await env.cycles(WARM_UP)
    before = await counters(env)
    start = env.cycle()
    traffic.window = (start, start + WINDOW)
    handshakes = meter.lines
    offers.running = True
    await env.cycles(WINDOW)
    offers.running = False
    end = env.cycle()
    handshakes = meter.lines - handshakes
    after = await counters(env)
    await traffic.stop()

    # Report the window
    window = end - start
    lines = traffic.completed["read"] + traffic.completed["write"]
    rate = lines / window
    counts = difference(after, before)
    env.note(f"window of {window} cycles: {traffic.completed['read']} read and {traffic.completed['write']} write lines "
             f"completed, {rate:.3f} lines per cycle (target {THROUGHPUT_TARGET}), "
             f"{handshakes / window:.3f} upstream beats per cycle")
    env.note(f"in the window: grow {counts['grow']} chunks ({counts['grow'] / window:.4f} per cycle), "
             f"compactions {counts['pack'] + counts['repack']} (PACK {counts['pack']}, REPACK {counts['repack']}), "
             f"unpacks {counts['unpack']}")
    env.note(f"upstream requests in the window: {offers.summary()}")
    env.note(f"downstream: {env.dram.stats}")
    if rate < THROUGHPUT_TARGET:
        failures.append(f"throughput {rate:.3f} lines per cycle is below the target of {THROUGHPUT_TARGET}")

    # Check that every page stayed PACKED
    await env.flush()
    for page, entry in read_entries(env, range(PAGES)).items():
        if entry.state != PACKED:
            failures.append(f"page {page} is {describe(entry)} after the run")
    await env.check_image()
    env.finish()
    dut._log.info("measured throughput: %.3f lines per cycle", rate)
    check(failures)


@cocotb.test()
async def test_random_size_throughput(dut):
    """Throughput of the same traffic with data that changes size on most writes, reported and not held to the target."""
    rng = random.Random(SEED + 31)
    env = await perf_env(dut)
    traffic = Traffic(env, rng, range(PAGES), zero_share=0.3, max_beats=4, ids=IDS)
    meter = UpstreamMeter(env)

    # Start from pages of random lines
    env.note("writing every line of the 64 pages")
    filler = ClassTraffic(env, rng, range(PAGES), ids=IDS, weights={"zero": 1, "delta": 1, "raw": 1})
    await filler.fill(workers=64)

    # Warm up, then measure a window of upstream beats
    traffic.start(WORKERS)
    await env.cycles(WARM_UP)
    before = await counters(env)
    start = env.cycle()
    lines = meter.lines
    await env.cycles(WINDOW)
    window = env.cycle() - start
    lines = meter.lines - lines
    after = await counters(env)
    await traffic.stop()
    counts = difference(after, before)
    env.note(f"random sizes: {lines / window:.3f} lines per cycle over {window} cycles, "
             f"grow {counts['grow']}, compactions {counts['pack'] + counts['repack']}, unpacks {counts['unpack']}")

    # Check the data and count packed pages
    await env.flush()
    entries = read_entries(env, range(PAGES))
    packed = sum(entry.state == PACKED for entry in entries.values())
    env.note(f"{packed} of {PAGES} pages PACKED at the end")
    await env.check_image()
    env.finish()
    dut._log.info("measured random-size throughput: %.3f lines per cycle", lines / window)


@cocotb.test()
async def test_read_latency_on_hit(dut):
    """Added read latency on a metadata hit for lines of every compressed code and for RAW lines."""
    rng = random.Random(SEED + 32)
    env = Env(dut, EnvConfig(seed=SEED, page_count=16, pool_count=128))
    probe = LatencyProbe(env)
    await env.reset()
    await env.bring_up()
    failures = []
    plain_page = 2
    base_page = 3
    index = 5

    # Write a page of every plain code and a page coded against a base
    codes = [encoder.REPEAT, encoder.B8D1, encoder.B8D2, encoder.B8D4, encoder.B4D1, encoder.B4D2, encoder.B2D1,
             encoder.RAW]
    for line, code in enumerate(codes):
        await env.up.write(plain_page * PAGE_BYTES + LINE_BYTES * line, line_for_code(rng, code))
    base = random_line(rng)
    if not await env.base_load(index, base, allow_refusal=True):
        failures.append(f"BASE_LOAD of entry {index} refused")
    base_codes = {encoder.BASE1: 4, encoder.BASE2: 20, encoder.BASE3: 36}
    for line, count in enumerate(base_codes.values()):
        await env.up.write(base_page * PAGE_BYTES + LINE_BYTES * line, base_differing(rng, base, count))
    if not await commit_regions(env, {0: (base_page, 1, reg.MODE_COMPRESSED, index)}):
        failures.append("REGION_COMMIT refused")
    lines = [(plain_page, line, code) for line, code in enumerate(codes)]
    lines += [(base_page, line, code) for line, code in enumerate(base_codes)]
    for page, line, code in lines:
        await env.up.read(page * PAGE_BYTES + LINE_BYTES * line, LINE_BYTES)

    # Read each line alone, several times
    worst = {}
    for latency in (20, 80):
        env.dram.latency = latency
        for repeat in range(3):
            for page, line, code in lines:
                total, downstream, response, issued = await measure_read(env, probe, page * PAGE_BYTES + LINE_BYTES * line)
                if response != OKAY or total is None or downstream is None or issued != 1:
                    failures.append(f"{encoder.name(code)} line at latency {latency}: response {response}, "
                                    f"total {total}, downstream {downstream}, {issued} downstream reads")
                    continue
                added = total - downstream
                worst[code] = max(worst.get(code, 0), added)
    for code, added in sorted(worst.items()):
        target = RAW_LATENCY_TARGET if code == encoder.RAW else COMPRESSED_LATENCY_TARGET
        env.note(f"{encoder.name(code)}: worst added latency {added} cycles (target {target})")
        if added > target:
            failures.append(f"added latency of a {encoder.name(code)} line is {added} cycles, over {target}")

    # Confirm the codes the lines were read in
    await env.flush()
    report = await env.check_image()
    for code in codes + list(base_codes):
        if not report.code_counts.get(code):
            failures.append(f"no {encoder.name(code)} line in the image, so its latency was measured on another code")
    env.finish()
    dut._log.info("measured worst added latency: %s", {encoder.name(code): added for code, added in worst.items()})
    check(failures)


# Throughput run with every read served from DRAM
DRAM_READ_IN_FLIGHT = 144
DRAM_READ_WARM_UP = 3000
DRAM_READ_WINDOW = 10000


class SingleBeatTraffic:
    """Single-beat reads and full-strobe writes of new B8D1 lines to random lines, two reads to every write."""

    def __init__(self, env, rng, pages, lines, ids=IDS):
        self.env = env
        self.rng = rng
        self.pages = list(pages)
        self.lines = lines
        self.ids = ids
        self.stopped = False
        self.tasks = []
        self.window = None
        self.completed = {"read": 0, "write": 0}

    def _count(self, kind):
        cycle = self.env.cycle()
        if self.window is not None and self.window[0] <= cycle < self.window[1]:
            self.completed[kind] += 1

    async def one(self):
        rng = self.rng
        address = rng.choice(self.pages) * PAGE_BYTES + rng.randrange(PAGE_BYTES // LINE_BYTES) * LINE_BYTES
        ident = rng.randrange(self.ids)
        if rng.random() < 1 / 3:
            await self.env.up.write(address, rng.choice(self.lines), awid=ident)
            self._count("write")
        else:
            await self.env.up.read(address, LINE_BYTES, arid=ident)
            self._count("read")

    async def worker(self):
        while not self.stopped:
            await self.one()

    def start(self, workers):
        self.stopped = False
        self.tasks = [cocotb.start_soon(self.worker()) for _ in range(workers)]

    async def stop(self, limit=60000):
        self.stopped = True

        if not await self.env.drained(self.tasks, limit):
            raise AssertionError(f"upstream bursts still open {limit} cycles after traffic stopped, the block hangs")
        self.tasks = []


class ReadyMonitor:
    """Share of cycles with upstream ARREADY low, and with AR valid and not taken."""

    def __init__(self, env):
        self.env = env
        self.cycles = 0
        self.arready_low = 0
        self.ar_waiting = 0
        self.running = False
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(self.env.clock)
        while True:
            await edge
            if not self.running:
                continue
            self.cycles += 1
            ready = _high(dut.o_up_arready)
            self.arready_low += not ready
            self.ar_waiting += _high(dut.i_up_arvalid) and not ready


@cocotb.test()
async def test_throughput_dram_reads(dut):
    """Throughput of single-beat 2:1 traffic over 64 resident pages of B8D1 lines, in which every read goes to DRAM.

    Every line of the 64 pages is written once with B8D1 data, so later
    writes of B8D1 data stay in their slots and every entry is cached. Up to
    144 single-beat reads and writes are in flight on 64 IDs, with RREADY and
    BREADY always high. The downstream model answers after 80 cycles and
    holds ARREADY, AWREADY and WREADY each low on one cycle in ten at random.
    Lines completed over 10,000 cycles after 3,000 of warm-up must reach 0.9
    per cycle. Every read is checked against the flat memory.
    """
    traffic_seed = SEED + 33
    rng = random.Random(traffic_seed)
    env = Env(dut, EnvConfig(seed=SEED, page_count=PAGES, pool_count=640, latency=LATENCY,
                             dn_accept_rate=ACCEPT_RATE, dn_response_rate=1.0))
    await env.reset()
    await env.bring_up()
    failures = []
    lines = [line_for_code(rng, encoder.B8D1) for _ in range(512)]
    traffic = SingleBeatTraffic(env, rng, range(PAGES), lines)
    probe = LatencyProbe(env)
    offers = OfferMonitor(env)
    readies = ReadyMonitor(env)
    env.note(f"traffic seed {traffic_seed}")

    # Write every line once with B8D1 data, four lines a burst
    jobs = [(page, first) for page in range(PAGES) for first in range(0, PAGE_BYTES // LINE_BYTES, 4)]
    rng.shuffle(jobs)

    async def filler(index):
        for page, first in jobs[index::64]:
            data = b"".join(rng.choice(lines) for _ in range(4))
            await env.up.write(page * PAGE_BYTES + first * LINE_BYTES, data, awid=index)

    tasks = [cocotb.start_soon(filler(index)) for index in range(64)]
    for task in tasks:
        await task
    env.note(f"every line of the {PAGES} pages written, starting traffic")

    # Warm up, then count lines completed in the window
    traffic.start(DRAM_READ_IN_FLIGHT)
    for elapsed in range(0, DRAM_READ_WARM_UP, 1000):
        await env.cycles(1000)
        env.note(f"warm-up: {elapsed + 1000} cycles")
    start = env.cycle()
    traffic.window = (start, start + DRAM_READ_WINDOW)
    probe.clear()
    offers.running = True
    readies.running = True
    for elapsed in range(0, DRAM_READ_WINDOW, 2000):
        await env.cycles(2000)
        done = traffic.completed["read"] + traffic.completed["write"]
        env.note(f"window: {elapsed + 2000} cycles, {done} lines completed so far")
    offers.running = False
    readies.running = False
    end = env.cycle()
    latencies = list(probe.up_done)
    await traffic.stop()

    # Report the window
    window = end - start
    lines_done = traffic.completed["read"] + traffic.completed["write"]
    rate = lines_done / window
    mean_latency = sum(latencies) / max(len(latencies), 1)
    env.note(f"window of {window} cycles: {traffic.completed['read']} reads and {traffic.completed['write']} writes "
             f"completed, {rate:.3f} lines per cycle (target {THROUGHPUT_TARGET}), traffic seed {traffic_seed}")
    env.note(f"reads: mean {mean_latency:.1f} cycles from AR handshake to R over {len(latencies)} reads "
             f"(downstream latency {LATENCY}), upstream ARREADY low on {readies.arready_low / max(readies.cycles, 1):.3f} "
             f"of cycles, AR waiting on {readies.ar_waiting / max(readies.cycles, 1):.3f}")
    env.note(f"upstream requests in the window: {offers.summary()}")
    env.note(f"downstream: {env.dram.stats}")
    if rate < THROUGHPUT_TARGET:
        failures.append(f"throughput {rate:.3f} lines per cycle is below the target of {THROUGHPUT_TARGET} "
                        f"(seed {SEED}, traffic seed {traffic_seed})")

    # Every page kept its B8D1 slots
    await env.flush()
    for page, entry in read_entries(env, range(PAGES)).items():
        if entry.state != PACKED:
            failures.append(f"page {page} is {describe(entry)} after the run")
    await env.check_image()
    env.finish()
    dut._log.info("measured throughput with every read from DRAM: %.3f lines per cycle (traffic seed %d)",
                  rate, traffic_seed)
    check(failures)
