# Page operations over lines with invalid codes

import os

import cocotb

from model import encoder, pageops
from model.errors import ErrorRegisters
from model.flatmem import POISONED, SLVERR, _Version
from model.image import ENTRY_BYTES, PACKED, Entry, build_entry, parse_entry
from model.placement import PagePlacement
from tb import Env, EnvConfig
from tb import regs as reg

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

PAGE_BYTES = 4096
LINE_BYTES = 64
PAGE_LINES = 64
CHUNK_BYTES = 512
PAGE_COUNT = 16
SPARE_PAGE = 15
INVALID_LINE = 3
INVALID_CODES = (12, 13, 14)
KINDS = {reg.OP_UNPACK: "UNPACK", reg.OP_REPACK: "REPACK"}


def line_address(page, line):
    return page * PAGE_BYTES + line * LINE_BYTES


def entry_address(env, page):
    return env.config.meta_base + ENTRY_BYTES * page


def check(failures):
    assert not failures, "; ".join(failures[:20])


def invalid_entry(code):
    """A PACKED entry with no chunks, every pointer 0, and every line ZERO but one line with an invalid code at offset 0."""
    codes = [encoder.ZERO] * PAGE_LINES
    codes[INVALID_LINE] = code
    return Entry(codes=codes, offsets=[0] * PAGE_LINES, pointers=[0] * 8, state=PACKED, chunks=0, base_index=0,
                 base_valid=0, bump=0, dead=0, reserved=0)


def expected_entry(kind):
    """Entry after the operation: the invalid line becomes POISON, placed as the operation places every line."""
    placement = PagePlacement()
    placement.write(INVALID_LINE, encoder.POISON)
    _, state = pageops.page_op(kind, 0, PAGE_COUNT, PACKED)
    if state != PACKED:
        placement.unpack()
    return placement


def mark_poison(env, address):
    """Record in the flat memory that a page operation left a line POISON."""
    memory = env.memory
    line = memory._line(address - address % LINE_BYTES)
    stamp = memory._stamp()
    line.versions.append(_Version(POISONED, stamp, stamp))


def stray_accesses(env, since, page):
    """Downstream requests from a cycle on that no part of the operation on an empty page may make.

    The page owns no slot, so its operation reads nothing but its entry and
    the free ring, and writes only those and the fresh chunks of the pool.
    """
    config = env.config
    table = (config.meta_base, config.meta_base + ENTRY_BYTES * config.page_count)
    ring = (config.ring_base, config.ring_base + 4 * config.ring_entries)
    found = []
    for cycle, kind, address, ident in env.dram.requests_since(since):
        in_tables = table[0] <= address < table[1] or ring[0] <= address < ring[1]
        in_pool = address // CHUNK_BYTES in env.pool
        if kind == "read" and not in_tables:
            where = "through pointer 0 of a page with no chunks" if address < CHUNK_BYTES else "outside the tables"
            found.append(f"downstream read of {address:#x} (id {ident:#04x}, cycle {cycle}) {where}")
        if kind == "write" and not (in_tables or in_pool):
            found.append(f"downstream write of {address:#x} (id {ident:#04x}, cycle {cycle}) outside the tables and the pool")
    return found


@cocotb.test()
async def test_invalid_code_not_read(dut):
    """UNPACK and REPACK of a page whose only non-ZERO line holds an invalid code read no DRAM for that line.

    The page is PACKED with no chunks and every pointer 0, so a read through
    the line's offset would go to chunk 0 at address 0x0. Each operation must
    store the line as POISON, report bit 3 once, and make no downstream
    access for the line. Codes 12, 13 and 14 are each tried with both kinds.
    """
    env = Env(dut, EnvConfig(seed=SEED, page_count=PAGE_COUNT, latency=40, pool_count=128))
    await env.reset()
    await env.bring_up()
    failures = []

    # Write back the cache, then drop it with an INIT of a page nobody uses
    await env.flush()
    await env.enable(False)
    await env.init_pages(SPARE_PAGE, 1)
    await env.enable(True)

    # Plant one entry per case in DRAM
    cases = [(kind, code) for kind in KINDS for code in INVALID_CODES]
    pages = {}
    for index, (kind, code) in enumerate(cases):
        page = 1 + index
        pages[(kind, code)] = page
        env.dram.write(entry_address(env, page), build_entry(invalid_entry(code)))
    env.note(f"planted {len(cases)} entries: PACKED, no chunks, pointers 0, line {INVALID_LINE} with an invalid code")

    # Run each operation and watch the downstream port while it runs
    for kind, code in cases:
        page = pages[(kind, code)]
        what = f"{KINDS[kind]} of page {page} with code {code} in line {INVALID_LINE}"
        await env.regs.clear_errors()
        await env.regs.probe(reg.ERR_COUNT, 0)
        errors = ErrorRegisters()
        since = env.dram.cycle
        expected_result, _ = pageops.page_op(kind, page, PAGE_COUNT, PACKED)
        done = await env.regs.page_op(page, kind, timeout=20000, allow_refusal=True)
        env.note(f"{what}: {'CMD_DONE' if done else 'CMD_ERROR'} (expected {expected_result})")
        if done != (expected_result == "done"):
            failures.append(f"{what} ended with {'CMD_DONE' if done else 'CMD_ERROR'}, expected {expected_result}")
        stray = stray_accesses(env, since, page)
        for text in stray:
            env.note(f"{what}: {text}")
        failures += [f"{what}: {text}" for text in stray[:4]]
        mark_poison(env, line_address(page, INVALID_LINE))

        # One bit 3 report, which records no address
        errors.report([(reg.ERR_CODE, None)])
        status, address, count = await env.regs.error_registers()
        faults = errors.check(status, address, count)
        env.note(f"{what}: ERR_STATUS {status:#05x}, ERR_ADDR {address:#x}, ERR_COUNT {count}"
                 + (f"; {'; '.join(faults)}" if faults else ", as expected"))
        failures += [f"{what}: {fault}" for fault in faults]

        # The invalid line reads as POISON, the others as zero
        response, _ = await env.up.read(line_address(page, INVALID_LINE), LINE_BYTES, arid=1)
        if response != SLVERR:
            failures.append(f"{what}: read of line {INVALID_LINE} got response {response}, expected SLVERR")
        await env.up.read(line_address(page, 0), PAGE_BYTES, arid=2)

    # Compare every entry with the placement model
    await env.flush()
    for (kind, code), page in pages.items():
        entry = parse_entry(env.dram.read(entry_address(env, page), ENTRY_BYTES))
        differences = expected_entry(kind).differences(entry)
        if differences:
            failures.append(f"entry of page {page} after {KINDS[kind]} of code {code}: {'; '.join(differences[:4])}")
    await env.check_image()
    env.finish()
    check(failures)
