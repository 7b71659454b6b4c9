import cocotb
from cocotb.triggers import RisingEdge

from axi import OKAY, SLVERR
from bench import start_log_reader
from bus import PERIOD_PS
from frames import (begin_ticks, check_run, finish, good_rts, open_scenario, plain, rng_for, settle)
from model import Descriptor, decode_result
from model_host import LogRing, Published, sent_versions
from monitors import LogEntry, LogReader, read_counters
from regs import REGS, VERSION_MAJOR, VERSION_MINOR, VERSION_VALUE
from rt import Behaviour, Reply, command
from scenario import LOG_BASE
from transfers import make_descriptor

# name, reset value, access, bits that hold a value
REGISTERS = [
    ("ID", REGS.ID_VALUE, "RO", 0),
    ("VERSION", VERSION_VALUE, "RO", 0),
    ("CTRL", 0, "RW", 0x3),
    ("STATUS", 0, "RO", 0),
    ("COMMAND", 0, "WO", 0),
    ("START_TIME_LO", 0, "RW", 0xFFFFFFFF),
    ("START_TIME_HI", 0, "RW", 0xFFFFFFFF),
    ("MINOR_PERIOD", 64000, "RW", 0xFFFFFF),
    ("MINOR_COUNT", 1, "RW", 0x7F),
    ("GAP", 128, "RW", 0xFFF),
    ("TIMEOUT", 896, "RW", 0xFFF),
    ("RESP_WINDOW", 256 | 768 << 16, "RW", 0x0FFF0FFF),
    ("FAILSAFE", 46080, "RW", 0x1FFFF),
    ("HEALTH_CFG", 3 | 4 << 8, "RW", 0xFFFF),
    ("LOG_BASE", 0x3C00, "RW", 0x3FF0),
    ("LOG_SIZE", 4, "RW", 0xF),
    ("LOG_WR_INDEX", 0, "RO", 0),
    ("LOG_RD_INDEX", 0, "RW", 0x3FF),
    ("LOG_OVERFLOW", 0, "RO", 0),
    ("FRAME_STATUS", 0, "RO", 0),
    ("CNT_COMPLETED", 0, "RO", 0),
    ("CNT_FAILED", 0, "RO", 0),
    ("CNT_SKIPPED", 0, "RO", 0),
    ("CNT_LATE", 0, "RO", 0),
    ("CNT_OVERRUN", 0, "RO", 0),
    ("APER_PUSH", 0, "WO", 0),
    ("APER_STATUS", 0, "RO", 0),
    ("COMMIT_LO", 0, "RW", 0xFFFFFFFF),
    ("COMMIT_HI", 0, "RW", 0xFFFFFFFF),
    ("COMMIT_INDEX", 0, "WO", 0),
    ("HEALTH_SELECT", 0, "RW", 0x11F),
    ("HEALTH_SNAP0", 0, "RO", 0),
    ("HEALTH_SNAP1", 0, "RO", 0),
    ("HEALTH_SNAP2", 0, "RO", 0),
    ("HEALTH_SNAP3", 0, "RO", 0),
    ("HEALTH_RESTORE", 0, "WO", 0),
    ("DEMOTED_A", 0, "RO", 0),
    ("DEMOTED_B", 0, "RO", 0),
] + [(f"POLICY{p}", 0, "RW", 0xF17) for p in range(8)]

# registers whose value moves by itself once out of reset
MOVING = ("FRAME_STATUS",)

UNMAPPED = (0x064, 0x068, 0x07C, 0x088, 0x08C, 0x09C, 0x0C0, 0x0FC, 0x120, 0xFFC, 0x1000, 0x2468, 0x3FFC)

# bits that a RW register keeps, with its stated minimum and maximum
LIMITS = {"GAP": (REGS.MIN_GAP, None), "FAILSAFE": (REGS.MIN_FAILSAFE, None), "MINOR_COUNT": (1, 64),
          "LOG_SIZE": (4, 9)}


def offset(name):
    if name.startswith("POLICY"):
        return REGS.policy(int(name[6:]))
    return getattr(REGS, name)


def holds(name, mask, data):
    """What a RW register reads back after a write of `data`."""
    kept = data & mask
    low, high = LIMITS.get(name, (None, None))
    if low is not None:
        kept = max(kept, low)
    if high is not None:
        kept = min(kept, high)
    return kept


@cocotb.test()
async def register_reset_values_and_access(dut):
    """Every register's reset value, read-back with masks and clamps, refused writes of read-only registers,
    zero reads of write-only ones, whole-register writes whatever wstrb says, and the log index reset."""
    bench, scenario = await open_scenario(dut, "register_reset_values_and_access")
    host = scenario.host
    checker = scenario.checker
    for name, reset, access, _ in REGISTERS:
        checker.equal(await host.reg_read(offset(name)), reset, f"{name} after reset")
    patterns = (0xFFFFFFFF, 0, 0xA5A5A5A5, 0x5A5A5A5A, 0x00000041)
    for name, reset, access, mask in REGISTERS:
        address = offset(name)
        if access == "RW" and name not in ("CTRL", "LOG_RD_INDEX"):
            for data in patterns:
                await host.reg_write(address, data)
                checker.equal(await host.reg_read(address), holds(name, mask, data), f"{name} after 0x{data:08x}")
            await host.reg_write(address, reset)
        elif access == "RO":
            await host.reg_write(address, 0xFFFFFFFF, expect=SLVERR)
            if name not in MOVING:
                checker.equal(await host.reg_read(address), reset, f"{name} after a refused write")
        elif access == "WO":
            checker.equal(await host.reg_read(address), 0, f"{name} read")
    for data, expected in ((0x2, 0x2), (0xFFFFFFFC, 0), (0x3, 0x3), (0, 0)):
        await host.reg_write(REGS.CTRL, data)
        checker.equal(await host.reg_read(REGS.CTRL), expected, f"CTRL after 0x{data:08x}")
    for name, data, strobe in (("GAP", 0x345, 0x1), ("MINOR_PERIOD", 0x123456, 0x8), ("TIMEOUT", 0x7FF, 0x2)):
        await bench.axi.write(offset(name), data, strb=strobe)
        checker.equal(await host.reg_read(offset(name)), data, f"{name} written with wstrb 0x{strobe:x}")
    for name, data in (("LOG_BASE", 0x3800), ("LOG_SIZE", 5)):
        await host.reg_write(REGS.LOG_RD_INDEX, 7)
        checker.equal(await host.reg_read(REGS.LOG_RD_INDEX), 7, "LOG_RD_INDEX")
        await host.reg_write(offset(name), data)
        checker.equal(await host.reg_read(REGS.LOG_RD_INDEX), 0, f"LOG_RD_INDEX after a write of {name}")
        checker.equal(await host.reg_read(REGS.LOG_WR_INDEX), 0, f"LOG_WR_INDEX after a write of {name}")
    checker.check()


@cocotb.test()
async def version_gives_the_released_version(dut):
    """VERSION holds the major version in bits 15:8, the minor in bits 7:0 and zero above, and the register
    header gives the same value."""
    bench, scenario = await open_scenario(dut, "version_gives_the_released_version")
    checker = scenario.checker
    version = await scenario.host.reg_read(REGS.VERSION)
    checker.equal(version >> 16, 0, "VERSION bits 31:16")
    checker.equal(version >> 8 & 0xFF, VERSION_MAJOR, "VERSION major, bits 15:8")
    checker.equal(version & 0xFF, VERSION_MINOR, "VERSION minor, bits 7:0")
    checker.equal(REGS.VERSION_VALUE, VERSION_VALUE, "EP_BC_VERSION_VALUE of the register header")
    checker.check()


async def snapshot(host):
    """Every readable register and a few RAM words of each region."""
    state = {}
    for name, _, access, _ in REGISTERS:
        if access != "WO" and name not in MOVING:
            state[name] = await host.reg_read(offset(name))
    for byte in (0x50, 0x54, 0x58, 0x5C, 0x1060, 0x1064, 0x1400, 0x1600, 0x3C00):
        state[f"RAM 0x{byte:04x}"] = await host.read32(byte)
    return state


@cocotb.test()
async def refused_accesses_change_nothing(dut):
    """ENABLE in the first cycles after reset, unmapped addresses, read-only registers, result rows and the health
    table answer SLVERR and leave every register and RAM word as it was."""
    bench, scenario = await open_scenario(dut, "refused_accesses_change_nothing")
    host = scenario.host
    checker = scenario.checker
    await bench.reset(10)
    await host.reg_write(REGS.CTRL, REGS.CTRL_ENABLE, expect=SLVERR)
    status = await host.reg_read(REGS.STATUS)
    checker.expect(status & REGS.STATUS_CLEAR_BUSY, f"STATUS 0x{status:x} right after reset: CLEAR_BUSY clear")
    checker.equal(await host.reg_read(REGS.CTRL), 0, "CTRL after ENABLE during the health clear")
    await bench.wait_clear()
    await host.write_descriptor(5, plain(scenario, 3, 2).row())
    await host.write32(0x1600, 0x12345678)
    before = await snapshot(host)
    refused = []
    for address in UNMAPPED:
        refused.append(("write", address, 0xFFFFFFFF))
        refused.append(("read", address, None))
    for name, _, access, _ in REGISTERS:
        if access == "RO":
            refused.append(("write", offset(name), 0x5A5A5A5A))
    for byte in (0x58, 0x5C, 0xFF8, 0x1000, 0x1064, 0x13FC):
        refused.append(("write", REGS.ram(byte), 0xDEADBEEF))
    for kind, address, data in refused:
        if kind == "write":
            await host.reg_write(address, data, expect=SLVERR)
        else:
            checker.equal(await host.reg_read(address, expect=SLVERR), 0, f"read of 0x{address:04x}")
    after = await snapshot(host)
    for name, seen in after.items():
        checker.equal(seen, before[name], f"{name} after {len(refused)} refused accesses")
    await host.reg_write(REGS.CTRL, REGS.CTRL_ENABLE)
    checker.equal(await host.reg_read(REGS.CTRL), REGS.CTRL_ENABLE, "CTRL once the health clear has ended")
    await host.reg_write(REGS.CTRL, 0)
    checker.check()


async def write_and_read_together(bench, address, data):
    """AW, W and AR valid in the same cycle; returns the write response and
    the read data and response."""
    dut = bench.dut
    axi = bench.axi
    async with axi.write_lock, axi.read_lock:
        await RisingEdge(dut.clk)
        port = axi.port
        port["awaddr"].value = address
        port["wdata"].value = data
        port["wstrb"].value = 0xF
        port["araddr"].value = address
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            port[name].value = 1
        (write_end, bresp), (read_end, rresp, rdata) = await axi.take(write=True, read=True)
    if write_end or read_end:
        raise AssertionError(f"write and read of 0x{address:04x} did not both complete")
    return bresp, rresp, int(rdata)


@cocotb.test()
async def axi_read_and_write_in_one_cycle(dut):
    """A write and a read of one address presented in the same cycle: the read returns the new value."""
    bench, scenario = await open_scenario(dut, "axi_read_and_write_in_one_cycle")
    rng = rng_for(31)
    checker = scenario.checker
    cases = [(REGS.START_TIME_LO, None), (REGS.COMMIT_HI, None), (REGS.ram(0x1600), None),
             (REGS.ram(0x3FFC), None), (REGS.ram(0x0040), None), (REGS.TIMEOUT, 0xFFF)]
    for round_number in range(4):
        for address, mask in cases:
            data = rng.randrange(1 << 32)
            bresp, rresp, rdata = await write_and_read_together(bench, address, data)
            expected = data & mask if mask else data
            checker.equal((bresp, rresp), (OKAY, OKAY), f"responses at 0x{address:04x}")
            checker.equal(rdata, expected, f"read of 0x{address:04x} presented with a write of 0x{data:08x}")
            await bench.cycles(round_number)
    checker.check()


def classify(item, versions):
    """Which whole configuration a transmission used, or None for a mix."""
    words = [word.data for word in item.words]
    for name, (bus, expected) in versions.items():
        if item.bus == bus and words == expected:
            return name
    return None


def commit_versions(scenario):
    """An old and a new row of descriptor 5 that differ in both halves."""
    old = plain(scenario, 10, 2, bus=0)
    new = plain(scenario, 11, 3, bus=1)
    scenario.add(5, old)
    for rt in (10, 11):
        scenario.behave(rt, Behaviour(Reply(response_time=400)))
    versions = {"old": (0, [old.command1] + scenario.buffer_words(old.buffer0, 2)),
                "new": (1, [new.command1] + scenario.buffer_words(new.buffer0, 3))}
    return old, new, versions


async def stage_commit(host, old, new):
    """The old row written directly and the new one staged for a commit."""
    await host.write_descriptor(5, old.row())
    await host.reg_write(REGS.COMMIT_LO, new.row() & 0xFFFFFFFF)
    await host.reg_write(REGS.COMMIT_HI, new.row() >> 32)


@cocotb.test()
async def commit_racing_a_scheduled_capture_at_every_relative_cycle(dut):
    """COMMIT_INDEX swept cycle by cycle across the capture of the next frame's run of the same scheduled
    descriptor, which the scheduler takes when the entry before it is accepted: every run uses the whole old
    or the whole new row, the new one up to some cycle and the old one after it."""
    rng = rng_for(32)
    period = 16_000
    bench, scenario = await open_scenario(dut, "commit_racing_a_scheduled_capture_at_every_relative_cycle",
                                          minor_period=period, minor_count=1, gap=200)
    good_rts(scenario, rng)
    host = scenario.host
    checker = scenario.checker
    old, new, versions = commit_versions(scenario)
    scenario.add(6, plain(scenario, 12, 1))
    scenario.schedule(0, 5, 1000)
    scenario.schedule(0, 6, 8500)
    # the entry before the capture, descriptor 6, is accepted 64 clocks before its offset
    accepted = 8500 - 64
    await scenario.load()
    await scenario.program(start_time=bench.now())
    first = bench.now() + 3000
    await bench.enable()
    await bench.sync(first, period)
    ticks = [first + 1 + k * period for k in range(400)]
    coarse = list(range(-48, 208, 8))
    plan = list(coarse)
    outcomes = {}
    frame = 0
    used = None
    while plan:
        delta = plan.pop(0)
        tick = ticks[frame]
        await bench.wait_until(tick + 300)
        await stage_commit(host, old, new)
        await bench.wait_until(tick + 6300)
        runs = [item for _, start, item in bench.starts() if tick <= start < tick + 1500]
        used = classify(runs[0], versions) if runs else None
        if frame:
            outcomes[previous] = used
            checker.expect(used is not None, f"commit {previous:+d} from the acceptance of the entry before: the run"
                                             f" mixed the two rows or did not start: {runs}")
        await bench.wait_until(tick + accepted + delta - 1)
        await host.reg_write(REGS.COMMIT_INDEX, 5)
        previous = delta
        frame += 1
        if not plan and delta in coarse:
            known = [(d, outcomes.get(d)) for d in coarse if d in outcomes]
            switch = [d for (d, a), (_, b) in zip(known, known[1:]) if a != b]
            low = switch[0] - 2 if switch else coarse[0]
            plan = [d for d in range(low, low + 12) if d not in coarse]
            plan.append(plan[-1] + 1000 if plan else 1000)
    await bench.wait_until(ticks[frame] + 8000)
    runs = [item for _, start, item in bench.starts() if ticks[frame] <= start < ticks[frame] + 1500]
    outcomes[previous] = classify(runs[0], versions) if runs else None
    bench.sync_off()
    await host.reg_write(REGS.CTRL, 0)
    ordered = sorted(outcomes.items())
    dut._log.info(f"commit from the acceptance of the entry before, and the row the next run used: {ordered}")
    values = [used for _, used in ordered]
    checker.expect(None not in values, "a run mixed the rows or was missing")
    checker.equal(values[0], "new", "a commit well before the capture")
    checker.equal(values[-1], "old", "a commit well after the capture")
    changes = sum(1 for a, b in zip(values, values[1:]) if a != b)
    checker.equal(changes, 1, "changes between old and new over the sweep")
    checker.check()


@cocotb.test()
async def commit_and_push_of_one_descriptor(dut):
    """A commit answered before APER_PUSH of the same descriptor is used by that run; one long after the push waits
    for the next capture, and one right after it may go either way, but never half."""
    rng = rng_for(38)
    bench, scenario = await open_scenario(dut, "commit_and_push_of_one_descriptor", gap=200)
    good_rts(scenario, rng)
    host = scenario.host
    checker = scenario.checker
    old, new, versions = commit_versions(scenario)
    await scenario.load()
    await scenario.program()
    await host.reg_write(REGS.CTRL, REGS.CTRL_APER_ENABLE)
    for order, delay in [("push", 0), ("push", 3), ("push", 400), ("commit", 0), ("commit", 3)]:
        await stage_commit(host, old, new)
        before = decode_result(await host.read_result(5))
        mark = bench.now()
        first, second = ((REGS.APER_PUSH, REGS.COMMIT_INDEX) if order == "push"
                         else (REGS.COMMIT_INDEX, REGS.APER_PUSH))
        await host.reg_write(first, 5)
        await bench.cycles(delay)
        await host.reg_write(second, 5)
        await settle(bench, 2500)
        items = [item for _, start, item in bench.starts() if start >= mark]
        after = decode_result(await host.read_result(5))
        what = f"{order} first, {delay} cycles apart"
        checker.equal(len(items), 1, f"{what}: transmissions")
        checker.equal((after["end_count"] - before["end_count"]) & 0xFF, 1, f"{what}: ends")
        checker.equal(await host.read64(REGS.desc(5)), new.row(), f"{what}: configuration row after the commit")
        used = classify(items[0], versions) if items else None
        allowed = {"commit": ("new",), "push": ("old",) if delay > 100 else ("old", "new")}[order]
        checker.expect(used in allowed, f"{what}: the run used {used}, allowed {allowed}")
    checker.check()


@cocotb.test()
async def host_rewrites_an_active_descriptor(dut):
    """A direct write of the whole row of a captured descriptor, and a commit while it runs: each applies from the
    next capture, and a write of its result row is refused."""
    rng = rng_for(33)
    bench, scenario = await open_scenario(dut, "host_rewrites_an_active_descriptor", minor_period=30_000,
                                          minor_count=1, gap=200)
    good_rts(scenario, rng)
    host = scenario.host
    scenario.add(1, plain(scenario, 3, 1))
    scenario.add(3, plain(scenario, 12, 2))
    first = plain(scenario, 13, 3, bus=1)
    second = make_descriptor(scenario, rng, "rt_bc", 14, 0, words=2)
    scenario.schedule(0, 1, 1000)
    scenario.schedule(0, 3, 20_000)
    await scenario.load()
    await scenario.begin(3)
    rows = []
    await bench.wait_until(scenario.ticks[0] + 10_000)
    await host.write_descriptor(3, first.row())
    rows.append((bench.axi.last_write_time, 3, first))
    await bench.wait_until(scenario.ticks[1] + 20_600)
    await host.commit_descriptor(3, second.row())
    rows.append((bench.axi.last_write_time, 3, second))
    await host.write32(REGS.DESC_STRIDE * 3 + REGS.DESC_RESULT_OFFSET, 0, expect=SLVERR)
    await finish(scenario)
    model = await check_run(scenario, rows=rows)
    used = [message.descriptor.command1 for message in model.messages if message.index == 3]
    scenario.checker.equal(used, [scenario.descriptors[3].command1, first.command1, second.command1],
                           "model: the rows the three captures read")
    scenario.checker.check()


@cocotb.test()
async def ping_pong_receive_once_and_twice_per_frame(dut):
    """An RT-BC with ping-pong buffers, once in one minor frame and twice in the other: after every end the
    current buffer holds the data just received, and it stays untouched while the next run fills the other."""
    rng = rng_for(34)
    bench, scenario = await open_scenario(dut, "ping_pong_receive_once_and_twice_per_frame",
                                          minor_period=20_000, minor_count=2, gap=200)
    good_rts(scenario, rng)
    rt = 15
    scenario.behave(rt, Behaviour(Reply(response_time=400)))
    descriptor = make_descriptor(scenario, rng, "rt_bc", rt, 0, words=4, ping_pong=True)
    scenario.add(7, descriptor)
    for minor, offset in ((0, 2000), (1, 2000), (1, 11_000)):
        scenario.schedule(minor, 7, offset)
    frames = 6
    await scenario.load()
    await scenario.begin(frames)
    host = scenario.host
    checker = scenario.checker
    runs = [scenario.ticks[frame] + offset for frame in range(frames) for _, offset in scenario.lists[frame % 2]]
    buffers = (descriptor.buffer0, descriptor.buffer1)
    previous = None
    for number, start in enumerate(runs):
        if previous is not None:
            await bench.wait_until(start + 4000)
            current, words = previous
            checker.equal(await host.read_words(8 * buffers[current], 4), words,
                          f"run {number}: current buffer {current} while the next run fills the other")
        await bench.wait_until(start + 8300)
        result = decode_result(await host.read_result(7))
        sent = bench.rts.terminal(rt).sent
        words = await host.read_words(8 * buffers[result["current_buffer"]], 4)
        checker.expect(len(sent) == number + 1, f"run {number}: RT {rt} answered {len(sent)} times")
        if sent:
            checker.equal(words, sent[-1].words[1:], f"run {number}: current buffer {result['current_buffer']}")
        if previous is not None:
            checker.equal(result["current_buffer"], 1 - previous[0], f"run {number}: current buffer flipped")
        previous = (result["current_buffer"], words)
    await finish(scenario)
    await check_run(scenario)
    scenario.checker.check()


class Publisher:
    """Host software for a ping-pong transmit descriptor: once the block
    reports the last swap applied, fill the idle buffer with a new version
    and invert swap_toggle, by a direct write or by commit."""

    def __init__(self, scenario, index, rng, commit_every=0):
        self.scenario = scenario
        self.index = index
        self.rng = rng
        self.commit_every = commit_every
        descriptor = scenario.descriptors[index]
        self.descriptor = descriptor
        self.words = descriptor.words
        self.buffers = (descriptor.buffer0, descriptor.buffer1)
        self.toggle = int(descriptor.swap_toggle)
        self.published = [Published(0, scenario.buffer_words(descriptor.buffer0, self.words), 0, 0)]
        self.rows = []
        self.running = True

    async def run(self):
        """Publish until stopped, from the first end of the descriptor on."""
        bench = self.scenario.bench
        host = self.scenario.host
        first = decode_result(self.scenario.first_rows[self.index])["end_count"]
        while decode_result(await host.read_result(self.index))["end_count"] == first:
            await bench.sleep(300)
        while self.running:
            result = decode_result(await host.read_result(self.index))
            if result["swap_applied"] != self.toggle:
                await bench.sleep(300)
                continue
            idle = 1 - result["current_buffer"]
            version = len(self.published)
            words = [self.rng.randrange(0x10000) for _ in range(self.words)]
            await host.write_words(8 * self.buffers[idle], words)
            self.toggle ^= 1
            self.descriptor = Descriptor(**{**self.descriptor.__dict__, "swap_toggle": bool(self.toggle)})
            issued = bench.now()
            if self.commit_every and version % self.commit_every == 0:
                await host.commit_descriptor(self.index, self.descriptor.row())
            else:
                await host.write32(REGS.desc(self.index) + 4, self.descriptor.row() >> 32)
            answered = bench.axi.last_write_time
            self.published.append(Published(version, words, issued, answered))
            self.rows.append((answered, self.index, self.descriptor))
            await bench.sleep(self.rng.randrange(100, 2500))

    def check(self, checker):
        """Every transmission of the descriptor sent a buffer the host had
        published, and the latest one published before its acceptance."""
        bench = self.scenario.bench
        command1 = self.descriptor.command1
        activity = sorted(bench.timebase.cycle(item.end_ps) for monitor in bench.lines
                          for item in monitor.transmissions)
        transmissions = []
        previous_ends = []
        for _, start, item in bench.starts():
            if not item.words or item.words[0].data != command1:
                continue
            transmissions.append((start, [word.data for word in item.words[1:]]))
            previous_ends.append(max((end for end in activity if end < start), default=0))
        outcomes = sent_versions(transmissions, self.published, previous_ends)
        for version, problem in outcomes:
            checker.expect(problem is None, f"descriptor {self.index}: {problem}")
        versions = [version for version, _ in outcomes]
        checker.expect(len(set(versions)) > 3, f"descriptor {self.index}: only versions {versions} were sent")
        return versions


@cocotb.test()
async def ping_pong_transmit_once_and_twice_per_frame(dut):
    """A BC-RT with ping-pong buffers, once in one minor frame and twice in the other, while the host refills the
    idle buffer and inverts swap_toggle as soon as each swap is reported applied."""
    rng = rng_for(35)
    bench, scenario = await open_scenario(dut, "ping_pong_transmit_once_and_twice_per_frame",
                                          minor_period=16_000, minor_count=2, gap=200)
    good_rts(scenario, rng)
    scenario.add(8, make_descriptor(scenario, rng, "bc_rt", 16, 0, words=4, ping_pong=True))
    for minor, offset in ((0, 2000), (1, 2000), (1, 9000)):
        scenario.schedule(minor, 8, offset)
    frames = 10
    await scenario.load()
    await scenario.begin(frames)
    publisher = Publisher(scenario, 8, rng)
    task = cocotb.start_soon(publisher.run())
    await bench.wait_until(scenario.ticks[-1])
    publisher.running = False
    await task
    await finish(scenario)
    await check_run(scenario, rows=publisher.rows, data=False)
    versions = publisher.check(scenario.checker)
    dut._log.info(f"versions sent: {versions}")
    scenario.checker.check()


@cocotb.test()
async def swap_toggle_flipped_while_scheduled_and_queued(dut):
    """One transmit descriptor scheduled in every frame and pushed to the aperiodic queue as well, while the host
    publishes new buffers by direct writes and by commits at random times: every run sends the buffer the host
    last published before it was accepted."""
    rng = rng_for(36)
    bench, scenario = await open_scenario(dut, "swap_toggle_flipped_while_scheduled_and_queued",
                                          minor_period=16_000, minor_count=1, gap=200)
    good_rts(scenario, rng)
    scenario.add(9, make_descriptor(scenario, rng, "bc_rt", 17, 0, words=2, ping_pong=True))
    scenario.schedule(0, 9, 2000)
    frames = 12
    await scenario.load()
    await scenario.begin(frames, aperiodic=True)
    publisher = Publisher(scenario, 9, rng, commit_every=2)
    task = cocotb.start_soon(publisher.run())
    pushes = []
    for frame in range(frames - 1):
        await bench.wait_until(scenario.ticks[frame] + 200)
        await scenario.host.reg_write(REGS.APER_PUSH, 9)
        pushes.append((bench.axi.last_write_time, 9))
    await bench.wait_until(scenario.ticks[-1])
    publisher.running = False
    await task
    await finish(scenario)
    await check_run(scenario, pushes=pushes, rows=publisher.rows, data=False)
    versions = publisher.check(scenario.checker)
    dut._log.info(f"versions sent: {versions}")
    scenario.checker.check()


@cocotb.test()
async def event_log_fills_and_overflows(dut):
    """A 16-entry ring left unread for four frames keeps the first 15 events and counts the rest as overflow; the
    host then polls during bursts. Failures and late starts whose entries were dropped are still counted."""
    rng = rng_for(37)
    period = 24_000
    bench, scenario = await open_scenario(dut, "event_log_fills_and_overflows", minor_period=period,
                                          minor_count=1, gap=400, timeout=800)
    good_rts(scenario, rng, 300, 700)
    scenario.settings.log_size = 4
    scenario.log = LogReader(scenario.host, LOG_BASE, 4)
    scenario.behave(20, Behaviour(Reply(kind="mute")))
    scenario.settings.policies[1].retries = 1
    scenario.settings.policies[1].no_response = True
    scenario.add(1, plain(scenario, 20, 1, policy=1))
    scenario.add(2, plain(scenario, 21, 1, log_success=True))
    scenario.add(3, plain(scenario, 22, 2, log_success=True))
    for index, offset in ((1, 1000), (2, 1000), (3, 16_000)):
        scenario.schedule(0, index, offset)
    frames = 8
    await scenario.load()
    first = bench.now() + 3000
    await begin_ticks(scenario, [first + k * period for k in range(frames)], reader=False)
    host = scenario.host
    drain_at = scenario.ticks[4] - 2000
    await bench.wait_until(drain_at)
    filled = await host.reg_read(REGS.LOG_WR_INDEX)
    overflow = await host.reg_read(REGS.LOG_OVERFLOW)
    await scenario.log.drain()
    kept = list(scenario.log.entries)
    scenario.reader = start_log_reader(bench, scenario.log, 2500)
    await finish(scenario)
    model = await check_run(scenario)
    checker = scenario.checker
    events = model.expected_events()
    early = [event for event in events if event.cause < drain_at]
    ring = LogRing(4)
    kept_positions, dropped, write = ring.replay(len(early))
    checker.equal(filled, write, "LOG_WR_INDEX with the ring left unread")
    checker.equal(overflow, dropped, "LOG_OVERFLOW with the ring left unread")
    checker.equal([(entry.code, entry.index) for entry in kept],
                  [(early[position].code, early[position].index) for position in kept_positions],
                  "entries kept in the full ring")
    dropped_codes = {early[position].code for position in range(len(early)) if position not in kept_positions}
    checker.expect({REGS.EV_END_FAILED, REGS.EV_LATE_START} <= dropped_codes,
                   f"the case must drop a failure and a late start, dropped {dropped_codes}")
    entries = [(entry.code, entry.index) for entry in scenario.log.entries]
    predicted = iter([(event.code, event.index) for event in events])
    checker.expect(all(entry in predicted for entry in entries), "log entries out of the predicted order")
    checker.equal(len(entries) + scenario.overflow, len(events), "entries read plus LOG_OVERFLOW")
    await host.reg_write(REGS.COMMAND, REGS.COMMAND_CLEAR_COUNTERS)
    cleared = await read_counters(host)
    cleared["overflow"] = await host.reg_read(REGS.LOG_OVERFLOW)
    checker.equal(cleared, {name: 0 for name in cleared}, "counters after CLEAR_COUNTERS")
    checker.check()



# a slot pattern no entry can hold, its reserved bits being set
SLOT_MARKER = 0xA5A5_5A5A_F0F0_0F0F
RACE_RING = 4
RACE_INDEX = 1
FILLER_INDEX = 2


async def fill_ring(scenario, size):
    """Queue descriptor errors, each one END_FAILED entry with no bus
    activity, until the ring is full; the read index is left alone."""
    host = scenario.host
    read = await host.reg_read(REGS.LOG_RD_INDEX)
    for _ in range(4 * size):
        write = await host.reg_read(REGS.LOG_WR_INDEX)
        missing = (read - 1 - write) % size
        if missing == 0:
            return write
        if not await host.reg_read(REGS.APER_STATUS):
            for _ in range(missing):
                await host.reg_write(REGS.APER_PUSH, FILLER_INDEX)
        await scenario.bench.sleep(100)
    raise AssertionError(f"the ring of {size} entries did not fill")


async def read_index_race(scenario, delta, lead=300):
    """With the ring full, push a message that logs its completion and write
    LOG_RD_INDEX to consume every entry `delta` clocks after the push.
    Returns the entry's tag less the push cycle, or None when the entry was
    dropped."""
    bench = scenario.bench
    host = scenario.host
    checker = scenario.checker
    size = 1 << RACE_RING
    write = await fill_ring(scenario, size)
    overflow = await host.reg_read(REGS.LOG_OVERFLOW)
    completed = await host.reg_read(REGS.CNT_COMPLETED)
    slot = LOG_BASE + REGS.LOG_ENTRY_BYTES * write
    await host.write64(slot, SLOT_MARKER)
    await host.write64(slot + 8, SLOT_MARKER)

    # the writes are presented in the cycle after the mid-cycle wake-up
    push = bench.now() + lead
    await bench.timebase.wait_until(push, PERIOD_PS // 2)
    await host.reg_write(REGS.APER_PUSH, RACE_INDEX)
    await bench.timebase.wait_until(push + delta, PERIOD_PS // 2)
    await host.reg_write(REGS.LOG_RD_INDEX, write)
    await settle(bench, 2000)
    await bench.sleep(1000)

    what = f"LOG_RD_INDEX written {delta} clocks after the push"
    checker.equal(await host.reg_read(REGS.LOG_RD_INDEX), write, f"{what}: LOG_RD_INDEX")
    checker.equal(await host.reg_read(REGS.CNT_COMPLETED) - completed, 1, f"{what}: CNT_COMPLETED")
    moved = await host.reg_read(REGS.LOG_WR_INDEX)
    counted = await host.reg_read(REGS.LOG_OVERFLOW) - overflow
    row0, row1 = await host.read_log_entry(LOG_BASE, write)
    if moved == (write + 1) % size:
        entry = LogEntry.decode(write, row0, row1)
        checker.equal(counted, 0, f"{what}: LOG_OVERFLOW with the entry kept")
        checker.equal((entry.code, entry.index, entry.reserved, entry.detail & 0xFF),
                      (REGS.EV_END_COMPLETED, RACE_INDEX, 0, 1 << 4), f"{what}: kept entry")
        return entry.tag - push
    checker.equal(moved, write, f"{what}: LOG_WR_INDEX")
    checker.equal(counted, 1, f"{what}: LOG_OVERFLOW with the entry dropped")
    checker.equal((row0, row1), (SLOT_MARKER, SLOT_MARKER), f"{what}: slot of the dropped entry")
    return None


@cocotb.test()
async def log_read_index_written_as_an_entry_is_appended(dut):
    """The host consumes a full ring with one LOG_RD_INDEX write, moved one clock at a time across the append
    of an entry: every trial keeps the entry whole or drops it whole and counts it, and the outcome changes
    once, from kept to dropped, along the sweep."""
    bench, scenario = await open_scenario(dut, "log_read_index_written_as_an_entry_is_appended", gap=200)
    checker = scenario.checker
    scenario.behave(5, Behaviour(Reply(response_time=400)))
    scenario.add(RACE_INDEX, plain(scenario, 5, 1, log_success=True))
    scenario.add(FILLER_INDEX, Descriptor(command(6, 0, 1, 1), buffer0=0))
    await scenario.load()
    await scenario.program()
    await scenario.host.reg_write(REGS.LOG_SIZE, RACE_RING)
    await scenario.host.reg_write(REGS.CTRL, REGS.CTRL_APER_ENABLE)
    outcomes = {}

    async def trial(delta):
        if delta not in outcomes:
            outcomes[delta] = await read_index_race(scenario, delta)
        return outcomes[delta]

    # bracket the append, then bisect to the change
    kept, dropped = 40, 12_000
    if await trial(kept) is None or await trial(dropped) is not None:
        checker.errors.append(f"no change of outcome between writes {kept} and {dropped} clocks after the push")
        checker.check()
    while dropped - kept > 1:
        middle = (kept + dropped) // 2
        if await trial(middle) is None:
            dropped = middle
        else:
            kept = middle

    # every clock around the change
    for delta in range(kept - 6, dropped + 7):
        await trial(delta)
    sweep = sorted(outcomes.items())
    flips = sum(1 for (_, a), (_, b) in zip(sweep, sweep[1:]) if (a is None) != (b is None))
    checker.equal(flips, 1, f"changes of outcome along the sweep {[(d, t is not None) for d, t in sweep]}")
    tags = {tag for tag in outcomes.values() if tag is not None}
    checker.equal(len(tags), 1, f"entry tags less the push cycle {sorted(tags)}")
    dut._log.info(f"the last write that let the entry in came {kept} clocks after the push, the entry tag"
                  f" {sorted(tags)} after it, over {len(outcomes)} trials")
    checker.check()
