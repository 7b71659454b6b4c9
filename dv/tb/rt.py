import itertools
import random
from collections import Counter
from dataclasses import dataclass, replace

import cocotb

from bus import (COMMAND, DATA, MID_PARITY, PERIOD_PS, SYNC_HALF, SYNC_TO_PARITY, WORD, LineDriver, jitter_edges,
                 segments_to_edges, word_segments)

BROADCAST = 31

# status word bits
STATUS_MESSAGE_ERROR = 1 << 10
STATUS_INSTRUMENTATION = 1 << 9
STATUS_SERVICE_REQUEST = 1 << 8
STATUS_BROADCAST_RECEIVED = 1 << 4
STATUS_BUSY = 1 << 3
STATUS_SUBSYSTEM_FLAG = 1 << 2
STATUS_DYNAMIC_BUS = 1 << 1
STATUS_TERMINAL_FLAG = 1 << 0

# mode codes that read back the retained status
MODE_TRANSMIT_STATUS = 2
MODE_TRANSMIT_LAST_COMMAND = 18


def command(rt, transmit, subaddress, count):
    return (rt & 31) << 11 | int(bool(transmit)) << 10 | (subaddress & 31) << 5 | count & 31


def mode_command(rt, transmit, code, subaddress=0):
    return command(rt, transmit, subaddress, code)


@dataclass(frozen=True)
class Command:
    word: int

    @property
    def rt(self):
        return self.word >> 11 & 31

    @property
    def transmit(self):
        return bool(self.word >> 10 & 1)

    @property
    def subaddress(self):
        return self.word >> 5 & 31

    @property
    def field(self):
        return self.word & 31

    @property
    def is_mode(self):
        return self.subaddress in (0, 31)

    @property
    def count(self):
        return self.field or 32

    @property
    def broadcast(self):
        return self.rt == BROADCAST

    @property
    def mode_data(self):
        return self.is_mode and self.field >= 16


def expected_exchange(cmd):
    """(data words the bus controller sends, data words the RT returns) for a
    single command that is not part of an RT-RT transfer."""
    if cmd.is_mode:
        if not cmd.mode_data:
            return 0, 0
        return (0, 1) if cmd.transmit else (1, 0)
    return (0, cmd.count) if cmd.transmit else (cmd.count, 0)


@dataclass
class Reply:
    """What an RT does with one command addressed to it.

    kind: good, mute, busy, msg_error, wrong_address, data_sync, bad_sync,
    wrong_bus, noisy or wrong_count. A late reply is a good one whose
    response_time is beyond the timeout. A noisy reply whose corruption is
    cut goes idle cut_bits bits after the sync of its corrupt word, as a
    sender that fails mid-word.
    """
    kind: str = "good"
    response_time: int = 400
    flags: int = 0
    count_delta: int = 0
    trailing_data: int = 0
    corruption: str = "parity"
    corrupt_word: int = 0
    jitter_ps: int = 0
    jitter_pattern: str = None
    unsolicited: bool = False
    cut_bits: int = 0
    # bit rate against nominal, 1.001 for a sender 0.1 % fast
    rate: float = 1.0


class Behaviour:
    """Replies of one RT: a sequence for its first commands, then per bus, then a default."""

    def __init__(self, default=None, per_bus=None, sequence=None, buses=(0, 1)):
        self.default = default or Reply()
        self.per_bus = per_bus or {}
        self.sequence = list(sequence or [])
        self.buses = set(buses)

    def reply(self, bus, count):
        if bus not in self.buses:
            return Reply(kind="mute")
        if count < len(self.sequence):
            item = self.sequence[count]
            return item.get(bus, self.default) if isinstance(item, dict) else item
        return self.per_bus.get(bus, self.default)


def status_word(rt, reply):
    status = (rt & 31) << 11 | reply.flags
    if reply.kind == "busy":
        status |= STATUS_BUSY
    elif reply.kind == "msg_error":
        status |= STATUS_MESSAGE_ERROR
    elif reply.kind == "wrong_address":
        status = status & 0x07FF | ((rt ^ 16) & 31) << 11
    return status


@dataclass
class Response:
    """Words an RT puts on a bus: (sync, data, corruption or None)."""
    rt: int
    bus: int
    words: list
    reply: Reply
    junk: bool = False

    @property
    def status(self):
        return self.words[0][1] if self.words else None


def build_response(rt, reply, bus, returned, data, cmd=None):
    """The response of RT rt to a command after which it returns `returned`
    data words (data supplies them). Busy and message-error replies are
    status only unless trailing_data asks for more."""
    if reply.kind == "mute":
        return None
    retained = cmd is not None and cmd.is_mode and cmd.field in (MODE_TRANSMIT_STATUS, MODE_TRANSMIT_LAST_COMMAND)
    words = [[DATA if reply.kind == "data_sync" else COMMAND, status_word(rt, reply), None]]
    if reply.kind in ("busy", "msg_error") and not retained:
        count = reply.trailing_data
    else:
        count = max(0, returned + (reply.count_delta if reply.kind == "wrong_count" else 0))
    words += [[DATA, data[k % len(data)] if data else 0, None] for k in range(count)]
    if reply.kind == "noisy" and reply.corrupt_word < len(words):
        words[reply.corrupt_word][2] = reply.corruption
        if reply.corruption == "cut":
            del words[reply.corrupt_word + 1:]
    target = 1 - bus if reply.kind == "wrong_bus" else bus
    return Response(rt, target, [tuple(w) for w in words], reply, junk=reply.kind == "bad_sync")


def response_word_segments(response):
    """(level, clocks) of each word of a response, a list a word."""
    words = []
    for k, (sync, data, corruption) in enumerate(response.words):
        options = {}
        if corruption == "parity":
            options["parity_error"] = True
        elif corruption == "manchester":
            options["manchester_error_bit"] = 7
        elif corruption == "bit_count":
            options["bits"] = 15
        elif corruption == "cut":
            options["cut"] = response.reply.cut_bits
        if response.junk and k == 0:
            options["sync_half"] = 40
        words.append(word_segments(data, sync, **options))
    return words


def response_segments(response):
    return [segment for word in response_word_segments(response) for segment in word]


@dataclass
class Received:
    rt: int
    bus: int
    cycle: int
    sync: int
    data: int
    valid: bool


@dataclass
class Sent:
    rt: int
    bus: int
    mid_cycle: int
    words: list
    kind: str
    # pin cycle of every word's S, kept for a sender off the nominal bit rate
    mid_cycles: list = None

    def word_mid(self, k):
        """Pin cycle of the S of word k of the response."""
        return self.mid_cycles[k] if self.mid_cycles else self.mid_cycle + WORD * k


class Terminal:
    def __init__(self, address, behaviour=None, seed=0):
        self.address = address
        self.behaviour = behaviour or Behaviour()
        self.random = random.Random(seed * 131 + address)
        self.commands = 0
        self.received = []
        self.sent = []
        self.last_command = 0

    def transmit_data(self, subaddress, count):
        return [self.random.randrange(0x10000) for _ in range(count)]


class RtSet:
    """All remote terminals, answering on the line of either bus."""

    def __init__(self, bench, seed=1, addresses=range(31)):
        self.bench = bench
        self.timebase = bench.timebase
        self.delay_ps = bench.xcvr_delay_ps
        self.random = random.Random(seed)
        self.terminals = {rt: Terminal(rt, seed=seed) for rt in addresses}
        self.drivers = [LineDriver(bench.dut.rt_a), LineDriver(bench.dut.rt_b)]
        self.junk = [LineDriver(bench.dut.junk_a), LineDriver(bench.dut.junk_b)]
        self.own_starts = [dict(), dict()]
        self.pending = [None, None]
        self.problems = []
        self.patterns = None
        self.pattern_counts = Counter()
        for bus, monitor in enumerate(bench.lines):
            monitor.listeners.append(self.on_transmission)

    def clear(self):
        for terminal in self.terminals.values():
            terminal.commands = 0
            terminal.received.clear()
            terminal.sent.clear()
        self.pending = [None, None]
        self.problems.clear()

    def pattern_replies(self, jitter_ps, patterns):
        """From now on every reply without a crossing pattern of its own takes
        the next of these patterns, at jitter_ps."""
        self.patterns = (jitter_ps, itertools.cycle(patterns))

    def behave(self, rt, behaviour):
        self.terminals[rt].behaviour = behaviour

    def terminal(self, rt):
        return self.terminals.get(rt)

    def received_by(self, rt):
        return self.terminals[rt].received

    # line events

    def on_transmission(self, item):
        own = self.own_starts[item.bus].pop(item.start_ps, None)
        if own is not None:
            self.on_response(item, own)
            return
        if not item.words or item.words[0].sync != COMMAND or not item.words[0].valid:
            return
        self.on_command(item)

    def log_words(self, rt, item, words):
        for word in words:
            self.terminals[rt].received.append(
                Received(rt, item.bus, self.timebase.cycle(word.start_ps), word.sync, word.data, word.valid))

    def on_command(self, item):
        bus = item.bus
        words = item.words
        self.pending[bus] = None
        p_ps = words[-1].start_ps + MID_PARITY * PERIOD_PS
        p_cycle = self.timebase.cycle(p_ps)
        first = Command(words[0].data)
        if len(words) >= 2 and words[1].sync == COMMAND:
            second = Command(words[1].data)
            self.on_rt_rt(item, first, second, p_cycle)
            return
        previous = {}
        for rt in self.terminals:
            if first.broadcast or rt == first.rt:
                self.log_words(rt, item, words)
                previous[rt] = self.terminals[rt].last_command
                self.terminals[rt].last_command = first.word
        if first.broadcast or first.rt not in self.terminals:
            return
        terminal = self.terminals[first.rt]
        reply = terminal.behaviour.reply(bus, terminal.commands)
        terminal.commands += 1
        _, returned = expected_exchange(first)
        if first.is_mode and first.field == MODE_TRANSMIT_LAST_COMMAND:
            data = [previous[first.rt]]
        else:
            data = terminal.transmit_data(first.subaddress, returned)
        response = build_response(first.rt, reply, bus, returned, data, first)
        if response is not None:
            self.send_at_pin_cycle(response, p_cycle + reply.response_time)

    def on_rt_rt(self, item, receive, transmit, p_cycle):
        bus = item.bus
        for rt in self.terminals:
            if rt == transmit.rt:
                self.log_words(rt, item, item.words[1:2])
            if receive.broadcast or rt == receive.rt:
                self.log_words(rt, item, item.words[0:1])
        receiver_reply = None
        if not receive.broadcast and receive.rt in self.terminals:
            terminal = self.terminals[receive.rt]
            receiver_reply = terminal.behaviour.reply(bus, terminal.commands)
            terminal.commands += 1
        if transmit.rt in self.terminals:
            terminal = self.terminals[transmit.rt]
            reply = terminal.behaviour.reply(bus, terminal.commands)
            terminal.commands += 1
            data = terminal.transmit_data(transmit.subaddress, transmit.count)
            response = build_response(transmit.rt, reply, bus, transmit.count, data, transmit)
            if response is not None:
                self.send_at_pin_cycle(response, p_cycle + reply.response_time)
        self.pending[bus] = (receive, transmit, receiver_reply)
        if receiver_reply is not None and receiver_reply.unsolicited:
            response = build_response(receive.rt, receiver_reply, bus, 0, [])
            if response is not None:
                self.send_at_pin_cycle(response, p_cycle + receiver_reply.response_time)

    def on_response(self, item, response):
        """An RT's own words went out; in RT-RT the receiving RT takes them."""
        bus = item.bus
        pending = self.pending[bus]
        if pending is None:
            return
        receive, transmit, receiver_reply = pending
        if response.rt != transmit.rt or response.bus != bus:
            return
        self.pending[bus] = None
        data = item.words[1:]
        for rt in self.terminals:
            if receive.broadcast and rt != transmit.rt or rt == receive.rt:
                self.log_words(rt, item, data)
        complete = (len(item.words) == transmit.count + 1 and all(w.valid for w in item.words)
                    and item.words[0].sync == COMMAND and item.words[0].data >> 11 == transmit.rt
                    and not item.words[0].data & (STATUS_BUSY | STATUS_MESSAGE_ERROR))
        if receive.broadcast or receiver_reply is None or receiver_reply.unsolicited or not complete:
            return
        reply = build_response(receive.rt, receiver_reply, bus, 0, [])
        if reply is None:
            return
        mid_ps = item.words[-1].mid_ps + (SYNC_TO_PARITY + receiver_reply.response_time) * PERIOD_PS
        self.send_at_line_mid(reply, mid_ps)

    # drive

    def send_at_pin_cycle(self, response, s_cycle):
        """Put the first mid-sync crossing in pin cycle s_cycle of rx_p/rx_n."""
        mid_pin_ps = self.timebase.ps(s_cycle) + PERIOD_PS // 2
        self.send_at_line_mid(response, mid_pin_ps - self.delay_ps)

    def send_at_line_mid(self, response, mid_ps):
        rate = response.reply.rate
        start_ps = mid_ps - round(SYNC_HALF * PERIOD_PS / rate)
        if start_ps <= cocotb.utils.get_sim_time("step"):
            self.problems.append(f"RT {response.rt}: response time too short to answer")
            return
        edges = segments_to_edges(response_segments(response))
        reply = response.reply
        if self.patterns and not reply.jitter_pattern:
            jitter_ps, patterns = self.patterns
            reply = replace(reply, jitter_ps=jitter_ps, jitter_pattern=next(patterns))
        if reply.jitter_pattern:
            self.pattern_counts[reply.jitter_pattern] += 1
            timed = self.patterned(edges, start_ps, reply)
            mid_ps = dict(zip([offset for offset, _ in edges], [t for t, _ in timed])).get(SYNC_HALF, mid_ps)
        else:
            timed = jitter_edges(edges, start_ps, reply.jitter_ps, self.random, keep={1}, rate=rate)
        driver = self.junk[response.bus] if response.junk else self.drivers[response.bus]
        if not response.junk:
            self.own_starts[response.bus][timed[0][0]] = response
        mid_cycles = None
        if rate != 1.0:
            self.bench.lines[response.bus].rates[timed[0][0]] = rate
            times = dict(zip([offset for offset, _ in edges], [t for t, _ in timed]))
            mids = [times.get(SYNC_HALF + k * WORD) for k in range(len(response.words))]
            if not response.junk and None not in mids:
                mid_cycles = [self.timebase.cycle(t + self.delay_ps) for t in mids]
        pin_mid = self.timebase.cycle(mid_ps + self.delay_ps)
        self.terminals[response.rt].sent.append(
            Sent(response.rt, response.bus, pin_mid, [w[1] for w in response.words], response.reply.kind,
                 mid_cycles))
        cocotb.start_soon(driver.play(timed))

    def patterned(self, edges, start_ps, reply):
        """Every crossing at exactly the reply's jitter, in its pattern. The
        mid-sync crossings of all words take the first one's displacement,
        and the whole response moves back by that displacement, short of at
        most a quarter clock, so each S stays in the pin cycle that the
        response time names and on the 1280-clock grid that the model keeps.

        The quarter clock keeps S clear of the clock edges, where the delay
        line of the Verilator build moves an edge by a cycle."""
        offsets = {offset: k for k, (offset, _) in enumerate(edges)}
        mids = [offsets[offset] for offset in range(SYNC_HALF, edges[-1][0], WORD) if offset in offsets]
        timed = jitter_edges(edges, start_ps, reply.jitter_ps, self.random, pattern=reply.jitter_pattern,
                             tied=set(mids), rate=reply.rate)
        if not mids:
            return timed
        first = mids[0]
        shift = timed[first][0] - (start_ps + round(edges[first][0] * PERIOD_PS / reply.rate))
        quarter = PERIOD_PS // 4
        rest = shift - round(shift / PERIOD_PS) * PERIOD_PS
        back = shift - max(-quarter, min(quarter, rest))
        return [(t - back, level) for t, level in timed]
