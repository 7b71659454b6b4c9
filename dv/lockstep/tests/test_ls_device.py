import cocotb

from ls_bench import FAULT_OUTPUT, LockstepBench
from ls_iss import run_program
from ls_model import DEVICE_AREA, EVENT_CHECKPOINT, MISMATCH, BlockCheck
from ls_programs import DATA_BASE, DEVICE_BASE, Assembler, program_from

BASE = 5
DEVICE = 6


def prologue():
    asm = Assembler()
    asm.li(BASE, DATA_BASE)
    asm.li(DEVICE, DEVICE_BASE)
    for register in range(10, 16):
        asm.li(register, 0x0101_0101 * register)
    return asm


def inside(clock, windows):
    return any(start <= clock <= end for start, end in windows)


def device_records(check, write):
    return [record for record in check.records("data_a") if record.address & DEVICE_BASE and record.write == write]


async def run(check, asm, data=None, regions=(DEVICE_AREA,), **options):
    program = program_from(asm, data)
    expected = run_program(program, **options)
    await check.start(program, regions=regions)
    await check.finish_program()
    return expected


async def drained_stores(dut, stores, cover):
    """Runs a program of device stores, placed by stores(asm), and checks
    that every device store reaches the system exactly once, in order and
    inside a halt of core A, which is where a drain runs."""
    check = BlockCheck(LockstepBench(dut), dut._log)
    asm = prologue()
    stores(asm)
    asm.stop()
    expected = await run(check, asm)
    windows = check.halts()
    seen = [access for access in check.device_log() if access.write]
    count = len([access for access in expected.device_log if access.write])
    if len(seen) != count:
        check.fail(f"{len(seen)} device stores at the system, expected {count}")
    for access in seen:
        if not inside(access.time, windows):
            check.fail(f"device store to {access.address:#x} at clock {access.time} outside a drain")
    check.model.cover(cover)
    await check.conclude(expected)


@cocotb.test()
async def device_stores(dut):
    """Device stores to four devices between normal stores reach the devices
    once each, in program order, and only in a drain."""
    def stores(asm):
        for k in range(4):
            asm.store("sw", 10 + k, BASE, 4 * k)
            asm.store("sw", 11 + k, DEVICE, 4 * k)
            asm.store("sb", 12 + k, BASE, 4 * k + 1)

    await drained_stores(dut, stores, "device.store")


@cocotb.test()
async def same_address_stores(dut):
    """Two device stores to one address in a row take two entries, and both
    reach the device in order."""
    def stores(asm):
        asm.store("sw", 10, DEVICE, 8)
        asm.store("sw", 11, DEVICE, 8)
        asm.store("sh", 12, DEVICE, 8)

    await drained_stores(dut, stores, "device.store_pair")


@cocotb.test()
async def index_data_pair(dut):
    """Index and data stores to two device registers, with a normal store to
    a buffered word between them, reach the devices in program order."""
    def stores(asm):
        asm.store("sw", 14, BASE, 0)
        for index, data in ((10, 11), (12, 13)):
            asm.store("sw", index, DEVICE, 0)
            asm.store("sb", data, BASE, 0)
            asm.store("sw", data, DEVICE, 4)

    await drained_stores(dut, stores, "device.index_data")


@cocotb.test()
async def device_load_empty_buffer(dut):
    """With the buffer empty and nothing else pending, a device load is
    granted as soon as core B's copy is reported equal, Stagger + 2 clocks
    after core A first presents it, and asks for a checkpoint."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    asm = prologue()
    asm.load("lw", 20, DEVICE, 12)
    for _ in range(40):
        asm.op_imm("addi", 21, 21, 3)
    asm.stop()

    expected = await run(check, asm)
    loads = device_records(check, False)
    if len(loads) != 1:
        check.fail(f"{len(loads)} device loads granted on core A's port, expected 1")
    for record in loads:
        wait = record.grant - record.first
        dut._log.info(f"device load presented at {record.first}, granted at {record.grant}, after {wait} clocks")
        if wait != bench.stagger + 2:
            check.fail(f"device load granted {wait} clocks after it was presented, expected {bench.stagger + 2}")
        commits = [entry for entry in check.entries if entry.kind == EVENT_CHECKPOINT]
        if len(commits) < 2 or commits[0].time <= record.grant:
            check.fail("no checkpoint after the device load before the final one")
    check.model.cover("device.load_direct")
    await check.conclude(expected)


@cocotb.test()
async def device_load_withdrawn(dut):
    """A device load behind buffered stores is not granted. The checkpoint it
    asks for drains the stores, and the load is granted only after the core
    resumes and presents it again."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    asm = prologue()
    asm.store("sw", 10, BASE, 0x20)
    asm.store("sw", 11, BASE, 0x24)
    asm.load("lw", 20, DEVICE, 0)
    asm.load("lw", 21, BASE, 0x20)
    asm.stop()

    expected = await run(check, asm)
    loads = device_records(check, False)
    windows = check.halts()
    drains = [record.grant for record in check.records("data_sys") if record.write]
    if len(loads) != 1 or not drains or not windows:
        check.fail(f"{len(loads)} device loads granted, {len(drains)} drained stores, {len(windows)} halts")
    else:
        load = loads[0]
        release = windows[0][1]
        dut._log.info(f"first drain write at {drains[0]}, halt released at {release}, "
                      f"device load presented at {load.first} and granted at {load.grant}")
        if load.grant <= drains[0] or load.first < release:
            check.fail("the device load was granted before the drain or was not presented again after it")
    check.model.cover("device.load_withdrawn")
    await check.conclude(expected)


@cocotb.test()
async def device_fetch(dut):
    """A fetch from a device region (region 1 made to cover one word of
    memory) is answered with an error and never issued."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    target = 0x4000
    asm = prologue()
    asm.li(11, target)
    asm.jalr(1, 11, 0)
    asm.op_imm("addi", 22, 0, 9)
    asm.stop()
    # the word after the refused one returns to the caller
    data = {target: 0x0000_0013, target + 4: 0x0000_8067}

    expected = await run(check, asm, data, regions=(DEVICE_AREA, (target, 0xFFFF_FFFC)), error_fetch=(target,))
    issued = [record for record in check.records("fetch_sys") if record.address >> 2 == target >> 2]
    refused = [record for record in check.records("fetch_a") if record.address >> 2 == target >> 2]
    if issued:
        check.fail(f"the fetch of {target:#x} reached the system {len(issued)} times")
    if not refused or not all(record.error for record in refused):
        check.fail(f"core A's fetches of {target:#x}: {refused}, each must end with err")
    if expected.state[38] != target:
        raise AssertionError("the instruction-set model did not take the fetch error")
    check.model.cover("fetch.device_error")
    await check.conclude(expected)


@cocotb.test()
async def device_load_hold_fault(dut):
    """Core A's device load address, then core B's, corrupted for one clock
    at each clock of the hold: the corrupted load never reaches a device,
    and each run ends with one rollback and the fault-free device accesses."""
    asm = prologue()
    asm.load("lw", 20, DEVICE, 12)
    for _ in range(40):
        asm.op_imm("addi", 21, 21, 3)
    asm.stop()
    program = program_from(asm)
    expected = run_program(program)
    check = BlockCheck(LockstepBench(dut), dut._log)
    await check.start(program)
    await check.finish_program()
    presented = device_records(check, False)[0].first - check.enabled_at

    problems = []
    stagger = check.bench.stagger
    for core in (0, 1):
        for delay in range(stagger + 3):
            bench = LockstepBench(dut)
            check = BlockCheck(bench, dut._log)
            await check.start(program)
            at = check.enabled_at + presented + delay + core * stagger
            bench.arm_fault(FAULT_OUTPUT, core, at=at, field="data_addr", mask=1 << 4)
            await check.finish_program()
            check.expect_rollbacks([dict(cause=MISMATCH)])
            stray = [access for access in check.device_log() if access.address >> 2 != (DEVICE_BASE + 12) >> 2]
            check.fail_unless(not stray, f"accesses at corrupted addresses {stray}")
            check.model.cover("device.load_hold_fault")
            try:
                await check.conclude(expected)
            except AssertionError as error:
                problems.append(f"core {core} address corrupted {delay} clocks into the hold: {error}")
    if problems:
        raise AssertionError("\n".join(problems))
