# Lines, tag blocks and nodes swapped in DRAM

import cocotb

from tb import regs as reg
from tampering import SIBLING_PAGE, finish, named_test, scene


async def swap_lines(dut, fail_lock=True):
    """Two lines of one tag block swapped in DRAM each fail under their own address."""
    stage = await scene(dut, fail_lock=fail_lock, seed_offset=22)
    stage.swap(stage.address, stage.neighbour)
    await stage.expect_failure(reg.ERR_DATA_TAG, [stage.address])
    if not fail_lock:
        await stage.others_still_work()
    finish(stage)


async def swap_tag_blocks(dut):
    """Two tag blocks swapped in DRAM fail the victim's read."""
    stage = await scene(dut, seed_offset=23)
    await stage.evict()
    stage.swap(stage.tag_block, stage.other_tag_block)
    await stage.expect_failure(reg.ERR_DATA_TAG, [stage.address], tampered=[stage.tag_block])
    finish(stage)


async def swap_nodes(dut):
    """Two sibling level-1 nodes swapped in DRAM fail their fill."""
    stage = await scene(dut, seed_offset=24)
    geometry = stage.geometry
    first = stage.path[1]
    second = geometry.node_address(*geometry.path(SIBLING_PAGE)[1])
    stage.env.check(first != second, "the sibling page shares the victim's level-1 node")
    await stage.evict()
    stage.swap(first, second)
    await stage.expect_failure(reg.ERR_NODE_TAG, [first], tampered=[first])
    finish(stage)


test_swap_lines = cocotb.test()(named_test("test_swap_lines", swap_lines))
test_swap_lines_without_fail_lock = cocotb.test()(named_test("test_swap_lines_without_fail_lock", swap_lines,
                                                             fail_lock=False))
test_swap_tag_blocks = cocotb.test()(named_test("test_swap_tag_blocks", swap_tag_blocks))
test_swap_nodes = cocotb.test()(named_test("test_swap_nodes", swap_nodes))
