import cocotb

from rt_bench import open_bench
from rt_buffers import SINGLE, Config
from rt_bus import cmd

ADDRESS = 9
RESP_DELAY = 320


@cocotb.test()
async def broadcast_receive_superseded_before_its_transmit_command(dut):
    """A broadcast receive on bus A is superseded by a mode code on bus B,
    whose reply is cut by a transmit command for this RT that follows the
    receive contiguously on bus A; the transmit is served, and the block's
    own assertions must hold after its end."""
    bench = await open_bench(dut, ADDRESS, resp_delay=RESP_DELAY)
    await bench.descriptor(1, 4, Config(SINGLE, log_success=True, buffer0=0x300))
    await bench.write_words(0x300, [0x1000 + k for k in range(32)])
    bench.touched.add((1, 4))
    for after in (337, 200, 900):
        s = bench.soon()
        bench.send(bench.bc.send(0, [cmd(31, 0, 7, 8), cmd(ADDRESS, 1, 4, 8)], s))
        bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 31, 6)], s + after))
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["SUPERSEDED", "SUPERSEDED", "OK"], f"mode code {after} clocks after")
        bench.play([(0, [cmd(ADDRESS, 1, 0, 2)])])
        await bench.check_round()
    bench.finish()


@cocotb.test()
async def activity_just_after_a_transmit_command(dut):
    """Line activity that forms no sync after a transmit command word: 8
    clocks after the word's end (P + 40) it falls in the quarter bit, so the
    word is ignored; 40 clocks after (P + 72) the hold is released before
    the reply start and the reply is on time."""
    bench = await open_bench(dut, 18)
    await bench.descriptor(1, 9, Config(SINGLE, log_success=True, buffer0=0x300))
    await bench.write_words(0x300, [0x3000 + k for k in range(32)])
    bench.touched.add((1, 9))
    for after, outcomes in ((40, []), (72, ["OK"])):
        for kind in ("noise", "level"):
            for bus in (0, 1):
                s = bench.soon()
                bench.send(bench.bc.send(bus, [cmd(18, 1, 9, 3)], s))
                p = s + 1152
                if kind == "noise":
                    bench.send(bench.junk.noise(bus, p + after, 34))
                else:
                    bench.send(bench.junk.glitch(bus, p + after, 34))
                ends = await bench.check_round()
                bench.expect_outcomes(ends, outcomes, f"{kind} at P + {after} on bus {bus}")
    bench.finish()
