# Replays through the DRAM model

import cocotb

from tb import regs as reg
from tampering import finish, named_test, scene
from scenarios import write


async def replay_line(dut):
    """A line replayed with its older tag fails under the newer counter its leaf holds."""
    stage = await scene(dut, seed_offset=20)
    old = stage.snapshot([stage.address, stage.tag_block])
    await write(stage.env, stage.address, stage.rng.randbytes(64))
    await stage.env.flush()
    await stage.evict()
    stage.env.note("replaying the older line and tag block")
    stage.restore(old)
    await stage.expect_failure(reg.ERR_DATA_TAG, [stage.address], tampered=[stage.tag_block])
    finish(stage)


async def replay_path(dut, fail_lock=True):
    """A line replayed with its older tag, leaf block and every node above it fails where the path meets newer counters."""
    stage = await scene(dut, fail_lock=fail_lock, seed_offset=21)
    old = stage.snapshot([stage.address, stage.tag_block] + stage.path)
    await write(stage.env, stage.address, stage.rng.randbytes(64))
    await stage.env.flush()
    changed = [address for address in stage.path if stage.env.dram.peek(address) != old[address]]
    stage.env.check(len(changed) == len(stage.path),
                    f"only {len(changed)} of {len(stage.path)} path nodes changed in DRAM after FLUSH")
    await stage.evict()
    stage.env.note("replaying the older line, tag block, leaf block and nodes")
    stage.restore(old)
    await stage.expect_failure(reg.ERR_NODE_TAG, stage.path, tampered=stage.path)
    if not fail_lock:
        await stage.others_still_work()
    finish(stage)


test_replay_line = cocotb.test()(named_test("test_replay_line", replay_line))
test_replay_path = cocotb.test()(named_test("test_replay_path", replay_path))
test_replay_path_without_fail_lock = cocotb.test()(named_test("test_replay_path_without_fail_lock", replay_path,
                                                              fail_lock=False))
