import cocotb

from ls_bench import FAULT_ALERT, LockstepBench
from ls_iss import run_program
from ls_model import (ALERT_A, CKPT_INTERVAL, COMMAND, COMMAND_CHECKPOINT, EVENT_CHECKPOINT, EVENT_ROLLBACK,
                      HIGH_WATER, STORE_DEPTH, BlockCheck)
from ls_programs import DATA_BASE, DEVICE_BASE, Assembler, program_from, random_program

BASE = 5
DEVICE = 6
COUNTER = 7
# clocks from a checkpoint request to the rise of core A's halt request that the tests accept
REQUEST_SLACK = 4


def program_with(body, iterations=300):
    """body(asm) placed first, then a loop of ALU work with no data access."""
    asm = Assembler()
    asm.li(BASE, DATA_BASE)
    asm.li(DEVICE, DEVICE_BASE)
    body(asm)
    asm.li(COUNTER, iterations)
    asm.label("loop")
    asm.op_imm("addi", 20, 20, 1)
    asm.op("xor", 21, 21, 20)
    asm.op_imm("addi", COUNTER, COUNTER, -1)
    asm.branch("bne", COUNTER, 0, "loop")
    asm.stop()
    return program_from(asm)


def halt_rises(check):
    return [edge.time for edge in check.edges(0) if edge.kind == "halt_req_rise"]


def commits(check):
    return [entry.time for entry in check.entries if entry.kind == EVENT_CHECKPOINT]


def first_rise_after(check, clock):
    return next((rise for rise in halt_rises(check) if rise > clock), None)


def rise_within(check, request, what):
    """Core A's halt request must rise within REQUEST_SLACK clocks of a
    checkpoint request made in clock `request`."""
    rise = first_rise_after(check, request - REQUEST_SLACK)
    check.note(f"{what} at {request}, halt request rose at {rise}")
    if rise is None or rise - request > REQUEST_SLACK:
        check.fail(f"{what} at {request}: halt request rose at {rise}")


async def single_trigger(dut, body, kind, cover):
    """A program whose only checkpoint trigger is one access of `kind`
    ("load" or "store") to a device, placed by body(asm)."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = program_with(body)
    expected = run_program(program)
    await check.start(program)
    await check.finish_program()
    accesses = [record for record in check.records("data_a")
                if record.address & DEVICE_BASE and record.write == (kind == "store")]
    if len(accesses) != 1:
        check.fail(f"{len(accesses)} device {kind}s granted, expected 1")
    else:
        rise_within(check, accesses[0].grant, f"device {kind} granted")
    if len(commits(check)) != 2:
        check.fail(f"{len(commits(check))} commits, expected the device's and the final one")
    check.model.cover(cover)
    await check.conclude(expected)


@cocotb.test()
async def interval(dut):
    """The interval timer asks CKPT_INTERVAL clocks after ENABLE and after
    every commit, with nothing else asking."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    period = 400
    program = program_with(lambda asm: None, iterations=600)
    expected = run_program(program)
    await check.start(program, interval=period)
    await check.finish_program()

    starts = [check.enabled_at] + commits(check)[:-1]
    rises = halt_rises(check)
    # the last rise is the final checkpoint's, which the host asks for
    for start, rise in zip(starts[:-1], rises[:-1]):
        check.note(f"interval from {start}, halt request rose at {rise}, {rise - start - period} clocks late")
        if not 0 <= rise - start - period <= REQUEST_SLACK:
            check.fail(f"halt request rose at {rise} for an interval counted from {start}")
    if len(rises) < 4:
        check.fail(f"only {len(rises)} checkpoints in a run of several intervals")
    check.model.cover("checkpoint.interval")
    await check.conclude(expected)


@cocotb.test()
async def high_water(dut):
    """Stores to distinct words fill the buffer. The checkpoint is asked for
    at 27 entries, and the drain holds no more than the buffer's 32."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)

    def stores(asm):
        for k in range(45):
            asm.store("sw", 10 + k % 8, BASE, 4 * k)

    program = program_with(stores, iterations=20)
    expected = run_program(program)
    await check.start(program)
    await check.finish_program()

    writes = [record for record in check.records("data_a") if record.write]
    rise = first_rise_after(check, check.started)
    halts = check.halts()
    if len(writes) < HIGH_WATER or rise is None or not halts:
        check.fail(f"{len(writes)} stores, halt request rose at {rise}")
    else:
        mark = writes[HIGH_WATER - 1].grant
        before = len([record for record in writes if record.grant < rise])
        drained = [record for record in check.records("data_sys") if record.write and
                   halts[0][0] <= record.grant <= halts[0][1]]
        check.note(f"store {HIGH_WATER} granted at {mark}, halt request rose at {rise} after {before} stores, "
                   f"{len(drained)} stores drained")
        if rise <= mark or not HIGH_WATER <= len(drained) <= STORE_DEPTH:
            check.fail(f"halt request rose at {rise} with store {HIGH_WATER} granted at {mark}, "
                       f"and {len(drained)} stores drained")
    check.model.cover("checkpoint.high_water")
    await check.conclude(expected)


@cocotb.test()
async def device_store(dut):
    """A device store asks for a checkpoint."""
    await single_trigger(dut, lambda asm: asm.store("sw", 0, DEVICE, 4), "store", "checkpoint.device_store")


@cocotb.test()
async def device_load(dut):
    """A device load asks for a checkpoint once it is granted."""
    await single_trigger(dut, lambda asm: asm.load("lw", 22, DEVICE, 8), "load", "checkpoint.device_load")


@cocotb.test()
async def host_request(dut):
    """A host request starts a checkpoint, and a request written during a
    rollback stays pending and runs after it."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = program_with(lambda asm: None, iterations=400)
    expected = run_program(program)
    await check.start(program)

    await bench.wait_clocks(200)
    await check.write(COMMAND, COMMAND_CHECKPOINT)
    written = bench.axi.last_time
    await bench.wait_halt_release()
    rise_within(check, written, "host request")

    alert = bench.now() + 20
    bench.arm_fault(FAULT_ALERT, 0, at=alert)
    await bench.wait_until(alert + 4)
    await check.write(COMMAND, COMMAND_CHECKPOINT)
    requested = bench.axi.last_time
    await check.finish_program()

    kinds = [(entry.kind, entry.time) for entry in check.entries]
    after = [time for kind, time in kinds if kind == EVENT_CHECKPOINT and time > requested]
    rollback = [time for kind, time in kinds if kind == EVENT_ROLLBACK]
    if len(rollback) != 1 or len(after) != 2 or not rollback[0] < requested:
        check.fail(f"log {kinds}: expected the rollback, then the pending host checkpoint and the final one")
    check.model.cover("checkpoint.host")
    await check.conclude(expected)


@cocotb.test()
async def short_interval(dut):
    """CKPT_INTERVAL written with 1 is stored as 256, and a random program
    still runs to its end."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = random_program(33, blocks=80)
    expected = run_program(program)
    await check.start(program, interval=1)
    stored = await bench.read(CKPT_INTERVAL)
    if stored != 256:
        check.fail(f"CKPT_INTERVAL written with 1 reads {stored}")
    check.watch_log(300)
    await check.finish_program()
    count = len(commits(check))
    check.note(f"{count} commits in a run of {bench.now() - check.enabled_at} clocks")
    if count < 3:
        check.fail(f"{count} commits with a 256-clock interval")
    check.model.cover("checkpoint.short_interval")
    await check.conclude(expected)


@cocotb.test()
async def interval_after_rollback(dut):
    """After a rollback the interval counts from the rollback's halt
    release."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    period = 400
    program = program_with(lambda asm: None, iterations=600)
    expected = run_program(program)
    await check.start(program, interval=period)
    await bench.wait_clocks(200)
    bench.arm_fault(FAULT_ALERT, 0, at=bench.now() + 10)
    await bench.wait_rollback()
    await bench.wait_halt_release()
    release = bench.now() - 2
    await check.finish_program()

    falls = [edge.time for edge in check.edges(0) if edge.kind == "halt_req_fall" and edge.time >= release]
    rise = first_rise_after(check, falls[0]) if falls else None
    check.note(f"rollback released at {falls[:1]}, next halt request at {rise}")
    if rise is None or not 0 <= rise - falls[0] - period <= REQUEST_SLACK:
        check.fail(f"halt request rose at {rise} for an interval counted from the release at {falls[:1]}")
    check.expect_rollbacks([dict(cause=ALERT_A)])
    check.model.cover("checkpoint.interval")
    await check.conclude(expected)
