# Added read latency on a metadata hit

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

from model.flatmem import OKAY
from tb import Env, EnvConfig

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

RAW_TARGET = 6
COMPRESSED_TARGET = 10


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


class LatencyProbe:
    """Watch the AR and first R beat on both sides and pair them by ID."""

    def __init__(self, env):
        self.env = env
        dut = env.dut
        self.up_ar = (dut.i_up_arvalid, dut.o_up_arready, dut.i_up_arid)
        self.up_r = (dut.o_up_rvalid, dut.i_up_rready, dut.o_up_rid)
        self.dn_ar = (dut.o_dn_arvalid, dut.i_dn_arready, dut.o_dn_arid)
        self.dn_r = (dut.i_dn_rvalid, dut.o_dn_rready, dut.i_dn_rid)
        self.up_open = {}
        self.dn_open = {}
        self.up_first_beat = set()
        self.dn_first_beat = set()
        self.up_done = deque()
        self.dn_done = deque()
        self.dn_requests = 0
        self.cycle = 0
        cocotb.start_soon(self._run())

    @staticmethod
    def _fire(channel):
        valid, ready, ident = channel
        if _high(valid) and _high(ready):
            return int(ident.value)
        return None

    async def _run(self):
        edge = RisingEdge(self.env.clock)
        dut = self.env.dut
        while True:
            await edge
            self.cycle += 1

            # Record request handshakes
            ident = self._fire(self.up_ar)
            if ident is not None:
                self.up_open.setdefault(ident, deque()).append(self.cycle)
            ident = self._fire(self.dn_ar)
            if ident is not None:
                self.dn_open.setdefault(ident, deque()).append(self.cycle)
                self.dn_requests += 1

            # Record the first beat of each burst
            ident = self._fire(self.up_r)
            if ident is not None:
                if ident not in self.up_first_beat and self.up_open.get(ident):
                    self.up_done.append(self.cycle - self.up_open[ident].popleft())
                    self.up_first_beat.add(ident)
                if _high(dut.o_up_rlast):
                    self.up_first_beat.discard(ident)
            ident = self._fire(self.dn_r)
            if ident is not None:
                if ident not in self.dn_first_beat and self.dn_open.get(ident):
                    self.dn_done.append(self.cycle - self.dn_open[ident].popleft())
                    self.dn_first_beat.add(ident)
                if _high(dut.i_dn_rlast):
                    self.dn_first_beat.discard(ident)

    def clear(self):
        self.up_done.clear()
        self.dn_done.clear()


def random_line(rng):
    return bytes(rng.randrange(1, 256) for _ in range(64))


async def measure_read(env, probe, address, arid=0):
    """Read one line alone and return (total, downstream, response) latencies in cycles."""
    await env.up.wait_idle()
    await env.cycles(4)
    probe.clear()
    requests = probe.dn_requests
    response, _ = await env.up.read(address, 64, arid=arid)
    await env.cycles(2)
    total = probe.up_done[-1] if probe.up_done else None
    downstream = probe.dn_done[-1] if probe.dn_done and probe.dn_requests > requests else None
    return total, downstream, response, probe.dn_requests - requests


@cocotb.test()
async def test_raw_read_latency(dut):
    """Added latency of RAW reads on a metadata hit, AR handshake to first R beat less the downstream latency."""
    rng = random.Random(SEED)
    worst_by_latency = {}
    failures = []
    env = Env(dut, EnvConfig(seed=SEED, page_count=16))
    probe = LatencyProbe(env)
    await env.reset()
    await env.bring_up()

    # Write RAW lines, so the page's entry is cached
    page = 3
    lines = [0, 1, 17, 63]
    for line in lines:
        await env.up.write(page * 4096 + 64 * line, random_line(rng))
    await env.up.read(page * 4096, 64)

    for latency in (20, 80):
        env.dram.latency = latency
        env.note(f"measuring RAW reads with downstream latency {latency}")
        worst = 0
        for repeat in range(3):
            for line in lines:
                total, downstream, response, issued = await measure_read(env, probe, page * 4096 + 64 * line)
                if response != OKAY or total is None or downstream is None:
                    failures.append(f"latency {latency}, line {line}: response {response}, total {total}, downstream {downstream}")
                    continue
                added = total - downstream
                worst = max(worst, added)
                env.note(f"line {line}: AR to first R {total} cycles, downstream {downstream}, added {added}")
        worst_by_latency[latency] = worst
        env.note(f"worst added RAW latency with downstream latency {latency}: {worst} cycles (target {RAW_TARGET})")
        if worst > RAW_TARGET:
            failures.append(f"added RAW latency {worst} cycles exceeds {RAW_TARGET} with downstream latency {latency}")

    # Zero lines are answered without a downstream read
    total, downstream, response, issued = await measure_read(env, probe, page * 4096 + 64 * 40)
    env.note(f"ZERO line: AR to first R {total} cycles, {issued} downstream reads")
    if issued:
        failures.append(f"a ZERO line read issued {issued} downstream reads")
    env.finish()

    dut._log.info("measured worst added RAW latency: %s", worst_by_latency)
    dut._log.info("compressed lines: the build chooses ZERO and RAW only, so the %d-cycle target is not measured",
                  COMPRESSED_TARGET)
    assert not failures, "; ".join(failures)
