# Refused writes beside same-line traffic

import random
from contextlib import contextmanager

import cocotb

from model.bursts import INCR, beat_addresses, lane_masks
from model.geometry import COUNTER, DATA, OUTSIDE
from model.golden import DECERR, FULL_STROBE, OKAY, RESP_NAMES, SLVERR, line_of, merge
from tb import regs as reg
from tb.env import layout
from scenarios import SEED, check_failures, random_strobe, started_env

HELD_CYCLES = 40
SLOW_READ_CYCLES = 1500
SPLIT_MARGIN = 16
ACCEPT_LIMIT = 2000
IDLE_LIMIT = 5000
MIX_ROUNDS = 16
MIX_SLOW_READ_CYCLES = 1200


@contextmanager
def split_state(env, enabled, geometry):
    """Let the model judge an access under the ENABLE state and layout it was split in."""
    kept = env.enabled, env.geometry
    env.enabled, env.geometry = enabled, geometry
    try:
        yield
    finally:
        env.enabled, env.geometry = kept


class Access:
    """One upstream burst, recorded in the model under the state at its issue and checked there when it ends."""

    def __init__(self, env, kind, address, beats=1, size=6, data=None, strobes=None, ident=0, hold=False):
        self.env = env
        self.kind = kind
        self.enabled = env.enabled
        self.geometry = env.geometry
        self.golden = env.golden
        self.values = {}
        master = env.master
        if kind == "write":
            self.ticket, self.item = master.start_write(address, size, beats, INCR, data, strobes, ident=ident,
                                                        hold_data=hold)
            for line in self.ticket["lines"]:
                self.values[line] = self.golden.lines[line].values[-1]
        else:
            self.ticket, self.item = master.start_read(address, size, beats, INCR, ident=ident)

    @property
    def response(self):
        return self.item.response

    @property
    def accepted(self):
        return self.item.address_cycle is not None

    @property
    def done(self):
        return self.item.finished.is_set()

    def release(self):
        self.env.master.release_data(self.item)

    def lines(self):
        return [line_of(address) for address in beat_addresses(self.item.address, self.item.size, self.item.beats,
                                                                INCR)]

    def beats(self):
        """(first lane, end lane, data bus, RRESP) of every R beat."""
        item = self.item
        seen = []
        for mask, data, response in zip(lane_masks(item.address, item.size, item.beats, INCR), item.read_data,
                                        item.beat_responses):
            seen.append(((mask & -mask).bit_length() - 1, mask.bit_length(), data, response))
        return seen

    async def finish(self):
        """Wait for the response and check it, and any read data, against the model."""
        await self.item.finished.wait()
        env = self.env
        if self.item.aborted:
            env.fault(f"{self.item.describe()} was aborted")
            return
        with split_state(env, self.enabled, self.geometry):
            if self.kind == "write":
                faults = self.golden.end_write(self.ticket, self.item.response)
            else:
                faults = self.golden.end_read(self.ticket, self.beats())
        for text in faults:
            env.fault(f"upstream {text} ({self.item.describe()})")


def write_access(env, address, data, strobe=FULL_STROBE, ident=0, hold=False):
    return Access(env, "write", address, data=[data], strobes=[strobe], ident=ident, hold=hold)


def read_access(env, address, ident=0):
    return Access(env, "read", line_of(address), ident=ident)


async def wait_for(env, condition, limit):
    for _ in range(limit):
        if condition():
            return True
        await env.cycles(1)
    return condition()


async def accepted(env, access, what):
    env.check(await wait_for(env, lambda: access.accepted, ACCEPT_LIMIT),
              f"{what}: not accepted within {ACCEPT_LIMIT} cycles")


def name(response):
    return RESP_NAMES.get(response, response)


def check_read(env, access, expected, what):
    """A one-line read answered OKAY with exactly the expected plaintext."""
    item = access.item
    env.check(item.response == OKAY, f"{what}: got {name(item.response)}, expected OKAY")
    if item.response == OKAY:
        data = item.read_data[0]
        env.check(data == expected, f"{what}: got {data.hex()}, expected {expected.hex()}")


def writes_to(env, since, address):
    return [entry for entry in env.dram.requests_since(since, "write") if entry[2] == line_of(address)]


async def write_layout(env, geometry):
    await env.regs.write_geometry(geometry)
    values = {
        reg.DATA_BASE_LO: geometry.data_base, reg.DATA_BASE_HI: geometry.data_base >> 32,
        reg.DATA_PAGES: geometry.pages,
        reg.CTR_BASE_LO: geometry.counter_base, reg.CTR_BASE_HI: geometry.counter_base >> 32,
        reg.TAG_BASE_LO: geometry.tag_base, reg.TAG_BASE_HI: geometry.tag_base >> 32,
        reg.TREE_BASE_LO: geometry.tree_base, reg.TREE_BASE_HI: geometry.tree_base >> 32,
    }
    for register, field, mask in reg.LAYOUT_FIELDS:
        seen = await env.regs.read(register) & mask
        env.check(seen == values[register] & mask, f"{field} reads {seen:#x}, expected {values[register] & mask:#x}")


async def finish_test(env):
    """FLUSH, the DRAM image against the model, no error reports, and every fault."""
    await env.flush()
    report = await env.check_image()
    env.check(not report.faults, "DRAM image differs from the model")
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_refused_write_with_data_held(dut):
    """A write refused while disabled, its W held until a read of its line has been accepted after ENABLE is set
    again: the write gets SLVERR, and both that read and a later one return the line as it was."""
    rng = random.Random(SEED * 601)
    env = await started_env(dut, pages=16)
    address = env.geometry.line_address(3, 5)
    older = rng.randbytes(64)
    refused_data = rng.randbytes(64)

    env.note(f"writing line {address:#x}")
    first = write_access(env, address, older, ident=1)
    await first.finish()
    env.check(first.response == OKAY, f"first write got {name(first.response)}, expected OKAY")

    # Refused write, W held
    await env.disable()
    refused = write_access(env, address, refused_data, ident=4, hold=True)
    await accepted(env, refused, "refused write")
    refused_since = refused.item.address_cycle
    env.note(f"refused write's AW accepted at cycle {refused_since}, its W held")
    await env.cycles(20)

    # Read behind it once enabled
    await env.enable()
    reading = read_access(env, address, ident=5)
    await accepted(env, reading, "read")
    env.note(f"read accepted at cycle {reading.item.address_cycle}, releasing the W in {HELD_CYCLES} cycles")
    await env.cycles(HELD_CYCLES)
    env.check(not refused.done, "the refused write was answered before its W was given")
    refused.release()
    released = env.cycle()

    await refused.finish()
    await reading.finish()
    env.note(f"refused write got {name(refused.response)}, read got {name(reading.response)}")
    env.check(refused.response == SLVERR, f"refused write got {name(refused.response)}, expected SLVERR")
    env.check(reading.item.address_cycle < released, "the read was not accepted before the W was released")
    check_read(env, reading, older, "read behind the refused write")
    if reading.item.read_data and reading.item.read_data[0] == refused_data:
        env.fault("the read returned the refused write's data")

    again = read_access(env, address, ident=6)
    await again.finish()
    check_read(env, again, older, "second read")
    stray = writes_to(env, refused_since, address)
    env.check(not stray, f"downstream writes of the line after the refused write: {stray}")
    await finish_test(env)


@cocotb.test()
async def test_refused_write_beside_slow_read(dut):
    """While a read of a line waits long in DRAM, a write of the line refused while disabled and, once enabled, a
    write of eight of its bytes: the slow read returns the line as written before, and later reads return it merged
    with the eight bytes alone."""
    rng = random.Random(SEED * 603)
    env = await started_env(dut, pages=16)
    address = env.geometry.line_address(3, 5)
    older = rng.randbytes(64)
    refused_data = rng.randbytes(64)
    partial_data = rng.randbytes(64)
    strobe = 0xFF << 8 * rng.randrange(8)

    env.note(f"writing line {address:#x}")
    first = write_access(env, address, older, ident=1)
    await first.finish()
    env.check(first.response == OKAY, f"first write got {name(first.response)}, expected OKAY")

    # Slow read in DRAM
    env.dram.extra_latency[address] = SLOW_READ_CYCLES
    since = env.cycle()
    slow = read_access(env, address, ident=2)
    reached = await wait_for(env, lambda: any(entry[2] == address for entry in env.dram.requests_since(since, "read")),
                             ACCEPT_LIMIT)
    env.check(reached, "the slow read did not reach DRAM")
    del env.dram.extra_latency[address]
    env.note(f"read of the line waiting {SLOW_READ_CYCLES} cycles in DRAM")
    await env.cycles(30)

    # Refused write, then a partial write once enabled
    await env.disable()
    refused = write_access(env, address, refused_data, ident=4)
    await refused.finish()
    env.note(f"write while disabled got {name(refused.response)}")
    env.check(refused.response == SLVERR, f"write while disabled got {name(refused.response)}, expected SLVERR")
    await env.enable()
    partial = write_access(env, address, partial_data, strobe=strobe, ident=5)
    await accepted(env, partial, "partial write")
    env.check(not slow.done, "the slow read was answered before the partial write was accepted")
    await partial.finish()
    env.note(f"partial write of strobe {strobe:#x} got {name(partial.response)}")
    env.check(partial.response == OKAY, f"partial write got {name(partial.response)}, expected OKAY")

    await slow.finish()
    check_read(env, slow, older, "slow read")

    # Later reads
    expected = merge(older, strobe, partial_data)
    for index in range(2):
        await env.cycles(100)
        reading = read_access(env, address, ident=6 + index)
        await reading.finish()
        check_read(env, reading, expected, f"read {index} after the partial write")
        if reading.item.read_data and reading.item.read_data[0] == merge(refused_data, strobe, partial_data):
            env.fault(f"read {index} returned the refused write's data merged with the partial write")
    await finish_test(env)


@cocotb.test()
async def test_decoded_error_write_across_layout_change(dut):
    """A write outside every region gets DECERR with its W held while the engine is disabled, given a layout whose
    data region holds that line, KEY_LOAD, INIT and enabled; a read of the line accepted before the W is released
    returns zeros, as does a later one, and the write never reaches DRAM."""
    rng = random.Random(SEED * 605)
    env = await started_env(dut, pages=16)
    old = env.geometry
    new = layout(16, data_base=0x5000_0000, metadata_base=0x9000_0000)
    address = new.line_address(2, 9)
    env.check(new.valid(), "the new layout is not valid")
    env.check(old.region_of(address) == OUTSIDE, f"line {address:#x} is inside the old layout")
    env.check(new.region_of(address) == DATA, f"line {address:#x} is outside the new data region")

    # Undecoded write, W held
    stray = write_access(env, address, rng.randbytes(64), ident=4, hold=True)
    await accepted(env, stray, "undecoded write")
    stray_since = stray.item.address_cycle
    env.note(f"write outside every region accepted at cycle {stray_since}, its W held")
    await env.cycles(20)

    # Reconfigure
    await env.disable()
    waited = await env.wait_idle(IDLE_LIMIT, "disabled with the W held")
    env.note(f"disabled, STATUS.IDLE set after {waited} cycles")
    await write_layout(env, new)
    key = rng.randbytes(32)
    await env.regs.key_load(key)
    await env.regs.init(timeout=20000)
    env.restart_model(key, new)
    env.check_init_image()
    await env.enable()
    env.note("new layout enabled with the W still held")

    # Read behind it
    reading = read_access(env, address, ident=5)
    await accepted(env, reading, "read")
    await env.cycles(HELD_CYCLES)
    env.check(not stray.done, "the undecoded write was answered before its W was given")
    stray.release()
    released = env.cycle()
    await stray.finish()
    await reading.finish()
    env.note(f"undecoded write got {name(stray.response)}, read got {name(reading.response)}")
    env.check(stray.response == DECERR, f"undecoded write got {name(stray.response)}, expected DECERR")
    env.check(reading.item.address_cycle < released, "the read was not accepted before the W was released")
    check_read(env, reading, bytes(64), "read behind the undecoded write")

    again = read_access(env, address, ident=6)
    await again.finish()
    check_read(env, again, bytes(64), "second read")
    reached = writes_to(env, stray_since, address)
    env.check(not reached, f"downstream writes of the line after the undecoded write: {reached}")
    await finish_test(env)


class Mix:
    """Random traffic to a few lines across ENABLE changes, checked against the model and by acceptance order."""

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        geometry = env.geometry
        self.pairs = [geometry.line_address(2, 5), geometry.line_address(7, 62)]
        self.lines = [address + offset for address in self.pairs for offset in (0, 64)]
        self.outside = geometry.data_base + 4096 * geometry.pages + 64 * 3
        self.metadata = geometry.node_address(0, 2)
        self.history = {}
        self.refused = {}
        self.accesses = []
        self.counts = {}

    def start(self):
        """Take each line's committed plaintext as its value before the mix."""
        for address in self.lines:
            self.history[address] = [(-1, self.env.golden.value(address))]

    def issue(self, access):
        self.accesses.append(access)
        return access

    def random_access(self, line=None, hold=False, choice=None, reads_only=False):
        """One read or write of a line of the mix, or a write the engine must refuse; a held access is a write."""
        env = self.env
        rng = self.rng
        ident = rng.randrange(8)
        line = line if line is not None else rng.choice(self.lines)
        pair = next(start for start in self.pairs if start <= line < start + 128)
        if hold:
            choice = rng.choice(("write", "partial"))
        elif reads_only:
            choice = rng.choice(("read", "read", "read pair"))
        elif choice is None:
            choice = rng.choices(
                ("read", "read pair", "write", "partial", "write pair", "halves", "outside", "metadata"),
                (30, 5, 20, 15, 10, 10, 5, 5))[0]
        if choice == "read":
            return self.issue(read_access(env, line, ident)), choice
        if choice == "read pair":
            return self.issue(Access(env, "read", pair, beats=2, ident=ident)), choice
        if choice in ("write", "partial"):
            strobe = FULL_STROBE if choice == "write" else random_strobe(rng)
            return self.issue(write_access(env, line, rng.randbytes(64), strobe, ident, hold)), choice
        if choice == "write pair":
            strobes = [rng.choice((FULL_STROBE, random_strobe(rng))) for _ in range(2)]
            return self.issue(Access(env, "write", pair, beats=2, data=[rng.randbytes(64) for _ in range(2)],
                                     strobes=strobes, ident=ident)), choice
        if choice == "halves":
            strobes = [mask & rng.choice((FULL_STROBE, random_strobe(rng)))
                       for mask in lane_masks(line, 5, 2, INCR)]
            return self.issue(Access(env, "write", line, beats=2, size=5, data=[rng.randbytes(64) for _ in range(2)],
                                     strobes=strobes, ident=ident)), choice
        target = self.outside if choice == "outside" else self.metadata
        return self.issue(write_access(env, target, rng.randbytes(64), ident=ident)), choice

    async def traffic(self, count, release=None, release_after=0, first_line=None, reads_only=False):
        """count random accesses with short gaps; a held access is released after release_after of them."""
        for index in range(count):
            if release is not None and index == release_after:
                release.release()
            self.random_access(first_line if index == 0 else None, reads_only=reads_only)
            await self.env.cycles(self.rng.randrange(7))
        if release is not None and release_after >= count:
            release.release()

    async def settle(self, what):
        """Wait until every address is accepted, then long enough for the bursts to be split."""
        master = self.env.master
        taken = await wait_for(self.env, lambda: not master.aw_queue and not master.ar_queue, ACCEPT_LIMIT)
        if not taken:
            self.env.fault(f"{what}: addresses not accepted within {ACCEPT_LIMIT} cycles")
            check_failures(self.env, [])
        await self.env.cycles(SPLIT_MARGIN)

    async def slow_read(self):
        """A read of a line that waits long in DRAM, when its data read reaches DRAM."""
        env = self.env
        address = self.rng.choice(self.lines)
        env.dram.extra_latency[address] = MIX_SLOW_READ_CYCLES
        since = env.cycle()
        access = self.issue(read_access(env, address, ident=self.rng.randrange(8)))
        reached = await wait_for(env, lambda: any(entry[2] == address
                                                  for entry in env.dram.requests_since(since, "read")), 300)
        del env.dram.extra_latency[address]
        return access, reached

    async def finish_round(self):
        """Check every access of the round, then every read by acceptance order; returns the response counts."""
        counts = {}
        for access in self.accesses:
            await access.finish()
            key = f"{access.kind} {name(access.response)}"
            counts[key] = counts.get(key, 0) + 1
        for access in self.accesses:
            if access.kind == "write" and access.response == OKAY:
                for line, value in access.values.items():
                    self.history[line].append((access.item.address_cycle, value))
            elif access.kind == "write":
                for line, strobe, data in zip(access.lines(), access.item.strobes, access.item.data):
                    self.refused.setdefault(line, []).append((access.item.address_cycle, strobe, data))
        for access in self.accesses:
            if access.kind == "read" and access.enabled:
                self.check_order(access)
        self.accesses = []
        return counts

    def check_order(self, access):
        """Each beat returns the newest write of its line accepted no later than the read."""
        env = self.env
        cycle = access.item.address_cycle
        for line, (first, last, data, response) in zip(access.lines(), access.beats()):
            if response != OKAY:
                env.fault(f"read of {line:#x} at cycle {cycle} got {name(response)}")
                continue
            newest = [value for accepted_cycle, value in self.history[line] if accepted_cycle <= cycle][-1]
            if data[first:last] != newest[first:last]:
                env.fault(f"read of {line:#x} accepted at cycle {cycle} returned {data[first:last].hex()}, expected "
                          f"the newest write accepted before it, {newest[first:last].hex()}{self.source(line, data)}")

    def source(self, line, data):
        """Name the refused write whose bytes a wrong read returned, if any."""
        for accepted_cycle, strobe, refused_data in self.refused.get(line, []):
            if strobe and all(data[lane] == refused_data[lane] for lane in range(64) if strobe >> lane & 1):
                return f", holding the bytes of the write refused at cycle {accepted_cycle}"
        return ""


@cocotb.test()
async def test_refused_writes_in_random_mix(dut):
    """Reads, full and partial writes and two-line bursts of four lines, with ENABLE cleared and set again while
    reads wait in DRAM and writes hold their W: every answer and read is checked against the model and by
    acceptance order, and writes answered SLVERR or DECERR change nothing."""
    rng = random.Random(SEED * 607)
    env = await started_env(dut, pages=16)
    mix = Mix(env, rng)
    env.check(env.geometry.region_of(mix.outside) == OUTSIDE, "the outside line is inside a region")
    env.check(env.geometry.region_of(mix.metadata) == COUNTER, "the metadata line is outside the counter region")

    # Give every line a counter
    for address in mix.lines:
        access = write_access(env, address, rng.randbytes(64))
        await access.finish()
    mix.start()
    totals = {}
    slow_reads = 0

    for round_number in range(MIX_ROUNDS):
        # Enabled, a slow read first and a held write last
        _, reached = await mix.slow_read()
        slow_reads += reached
        await mix.traffic(rng.randint(3, 6))
        mix.random_access(choice=("outside", "metadata")[round_number % 2])
        held, _ = mix.random_access(hold=True)
        await mix.settle("enabled")

        # Disabled, the held write released and a refused write held
        await env.disable()
        await mix.traffic(rng.randint(2, 5), release=held, release_after=rng.randint(0, 2))
        refused, _ = mix.random_access(hold=True)
        refused_line = line_of(refused.item.address)
        await mix.traffic(rng.randint(0, 2), reads_only=True)
        await mix.settle("disabled")

        # Enabled again, with the refused write's line first and its W released later
        await env.enable()
        await mix.traffic(rng.randint(3, 6), release=refused, release_after=rng.randint(1, 3),
                          first_line=refused_line)
        counts = await mix.finish_round()
        for key, value in counts.items():
            totals[key] = totals.get(key, 0) + value
        env.note(f"round {round_number}: {sum(counts.values())} accesses, {dict(sorted(counts.items()))}, "
                 f"{len(env.faults)} faults so far")

    env.note(f"mix done: {dict(sorted(totals.items()))}, {slow_reads} of {MIX_ROUNDS} slow reads reached DRAM")
    env.check(totals.get("write SLVERR", 0) >= MIX_ROUNDS, "too few writes were refused")
    env.check(totals.get("write DECERR", 0) > 0, "no write outside every region was issued")
    env.check(slow_reads > 0, "no slow read reached DRAM")
    await finish_test(env)
