from dataclasses import dataclass

from cocotb.triggers import Event, Lock

from bus import COMMAND
from model import HealthEntry, decode_result
from regs import REGS

LOG_WINDOW = 4096


@dataclass
class LogEntry:
    slot: int
    tag: int
    code: int
    index: int
    bus: int
    attempt: int
    reserved: int
    detail: int

    @classmethod
    def decode(cls, slot, row0, row1):
        return cls(slot, row0, row1 & REGS.LOG_CODE_MASK, row1 >> REGS.LOG_INDEX_SHIFT & 0xFF,
                   row1 >> REGS.LOG_BUS_BIT & 1, row1 >> REGS.LOG_ATTEMPT_SHIFT & REGS.LOG_ATTEMPT_MASK,
                   row1 >> 20 & 0xFFF, row1 >> REGS.LOG_DETAIL_SHIFT)

    def describe(self):
        return (f"{REGS.event_name(self.code)} index {self.index} bus {self.bus} attempt {self.attempt}"
                f" detail 0x{self.detail:x} tag {self.tag}")


class LogReader:
    """Drains the event log ring the way host software would."""

    def __init__(self, host, base, size_log2):
        self.host = host
        self.base = base
        self.size = 1 << size_log2
        self.read_index = 0
        self.entries = []
        self.lock = Lock()
        self.stopped = Event()
        self.running = False

    @property
    def running(self):
        return not self.stopped.is_set()

    @running.setter
    def running(self, value):
        if value:
            self.stopped.clear()
        else:
            self.stopped.set()

    async def drain(self):
        async with self.lock:
            write_index = await self.host.reg_read(REGS.LOG_WR_INDEX) & 0x3FF
            if write_index >= self.size:
                raise AssertionError(f"LOG_WR_INDEX {write_index} outside a ring of {self.size}")
            moved = False
            while self.read_index != write_index:
                row0, row1 = await self.host.read_log_entry(self.base, self.read_index)
                self.entries.append(LogEntry.decode(self.read_index, row0, row1))
                self.read_index = (self.read_index + 1) % self.size
                moved = True
            if moved:
                await self.host.reg_write(REGS.LOG_RD_INDEX, self.read_index)
        return self.entries


class Checker:
    """Collects mismatches; a test ends with check() raising them all."""

    def __init__(self, log):
        self.log = log
        self.errors = []

    def expect(self, condition, message):
        if not condition:
            self.errors.append(message)
            self.log.error(message)
        return condition

    def equal(self, seen, expected, what):
        return self.expect(seen == expected, f"{what}: seen {fmt(seen)}, expected {fmt(expected)}")

    def check(self):
        if self.errors:
            shown = "\n  ".join(self.errors[:40])
            more = f"\n  ... {len(self.errors) - 40} more" if len(self.errors) > 40 else ""
            raise AssertionError(f"{len(self.errors)} mismatches:\n  {shown}{more}")


def fmt(value):
    if isinstance(value, int) and value > 9:
        return f"{value} (0x{value:x})"
    return repr(value)


# comparisons against the model


def attempts_on_pins(bench):
    return [(bus, start, item) for bus, start, item in bench.starts()]


def compare_starts(checker, model, bench, buffers=None):
    """Every attempt of the model against the transmissions at the pins, in order."""
    seen = attempts_on_pins(bench)
    expected = [(message, attempt) for message in model.messages for attempt in message.attempts]
    checker.equal(len(seen), len(expected), "transmissions at the pins")
    worst = 0
    for (bus, start, item), (message, attempt) in zip(seen, expected):
        what = f"descriptor {message.index} attempt {attempt.number}"
        checker.equal(bus, attempt.bus, f"{what}: bus")
        checker.expect(attempt.start <= start <= attempt.start + attempt.slack,
                       f"{what}: start {start}, expected {attempt.start}"
                       f" to {attempt.start + attempt.slack} ({start - attempt.start:+d} clocks)")
        worst = max(worst, abs(start - attempt.start))
        words = [(w.sync, w.data) for w in item.words]
        desc = message.descriptor
        sent = [(COMMAND, desc.command1)] + ([(COMMAND, desc.command2)] if desc.rt_rt else [])
        checker.equal(words[:len(sent)], sent, f"{what}: command words")
        checker.expect(all(w.valid for w in item.words), f"{what}: invalid word sent {item.words}")
        if buffers is not None and message.buffer is not None and desc.kind in (0, 4):
            data = buffers(message.buffer, desc.words)
            checker.equal([d for _, d in words[len(sent):]], data, f"{what}: data words")
    return worst


def compare_results(checker, model, rows):
    """The last end of each descriptor against its result row."""
    last = {}
    for message in model.messages:
        last[message.index] = message
    for index, message in sorted(last.items()):
        seen = decode_result(rows[index])
        for name, value in message.result_fields.items():
            if value is None:
                continue
            checker.equal(seen[name], value, f"descriptor {index} result {name}")
        checker.equal(seen["reserved"], 0, f"descriptor {index} result bit 63")


def compare_counters(checker, model, counters, base=None):
    base = base or {}
    for name, value in model.counters.items():
        checker.equal(counters[name], base.get(name, 0) + value, f"CNT_{name.upper()}")


def compare_log(checker, model, entries, overflow=0, window=LOG_WINDOW):
    """Predicted events against log entries, matched by content; a tag lies
    from the cause up to `window` clocks later."""
    remaining = list(entries)
    for entry in remaining:
        checker.equal(entry.reserved, 0, f"log slot {entry.slot} reserved bits")
    missing = []
    for event in model.expected_events():
        found = None
        for entry in remaining:
            if entry.code != event.code:
                continue
            if event.check_index and entry.index != event.index:
                continue
            if event.check_bus and entry.bus != event.bus:
                continue
            if event.check_attempt and entry.attempt != event.attempt:
                continue
            if abs((entry.detail & event.detail_mask) - (event.detail & event.detail_mask)) > event.detail_slack:
                continue
            if not event.cause - event.early <= entry.tag <= event.cause + window:
                continue
            found = entry
            break
        if found is None:
            if not event.optional:
                missing.append(event)
        else:
            remaining.remove(found)
    if overflow:
        checker.expect(len(missing) <= overflow,
                       f"{len(missing)} predicted log entries missing, only {overflow} dropped")
    else:
        for event in missing:
            checker.errors.append(f"log entry missing: {event.describe()}")
    for entry in remaining:
        checker.errors.append(f"log entry not predicted: {entry.describe()}")


async def read_counters(host):
    names = ("completed", "failed", "skipped", "late", "overrun")
    offsets = (REGS.CNT_COMPLETED, REGS.CNT_FAILED, REGS.CNT_SKIPPED, REGS.CNT_LATE, REGS.CNT_OVERRUN)
    return {name: await host.reg_read(offset) for name, offset in zip(names, offsets)}


async def compare_health(checker, model, host, rts=range(31), window=LOG_WINDOW):
    demoted = [0, 0]
    for rt in rts:
        for bus in (0, 1):
            expected = model.health.get((rt, bus), HealthEntry())
            row0, row1 = await host.health_entry(rt, bus)
            what = f"health RT {rt} bus {'AB'[bus]}"
            checker.equal(row0, expected.row0(), f"{what} row 0")
            if expected.last_good_cause is None:
                checker.equal(row1, 0, f"{what} last_good")
            else:
                checker.expect(expected.last_good_cause - 4 <= row1 <= expected.last_good_cause + window,
                               f"{what}: last_good {row1}, cause at {expected.last_good_cause}")
            if expected.demoted:
                demoted[bus] |= 1 << rt
    checker.equal(await host.reg_read(REGS.DEMOTED_A), demoted[0], "DEMOTED_A")
    checker.equal(await host.reg_read(REGS.DEMOTED_B), demoted[1], "DEMOTED_B")


# the three invariants


def check_one_transmitter(checker, bench):
    """Invariant 1: the SV tally, and no overlap of the two buses' transmissions."""
    violations = int(bench.dut.violations.value) - bench.violations
    checker.equal(violations, 0, "invariant 1 violations counted at the pins in this test")
    spans = sorted((item.start_ps, item.end_ps, monitor.bus)
                   for monitor in bench.pins for item in monitor.transmissions)
    for (start, end, bus), (next_start, _, next_bus) in zip(spans, spans[1:]):
        if next_bus != bus:
            checker.expect(next_start >= end, f"bus {'AB'[next_bus]} started at {bench.timebase.cycle(next_start)}"
                                              f" while bus {'AB'[bus]} transmitted")
    for monitor in bench.pins:
        for start_ps, problem in monitor.problems:
            checker.errors.append(f"bus {'AB'[monitor.bus]} transmission at {bench.timebase.cycle(start_ps)}: {problem}")


@dataclass
class Entry:
    frame: int
    index: int
    target: int
    next_tick: int
    out_of_order: bool = False


def schedule_entries(lists, ticks, minor_count, frames=None):
    entries = []
    count = len(ticks) if frames is None else frames
    for frame in range(count):
        previous = None
        next_tick = ticks[frame + 1] if frame + 1 < len(ticks) else None
        for index, offset in lists[frame % minor_count] if frame % minor_count < len(lists) else []:
            out_of_order = previous is not None and offset < previous
            previous = offset
            entries.append(Entry(frame, index, ticks[frame] + offset, next_tick, out_of_order))
    return entries


def check_ends(checker, entries, descriptors, policies, first_rows, last_rows, log_entries, extra_ends=None):
    """Invariant 2: every scheduled entry ends exactly once within its retry bound."""
    expected = {}
    for entry in entries:
        expected[entry.index] = expected.get(entry.index, 0) + 1
    for index, count in (extra_ends or {}).items():
        expected[index] = expected.get(index, 0) + count
    for index, count in sorted(expected.items()):
        before = decode_result(first_rows[index])["end_count"]
        after = decode_result(last_rows[index])["end_count"]
        checker.equal((after - before) & 0xFF, count & 0xFF, f"descriptor {index}: ends by end count")
        bound = 1 + policies[descriptors[index].policy].retries
        attempts = decode_result(last_rows[index])["attempts"]
        checker.expect(attempts <= bound, f"descriptor {index}: {attempts} attempts, bound {bound}")
    for entry in log_entries:
        if entry.code in (REGS.EV_END_COMPLETED, REGS.EV_END_FAILED, REGS.EV_END_SKIPPED):
            if entry.index not in descriptors:
                checker.errors.append(f"end logged for descriptor {entry.index}, never run")
                continue
            bound = 1 + policies[descriptors[entry.index].policy].retries
            attempts = entry.detail >> 4 & 0xF
            checker.expect(attempts <= bound, f"log slot {entry.slot}: {attempts} attempts, bound {bound}")


def check_late_starts(checker, bench, entries, descriptors, log_entries, late_count, overflow):
    """Invariant 3: no start is late without a LATE_START entry or, with a
    full log, the CNT_LATE count."""
    claimed = set()
    late = []
    by_command = {}
    for number, entry in enumerate(entries):
        by_command.setdefault(descriptors[entry.index].command1, []).append(number)
    for bus, start, item in bench.starts():
        if not item.words:
            continue
        candidates = [n for n in by_command.get(item.words[0].data, [])
                      if n not in claimed and entries[n].target - 1 <= start
                      and (entries[n].next_tick is None or start < entries[n].next_tick)]
        if not candidates:
            continue
        number = max(candidates, key=lambda n: entries[n].target)
        claimed.add(number)
        entry = entries[number]
        lateness = start - entry.target
        if lateness > 1 and not entry.out_of_order:
            late.append((entry, lateness, start))
    records = [e for e in log_entries if e.code == REGS.EV_LATE_START]
    unrecorded = []
    for entry, lateness, start in late:
        match = next((r for r in records if r.index == entry.index and abs(r.detail - lateness) <= 1), None)
        if match is None:
            unrecorded.append((entry, lateness, start))
        else:
            records.remove(match)
    if overflow:
        checker.expect(late_count >= len(late),
                       f"{len(late)} late starts, CNT_LATE {late_count} with a full log")
    else:
        for entry, lateness, start in unrecorded:
            checker.errors.append(f"descriptor {entry.index} frame {entry.frame} started {lateness} clocks late"
                                  f" at {start} with no LATE_START entry")
    checker.expect(late_count >= len(late), f"CNT_LATE {late_count} below {len(late)} late starts seen")
    return late

