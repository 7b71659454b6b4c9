import os

import cocotb

from rt_bench import open_bench
from rt_buffers import CIRCULAR, Config
from rt_bus import cmd, data

ADDRESS = 2
JITTER_PS = 120_000
PATTERNS = [None, "late", "early", "alternating", "runs", "random_sign"]
MESSAGES = int(os.environ.get("RT_JITTER_MESSAGES", "36"))


@cocotb.test()
async def jitter_receive(dut):
    """Receive messages of 32 words with every zero crossing moved by up to
    120 ns, at random or in patterns, on both buses: every word must be
    taken and stored."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await bench.descriptor(0, 1, Config(CIRCULAR, buffer0=0x400, ring_log2=10))
    bench.touched.add((0, 1))
    # the tag moves with the mid-sync crossing of the command, so only the
    # pointer, wrap and message counts are compared
    bench.state_mask = 0xFFFFFFFF
    words = 0
    for first in range(0, MESSAGES, 6):
        s = bench.soon()
        for k in range(first, min(first + 6, MESSAGES)):
            values = [rng.randrange(0x10000) for _ in range(32)]
            pattern = PATTERNS[k % len(PATTERNS)]
            line = [cmd(ADDRESS, 0, 1, 0)] + [data(v) for v in values]
            bench.send(bench.bc.send(k % 2, line, s, jitter_ps=JITTER_PS, pattern=pattern))
            s += 1280 * 35 + 3000
            words += 33
        ends = await bench.check_round(exact=False)
        bench.expect_outcomes(ends, ["OK"] * len(ends), "jittered messages")
    await bench.check_words(0x400, 1024, "ring")
    errors = len(bench.checker.failures)
    dut._log.info(f"RESULT jitter: {words} words received with every crossing moved by up to 120 ns, "
                  f"{errors} mismatches (target: zero word errors)")
    bench.finish()
