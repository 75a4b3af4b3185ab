# Flat memory reference model

import itertools

LINE_BYTES = 64
PAGE_BYTES = 4096
FULL_STROBE = (1 << LINE_BYTES) - 1

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3

RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}

# Line states besides plain data
POISONED = "poison"
UNKNOWN = "unknown"

ZERO_LINE = bytes(LINE_BYTES)


class Choice:
    """A line that holds one of several states, after a write whose error hides which beat failed."""

    __slots__ = ("options",)

    def __init__(self, options):
        self.options = options

    def __repr__(self):
        return "one of " + ", ".join(o if isinstance(o, str) else o.hex() for o in self.options)


def options(state):
    return state.options if isinstance(state, Choice) else (state,)


def _choice(states):
    unique = []
    for state in states:
        for option in options(state):
            if option is UNKNOWN:
                return UNKNOWN
            if option not in unique:
                unique.append(option)
    return unique[0] if len(unique) == 1 else Choice(tuple(unique))


def _merge(state, strobe, data):
    if state is POISONED or state is UNKNOWN:
        return state
    merged = bytearray(state)
    for index in range(LINE_BYTES):
        if (strobe >> index) & 1:
            merged[index] = data[index]
    return bytes(merged)


def apply_write(state, strobe, data):
    """Line after a write beat that succeeded: a full write replaces it, a partial one merges into it."""
    if strobe == FULL_STROBE:
        return bytes(data)
    return _choice(_merge(option, strobe, data) for option in options(state))


def apply_failed_write(state, strobe, data):
    """Line after a write beat of a burst that got SLVERR.

    The beat may have succeeded, its downstream write may have failed (POISON),
    or for a partial write the read of the line may have failed (no change).
    """
    outcomes = [apply_write(state, strobe, data), POISONED]
    if strobe != FULL_STROBE:
        outcomes.append(state)
    return _choice(outcomes)


def write_responses(state, strobe):
    """Responses a write beat may get on a line in this state."""
    if strobe == FULL_STROBE:
        return {OKAY}
    responses = set()
    for option in options(state):
        if option is POISONED:
            responses.add(SLVERR)
        elif option is UNKNOWN:
            responses.update((OKAY, SLVERR))
        else:
            responses.add(OKAY)
    return responses


def line_of(address):
    return address - address % LINE_BYTES


def worst_response(responses):
    """Burst response from its beats: DECERR over SLVERR over OKAY."""
    responses = set(responses)
    for resp in (DECERR, SLVERR):
        if resp in responses:
            return resp
    return OKAY


class _Version:
    __slots__ = ("state", "issued", "done", "strobe", "data", "failed")

    def __init__(self, state, issued, done, strobe=FULL_STROBE, data=None):
        self.state = state
        self.issued = issued
        self.done = done
        self.strobe = strobe
        self.data = data
        self.failed = False


class _Line:
    """Successive states of one line, oldest first; versions[0] is settled."""

    __slots__ = ("versions",)

    def __init__(self, state):
        self.versions = [_Version(state, -1, -1)]

    def latest(self):
        return self.versions[-1].state

    def fail(self, version):
        """Mark a write as failed and work its effect through the later versions."""
        version.failed = True
        try:
            start = self.versions.index(version)
        except ValueError:
            return
        for index in range(max(start, 1), len(self.versions)):
            current = self.versions[index]
            previous = self.versions[index - 1].state
            apply = apply_failed_write if current.failed else apply_write
            current.state = apply(previous, current.strobe, current.data)


class WriteTicket:
    def __init__(self, beats, versions, expected, issued, epoch):
        self.beats = beats
        self.versions = versions
        self.expected = expected
        self.issued = issued
        self.epoch = epoch


class ReadTicket:
    def __init__(self, beats, issued, epoch):
        self.beats = beats
        self.issued = issued
        self.epoch = epoch


class FlatMemory:
    """Golden data of the flat space and the responses the block may give.

    Every operation is stamped from one sequence counter when it is issued and
    when its response arrives, and a read is checked against every state of
    its lines that lies between those two stamps.
    """

    def __init__(self, page_count=0, page_bits=24):
        self.page_count = page_count
        self.page_bits = page_bits
        self.enabled = False
        self.tolerate_errors = False
        self.failing_pages = set()
        self.epoch = 0
        self.lines = {}
        self.sequence = itertools.count()
        self.open_reads = {}
        self.reads_checked = 0
        self.writes_checked = 0

    # Configuration

    def clear(self):
        """Forget every line, as INIT of the whole page range or a reset does."""
        self.lines = {}

    def reset(self):
        """Reset of the block and its neighbours: the flat space is lost and no burst issued before is answered."""
        self.clear()
        self.enabled = False
        self.failing_pages = set()
        self.open_reads = {}
        self.epoch += 1

    def fail_fills(self, page, failing=True):
        """Every metadata fill of a page fails from now on, or no longer.

        Every beat on the page then gets SLVERR, reads return zero and writes
        change nothing, because no operation can get the page's entry.
        """
        if failing:
            self.failing_pages.add(page)
        else:
            self.failing_pages.discard(page)

    def init_pages(self, first, count):
        for line_address in [a for a in self.lines if first <= a // PAGE_BYTES < first + count]:
            del self.lines[line_address]

    def mark_unknown(self, address):
        """Accept any data and OKAY or SLVERR for a line until its next full write.

        For tests that change DRAM behind the block, such as planting an
        invalid code in a metadata entry.
        """
        line = self._line(line_of(address))
        line.versions.append(_Version(UNKNOWN, self._stamp(), None))
        line.versions[-1].done = line.versions[-1].issued

    def _stamp(self):
        return next(self.sequence)

    def in_range(self, address):
        page = address // PAGE_BYTES
        return page < self.page_count and address < 1 << (self.page_bits + 12)

    def _line(self, line_address):
        line = self.lines.get(line_address)
        if line is None:
            line = _Line(ZERO_LINE)
            self.lines[line_address] = line
        return line

    def expected_beat_response(self, address):
        if not self.enabled:
            return SLVERR
        if not self.in_range(address):
            return DECERR
        if address // PAGE_BYTES in self.failing_pages:
            return SLVERR
        return None

    # Writes

    def begin_write(self, beats):
        """Record a write burst when it is issued.

        beats is a list of (address, strobe, data): strobe has bit j set for
        byte j of the line and data is the 64-byte line image of the beat.
        """
        issued = self._stamp()
        versions = []
        expected = []
        for address, strobe, data in beats:
            fixed = self.expected_beat_response(address)
            if fixed is not None:
                expected.append({fixed})
                continue
            line = self._line(line_of(address))
            previous = line.latest()
            version = _Version(apply_write(previous, strobe, data), issued, None, strobe, bytes(data))
            line.versions.append(version)
            versions.append((line_of(address), version))
            expected.append(write_responses(previous, strobe))
        return WriteTicket(beats, versions, expected, issued, self.epoch)

    def end_write(self, ticket, response):
        """Check a write burst's B and settle it. Returns a list of faults."""
        if ticket.epoch != self.epoch:
            return [f"write at {ticket.beats[0][0]:#x} issued before a reset got B {RESP_NAMES.get(response, response)} after it"]
        done = self._stamp()
        self.writes_checked += 1
        for _, version in ticket.versions:
            version.done = done
        faults = []
        allowed = self.burst_responses(ticket.expected)
        if self.tolerate_errors and DECERR not in allowed:
            allowed.add(SLVERR)
        if response not in allowed:
            names = "/".join(RESP_NAMES[r] for r in sorted(allowed))
            faults.append(f"write at {ticket.beats[0][0]:#x}: B {RESP_NAMES.get(response, response)}, expected {names}")
        if response == SLVERR:
            for line_address, version in ticket.versions:
                self.lines[line_address].fail(version)
        self._prune()
        return faults

    # Reads

    def begin_read(self, beats):
        """Record a read burst when it is issued; beats is a list of beat addresses."""
        ticket = ReadTicket(beats, self._stamp(), self.epoch)
        self.open_reads[id(ticket)] = ticket.issued
        return ticket

    def _candidates(self, line_address, issued, done):
        line = self.lines.get(line_address)
        if line is None:
            return [ZERO_LINE]
        low = 0
        high = 0
        for index, version in enumerate(line.versions):
            if version.done is not None and version.done < issued:
                low = index
            if version.issued < done:
                high = index
        return [version.state for version in line.versions[low:high + 1]]

    def end_read(self, ticket, response, beat_bytes, beat_resps=None):
        """Check a read burst.

        beat_bytes gives, for each beat, the (first, last) byte lanes the
        master returned and the bytes themselves. beat_resps optionally gives
        each beat's RRESP. Returns a list of faults.
        """
        if ticket.epoch != self.epoch:
            return [f"read at {ticket.beats[0]:#x} issued before a reset got R {RESP_NAMES.get(response, response)} after it"]
        done = self._stamp()
        self.open_reads.pop(id(ticket), None)
        self.reads_checked += 1
        faults = []
        beat_responses = []
        for address, (first, last, data) in zip(ticket.beats, beat_bytes):
            zero = bytes(last - first)
            fixed = self.expected_beat_response(address)
            if fixed is not None:
                beat_responses.append({fixed})
                if data != zero:
                    faults.append(f"read at {address:#x}: {RESP_NAMES[fixed]} beat with data {data.hex()}")
                continue
            states = self._candidates(line_of(address), ticket.issued, done)
            allowed = set()
            for state in states:
                for option in options(state):
                    if option is UNKNOWN:
                        allowed.update((OKAY, SLVERR))
                    elif option is POISONED:
                        if data == zero:
                            allowed.add(SLVERR)
                    elif option[first:last] == data:
                        allowed.add(OKAY)
            if self.tolerate_errors and data == zero:
                allowed.add(SLVERR)
            if not allowed:
                shown = ", ".join(o if isinstance(o, str) else o[first:last].hex() for s in states for o in options(s))
                faults.append(f"read at {address:#x} lanes {first}..{last - 1}: got {data.hex()}, expected one of [{shown}]")
            beat_responses.append(allowed or {OKAY, SLVERR})
        if beat_resps is not None:
            for index, (address, got, allowed) in enumerate(zip(ticket.beats, beat_resps, beat_responses)):
                if got not in allowed:
                    names = "/".join(RESP_NAMES[r] for r in sorted(allowed))
                    faults.append(f"read at {address:#x} beat {index}: {RESP_NAMES.get(got, got)}, expected {names}")
        reachable = self.burst_responses(beat_responses)
        if response not in reachable:
            names = "/".join(RESP_NAMES[r] for r in sorted(reachable))
            faults.append(f"read at {ticket.beats[0]:#x}: R {RESP_NAMES.get(response, response)}, expected {names}")
        self._prune()
        return faults

    @staticmethod
    def burst_responses(beat_responses):
        """Burst responses reachable when each beat takes one of its allowed responses."""
        reachable = set()
        if any(DECERR in allowed for allowed in beat_responses):
            reachable.add(DECERR)
        if all(allowed - {DECERR} for allowed in beat_responses):
            if any(SLVERR in allowed for allowed in beat_responses):
                reachable.add(SLVERR)
        if all(OKAY in allowed for allowed in beat_responses):
            reachable.add(OKAY)
        return reachable

    # Maintenance

    def _prune(self):
        """Fold versions that no open or future read can see into the settled state."""
        oldest = min(self.open_reads.values(), default=None)
        for line in self.lines.values():
            versions = line.versions
            if len(versions) < 8:
                continue
            keep = 0
            for index in range(1, len(versions)):
                done = versions[index].done
                if done is None or (oldest is not None and done >= oldest):
                    break
                keep = index
            if keep:
                del versions[:keep]

    def final_state(self, line_address):
        """Settled content of a line once every write has finished."""
        line = self.lines.get(line_address)
        if line is None:
            return ZERO_LINE
        return line.latest()

    def written_lines(self):
        return sorted(self.lines)
