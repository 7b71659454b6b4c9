import random

import cocotb

from ls_bench import LockstepBench
from ls_iss import run_program
from ls_model import STATUS, BlockCheck
from ls_programs import DATA_BASE, DEVICE_BASE, Assembler, encode_i, program_from

BASE = 5
DEVICE = 6
RESULTS = 0x200

LOADS = [("lb", k) for k in range(4)] + [("lbu", k) for k in range(4)] + [("lh", 0), ("lh", 2), ("lhu", 0),
                                                                           ("lhu", 2), ("lw", 0)]
STORES = [("sb", k) for k in range(4)] + [("sh", 0), ("sh", 2), ("sw", 0)]


def prologue():
    asm = Assembler()
    asm.li(BASE, DATA_BASE)
    asm.li(DEVICE, DEVICE_BASE)
    return asm


def data_words(count, seed):
    rng = random.Random(seed)
    return {DATA_BASE + 4 * i: rng.getrandbits(32) for i in range(count)}


def be_of(name, offset):
    return {"sb": 1, "sh": 3, "sw": 15}[name] << offset


def addi(rd, rs1, imm):
    return encode_i(0b0010011, 0, rd, rs1, imm)


def jalr(rd, rs1, imm=0):
    return encode_i(0b1100111, 0, rd, rs1, imm)


async def buffered_entries(bench):
    return (await bench.read(STATUS)) >> 8 & 0x3F


async def run_and_drain(check, order):
    """Runs the program to its end with the interval timer off, then checks
    the buffered entries and the order of the final drain's writes."""
    bench = check.bench
    await bench.wait_program_end()
    entries = await buffered_entries(bench)
    if entries != len(order):
        check.fail(f"{entries} buffered entries, expected {len(order)}")
    since = bench.now()
    await check.finish_program()
    addresses = [record.address for record in check.records("data_sys") if record.write and record.grant >= since]
    if addresses != order:
        check.fail(f"drain wrote {[hex(a) for a in addresses]}, expected {[hex(a) for a in order]}")


@cocotb.test()
async def byte_enables(dut):
    """Every store pattern (bytes at each offset, halves, a word), then every
    load form at every legal offset of each stored word, once forwarded from
    the buffer and once from memory after a drain."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    asm = prologue()
    asm.li(10, 0x89AB_CDEF)
    for word, (name, offset) in enumerate(STORES):
        asm.store(name, 10, BASE, 4 * word + offset)
    result = RESULTS
    for area in range(2):
        for word in range(len(STORES)):
            for name, offset in LOADS:
                asm.load(name, 11, BASE, 4 * word + offset)
                asm.store("sw", 11, BASE, result)
                result += 4
        if area == 0:
            # a device store asks for the checkpoint that drains the pattern words
            asm.store("sw", 10, DEVICE, 0)
            asm.load("lw", 12, DEVICE, 4)
    asm.stop()
    program = program_from(asm, data_words(len(STORES), 3))
    expected = run_program(program)

    await check.start(program)
    await check.finish_program()
    for name, offset in STORES:
        check.model.cover(f"store.be.{be_of(name, offset):x}")
    await check.conclude(expected, covers=["checkpoint"])


@cocotb.test()
async def forwarding(dut):
    """Four entries of one word, each written after a load so none merges:
    every load takes each byte from the youngest entry that holds it and the
    rest from memory."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    word = 0x40
    asm = prologue()
    for register, value in ((10, 0x1111_1111), (11, 0x2222_2222), (12, 0x3333_3333), (13, 0x4444_4444)):
        asm.li(register, value)
    steps = (("sb", 10, 0), ("sb", 11, 1), ("sh", 12, 2), ("sb", 13, 0), ("sb", 10, 2))
    for target, (name, source, offset) in enumerate(steps):
        asm.store(name, source, BASE, word + offset)
        asm.load("lw", 20 + target, BASE, word)
    asm.load("lbu", 25, BASE, word)
    asm.load("lhu", 26, BASE, word + 2)
    asm.load("lb", 27, BASE, word + 3)
    asm.load("lw", 28, BASE, word + 4)
    asm.stop()
    program = program_from(asm, data_words(32, 5))
    expected = run_program(program)

    await check.start(program)
    await run_and_drain(check, [DATA_BASE + word] * len(steps))
    check.model.cover("load.forwarded")
    await check.conclude(expected)


@cocotb.test()
async def merging(dut):
    """A store merges only into the youngest entry of its word, and not once
    a load has been granted since that entry was written."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    first, second, other = 0x10, 0x20, 0x30
    asm = prologue()
    asm.li(10, 0xA1B2_C3D4)
    asm.li(11, 0x5566_7788)
    asm.store("sw", 10, BASE, first)
    asm.store("sw", 11, BASE, second)
    asm.store("sb", 11, BASE, first + 1)
    asm.store("sb", 10, BASE, second + 2)
    asm.store("sb", 11, BASE, second + 3)
    asm.load("lw", 20, BASE, other)
    asm.store("sb", 10, BASE, second + 1)
    asm.load("lw", 21, BASE, first)
    asm.load("lw", 22, BASE, second)
    asm.stop()
    program = program_from(asm, data_words(16, 7))
    expected = run_program(program)
    order = [DATA_BASE + offset for offset in (first, second, first, second, second)]

    await check.start(program)
    await run_and_drain(check, order)
    check.model.cover("store.merged")
    check.model.cover("store.not_merged")
    await check.conclude(expected)


@cocotb.test()
async def load_between_stores(dut):
    """A load between two stores to one word sees the first store only, and
    the second store takes an entry of its own."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    word = 0x80
    asm = prologue()
    asm.li(10, 0x0BAD_F00D)
    asm.li(11, 0x600D_CAFE)
    asm.store("sw", 10, BASE, word)
    asm.load("lw", 20, BASE, word)
    asm.store("sw", 11, BASE, word)
    asm.load("lw", 21, BASE, word)
    asm.load("lh", 22, BASE, word + 2)
    asm.stop()
    program = program_from(asm, data_words(64, 9))
    expected = run_program(program)
    if expected.state[20] != 0x0BAD_F00D or expected.state[21] != 0x600D_CAFE:
        raise AssertionError("the instruction-set model does not give the values the test is built on")

    await check.start(program)
    await bench.wait_program_end()
    entries = await buffered_entries(bench)
    if entries != 2:
        check.fail(f"{entries} buffered entries after a store, a load and a store to one word, expected 2")
    await check.finish_program()
    check.model.cover("load.between")
    await check.conclude(expected)


@cocotb.test()
async def fetch_written_code(dut):
    """Code stored by the cores is fetched after the checkpoint that drains
    it, while a fetch of a word with a store still buffered gets the old
    instruction."""
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    drained, buffered = 0x3000, 0x3100
    asm = prologue()
    asm.li(10, addi(20, 0, 0x55))
    asm.li(11, drained)
    asm.store("sw", 10, 11, 0)
    # the device load waits for the buffer to drain, so the jump fetches the new word
    asm.load("lw", 12, DEVICE, 0)
    asm.jalr(1, 11, 0)
    asm.li(10, addi(21, 0, 0x77))
    asm.li(11, buffered)
    asm.store("sw", 10, 11, 0)
    asm.jalr(1, 11, 0)
    asm.stop()
    code = {drained: addi(20, 0, 0x33), drained + 4: jalr(0, 1), buffered: addi(21, 0, 0x33),
            buffered + 4: jalr(0, 1)}
    program = program_from(asm, code)
    expected = run_program(program)
    # the instruction-set model has no store buffer, so it runs the new word at the second address
    expected.state[21] = 0x33
    if expected.state[20] != 0x55:
        raise AssertionError("the instruction-set model did not run the drained code")

    await check.start(program)
    await check.finish_program()
    check.model.cover("fetch.written_code")
    await check.conclude(expected)
