# Bit flips in DRAM: data line, tag and leaf block

import cocotb

from tb import regs as reg
from tampering import finish, named_test, scene


async def flip_data(dut, fail_lock=True):
    """A flipped bit of a data line fails the read as a data tag mismatch at the line."""
    stage = await scene(dut, fail_lock=fail_lock)
    stage.env.note("flipping bit 200 of the victim line")
    stage.env.dram.flip_bit(stage.address, 200)
    await stage.expect_failure(reg.ERR_DATA_TAG, [stage.address])
    if not fail_lock:
        await stage.others_still_work()
    finish(stage)


async def flip_tag(dut):
    """A flipped bit of the line's tag fails the read as a data tag mismatch at the line."""
    stage = await scene(dut, seed_offset=1)
    await stage.evict()
    stage.env.note("flipping a bit of the victim's tag")
    stage.env.dram.flip_bit(stage.tag_block, stage.tag_bit)
    await stage.expect_failure(reg.ERR_DATA_TAG, [stage.address], tampered=[stage.tag_block])
    finish(stage)


async def flip_node(dut, level=0, fail_lock=True):
    """A flipped counter bit of the leaf block or of a node fails its fill as a node tag mismatch at that node."""
    stage = await scene(dut, fail_lock=fail_lock, seed_offset=10 + level)
    await stage.evict()
    node = stage.path[level]
    stage.env.note(f"flipping bit 70 of the level {level} node at {node:#x}")
    stage.env.dram.flip_bit(node, 70)
    await stage.expect_failure(reg.ERR_NODE_TAG, [node], tampered=[node])
    if not fail_lock:
        await stage.others_still_work()
    finish(stage)


test_flip_data = cocotb.test()(named_test("test_flip_data", flip_data))
test_flip_data_without_fail_lock = cocotb.test()(named_test("test_flip_data_without_fail_lock", flip_data,
                                                            fail_lock=False))
test_flip_tag = cocotb.test()(named_test("test_flip_tag", flip_tag))
test_flip_leaf = cocotb.test()(named_test("test_flip_leaf", flip_node, level=0))
