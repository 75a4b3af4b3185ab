# Combinational paths between the ports

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from model.bursts import INCR
from model.flatmem import FULL_STROBE
from tb import Env, EnvConfig
from tb.bursts import BurstMaster

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
SETTLE_PS = 100

UP_INPUTS = [
    "i_up_awid", "i_up_awaddr", "i_up_awlen", "i_up_awsize", "i_up_awburst", "i_up_awlock", "i_up_awcache",
    "i_up_awprot", "i_up_awqos", "i_up_awvalid", "i_up_wdata", "i_up_wstrb", "i_up_wlast", "i_up_wvalid",
    "i_up_bready", "i_up_arid", "i_up_araddr", "i_up_arlen", "i_up_arsize", "i_up_arburst", "i_up_arlock",
    "i_up_arcache", "i_up_arprot", "i_up_arqos", "i_up_arvalid", "i_up_rready",
]
DN_INPUTS = [
    "i_dn_awready", "i_dn_wready", "i_dn_bid", "i_dn_bresp", "i_dn_bvalid", "i_dn_arready", "i_dn_rid",
    "i_dn_rdata", "i_dn_rresp", "i_dn_rlast", "i_dn_rvalid",
]
APB_INPUTS = ["i_apb_psel", "i_apb_penable", "i_apb_pwrite", "i_apb_paddr", "i_apb_pwdata", "i_apb_pstrb",
              "i_apb_pprot"]

UP_OUTPUTS = [
    "o_up_awready", "o_up_wready", "o_up_bid", "o_up_bresp", "o_up_bvalid", "o_up_arready", "o_up_rid",
    "o_up_rdata", "o_up_rresp", "o_up_rlast", "o_up_rvalid",
]
DN_OUTPUTS = [
    "o_dn_awid", "o_dn_awaddr", "o_dn_awlen", "o_dn_awsize", "o_dn_awburst", "o_dn_awlock", "o_dn_awcache",
    "o_dn_awprot", "o_dn_awqos", "o_dn_awvalid", "o_dn_wdata", "o_dn_wstrb", "o_dn_wlast", "o_dn_wvalid",
    "o_dn_bready", "o_dn_arid", "o_dn_araddr", "o_dn_arlen", "o_dn_arsize", "o_dn_arburst", "o_dn_arlock",
    "o_dn_arcache", "o_dn_arprot", "o_dn_arqos", "o_dn_arvalid", "o_dn_rready",
]
APB_OUTPUTS = ["o_apb_prdata", "o_apb_pready", "o_apb_pslverr"]

# The APB read path may follow the APB inputs within the cycle; nothing else may follow any input
AXI_WATCHED = UP_OUTPUTS + DN_OUTPUTS + ["o_irq"]
EVERY_WATCHED = AXI_WATCHED + APB_OUTPUTS


class GatedClock:
    """Clock that can be held low between two rising edges."""

    def __init__(self, signal, period_ns):
        self.signal = signal
        self.half = period_ns // 2
        self.running = True
        signal.value = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            if self.running:
                self.signal.value = 1
                await Timer(self.half, "ns")
                self.signal.value = 0
            await Timer(self.half, "ns")

    async def hold(self):
        """Stop the clock in its low phase, after the next falling edge."""
        await FallingEdge(self.signal)
        self.running = False
        await Timer(self.half, "ns")

    def release(self):
        self.running = True


class HeldClockEnv(Env):
    def _start_clock(self):
        self.gate = GatedClock(self.clock, self.config.period_ns)


def level(dut, name):
    return str(getattr(dut, name).value)


def width(dut, name):
    return len(getattr(dut, name))


class PathProbe:
    """Move inputs with the clock held and record every output that moves before a clock edge."""

    def __init__(self, env, rng):
        self.env = env
        self.dut = env.dut
        self.rng = rng
        self.faults = []
        self.probes = 0

    async def settle(self):
        await Timer(SETTLE_PS, "ps")
        await Timer(SETTLE_PS, "ps")

    def snapshot(self, names):
        return {name: level(self.dut, name) for name in names}

    def other_value(self, name, current):
        bits = width(self.dut, name)
        if bits == 1:
            return 0 if current == "1" else 1
        while True:
            value = self.rng.getrandbits(bits)
            if format(value, f"0{bits}b") != current:
                return value

    def compare(self, state, moved, base, watched):
        for name in watched:
            now = level(self.dut, name)
            if now != base[name]:
                shown = (f"{base[name]} -> {now}" if len(now) <= 8
                         else f"{int(base[name], 2):#x} -> {int(now, 2):#x}" if "x" not in (base[name] + now).lower()
                         else "changed")
                self.faults.append(f"{state}: {moved} moved {name} ({shown}) with no clock edge")

    async def toggle_each(self, state, inputs, watched):
        """Move each input alone and put it back, checking the outputs after each step."""
        base = self.snapshot(watched)
        for name in inputs:
            handle = getattr(self.dut, name)
            before = level(self.dut, name)
            handle.value = self.other_value(name, before)
            await self.settle()
            self.compare(state, f"{name} alone", base, watched)
            handle.value = int(before, 2) if "x" not in before.lower() and "z" not in before.lower() else 0
            await self.settle()
            self.compare(state, f"{name} put back", base, watched)
            self.probes += 1

    async def apply_steps(self, state, steps, watched):
        """Apply groups of input values one after another, then undo them in reverse, checking each step's outputs."""
        undo = []
        for label, values in steps:
            before = self.snapshot(watched)
            saved = {name: level(self.dut, name) for name in values}
            undo.append((label, saved))
            for name, value in values.items():
                getattr(self.dut, name).value = value
            await self.settle()
            self.compare(state, label, before, watched)
            self.probes += 1
        for label, saved in reversed(undo):
            before = self.snapshot(watched)
            for name, value in saved.items():
                getattr(self.dut, name).value = int(value, 2) if value.isdigit() else 0
            await self.settle()
            self.compare(state, f"undoing {label}", before, watched)

    async def check_state(self, state, extra_steps=()):
        """Hold the clock, move every input of both AXI4 ports and of APB, then let the clock run again."""
        env = self.env
        await env.gate.hold()
        found = len(self.faults)
        await self.toggle_each(state, UP_INPUTS + DN_INPUTS, EVERY_WATCHED)
        await self.toggle_each(state, APB_INPUTS, AXI_WATCHED)
        await self.apply_steps(state, list(extra_steps) + traffic_steps(self.rng), EVERY_WATCHED)
        env.note(f"{state}: {self.probes} probes so far, {len(self.faults) - found} outputs moved with the clock held")
        env.gate.release()
        await RisingEdge(env.clock)


def traffic_steps(rng):
    """Inputs of a single-beat write, a read and responses on every channel, raised one group at a time."""
    address = 1 * PAGE_BYTES + 2 * LINE_BYTES
    return [
        ("a single-beat write address", {"i_up_awid": 5, "i_up_awaddr": address, "i_up_awlen": 0, "i_up_awsize": 6,
                                         "i_up_awburst": INCR}),
        ("i_up_awvalid with a single-beat write address", {"i_up_awvalid": 1}),
        ("write data", {"i_up_wdata": rng.getrandbits(512), "i_up_wstrb": FULL_STROBE, "i_up_wlast": 1}),
        ("i_up_wvalid", {"i_up_wvalid": 1}),
        ("a single-beat read address", {"i_up_arid": 6, "i_up_araddr": address + LINE_BYTES, "i_up_arlen": 0,
                                        "i_up_arsize": 6, "i_up_arburst": INCR}),
        ("i_up_arvalid", {"i_up_arvalid": 1}),
        ("i_up_bready and i_up_rready", {"i_up_bready": 1, "i_up_rready": 1}),
        ("downstream readies low", {"i_dn_awready": 0, "i_dn_wready": 0, "i_dn_arready": 0}),
        ("downstream readies high", {"i_dn_awready": 1, "i_dn_wready": 1, "i_dn_arready": 1}),
        ("a downstream B", {"i_dn_bid": 3, "i_dn_bresp": 0, "i_dn_bvalid": 1}),
        ("a downstream R beat", {"i_dn_rid": 4, "i_dn_rdata": rng.getrandbits(512), "i_dn_rresp": 0,
                                 "i_dn_rlast": 1, "i_dn_rvalid": 1}),
    ]


async def wait_for(env, names, limit=2000):
    """Run the clock until every named output is high; False after limit cycles."""
    for _ in range(limit):
        await RisingEdge(env.clock)
        if all(level(env.dut, name) == "1" for name in names):
            return True
    return False


@cocotb.test()
async def test_no_combinational_paths(dut):
    """No output of the AXI4 ports moves within a cycle when an input moves (AXI4, Clock and reset).

    With the clock held low between two edges, every input of the upstream
    and downstream ports is moved alone and put back, and then the inputs of
    a single-beat write, a read and a response on each channel are raised
    group by group. Every valid, ready and payload output of both ports, and
    o_irq, must keep its value. The APB inputs are moved too, and then only
    the APB read path may follow them. This is done idle and enabled, idle
    and disabled, with downstream requests waiting for their readies, and
    with upstream responses waiting for theirs.
    """
    rng = random.Random(SEED + 40)
    env = HeldClockEnv(dut, EnvConfig(seed=SEED, page_count=16, latency=20, pool_count=64))
    port = BurstMaster(env, seed=SEED)
    await env.reset()
    await env.bring_up()
    probe = PathProbe(env, rng)
    failures = []

    # Idle and enabled, with nothing in flight
    await env.cycles(20)
    await probe.check_state("idle, enabled")

    # Idle and disabled
    await env.enable(False)
    await env.cycles(20)
    await probe.check_state("idle, disabled")
    await env.enable(True)

    # Put RAW data in two lines of page 1, so that the entry is cached and a read needs DRAM
    for line in (0, 1):
        data = bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))
        await port.write(1 * PAGE_BYTES + line * LINE_BYTES, 6, 1, INCR, [data], [FULL_STROBE], ident=line)

    # Downstream requests waiting for their readies
    env.dram.accept_rate = 0.0
    port.ready_rate = 0.0
    await env.cycles(4)
    data = bytes(rng.randrange(1, 256) for _ in range(LINE_BYTES))
    write = port.start_write(1 * PAGE_BYTES, 6, 1, INCR, [data], [FULL_STROBE], ident=7)
    read = port.start_read(1 * PAGE_BYTES + LINE_BYTES, 6, 1, INCR, ident=8)
    waiting = ["o_dn_arvalid", "o_dn_awvalid"]
    if await wait_for(env, waiting):
        await probe.check_state(f"downstream AR and AW waiting for their readies, W valid {level(dut, 'o_dn_wvalid')}")
    else:
        failures.append(f"downstream requests not all valid: {[(name, level(dut, name)) for name in waiting]}")

    # Upstream responses waiting for their readies
    env.dram.accept_rate = 1.0
    if await wait_for(env, ["o_up_rvalid", "o_up_bvalid"]):
        await probe.check_state("upstream R and B waiting for their readies")
    else:
        failures.append(f"upstream responses not both valid: rvalid {level(dut, 'o_up_rvalid')}, "
                        f"bvalid {level(dut, 'o_up_bvalid')}")
    port.ready_rate = 1.0
    await port.finish_write(write)
    await port.finish_read(read)

    # Report every path found
    env.note(f"{probe.probes} probes, {len(probe.faults)} outputs moved with the clock held")
    for text in probe.faults:
        env.note(text)
    failures += probe.faults
    await env.flush()
    await env.check_image()
    env.finish()
    assert not failures, f"{len(failures)} faults, first ones: " + "; ".join(failures[:12])
