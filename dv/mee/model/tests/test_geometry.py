# Tree shape and address tests

import pytest

from model.geometry import Geometry, level_counts, tree_bytes, tree_levels


def test_largest_tree():
    pages = 1 << 24
    assert level_counts(pages) == [1 << 24, 1 << 21, 1 << 18, 1 << 15, 1 << 12, 512, 64]
    assert tree_levels(pages) == 6


def test_hundred_pages():
    assert level_counts(100) == [100, 13]
    assert tree_levels(100) == 1
    assert tree_bytes(100) == 832


@pytest.mark.parametrize("pages, levels", [(1, 0), (64, 0), (65, 1), (512, 1), (513, 2), (1 << 21, 5),
                                           ((1 << 21) + 1, 6), (1 << 24, 6)])
def test_levels(pages, levels):
    assert tree_levels(pages) == levels


def test_offsets_and_addresses():
    geometry = Geometry(0x1000_0000, 100_000, 0x2000_0000, 0x3000_0000, 0x4000_0000)
    counts = geometry.counts
    assert counts == [100_000, 12_500, 1_563, 196, 25]
    assert geometry.levels == 4
    assert geometry.offsets[1] == 0
    assert geometry.offsets[2] == 64 * 12_500
    assert geometry.offsets[3] == 64 * (12_500 + 1_563)
    assert geometry.tree_bytes == 64 * (12_500 + 1_563 + 196 + 25)
    assert geometry.node_address(0, 7) == 0x2000_0000 + 7 * 64
    assert geometry.node_address(2, 3) == 0x4000_0000 + 64 * 12_500 + 3 * 64
    assert geometry.parent(0, 99_999) == (1, 12_499, 7)
    assert geometry.parent(4, 24) is None
    assert geometry.path(99_999) == [(0, 99_999), (1, 12_499), (2, 1_562), (3, 195), (4, 24)]
    for level, index in geometry.path(12_345):
        assert geometry.node_at(geometry.node_address(level, index)) == (level, index)
    assert geometry.node_count == 100_000 + 12_500 + 1_563 + 196 + 25


def test_lines_and_regions():
    geometry = Geometry(0x10_0000, 4, 0x20_0000, 0x20_1000, 0x20_2000)
    address = 0x10_0000 + 3 * 4096 + 5 * 64 + 17
    assert geometry.page_of(address) == 3
    assert geometry.line_of(address) == 5
    assert geometry.region_line(address) == 197
    assert geometry.tag_address(197) == 0x20_1000 + 64 * 24 + 8 * 5
    assert geometry.region_of(address) == "data"
    assert geometry.region_of(0x20_0000 + 64 * 3) == "counter"
    assert geometry.region_of(0x20_0000 + 64 * 4) == "outside"
    assert geometry.region_of(0x20_1000 + 2047) == "tag"
    assert geometry.region_of(0x20_2000) == "outside"  # T = 0, no tree region
    assert geometry.valid()
    assert not Geometry(0x10_0000, 4, 0x10_0040, 0x20_1000, 0x20_2000).valid()
    assert not Geometry(0xFF_FFFF_F000, 2, 0x20_0000, 0x20_1000, 0x20_2000).valid()
    assert not Geometry(0x10_0000, 0, 0x20_0000, 0x20_1000, 0x20_2000).valid()
