"""The decoder's jitter target: zero word errors with every zero crossing
moved by up to +-120 ns, one test a displacement pattern, plain, with slow
crossings and from a sender 0.1 % fast or slow. DEC_JITTER_WORDS sets the
words a test, 10,000 for the target."""

import os
import random

import cocotb

from dec_bench import log_report, outcome_text
from patterns import CASES, run_pattern
from test_dec import JITTER_PS, start

WORDS = int(os.environ.get("DEC_JITTER_WORDS", "10000"))


def pattern_test(name, pattern, slow, rate):
    async def test(dut):
        bench, _ = await start(dut)
        rng = random.Random(f"{cocotb.RANDOM_SEED} {name}")
        report = await run_pattern(bench, rng, pattern, slow, rate, JITTER_PS, WORDS)
        log_report(dut, name, report)
        print(f"decoder jitter: {name}: {report.words} words, {report.word_errors} word errors, "
              f"{report.tag_errors} tag errors, {report.other_errors} timing errors")
        if report.word_errors:
            print(f"decoder jitter word errors: {name}: {outcome_text(report)}")
        assert report.words == WORDS, f"the reference found {report.words} of {WORDS} words"
        assert report.word_errors == 0, f"{report.word_errors} word errors"
        assert report.tag_errors == 0 and report.other_errors == 0, "tag or timing errors"

    test.__name__ = test.__qualname__ = name
    return cocotb.test(test)


for case in CASES:
    globals()[case[0]] = pattern_test(*case)
