# Page operation outcome model tests

from model.pageops import (COMPRESSED, PACK, PACKED, REPACK, UNCOMPRESSED, UNPACK, UNPACKED, Page, page_op,
                           walk, walker_operation)


def test_page_op_runs_on_matching_state():
    assert page_op(UNPACK, 3, 16, PACKED) == ("done", UNPACKED)
    assert page_op(PACK, 3, 16, UNPACKED) == ("done", PACKED)
    assert page_op(REPACK, 3, 16, PACKED) == ("done", PACKED)


def test_page_op_without_meaning_completes_unchanged():
    assert page_op(UNPACK, 3, 16, UNPACKED) == ("done", UNPACKED)
    assert page_op(PACK, 3, 16, PACKED) == ("done", PACKED)


def test_page_op_refused():
    assert page_op(1, 3, 16, PACKED) == ("refused", PACKED)
    assert page_op(UNPACK, 16, 16, PACKED) == ("refused", PACKED)


def test_refused_lock_leaves_page():
    assert page_op(UNPACK, 3, 16, PACKED, lock_refused=True) == ("error", PACKED)
    assert page_op(PACK, 3, 16, UNPACKED, lock_refused=True) == ("error", UNPACKED)


def test_walker_targets():
    assert walker_operation(COMPRESSED, Page(UNPACKED, 8)) == PACK
    assert walker_operation(COMPRESSED, Page(PACKED, 2)) is None
    assert walker_operation(COMPRESSED, Page(PACKED, 2), usable_base=5) == REPACK
    assert walker_operation(COMPRESSED, Page(PACKED, 0), usable_base=5) is None
    assert walker_operation(UNCOMPRESSED, Page(PACKED, 3)) == UNPACK
    assert walker_operation(UNCOMPRESSED, Page(PACKED, 0)) is None
    assert walker_operation(None, Page(PACKED, 2, base=4, base_retiring=True)) == REPACK
    assert walker_operation(UNCOMPRESSED, Page(PACKED, 2, base=4, base_retiring=True)) == UNPACK


def test_walk_with_refused_page():
    pages = {number: Page(UNPACKED, 8) for number in range(8)}
    result, states = walk(0, 10, 8, lambda page: (COMPRESSED, None), pages, refused={5})
    assert result == "error"
    assert states[5] == UNPACKED
    assert all(states[number] == PACKED for number in range(8) if number != 5)
    assert sorted(states) == list(range(8))


def test_walk_without_refusal_is_done():
    pages = {number: Page(PACKED, 2) for number in range(4)}
    result, states = walk(0, 4, 4, lambda page: (UNCOMPRESSED, None) if page < 2 else None, pages)
    assert result == "done"
    assert states == {0: UNPACKED, 1: UNPACKED, 2: PACKED, 3: PACKED}
