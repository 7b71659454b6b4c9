import cocotb

from ls_bench import FAULT_ALERT, LockstepBench
from ls_iss import run_program
from ls_model import ALERT_A, HIGH_WATER, RESET_HOLD, STORE_DEPTH, BlockCheck, rollback_budget
from ls_programs import DATA_BASE, DEVICE_BASE, Assembler, program_from, random_program

BASE = 5
DEVICE = 6
COUNTER = 7
# clocks from the store that reaches the mark to the rise of core A's halt request
REQUEST_SLACK = 4
SEEDS = (101, 102, 103)
# write responses of the drain in the alert sweep, which also serve as L in its rollback bound
DRAIN_LATENCY = 2


def prologue():
    asm = Assembler()
    asm.li(BASE, DATA_BASE)
    asm.li(DEVICE, DEVICE_BASE)
    for register in range(10, 18):
        asm.li(register, 0x0103_0507 * register)
    return asm


def store_run(asm, length, first=0, loads=False):
    """Word stores to consecutive words from BASE + first, so that none
    merges, with a load of the word just stored after every fourth store
    when loads is set."""
    for k in range(length):
        asm.store("sw", 10 + k % 8, BASE, first + 4 * k)
        if loads and k % 4 == 3:
            asm.load("lw", 20 + k % 8, BASE, first + 4 * k)


def store_runs(runs, length=36, loads=False):
    asm = prologue()
    asm.li(COUNTER, runs)
    asm.label("run")
    store_run(asm, length, loads=loads)
    asm.op_imm("addi", BASE, BASE, 4 * length)
    asm.op_imm("addi", COUNTER, COUNTER, -1)
    asm.branch("bne", COUNTER, 0, "run")
    asm.stop()
    return program_from(asm)


def halt_windows(check):
    """(rise, fall) of core A's halt request since start()."""
    windows = []
    rise = None
    for edge in check.edges(0):
        if edge.kind == "halt_req_rise":
            rise = edge.time
        elif edge.kind == "halt_req_fall" and rise is not None:
            windows.append((rise, edge.time))
            rise = None
    if rise is not None:
        windows.append((rise, check.bench.now() + 1))
    return windows


def fills(check):
    """One dict per halt of core A: the clock halted, the grant clocks of
    the stores since the last halt release, and the stores drained."""
    stores = [record.grant for record in check.records("data_a") if record.write]
    writes = [record.grant for record in check.records("data_sys") if record.write]
    out = []
    since = check.started
    for halted, release in check.halts():
        out.append(dict(halted=halted, stores=[time for time in stores if since <= time < halted],
                        drained=len([time for time in writes if halted <= time <= release])))
        since = release
    return out


def waits_since(bench, before):
    """Core A's ungranted data request counts since `before`."""
    return {name: value - before[name] for name, value in bench.data_waits(0).items()}


def buffer_problems(check, before, stores_after_halt=2, merging=False):
    """The buffer never holds more than its entries: every drain writes at
    most 32 stores, and exactly the stores granted since the last one
    unless the program has stores that merge. A store waits ungranted only
    while the halt request is high, and core A never has more stores
    granted under a halt request than it may issue."""
    bench = check.bench
    problems = []
    for fill in fills(check):
        granted = len(fill["stores"])
        check.note(f"halted at {fill['halted']}: {granted} stores granted, {fill['drained']} drained")
        check.model.cover(f"buffer.entries.{min(granted, STORE_DEPTH)}")
        if fill["drained"] > STORE_DEPTH or fill["drained"] > granted or (fill["drained"] < granted
                                                                           and not merging):
            problems.append(f"halt at {fill['halted']}: {granted} stores granted since the last drain, "
                            f"{fill['drained']} drained")

    windows = halt_windows(check)
    for record in check.records("data_a"):
        waited = range(record.first, record.grant)
        if record.write and not all(any(rise <= clock < fall for rise, fall in windows) for clock in waited):
            problems.append(f"store to {record.address:#010x} presented at {record.first} and granted at "
                            f"{record.grant} with the halt request low")
    # a store presented in the clock of the rise was issued before the core could see it
    for rise, fall in windows:
        late = [record for record in check.records("data_a") if record.write and rise < record.grant < fall]
        if len(late) > stores_after_halt:
            problems.append(f"{len(late)} stores granted under the halt request at {rise}, the core may issue "
                            f"{stores_after_halt}")

    waits = waits_since(bench, before)
    check.note(f"core A: {waits}")
    if waits["store_waits"]:
        problems.append(f"a store of core A waited ungranted in {waits['store_waits']} clocks with the halt "
                        f"request low")
    if waits["withdrawn_stores"]:
        check.model.cover("store.withdrawn_full")
    return problems


def mark_problems(check, fill_list):
    """A checkpoint asked for by the mark: the halt request rises within
    REQUEST_SLACK clocks of the grant of the 27th store since the last
    drain, and not before it."""
    problems = []
    rises = [rise for rise, _ in halt_windows(check)]
    for fill in fill_list:
        if len(fill["stores"]) < HIGH_WATER:
            problems.append(f"halt at {fill['halted']} with {len(fill['stores'])} stores granted, below the mark")
            continue
        mark = fill["stores"][HIGH_WATER - 1]
        rise = max((time for time in rises if time <= fill["halted"]), default=None)
        check.note(f"store {HIGH_WATER} granted at {mark}, halt request rose at {rise}")
        if rise is None or not mark < rise <= mark + REQUEST_SLACK:
            problems.append(f"store {HIGH_WATER} granted at {mark}, halt request rose at {rise}")
    return problems


async def started(dut, program, stores_after_halt=2, grant_percent=100, latency=1, interval=0):
    """The program started in the back-to-back mode, with responses from 1
    to `latency` clocks after the grant (None for L)."""
    bench = LockstepBench(dut)
    bench.set_back_to_back()
    bench.set_stores_after_halt(stores_after_halt)
    for port in ("instr", "data"):
        bench.set_backpressure(port, grant_percent=grant_percent, latency=(1, latency or bench.latency))
    check = BlockCheck(bench, dut._log)
    before = bench.data_waits(0)
    await check.start(program, interval=interval)
    return bench, check, before


@cocotb.test()
async def store_runs_to_mark(dut):
    """Runs of 36 back-to-back stores, each past the mark, with 0, 1 and 2
    stores allowed after a halt request. Every fill asks for its checkpoint
    at the 27th store and holds at most 32 entries."""
    problems = []
    covered = set()
    for stores_after_halt in (0, 1, 2):
        program = store_runs(5)
        expected = run_program(program)
        bench, check, before = await started(dut, program, stores_after_halt)
        await check.finish_program()
        check.problems += buffer_problems(check, before, stores_after_halt)
        check.problems += mark_problems(check, fills(check)[:-1])
        check.expect_rollbacks([])
        peak = max(len(fill["stores"]) for fill in fills(check))
        check.note(f"{stores_after_halt} stores after a halt request: at most {peak} entries")
        covered |= set(check.model.covers)
        try:
            await check.conclude(expected, covers=["checkpoint"])
        except AssertionError as error:
            problems.append(f"{stores_after_halt} stores after a halt request: {error}")
    dut._log.info(f"cover {' '.join(sorted(covered))}")
    if problems:
        raise AssertionError("\n".join(problems))


@cocotb.test()
async def loads_behind_stores(dut):
    """Back-to-back stores with a load of the word just stored behind every
    fourth one, issued before the store is answered, so each load is
    forwarded from the buffer across fills."""
    program = store_runs(4, loads=True)
    expected = run_program(program)
    bench, check, before = await started(dut, program)
    await check.finish_program()
    check.problems += buffer_problems(check, before)
    check.expect_rollbacks([])
    records = check.records("data_a")
    loads = [record for record in records if not record.write]
    behind = []
    for load in loads:
        ahead = max((record for record in records if record.write and record.grant < load.first),
                    key=lambda record: record.grant, default=None)
        if ahead and (ahead.response is None or ahead.response >= load.first):
            behind.append(load)
    check.note(f"{len(behind)} of {len(loads)} loads presented before the store ahead of them was answered")
    if behind:
        check.model.cover("load.behind_store")
    await check.conclude(expected, covers=["load.behind_store"])


@cocotb.test()
async def device_load_meets_checkpoint(dut):
    """A device load right behind back-to-back stores finds them buffered:
    it stays ungranted, the checkpoint it asks for makes the core withdraw
    it, and it is issued once after the drain. The second load comes right
    after a run that reaches the mark, so it meets the mark's checkpoint."""
    asm = prologue()
    store_run(asm, 5)
    asm.load("lw", 22, DEVICE, 8)
    asm.op("add", 23, 22, 22)
    store_run(asm, HIGH_WATER, first=0x100)
    asm.load("lw", 24, DEVICE, 12)
    asm.store("sw", 24, BASE, 0x200)
    asm.stop()
    program = program_from(asm)
    expected = run_program(program)
    bench, check, before = await started(dut, program)
    await check.finish_program()
    check.problems += buffer_problems(check, before)
    check.expect_rollbacks([])

    loads = [record for record in check.records("data_a") if record.address & DEVICE_BASE and not record.write]
    writes = [record for record in check.records("data_sys") if record.write]
    for load, ahead in zip(loads, (5, 5 + HIGH_WATER)):
        drained = len([record for record in writes if record.grant < load.grant])
        check.note(f"device load at {load.address:#010x} presented at {load.first}, granted at {load.grant}, "
                   f"{drained} stores drained before it")
        check.fail_unless(drained == ahead, f"device load granted at {load.grant} after {drained} drained "
                                            f"stores, {ahead} come before it")
        check.fail_unless(load.grant - load.first >= bench.stagger + 2,
                          f"device load granted {load.grant - load.first} clocks after it was presented")
    check.fail_unless(len(loads) == 2, f"{len(loads)} device loads granted, expected 2")
    withdrawn = waits_since(bench, before)["withdrawn_loads"]
    check.fail_unless(withdrawn >= 2, f"{withdrawn} loads withdrawn at a halt request, expected both device loads")
    if withdrawn >= 2:
        check.model.cover("device.load_withdrawn")
    await check.conclude(expected, covers=["device.load_withdrawn"])


@cocotb.test()
async def mark_under_backpressure(dut):
    """Store runs with loads behind them, grants in 40 % of clocks and
    latencies of 1 to L on both system ports: the mark's checkpoints drain
    at most 32 stores each and nothing deadlocks."""
    program = store_runs(6, loads=True)
    expected = run_program(program)
    bench, check, before = await started(dut, program, grant_percent=40, latency=None)
    await check.finish_program(clocks=100_000)
    check.problems += buffer_problems(check, before)
    marked = fills(check)[:-1]
    check.fail_unless(len(marked) >= 4, f"{len(marked)} checkpoints before the final one")
    check.problems += mark_problems(check, marked)
    check.expect_rollbacks([])
    await check.conclude(expected, covers=["checkpoint"])


@cocotb.test()
async def random_programs(dut):
    """Random programs in the back-to-back mode with grants in 60 % of
    clocks and latencies of 1 to 4, ending with the instruction-set model's
    memory, state and device accesses."""
    for seed in SEEDS:
        program = random_program(seed, blocks=80)
        expected = run_program(program)
        bench, check, before = await started(dut, program, grant_percent=60, latency=4, interval=1000)
        check.watch_log()
        await check.finish_program()
        check.problems += buffer_problems(check, before, merging=True)
        check.expect_rollbacks([])
        await check.conclude(expected)


@cocotb.test()
async def alert_at_each_drain_clock(dut):
    """An alert of core A in every clock from 3 clocks before the first
    drain write of a fill past the mark to its commit, with write responses
    2 clocks after their grants. A drain that has started commits first,
    and every rollback ends within RESET_HOLD + StateWords + Stagger + n + H
    + 2L + 32 clocks of the alert, n being the stores drained."""
    program = store_runs(2)
    expected = run_program(program)
    bench, check, _ = await started(dut, program, latency=DRAIN_LATENCY)
    await check.finish_program()
    halted, release = check.halts()[0]
    writes = [record.grant for record in check.records("data_sys") if record.write and halted <= record.grant]
    first = writes[0] - check.enabled_at
    last = release - check.enabled_at
    stores = len([time for time in writes if time <= release])
    dut._log.info(f"first fill: {stores} stores drained from ENABLE + {first}, released at ENABLE + {last}")

    problems = []
    for offset in range(first - 3, last + 1):
        bench, check, _ = await started(dut, program, latency=DRAIN_LATENCY)
        hold = await bench.read(RESET_HOLD)
        alert = check.enabled_at + offset
        bench.arm_fault(FAULT_ALERT, 0, at=alert - 1)
        await check.finish_program()
        check.expect_rollbacks([dict(cause=ALERT_A)])
        for entry in check.rollbacks()[:1]:
            back = next((edge.time for edge in check.edges(0) if edge.kind == "halt_req_fall"
                         and edge.time > entry.time), None)
            drained = 0 if entry.abandoned else stores
            budget = rollback_budget(hold, bench.state_words, bench.stagger, drained, bench.halt_bound,
                                     DRAIN_LATENCY)
            check.note(f"alert at ENABLE + {offset}: {entry}, halt released {back - alert if back else None} "
                       f"clocks after it, bound {budget}")
            if back is None or back - alert > budget:
                check.fail(f"rollback from an alert at ENABLE + {offset} released at {back}, bound {budget}")
            if entry.abandoned and offset >= first:
                check.fail(f"alert at ENABLE + {offset} after the first drain write abandoned the checkpoint")
            if not entry.abandoned:
                check.model.cover("rollback.after_drain")
        try:
            await check.conclude(expected, covers=["rollback.cause.ALERT_A"])
        except AssertionError as error:
            problems.append(f"alert at ENABLE + {offset}: {error}")
    if problems:
        raise AssertionError("\n".join(problems[:20]))
