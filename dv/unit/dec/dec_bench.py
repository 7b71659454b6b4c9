"""Decoder testbench: drives pin changes on timers and checks the decoder's
outputs against the reference decoder."""

from collections import Counter
from dataclasses import dataclass, field

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

from dec_ref import (CONFIRM_DELAY, DECISION_CLOCKS, END_DELAY, INPUT_LATENCY, LEVEL_MAX,
                     RESPONSE_END_CLOCKS, SYNC_HALF_MIN, WORD_END, Clock, Reference)
from line import CLOCK_PS, Line

EDGE_PHASE_PS = 7813
MATCH_WINDOW = 24


@dataclass
class Report:
    words: int = 0
    word_errors: int = 0
    tag_errors: int = 0
    other_errors: int = 0
    messages: list = field(default_factory=list)
    # each word error by what became of the word
    outcomes: Counter = field(default_factory=Counter)

    def add(self, kind, text):
        setattr(self, kind, getattr(self, kind) + 1)
        if len(self.messages) < 40:
            self.messages.append(text)

    @property
    def errors(self):
        return self.word_errors + self.tag_errors + self.other_errors


class DecoderBench:
    def __init__(self, dut):
        self.dut = dut
        self.clock = None
        self.words = []
        self.syncs = []
        self.ends = []
        self.hold = []
        self.receiving = []
        self.base_counts = (0, 0, 0)

    async def start(self):
        dut = self.dut
        dut.rx_p.value = 0
        dut.rx_n.value = 0
        dut.blank.value = 0
        await self.reset(8)
        await RisingEdge(dut.clk)
        edge_ps = round(get_sim_time(unit="ps"))
        await ReadOnly()
        assert edge_ps % CLOCK_PS == EDGE_PHASE_PS, "clock phase differs from the line model"
        self.clock = Clock(edge_ps, int(dut.chip_time.value))
        monitors = ((dut.word_valid, self.words, self._word),
                    (dut.sync_valid, self.syncs, self._sync),
                    (dut.end_pulse, self.ends, lambda dut: int(dut.chip_time.value)))
        for signal, store, sample in monitors:
            cocotb.start_soon(self._pulses(signal, store, sample))
        cocotb.start_soon(self._level(dut.hold, self.hold))
        cocotb.start_soon(self._level(dut.receiving, self.receiving))

    async def reset(self, cycles):
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        await Timer(cycles * CLOCK_PS, unit="ps")
        self.dut.rst_n.value = 1

    def line(self, lead_clocks=200, rate=1.0):
        """A new line starting a little after the current time."""
        now = round(get_sim_time(unit="ps"))
        return Line(now + round(lead_clocks * CLOCK_PS), rate)

    # monitors wake only on output changes
    async def _pulses(self, signal, store, sample):
        while True:
            await RisingEdge(signal)
            await ReadOnly()
            store.append(sample(self.dut))

    @staticmethod
    def _word(dut):
        return dict(
            cycle=int(dut.chip_time.value),
            tag=int(dut.word_tag.value),
            command=bool(dut.word_command.value),
            data=int(dut.word_data.value),
            manchester=int(dut.word_err_manchester.value),
            parity=int(dut.word_err_parity.value),
            bit_count=int(dut.word_err_bit_count.value),
            contiguous=int(dut.word_contiguous.value),
        )

    @staticmethod
    def _sync(dut):
        return dict(
            cycle=int(dut.chip_time.value),
            tag=int(dut.sync_tag.value),
            command=int(dut.sync_type.value) == 1,
        )

    async def _level(self, signal, changes):
        while True:
            await ValueChange(signal)
            await ReadOnly()
            changes.append((int(self.dut.chip_time.value), int(signal.value)))

    async def drive(self, line, tail_clocks=400):
        """Drives every pin and blank change of a line, then waits out a tail."""
        dut = self.dut
        pins = (dut.rx_p, dut.rx_n)
        driven = [None, None]
        now = round(get_sim_time(unit="ps"))
        for time_ps, kind, value in line.events():
            if time_ps < now:
                raise ValueError("pin change scheduled in the past")
            if time_ps > now:
                await Timer(time_ps - now, unit="ps")
                now = time_ps
            if kind == "blank":
                dut.blank.value = value
                continue

            # pin changes lie clear of the clock edges, so they are written at
            # once rather than in the read-write phase
            for pin, level in enumerate(value):
                if driven[pin] != level:
                    pins[pin].value = Immediate(level)
                    driven[pin] = level
        if tail_clocks:
            await Timer(tail_clocks * CLOCK_PS, unit="ps")

    def clear(self):
        for store in (self.words, self.syncs, self.ends, self.hold, self.receiving):
            store.clear()
        self.base_counts = self.counts()

    def counts(self):
        return (int(self.dut.word_count.value), int(self.dut.sync_count.value),
                int(self.dut.end_count.value))

    # comparison with the reference
    def check(self, line, tag_tolerance=0, malformed_release=True):
        """Compares every output with the reference. With malformed_release
        false the hold release after a short or long word is left to the
        tests that check it alone."""
        reference = Reference(line.events(), self.clock)
        report = Report(words=len(reference.words))
        self._check_words(reference, report, tag_tolerance)
        self.check_counts(report)
        self._check_syncs(reference, report)
        self._check_ends(reference, report)
        self._check_hold(reference, report, malformed_release)
        return report

    @staticmethod
    def _match(expected_tags, seen, key):
        """Pairs expected and seen items by tag, in order."""
        pairs = []
        unused = list(range(len(seen)))
        for index, tag in enumerate(expected_tags):
            best = None
            for candidate in unused:
                if abs(key(seen[candidate]) - tag) <= MATCH_WINDOW:
                    best = candidate
                    break
            if best is not None:
                unused.remove(best)
            pairs.append((index, best))
        return pairs, unused

    def _check_words(self, reference, report, tag_tolerance):
        pairs, extra = self._match([w.tag for w in reference.words], self.words,
                                   lambda item: item["tag"])
        for index, seen_index in pairs:
            expected = reference.words[index]
            if seen_index is None:
                report.outcomes["missing"] += 1
                report.add("word_errors", f"missing word, tag {expected.tag:#x}: {expected}")
                continue
            seen = self.words[seen_index]
            wrong = []
            if seen["command"] != expected.command:
                wrong.append("sync type")
            if expected.data is not None and seen["data"] != expected.data:
                wrong.append(f"data {seen['data']:#06x} for {expected.data:#06x}")
            for flag in ("manchester", "parity", "bit_count"):
                wanted = getattr(expected, flag)
                if wanted is not None and seen[flag] != wanted:
                    wrong.append(f"{flag} flag {seen[flag]} for {wanted}")
            if seen["contiguous"] != expected.contiguous:
                wrong.append(f"contiguous {seen['contiguous']} for {expected.contiguous}")
            if wrong:
                report.outcomes[self._outcome(seen, expected)] += 1
                report.add("word_errors", f"word at tag {expected.tag:#x}: " + ", ".join(wrong))
            if abs(seen["tag"] - expected.tag) > tag_tolerance:
                report.add("tag_errors",
                           f"word tag {seen['tag'] - expected.tag:+d} clocks from S {expected.tag:#x}")
        for seen_index in extra:
            report.outcomes[self._outcome(self.words[seen_index])] += 1
            report.add("word_errors", f"extra word: {self.words[seen_index]}")

    @staticmethod
    def _outcome(seen, expected=None):
        """What a wrong word became: flagged (its flags), valid with an
        unflagged error or wrong content, or right but with the wrong
        contiguity."""
        flags = [flag for flag in ("manchester", "parity", "bit_count") if seen[flag]]
        if expected is None:
            return "extra word, " + (" and ".join(flags) + " flag" if flags else "valid")
        if flags:
            return " and ".join(flags) + " flag"
        if any(getattr(expected, flag) == 1 for flag in ("manchester", "parity", "bit_count")):
            return "valid, error not flagged"
        if seen["command"] != expected.command or (expected.data is not None and seen["data"] != expected.data):
            return "valid with wrong data" + ("" if seen["contiguous"] == expected.contiguous else
                                              ", contiguous flag wrong")
        return "contiguous flag wrong" if seen["contiguous"] else "marked not contiguous"

    def _check_syncs(self, reference, report):
        confirmed = [word for word in reference.words if word.synced]
        pairs, extra = self._match([w.tag for w in confirmed], self.syncs,
                                   lambda item: item["tag"])
        for index, seen_index in pairs:
            expected = confirmed[index]
            if seen_index is None:
                report.add("other_errors", f"no sync confirmation for S {expected.tag:#x}")
                continue
            seen = self.syncs[seen_index]
            delay = seen["cycle"] - expected.tag
            if not SYNC_HALF_MIN <= delay <= CONFIRM_DELAY:
                report.add("other_errors", f"sync of S {expected.tag:#x} confirmed after {delay} clocks")
            if seen["command"] != expected.command or seen["tag"] != expected.tag:
                report.add("other_errors", f"sync of S {expected.tag:#x} reported as {seen}")
        for seen_index in extra:
            report.add("other_errors", f"extra sync confirmation: {self.syncs[seen_index]}")

    def _check_ends(self, reference, report):
        required = {w.tag + WORD_END + END_DELAY for w in reference.words if w.full_length}
        allowed = {w.tag + WORD_END + END_DELAY for w in reference.words if w.end_allowed}
        seen = set(self.ends)
        for cycle in sorted(required - seen):
            report.add("other_errors", f"no end pulse at {cycle:#x}")
        for cycle in sorted(seen - allowed):
            report.add("other_errors", f"end pulse at {cycle:#x}, no word ends there")
        if len(self.ends) != len(seen):
            report.add("other_errors", "two end pulses in one cycle")

    @staticmethod
    def _intervals(changes):
        intervals = []
        rise = None
        for cycle, value in changes:
            if value and rise is None:
                rise = cycle
            elif not value and rise is not None:
                intervals.append((rise, cycle))
                rise = None
        if rise is not None:
            intervals.append((rise, None))
        return intervals

    @staticmethod
    def _last_word_kind(reference, activity):
        last = [w for w in reference.words if w.tag < activity.idle][-1]
        if not last.full_length:
            return "short word" if last.tag + WORD_END > activity.idle else "long word"
        if last.manchester:
            return "Manchester error"
        return "parity error" if last.parity else "valid word"

    def _check_hold(self, reference, report, malformed_release):
        """Each onset holds starts from at most INPUT_LATENCY clocks later,
        for the decision time and then until the level on the line has ended
        or the sync it began is decided. A confirmed sync holds until its
        response ends, and a word cut short holds until its end pulse. A
        response that outlasts the limit ends there."""
        required = []
        optional = []
        receiving = self._intervals(self.receiving)
        used_receiving = set()

        def take(intervals, used, low, high):
            for index, (rise, _) in enumerate(intervals):
                if index not in used and low <= rise <= high:
                    used.add(index)
                    return intervals[index]
            return None

        for activity in reference.activities:
            onset = activity.onset
            optional.append((onset, onset + INPUT_LATENCY))
            decision_end = onset + DECISION_CLOCKS
            if activity.hold_end is not None:
                low, high = activity.hold_end
            elif activity.idle is not None and activity.idle + RESPONSE_END_CLOCKS <= decision_end:
                low = high = activity.idle + RESPONSE_END_CLOCKS
            else:
                # a level of the activity past the decision time, not computed here
                low = decision_end
                high = decision_end + LEVEL_MAX + INPUT_LATENCY + 2
                if activity.idle is not None:
                    high = min(high, activity.idle + RESPONSE_END_CLOCKS)
            if not activity.synced or activity.continuous is not True:
                required.append((onset + INPUT_LATENCY, low - 1))
                optional.append((low - 1, high + 1))
            if not activity.synced:
                continue

            confirm = activity.first_mid_sync
            if activity.continuous is None:
                optional.append((low - 1, confirm + CONFIRM_DELAY))
            elif activity.continuous:
                required.append((onset + INPUT_LATENCY, confirm + CONFIRM_DELAY))
            else:
                optional.append((confirm + SYNC_HALF_MIN, confirm + CONFIRM_DELAY))
            if activity.cut is not None:
                release = ended = activity.cut
                checked = True
            else:
                ended = activity.idle + RESPONSE_END_CLOCKS
                release = ended
                if activity.last_tag is not None:
                    release = max(release, activity.last_tag + WORD_END + END_DELAY)
                kind = self._last_word_kind(reference, activity)
                checked = malformed_release or kind not in ("short word", "long word")
            if checked:
                required.append((confirm + CONFIRM_DELAY, release - 1))
                optional.append((release - 1, release + 1))
            else:
                early = min(release, activity.idle + RESPONSE_END_CLOCKS)
                required.append((confirm + CONFIRM_DELAY, early - 2))
                optional.append((early - 2, release + 2))

            found = take(receiving, used_receiving, confirm + SYNC_HALF_MIN, confirm + CONFIRM_DELAY)
            if found is None:
                report.add("other_errors", f"receiving not raised at the confirmation of {confirm:#x}")
            elif checked and (found[1] is None or abs(found[1] - ended) > 1):
                expected = ("at the response limit" if activity.cut is not None
                            else f"{RESPONSE_END_CLOCKS} clocks after idle")
                report.add("other_errors", f"receiving of {confirm:#x} ended at {found[1]}, {expected} "
                                           f"({ended}) expected")

        held = [(rise, fall if fall is not None else rise + 10**9) for rise, fall in self._intervals(self.hold)]
        for low, high in _subtract(_union(required), _union(held + optional)):
            report.add("other_errors", f"no hold from {low:#x} to {high:#x}")
        for low, high in _subtract(_union(held), _union(required + optional)):
            report.add("other_errors", f"hold from {low:#x} to {high:#x} without a reason")
        for index, interval in enumerate(receiving):
            if index not in used_receiving:
                report.add("other_errors", f"receiving without a response: {interval}")

    def check_counts(self, report):
        """The pulse counters see pulses in back-to-back cycles that the
        edge monitors would merge."""
        words, syncs, ends = self.counts()
        base_words, base_syncs, base_ends = self.base_counts
        for name, count, seen in (("word", words - base_words, self.words),
                                  ("sync", syncs - base_syncs, self.syncs),
                                  ("end", ends - base_ends, self.ends)):
            if count != len(seen):
                report.add("other_errors", f"{count} {name} pulses, {len(seen)} seen as separate pulses")


def _union(intervals):
    """Half-open cycle intervals merged into sorted disjoint ones."""
    merged = []
    for low, high in sorted(interval for interval in intervals if interval[1] > interval[0]):
        if merged and low <= merged[-1][1]:
            merged[-1][1] = max(merged[-1][1], high)
        else:
            merged.append([low, high])
    return [tuple(interval) for interval in merged]


def _subtract(intervals, removed):
    """Parts of sorted disjoint intervals outside other sorted disjoint ones."""
    left = []
    for low, high in intervals:
        for cut_low, cut_high in removed:
            if cut_high <= low or cut_low >= high:
                continue
            if cut_low > low:
                left.append((low, cut_low))
            low = max(low, cut_high)
            if low >= high:
                break
        if low < high:
            left.append((low, high))
    return left


def outcome_text(report):
    return ", ".join(f"{count} {kind}" for kind, count in sorted(report.outcomes.items())) or "none"


def log_report(dut, name, report):
    dut._log.info(f"{name}: {report.words} words, {report.word_errors} word errors, "
                  f"{report.tag_errors} tag errors, {report.other_errors} other errors")
    for message in report.messages:
        dut._log.error(f"{name}: {message}")
