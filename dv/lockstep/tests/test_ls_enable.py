import cocotb
from cocotb.triggers import First, RisingEdge, Timer

from ls_bench import FAULT_OUTPUT, SLVERR, LockstepBench
from ls_iss import Iss
from ls_model import (COMMIT_SEQ, CONTROL, EVENT_CHECKPOINT, EVENT_FATAL, FATAL, MAX_ROLLBACKS, PHASE_NAMES,
                      RESET_HOLD, SLOT_FIRST, STATUS, BlockCheck, device_problems, mismatch_clock)
from ls_programs import Program, random_program
from test_ls_campaign import committed_image_problems

PROGRAM_SEED = 21
SLOW_DATA = {"data": (40, (2, 8)), "instr": (100, (1, 2))}
SLOW_FETCH = {"data": (100, (1, 2)), "instr": (100, (8, 8))}


async def prepare(dut, settings, interval=0, reset_hold=None):
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    for port, (grant, latency) in settings.items():
        bench.set_backpressure(port, grant, latency)
    program = random_program(PROGRAM_SEED, blocks=40)
    await check.start(program, interval=interval)
    if reset_hold is not None:
        await check.write(RESET_HOLD, reset_hold)
    return bench, check, program


async def wait_phase(bench, names, clocks=20_000):
    for _ in range(clocks // 10):
        phase = await bench.phase()
        if phase in names:
            return phase
        await bench.wait_clocks(10)
    raise AssertionError(f"phase {await bench.phase()} after {clocks} clocks, expected one of {names}")


async def stop(check, label):
    """Clears ENABLE, waits for the disabled phase and checks what the stop
    leaves: cores in reset with halt requests low, an empty buffer, memory
    equal to the committed image, and a commit after every drain that had
    started."""
    bench, dut = check.bench, check.bench.dut
    before = await bench.read(STATUS) & 0xF
    await check.write(CONTROL, 0)
    cleared = bench.axi.last_time
    await wait_phase(bench, ("DISABLED",))
    await check.read_log()
    check.model.stopped()

    status = await bench.read(STATUS)
    if status >> 8 & 0x3F or int(dut.core_rst_n.value) or int(dut.core_halt_req.value):
        check.fail(f"{label}: after the stop STATUS {status:#x}, core resets {int(dut.core_rst_n.value):02b}, "
                   f"halt requests {int(dut.core_halt_req.value):02b}")
    commits = [entry.time for entry in check.entries if entry.kind == EVENT_CHECKPOINT]
    last = max([time for time in commits if time <= cleared], default=check.started)
    drained = [record for record in check.records("data_sys") if record.write and last < record.grant <= cleared]
    if drained and not any(time > cleared for time in commits):
        check.fail(f"{label}: a drain started at {drained[0].grant} and no commit followed the clear at {cleared}")
    for problem in await committed_image_problems(bench, bench.program, since=check.started):
        check.fail(f"{label}: {problem}")
    return PHASE_NAMES[before], cleared


async def restart(check, label, on_enable=None):
    """Sets ENABLE again and runs the program from the reset vector on the
    memory left, against the instruction-set model started from the same
    memory and device counts."""
    bench = check.bench
    memory = await bench.memory_words()
    _, writes = bench.device_counts()
    program = Program(image={index: word for index, word in enumerate(memory) if word},
                      stop_address=bench.program.stop_address)
    iss = Iss(program)
    iss.device_writes = list(writes)
    expected = iss.run()
    entries = len(check.entries)

    await check.write(CONTROL, 1)
    since = bench.axi.last_time
    if on_enable:
        await on_enable()
    await check.finish_program()

    found = []
    memory = await bench.memory_words()
    wanted = bench.expected_words(expected)
    found += [f"memory 0x{4 * i:05x} is 0x{memory[i]:08x}, expected 0x{wanted[i]:08x}"
              for i in range(len(memory)) if memory[i] != wanted[i]][:8]
    slot = await bench.slot_words()
    found += [f"slot word {w} is {v:#x}, expected {expected.state[w]:#x}" for w, v in enumerate(slot)
              if v != expected.state[w]]
    for core in (0, 1):
        found += [f"core {core} word {w} is {v:#x}, expected {expected.state[w]:#x}"
                  for w, v in enumerate(bench.core_state(core)) if v != expected.state[w]]
    found += device_problems(expected.device_log, [a for a in bench.device_log() if a.time >= since],
                             check.entries[entries:], check.records("data_sys"))
    check.problems += [f"{label}, run after ENABLE: {problem}" for problem in found]


async def sweep(dut, settings, trigger, delays, reset_hold=None):
    """For each delay, a fresh run: trigger() starts a checkpoint or a
    rollback and returns the clock it starts in, or None for the next rise
    of core A's halt request. ENABLE is cleared that many clocks after it,
    and set again. Returns the phases met."""
    met = {}
    problems = []
    for delay in delays:
        bench, check, _ = await prepare(dut, settings, reset_hold=reset_hold)
        await bench.wait_clocks(300)
        start = await trigger(check)
        if start is None:
            await First(RisingEdge(dut.halt_req_a), Timer(20_000 * 10, "ns"))
            start = bench.now()
        await bench.wait_until(start + delay)
        phase, _ = await stop(check, f"clear {delay} clocks into the halt")
        met.setdefault(phase, []).append(delay)
        check.model.cover(f"disable.{phase}")
        await restart(check, f"clear in {phase}")
        try:
            await check.conclude()
        except AssertionError as error:
            problems.append(f"delay {delay} ({phase}): {error}")
    dut._log.info(f"phases met by the clear: {met}")
    return met, problems


async def host_checkpoint(check):
    await check.write(0x00C, 1)


async def mismatch(check):
    """A difference that core B drives itself; returns the clock in which its
    rollback starts."""
    at = check.bench.now() + 6
    check.bench.arm_fault(FAULT_OUTPUT, 1, at=at, field="instr_addr", mask=1 << 5)
    return mismatch_clock(at)


@cocotb.test()
async def clear_in_checkpoint(dut):
    """ENABLE cleared at every clock of a host checkpoint with a slow data
    port, so the drain is long: memory keeps the committed image, a drain
    that has started commits first, and the next run matches the
    instruction-set model from the reset vector."""
    met, problems = await sweep(dut, SLOW_DATA, host_checkpoint, range(0, 64))
    wanted = {"CKPT_HALT", "CKPT_READ", "CKPT_COMPARE", "CKPT_DRAIN", "RUN"}
    problems += [f"no clear met {name}" for name in sorted(wanted - set(met))]
    assert not problems, "\n".join(problems[:30])


@cocotb.test()
async def clear_in_rollback(dut):
    """ENABLE cleared at every clock of a rollback after a commit, with a
    long RESET_HOLD, then set again."""
    async def committed_mismatch(check):
        await check.checkpoint()
        await check.bench.wait_clocks(100)
        return await mismatch(check)

    met, problems = await sweep(dut, SLOW_DATA, committed_mismatch, range(-8, 74), reset_hold=30)
    wanted = {"RB_QUIESCE", "RB_RESET", "RB_HALT", "RB_RESTORE"}
    problems += [f"no clear met {name}" for name in sorted(wanted - set(met))]
    assert not problems, "\n".join(problems[:30])


async def clear_in_run(dut, settings, offsets):
    problems = []
    for offset in offsets:
        bench, check, _ = await prepare(dut, settings)
        await bench.wait_clocks(200 + offset)
        await stop(check, f"clear at ENABLE + {200 + offset}")
        await restart(check, f"clear at ENABLE + {200 + offset}")
        try:
            await check.conclude()
        except AssertionError as error:
            problems.append(f"offset {offset}: {error}")
    assert not problems, "\n".join(problems[:30])


@cocotb.test()
async def clear_with_slow_fetch(dut):
    """ENABLE cleared while fetches with the longest latency are
    outstanding: the stale responses are not taken as the first
    instructions of the next run."""
    await clear_in_run(dut, SLOW_FETCH, range(0, 40, 2))


@cocotb.test()
async def clear_with_slow_loads(dut):
    """ENABLE cleared while loads and drained stores wait 2 to 8 clocks for
    their responses."""
    await clear_in_run(dut, SLOW_DATA, range(0, 800, 40))


@cocotb.test()
async def set_refused_while_busy(dut):
    """A set of ENABLE during the stop of a long drain gets SLVERR and
    changes nothing; once disabled it is accepted. A set while ENABLE is set
    gets OKAY and changes nothing."""
    bench, check, _ = await prepare(dut, {"data": (10, (8, 8)), "instr": (100, (1, 1))}, interval=0)
    await check.write(CONTROL, 1)
    await bench.wait_clocks(400)
    await host_checkpoint(check)
    await RisingEdge(dut.halt_req_a)
    refused = 0
    await First(RisingEdge(dut.sys_data_we), Timer(2000 * 10, "ns"))
    await check.write(CONTROL, 0)
    while True:
        status = await bench.read(STATUS)
        if status & 0xF == 0:
            break
        quiet = status >> 6 & 1
        response = await bench.write(CONTROL, 1, expect=None)
        if response != SLVERR:
            check.fail(f"ENABLE set in phase {PHASE_NAMES[status & 0xF]} (quiet {quiet}) gets {response}")
        refused += 1
        if await bench.read(CONTROL) & 1:
            check.fail("a refused ENABLE write set ENABLE")
            break
    if not refused:
        check.fail("the stop ended before a set could meet it")
    dut._log.info(f"{refused} sets refused during the stop")
    await check.read_log()
    check.model.stopped()
    await restart(check, "set after a refused set")
    check.model.cover("enable.refused")
    await check.conclude(covers=["enable.refused"])


@cocotb.test()
async def fatal_recovery(dut):
    """From the fatal state a clear changes nothing, and a set empties the
    slots, clears COMMIT_SEQ, fatal_o and the fatal cause, and restarts the
    program on the memory left."""
    bench, check, program = await prepare(dut, SLOW_DATA)
    await check.write(MAX_ROLLBACKS, 0)
    await bench.wait_clocks(300)
    await check.checkpoint()
    # a device access can ask for a commit between two faults, so faults go on until the limit is met
    for _ in range(10):
        await mismatch(check)
        await bench.wait_clocks(120)
        if int(dut.fatal.value):
            break
    await wait_phase(bench, ("FATAL",))
    await check.read_log()
    if not any(entry.kind == EVENT_FATAL for entry in check.entries):
        check.fail("no FATAL entry")

    before = await bench.read(STATUS)
    await check.write(CONTROL, 0)
    await bench.wait_clocks(20)
    after = await bench.read(STATUS)
    if after != before or not int(dut.fatal.value):
        check.fail(f"a clear in the fatal state changed STATUS {before:#x} to {after:#x}")
    for problem in await committed_image_problems(bench, program, since=check.started):
        check.fail(f"fatal state: {problem}")
    check.problems += await check.register_problems(FATAL)

    async def cleared():
        await bench.wait_clocks(2)
        if int(dut.fatal.value) or await bench.read(COMMIT_SEQ) or await bench.read(SLOT_FIRST) \
                or (await bench.read(STATUS)) & (0xF << 16 | 1 << 5 | 1 << 4):
            check.fail("the accepted ENABLE did not clear fatal_o, COMMIT_SEQ, the slot or the fatal cause")

    await restart(check, "after the fatal state", cleared)
    await check.conclude()
