# DRAM controller model for the engine's downstream port

import hashlib
import heapq
import math
import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

LINE_BYTES = 64
OKAY = 0
SLVERR = 2


def _high(signal):
    try:
        return int(signal.value) == 1
    except ValueError:
        return False


class _Job:
    __slots__ = ("ident", "address", "beats", "due", "data", "strobes", "error", "stray")

    def __init__(self, ident, address, beats, due, stray=False):
        self.ident = ident
        self.address = address
        self.beats = beats
        self.due = due
        self.data = None
        self.strobes = None
        self.error = False
        self.stray = stray


class _Responder:
    """Per-ID queues whose heads become ready at their due cycle."""

    def __init__(self, rng):
        self.rng = rng
        self.queues = {}
        self.heads = []
        self.ready = []
        self.sequence = 0
        self.outstanding = 0

    def add(self, job, cycle):
        queue = self.queues.setdefault(job.ident, deque())
        queue.append(job)
        self.outstanding += 1
        if len(queue) == 1:
            self._schedule(job, cycle)

    def _schedule(self, job, cycle):
        self.sequence += 1
        heapq.heappush(self.heads, (max(job.due, cycle), self.sequence, job.ident))

    def pick(self, cycle):
        while self.heads and self.heads[0][0] <= cycle:
            self.ready.append(heapq.heappop(self.heads)[2])
        if not self.ready:
            return None
        index = self.rng.randrange(len(self.ready))
        self.ready[index], self.ready[-1] = self.ready[-1], self.ready[index]
        return self.queues[self.ready.pop()][0]

    def retire(self, job, cycle):
        queue = self.queues[job.ident]
        queue.popleft()
        self.outstanding -= 1
        if queue:
            self._schedule(queue[0], cycle)


class DramModel:
    """AXI4 slave with fixed latency, random backpressure and error injection.

    cocotbext-axi's AxiRam serves one burst at a time and has no latency
    setting, so it cannot keep a pipelined engine busy at L = 80. This model
    keeps its memory interface (read and write for direct access) and adds
    the latency, backpressure, error injection and checks of the engine's
    downstream rules.

    Responses come back in order per ID and in any order across IDs. Unwritten
    memory reads as a pattern derived from the address, never as zero, unless
    default_line(address) gives the line's contents (the INIT image of a large
    tree). A full write whose data equals default_line is not stored, so such
    a tree costs no memory.
    """

    def __init__(self, dut, clock, latency=80, jitter=0, accept_rate=1.0, response_rate=1.0,
                 seed=1, fill="pattern", group="dn", log=None):
        self.dut = dut
        self.clock = clock
        self.latency = latency
        self.jitter = jitter
        self.accept_rate = accept_rate
        self.response_rate = response_rate
        self.rng = random.Random(seed)
        self.fill = fill
        self.seed = seed
        self.log = log or dut._log
        self.memory = {}
        self.cycle = 0
        self.faults = []
        self.error_plan = {"read": {}, "write": {}}
        self.error_log = []
        self.request_log = deque(maxlen=4096)
        self.reads = _Responder(self.rng)
        self.writes = _Responder(self.rng)
        self.address_queue = deque()
        self.data_bursts = deque()
        self.data_beats = []
        self.read_job = None
        self.read_beat = 0
        self.write_job = None
        self.in_reset = False
        self.hold_write_data = False
        self.stray = {"read": deque(), "write": deque()}
        self.stray_log = []
        self.stats = {"reads": 0, "writes": 0, "read_errors": 0, "write_errors": 0, "max_reads": 0, "max_writes": 0}

        self.awvalid = getattr(dut, f"o_{group}_awvalid")
        self.awready = getattr(dut, f"i_{group}_awready")
        self.awid = getattr(dut, f"o_{group}_awid")
        self.awaddr = getattr(dut, f"o_{group}_awaddr")
        self.awlen = getattr(dut, f"o_{group}_awlen")
        self.awsize = getattr(dut, f"o_{group}_awsize")
        self.awburst = getattr(dut, f"o_{group}_awburst")
        self.wvalid = getattr(dut, f"o_{group}_wvalid")
        self.wready = getattr(dut, f"i_{group}_wready")
        self.wdata = getattr(dut, f"o_{group}_wdata")
        self.wstrb = getattr(dut, f"o_{group}_wstrb")
        self.wlast = getattr(dut, f"o_{group}_wlast")
        self.bvalid = getattr(dut, f"i_{group}_bvalid")
        self.bready = getattr(dut, f"o_{group}_bready")
        self.bid = getattr(dut, f"i_{group}_bid")
        self.bresp = getattr(dut, f"i_{group}_bresp")
        self.arvalid = getattr(dut, f"o_{group}_arvalid")
        self.arready = getattr(dut, f"i_{group}_arready")
        self.arid = getattr(dut, f"o_{group}_arid")
        self.araddr = getattr(dut, f"o_{group}_araddr")
        self.arlen = getattr(dut, f"o_{group}_arlen")
        self.arsize = getattr(dut, f"o_{group}_arsize")
        self.arburst = getattr(dut, f"o_{group}_arburst")
        self.rvalid = getattr(dut, f"i_{group}_rvalid")
        self.rready = getattr(dut, f"o_{group}_rready")
        self.rid = getattr(dut, f"i_{group}_rid")
        self.rdata = getattr(dut, f"i_{group}_rdata")
        self.rresp = getattr(dut, f"i_{group}_rresp")
        self.rlast = getattr(dut, f"i_{group}_rlast")

        self.default_line = None
        self.lean_writes = False
        self.lean_bids = deque()
        self.lean_addresses = deque()
        self.lean_checked = 0
        self.lean_sample = 16
        self.ready_low_reported = False
        self.clock_cycle = None
        self.extra_latency = {}
        self.address_ready_period = 0
        self.touched = set()
        self.full_strobe_required = lambda address: True
        self.addresses_accepted = 0
        self.beats_accepted = 0
        self.write_cycles = deque(maxlen=4096)
        self.awlock = getattr(dut, f"o_{group}_awlock")
        self.awcache = getattr(dut, f"o_{group}_awcache")
        self.awprot = getattr(dut, f"o_{group}_awprot")
        self.awqos = getattr(dut, f"o_{group}_awqos")
        self.arlock = getattr(dut, f"o_{group}_arlock")
        self.arcache = getattr(dut, f"o_{group}_arcache")
        self.arprot = getattr(dut, f"o_{group}_arprot")
        self.arqos = getattr(dut, f"o_{group}_arqos")

        self.drive_ar = 0
        self.drive_aw = 0
        self.drive_w = 0
        self.drive_r = 0
        self.drive_b = 0
        for signal in (self.awready, self.wready, self.arready, self.bvalid, self.rvalid):
            signal.value = 0
        for signal in (self.bid, self.bresp, self.rid, self.rdata, self.rresp, self.rlast):
            signal.value = 0
        self._task = None

    # Memory access for tests and the image checker

    def _line(self, line_address):
        line = self.memory.get(line_address)
        if line is None:
            default = self.default_line(line_address) if self.default_line else None
            if default is not None:
                return bytearray(default)
            if self.fill == "zero":
                line = bytearray(LINE_BYTES)
            else:
                key = (self.seed << 40 | line_address).to_bytes(16, "little")
                line = bytearray(hashlib.blake2b(key, digest_size=LINE_BYTES).digest())
            self.memory[line_address] = line
        return line

    def read(self, address, length):
        result = bytearray()
        while length > 0:
            offset = address % LINE_BYTES
            take = min(length, LINE_BYTES - offset)
            result += self._line(address - offset)[offset:offset + take]
            address += take
            length -= take
        return bytes(result)

    def peek(self, address):
        """A whole 64-byte line, for tamper tests and the image check."""
        return self.read(address - address % LINE_BYTES, LINE_BYTES)

    def poke(self, address, data):
        """Replace a whole line behind the engine's back."""
        self.write(address - address % LINE_BYTES, data)

    def flip_bit(self, address, bit):
        """Flip bit of a line, bit n being bit n of the line on the data bus."""
        line = bytearray(self.peek(address))
        line[bit // 8] ^= 1 << (bit % 8)
        self.poke(address, line)

    def write(self, address, data):
        self.touched.add(address - address % LINE_BYTES)
        data = bytes(data)
        position = 0
        while position < len(data):
            offset = address % LINE_BYTES
            take = min(len(data) - position, LINE_BYTES - offset)
            self._line(address - offset)[offset:offset + take] = data[position:position + take]
            address += take
            position += take

    # Error injection

    def inject_error(self, kind, address, count=1):
        """Answer the next count accesses of kind "read" or "write" to the 64-byte block at address with SLVERR."""
        plan = self.error_plan[kind]
        line_address = address - address % LINE_BYTES
        plan[line_address] = plan.get(line_address, 0) + count

    def fail_always(self, kind, address):
        """Answer every access of a kind to the 64-byte block at address with SLVERR until clear_errors()."""
        self.inject_error(kind, address, math.inf)

    def clear_errors(self, kind, address):
        self.error_plan[kind].pop(address - address % LINE_BYTES, None)

    def send_stray(self, kind, ident, count=1, beats=1):
        """Present count responses of kind "read" (R bursts of beats beats, RLAST on the last) or "write" (B) with an ID, as soon as the channel is free."""
        for _ in range(count):
            self.stray[kind].append(ident if beats == 1 else (ident, beats))

    def _take_error(self, kind, job):
        plan = self.error_plan[kind]
        if not plan:
            return False
        hit = False
        for beat in range(job.beats):
            line_address = job.address + LINE_BYTES * beat
            if plan.get(line_address, 0) > 0:
                plan[line_address] -= 1
                if plan[line_address] == 0:
                    del plan[line_address]
                hit = True
        if hit:
            self.error_log.append((self.cycle, kind, job.address, job.ident))
            self.stats[f"{kind}_errors"] += 1
        return hit

    # Control

    def start(self):
        if self._task is None:
            self._task = cocotb.start_soon(self._run())

    def hold_reset(self, asserted):
        """Reset with the block: drop every request and response, and drive no valid or ready while asserted."""
        self.in_reset = asserted
        if not asserted:
            return
        self.reads = _Responder(self.rng)
        self.writes = _Responder(self.rng)
        self.abandon_half_writes()
        self.read_job = None
        self.read_beat = 0
        self.write_job = None
        for kind in self.stray:
            self.stray[kind].clear()
        self.drive_ar = self.drive_aw = self.drive_w = self.drive_r = self.drive_b = 0
        for signal in (self.awready, self.wready, self.arready, self.bvalid, self.rvalid):
            signal.value = 0

    def abandon_half_writes(self):
        """Drop write addresses without data and data without addresses, as a controller reset with the block would."""
        dropped = len(self.address_queue) + len(self.data_bursts) + (1 if self.data_beats else 0)
        self.address_queue.clear()
        self.data_bursts.clear()
        self.data_beats = []
        return dropped

    def requests_since(self, cycle, kind=None, low=0, high=1 << 40):
        """Logged requests from a cycle on, optionally of one kind and inside [low, high)."""
        return [entry for entry in self.request_log
                if entry[0] >= cycle and (kind is None or entry[1] == kind) and low <= entry[2] < high]

    @property
    def outstanding(self):
        return self.reads.outstanding + self.writes.outstanding + len(self.address_queue)

    def fault(self, text):
        self.faults.append(f"cycle {self.cycle}: downstream {text}")
        self.log.error("cycle %d: downstream %s", self.cycle, text)

    # Cycle loop

    async def _run(self):
        edge = RisingEdge(self.clock)
        rng = self.rng
        while True:
            await edge
            self.cycle = self.clock_cycle() if self.clock_cycle else self.cycle + 1
            cycle = self.cycle
            if self.in_reset:
                continue
            if self.lean_writes:
                self._lean_cycle()
                continue

            # Take handshakes of the edge just passed
            if self.drive_ar and _high(self.arvalid):
                self._accept_read(cycle)
            if self.drive_aw and _high(self.awvalid):
                self._accept_write_address()
            if self.drive_w and _high(self.wvalid):
                self._accept_write_data()
            if self.drive_r:
                if _high(self.rready):
                    self._read_beat_taken(cycle)
                elif not self.ready_low_reported:
                    self.ready_low_reported = True
                    self.fault("RREADY low outside reset")
            if self.drive_b and not _high(self.bready) and not self.ready_low_reported:
                self.ready_low_reported = True
                self.fault("BREADY low outside reset")
            if self.drive_b and _high(self.bready):
                if self.write_job.stray:
                    self.stray_log.append((cycle, "write", self.write_job.ident))
                else:
                    self.writes.retire(self.write_job, cycle)
                self.write_job = None
                self.drive_b = 0
                self.bvalid.value = 0
            while self.address_queue and self.data_bursts:
                self._pair_write(cycle)

            # Drive ready with random backpressure
            accept = self.accept_rate
            ready = 1 if accept >= 1.0 or rng.random() < accept else 0
            if ready != self.drive_ar:
                self.drive_ar = ready
                self.arready.value = ready
            ready = 1 if accept >= 1.0 or rng.random() < accept else 0
            if self.address_ready_period:
                # AWREADY on every n-th cycle only
                ready = 1 if cycle % self.address_ready_period == 0 else 0
            if ready != self.drive_aw:
                self.drive_aw = ready
                self.awready.value = ready
            ready = 1 if accept >= 1.0 or rng.random() < accept else 0
            if self.hold_write_data:
                ready = 0
            if ready != self.drive_w:
                self.drive_w = ready
                self.wready.value = ready

            # Present responses
            respond = self.response_rate >= 1.0 or rng.random() < self.response_rate
            if not self.drive_r and respond:
                self._present_read(cycle)
            if not self.drive_b and (self.response_rate >= 1.0 or rng.random() < self.response_rate):
                self._present_write(cycle)

            outstanding = self.reads.outstanding
            if outstanding > self.stats["max_reads"]:
                self.stats["max_reads"] = outstanding
            outstanding = self.writes.outstanding
            if outstanding > self.stats["max_writes"]:
                self.stats["max_writes"] = outstanding

    def start_lean_writes(self):
        """Take a stream of writes at one per cycle with a B one cycle later, for INIT of a large tree.

        Every write address is checked, and the data of one write in
        lean_sample against default_line; the data is not stored. Reads are
        not taken meanwhile.
        """
        self.lean_writes = True
        self.lean_bids.clear()
        self.lean_addresses = deque()
        self.drive_ar = 0
        self.arready.value = 0
        self.drive_aw = self.drive_w = 1
        self.awready.value = 1
        self.wready.value = 1

    def stop_lean_writes(self):
        self.lean_writes = False
        if self.lean_addresses or self.lean_bids or self.drive_b:
            self.fault(f"lean writes stopped with {len(self.lean_addresses)} write addresses unpaired "
                       f"and {len(self.lean_bids) + self.drive_b} B responses owed")

    def _lean_cycle(self):
        # Handshakes of the edge just passed
        taken = False
        if self.drive_b and _high(self.bready):
            self.drive_b = 0
            taken = True
        if _high(self.awvalid):
            address = int(self.awaddr.value)
            ident = int(self.awid.value)
            if ident != (address >> 6) & 0xFF:
                self.fault(f"write to {address:#x} carries AWID {ident:#x}, not address bits 13:6")
            self.lean_addresses.append((address, ident))
            self.addresses_accepted += 1
        if _high(self.wvalid):
            self.beats_accepted += 1
            if not self.lean_addresses:
                self.fault("write beat accepted ahead of its AW")
            else:
                address, ident = self.lean_addresses.popleft()
                self.stats["writes"] += 1
                if self.stats["writes"] % self.lean_sample == 0:
                    image = int(self.wdata.value).to_bytes(LINE_BYTES, "little")
                    default = self.default_line(address) if self.default_line else None
                    self.lean_checked += 1
                    if image != default:
                        self.touched.add(address)
                        self.memory[address] = bytearray(image)
                self.lean_bids.append(ident)

        # Next B, or valid low once the last was taken
        if not self.drive_b and self.lean_bids:
            self.bid.value = self.lean_bids.popleft()
            self.bresp.value = OKAY
            self.drive_b = 1
            self.bvalid.value = 1
        elif taken:
            self.bvalid.value = 0

    def _check_request(self, kind, length, size, burst, address, sideband):
        if length != 0 or size != 6 or burst != 1 or address % LINE_BYTES:
            self.fault(f"{kind} request len {length} size {size} burst {burst} address {address:#x} "
                       "is not a single 64-byte INCR beat")
        if any(sideband):
            self.fault(f"{kind} request at {address:#x} drives lock, cache, prot or qos: {sideband}")

    def _accept_read(self, cycle):
        address = int(self.araddr.value)
        length = int(self.arlen.value)
        sideband = [int(signal.value) for signal in (self.arlock, self.arcache, self.arprot, self.arqos)]
        self._check_request("read", length, int(self.arsize.value), int(self.arburst.value), address, sideband)
        # Due one cycle early, because a response presented at the due edge is taken at the next one
        delay = self.latency - 1 + (self.rng.randint(0, self.jitter) if self.jitter else 0)
        delay += self.extra_latency.get(address - address % LINE_BYTES, 0)
        job = _Job(int(self.arid.value), address - address % LINE_BYTES, length + 1, cycle + delay)
        self.reads.add(job, cycle)
        self.request_log.append((cycle, "read", job.address, job.ident))
        self.stats["reads"] += 1

    def _accept_write_address(self):
        address = int(self.awaddr.value)
        length = int(self.awlen.value)
        sideband = [int(signal.value) for signal in (self.awlock, self.awcache, self.awprot, self.awqos)]
        self._check_request("write", length, int(self.awsize.value), int(self.awburst.value), address, sideband)
        ident = int(self.awid.value)
        if ident != (address >> 6) & 0xFF:
            self.fault(f"write to {address:#x} carries AWID {ident:#x}, not address bits 13:6")
        self.addresses_accepted += 1
        self.write_cycles.append(self.cycle)
        self.address_queue.append((ident, address - address % LINE_BYTES, length + 1))
        self.request_log.append((self.cycle, "write", address - address % LINE_BYTES, ident))

    def _accept_write_data(self):
        strobe = int(self.wstrb.value)
        if strobe == 0:
            self.fault("write beat with no strobe set")
        self.beats_accepted += 1
        if self.beats_accepted > self.addresses_accepted:
            self.fault("write beat accepted ahead of its AW")
        self.data_beats.append((int(self.wdata.value), strobe))
        if _high(self.wlast):
            self.data_bursts.append(self.data_beats)
            self.data_beats = []

    def _pair_write(self, cycle):
        ident, address, beats = self.address_queue.popleft()
        data = self.data_bursts.popleft()
        if len(data) != beats:
            self.fault(f"write to {address:#x} with {beats} beats in AWLEN but {len(data)} data beats")
        if data and data[0][1] != (1 << LINE_BYTES) - 1 and self.full_strobe_required(address):
            self.fault(f"write to {address:#x} carries strobes {data[0][1]:#018x}, not full strobes")
        delay = self.latency - 1 + (self.rng.randint(0, self.jitter) if self.jitter else 0)
        job = _Job(ident, address, beats, cycle + delay)
        job.data = data
        self.writes.add(job, cycle)
        self.stats["writes"] += 1

    def _present_read(self, cycle):
        job = self.read_job
        if job is None and self.stray["read"]:
            ident = self.stray["read"].popleft()
            ident, beats = ident if isinstance(ident, tuple) else (ident, 1)
            job = self.read_job = _Job(ident, 0, beats, cycle, stray=True)
            self.read_beat = 0
        if job is None:
            job = self.reads.pick(cycle)
            if job is None:
                return
            self.read_job = job
            self.read_beat = 0
            job.error = self._take_error("read", job)
        address = job.address + LINE_BYTES * self.read_beat
        self.rid.value = job.ident
        self.rdata.value = int.from_bytes(self._line(address), "little")
        self.rresp.value = SLVERR if job.error else OKAY
        self.rlast.value = 1 if self.read_beat == job.beats - 1 else 0
        self.rvalid.value = 1
        self.drive_r = 1

    def _read_beat_taken(self, cycle):
        self.read_beat += 1
        if self.read_job.stray:
            self.stray_log.append((cycle, "read", self.read_job.ident))
            if self.read_beat == self.read_job.beats:
                self.read_job = None
        elif self.read_beat == self.read_job.beats:
            self.reads.retire(self.read_job, cycle)
            self.read_job = None
        self.drive_r = 0
        self.rvalid.value = 0

    def _present_write(self, cycle):
        if self.stray["write"]:
            job = self.write_job = _Job(self.stray["write"].popleft(), 0, 1, cycle, stray=True)
            self.bid.value = job.ident
            self.bresp.value = OKAY
            self.bvalid.value = 1
            self.drive_b = 1
            return
        job = self.writes.pick(cycle)
        if job is None:
            return
        self.write_job = job
        job.error = self._take_error("write", job)
        if not job.error:
            for beat, (data, strobe) in enumerate(job.data):
                address = job.address + LINE_BYTES * beat
                if strobe == (1 << LINE_BYTES) - 1:
                    image = data.to_bytes(LINE_BYTES, "little")
                    default = self.default_line(address) if self.default_line else None
                    if default is not None and image == default and address not in self.memory:
                        continue
                    self.touched.add(address)
                    self.memory[address] = bytearray(image)
                    continue
                self.touched.add(address)
                line = self._line(address)
                self.memory[address] = line
                image = data.to_bytes(LINE_BYTES, "little")
                for index in range(LINE_BYTES):
                    if (strobe >> index) & 1:
                        line[index] = image[index]
        self.bid.value = job.ident
        self.bresp.value = SLVERR if job.error else OKAY
        self.bvalid.value = 1
        self.drive_b = 1
