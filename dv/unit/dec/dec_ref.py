"""Reference decoder: expected decoder outputs for a list of pin changes.

It decodes the exact crossing times rather than clock samples, so it stays
exact at the full jitter limit, and it states every time point as the chip
time of the cycle in which a level is first present at the pins.
"""

from bisect import bisect_left, bisect_right
from dataclasses import dataclass, replace
import math

from line import CLOCK_PS, HALF_BIT, HIGH, IDLE, LOW, odd_parity

# decoder rules from the interface specification
GLITCH_CLOCKS = 4
SYNC_HALF_MIN = 76
BLANK_TAIL = 64
DECISION_CLOCKS = 193
RESPONSE_END_CLOCKS = 19
# a level longer than the longest sync half with the largest crossing lag
LEVEL_MAX = 123
WORD_END = 1184
BIT_START = 96
# a status word and 32 data words, from S of the first sync
RESPONSE_LIMIT = 42272
QUARTER_BIT = 16
# ends of a level held after a parity bit, from End: before the first the
# word has a bit-count error, from the second on it has none
HELD_FLAGGED = 60
HELD_CLEAR = 71

# fixed latencies the decoder states for its outputs
INPUT_LATENCY = 6
CONFIRM_DELAY = 82
END_DELAY = 2
# hand-over of a word that the line does not end, after its End
FOLLOWED_DELIVERY = 83
# its spread with the crossings at the jitter limit and the sender 0.1 % off
FOLLOWED_DELIVERY_SPREAD = (78, 89)

LEVELS = {(1, 0): HIGH, (0, 1): LOW, (0, 0): IDLE}

# half-bit slots counted from the mid-sync crossing
FIRST_BIT_SLOT = 3
END_SLOT = 37
NEXT_SYNC_SLOT = 40


@dataclass
class ExpectedWord:
    tag: int
    command: bool
    data: int | None
    # 1 required, 0 required, None either
    manchester: int | None
    parity: int | None
    bit_count: int | None
    contiguous: int
    full_length: bool
    end_allowed: bool = True
    synced: bool = True
    # cycle at which a bus level held from the word's End ends, when that
    # level spares the word its bit-count error
    held_until: float | None = None


@dataclass
class Activity:
    onset: int
    idle: int | None
    synced: bool
    first_mid_sync: int | None
    # the first sync is decided under the onset's hold: True, False or either
    continuous: bool | None = True
    # earliest and latest cycle at which the onset's hold ends when it is not
    # continuous, or None where only the decision time bounds it
    hold_end: tuple | None = None
    last_tag: int | None = None
    # cycle at which the response limit ended the response
    cut: int | None = None


class Clock:
    """Maps picoseconds to clocks and pin cycles from one observed edge."""

    def __init__(self, edge_ps, time_after_edge):
        self.edge_ps = edge_ps
        self.time_after_edge = time_after_edge

    def clocks(self, time_ps):
        return (time_ps - self.edge_ps) / CLOCK_PS

    def cycle(self, clocks):
        return self.time_after_edge + math.floor(clocks)


class Reference:
    def __init__(self, events, clock):
        self.clock = clock
        self.runs = self._line(events)
        self.starts = [start for start, _ in self.runs]
        self.words = []
        self.activities = []
        index = 0
        while index < len(self.runs):
            if self.runs[index][1] == IDLE:
                index += 1
            else:
                index = self._activity(index)

    # runs of (start in clocks, level), blanked and without glitches
    def _line(self, events):
        runs = []
        blanks = []
        blank_start = None
        for time_ps, kind, value in events:
            clocks = self.clock.clocks(time_ps)
            if kind == "pins":
                runs.append((clocks, LEVELS[value]))
            elif value:
                blank_start = clocks
            else:
                blanks.append((blank_start, clocks + BLANK_TAIL))
        for start, end in blanks:
            runs = self._blank(runs, start, end)

        out = []
        for index, (start, level) in enumerate(runs):
            following = runs[index + 1][0] if index + 1 < len(runs) else None
            if out and following is not None and following - start < GLITCH_CLOCKS:
                continue
            if out and out[-1][1] == level:
                continue
            out.append((start, level))
        return out

    @staticmethod
    def _blank(runs, start, end):
        before = [run for run in runs if run[0] < start]
        inside = [run for run in runs if start <= run[0] <= end]
        after = [run for run in runs if run[0] > end]
        level_at_end = inside[-1][1] if inside else (before[-1][1] if before else IDLE)
        out = before + [(start, IDLE)]
        if level_at_end != IDLE:
            out.append((end, level_at_end))
        return out + after

    def _index(self, clocks):
        return bisect_right(self.starts, clocks) - 1

    def _length(self, index):
        if index + 1 < len(self.runs):
            return self.runs[index + 1][0] - self.runs[index][0]
        return math.inf

    def _sync_at(self, index):
        """Mid-sync time when runs index and index + 1 form a sync."""
        if index < 0 or index + 1 >= len(self.runs):
            return None
        first = self.runs[index][1]
        second = self.runs[index + 1][1]
        if IDLE in (first, second) or first == second:
            return None
        if min(self._length(index), self._length(index + 1)) < SYNC_HALF_MIN:
            return None
        return self.runs[index + 1][0]

    def _first_sync(self, index):
        while index < len(self.runs) and self.runs[index][1] != IDLE:
            mid_sync = self._sync_at(index)
            if mid_sync is not None:
                return mid_sync
            index += 1
        return None

    def _slots(self, mid_sync):
        """Line level of each half-bit slot after the mid-sync crossing. Every
        crossing lies within 16 clocks of its nominal place, so rounding its
        distance from the mid-sync crossing names its slot."""
        slots = [None] * (NEXT_SYNC_SLOT + 3)
        index = self._index(mid_sync)
        level = self.runs[index][1]
        slot = 0
        index += 1
        while slot < len(slots):
            if index < len(self.runs):
                start, following = self.runs[index]
                boundary = round((start - mid_sync) / HALF_BIT)
            else:
                boundary = len(slots)
            while slot < min(boundary, len(slots)):
                slots[slot] = level
                slot += 1
            if index < len(self.runs):
                level = following
                index += 1
        return slots

    def _activity(self, index):
        """Decodes from an onset up to the next idle run."""
        onset = self.runs[index][0]
        first_word = len(self.words)
        first_mid_sync = None
        mid_sync = self._first_sync(index)
        contiguous = 0
        position = onset
        while mid_sync is not None:
            if first_mid_sync is None:
                first_mid_sync = mid_sync
            slots = self._slots(mid_sync)
            word = self._word(mid_sync, slots, contiguous)
            self.words.append(word)
            position = mid_sync
            if not word.full_length and word.bit_count == 1 and IDLE in slots[:END_SLOT]:
                break
            position = mid_sync + WORD_END
            if slots[END_SLOT] == IDLE:
                break
            following = self._contiguous_sync(mid_sync, slots)
            if following is not None:
                mid_sync, contiguous = following, 1
            else:
                mid_sync, contiguous = self._first_sync(self._index(position)), 0
        first_index = index
        index = self._index(position)
        while index < len(self.runs) and self.runs[index][1] != IDLE:
            index += 1
        idle = self.runs[index][0] if index < len(self.runs) else None
        cut = None
        if first_mid_sync is not None:
            limit = self.clock.cycle(first_mid_sync) + RESPONSE_LIMIT
            if idle is None or self.clock.cycle(idle) > limit:
                cut = limit
                self._cut(first_word, limit)
        continuous, hold_end = self._decision(first_index, onset, first_mid_sync, idle)
        self.activities.append(Activity(
            onset=self.clock.cycle(onset),
            idle=None if idle is None else self.clock.cycle(idle),
            synced=first_mid_sync is not None,
            first_mid_sync=None if first_mid_sync is None else self.clock.cycle(first_mid_sync),
            continuous=continuous,
            hold_end=hold_end,
            last_tag=self.words[-1].tag if first_mid_sync is not None else None,
            cut=cut,
        ))
        return index

    def _cut(self, first_word, limit):
        """Ends the words of a response at the limit. A word handed over
        before it stays as decoded, a word still in progress has a bit-count
        error and no End past the limit, and no later sync is confirmed. A
        sync still being decided after the last word handed over is a word in
        progress too: it is handed over unconfirmed, with the new sync's tag
        once its crossing has reached the decoder and the last word's before.
        A level held from the last word's End is such a sync's first half,
        timed from End, until it would end the hold as longer than LEVEL_MAX."""
        kept = self.words[:first_word]
        for word in self.words[first_word:]:
            if word.tag + CONFIRM_DELAY >= limit:
                if len(kept) > first_word and word.tag + INPUT_LATENCY > limit:
                    last = kept[-1]
                    kept.append(replace(last, data=None, manchester=None, parity=None, bit_count=1,
                                        full_length=False, end_allowed=False, synced=False))
                elif len(kept) > first_word:
                    kept.append(replace(word, data=None, manchester=None, parity=None, bit_count=1,
                                        contiguous=1, full_length=False, end_allowed=False, synced=False))
                break
            if word.tag + WORD_END + FOLLOWED_DELIVERY >= limit:
                kept.append(replace(word, data=None, manchester=None, parity=None, bit_count=1,
                                    full_length=False,
                                    end_allowed=word.tag + WORD_END + END_DELAY < limit))
                break
            kept.append(word)
        else:
            last = kept[-1] if len(kept) > first_word else None
            if last is not None and last.held_until is not None and last.held_until > limit \
                    and last.tag + WORD_END + LEVEL_MAX + INPUT_LATENCY + 2 >= limit:
                kept.append(replace(last, data=None, manchester=None, parity=None, bit_count=1,
                                    full_length=False, end_allowed=False, synced=False, held_until=None))
        self.words = kept

    def _decision(self, index, onset, first_mid_sync, idle):
        """Whether the onset's hold lasts until the first sync is confirmed,
        and when it ends otherwise. The hold lasts the decision time and then
        until the level the decoder then sees has ended, or the sync it began
        is decided. That level is judged with a margin either way."""
        outcomes = {self._held_level(index, onset + DECISION_CLOCKS - 1 - INPUT_LATENCY + shift,
                                     first_mid_sync, idle) for shift in (-2, 2)}
        ends = [end for end in outcomes if end is not None]
        if not ends:
            return True, None
        low = min(ends) - 2
        high = max(ends) + 2
        return (False if len(ends) == len(outcomes) else None), (low, high)

    def _held_level(self, index, time, first_mid_sync, idle):
        """Cycle at which the hold ends for the level on the line at a pin
        time, or None when that level begins the first sync or comes after it."""
        if idle is not None and idle <= time:
            return self.clock.cycle(idle) + RESPONSE_END_CLOCKS
        position = self._index(time)
        start, level = self.runs[position]
        length = self._length(position)
        if first_mid_sync is not None:
            if first_mid_sync <= time:
                return None
            sync_first = self._index(first_mid_sync) - 1
            if position == sync_first and length <= LEVEL_MAX:
                return None
        if level == IDLE:
            return self.clock.cycle(start) + RESPONSE_END_CLOCKS
        if length > LEVEL_MAX:
            return max(self.clock.cycle(start) + LEVEL_MAX + INPUT_LATENCY + 2,
                       self.clock.cycle(self.runs[index][0]) + DECISION_CLOCKS)
        end = start + length
        following = self.runs[position + 1][1]
        if following == IDLE:
            return self.clock.cycle(end) + RESPONSE_END_CLOCKS
        if length >= SYNC_HALF_MIN:
            # a sync half found, whose second half fails
            second_end = end + self._length(position + 1)
            after = self.runs[position + 2][1] if position + 2 < len(self.runs) else IDLE
            if after == IDLE:
                return self.clock.cycle(second_end) + RESPONSE_END_CLOCKS
            return self.clock.cycle(second_end) + INPUT_LATENCY + 1
        return self.clock.cycle(end) + INPUT_LATENCY + 1

    def _contiguous_sync(self, mid_sync, slots):
        first = slots[END_SLOT]
        second = slots[NEXT_SYNC_SLOT]
        if first == IDLE or second == IDLE or first == second:
            return None
        if any(level != first for level in slots[END_SLOT:NEXT_SYNC_SLOT]):
            return None
        if any(level != second for level in slots[NEXT_SYNC_SLOT:]):
            return None
        index = self._index(mid_sync + WORD_END + 3 * HALF_BIT + 16)
        return self.runs[index][0]

    def _word(self, mid_sync, slots, contiguous):
        command = self.runs[self._index(mid_sync) - 1][1] == HIGH
        values = []
        manchester = 0
        short = False
        for bit in range(17):
            first = slots[FIRST_BIT_SLOT + 2 * bit]
            second = slots[FIRST_BIT_SLOT + 2 * bit + 1]
            if IDLE in (first, second):
                short = True
                break
            if first == second:
                manchester = 1
                values.append(None)
            else:
                values.append(1 if first == HIGH else 0)

        tag = self.clock.cycle(mid_sync)
        long_word = False
        unsure = False
        held_until = None
        if not short and slots[END_SLOT] != IDLE and self._contiguous_sync(mid_sync, slots) is None:
            level_end = self._level_end(mid_sync)
            if level_end != math.inf:
                level_end = self.clock.cycle(level_end)
            long_word = level_end < tag + WORD_END + HELD_FLAGGED
            unsure = not long_word and level_end < tag + WORD_END + HELD_CLEAR
            if not long_word and not unsure:
                held_until = level_end

        data = None
        parity = None
        if not short and not manchester:
            data = 0
            for value in values[:16]:
                data = (data << 1) | value
            parity = int(values[16] != odd_parity(data))

        if short or long_word:
            bit_count = 1
        elif manchester or unsure:
            bit_count = None
        else:
            bit_count = 0
        if (short or long_word or unsure) and not manchester:
            manchester = None
        if manchester or short or long_word or unsure or parity:
            data = None

        return ExpectedWord(
            tag=tag,
            command=command,
            data=data,
            manchester=manchester,
            parity=parity,
            bit_count=bit_count,
            contiguous=contiguous,
            full_length=not short and not long_word and not unsure,
            held_until=held_until,
        )

    def _level_end(self, mid_sync):
        """Pin time at which the bus level that the line shows at the end of
        the quarter bit after the parity bit ends, or inf. An idle stretch
        shorter than a quarter bit between two levels does not end the line's
        activity: between opposite levels it is a crossing at its middle, and
        between equal ones the level goes on."""
        quarter_end = math.floor(mid_sync) + WORD_END + QUARTER_BIT
        index = bisect_left(self.starts, quarter_end) - 1
        if self.runs[index][1] == IDLE:
            if not self._bridged(index):
                return self.runs[index][0]
            index += 1
        level = self.runs[index][1]
        while index + 1 < len(self.runs):
            start, following = self.runs[index + 1]
            if following != IDLE:
                return start
            if not self._bridged(index + 1):
                return start
            if self.runs[index + 2][1] != level:
                return start + self._length(index + 1) / 2
            index += 2
        return math.inf

    def _bridged(self, index):
        """An idle run shorter than a quarter bit with a bus level on each side."""
        return (0 < index < len(self.runs) - 1 and self._length(index) < QUARTER_BIT
                and self.runs[index - 1][1] != IDLE and self.runs[index + 1][1] != IDLE)
