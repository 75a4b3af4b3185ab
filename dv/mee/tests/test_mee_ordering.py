# Same-line ordering and forwarding

import random

import cocotb

from model.bursts import INCR
from model.golden import FULL_STROBE, OKAY, merge
from scenarios import SEED, check_failures, random_strobe, read_line, started_env, write, write_line


def data_reads(env, since, address):
    return [entry for entry in env.dram.requests_since(since, "read") if entry[2] == address]


@cocotb.test()
async def test_forwarding(dut):
    """A read and a partial write behind an in-flight write of their line take its plaintext and read no DRAM."""
    rng = random.Random(SEED * 3)
    env = await started_env(dut, pages=8)
    geometry = env.geometry
    forwarded_rounds = 0
    for round_number in range(8):
        address = geometry.line_address(round_number, 17 + round_number)
        older = rng.randbytes(64)
        await write(env, address, older, ident=1)
        await env.cycles(200)
        since = env.cycle()
        newer = rng.randbytes(64)
        writing = write_line(env, address, newer, ident=2)
        reading = read_line(env, address, ident=3)
        partial_strobe = random_strobe(rng)
        partial_data = rng.randbytes(64)
        partial = write_line(env, address, partial_data, strobe=partial_strobe, ident=4)
        after = read_line(env, address, ident=5)
        env.check(await env.master.finish_write(writing) == OKAY, "write failed")
        first = await env.master.finish_read(reading)
        env.check(await env.master.finish_write(partial) == OKAY, "partial write failed")
        second = await env.master.finish_read(after)

        # Expected data by acceptance order, the AW counting first in a shared cycle
        first_expected = newer if writing[1].address_cycle <= first.address_cycle else older
        env.check(first.read_data[0] == first_expected, f"round {round_number}: first read got other data")
        merged = merge(newer, partial_strobe, partial_data)
        second_expected = merged if partial[1].address_cycle <= second.address_cycle else newer
        if partial[1].address_cycle > second.address_cycle and writing[1].address_cycle > second.address_cycle:
            second_expected = older
        env.check(second.read_data[0] == second_expected, f"round {round_number}: second read got other data")
        if writing[1].address_cycle <= first.address_cycle:
            forwarded_rounds += 1
            reads = data_reads(env, since, address)
            env.check(not reads, f"round {round_number}: operations behind an in-flight write read DRAM: {reads}")
    env.note(f"{forwarded_rounds} of 8 rounds had the read accepted behind the write")
    env.check(forwarded_rounds > 0, "no read was accepted behind its write, so forwarding went untested")
    await env.flush()
    await env.check_image()
    await env.expect_no_errors()
    check_failures(env, [])


@cocotb.test()
async def test_read_behind_held_write(dut):
    """A write whose data is held back: a read of its line accepted after its AW waits for it and returns its data."""
    rng = random.Random(SEED * 4)
    env = await started_env(dut, pages=8)
    geometry = env.geometry
    for round_number in range(3):
        address = geometry.line_address(round_number, 9)
        older = rng.randbytes(64)
        await write(env, address, older, ident=1)
        newer = rng.randbytes(64)
        held = write_line(env, address, newer, ident=2, hold_data=True)
        await env.cycles(20)
        reading = read_line(env, address, ident=3)
        await env.cycles(40)
        env.master.release_data(held[1])
        env.check(await env.master.finish_write(held) == OKAY, "held write failed")
        item = await env.master.finish_read(reading)
        expected = newer if held[1].address_cycle <= item.address_cycle else older
        env.note(f"round {round_number}: AW at cycle {held[1].address_cycle}, AR at {item.address_cycle}")
        env.check(item.read_data[0] == expected, f"round {round_number}: read got the wrong version of the line")
    await env.flush()
    await env.check_image()
    check_failures(env, [])


@cocotb.test()
async def test_write_and_read_in_one_cycle(dut):
    """An AR and an AW of one line presented together: the read sees the write when the AW was accepted no later."""
    rng = random.Random(SEED * 5)
    env = await started_env(dut, pages=8)
    geometry = env.geometry
    same_cycle = 0
    for round_number in range(24):
        address = geometry.line_address(round_number % 8, round_number)
        older = rng.randbytes(64)
        await write(env, address, older, ident=6)
        newer = rng.randbytes(64)
        writing = write_line(env, address, newer, ident=7)
        reading = read_line(env, address, ident=8)
        env.check(await env.master.finish_write(writing) == OKAY, "write failed")
        item = await env.master.finish_read(reading)
        write_first = writing[1].address_cycle <= item.address_cycle
        same_cycle += writing[1].address_cycle == item.address_cycle
        expected = newer if write_first else older
        env.check(item.read_data[0] == expected,
                  f"round {round_number}: AW at cycle {writing[1].address_cycle}, AR at {item.address_cycle}, "
                  f"read returned the {'older' if write_first else 'newer'} line")
    env.note(f"{same_cycle} of 24 pairs accepted in one cycle")
    await env.flush()
    await env.check_image()
    check_failures(env, [])


@cocotb.test()
async def test_write_stream_to_one_line(dut):
    """Back-to-back writes of one line on different IDs, with reads between, end in the newest data and counter order."""
    rng = random.Random(SEED * 9)
    env = await started_env(dut, pages=4)
    geometry = env.geometry
    address = geometry.line_address(1, 40)
    values = [rng.randbytes(64) for _ in range(20)]
    operations = []
    for index, value in enumerate(values):
        strobe = FULL_STROBE if index % 4 else random_strobe(rng)
        operations.append(("write", index, write_line(env, address, value, strobe=strobe, ident=index % 8)))
        if index % 3 == 0:
            operations.append(("read", index, read_line(env, address, ident=16 + index % 8)))
    for kind, index, started in operations:
        if kind == "write":
            env.check(await env.master.finish_write(started) == OKAY, f"write {index} failed")
        else:
            await env.master.finish_read(started)
    item = await env.master.read(address, 6, 1, INCR, ident=30)
    expected = env.golden.value(address)
    env.check(item.read_data[0] == expected, "final read does not return the newest write")
    await env.flush()
    report = await env.check_image()
    counter = report.counters[(1, 40)]
    env.check(counter == (0, 20), f"line counter is {counter} after 20 writes, expected (0, 20)")
    check_failures(env, [])
