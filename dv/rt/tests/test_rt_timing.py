import cocotb

from rt_bench import open_bench
from rt_buffers import SINGLE, Config
from rt_bus import cmd, data

ADDRESS = 26
PEER = 4
GAP = 2500
DELAYS = [320, 321, 383, 384, 449, 512, 600, 703, 767, 768]


def forms(rng):
    """(name, words, peer answer) of every command form that gets a reply."""
    return [
        ("receive 1", [cmd(ADDRESS, 0, 1, 1), data(rng.randrange(0x10000))], None),
        ("receive 32", [cmd(ADDRESS, 0, 1, 0)] + [data(rng.randrange(0x10000)) for _ in range(32)], None),
        ("transmit 3", [cmd(ADDRESS, 1, 2, 3)], None),
        ("mode without data", [cmd(ADDRESS, 1, 0, 2)], None),
        ("mode with data to RT", [cmd(ADDRESS, 0, 0, 17), data(rng.randrange(0x10000))], None),
        ("mode with data from RT", [cmd(ADDRESS, 1, 31, 19)], None),
        ("illegal transmit", [cmd(ADDRESS, 1, 0, 17)], None),
        ("RT-RT receive", [cmd(ADDRESS, 0, 1, 2), cmd(PEER, 1, 5, 2)], 2),
    ]


@cocotb.test()
async def response_time_sweep(dut):
    """R - P against RESP_DELAY from 320 to 768 for every command form that
    gets a reply, on both buses."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await bench.descriptor(0, 1, Config(SINGLE, buffer0=0x300))
    await bench.descriptor(1, 2, Config(SINGLE, buffer0=0x340))
    await bench.write_words(0x300, [0] * 32)
    await bench.write_words(0x340, [rng.randrange(0x10000) for _ in range(4)])
    delays = DELAYS + [rng.randrange(320, 769) for _ in range(2)]
    for delay in delays:
        await bench.set_resp_delay(delay)
        s = bench.soon()
        for k, (name, words, answer) in enumerate(forms(rng)):
            bus = (k + delay) % 2
            bench.send(bench.bc.send(bus, words, s))
            end = s + 1280 * len(words)
            if answer is not None:
                p2 = s + 1280 + 1152
                bench.send(bench.peer.answer(bus, p2 + rng.randrange(320, 769), PEER,
                                             [rng.randrange(0x10000) for _ in range(answer)]))
                end += 768 + 1280 * (answer + 1)
            s = end + delay + 1280 * 33 if name == "transmit 3" else end + delay + 1280 * 2 + GAP
        await bench.check_round()
    times = bench.response_times
    worst = max(abs(response - delay) for delay, response in times) if times else None
    dut._log.info(f"RESULT response time: {len(times)} replies over RESP_DELAY {min(delays)} to {max(delays)}, "
                  f"worst deviation {worst} clocks (target: within one clock)")
    bench.checker.expect(len(times) == len(delays) * len(forms(rng)), f"{len(times)} replies measured")
    bench.finish()
