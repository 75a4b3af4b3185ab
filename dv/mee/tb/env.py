# Engine testbench environment

import logging
import os
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge

from model.crypto import Engine
from model.geometry import COUNTER, DATA, OUTSIDE, TAG, TREE, Geometry
from model.golden import BYPASS, PROTECTED, REFUSED, UNDECODED, GoldenMemory
from model.image import ImageChecker, init_block

from . import regs as reg
from .dram import DramModel
from .regs import Registers
from .upstream import Upstream

# Parameters of the default build
DEFAULT_PARAMETERS = {
    "CTR_ENTRIES": 256,
    "TAG_ENTRIES": 512,
    "READ_TRACKERS": 96,
    "WRITE_TRACKERS": 96,
}


def build_parameters():
    """Top-level parameters of the build under test, from TOP_PARAMETERS as the runner sets it."""
    parameters = dict(DEFAULT_PARAMETERS)
    for item in os.environ.get("TOP_PARAMETERS", "").split():
        key, value = item.split("=")
        parameters[key] = int(value)
    return parameters


def test_seed():
    return int(os.environ.get("COCOTB_RANDOM_SEED", "1"))


def layout(pages, data_base=0x4000_0000, metadata_base=0x8000_0000):
    """Data region at data_base and the three metadata regions packed from metadata_base."""
    counter_base = metadata_base
    tag_base = counter_base + ((64 * pages + 0xFFF) & ~0xFFF)
    tree_base = tag_base + ((512 * pages + 0xFFF) & ~0xFFF)
    return Geometry(data_base, pages, counter_base, tag_base, tree_base)


# Outputs that must stay low while reset is asserted
RESET_QUIET_OUTPUTS = [
    "o_up_awready", "o_up_wready", "o_up_arready", "o_up_bvalid", "o_up_rvalid",
    "o_dn_awvalid", "o_dn_wvalid", "o_dn_arvalid", "o_dn_bready", "o_dn_rready",
]


@dataclass
class EnvConfig:
    """Clock, DRAM model, layout and key of one test."""

    period_ns: int = 2
    seed: int = 1
    latency: int = 80
    jitter: int = 0
    dn_accept_rate: float = 1.0
    dn_response_rate: float = 1.0
    pages: int = 16
    data_base: int = 0x4000_0000
    metadata_base: int = 0x8000_0000
    bypass: bool = False
    fail_lock: bool = True
    key: bytes = None
    lazy_init_image: bool = False
    geometry: Geometry = field(default=None)

    def __post_init__(self):
        if self.key is None:
            self.key = random.Random(self.seed * 7919 + 17).randbytes(32)
        if self.geometry is None:
            self.geometry = layout(self.pages, self.data_base, self.metadata_base)


class Env:
    """Clock, reset, upstream master, DRAM model, registers and reference model of imc_mee_top."""

    def __init__(self, dut, config=None):
        self.dut = dut
        self.config = config or EnvConfig(seed=test_seed())
        self.clock = dut.i_clk
        self.reset_signal = dut.i_rst_n
        self.log = logging.getLogger("cocotb.tb")
        self.faults = []
        self.geometry = self.config.geometry
        self.engine = Engine(self.config.key)
        self.enabled = False
        self.bypass = self.config.bypass
        self.fail_lock = self.config.fail_lock
        self.locked = False
        self.integrity_failure_expected = False
        self.write_errors_expected = False
        self.rng = random.Random(self.config.seed * 31 + 7)
        self.previous_counters = {}
        self.golden = GoldenMemory(self.kind_of, self._initial_line)
        self.reset_signal.value = 0
        cocotb.start_soon(Clock(self.clock, self.config.period_ns, unit="ns").start())
        self.dram = DramModel(
            dut,
            self.clock,
            latency=self.config.latency,
            jitter=self.config.jitter,
            accept_rate=self.config.dn_accept_rate,
            response_rate=self.config.dn_response_rate,
            seed=self.config.seed,
            log=self.log,
        )
        self.dram.clock_cycle = self.cycle
        self.dram.full_strobe_required = lambda address: self.geometry.region_of(address) != OUTSIDE
        if self.config.lazy_init_image:
            self.dram.default_line = self._init_image_line
        self.up = Upstream(self)
        self.regs = Registers(self, seed=self.config.seed)
        self.masters = []
        for name in ("i_up_awvalid", "i_up_wvalid", "i_up_arvalid", "i_up_bready", "i_up_rready"):
            getattr(dut, name).value = 0
        self.dram.start()
        cocotb.start_soon(self._watch_reset())

    # Time and reporting

    def cycle(self):
        return int(get_sim_time("ns") // self.config.period_ns)

    def note(self, text):
        self.log.info("cycle %d: %s", self.cycle(), text)

    def fault(self, text):
        self.faults.append(f"cycle {self.cycle()}: {text}")
        if len(self.faults) <= 60:
            self.log.error("cycle %d: %s", self.cycle(), text)

    def check(self, condition, text):
        """Record a fault unless condition holds; returns condition."""
        if not condition:
            self.fault(text)
        return condition

    def finish(self):
        """Fail the test on any fault of the scoreboard, the DRAM model or the checks."""
        faults = self.faults + self.dram.faults
        self.note(f"{self.golden.reads_checked} reads and {self.golden.writes_checked} writes checked, "
                  f"{len(faults)} faults")
        if faults:
            shown = "\n  ".join(faults[:12])
            raise AssertionError(f"{len(faults)} faults, first ones:\n  {shown}")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clock)

    # Expected answers of the upstream port

    def kind_of(self, line_address):
        if not self.enabled or self.locked:
            return REFUSED
        region = self.geometry.region_of(line_address)
        if region == DATA:
            return PROTECTED
        if region in (COUNTER, TAG, TREE):
            return REFUSED
        return BYPASS if self.bypass else UNDECODED

    def _initial_line(self, line_address):
        if self.geometry.region_of(line_address) == OUTSIDE:
            return self.dram.peek(line_address)
        return bytes(64)

    def _init_image_line(self, line_address):
        node = self.geometry.node_at(line_address)
        if node is None:
            return None
        return init_block(self.engine, *node).to_bytes(64, "little")

    # Reset

    async def reset(self, cycles=10):
        self.note("reset asserted")
        self.reset_signal.value = 0
        self.dram.hold_reset(True)
        await self.cycles(cycles)
        self.dram.hold_reset(False)
        self.reset_signal.value = 1
        self.enabled = False
        self.locked = False
        await RisingEdge(self.clock)
        self.note("reset released")

    async def _watch_reset(self):
        handles = [getattr(self.dut, name) for name in RESET_QUIET_OUTPUTS]
        edge = RisingEdge(self.clock)
        while True:
            if str(self.reset_signal.value) != "0":
                await FallingEdge(self.reset_signal)
            # The first edge in reset clears the registers, so checks start at the second
            await edge
            while str(self.reset_signal.value) == "0":
                await edge
                if str(self.reset_signal.value) != "0":
                    break
                for handle in handles:
                    if str(handle.value) != "0":
                        self.fault(f"{handle._name} is {handle.value} while reset is asserted")

    # Bring-up

    async def bring_up(self, check_init=True, init_timeout=None):
        """Program the layout, load the key, INIT, check the INIT image and enable."""
        geometry = self.geometry
        regs = self.regs
        await regs.write_geometry(geometry)
        levels, tree_bytes = await regs.tree_shape()
        self.check(levels == geometry.levels, f"TREE_LEVELS reads {levels}, expected {geometry.levels}")
        self.check(tree_bytes == geometry.tree_bytes, f"TREE_BYTES reads {tree_bytes}, expected {geometry.tree_bytes}")
        await regs.set_control(fail_lock=self.fail_lock, bypass=self.bypass)
        started = self.cycle()
        await regs.key_load(self.config.key)
        self.note(f"KEY_LOAD took {self.cycle() - started} cycles")
        started = self.cycle()
        timeout = init_timeout or 4 * geometry.node_count + 20000
        await regs.init(timeout=timeout)
        self.init_cycles = self.cycle() - started
        self.note(f"INIT of {geometry.node_count} nodes took {self.init_cycles} cycles")
        if check_init:
            self.check_init_image()
        await self.enable()

    async def enable(self):
        await self.regs.set_control(enable=True, fail_lock=self.fail_lock, bypass=self.bypass)
        status = await self.regs.status()
        self.enabled = bool(status & reg.ENABLED)
        self.check(self.enabled, f"ENABLE not taken, STATUS {status:#x}, CMD_STATUS {await self.regs.command_status():#x}")

    async def disable(self):
        await self.regs.set_control(enable=False, fail_lock=self.fail_lock, bypass=self.bypass)
        self.enabled = False

    def restart_model(self, key, geometry=None):
        """Start the reference model afresh after KEY_LOAD and INIT, under a new key and, if given, a new layout."""
        self.config.key = key
        if geometry is not None:
            self.geometry = geometry
            self.config.geometry = geometry
        self.engine = Engine(key)
        self.golden = GoldenMemory(self.kind_of, self._initial_line)
        self.master.memory = self.golden
        self.up.memory = self.golden
        self.previous_counters = {}

    async def wait_idle(self, limit, what=None):
        """Poll STATUS.IDLE every 8 cycles; the cycles waited, or None after a fault once the limit has passed."""
        started = self.cycle()
        while self.cycle() - started < limit:
            if await self.regs.status() & reg.IDLE:
                return self.cycle() - started
            await self.cycles(8)
        self.fault(f"{what + ': ' if what else ''}STATUS.IDLE not set within {limit} cycles")
        return None

    def check_init_image(self):
        """Every leaf block and internal node exactly as INIT writes it."""
        geometry = self.geometry
        wrong = 0
        for level in range(geometry.levels + 1):
            for index in range(geometry.counts[level]):
                address = geometry.node_address(level, index)
                expected = init_block(self.engine, level, index).to_bytes(64, "little")
                if self.dram.peek(address) != expected:
                    wrong += 1
                    if wrong <= 8:
                        self.fault(f"INIT image: level {level} node {index} at {address:#x} differs")
        self.note(f"INIT image: {geometry.node_count} nodes checked, {wrong} differ")

    # FLUSH and the DRAM image

    async def quiesce(self):
        await self.up.wait_idle()
        for master in self.masters:
            await master.wait_idle()

    async def flush(self, timeout=200000):
        await self.quiesce()
        started = self.cycle()
        completed = await self.regs.flush(timeout=timeout, allow_refusal=True)
        self.check(completed, "FLUSH ended with its error bit")
        self.note(f"FLUSH took {self.cycle() - started} cycles")

    async def check_image(self, sparse=False):
        """Read the root and check protected memory in DRAM; returns the report."""
        root = await self.regs.root()
        touched = self.dram.touched if sparse else None
        checker = ImageChecker(self.engine, self.geometry, self.dram.peek, root, self.golden,
                               self.previous_counters, touched)
        report = checker.check()
        self.previous_counters.update(report.counters)
        self.note(f"image check: {report.summary()}")
        for text in report.faults[:40]:
            self.fault(f"image: {text}")
        if len(report.faults) > 40:
            self.fault(f"image: {len(report.faults) - 40} more faults")
        return report

    async def expect_no_errors(self):
        """A run without tampering or injected errors reports nothing."""
        status, address, count = await self.regs.error_registers()
        self.check(status == 0 and count == 0,
                   f"ERR_STATUS {status:#x}, ERR_ADDR {address:#x}, ERR_COUNT {count} in a run without faults")
