# Slot placement model of one page

from . import encoder

PAGE_LINES = 64
PAGE_GRANULES = 256
CHUNK_GRANULES = 32
LINE_GRANULES = 4

PACKED = 0
UNPACKED = 1


class PagePlacement:
    """Header and line fields of one page under a sequence of foreground writes.

    Chunk pointers are not predicted, only how many the page holds.
    """

    def __init__(self):
        self.state = PACKED
        self.codes = [encoder.ZERO] * PAGE_LINES
        self.offsets = [0] * PAGE_LINES
        self.bump = 0
        self.dead = 0
        self.chunks = 0
        self.chunks_taken = 0
        self.unpacks = 0

    def write(self, line, code):
        """Place a new code for line. Returns "in place", "bump", "unpacked" or "raw"."""
        if self.state == UNPACKED:
            if self.codes[line] == encoder.POISON:
                self.codes[line] = encoder.RAW
            return "raw"
        new = encoder.slot_granules(code)
        old = encoder.slot_granules(self.codes[line])
        if new <= old:
            self.dead += old - new
            self.codes[line] = code
            if new == 0:
                self.offsets[line] = 0
            return "in place"
        start = self.bump
        skipped = 0
        if start % LINE_GRANULES + new > LINE_GRANULES:
            skipped = LINE_GRANULES - start % LINE_GRANULES
            start += skipped
        if start + new > PAGE_GRANULES:
            self.unpack()
            self.write(line, code)
            return "unpacked"
        if start // CHUNK_GRANULES == self.chunks:
            self.chunks += 1
            self.chunks_taken += 1
        self.offsets[line] = start
        self.codes[line] = code
        self.bump = start + new
        self.dead += skipped + old
        return "bump"

    def unpack(self):
        self.state = UNPACKED
        for line in range(PAGE_LINES):
            if self.codes[line] != encoder.POISON:
                self.codes[line] = encoder.RAW
            self.offsets[line] = LINE_GRANULES * line
        self.bump = PAGE_GRANULES
        self.dead = 0
        self.chunks = 8
        self.unpacks += 1

    def differences(self, entry):
        """Fields of a parsed metadata entry that differ from the prediction."""
        found = []
        if entry.state != self.state:
            found.append(f"state {entry.state}, expected {self.state}")
        for name in ("chunks", "bump", "dead"):
            if getattr(entry, name) != getattr(self, name):
                found.append(f"{name} {getattr(entry, name)}, expected {getattr(self, name)}")
        for line in range(PAGE_LINES):
            if (entry.codes[line], entry.offsets[line]) != (self.codes[line], self.offsets[line]):
                found.append(
                    f"line {line} {encoder.name(entry.codes[line])} at {entry.offsets[line]}, "
                    f"expected {encoder.name(self.codes[line])} at {self.offsets[line]}"
                )
        return found
