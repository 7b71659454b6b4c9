import cocotb

from ls_bench import FAULT_FLIP, LockstepBench
from ls_iss import run_program
from ls_programs import DATA_POINTER, random_program

PROGRAM_SEED = 11


def slow_system(bench):
    bench.set_backpressure("instr", grant_percent=80, latency=(1, 4))
    bench.set_backpressure("data", grant_percent=80, latency=(1, 4))


@cocotb.test()
async def program_end_to_end(dut):
    """A random program runs to its stop loop, and after a final checkpoint
    memory, state and device accesses equal the instruction-set model's."""
    bench = LockstepBench(dut)
    slow_system(bench)
    program = random_program(PROGRAM_SEED)
    expected = run_program(program)

    await bench.run(program)

    assert await bench.differences(expected) == []
    assert await bench.read_counter("ROLLBACKS") == 0


@cocotb.test()
async def rollback_on_register_flip(dut):
    """A flipped bit of core B's data pointer causes exactly one rollback, and
    the run ends with the memory and state of the fault-free program."""
    bench = LockstepBench(dut)
    slow_system(bench)
    program = random_program(PROGRAM_SEED)
    expected = run_program(program)

    def arm():
        bench.arm_fault(FAULT_FLIP, core=1, after_retires=expected.retired // 3, word=DATA_POINTER, bit=3)

    await bench.run(program, arm=arm)

    fired, when = bench.fault_fired()
    assert fired == 1, "the register flip did not fire"
    dut._log.info(f"register flip at clock {when}")
    assert await bench.read_counter("ROLLBACKS") == 1
    rollbacks = [entry for entry in await bench.log_entries() if entry.kind == "ROLLBACK"]
    assert len(rollbacks) == 1 and rollbacks[0].cause == "MISMATCH", f"rollback entries {rollbacks}"
    assert await bench.differences(expected, device_loads=False) == []
