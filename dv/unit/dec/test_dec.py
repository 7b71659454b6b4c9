"""Decoder unit tests, except the 10,000-word jitter run."""

import random

import cocotb
from cocotb.triggers import FallingEdge, Timer
from cocotb.utils import get_sim_time

from dec_bench import DecoderBench, log_report
from dec_ref import END_DELAY, RESPONSE_END_CLOCKS, WORD_END
from line import CLOCK_PS, HALF_BIT, HIGH, IDLE, LOW, Line, Word, manchester_fits, off_edge

JITTER_PS = 120_000


def random_word(rng, command=None):
    if command is None:
        command = rng.random() < 0.5
    return Word(command, rng.randrange(1 << 16))


def response_words(rng, count):
    """A status word followed by data words, as an RT sends them."""
    return [random_word(rng, True)] + [random_word(rng, False) for _ in range(count - 1)]


def gap(rng, low=150, high=600):
    return rng.randint(low, high) + rng.random()


def with_manchester_error(rng, word, last_bit=16):
    bits = [bit for bit in range(last_bit + 1) if manchester_fits(word, bit)]
    word.manchester_bit = rng.choice(bits)
    return word


async def start(dut):
    bench = DecoderBench(dut)
    await bench.start()
    return bench, random.Random(cocotb.RANDOM_SEED)


async def run(bench, line, name, **options):
    bench.clear()
    await bench.drive(line)
    report = bench.check(line, **options)
    log_report(bench.dut, name, report)
    assert report.errors == 0, f"{name}: {report.errors} mismatches with the reference"
    return report


@cocotb.test()
async def idle_line(dut):
    """A quiet line gives no output at all."""
    bench, _ = await start(dut)
    line = bench.line()
    line.idle(30000)
    await run(bench, line, "idle line")


@cocotb.test()
async def single_words(dut):
    """Single-word responses of both sync types, with the crossing phase
    swept across the clock."""
    bench, rng = await start(dut)
    line = bench.line()
    for index in range(128):
        line.idle(rng.randint(150, 600) + (index % 64) / 64)
        line.response([random_word(rng, index % 2 == 0)])
    await run(bench, line, "single words")


@cocotb.test()
async def contiguous_runs(dut):
    bench, rng = await start(dut)
    line = bench.line()
    for count in list(range(2, 34)) + [rng.randint(2, 33) for _ in range(8)]:
        line.idle(gap(rng))
        if rng.random() < 0.25:
            line.response([random_word(rng) for _ in range(count)])
        else:
            line.response(response_words(rng, count))
    await run(bench, line, "contiguous runs")


@cocotb.test()
async def gapped_runs(dut):
    """Words separated by short idle gaps are separate responses."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(20):
        line.idle(gap(rng))
        for _ in range(rng.randint(2, 6)):
            line.response([random_word(rng)])
            line.idle(rng.choice([24, 32, 48, 64, 100, 160]) + rng.random())
    await run(bench, line, "gapped runs")


@cocotb.test()
async def single_errors(dut):
    """Manchester, parity, short and long words, each alone, in single-word
    responses and inside contiguous runs."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(12):
        line.idle(gap(rng))
        line.response([with_manchester_error(rng, random_word(rng))])
        line.idle(gap(rng))
        line.response([Word(rng.random() < 0.5, rng.randrange(1 << 16), parity_error=True)])
        line.idle(gap(rng))
        line.response([Word(rng.random() < 0.5, rng.randrange(1 << 16), bits=rng.randint(1, 16))])
        line.idle(gap(rng))
        extra = [rng.randrange(2) for _ in range(rng.randint(1, 3))]
        line.response([Word(rng.random() < 0.5, rng.randrange(1 << 16), extra_bits=extra)])

        # an error inside a run leaves the following words intact
        words = response_words(rng, rng.randint(3, 8))
        position = rng.randrange(len(words) - 1)
        if rng.random() < 0.5:
            words[position].parity_error = True
        else:
            with_manchester_error(rng, words[position], last_bit=15)
        line.idle(gap(rng))
        line.response(words)

        # short and long words ending a run
        words = response_words(rng, rng.randint(2, 6))
        if rng.random() < 0.5:
            words[-1].bits = rng.randint(1, 16)
        else:
            words[-1].extra_bits = [rng.randrange(2)]
        line.idle(gap(rng))
        line.response(words)
    await run(bench, line, "single errors", malformed_release=False)


def hidden_manchester_word(rng, command, bit):
    """A word with a Manchester error in a data bit whose neighbours make the
    error level the bit's own first half: bit - 1 and bit carry one value and
    bit + 1 the other, so a decoder that takes the crossing ending the bit
    for its mid-bit crossing reads the sent data and a good parity."""
    value = rng.randrange(2)
    data = rng.randrange(1 << 16)
    for position, level in ((bit - 1, value), (bit, value), (bit + 1, 1 - value)):
        mask = 1 << (15 - position)
        data = data | mask if level else data & ~mask
    return Word(command, data, manchester_bit=bit)


@cocotb.test()
async def manchester_error_before_early_crossing(dut):
    """Every transition late by the jitter limit except the crossing that ends
    a bit without a mid-bit crossing, which is early by it. That crossing
    lies about 16 clocks after the grid's mid-bit point, where a late mid-bit
    crossing would also lie, and the word must still carry the Manchester
    error. The phase of the crossings is swept across the clock."""
    bench, rng = await start(dut)
    line = bench.line()
    early = []
    for index in range(192):
        line.idle(gap(rng) + (index % 64) / 64)
        words = response_words(rng, rng.randint(1, 4))
        position = rng.randrange(len(words))
        bit = rng.randint(1, 14)
        words[position] = hidden_manchester_word(rng, words[position].command, bit)
        mid_syncs = line.response(words)
        early.append(mid_syncs[position] + (5 + 2 * bit) * HALF_BIT * CLOCK_PS)
    line.idle(400)
    for transition in line.transitions:
        transition[0] += -JITTER_PS if transition[0] in early else JITTER_PS
    line._check_order()
    await run(bench, line, "Manchester error before an early crossing")


@cocotb.test()
async def combined_errors(dut):
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(10):
        cases = [
            Word(True, rng.randrange(1 << 16), parity_error=True, extra_bits=[rng.randrange(2)]),
            with_manchester_error(rng, Word(False, rng.randrange(1 << 16), parity_error=True)),
            with_manchester_error(rng, Word(True, rng.randrange(1 << 16), extra_bits=[1, 0])),
            Word(False, rng.randrange(1 << 16), parity_error=True, bits=rng.randint(1, 16)),
        ]
        short = Word(rng.random() < 0.5, rng.randrange(1 << 16), bits=rng.randint(4, 16))
        with_manchester_error(rng, short, last_bit=short.bits - 2)
        cases.append(short)
        for word in cases:
            line.idle(gap(rng))
            line.response([word])
    await run(bench, line, "combined errors", malformed_release=False)


@cocotb.test()
async def hold_after_short_word(dut):
    """A response ending in a word cut after 0 to 16 bits ends when the line
    goes idle, and the hold lasts until that word's end pulse at S + 1186,
    the gap reference, which comes later."""
    bench, rng = await start(dut)
    line = bench.line()
    for index in range(34):
        line.idle(gap(rng))
        words = response_words(rng, rng.randint(1, 3))
        words[-1].bits = index % 17
        line.response(words)
    await run(bench, line, "hold after a short word")


@cocotb.test()
async def hold_after_cut_in_last_bits(dut):
    """A word cut anywhere in its last data bit or its parity bit holds starts
    until its end pulse, also where the decoder has already taken the parity
    bit when the line goes idle."""
    bench, rng = await start(dut)
    for cut in range(1, 96, 3):
        line = bench.line()
        line.response([random_word(rng)])
        cut_ps = line.now - round((cut + rng.random()) * CLOCK_PS)
        line.transitions = [change for change in line.transitions if change[0] < cut_ps]
        line.transitions.append([cut_ps, IDLE])
        line.idle(1600)
        bench.clear()
        await bench.drive(line)
        idle = bench.clock.cycle(bench.clock.clocks(off_edge(cut_ps)))
        assert len(bench.syncs) == 1 and len(bench.words) == 1, f"cut {cut}: one word expected"
        end = bench.syncs[0]["tag"] + WORD_END + END_DELAY
        assert bench.ends == [end], f"cut {cut}: end pulses {bench.ends}, {end} expected"
        holds = bench._intervals(bench.hold)
        release = max(end, idle + RESPONSE_END_CLOCKS)
        assert len(holds) == 1 and holds[0][1] is not None and abs(holds[0][1] - release) <= 1, (
            f"cut {cut} clocks before the word end: hold {holds}, end pulse at {end}, "
            f"line idle at {idle}")


@cocotb.test()
async def hold_after_long_word(dut):
    """A long word keeps the line active past its parity bit, and the hold
    lasts until 19 clocks after the line goes idle."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(16):
        line.idle(gap(rng))
        words = response_words(rng, rng.randint(1, 3))
        words[-1].extra_bits = [rng.randrange(2) for _ in range(rng.randint(1, 3))]
        line.response(words)
    await run(bench, line, "hold after a long word")


@cocotb.test()
async def glitches(dut):
    """Pulses shorter than the filter, inside words and on the idle line."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(40):
        line.idle(gap(rng))
        line.response(response_words(rng, rng.randint(1, 4)))
    line.idle(600)
    spans = line.steady_times(8 * CLOCK_PS)
    for start_ps, end_ps, level in rng.sample(spans, 120):
        width = round(rng.uniform(0.3, 2.9) * CLOCK_PS)
        time_ps = rng.randrange(start_ps, end_ps - width)
        other = rng.choice([lvl for lvl in (HIGH, LOW, IDLE) if lvl != level])
        line.glitch(time_ps, width, other)

    # glitches on the idle line
    for _ in range(30):
        line.idle(gap(rng, 40, 200))
        time_ps = line.now
        line.idle(40)
        line.glitch(time_ps, round(rng.uniform(0.3, 2.9) * CLOCK_PS), rng.choice([HIGH, LOW]))
    line.idle(200)
    await run(bench, line, "glitches")


@cocotb.test()
async def noise_bursts(dut):
    """Bursts that form no sync give no word and hold starts until the line
    goes idle, or past the decision time until the level then on the line
    ends, and a word after the burst decodes."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(30):
        line.idle(gap(rng))
        widths = [rng.uniform(6, 72) for _ in range(rng.randint(1, 40))]
        line.pulses(widths, rng.choice([HIGH, LOW]))
        line.idle(gap(rng, 100, 400))
        line.response(response_words(rng, rng.randint(1, 3)))
    await run(bench, line, "noise bursts")


@cocotb.test()
async def short_burst_held_until_idle(dut):
    """A burst of 3 to 5 pulses of 28 to 36 clocks goes idle within the
    decision time, and the hold lasts until 19 clocks after that."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(40):
        line.idle(gap(rng))
        widths = [rng.uniform(28, 36) for _ in range(rng.randint(3, 5))]
        line.pulses(widths, rng.choice([HIGH, LOW]))
    line.idle(400)
    await run(bench, line, "short burst held until idle")


@cocotb.test()
async def sync_after_short_burst_held(dut):
    """Three pulses of 24 to 40 clocks, the last one low, run straight into a
    status word's command sync. The sync begins within the decision time, so
    the hold lasts from the first pulse until the response ends."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(30):
        line.idle(gap(rng))
        line.pulses([rng.uniform(24, 40) for _ in range(3)], LOW, end_idle=False)
        line.response(response_words(rng, rng.randint(1, 3)))
    line.idle(300)
    await run(bench, line, "sync after a short burst")


@cocotb.test()
async def echo_blanking(dut):
    """The own transmission's echo and activity in the blanking tail are
    ignored, and a response after the tail decodes."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(25):
        line.idle(gap(rng))
        words = [random_word(rng, True)] + [random_word(rng, False) for _ in range(rng.randint(0, 3))]
        blank_start = line.now
        line.idle(rng.randint(3, 10) + rng.random())
        line.response(words)
        echo_end = line.now
        line.blank(blank_start, echo_end - round(rng.uniform(2, 8) * CLOCK_PS))
        if rng.random() < 0.5:
            line.idle(rng.randint(5, 10) + rng.random())
            line.pulses([rng.uniform(6, 14) for _ in range(rng.randint(1, 2))])
        line.idle(rng.randint(100, 400) + rng.random())
        line.response(response_words(rng, rng.randint(1, 3)))
    line.idle(200)
    await run(bench, line, "echo blanking")


async def reset_during(bench, rng, release_mid_word):
    """Resets the decoder in the data bits of the first word of a three-word
    response and checks what follows the release."""
    line = bench.line()
    line.response(response_words(rng, 3))
    line.idle(8000)
    line.response(response_words(rng, 2))
    line.idle(400)
    driver = cocotb.start_soon(bench.drive(line, tail_clocks=0))
    await Timer(round((200 + 96 + rng.randint(300, 1000)) * CLOCK_PS), unit="ps")
    await bench.reset(rng.randint(2, 40) if release_mid_word else 5000)
    release = round(get_sim_time(unit="ps"))
    bench.clear()
    await driver
    await Timer(400 * CLOCK_PS, unit="ps")
    return bench.check(line.after(release))


@cocotb.test()
async def reset_released_on_idle_line(dut):
    """A reset in mid-word, released after the line went idle."""
    bench, rng = await start(dut)
    for _ in range(6):
        report = await reset_during(bench, rng, release_mid_word=False)
        log_report(dut, "reset released on an idle line", report)
        assert report.errors == 0, "decoder wrong after a reset"


@cocotb.test()
async def reset_released_mid_word(dut):
    """A reset released while a response is on the line: the decoder listens
    at all times, so the rest of the response is an onset and its later
    words decode."""
    bench, rng = await start(dut)
    errors = 0
    for _ in range(6):
        report = await reset_during(bench, rng, release_mid_word=True)
        log_report(dut, "reset released in mid-word", report)
        errors += report.errors
    assert errors == 0, "decoder wrong after a reset released in mid-word"


@cocotb.test()
async def word_after_reset(dut):
    """A word whose onset is in the first cycle after reset."""
    bench, rng = await start(dut)
    for _ in range(4):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await Timer(20 * CLOCK_PS, unit="ps")
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        line = Line(round(get_sim_time(unit="ps")) + CLOCK_PS // 4)
        line.response(response_words(rng, 2))
        await run(bench, line, "word in the first cycle after reset")


@cocotb.test()
async def noise_into_response(dut):
    """A noise burst that runs straight into a response. A sync that begins
    within the decision time is held from the onset until the response ends,
    and a later one from its confirmation."""
    bench, rng = await start(dut)
    line = bench.line()
    for _ in range(20):
        line.idle(gap(rng))
        first = rng.choice([HIGH, LOW])
        widths = [rng.uniform(6, 40) for _ in range(rng.randint(8, 30))]
        words = response_words(rng, rng.randint(1, 3))
        # the last noise pulse is opposite to the sync's first half
        last = first if len(widths) % 2 else (LOW if first == HIGH else HIGH)
        if last == (HIGH if words[0].command else LOW):
            widths.append(rng.uniform(6, 40))
        line.pulses(widths, first, end_idle=False)
        line.response(words)
    line.idle(300)
    await run(bench, line, "noise into a response")


@cocotb.test()
async def short_jitter_run(dut):
    """A few hundred words with full jitter, the quick version of the
    10,000-word run."""
    bench, rng = await start(dut)
    line = bench.line()
    words = 0
    while words < 300:
        count = rng.randint(1, 12)
        line.idle(gap(rng))
        line.response(response_words(rng, count))
        words += count
    line.idle(400)
    line.jitter(rng, JITTER_PS)
    await run(bench, line, "short jitter run")
