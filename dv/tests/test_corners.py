import random
from collections import Counter

import cocotb
from cocotb.handle import Force, Release

from bench import start_log_reader
from bus import HIGH, IDLE, LOW, PERIOD_PS, SYNC_HALF, WORD
from frames import (check_run, end_count, finish, inject_status, next_scenario, open_scenario, plain, settle,
                    verify)
from model import INPUT_LATENCY, NO_RESPONSE, TX_FAULT, Descriptor, Policy, Settings, decode_result
from model_corners import CornerScenario
from model_host import HostModel
from regs import REGS
from rt import (MODE_TRANSMIT_STATUS, STATUS_MESSAGE_ERROR, STATUS_SERVICE_REQUEST, Behaviour, Reply,
                mode_command)
from transfers import FRAME, Replies, make_descriptor, run, setup

MUTE = Reply(kind="mute")
GOOD = Reply(response_time=420)

# forced below the register minimum, which no transmission can reach
FORCED_FAILSAFE = 30_000


async def corner_setup(dut, name, **settings):
    bench, plain = await setup(dut, name, **settings)
    return bench, CornerScenario(bench, plain.settings, name)


async def next_round(bench, name, **settings):
    await bench.reset()
    await bench.wait_clear()
    bench.new_round()
    settings.setdefault("demote_n", 0)
    return CornerScenario(bench, Settings(minor_period=FRAME, minor_count=64, **settings), name)


def mode_descriptor(scenario, rt, code, bus, rng):
    """Codes 16, 18 and 19 return a data word; 17 and 20 to 31 carry one from the BC."""
    transmit = code < 16 or code in (16, 18, 19)
    row = 0
    if code >= 16:
        row = scenario.allocate(1)
        if not transmit:
            scenario.fill(row, [rng.randrange(0x10000)])
    return Descriptor(mode_command(rt, transmit, code), buffer0=row, preferred_bus=bus)


def last_results(scenario):
    return {index: decode_result(row) for index, row in scenario.last_rows.items()}


def timing_word(settings, failsafe):
    """The packed timing snapshot of the package: failsafe, resp_max, resp_min,
    timeout and gap, most significant first."""
    return (settings.gap | settings.timeout << 12 | settings.resp_min << 24 | settings.resp_max << 36
            | failsafe << 48)


# fail-safe


@cocotb.test()
async def failsafe_minimum_lets_the_longest_bc_rt_through(dut):
    """FAILSAFE written below its minimum reads back 43,520, and 33-word BC-RTs on both buses complete
    with no trip."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await corner_setup(dut, "failsafe_minimum_lets_the_longest_bc_rt_through")
    checker = scenario.checker
    for written, expected in ((0, 43520), (43519, 43520), (43520, 43520), (131071, 131071),
                              (0x2ABCD, 0xABCD), (0x20000, 43520)):
        await bench.host.reg_write(REGS.FAILSAFE, written)
        checker.equal(await bench.host.reg_read(REGS.FAILSAFE), expected, f"FAILSAFE after writing 0x{written:x}")
    scenario.settings.failsafe = REGS.MIN_FAILSAFE
    for rt in range(1, 7):
        scenario.behave(rt, Behaviour(GOOD))
    order = []
    for index, (bus, words) in enumerate(((0, 32), (1, 32), (0, 31), (1, 32)), start=1):
        scenario.add(index, make_descriptor(scenario, rng, "bc_rt", index, bus, words=words))
        order.append(index)
    await run(scenario, order)


@cocotb.test()
async def failsafe_trip_on_a_long_bc_rt(dut):
    """A fail-safe of 30,000 clocks, forced on the timing configuration because the register cannot go
    below 43,520, cuts long BC-RTs: TX_FAULT, FAILSAFE_TRIP, retry from the trip plus GAP under the
    no-response trigger, and a health fault."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await corner_setup(dut, "failsafe_trip_on_a_long_bc_rt", gap=600)
    checker = scenario.checker
    settings = scenario.settings
    settings.policies[1] = Policy(1, True, no_response=True)
    settings.policies[2] = Policy(2, True, format=True, msg_error=True, busy=True)
    settings.policies[3] = Policy(3, False, no_response=True)
    scenario.failsafe = FORCED_FAILSAFE
    cases = [
        ("32 words, retried on the other bus", "bc_rt", 1, 32, 1, 0, MUTE),
        ("24 words, no-response trigger clear", "bc_rt", 2, 24, 2, 1, MUTE),
        ("22 words, shorter than the fail-safe", "bc_rt", 3, 22, 1, 0, GOOD),
        ("32 words, three retries same bus first", "bc_rt", 4, 32, 3, 1, MUTE),
        ("32-word RT-BC, one word sent", "rt_bc", 5, 32, 1, 0, GOOD),
        ("32-word broadcast, retried", "bc_rt", 31, 32, 1, 1, None),
        ("8 words after the trips", "bc_rt", 6, 8, 0, 0, GOOD),
    ]
    order = []
    for index, (name, kind, rt, words, policy, bus, reply) in enumerate(cases, start=1):
        if reply is not None:
            scenario.behave(rt, Behaviour(reply))
        descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=words)
        descriptor.policy = policy
        scenario.add(index, descriptor)
        dut._log.info(f"descriptor {index}: {name}")
        order.append(index)

    frames = scenario.layout(order)
    await scenario.load()
    timing = bench.dut.u_dut.timing
    timing.value = Force(timing_word(settings, FORCED_FAILSAFE))
    await scenario.begin(frames)
    await scenario.end()
    timing.value = Release()
    await scenario.collect()
    model = scenario.predict()

    # the cut transmissions: exact length, whole words before the cut
    whole = FORCED_FAILSAFE // 1280
    starts = {bench.timebase.cycle(item.start_ps): item for monitor in bench.pins for item in monitor.transmissions}
    cut = {}
    lengths = Counter()
    for message in model.messages:
        for attempt in message.attempts:
            if attempt.outcome != TX_FAULT:
                continue
            what = f"descriptor {message.index} attempt {attempt.number}"
            item = starts.get(attempt.start) or starts.get(attempt.start + 1)
            if not checker.expect(item is not None, f"{what}: no transmission at {attempt.start}"):
                continue
            length = (item.end_ps - item.start_ps) // PERIOD_PS
            lengths[length] += 1
            checker.equal(length, FORCED_FAILSAFE, f"{what}: clocks active before the trip")
            checker.equal(len(item.words), whole, f"{what}: whole words before the trip")
            for monitor in bench.pins:
                monitor.problems = [problem for problem in monitor.problems if problem[0] != item.start_ps]
            cut[message.buffer] = whole - 1
    dut._log.info(f"active clocks of the tripped transmissions: {dict(lengths)}")
    checker.expect(lengths, "no attempt was predicted to trip")
    full = scenario.buffer_words
    scenario.buffer_words = lambda row, count: full(row, min(count, cut.get(row, count)))
    await scenario.verify()
    await scenario.compare_received_buffers()
    checker.equal(await bench.host.reg_read(REGS.FAILSAFE), settings.failsafe, "FAILSAFE register after the force")
    checker.check()


# mode codes that read back the retained status


@cocotb.test()
async def mode_codes_2_and_18_complete_with_retained_errors(dut):
    """Mode codes 2 and 18 answered with message error, busy or both complete and report the status, code
    18 keeps its data word; the same statuses fail mode codes 1, 4, 16, 17 and 19."""
    rng = random.Random(cocotb.RANDOM_SEED)
    _, scenario = await corner_setup(dut, "mode_codes_2_and_18_complete_with_retained_errors")
    settings = scenario.settings
    settings.policies[1] = Policy(1, True, msg_error=True, busy=True)
    busy = Reply(kind="busy", response_time=380)
    error = Reply(kind="msg_error", response_time=520)
    both = Reply(kind="busy", flags=STATUS_MESSAGE_ERROR | STATUS_SERVICE_REQUEST, response_time=450)
    error_and_word = Reply(kind="wrong_count", count_delta=1, flags=STATUS_MESSAGE_ERROR)
    cases = [(2, busy), (2, error), (2, both), (18, busy), (18, error), (18, both), (2, error_and_word),
             (1, error), (4, busy), (17, both), (19, busy), (16, error),
             (19, Reply(kind="busy", trailing_data=1))]
    order = []
    rt = 0
    for policy in (0, 1):
        for code, reply in cases:
            rt += 1
            index = rt
            scenario.behave(rt, Behaviour(GOOD, sequence=[reply]))
            descriptor = mode_descriptor(scenario, rt, code, (rt + policy) & 1, rng)
            descriptor.policy = policy
            scenario.add(index, descriptor)
            dut._log.info(f"descriptor {index}: mode code {code}, {reply.kind} flags 0x{reply.flags:x},"
                          f" policy {policy}")
            order.append(index)
    await run(scenario, order)


# RT-RT with a transmitting RT outside the response window


async def run_rt_rt_cases(dut, name, cases):
    """RT-RT transfers whose transmitting RT answers at its first time and the
    receiving RT at its own; every retry must wait until the receiving RT's
    status has ended."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await corner_setup(dut, name, gap=200, resp_min=300, resp_max=600)
    checker = scenario.checker
    policies = scenario.settings.policies
    policies[1] = Policy(1, True, format=True)
    policies[2] = Policy(1, False, format=True)
    policies[3] = Policy(0)
    policies[4] = Policy(2, True, no_response=True, format=True)
    policies[5] = Policy(2, False, no_response=True, format=True)
    order = []
    receivers = {}
    for index, (case, sender_time, receiver_time, policy) in enumerate(cases, start=1):
        receiver, sender = 2 * index - 1, 2 * index
        later = Reply(response_time=400)
        scenario.behave(sender, Behaviour(later, sequence=[Reply(response_time=sender_time)] * 2))
        first = MUTE if receiver_time is None else Reply(response_time=receiver_time)
        scenario.behave(receiver, Behaviour(later, sequence=[first]))
        descriptor = make_descriptor(scenario, rng, "rt_rt", receiver, index & 1, words=rng.randrange(1, 9),
                                     sender=sender)
        descriptor.policy = policy
        scenario.add(index, descriptor)
        receivers[index] = receiver
        dut._log.info(f"descriptor {index}: {case}, sender at {sender_time}, receiver at {receiver_time}")
        order.append(index)
    await run(scenario, order, check=False)

    # every receiving RT's status against the block's transmissions around it
    spans = [(start, bench.timebase.cycle(item.end_ps)) for _, start, item in bench.starts()]
    measured = 0
    for index in order:
        for sent in bench.rts.terminal(receivers[index]).sent:
            onset, end = sent.mid_cycle - 96, sent.mid_cycle + 1184
            for start, stop in spans:
                checker.expect(stop <= onset or start >= end,
                               f"descriptor {index}: transmission {start}..{stop} meets the receiving RT's status"
                               f" {onset}..{end}")
            later = [start for start, _ in spans if start > onset]
            if later:
                measured += 1
                checker.expect(later[0] >= end, f"descriptor {index}: start at {later[0]} before the receiving"
                                                f" RT's status ended at {end}")
    dut._log.info(f"{measured} starts measured after a receiving RT's status")
    checker.check()


@cocotb.test()
async def rt_rt_sender_outside_window_receiver_answers(dut):
    """The transmitting RT answers below RESP_MIN, above RESP_MAX or on D, and the receiving RT then answers
    in its window, late or not at all, under retries on both orders and none."""
    await run_rt_rt_cases(dut, "rt_rt_sender_outside_window_receiver_answers", [
        ("below RESP_MIN", 260, 400, 1),
        ("below RESP_MIN, receiver on D", 280, 896, 1),
        ("below RESP_MIN, receiver one past D", 280, 897, 2),
        ("above RESP_MAX", 700, 300, 2),
        ("above RESP_MAX, receiver late", 650, 1100, 1),
        ("above RESP_MAX, no retry", 620, 500, 3),
        ("on D", 896, 500, 1),
        ("below RESP_MIN, receiver silent", 270, None, 5),
        ("above RESP_MAX, retried twice", 601, 560, 4),
        ("above RESP_MAX, same bus twice", 700, 330, 5),
    ])


@cocotb.test()
async def rt_rt_sender_past_timeout_receiver_answers(dut):
    """The transmitting RT answers past D, so its response is late, and the receiving RT answers after
    its data; the retry must not meet the receiving RT's status on either bus."""
    await run_rt_rt_cases(dut, "rt_rt_sender_past_timeout_receiver_answers", [
        ("one past D, alternate first", 897, 500, 4),
        ("late, alternate first", 1200, 350, 4),
        ("one past D, same bus first", 897, 500, 5),
        ("late, same bus first", 1000, 300, 5),
    ])


# response time


def sweep_cases(scenario, rng, times, replies):
    """One message a response time, rotating over the transfer kinds."""
    kinds = ("bc_rt", "rt_bc", "mode_rt_data", "rt_rt", "mode")
    order = []
    for index, response_time in enumerate(times, start=1):
        kind = kinds[index % len(kinds)]
        rt = (2 * index) % 28 + 1
        bus = index // len(kinds) & 1
        reply = Reply(response_time=response_time)
        if kind == "rt_rt":
            sender = rt + 1
            replies.add(sender, reply)
            replies.add(rt, Reply(response_time=(scenario.settings.resp_min + scenario.settings.resp_max) // 2))
            descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=rng.randrange(1, 5), sender=sender)
        elif kind == "mode":
            replies.add(rt, reply)
            descriptor = Descriptor(mode_command(rt, 1, rng.choice((1, 3, 4, 5))), preferred_bus=bus)
        else:
            replies.add(rt, reply)
            descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=rng.randrange(1, 5))
        scenario.add(index, descriptor)
        order.append(index)
    return order


async def run_sweep(scenario, rng, times):
    replies = Replies()
    order = sweep_cases(scenario, rng, times, replies)
    replies.apply(scenario, Behaviour, GOOD)
    frames = scenario.layout(order)
    await scenario.load()
    await scenario.begin(frames)
    await scenario.end()
    await scenario.collect()
    model = scenario.predict()

    # reported response time to one clock, checked apart from the other result fields
    deviations = Counter()
    results = last_results(scenario)
    for message in model.messages:
        expected = message.response_time
        message.response_time = None
        seen = results[message.index]["response_time"]
        if not expected:
            scenario.checker.equal(seen, 0, f"descriptor {message.index} response_time with no word heard")
            continue
        deviations[seen - expected] += 1
        scenario.checker.expect(abs(seen - expected) <= 1, f"descriptor {message.index}: response_time {seen},"
                                                           f" response at {expected}")
    await scenario.verify()
    await scenario.compare_received_buffers()
    outcomes = Counter(REGS.outcome_name(message.outcome) for message in model.messages)
    return deviations, outcomes


@cocotb.test()
async def response_time_swept_clock_by_clock(dut):
    """Response times from 10 clocks below RESP_MIN to 10 past TIMEOUT, every clock, on every transfer kind
    with a status window; then the edges of the reset window."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await corner_setup(dut, "response_time_swept_clock_by_clock", resp_min=260, resp_max=300,
                                         timeout=330)
    deviations, outcomes = await run_sweep(scenario, rng, range(250, 341))
    dut._log.info(f"narrow window: outcomes {dict(outcomes)}, response time error {dict(deviations)}")
    first = scenario.checker

    scenario = await next_round(bench, "response_time_swept_clock_by_clock_reset_window")
    more, outcomes = await run_sweep(scenario, rng, (250, 255, 256, 257, 500, 767, 768, 769, 895, 896, 897, 898))
    dut._log.info(f"reset window: outcomes {dict(outcomes)}, response time error {dict(more)}")
    first.errors += scenario.checker.errors
    first.check()


# wrong bus


@cocotb.test()
async def wrong_bus_responses_during_retries(dut):
    """RTs that answer on the other bus through several attempts: one WRONG_BUS a attempt, words discarded,
    retries by the no-response trigger on both orders and a forced bus."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await corner_setup(dut, "wrong_bus_responses_during_retries", gap=200)
    checker = scenario.checker
    settings = scenario.settings
    settings.policies[1] = Policy(2, True, no_response=True)
    settings.policies[2] = Policy(2, False, no_response=True)
    settings.policies[3] = Policy(3, True, no_response=True)
    wrong = Reply(kind="wrong_bus", response_time=400)
    cases = [
        ("BC-RT, right on the third attempt", "bc_rt", 1, 5, 0, 1, [wrong, wrong]),
        ("RT-BC of 8, never right", "rt_bc", 2, 8, 1, 1, [wrong] * 3),
        ("RT-BC of 32, same bus first", "rt_bc", 3, 32, 0, 2, [wrong, wrong]),
        ("mode with RT data, never right", "mode_rt_data", 4, 1, 1, 2, [wrong] * 3),
        ("RT-RT, transmitting RT on the other bus once", "rt_rt", 5, 6, 0, 1, [wrong]),
        ("BC-RT on forced bus A", "bc_rt", 7, 3, 0, 3, [wrong] * 4),
        ("RT-BC of 4 on forced bus B, right on the last", "rt_bc", 8, 4, 1, 3, [wrong] * 3),
    ]
    pattern = {}
    order = []
    for index, (name, kind, rt, words, bus, policy, sequence) in enumerate(cases, start=1):
        answering = rt + 1 if kind == "rt_rt" else rt
        scenario.behave(answering, Behaviour(GOOD, sequence=sequence))
        if kind == "rt_rt":
            scenario.behave(rt, Behaviour(GOOD))
        descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=words, sender=answering)
        descriptor.policy = policy
        descriptor.forced_bus = policy == 3
        if kind in ("rt_bc", "mode_rt_data", "rt_rt"):
            words = [rng.randrange(0x10000) for _ in range(descriptor.words)]
            scenario.fill(descriptor.buffer0, words)
            pattern[index] = words
        scenario.add(index, descriptor)
        dut._log.info(f"descriptor {index}: {name}")
        order.append(index)
    await run(scenario, order, check=False)

    # discarded: a receive buffer that never completed keeps what the host wrote
    for message in scenario.model.messages:
        if message.index in pattern and message.outcome == NO_RESPONSE:
            descriptor = message.descriptor
            seen = await bench.host.read_words(8 * descriptor.buffer0, descriptor.words)
            checker.equal(seen, pattern[message.index], f"descriptor {message.index}: buffer after wrong-bus words")
    logged = Counter(entry.index for entry in scenario.log.entries if entry.code == REGS.EV_WRONG_BUS)
    dut._log.info(f"WRONG_BUS entries by descriptor: {dict(logged)}")
    checker.check()


# busy and message error


@cocotb.test()
async def busy_and_message_error_on_every_transfer_type(dut):
    """Busy and message-error statuses, alone and followed by data words, on every transfer type and both
    RTs of RT-RT, under policies that retry on them, on format errors only, or never."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await corner_setup(dut, "busy_and_message_error_on_every_transfer_type", gap=160)
    settings = scenario.settings
    settings.policies[1] = Policy(1, True, msg_error=True, busy=True)
    settings.policies[2] = Policy(1, False, format=True)
    settings.policies[3] = Policy(0)
    kinds = ("bc_rt", "rt_bc", "mode", "mode_bc_data", "mode_rt_data", "rt_rt sender", "rt_rt receiver",
             "broadcast rt_rt sender")
    faults = [("busy", Reply(kind="busy", response_time=350)),
              ("message error", Reply(kind="msg_error", response_time=610)),
              ("busy and one data word", Reply(kind="busy", trailing_data=1)),
              ("message error and one data word", Reply(kind="msg_error", trailing_data=1)),
              ("busy and every data word", None)]
    cases = []
    for kind in kinds:
        for name, reply in faults:
            if reply is None and kind not in ("rt_bc", "rt_rt sender", "broadcast rt_rt sender"):
                continue
            cases.append((kind, name, reply))

    rounds = [[]]
    used = 0
    for case in cases:
        needed = 2 if case[0].endswith(("rt_rt sender", "rt_rt receiver")) else 1
        if used + needed > 29:
            rounds.append([])
            used = 0
        rounds[-1].append(case)
        used += needed

    for round_number, part in enumerate(rounds):
        if round_number:
            scenario = await next_round(bench, f"busy_and_message_error_on_every_transfer_type_{round_number}",
                                        gap=160)
            scenario.settings.policies = settings.policies
        replies = Replies()
        order = []
        rt = 1
        for index, (kind, name, reply) in enumerate(part, start=1):
            policy = 1 + (index + round_number) % 3
            bus = index & 1
            words = rng.randrange(2, 9)
            if reply is None:
                reply = Reply(kind="busy", trailing_data=words)
            if kind.endswith("rt_rt sender"):
                receiver, sender = (31 if kind.startswith("broadcast") else rt), rt + 1
                replies.add(sender, reply)
                if receiver != 31:
                    replies.add(receiver, GOOD)
                descriptor = make_descriptor(scenario, rng, "rt_rt", receiver, bus, words=words, sender=sender)
            elif kind == "rt_rt receiver":
                replies.add(rt + 1, GOOD)
                replies.add(rt, reply)
                descriptor = make_descriptor(scenario, rng, "rt_rt", rt, bus, words=words, sender=rt + 1)
            elif kind == "mode":
                replies.add(rt, reply)
                descriptor = mode_descriptor(scenario, rt, rng.choice((1, 3, 4, 5, 6, 7, 8)), bus, rng)
            elif kind in ("mode_bc_data", "mode_rt_data"):
                replies.add(rt, reply)
                code = rng.choice((17, 20, 21)) if kind == "mode_bc_data" else rng.choice((16, 19))
                descriptor = mode_descriptor(scenario, rt, code, bus, rng)
            else:
                replies.add(rt, reply)
                descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=words)
            rt += 2 if "rt_rt" in kind else 1
            descriptor.policy = policy
            scenario.add(index, descriptor)
            dut._log.info(f"round {round_number} descriptor {index}: {kind}, {name}, policy {policy}")
            order.append(index)
        replies.apply(scenario, Behaviour, GOOD)
        await run(scenario, order)


# start holds


@cocotb.test()
async def start_held_by_a_status_behind_short_pulses(dut):
    """Three pulses of 24 to 40 clocks, the last one low, run straight into the sync of a status word that no
    attempt asked for, on the bus of a scheduled start and on the other. The sync's first edge reaches the pins
    170 clocks before the start, which must wait until GAP after the word's End."""
    rng = random.Random(cocotb.RANDOM_SEED)
    offset, lead = 6000, 170
    buses = (1, 0, 1, 0)
    bench, scenario = await open_scenario(dut, "start_held_by_a_status_behind_short_pulses", minor_period=16_000,
                                          minor_count=1)
    scenario.behave(5, Behaviour(GOOD))
    scenario.behave(29, Behaviour(MUTE))
    scenario.add(1, plain(scenario, 5, 2))
    scenario.schedule(0, 1, offset)
    await scenario.load()
    await scenario.begin(len(buses))
    unasked = []
    for t0, bus in zip(scenario.ticks, buses):
        onset = t0 + offset - lead
        lengths = [rng.randrange(24, 41) for _ in range(3)]
        bench.pulses(bus, onset, lengths)
        mid = onset + SYNC_HALF
        unasked.append((mid, inject_status(bench, 29, bus, mid), bus))
        dut._log.info(f"frame at {t0}: pulses of {lengths} clocks into a status on bus {'AB'[bus]}")
    await finish(scenario)
    await check_run(scenario, unasked=unasked)
    scenario.checker.check()


# a response that outlasts the longest legal one

# the decoder ends a response this many clocks after its first S, and a
# start that the response held comes in that very cycle at the pins
RESPONSE_LIMIT = 42_272
# a status and 32 data words, from the first edge
LONGEST_RESPONSE = 33 * WORD
DECISION_TIME = 193
PUSH_AFTER_ONSET = 1500
LEVEL_NAMES = {HIGH: "high", LOW: "low"}


class CutResponseModel(HostModel):
    """The frame model with responses that the decoder ends at its length
    limit. Such a response holds a start from its onset until the decoder
    ends it, the start comes in that cycle, and the cut word has no End, so
    it sets no gap."""

    def __init__(self, *args, cut=(), **options):
        super().__init__(*args, **options)
        self.cut = list(cut)

    def next_start(self, earliest, hold=None):
        start, slack = super().next_start(earliest, hold)
        for onset, end in self.cut:
            if onset <= start - INPUT_LATENCY and end > start:
                start, slack = end, 0
        return start, slack


def transmit_status(rt, bus=0, forced=True, policy=0):
    return Descriptor(mode_command(rt, 1, MODE_TRANSMIT_STATUS), preferred_bus=bus, forced_bus=forced,
                      policy=policy)


async def wait_for_ends(scenario, indices, deadline):
    """Poll the result rows until each descriptor has ended once, or until
    chip time `deadline`; returns the descriptors that did not end."""
    bench = scenario.bench
    waiting = set(indices)
    while waiting and bench.now() < deadline:
        await bench.sleep(2000)
        for index in sorted(waiting):
            if end_count(await scenario.host.read_result(index)) != end_count(scenario.first_rows[index]):
                waiting.discard(index)
    return waiting


async def held_line_rounds(dut, name, cases):
    """A scenario for each case, on one bench that is reset between them."""
    bench, scenario = await open_scenario(dut, name)
    for number, case in enumerate(cases):
        if number:
            scenario = await next_scenario(bench, f"{name}_{number}")
        yield bench, scenario, case


async def run_beside_a_stuck_bus_b(bench, scenario, level, clocks, indices):
    """Bus B's line carries a command sync and one data bit, then stays at
    `level` for `clocks`, or to the end of the run when clocks is None.
    `indices` are pushed 1,500 clocks after the sync begins, with frames
    stopped. The run is checked against the model and against the bounds of
    the first start after the sync; returns that start minus S."""
    host = scenario.host
    checker = scenario.checker
    await scenario.load()
    await scenario.program()
    scenario.reader = start_log_reader(bench, scenario.log)
    await host.reg_write(REGS.CTRL, REGS.CTRL_APER_ENABLE)
    served = bench.axi.last_write_time
    onset = bench.now() + 200
    mid = onset + SYNC_HALF
    bench.stuck_after_sync(1, onset, level, clocks)
    try:
        await bench.wait_until(onset + PUSH_AFTER_ONSET)
        pushes = []
        for index in indices:
            await host.reg_write(REGS.APER_PUSH, index)
            pushes.append((bench.axi.last_write_time, index))
        missing = await wait_for_ends(scenario, indices, onset + 200_000)
        checker.expect(not missing, f"descriptors {sorted(missing)} did not end")
        if clocks is None:
            await bench.sleep(4000)
        else:
            await settle(bench)
        await scenario.collect()

        # the model, with the cut response and its one late response entry
        end_counts = {index: end_count(row) for index, row in scenario.first_rows.items()}
        model = CutResponseModel(scenario.settings, scenario.descriptors, scenario.behaviours, end_counts,
                                 cut=[(onset, mid + RESPONSE_LIMIT)])
        model.anchor(start for _, start, _ in bench.starts())
        for time, index in pushes:
            model.push(time, index)
        model.log(REGS.EV_LATE_RESPONSE, 0, 1, 0, 1 << 16, mid + RESPONSE_LIMIT, check_index=False,
                  check_attempt=False, detail_mask=1 << 16, early=RESPONSE_LIMIT)
        model.run_unscheduled(served)
        await verify(scenario, model, late=False)

        # the first start after the sync
        starts = [start for _, start, _ in bench.starts() if start > onset]
        if not checker.expect(starts, "no start after the sync on bus B"):
            return None
        figure = starts[0] - mid
        checker.equal(figure, RESPONSE_LIMIT, "first start minus S")
        checker.expect(starts[0] - onset <= LONGEST_RESPONSE + DECISION_TIME,
                       f"first start {starts[0] - onset} clocks after the sync's first edge, later than the"
                       f" longest legal response and a decision time, {LONGEST_RESPONSE + DECISION_TIME}")
        return figure
    finally:
        if clocks is None:
            bench.rts.junk[1].put(IDLE)


@cocotb.test()
async def start_after_a_response_cut_at_its_length_limit(dut):
    """A command sync and one data bit on bus B, then the line held high or low for 80,000 to 120,000 clocks,
    and a transmit-status mode code forced on bus A pushed 1,500 clocks after the sync begins, frames stopped.
    The decoder ends the response 42,272 clocks after S, and the start on bus A comes in that cycle, before the
    longest legal response and a decision time have passed from the sync's first edge. The message completes."""
    rng = random.Random(cocotb.RANDOM_SEED)
    name = "start_after_a_response_cut_at_its_length_limit"
    cases = [(HIGH, 80_000), (LOW, 80_000), (HIGH, 120_000), (LOW, 120_000),
             (rng.choice((HIGH, LOW)), rng.randrange(80_001, 120_000))]
    errors = []
    figures = []
    async for bench, scenario, (level, clocks) in held_line_rounds(dut, name, cases):
        scenario.behave(5, Behaviour(GOOD))
        scenario.add(0, transmit_status(5))
        figure = await run_beside_a_stuck_bus_b(bench, scenario, level, clocks, [0])
        what = f"bus B {LEVEL_NAMES[level]} for {clocks}"
        dut._log.info(f"{what}: start on bus A at S + {figure}")
        figures.append(figure)
        errors += [f"{what}: {error}" for error in scenario.checker.errors]
    dut._log.info(f"start on bus A minus S of the sync on bus B: {figures}")
    assert not errors, "\n".join(errors)


@cocotb.test()
async def starts_beside_a_transmitter_that_fails_on(dut):
    """The sync and data bit of start_after_a_response_cut_at_its_length_limit on bus B, then the line held high
    or low to the end of the test, as a transmitter that fails on. The first start on bus A comes as there, and
    a second message queued behind it starts GAP after the first one's status, because the decoder ignores the
    held line."""
    name = "starts_beside_a_transmitter_that_fails_on"
    errors = []
    async for bench, scenario, level in held_line_rounds(dut, name, (HIGH, LOW)):
        scenario.behave(5, Behaviour(GOOD))
        scenario.behave(6, Behaviour(Reply(response_time=300)))
        scenario.add(0, transmit_status(5))
        scenario.add(1, transmit_status(6))
        figure = await run_beside_a_stuck_bus_b(bench, scenario, level, None, [0, 1])
        what = f"bus B held {LEVEL_NAMES[level]}"
        dut._log.info(f"{what}: first start on bus A at S + {figure}")
        errors += [f"{what}: {error}" for error in scenario.checker.errors]
    assert not errors, "\n".join(errors)
