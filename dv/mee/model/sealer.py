# Write-through image of protected memory

from .crypto import block_to_int, int_to_block
from .formats import Leaf, Node, tag_block, tag_block_entries
from .geometry import LINE_BYTES
from .image import init_image

MASK_56 = (1 << 56) - 1


class SealedMemory:
    """DRAM image and root kept as if every write went straight through the tree.

    Each write takes the line's next counter and bumps every counter on its
    path up to the root, re-tagging each node under its parent. It gives the
    image checker valid images to pass and tampered ones to fail.
    """

    def __init__(self, engine, geometry):
        self.engine = engine
        self.geometry = geometry
        self.dram = {address: int_to_block(block) for address, block in init_image(engine, geometry).items()}
        self.root = [0] * 64

    def read_block(self, address):
        return self.dram.get(address, bytes(LINE_BYTES))

    def _node(self, level, index):
        return block_to_int(self.read_block(self.geometry.node_address(level, index)))

    def write(self, address, plaintext):
        geometry = self.geometry
        page = geometry.page_of(address)
        line = geometry.line_of(address)
        leaf = Leaf.unpack(self._node(0, page))
        if leaf.minors[line] == 63:
            self.reencrypt(page, leaf)
        leaf.minors[line] += 1
        self._store_line(address, plaintext, leaf.major, leaf.minors[line])
        self._store_path(page, leaf)

    def reencrypt(self, page, leaf):
        geometry = self.geometry
        plaintexts = []
        for line in range(64):
            address = geometry.line_address(page, line)
            major, minor = leaf.counter(line)
            if (major, minor) == (0, 0):
                plaintexts.append(bytes(LINE_BYTES))
            else:
                plaintexts.append(self.engine.crypt_line(self.read_block(address), address >> 6, major, minor))
        leaf.major += 1
        leaf.minors = [0] * 64
        for line in range(64):
            self._store_line(geometry.line_address(page, line), plaintexts[line], leaf.major, 0)

    def _store_line(self, address, plaintext, major, minor):
        geometry = self.geometry
        ciphertext, tag = self.engine.seal_line(plaintext, address >> 6, major, minor)
        self.dram[address] = ciphertext
        region_line = geometry.region_line(address)
        block_address = geometry.tag_block_address(region_line // 8)
        entries = tag_block_entries(block_to_int(self.read_block(block_address)))
        entries[region_line % 8] = tag
        self.dram[block_address] = int_to_block(tag_block(entries))

    def _store_path(self, page, leaf):
        geometry = self.geometry
        nodes = {(0, page): leaf}
        for level, index in geometry.path(page)[1:]:
            nodes[(level, index)] = Node.unpack(self._node(level, index))
        for level, index in geometry.path(page):
            parent = geometry.parent(level, index)
            if parent is None:
                self.root[index] = (self.root[index] + 1) & MASK_56
                counter = self.root[index]
            else:
                holder = nodes[(parent[0], parent[1])]
                holder.counters[parent[2]] = (holder.counters[parent[2]] + 1) & MASK_56
                counter = holder.counters[parent[2]]
            node = nodes[(level, index)]
            node.tag = self.engine.node_tag(node.body(), level, index, counter)
            self.dram[geometry.node_address(level, index)] = int_to_block(node.pack())
