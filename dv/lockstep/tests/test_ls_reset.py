import cocotb

from ls_bench import LockstepBench
from ls_iss import run_program
from ls_model import CONTROL, DEVICE_AREA, DISABLED, ID, ID_VALUE, BlockCheck, region_offsets
from ls_programs import random_program

# outputs that must be low while rst_ni is low
QUIET = ("core_rst_n", "core_halt_req", "core_instr_gnt", "core_data_gnt", "sys_instr_req", "sys_data_req",
         "s_axi_awready", "s_axi_wready", "s_axi_arready")


async def reset_block(check, clocks=12):
    """Applies rst_ni and samples the outputs once while it is low. Returns
    the clock in which rst_ni rose."""
    bench = check.bench
    task = cocotb.start_soon(bench.reset(clocks))
    await bench.wait_clocks(clocks // 2)
    for name in QUIET:
        value = int(getattr(bench.dut, name).value)
        if value:
            check.fail(f"{name} is {value:#x} while rst_ni is low")
    await task
    check.model.reset()
    check.entries = []
    return bench.now()


@cocotb.test()
async def reset_in_traffic(dut):
    """rst_ni during a run with slow ports: every register reads its reset
    value, the slot window reads 0, the first AXI read after the reset is
    answered once the slave takes it, and the program then runs again from
    the start to the fault-free result."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    for port in ("instr", "data"):
        bench.set_backpressure(port, grant_percent=70, latency=(1, 4))
    program = random_program(51, blocks=80)
    expected = run_program(program)
    await check.start(program, interval=300)
    await bench.wait_clocks(700)

    release = await reset_block(check)
    identity = await bench.read(ID)
    check.note(f"rst_ni rose at {release}, first read answered at {bench.axi.last_time}")
    if identity != ID_VALUE or bench.axi.last_time < release + 2:
        check.fail(f"ID read {identity:#x} answered at {bench.axi.last_time} after rst_ni rose at {release}")
    check.problems += await check.register_problems(DISABLED)
    slot = await bench.slot_words()
    if any(slot):
        check.fail("slot window not 0 after reset")

    await bench.load_program(program)
    check.started = bench.now()
    for offset, value in zip(region_offsets(0), DEVICE_AREA):
        await check.write(offset, value)
    await check.write(CONTROL, 1)
    await check.finish_program()
    check.model.cover("reset.mid_traffic")
    await check.conclude(expected)


@cocotb.test()
async def first_clock_after_reset(dut):
    """ENABLE written at once after rst_ni rises: the write is taken when the
    slave is out of reset, core A leaves reset in the clock after it and
    core B Stagger clocks later, and the program runs to the fault-free
    result."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = random_program(52, blocks=60, devices=False)
    expected = run_program(program)
    await bench.start(program)

    release = await reset_block(check, 8)
    check.started = release
    await check.write(CONTROL, 1)
    written = bench.axi.last_time
    await check.finish_program()

    leaves = [[edge.time for edge in check.edges(core) if edge.kind == "reset_release"] for core in (0, 1)]
    first = [records[0] if records else None for records in leaves]
    check.note(f"rst_ni rose at {release}, ENABLE answered at {written}, cores left reset at {first}")
    if None in first or not written - 4 <= first[0] <= written + 1 or first[1] - first[0] != bench.stagger:
        check.fail(f"cores left reset at {first} for ENABLE answered at {written}")
    fetches = check.records("fetch_a")
    if not fetches or fetches[0].first > first[0] + 4:
        check.fail(f"core A's first fetch {fetches[:1]} not presented soon after it left reset")
    check.model.cover("reset.first_clock")
    await check.conclude(expected)
