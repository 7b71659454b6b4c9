import random

import cocotb

from bus import HIGH, LOW, SYNC_HALF
from model import LOG_LATENCY, NO_RESPONSE, Policy, Settings
from regs import REGS
from rt import Behaviour, Reply
from scenario import Scenario
from test_corners import GOOD, LEVEL_NAMES, held_line_rounds, run_beside_a_stuck_bus_b, transmit_status
from transfers import FRAME, make_descriptor, run, setup

MUTE = Reply(kind="mute")

# GAP and TIMEOUT of each round of the cut word test
CUT_ROUNDS = ((600, 800), (200, 1400), (1000, 2000))


def retry_deviations(scenario):
    """Start of every retry after a timeout, minus D + GAP of the attempt before."""
    model = scenario.model
    seen = scenario.bench.starts()
    expected = [(message, attempt) for message in model.messages for attempt in message.attempts]
    deviations = []
    for (_, start, _), (message, attempt) in zip(seen, expected):
        if attempt.number == 0:
            continue
        before = message.attempts[attempt.number - 1]
        if before.outcome == NO_RESPONSE and before.reference == before.d and before.late_onset is None:
            deviations.append(start - (before.d + scenario.settings.gap))
    return deviations


async def next_round(bench, name):
    await bench.reset()
    await bench.wait_clear()
    bench.new_round()
    return Scenario(bench, Settings(minor_period=FRAME, minor_count=64, demote_n=0), name)


def random_policies(rng):
    policies = []
    for _ in range(8):
        policies.append(Policy(retries=rng.randrange(1, 8), alternate_first=rng.random() < 0.5,
                               no_response=True, format=rng.random() < 0.5))
    return policies


@cocotb.test()
async def alternate_bus_retry_starts_at_timeout_plus_gap(dut):
    """Retries after timeouts over random TIMEOUT, GAP and policies, each within one clock of D + GAP."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "alternate_bus_retry_starts_at_timeout_plus_gap")
    deviations = []
    for round_number in range(3):
        if round_number:
            scenario = await next_round(bench, f"alternate_bus_retry_starts_at_timeout_plus_gap_{round_number}")
        settings = scenario.settings
        settings.gap = rng.randrange(128, 1500)
        settings.timeout = rng.randrange(260, 2600)
        settings.resp_min, settings.resp_max = 0, 4095
        settings.policies = random_policies(rng)
        index = 1
        order = []
        for rt in range(1, 31, 2):
            kind = rng.choice(("bc_rt", "rt_bc", "rt_rt", "mode_rt_data"))
            bus = rng.randrange(2)
            good = Reply(response_time=rng.randrange(210, min(settings.timeout, 700) + 1))
            pattern = rng.choice(("other bus", "silent", "first attempts"))
            if pattern == "other bus":
                behaviour = Behaviour(good, per_bus={bus: MUTE})
            elif pattern == "silent":
                behaviour = Behaviour(MUTE)
            else:
                behaviour = Behaviour(good, sequence=[MUTE] * rng.randrange(1, 4))
            if kind == "rt_rt":
                scenario.behave(rt, Behaviour(good))
                scenario.behave(rt + 1, behaviour)
                descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=rng.randrange(1, 9), sender=rt + 1)
            else:
                scenario.behave(rt, behaviour)
                descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=rng.randrange(1, 9))
            descriptor.policy = rng.randrange(8)
            descriptor.forced_bus = rng.random() < 0.15
            scenario.add(index, descriptor)
            order.append(index)
            index += 1
        await run(scenario, order, check=False)
        deviations += retry_deviations(scenario)
        scenario.checker.check()
    worst = max((abs(d) for d in deviations), default=None)
    dut._log.info(f"retry start deviation: worst {worst} clocks over {len(deviations)} retries")
    assert deviations, "no retry after a timeout was measured"
    assert all(0 <= d <= 1 for d in deviations), f"retry starts off D + GAP by {sorted(set(deviations))}"


@cocotb.test()
async def retry_policies_orders_and_triggers(dut):
    """Each trigger with its bit set and clear, both orders, forced bus and eight attempts."""
    bench, scenario = await setup(dut, "retry_policies_orders_and_triggers", resp_min=0, resp_max=4095)
    rng = random.Random(cocotb.RANDOM_SEED)
    settings = scenario.settings
    settings.policies = [
        Policy(1, True, busy=True),
        Policy(1, True, no_response=True, format=True, msg_error=True),
        Policy(3, False, msg_error=True),
        Policy(2, True, format=True),
        Policy(4, False, no_response=True),
        Policy(2, True, no_response=True),
        Policy(7, True, no_response=True),
        Policy(0, True, no_response=True, format=True, msg_error=True, busy=True),
    ]
    good = Reply(response_time=420)
    cases = [
        ("busy, busy trigger", 0, [Reply(kind="busy")], 0, False),
        ("busy, no busy trigger", 1, [Reply(kind="busy")], 1, False),
        ("message error twice, same bus first", 2, [Reply(kind="msg_error")] * 2, 0, False),
        ("wrong address always, format trigger", 3, [Reply(kind="wrong_address")] * 9, 1, False),
        ("parity error, no format trigger", 0, [Reply(kind="noisy")], 0, False),
        ("silent, same bus first", 4, [MUTE] * 9, 0, False),
        ("silent, forced bus B", 5, [MUTE] * 9, 1, True),
        ("silent on bus A only", 5, [], 0, False),
        ("silent, seven retries", 6, [MUTE] * 9, 1, False),
        ("busy, no retries", 7, [Reply(kind="busy")], 0, False),
        ("late then good", 5, [Reply(response_time=1500)], 0, False),
    ]
    order = []
    for index, (name, policy, sequence, bus, forced) in enumerate(cases, start=1):
        rt = index
        per_bus = {0: MUTE} if name == "silent on bus A only" else None
        scenario.behave(rt, Behaviour(good, per_bus=per_bus, sequence=sequence))
        descriptor = make_descriptor(scenario, rng, rng.choice(("bc_rt", "rt_bc")), rt, bus, words=4)
        descriptor.policy = policy
        descriptor.forced_bus = forced
        scenario.add(index, descriptor)
        dut._log.info(f"descriptor {index}: {name}")
        order.append(index)
    await run(scenario, order)


@cocotb.test()
async def noise_on_failed_bus_leaves_retry_at_timeout_plus_gap(dut):
    """A burst with no sync on the failed bus, starting more than one decision time before D + GAP and
    running across it, does not move the retry on the other bus."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "noise_on_failed_bus_leaves_retry_at_timeout_plus_gap", gap=300)
    scenario.settings.policies[1] = Policy(1, True, no_response=True)
    order = []
    for index in range(1, 7):
        bus = index & 1
        scenario.behave(index, Behaviour(Reply(response_time=400), per_bus={bus: MUTE}))
        descriptor = make_descriptor(scenario, rng, "bc_rt", index, bus, words=rng.randrange(1, 5))
        descriptor.policy = 1
        scenario.add(index, descriptor)
        order.append(index)

    async def noise(scenario):
        settings = scenario.settings
        for index in order:
            descriptor = scenario.descriptors[index]
            d = scenario.target(index) + 1280 * (descriptor.sent() - 1) + 1248 + settings.timeout
            lead = 200 + 40 * index
            bench.noise(descriptor.preferred_bus, d + settings.gap - lead, lead + 600)

    scenario = await run(scenario, order, check=False, during=noise)
    deviations = retry_deviations(scenario)
    dut._log.info(f"retry start deviation with noise: worst {max(deviations, default=None)} clocks"
                  f" over {len(deviations)} retries")
    scenario.checker.expect(len(deviations) == len(order), f"{len(deviations)} retries measured")
    scenario.checker.check()


@cocotb.test()
async def late_response_onsets_swept_around_retry_start(dut):
    """Late responses whose first edge reaches the pins from 12 clocks before to 12 after D + GAP."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "late_response_onsets_swept_around_retry_start", gap=200, timeout=600,
                                  resp_min=0, resp_max=4095)
    scenario.settings.policies[1] = Policy(1, True, no_response=True)
    order = []
    for index, shift in enumerate((-12, -8, -7, -6, -5, -4, -2, 0, 2, 6, 12), start=1):
        bus = index & 1
        late = Reply(response_time=600 + 200 + 96 + shift)
        scenario.behave(index, Behaviour(Reply(response_time=400), sequence=[late]))
        descriptor = make_descriptor(scenario, rng, "bc_rt", index, bus, words=2)
        descriptor.policy = 1
        scenario.add(index, descriptor)
        order.append(index)
    await run(scenario, order)


@cocotb.test()
async def status_sync_on_the_timeout_cycle(dut):
    """A status whose mid-sync is one clock before, on and one clock after D."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "status_sync_on_the_timeout_cycle", timeout=700, resp_min=0, resp_max=4095)
    order = []
    for index, response in enumerate((699, 700, 701, 700, 701, 699), start=1):
        scenario.behave(index, Behaviour(Reply(response_time=response)))
        scenario.add(index, make_descriptor(scenario, rng, ("bc_rt", "rt_bc")[index & 1], index, index & 1, words=3))
        order.append(index)
    await run(scenario, order)


@cocotb.test()
async def no_response_end_tagged_alike_for_every_timeout(dut):
    """Silent RTs under TIMEOUT from 0 to 4095: every END_FAILED tag lies the same distance after D, because
    the no-response decision is made at D + 82 whatever TIMEOUT is."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "no_response_end_tagged_alike_for_every_timeout")
    distances = {}
    errors = []
    for round_number, timeout in enumerate((0, 1, 2, 31, 32, 896, 4095)):
        if round_number:
            scenario = await next_round(bench, f"no_response_end_tagged_alike_for_every_timeout_{timeout}")
        scenario.settings.timeout = timeout
        scenario.settings.resp_min, scenario.settings.resp_max = 0, 4095
        order = []
        for index, kind in enumerate(("bc_rt", "rt_bc", "mode", "rt_rt"), start=1):
            rt = 2 * index
            scenario.behave(rt, Behaviour(MUTE))
            scenario.behave(rt + 1, Behaviour(MUTE))
            scenario.add(index, make_descriptor(scenario, rng, kind, rt, index & 1, words=3, sender=rt + 1))
            order.append(index)
        await run(scenario, order, check=False)

        ends = {entry.index: entry for entry in scenario.log.entries if entry.code == REGS.EV_END_FAILED}
        for message in scenario.model.messages:
            if message.outcome != NO_RESPONSE:
                continue
            if message.index not in ends:
                scenario.checker.errors.append(f"TIMEOUT {timeout}: no END_FAILED for descriptor {message.index}")
                continue
            distance = ends[message.index].tag - message.attempts[-1].d
            distances.setdefault(distance, []).append((timeout, message.index))
            scenario.checker.expect(82 <= distance <= 82 + LOG_LATENCY,
                                    f"TIMEOUT {timeout}: descriptor {message.index} END_FAILED at D + {distance}")
        errors += scenario.checker.errors

    dut._log.info(f"END_FAILED tag minus D: {dict((d, len(cases)) for d, cases in distances.items())}")
    if len(distances) != 1:
        errors.append(f"END_FAILED tag minus D differs with TIMEOUT: {distances}")
    assert not errors, "\n".join(errors)



async def short_timeout_retries(dut, name, cases):
    """Run the (kind, transmitting RT's reply) cases with a silent addressed RT under TIMEOUT from 0 to 33,
    on both retry orders; returns the mismatches, each retry's start against the model first."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, name)
    errors = []
    measured = 0
    for round_number, timeout in enumerate((0, 1, 2, 16, 31, 32, 33)):
        if round_number:
            scenario = await next_round(bench, f"{name}_{timeout}")
        settings = scenario.settings
        settings.timeout = timeout
        settings.resp_min, settings.resp_max = 0, 4095
        settings.policies[1] = Policy(2, False, no_response=True)
        settings.policies[2] = Policy(2, True, no_response=True)
        order = []
        for policy in (1, 2):
            for kind, sender in cases:
                index = len(order) + 1
                rt = 2 * index
                scenario.behave(rt, Behaviour(MUTE))
                scenario.behave(rt + 1, Behaviour(sender))
                descriptor = make_descriptor(scenario, rng, kind, rt, index & 1, words=3, sender=rt + 1)
                descriptor.policy = policy
                scenario.add(index, descriptor)
                order.append(index)
        await run(scenario, order, check=False)

        # every retry against the model
        seen = scenario.bench.starts()
        expected = [(message, attempt) for message in scenario.model.messages for attempt in message.attempts]
        if len(seen) != len(expected):
            errors.append(f"TIMEOUT {timeout}: {len(seen)} transmissions, model has {len(expected)}")
        offsets = {}
        for (bus, start, _), (message, attempt) in zip(seen, expected):
            if attempt.number == 0:
                continue
            before = message.attempts[attempt.number - 1]
            measured += 1
            offsets.setdefault(start - before.d - settings.gap, []).append(message.index)
            what = f"TIMEOUT {timeout}: descriptor {message.index} retry {attempt.number}"
            if bus != attempt.bus:
                errors.append(f"{what} on bus {'AB'[bus]}, expected {'AB'[attempt.bus]}")
            if not attempt.start <= start <= attempt.start + attempt.slack:
                errors.append(f"{what} starts at {start}, expected {attempt.start} to"
                              f" {attempt.start + attempt.slack} (D {before.d}, gap reference {before.reference},"
                              f" hold end {before.late_end}, GAP {settings.gap})")
        dut._log.info(f"TIMEOUT {timeout}: retry start minus D + GAP: "
                      f"{dict((offset, len(indices)) for offset, indices in sorted(offsets.items()))}")
        errors += [f"TIMEOUT {timeout}: {error}" for error in scenario.checker.errors]

    if not measured:
        errors.append("no retry was measured")
    return errors


@cocotb.test()
async def retry_after_silence_starts_at_gap_release_for_short_timeouts(dut):
    """Retries after silent RTs under TIMEOUT from 0 to 33 on both retry orders. Below 32, D comes before the
    end of the request, so every retry starts within one clock of that end plus GAP."""
    errors = await short_timeout_retries(dut, "retry_after_silence_starts_at_gap_release_for_short_timeouts",
                                         [("bc_rt", MUTE), ("rt_bc", MUTE), ("mode", MUTE), ("rt_rt", MUTE)])
    assert not errors, "\n".join(errors)


@cocotb.test()
async def retry_after_late_sender_and_silent_receiver_for_short_timeouts(dut):
    """RT-RT whose transmitting RT always answers past D and whose receiving RT is silent, under TIMEOUT from
    0 to 33. The receiving RT's window from P2 has its D before the end of the last received word, so every
    retry starts within one clock of that end plus GAP."""
    errors = await short_timeout_retries(dut, "retry_after_late_sender_and_silent_receiver_for_short_timeouts",
                                         [("rt_rt", Reply(response_time=200))])
    assert not errors, "\n".join(errors)


def cut_reply(rng, bits, word=0):
    """A reply whose word `word` stops `bits` bits after its sync, the status
    sync beginning 300 to 500 clocks after P."""
    return Reply(kind="noisy", corruption="cut", corrupt_word=word, cut_bits=bits,
                 response_time=SYNC_HALF + rng.randrange(300, 501))


def clocks_after_idle(bench):
    """(start, clocks since the receive pins last went idle after a response)
    of every start that follows a response."""
    own = {item.start_ps for monitor in bench.pins for item in monitor.transmissions}
    ends = sorted(bench.timebase.cycle(item.end_ps + bench.xcvr_delay_ps) for monitor in bench.lines
                  for item in monitor.transmissions if item.start_ps not in own)
    found = []
    for _, start, _ in bench.starts():
        before = [end for end in ends if end <= start]
        if before:
            found.append((start, start - before[-1]))
    return found


@cocotb.test()
async def gap_after_a_response_cut_short(dut):
    """RT-BC of 4 whose status, or last data word, stops 0 to 16 bits after its sync, retried under the
    no-response and format triggers, and a message waiting behind one that is not retried. Every start comes
    GAP after the cut word's End, S + 1184, and never less than GAP after the receive pins go idle."""
    rng = random.Random(cocotb.RANDOM_SEED)
    name = "gap_after_a_response_cut_short"
    bench, scenario = await setup(dut, name)
    errors = []
    data_bits = rng.sample(range(17), 2 * len(CUT_ROUNDS))
    for round_number, (gap, timeout) in enumerate(CUT_ROUNDS):
        if round_number:
            scenario = await next_round(bench, f"{name}_{gap}")
        settings = scenario.settings
        settings.gap, settings.timeout = gap, timeout
        settings.policies[0] = Policy(1, round_number == 1, no_response=True, format=True)
        good = Reply(response_time=rng.randrange(300, 600))

        # a message with no retry and one waiting behind it, then the retried ones
        leader, follower = 1, 2
        bus = round_number & 1
        scenario.behave(leader, Behaviour(good, sequence=[cut_reply(rng, rng.randrange(17), (0, 4)[bus])]))
        scenario.add(leader, make_descriptor(scenario, rng, "rt_bc", leader, bus, words=4))
        scenario.descriptors[leader].policy = 1
        scenario.behave(follower, Behaviour(good))
        scenario.add(follower, make_descriptor(scenario, rng, "bc_rt", follower, 1 - bus, words=2))
        cases = [(bits, 0) for bits in range(round_number, 17, len(CUT_ROUNDS))]
        cases += [(bits, 4) for bits in data_bits[2 * round_number:2 * round_number + 2]]
        order = [leader, follower]
        for index, (bits, word) in enumerate(cases, start=3):
            scenario.behave(index, Behaviour(good, sequence=[cut_reply(rng, bits, word)]))
            scenario.add(index, make_descriptor(scenario, rng, "rt_bc", index, index & 1, words=4))
            order.append(index)
            dut._log.info(f"GAP {gap}: descriptor {index}, word {word} cut {bits} bits after its sync")

        def behind(scenario):
            entries = scenario.lists[0]
            entries[1] = (follower, entries[0][1] + 1)

        await run(scenario, order, check=False, spare=1000, arrange=behind)
        distances = clocks_after_idle(bench)
        dut._log.info(f"GAP {gap}: clocks from idle receive pins to each start {[d for _, d in distances]}")
        for start, distance in distances:
            scenario.checker.expect(distance >= gap, f"start at {start} {distance} clocks after the receive pins"
                                                     f" went idle")
        errors += [f"GAP {gap}: {error}" for error in scenario.checker.errors]
    assert not errors, "\n".join(errors)


@cocotb.test()
async def retry_on_bus_a_after_a_response_cut_on_bus_b(dut):
    """A command sync and one data bit on bus B, then the line held high or low for 100,000 clocks, and a
    transmit-status mode code preferring bus B, not forced, with one retry on the alternate bus, pushed 1,500
    clocks after the sync begins, frames stopped. The first attempt starts on bus B once the decoder has ended
    the response, goes unanswered on the held line, and the retry on bus A starts within one clock of D + GAP
    and completes."""
    name = "retry_on_bus_a_after_a_response_cut_on_bus_b"
    errors = []
    async for bench, scenario, level in held_line_rounds(dut, name, (HIGH, LOW)):
        scenario.settings.policies[1] = Policy(1, True, no_response=True)
        scenario.behave(5, Behaviour(GOOD, per_bus={1: MUTE}))
        scenario.add(0, transmit_status(5, bus=1, forced=False, policy=1))
        figure = await run_beside_a_stuck_bus_b(bench, scenario, level, 100_000, [0])
        buses = [bus for bus, _, _ in bench.starts()]
        scenario.checker.equal(buses, [1, 0], "buses of the attempts")
        deviations = retry_deviations(scenario)
        scenario.checker.expect(len(deviations) == 1 and all(0 <= d <= 1 for d in deviations),
                                f"retry start minus D + GAP: {deviations}")
        what = f"bus B {LEVEL_NAMES[level]}"
        dut._log.info(f"{what}: first attempt on bus B at S + {figure}, retry minus D + GAP {deviations}")
        errors += [f"{what}: {error}" for error in scenario.checker.errors]
    assert not errors, "\n".join(errors)
