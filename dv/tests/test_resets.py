import random
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import First, ReadOnly, ReadWrite, RisingEdge, Timer, ValueChange

from axi import OKAY, SLVERR
from bus import PERIOD_PS, now_ps
from model import Policy, Settings
from model_corners import CornerScenario
from monitors import check_ends, check_late_starts, check_one_transmitter, read_counters, schedule_entries
from regs import REGS, VERSION_VALUE
from rt import Behaviour, Reply
from scenario import LIST_BASE
from transfers import make_descriptor, run, setup

FRAME = 80_000
GOOD = Reply(response_time=380)
MUTE = Reply(kind="mute")
TARGET = 40
TARGET_OFFSET = 30_000
CLEAR_LIMIT = 256

RESET_VALUES = {
    "ID": REGS.ID_VALUE, "VERSION": VERSION_VALUE, "CTRL": 0, "STATUS": 0, "COMMAND": 0,
    "START_TIME_LO": 0, "START_TIME_HI": 0, "MINOR_PERIOD": 64000, "MINOR_COUNT": 1, "GAP": 128,
    "TIMEOUT": 896, "RESP_WINDOW": 256 | 768 << 16, "FAILSAFE": 46080, "HEALTH_CFG": 3 | 4 << 8,
    "LOG_BASE": 0x3C00, "LOG_SIZE": 4, "LOG_WR_INDEX": 0, "LOG_RD_INDEX": 0, "LOG_OVERFLOW": 0,
    "FRAME_STATUS": 0, "CNT_COMPLETED": 0, "CNT_FAILED": 0, "CNT_SKIPPED": 0, "CNT_LATE": 0, "CNT_OVERRUN": 0,
    "APER_PUSH": 0, "APER_STATUS": 0, "COMMIT_LO": 0, "COMMIT_HI": 0, "COMMIT_INDEX": 0, "HEALTH_SELECT": 0,
    "HEALTH_SNAP0": 0, "HEALTH_SNAP1": 0, "HEALTH_SNAP2": 0, "HEALTH_SNAP3": 0, "HEALTH_RESTORE": 0,
    "DEMOTED_A": 0, "DEMOTED_B": 0,
}

CHANNELS = (("aw", "awvalid", "awready"), ("w", "wvalid", "wready"), ("ar", "arvalid", "arready"),
            ("b", "bvalid", "bready"), ("r", "rvalid", "rready"))


@dataclass
class Probe:
    """An access presented from the core's reset entry on, so that it stands
    in the first cycle after reset ends."""
    write: tuple = None
    read: tuple = None
    registers: dict = field(default_factory=dict)


@dataclass
class Pulse:
    fall: int
    rise: int = None
    idle_at_once: bool = None
    handshakes: dict = field(default_factory=dict)
    readies: dict = field(default_factory=dict)
    pins: dict = field(default_factory=dict)
    responses: list = field(default_factory=list)

    @property
    def entry(self):
        return self.fall + 2

    @property
    def leave(self):
        return self.rise + 2


def value(signal):
    sample = signal.value
    return int(sample) if sample.is_resolvable else -1


def level_at(levels, time_ps):
    """The last sample taken at or before time_ps, or the first one."""
    found = levels[0][1]
    for time, sample in levels:
        if time > time_ps:
            break
        found = sample
    return found


class HandshakeWatch:
    """Follows the handshakes of every host channel through the counters of
    the testbench top, dropping each address or data valid at the edge after
    its handshake, as the master does."""

    def __init__(self, bench, pulse):
        self.bench = bench
        self.pulse = pulse
        dut = bench.dut
        self.channels = {name: (getattr(dut, f"host_{name}_taken"), getattr(dut, f"host_{name}_cycle"))
                         for name, _, _ in CHANNELS}
        self.counts = {name: int(counter.value) for name, (counter, _) in self.channels.items()}

    def collect(self):
        port = self.bench.axi.port
        dut = self.bench.dut
        pulse = self.pulse
        for name, (counter, cycle) in self.channels.items():
            count = int(counter.value)
            if count == self.counts[name]:
                continue
            self.counts[name] = count
            taken = int(cycle.value)
            pulse.handshakes.setdefault(name, []).append(taken)
            if name in ("aw", "w", "ar"):
                port[name + "valid"].value = 0
            elif name == "b":
                pulse.responses.append((taken, "b", value(dut.host_b_resp), None))
            else:
                pulse.responses.append((taken, "r", value(dut.host_r_resp), value(dut.host_r_data)))

    async def until_edge(self, cycle, stop=None):
        """Collect handshakes until the edge that opens `cycle` and return
        in its read-write phase, after its handshakes; or return at an
        earlier edge once stop() holds. Returns the cycle of the edge."""
        bench = self.bench
        counters = [counter for counter, _ in self.channels.values()]
        target = bench.timebase.ps(cycle)
        while now_ps() < target - PERIOD_PS // 2:
            await First(Timer(target - PERIOD_PS // 2 - now_ps(), "step"), *[ValueChange(c) for c in counters])
            self.collect()
            if stop is not None and stop() and now_ps() < target - PERIOD_PS // 2:
                return bench.now()
        await RisingEdge(bench.dut.clk)
        await ReadWrite()
        self.collect()
        return cycle


class ResetCase:
    """Traffic that leaves state everywhere reset must clear or keep, one
    reset at a chosen point, and the checks of the block after it."""

    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.errors = []
        self.kept = {}
        self.cut_starts = set()

    def expect(self, condition, message):
        if not condition:
            self.errors.append(message)
            self.dut._log.error(message)
        return condition

    def equal(self, seen, expected, what):
        return self.expect(seen == expected, f"{what}: seen {hex_or(seen)}, expected {hex_or(expected)}")

    # traffic before the reset

    async def prepare(self, target_bus=0, target_words=32, target_policy=0, target_reply=GOOD):
        rng = self.rng
        self.bench, self.scenario = await setup(self.dut, f"{self.name}_before", frame=FRAME, gap=200,
                                                timeout=900, resp_min=240, resp_max=800, failsafe=50000)
        bench = self.bench
        scenario = self.scenario
        settings = scenario.settings
        settings.policies = [Policy(k % 8, k & 1 == 1, no_response=True, format=k & 2 == 2, busy=k & 4 == 4)
                             for k in range(1, 9)]
        settings.policies[1] = Policy(2, True, no_response=True)
        for rt in range(31):
            scenario.behave(rt, Behaviour(GOOD))
        scenario.behave(3, Behaviour(MUTE))
        scenario.behave(7, Behaviour(Reply(kind="busy")))
        scenario.add(1, make_descriptor(scenario, rng, "rt_bc", 1, 0, words=6, ping_pong=True))
        scenario.add(2, make_descriptor(scenario, rng, "bc_rt", 2, 1, words=5, ping_pong=True, swap_toggle=True))
        scenario.add(3, make_descriptor(scenario, rng, "bc_rt", 3, 0, words=3))
        scenario.descriptors[3].policy = 1
        scenario.add(4, make_descriptor(scenario, rng, "rt_bc", 4, 1, words=9, log_success=True))
        scenario.add(5, make_descriptor(scenario, rng, "rt_rt", 5, 0, words=4, sender=6))
        scenario.add(6, make_descriptor(scenario, rng, "mode_rt_data", 7, 1))
        early = [1, 2, 3, 4, 5, 6]
        for index, rt in enumerate((0, 12, 20, 29), start=7):
            scenario.add(index, make_descriptor(scenario, rng, "bc_rt", rt, index & 1, words=2))
            early.append(index)
        scenario.behave(9, Behaviour(target_reply))
        target = make_descriptor(scenario, rng, "bc_rt", 9, target_bus, words=target_words)
        target.policy = target_policy
        scenario.add(TARGET, target)
        self.early = early
        self.early_frames = scenario.pack(early)
        scenario.schedule(self.early_frames, TARGET, TARGET_OFFSET)
        scenario.guard(self.early_frames + 1)

        await scenario.load()
        await self.write_markers()
        for byte in self.config_bytes() + self.data_bytes(transmit=True) + self.table_bytes():
            self.kept[byte] = await bench.host.read32(byte)
        await scenario.begin(self.early_frames + 1)
        scenario.log.running = False
        await scenario.reader

        # state that reset must clear, made while the target's frame begins
        await bench.wait_until(scenario.ticks[self.early_frames] + 100)
        await self.leave_state()
        self.target_start = scenario.ticks[self.early_frames] + TARGET_OFFSET
        self.expect(bench.now() < self.target_start - 500, "state set-up ran into the target message")

    def config_bytes(self):
        found = []
        for index in self.scenario.descriptors:
            found += [REGS.desc(index), REGS.desc(index) + 4]
        return found

    def data_bytes(self, transmit):
        found = []
        for descriptor in self.scenario.descriptors.values():
            if (descriptor.kind in (0, 4)) != transmit or not descriptor.words:
                continue
            rows = descriptor.rows()
            for row in (descriptor.buffer0, descriptor.buffer1) if descriptor.ping_pong else (descriptor.buffer0,):
                found += [8 * row + 4 * k for k in range(2 * rows)]
        return found

    def table_bytes(self):
        scenario = self.scenario
        found = [REGS.minor(k) for k in range(len(scenario.lists))]
        byte = LIST_BASE
        for entries in scenario.lists:
            found += [byte + 4 * k for k in range(len(entries))]
            byte += 4 * max(1, len(entries))
        return found

    async def write_markers(self):
        """Host words in unused descriptor rows, the minor-frame table tail and
        free data rows, none of which the block may touch."""
        rng = self.rng
        free = 8 * self.scenario.next_row
        places = [REGS.desc(index) + 4 * rng.randrange(2) for index in rng.sample(range(100, 250), 12)]
        places += [REGS.minor(k) for k in rng.sample(range(len(self.scenario.lists), 64), 6)]
        places += [free + 4 * k for k in sorted(rng.sample(range((LIST_BASE - free) // 4), 24))]
        self.markers = places
        for byte in places:
            data = rng.randrange(1 << 32)
            await self.bench.host.write32(byte, data)
            self.kept[byte] = data

    async def leave_state(self):
        bench = self.bench
        host = bench.host
        scenario = self.scenario
        await scenario.log.drain()
        for slot in range(scenario.log.read_index):
            byte = scenario.log.base + REGS.LOG_ENTRY_BYTES * slot
            for offset in range(0, 16, 4):
                self.kept[byte + offset] = await host.read32(byte + offset)
        self.before_rows = {}
        for index in self.early:
            self.before_rows[index] = await host.read_result(index)
            for offset in (8, 12):
                self.kept[REGS.desc(index) + offset] = await host.read32(REGS.desc(index) + offset)
        for byte in self.data_bytes(transmit=False):
            self.kept[byte] = await host.read32(byte)
        await host.reg_write(REGS.HEALTH_SELECT, 3 | 1 << REGS.HEALTH_BUS_SHIFT)
        await host.reg_write(REGS.COMMIT_LO, 0x5A5A0001)
        await host.reg_write(REGS.COMMIT_HI, 0x0000A5A5)
        for index in (4, 7, 8):
            await host.reg_write(REGS.APER_PUSH, index)
        self.counters_before = await read_counters(host)
        differing = []
        for name, reset in RESET_VALUES.items():
            seen = await host.reg_read(getattr(REGS, name))
            if seen != reset:
                differing.append(name)
        self.dut._log.info(f"registers away from their reset values before the reset: {differing}")
        self.expect(len(differing) >= 20, f"only {len(differing)} registers moved before the reset")
        faulted = 0
        for byte in range(0x1000, 0x1400, 16):
            faulted += await host.read32(byte) != 0
        self.dut._log.info(f"health entries with counts before the reset: {faulted}")
        self.expect(faulted >= 8, f"only {faulted} health entries hold counts before the reset")

        # invariants 2 and 3 over the frames that ended before the reset
        entries = schedule_entries(scenario.lists, scenario.ticks, scenario.settings.minor_count, self.early_frames)
        first_rows = {index: scenario.first_rows[index] for index in self.early}
        checker = scenario.checker
        check_ends(checker, entries, scenario.descriptors, scenario.settings.policies, first_rows, self.before_rows,
                   scenario.log.entries)
        check_late_starts(checker, bench, entries, scenario.descriptors, scenario.log.entries,
                          self.counters_before["late"], 0)
        self.errors += checker.errors
        checker.errors.clear()

    # the reset

    def silence_rts(self):
        for rt in range(31):
            self.bench.rts.behave(rt, Behaviour(MUTE))

    async def fall(self):
        """rst_ni falls 5 ns into the current cycle; the pins must be idle in
        the same cycle."""
        bench = self.bench
        dut = self.dut
        if not self.scenario.stopper.done():
            self.scenario.stopper.cancel()
        bench.sync_off()
        self.silence_rts()
        for monitor in bench.pins:
            if monitor.start_ps is not None:
                self.cut_starts.add(monitor.start_ps)
        await Timer(5, "ns")
        pulse = Pulse(bench.now())
        dut.rst_n.value = 0
        await ReadOnly()
        pins = [value(dut.tx_inh), value(dut.tx_p), value(dut.tx_n)]
        pulse.idle_at_once = pins == [3, 0, 0]
        self.expect(pulse.idle_at_once, f"pins {pins} (tx_inh, tx_p, tx_n) in the cycle rst_ni fell")
        self.reset_ps = bench.timebase.ps(pulse.fall)
        return pulse

    async def pulse(self, probe=None, low=None, before_entry=None):
        """Drop rst_ni now, record every channel from that cycle on, present
        the probe from the core's reset entry, release and watch until the
        probe is served. before_entry runs at the edge that opens the last
        cycle before the core enters reset."""
        bench = self.bench
        probe = probe or Probe()
        low = low if low is not None else self.rng.randrange(3, 40)
        pulse = await self.fall()
        wanted = {"b": 1 if probe.write else 0, "r": 1 if probe.read else 0}
        levels = [(now_ps(), self.levels())]
        recorder = cocotb.start_soon(self.record_levels(levels))
        watch = HandshakeWatch(bench, pulse)

        def served():
            return all(len([c for c in pulse.handshakes.get(name, []) if c >= pulse.entry]) >= count
                       for name, count in wanted.items())

        if before_entry is not None:
            await watch.until_edge(pulse.entry - 1)
            before_entry()
        await watch.until_edge(pulse.entry)
        self.present(probe)

        # release once both lines have been quiet for 100 clocks
        candidate = pulse.entry + low
        while pulse.rise is None:
            await watch.until_edge(candidate)
            last = max(bench.timebase.cycle(m.last_ps) for m in bench.lines)
            if all(m.start_ps is None for m in bench.lines) and candidate - last > 100:
                self.dut.rst_n.value = 1
                pulse.rise = candidate
            else:
                candidate = max(candidate + 1, last + 101)

        stop = await watch.until_edge(pulse.leave + 25)
        if not served():
            stop = await watch.until_edge(pulse.leave + 97, served)
        recorder.cancel()
        for cycle in range(pulse.fall, stop):
            sample = level_at(levels, bench.timebase.ps(cycle))
            pulse.readies[cycle] = sample["readies"]
            pulse.pins[cycle] = sample["pins"]
        bench.axi.idle()
        self.judge(pulse, probe)
        return pulse

    def levels(self):
        """Readies, response valids and tx_inh as they stand."""
        port = self.bench.axi.port
        readies = {name + "ready": value(port[name + "ready"]) for name in ("aw", "w", "ar")}
        readies.update({name + "valid": value(port[name + "valid"]) for name in ("b", "r")})
        return {"readies": readies, "pins": value(self.bench.dut.tx_inh)}

    async def record_levels(self, levels):
        """A sample of the levels after every change of one of them, as (time, sample)."""
        port = self.bench.axi.port
        signals = [port[name] for name in ("awready", "wready", "arready", "bvalid", "rvalid")]
        signals.append(self.bench.dut.tx_inh)
        while True:
            await First(*[ValueChange(signal) for signal in signals])
            await ReadOnly()
            levels.append((now_ps(), self.levels()))

    def present(self, probe):
        port = self.bench.axi.port
        self.bench.axi.idle()
        port["bready"].value = 1
        port["rready"].value = 1
        if probe.write:
            address, data, strb, _ = probe.write
            port["awaddr"].value = address
            port["wdata"].value = data
            port["wstrb"].value = strb
            port["awvalid"].value = 1
            port["wvalid"].value = 1
        if probe.read:
            port["araddr"].value = probe.read[0]
            port["arvalid"].value = 1

    def judge(self, pulse, probe):
        """No transfer while the core is in reset, the probe taken in the
        second cycle after it and answered as any access, nothing else."""
        for cycle in range(pulse.entry, pulse.leave):
            for name, cycles in pulse.handshakes.items():
                self.expect(cycle not in cycles, f"{name} channel transfer in cycle {cycle - pulse.entry} of reset")
            high = [name for name, level in pulse.readies.get(cycle, {}).items() if level != 0]
            self.expect(not high, f"{high} not low in cycle {cycle - pulse.entry} of reset")
            self.expect(pulse.pins.get(cycle, 3) == 3, f"pins active in cycle {cycle - pulse.entry} of reset")
        first = pulse.leave
        after = {name: [cycle for cycle in cycles if cycle >= pulse.entry] for name, cycles in pulse.handshakes.items()}
        write_cycles = [(after.get(name) or [None])[0] for name in ("aw", "w")]
        read_cycle = (after.get("ar") or [None])[0]
        responses = {kind: [item for item in pulse.responses if item[1] == kind and item[0] >= pulse.entry]
                     for kind in ("b", "r")}
        if probe.write:
            address, _, _, expected = probe.write
            self.equal(write_cycles, [first + 1, first + 1],
                       f"AW and W handshakes of a write presented in the first cycle after reset ({first})")
            self.expect(len(responses["b"]) == 1, f"{len(responses['b'])} write responses after reset, one expected")
            if responses["b"]:
                self.equal(responses["b"][0][2], expected, f"response to the write of 0x{address:04x}")
        else:
            self.equal(responses["b"], [], "write responses after reset with no write presented")
        if probe.read:
            address, expected = probe.read
            if not probe.write:
                self.equal(read_cycle, first + 1,
                           f"AR handshake of a read presented in the first cycle after reset ({first})")
            self.expect(len(responses["r"]) == 1, f"{len(responses['r'])} read responses after reset, one expected")
            if responses["r"]:
                self.equal(responses["r"][0][2:], (OKAY, expected), f"read of 0x{address:04x}")
        else:
            self.equal(responses["r"], [], "read responses after reset with no read presented")
        self.dut._log.info(f"rst_ni fell in cycle {pulse.fall}, core in reset {pulse.entry} to {pulse.leave - 1},"
                           f" handshakes {pulse.handshakes}")

    # after the reset

    async def check_after(self, pulse, probe=None):
        bench = self.bench
        host = bench.host
        probe = probe or Probe()
        status = await host.reg_read(REGS.STATUS)
        self.expect(status & REGS.STATUS_CLEAR_BUSY, f"STATUS 0x{status:x} right after reset, CLEAR_BUSY expected")
        if status & REGS.STATUS_CLEAR_BUSY:
            response = await bench.axi.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_APER_ENABLE, expect=None)
            self.equal(response, SLVERR, "write of CTRL.ENABLE during the health clear")
            self.equal(await host.reg_read(REGS.CTRL), 0, "CTRL after the refused write")
        await host.reg_write(REGS.CTRL, 0)
        deadline = pulse.leave + CLEAR_LIMIT + 2
        while True:
            asked = bench.now()
            status = await host.reg_read(REGS.STATUS)
            if not status & REGS.STATUS_CLEAR_BUSY:
                self.dut._log.info(f"CLEAR_BUSY read 0 {bench.now() - pulse.leave} cycles after reset")
                break
            if not self.expect(asked < deadline, f"CLEAR_BUSY still 1 in a read issued {asked - pulse.leave}"
                                                 f" cycles after reset"):
                break
            await bench.cycles(4)

        expected = dict(RESET_VALUES)
        expected.update(probe.registers)
        for name, reset in expected.items():
            self.equal(await host.reg_read(getattr(REGS, name)), reset, f"{name} after reset")
        for index in range(8):
            self.equal(await host.reg_read(REGS.policy(index)), 0, f"POLICY{index} after reset")
        for byte in range(0x1000, 0x1400, 4):
            seen = await host.read32(byte)
            self.expect(seen == 0, f"health table byte 0x{byte:04x} reads 0x{seen:08x} after the clear")
        for byte, kept in sorted(self.kept.items()):
            self.equal(await host.read32(byte), kept, f"RAM byte 0x{byte:04x} across the reset")

        # an emptied queue runs nothing once enabled
        await host.reg_write(REGS.CTRL, REGS.CTRL_APER_ENABLE)
        await bench.cycles(6000)
        self.equal(await host.reg_read(REGS.APER_STATUS), 0, "APER_STATUS with the queue enabled after reset")
        await host.reg_write(REGS.CTRL, 0)
        after = [(monitor.bus, item.start_ps) for monitor in bench.pins for item in monitor.transmissions
                 if item.start_ps > self.reset_ps]
        self.equal(after, [], "transmissions after the reset with no message armed")
        for monitor in bench.pins:
            monitor.problems = [item for item in monitor.problems if item[0] not in self.cut_starts]
        check_one_transmitter(self.scenario.checker, bench)
        self.errors += self.scenario.checker.errors

    async def resume(self):
        """Ping-pong descriptors rewritten with the other direction, whose
        buffer and result show the cleared state, and a fresh model for
        counters, log and health."""
        bench = self.bench
        rng = self.rng
        bench.new_round()
        scenario = CornerScenario(bench, Settings(minor_period=FRAME, minor_count=64, demote_n=0),
                                  f"{self.name}_after")
        scenario.settings.policies[1] = Policy(1, True, no_response=True)
        for rt in range(31):
            scenario.behave(rt, Behaviour(GOOD))
        scenario.behave(3, Behaviour(MUTE))
        scenario.add(1, make_descriptor(scenario, rng, "bc_rt", 1, 1, words=6, ping_pong=True))
        scenario.add(2, make_descriptor(scenario, rng, "rt_bc", 2, 0, words=5, ping_pong=True))
        scenario.add(3, make_descriptor(scenario, rng, "bc_rt", 3, 1, words=2))
        scenario.descriptors[3].policy = 1
        scenario.add(4, make_descriptor(scenario, rng, "rt_rt", 5, 0, words=3, sender=6))
        await run(scenario, [1, 2, 3, 4, 2], check=False)
        self.errors += scenario.checker.errors

    async def conclude(self, probe, after=None):
        """The reset with its probe, the checks of the block after it and
        traffic again."""
        pulse = await self.pulse(probe)
        await self.check_after(pulse, probe)
        if after is not None:
            await after()
        await self.resume()
        self.finish()

    def finish(self):
        if self.errors:
            shown = "\n  ".join(self.errors[:40])
            raise AssertionError(f"{len(self.errors)} mismatches:\n  {shown}")


def hex_or(item):
    return f"{item} (0x{item:x})" if isinstance(item, int) and item > 9 else repr(item)


async def in_word(case, bus, words=32):
    """Wait for a cycle well inside a word of the target on `bus`."""
    bench = case.bench
    word = case.rng.randrange(1, words)
    await bench.wait_until(case.target_start + 1280 * word + case.rng.randrange(100, 1180))
    active = value(case.dut.tx_inh) >> bus & 1 == 0
    case.expect(active, f"bus {'AB'[bus]} not transmitting at the chosen reset point")


@cocotb.test()
async def reset_mid_word_on_bus_a(dut):
    """Reset inside a data word of a 33-word BC-RT on bus A; a RAM write and a read of the same word in the
    first cycle after it."""
    case = ResetCase(dut, "reset_mid_word_on_bus_a")
    await case.prepare(target_bus=0)
    byte = case.markers[-1]
    old = case.kept[byte]
    new = case.rng.randrange(1 << 32)
    merged = old & 0xFF0000FF | new & 0x00FFFF00
    case.kept[byte] = merged
    probe = Probe(write=(REGS.ram(byte), new, 0x6, OKAY), read=(REGS.ram(byte), merged))
    await in_word(case, 0)
    await case.conclude(probe)


@cocotb.test()
async def reset_mid_word_on_bus_b(dut):
    """Reset inside a data word of a 33-word BC-RT on bus B; a register read alone in the first cycle."""
    case = ResetCase(dut, "reset_mid_word_on_bus_b")
    await case.prepare(target_bus=1)
    probe = Probe(read=(REGS.ID, REGS.ID_VALUE))
    await in_word(case, 1)
    await case.conclude(probe)


@cocotb.test()
async def reset_between_retry_attempts(dut):
    """Reset after the timeout of a first attempt and before its retry starts; a register write alone in the
    first cycle."""
    case = ResetCase(dut, "reset_between_retry_attempts")
    await case.prepare(target_bus=0, target_words=4, target_policy=1, target_reply=MUTE)
    bench = case.bench
    settings = case.scenario.settings
    d = case.target_start + 1280 * 4 + 1248 + settings.timeout
    await bench.wait_until(d + case.rng.randrange(20, settings.gap - 20))
    case.expect(value(dut.tx_inh) == 3, "a transmission under way between the attempts")
    probe = Probe(write=(REGS.GAP, 300, 0xF, OKAY), registers={"GAP": 300})
    await case.conclude(probe)


async def transfer_in_flight(case, write):
    """Present one RAM access during the target and return once its address
    is taken, its response held back by the master."""
    bench = case.bench
    port = bench.axi.port
    await case.bench.wait_until(case.target_start + case.rng.randrange(3000, 30000))
    byte = case.markers[0]
    await RisingEdge(case.dut.clk)
    if write:
        port["awaddr"].value = REGS.ram(byte)
        port["wdata"].value = 0x0BAD0BAD
        port["wstrb"].value = 0x3
        port["awvalid"].value = 1
        port["wvalid"].value = 1
        pending = {"awvalid": "aw", "wvalid": "w"}
    else:
        port["araddr"].value = REGS.ram(byte)
        port["arvalid"].value = 1
        pending = {"arvalid": "ar"}
    counters = {valid: getattr(bench.dut, f"host_{name}_taken") for valid, name in pending.items()}
    counts = {valid: int(counter.value) for valid, counter in counters.items()}
    end = now_ps() + 200 * PERIOD_PS + PERIOD_PS // 2
    while counters and now_ps() < end:
        await First(Timer(end - now_ps(), "step"), *[ValueChange(counter) for counter in counters.values()])
        for valid, counter in list(counters.items()):
            if int(counter.value) != counts[valid]:
                port[valid].value = 0
                del counters[valid]
    case.expect(not counters, "the in-flight access was never taken")
    return byte


@cocotb.test()
async def reset_during_axi_read(dut):
    """Reset 0 to 3 cycles after a RAM read is taken, its data held back; the read is lost. A write of
    CTRL.ENABLE and a read of CTRL in the first cycle."""
    case = ResetCase(dut, "reset_during_axi_read")
    await case.prepare(target_bus=1)
    await transfer_in_flight(case, write=False)
    await case.bench.cycles(case.rng.randrange(4))
    probe = Probe(write=(REGS.CTRL, REGS.CTRL_ENABLE, 0xF, SLVERR), read=(REGS.CTRL, 0))
    await case.conclude(probe)


@cocotb.test()
async def reset_during_axi_write(dut):
    """Reset 0 to 3 cycles after a half-word RAM write is taken, its response held back; the response is
    lost and the other half of the word is kept. A RAM read alone in the first cycle."""
    case = ResetCase(dut, "reset_during_axi_write")
    await case.prepare(target_bus=0)
    byte = await transfer_in_flight(case, write=True)
    await case.bench.cycles(case.rng.randrange(4))
    old = case.kept.pop(byte)
    other = case.markers[1]
    probe = Probe(read=(REGS.ram(other), case.kept[other]))

    # either half-word may stand, the other half never changes
    async def lost_write():
        seen = await case.bench.host.read32(byte)
        case.expect(seen in (old, old & 0xFFFF0000 | 0x0BAD),
                    f"word 0x{byte:04x} after the lost write: 0x{seen:08x}, 0x{old:08x} before it")
        dut._log.info(f"lost write {'not ' if seen == old else ''}applied")

    await case.conclude(probe, after=lost_write)


# descriptor commit


async def offered_for(bench, lead):
    """The write offered in this cycle stands for `lead` cycles, its valids
    dropped at the edge after its address is taken; returns the cycles of
    the address handshake and the response within them."""
    dut = bench.dut
    port = bench.axi.port
    counters = {name: (getattr(dut, f"host_{name}_taken"), getattr(dut, f"host_{name}_cycle")) for name in ("aw", "b")}
    counts = {name: int(counter.value) for name, (counter, _) in counters.items()}
    end = now_ps() + lead * PERIOD_PS
    address, _ = counters["aw"]
    while int(address.value) == counts["aw"] and now_ps() < end - PERIOD_PS // 2:
        await First(Timer(end - PERIOD_PS // 2 - now_ps(), "step"), ValueChange(address))
        if int(address.value) != counts["aw"]:
            port["awvalid"].value = 0
            port["wvalid"].value = 0
    if now_ps() < end - PERIOD_PS // 2:
        await Timer(end - PERIOD_PS // 2 - now_ps(), "step")
    if lead:
        await RisingEdge(dut.clk)
        await ReadWrite()
    early = {}
    for name, (counter, cycle) in counters.items():
        if int(counter.value) != counts[name]:
            early[name] = int(cycle.value)
    if "aw" in early:
        port["awvalid"].value = 0
        port["wvalid"].value = 0
    return early


async def commit_across_reset(case, index, lead):
    """COMMIT_INDEX offered `lead` cycles before the cycle in which rst_ni
    falls (-1: in the cycle after it, the last one before the core enters
    reset), judged by when it was taken and answered."""
    bench = case.bench
    dut = case.dut
    host = bench.host
    port = bench.axi.port
    rng = case.rng
    old = rng.randrange(1 << 64)
    new = old ^ (rng.randrange(1, 1 << 32) | rng.randrange(1, 1 << 32) << 32)
    await host.write64(REGS.desc(index), old)
    await host.reg_write(REGS.COMMIT_LO, new & 0xFFFFFFFF)
    await host.reg_write(REGS.COMMIT_HI, new >> 32)
    early = {}

    def offer():
        port["awaddr"].value = REGS.COMMIT_INDEX
        port["wdata"].value = index
        port["wstrb"].value = 0xF
        port["awvalid"].value = 1
        port["wvalid"].value = 1
        port["bready"].value = 1

    await RisingEdge(dut.clk)
    if lead >= 0:
        offer()
        early = await offered_for(bench, lead)
    pulse = await case.pulse(Probe(), low=rng.randrange(3, 12), before_entry=offer if lead < 0 else None)
    taken = early.get("aw", (pulse.handshakes.get("aw") or [None])[0])
    answered = "b" in early or any(item[1] == "b" and item[0] < pulse.entry for item in pulse.responses)
    row = await host.read64(REGS.desc(index))
    if answered:
        rule = "answered before reset, so written"
        allowed = (new,)
    elif taken is None or taken >= pulse.entry:
        rule = "not taken before reset, so not written"
        allowed = (old,)
    elif taken == pulse.entry - 1:
        rule = "taken in the last cycle before reset, so not written"
        allowed = (old,)
    else:
        rule = "taken and unanswered before reset, written whole or not at all"
        allowed = (old, new)
    where = "no" if taken is None else taken - pulse.entry
    case.expect(row in allowed, f"commit offered {lead} cycles before rst_ni fell, taken at {where} from reset entry,"
                                f" {rule}: row 0x{row:016x}, old 0x{old:016x}, new 0x{new:016x}")
    case.dut._log.info(f"commit offered {lead} cycles before rst_ni fell: taken at {where}, {rule},"
                       f" row {'new' if row == new else 'old' if row == old else 'torn'}")
    return pulse


@cocotb.test()
async def reset_during_descriptor_commit(dut):
    """A commit whose index is offered in the last cycle before the core enters reset, during a BC-RT;
    then rst_ni swept across a commit at every cycle from 8 before to 1 after its offer."""
    case = ResetCase(dut, "reset_during_descriptor_commit")
    await case.prepare(target_bus=1)
    await in_word(case, 1)
    pulse = await commit_across_reset(case, 250, -1)
    await case.check_after(pulse)
    for lead in range(8, -2, -1):
        await case.bench.wait_clear()
        await commit_across_reset(case, 251, lead)
    await case.bench.wait_clear()
    await case.resume()
    case.finish()


@cocotb.test()
async def reset_during_post_reset_clear(dut):
    """A reset inside a word on bus B, then a second one while the health table is being cleared; STATUS
    read in the first cycle after the first, ENABLE refused in the first cycle after the second."""
    case = ResetCase(dut, "reset_during_post_reset_clear")
    await case.prepare(target_bus=1)
    await in_word(case, 1)
    first = await case.pulse(Probe(read=(REGS.STATUS, REGS.STATUS_CLEAR_BUSY)))
    await case.bench.cycles(case.rng.randrange(2, 40))
    dut._log.info(f"second reset {case.bench.now() - first.leave} cycles after the first ended")
    probe = Probe(write=(REGS.CTRL, REGS.CTRL_ENABLE, 0xF, SLVERR))
    await case.conclude(probe)
