# Random upstream traffic for the engine's tests

import cocotb
from cocotb.triggers import Event

from model.bursts import FIXED, INCR, WRAP, beat_addresses, illegal, lane_masks
from model.golden import FULL_STROBE


# Burst mixes for tests that check something other than the burst types, which test_mee_bursts covers
NO_WRAP = {"line": 4, "incr": 2, "fixed": 1, "narrow": 2}


class RandomTraffic:
    """Workers issuing random bursts over chosen pages, with at most one write per line in flight.

    kinds weighs the burst shapes: "line" (one full-width beat), "incr",
    "wrap", "fixed" and "narrow". Writes are full or partial at random.
    """

    def __init__(self, env, rng, pages, workers=8, read_share=0.5, partial_share=0.3, kinds=None, ids=16,
                 hot_line=None, hot_share=0.0, lines=None):
        self.env = env
        self.rng = rng
        self.pages = list(pages)
        self.lines = lines
        self.workers = workers
        self.read_share = read_share
        self.partial_share = partial_share
        self.kinds = kinds or {"line": 4, "incr": 2, "wrap": 1, "fixed": 1, "narrow": 2}
        self.ids = ids
        self.hot_line = hot_line
        self.hot_share = hot_share
        self.busy = set()
        self.completed = {"read": 0, "write": 0}
        self.lines_done = {"read": 0, "write": 0}
        self.shapes = {}
        self.remaining = 0
        self.done = Event()

    def _address(self):
        geometry = self.env.geometry
        if self.hot_line is not None and self.rng.random() < self.hot_share:
            return self.hot_line
        if self.lines is not None:
            return self.rng.choice(self.lines)
        return geometry.line_address(self.rng.choice(self.pages), self.rng.randrange(64))

    def _shape(self):
        rng = self.rng
        kind = rng.choices(list(self.kinds), weights=list(self.kinds.values()))[0]
        line = self._address()
        if kind == "line":
            return kind, line, 6, 1, INCR
        if kind == "incr":
            return kind, line, 6, rng.randint(2, 4), INCR
        if kind == "wrap":
            size = rng.randrange(7)
            beats = rng.choice((2, 4, 8, 16))
            address = line + (rng.randrange(64) & ~((1 << size) - 1))
            return kind, address, size, beats, WRAP
        if kind == "fixed":
            size = rng.randrange(7)
            return kind, line + rng.randrange(64), size, rng.randint(1, 4), FIXED
        size = rng.randrange(6)
        beats = rng.randint(1, 8)
        return kind, line + rng.randrange(64), size, beats, INCR

    def _next(self):
        """A legal burst that stays in the data region, or None after several tries."""
        geometry = self.env.geometry
        for _ in range(20):
            kind, address, size, beats, burst = self._shape()
            if illegal(address, size, beats, burst):
                continue
            addresses = beat_addresses(address, size, beats, burst)
            lines = {beat & ~63 for beat in addresses}
            if any(geometry.region_of(line) != "data" for line in lines):
                continue
            if any(address // 4096 != addresses[0] // 4096 for address in addresses):
                continue
            return kind, address, size, beats, burst, lines
        return None

    async def _worker(self, number):
        rng = self.rng
        env = self.env
        while self.remaining > 0:
            shape = self._next()
            if shape is None:
                continue
            kind, address, size, beats, burst, lines = shape
            ident = rng.randrange(self.ids)
            if rng.random() < self.read_share:
                self.remaining -= 1
                item = await env.master.read(address, size, beats, burst, ident=ident)
                self.completed["read"] += 1
                self.lines_done["read"] += len(lines)
            else:
                if lines & self.busy:
                    await env.cycles(1)
                    continue
                self.remaining -= 1
                self.busy |= lines
                data = [rng.randbytes(64) for _ in range(beats)]
                strobes = []
                for mask in lane_masks(address, size, beats, burst):
                    if rng.random() < self.partial_share:
                        mask &= rng.getrandbits(64)
                    strobes.append(mask)
                await env.master.write(address, size, beats, burst, data, strobes, ident=ident)
                self.busy -= lines
                self.completed["write"] += 1
                self.lines_done["write"] += len(lines)
            key = f"{kind} {'INCR' if burst == INCR else 'WRAP' if burst == WRAP else 'FIXED'} size {1 << size}"
            self.shapes[key] = self.shapes.get(key, 0) + 1

    async def _hot_writer(self, count):
        env = self.env
        line = self.hot_line
        for _ in range(count):
            while line in self.busy:
                await env.cycles(1)
            self.busy.add(line)
            strobe = FULL_STROBE if self.rng.random() < 0.7 else self.rng.getrandbits(64)
            await env.master.write(line, 6, 1, INCR, [self.rng.randbytes(64)], [strobe], ident=self.ids)
            self.busy.discard(line)
            self.completed["write"] += 1
            self.lines_done["write"] += 1

    async def run(self, bursts, hot_writes=0):
        self.remaining = bursts
        tasks = [cocotb.start_soon(self._worker(number)) for number in range(self.workers)]
        if hot_writes:
            tasks.append(cocotb.start_soon(self._hot_writer(hot_writes)))
        for task in tasks:
            await task
        self.env.note(f"traffic done: {self.completed['read']} reads and {self.completed['write']} writes, "
                      f"{self.lines_done['read'] + self.lines_done['write']} line operations")
