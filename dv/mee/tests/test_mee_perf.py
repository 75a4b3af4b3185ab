# Performance figures: added read latency on a hit, throughput of mixed and of partial traffic

import os
import random

import cocotb

from model.bursts import INCR
from model.golden import FULL_STROBE
from scenarios import SEED, check_failures, random_strobe, read, started_env, write

LATENCY = 80
PAGES = 64
HIT_LATENCY_TARGET = 6
MIXED_TARGET = 0.9
PARTIAL_TARGET = 0.45
WARM_UP = 400
IDS = 64
TARGET_NAME = "make mee-top ONLY=test_mee_perf"

# Throughput windows of the suite are short to keep the module's run time down, so their figures carry about two
# decimals. MEE_PERF_WINDOW and MEE_PERF_SEEDS set the window in cycles and the traffic seeds of a longer measurement.
WINDOW = int(os.environ.get("MEE_PERF_WINDOW", "3000"))


def traffic_seeds(default):
    """Traffic seeds of the throughput windows: those MEE_PERF_SEEDS lists (for example "4 5 6"), else default."""
    listed = os.environ.get("MEE_PERF_SEEDS", "").split()
    return [int(seed) for seed in listed] if listed else list(default)


async def warm(env, rng):
    """Write every line of the 64 pages once, so their counters and tags are resident."""
    geometry = env.geometry
    env.note(f"writing every line of {PAGES} pages")
    started = []
    for page in range(PAGES):
        for line in range(64):
            address = geometry.line_address(page, line)
            started.append(env.master.start_write(address, 6, 1, INCR, [rng.randbytes(64)], [FULL_STROBE],
                                                  ident=line % IDS))
        if len(started) >= 512:
            for item in started:
                await env.master.finish_write(item)
            started = []
    for item in started:
        await env.master.finish_write(item)
    await env.quiesce()


async def pump(env, rng, read_share, partial, stop, pending=24):
    """Keep the master's queues topped up with one-line reads and writes until stop() holds."""
    geometry = env.geometry
    master = env.master
    in_flight = []
    while not stop():
        while len(master.ar_queue) + len(master.aw_queue) < pending:
            address = geometry.line_address(rng.randrange(PAGES), rng.randrange(64))
            ident = rng.randrange(IDS)
            if rng.random() < read_share:
                in_flight.append(("read", master.start_read(address, 6, 1, INCR, ident=ident)))
            else:
                strobe = random_strobe(rng) if partial else FULL_STROBE
                in_flight.append(("write", master.start_write(address, 6, 1, INCR, [rng.randbytes(64)], [strobe],
                                                              ident=ident)))
        await env.cycles(1)
        if len(in_flight) > 2048:
            in_flight = await settle(env, in_flight, keep=1024)
    await settle(env, in_flight, keep=0)


async def settle(env, in_flight, keep):
    """Check the oldest operations once finished; returns the rest."""
    while len(in_flight) > keep:
        kind, started = in_flight.pop(0)
        if kind == "read":
            await env.master.finish_read(started)
        else:
            await env.master.finish_write(started)
    return in_flight


async def measure(env, rng, read_share, partial):
    """Lines completed per cycle over a window after a warm-up."""
    running = {"on": True}
    task = cocotb.start_soon(pump(env, rng, read_share, partial, lambda: not running["on"]))
    await env.cycles(WARM_UP)
    start_lines = env.master.lines_completed
    start = env.cycle()
    await env.cycles(WINDOW)
    lines = env.master.lines_completed - start_lines
    window = env.cycle() - start
    running["on"] = False
    await task
    await env.quiesce()
    return lines / window, lines, window


@cocotb.test()
async def test_hit_latency(dut):
    """Added read latency on a hit in both caches, AR handshake to first R beat less L, at L = 32 and 80."""
    rng = random.Random(SEED * 71)
    env = await started_env(dut, pages=PAGES, latency=LATENCY)
    geometry = env.geometry
    addresses = [geometry.line_address(page, 5) for page in range(16)]
    for address in addresses:
        await write(env, address, rng.randbytes(64))
    await env.quiesce()
    for latency in (32, LATENCY):
        env.dram.latency = latency
        worst = 0
        for address in addresses:
            await read(env, address)
            item = await read(env, address, ident=7)
            added = item.first_beat_cycle - item.address_cycle - latency
            worst = max(worst, added)

            # Split the added cycles at the downstream AR
            downstream = [entry[0] for entry in env.dram.requests_since(item.address_cycle, "read") if entry[2] == address]
            if downstream and address == addresses[-1]:
                env.note(f"L = {latency}: upstream AR to downstream AR {downstream[0] - item.address_cycle} cycles, "
                         f"downstream R to upstream R {item.first_beat_cycle - downstream[0] - latency} cycles")
        dut._log.info("figure (%s): added read latency on a hit at L = %d: %d cycles, target at most %d",
                      TARGET_NAME, latency, worst, HIT_LATENCY_TARGET)
        env.check(worst <= HIT_LATENCY_TARGET, f"added read latency {worst} at L = {latency}, "
                                               f"target {HIT_LATENCY_TARGET}")
    check_failures(env, [])


@cocotb.test()
async def test_mixed_throughput(dut):
    """Random 2:1 one-line reads to full writes over 64 resident pages, L = 80, with the downstream ready and response
    signals held low at random on one cycle in ten, for traffic seeds 1 to 3 or those MEE_PERF_SEEDS lists."""
    env = await started_env(dut, pages=PAGES, latency=LATENCY, dn_accept_rate=0.9, dn_response_rate=0.9)
    await warm(env, random.Random(SEED * 73))
    seeds = traffic_seeds((1, 2, 3))
    rates = []
    for seed in seeds:
        env.dram.rng.seed(seed)
        rate, lines, window = await measure(env, random.Random(seed), 2 / 3, partial=False)
        rates.append(rate)
        dut._log.info("figure (%s): throughput of 2:1 reads to full writes, seed %d: %.3f lines per cycle "
                      "(%d lines in %d cycles), target at least %.2f",
                      TARGET_NAME, seed, rate, lines, window, MIXED_TARGET)
    env.note(f"downstream: {env.dram.stats}")
    for seed, rate in zip(seeds, rates):
        env.check(rate >= MIXED_TARGET, f"seed {seed}: {rate:.3f} lines per cycle, target {MIXED_TARGET}")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_partial_write_throughput(dut):
    """Random partial-strobe one-line writes over 64 resident pages, L = 80, without backpressure, for the test's
    seed as traffic seed or those MEE_PERF_SEEDS lists."""
    env = await started_env(dut, pages=PAGES, latency=LATENCY)
    await warm(env, random.Random(SEED * 79))
    seeds = traffic_seeds((SEED,))
    rates = []
    for seed in seeds:
        rate, lines, window = await measure(env, random.Random(seed * 83), 0.0, partial=True)
        rates.append(rate)
        dut._log.info("figure (%s): throughput of partial-strobe writes, seed %d: %.3f lines per cycle "
                      "(%d lines in %d cycles), target at least %.2f",
                      TARGET_NAME, seed, rate, lines, window, PARTIAL_TARGET)
    for seed, rate in zip(seeds, rates):
        env.check(rate >= PARTIAL_TARGET, f"seed {seed}: {rate:.3f} lines per cycle of partial writes, "
                                          f"target {PARTIAL_TARGET}")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])
