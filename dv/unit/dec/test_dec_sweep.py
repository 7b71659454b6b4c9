"""Largest peak displacement at which every jitter pattern, plain, with slow
crossings and from a sender off the nominal bit rate, still decodes with zero
word errors. The target stays +-120 ns whatever this finds.

The search starts at the target and steps by 10 ns, up while every pattern
passes and down while one fails, then narrows the last step to 2 ns. It
takes the errors to grow with the displacement, and a level counts as
failed at its first pattern with a word error. DEC_SWEEP_WORDS sets the
words a pattern at each level."""

import os
import random

import cocotb

from patterns import CASES, run_pattern
from test_dec import JITTER_PS, start

WORDS = int(os.environ.get("DEC_SWEEP_WORDS", "2000"))
COARSE_PS = 10_000
FINE_PS = 2_000

# past about 200 ns two crossings moved toward each other leave a half-bit
# near the 4-clock glitch filter
CEILING_PS = 200_000


@cocotb.test()
async def jitter_sweep(dut):
    bench, _ = await start(dut)
    results = {}

    async def clean(level_ps):
        if level_ps in results:
            return results[level_ps]
        passed = True
        for name, pattern, slow, rate in CASES:
            rng = random.Random(f"{cocotb.RANDOM_SEED} {name} {level_ps}")
            report = await run_pattern(bench, rng, pattern, slow, rate, level_ps, WORDS)
            print(f"decoder jitter level: {level_ps / 1000:g} ns {name}: {report.words} words, "
                  f"{report.word_errors} word errors, {report.tag_errors} tag errors, "
                  f"{report.other_errors} timing errors")
            assert report.words == WORDS, f"{name}: the reference found {report.words} of {WORDS} words"
            if report.word_errors:
                passed = False
                break
        results[level_ps] = passed
        return passed

    level = JITTER_PS
    if await clean(level):
        while level + COARSE_PS <= CEILING_PS and await clean(level + COARSE_PS):
            level += COARSE_PS
    else:
        while level > 0:
            level = max(level - COARSE_PS, 0)
            if await clean(level):
                break

    low = level if results[level] else None
    if low is not None:
        step = low + FINE_PS
        while step < level + COARSE_PS and step <= CEILING_PS and await clean(step):
            low = step
            step += FINE_PS

    first_failure = min((ps for ps, ok in results.items() if not ok), default=None)
    clean_text = "none" if low is None else f"{low / 1000:g}"
    fail_text = "none" if first_failure is None else f"{first_failure / 1000:g}"
    print(f"decoder jitter sweep: clean_ns={clean_text} first_failure_ns={fail_text} "
          f"ceiling_ns={CEILING_PS / 1000:g} words={WORDS} target_ns={JITTER_PS / 1000:g}")
