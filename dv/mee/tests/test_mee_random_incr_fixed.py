# Random traffic of INCR and FIXED bursts only

import cocotb

from test_mee_random import random_rounds


@cocotb.test()
async def test_random_incr_and_fixed(dut):
    """The random traffic of test_mee_random without WRAP bursts, so that a WRAP fault leaves the other types checked."""
    await random_rounds(dut, kinds={"line": 4, "incr": 2, "fixed": 1, "narrow": 2}, seed_offset=1)
