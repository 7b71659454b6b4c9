import os
import random

import cocotb

from ls_bench import FAULT_ALERT, FAULT_FLIP, FAULT_OUTPUT, FAULT_STATE_READ, BenchError, LockstepBench
from ls_iss import PC_WORD, STATE_WORDS, run_program
from ls_model import ALERT_A, ALERT_B, MISMATCH, STATUS, BlockCheck
from ls_programs import DATA_POINTER, DEVICE_POINTER, random_program

# more seeds can be given outside CI, for example LS_RANDOM_SEEDS="104 105 106"
SEEDS = tuple(int(seed) for seed in os.environ.get("LS_RANDOM_SEEDS", "101 102 103").split())
OUTPUT_FIELDS = ("instr_addr", "data_addr", "data_wdata", "data_be")


def arm(bench, kind, rng, retired):
    """Arms one fault of `kind` with parameters drawn from `rng`; returns its
    description and the rollback cause it must give."""
    core = rng.randrange(2)
    when = rng.randint(retired // 4, 3 * retired // 4)
    if kind == "flip":
        # the pointers and the pc are read again before the run ends, so the flip is always seen
        word = rng.choice((DATA_POINTER, DEVICE_POINTER, PC_WORD))
        bit = rng.randrange(2, 12)
        bench.arm_fault(FAULT_FLIP, core, after_retires=when, word=word, bit=bit)
        return f"core {core} word {word} bit {bit} flipped at retire {when}", MISMATCH
    if kind == "output":
        field = rng.choice(OUTPUT_FIELDS)
        mask = 1 << rng.randrange(4 if field == "data_be" else 32)
        bench.arm_fault(FAULT_OUTPUT, core, after_retires=when, field=field, mask=mask)
        return f"core {core} {field} ^ {mask:#x} at retire {when}", MISMATCH
    if kind == "state":
        word = rng.randrange(1, STATE_WORDS)
        mask = 1 << rng.randrange(32)
        bench.arm_fault(FAULT_STATE_READ, core, word=word, mask=mask)
        return f"core {core} state word {word} read ^ {mask:#x}", MISMATCH
    bench.arm_fault(FAULT_ALERT, core, after_retires=when)
    return f"core {core} alert at retire {when}", (ALERT_A, ALERT_B)[core]


async def one_fault_each(dut, kind):
    """Random programs, one fault each, with slow ports: each ends with the
    fault-free memory and state after exactly one rollback of the fault's
    cause. Problems of every seed are gathered before the test fails."""
    problems = []
    for seed in SEEDS:
        bench = LockstepBench(dut)
        check = BlockCheck(bench, dut._log)
        rng = random.Random(seed * 7 + len(kind))
        for port in ("instr", "data"):
            bench.set_backpressure(port, grant_percent=rng.choice((60, 80, 100)), latency=(1, rng.randint(1, 6)))
        program = random_program(seed, blocks=80)
        expected = run_program(program)
        described = []

        def arm_one():
            described.extend(arm(bench, kind, rng, expected.retired))

        await check.start(program, interval=rng.choice((0, 500)), arm=arm_one)
        check.note(f"seed {seed}: {described[0]}")
        check.watch_log()
        try:
            await check.finish_program()
            check.expect_rollbacks([dict(cause=described[1])])
            check.model.cover(f"random.{kind}")
            await check.conclude(expected)
        except (AssertionError, BenchError) as error:
            check.stop_watch()
            await check.read_log()
            status = await bench.read(STATUS)
            problems.append(f"seed {seed}, {described[0]}: {error} (STATUS {status:#x}, log "
                            f"{[str(entry) for entry in check.entries]})")
    if problems:
        raise AssertionError("\n".join(problems))


@cocotb.test()
async def register_flip(dut):
    await one_fault_each(dut, "flip")


@cocotb.test()
async def output_corruption(dut):
    await one_fault_each(dut, "output")


@cocotb.test()
async def state_corruption(dut):
    await one_fault_each(dut, "state")


@cocotb.test()
async def alert(dut):
    await one_fault_each(dut, "alert")
