# Random traffic of INCR and FIXED bursts only

import cocotb

from test_mee_random import random_rounds
from traffic import NO_WRAP


@cocotb.test()
async def test_random_incr_and_fixed(dut):
    """The random traffic of test_mee_random without WRAP bursts, so that a WRAP fault leaves the other types checked."""
    await random_rounds(dut, kinds=NO_WRAP, seed_offset=1)
