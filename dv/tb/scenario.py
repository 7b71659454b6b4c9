from dataclasses import replace

import cocotb

from bench import start_log_reader
from model import RECEIVES, TRANSMITS, Descriptor, Model, Settings, decode_result
from monitors import (Checker, LogReader, check_ends, check_late_starts, check_one_transmitter, compare_counters,
                      compare_health, compare_log, compare_results, compare_starts, read_counters,
                      schedule_entries)
from regs import REGS
from rt import command

LIST_BASE = 0x3000
LOG_BASE = 0x3800
LOG_SIZE = 7
DATA_END_ROW = LIST_BASE // 8


class Scenario:
    """Descriptors, buffers and a schedule laid out in the message RAM, run
    on the block and predicted by the model."""

    def __init__(self, bench, settings=None, name="scenario"):
        self.bench = bench
        self.name = name
        self.host = bench.host
        settings = settings or Settings()
        self.settings = replace(settings, log_base=LOG_BASE, log_size=LOG_SIZE).effective()
        self.descriptors = {}
        self.lists = [[] for _ in range(self.settings.minor_count)]
        self.memory = {}
        self.next_row = REGS.DATA_ROW_BASE
        self.behaviours = {}
        self.first_rows = {}
        self.last_rows = {}
        self.ticks = []
        self.frames = 0
        self.log = LogReader(self.host, LOG_BASE, LOG_SIZE)
        self.reader = None
        self.checker = Checker(bench.dut._log)
        self.model = None
        self.counters = None
        self.health_changes = []

    # layout

    def allocate(self, words, tagged=False):
        rows = -(-words // (2 if tagged else 4)) or 1
        row = self.next_row
        if row + rows > DATA_END_ROW:
            raise ValueError("data buffers run into the schedule lists")
        self.next_row += rows
        return row

    def fill(self, row, words):
        for k, word in enumerate(words):
            self.memory[8 * row + 2 * k] = word

    def buffer_words(self, row, count):
        return [self.memory.get(8 * row + 2 * k, 0) for k in range(count)]

    def add(self, index, descriptor):
        self.descriptors[index] = descriptor
        return descriptor

    def behave(self, rt, behaviour):
        self.behaviours[rt] = behaviour
        self.bench.rts.behave(rt, behaviour)

    def schedule(self, minor, index, offset):
        self.lists[minor].append((index, offset))

    def pack(self, indices, spare=3000, first_offset=0):
        """Lay the descriptors out over the minor frames, each at the worst-case
        end of the one before it plus GAP and `spare` clocks; returns the
        number of frames used."""
        settings = self.settings
        limit = settings.minor_period - spare
        minor = 0
        offset = first_offset
        for index in indices:
            descriptor = self.descriptors[index]
            span = descriptor.duration(settings, settings.policies[descriptor.policy]) + settings.gap + spare
            if self.lists[minor] and offset + span > limit:
                minor += 1
                offset = first_offset
                if minor == len(self.lists):
                    raise ValueError("the schedule does not fit in MINOR_COUNT frames")
            self.schedule(minor, index, offset)
            offset += span
        return minor + 1

    def guard(self, frames, index=255, rt=30):
        """Close the schedule with a minor frame that never begins, holding one
        plain BC-RT, so the lookahead past the last frame run finds a message
        that waits for its tick."""
        row = self.allocate(1)
        self.fill(row, [0x6A55])
        self.add(index, Descriptor(command(rt, 0, 1, 1), buffer0=row))
        self.lists = self.lists[:frames] + [[(index, 0)]]
        self.settings.minor_count = frames + 1
        self.guard_index = index

    def layout(self, indices, spare=3000):
        frames = self.pack(indices, spare)
        self.guard(frames)
        return frames

    # block set-up

    async def load(self):
        host = self.host
        for index, descriptor in self.descriptors.items():
            await host.write_descriptor(index, descriptor.row())
        halves = {}
        for byte, word in self.memory.items():
            halves.setdefault(byte & ~3, {})[byte & 2] = word
        for address, pair in sorted(halves.items()):
            strb = (0x3 if 0 in pair else 0) | (0xC if 2 in pair else 0)
            await host.write32(address, pair.get(0, 0) | pair.get(2, 0) << 16, strb=strb)
        byte = LIST_BASE
        for minor, entries in enumerate(self.lists):
            await host.write_list(byte, entries)
            await host.write_minor(minor, byte, len(entries))
            byte += 4 * max(1, len(entries))
        for index in self.descriptors:
            self.first_rows[index] = await host.read_result(index)

    async def program(self, start_time=0):
        settings = replace(self.settings, start_time=start_time)
        await self.bench.program(settings)

    async def run_frames(self, frames, lead=3000, aperiodic=False):
        """Run `frames` minor frames from a tick `lead` clocks after ENABLE,
        stop the sync strobe after the last tick and wait for the buses to
        go quiet."""
        await self.begin(frames, lead, aperiodic)
        await self.end()

    async def begin(self, frames, lead=3000, aperiodic=False):
        bench = self.bench
        await self.program(start_time=bench.now())
        self.reader = start_log_reader(bench, self.log)
        await bench.enable(aperiodic=aperiodic)
        first = bench.now() + lead
        period = self.settings.minor_period
        await bench.sync(first, period)
        self.ticks = bench.ticks(first, period, frames)
        self.frames = frames
        self.stopper = cocotb.start_soon(self.stop_sync())

    async def stop_sync(self):
        await self.bench.wait_until(self.ticks[-1] + 16)
        self.bench.sync_off()

    async def end(self):
        bench = self.bench
        await self.stopper
        last = self.lists[(self.frames - 1) % self.settings.minor_count]
        await bench.wait_until(self.ticks[-1] + max((offset for _, offset in last), default=0) + 16)
        await bench.quiet(self.settings.timeout + self.settings.gap + 4000)

    def target(self, index, occurrence=0):
        """T0 + offset of a scheduled descriptor, once the ticks are known."""
        found = [self.ticks[frame] + offset for frame in range(self.frames)
                 for entry, offset in self.lists[frame % self.settings.minor_count] if entry == index]
        return found[occurrence]

    async def collect(self):
        self.log.running = False
        await self.reader
        await self.log.drain()
        for index in self.descriptors:
            self.last_rows[index] = await self.host.read_result(index)
        self.counters = await read_counters(self.host)
        self.overflow = await self.host.reg_read(REGS.LOG_OVERFLOW)

    # prediction and checks

    def predict(self, **options):
        end_counts = {index: row >> REGS.RES_END_COUNT_SHIFT & REGS.RES_END_COUNT_MASK
                      for index, row in self.first_rows.items()}
        self.model = Model(self.settings, self.descriptors, self.behaviours, end_counts, **options)
        self.model.health_changes = list(self.health_changes)
        self.model.run_frames(self.lists, self.ticks, self.frames)
        return self.model

    async def verify(self, health=True):
        checker = self.checker
        model = self.model
        bench = self.bench
        worst = compare_starts(checker, model, bench, self.buffer_words)
        compare_results(checker, model, self.last_rows)
        compare_counters(checker, model, self.counters)
        compare_log(checker, model, self.log.entries, self.overflow)
        self.compare_data()
        if health:
            await compare_health(checker, model, self.host)
        check_one_transmitter(checker, bench)
        entries = schedule_entries(self.lists, self.ticks, self.settings.minor_count, self.frames)
        check_ends(checker, entries, self.descriptors, self.settings.policies, self.first_rows, self.last_rows,
                   self.log.entries)
        check_late_starts(checker, bench, entries, self.descriptors, self.log.entries, self.counters["late"],
                          self.overflow)
        for problem in bench.rts.problems:
            checker.errors.append(problem)
        self.dump()
        return worst

    def dump(self, path=None):
        """Prediction, observation and mismatches, for reading after a failure."""
        name = path or f"{self.name}.trace"
        timebase = self.bench.timebase
        with open(name, "w") as out:
            out.write(f"ticks {self.ticks}\n")
            for message in self.model.messages:
                out.write(f"model descriptor {message.index} frame {message.frame} target {message.target}"
                          f" outcome {REGS.outcome_name(message.outcome)} end {message.end}"
                          f" result {message.result_fields}\n")
                for attempt in message.attempts:
                    out.write(f"  attempt {attempt.number} bus {'AB'[attempt.bus]} start {attempt.start}"
                              f" +{attempt.slack} p {attempt.p} outcome {REGS.outcome_name(attempt.outcome)}"
                              f" reference {attempt.reference} health {attempt.health}\n")
            for monitor in self.bench.lines:
                for item in monitor.transmissions:
                    words = " ".join(f"{'CD'[w.sync == 0]}{w.data:04x}{'' if w.valid else '!'}" for w in item.words)
                    out.write(f"line {'AB'[monitor.bus]} {timebase.cycle(item.start_ps)}"
                              f"..{timebase.cycle(item.end_ps)} {words}\n")
            for index, row in sorted(self.last_rows.items()):
                out.write(f"result {index} {decode_result(row)}\n")
            for entry in self.log.entries:
                out.write(f"log {entry.describe()}\n")
            out.write(f"counters {self.counters} overflow {self.overflow}\n")
            for error in self.checker.errors:
                out.write(f"mismatch {error}\n")

    def compare_data(self):
        """Words the RTs received from the block, and words the block stored."""
        checker = self.checker
        rts = self.bench.rts
        for message in self.model.messages:
            desc = message.descriptor
            if message.outcome != 0 or not message.attempts:
                continue
            attempt = message.attempts[-1]
            if desc.kind in TRANSMITS and not desc.broadcast:
                words = [r for r in rts.received_by(desc.first.rt) if r.cycle >= attempt.start
                         and r.cycle < attempt.start + 1280 * desc.sent()]
                expected = [desc.command1] + self.buffer_words(message.buffer, desc.words)
                checker.equal([r.data for r in words], expected,
                              f"descriptor {message.index}: words RT {desc.first.rt} received")
                checker.equal([r.cycle - attempt.start for r in words], [1280 * k for k in range(len(words))],
                              f"descriptor {message.index}: pin times of the words RT {desc.first.rt} received")

    async def compare_received_buffers(self):
        """Data of every completed receive transfer against what its RT sent."""
        checker = self.checker
        rts = self.bench.rts
        last = {}
        for message in self.model.messages:
            if message.descriptor.kind in RECEIVES and message.attempts and message.buffer is not None:
                last[message.buffer] = message
        for row, message in last.items():
            index = message.index
            if message.outcome != 0:
                continue
            desc = message.descriptor
            attempt = message.attempts[-1]
            sender = desc.second.rt if desc.rt_rt else desc.first.rt
            sent = [s for s in rts.terminal(sender).sent if attempt.start <= s.mid_cycle <= attempt.reference]
            if not checker.expect(len(sent) == 1, f"descriptor {index}: RT {sender} sent {len(sent)} responses"):
                continue
            data = sent[0].words[1:]
            stride = 4 if desc.tag_words else 2
            for k, word in enumerate(data):
                seen = await self.host.read32(8 * row + stride * k & ~3)
                value = seen >> (16 * ((stride * k >> 1) & 1)) & 0xFFFF
                checker.equal(value, word, f"descriptor {index}: received word {k} in row 0x{row:x}")
                if desc.tag_words:
                    tag = seen >> 16
                    mid = sent[0].word_mid(k + 1)
                    checker.expect(abs(((tag - mid) + 0x8000 & 0xFFFF) - 0x8000) <= 1,
                                   f"descriptor {index}: tag of word {k} 0x{tag:04x}, S 0x{mid & 0xFFFF:04x}")
