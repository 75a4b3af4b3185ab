# Error register model tests

from model.errors import COUNT_LIMIT, ErrorRegisters


def test_first_report_sets_address():
    regs = ErrorRegisters()
    regs.report([(0, 0x1000)])
    regs.report([(0, 0x2000)])
    assert regs.status == 1 and regs.count == 2
    assert regs.check(1, 0x1000, 2) == []
    assert regs.check(1, 0x2000, 2) != []


def test_address_kept_until_status_clear():
    regs = ErrorRegisters()
    regs.report([(2, 0x100080)])
    regs.report([(1, 0x5040)])
    regs.write_status(1 << 2)
    assert regs.status == 1 << 1
    regs.report([(1, 0x6040)])
    assert regs.check(1 << 1, 0x100080, 3) == []
    regs.write_status(1 << 1)
    regs.report([(5, 0x7000)])
    assert regs.check(1 << 5, 0x7000, 4) == []


def test_kinds_without_address_record_zero():
    regs = ErrorRegisters()
    regs.report([(4, 0x1234)])
    assert regs.check(1 << 4, 0, 1) == []


def test_group_order_unknown():
    regs = ErrorRegisters()
    regs.report([(0, 0x40), (4, None)])
    assert regs.check(0x11, 0x40, 2) == []
    assert regs.check(0x11, 0, 2) == []
    assert regs.check(0x11, 0x80, 2) != []


def test_count_clears_and_saturates():
    regs = ErrorRegisters()
    regs.report([(8, 0x200040)] * 3)
    assert regs.count == 3
    regs.write_count(0x55)
    assert regs.count == 0x55 and regs.status == 1 << 8
    regs.write_count(0)
    assert regs.count == 0
    regs.count = COUNT_LIMIT - 1
    regs.report([(8, 0)] * 2)
    assert regs.count == COUNT_LIMIT


def test_check_names_each_field():
    regs = ErrorRegisters()
    regs.report([(3, None)])
    faults = regs.check(0, 4, 0)
    assert len(faults) == 3
