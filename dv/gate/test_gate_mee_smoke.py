# Engine smoke test on the netlist

import cocotb
from cocotb.triggers import Timer

import test_mee_smoke


@cocotb.test()
async def test_smoke(dut):
    """The engine's smoke test, with reset settled before the first clock edge."""
    # Hold the clock high for 1 ns before the smoke test starts it, so its first rising edge comes
    # 2 ns after reset is driven. In the netlist, reset reaches the flops through buffers, and an
    # edge in the same step would race it and leave them unknown. Reset itself is left undriven
    # until then, because the bus models only notice a change of reset.
    dut._log.info("holding the clock high for 1 ns before the smoke test")
    dut.i_clk.value = 1
    await Timer(1, "ns")

    await test_mee_smoke.test_smoke.func(dut)
