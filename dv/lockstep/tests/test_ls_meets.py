import cocotb

from ls_bench import FAULT_ALERT, LockstepBench
from ls_iss import run_program
from ls_model import ALERT_A, EVENT_CHECKPOINT, EVENT_ROLLBACK, BlockCheck
from test_ls_checkpoint import program_with

PERIOD = 300


def next_edge(check, kind, after):
    return next((edge.time for edge in check.edges(0) if edge.kind == kind and edge.time > after), None)


@cocotb.test()
async def interval_exact(dut):
    """The interval checkpoint's halt request rises exactly CKPT_INTERVAL + 1
    clocks after the halt release of a commit, after the halt release of a
    rollback, and after core A leaves reset at ENABLE. The timer asks in
    the clock CKPT_INTERVAL after its reference, and the registered halt
    request rises in the clock after the ask, the first of CKPT_HALT."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = program_with(lambda asm: None, iterations=900)
    expected = run_program(program)
    await check.start(program, interval=PERIOD)
    check.watch_log()

    # an alert midway through the second interval after a commit
    await bench.wait_halt_release()
    await bench.wait_halt_release()
    bench.arm_fault(FAULT_ALERT, 0, at=bench.now() + PERIOD // 3)
    await bench.wait_rollback()
    await bench.wait_halt_release()
    await bench.wait_program_end()
    cutoff = bench.now()
    await check.finish_program()
    check.expect_rollbacks([dict(cause=ALERT_A)])

    wanted = PERIOD + 1
    starts = []
    released = next_edge(check, "reset_release", check.enabled_at - 1)
    starts.append(("ENABLE", released))
    starts += [("commit", entry.time) for entry in check.entries if entry.kind == EVENT_CHECKPOINT]
    for entry in check.entries:
        if entry.kind == EVENT_ROLLBACK:
            starts.append(("rollback", next_edge(check, "halt_req_fall", entry.time)))
    rollback_times = [entry.time for entry in check.entries if entry.kind == EVENT_ROLLBACK]

    measured = {}
    for what, start in starts:
        if start is None:
            check.fail(f"no reference clock for the interval after {what}")
            continue
        if what == "commit" and next_edge(check, "halt_req_fall", start - 1) != start:
            check.fail(f"commit at {start} without a halt release in its clock")
        rise = next_edge(check, "halt_req_rise", start)
        if rise is None or rise > cutoff or any(start <= time <= rise for time in rollback_times):
            continue
        check.note(f"interval from the {what} at {start}: halt request rose at {rise}, {rise - start} clocks")
        measured.setdefault(what, []).append(rise - start)
        if rise - start != wanted:
            check.fail(f"interval from the {what} at {start}: halt request rose {rise - start} clocks later, "
                       f"expected {wanted}")
    for what in ("ENABLE", "commit", "rollback"):
        check.fail_unless(what in measured, f"no interval measured after a {what}")
    if len(measured) == 3:
        check.model.cover("checkpoint.interval_exact")
    await check.conclude(expected, covers=["checkpoint.interval_exact"])
