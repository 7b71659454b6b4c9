import cocotb

from ls_bench import FAULT_ALERT, FAULT_FLIP, FAULT_NO_HALT, FAULT_OUTPUT, FAULT_STATE_READ, LockstepBench
from ls_iss import PC_WORD, run_program
from ls_model import (ALERT_A, ALERT_B, COMMAND, COMMAND_CHECKPOINT, MAX_ROLLBACKS, MISMATCH, RESET_HOLD,
                      BlockCheck)
from ls_programs import DATA_BASE, Assembler, program_from

BASE = 5
COUNTER = 7
# clocks after a rollback's halt release in which a second rollback from the same fault would have started
SETTLE = 80


def busy_loop(iterations=60):
    """A loop of loads, stores and ALU work, long enough for a checkpoint
    and two faults with their rollbacks, and short enough that the log
    never fills."""
    asm = Assembler()
    asm.li(BASE, DATA_BASE)
    for register in range(10, 14):
        asm.li(register, 0x0105_0709 * register)
    asm.li(COUNTER, iterations)
    asm.label("loop")
    asm.load("lw", 20, BASE, 0)
    asm.op("add", 21, 21, 20)
    asm.store("sw", 21, BASE, 4)
    asm.op("xor", 22, 22, 21)
    asm.store("sw", 22, BASE, 8)
    asm.op_imm("addi", 20, 20, 3)
    asm.store("sw", 20, BASE, 0)
    asm.op_imm("addi", COUNTER, COUNTER, -1)
    asm.branch("bne", COUNTER, 0, "loop")
    asm.stop()
    return program_from(asm, {DATA_BASE + 4 * k: 0x1111_0000 + k for k in range(4)})


async def one_rollback_each(dut, arm, cause, checkpoint=False):
    """A fault armed by arm(bench, core, clock) on core A, then on core B,
    with RESET_HOLD 1 at this build's Stagger. Each must give exactly one
    rollback with `cause`, or with its core's cause when a pair is given,
    and the run must end with the fault-free memory and state. With
    checkpoint, the host asks for a checkpoint right after the fault is
    armed."""
    program = busy_loop()
    expected = run_program(program)
    bench = LockstepBench(dut)
    check = BlockCheck(bench, dut._log)
    await check.start(program)
    await check.write(RESET_HOLD, 1)
    await check.write(MAX_ROLLBACKS, 20)
    await bench.wait_clocks(100)
    check.fail_unless(await check.checkpoint(), "the host checkpoint before the faults did not commit")
    await bench.wait_clocks(20)

    causes = cause if isinstance(cause, tuple) else (cause, cause)
    for core in (0, 1):
        seen = len(check.rollbacks())
        arm(bench, core, bench.now() + 10)
        if checkpoint:
            await bench.wait_clocks(12)
            await check.write(COMMAND, COMMAND_CHECKPOINT)
        await bench.wait_rollback()
        await bench.wait_halt_release()
        await bench.wait_clocks(SETTLE)
        await check.read_log()
        caused = check.rollbacks()[seen:]
        check.note(f"core {core} fault: {[str(entry) for entry in caused]}")
        check.fail_unless(len(caused) == 1, f"core {core} fault gave {len(caused)} rollbacks at Stagger "
                                            f"{bench.stagger}")
    await check.finish_program()
    check.expect_rollbacks([dict(cause=causes[core]) for core in (0, 1)])
    check.model.cover(f"stagger.{bench.stagger}")
    await check.conclude(expected, covers=[f"stagger.{bench.stagger}"])


@cocotb.test()
async def register_flip(dut):
    """Bit 4 of the program counter inverted."""
    def arm(bench, core, clock):
        bench.arm_fault(FAULT_FLIP, core, at=clock, word=PC_WORD, bit=4)

    await one_rollback_each(dut, arm, MISMATCH)


@cocotb.test()
async def output_corruption(dut):
    """One data address bit inverted for one clock."""
    def arm(bench, core, clock):
        bench.arm_fault(FAULT_OUTPUT, core, at=clock, field="data_addr", mask=1 << 9)

    await one_rollback_each(dut, arm, MISMATCH)


@cocotb.test()
async def state_read_corruption(dut):
    """A register word read with one bit inverted in a host checkpoint."""
    def arm(bench, core, clock):
        bench.arm_fault(FAULT_STATE_READ, core, word=21, mask=1 << 14)

    await one_rollback_each(dut, arm, MISMATCH, checkpoint=True)


@cocotb.test()
async def alert(dut):
    """An alert of the core."""
    def arm(bench, core, clock):
        bench.arm_fault(FAULT_ALERT, core, at=clock)

    await one_rollback_each(dut, arm, (ALERT_A, ALERT_B))


@cocotb.test()
async def never_halts(dut):
    """The core ignores the halt request of a host checkpoint, so the cores
    differ once the other one halts."""
    def arm(bench, core, clock):
        bench.arm_fault(FAULT_NO_HALT, core, at=clock)

    await one_rollback_each(dut, arm, MISMATCH, checkpoint=True)
