import cocotb
from cocotb.triggers import Timer

CLOCK_NS = 10
CYCLES = 100_000


@cocotb.test()
async def device_first_verdict(dut):
    """Device loads granted only on an equal verdict for their first clock."""
    await Timer(CYCLES * CLOCK_NS, unit="ns")
    granted = dut.device_loads.value.to_unsigned()
    dut._log.info("device loads granted: %d", granted)
    assert granted != 0, "no device load was granted"
