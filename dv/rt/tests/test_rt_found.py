import cocotb

from rt_bench import open_bench
from rt_buffers import CIRCULAR, SINGLE, Config
from rt_bus import cmd, data
from rt_regs import REGS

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


@cocotb.test()
async def host_write_just_after_the_rtrt_decision_point(dut):
    """An RT-RT receive whose transmitting RT stays silent ends as NO_STATUS
    at Q; a counter clear or an ENABLE clear answered 300 clocks later meets
    the ended message, so the error is cleared or stands as NO_STATUS."""
    bench = await open_bench(dut, ADDRESS, resp_delay=RESP_DELAY)
    await bench.set_rtrt_timeout(1000)
    await bench.descriptor(0, 3, Config(SINGLE, log_success=True, buffer0=0x300))
    bench.touched.add((0, 3))
    model = bench.model
    for action in ("counters", "enable"):
        s = bench.soon()
        bench.send(bench.bc.rt_rt(0, s, ADDRESS, 12, 3, 5, 4))
        q = s + 1280 + 1152 + 1000
        await bench.sleep(q + 300 - bench.now())
        if action == "counters":
            await bench.write(REGS.RegCommand, 1)
            bench.host_action(model.clear_counters, True)
        else:
            await bench.write(REGS.RegCtrl, 0)
            answered = bench.now()
            bench.host_action(lambda: model.set_ctrl(0, time=answered), True)
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["NO_STATUS"], f"{action} at Q + 300")
        if action == "enable":
            await bench.set_ctrl(True, True)
    bench.finish()


@cocotb.test()
async def failed_receive_on_a_shrunk_ring(dut):
    """Two receives leave a 32-word ring's pointer at 26; the ring is then
    rewritten to 4 words. A receive that ends in a data error leaves the
    stored pointer at 26, and a valid one advances it from 26 mod 4."""
    bench = await open_bench(dut, ADDRESS, resp_delay=RESP_DELAY)
    bench.touched.add((0, 6))
    await bench.write_words(0x320, [0] * 32)
    await bench.descriptor(0, 6, Config(CIRCULAR, log_success=True, buffer0=0x320, ring_log2=5))
    for count in (16, 10):
        bench.play([(0, [cmd(ADDRESS, 0, 6, count)] + [data(0x100 * count + k) for k in range(count)])])
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["OK"], f"receive of {count} words")
    await bench.descriptor(0, 6, Config(CIRCULAR, log_success=True, buffer0=0x320, ring_log2=2))
    words = [data(0x600 + k, parity_error=k == 8) for k in range(9)]
    bench.play([(0, [cmd(ADDRESS, 0, 6, 9)] + words)])
    ends = await bench.check_round()
    bench.expect_outcomes(ends, ["DATA_ERROR"], "receive with a parity error on the shrunk ring")
    bench.play([(0, [cmd(ADDRESS, 0, 6, 4)] + [data(0x700 + k) for k in range(4)])])
    ends = await bench.check_round()
    bench.expect_outcomes(ends, ["OK"], "receive of 4 words on the shrunk ring")
    await bench.check_words(0x320, 32, "ring")
    bench.finish()
