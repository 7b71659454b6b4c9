import cocotb

from rt_bench import open_bench
from rt_buffers import CIRCULAR, PING_PONG, SINGLE, Config
from rt_bus import cmd, data

ADDRESS = 5
GAP = 3000


def words_of(rng, count):
    return [rng.randrange(0x10000) for _ in range(count)]


async def prepare(bench, subaddress, config, span=64):
    await bench.descriptor(0, subaddress, config)
    bases = {config.buffer0, config.buffer1} if config.mode == PING_PONG else {config.buffer0}
    for base in sorted(bases):
        await bench.write_words(base, [0xDEAD] * span)
    bench.touched.add((0, subaddress))


@cocotb.test()
async def receive_every_count_single(dut):
    """Receive commands of 1 to 32 words on both buses into single buffers,
    every third logged, with the stored words, log, counters and state rows
    against the model."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    counts = list(range(1, 33))
    rng.shuffle(counts)
    for start in range(0, 32, 8):
        for k, count in enumerate(counts[start:start + 8]):
            subaddress = 1 + (start + k) % 30
            base = 0x300 + 0x40 * ((start + k) % 32)
            await prepare(bench, subaddress, Config(SINGLE, log_success=k % 3 == 0, buffer0=base))
        s = bench.soon(1000)
        for k, count in enumerate(counts[start:start + 8]):
            subaddress = 1 + (start + k) % 30
            bench.send(bench.bc.receive(k % 2, s, ADDRESS, subaddress, words_of(rng, count)))
            s += 1280 * (count + 1) + 384 + 1280 + GAP
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["OK"] * 8, "single receives")
        for k in range(8):
            await bench.check_words(0x300 + 0x40 * ((start + k) % 32), 32)
    bench.finish()


@cocotb.test()
async def receive_broadcast_then_status(dut):
    """A broadcast receive is stored with no reply and sets BCR, which the
    next transmit status word mode code shows, also when that command comes
    4 us after the broadcast with RESP_DELAY 768; a broadcast with
    broadcast disabled is ignored."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await prepare(bench, 7, Config(SINGLE, buffer0=0x400))
    s = bench.soon()
    bench.send(bench.bc.receive(0, s, 31, 7, words_of(rng, 4)))
    s += 1280 * 5 + 384 + GAP
    bench.send(bench.bc.mode(1, s, ADDRESS, 2))
    ends = await bench.check_round()
    bench.expect_outcomes(ends, ["OK", "OK"], "broadcast then status")
    await bench.check_words(0x400, 4)
    await bench.set_resp_delay(768)
    for bus in (0, 1):
        s = bench.soon()
        bench.send(bench.bc.receive(bus, s, 31, 7, words_of(rng, 2)))
        bench.send(bench.bc.mode(bus, s + 1280 * 3 + 256, ADDRESS, 2))
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["OK", "OK"], f"command 4 us after a broadcast on bus {bus}")
    await bench.set_ctrl(True, broadcast=False)
    s = bench.soon()
    bench.send(bench.bc.receive(1, s, 31, 7, words_of(rng, 3)))
    ends = await bench.check_round()
    bench.expect_outcomes(ends, [], "broadcast while disabled")
    bench.finish()


ERROR_CASES = [
    # name, data words, faults of one word (index, fault), expected outcome
    ("parity", 4, (2, {"parity_error": True}), "DATA_ERROR"),
    ("manchester", 4, (0, {"manchester_bit": 5}), "DATA_ERROR"),
    ("bit_count", 3, (2, {"bits": 15}), "DATA_ERROR"),
    ("command_sync_other_rt", 4, (1, "other_command"), "DATA_ERROR"),
    ("command_in_place_of_data", 4, (3, "own_command"), "WORD_COUNT"),
    ("short_count", 5, (None, "short"), "WORD_COUNT"),
    ("long_count", 5, (None, "long"), "WORD_COUNT"),
    ("gap_between_words", 6, (3, {"gap": 64}), "WORD_COUNT"),
    ("no_data_word", 3, (None, "none"), "WORD_COUNT"),
]


@cocotb.test()
async def receive_error_table(dut):
    """Each receive row of the error table on both buses, each message
    followed by a transmit status word mode code that shows ME."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await prepare(bench, 9, Config(SINGLE, buffer0=0x500))
    for bus in (0, 1):
        for name, count, (index, fault), outcome in ERROR_CASES:
            s = bench.soon()
            words = [cmd(ADDRESS, 0, 9, count)] + [data(v) for v in words_of(rng, count)]
            expected = [outcome]
            if fault == "short":
                words = words[:-1]
            elif fault == "none":
                words = words[:1]
            elif fault == "long":
                words.append(data(0x1234))
            elif fault == "other_command":
                words[1 + index] = cmd(ADDRESS ^ 3, 0, 2, 1)
            elif fault == "own_command":
                words[1 + index] = cmd(ADDRESS, 1, 0, 2)
                words = words[:2 + index]
                expected.append("OK")
            else:
                for key, value in fault.items():
                    setattr(words[1 + index], key, value)
            bench.send(bench.bc.send(bus, words, s))
            s += 1280 * (count + 2) + 400 + 1280 * 2 + GAP
            bench.send(bench.bc.mode(bus, s, ADDRESS, 2))
            expected.append("OK")
            ends = await bench.check_round()
            bench.expect_outcomes(ends, expected, f"{name} on bus {bus}")
            await bench.check_words(0x500, 32)
    bench.finish()


@cocotb.test()
async def receive_ignored_words(dut):
    """Command words that are not for this RT change nothing: bad parity,
    a data sync, another address, and a valid one after ENABLE is cleared."""
    bench = await open_bench(dut, ADDRESS)
    s = bench.soon()
    for word in (cmd(ADDRESS, 1, 0, 2, parity_error=True), cmd(ADDRESS, 1, 0, 2, manchester_bit=3),
                 data(cmd(ADDRESS, 1, 0, 2).data), cmd(ADDRESS ^ 1, 1, 0, 2),
                 cmd(ADDRESS, 1, 0, 2, sync_half=60)):
        bench.send(bench.bc.send(s % 2, [word], s))
        s += 4000
    ends = await bench.check_round()
    bench.expect_outcomes(ends, [], "ignored words")
    await bench.set_ctrl(False, True)
    s = bench.soon()
    bench.send(bench.bc.mode(0, s, ADDRESS, 2))
    ends = await bench.check_round()
    bench.expect_outcomes(ends, [], "command while disabled")
    bench.finish()


@cocotb.test()
async def receive_ping_pong_lock(dut):
    """Ping-pong receive: each valid end flips the buffers; while locked the
    current buffer holds, and a message that fails after writing part of
    the other buffer never becomes current at the unlock."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    config = Config(PING_PONG, log_success=True, buffer0=0x600, buffer1=0x640)
    await prepare(bench, 3, config)

    async def one(values, fault=None):
        s = bench.soon()
        words = [cmd(ADDRESS, 0, 3, len(values) & 31)] + [data(v) for v in values]
        if fault is not None:
            words[fault].parity_error = True
        bench.send(bench.bc.send(0, words, s))
        return await bench.check_round()

    bench.expect_outcomes(await one(words_of(rng, 8)), ["OK"], "first")
    bench.expect_outcomes(await one(words_of(rng, 8)), ["OK"], "second")
    await bench.set_lock(1 << 3)
    bench.expect_outcomes(await one(words_of(rng, 8)), ["OK"], "locked, valid")
    bench.expect_outcomes(await one(words_of(rng, 8), fault=4), ["DATA_ERROR"], "locked, torn")
    await bench.set_lock(0)
    bench.expect_outcomes(await one(words_of(rng, 6)), ["OK"], "after unlock")
    await bench.set_lock(1 << 3)
    bench.expect_outcomes(await one(words_of(rng, 5)), ["OK"], "locked again")
    await bench.set_lock(0)
    await bench.check_state()
    await bench.check_words(0x600, 8)
    await bench.check_words(0x640, 8)
    bench.finish()


@cocotb.test()
async def receive_circular_wraps(dut):
    """A 16-word ring receives messages of 5 to 12 words until it has wrapped
    more than twice; pointer, wrap count and the log's data addresses follow
    the model."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    config = Config(CIRCULAR, log_success=True, buffer0=0x713, ring_log2=4)
    await prepare(bench, 11, config, span=0)
    await bench.write_words(0x710, [0] * 16)
    total = 0
    while total < 40:
        count = rng.randrange(5, 13)
        s = bench.soon()
        bench.send(bench.bc.receive(rng.randrange(2), s, ADDRESS, 11, words_of(rng, count)))
        bench.expect_outcomes(await bench.check_round(), ["OK"], "ring message")
        total += count
    await bench.check_words(0x710, 16, "ring")
    bench.finish()
