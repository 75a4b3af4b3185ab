# Burst addressing model tests

import pytest

from model.bursts import FIXED, INCR, WRAP, beat_addresses, burst_response, illegal, lane_masks, pages_touched


def lanes(first, last):
    """Mask of lanes first to last, inclusive."""
    return ((1 << (last - first + 1)) - 1) << first


def test_incr_unaligned_narrow():
    assert beat_addresses(0x1003, 2, 3, INCR) == [0x1003, 0x1004, 0x1008]
    assert lane_masks(0x1003, 2, 3, INCR) == [lanes(3, 3), lanes(4, 7), lanes(8, 11)]


def test_incr_full_width_unaligned_start():
    assert beat_addresses(0x2010, 6, 3, INCR) == [0x2010, 0x2040, 0x2080]
    assert lane_masks(0x2010, 6, 3, INCR) == [lanes(16, 63), lanes(0, 63), lanes(0, 63)]


def test_incr_narrow_wraps_round_the_bus():
    assert lane_masks(0x30, 4, 4, INCR) == [lanes(48, 63), lanes(0, 15), lanes(16, 31), lanes(32, 47)]


def test_wrap_four_doublewords():
    assert beat_addresses(0x38, 3, 4, WRAP) == [0x38, 0x20, 0x28, 0x30]
    assert lane_masks(0x38, 3, 4, WRAP) == [lanes(56, 63), lanes(32, 39), lanes(40, 47), lanes(48, 55)]


def test_wrap_sixteen_lines():
    addresses = beat_addresses(0x5340, 6, 16, WRAP)
    assert addresses[0] == 0x5340
    assert sorted(addresses) == [0x5000 + 64 * index for index in range(16)]
    assert addresses[3] == 0x5000


def test_wrap_every_offset_covers_the_window():
    for size in range(7):
        for beats in (2, 4, 8, 16):
            window = beats << size
            for offset in range(beats):
                start = 3 * window + (offset << size)
                addresses = beat_addresses(start, size, beats, WRAP)
                assert sorted(addresses) == [3 * window + (index << size) for index in range(beats)]
                assert all(mask == lanes(a % 64, a % 64 + (1 << size) - 1)
                           for a, mask in zip(addresses, lane_masks(start, size, beats, WRAP)))


def test_fixed_repeats_the_first_lanes():
    assert beat_addresses(0x105, 2, 3, FIXED) == [0x105] * 3
    assert lane_masks(0x105, 2, 3, FIXED) == [lanes(5, 7)] * 3


def test_incr_runs_across_4k():
    assert beat_addresses(0xFC0, 6, 3, INCR) == [0xFC0, 0x1000, 0x1040]
    assert pages_touched(0xFF0, 4, 4, INCR) == [0, 1]
    assert pages_touched(0xFC0, 6, 256, INCR) == [0, 1, 2, 3, 4]


def test_lanes_match_a_byte_walk():
    # An independent reading of the rule: the bytes of beat n are its aligned window, clipped to the start on beat 0
    for size in range(7):
        width = 1 << size
        for start in range(0, 130, 7):
            masks = lane_masks(start, size, 5, INCR)
            for index, mask in enumerate(masks):
                window_start = start - start % width + index * width
                first = start if index == 0 else window_start
                expected = 0
                for byte in range(first, window_start + width):
                    expected |= 1 << (byte % 64)
                assert mask == expected, (size, start, index)


@pytest.mark.parametrize("address, size, beats, burst, reason", [
    (0x40, 6, 3, WRAP, "WRAP of 3 beats"),
    (0x44, 3, 4, WRAP, "not aligned"),
    (0x0, 0, 17, FIXED, "FIXED of 17"),
    (0x0, 7, 1, INCR, "wider"),
    (0x0, 6, 257, INCR, "INCR of 257"),
])
def test_illegal_bursts(address, size, beats, burst, reason):
    assert reason in illegal(address, size, beats, burst)


def test_legal_bursts():
    assert illegal(0x38, 3, 4, WRAP) is None
    assert illegal(0x3, 0, 16, FIXED) is None
    assert illegal(0xFC0, 6, 256, INCR) is None


def test_burst_response_order():
    assert burst_response([0, 0]) == 0
    assert burst_response([0, 2, 0]) == 2
    assert burst_response([2, 3, 0]) == 3
