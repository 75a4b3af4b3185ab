# Upstream burst master on the AXI4 pins

import random
from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge, Timer

from model.bursts import BURST_NAMES, beat_addresses, illegal, lane_masks
from model.golden import RESP_NAMES, worst_response

LINE_BYTES = 64


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


def random_beats(rng, address, size, beats, burst, strobe_rate=0.7):
    """Random data on every lane and random strobes inside the lanes AXI4 gives each beat."""
    data = [bytes(rng.randrange(256) for _ in range(LINE_BYTES)) for _ in range(beats)]
    strobes = []
    for mask in lane_masks(address, size, beats, burst):
        if strobe_rate >= 1.0:
            strobes.append(mask)
            continue
        picked = 0
        for lane in range(LINE_BYTES):
            if mask >> lane & 1 and rng.random() < strobe_rate:
                picked |= 1 << lane
        strobes.append(picked)
    return data, strobes


class Burst:
    """One upstream burst, with its responses once it has finished."""

    def __init__(self, kind, ident, address, size, beats, burst, data=None, strobes=None, hold_data=False):
        self.kind = kind
        self.ident = ident
        self.address = address
        self.size = size
        self.beats = beats
        self.burst = burst
        self.data = data
        self.strobes = strobes
        self.hold_data = hold_data
        self.sideband = 0
        self.sent_beats = 0
        self.address_cycle = None
        self.data_cycle = None
        self.first_beat_cycle = None
        self.response = None
        self.beat_responses = []
        self.read_data = []
        self.aborted = False
        self.finished = Event()

    def describe(self):
        return (f"{self.kind} id {self.ident:#04x} at {self.address:#x}, {BURST_NAMES[self.burst]} "
                f"size {1 << self.size}, {self.beats} beats")


class BurstMaster:
    """AXI4 master that drives the upstream pins itself, for bursts the bus library gets wrong.

    Bursts are issued in order on each channel, W beats follow the AW order
    and may be held back, and every B and R beat is matched to the oldest
    burst of its ID. A response with nothing outstanding for its ID is a fault.
    The master is reset with the block when the environment resets its
    neighbours, and every burst it holds then ends as aborted.
    """

    AW_FIELDS = ("id", "addr", "len", "size", "burst", "lock", "cache", "prot", "qos")

    def __init__(self, env, group="up", ready_rate=1.0, seed=1):
        self.env = env
        self.memory = env.golden
        self.rng = random.Random(seed)
        self.ready_rate = ready_rate
        dut = env.dut

        def pin(name):
            return getattr(dut, f"i_{group}_{name}") if hasattr(dut, f"i_{group}_{name}") else getattr(dut, f"o_{group}_{name}")

        self.aw = {field: pin(f"aw{field}") for field in self.AW_FIELDS}
        self.ar = {field: pin(f"ar{field}") for field in self.AW_FIELDS}
        self.awvalid, self.awready = pin("awvalid"), pin("awready")
        self.arvalid, self.arready = pin("arvalid"), pin("arready")
        self.wdata, self.wstrb, self.wlast = pin("wdata"), pin("wstrb"), pin("wlast")
        self.wvalid, self.wready = pin("wvalid"), pin("wready")
        self.bid, self.bresp, self.bvalid, self.bready = pin("bid"), pin("bresp"), pin("bvalid"), pin("bready")
        self.rid, self.rdata, self.rresp = pin("rid"), pin("rdata"), pin("rresp")
        self.rlast, self.rvalid, self.rready = pin("rlast"), pin("rvalid"), pin("rready")

        self.aw_queue = deque()
        self.w_queue = deque()
        self.ar_queue = deque()
        self.writes = {}
        self.reads = {}
        self.in_reset = False
        self.aborted = 0
        self.lines_completed = 0
        self.drive_aw = self.drive_w = self.drive_ar = self.drive_b = self.drive_r = 0
        env.up.detach()
        self._all_low()
        env.masters.append(self)
        self.last_progress = 0
        self._task = cocotb.start_soon(self._run())
        self._watchdog = cocotb.start_soon(self._watch_progress())

    # Issue and wait

    def issue_write(self, ident, address, size, beats, burst, data, strobes, hold_data=False, sideband=0):
        reason = illegal(address, size, beats, burst)
        if reason:
            raise ValueError(f"illegal burst: {reason}")
        item = Burst("write", ident, address, size, beats, burst, data, strobes, hold_data)
        item.sideband = sideband
        self.aw_queue.append(item)
        self.w_queue.append(item)
        return item

    def issue_read(self, ident, address, size, beats, burst, sideband=0):
        reason = illegal(address, size, beats, burst)
        if reason:
            raise ValueError(f"illegal burst: {reason}")
        item = Burst("read", ident, address, size, beats, burst)
        item.sideband = sideband
        self.ar_queue.append(item)
        return item

    def release_data(self, item):
        item.hold_data = False

    @property
    def idle(self):
        return not (self.aw_queue or self.w_queue or self.ar_queue
                    or any(self.writes.values()) or any(self.reads.values()))

    async def wait_idle(self):
        while not self.idle:
            await RisingEdge(self.env.clock)

    # Checked bursts

    def start_write(self, address, size, beats, burst, data, strobes, ident=0, hold_data=False, sideband=0):
        """Record a write in the flat memory and issue it; finish_write() checks it."""
        addresses = beat_addresses(address, size, beats, burst)
        ticket = self.memory.begin_write(list(zip(addresses, strobes, data)))
        return ticket, self.issue_write(ident, address, size, beats, burst, data, strobes, hold_data, sideband)

    async def finish_write(self, started):
        ticket, item = started
        await item.finished.wait()
        if item.aborted:
            return None
        allow_error = self.env.integrity_failure_expected or self.env.write_errors_expected
        for fault in self.memory.end_write(ticket, item.response, allow_error=allow_error):
            self.env.fault(f"upstream {fault} ({item.describe()})")
        return item.response

    def start_read(self, address, size, beats, burst, ident=0, sideband=0):
        addresses = beat_addresses(address, size, beats, burst)
        ticket = self.memory.begin_read(addresses)
        return ticket, self.issue_read(ident, address, size, beats, burst, sideband)

    async def finish_read(self, started):
        ticket, item = started
        await item.finished.wait()
        if item.aborted:
            return None
        beats_seen = []
        for mask, data, response in zip(lane_masks(item.address, item.size, item.beats, item.burst),
                                        item.read_data, item.beat_responses):
            first = (mask & -mask).bit_length() - 1
            beats_seen.append((first, mask.bit_length(), data, response))
        for fault in self.memory.end_read(ticket, beats_seen, allow_error=self.env.integrity_failure_expected):
            self.env.fault(f"upstream {fault} ({item.describe()})")
        return item

    async def write(self, address, size, beats, burst, data, strobes, ident=0, hold_data=False, sideband=0):
        """Write a burst checked against the flat memory; returns the B response, or None when a reset aborted it."""
        return await self.finish_write(self.start_write(address, size, beats, burst, data, strobes, ident,
                                                        hold_data, sideband))

    async def read(self, address, size, beats, burst, ident=0, sideband=0):
        """Read a burst and check the whole line of every beat; returns the finished Burst, or None when aborted."""
        return await self.finish_read(self.start_read(address, size, beats, burst, ident, sideband))

    # Reset

    def hold_reset(self, asserted):
        self.in_reset = asserted
        if not asserted:
            self._drive()
            return
        pending = list(self.aw_queue) + list(self.w_queue) + list(self.ar_queue)
        for queue in list(self.writes.values()) + list(self.reads.values()):
            pending += list(queue)
        for item in {id(item): item for item in pending}.values():
            item.aborted = True
            item.finished.set()
            self.aborted += 1
        self.aw_queue.clear()
        self.w_queue.clear()
        self.ar_queue.clear()
        self.writes = {}
        self.reads = {}
        self._all_low()

    def _all_low(self):
        self.driven = {}
        for signal in (self.awvalid, self.wvalid, self.arvalid, self.bready, self.rready, self.wlast):
            signal.value = 0
        self.drive_aw = self.drive_w = self.drive_ar = self.drive_b = self.drive_r = 0

    async def _watch_progress(self, limit=20000, step=1000):
        """End the test when bursts are outstanding and no response has come for limit cycles."""
        while True:
            await Timer(step * self.env.config.period_ns, unit="ns")
            cycle = self.env.cycle()
            if self.idle or self.in_reset:
                self.last_progress = cycle
            elif cycle - self.last_progress > limit:
                outstanding = sum(len(queue) for queue in self.writes.values()) + \
                    sum(len(queue) for queue in self.reads.values())
                raise AssertionError(f"no upstream response for {cycle - self.last_progress} cycles with "
                                     f"{outstanding} bursts accepted and {len(self.aw_queue) + len(self.ar_queue)} "
                                     f"waiting to be accepted")

    # Cycle loop

    async def _run(self):
        edge = RisingEdge(self.env.clock)
        while True:
            await edge
            if self.in_reset:
                continue
            self._sample()
            self._drive()

    def _sample(self):
        cycle = self.env.cycle()
        if self.drive_aw and _high(self.awready):
            item = self.aw_queue.popleft()
            item.address_cycle = cycle
            self.writes.setdefault(item.ident, deque()).append(item)
            self.drive_aw = 0
        if self.drive_w and _high(self.wready):
            item = self.w_queue[0]
            item.sent_beats += 1
            if item.sent_beats == item.beats:
                item.data_cycle = cycle
                self.w_queue.popleft()
            self.drive_w = 0
        if self.drive_ar and _high(self.arready):
            item = self.ar_queue.popleft()
            item.address_cycle = cycle
            self.reads.setdefault(item.ident, deque()).append(item)
            self.drive_ar = 0
        if self.drive_b and _high(self.bvalid):
            self.last_progress = cycle
            self._take_b(int(self.bid.value), int(self.bresp.value))
        if self.drive_r and _high(self.rvalid):
            self.last_progress = cycle
            self._take_r(int(self.rid.value), int(self.rresp.value), int(self.rdata.value), _high(self.rlast))

    def _take_b(self, ident, response):
        queue = self.writes.get(ident)
        if not queue:
            self.env.fault(f"upstream B {RESP_NAMES.get(response, response)} with ID {ident:#04x} and no write outstanding")
            return
        item = queue[0]
        if item.sent_beats < item.beats:
            self.env.fault(f"upstream B before the last W beat of {item.describe()}")
        queue.popleft()
        item.response = response
        item.finished.set()
        self.lines_completed += item.beats

    def _take_r(self, ident, response, data, last):
        queue = self.reads.get(ident)
        if not queue:
            self.env.fault(f"upstream R {RESP_NAMES.get(response, response)} with ID {ident:#04x} and no read outstanding")
            return
        item = queue[0]
        if not item.beat_responses:
            item.first_beat_cycle = self.env.cycle()
        item.beat_responses.append(response)
        item.read_data.append(data.to_bytes(LINE_BYTES, "little"))
        end = len(item.beat_responses) == item.beats
        if last != end:
            self.env.fault(f"upstream RLAST {int(last)} on beat {len(item.beat_responses) - 1} of {item.describe()}")
        if end or last:
            self.lines_completed += item.beats
            queue.popleft()
            item.response = worst_response(item.beat_responses)
            item.finished.set()

    def _present_address(self, pins, item):
        pins["id"].value = item.ident
        pins["addr"].value = item.address
        pins["len"].value = item.beats - 1
        pins["size"].value = item.size
        pins["burst"].value = item.burst
        pins["lock"].value = item.sideband & 1
        pins["cache"].value = item.sideband >> 1 & 0xF
        pins["prot"].value = item.sideband >> 5 & 0x7
        pins["qos"].value = item.sideband >> 8 & 0xF

    def _drive(self):
        # Write a pin only when it changes, because pin writes are the costliest step of a cycle
        if not self.drive_aw and self.aw_queue:
            self._present_address(self.aw, self.aw_queue[0])
            self.drive_aw = 1
        self._set("awvalid", self.drive_aw)

        if not self.drive_w and self.w_queue and not self.w_queue[0].hold_data:
            item = self.w_queue[0]
            beat = item.sent_beats
            self.wdata.value = int.from_bytes(item.data[beat], "little")
            self.wstrb.value = item.strobes[beat]
            self.wlast.value = 1 if beat == item.beats - 1 else 0
            self.drive_w = 1
        self._set("wvalid", self.drive_w)

        if not self.drive_ar and self.ar_queue:
            self._present_address(self.ar, self.ar_queue[0])
            self.drive_ar = 1
        self._set("arvalid", self.drive_ar)

        rate = self.ready_rate
        self.drive_b = 1 if rate >= 1.0 or self.rng.random() < rate else 0
        self.drive_r = 1 if rate >= 1.0 or self.rng.random() < rate else 0
        self._set("bready", self.drive_b)
        self._set("rready", self.drive_r)

    def _set(self, name, value):
        if self.driven.get(name) != value:
            self.driven[name] = value
            getattr(self, name).value = value
