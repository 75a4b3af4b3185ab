# Outcome of page operations, walks and refused locks

PACKED = 0
UNPACKED = 1

PACK = 2
UNPACK = 3
REPACK = 4
KINDS = (PACK, UNPACK, REPACK)

UNCOMPRESSED = 0
COMPRESSED = 1
ADAPTIVE = 2


class Page:
    """What a page operation decides on: state, chunk count and base."""

    def __init__(self, state=PACKED, chunks=0, base=None, base_retiring=False):
        self.state = state
        self.chunks = chunks
        self.base = base
        self.base_retiring = base_retiring


def page_op(kind, page, page_count, state, lock_refused=False):
    """Command result of PAGE_OP ("done", "error" or "refused") and the page state afterwards."""
    if kind not in KINDS or page >= page_count:
        return "refused", state
    if lock_refused:
        return "error", state
    if kind == PACK:
        return "done", PACKED if state == UNPACKED else state
    if state != PACKED:
        return "done", state
    return "done", UNPACKED if kind == UNPACK else PACKED


def walker_operation(mode, page, usable_base=None):
    """Operation a walker visit runs on a page of a region in this mode (None outside every region), or None."""
    if page.state == PACKED and page.base is not None and page.base_retiring:
        if mode == UNCOMPRESSED and page.chunks:
            return UNPACK
        return REPACK
    if mode == COMPRESSED:
        if page.state == UNPACKED:
            return PACK
        wanted = usable_base if page.chunks else None
        return REPACK if page.base != wanted else None
    if mode == UNCOMPRESSED:
        return UNPACK if page.state == PACKED and page.chunks else None
    return None


def walk(first, count, page_count, region_of, pages, refused=()):
    """Command result of a WALK and the state of every visited page afterwards.

    region_of(page) gives (mode, usable base) or None outside every region;
    refused holds the pages whose lock is refused.
    """
    states = {}
    result = "done"
    for number in range(first, min(first + count, page_count)):
        page = pages[number]
        if number in refused:
            result = "error"
            states[number] = page.state
            continue
        mode, usable_base = region_of(number) or (None, None)
        operation = walker_operation(mode, page, usable_base)
        if operation is None:
            states[number] = page.state
        else:
            states[number] = UNPACKED if operation == UNPACK else PACKED
    return result, states
