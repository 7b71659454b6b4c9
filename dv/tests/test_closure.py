import random

import cocotb

from bench import start_log_reader
from bus import COMMAND, MID_PARITY, PERIOD_PS
from frames import check_run, finish, good_rts, next_scenario, open_scenario, plain, settle
from model import FORMAT, OK, Descriptor, Policy, decode_result
from model_closure import ClosureScenario
from monitors import check_one_transmitter, read_counters
from regs import REGS
from rt import Behaviour, Command, Reply, build_response, mode_command
from transfers import Replies, make_descriptor, run, setup

MUTE = Reply(kind="mute")
GOOD = Reply(response_time=420)

# the RT whose words go into silent windows, which no descriptor addresses
SILENT_SPEAKER = 20


async def closure_setup(dut, name, **settings):
    bench, plain = await setup(dut, name, **settings)
    return bench, ClosureScenario(bench, plain.settings, name)


class SilentWords:
    """Puts a response into the silent window that follows each broadcast
    command of a descriptor, one item per attempt: None for nothing, or a
    reply whose response_time places its first mid-sync after P."""

    def __init__(self, bench, scenario):
        self.bench = bench
        self.scenario = scenario
        self.items = {}
        self.pending = {}
        for monitor in bench.lines:
            monitor.listeners.append(self.on_transmission)

    def add(self, index, items):
        self.items[index] = list(items)

    def arm(self):
        self.scenario.silent_words = {index: [None if item is None else (SILENT_SPEAKER, item) for item in items]
                                      for index, items in self.items.items()}
        self.pending = {self.scenario.descriptors[index].command1: list(items)
                        for index, items in self.items.items()}

    def on_transmission(self, item):
        words = item.words
        if not words or words[0].sync != COMMAND or not words[0].valid:
            return
        if len(words) > 1 and words[1].sync == COMMAND:
            return
        first = Command(words[0].data)
        queue = self.pending.get(first.word)
        if not first.broadcast or not queue:
            return
        reply = queue.pop(0)
        if reply is None:
            return
        rts = self.bench.rts
        p_cycle = rts.timebase.cycle(words[-1].start_ps + MID_PARITY * PERIOD_PS)
        response = build_response(SILENT_SPEAKER, reply, item.bus, 0, [0], first)
        rts.send_at_pin_cycle(response, p_cycle + reply.response_time)


# broadcasts and silent RTs


@cocotb.test()
async def word_in_the_silent_window_of_a_broadcast(dut):
    """Words put into the silent window of broadcast BC-RT, mode code and mode code with data: FORMAT with
    S at or before D, retried under a format trigger, and a late response past D; no health event."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await closure_setup(dut, "word_in_the_silent_window_of_a_broadcast")
    # the response time of these words is checked by its own test below
    scenario.silent_response_time = False
    policies = scenario.settings.policies
    policies[1] = Policy(1, True, format=True)
    policies[2] = Policy(2, False, format=True, no_response=True)
    words = SilentWords(bench, scenario)
    status = Reply(response_time=400)
    data_word = Reply(kind="data_sync", response_time=600)
    two_words = Reply(kind="wrong_count", count_delta=1, response_time=350)
    timeout = scenario.settings.timeout
    cases = [
        ("BC-RT, status", "bc_rt", 0, 0, [status]),
        ("mode code, status", "mode", 1, 0, [Reply(response_time=300)]),
        ("mode code with data, data word", "mode_bc_data", 0, 0, [data_word]),
        ("BC-RT, status and data, retried", "bc_rt", 1, 1, [two_words, None]),
        ("mode code with data, on D twice", "mode_bc_data", 0, 1, [Reply(response_time=timeout)] * 2),
        ("mode code, one past D", "mode", 0, 0, [Reply(response_time=timeout + 1)]),
        ("BC-RT, late", "bc_rt", 1, 0, [Reply(response_time=1100)]),
        ("mode code, retried twice on one bus", "mode", 1, 2, [status, data_word, status]),
        ("mode code with data, quiet", "mode_bc_data", 1, 0, [None]),
        ("BC-RT below RESP_MIN", "bc_rt", 0, 0, [Reply(response_time=220)]),
    ]
    codes = iter((1, 3, 4, 5, 6, 7, 8))
    data_codes = iter((17, 20, 21))
    order = []
    for index, (name, kind, bus, policy, items) in enumerate(cases, start=1):
        if kind == "mode":
            descriptor = Descriptor(mode_command(31, 0, next(codes)), preferred_bus=bus)
        elif kind == "mode_bc_data":
            descriptor = make_descriptor(scenario, rng, kind, 31, bus)
            descriptor.command1 = mode_command(31, 0, next(data_codes), subaddress=31)
        else:
            descriptor = make_descriptor(scenario, rng, kind, 31, bus, words=index)
        descriptor.policy = policy
        scenario.add(index, descriptor)
        words.add(index, items)
        dut._log.info(f"descriptor {index}: {name}, policy {policy}")
        order.append(index)
    words.arm()
    await run(scenario, order)


@cocotb.test()
async def response_time_of_a_word_in_a_silent_window(dut):
    """A status word in the silent window of a broadcast BC-RT, mode code and mode code with data: the result
    row's response_time is S minus P of that word, the first word of the attempt's only window."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await closure_setup(dut, "response_time_of_a_word_in_a_silent_window")
    words = SilentWords(bench, scenario)
    scenario.add(1, make_descriptor(scenario, rng, "bc_rt", 31, 0, words=3))
    scenario.add(2, Descriptor(mode_command(31, 0, 1), preferred_bus=1))
    scenario.add(3, make_descriptor(scenario, rng, "mode_bc_data", 31, 0))
    for index, response_time in ((1, 400), (2, 530), (3, 660)):
        words.add(index, [Reply(response_time=response_time)])
    words.arm()
    await run(scenario, [1, 2, 3])


@cocotb.test()
async def late_sender_of_a_broadcast_rt_rt_holds_the_retry(dut):
    """The transmitting RT of a broadcast RT-RT answers past D: the retry waits for D of the silent window that
    follows from the late response's own P2."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await closure_setup(dut, "late_sender_of_a_broadcast_rt_rt_holds_the_retry")
    scenario.settings.policies[1] = Policy(1, True, no_response=True)
    scenario.behave(4, Behaviour(GOOD, sequence=[Reply(response_time=1050)]))
    descriptor = make_descriptor(scenario, rng, "rt_rt", 31, 0, words=3, sender=4)
    descriptor.policy = 1
    scenario.add(1, descriptor)
    await run(scenario, [1])


@cocotb.test()
async def silent_rts_after_broadcast_rt_rt_and_mode_code_with_data(dut):
    """A broadcast RT-RT whose transmitting RT stays silent or answers late, and mode codes with BC data to RTs
    that stay silent or answer late: NO_RESPONSE, retried under the no-response trigger."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await closure_setup(dut, "silent_rts_after_broadcast_rt_rt_and_mode_code_with_data")
    policies = scenario.settings.policies
    policies[1] = Policy(1, False, no_response=True)
    policies[2] = Policy(2, True, no_response=True)
    late = Reply(response_time=1050)
    cases = [
        ("broadcast RT-RT, sender silent", "rt_rt", 2, 0, 0, [MUTE]),
        ("broadcast RT-RT, sender silent, retried", "rt_rt", 3, 1, 1, [MUTE, MUTE]),
        ("broadcast RT-RT, sender late", "rt_rt", 4, 0, 0, [late]),
        ("mode code 17, RT silent", "mode_bc_data", 5, 1, 0, [MUTE]),
        ("mode code 20, RT silent, retried", "mode_bc_data", 6, 0, 1, [MUTE, MUTE]),
        ("mode code 21, RT late then silent then good", "mode_bc_data", 7, 1, 2, [late, MUTE]),
    ]
    replies = Replies()
    data_codes = iter((17, 20, 21))
    order = []
    for index, (name, kind, rt, bus, policy, sequence) in enumerate(cases, start=1):
        for reply in sequence:
            replies.add(rt, reply)
        if kind == "rt_rt":
            descriptor = make_descriptor(scenario, rng, kind, 31, bus, words=index + 2, sender=rt)
        else:
            descriptor = make_descriptor(scenario, rng, kind, rt, bus)
            descriptor.command1 = mode_command(rt, 0, next(data_codes))
        descriptor.policy = policy
        scenario.add(index, descriptor)
        dut._log.info(f"descriptor {index}: {name}, policy {policy}")
        order.append(index)
    replies.apply(scenario, Behaviour, GOOD)
    await run(scenario, order)


async def run_one_frame(scenario):
    """Frame 0 behind the guard frame, run and compared with the model."""
    scenario.guard(1)
    await scenario.load()
    await scenario.begin(1)
    await scenario.end()
    await scenario.collect()
    scenario.predict()
    await scenario.verify()
    await scenario.compare_received_buffers()


@cocotb.test()
async def response_longer_than_the_word_counter(dut):
    """RT-BC of 32 words answered with 63 and 71 data words, more than the receive count can hold: FORMAT,
    nothing written past the buffer, and the next message waits for the end of the response."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await closure_setup(dut, "response_longer_than_the_word_counter", frame=260_000)
    scenario.behave(9, Behaviour(Reply(kind="wrong_count", count_delta=31, response_time=500)))
    scenario.behave(10, Behaviour(Reply(kind="wrong_count", count_delta=39, response_time=380)))
    scenario.behave(11, Behaviour(GOOD))
    pattern = [0x5A5A, 0xA5A5, 0x1234, 0x4321]
    guards = []
    for index, (rt, bus, words) in enumerate(((9, 0, 32), (10, 1, 32), (11, 0, 4)), start=1):
        scenario.add(index, make_descriptor(scenario, rng, "rt_bc", rt, bus, words=words))
        guards.append(scenario.allocate(4))
        scenario.fill(guards[-1], pattern)
    scenario.schedule(0, 1, 0)
    scenario.schedule(0, 2, 100_000)
    scenario.schedule(0, 3, 200_000)
    await run_one_frame(scenario)
    for index, row in enumerate(guards, start=1):
        scenario.checker.equal(await bench.host.read_words(8 * row, 4), pattern,
                               f"descriptor {index}: the row after its receive buffer")
    scenario.checker.check()


@cocotb.test()
async def response_one_data_word_over_the_count(dut):
    """RT-BC of 32 words answered with 33 data words, and RT-RT of 32 words whose transmitting RT sends 33, from
    RTs at the nominal bit rate and 0.1 % slow. The 33rd data word runs into the decoder's length limit and is
    delivered with a bit-count error, so each message ends as FORMAT, charged to the RT that sent the words, and
    the receiving RT of the RT-RT has no fault. A BC-RT behind them runs normally."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await closure_setup(dut, "response_one_data_word_over_the_count", frame=300_000)
    senders = []
    for number, rate in enumerate((1.0, 0.999)):
        over = Reply(kind="wrong_count", count_delta=1, response_time=450, rate=rate)
        rt_bc, sender, receiver = 3 + 4 * number, 4 + 4 * number, 5 + 4 * number
        scenario.behave(rt_bc, Behaviour(over))
        scenario.behave(sender, Behaviour(over))
        scenario.behave(receiver, Behaviour(GOOD))
        scenario.add(1 + 2 * number, make_descriptor(scenario, rng, "rt_bc", rt_bc, number, words=32))
        scenario.add(2 + 2 * number, make_descriptor(scenario, rng, "rt_rt", receiver, number, words=32,
                                                     sender=sender))
        senders += [(rt_bc, number), (sender, number)]
    scenario.behave(30, Behaviour(GOOD))
    scenario.add(5, make_descriptor(scenario, rng, "bc_rt", 30, 0, words=4))
    for index, offset in zip(range(1, 6), (0, 55_000, 115_000, 170_000, 230_000)):
        scenario.schedule(0, index, offset)
    await run_one_frame(scenario)
    checker = scenario.checker
    for index in range(1, 5):
        checker.equal(decode_result(scenario.last_rows[index])["outcome"], FORMAT, f"descriptor {index}: outcome")
    checker.equal(decode_result(scenario.last_rows[5])["outcome"], OK, "descriptor 5: outcome")
    for rt, bus in senders + [(5, 0), (9, 1)]:
        row0, _ = await bench.host.health_entry(rt, bus)
        checker.equal(row0 & 0xFFFF, int((rt, bus) in senders), f"RT {rt} bus {'AB'[bus]}: faults")
    checker.check()


# host traffic on the message RAM


def pair(words, k):
    return words[2 * k] | words[2 * k + 1] << 16


@cocotb.test()
async def host_ram_traffic_while_messages_run(dut):
    """The host reads and writes the message RAM back to back while the block stores received data, result
    rows, health entries and log entries: every host access sees or stores its own data, and every message
    matches the model."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await closure_setup(dut, "host_ram_traffic_while_messages_run")
    checker = scenario.checker
    host = bench.host
    for rt in range(1, 31):
        scenario.behave(rt, Behaviour(Reply(response_time=rng.randrange(300, 700))))
    kinds = ("rt_bc", "rt_rt", "mode_rt_data", "bc_rt", "mode")
    order = []
    for index in range(1, 25):
        kind = kinds[index % len(kinds)]
        rt = index % 30 + 1
        sender = (rt + 6) % 30 + 1
        flags = {"tag_words": index % 3 == 0} if kind in ("rt_bc", "rt_rt") else {}
        scenario.add(index, make_descriptor(scenario, rng, kind, rt, index & 1, words=rng.randrange(1, 33),
                                            sender=sender, **flags))
        order.append(index)
    pattern = [rng.randrange(0x10000) for _ in range(64)]
    static = scenario.allocate(64)
    scenario.fill(static, pattern)
    scratch = scenario.allocate(64)
    frames = scenario.layout(order)
    await scenario.load()
    for k in range(32):
        await host.write32(8 * scratch + 4 * k, 0)
    written = [0] * 32
    running = [True]
    counts = [0, 0]

    async def reader():
        while running[0]:
            k = rng.randrange(32)
            seen = await host.read32(8 * static + 4 * k)
            checker.equal(seen, pair(pattern, k), f"host read of row 0x{static + k // 2:x} word {k & 1}")
            counts[0] += 1

    async def writer():
        while running[0]:
            k = rng.randrange(32)
            value = rng.randrange(1 << 32)
            strb = rng.randrange(1, 16)
            await host.write32(8 * scratch + 4 * k, value, strb=strb)
            mask = sum(0xFF << 8 * lane for lane in range(4) if strb >> lane & 1)
            written[k] = written[k] & ~mask | value & mask
            counts[1] += 1

    await scenario.begin(frames)
    tasks = [cocotb.start_soon(reader()), cocotb.start_soon(writer())]
    await scenario.end()
    running[0] = False
    for task in tasks:
        await task
    dut._log.info(f"{counts[0]} host reads and {counts[1]} host writes of the message RAM during the run")
    for k in range(32):
        checker.equal(await host.read32(8 * scratch + 4 * k), written[k], f"scratch word {k} after the run")
    await scenario.collect()
    scenario.predict()
    await scenario.verify()
    await scenario.compare_received_buffers()
    checker.check()


# words on the other bus


@cocotb.test()
async def second_response_on_the_other_bus_in_one_attempt(dut):
    """Two responses on the other bus while one attempt is open, under a long TIMEOUT: both are discarded,
    WRONG_BUS is logged once, and the attempt ends as NO_RESPONSE."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await closure_setup(dut, "second_response_on_the_other_bus_in_one_attempt", timeout=3000)
    wrong = Reply(kind="wrong_bus", response_time=400)
    cases = [("bc_rt", 5, 0), ("mode_rt_data", 7, 1), ("rt_bc", 9, 0), ("mode", 11, 1)]
    order = []
    for index, (kind, rt, bus) in enumerate(cases, start=1):
        scenario.behave(rt, Behaviour(GOOD, sequence=[wrong]))
        scenario.add(index, make_descriptor(scenario, rng, kind, rt, bus, words=rng.randrange(1, 9)))
        order.append(index)

    async def second_responses(scenario):
        for index in order:
            descriptor = scenario.descriptors[index]
            p = scenario.target(index) + 1280 * (descriptor.sent() - 1) + MID_PARITY
            await bench.wait_until(p + 1000)
            other = 1 - descriptor.preferred_bus
            status = build_response(descriptor.first.rt, Reply(), other, 0, [])
            bench.rts.send_at_pin_cycle(status, p + 1900 + 40 * index)

    await run(scenario, order, during=second_responses)


# health counters


@cocotb.test()
async def health_counts_saturate(dut):
    """256 consecutive faults of one RT and 256 good transfers of another on one bus: consecutive and
    good_streak stop at 255 while failures counts on."""
    bench, scenario = await closure_setup(dut, "health_counts_saturate", frame=1_000_000)
    scenario.settings.policies[1] = Policy(7, False, no_response=True)
    scenario.behave(3, Behaviour(MUTE))
    scenario.behave(4, Behaviour(Reply(response_time=300)))
    scenario.add(1, Descriptor(mode_command(3, 1, 1), policy=1, forced_bus=True))
    scenario.add(2, Descriptor(mode_command(4, 1, 1), preferred_bus=1))
    settings = scenario.settings
    spacing = [descriptor.duration(settings, settings.policies[descriptor.policy]) + settings.gap + 200
               for descriptor in (scenario.descriptors[1], scenario.descriptors[2])]
    for minor, (index, count) in enumerate(((1, 32), (2, 256))):
        for k in range(count):
            scenario.schedule(minor, index, k * spacing[minor])
    scenario.guard(2)
    await scenario.load()
    await scenario.begin(2)
    await scenario.end()
    await scenario.collect()
    model = scenario.predict()
    checker = scenario.checker
    checker.equal(model.health[(3, 0)].consecutive, 255, "model: consecutive faults of RT 3")
    checker.equal(model.health[(4, 1)].good_streak, 255, "model: good streak of RT 4")
    await scenario.verify()
    checker.check()


# frames stopped and overrun with entries captured ahead


async def one_frame_then_clear(bench, scenario, period, clear_at, lead=3000):
    """Enable, begin frame 0 with a tick `lead` clocks later, clear ENABLE
    `clear_at` clocks after T0 and let the strobe run two more periods."""
    await scenario.program(start_time=bench.now())
    scenario.reader = start_log_reader(bench, scenario.log)
    await bench.enable()
    first = bench.now() + lead
    await bench.sync(first, period)
    scenario.ticks = bench.ticks(first, period, 1)
    scenario.frames = 1
    await bench.wait_until(scenario.ticks[0] + clear_at)
    await bench.enable(on=False)
    await bench.wait_until(first + 3 * period)
    bench.sync_off()
    await settle(bench)


async def clear_trial(bench, scenario, period, clear_at, frames=3):
    """Enable, tick every `period` from 2000 clocks later, issue the ENABLE
    clear in the cycle clear_at(first) and stop the strobe `frames` periods
    after the first tick; returns the first tick's strobe cycle."""
    await scenario.program(start_time=bench.now())
    await bench.enable()
    first = bench.now() + 2000
    await bench.sync(first, period)
    await bench.wait_until(clear_at(first) - 1)
    await bench.enable(on=False)
    await bench.wait_until(first + frames * period)
    bench.sync_off()
    await settle(bench, 2000)
    return first


async def one_entry_schedule(dut, name, period, minor_count, words, offset):
    """A BC-RT of `words` words to RT 5 at `offset` in minor frame 0, loaded."""
    bench, scenario = await open_scenario(dut, name, minor_period=period, minor_count=minor_count, gap=200)
    scenario.behave(5, Behaviour(GOOD))
    scenario.add(1, plain(scenario, 5, words))
    scenario.schedule(0, 1, offset)
    await scenario.load()
    return bench, scenario


async def finish_sweep(checker, bench, completed):
    """Counters after a sweep of completed runs, and the one-transmitter check."""
    counters = await read_counters(bench.host)
    checker.equal(counters, {"completed": completed, "failed": 0, "skipped": 0, "late": 0, "overrun": 0},
                  "counters")
    check_one_transmitter(checker, bench)
    checker.check()


async def check_stopped(checker, host, what):
    status = await host.reg_read(REGS.STATUS)
    checker.expect(not status & REGS.STATUS_RUNNING, f"{what}: STATUS.RUNNING 0x{status:x} after the clear")


@cocotb.test()
async def enable_cleared_with_the_next_frame_captured(dut):
    """ENABLE cleared once the next frame's entry is armed for its start, and once while it waits behind a
    long message: the message in progress ends normally, the captured entry is dropped with no end and no
    start, and no frame runs after the clear."""
    period = 60_000
    bench, scenario = await open_scenario(dut, "enable_cleared_with_the_next_frame_captured",
                                          minor_period=period, minor_count=2, gap=200)
    for number, (long_words, clear_at) in enumerate(((2, 12_000), (32, 20_000))):
        if number:
            scenario = await next_scenario(bench, f"enable_cleared_with_the_next_frame_captured_{number}",
                                           minor_period=period, minor_count=2, gap=200)
        rng = random.Random(cocotb.RANDOM_SEED + number)
        scenario.behave(5, Behaviour(Reply(response_time=400)))
        scenario.behave(6, Behaviour(GOOD))
        scenario.add(1, make_descriptor(scenario, rng, "rt_bc", 5, 0, words=long_words))
        scenario.add(2, make_descriptor(scenario, rng, "bc_rt", 6, 1, words=3))
        scenario.schedule(0, 1, 1000)
        scenario.schedule(1, 2, 1000)
        await scenario.load()
        await one_frame_then_clear(bench, scenario, period, clear_at)
        await check_stopped(scenario.checker, bench.host, "next frame's entry captured")
        await scenario.collect()
        scenario.predict()
        await scenario.verify()
        await scenario.compare_received_buffers()
        scenario.checker.equal(scenario.last_rows[2], scenario.first_rows[2],
                               "result row of the next frame's entry")
        scenario.checker.check()


@cocotb.test()
async def enable_clear_swept_across_an_empty_frame_tick(dut):
    """ENABLE cleared from 12 clocks before to 4 after the tick of an empty minor frame, while the lookahead
    waits at the end of its list: the entry of frame 0 runs once, nothing else starts, and no frame runs after
    the clear."""
    period = 8000
    offset = 500
    bench, scenario = await one_entry_schedule(dut, "enable_clear_swept_across_an_empty_frame_tick", period, 2, 2,
                                               offset)
    checker = scenario.checker
    host = bench.host
    before = decode_result(await host.read_result(1))["end_count"]
    runs = 0
    for delta in range(-12, 5):
        first = await clear_trial(bench, scenario, period, lambda first: first + period + 1 + delta)
        what = f"clear issued {delta:+d} from the tick of frame 1"
        starts = [start for _, start, _ in bench.starts() if start > first]
        checker.equal(starts, [first + 1 + offset], f"{what}: starts")
        await check_stopped(checker, host, what)
        runs += 1
        row = decode_result(await host.read_result(1))
        checker.equal((row["end_count"] - before) & 0xFF, runs, f"{what}: ends of the entry")
        checker.equal(row["outcome"], 0, f"{what}: outcome")
    await finish_sweep(checker, bench, runs)


@cocotb.test()
async def first_tick_swept_across_the_enable_write(dut):
    """The sync strobe swept from 2 clocks before to 10 after the ENABLE write is issued: frame 0 begins at the
    first tick seen with ENABLE set, which lies between the write's address handshake and the first strobe
    after its response, and its entry starts at T0 + offset."""
    period = 6000
    offset = 500
    bench, scenario = await one_entry_schedule(dut, "first_tick_swept_across_the_enable_write", period, 1, 1,
                                               offset)
    await scenario.program(start_time=0)
    checker = scenario.checker
    host = bench.host
    seen = []
    for delta in range(-2, 11):
        issue = bench.now() + 100
        strobe = issue + delta
        await bench.sync(strobe, period)
        await bench.wait_until(issue - 1)
        issued = bench.now() + 1
        await bench.enable()
        answered = bench.axi.last_write_time
        await bench.wait_until(strobe + 2 * period - 200)
        await bench.enable(on=False)
        bench.sync_off()
        await settle(bench, 2000)
        what = f"strobe {delta:+d} from the ENABLE write"
        strobes = [strobe + k * period for k in range(3)]
        starts = [start for _, start, _ in bench.starts() if start > issued]
        if not checker.expect(starts, f"{what}: no start"):
            continue
        tick = starts[0] - offset - 1
        checker.expect(tick in strobes, f"{what}: first start {starts[0]} is not T0 + offset of a strobe")
        checker.expect(issued <= tick <= min(s for s in strobes if s >= answered),
                       f"{what}: frame 0 began with the strobe at {tick}, write issued {issued} answered {answered}")
        checker.equal(starts, [s + 1 + offset for s in strobes if tick <= s < strobe + 2 * period - 200],
                      f"{what}: starts")
        seen.append((delta, tick - strobe))
        for monitor in bench.pins:
            monitor.transmissions.clear()
    dut._log.info(f"strobe offset from the write issue, and the frame 0 strobe: {seen}")
    check_one_transmitter(checker, bench)
    checker.check()


@cocotb.test()
async def overrun_with_the_lookahead_inside_the_frame(dut):
    """A long RT-BC overruns its frame while four entries of that frame wait behind it, so the lookahead is
    still inside the frame at the tick: the four end as skipped, FRAME_OVERRUN, and the next frame's entry
    starts late."""
    rng = random.Random(cocotb.RANDOM_SEED)
    period = 30_000
    bench, scenario = await open_scenario(dut, "overrun_with_the_lookahead_inside_the_frame",
                                          minor_period=period, minor_count=2, gap=200)
    good_rts(scenario, rng)
    scenario.add(1, make_descriptor(scenario, rng, "rt_bc", 3, 0, words=32))
    for index in range(2, 7):
        scenario.add(index, plain(scenario, index + 3, 1, bus=index & 1))
    scenario.schedule(0, 1, 0)
    for index, offset in ((2, 20_000), (3, 21_000), (4, 22_000), (5, 23_000)):
        scenario.schedule(0, index, offset)
    scenario.schedule(1, 6, 1000)
    scenario.guard(2)
    await scenario.load()
    await scenario.begin(2)
    await finish(scenario)
    await check_run(scenario)
    scenario.checker.check()


@cocotb.test()
async def enable_clear_swept_across_the_offer_of_the_next_frame(dut):
    """ENABLE cleared from 4 clocks before to 40 after the end of the last message of frame 0, while the next
    frame's entry is offered and the health table takes the good transfer: that message ends once as
    completed, the next frame's entry never starts or ends, and no frame runs after the clear."""
    period = 12_000
    bench, scenario = await open_scenario(dut, "enable_clear_swept_across_the_offer_of_the_next_frame",
                                          minor_period=period, minor_count=2, gap=200)
    response_time = 400
    scenario.behave(5, Behaviour(Reply(response_time=response_time)))
    scenario.behave(6, Behaviour(GOOD))
    scenario.add(1, plain(scenario, 5, 1))
    scenario.add(2, plain(scenario, 6, 1, bus=1))
    offset = 500
    scenario.schedule(0, 1, offset)
    scenario.schedule(1, 2, offset)
    await scenario.load()
    checker = scenario.checker
    host = bench.host
    before = {index: decode_result(await host.read_result(index))["end_count"] for index in (1, 2)}
    runs = 0
    # end of the status word: S + 1184, with S at P + response time
    end = 1 + offset + 1280 + MID_PARITY + response_time + 1184
    for delta in range(-4, 41):
        first = await clear_trial(bench, scenario, period, lambda first: first + end + delta, frames=2)
        start = first + 1 + offset
        what = f"clear issued {delta:+d} from the end of frame 0's message"
        starts = [(bus, begin) for bus, begin, _ in bench.starts() if begin > first]
        checker.equal(starts, [(0, start)], f"{what}: starts")
        runs += 1
        rows = {index: decode_result(await host.read_result(index)) for index in (1, 2)}
        checker.equal((rows[1]["end_count"] - before[1]) & 0xFF, runs, f"{what}: ends of frame 0's entry")
        checker.equal(rows[1]["outcome"], 0, f"{what}: outcome of frame 0's entry")
        checker.equal(rows[2]["end_count"], before[2], f"{what}: ends of frame 1's entry")
        await check_stopped(checker, host, what)
    await finish_sweep(checker, bench, runs)


@cocotb.test()
async def enable_cleared_and_set_again_while_a_message_runs(dut):
    """ENABLE cleared and set again while a long message runs with three entries of its frame behind it: the
    message completes, the three end as skipped once it has ended, and the schedule begins again with minor
    frame 0 at the next tick."""
    rng = random.Random(cocotb.RANDOM_SEED)
    period = 100_000
    bench, scenario = await open_scenario(dut, "enable_cleared_and_set_again_while_a_message_runs",
                                          minor_period=period, minor_count=2, gap=200)
    good_rts(scenario, rng)
    scenario.add(1, make_descriptor(scenario, rng, "rt_bc", 3, 0, words=32))
    offsets = {1: 0, 2: 50_000, 3: 60_000, 4: 70_000}
    for index in (2, 3, 4):
        scenario.add(index, plain(scenario, index + 3, 1, bus=index & 1))
    scenario.add(5, plain(scenario, 9, 1))
    for index, offset in offsets.items():
        scenario.schedule(0, index, offset)
    scenario.schedule(1, 5, 1000)
    await scenario.load()
    checker = scenario.checker
    host = bench.host
    before = {index: decode_result(await host.read_result(index))["end_count"] for index in range(1, 6)}
    await scenario.program(start_time=bench.now())
    await bench.enable()
    first = bench.now() + 2000
    await bench.sync(first, period)
    await bench.wait_until(first + 10_000)
    await bench.enable(on=False)
    await bench.wait_until(first + 12_000)
    await bench.enable()
    second = first + period
    await bench.wait_until(second + 16)
    bench.sync_off()
    await bench.wait_until(second + 80_000)
    await settle(bench, 4000)
    expected = [(0, first + 1)] + [(index & 1 if index > 1 else 0, second + 1 + offsets[index]) for index in (1, 2, 3, 4)]
    starts = [(bus, begin) for bus, begin, _ in bench.starts() if begin > first]
    checker.equal(starts, expected, "starts, frame 0 twice")
    rows = {index: decode_result(await host.read_result(index)) for index in range(1, 6)}
    for index, ends in ((1, 2), (2, 2), (3, 2), (4, 2), (5, 0)):
        checker.equal((rows[index]["end_count"] - before[index]) & 0xFF, ends, f"descriptor {index}: ends")
    for index in (1, 2, 3, 4):
        checker.equal(rows[index]["outcome"], 0, f"descriptor {index}: last outcome")
    counters = await read_counters(host)
    checker.equal(counters, {"completed": 5, "failed": 0, "skipped": 3, "late": 0, "overrun": 0}, "counters")
    check_one_transmitter(checker, bench)
    checker.check()
