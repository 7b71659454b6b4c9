import cocotb
from cocotb.triggers import Timer

from axi import reset_at_wait
from ls_bench import OKAY, PERIOD_NS, AxiLost, LockstepBench
from ls_iss import run_program
from ls_model import (CONTROL, DEVICE_AREA, DISABLED, ID, ID_VALUE, IRQ_MASK, VERSION, VERSION_VALUE, BlockCheck,
                      region_offsets)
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


async def lost_transfer(bench, write, offset, value, count):
    """Returns the AxiLost that ends `count` accesses back to back, or None
    when all are answered."""
    try:
        await bench.axi.transfer(write, offset, value, count=count)
    except AxiLost as lost:
        return lost
    return None


@cocotb.test()
async def host_access_cut_by_reset(dut):
    """Reads of ID and writes of IRQ_MASK back to back, one of them cut by
    rst_ni low for 2 to 4 clocks while it waits for its ready, the master
    dropping its valids as rst_ni falls: no assertion fires, the accesses
    answered before the reset are right, every register reads its reset
    value, and the first read and write after the reset are served once the
    slave takes accesses again."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    await bench.start()
    bench.axi.drop_at_reset()
    master = dut.u_axi
    for clocks in (2, 3, 4):
        for write in (False, True):
            what = f"after a {'write' if write else 'read'} cut by a reset of {clocks} clocks"
            offset = IRQ_MASK if write else ID
            transfer = cocotb.start_soon(lost_transfer(bench, write, offset, 0x40 | clocks, clocks + 1))
            release = await reset_at_wait(dut, write, clocks, clocks, Timer(200 * PERIOD_NS, "ns"))
            lost = await transfer
            check.model.reset()
            check.entries = []
            if lost is None:
                check.fail(f"the access cut {what[6:]} was answered")
            else:
                check.note(str(lost))

            # the last access taken may be lost with the cut one
            answered, response = int(master.answered.value), int(master.response.value)
            if answered not in (clocks - 1, clocks) or response != OKAY or \
                    (not write and int(master.read_data.value) != ID_VALUE):
                check.fail(f"{clocks} accesses taken before the reset, {answered} answered, the last with "
                           f"{response} and {int(master.read_data.value):#x}")

            version = await bench.read(VERSION)
            if version != VERSION_VALUE or bench.axi.last_time < release + 2:
                check.fail(f"first read {what}: VERSION {version:#x} answered at {bench.axi.last_time}, "
                           f"rst_ni rose at {release}")
            check.problems += await check.register_problems(DISABLED)
            await check.write(IRQ_MASK, 0x20 | clocks)
            check.problems += await check.register_problems(DISABLED)
    check.model.cover("reset.host_access_cut")
    await check.conclude(phase=DISABLED)
