# AXI4 burst addressing on the 64-byte upstream bus

BUS_BYTES = 64
PAGE_BYTES = 4096

FIXED = 0
INCR = 1
WRAP = 2
BURST_NAMES = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP"}

WRAP_LENGTHS = (2, 4, 8, 16)
FIXED_MAX_BEATS = 16
INCR_MAX_BEATS = 256
MAX_SIZE = 6


def illegal(address, size, beats, burst):
    """Why a burst breaks an AXI4 rule other than the 4 KiB one, or None for a legal burst."""
    if not 0 <= size <= MAX_SIZE:
        return f"size {size} is wider than the bus"
    if burst == WRAP:
        if beats not in WRAP_LENGTHS:
            return f"WRAP of {beats} beats"
        if address % (1 << size):
            return "WRAP start not aligned to its size"
    elif burst == FIXED:
        if not 1 <= beats <= FIXED_MAX_BEATS:
            return f"FIXED of {beats} beats"
    elif burst == INCR:
        if not 1 <= beats <= INCR_MAX_BEATS:
            return f"INCR of {beats} beats"
    else:
        return f"burst type {burst}"
    return None


def beat_addresses(address, size, beats, burst):
    """Address of every beat, by the AXI4 formula of the burst type; INCR runs on across 4 KiB."""
    number_bytes = 1 << size
    aligned = address - address % number_bytes
    if burst == FIXED:
        return [address] * beats
    if burst == WRAP:
        window = number_bytes * beats
        lower = address - address % window
        addresses = []
        for index in range(beats):
            beat = aligned + index * number_bytes
            if beat >= lower + window:
                beat -= window
            addresses.append(beat)
        return addresses
    return [address] + [aligned + index * number_bytes for index in range(1, beats)]


def lane_masks(address, size, beats, burst):
    """Byte lanes of every beat as a 64-bit mask, bit j for lane j."""
    number_bytes = 1 << size
    masks = []
    for index, beat in enumerate(beat_addresses(address, size, beats, burst)):
        if index == 0 or burst == FIXED:
            # First beat, and every beat of FIXED: from the start address up to the size boundary
            aligned = beat - beat % number_bytes
            lower = beat % BUS_BYTES
            upper = aligned % BUS_BYTES + number_bytes - 1
        else:
            lower = beat % BUS_BYTES
            upper = lower + number_bytes - 1
        masks.append(((1 << (upper - lower + 1)) - 1) << lower)
    return masks


def pages_touched(address, size, beats, burst):
    return sorted({beat // PAGE_BYTES for beat in beat_addresses(address, size, beats, burst)})


def burst_response(beat_responses):
    """B response of a write burst from its beats: DECERR over SLVERR over OKAY."""
    for response in (3, 2):
        if response in beat_responses:
            return response
    return 0
