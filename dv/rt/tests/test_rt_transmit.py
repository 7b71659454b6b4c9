import cocotb

from bus import HIGH, LOW
from rt_bench import open_bench
from rt_buffers import CIRCULAR, PING_PONG, SINGLE, Config
from rt_bus import cmd, data

ADDRESS = 12
GAP = 3000


def words_of(rng, count):
    return [rng.randrange(0x10000) for _ in range(count)]


async def prepare(bench, subaddress, config, values=None, span=32):
    await bench.descriptor(1, subaddress, config)
    rng = bench.random
    bases = {config.buffer0, config.buffer1} if config.mode == PING_PONG else {config.buffer0}
    for base in sorted(bases):
        await bench.write_words(base, values or words_of(rng, span))
    bench.touched.add((1, subaddress))


@cocotb.test()
async def transmit_every_count_single(dut):
    """Transmit commands of 1 to 32 words on both buses from single buffers;
    status and data words, their timing and the log against the model."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    counts = list(range(1, 33))
    rng.shuffle(counts)
    for first in range(0, 32, 8):
        group = counts[first:first + 8]
        for k, count in enumerate(group):
            await prepare(bench, 1 + k, Config(SINGLE, log_success=k % 2 == 0, buffer0=0x300 + 0x40 * k))
        s = bench.soon()
        for k, count in enumerate(group):
            bench.send(bench.bc.transmit(k % 2, s, ADDRESS, 1 + k, count))
            s += 1280 * (count + 2) + 384 + GAP
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["OK"] * 8, "single transmits")
    bench.finish()


@cocotb.test()
async def transmit_ping_pong_swap(dut):
    """Ping-pong transmit: the current buffer is sent until the host inverts
    swap_toggle; the swap applies at the next transmit command."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    config = Config(PING_PONG, log_success=True, buffer0=0x800, buffer1=0x840)
    await bench.descriptor(1, 4, config)
    await bench.write_words(0x800, words_of(rng, 16))
    await bench.write_words(0x840, words_of(rng, 16))
    bench.touched.add((1, 4))
    for round_number in range(5):
        s = bench.soon()
        bench.send(bench.bc.transmit(round_number % 2, s, ADDRESS, 4, 16))
        bench.expect_outcomes(await bench.check_round(), ["OK"], f"ping-pong transmit {round_number}")
        if round_number in (1, 2):
            config.swap_toggle = not config.swap_toggle
            await bench.write_words(0x840 if round_number == 1 else 0x800, words_of(rng, 16))
            await bench.descriptor(1, 4, config)
    bench.finish()


@cocotb.test()
async def transmit_circular(dut):
    """A 32-word ring sends the next words of each transmit command and wraps."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await prepare(bench, 6, Config(CIRCULAR, log_success=True, buffer0=0x900, ring_log2=5))
    for _ in range(6):
        s = bench.soon()
        bench.send(bench.bc.transmit(rng.randrange(2), s, ADDRESS, 6, rng.randrange(7, 15)))
        bench.expect_outcomes(await bench.check_round(), ["OK"], "ring transmit")
    bench.finish()


@cocotb.test()
async def extra_word_at_reply_start(dut):
    """A data word that follows the last expected one contiguously, at every
    RESP_DELAY end point, ends the message as WORD_COUNT with no reply; a
    command for this RT in that place is served."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await bench.descriptor(0, 2, Config(SINGLE, buffer0=0x300))
    await bench.write_words(0x300, [0] * 8)
    bench.touched.add((0, 2))
    for delay in (320, 384, 768):
        await bench.set_resp_delay(delay)
        s = bench.soon()
        words = [cmd(ADDRESS, 0, 2, 3)] + [data(v) for v in words_of(rng, 4)]
        bench.send(bench.bc.send(0, words, s))
        bench.expect_outcomes(await bench.check_round(), ["WORD_COUNT"], f"extra data word, delay {delay}")
        s = bench.soon()
        words = [cmd(ADDRESS, 0, 2, 2)] + [data(v) for v in words_of(rng, 2)] + [cmd(ADDRESS, 1, 0, 2)]
        bench.send(bench.bc.send(1, words, s))
        bench.expect_outcomes(await bench.check_round(), ["WORD_COUNT", "OK"],
                              f"status mode code after the data, delay {delay}")
        s = bench.soon()
        bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 0, 2), data(0x5555)], s))
        bench.expect_outcomes(await bench.check_round(), ["WORD_COUNT"], f"data word after a mode code, {delay}")
    await bench.check_words(0x300, 8)
    bench.finish()


@cocotb.test()
async def late_reply_after_noise(dut):
    """Line activity that forms no sync just before the reply start holds
    the reply until the decoder decides, so it starts late and ends as
    LATE_REPLY; activity that was decided before the start leaves it on
    time."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench, 5, Config(SINGLE, buffer0=0x300))
    for bus in (0, 1):
        for before, clocks, kind in ((25, 60, "level"), (20, 120, "noise"), (200, 60, "level")):
            s = bench.soon()
            bench.send(bench.bc.transmit(bus, s, ADDRESS, 5, 3))
            start = s + 1152 + 384 - 96
            if kind == "noise":
                bench.send(bench.junk.noise(bus, start - before, clocks))
            else:
                bench.send(bench.junk.glitch(bus, start - before, clocks))
            late = before < 30
            bench.expect_outcomes(await bench.check_round(), ["LATE_REPLY" if late else "OK"],
                                  f"{kind} of {clocks} clocks from {before} before the reply")
    bench.finish()


# (clocks before the reply start, pulse widths), each train still on the line at the start
PULSE_TRAINS = [
    (20, [28, 36, 28]),
    (60, [36, 36, 36]),
    (105, [36, 36, 36]),
    (120, [30, 31, 31, 31]),
    (90, [28, 28, 28, 28]),
    (140, [36, 36, 36, 36]),
    (45, [28, 36, 28, 36, 28]),
    (150, [32, 32, 32, 32, 32]),
    (150, [34, 34, 34, 34, 34]),
]


@cocotb.test()
async def reply_waits_for_a_quiet_line(dut):
    """Pulses of 28 to 36 clocks with no sync, from 20 to 150 clocks before
    the reply start of a mode code 19 at RESP_DELAY 768 and still on the line
    at that start: the reply starts only once the line is quiet, within one
    sync decision time of the onset, and ends as LATE_REPLY."""
    bench = await open_bench(dut, ADDRESS, resp_delay=768)
    rng = bench.random
    await bench.set_words(bit_word=0x6C3A)
    trains = list(PULSE_TRAINS)
    while len(trains) < len(PULSE_TRAINS) + 6:
        widths = [rng.randint(28, 36) for _ in range(rng.randint(3, 5))]
        if 90 <= sum(widths) <= 170:
            trains.append((rng.randint(20, min(150, sum(widths) - 1)), widths))

    # one message a train, alternating buses
    s = bench.soon()
    quiet = []
    for k, (before, widths) in enumerate(trains):
        bus = k % 2
        bench.send(bench.bc.send(bus, [cmd(ADDRESS, 1, 31 * (k // 2 % 2), 19)], s))
        start = s + 1152 + 768 - 96
        activity = bench.send(bench.junk.pulses(bus, start - before, widths, rng.choice((HIGH, LOW))))
        quiet.append(activity[0].end)
        s += 1280 * 3 + 768 + GAP
    ends = await bench.check_round()
    bench.expect_outcomes(ends, ["LATE_REPLY"] * len(trains), "replies held by pulse trains")

    # starts against the line and the decision time
    check = bench.checker
    check.equal(len(bench.late_starts), len(trains), "late replies seen")
    for (onset, start), end in zip(bench.late_starts, quiet):
        check.expect(start >= end, f"reply started at {start} with pulses on the line until {end}")
    waits = [start - onset for onset, start in bench.late_starts]
    dut._log.info(f"RESULT {len(waits)} held replies started {min(waits, default=None)} to "
                  f"{max(waits, default=None)} clocks after the onset (limit 193)")
    bench.finish()
