import cocotb

from ls_bench import FAULT_ALERT, FAULT_NO_HALT, FAULT_OUTPUT, LockstepBench
from ls_iss import run_program
from ls_model import (ALERT_A, ALERT_B, CONTROL, EVENT_CHECKPOINT, EVENT_DRAIN_ERROR, EVENT_FATAL,
                      EVENT_SLOT_FIXED, FATAL, HALT_TIMEOUT, HALT_TIMEOUT_CAUSE, MAX_ROLLBACKS, MISMATCH, PARITY,
                      RESET_HOLD, ROLLBACK_LIMIT, SLOT_ERROR, SLOT_UNCORRECTABLE, STATUS, BlockCheck,
                      slot_offset)
from ls_programs import DATA_BASE, Assembler, Program, program_from

BASE = 5
REQUEST_AT = 300


def store_loop(stores=10, iterations=300):
    """Stores to distinct words, then a loop of ALU work and no data access."""
    asm = Assembler()
    asm.li(BASE, DATA_BASE)
    for register in range(10, 18):
        asm.li(register, 0x0103_0507 * register)
    for k in range(stores):
        asm.store("sw", 10 + k % 8, BASE, 4 * k)
    asm.li(7, iterations)
    asm.label("loop")
    asm.op_imm("addi", 20, 20, 1)
    asm.op("xor", 21, 21, 20)
    asm.op_imm("addi", 7, 7, -1)
    asm.branch("bne", 7, 0, "loop")
    asm.stop()
    return program_from(asm, {DATA_BASE + 4 * k: 0x5A5A_0000 + k for k in range(64)})


async def started(dut, program, **options):
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    await check.start(program, **options)
    return bench, check


async def host_checkpoint_at(check, offset):
    """Asks for a checkpoint `offset` clocks after ENABLE."""
    await check.bench.wait_until(check.enabled_at + offset)
    return await check.checkpoint()


async def committed(dut, program, **options):
    """The program started and one checkpoint committed by the host."""
    bench, check = await started(dut, program, **options)
    if not await host_checkpoint_at(check, REQUEST_AT):
        raise AssertionError("the first host checkpoint did not commit")
    await bench.wait_clocks(20)
    return bench, check


def rerun_from_memory(program, words):
    """The program run again from the reset vector on the memory `words`."""
    image = {index: word for index, word in enumerate(words) if word}
    return run_program(Program(image=image, stop_address=program.stop_address))


async def fatal_state(check, cause):
    """Checks the fatal state, then recovers by ENABLE with the ports quiet."""
    bench = check.bench
    await bench.wait_clocks(40)
    check.fail_unless(int(bench.dut.fatal.value) == 1, "fatal_o low in the fatal state")
    check.fail_unless(int(bench.dut.core_rst_n.value) == 0, "cores not held in reset in the fatal state")
    check.fail_unless(int(bench.dut.core_halt_req.value) == 0, "halt requests high in the fatal state")
    await check.read_log()
    problems = await check.register_problems(FATAL)
    check.problems += problems
    status = await bench.read(STATUS)
    check.fail_unless(status >> 8 & 0x3F == 0, f"{status >> 8 & 0x3F} entries buffered in the fatal state")
    check.fail_unless(check.model.fatal_cause == cause, f"fatal cause {check.model.fatal_cause}, expected {cause}")
    await check.write(CONTROL, 0)
    await check.write(CONTROL, 1)
    await bench.wait_clocks(4)
    check.fail_unless(int(bench.dut.fatal.value) == 0, "fatal_o still high after an accepted ENABLE")


def phase_at(clock, halted, state_words, stagger):
    """Checkpoint phase of `clock` for a checkpoint whose core A shows
    halted first in clock `halted`: CKPT_READ starts in the next clock and
    the phases then last StateWords, Stagger + 3 and 1 clocks."""
    read = halted + 1
    compare = read + state_words
    parity = compare + stagger + 3
    if clock < read:
        return "CKPT_HALT"
    if clock < compare:
        return "CKPT_READ"
    if clock < parity:
        return "CKPT_COMPARE"
    return "CKPT_PARITY" if clock == parity else "CKPT_DRAIN"


async def fault_in_checkpoint(dut, arm, cause, step, covers):
    """Finds the timeline of a host checkpoint on a fault-free run, then runs
    again with a fault reaching the block in every `step`-th clock from the
    halt request to past the first drain write. A fault that reaches it in
    CKPT_HALT to CKPT_PARITY must abandon the checkpoint with nothing
    drained, and one from CKPT_DRAIN on must roll back after the commit, to
    the new checkpoint. The rise of the halt request may trail the start of
    CKPT_HALT, so a fault in the clock before the rise may give either."""
    program = store_loop()
    expected = run_program(program)
    bench, check = await started(dut, program)
    await host_checkpoint_at(check, REQUEST_AT)
    await check.finish_program()
    rise = next(edge.time for edge in check.edges(0) if edge.kind == "halt_req_rise") - check.enabled_at
    halted, release = (clock - check.enabled_at for clock in check.halts()[0])
    drain = min(record.grant for record in check.records("data_sys") if record.write) - check.enabled_at
    dut._log.info(f"timeline from ENABLE: halt request {rise}, halted {halted}, first drain write {drain}, "
                  f"release {release}")

    problems = []
    covered = set()
    for offset in range(rise - 1, drain + 3, step):
        bench, check = await started(dut, program)
        arm(bench, check.enabled_at + offset)
        await host_checkpoint_at(check, REQUEST_AT)
        await check.finish_program()
        check.expect_rollbacks([dict(cause=cause)])
        for entry in check.rollbacks()[:1]:
            # the fault reaches the block in the clock before its rollback starts
            arrival = entry.time - 1 - check.enabled_at
            phase = "RUN" if arrival < rise - 1 else phase_at(arrival, halted, bench.state_words, bench.stagger)
            before = [commit for commit in check.entries if commit.kind == EVENT_CHECKPOINT
                      and commit.time < entry.time]
            writes = [record for record in check.records("data_sys") if record.write and record.grant < entry.time]
            check.note(f"fault reached the block at ENABLE + {arrival} in {phase}: {entry}")
            if entry.abandoned:
                check.model.cover(f"abandon.{phase}")
                if before or writes or phase in ("RUN", "CKPT_DRAIN"):
                    check.fail(f"abandoned in {phase} after {len(before)} commits and {len(writes)} drained stores")
            elif phase == "CKPT_DRAIN":
                check.model.cover("commit.CKPT_DRAIN")
                if not before or entry.value != before[-1].value:
                    check.fail(f"rollback in {phase} not after the commit of the checkpoint it returns to")
            elif arrival >= rise:
                check.fail(f"fault in {phase} did not abandon the checkpoint")
        covered |= set(check.model.covers)
        try:
            await check.conclude(expected)
        except AssertionError as error:
            problems.append(f"fault at ENABLE + {offset}: {error}")
    dut._log.info(f"cover {' '.join(sorted(covered))}")
    problems += [f"cover point {name} not reached" for name in covers if name not in covered]
    if problems:
        raise AssertionError("\n".join(problems[:20]))


@cocotb.test()
async def alert_at_each_step(dut):
    """An alert of core A at every clock of a checkpoint."""
    def arm(bench, clock):
        bench.arm_fault(FAULT_ALERT, 0, at=clock - 1)

    await fault_in_checkpoint(dut, arm, ALERT_A, 1, ["abandon.CKPT_HALT", "abandon.CKPT_READ",
                                                      "abandon.CKPT_COMPARE", "abandon.CKPT_PARITY",
                                                      "commit.CKPT_DRAIN"])


@cocotb.test()
async def mismatch_at_each_step(dut):
    """A difference of core B's data address at every second clock of a
    checkpoint."""
    def arm(bench, clock):
        bench.arm_fault(FAULT_OUTPUT, 1, at=clock - 3, field="data_addr", mask=1 << 11)

    await fault_in_checkpoint(dut, arm, MISMATCH, 2, ["abandon.CKPT_HALT", "abandon.CKPT_READ",
                                                       "abandon.CKPT_COMPARE", "commit.CKPT_DRAIN"])


@cocotb.test()
async def one_rollback_per_fault(dut):
    """With RESET_HOLD 1, faults on either core and of either kind each give
    exactly one rollback, at this build's Stagger."""
    program = store_loop(iterations=500)
    expected = run_program(program)
    bench, check = await committed(dut, program)
    await check.write(RESET_HOLD, 1)
    await check.write(MAX_ROLLBACKS, 20)
    wanted = []
    for core in (0, 1):
        for field in ("instr_addr", "data_wdata", None):
            at = bench.now() + 10
            if field:
                bench.arm_fault(FAULT_OUTPUT, core, at=at, field=field, mask=1 << (5 + core))
                wanted.append(dict(cause=MISMATCH))
            else:
                bench.arm_fault(FAULT_ALERT, core, at=at)
                wanted.append(dict(cause=(ALERT_A, ALERT_B)[core]))
            await bench.wait_rollback()
            await bench.wait_halt_release()
            await bench.wait_clocks(60)
    await check.finish_program()
    check.expect_rollbacks(wanted)
    check.model.cover(f"stagger.{bench.stagger}")
    await check.conclude(expected)


@cocotb.test()
async def rollback_limit(dut):
    """With MAX_ROLLBACKS 0 the first rollback after a commit runs and the
    second enters the fatal state with cause ROLLBACK_LIMIT. ENABLE then
    recovers, and the program runs again on the memory left."""
    program = store_loop(iterations=500)
    bench, check = await committed(dut, program)
    await check.write(MAX_ROLLBACKS, 0)
    for core in (0, 1):
        bench.arm_fault(FAULT_ALERT, core, at=bench.now() + 10)
        await bench.wait_rollback()
        if core == 0:
            await bench.wait_halt_release()
            await bench.wait_clocks(20)
    await fatal_state(check, ROLLBACK_LIMIT)
    kinds = [(entry.kind, entry.cause) for entry in check.entries]
    check.fail_unless(kinds[-1] == (EVENT_FATAL, ROLLBACK_LIMIT), f"log ends {kinds[-3:]}")

    expected = rerun_from_memory(program, await bench.memory_words())
    await check.finish_program()
    await check.conclude(expected, covers=["fatal.ROLLBACK_LIMIT"])


async def flip_slot_word(bench, word, bits):
    """Inverts `bits` of slot word `word` in both slots, so the committed one
    has them whichever it is."""
    for slot in (0, 1):
        for bit in bits:
            bench.flip_stored_bit("slot", bit, (slot, word))
            # a second deposit on the word in the same step would start from the old value
            await bench.wait_clocks(1)


@cocotb.test()
async def slot_uncorrectable(dut):
    """Two inverted bits in a committed slot word: the restore enters the
    fatal state with cause SLOT_ERROR, and ENABLE recovers."""
    program = store_loop(iterations=500)
    bench, check = await committed(dut, program)
    await flip_slot_word(bench, 12, (3, 17))
    bench.arm_fault(FAULT_ALERT, 1, at=bench.now() + 10)
    await bench.wait_rollback()
    await fatal_state(check, SLOT_ERROR)
    check.fail_unless(check.model.counters[SLOT_UNCORRECTABLE] == 1, "SLOT_UNCORRECTABLE not counted")

    expected = rerun_from_memory(program, await bench.memory_words())
    await check.finish_program()
    await check.conclude(expected, covers=["fatal.SLOT_ERROR"])


@cocotb.test()
async def slot_corrected(dut):
    """One inverted data bit in slot word 5 and one inverted check bit in word
    6: the slot window reads both corrected, and the restore corrects, counts
    and logs each."""
    program = store_loop(iterations=500)
    expected = run_program(program)
    bench, check = await committed(dut, program)
    before = [await bench.read(slot_offset(word)) for word in (5, 6)]
    await flip_slot_word(bench, 5, (7,))
    await flip_slot_word(bench, 6, (35,))
    after = [await bench.read(slot_offset(word)) for word in (5, 6)]
    check.fail_unless(after == before, f"slot window reads {after} after single-bit errors, {before} before")
    bench.arm_fault(FAULT_ALERT, 0, at=bench.now() + 10)
    await check.finish_program()
    fixed = [entry.value for entry in check.entries if entry.kind == EVENT_SLOT_FIXED]
    check.fail_unless(fixed == [5, 6], f"SLOT_FIXED entries for words {fixed}, expected [5, 6]")
    await check.conclude(expected, covers=["slot.corrected"])


@cocotb.test()
async def buffer_parity(dut):
    """A data bit of a buffered entry inverted: the checkpoint is abandoned
    for parity, nothing is drained, and the run ends fault-free."""
    program = store_loop(stores=12, iterations=200)
    expected = run_program(program)
    bench, check = await started(dut, program)
    await bench.wait_program_end()
    entries = (await bench.read(STATUS)) >> 8 & 0x3F
    check.fail_unless(entries == 12, f"{entries} entries buffered, expected 12")
    bench.flip_stored_bit("entry", 3, (4,))
    since = bench.now()
    committed_now = await check.checkpoint()
    drained = [record for record in check.records("data_sys") if record.write and since <= record.grant]
    check.fail_unless(not committed_now, "the checkpoint with a parity error committed")
    await check.finish_program()
    check.expect_rollbacks([dict(cause=PARITY, abandoned=True, no_slot=True)])
    first = check.rollbacks()[:1]
    early = [record for record in drained if first and record.grant < first[0].time]
    check.fail_unless(not early, f"{len(early)} stores drained before the parity rollback")
    await check.conclude(expected, covers=["rollback.cause.PARITY"])


@cocotb.test()
async def drain_error(dut):
    """A drained store answered with err is lost, counted and logged with its
    address before the commit, which still happens."""
    program = store_loop(iterations=200)
    expected = run_program(program)
    lost = DATA_BASE + 4 * 3
    bench = LockstepBench(dut)
    bench.set_errors([lost])
    check = BlockCheck(bench, dut._log)
    await check.start(program)
    await check.finish_program()
    bench.set_errors([])
    errors = [entry for entry in check.entries if entry.kind == EVENT_DRAIN_ERROR]
    commits = [entry for entry in check.entries if entry.kind == EVENT_CHECKPOINT]
    check.fail_unless(len(errors) == 1 and errors[0].value == lost, f"drain errors {[str(e) for e in errors]}")
    check.fail_unless(bool(errors) and bool(commits) and commits[-1].time > errors[0].time,
                      "the checkpoint did not commit after the drain error")
    # the store never reached memory, so its word keeps the program's data
    expected.memory[lost >> 2] = program.image[lost >> 2]
    await check.conclude(expected, covers=["drain.error"])


@cocotb.test()
async def never_halts(dut):
    """Both cores ignore the host checkpoint's halt request: the block rolls
    back with cause HALT_TIMEOUT HALT_TIMEOUT clocks after the halt request."""
    program = store_loop(iterations=500)
    expected = run_program(program)
    bench, check = await committed(dut, program)
    await check.write(HALT_TIMEOUT, 64)
    for core in (0, 1):
        bench.arm_fault(FAULT_NO_HALT, core, at=bench.now() + 10 + core * bench.stagger, slot=core)
    await bench.wait_clocks(20)
    await check.checkpoint()
    await check.finish_program()
    check.expect_rollbacks([dict(cause=HALT_TIMEOUT_CAUSE, abandoned=True)])
    rises = [edge.time for edge in check.edges(0) if edge.kind == "halt_req_rise"]
    rollback = check.rollbacks()[:1]
    if rollback:
        rise = max(time for time in rises if time < rollback[0].time)
        check.note(f"halt request at {rise}, halt timeout rollback at {rollback[0].time}")
        # CKPT_HALT starts in the clock in which the halt request rises
        check.fail_unless(rollback[0].time - rise == 64,
                          f"halt timeout rollback {rollback[0].time - rise} clocks after the halt request, expected 64")
    await check.conclude(expected, covers=["rollback.cause.HALT_TIMEOUT"])


@cocotb.test()
async def halt_timeout_in_rollback(dut):
    """Both cores ignore the halt request from their last reset clock of a
    rollback on: the halt timeout in RB_HALT starts the rollback again, which
    counts as a new one."""
    program = store_loop(iterations=500)
    expected = run_program(program)
    bench, check = await committed(dut, program)
    await check.write(HALT_TIMEOUT, 32)
    await check.write(RESET_HOLD, 16)
    bench.arm_fault(FAULT_ALERT, 0, at=bench.now() + 10)
    await bench.wait_rollback()
    await bench.wait_clocks(2)
    reset = [edge.time for edge in check.edges(0) if edge.kind == "reset_assert"][-1]
    # only a firing in a core's last reset clock survives its reset
    for core, slot in ((0, 1), (1, 2)):
        bench.arm_fault(FAULT_NO_HALT, core, at=reset + core * bench.stagger + 16 - 1, slot=slot)
    await check.finish_program()
    check.expect_rollbacks([dict(cause=ALERT_A), dict(cause=HALT_TIMEOUT_CAUSE)])
    await check.conclude(expected, covers=["rollback.cause.HALT_TIMEOUT"])
