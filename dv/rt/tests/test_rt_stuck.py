import cocotb
from cocotb.triggers import ReadOnly, ValueChange

from bus import HIGH, LOW, PERIOD_PS, SYNC_HALF, segments_to_edges, word_segments
from rt_bench import find_scopes, open_bench
from rt_buffers import SINGLE, Config
from rt_bus import cmd, data
from rt_model import RESPONSE_END, RESPONSE_LIMIT, SYNC_DECISION, WORD_END, Activity, RxWord
from test_rt_supersede import decoder_of_bus

ADDRESS = 21
OTHER = 7
STUCK_CLOCKS = (80_000, 120_000)
# a level held from a word's End can be a sync half until the decoder ends
# its hold as longer than 123 clocks
HELD_SYNC_DECIDED = 131
# decoder hand-over after End, input latency and echo blanking tail
HAND_OVER = 83
INPUT_LATENCY = 6
BLANK_TAIL = 64
RECEIVE_BUFFER = 0x300
TRANSMIT_BUFFER = 0x340


def send_then_stuck(source, bus, words, s, level, clocks, last_bits=None):
    """Words from s on, the last one cut after last_bits data bits when
    given, and then with no idle the line held at one level for a number
    of clocks. Returns the decoder's words and the stuck stretch. When the
    length limit falls while the level can still be the first half of a
    sync, the decoder hands over a further word with the last one's tag and
    a bit-count error."""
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
    stuck = Activity(bus, onset + sent, onset + sent + clocks, level_end=onset + sent + clocks)
    last = records[-1]
    end = last.s + WORD_END
    limit = s + RESPONSE_LIMIT
    if last.valid and end + HAND_OVER < limit <= min(end + HELD_SYNC_DECIDED, stuck.end):
        records.append(RxWord(bus, last.s, last.sync, last.data, False, source.name))
    return records + [stuck]


def ending_into(word, level, crossing):
    """Sets the last data bit so that the word's last half-bit is opposite
    to the level that follows it, or equal to it."""
    if (word_segments(word.data, word.sync)[-1][0] != level) != crossing:
        word.data ^= 1
    return word


async def record(dut, signal, changes):
    while True:
        await ValueChange(signal)
        await ReadOnly()
        changes.append((int(dut.chip_time.value), int(signal.value)))


class BusAWatch:
    """hold_o and receiving_o of the decoder of bus A, and the block's
    transmissions on bus A."""

    def __init__(self, bench, decoder):
        self.bench = bench
        self.hold = []
        self.receiving = []
        self.sent = []
        cocotb.start_soon(record(bench.dut, decoder.hold_o, self.hold))
        cocotb.start_soon(record(bench.dut, decoder.receiving_o, self.receiving))
        bench.pins.monitors[0].listeners.append(
            lambda item: self.sent.append((bench.timebase.cycle(item.start_ps), bench.timebase.cycle(item.end_ps))))

    def clear(self):
        self.hold.clear()
        self.receiving.clear()
        self.sent.clear()

    def check(self, name, s, idle):
        """Receiving and the hold end at the limit after S of the stuck
        response's sync and stay low until the line goes idle. The decoder
        listens again 64 clocks after each transmission of the block on bus
        A and takes the level still on the line for an onset, which holds
        for one sync decision time and forms no sync."""
        check = self.bench.checker
        figures = []
        onsets = [end + BLANK_TAIL for start, end in self.sent if s < start and end + BLANK_TAIL < idle]
        for what, changes in (("receiving", self.receiving), ("hold", self.hold)):
            span = [(cycle, value) for cycle, value in changes if s < cycle <= idle + RESPONSE_END]
            fall = next((cycle for cycle, value in span if not value), None)
            figures.append(f"{what} low from S + {None if fall is None else fall - s}")
            check.expect(fall is not None and abs(fall - s - RESPONSE_LIMIT) <= 1,
                         f"{name}: {what} fell at {fall}, S {s} + {RESPONSE_LIMIT} expected")
            later = [(cycle, value) for cycle, value in span if fall is not None and cycle > fall]
            wanted = onsets if what == "hold" else []
            pairs = zip(later[0::2], later[1::2], wanted)
            check.expect(len(later) == 2 * len(wanted) and all(
                rise[1] and not drop[1] and onset <= rise[0] <= onset + INPUT_LATENCY
                and abs(drop[0] - onset - SYNC_DECISION) <= 1 for rise, drop, onset in pairs),
                f"{name}: {what} of bus A changed after the limit, before idle: "
                f"{[(cycle - s, value) for cycle, value in later]}, expected only a hold of one sync "
                f"decision time from S + {[onset - s for onset in wanted]}")
        sent = ", ".join(f"S + {start - s}" for start, _ in self.sent if s < start <= idle) or "none"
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
    last one followed with no idle by the line stuck high or low, the level
    continuing the parity bit's second half or beginning with a crossing.
    The level lasts past End + 71, so the last word is valid and stored,
    and bus A's decoder takes the level for the rest of the response and
    ends it at the limit from the command's S. With 4 words the reply is
    held until then, starts on the stuck line with ME clear and ends the
    message as LATE_REPLY. With 32 words the limit falls while the level
    can still be the first half of a sync, so a further word with a
    bit-count error ends the message as WORD_COUNT with no reply, and the
    words stay in the buffer uncommitted. A transmit status word mode code
    on bus B while the line is stuck shows ME as the message left it, and
    one on bus A after the line goes idle is served."""
    bench, watch = await open_stuck_bench(dut)
    rng = bench.random
    for count, outcome in ((4, "LATE_REPLY"), (32, "WORD_COUNT")):
        for level in (HIGH, LOW):
            crossing = (level == HIGH) == (count == 4)
            how = "after a crossing" if crossing else "from the parity half"
            name = f"receive of {count} words into bus A stuck {level_name(level)} {how}"
            s = bench.soon()
            watch.clear()
            words = [cmd(ADDRESS, 0, 3, count & 31)] + [data(rng.randrange(0x10000)) for _ in range(count)]
            ending_into(words[-1], level, crossing)
            stuck = bench.send(send_then_stuck(bench.bc, 0, words, s, level, rng.randint(*STUCK_CLOCKS)))
            idle = stuck[-1].end
            bench.send(bench.bc.mode(1, s + RESPONSE_LIMIT + 10_000, ADDRESS, 2))
            bench.send(bench.bc.mode(0, idle + 2000, ADDRESS, 2))
            ends = await bench.check_round()
            bench.expect_outcomes(ends, [outcome, "OK", "OK"], name)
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
