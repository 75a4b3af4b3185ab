# DRAM image checker tests on write-through images

import random

import pytest

from model.crypto import Engine, block_to_int, int_to_block
from model.formats import Leaf, Node
from model.geometry import Geometry
from model.golden import PROTECTED, GoldenMemory
from model.image import ImageChecker, init_image, node_path_addresses
from model.sealer import SealedMemory

KEY = bytes(range(0x40, 0x60))


def layout(pages):
    data_end = 0x10_0000 + 4096 * pages
    return Geometry(0x10_0000, pages, data_end, data_end + 64 * pages, data_end + 576 * pages)


def build(pages, writes, seed=1):
    rng = random.Random(seed)
    engine = Engine(KEY)
    geometry = layout(pages)
    assert geometry.valid()
    sealed = SealedMemory(engine, geometry)
    golden = GoldenMemory(lambda address: PROTECTED)
    for _ in range(writes):
        address = geometry.line_address(rng.randrange(pages), rng.randrange(64))
        data = bytes(rng.randrange(256) for _ in range(64))
        sealed.write(address, data)
        golden.end_write(golden.begin_write([(address, (1 << 64) - 1, data)]), 0)
    return engine, geometry, sealed, golden


def check(engine, geometry, sealed, golden, previous=None, touched=None):
    checker = ImageChecker(engine, geometry, sealed.read_block, sealed.root, golden, previous, touched)
    return checker.check()


def flip(sealed, address, bit):
    block = bytearray(sealed.dram[address])
    block[bit // 8] ^= 1 << (bit % 8)
    sealed.dram[address] = bytes(block)


@pytest.mark.parametrize("pages", [3, 64, 100, 600])
def test_clean_image_passes(pages):
    engine, geometry, sealed, golden = build(pages, 150)
    report = check(engine, geometry, sealed, golden)
    assert report.faults == []
    assert report.lines_written > 0


def test_init_image_verifies():
    engine = Engine(KEY)
    geometry = layout(600)
    image = init_image(engine, geometry)
    assert len(image) == geometry.node_count
    for address, block in image.items():
        level, index = geometry.node_at(address)
        assert block >> 448 == engine.node_tag(0, level, index, 0)
        assert block & ((1 << 448) - 1) == 0


def test_reencryption_keeps_image_valid():
    engine, geometry, sealed, golden = build(2, 0)
    address = geometry.line_address(1, 9)
    rng = random.Random(4)
    for _ in range(130):
        data = bytes(rng.randrange(256) for _ in range(64))
        sealed.write(address, data)
        golden.end_write(golden.begin_write([(address, (1 << 64) - 1, data)]), 0)
    leaf = Leaf.unpack(block_to_int(sealed.dram[geometry.node_address(0, 1)]))
    assert (leaf.major, leaf.minors[9]) == (2, 4)
    assert leaf.minors[8] == 0
    report = check(engine, geometry, sealed, golden)
    assert report.faults == []
    assert report.lines_written == 64


@pytest.mark.parametrize("target", ["data", "tag", "leaf", "node1", "node2"])
def test_bit_flips_fail(target):
    engine, geometry, sealed, golden = build(600, 80)
    address = next(iter(sorted(golden.written)))
    page = geometry.page_of(address)
    region_line = geometry.region_line(address)
    path = node_path_addresses(geometry, page)
    victims = {
        "data": address,
        "tag": geometry.tag_address(region_line) & ~63,
        "leaf": path[0],
        "node1": path[1],
        "node2": path[2],
    }
    flip(sealed, victims[target], 3 if target != "tag" else 64 * (region_line % 8) + 5)
    assert check(engine, geometry, sealed, golden).faults


def test_replay_fails():
    engine, geometry, sealed, golden = build(100, 0)
    address = geometry.line_address(5, 2)
    sealed.write(address, bytes([1] * 64))
    golden.end_write(golden.begin_write([(address, (1 << 64) - 1, bytes([1] * 64))]), 0)
    old = dict(sealed.dram)
    sealed.write(address, bytes([2] * 64))
    golden.end_write(golden.begin_write([(address, (1 << 64) - 1, bytes([2] * 64))]), 0)
    assert check(engine, geometry, sealed, golden).faults == []

    # Old line and tag only
    tag_block = geometry.tag_address(geometry.region_line(address)) & ~63
    for replay in (address, tag_block):
        sealed.dram[replay] = old[replay]
    assert check(engine, geometry, sealed, golden).faults

    # Old line, tag, leaf and every node above it
    for replay in node_path_addresses(geometry, 5):
        sealed.dram[replay] = old[replay]
    assert check(engine, geometry, sealed, golden).faults


def test_swaps_fail():
    engine, geometry, sealed, golden = build(100, 200, seed=5)
    first, second = sorted(golden.written)[:2]
    sealed.dram[first], sealed.dram[second] = sealed.dram[second], sealed.dram[first]
    assert check(engine, geometry, sealed, golden).faults


def test_counter_going_down_fails():
    engine, geometry, sealed, golden = build(10, 60)
    report = check(engine, geometry, sealed, golden)
    previous = dict(report.counters)
    page, line = next(key for key, counter in previous.items() if counter != (0, 0))
    previous[(page, line)] = (previous[(page, line)][0], previous[(page, line)][1] + 1)
    assert check(engine, geometry, sealed, golden, previous).faults


def test_written_line_with_zero_counter_fails():
    engine, geometry, sealed, golden = build(10, 0)
    address = geometry.line_address(3, 3)
    golden.end_write(golden.begin_write([(address, (1 << 64) - 1, bytes([7] * 64))]), 0)
    assert check(engine, geometry, sealed, golden).faults


def test_sparse_check_matches_full_check():
    engine, geometry, sealed, golden = build(4000, 40)
    init = init_image(engine, geometry)
    touched = {address for address, block in sealed.dram.items() if init.get(address) != block_to_int(block)}
    assert check(engine, geometry, sealed, golden, touched=touched).faults == []

    # A root counter raised over a node still in its INIT image is caught without reading it
    untouched = [index for index in range(geometry.counts[geometry.levels])
                 if geometry.node_address(geometry.levels, index) not in touched]
    sealed.root[untouched[0]] += 1
    assert check(engine, geometry, sealed, golden, touched=touched).faults


def test_node_formats_round_trip():
    rng = random.Random(2)
    leaf = Leaf(rng.getrandbits(64), [rng.randrange(64) for _ in range(64)], rng.getrandbits(64))
    assert Leaf.unpack(leaf.pack()) == leaf
    block = leaf.pack()
    assert block & ((1 << 64) - 1) == leaf.major
    assert block >> (64 + 6 * 10) & 63 == leaf.minors[10]
    node = Node([rng.getrandbits(56) for _ in range(8)], rng.getrandbits(64))
    assert Node.unpack(node.pack()) == node
    assert node.pack() >> 56 * 3 & ((1 << 56) - 1) == node.counters[3]
    assert int_to_block(block)[0] == leaf.major & 0xFF
