import cocotb
from cocotb.triggers import ReadOnly, ValueChange

from bus import HIGH, LOW, PERIOD_PS, SYNC_HALF, segments_to_edges, word_segments
from rt_bench import find_scopes, open_bench
from rt_buffers import SINGLE, Config
from rt_bus import cmd, data
from rt_model import Activity, RxWord
from test_rt_supersede import decoder_of_bus

ADDRESS = 21
OTHER = 7
RESPONSE_LIMIT = 42_272
STUCK_CLOCKS = (80_000, 120_000)
RECEIVE_BUFFER = 0x300
TRANSMIT_BUFFER = 0x340


def send_then_stuck(source, bus, words, s, level, clocks, last_bits=None):
    """Words from s on, the last one cut after last_bits data bits when
    given, and then with no idle the line held at one level for a number
    of clocks. Returns the decoder's words and the stuck stretch."""
    segments = []
    records = []
    for k, word in enumerate(words):
        cut = last_bits if k == len(words) - 1 else None
        segments += word_segments(word.data, word.sync, parity_error=word.parity_error,
                                  manchester_error_bit=word.manchester_bit, cut=cut)
        records.append(RxWord(bus, s + 1280 * k, word.sync, word.data, word.valid and cut is None, source.name))
    sent = sum(clocks for _, clocks in segments)
    segments.append((level, clocks))
    start_ps = source.line_ps(s) - SYNC_HALF * PERIOD_PS
    timed = [(start_ps + offset * PERIOD_PS, value) for offset, value in segments_to_edges(segments)]
    source.tasks.append(cocotb.start_soon(source.drivers[bus].play(timed)))
    onset = s - SYNC_HALF
    return records + [Activity(bus, onset + sent, onset + sent + clocks)]


async def record(dut, signal, changes):
    while True:
        await ValueChange(signal)
        await ReadOnly()
        changes.append((int(dut.chip_time.value), int(signal.value)))


class BusAWatch:
    """hold_o and receiving_o of the decoder of bus A, and the starts of the
    block's transmissions on bus A."""

    def __init__(self, bench, decoder):
        self.bench = bench
        self.hold = []
        self.receiving = []
        self.starts = []
        cocotb.start_soon(record(bench.dut, decoder.hold_o, self.hold))
        cocotb.start_soon(record(bench.dut, decoder.receiving_o, self.receiving))
        bench.pins.monitors[0].listeners.append(
            lambda item: self.starts.append(bench.timebase.cycle(item.start_ps)))

    def clear(self):
        self.hold.clear()
        self.receiving.clear()
        self.starts.clear()

    def check(self, name, s, idle):
        """Receiving and the hold end at the limit after S of the stuck
        response's sync and stay low until the line goes idle."""
        check = self.bench.checker
        figures = []
        for what, changes in (("receiving", self.receiving), ("hold", self.hold)):
            falls = [cycle for cycle, value in changes if not value and s < cycle <= idle]
            rises = [cycle for cycle, value in changes if value and s + 100 < cycle <= idle + 19]
            fall = falls[0] if falls else None
            figures.append(f"{what} low from S + {None if fall is None else fall - s}")
            check.expect(fall is not None and abs(fall - s - RESPONSE_LIMIT) <= 1,
                         f"{name}: {what} fell at {fall}, S {s} + {RESPONSE_LIMIT} expected")
            check.expect(not rises and len(falls) <= 1,
                         f"{name}: {what} of bus A changed after the limit, before idle: "
                         f"{[(cycle - s, value) for cycle, value in changes if s < cycle <= idle + 19]}")
        sent = ", ".join(f"S + {start - s}" for start in self.starts if s < start <= idle) or "none"
        self.bench.dut._log.info(f"RESULT {name}: " + ", ".join(figures)
                                 + f", line idle at S + {idle - s} (limit S + {RESPONSE_LIMIT}), "
                                 + f"starts of the block on bus A before idle: {sent}")


async def open_stuck_bench(dut):
    bench = await open_bench(dut, ADDRESS)
    await bench.descriptor(0, 3, Config(SINGLE, log_success=True, buffer0=RECEIVE_BUFFER))
    await bench.descriptor(1, 4, Config(SINGLE, log_success=True, buffer0=TRANSMIT_BUFFER))
    await bench.write_words(RECEIVE_BUFFER, [0] * 32)
    await bench.write_words(TRANSMIT_BUFFER, [bench.random.randrange(0x10000) for _ in range(32)])
    bench.touched |= {(0, 3), (1, 4)}
    decoders = find_scopes(dut.u_dut, ("word_valid_o", "rx_p_i"))
    if len(decoders) != 2:
        raise AssertionError(f"expected two decoders below the block, found {[d._path for d in decoders]}")
    return bench, BusAWatch(bench, await decoder_of_bus(bench, decoders, 0))


def level_name(level):
    return "high" if level == HIGH else "low"


@cocotb.test()
async def other_sender_stuck_on_bus_a(dut):
    """Another sender's command sync and one data bit on bus A, then the line
    stuck high or low for 80,000 to 120,000 clocks, on an idle bus and
    between P and the reply start of a transmit command on bus A, which then
    ends as WORD_COUNT. Commands on bus B before and after the limit and a
    command on bus A after the line goes idle are served on time, and bus
    A's decoder ends the response at the limit."""
    bench, watch = await open_stuck_bench(dut)
    rng = bench.random
    for waiting in (False, True):
        for level in (HIGH, LOW):
            name = f"bus A stuck {level_name(level)}" + (" while a reply waits" if waiting else "")
            s = bench.soon()
            expected = []
            if waiting:
                bench.send(bench.bc.transmit(0, s, ADDRESS, 4, 3))
                # onset 54 clocks after P, the sync confirmed before the reply start
                s += 1152 + 150
                expected.append("WORD_COUNT")
            watch.clear()
            stuck = bench.send(send_then_stuck(bench.junk, 0, [cmd(OTHER, 1, 1, 2)], s, level,
                                               rng.randint(*STUCK_CLOCKS), last_bits=1))
            idle = stuck[-1].end
            bench.send(bench.bc.mode(1, s + 3000, ADDRESS, 2))
            bench.send(bench.bc.receive(1, s + 20_000, ADDRESS, 3, [rng.randrange(0x10000) for _ in range(4)]))
            bench.send(bench.bc.transmit(1, s + RESPONSE_LIMIT + 10_000, ADDRESS, 4, 3))
            bench.send(bench.bc.mode(0, idle + 2000, ADDRESS, 2))
            expected += ["OK"] * 4
            ends = await bench.check_round()
            bench.expect_outcomes(ends, expected, name)
            watch.check(name, s, idle)
    await bench.check_words(RECEIVE_BUFFER, 32)
    bench.finish()


@cocotb.test()
async def receive_into_stuck_bus_a(dut):
    """A receive command for this RT on bus A with 4 or 32 data words, the
    last one followed with no idle by the line stuck high or low. That word
    has a bit-count error, so the message ends as DATA_ERROR with no reply.
    Bus A's decoder ends the response at the limit from the command's S. A
    command on bus B while the line is stuck shows ME, and one on bus A
    after the line goes idle is served."""
    bench, watch = await open_stuck_bench(dut)
    rng = bench.random
    for count in (4, 32):
        for level in (HIGH, LOW):
            name = f"receive of {count} words into bus A stuck {level_name(level)}"
            s = bench.soon()
            watch.clear()
            words = [cmd(ADDRESS, 0, 3, count & 31)] + [data(rng.randrange(0x10000)) for _ in range(count)]
            stuck = bench.send(send_then_stuck(bench.bc, 0, words, s, level, rng.randint(*STUCK_CLOCKS)))
            idle = stuck[-1].end
            bench.send(bench.bc.mode(1, s + RESPONSE_LIMIT + 10_000, ADDRESS, 2))
            bench.send(bench.bc.mode(0, idle + 2000, ADDRESS, 2))
            ends = await bench.check_round()
            bench.expect_outcomes(ends, ["DATA_ERROR", "OK", "OK"], name)
            watch.check(name, s, idle)
            await bench.check_words(RECEIVE_BUFFER, 32)
    bench.finish()


@cocotb.test()
async def receive_of_32_words_and_one_more(dut):
    """A receive of 32 data words on bus A or B followed contiguously by one
    more data word. The length limit from the command's S falls while that
    word's sync is being decided, and the decoder delivers it with a
    bit-count error before the reply start. A word after the last expected
    one ends the message as WORD_COUNT with no reply, so nothing is stored,
    and a transmit status word mode code after the line goes idle shows ME.
    Bus A's decoder ends the response at the limit."""
    bench, watch = await open_stuck_bench(dut)
    rng = bench.random
    for bus in (0, 1):
        name = f"receive of 32 words and one more on bus {'AB'[bus]}"
        s = bench.soon()
        watch.clear()
        words = [cmd(ADDRESS, 0, 3, 0)] + [data(rng.randrange(0x10000)) for _ in range(33)]
        bench.send(bench.bc.send(bus, words, s))
        idle = s - SYNC_HALF + 1280 * len(words)
        bench.send(bench.bc.mode(bus, idle + 2000, ADDRESS, 2))
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["WORD_COUNT", "OK"], name)
        if bus == 0:
            watch.check(name, s, idle)
        await bench.check_words(RECEIVE_BUFFER, 32)
    bench.finish()
