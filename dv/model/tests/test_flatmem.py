# Flat memory model tests

from model.flatmem import DECERR, FULL_STROBE, OKAY, POISONED, SLVERR, Choice, FlatMemory


def memory():
    mem = FlatMemory(page_count=4)
    mem.enabled = True
    return mem


def line(value):
    return bytes([value]) * 64


def write(mem, address, data, strobe=FULL_STROBE, response=OKAY):
    ticket = mem.begin_write([(address, strobe, data)])
    return mem.end_write(ticket, response)


def read(mem, address, data, response=OKAY, first=0, last=64):
    ticket = mem.begin_read([address])
    return mem.end_read(ticket, response, [(first, last, data)])


def test_never_written_reads_zero():
    mem = memory()
    assert read(mem, 0x40, bytes(64)) == []
    assert read(mem, 0x40, line(1)) != []


def test_read_after_write():
    mem = memory()
    assert write(mem, 0x1000, line(7)) == []
    assert read(mem, 0x1000, line(7)) == []
    assert read(mem, 0x1000, line(8)) != []
    assert read(mem, 0x1008, line(7)[8:16], first=8, last=16) == []


def test_partial_write_merges():
    mem = memory()
    write(mem, 0x0, line(1))
    write(mem, 0x0, line(2), strobe=0xF0)
    expected = bytearray(line(1))
    expected[4:8] = line(2)[4:8]
    assert read(mem, 0x0, bytes(expected)) == []


def test_overlapping_read_sees_old_or_new_never_a_mix():
    mem = memory()
    write(mem, 0x0, line(1))
    read_ticket = mem.begin_read([0x0])
    write_ticket = mem.begin_write([(0x0, FULL_STROBE, line(2))])
    mixed = line(1)[:32] + line(2)[32:]
    assert mem.end_read(read_ticket, OKAY, [(0, 64, mixed)]) != []
    for data in (line(1), line(2)):
        again = mem.begin_read([0x0])
        assert mem.end_read(again, OKAY, [(0, 64, data)]) == []
    assert mem.end_write(write_ticket, OKAY) == []
    assert read(mem, 0x0, line(1)) != []
    assert read(mem, 0x0, line(2)) == []


def test_read_before_write_issue_sees_old_only():
    mem = memory()
    write(mem, 0x0, line(1))
    read_ticket = mem.begin_read([0x0])
    faults = mem.end_read(read_ticket, OKAY, [(0, 64, line(2))])
    write(mem, 0x0, line(2))
    assert faults != []


def test_last_write_wins_with_out_of_order_b():
    mem = memory()
    first = mem.begin_write([(0x0, FULL_STROBE, line(1))])
    second = mem.begin_write([(0x0, FULL_STROBE, line(2))])
    mem.end_write(second, OKAY)
    mem.end_write(first, OKAY)
    assert read(mem, 0x0, line(2)) == []
    assert read(mem, 0x0, line(1)) != []


def test_disabled_and_out_of_range():
    mem = memory()
    assert read(mem, 4 * 4096, bytes(64), DECERR) == []
    assert read(mem, 4 * 4096, bytes(64), OKAY) != []
    assert write(mem, 4 * 4096, line(3), response=DECERR) == []
    mem.enabled = False
    assert read(mem, 0, bytes(64), SLVERR) == []
    assert read(mem, 0, bytes(64), OKAY) != []
    assert write(mem, 0, line(3), response=OKAY) != []
    mem.enabled = True
    assert read(mem, 0, bytes(64)) == []


def test_write_error_poisons_until_full_write():
    mem = memory()
    mem.tolerate_errors = True
    assert write(mem, 0x80, line(5), response=SLVERR) == []
    assert read(mem, 0x80, bytes(64), SLVERR) == []
    mem.tolerate_errors = False
    assert write(mem, 0x80, line(6)) == []
    assert read(mem, 0x80, line(6)) == []


def test_unexpected_errors_are_faults():
    mem = memory()
    assert write(mem, 0x80, line(5), response=SLVERR) != []
    assert read(mem, 0x0, bytes(64), SLVERR) != []


def test_burst_responses():
    reachable = FlatMemory.burst_responses
    assert reachable([{OKAY}, {OKAY}]) == {OKAY}
    assert reachable([{OKAY}, {SLVERR}]) == {SLVERR}
    assert reachable([{OKAY, SLVERR}, {OKAY}]) == {OKAY, SLVERR}
    assert reachable([{DECERR}, {DECERR}]) == {DECERR}


def test_history_is_pruned():
    mem = memory()
    for value in range(100):
        write(mem, 0x0, line(value))
    assert len(mem.lines[0].versions) < 10
    assert read(mem, 0x0, line(99)) == []


def test_init_clears_pages():
    mem = memory()
    write(mem, 0x1000, line(9))
    write(mem, 0x2000, line(9))
    mem.init_pages(1, 1)
    assert read(mem, 0x1000, bytes(64)) == []
    assert read(mem, 0x2000, line(9)) == []


def test_beat_responses():
    mem = memory()
    mem.tolerate_errors = True
    write(mem, 0x80, line(5), response=SLVERR)
    mem.tolerate_errors = False
    write(mem, 0x40, line(4))
    ticket = mem.begin_read([0x40, 0x80])
    beats = [(0, 64, line(4)), (0, 64, bytes(64))]
    assert mem.end_read(ticket, SLVERR, beats, [OKAY, SLVERR]) == []
    ticket = mem.begin_read([0x40, 0x80])
    assert mem.end_read(ticket, SLVERR, beats, [SLVERR, OKAY]) != []
    ticket = mem.begin_read([4 * 4096])
    assert mem.end_read(ticket, DECERR, [(0, 64, bytes(64))], [SLVERR]) != []


def test_failed_full_write_leaves_new_data_or_poison():
    mem = memory()
    write(mem, 0x0, line(1))
    mem.tolerate_errors = True
    assert write(mem, 0x0, line(2), response=SLVERR) == []
    mem.tolerate_errors = False
    assert read(mem, 0x0, line(2)) == []
    assert read(mem, 0x0, bytes(64), SLVERR) == []
    assert read(mem, 0x0, line(1)) != []
    state = mem.final_state(0x0)
    assert isinstance(state, Choice) and set(state.options) == {line(2), POISONED}


def test_failed_partial_write_may_leave_the_line_unchanged():
    mem = memory()
    write(mem, 0x0, line(1))
    mem.tolerate_errors = True
    assert write(mem, 0x0, line(2), strobe=0xFF, response=SLVERR) == []
    mem.tolerate_errors = False
    merged = line(2)[:8] + line(1)[8:]
    assert read(mem, 0x0, line(1)) == []
    assert read(mem, 0x0, merged) == []
    assert read(mem, 0x0, bytes(64), SLVERR) == []
    assert read(mem, 0x0, line(2)) != []


def test_failure_reaches_later_writes():
    mem = memory()
    write(mem, 0x0, line(1))
    failed = mem.begin_write([(0x0, FULL_STROBE, line(2))])
    partial = mem.begin_write([(0x0, 0xF, line(3))])
    mem.end_write(partial, OKAY)
    mem.tolerate_errors = True
    mem.end_write(failed, SLVERR)
    mem.tolerate_errors = False
    state = mem.final_state(0x0)
    assert set(state.options) == {line(3)[:4] + line(2)[4:], POISONED}
    # A partial write now meets a line that may be POISON
    assert write(mem, 0x0, line(4), strobe=0x1, response=SLVERR) == []
    assert write(mem, 0x0, line(5)) == []
    assert read(mem, 0x0, line(5)) == []


def test_unknown_line():
    mem = memory()
    write(mem, 0x0, line(1))
    mem.mark_unknown(0x10)
    assert read(mem, 0x0, line(9)) == []
    assert read(mem, 0x0, bytes(64), SLVERR) == []
    assert write(mem, 0x0, line(2), strobe=0x3, response=SLVERR) == []
    assert write(mem, 0x0, line(3)) == []
    assert read(mem, 0x0, line(9)) != []


def test_reset_voids_open_bursts():
    mem = memory()
    write_ticket = mem.begin_write([(0x40, FULL_STROBE, line(3))])
    read_ticket = mem.begin_read([0x40])
    mem.reset()
    assert not mem.enabled
    assert mem.end_write(write_ticket, OKAY) != []
    assert mem.end_read(read_ticket, SLVERR, [(0, 64, bytes(64))]) != []
    mem.enabled = True
    assert read(mem, 0x40, bytes(64)) == []


def test_failing_fill_page():
    mem = memory()
    assert write(mem, 0x1040, line(9)) == []
    mem.fail_fills(1)
    assert read(mem, 0x1040, bytes(64), response=SLVERR) == []
    assert read(mem, 0x1040, line(9)) != []
    assert write(mem, 0x1040, line(4)) != []
    assert write(mem, 0x1040, line(4), response=SLVERR) == []
    assert read(mem, 0x2040, bytes(64)) == []
    mem.fail_fills(1, False)
    assert read(mem, 0x1040, line(9)) == []
