import cocotb

from ls_bench import FAULT_FLIP, LockstepBench
from ls_iss import run_program
from ls_programs import DATA_POINTER, random_program

PROGRAM_SEED = 11


def slow_system(bench):
    bench.set_backpressure("instr", grant_percent=80, latency=(1, 4))
    bench.set_backpressure("data", grant_percent=80, latency=(1, 4))


async def run_program_to_end(bench, program, arm=None):
    await bench.start(program)
    if arm:
        arm()
    await bench.setup_devices()
    await bench.enable()
    await bench.wait_program_end()
    await bench.checkpoint()


async def check_against_iss(bench, expected):
    memory = await bench.memory_words()
    wanted = bench.expected_words(expected)
    differ = [i for i, (seen, want) in enumerate(zip(memory, wanted)) if seen != want]
    assert not differ, "memory differs at byte addresses " + ", ".join(
        f"0x{4 * i:05x} (0x{memory[i]:08x}, expected 0x{wanted[i]:08x})" for i in differ[:8])

    slot = await bench.slot_words()
    for word, value in enumerate(slot):
        assert value == expected.state[word], \
            f"committed slot word {word} is 0x{value:08x}, expected 0x{expected.state[word]:08x}"

    stores = [access for access in bench.device_log() if access.write]
    wanted_stores = [access for access in expected.device_log if access.write]
    assert len(stores) == len(wanted_stores), f"{len(stores)} device stores, expected {len(wanted_stores)}"
    for seen, want in zip(stores, wanted_stores):
        assert seen.same(want), f"device store {seen}, expected {want}"
    assert bench.device_fetches() == 0, "a fetch reached the device area"
    assert bench.replay_errors() == 0, "core B's inputs broke the replay rule"


@cocotb.test()
async def program_end_to_end(dut):
    """A random program runs to its stop loop, and after a final checkpoint
    memory, state and device accesses equal the instruction-set model's."""
    bench = LockstepBench(dut)
    slow_system(bench)
    program = random_program(PROGRAM_SEED)
    expected = run_program(program)

    await run_program_to_end(bench, program)
    await check_against_iss(bench, expected)

    reads, writes = bench.device_counts()
    assert reads == expected.device_reads, f"device reads {reads}, expected {expected.device_reads}"
    assert writes == expected.device_writes, f"device writes {writes}, expected {expected.device_writes}"
    log = bench.device_log()
    assert len(log) == len(expected.device_log), f"{len(log)} device accesses, expected {len(expected.device_log)}"
    for seen, want in zip(log, expected.device_log):
        assert seen.same(want), f"device access {seen}, expected {want}"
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

    await run_program_to_end(bench, program, arm)

    fired, when = bench.fault_fired()
    assert fired == 1, "the register flip did not fire"
    dut._log.info(f"register flip at clock {when}")
    assert await bench.read_counter("ROLLBACKS") == 1
    rollbacks = [entry for entry in await bench.log_entries() if entry.kind == "ROLLBACK"]
    assert len(rollbacks) == 1 and rollbacks[0].cause == "MISMATCH", f"rollback entries {rollbacks}"
    await check_against_iss(bench, expected)
