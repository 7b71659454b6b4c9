import cocotb

from ls_bench import FAULT_ALERT, FAULT_OUTPUT, LockstepBench
from ls_iss import run_program
from ls_model import (ALERT_A, EVENT_CHECKPOINT, FETCH_ADDED, LOAD_ADDED, MISMATCH, RESET_HOLD, STORE_RESPONSE,
                      BlockCheck, alert_clock, checkpoint_budget, mismatch_clock, rollback_budget)
from ls_programs import DATA_BASE, Assembler, program_from, random_program

BASE = 5
STORES = 45


def store_program(iterations=200):
    """Stores to distinct words up to the high-water mark, then ALU work."""
    asm = Assembler()
    asm.li(BASE, DATA_BASE)
    for k in range(STORES):
        asm.store("sw", 10 + k % 8, BASE, 4 * k)
    asm.li(7, iterations)
    asm.label("loop")
    asm.op_imm("addi", 20, 20, 1)
    asm.op_imm("addi", 7, 7, -1)
    asm.branch("bne", 7, 0, "loop")
    asm.stop()
    return program_from(asm)


def longest_run(grants):
    best = run = 0
    last = None
    for grant in sorted(grants):
        run = run + 1 if last is not None and grant == last + 1 else 1
        best = max(best, run)
        last = grant
    return best


def drained(check, first, last):
    return [record for record in check.records("data_sys") if record.write and first <= record.grant <= last]


def release_after(check, clock):
    return next((edge.time for edge in check.edges(0) if edge.kind == "halt_req_fall" and edge.time > clock), None)


@cocotb.test()
async def latencies(dut):
    """Added fetch latency 1 and load latency 2 for every normal request,
    store responses in the clock after the grant, and runs of one request
    per clock on both system ports."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    bench.set_backpressure("instr", latency=(1, bench.latency))
    bench.set_backpressure("data", latency=(1, bench.latency))
    program = random_program(61, blocks=100)
    expected = run_program(program)
    await check.start(program, interval=600)
    check.watch_log()
    await check.finish_program()

    for kind, added in (("fetch", FETCH_ADDED), ("load", LOAD_ADDED)):
        seen = [entry for entry in bench.added_latency(kind) if entry[0] >= check.started]
        request = {delay for _, delay, _ in seen}
        extra = {value for _, _, value in seen}
        check.note(f"measure {kind}: {len(seen)} requests, system request {sorted(request)} clocks after the "
                   f"grant, added latency {sorted(extra)}")
        if not seen or request != {1} or extra != {added}:
            check.fail(f"{kind}: system request after {sorted(request)} clocks, added {sorted(extra)}, "
                       f"expected 1 and {added}")
    stores = [record.response - record.grant for record in check.records("data_a")
              if record.write and record.response is not None]
    check.note(f"measure store response: {len(stores)} stores, {sorted(set(stores))} clocks after the grant")
    if set(stores) != {STORE_RESPONSE}:
        check.fail(f"store responses {sorted(set(stores))} clocks after the grant")
    for port in ("fetch_sys", "data_sys"):
        run = longest_run(record.grant for record in check.records(port))
        check.note(f"measure {port}: longest run of grants in consecutive clocks {run}")
        if run < 2:
            check.fail(f"{port} never took requests in two consecutive clocks")
    check.model.cover("measure.latency")
    await check.conclude(expected)


@cocotb.test()
async def report_time(dut):
    """A difference that core B drives in clock t is logged with the time
    t + 3, and an alert in clock a with a + 1."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = store_program(iterations=400)
    expected = run_program(program)
    await check.start(program)
    await bench.wait_clocks(300)

    mismatch = bench.now() + 10
    bench.arm_fault(FAULT_OUTPUT, 1, at=mismatch, field="data_addr", mask=1 << 20)
    await bench.wait_rollback()
    await bench.wait_halt_release()
    alert = bench.now() + 10
    bench.arm_fault(FAULT_ALERT, 1, at=alert - 1, slot=1)
    await check.finish_program()

    rollbacks = check.rollbacks()
    times = [entry.time for entry in rollbacks]
    check.note(f"measure report: difference at {mismatch}, alert at {alert}, rollbacks logged at {times}")
    check.expect_rollbacks([dict(cause=MISMATCH, time=mismatch_clock(mismatch)),
                            dict(time=alert_clock(alert))])
    check.model.cover("measure.report")
    await check.conclude(expected)


async def checkpoint_durations(dut, latency):
    """Every checkpoint of the store program, the high-water one with about
    30 stores to drain among them, must end within StateWords + Stagger + n
    + L + 16 clocks of core A's halt, with data responses `latency` clocks
    after each grant."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    bench.set_backpressure("data", latency=(latency, latency))
    program = store_program()
    expected = run_program(program)
    await check.start(program)
    await check.finish_program()

    halts = check.halts()
    for halted, release in halts:
        stores = len(drained(check, halted, release))
        budget = checkpoint_budget(bench.state_words, bench.stagger, stores, bench.latency)
        check.note(f"measure checkpoint: data latency {latency}, halted at {halted}, released at {release}, "
                   f"{release - halted} clocks with {stores} stores drained, bound {budget}")
        if release - halted > budget:
            check.fail(f"checkpoint from {halted} took {release - halted} clocks, bound {budget}")
    if len(halts) < 2:
        check.fail(f"{len(halts)} checkpoints, expected the high-water one and the final one")
    check.model.cover("measure.duration")
    await check.conclude(expected)


@cocotb.test()
async def checkpoint_duration(dut):
    """Checkpoint durations with a data port that answers in the next clock."""
    await checkpoint_durations(dut, 1)


@cocotb.test()
async def checkpoint_duration_slow_port(dut):
    """Checkpoint durations with every data response L clocks after its
    grant, which the bound's L term is there for."""
    await checkpoint_durations(dut, LockstepBench(dut).latency)


@cocotb.test()
async def rollback_duration(dut):
    """A mismatch in the run phase rolls back within RESET_HOLD + StateWords
    + Stagger + H + 2L + 32 clocks, with RESET_HOLD at 4 and at 40."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    bench.set_backpressure("instr", latency=(bench.latency, bench.latency))
    program = store_program(iterations=800)
    expected = run_program(program)
    await check.start(program)
    await bench.wait_clocks(800)
    await check.checkpoint()

    for hold in (4, 40):
        await check.write(RESET_HOLD, hold)
        phase = (await bench.status())["phase"]
        if phase != "RUN":
            check.fail(f"phase {phase} before the fault, expected RUN")
        fault = bench.now() + 10
        bench.arm_fault(FAULT_OUTPUT, 1, at=fault, field="instr_addr", mask=1 << 9)
        await bench.wait_rollback()
        await bench.wait_halt_release()
        await bench.wait_clocks(2)
        release = release_after(check, mismatch_clock(fault))
        budget = rollback_budget(hold, bench.state_words, bench.stagger, 0, bench.halt_bound, bench.latency)
        check.note(f"measure rollback: difference at {fault}, halt released at {release}, "
                   f"{release - fault} clocks, bound {budget}")
        if release - fault > budget:
            check.fail(f"rollback with RESET_HOLD {hold} took {release - fault} clocks, bound {budget}")
    await check.finish_program()
    check.expect_rollbacks([dict(cause=MISMATCH, abandoned=False)] * 2)
    await check.conclude(expected)


async def drain_fault(dut, arm, cause, latency=1):
    """Runs the store program once to find the high-water drain, then again
    with a fault armed by arm(bench, clock) in its fifth drain clock. The
    drain commits, the rollback returns to the new checkpoint within the
    bound with n drained stores, and the run ends fault-free. Data responses
    come `latency` clocks after their grants."""
    bench = LockstepBench(dut)
    bench.set_backpressure("data", latency=(latency, latency))
    check = BlockCheck(bench, dut._log)
    program = store_program()
    expected = run_program(program)
    await check.start(program)
    await check.finish_program()
    halted, release = check.halts()[0]
    writes = drained(check, halted, release)
    offset = writes[4].grant - check.enabled_at

    check = BlockCheck(bench, dut._log)
    await check.start(program)
    fault = check.enabled_at + offset
    t = arm(bench, fault)
    await check.finish_program()
    commits = [entry for entry in check.entries if entry.kind == EVENT_CHECKPOINT]
    rollbacks = check.rollbacks()
    if not commits or not rollbacks or commits[0].time > rollbacks[0].time:
        check.fail("the drain did not commit before the rollback")
    else:
        stores = len(writes)
        budget = rollback_budget(4, bench.state_words, bench.stagger, stores, bench.halt_bound, bench.latency)
        back = release_after(check, rollbacks[0].time)
        check.note(f"measure drain fault: fault at {fault}, commit at {commits[0].time}, rollback at "
                   f"{rollbacks[0].time}, released at {back}, {back - t} clocks with {stores} stores, bound {budget}")
        if back - t > budget:
            check.fail(f"rollback from a fault in a drain of {stores} took {back - t} clocks, bound {budget}")
    check.expect_rollbacks([dict(cause=cause, abandoned=False, value=1, no_slot=False)])
    check.model.cover("rollback.after_drain")
    await check.conclude(expected)


@cocotb.test()
async def mismatch_in_drain(dut):
    """A mismatch in a drain: the checkpoint commits, then rolls back to it."""
    def arm(bench, clock):
        bench.arm_fault(FAULT_OUTPUT, 1, at=clock, field="data_be", mask=1)
        return clock

    await drain_fault(dut, arm, MISMATCH)


@cocotb.test()
async def alert_in_drain(dut):
    """An alert in a drain: the checkpoint commits, then rolls back to it."""
    def arm(bench, clock):
        bench.arm_fault(FAULT_ALERT, 0, at=clock - 1)
        return clock

    await drain_fault(dut, arm, ALERT_A)


@cocotb.test()
async def alert_in_slow_drain(dut):
    """An alert in a drain whose writes are answered L clocks after their
    grants."""
    def arm(bench, clock):
        bench.arm_fault(FAULT_ALERT, 0, at=clock - 1)
        return clock

    await drain_fault(dut, arm, ALERT_A, LockstepBench(dut).latency)
