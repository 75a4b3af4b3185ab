# Random upstream traffic against the flat memory, then the DRAM image

import os
import random

import cocotb
from cocotbext.axi import AxiLockType

from tb import Env, EnvConfig
from tb import regs as reg
from tb.upstream import FIXED, INCR, WRAP

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
PAGE_BYTES = 4096
OPERATIONS = 6000
WORKERS = 48
HOT_PAGES = 8
HOT_LINES = 8
IDS = 16

# Downstream accept and response rates and upstream ready rate, chosen by seed
PROFILES = [(1.0, 1.0, 1.0), (0.75, 0.8, 0.85), (0.5, 0.6, 0.6)]


class Traffic:
    """Random bursts over a hot set of pages, two reads to every write."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.page_count = env.config.page_count
        self.issued = {"read": 0, "write": 0}

    def page(self):
        draw = self.rng.random()
        if draw < 0.85:
            return self.rng.randrange(HOT_PAGES)
        if draw < 0.98:
            return self.rng.randrange(self.page_count)
        return self.page_count + self.rng.randrange(4)

    def offset(self):
        if self.rng.random() < 0.5:
            return 64 * self.rng.randrange(HOT_LINES) + self.rng.randrange(64)
        return self.rng.randrange(PAGE_BYTES)

    def burst(self, write):
        """Pick (address, length, burst, size) inside one page."""
        rng = self.rng
        size = 6 if rng.random() < 0.5 else rng.randrange(6)
        size_bytes = 1 << size
        base = self.page() * PAGE_BYTES
        kind = rng.choices((INCR, WRAP, FIXED), weights=(60, 25, 15))[0]
        if kind == WRAP:
            beats = rng.choice((2, 4, 8, 16))
            window = beats * size_bytes
            if write and size < 6 and window < 64:
                kind = INCR
            else:
                offset = self.offset() // size_bytes * size_bytes
                offset = min(offset, PAGE_BYTES - window)
                return base + offset, window, WRAP, size
        if kind == FIXED:
            beats = 1 if write and size < 6 else rng.randrange(1, 5)
            offset = self.offset() // size_bytes * size_bytes
            return base + offset, beats * size_bytes, FIXED, size
        beats = rng.randrange(1, 9) if rng.random() < 0.8 else rng.randrange(9, 33)
        beats = min(beats, PAGE_BYTES // size_bytes)
        offset = self.offset()
        aligned = offset // size_bytes * size_bytes
        if aligned + beats * size_bytes > PAGE_BYTES:
            aligned = PAGE_BYTES - beats * size_bytes
            offset = aligned
        return base + offset, aligned + beats * size_bytes - offset, INCR, size

    def data(self, length):
        draw = self.rng.random()
        if draw < 0.3:
            return bytes(length)
        if draw < 0.45:
            data = bytearray(length)
            for _ in range(self.rng.randrange(1, 4)):
                data[self.rng.randrange(length)] = self.rng.randrange(1, 256)
            return bytes(data)
        return self.rng.randbytes(length)

    def strobes(self, beats):
        if self.rng.random() < 0.7:
            return None
        return [self.rng.getrandbits(64) | (1 << self.rng.randrange(64)) for _ in range(beats)]

    def sideband(self):
        """Lock, cache, prot and qos, which the block ignores; an exclusive access must still get OKAY."""
        rng = self.rng
        return {
            "lock": AxiLockType.EXCLUSIVE if rng.random() < 0.05 else AxiLockType.NORMAL,
            "cache": rng.randrange(16),
            "prot": rng.randrange(8),
            "qos": rng.randrange(16),
        }

    async def worker(self, count):
        up = self.env.up
        rng = self.rng
        for _ in range(count):
            write = rng.random() < 1 / 3
            address, length, kind, size = self.burst(write)
            ident = rng.randrange(IDS) if rng.random() < 0.8 else rng.randrange(256)
            if write:
                self.issued["write"] += 1
                beats = (length + address % (1 << size) + (1 << size) - 1) // (1 << size)
                await up.write(address, self.data(length), awid=ident, burst=kind, size=size,
                               strobes=self.strobes(beats), **self.sideband())
            else:
                self.issued["read"] += 1
                await up.read(address, length, arid=ident, burst=kind, size=size, **self.sideband())


@cocotb.test()
async def test_random(dut):
    """Random bursts with downstream latency and backpressure, then FLUSH and the image check."""
    rng = random.Random(SEED)
    accept, respond, ready = PROFILES[SEED % len(PROFILES)]
    config = EnvConfig(seed=SEED, page_count=64, pool_count=384, latency=80, jitter=8,
                       dn_accept_rate=accept, dn_response_rate=respond)
    env = Env(dut, config)
    env.up.set_backpressure(random.Random(SEED + 1), ready)
    env.note(f"downstream accept rate {accept}, response rate {respond}, upstream ready rate {ready}")
    await env.reset()
    await env.bring_up()

    # Run the workers
    traffic = Traffic(env, rng)
    started = env.cycle()
    env.note(f"starting {OPERATIONS} bursts on {WORKERS} workers")
    tasks = [cocotb.start_soon(traffic.worker(OPERATIONS // WORKERS)) for _ in range(WORKERS)]
    for task in tasks:
        await task
    elapsed = env.cycle() - started
    lines = await env.regs.counter(reg.RD_LINES) + await env.regs.counter(reg.WR_LINES)
    env.note(
        f"{traffic.issued['read']} reads and {traffic.issued['write']} writes in {elapsed} cycles, "
        f"{lines} line operations ({lines / max(elapsed, 1):.2f} per cycle, not held to the target here)"
    )
    env.note(f"responses {sorted(env.up.responses.items())}")
    env.note(
        f"GROW {await env.regs.counter(reg.GROW)}, UNPACK {await env.regs.counter(reg.UNPACK)}, "
        f"FREE_CHUNKS {await env.regs.counter(reg.FREE_CHUNKS)}, downstream {env.dram.stats}"
    )

    # Read back the hot pages once traffic has settled
    env.note("reading hot pages back")
    for page in range(HOT_PAGES):
        await env.up.read(page * PAGE_BYTES, PAGE_BYTES, arid=page)

    await env.flush()
    await env.check_image()
    env.finish()
