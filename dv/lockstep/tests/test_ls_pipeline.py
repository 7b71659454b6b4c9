import random

import cocotb

from ls_bench import LockstepBench
from ls_iss import run_program
from ls_model import BlockCheck
from ls_programs import DATA_BASE, DEVICE_BASE, Assembler, program_from

BASE = 5
DEVICE = 6
RESULT = 7
RESULTS = 0x400
FIRST = 0x40
SECOND = 0x80

STORES = [("sb", 0), ("sb", 1), ("sb", 2), ("sb", 3), ("sh", 0), ("sh", 2), ("sw", 0)]
LOADS = [("lw", 0), ("lb", 0), ("lbu", 1), ("lb", 2), ("lbu", 3), ("lh", 0), ("lhu", 2), ("lh", 2)]


def prologue():
    asm = Assembler()
    asm.li(BASE, DATA_BASE)
    asm.li(DEVICE, DEVICE_BASE)
    asm.li(RESULT, DATA_BASE + RESULTS)
    for register in range(10, 18):
        asm.li(register, (0x1F2E_3D4C * (register - 9) ^ 0x8040_2010 * register) & 0xFFFF_FFFF)
    return asm


def data_words(count, seed):
    rng = random.Random(seed)
    return {DATA_BASE + 4 * i: rng.getrandbits(32) for i in range(count)}


def keep(asm, *registers):
    """Stores the loaded registers to the result area, one word each."""
    for register in registers:
        asm.store("sw", register, RESULT, 0)
        asm.op_imm("addi", RESULT, RESULT, 4)


def barrier(asm):
    # a device load with stores buffered waits for the drain, so the next
    # case starts with an empty buffer
    asm.load("lw", 18, DEVICE, 4)


async def started(dut, program, grant_percent=50, latency=(4, None)):
    """The program started with loads behind loads, fetches answered in the
    next clock and a slow data port."""
    bench = LockstepBench(dut)
    bench.set_back_to_back(loads=True)
    bench.set_backpressure("instr")
    low, high = latency
    bench.set_backpressure("data", grant_percent=grant_percent, latency=(low, high or bench.latency))
    check = BlockCheck(bench, dut._log)
    await check.start(program)
    return bench, check


async def finished(dut, program, writes):
    """Runs program to its final checkpoint and returns the check, the
    expected result and the pairs of memory accesses in which a store
    (writes) or a load followed an outstanding load."""
    expected = run_program(program)
    bench, check = await started(dut, program)
    await check.finish_program()
    check.expect_rollbacks([])
    pairs = [(older, younger) for older, younger in overlaps(check.records("data_a")) if younger.write == writes
             and not (older.address | younger.address) & DEVICE_BASE]
    return check, expected, pairs


def overlaps(records):
    """Pairs (older, younger) of core A data requests in which the younger
    was granted before the older was answered, with the older a load."""
    pairs = []
    for older, younger in zip(records, records[1:]):
        if older.write or older.response is None:
            continue
        if younger.grant < older.response:
            pairs.append((older, younger))
    return pairs


def forwarded(check, pairs):
    """The pairs whose two loads are to words with stores buffered since
    the last drain write, so that both look-ups wait in the buffer."""
    drains = [record.grant for record in check.records("data_sys") if record.write]
    stores = [record for record in check.records("data_a") if record.write]
    out = []
    for older, younger in pairs:
        drained = max((time for time in drains if time < older.grant), default=-1)
        words = {record.address & ~3 for record in stores if drained < record.grant < older.grant}
        if older.address & ~3 in words and younger.address & ~3 in words:
            out.append((older, younger))
    return out


def outstanding_problems(check, pairs, wanted, what):
    check.note(f"{len(pairs)} {what} granted behind an outstanding load, {wanted} in the program")
    if len(pairs) < wanted:
        return [f"{len(pairs)} {what} granted behind an outstanding load, expected {wanted}"]
    return []


@cocotb.test()
async def load_pairs_forwarded(dut):
    """Two words each get three buffered entries, the stores alternating
    between the words so that none merges. Every store form takes each
    position in some case, so each byte mix is seen with its youngest byte
    winning. Two loads, one of each word, then run back to back against a
    slow data port and both wait for their responses together."""
    asm = prologue()
    cases = len(STORES)
    for case in range(cases):
        first = [STORES[(case + k) % cases] for k in (0, 2, 5)]
        second = [STORES[(case + k) % cases] for k in (1, 3, 6)]
        for step in range(3):
            for word, (name, offset) in ((FIRST, first[step]), (SECOND, second[step])):
                asm.store(name, 10 + (case + step + word // 0x40) % 8, BASE, word + offset)
        form, offset = LOADS[case % len(LOADS)]
        asm.load("lw", 20, BASE, FIRST)
        asm.load("lw", 21, BASE, SECOND)
        asm.load(form, 22, BASE, FIRST + offset)
        asm.load(LOADS[(case + 3) % len(LOADS)][0], 23, BASE, SECOND + LOADS[(case + 3) % len(LOADS)][1])
        keep(asm, 20, 21, 22, 23)
        barrier(asm)
        asm.op_imm("addi", BASE, BASE, 4)
    asm.stop()
    check, expected, pairs = await finished(dut, program_from(asm, data_words(64, 11)), writes=False)
    loads = [record for record in check.records("data_a") if not record.write]
    check.problems += outstanding_problems(check, forwarded(check, pairs), 2 * cases, "forwarded loads")
    check.fail_unless(len(loads) >= 4 * cases, f"{len(loads)} loads granted, expected at least {4 * cases}")
    if pairs:
        check.model.cover("load.pair_outstanding")
    await check.conclude(expected, covers=["load.pair_outstanding"])


@cocotb.test()
async def store_behind_load(dut):
    """A store granted while a load is outstanding, once to another word
    and once to the loaded word itself, which the load must not see. A
    third load after the store sees it."""
    asm = prologue()
    for case in range(4):
        word = FIRST + 0x10 * case
        asm.store("sh", 10 + case, BASE, word + 2)
        asm.load("lw", 20, BASE, word)
        asm.store("sb", 11 + case, BASE, word + case)
        asm.load("lw", 21, BASE, SECOND)
        asm.store("sw", 12 + case, BASE, SECOND + 4 * case)
        asm.load("lw", 22, BASE, word)
        asm.load("lw", 23, BASE, SECOND + 4 * case)
        keep(asm, 20, 21, 22, 23)
        barrier(asm)
    asm.stop()
    check, expected, pairs = await finished(dut, program_from(asm, data_words(64, 12)), writes=True)
    check.problems += outstanding_problems(check, pairs, 8, "stores")
    if pairs:
        check.model.cover("store.behind_load")
    await check.conclude(expected, covers=["store.behind_load"])


@cocotb.test()
async def interleaved(dut):
    """Seeded runs of loads and stores of every form over four words, each
    access using registers of its own so that it can pass an outstanding
    load, checked against the instruction-set model."""
    rng = random.Random(13)
    asm = prologue()
    words = [FIRST + 4 * k for k in range(4)]
    for block in range(12):
        target = 20
        for _ in range(8):
            word = rng.choice(words)
            if rng.random() < 0.5:
                name, offset = rng.choice(STORES)
                asm.store(name, rng.randrange(10, 18), BASE, word + offset)
            else:
                name, offset = rng.choice(LOADS)
                asm.load(name, target, BASE, word + offset)
                target += 1
        keep(asm, *range(20, target))
        if block % 3 == 2:
            barrier(asm)
    asm.stop()
    program = program_from(asm, data_words(64, 13))
    expected = run_program(program)

    bench, check = await started(dut, program, grant_percent=40, latency=(2, None))
    await check.finish_program()
    check.expect_rollbacks([])
    pairs = overlaps(check.records("data_a"))
    check.note(f"{len(pairs)} requests granted behind an outstanding load")
    if any(not younger.write for _, younger in pairs):
        check.model.cover("load.pair_outstanding")
    if any(younger.write for _, younger in pairs):
        check.model.cover("store.behind_load")
    await check.conclude(expected, covers=["load.pair_outstanding", "store.behind_load"])
