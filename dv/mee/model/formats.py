# Leaf block, node and tag block formats

from dataclasses import dataclass, field

MASK_6 = (1 << 6) - 1
MASK_56 = (1 << 56) - 1
MASK_64 = (1 << 64) - 1
BODY_BITS = 448
BODY_MASK = (1 << BODY_BITS) - 1


@dataclass
class Leaf:
    major: int = 0
    minors: list = field(default_factory=lambda: [0] * 64)
    tag: int = 0

    def body(self):
        value = self.major & MASK_64
        for line, minor in enumerate(self.minors):
            value |= (minor & MASK_6) << (64 + 6 * line)
        return value

    def pack(self):
        return self.body() | (self.tag & MASK_64) << BODY_BITS

    @classmethod
    def unpack(cls, block):
        minors = [block >> (64 + 6 * line) & MASK_6 for line in range(64)]
        return cls(block & MASK_64, minors, block >> BODY_BITS & MASK_64)

    def counter(self, line):
        return self.major, self.minors[line]


@dataclass
class Node:
    counters: list = field(default_factory=lambda: [0] * 8)
    tag: int = 0

    def body(self):
        value = 0
        for child, counter in enumerate(self.counters):
            value |= (counter & MASK_56) << (56 * child)
        return value

    def pack(self):
        return self.body() | (self.tag & MASK_64) << BODY_BITS

    @classmethod
    def unpack(cls, block):
        return cls([block >> (56 * child) & MASK_56 for child in range(8)], block >> BODY_BITS & MASK_64)


def body_of(block):
    return block & BODY_MASK


def tag_of(block):
    return block >> BODY_BITS & MASK_64


def with_tag(block, tag):
    return body_of(block) | (tag & MASK_64) << BODY_BITS


def tag_block_entries(block):
    """The eight tags of a tag block, tag t in bits 64t + 63 to 64t."""
    return [block >> (64 * slot) & MASK_64 for slot in range(8)]


def tag_block(entries):
    value = 0
    for slot, tag in enumerate(entries):
        value |= (tag & MASK_64) << (64 * slot)
    return value
