# DRAM image of protected memory: INIT image and the check after FLUSH

from .crypto import block_to_int
from .formats import Leaf, Node, body_of, tag_block_entries, tag_of
from .golden import POISONED, ZERO_LINE, options
from .geometry import LINE_BYTES, LINES_PER_PAGE

MASK_64 = (1 << 64) - 1


def init_block(engine, level, index):
    """A node as INIT writes it: zero counters, tagged under a zero parent counter."""
    return engine.node_masks(level, [index])[0] << 448


def init_blocks(engine, level, first, count):
    """INIT images of count nodes of one level from first, as integers."""
    return [mask << 448 for mask in engine.node_masks(level, range(first, first + count))]


def init_image(engine, geometry):
    """{byte address: block} of every leaf block and internal node after INIT."""
    image = {}
    for level in range(geometry.levels + 1):
        count = geometry.counts[level]
        for index, block in enumerate(init_blocks(engine, level, 0, count)):
            image[geometry.node_address(level, index)] = block
    return image


class Report:
    def __init__(self):
        self.faults = []
        self.nodes_checked = 0
        self.lines_checked = 0
        self.lines_written = 0
        self.counters = {}

    def fault(self, text):
        self.faults.append(text)

    def summary(self):
        return (f"{self.nodes_checked} nodes and {self.lines_checked} lines checked, "
                f"{self.lines_written} lines with a counter, {len(self.faults)} faults")


class ImageChecker:
    """Check protected memory in DRAM after quiesce and FLUSH.

    read_block(address) gives a DRAM line as 64 bytes. root holds the 64 root
    counters read through the registers. golden is the plaintext model.
    previous maps (page, line) to the counter seen by the last check. With
    touched given (the set of line addresses written to DRAM since INIT), a
    node outside it is taken to hold its INIT image, which verifies only
    under a zero parent counter, so large trees are checked without reading
    every node.
    """

    def __init__(self, engine, geometry, read_block, root, golden, previous=None, touched=None):
        self.engine = engine
        self.geometry = geometry
        self.read_block = read_block
        self.root = list(root)
        self.golden = golden
        self.previous = previous or {}
        self.touched = touched

    def _block(self, address):
        return block_to_int(self.read_block(address))

    def _indices(self, level):
        geometry = self.geometry
        count = geometry.counts[level]
        if self.touched is None:
            return range(count)
        indices = set()
        for address in self.touched:
            node = geometry.node_at(address)
            if node is not None and node[0] == level:
                indices.add(node[1])
        return sorted(indices)

    def check(self):
        report = Report()
        geometry = self.geometry
        top = geometry.levels
        for index, counter in enumerate(self.root):
            if index >= geometry.counts[top] and counter:
                report.fault(f"root counter {index} is {counter:#x}, but level {top} has {geometry.counts[top]} nodes")

        # Nodes from the top level down, each under its parent or the root
        counters = {}
        for level in range(top, -1, -1):
            counters[level] = {}
            for index in self._indices(level):
                address = geometry.node_address(level, index)
                block = self._block(address)
                parent = geometry.parent(level, index)
                if parent is None:
                    parent_counter = self.root[index]
                else:
                    parent_counter = counters[parent[0]].get(parent[1], [0] * 8)[parent[2]]
                expected = self.engine.node_tag(body_of(block), level, index, parent_counter)
                report.nodes_checked += 1
                if tag_of(block) != expected:
                    report.fault(f"level {level} node {index} at {address:#x} does not verify under parent counter "
                                 f"{parent_counter:#x} (tag {tag_of(block):#018x}, expected {expected:#018x})")
                if level == 0:
                    leaf = Leaf.unpack(block)
                    counters[level][index] = leaf
                else:
                    counters[level][index] = Node.unpack(block).counters
            if self.touched is not None:
                self._check_untouched_children(report, level, counters)

        # Data lines under their leaf counters
        leaves = counters[0]
        for page, leaf in leaves.items():
            for line in range(LINES_PER_PAGE):
                self._check_line(report, page, line, leaf.counter(line))
        if self.touched is not None:
            for address in self.golden.written:
                if geometry.region_of(address) != "data":
                    continue
                page = geometry.page_of(address)
                if page not in leaves:
                    self._check_line(report, page, geometry.line_of(address), (0, 0))
        return report

    def _check_untouched_children(self, report, level, counters):
        # Untouched nodes hold their INIT image, which verifies only under a zero counter
        geometry = self.geometry
        if level == geometry.levels:
            for index, counter in enumerate(self.root[:geometry.counts[level]]):
                if counter and index not in counters[level]:
                    report.fault(f"root counter {index} is {counter:#x}, but its node still holds the INIT image")
            return
        for index, node_counters in counters[level + 1].items():
            for slot, counter in enumerate(node_counters):
                child = 8 * index + slot
                if counter and child < geometry.counts[level] and child not in counters[level]:
                    report.fault(f"level {level + 1} node {index} holds {counter:#x} for child {child}, "
                                 f"which still holds the INIT image")

    def _check_line(self, report, page, line, counter):
        geometry = self.geometry
        engine = self.engine
        address = geometry.line_address(page, line)
        choices = options(self.golden.value(address))
        major, minor = counter
        report.counters[(page, line)] = counter
        old = self.previous.get((page, line))
        if old is not None and counter < old:
            report.fault(f"counter of line {address:#x} went down from {old} to {counter}")
        if counter == (0, 0):
            if ZERO_LINE not in choices and POISONED not in choices:
                report.fault(f"line {address:#x} has counter (0, 0) but was written")
            return
        report.lines_written += 1
        line_address = address >> 6
        ciphertext = self.read_block(address)
        region_line = geometry.region_line(address)
        tag_address = geometry.tag_address(region_line)
        block_address = tag_address & ~(LINE_BYTES - 1)
        stored_tag = tag_block_entries(self._block(block_address))[region_line % 8]
        tag_matches = stored_tag == engine.data_tag(ciphertext, line_address, major, minor)
        plaintext = engine.crypt_line(ciphertext, line_address, major, minor)
        report.lines_checked += 1
        if tag_matches and plaintext in choices:
            return
        if POISONED in choices and not tag_matches:
            return
        if not tag_matches:
            report.fault(f"line {address:#x} tag {stored_tag:#018x} does not verify under counter ({major}, {minor})")
        else:
            report.fault(f"line {address:#x} decrypts under ({major}, {minor}) to {plaintext.hex()}, "
                         f"expected {self.golden.value(address)!r}")


def node_path_addresses(geometry, page):
    """DRAM addresses of a page's leaf block and every internal node above it, from the leaf up."""
    return [geometry.node_address(level, index) for level, index in geometry.path(page)]
