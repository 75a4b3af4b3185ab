# Testbench environment

import logging
import os
from dataclasses import dataclass, field

import cocotb
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, RisingEdge, SimTimeoutError, with_timeout

from model import encoder
from model.flatmem import FlatMemory
from model.image import Geometry, ImageChecker, RingState

from . import regs as reg
from .dram import DramModel
from .regs import Registers
from .upstream import Upstream

PAGE_BYTES = 4096
CHUNK_BYTES = 512

# Parameters of the default build
DEFAULT_PARAMETERS = {
    "META_ENTRIES": 512,
    "READ_TRACKERS": 96,
    "WRITE_TRACKERS": 48,
    "BASE_ENTRIES": 64,
    "REGIONS": 8,
    "PAGE_BITS": 24,
    "DN_QUIET_CYCLES": 512,
}


def build_parameters():
    """Top-level parameters of the build under test, as the test runner passes them in TOP_PARAMETERS."""
    parameters = dict(DEFAULT_PARAMETERS)
    for item in os.environ.get("TOP_PARAMETERS", "").split():
        key, value = item.split("=")
        parameters[key] = int(value)
    return parameters


# Outputs that must stay low while reset is asserted
RESET_QUIET_OUTPUTS = [
    "o_up_awready",
    "o_up_wready",
    "o_up_arready",
    "o_up_bvalid",
    "o_up_rvalid",
    "o_dn_awvalid",
    "o_dn_wvalid",
    "o_dn_arvalid",
    "o_dn_bready",
    "o_dn_rready",
]


@dataclass
class EnvConfig:
    """Clock, downstream model and DRAM layout of one test."""

    period_ns: int = 2
    seed: int = 1
    latency: int = 80
    jitter: int = 0
    dn_accept_rate: float = 1.0
    dn_response_rate: float = 1.0
    up_ready_rate: float = 1.0
    page_count: int = 64
    page_bits: int = 24
    meta_base: int = 0x0010_0000
    ring_base: int = 0x0020_0000
    ring_entries: int = 1024
    reserve: int = 8
    pool_base: int = 0x2000
    pool_count: int = 256
    dram_fill: str = "pattern"
    codes: frozenset = field(default_factory=lambda: encoder.BUILT_CODES)


class Env:
    """Clock, reset, upstream master with scoreboard, DRAM model and registers of imc_top."""

    def __init__(self, dut, config=None):
        self.dut = dut
        self.config = config or EnvConfig()
        self.clock = dut.i_clk
        self.reset_signal = dut.i_rst_n
        self.log = logging.getLogger("cocotb.tb")
        self.faults = []
        self.memory = FlatMemory(self.config.page_count, self.config.page_bits)
        self.pool = set()
        self.base_lines = {}
        self.in_reset = True
        self.reset_signal.value = 0
        self._start_clock()
        self.dram = DramModel(
            dut,
            self.clock,
            latency=self.config.latency,
            jitter=self.config.jitter,
            accept_rate=self.config.dn_accept_rate,
            response_rate=self.config.dn_response_rate,
            seed=self.config.seed,
            fill=self.config.dram_fill,
            log=self.log,
        )
        self.up = Upstream(self)
        self.regs = Registers(self, seed=self.config.seed)
        self.masters = []
        self._drive_idle_inputs()
        self.dram.start()
        cocotb.start_soon(self._watch_reset())

    # Time and reporting

    def cycle(self):
        return int(get_sim_time("ns") // self.config.period_ns)

    def note(self, text):
        self.log.info("cycle %d: %s", self.cycle(), text)

    def fault(self, text, show=False):
        """Record a failure; the first 60 are logged, and any that show is set for."""
        self.faults.append(f"cycle {self.cycle()}: {text}")
        if show or len(self.faults) <= 60:
            self.log.error("cycle %d: %s", self.cycle(), text)

    def finish(self):
        """Fail the test on any fault seen by the scoreboard, the DRAM model or the reset monitor."""
        faults = self.faults + self.dram.faults
        self.note(
            f"{self.memory.reads_checked} reads and {self.memory.writes_checked} writes checked, "
            f"{self.up.aborted} aborted by reset, {len(faults)} faults"
        )
        if faults:
            shown = "\n  ".join(faults[:10])
            raise AssertionError(f"{len(faults)} faults, first ones:\n  {shown}")

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.clock)

    async def drained(self, tasks, limit):
        """Wait for every task to end within limit cycles; False when some are still running then."""

        async def every():
            for task in tasks:
                await task

        try:
            await with_timeout(every(), limit * self.config.period_ns, "ns")
        except SimTimeoutError:
            return False
        return True

    # Clock and reset

    def _start_clock(self):
        cocotb.start_soon(Clock(self.clock, self.config.period_ns, unit="ns").start())

    def _drive_idle_inputs(self):
        dut = self.dut
        for name in ("i_up_awvalid", "i_up_wvalid", "i_up_arvalid"):
            getattr(dut, name).value = 0
        dut.i_up_bready.value = 0
        dut.i_up_rready.value = 0

    def neighbours(self):
        return [self.dram, self.regs] + self.masters

    async def reset(self, cycles=10, neighbours=False, before_release=None):
        """Hold reset for some cycles; the flat space is lost.

        With neighbours set, the DRAM model, the APB driver and the burst
        masters are reset with the block, as the specification requires.
        Otherwise the DRAM model keeps its queues and delivers late responses,
        as a controller that leaves its reset later would. before_release is
        called in the last cycle of reset, so that what it issues is driven
        in the first cycle after it.
        """
        self.note("reset asserted" + (" with the neighbours" if neighbours else ""))
        self.in_reset = True
        self.reset_signal.value = 0
        if neighbours:
            for part in self.neighbours():
                part.hold_reset(True)
        await self.cycles(cycles)
        dropped = self.dram.abandon_half_writes()
        if dropped:
            self.note(f"downstream model dropped {dropped} half-sent writes")
        self.up.reset()
        self.memory.reset()
        self.pool = set()
        self.base_lines = {}
        if before_release:
            before_release()
        self.reset_signal.value = 1
        self.in_reset = False
        if neighbours:
            for part in self.neighbours():
                part.hold_reset(False)
        await RisingEdge(self.clock)
        self.note("reset released")

    async def _watch_reset(self):
        handles = [(name, getattr(self.dut, name)) for name in RESET_QUIET_OUTPUTS]
        edge = RisingEdge(self.clock)
        while True:
            if self.reset_signal.value != 0:
                await FallingEdge(self.reset_signal)
            # The first edge in reset clears the registers; check from the second one on
            await edge
            while str(self.reset_signal.value) == "0":
                await edge
                if str(self.reset_signal.value) != "0":
                    break
                for name, handle in handles:
                    if str(handle.value) != "0":
                        self.fault(f"{name} is {handle.value} while reset is asserted")

    # Bring-up and commands

    async def program_geometry(self):
        config = self.config
        regs = self.regs
        await regs.write_address(reg.META_BASE_LO, config.meta_base)
        await regs.write_address(reg.RING_BASE_LO, config.ring_base)
        await regs.write(reg.RING_ENTRIES, config.ring_entries)
        await regs.write(reg.PAGE_COUNT, config.page_count)
        await regs.write(reg.RESERVE, config.reserve)
        self.memory.page_count = config.page_count

    async def bring_up(self):
        """Program the geometry, INIT every page, add the pool and set ENABLE."""
        config = self.config
        await self.program_geometry()
        await self.init_pages(0, config.page_count)
        await self.pool_add(config.pool_base, config.pool_count)
        await self.enable(True)

    async def init_pages(self, first, count):
        started = self.cycle()
        await self.regs.init(first, count)
        self.memory.init_pages(first, count)
        self.note(f"INIT of {count} pages from {first} took {self.cycle() - started} cycles")

    async def pool_add(self, base, count):
        started = self.cycle()
        await self.regs.pool_add(base, count)
        self.pool.update(range(base, base + count))
        self.note(f"POOL_ADD of {count} chunks from {base:#x} took {self.cycle() - started} cycles")

    async def enable(self, enable):
        await self.regs.set_enable(enable)
        self.memory.enabled = enable

    async def base_load(self, index, data, **options):
        """Load a base line; the image check then decodes BASE codes of pages that use it."""
        loaded = await self.regs.base_load(index, data, **options)
        if loaded:
            self.base_lines[index] = bytes(data)
        return loaded

    def irq(self):
        return str(self.dut.o_irq.value) == "1"

    async def flush(self):
        await self.up.wait_idle()
        started = self.cycle()
        await self.regs.flush()
        self.note(f"FLUSH took {self.cycle() - started} cycles")

    # DRAM image

    def expected_line(self, page, line):
        return self.memory.final_state(page * PAGE_BYTES + 64 * line)

    async def check_image(self, codes=None):
        """Check the DRAM image after FLUSH and return the report; faults also go to the environment."""
        head, tail, free, pool = await self.regs.ring_state()
        config = self.config
        geometry = Geometry(config.meta_base, config.ring_base, config.ring_entries, config.page_count)
        checker = ImageChecker(
            self.dram.read,
            geometry,
            RingState(head, tail, free, pool),
            self.pool,
            self.expected_line,
            base_lines=self.base_lines,
            codes=codes or config.codes,
        )
        report = checker.check()
        if pool != len(self.pool):
            report.fault(f"POOL_CHUNKS reads {pool}, {len(self.pool)} chunks were added")
        self.note(f"image check: {report.summary()}")
        for index, text in enumerate(report.faults):
            self.fault(f"image: {text}", show=index < 20)
        return report
