import cocotb

from ls_bench import FAULT_ALERT, FAULT_NO_HALT, FAULT_OUTPUT, FAULT_STATE_READ, LockstepBench
from ls_iss import run_program
from ls_model import (ALERT_A, ALERT_B, MISMATCH, RESET_HOLD, BlockCheck, alert_clock, differing_clock,
                      mismatch_clock, report_of)
from ls_programs import random_program

PROGRAM_SEED = 21
LEAD = 20


async def committed_run(dut, seed=PROGRAM_SEED, devices=True):
    """A random program started with the interval timer off and one
    checkpoint taken by the host, so that a rollback has a slot to return to."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = random_program(seed, blocks=80, devices=devices)
    expected = run_program(program)
    await check.start(program)
    await bench.wait_clocks(150)
    await bench.checkpoint()
    await check.read_log()
    return bench, check, expected


async def output_fault(dut, core, field, mask):
    """One field of one core corrupted for one clock: one rollback whose entry
    has the group and lowest bit of the difference and the clock t + 3."""
    bench, check, expected = await committed_run(dut)
    group, bit = report_of(field, mask)
    at = bench.now() + LEAD
    bench.arm_fault(FAULT_OUTPUT, core, at=at, field=field, mask=mask)
    await check.finish_program()
    when = mismatch_clock(differing_clock(core, at, bench.stagger))
    check.expect_rollbacks([dict(cause=MISMATCH, group=group, bit=bit, time=when, no_slot=False)])
    await check.conclude(expected, covers=[f"rollback.group.{('fetch', 'data', 'state', 'control')[group]}"])


@cocotb.test()
async def fetch_group(dut):
    """Core B's fetch address bit 4 inverted for one clock."""
    await output_fault(dut, 1, "instr_addr", 1 << 4)


@cocotb.test()
async def data_group(dut):
    """Core A's store data bit 3 inverted for one clock, seen when core B
    drives its own copy Stagger clocks later."""
    await output_fault(dut, 0, "data_wdata", 1 << 3)


@cocotb.test()
async def data_group_byte_enables(dut):
    """Core B's byte enables bits 1 and 3 inverted for one clock: the lowest
    of the two is reported."""
    await output_fault(dut, 1, "data_be", 0b1010)


@cocotb.test()
async def state_group(dut):
    """Core B's state port returns word 9 with bit 9 inverted in the next
    checkpoint: that checkpoint is abandoned and rolled back."""
    bench, check, expected = await committed_run(dut)
    before, _ = bench.fault_fired()
    bench.arm_fault(FAULT_STATE_READ, 1, word=9, mask=1 << 9)
    await check.finish_program()
    fired, address_clock = bench.fault_fired()
    group, bit = report_of("state_rdata", 1 << 9)
    if fired != before + 1:
        check.fail("the state read fault did not fire")
    # the read word comes one clock after its address
    when = mismatch_clock(address_clock + 1)
    check.expect_rollbacks([dict(cause=MISMATCH, group=group, bit=bit, time=when, abandoned=True)])
    await check.conclude(expected, covers=["rollback.group.state", "rollback.abandoned"])


@cocotb.test()
async def control_group(dut):
    """An alert of core A starts a rollback, and core B is made to ignore its
    halt request from its last clock in reset on. Core A halts out of reset
    and core B does not, so the first difference is the halted bit alone:
    kept through the restore and rolled back in the clock after the halt
    release."""
    bench, check, expected = await committed_run(dut)
    await check.write(RESET_HOLD, 16)
    at = bench.now() + LEAD
    bench.arm_fault(FAULT_ALERT, 0, at=at)
    await bench.wait_rollback()
    await bench.wait_clocks(2)
    resets = [edge.time for edge in check.edges(0) if edge.kind == "reset_assert"]
    last_in_reset = resets[-1] + bench.stagger + 16 - 1
    # only a firing in core B's last reset clock takes effect, so a clock either side is armed too
    for slot, clock in enumerate((last_in_reset - 1, last_in_reset, last_in_reset + 1), start=1):
        bench.arm_fault(FAULT_NO_HALT, 1, at=clock, slot=slot)
    await bench.wait_halt_release()
    release = bench.now()
    await check.finish_program()

    falls = [edge.time for edge in check.edges(0) if edge.kind == "halt_req_fall" and edge.time >= release - 2]
    dut._log.info(f"alert at {at + 1}, core A reset from {resets[-1]}, halt released at {falls[:1]}")
    group, bit = report_of("halted", 1)
    check.expect_rollbacks([dict(cause=ALERT_A, time=alert_clock(at + 1)),
                            dict(cause=MISMATCH, group=group, bit=bit, time=falls[0] + 1 if falls else -1)])
    await check.conclude(expected, covers=["rollback.group.control"])


@cocotb.test()
async def before_first_checkpoint(dut):
    """A mismatch before any checkpoint restarts both cores from the reset
    vector with no slot to restore."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = random_program(PROGRAM_SEED + 1, blocks=60, devices=False)
    expected = run_program(program)
    await check.start(program)
    at = bench.now() + 60
    bench.arm_fault(FAULT_OUTPUT, 1, at=at, field="data_addr", mask=1 << 7)
    await check.finish_program()
    group, bit = report_of("data_addr", 1 << 7)
    check.expect_rollbacks([dict(cause=MISMATCH, group=group, bit=bit, time=mismatch_clock(at), no_slot=True,
                                 value=0)])
    await check.conclude(expected, covers=["rollback.no_slot"])


@cocotb.test()
async def alerts(dut):
    """An alert of core A, then after the resume one of core B, each
    starting a rollback in the clock after the alert."""
    bench, check, expected = await committed_run(dut)
    first = bench.now() + LEAD
    bench.arm_fault(FAULT_ALERT, 0, at=first)
    await bench.wait_rollback()
    await bench.wait_halt_release()
    second = bench.now() + LEAD
    bench.arm_fault(FAULT_ALERT, 1, at=second)
    await check.finish_program()
    check.expect_rollbacks([dict(cause=ALERT_A, time=alert_clock(first + 1), group=0, bit=0),
                            dict(cause=ALERT_B, time=alert_clock(second + 1), group=0, bit=0)])
    await check.conclude(expected, covers=["rollback.cause.ALERT_A", "rollback.cause.ALERT_B"])



@cocotb.test()
async def mismatch_and_alert_together(dut):
    """A mismatch report and an alert in one clock give one rollback with
    cause MISMATCH, and alerts of both cores in one clock one with cause
    ALERT_A."""
    bench, check, expected = await committed_run(dut, devices=False)
    difference = bench.now() + LEAD
    bench.arm_fault(FAULT_OUTPUT, 1, at=difference, field="data_addr", mask=1 << 6)
    # the alert is high in the clock after its slot fires, which is the report clock
    bench.arm_fault(FAULT_ALERT, 0, at=difference + 1, slot=1)
    await bench.wait_rollback()
    await bench.wait_halt_release()
    alert = bench.now() + LEAD
    for core in (0, 1):
        bench.arm_fault(FAULT_ALERT, core, at=alert - 1, slot=core)
    await check.finish_program()
    group, bit = report_of("data_addr", 1 << 6)
    check.expect_rollbacks([dict(cause=MISMATCH, group=group, bit=bit, time=mismatch_clock(difference)),
                            dict(cause=ALERT_A, time=alert_clock(alert))])
    await check.conclude(expected)


@cocotb.test()
async def second_fault_in_rollback(dut):
    """An alert early in a rollback, before core A's reset, is ignored. An
    alert of core A during the restore, after its reset, is kept and starts
    a new rollback in the clock after the halt release. A core in reset
    cannot raise an alert, so the kept one comes once core A is out of
    reset."""
    bench, check, expected = await committed_run(dut, devices=False)
    await check.write(RESET_HOLD, 16)
    first = bench.now() + LEAD
    bench.arm_fault(FAULT_ALERT, 0, at=first - 1)
    bench.arm_fault(FAULT_ALERT, 1, at=first + 1, slot=1)
    await bench.wait_rollback()
    await bench.wait_clocks(2)
    reset = [edge.time for edge in check.edges(0) if edge.kind == "reset_assert"][-1]
    kept = reset + 16 + 6
    bench.arm_fault(FAULT_ALERT, 0, at=kept - 1, slot=2)
    await bench.wait_halt_release()
    release = bench.now()
    await check.finish_program()
    check.note(f"alerts at {first}, {first + 2} and {kept}, core A reset from {reset}, halt released at {release}")
    check.expect_rollbacks([dict(cause=ALERT_A, time=alert_clock(first)),
                            dict(cause=ALERT_A, time=release + 1)])
    await check.conclude(expected)
