# Golden flat memory of plaintext

LINE_BYTES = 64
FULL_STROBE = (1 << LINE_BYTES) - 1
ZERO_LINE = bytes(LINE_BYTES)

OKAY = 0
EXOKAY = 1
SLVERR = 2
DECERR = 3
RESP_NAMES = {OKAY: "OKAY", EXOKAY: "EXOKAY", SLVERR: "SLVERR", DECERR: "DECERR"}

# A line whose last write got an error B, so its next read must fail
POISONED = "poisoned"

# Upstream answers by line kind
PROTECTED = "protected"
BYPASS = "bypass"
REFUSED = "refused"
UNDECODED = "undecoded"


def line_of(address):
    return address & ~(LINE_BYTES - 1)


def worst_response(responses):
    """DECERR above SLVERR above OKAY."""
    rank = {OKAY: 0, EXOKAY: 0, SLVERR: 1, DECERR: 2}
    worst = OKAY
    for response in responses:
        if rank[response] > rank[worst]:
            worst = response
    return worst


class Either:
    """A line in one of several states, after a write whose error hides what happened to it."""

    __slots__ = ("options",)

    def __init__(self, options):
        self.options = tuple(options)

    def __repr__(self):
        return "one of " + ", ".join(o if isinstance(o, str) else o.hex() for o in self.options)


def options(state):
    return state.options if isinstance(state, Either) else (state,)


def either(states):
    unique = []
    for state in states:
        for option in options(state):
            if option not in unique:
                unique.append(option)
    return unique[0] if len(unique) == 1 else Either(unique)


def merge(old, strobe, data):
    if isinstance(old, Either):
        return either(merge(option, strobe, data) for option in old.options)
    if strobe == FULL_STROBE:
        return bytes(data)
    if old is POISONED:
        # A partial write over a failing line fails and writes nothing
        return POISONED
    merged = bytearray(old)
    for lane in range(LINE_BYTES):
        if strobe >> lane & 1:
            merged[lane] = data[lane]
    return bytes(merged)


class _Line:
    """Values a line took, in write order, and how many of them are committed."""

    __slots__ = ("values", "committed")

    def __init__(self, value):
        self.values = [value]
        self.committed = 0


class GoldenMemory:
    """Plaintext of every line as the upstream port should see it.

    The caller keeps at most one write per line in flight, so a write's new
    value is known when it is issued. A read may see the value committed when
    it was issued or any value written after that. kind_of(address) gives
    PROTECTED, BYPASS, REFUSED or UNDECODED for a line, and initial(address)
    the plaintext of a line never written (zero for protected lines).
    """

    def __init__(self, kind_of, initial=None):
        self.kind_of = kind_of
        self.initial = initial or (lambda address: ZERO_LINE)
        self.lines = {}
        self.written = set()
        self.reads_checked = 0
        self.writes_checked = 0
        self._tickets = 0

    def _line(self, address):
        line = line_of(address)
        if line not in self.lines:
            self.lines[line] = _Line(self.initial(line))
        return self.lines[line]

    def value(self, address):
        """Newest committed plaintext of a line, POISONED or an Either of them."""
        line = self._line(address)
        return line.values[line.committed]

    def expected_response(self, kind):
        if kind in (PROTECTED, BYPASS):
            return OKAY
        return SLVERR if kind == REFUSED else DECERR

    # Writes

    def begin_write(self, beats):
        """Record a burst's beats as (address, strobe, 64-byte image); returns a ticket for end_write."""
        pending = {}
        order = []
        for address, strobe, image in beats:
            line = line_of(address)
            if self.kind_of(line) not in (PROTECTED, BYPASS):
                continue
            if line not in pending:
                state = self._line(line)
                pending[line] = state.values[-1]
                order.append(line)
            if strobe == 0:
                continue
            pending[line] = merge(pending[line], strobe, image)
        for line in order:
            self._line(line).values.append(pending[line])
        return {"beats": beats, "lines": order}

    def end_write(self, ticket, response, allow_error=False):
        """Check a write's B and commit its lines; returns a list of faults.

        allow_error accepts SLVERR on protected lines, for tests that inject
        errors or tamper with DRAM; the lines are then left open.
        """
        faults = []
        kinds = [self.kind_of(line_of(address)) for address, _, _ in ticket["beats"]]
        expected = worst_response(self.expected_response(kind) for kind in kinds)
        protected_error = response == SLVERR and expected == OKAY and allow_error
        if response != expected and not protected_error:
            faults.append(f"write at {ticket['beats'][0][0]:#x} got {RESP_NAMES.get(response, response)}, "
                          f"expected {RESP_NAMES[expected]}")
        for line in ticket["lines"]:
            state = self._line(line)
            if protected_error:
                # The worst answer hides which line failed and how, so each line may be old, new or failing
                state.values[-1] = either([state.values[-2], state.values[-1], POISONED])
            state.committed = len(state.values) - 1
            self.written.add(line)
        self.writes_checked += 1
        return faults

    def settle(self, address, value):
        """Set a line's state after a test has learned it, for example a failed write read back."""
        state = self._line(address)
        state.values = [value]
        state.committed = 0

    # Reads

    def begin_read(self, addresses):
        marks = []
        for address in addresses:
            line = line_of(address)
            state = self._line(line)
            marks.append((line, state, state.committed))
        return marks

    def end_read(self, marks, beats, allow_error=False):
        """Check each beat as (first lane, end lane, 64 bytes of the data bus, RRESP); returns a list of faults.

        Lanes first to end - 1 are compared. allow_error accepts SLVERR with a
        zero data bus on a protected line, for tests that expect an integrity
        failure.
        """
        faults = []
        for (line, state, committed), (first, last, data, response) in zip(marks, beats):
            kind = self.kind_of(line)
            expected = self.expected_response(kind)
            candidates = [option for value in state.values[committed:] for option in options(value)]
            if kind not in (PROTECTED, BYPASS):
                if response != expected:
                    faults.append(f"read at {line:#x} got {RESP_NAMES.get(response, response)}, "
                                  f"expected {RESP_NAMES[expected]}")
                continue
            may_fail = allow_error or any(candidate is POISONED for candidate in candidates)
            if response == SLVERR and kind == PROTECTED and may_fail:
                if any(data):
                    faults.append(f"read at {line:#x} got SLVERR with data that is not zero")
                continue
            if response != OKAY:
                faults.append(f"read at {line:#x} got {RESP_NAMES.get(response, response)}, expected OKAY")
                continue
            matches = [candidate for candidate in candidates
                       if candidate is not POISONED and candidate[first:last] == data[first:last]]
            if not matches:
                shown = [c if c is POISONED else c[first:last].hex() for c in candidates]
                faults.append(f"read at {line:#x} lanes {first} to {last - 1} got {data[first:last].hex()}, "
                              f"expected one of {shown}")
        self.reads_checked += 1
        return faults
