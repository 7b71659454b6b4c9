"""The decoder's jitter target: 10,000 words with every zero crossing moved
by its own uniform offset within +-120 ns, on a fixed seed."""

import random

import cocotb

from dec_bench import DecoderBench, log_report
from test_dec import JITTER_PS, gap, random_word, response_words

WORDS = 10_000
SEED = 1553


@cocotb.test()
async def jitter_10000_words(dut):
    bench = DecoderBench(dut)
    await bench.start()
    rng = random.Random(SEED)
    line = bench.line()
    words = 0
    while words < WORDS:
        count = min(rng.randint(1, 33), WORDS - words)
        line.idle(gap(rng))
        if rng.random() < 0.2:
            line.response([random_word(rng) for _ in range(count)])
        else:
            line.response(response_words(rng, count))
        words += count
    line.idle(400)
    line.jitter(rng, JITTER_PS)

    bench.clear()
    await bench.drive(line)
    report = bench.check(line)
    log_report(dut, "jitter", report)
    print(f"decoder jitter: {report.words} words, {report.word_errors} word errors")
    print(f"decoder jitter: {report.tag_errors} tag errors, {report.other_errors} timing errors")
    assert report.words == WORDS, "the reference did not find every word sent"
    assert report.word_errors == 0, f"{report.word_errors} word errors"
    assert report.tag_errors == 0 and report.other_errors == 0, "tag or timing errors"
