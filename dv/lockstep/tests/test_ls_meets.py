import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Timer, ValueChange

from ls_bench import FAULT_ALERT, PERIOD_NS, LockstepBench
from ls_iss import run_program
from ls_model import (ALERT_A, CHECKPOINTS, COMMAND, CONTROL, DISABLED, STATUS, COMMAND_CHECKPOINT, COMMAND_CLEAR, EVENT_CHECKPOINT,
                      EVENT_ROLLBACK, EVENT_SELFTEST, IRQ_CHECKPOINT, IRQ_STATUS, SELFTEST, SELFTEST_GO, BlockCheck,
                      counter_offset)
from test_ls_checkpoint import program_with
from test_ls_enable import wait_phase

PERIOD = 300
# clocks from a write's own clock to the entry of the self-test it starts.
# The first comparison clock after the write is taken as the second busy
# clock, and the report comes 2 clocks after it. With this reading the
# counter clear, the interrupt clear and the checkpoint request each meet
# the commit or the start exactly where the block's rules put them.
SELFTEST_END = 4
SELFTEST_BIT = 5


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


class Sweep:
    """Host writes placed on a chosen clock relative to the commits of
    interval checkpoints. The program has no data access, so a commit comes
    a fixed number of clocks after core A halts, measured on the first one.
    A write's own clock is the clock of its go plus a lag taken from a
    self-test, whose entry time the specification fixes."""

    def __init__(self, check):
        self.check = check
        self.bench = check.bench
        self.to_commit = None
        self.lag = None

    async def halted(self):
        """Waits for core A to halt and returns the clock of the edge, with
        python placed just after a clock edge."""
        dut = self.bench.dut
        while not int(dut.core_halted.value) & 1:
            await ValueChange(dut.core_halted)
        # the edge is recorded at the end of its clock
        await Timer(PERIOD_NS + 1, "ns")
        return max(edge.time for edge in self.check.edges(0) if edge.kind == "halted_rise")

    async def align(self):
        """Moves python to 1 ns after the next clock edge (edges at 5 ns mod
        10), where the time base is settled and a go is seen at the next
        edge. Python wakes at an edge after an AXI transfer, and a go set
        there races with the master."""
        phase = (PERIOD_NS // 2 + 1 - get_sim_time("ns")) % PERIOD_NS
        if phase:
            await Timer(phase, "ns")

    async def go_at(self, clock):
        await self.align()
        await self.bench.wait_until(clock)

    async def write_at(self, clock, offset, value):
        """A host write whose own clock is clock."""
        await self.go_at(clock - self.lag)
        await self.bench.write(offset, value)

    async def settle(self):
        """Waits for the halt release and 4 clocks, ending just after a
        clock edge as halted() does, so that every go has the same phase."""
        await self.bench.wait_halt_release()
        await Timer(4 * PERIOD_NS + 1, "ns")

    async def calibrate(self):
        check = self.check
        halted = await self.halted()
        await self.settle()
        commit = [entry.time for entry in await check.read_log() if entry.kind == EVENT_CHECKPOINT]
        self.to_commit = commit[-1] - halted
        await self.align()
        go = self.bench.now() + 2
        await self.go_at(go)
        await check.write(SELFTEST, SELFTEST_GO | SELFTEST_BIT)
        await self.bench.wait_clocks(8)
        ends = [entry.time for entry in await check.read_log() if entry.kind == EVENT_SELFTEST]
        self.lag = ends[-1] - SELFTEST_END - go if ends else 0
        check.fail_unless(bool(ends), "no self-test entry to place host writes by")
        check.note(f"commit {self.to_commit} clocks after core A halts, a write acts {self.lag} clocks after its go")

    async def next_commit(self):
        return await self.halted() + self.to_commit

    async def commit_at(self, predicted):
        """Reads the log after the commit and checks its clock."""
        await self.bench.wait_until(predicted + 4)
        entries = await self.check.read_log()
        commits = [entry.time for entry in entries if entry.kind == EVENT_CHECKPOINT]
        self.check.fail_unless(commits[:1] == [predicted], f"commit at {commits[:1]}, predicted {predicted}")
        return entries


async def sweep_started(dut, iterations=3000):
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = program_with(lambda asm: None, iterations=iterations)
    expected = run_program(program)
    await check.start(program, interval=PERIOD)
    sweep = Sweep(check)
    await sweep.calibrate()
    return check, sweep, expected


OFFSETS = range(-3, 4)


async def clear_across_commit(dut, offset, value, field, last_before, cover):
    """Writes value to the register at offset in each clock of OFFSETS
    around an interval commit. The model takes the write as coming before
    the commit up to the offset last_before, where the field read back
    (CHECKPOINTS or the checkpoint cause) is 1, and after it from there on,
    where it is 0."""
    check, sweep, expected = await sweep_started(dut)
    for place in OFFSETS:
        commit = await sweep.next_commit()
        await sweep.write_at(commit + place, offset, value)
        before = place <= last_before
        if before:
            check.model.write(offset, value)
        await sweep.commit_at(commit)
        if not before:
            check.model.write(offset, value)
        seen = await field(sweep.bench)
        check.note(f"write of {value:#x} to {offset:#05x} at commit {place:+d}: reads {seen}")
        check.fail_unless(seen == int(before), f"write of {value:#x} to {offset:#05x} at commit {place:+d}: "
                                               f"reads {seen}, expected {int(before)}")
        if place == 0:
            check.model.cover(cover)
    check.watch_log()
    await check.finish_program()
    await check.conclude(expected, covers=[cover])


@cocotb.test()
async def counter_clear_meets_commit(dut):
    """A counter clear in each clock from 3 before to 3 after an interval
    commit. A clear in the clock of the commit or later leaves CHECKPOINTS
    at 0, an earlier one at 1."""

    async def checkpoints(bench):
        return await bench.read(counter_offset(CHECKPOINTS))

    await clear_across_commit(dut, COMMAND, COMMAND_CLEAR, checkpoints, -1, "meet.clear_commit")


@cocotb.test()
async def irq_clear_meets_commit(dut):
    """An IRQ_STATUS write clearing the checkpoint bit in each clock from 3
    before to 3 after an interval commit. Before the commit the bit is set
    again, after it the bit stays clear. In the clock of the commit the new
    cause is taken to win, so that no commit goes unreported."""

    async def checkpoint_bit(bench):
        return await bench.read(IRQ_STATUS) & IRQ_CHECKPOINT

    await clear_across_commit(dut, IRQ_STATUS, IRQ_CHECKPOINT, checkpoint_bit, 0, "meet.irq_clear_commit")


@cocotb.test()
async def selftest_meets_commit(dut):
    """A report-mode self-test ending in each clock from 2 before to 2 after
    an interval commit: both entries are logged with their own times and
    the self-test passes."""
    check, sweep, expected = await sweep_started(dut)
    for offset in range(-2, 3):
        commit = await sweep.next_commit()
        end = commit + offset
        await sweep.go_at(end - SELFTEST_END - sweep.lag)
        await check.write(SELFTEST, SELFTEST_GO | SELFTEST_BIT)
        entries = await sweep.commit_at(commit)
        ends = [entry for entry in entries if entry.kind == EVENT_SELFTEST]
        check.note(f"self-test ending at commit {offset:+d}: {[str(entry) for entry in ends]}")
        check.fail_unless([entry.time for entry in ends] == [end] and ends[0].passed,
                          f"self-test meant to end at {end}, commit {offset:+d}: {[str(entry) for entry in ends]}")
        if offset == 0 and ends:
            check.model.cover("meet.selftest_commit")
    check.watch_log()
    await check.finish_program()
    await check.conclude(expected, covers=["meet.selftest_commit"])


@cocotb.test()
async def request_meets_start(dut):
    """A host checkpoint request written while an interval checkpoint runs
    waits for it, and starts the next checkpoint once the block is back in
    the run phase. A second request is written in each clock from 2 before
    the commit to 6 after it. One that arrives before the first is taken
    merges with it, one that arrives in or after the first CKPT_HALT clock
    runs a checkpoint of its own."""
    check, sweep, expected = await sweep_started(dut)
    outcomes = []
    for offset in range(-2, 7):
        commit = await sweep.next_commit()
        await check.write(COMMAND, COMMAND_CHECKPOINT)
        await sweep.write_at(commit + offset, COMMAND, COMMAND_CHECKPOINT)
        await sweep.commit_at(commit)
        commits = 0
        # each host checkpoint commits within a few hundred clocks, the next interval one later
        for _ in range(2):
            try:
                await sweep.bench.wait_halt_release(clocks=PERIOD // 2)
            except Exception:
                break
            await sweep.bench.wait_clocks(4)
            commits += len([entry for entry in await check.read_log() if entry.kind == EVENT_CHECKPOINT])
        await check.read_log()
        start = next((edge.time for edge in check.edges(0) if edge.kind == "halt_req_rise" and edge.time > commit),
                     None)
        check.note(f"second request at commit {offset:+d}, first host checkpoint's halt request at commit "
                   f"{start - commit:+d}: {commits} host checkpoints")
        outcomes.append(commits)
        want = 2 if start is not None and commit + offset >= start else 1
        check.fail_unless(commits == want, f"second request at commit {offset:+d}: {commits} host checkpoints, "
                                           f"expected {want}")
    check.note(f"host checkpoints by offset: {outcomes}")
    switch = [index for index in range(1, len(outcomes)) if outcomes[index] != outcomes[index - 1]]
    check.fail_unless(set(outcomes) == {1, 2} and len(switch) == 1 and outcomes[0] == 1,
                      f"host checkpoints by offset {outcomes}: expected 1, then 2 from one clock on")
    if len(switch) == 1:
        check.model.cover("meet.request_taken")
    check.watch_log()
    await check.finish_program()
    await check.conclude(expected, covers=["meet.request_taken"])


@cocotb.test()
async def selftest_write_while_busy(dut):
    """A self-test started while ENABLE is being cleared waits, because the
    comparison is off until the stop ends. The system instruction port
    grants nothing, so the stop waits on its presented fetch. A second
    SELFTEST write with go set then finds the self-test busy and is
    ignored: the register keeps the first bit index, and the self-test
    that ends after the stop injects that bit and passes."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    program = program_with(lambda asm: None, iterations=900)
    await check.start(program)
    await bench.wait_clocks(200)
    bench.set_backpressure("instr", grant_percent=0)
    await bench.wait_clocks(20)
    await check.write(CONTROL, 0)

    phase = await bench.phase()
    first = SELFTEST_GO | SELFTEST_BIT
    await check.write(SELFTEST, first)
    busy = (await bench.read(STATUS)) >> 7 & 1
    await check.write(SELFTEST, SELFTEST_GO | SELFTEST_BIT + 2)
    stored = await bench.read(SELFTEST)
    still = await bench.phase()
    check.note(f"phases {phase} and {still} around the writes, busy {busy}, SELFTEST reads {stored:#x}")
    check.fail_unless(phase == still == "STOPPING", f"phases {phase} and {still}, expected STOPPING throughout")
    check.fail_unless(busy == 1, "self-test not busy while the stop waits")
    check.fail_unless(stored == first, f"SELFTEST reads {stored:#x} after the second write, expected {first:#x}")

    bench.set_backpressure("instr")
    await wait_phase(bench, ("DISABLED",))
    check.model.stopped()
    await bench.wait_clocks(8)
    ends = [entry for entry in await check.read_log() if entry.kind == EVENT_SELFTEST]
    check.note(f"self-test entries {[str(entry) for entry in ends]}")
    check.fail_unless(len(ends) == 1 and ends[0].passed and ends[0].value == SELFTEST_BIT,
                      f"self-test entries {[str(entry) for entry in ends]}, expected one passed with bit "
                      f"{SELFTEST_BIT}")
    if phase == "STOPPING" and busy:
        check.model.cover("meet.selftest_busy")
    await check.conclude(phase=DISABLED, covers=["meet.selftest_busy"])
