# Slot placement model tests

from model import encoder as enc
from model.placement import UNPACKED, PagePlacement


def test_raw_lines_fill_chunks():
    page = PagePlacement()
    for line in range(9):
        page.write(line, enc.RAW)
    assert page.chunks == 2
    assert page.bump == 36
    assert page.offsets[8] == 32
    assert page.dead == 0


def test_shrink_in_place_and_regrow_at_bump():
    page = PagePlacement()
    page.write(0, enc.RAW)
    page.write(1, enc.RAW)
    assert page.write(0, enc.ZERO) == "in place"
    assert (page.codes[0], page.offsets[0], page.dead) == (enc.ZERO, 0, 4)
    assert page.write(0, enc.RAW) == "bump"
    assert (page.offsets[0], page.bump, page.dead) == (8, 12, 4)


def test_smaller_code_stays_in_place():
    page = PagePlacement()
    page.write(5, enc.RAW)
    assert page.write(5, enc.B8D1) == "in place"
    assert (page.offsets[5], page.dead, page.bump) == (0, 2, 4)


def test_skip_to_64_byte_boundary():
    page = PagePlacement()
    page.write(0, enc.REPEAT)
    page.write(1, enc.B8D4)
    assert (page.offsets[1], page.bump, page.dead) == (1, 4, 0)
    page.write(2, enc.REPEAT)
    page.write(3, enc.B8D1)
    assert (page.offsets[3], page.bump, page.dead) == (5, 7, 0)
    page.write(4, enc.RAW)
    assert (page.offsets[4], page.bump, page.dead) == (8, 12, 1)


def test_growing_line_adds_old_slot_to_dead():
    page = PagePlacement()
    page.write(0, enc.REPEAT)
    page.write(0, enc.RAW)
    assert (page.offsets[0], page.bump, page.dead) == (4, 8, 4)


def test_full_page_unpacks():
    page = PagePlacement()
    for line in range(64):
        page.write(line, enc.RAW)
    assert (page.chunks, page.bump) == (8, 256)
    page.write(0, enc.ZERO)
    assert page.write(0, enc.RAW) == "unpacked"
    assert page.state == UNPACKED
    assert page.codes == [enc.RAW] * 64
    assert page.offsets == [4 * line for line in range(64)]
    assert (page.bump, page.dead, page.chunks, page.unpacks) == (256, 0, 8, 1)
