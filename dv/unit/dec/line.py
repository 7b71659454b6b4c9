"""Manchester II line model: words to pin transitions in picoseconds."""

import copy
from dataclasses import dataclass, field

CLOCK_PS = 15625
HALF_BIT = 32
SYNC_HALF_BITS = 3

HIGH = "H"
LOW = "L"
IDLE = "I"

# rx_p, rx_n for each line level
PINS = {HIGH: (1, 0), LOW: (0, 1), IDLE: (0, 0)}


def odd_parity(data):
    return 1 - bin(data & 0xFFFF).count("1") % 2


@dataclass
class Word:
    command: bool
    data: int
    parity_error: bool = False
    # bit cell (0 to 16) sent without its mid-bit crossing
    manchester_bit: int | None = None
    # bit cells sent, 17 for a correct word
    bits: int = 17
    # bit cells appended after the parity bit
    extra_bits: list = field(default_factory=list)

    def bit_values(self):
        values = [(self.data >> (15 - i)) & 1 for i in range(16)]
        parity = odd_parity(self.data)
        values.append(1 - parity if self.parity_error else parity)
        return values[: self.bits] + list(self.extra_bits)

    def half_bits(self):
        first = HIGH if self.command else LOW
        second = LOW if self.command else HIGH
        levels = [first] * SYNC_HALF_BITS + [second] * SYNC_HALF_BITS
        for value in self.bit_values():
            levels += [HIGH, LOW] if value else [LOW, HIGH]
        if self.manchester_bit is not None:
            index = 2 * SYNC_HALF_BITS + 2 * self.manchester_bit
            level = manchester_level(levels, index)
            levels[index] = level
            levels[index + 1] = level
        return levels


def manchester_level(levels, index):
    """Level for a bit cell without a mid-bit crossing that keeps both
    neighbouring pulses at two half-bits or less, so no sync is formed."""
    before = levels[index - 1]
    after = levels[index + 2] if index + 2 < len(levels) else IDLE
    for level in (HIGH, LOW):
        if level != before and level != after:
            return level
    raise ValueError("no Manchester error level fits this bit cell")


def manchester_fits(word, bit):
    trial = Word(word.command, word.data, word.parity_error, None, word.bits, word.extra_bits)
    levels = trial.half_bits()
    try:
        manchester_level(levels, 2 * SYNC_HALF_BITS + 2 * bit)
    except ValueError:
        return False
    return True


class Line:
    """Accumulates transitions of one receive line, in picoseconds."""

    def __init__(self, start_ps, rate=1.0):
        self.now = start_ps
        self.level = IDLE
        self.transitions = []
        self.blank_windows = []
        # a sender off the nominal bit rate by a factor
        self.half_bit_ps = HALF_BIT * CLOCK_PS / rate

    def _set(self, time_ps, level):
        if level != self.level:
            self.transitions.append([time_ps, level])
            self.level = level

    def idle(self, clocks):
        self._set(self.now, IDLE)
        self.now += round(clocks * CLOCK_PS)

    def response(self, words):
        """Sends words back to back and returns the time of each word's
        mid-sync crossing."""
        start_ps = self.now
        halves = 0
        mid_syncs = []
        for word in words:
            mid_syncs.append(start_ps + round((halves + SYNC_HALF_BITS) * self.half_bit_ps))
            for level in word.half_bits():
                self._set(start_ps + round(halves * self.half_bit_ps), level)
                halves += 1
        self.now = start_ps + round(halves * self.half_bit_ps)
        self._set(self.now, IDLE)
        return mid_syncs

    def stuck(self, level, clocks):
        """The line held at one level, with no idle stretch after what was
        sent before, as a sender that fails on leaves it."""
        if self.transitions and self.transitions[-1] == [self.now, IDLE]:
            self.transitions.pop()
            self.level = self.transitions[-1][1] if self.transitions else IDLE
        self._set(self.now, level)
        self.now += round(clocks * CLOCK_PS)

    def pulses(self, widths_clocks, first=HIGH, end_idle=True):
        """Noise: alternating pulses of the given widths."""
        level = first
        for width in widths_clocks:
            self._set(self.now, level)
            self.now += round(width * CLOCK_PS)
            level = LOW if level == HIGH else HIGH
        if end_idle:
            self._set(self.now, IDLE)

    def copy(self):
        twin = copy.copy(self)
        twin.transitions = [list(change) for change in self.transitions]
        twin.blank_windows = list(self.blank_windows)
        return twin

    def blank(self, start_ps, end_ps):
        self.blank_windows.append((start_ps, end_ps))

    def jitter(self, rng, limit_ps):
        """Moves every transition by its own uniform offset."""
        for transition in self.transitions:
            transition[0] += round(rng.uniform(-limit_ps, limit_ps))
        self._check_order()

    def glitch(self, time_ps, width_ps, level):
        """Inserts a short pulse of another level into a steady stretch."""
        index = 0
        while index < len(self.transitions) and self.transitions[index][0] <= time_ps:
            index += 1
        before = self.transitions[index - 1][1] if index else IDLE
        self.transitions[index:index] = [[time_ps, level], [time_ps + width_ps, before]]
        self._check_order()

    def steady_times(self, margin_ps):
        """Stretches between transitions, shrunk by a margin at each end."""
        spans = []
        for current, following in zip(self.transitions, self.transitions[1:]):
            if current[1] != IDLE and following[0] - current[0] > 2 * margin_ps:
                spans.append((current[0] + margin_ps, following[0] - margin_ps, current[1]))
        return spans

    def after(self, time_ps):
        """The part of the line from a time on, as a decoder coming out of
        reset then sees it."""
        rest = Line(time_ps)
        level = IDLE
        for change_ps, change_level in self.transitions:
            if change_ps <= time_ps:
                level = change_level
            else:
                rest._set(change_ps, change_level)
        if level != IDLE:
            rest.transitions.insert(0, [time_ps, level])
        rest.now = max(self.now, time_ps)
        rest.level = self.level
        return rest

    def _check_order(self):
        times = [t for t, _ in self.transitions]
        if any(b <= a for a, b in zip(times, times[1:])):
            raise ValueError("transitions out of order")

    def events(self):
        """Pin and blank changes in time order, clear of the clock edges."""
        out = []
        for time_ps, level in self.transitions:
            out.append((off_edge(time_ps), "pins", PINS[level]))
        for start, end in self.blank_windows:
            out.append((start, "blank", 1))
            out.append((end, "blank", 0))
        out.sort(key=lambda event: event[0])
        return out


def off_edge(time_ps, edge_ps=7813):
    """Keeps a pin change off a clock edge, where its cycle is a race."""
    if (time_ps - edge_ps) % CLOCK_PS == 0:
        return time_ps + 1
    return time_ps
