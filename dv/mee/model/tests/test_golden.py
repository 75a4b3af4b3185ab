# Golden memory tests

from model.golden import (
    BYPASS, DECERR, OKAY, PROTECTED, REFUSED, SLVERR, UNDECODED, ZERO_LINE, Either, GoldenMemory, POISONED,
    worst_response,
)

FULL = (1 << 64) - 1


def kinds(address):
    if address < 0x1000:
        return PROTECTED
    if address < 0x2000:
        return REFUSED
    if address < 0x3000:
        return BYPASS
    return UNDECODED


def line(value):
    return bytes([value] * 64)


def whole(data, response=OKAY):
    return [(0, 64, data, response)]


def test_unwritten_reads_zero():
    golden = GoldenMemory(kinds)
    marks = golden.begin_read([0x40])
    assert golden.end_read(marks, whole(ZERO_LINE)) == []
    marks = golden.begin_read([0x40])
    assert golden.end_read(marks, whole(line(1)))


def test_read_during_write_sees_old_or_new():
    golden = GoldenMemory(kinds)
    golden.end_write(golden.begin_write([(0x80, FULL, line(1))]), OKAY)
    marks = golden.begin_read([0x80])
    ticket = golden.begin_write([(0x80, FULL, line(2))])
    assert golden.end_read(marks, whole(line(1))) == []
    golden.end_write(ticket, OKAY)
    assert golden.end_read(golden.begin_read([0x80]), whole(line(1)))
    assert golden.end_read(golden.begin_read([0x80]), whole(line(2))) == []


def test_partial_write_merges():
    golden = GoldenMemory(kinds)
    golden.end_write(golden.begin_write([(0xC0, 0xFF, line(5))]), OKAY)
    expected = line(5)[:8] + bytes(56)
    assert golden.value(0xC0) == expected
    marks = golden.begin_read([0xC0])
    assert golden.end_read(marks, [(0, 8, line(5), OKAY)]) == []
    marks = golden.begin_read([0xC0])
    assert golden.end_read(marks, [(0, 9, line(5), OKAY)])


def test_responses_by_region():
    golden = GoldenMemory(kinds)
    assert golden.end_write(golden.begin_write([(0x1000, FULL, line(1))]), SLVERR) == []
    assert golden.end_write(golden.begin_write([(0x3000, FULL, line(1))]), DECERR) == []
    assert golden.end_write(golden.begin_write([(0x3000, FULL, line(1))]), OKAY)
    assert golden.end_write(golden.begin_write([(0x40, FULL, line(1)), (0x3000, FULL, line(1))]), DECERR) == []
    assert golden.end_read(golden.begin_read([0x1000]), whole(ZERO_LINE, SLVERR)) == []
    assert golden.end_read(golden.begin_read([0x1000]), whole(ZERO_LINE, OKAY))
    assert worst_response([OKAY, SLVERR, DECERR, OKAY]) == DECERR


def test_failed_write_leaves_the_line_open():
    golden = GoldenMemory(kinds)
    golden.end_write(golden.begin_write([(0x100, FULL, line(1))]), OKAY)
    assert golden.end_write(golden.begin_write([(0x100, FULL, line(2))]), SLVERR)
    assert golden.end_write(golden.begin_write([(0x100, FULL, line(2))]), SLVERR, allow_error=True) == []
    state = golden.value(0x100)
    assert isinstance(state, Either) and POISONED in state.options
    assert golden.end_read(golden.begin_read([0x100]), whole(ZERO_LINE, SLVERR)) == []
    assert golden.end_read(golden.begin_read([0x100]), whole(line(2))) == []
    assert golden.end_read(golden.begin_read([0x100]), whole(line(3)))
    golden.end_write(golden.begin_write([(0x100, FULL, line(4))]), OKAY)
    assert golden.value(0x100) == line(4)


def test_error_with_data_fails():
    golden = GoldenMemory(kinds)
    marks = golden.begin_read([0x140])
    assert golden.end_read(marks, whole(line(9), SLVERR), allow_error=True)
    marks = golden.begin_read([0x140])
    assert golden.end_read(marks, whole(ZERO_LINE, SLVERR), allow_error=True) == []
