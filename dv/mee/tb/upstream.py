# Upstream AXI master with scoreboard

from collections import deque

from cocotbext.axi import AxiBurstType, AxiMaster

from model.golden import FULL_STROBE, LINE_BYTES, RESP_NAMES

from .ports import axi_bus

INCR = AxiBurstType.INCR
WRAP = AxiBurstType.WRAP
FIXED = AxiBurstType.FIXED


def beat_count(address, length, size):
    size_bytes = 1 << size
    return (length + address % size_bytes + size_bytes - 1) // size_bytes


def beat_address(address, size, beats, burst, index):
    """Address of beat index of a burst, as AXI4 defines it."""
    size_bytes = 1 << size
    if burst == FIXED:
        return address
    aligned = address - address % size_bytes
    if burst == WRAP:
        window = size_bytes * beats
        base = address - address % window
        return base + (address - base + index * size_bytes) % window
    return address if index == 0 else aligned + index * size_bytes


def master_lanes(address, length, size, beats):
    """Byte lanes the master fills or reads on each beat, as (first, last) pairs."""
    size_bytes = 1 << size
    aligned = address - address % size_bytes
    offset = aligned % LINE_BYTES
    lanes = []
    remaining = length
    for index in range(beats):
        first = address % LINE_BYTES if index == 0 else offset
        last = offset + size_bytes
        take = min(last - first, remaining)
        lanes.append((first, first + take))
        remaining -= take
        offset = (offset + size_bytes) % LINE_BYTES
    return lanes


def _pause_pattern(rng, rate):
    while True:
        yield rng.random() >= rate


class Upstream:
    """cocotbext-axi master on the upstream port, checked against the flat memory.

    write() and read() record each burst in the flat memory when issued and
    check the response and data when it returns. Faults go to the environment.
    """

    def __init__(self, env, group="up"):
        self.env = env
        self.memory = env.golden
        self.master = AxiMaster(axi_bus(env.dut, group), env.clock, env.reset_signal, reset_active_level=False)
        for interface in (self.master.write_if, self.master.read_if):
            interface.log.setLevel("WARNING")
        for channel in ("aw_channel", "w_channel", "b_channel"):
            getattr(self.master.write_if, channel).log.setLevel("WARNING")
        for channel in ("ar_channel", "r_channel"):
            getattr(self.master.read_if, channel).log.setLevel("WARNING")
        self.strobe_masks = deque()
        self.read_beats = {}
        self.writes_done = 0
        self.reads_done = 0
        self.aborted = 0
        self.responses = {}
        self._hook_strobes()
        self._hook_read_beats()

    def _hook_strobes(self):
        # The master derives strobes from address and length only, so sparse strobes are cut in here, beat by beat.
        channel = self.master.write_if.w_channel
        send = channel.send
        masks = self.strobe_masks

        async def masked_send(beat):
            if masks:
                beat.wstrb = int(beat.wstrb) & masks.popleft()
            await send(beat)

        channel.send = masked_send

    def _hook_read_beats(self):
        # The master folds RRESP over a burst and keeps only the lanes read, so each whole beat is kept here by ID.
        channel = self.master.read_if.r_channel
        receive = channel.recv
        beats = self.read_beats

        async def recording_receive():
            beat = await receive()
            whole = int(beat.rdata).to_bytes(LINE_BYTES, "little")
            beats.setdefault(int(beat.rid), deque()).append((int(getattr(beat, "rresp", 0)), whole))
            return beat

        channel.recv = recording_receive

    def set_backpressure(self, rng, rate):
        """Hold upstream R and B ready low on a share (1 - rate) of cycles; rate 1 removes backpressure."""
        read_channel = self.master.read_if.r_channel
        write_channel = self.master.write_if.b_channel
        if rate >= 1.0:
            read_channel.clear_pause_generator()
            write_channel.clear_pause_generator()
        else:
            read_channel.set_pause_generator(_pause_pattern(rng, rate))
            write_channel.set_pause_generator(_pause_pattern(rng, rate))

    def _parts(self):
        write = self.master.write_if
        read = self.master.read_if
        return [write, read, write.aw_channel, write.w_channel, write.b_channel, read.ar_channel, read.r_channel]

    def detach(self):
        """Stop the master and hand the upstream pins to the test; bursts in flight are dropped."""
        for part in self._parts():
            part.assert_reset(True)
        self.reset()

    def attach(self):
        """Give the upstream pins back to the master."""
        for part in reversed(self._parts()):
            part.assert_reset(False)

    def reset(self):
        self.strobe_masks.clear()
        self.read_beats.clear()

    @property
    def idle(self):
        return self.master.write_if.idle() and self.master.read_if.idle()

    async def wait_idle(self):
        await self.master.wait()

    def _count(self, kind, response):
        key = (kind, RESP_NAMES.get(response, response))
        self.responses[key] = self.responses.get(key, 0) + 1

    async def write(self, address, data, awid=0, burst=INCR, size=6, strobes=None, **sideband):
        """Write data; strobes optionally gives a 64-bit lane mask per beat. Returns the B response.

        sideband passes lock, cache, prot and qos to the master.
        """
        data = bytes(data)
        beats = beat_count(address, len(data), size)
        lanes = master_lanes(address, len(data), size, beats)
        records = []
        position = 0
        for index, (first, last) in enumerate(lanes):
            image = bytearray(LINE_BYTES)
            image[first:last] = data[position:position + last - first]
            position += last - first
            strobe = (FULL_STROBE >> (LINE_BYTES - (last - first))) << first
            if strobes is not None:
                strobe &= strobes[index]
            self.strobe_masks.append(strobe if strobes is not None else FULL_STROBE)
            records.append((beat_address(address, size, beats, burst, index), strobe, bytes(image)))
        ticket = self.memory.begin_write(records)
        result = await self.master.write(address, data, awid=awid, burst=burst, size=size, **sideband)
        if result is None:
            self.aborted += 1
            return None
        response = int(result.resp)
        self._count("write", response)
        allow_error = self.env.integrity_failure_expected or self.env.write_errors_expected
        for fault in self.memory.end_write(ticket, response, allow_error=allow_error):
            self.env.fault(f"upstream {fault} (awid {awid}, {burst.name} size {1 << size}, {beats} beats)")
        self.writes_done += 1
        return response

    async def read(self, address, length, arid=0, burst=INCR, size=6, **sideband):
        """Read length bytes and check every beat. Returns (response, data)."""
        beats = beat_count(address, length, size)
        lanes = master_lanes(address, length, size, beats)
        addresses = [beat_address(address, size, beats, burst, index) for index in range(beats)]
        ticket = self.memory.begin_read(addresses)
        result = await self.master.read(address, length, arid=arid, burst=burst, size=size, **sideband)
        if result is None:
            self.aborted += 1
            return None
        response = int(result.resp)
        self._count("read", response)
        data = bytes(result.data)
        received = self.read_beats.get(arid, deque())
        if len(received) < beats:
            self.env.fault(f"upstream read at {address:#x}: {len(received)} beats recorded for {beats} beats")
            return response, data
        checked = []
        for first, last in lanes:
            beat_response, whole = received.popleft()
            checked.append((first, last, whole, beat_response))
        allow_error = self.env.integrity_failure_expected
        for fault in self.memory.end_read(ticket, checked, allow_error=allow_error):
            self.env.fault(f"upstream {fault} (arid {arid}, {burst.name} size {1 << size}, {beats} beats)")
        self.reads_done += 1
        return response, data
