import cocotb

from ls_bench import LockstepBench
from ls_iss import run_program
from ls_model import BlockCheck
from ls_programs import DATA_BASE, Assembler, program_from, random_program

SEEDS = (41, 42)


async def run_with(dut, program, grant_percent, latency, errors=()):
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    for port in ("instr", "data"):
        bench.set_backpressure(port, grant_percent=grant_percent, latency=latency(bench))
    bench.set_errors(list(errors))
    expected = run_program(program, error_data=errors)
    await check.start(program, interval=1000)
    check.watch_log()
    await check.finish_program()
    return check, expected


def waits(check, port):
    records = check.records(port)
    delays = [record.grant - record.first for record in records]
    latencies = [record.response - record.grant for record in records if record.response is not None]
    check.note(f"{port}: {len(records)} requests, grant delay up to {max(delays, default=0)}, "
               f"latency {min(latencies, default=0)} to {max(latencies, default=0)}")
    return max(delays, default=0), max(latencies, default=0)


@cocotb.test()
async def backpressure(dut):
    """Random programs with grants in 40 % of clocks and latencies from 1 to
    L on both system ports."""
    for seed in SEEDS:
        check, expected = await run_with(dut, random_program(seed, blocks=80), 40, lambda bench: (1, bench.latency))
        for port in ("fetch_sys", "data_sys"):
            delay, _ = waits(check, port)
            if delay:
                check.model.cover("port.grant_delay")
        await check.conclude(expected, covers=["port.grant_delay"])


@cocotb.test()
async def slow_responses(dut):
    """Every response of both system ports comes L clocks after its grant."""
    for seed in SEEDS:
        check, expected = await run_with(dut, random_program(seed, blocks=80), 100,
                                         lambda bench: (bench.latency, bench.latency))
        for port in ("fetch_sys", "data_sys"):
            _, latency = waits(check, port)
            if latency != check.bench.latency:
                check.fail(f"{port} latency up to {latency}, the system was set to {check.bench.latency}")
        check.model.cover("port.latency_max")
        await check.conclude(expected)


@cocotb.test()
async def load_errors(dut):
    """Loads answered with err reach the core as errors, with slow grants."""
    errors = (DATA_BASE + 0x10, DATA_BASE + 0x24)
    asm = Assembler()
    asm.li(5, DATA_BASE)
    asm.li(10, 0x1234_5678)
    asm.store("sw", 10, 5, 0x14)
    for offset in (0x10, 0x14, 0x24, 0x27, 0x14, 0x12):
        asm.load("lw" if offset % 4 == 0 else "lb", 11, 5, offset)
        asm.op("add", 12, 12, 11)
    asm.stop()
    program = program_from(asm, {DATA_BASE + 4 * k: 0x0101_0101 * k for k in range(16)})
    check, expected = await run_with(dut, program, 70, lambda bench: (1, 3), errors)
    seen = [record for record in check.records("data_a") if record.error and not record.write]
    check.note(f"{len(seen)} loads answered with err")
    if seen:
        check.model.cover("load.error")
    await check.conclude(expected, covers=["load.error"])
