# Protected memory layout and tree shape

from dataclasses import dataclass

PAGE_BYTES = 4096
LINE_BYTES = 64
LINES_PER_PAGE = 64
TAGS_PER_BLOCK = 8
ROOT_COUNTERS = 64
MAX_LEVELS = 6
MAX_PAGES = 1 << 24
ADDRESS_LIMIT = 1 << 40

# Region kinds of an upstream line
DATA = "data"
COUNTER = "counter"
TAG = "tag"
TREE = "tree"
OUTSIDE = "outside"


def level_counts(pages):
    """N(0) to N(T): node counts of the leaf level and every internal level."""
    counts = [pages]
    while counts[-1] > ROOT_COUNTERS:
        counts.append((counts[-1] + 7) // 8)
    return counts


def tree_levels(pages):
    return len(level_counts(pages)) - 1


def level_offsets(pages):
    """offset(1) to offset(T + 1), keyed by level."""
    counts = level_counts(pages)
    offsets = {1: 0}
    for level in range(1, len(counts)):
        offsets[level + 1] = offsets[level] + LINE_BYTES * counts[level]
    return offsets


def tree_bytes(pages):
    return level_offsets(pages)[tree_levels(pages) + 1]


@dataclass(frozen=True)
class Geometry:
    """Region bases and DATA_PAGES, with the tree shape that follows from them."""

    data_base: int
    pages: int
    counter_base: int
    tag_base: int
    tree_base: int

    @property
    def counts(self):
        return level_counts(self.pages)

    @property
    def levels(self):
        return tree_levels(self.pages)

    @property
    def offsets(self):
        return level_offsets(self.pages)

    @property
    def tree_bytes(self):
        return tree_bytes(self.pages)

    @property
    def node_count(self):
        """Leaf blocks and internal nodes, each written once by INIT."""
        return sum(self.counts[:self.levels + 1])

    def regions(self):
        """(kind, base, size in bytes) of the four regions."""
        return [
            (DATA, self.data_base, PAGE_BYTES * self.pages),
            (COUNTER, self.counter_base, LINE_BYTES * self.pages),
            (TAG, self.tag_base, 512 * self.pages),
            (TREE, self.tree_base, self.tree_bytes),
        ]

    def valid(self):
        """The configuration checks of ENABLE on the layout."""
        if not 1 <= self.pages <= MAX_PAGES:
            return False
        spans = [(base, base + size) for _, base, size in self.regions() if size]
        for start, end in spans:
            if end > ADDRESS_LIMIT:
                return False
        for first in range(len(spans)):
            for second in range(first + 1, len(spans)):
                if spans[first][0] < spans[second][1] and spans[second][0] < spans[first][1]:
                    return False
        return True

    def region_of(self, address):
        """Kind of region holding the line of a byte address."""
        line = address & ~(LINE_BYTES - 1)
        for kind, base, size in self.regions():
            if base <= line < base + size:
                return kind
        return OUTSIDE

    # Data lines

    def page_of(self, address):
        return (address - self.data_base) >> 12

    def line_of(self, address):
        return address >> 6 & 63

    def region_line(self, address):
        return LINES_PER_PAGE * self.page_of(address) + self.line_of(address)

    def line_address(self, page, line):
        """Byte address of line m of page p."""
        return self.data_base + PAGE_BYTES * page + LINE_BYTES * line

    def tag_address(self, region_line):
        """Byte address of a line's tag inside its tag block."""
        return self.tag_base + LINE_BYTES * (region_line // TAGS_PER_BLOCK) + 8 * (region_line % TAGS_PER_BLOCK)

    def tag_block_address(self, block):
        return self.tag_base + LINE_BYTES * block

    # Tree nodes, level 0 being the leaf blocks

    def node_address(self, level, index):
        if level == 0:
            return self.counter_base + LINE_BYTES * index
        if not 1 <= level <= self.levels:
            raise ValueError(f"level {level} is outside the tree of {self.levels} internal levels")
        return self.tree_base + self.offsets[level] + LINE_BYTES * index

    def parent(self, level, index):
        """(level, index, slot) of the node holding this node's counter, or None for the root."""
        if level == self.levels:
            return None
        return level + 1, index >> 3, index & 7

    def path(self, page):
        """(level, index) from the leaf block of a page up to its node of level T."""
        nodes = [(0, page)]
        while nodes[-1][0] < self.levels:
            level, index = nodes[-1]
            nodes.append((level + 1, index >> 3))
        return nodes

    def node_at(self, address):
        """(level, index) of the node at a byte address in the counter or tree region, else None."""
        if self.counter_base <= address < self.counter_base + LINE_BYTES * self.pages:
            return 0, (address - self.counter_base) // LINE_BYTES
        for level in range(1, self.levels + 1):
            start = self.tree_base + self.offsets[level]
            if start <= address < start + LINE_BYTES * self.counts[level]:
                return level, (address - start) // LINE_BYTES
        return None
