import random
from dataclasses import dataclass

import cocotb

from bus import (COMMAND, DATA, HIGH, IDLE, PERIOD_PS, SYNC_HALF, WORD, LineDriver, LineMonitor, jitter_edges,
                 level_train, noise_burst, segments_to_edges, word_segments)
from rt_model import Activity, RxWord, command_word

NOMINAL_SYNC = 96


@dataclass
class LineWord:
    """One word as a sender puts it on a line, with the faults it carries.

    gap is the idle time before the word, in clocks, after the previous
    word of the same send (0 is contiguous)."""
    data: int
    sync: int = DATA
    parity_error: bool = False
    manchester_bit: int = None
    bits: int = 16
    sync_half: int = NOMINAL_SYNC
    gap: int = 0

    @property
    def valid(self):
        return not self.parity_error and self.manchester_bit is None and self.bits == 16

    @property
    def delivered(self):
        return self.sync_half == NOMINAL_SYNC


def cmd(rt, transmit, subaddress, field, **faults):
    return LineWord(command_word(rt, transmit, subaddress, field), COMMAND, **faults)


def data(value, **faults):
    return LineWord(value & 0xFFFF, DATA, **faults)


def status(value, **faults):
    return LineWord(value & 0xFFFF, COMMAND, **faults)


class Source:
    """A sender on both lines: the bus controller, a transmitting RT or noise.

    send() places the mid-sync crossing of the first word in pin cycle s of
    rx_p/rx_n and returns what the block's decoder must deliver."""

    def __init__(self, bench, signals, name, seed=1):
        self.bench = bench
        self.name = name
        self.drivers = [LineDriver(signal) for signal in signals]
        self.random = random.Random(seed)
        self.tasks = []

    def line_ps(self, pin_cycle):
        return self.bench.timebase.ps(pin_cycle) + PERIOD_PS // 2 - self.bench.xcvr_delay_ps

    def send(self, bus, words, s, jitter_ps=0, pattern=None):
        segments = []
        records = []
        offset = 0
        for k, word in enumerate(words):
            if k and word.gap:
                segments.append((IDLE, word.gap))
                offset += word.gap
            options = {"parity_error": word.parity_error, "manchester_error_bit": word.manchester_bit,
                       "bits": word.bits, "sync_half": word.sync_half}
            segments += word_segments(word.data, word.sync, **options)
            if word.delivered:
                records.append(RxWord(bus, s + offset, word.sync, word.data, word.valid, self.name))
            else:
                records.append(Activity(bus, s + offset - NOMINAL_SYNC, s + offset - NOMINAL_SYNC + 2 * word.sync_half))
            offset += WORD - (16 - word.bits) * 64 - 2 * (NOMINAL_SYNC - word.sync_half)
        edges = segments_to_edges(segments)
        start_ps = self.line_ps(s) - SYNC_HALF * PERIOD_PS
        if jitter_ps or pattern:
            timed = jitter_edges(edges, start_ps, jitter_ps, self.random, keep={1}, pattern=pattern)
        else:
            timed = [(start_ps + clocks * PERIOD_PS, level) for clocks, level in edges]
        self.tasks.append(cocotb.start_soon(self.drivers[bus].play(timed)))
        return records

    def noise(self, bus, start, clocks, gaps=False):
        """A burst that never forms a sync, reaching the pins in cycle start."""
        timed = noise_burst(self.line_ps(start), clocks, self.random, gaps=gaps)
        self.tasks.append(cocotb.start_soon(self.drivers[bus].play(timed)))
        return [Activity(bus, start, start + clocks)]

    def glitch(self, bus, start, clocks=2, level=HIGH):
        return self.pulses(bus, start, [clocks], level)

    def pulses(self, bus, start, widths, level=HIGH):
        """Levels of the given widths with no idle between them, alternating
        from level, reaching the pins in cycle start."""
        timed = level_train(self.line_ps(start), widths, level)
        self.tasks.append(cocotb.start_soon(self.drivers[bus].play(timed)))
        return [Activity(bus, start, start + sum(widths), level_end=start + widths[0])]


class BusController(Source):
    """Commands and data words of a bus controller, with any fault."""

    def message(self, bus, s, command, words=(), **options):
        return self.send(bus, [command] + list(words), s, **options)

    def receive(self, bus, s, rt, subaddress, values, **options):
        """A receive command and its data words, contiguous."""
        words = [cmd(rt, 0, subaddress, len(values) & 31)] + [data(v) for v in values]
        return self.send(bus, words, s, **options)

    def transmit(self, bus, s, rt, subaddress, count):
        return self.send(bus, [cmd(rt, 1, subaddress, count & 31)], s)

    def mode(self, bus, s, rt, code, transmit=None, value=None, subaddress=0):
        if transmit is None:
            transmit = not (code >= 16 and value is not None)
        words = [cmd(rt, transmit, subaddress, code)]
        if value is not None:
            words.append(data(value))
        return self.send(bus, words, s)

    def rt_rt(self, bus, s, receiver, transmitter, subaddress_in, subaddress_out, count):
        return self.send(bus, [cmd(receiver, 0, subaddress_in, count & 31),
                               cmd(transmitter, 1, subaddress_out, count & 31)], s)


class TransmittingRt(Source):
    """The sending RT of an RT-RT transfer: status then data words, or any
    of its faults (silent, late, wrongly addressed, busy, message error)."""

    def answer(self, bus, s, address, values, flags=0, fault=None, data_faults=None):
        if fault == "silent":
            return []
        sync = DATA if fault == "data_sync" else COMMAND
        status_word = (address & 31) << 11 | flags
        if fault == "wrong_address":
            status_word ^= 1 << 11
        words = [LineWord(status_word, sync, parity_error=fault == "parity")]
        words += [data(v) for v in values]
        for k, faults in (data_faults or {}).items():
            for key, value in faults.items():
                setattr(words[1 + k], key, value)
        return self.send(bus, words, s)


class PinMonitor:
    """Decodes the block's transmit pins of both buses and keeps each word
    with the pin cycle at which its transmission started."""

    def __init__(self, bench):
        self.bench = bench
        self.monitors = [LineMonitor(bench.dut.u_pins_a_monitor, 0, strict=True),
                         LineMonitor(bench.dut.u_pins_b_monitor, 1, strict=True)]

    def start(self):
        for monitor in self.monitors:
            monitor.start()

    def clear(self):
        for monitor in self.monitors:
            monitor.transmissions.clear()
            monitor.problems.clear()

    def transmissions(self):
        """(bus, start cycle, end cycle, words) in order of start."""
        found = []
        timebase = self.bench.timebase
        for monitor in self.monitors:
            for item in monitor.transmissions:
                found.append((monitor.bus, timebase.cycle(item.start_ps), timebase.cycle(item.end_ps), item))
        return sorted(found, key=lambda entry: entry[1])

    def problems(self):
        return [(m.bus, self.bench.timebase.cycle(t), text) for m in self.monitors for t, text in m.problems]

    def busy(self):
        return any(m.start_ps is not None for m in self.monitors)
