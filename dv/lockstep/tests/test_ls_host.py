import random

import cocotb
from cocotb.triggers import FallingEdge, Timer

from ls_bench import (FAULT_ALERT, FAULT_NO_HALT, FAULT_OUTPUT, FAULT_STATE_READ, OKAY, SLVERR, LockstepBench)
from ls_iss import run_program
from ls_model import (CKPT_INTERVAL, COMMAND, COMMAND_CHECKPOINT, COMMAND_CLEAR, COMMIT_SEQ, CONTROL,
                      COUNTER_FIRST, EVENT_CHECKPOINT, EVENT_ROLLBACK, EVENT_SELFTEST, FATAL, HALT_TIMEOUT,
                      ID, IRQ_CHECKPOINT, IRQ_DRAIN_ERROR, IRQ_FATAL, IRQ_LOG, IRQ_MASK, IRQ_OVERFLOW,
                      IRQ_ROLLBACK, IRQ_SELFTEST, IRQ_SLOT_FIXED, IRQ_STATUS, LAST_MISMATCH, LOG_FIRST,
                      LOG_OVERFLOW, LOG_RD_INDEX, LOG_WR_INDEX, MAX_ROLLBACKS, NUM_COUNTERS, READ_ONLY,
                      READ_WRITE, REGION_FIRST, REGISTER_END, RESET_HOLD, RESET_VALUES, SELFTEST,
                      SELFTEST_CAUSE, SELFTEST_GO, SELFTEST_REAL, SELFTEST_STATUS, SLOT_FIRST, STATUS, VERSION,
                      VERSION_MAJOR, VERSION_MINOR, BlockCheck, group_of, register_name, stored_value)
from ls_programs import DATA_BASE, Assembler, program_from
from test_ls_campaign import committed_image_problems, store_nearby

ERROR_WORD = DATA_BASE + 0x40
SELFTEST_BITS = (0, 31, 32, 33, 64, 100, 102, 103, 120, 134, 135, 136)


def loop_program(iterations=400, seed=3, stores=True):
    """A loop of ALU and csr work with one stored word and no loads, so the
    store merges into one buffer entry and the buffer never asks for a
    checkpoint. The word is rewritten in every pass, so a drained store
    that is lost is put right by the next pass."""
    rng = random.Random(seed)
    asm = Assembler()
    asm.li(5, DATA_BASE)
    for register in range(10, 16):
        asm.li(register, rng.getrandbits(32))
    asm.li(7, iterations)
    asm.label("top")
    asm.op_imm("addi", 10, 10, 3)
    asm.op("add", 11, 11, 10)
    asm.op("xor", 12, 12, 11)
    asm.op_imm("slli", 13, 12, 3)
    asm.op("sub", 14, 14, 13)
    if stores:
        asm.store("sw", 14, 5, ERROR_WORD - DATA_BASE)
        asm.store("sb", 10, 5, ERROR_WORD - DATA_BASE + 1)
    asm.csr("csrrw", 15, 0x7C1, 14)
    asm.op_imm("addi", 7, 7, -1)
    asm.branch("bne", 7, 0, "top")
    asm.stop()
    return program_from(asm, {DATA_BASE + 4 * i: rng.getrandbits(32) for i in range(32)})


async def started(dut, program=None, interval=0):
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    if program is None:
        await check.start(None, interval=interval, enable=False)
        return bench, check, None
    expected = run_program(program)
    await check.start(program, interval=interval)
    return bench, check, expected


async def settle(check):
    """Replays the new log entries and compares every predicted register,
    again when an entry arrived during the comparison."""
    await check.read_log()
    for _ in range(4):
        found = await check.register_problems()
        if not await check.read_log():
            check.problems += found
            return
    check.problems += found


async def raise_irq(check, bit, what):
    """With the cause set, irq_o follows the mask within two clocks either
    way, and a write of 1 clears the cause."""
    bench, model, dut = check.bench, check.model, check.bench.dut
    if not model.registers[IRQ_STATUS] & bit:
        check.fail(f"{what}: IRQ_STATUS bit {bit:#x} not expected by the model")
    await check.write(IRQ_MASK, bit)
    await bench.wait_clocks(2)
    if int(dut.irq.value) != 1:
        check.fail(f"{what}: irq_o low two clocks after IRQ_MASK {bit:#x}")
    await check.write(IRQ_STATUS, bit)
    await bench.wait_clocks(2)
    if int(dut.irq.value) != 0:
        check.fail(f"{what}: irq_o high two clocks after IRQ_STATUS was cleared")
    await check.write(IRQ_MASK, 0)


async def back_in_run(bench, clocks=20_000):
    """Waits until STATUS shows the run phase."""
    for _ in range(clocks // 20):
        if await bench.phase() == "RUN":
            return
        await bench.wait_clocks(20)
    raise AssertionError(f"not back in the run phase within {clocks} clocks")


async def next_entry(check, kind, clocks=20_000):
    """Reads the log until an entry of kind arrives; returns it."""
    for _ in range(clocks // 100):
        for entry in await check.read_log():
            if entry.kind == kind:
                return entry
        await check.bench.wait_clocks(100)
    check.fail(f"no log entry of kind {kind} in {clocks} clocks")
    return None


@cocotb.test()
async def registers(dut):
    """Reset values, access types and stored-value rules of every register,
    and SLVERR outside the map, at unused offsets and on writes to the log
    and slot windows."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    await bench.start()
    model = check.model
    rng = random.Random(5)

    # reset values
    for offset, value in RESET_VALUES.items():
        if offset == STATUS:
            continue
        seen = await bench.read(offset)
        if seen != value:
            check.fail(f"{register_name(offset)} resets to {seen:#x}, expected {value:#x}")
    status = await bench.read(STATUS)
    if status & ~0x40:
        check.fail(f"STATUS reads {status:#x} after reset")
    version = await bench.read(VERSION)
    if (version >> 16, version >> 8 & 0xFF, version & 0xFF) != (0, VERSION_MAJOR, VERSION_MINOR):
        check.fail(f"VERSION reads {version:#x}, expected major {VERSION_MAJOR}, minor {VERSION_MINOR} "
                   f"and bits 31:16 zero")
    for offset in [REGION_FIRST + 4 * k for k in range(8)] + [COUNTER_FIRST + 4 * k for k in range(NUM_COUNTERS)]:
        if await bench.read(offset):
            check.fail(f"{register_name(offset)} is not 0 after reset")
    for word in range(64):
        if await bench.read(SLOT_FIRST + 4 * word):
            check.fail(f"slot word {word} is not 0 without a slot")

    # read-write rules
    values = [0, 1, 15, 16, 255, 256, 0xFFFF, 0x10000, 0xFFFFFF, 0x1000000, 0xFFFFFFFF]
    for offset in [o for o in READ_WRITE if o != CONTROL] + [REGION_FIRST + 4 * k for k in range(8)]:
        for value in values + [rng.getrandbits(32) for _ in range(4)]:
            if offset == SELFTEST:
                value &= ~SELFTEST_GO
            await check.write(offset, value)
            want = model.read(offset)
            seen = await bench.read(offset)
            if seen != want:
                check.fail(f"{register_name(offset)} written {value:#x} reads {seen:#x}, expected {want:#x}")
        await check.write(offset, RESET_VALUES.get(offset, 0))
    for value, want in ((1, 256), (255, 256), (0, 0), (257, 257)):
        if stored_value(CKPT_INTERVAL, value) != want:
            raise AssertionError("the model's CKPT_INTERVAL rule differs from the test's")

    # read-only and write-only registers
    for offset in [o for o in READ_ONLY if o != STATUS] + [COUNTER_FIRST + 4 * k for k in range(NUM_COUNTERS)]:
        before = await bench.read(offset)
        await check.write(offset, ~before & 0xFFFFFFFF)
        if await bench.read(offset) != before:
            check.fail(f"a write changed read-only {register_name(offset)}")
    response, data = await bench.read_response(COMMAND)
    if response != OKAY or data:
        check.fail(f"COMMAND read gives response {response} and {data:#x}, expected OKAY and 0")

    # error responses
    offsets = [REGISTER_END, REGISTER_END + 4, 0x400, 0xFFC] + [rng.randrange(0x300, 0x1000, 4) for _ in range(4)]
    for offset in offsets:
        for write in (False, True):
            response, _ = await bench.axi.transfer(write, offset, 0x1234)
            if response != SLVERR:
                check.fail(f"{'write' if write else 'read'} of {offset:#x} gives {response}, expected SLVERR")
    holes = list(range(0x048, 0x080, 4)) + list(range(0x0A0, 0x0C0, 4)) + \
        list(range(COUNTER_FIRST + 4 * NUM_COUNTERS, LOG_FIRST, 4))
    for offset in holes:
        for write in (False, True):
            response, _ = await bench.axi.transfer(write, offset, 0x55)
            if response != SLVERR:
                check.fail(f"{'write' if write else 'read'} of unused {offset:#x} gives {response}, "
                           f"expected SLVERR")
    for offset in (LOG_FIRST, LOG_FIRST + 0xFC, SLOT_FIRST, SLOT_FIRST + 0x9C, SLOT_FIRST + 0xFC):
        await check.write(offset, 0xFFFFFFFF)
        response, _ = await bench.read_response(offset)
        if response != OKAY:
            check.fail(f"read of {offset:#x} gives {response}")

    # sub-word strobes and low address bits are ignored
    await bench.write(IRQ_MASK, 0x5A, strobe=0x1)
    await bench.write(RESET_HOLD + 2, 0x77, strobe=0x4)
    model.write(IRQ_MASK, 0x5A)
    model.write(RESET_HOLD, 0x77)
    for offset in (IRQ_MASK, RESET_HOLD):
        want, seen = model.read(offset), await bench.read(offset)
        if seen != want:
            check.fail(f"{register_name(offset)} reads {seen:#x} after a partial write, expected {want:#x}")
    await check.conclude(phase=0)


@cocotb.test()
async def counters_and_interrupts(dut):
    """Every counter and interrupt cause raised once through the ports, each
    checked with the registers, LAST_MISMATCH, COMMIT_SEQ and irq_o against
    the model, then the counter clear, and the run ending as the
    instruction-set model's."""
    program = loop_program(1200)
    bench, check, expected = await started(dut, program)
    await check.write(HALT_TIMEOUT, 200)
    await check.write(MAX_ROLLBACKS, 8)
    model = check.model

    async def fault_rollback(what, arm, cause, group=None, bit=None, lead=60):
        await bench.wait_clocks(lead)
        arm(bench.now() + 6)
        entry = await next_entry(check, EVENT_ROLLBACK)
        if entry and (entry.cause != cause or group is not None and (entry.group, entry.bit) != (group, bit)):
            check.fail(f"{what}: {entry}, expected cause {cause} group {group} bit {bit}")
        await back_in_run(bench)
        await settle(check)
        await raise_irq(check, IRQ_ROLLBACK, what)
        return entry

    # checkpoint and log
    if not await check.checkpoint():
        check.fail("host checkpoint request did not commit")
    await settle(check)
    await raise_irq(check, IRQ_CHECKPOINT, "checkpoint")
    await raise_irq(check, IRQ_LOG, "log")

    # a mismatch in each group
    await fault_rollback("fetch", lambda at: bench.arm_fault(FAULT_OUTPUT, 1, at=at, field="instr_addr", mask=4),
                         1, 0, 2)
    await fault_rollback("data", lambda at: bench.arm_fault(FAULT_OUTPUT, 0, at=at, field="data_wdata",
                                                            mask=1 << 7), 1, 1, 72)
    bench.arm_fault(FAULT_STATE_READ, 1, word=4, mask=1 << 3)
    await check.write(COMMAND, COMMAND_CHECKPOINT)
    entry = await next_entry(check, EVENT_ROLLBACK)
    if entry and (entry.cause, entry.group, entry.bit) != (1, 2, 106):
        check.fail(f"state: {entry}, expected cause 1 group 2 bit 106")
    await back_in_run(bench)
    await settle(check)
    # a mismatch-mode self-test counts in its group, which gives the control group alone
    await check.write(SELFTEST, SELFTEST_GO | SELFTEST_REAL | 135)
    entry = await next_entry(check, EVENT_ROLLBACK)
    if entry and (entry.cause, entry.group, entry.bit) != (SELFTEST_CAUSE, 3, 135):
        check.fail(f"control: {entry}, expected cause SELFTEST group 3 bit 135")
    await back_in_run(bench)
    await settle(check)
    if (await bench.read(LAST_MISMATCH)) != model.read(LAST_MISMATCH):
        check.fail("LAST_MISMATCH differs from the model after a control mismatch")

    # alerts and a halt timeout
    await fault_rollback("alert A", lambda at: bench.arm_fault(FAULT_ALERT, 0, at=at), 2)
    await fault_rollback("alert B", lambda at: bench.arm_fault(FAULT_ALERT, 1, at=at), 3)

    at = bench.now() + 6
    bench.arm_fault(FAULT_NO_HALT, 0, at=at, slot=0)
    bench.arm_fault(FAULT_NO_HALT, 1, at=at + bench.stagger, slot=1)
    await bench.wait_clocks(20)
    await check.write(COMMAND, COMMAND_CHECKPOINT)
    entry = await next_entry(check, EVENT_ROLLBACK)
    if entry and entry.cause != 4:
        check.fail(f"halt timeout: {entry}")
    await back_in_run(bench)
    await settle(check)

    # buffer parity
    await flip_buffered_entry(check)
    await check.write(COMMAND, COMMAND_CHECKPOINT)
    entry = await next_entry(check, EVENT_ROLLBACK)
    if entry and (entry.cause != 5 or not entry.abandoned):
        check.fail(f"parity: {entry}, expected cause 5 and abandoned")
    await back_in_run(bench)
    await settle(check)

    # corrected slot word
    await check.checkpoint()
    await flip_slot(check, 7, 1 << 12)
    await fault_rollback("slot fixed", lambda at: bench.arm_fault(FAULT_OUTPUT, 1, at=at, field="instr_addr",
                                                                  mask=8), 1, lead=0)
    await settle(check)
    if not any(entry.kind == 6 and entry.value == 7 for entry in check.entries):
        check.fail("no SLOT_FIXED entry for word 7 after a restore from the flipped slot")
    await raise_irq(check, IRQ_SLOT_FIXED, "slot fixed")

    # drain error
    bench.set_errors([ERROR_WORD])
    await check.checkpoint()
    bench.set_errors([])
    await settle(check)
    await raise_irq(check, IRQ_DRAIN_ERROR, "drain error")

    # self-test
    await check.write(SELFTEST, SELFTEST_GO | 40)
    await next_entry(check, EVENT_SELFTEST)
    await settle(check)
    await raise_irq(check, IRQ_SELFTEST, "self-test")

    # the counter clear
    await settle(check)
    await check.write(COMMAND, COMMAND_CLEAR)
    await settle(check)

    await check.finish_program()
    await check.conclude(expected)


async def flip_buffered_entry(check, bit=40):
    """Flips a bit of the newest buffered entry between clock edges."""
    bench, dut = check.bench, check.bench.dut
    for _ in range(200):
        nearby = await store_nearby(dut)
        count = int(dut.u_dut.u_store.count_q.value)
        if count and int(dut.halt_req_a.value) == 0 and int(dut.core_rst_a.value) and not nearby:
            bench.flip_stored_bit("entry", bit, (count - 1,))
            return
        await bench.wait_clocks(3)
    check.fail("no buffered entry to flip")


async def flip_slot(check, word, mask):
    """Flips bits of a word of the committed slot while the cores run."""
    bench, dut = check.bench, check.bench.dut
    await FallingEdge(dut.clk)
    slot = int(dut.u_dut.u_ckpt.u_slots.committed_q.value)
    for bit in range(39):
        if mask >> bit & 1:
            bench.flip_stored_bit("slot", bit, (slot, word))
            # a value written by python reads back only in a later time step
            await Timer(1, "ns")


@cocotb.test()
async def slot_uncorrectable(dut):
    """Two flipped bits of a committed slot word end the next restore in the
    fatal state with cause SLOT_ERROR, counted, logged and raised, and
    memory holds the committed image."""
    program = loop_program(600)
    bench, check, _ = await started(dut, program)
    await bench.wait_clocks(500)
    await check.checkpoint()
    await flip_slot(check, 20, 1 << 3 | 1 << 30)
    bench.arm_fault(FAULT_OUTPUT, 1, at=bench.now() + 10, field="data_addr", mask=1 << 4)
    entry = await next_entry(check, 3)
    if entry and entry.cause != 8:
        check.fail(f"{entry}, expected a FATAL entry with cause SLOT_ERROR")
    await settle(check)
    await raise_irq(check, IRQ_FATAL, "fatal")
    for problem in await committed_image_problems(bench, program, skip_words={20}):
        check.fail(problem)
    if not int(dut.fatal.value):
        check.fail("fatal_o low in the fatal state")
    await check.conclude(phase=FATAL)


@cocotb.test()
async def read_window(dut):
    """The slot window reads 0 without a slot and past StateWords, and the
    committed slot after the final checkpoint; COMMIT_SEQ counts commits."""
    program = loop_program(40)
    bench, check, expected = await started(dut, program)
    for word in range(0, 64, 3):
        if await bench.read(SLOT_FIRST + 4 * word):
            check.fail(f"slot word {word} is not 0 before the first checkpoint")
    await check.finish_program()
    slot = [await bench.read(SLOT_FIRST + 4 * word) for word in range(64)]
    for word, value in enumerate(slot):
        want = expected.state[word] if word < bench.state_words else 0
        if value != want:
            check.fail(f"slot word {word} reads {value:#x}, expected {want:#x}")
    commits = [entry for entry in check.entries if entry.kind == EVENT_CHECKPOINT]
    if await bench.read(COMMIT_SEQ) != len(commits):
        check.fail(f"COMMIT_SEQ is not the number of commits, {len(commits)}")
    await check.conclude(expected)


@cocotb.test()
async def log_overflow(dut):
    """Twenty commits without reading fill the ring at 16 entries, drop and
    count four, raise OVERFLOW; consuming entries frees room, a read index
    past the write index keeps the ring empty until it is reached, and the
    counter clear clears LOG_OVERFLOW."""
    program = loop_program(3000, stores=False)
    bench, check, _ = await started(dut, program)
    model = check.model

    for _ in range(20):
        await commit_unread(check)
    if await bench.read(LOG_WR_INDEX) != 16 or await bench.read(LOG_OVERFLOW) != 4:
        check.fail(f"LOG_WR_INDEX {await bench.read(LOG_WR_INDEX)} and LOG_OVERFLOW "
                   f"{await bench.read(LOG_OVERFLOW)} after 20 commits, expected 16 and 4")
    for index in range(16):
        words = [await bench.read(LOG_FIRST + 16 * index + 4 * word) for word in range(4)]
        if words[2] & 0xF != EVENT_CHECKPOINT or words[3] != index + 1:
            check.fail(f"log entry {index} is {words}, expected the checkpoint of sequence {index + 1}")
    await check.write(IRQ_MASK, IRQ_OVERFLOW)
    check.problems += await check.register_problems()

    # consume four, then one more commit lands at entry 0
    await check.write(LOG_RD_INDEX, 4)
    await commit_unread(check)
    if await bench.read(LOG_WR_INDEX) != 17 or await bench.read(LOG_FIRST + 12) != 21:
        check.fail("the commit after consuming four entries is not entry 16 with sequence 21")

    # a read index past the write index leaves the ring empty until reached
    await check.write(LOG_RD_INDEX, 18)
    await commit_unread(check)
    if await bench.read(LOG_WR_INDEX) != 17 or await bench.read(LOG_OVERFLOW) != 5:
        check.fail("an entry was written while LOG_RD_INDEX was past LOG_WR_INDEX")
    await check.write(LOG_RD_INDEX, 17)
    await commit_unread(check)
    if await bench.read(LOG_WR_INDEX) != 18:
        check.fail("no entry written once LOG_RD_INDEX equalled LOG_WR_INDEX")
    check.problems += await check.register_problems()

    # the clear
    await check.write(COMMAND, COMMAND_CLEAR)
    check.problems += await check.register_problems()
    if await bench.read(LOG_OVERFLOW):
        check.fail("LOG_OVERFLOW not cleared by the counter clear")
    # entries applied above are consumed here, so the final read replays none
    await check.write(LOG_RD_INDEX, await bench.read(LOG_WR_INDEX))
    model.cover("log.overflow")
    await check.conclude(covers=["log.overflow"])


async def commit_unread(check):
    """A host checkpoint whose entry is applied to the model without reading
    the log."""
    bench = check.bench
    before = await bench.read(COMMIT_SEQ)
    await check.write(COMMAND, COMMAND_CHECKPOINT)
    await back_in_run(bench)
    await bench.wait_clocks(2)
    if await bench.read(COMMIT_SEQ) != before + 1:
        check.fail("a host checkpoint did not commit")
    check.model.commit(bench.now())


async def selftest(check, value):
    """Starts a self-test and returns its SELFTEST entry."""
    bench = check.bench
    await check.write(SELFTEST, value)
    busy = await bench.read(STATUS) >> 7 & 1
    running = await bench.read(SELFTEST) >> 31
    entry = await next_entry(check, EVENT_SELFTEST, 2000)
    return entry, busy, running


@cocotb.test()
async def selftest_report(dut):
    """A report-mode self-test of a bit of each group passes, is counted and
    logged with its bit, loads SELFTEST_STATUS and causes no rollback."""
    program = loop_program(600)
    bench, check, expected = await started(dut, program)
    for bit in SELFTEST_BITS:
        entry, _, _ = await selftest(check, SELFTEST_GO | bit)
        status = await bench.read(SELFTEST_STATUS)
        want = 0x7 | group_of(bit) << 8 | bit << 16
        if entry is None or not entry.passed or entry.value != bit or status != want:
            check.fail(f"self-test of bit {bit}: {entry}, SELFTEST_STATUS {status:#x}, expected {want:#x}")
        if await bench.read(SELFTEST) != bit:
            check.fail(f"SELFTEST reads {await bench.read(SELFTEST):#x} after the self-test of bit {bit}")
    if check.rollbacks():
        check.fail(f"report-mode self-tests rolled back: {[str(entry) for entry in check.rollbacks()]}")
    check.model.cover("selftest.report")
    await check.finish_program()
    await check.conclude(expected, covers=["selftest.report"])


@cocotb.test()
async def selftest_mismatch(dut):
    """A mismatch-mode self-test runs a whole rollback with cause SELFTEST,
    counted in its group and loaded into LAST_MISMATCH, and the run still
    ends as the instruction-set model's."""
    program = loop_program(600)
    bench, check, expected = await started(dut, program)
    await check.checkpoint()
    for bit in (5, 70, 110):
        await check.write(SELFTEST, SELFTEST_GO | SELFTEST_REAL | bit)
        entry = await next_entry(check, EVENT_ROLLBACK)
        if entry is None or (entry.cause, entry.group, entry.bit) != (SELFTEST_CAUSE, group_of(bit), bit):
            check.fail(f"mismatch-mode self-test of bit {bit}: {entry}")
        await back_in_run(bench)
        await bench.wait_clocks(300)
        await settle(check)
        want = bit | group_of(bit) << 8 | 1 << 31
        if await bench.read(LAST_MISMATCH) != want:
            check.fail(f"LAST_MISMATCH {await bench.read(LAST_MISMATCH):#x} after self-test of bit {bit}")
    check.model.cover("selftest.mismatch")
    await check.finish_program()
    await check.conclude(expected, covers=["selftest.mismatch"])


@cocotb.test()
async def selftest_failures_and_disabled(dut):
    """A self-test of bit 137 or more fails and is neither counted nor rolled
    back. Before ENABLE both cores sit in reset and compare equal, so a
    self-test then passes and is counted."""
    program = loop_program(600)
    bench, check, expected = await started(dut, program, interval=0)
    for bit in (137, 200, 255):
        entry, _, _ = await selftest(check, SELFTEST_GO | bit)
        status = await bench.read(SELFTEST_STATUS)
        if entry is None or entry.passed or entry.value != bit or status != 0x1:
            check.fail(f"self-test of bit {bit}: {entry}, SELFTEST_STATUS {status:#x}, expected 0x1")
    await check.finish_program()
    await check.conclude(expected)

    await check.start(program, enable=False)
    for bit in (50, 136):
        entry, _, _ = await selftest(check, SELFTEST_GO | bit)
        status = await bench.read(SELFTEST_STATUS)
        want = 0x7 | group_of(bit) << 8 | bit << 16
        if entry is None or not entry.passed or status != want:
            check.fail(f"self-test of bit {bit} before ENABLE: {entry}, SELFTEST_STATUS {status:#x}")
    if await bench.read(STATUS) >> 7 & 1:
        check.fail("STATUS shows the self-test busy after it ended")
    check.model.cover("selftest.failed")
    await check.conclude(phase=0, covers=["selftest.failed"])


@cocotb.test()
async def phases(dut):
    """Host reads and writes met by every phase of checkpoints and rollbacks
    return their registers unchanged."""
    program = loop_program(3000)
    bench, check, _ = await started(dut, program, interval=300)
    await check.write(RESET_HOLD, 40)
    seen = set()
    rng = random.Random(9)
    for round_index in range(60):
        if round_index % 6 == 0:
            bench.arm_fault(FAULT_OUTPUT, rng.randint(0, 1), at=bench.now() + 20, field="instr_addr",
                            mask=1 << rng.randrange(32))
        for _ in range(20):
            seen.add(await bench.read(STATUS) & 0xF)
            value = rng.getrandbits(8)
            await check.write(IRQ_MASK, value)
            if await bench.read(IRQ_MASK) != value or await bench.read(ID) != RESET_VALUES[ID]:
                check.fail(f"host access in phase {seen} did not hold")
            await check.write(IRQ_MASK, 0)
        await check.read_log()
    await check.write(CKPT_INTERVAL, 0)
    await bench.wait_clocks(400)
    await settle(check)
    dut._log.info(f"phases seen by host reads: {sorted(seen)}")
    missing = set(range(1, 13)) - seen
    # parity, commit and release last one clock, and a core halts within a clock or two of its reset
    if missing - {5, 7, 10, 12}:
        check.fail(f"host reads never met phases {sorted(missing)}")
    await check.conclude(phase=None)


@cocotb.test()
async def reset_port(dut):
    """The AXI port takes nothing while rst_ni is low or in the clock after
    it rises, and a read waiting through the reset is then answered."""
    bench = LockstepBench(dut)
    await bench.start()
    bench.dut.reset_clocks.value = 20
    bench.dut.reset_go.value = (int(bench.dut.reset_go.value) + 1) & 0xFFFFFFFF
    await FallingEdge(dut.rst_n)
    await FallingEdge(dut.clk)
    readies = []

    async def sample():
        for _ in range(30):
            await FallingEdge(dut.clk)
            await Timer(1, "ns")
            readies.append((bench.now(), int(dut.rst_n.value), int(dut.s_axi_arready.value) |
                            int(dut.s_axi_awready.value) | int(dut.s_axi_wready.value)))

    cocotb.start_soon(sample())
    await bench.wait_clocks(3)
    bench.axi.engine.timeout.value = 100
    value = await bench.read(ID)
    rise = next(time for time, level, _ in readies if level)
    early = [time for time, level, ready in readies if ready and time <= rise + 1]
    if early:
        raise AssertionError(f"AXI ready high in clocks {early}, rst_ni rose in {rise}")
    if value != RESET_VALUES[ID]:
        raise AssertionError(f"ID read through the reset gives {value:#x}")
    dut._log.info(f"rst_ni rose in clock {rise}, read answered in clock {bench.axi.last_time}")
    bench.axi.engine.timeout.value = 1000
