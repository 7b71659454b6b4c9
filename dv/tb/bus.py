import bisect
import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import First, ReadOnly, RisingEdge, Timer, ValueChange
from cocotb.utils import get_sim_time

PERIOD_PS = 15625
HALF_BIT = 32
BIT = 64
SYNC_HALF = 96
WORD = 1280
MID_PARITY = 1248
SYNC_TO_PARITY = 1152
END_AFTER_SYNC = 1184

HIGH = 1
LOW = -1
IDLE = 0
CLASH = 2

COMMAND = 1
DATA = 0

# level of each {p, n} pair
PIN_LEVELS = (IDLE, LOW, HIGH, CLASH)


def now_ps():
    return int(get_sim_time("step"))


RESOLVED = frozenset("01LH")


def resolvable(sample):
    """is_resolvable of a sampled value, read from its text, which cocotb
    keeps, rather than bit by bit."""
    return RESOLVED.issuperset(str(sample))


async def rising_edges(clk, count):
    """Returns at the count-th rising edge of clk. A timer covers the edges in
    between, which the clock's fixed period allows, and ends half a period
    before the last one."""
    if count <= 0:
        return
    await RisingEdge(clk)
    if count > 2:
        await Timer((count - 2) * PERIOD_PS + PERIOD_PS // 2, "step")
    if count > 1:
        await RisingEdge(clk)


async def cycles_until(signal, condition, limit):
    """Cycles from the current clock edge to the first one in which
    condition holds for signal, or None if it does not hold within limit
    cycles. Only changes of the signal wake the caller."""
    begin = now_ps()
    end = begin + (limit - 1) * PERIOD_PS + PERIOD_PS // 2
    await ReadOnly()
    while not condition(signal.value):
        if now_ps() >= end:
            return None
        await First(ValueChange(signal), Timer(end - now_ps(), "step"))
        if now_ps() >= end:
            return None
        await ReadOnly()
    return -(-(now_ps() - begin) // PERIOD_PS)


class TimeBase:
    """Maps simulation time to chip time, one posedge taken as reference."""

    def __init__(self, dut):
        self.dut = dut
        self.edge_ps = None
        self.edge_cycle = None

    async def load(self, start):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.time_start.value = start
        dut.time_load.value = 1
        await RisingEdge(dut.clk)
        dut.time_load.value = 0
        await RisingEdge(dut.clk)
        edge = now_ps()
        await ReadOnly()
        self.edge_ps = edge
        self.edge_cycle = int(dut.chip_time.value)
        await RisingEdge(dut.clk)

    def cycle(self, ps):
        """Chip time of the cycle that holds the instant ps."""
        return self.edge_cycle + (ps - self.edge_ps) // PERIOD_PS

    def ps(self, cycle):
        """The posedge that opens a cycle."""
        return self.edge_ps + (cycle - self.edge_cycle) * PERIOD_PS

    def now(self):
        return self.cycle(now_ps())

    async def wait_until(self, cycle, phase_ps=0):
        delay = self.ps(cycle) + phase_ps - now_ps()
        if delay > 0:
            await Timer(delay, "step")


def parity_bit(data):
    return 0 if bin(data & 0xFFFF).count("1") % 2 else 1


def word_segments(data, sync=DATA, parity_error=False, manchester_error_bit=None,
                  bits=16, sync_half=SYNC_HALF, cut=None):
    """(level, clocks) of one word; the sync is 1.5 bits per half. A word
    cut short stops after the first `cut` bits that follow its sync."""
    first = HIGH if sync == COMMAND else LOW
    segments = [(first, sync_half), (-first, sync_half)]
    payload = [(data >> (15 - k)) & 1 for k in range(16)]
    payload.append(parity_bit(data) ^ int(parity_error))
    for k, bit in enumerate((payload[:bits] + payload[16:])[:cut]):
        level = HIGH if bit else LOW
        if k == manchester_error_bit:
            segments += [(level, BIT)]
        else:
            segments += [(level, HALF_BIT), (-level, HALF_BIT)]
    return segments


def segments_to_edges(segments):
    """Edge list (clock offset, new level), ending in idle."""
    edges = []
    t = 0
    for level, clocks in segments:
        if not edges or edges[-1][1] != level:
            edges.append((t, level))
        t += clocks
    edges.append((t, IDLE))
    return edges


@dataclass
class Word:
    sync: int
    data: int
    valid: bool
    start_ps: int
    mid_ps: int
    errors: list = field(default_factory=list)

    @property
    def parity_ok(self):
        return "parity" not in self.errors


@dataclass
class Transmission:
    bus: int
    start_ps: int
    end_ps: int
    edges: list
    words: list
    leftover: bool = False
    tail_ps: int = 0


def decode(edges, start_ps, end_ps, strict=False, rate=1.0):
    """Sample every half-bit at its centre; a strict decode also wants every
    edge on the 32-clock grid of the first sync edge. A sender off the
    nominal bit rate by a factor is sampled on its own grid."""
    times = [t for t, _ in edges]

    def level_at(t):
        k = bisect.bisect_right(times, t) - 1
        return edges[k][1] if k >= 0 else IDLE

    def span_ps(clocks):
        return round(clocks * PERIOD_PS / rate)

    words = []
    span = (end_ps - start_ps) / span_ps(WORD)
    count = int(span + 0.25)
    problems = []
    for k in range(count):
        base = start_ps + span_ps(k * WORD)
        errors = []
        first = level_at(base + span_ps(48))
        second = level_at(base + span_ps(144))
        if first == HIGH and second == LOW:
            sync = COMMAND
        elif first == LOW and second == HIGH:
            sync = DATA
        else:
            sync = None
            errors.append("sync")
        data = 0
        ones = 0
        for bit in range(17):
            centre = base + span_ps(192 + BIT * bit + 16)
            a = level_at(centre)
            b = level_at(centre + span_ps(HALF_BIT))
            if a == b or IDLE in (a, b) or CLASH in (a, b):
                errors.append(f"manchester bit {bit}")
            value = 1 if a == HIGH else 0
            ones += value
            if bit < 16:
                data = data << 1 | value
        if ones % 2 == 0:
            errors.append("parity")
        mid_target = base + span_ps(SYNC_HALF)
        near = times[bisect.bisect_left(times, mid_target - 40 * PERIOD_PS):
                     bisect.bisect_right(times, mid_target + 40 * PERIOD_PS)]
        mid = min(near, key=lambda t: abs(t - mid_target)) if near else mid_target
        words.append(Word(sync if sync is not None else DATA, data, not errors, base, mid, errors))
    leftover = abs(span - count) > 0.02
    if leftover:
        problems.append(f"transmission of {span:.3f} words")
    if strict:
        grid = HALF_BIT * PERIOD_PS
        for t, _ in edges[1:]:
            if (t - start_ps) % grid:
                problems.append(f"edge {(t - start_ps) / PERIOD_PS:.2f} clocks after the start is off the half-bit grid")
                break
    return words, leftover, problems


class LineMonitor:
    """Decodes every transmission of one bus view once it is idle again. The
    view's recorder in the testbench top keeps the edges, so the monitor
    wakes once a transmission."""

    def __init__(self, recorder, bus, strict=False):
        self.recorder = recorder
        self.bus = bus
        self.strict = strict
        self.listeners = []
        self.transmissions = []
        self.problems = []
        self.task = None
        # bit rate of a sender off nominal, by the start of its transmission
        self.rates = {}

    @property
    def start_ps(self):
        """Start of the transmission in progress, None while the view is idle."""
        return int(self.recorder.start_time.value) if int(self.recorder.busy.value) else None

    @property
    def last_ps(self):
        return int(self.recorder.last_time.value)

    def start(self):
        self.task = cocotb.start_soon(self.run())
        return self

    def stop(self):
        if self.task:
            self.task.cancel()
            self.task = None

    async def run(self):
        recorder = self.recorder
        while True:
            await ValueChange(recorder.ends)
            start = int(recorder.start_time.value)
            count = int(recorder.edges.value)
            offset = recorder.offset
            value = recorder.value
            edges = [(start + int(offset[k].value), PIN_LEVELS[int(value[k].value)]) for k in range(count)]
            if int(recorder.overflow.value):
                self.problems.append((start, f"more than {count} edges in one transmission"))
            self.finish(start, edges)

    def finish(self, start_ps, edges):
        end_ps = edges[-1][0]
        rate = self.rates.pop(start_ps, 1.0)
        words, leftover, problems = decode(edges, start_ps, end_ps, self.strict, rate)
        item = Transmission(self.bus, start_ps, end_ps, edges, words, leftover)
        for problem in problems:
            self.problems.append((item.start_ps, problem))
        self.transmissions.append(item)
        for listener in self.listeners:
            listener(item)


class LineDriver:
    """Drives one {p, n} input of the testbench from timed edge lists."""

    def __init__(self, signal):
        self.signal = signal
        self.busy_until = 0
        self.queue = []
        self.level = IDLE

    def put(self, level):
        self.level = level
        self.signal.value = {IDLE: 0, HIGH: 2, LOW: 1, CLASH: 3}[level]

    async def play(self, timed_edges):
        """timed_edges: (absolute ps, level), ascending."""
        for t, level in timed_edges:
            delay = t - now_ps()
            if delay > 0:
                await Timer(delay, "step")
            self.put(level)
        self.busy_until = now_ps()


def crossing_factors(pattern, rng):
    """Displacement of each zero crossing in turn, as a fraction of the peak:
    every crossing late, every one early, alternating, runs of early ones then
    runs of late ones, or each early or late at random."""
    if pattern == "late":
        while True:
            yield 1
    elif pattern == "early":
        while True:
            yield -1
    elif pattern == "alternating":
        sign = rng.choice((1, -1))
        while True:
            yield sign
            sign = -sign
    elif pattern == "runs":
        while True:
            for sign in (-1, 1):
                for _ in range(rng.randint(1, 40)):
                    yield sign
    elif pattern == "random_sign":
        while True:
            yield rng.choice((1, -1))
    else:
        raise ValueError(f"unknown crossing pattern {pattern}")


def jitter_edges(edges, origin_ps, jitter_ps, rng, keep=(), pattern=None, tied=(), rate=1.0):
    """Clock offsets to absolute ps, each crossing moved by up to jitter_ps.

    With a pattern every crossing moves by exactly jitter_ps, early or late
    as the pattern gives, and the crossings listed in tied all take the
    displacement of the first of them. A rate other than 1 stretches the
    offsets as a sender off the nominal bit rate does."""
    timed = []
    factors = crossing_factors(pattern, rng) if pattern else None
    tied_shift = None
    for k, (clocks, level) in enumerate(edges):
        t = origin_ps + round(clocks * PERIOD_PS / rate)
        inner = 0 < k < len(edges) - 1
        if factors is not None and inner:
            shift = next(factors) * jitter_ps
            if k in tied:
                tied_shift = shift if tied_shift is None else tied_shift
                shift = tied_shift
            t += shift
        elif jitter_ps and inner and k not in keep:
            t += rng.randint(-jitter_ps, jitter_ps)
        timed.append((t, level))
    for k in range(1, len(timed)):
        if timed[k][0] <= timed[k - 1][0]:
            timed[k] = (timed[k - 1][0] + 1, timed[k][1])
    return timed


def noise_burst(origin_ps, clocks, rng, shortest=2, longest=40, gaps=True):
    """Random levels that never hold long enough to form a sync."""
    timed = []
    t = origin_ps
    end = origin_ps + clocks * PERIOD_PS
    level = rng.choice((HIGH, LOW))
    while t < end:
        timed.append((t, level))
        t += rng.randint(shortest, longest) * PERIOD_PS + rng.randint(0, PERIOD_PS - 1)
        if level == IDLE:
            level = rng.choice((HIGH, LOW))
        elif gaps and rng.random() < 0.2:
            level = IDLE
        else:
            level = -level
    timed.append((max(t, end), IDLE))
    return timed


def glitch(origin_ps, clocks, level=HIGH):
    return [(origin_ps, level), (origin_ps + clocks * PERIOD_PS, IDLE)]


def level_train(origin_ps, widths, level=HIGH):
    """Levels of the given widths in clocks with no idle between them,
    alternating from level, and the idle line after the last."""
    timed = []
    time = origin_ps
    for width in widths:
        timed.append((time, level))
        time += width * PERIOD_PS
        level = -level
    timed.append((time, IDLE))
    return timed
