import cocotb

from rt_bench import open_bench
from rt_buffers import PING_PONG, SINGLE, Config
from rt_bus import cmd, data

ADDRESS = 11
DELIVERY = 1200


async def prepare(bench):
    rng = bench.random
    await bench.descriptor(0, 2, Config(PING_PONG, log_success=True, buffer0=0x300, buffer1=0x320))
    await bench.descriptor(0, 4, Config(SINGLE, log_success=True, buffer0=0x340))
    await bench.descriptor(1, 3, Config(SINGLE, log_success=True, buffer0=0x360))
    await bench.descriptor(1, 6, Config(SINGLE, log_success=True, buffer0=0x380))
    await bench.write_words(0x300, [0] * 0x60)
    await bench.write_words(0x360, [rng.randrange(0x10000) for _ in range(0x40)])
    bench.touched |= {(0, 2), (0, 4), (1, 3), (1, 6)}


@cocotb.test()
async def commands_on_both_buses_clocks_apart(dut):
    """Commands for this RT on both buses delivered 1 to 8 clocks apart, each
    bus first in turn: the earlier ends as SUPERSEDED and the later is
    served on its own bus."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    for first in (0, 1):
        for apart in (1, 2, 3, 4, 6, 8):
            s = bench.soon()
            bench.send(bench.bc.send(first, [cmd(ADDRESS, 1, 3, 2)], s))
            bench.send(bench.bc.send(1 - first, [cmd(ADDRESS, 1, 6, 3)], s + apart))
            ends = await bench.check_round()
            bench.expect_outcomes(ends, ["SUPERSEDED", "OK"], f"bus {first} first, {apart} clocks apart")
    bench.finish()


@cocotb.test()
async def end_on_a_shut_down_bus(dut):
    """A message on a shut-down bus ends when its reply would have ended: a
    command on the other bus before that end supersedes it, one after it
    finds it ended as SHUTDOWN."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    for before in (1000, -300):
        for words, reply in (([cmd(ADDRESS, 1, 6, 4)], 5), ([cmd(ADDRESS, 0, 4, 2), data(1), data(2)], 1)):
            bench.play([(0, [cmd(ADDRESS, 1, 0, 4)])])
            await bench.check_round()
            s = bench.soon()
            bench.send(bench.bc.send(1, words, s))
            end = s + 1280 * (len(words) - 1) + 1152 + 384 - 96 + 1280 * reply
            bench.send(bench.bc.send(0, [cmd(ADDRESS, 1, 0, 2)], end - before - DELIVERY))
            ends = await bench.check_round()
            outcome = "SUPERSEDED" if before > 0 else "SHUTDOWN"
            bench.expect_outcomes(ends, [outcome, "OK"], f"command {before} clocks before the end of {len(words)} words")
            bench.play([(0, [cmd(ADDRESS, 1, 0, 5)])])
            await bench.check_round()
    bench.finish()


@cocotb.test()
async def superseded_before_its_start_is_sent(dut):
    """A receive on bus A superseded by a receive on bus B, which a transmit
    on bus A supersedes 1 to 12 clocks later, while the host reads the RAM
    back to back: B moves no data, the transmit is served, and the next
    receive to B's subaddress is stored normally."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    rng = bench.random
    for apart in range(1, 13):
        s = bench.soon()
        third = s + 1280 * 4
        line_a = ([cmd(ADDRESS, 0, 2, 8)] + [data(rng.randrange(0x10000)) for _ in range(3)]
                  + [cmd(ADDRESS, 1, 3, 2)])
        bench.send(bench.bc.send(0, line_a, s))
        # a decoder hands over the last word of a transmission 64 clocks
        # earlier than a word that another word follows, and the third is
        # the last word on its line while B's command has its data behind it
        line_b = [cmd(ADDRESS, 0, 4, 4)] + [data(rng.randrange(0x10000)) for _ in range(4)]
        bench.send(bench.bc.send(1, line_b, third - 64 - apart))
        reading = True

        async def reads():
            while reading:
                await bench.ram_read32(0x360)

        reader = cocotb.start_soon(reads())
        await bench.sleep(third + DELIVERY + 200 - bench.now())
        reading = False
        await reader
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["SUPERSEDED", "SUPERSEDED", "OK"], f"{apart} clocks apart")
        bench.play([(1, [cmd(ADDRESS, 0, 4, 4)] + [data(rng.randrange(0x10000)) for _ in range(4)])])
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["OK"], f"the next receive to B's subaddress, {apart} clocks apart")
        await bench.check_words(0x340, 8, "B's buffer")
    bench.finish()
