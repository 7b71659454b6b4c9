import cocotb
from cocotb.triggers import Timer

CLOCK_NS = 10
CYCLES = 300_000


@cocotb.test()
async def random_traffic(dut):
    """Random traffic under the lockstep comparator's concurrent assertions; every case must be reached."""
    await Timer(CYCLES * CLOCK_NS, unit="ns")
    reached = {
        "comparator reports": dut.compare_reports.value.to_unsigned(),
        "comparator equal verdicts": dut.compare_equal.value.to_unsigned(),
        "self-test reports in mismatch mode": dut.compare_selftests.value.to_unsigned(),
        "drains": dut.data_drains.value.to_unsigned(),
        "merges into the watched entry": dut.data_merges.value.to_unsigned(),
        "watched stores drained after a merge": dut.data_watched.value.to_unsigned(),
        "watched loads with forwarded and system bytes": dut.data_forwards.value.to_unsigned(),
        "device loads granted": dut.data_device_loads.value.to_unsigned(),
        "clocks with the store buffer full": dut.data_full.value.to_unsigned(),
        "commits": dut.ckpt_commits.value.to_unsigned(),
        "commits after a drain": dut.ckpt_drained_commits.value.to_unsigned(),
        "abandoned checkpoints": dut.ckpt_abandons.value.to_unsigned(),
        "fatal entries": dut.ckpt_fatals.value.to_unsigned(),
    }
    for name, count in reached.items():
        dut._log.info("%s: %d", name, count)
    missing = [name for name, count in reached.items() if count == 0]
    assert not missing, f"not reached: {', '.join(missing)}"
