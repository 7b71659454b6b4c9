import random

import cocotb
from cocotb.triggers import First, RisingEdge, Timer

from axi import AxiLite, Backpressure, Host
from bus import (HALF_BIT, HIGH, LOW, PERIOD_PS, SYNC_HALF, LineMonitor, TimeBase, glitch, level_train, noise_burst,
                 now_ps, rising_edges, segments_to_edges)
from regs import REGS
from rt import RtSet

class BlockView:
    """The one-block testbench top, whose host port, buses and checks sit in
    its lane: a name the top holds comes from the top, so that writes to
    rst_n reach the top's own net and not the lane's port, and any other
    name from the lane."""

    def __init__(self, top):
        self._top = top
        self._lane = top.u_lane

    def __getattr__(self, name):
        try:
            return getattr(self._top, name)
        except AttributeError:
            return getattr(self._lane, name)


class Bench:
    """The block with its clock, time base, sync generator, host and RTs."""

    def __init__(self, dut, seed=1, backpressure=None):
        if hasattr(dut, "u_lane"):
            dut = BlockView(dut)
        self.dut = dut
        self.seed = seed
        self.random = random.Random(seed)
        self.xcvr_delay_ps = int(dut.XcvrDelayPs.value)
        self.timebase = TimeBase(dut)
        self.axi = AxiLite(dut, backpressure=backpressure or Backpressure(seed))
        self.host = Host(self.axi)
        self.lines = [LineMonitor(dut.u_line_a_monitor, 0), LineMonitor(dut.u_line_b_monitor, 1)]
        self.pins = [LineMonitor(dut.u_pins_a_monitor, 0, strict=True),
                     LineMonitor(dut.u_pins_b_monitor, 1, strict=True)]
        self.rts = None
        self.log = None

    async def start(self, time=None, reset_cycles=10):
        self.axi.idle()
        self.dut.rst_n.value = 0
        start = time if time is not None else (1 << 40) + self.random.randrange(1 << 32)
        await self.timebase.load(start)
        for monitor in self.lines + self.pins:
            monitor.start()
        self.rts = RtSet(self, seed=self.seed)
        self.violations = int(self.dut.violations.value)
        await self.reset(reset_cycles)

    async def reset(self, cycles=10):
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        await self.cycles(3)

    def new_round(self):
        """Forget what the monitors and RTs saw, for a fresh scenario."""
        for monitor in self.lines + self.pins:
            monitor.transmissions.clear()
            monitor.problems.clear()
        self.rts.clear()

    async def cycles(self, count):
        await rising_edges(self.dut.clk, count)

    async def sleep(self, clocks):
        await Timer(clocks * PERIOD_PS, "step")

    def now(self):
        return self.timebase.now()

    async def wait_until(self, cycle):
        await self.timebase.wait_until(cycle)

    async def wait_clear(self, limit=2000):
        for _ in range(limit // 16):
            status = await self.host.reg_read(REGS.STATUS)
            if not status & REGS.STATUS_CLEAR_BUSY:
                return
            await self.cycles(16)
        raise AssertionError(f"STATUS.CLEAR_BUSY still set {limit} cycles after reset")

    async def program(self, settings):
        for offset, value in settings.writes():
            await self.host.reg_write(offset, value)

    async def sync(self, first, period, enable=True):
        """sync_i high in cycle `first` and every `period` after it."""
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.sync_first.value = first
        dut.sync_period.value = period
        dut.sync_load.value = 1
        await RisingEdge(dut.clk)
        dut.sync_load.value = 0
        dut.sync_enable.value = int(enable)

    def noise(self, bus, pin_cycle, clocks, gaps=False):
        """A burst that never forms a sync, reaching rx_p/rx_n of `bus` in pin_cycle."""
        start_ps = self.timebase.ps(pin_cycle) + PERIOD_PS // 2 - self.xcvr_delay_ps
        timed = noise_burst(start_ps, clocks, self.random, gaps=gaps)
        return cocotb.start_soon(self.rts.junk[bus].play(timed))

    def glitch(self, bus, pin_cycle, clocks=2, level=1):
        """A pulse of `clocks` on an idle line, reaching the pins in pin_cycle."""
        start_ps = self.timebase.ps(pin_cycle) + PERIOD_PS // 2 - self.xcvr_delay_ps
        return cocotb.start_soon(self.rts.junk[bus].play(glitch(start_ps, clocks, level)))

    def pulses(self, bus, end_cycle, lengths):
        """Pulses of the given lengths in clocks, alternating and ending low,
        that leave the pins of `bus` idle in end_cycle unless a word follows."""
        end_ps = self.timebase.ps(end_cycle) + PERIOD_PS // 2 - self.xcvr_delay_ps
        level = LOW if len(lengths) % 2 else HIGH
        timed = level_train(end_ps - sum(lengths) * PERIOD_PS, lengths, level)
        return cocotb.start_soon(self.rts.junk[bus].play(timed))

    def stuck_after_sync(self, bus, onset_cycle, level, clocks=None):
        """A command sync and one data bit reaching the pins of `bus` from
        onset_cycle, then the line held at `level` for `clocks`, or until the
        test puts the junk driver idle when clocks is None. The bit ends in a
        crossing into that level.

        The junk driver carries it, so the pins' check of invariant 1 does
        not count the held level as a response arriving. That check cannot
        end a response at the decoder's length limit, and the tests bound
        the starts themselves."""
        start_ps = self.timebase.ps(onset_cycle) + PERIOD_PS // 2 - self.xcvr_delay_ps
        segments = [(HIGH, SYNC_HALF), (LOW, SYNC_HALF), (level, HALF_BIT), (-level, HALF_BIT), (level, clocks or 1)]
        edges = segments_to_edges(segments)
        if clocks is None:
            edges.pop()
        timed = [(start_ps + offset * PERIOD_PS, value) for offset, value in edges]
        return cocotb.start_soon(self.rts.junk[bus].play(timed))

    def sync_off(self):
        self.dut.sync_enable.value = 0

    @staticmethod
    def ticks(first, period, count):
        """T0 of each tick: the cycle after the one in which sync_i is high."""
        return [first + 1 + k * period for k in range(count)]

    async def enable(self, aperiodic=False, on=True):
        value = (REGS.CTRL_ENABLE if on else 0) | (REGS.CTRL_APER_ENABLE if aperiodic else 0)
        await self.host.reg_write(REGS.CTRL, value)
        return self.axi.last_write_time

    def starts(self, bus=None):
        """(bus, start cycle, words) of every transmission seen at the pins."""
        found = []
        for monitor in self.pins:
            if bus is not None and monitor.bus != bus:
                continue
            for item in monitor.transmissions:
                found.append((monitor.bus, self.timebase.cycle(item.start_ps), item))
        return sorted(found, key=lambda entry: entry[1])

    async def quiet(self, clocks=4000, limit=2_000_000):
        """Wait until neither bus line has changed for `clocks`."""
        begin = now_ps()
        while now_ps() - begin < limit * PERIOD_PS:
            last = max(m.last_ps for m in self.lines)
            idle = (now_ps() - last) // PERIOD_PS
            if idle >= clocks and all(m.start_ps is None for m in self.lines):
                return
            await self.sleep(max(1, clocks - idle))
        raise AssertionError("the buses never went quiet")


async def run_log_reader(bench, reader, period=20000, step=1000):
    """Drain the log every `period` clocks until reader.running is cleared;
    a drain is never cut in the middle of an AXI transfer. The reader sleeps
    from drain to drain, and a clear ends it at the next whole `step` of
    clocks since the last drain."""
    while reader.running:
        begin = now_ps()
        await First(Timer(period * PERIOD_PS, "step"), reader.stopped.wait())
        elapsed = now_ps() - begin
        if reader.running or elapsed >= period * PERIOD_PS:
            await reader.drain()
            continue
        rest = -elapsed % (step * PERIOD_PS)
        if rest:
            await Timer(rest, "step")


def start_log_reader(bench, reader, period=20000):
    reader.running = True
    return cocotb.start_soon(run_log_reader(bench, reader, period))
