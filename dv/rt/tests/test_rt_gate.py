import cocotb

from rt_bench import open_bench
from rt_buffers import SINGLE, Config

ADDRESS = 5
RECEIVE_BUFFER = 0x300
TRANSMIT_BUFFER = 0x340
WORDS = 4


@cocotb.test()
async def receive_then_transmit(dut):
    """A logged 4-word receive on bus A and a logged 4-word transmit on bus
    B, from a block that started from X; replies, stored words, log,
    counters and state rows against the model."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random

    await bench.descriptor(0, 3, Config(SINGLE, log_success=True, buffer0=RECEIVE_BUFFER))
    await bench.write_words(RECEIVE_BUFFER, [0xDEAD] * WORDS)
    bench.touched.add((0, 3))
    await bench.descriptor(1, 4, Config(SINGLE, log_success=True, buffer0=TRANSMIT_BUFFER))
    await bench.write_words(TRANSMIT_BUFFER, [rng.randrange(0x10000) for _ in range(WORDS)])
    bench.touched.add((1, 4))

    s = bench.soon()
    bench.send(bench.bc.receive(0, s, ADDRESS, 3, [rng.randrange(0x10000) for _ in range(WORDS)]))
    bench.expect_outcomes(await bench.check_round(), ["OK"], "receive on bus A")
    await bench.check_words(RECEIVE_BUFFER, WORDS)

    s = bench.soon()
    bench.send(bench.bc.transmit(1, s, ADDRESS, 4, WORDS))
    bench.expect_outcomes(await bench.check_round(), ["OK"], "transmit on bus B")
    bench.finish()
