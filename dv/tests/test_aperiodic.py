from dataclasses import replace
from itertools import cycle

import cocotb

from axi import OKAY, SLVERR
from bench import start_log_reader
from bus import SYNC_HALF, WORD
from frames import (END_CODES, begin_ticks, check_end_order, check_frame_status, check_on_time, check_run, end_count,
                    finish, good_rts, inject_status, line_idle, next_scenario, open_scenario, plain, predict, rng_for,
                    settle, span, start_deviations, verify)
from model import DESC_ERROR, FIT_TIMEOUT, LOG_LATENCY, NEVER_FITS, SKIPPED, Descriptor, Policy, decode_result
from model_frames import ARM_SLACK, FIT_LEAD
from monitors import read_counters, schedule_entries
from regs import REGS
from rt import MODE_TRANSMIT_STATUS, Behaviour, Reply, mode_command
from transfers import make_descriptor

MUTE = Reply(kind="mute")
RESPONSE = 500
FIRST_OFFSET = 2000
PUSH_AT = 300

# the end of a one-word BC-RT started at FIRST_OFFSET, with its RT answering
# RESPONSE clocks after mid-parity
FIRST_END = FIRST_OFFSET + 2 * 1280 - 32 + RESPONSE + 1184

FIT_KINDS = (("bc_rt", False), ("rt_bc", False), ("rt_rt", False), ("mode", False), ("mode_bc_data", False),
             ("mode_rt_data", False), ("bc_rt", True), ("rt_rt", True), ("mode", True), ("mode_bc_data", True))


def aperiodic_descriptor(scenario, rng, kind, broadcast, rt, words=None):
    words = words or rng.randrange(1, 7)
    receiver = 31 if broadcast else rt
    sender = rt + 1 if kind == "rt_rt" else None
    descriptor = make_descriptor(scenario, rng, kind, receiver, rng.randrange(2), words=words, sender=sender)
    if broadcast and kind == "mode":
        descriptor.command1 = mode_command(31, 0, 1)
    return descriptor


def schedule_pushes(scenario, pushes):
    """APER_PUSH writes at (frame, frame time, index); returns the write times."""
    bench = scenario.bench
    times = []

    async def run():
        for frame, offset, index in pushes:
            await bench.wait_until(scenario.ticks[frame] + offset)
            await scenario.host.reg_write(REGS.APER_PUSH, index)
            times.append((bench.axi.last_write_time, index))

    return cocotb.start_soon(run()), times


async def fit_cases(dut, name, gap, cases, timeout=900, policies=None, during=None):
    """One minor frame per case: a BC-RT at FIRST_OFFSET, an aperiodic head
    pushed before it ends, and a fixed BC-RT at the end of the head's
    worst case plus GAP plus the case's margin."""
    rng = rng_for(hash(name) & 0xFFFF)
    bench, scenario = await open_scenario(dut, name, minor_period=64_000, minor_count=len(cases), gap=gap,
                                          timeout=timeout)
    settings = scenario.settings
    if policies:
        settings.policies[1:1 + len(policies)] = policies
    good_rts(scenario, rng, 300, 700)
    scenario.behave(2, Behaviour(Reply(response_time=RESPONSE)))
    scenario.add(1, plain(scenario, 2, 1))
    scenario.add(2, plain(scenario, 3, 1, bus=1))
    fixed_length = span(scenario, scenario.descriptors[2])
    pushes = []
    limits = []
    for frame, (kind, broadcast, margin, policy) in enumerate(cases):
        index = 10 + frame
        descriptor = aperiodic_descriptor(scenario, rng, kind, broadcast, 4 + 2 * (frame % 12))
        descriptor.policy = policy
        scenario.add(index, descriptor)
        limit = FIRST_END + gap + span(scenario, descriptor) + gap + margin
        limits.append(limit + fixed_length + 2 * gap + span(scenario, descriptor))
        scenario.schedule(frame, 1, FIRST_OFFSET)
        scenario.schedule(frame, 2, limit)
        pushes.append((frame, PUSH_AT, index))
    settings.minor_period = max(limits) + 2000
    await scenario.load()
    await scenario.begin(len(cases), aperiodic=True)
    pusher, times = schedule_pushes(scenario, pushes)
    changes = []
    if during is not None:
        changes = await during(scenario)
    await pusher
    await finish(scenario)
    model = await check_run(scenario, pushes=times, changes=changes)
    checker = scenario.checker
    accepted = []
    for frame, (kind, broadcast, margin, _) in enumerate(cases):
        index = 10 + frame
        fixed = scenario.ticks[frame] + scenario.lists[frame][1][1]
        runs = [message for message in model.messages if message.index == index and message.attempts]
        before = bool(runs) and runs[0].attempts[0].start < fixed
        checker.equal(before, margin >= 0, f"model: {kind}{' broadcast' if broadcast else ''} margin {margin}"
                                           f" runs before the fixed start")
        seen = [start for _, start, item in bench.starts()
                if item.words and item.words[0].data == scenario.descriptors[index].command1
                and scenario.ticks[frame] <= start < fixed]
        checker.equal(bool(seen), margin >= 0, f"{kind}{' broadcast' if broadcast else ''} margin {margin}:"
                                               f" started before the fixed start")
        if seen:
            accepted.append(margin)
    dut._log.info(f"heads run before the fixed start at margins {sorted(accepted)}")
    deviations = start_deviations(scenario)
    worst = max(abs(deviation) for deviation in deviations)
    dut._log.info(f"fixed start deviation with aperiodic traffic: worst {worst} clocks over {len(deviations)}")
    checker.expect(worst <= 1, f"a fixed start was {worst} clocks off T0 + offset")
    checker.check()


@cocotb.test()
async def every_transfer_type_fitted_exactly_before_a_fixed_start(dut):
    """Each transfer type, broadcasts included, fitted with no clock to spare before a fixed start, and the
    same one clock too long, which must wait until after it."""
    cases = []
    for number, (kind, broadcast) in enumerate(FIT_KINDS):
        policy = 1 + number % 2
        cases += [(kind, broadcast, 0, policy), (kind, broadcast, -1, policy)]
    await fit_cases(dut, "every_transfer_type_fitted_exactly", 400, cases,
                    policies=[Policy(2, True, no_response=True), Policy(0)])


@cocotb.test()
async def fit_boundary_swept(dut):
    """One BC-RT head against fixed starts from two clocks of spare to 64 clocks short."""
    cases = [("bc_rt", False, margin, 0) for margin in (2, 1, 0, -1, -2, -3, -4, -6, -8, -16, -32, -64)]
    await fit_cases(dut, "fit_boundary_swept", 400, cases)


@cocotb.test()
async def large_gap_fitted_exactly(dut):
    """GAP 4000, counted before the aperiodic message and again before the fixed start."""
    cases = [("bc_rt", False, 0, 0), ("bc_rt", False, -1, 0), ("rt_rt", False, 0, 0), ("rt_rt", False, -1, 0),
             ("bc_rt", True, 0, 0), ("bc_rt", True, -1, 0)]
    await fit_cases(dut, "large_gap_fitted_exactly", 4000, cases)


@cocotb.test()
async def policy_raised_after_the_head_is_captured(dut):
    """A head fitted exactly with no retries; its policy is raised to three retries after capture and its RT is
    mute. The head runs once from its snapshot and the fixed start keeps its time."""
    rt = 4

    async def raise_retries(scenario):
        bench = scenario.bench
        await bench.wait_until(scenario.ticks[0] + FIRST_OFFSET + 500)
        new = replace(scenario.settings, policies=[replace(policy) for policy in scenario.settings.policies])
        new.policies[1] = Policy(3, True, no_response=True)
        await scenario.host.reg_write(REGS.policy(1), new.policies[1].register())
        return [(bench.axi.last_write_time, new)]

    async def mute_first(scenario):
        scenario.behave(rt, Behaviour(MUTE))
        return await raise_retries(scenario)

    await fit_cases(dut, "policy_raised_after_the_head_is_captured", 300, [("bc_rt", False, 0, 1)],
                    policies=[Policy(0, True, no_response=True)], during=mute_first)


async def waiting_queue(dut, name, **settings):
    """ENABLE set with START_TIME far ahead, so that the queue waits."""
    rng = rng_for(hash(name) & 0xFFFF)
    bench, scenario = await open_scenario(dut, name, **settings)
    good_rts(scenario, rng)
    for index in range(1, 21):
        scenario.add(index, plain(scenario, index % 30 + 1, 1 + index % 4, bus=index & 1))
    await scenario.load()
    await scenario.program(start_time=bench.now() + (1 << 40))
    await bench.enable(aperiodic=True)
    return bench, scenario


async def results(host, indices):
    return {index: decode_result(await host.read_result(index)) for index in indices}


def ends(before, after, index):
    return (after[index]["end_count"] - before[index]["end_count"]) & 0xFF


async def push_all(host, indices):
    for index in indices:
        await host.reg_write(REGS.APER_PUSH, index)


@cocotb.test()
async def flush_ends_every_queued_entry(dut):
    """FLUSH ends the entries queued before it as skipped; an entry pushed after it stays queued and runs once
    the queue is served."""
    bench, scenario = await waiting_queue(dut, "flush_ends_every_queued_entry")
    host = scenario.host
    checker = scenario.checker
    before = await results(host, range(1, 8))
    await push_all(host, range(1, 6))
    checker.equal(await host.reg_read(REGS.APER_STATUS), 5, "APER_STATUS after five pushes")
    await host.reg_write(REGS.COMMAND, REGS.COMMAND_FLUSH)
    await push_all(host, (6, 7))
    checker.equal(await host.reg_read(REGS.APER_STATUS), 2, "APER_STATUS after the flush and two pushes")
    await bench.sleep(2000)
    after = await results(host, range(1, 8))
    for index in range(1, 8):
        checker.equal(ends(before, after, index), int(index <= 5), f"descriptor {index}: ends after the flush")
        if index <= 5:
            checker.equal(after[index]["outcome"], SKIPPED, f"descriptor {index}: outcome")
            checker.equal(after[index]["attempts"], 0, f"descriptor {index}: attempts")
    counters = await read_counters(host)
    checker.equal(counters["skipped"], 5, "CNT_SKIPPED")
    checker.expect(not bench.starts(), "a flushed entry reached the bus")
    await bench.enable(aperiodic=True, on=False)
    await bench.sleep(2000)
    await settle(bench)
    after = await results(host, range(1, 8))
    for index in range(1, 8):
        checker.equal(ends(before, after, index), 1, f"descriptor {index}: ends in all once the queue is served")
    for index in (6, 7):
        checker.equal(after[index]["outcome"], 0, f"descriptor {index}: outcome once served")
    commands = {scenario.descriptors[index].command1: index for index in range(1, 8)}
    ran = [commands.get(item.words[0].data) for _, _, item in bench.starts() if item.words]
    checker.equal(ran, [6, 7], "descriptors that reached the bus once the queue is served")
    checker.equal(await host.reg_read(REGS.APER_STATUS), 0, "APER_STATUS at the end")
    checker.check()


@cocotb.test()
async def push_to_a_full_queue_is_refused(dut):
    """Sixteen pushes fill the queue; the seventeenth answers SLVERR and changes nothing."""
    bench, scenario = await waiting_queue(dut, "push_to_a_full_queue_is_refused")
    host = scenario.host
    checker = scenario.checker
    before = await results(host, range(1, 18))
    await push_all(host, range(1, 17))
    checker.equal(await host.reg_read(REGS.APER_STATUS), 16, "APER_STATUS when full")
    await host.reg_write(REGS.APER_PUSH, 17, expect=2)
    checker.equal(await host.reg_read(REGS.APER_STATUS), 16, "APER_STATUS after the refused push")
    await host.reg_write(REGS.COMMAND, REGS.COMMAND_FLUSH)
    await bench.sleep(2000)
    after = await results(host, range(1, 18))
    for index in range(1, 18):
        checker.equal(ends(before, after, index), int(index <= 16), f"descriptor {index}: ends after the flush")
    checker.equal((await read_counters(host))["skipped"], 16, "CNT_SKIPPED")
    checker.equal(await host.reg_read(REGS.APER_STATUS), 0, "APER_STATUS after the flush")
    checker.check()


@cocotb.test()
async def unscheduled_operation(dut):
    """ENABLE 0 and APER_ENABLE 1: every transfer type runs as soon as it can, each one GAP after the one
    before; with APER_ENABLE 0 the queue holds."""
    rng = rng_for(21)
    bench, scenario = await open_scenario(dut, "unscheduled_operation", gap=300)
    good_rts(scenario, rng)
    order = []
    for number, (kind, broadcast) in enumerate(FIT_KINDS):
        index = 1 + number
        scenario.add(index, aperiodic_descriptor(scenario, rng, kind, broadcast, 4 + 2 * number))
        order.append(index)
    await scenario.load()
    await scenario.program()
    scenario.reader = start_log_reader(bench, scenario.log)
    host = scenario.host
    await host.reg_write(REGS.CTRL, 0)
    for index in order[:2]:
        await host.reg_write(REGS.APER_PUSH, index)
    await bench.sleep(20_000)
    scenario.checker.expect(not bench.starts(), "the queue ran with APER_ENABLE 0")
    scenario.checker.equal(await host.reg_read(REGS.APER_STATUS), 2, "APER_STATUS with APER_ENABLE 0")
    await host.reg_write(REGS.CTRL, REGS.CTRL_APER_ENABLE)
    served = bench.axi.last_write_time
    pushes = [(served, index) for index in order[:2]]
    for index in order[2:]:
        await host.reg_write(REGS.APER_PUSH, index)
        pushes.append((bench.axi.last_write_time, index))
    scenario.ticks = []
    scenario.frames = 0
    await bench.sleep(20_000)
    await settle(bench)
    await scenario.collect()
    model = predict(scenario)
    for time, index in pushes:
        model.push(time, index)
    model.run_unscheduled(served)
    await verify(scenario, model, late=False)
    scenario.checker.check()


@cocotb.test()
async def hold_withdraws_an_armed_aperiodic_message(dut):
    """A response nobody asked for arrives just before an armed aperiodic message starts and holds it until it no
    longer fits: it goes back to the head with no end, the fixed start keeps its time, and it runs later."""
    rng = rng_for(22)
    gap = 400
    bench, scenario = await open_scenario(dut, "hold_withdraws_an_armed_aperiodic_message", minor_period=60_000,
                                          minor_count=1, gap=gap)
    good_rts(scenario, rng)
    scenario.behave(2, Behaviour(Reply(response_time=RESPONSE)))
    scenario.behave(29, Behaviour(MUTE))
    scenario.add(1, plain(scenario, 2, 1))
    scenario.add(2, plain(scenario, 3, 1, bus=1))
    scenario.add(3, plain(scenario, 5, 4))
    limit = FIRST_END + gap + span(scenario, scenario.descriptors[3]) + gap + 300
    scenario.schedule(0, 1, FIRST_OFFSET)
    scenario.schedule(0, 2, limit)
    await scenario.load()
    await scenario.begin(1, aperiodic=True)
    await bench.wait_until(scenario.ticks[0] + PUSH_AT)
    await scenario.host.reg_write(REGS.APER_PUSH, 3)
    pushed = bench.axi.last_write_time
    armed = scenario.ticks[0] + FIRST_END + gap
    mid = armed - 20
    word = inject_status(bench, 29, 0, mid)
    await finish(scenario)
    model = await check_run(scenario, pushes=[(pushed, 3)], unasked=[(mid, word, 0)])
    checker = scenario.checker
    checker.equal([index for index, _ in model.withdrawn], [3], "model: withdrawals")
    fixed = scenario.ticks[0] + limit
    seen = [start for _, start, item in bench.starts()
            if item.words and item.words[0].data == scenario.descriptors[3].command1]
    checker.expect(len(seen) == 1 and seen[0] > fixed, f"aperiodic starts {seen}, fixed start at {fixed}")
    checker.check()


@cocotb.test()
async def flush_swept_across_a_hold_that_returns_the_head(dut):
    """The hold of hold_withdraws_an_armed_aperiodic_message once a frame, with an entry queued behind the head, and
    one flush a frame. The flush comes before the hold, within it, one clock later a frame across the cycle in which
    the held head stops fitting and is returned to the queue, and after that. A flush while the head is accepted
    spares it: it returns to the head, runs after the fixed start and the entry behind it ends as skipped after it.
    A flush once the head is back in the queue ends both as skipped. The outcome changes once along the sweep."""
    rng = rng_for(36)
    gap = 400
    head, behind = 3, 4
    bench, scenario = await open_scenario(dut, "flush_swept_across_a_hold_that_returns_the_head",
                                          minor_period=40_000, minor_count=1, gap=gap)
    good_rts(scenario, rng)
    scenario.behave(2, Behaviour(Reply(response_time=RESPONSE)))
    scenario.behave(29, Behaviour(MUTE))
    scenario.add(1, plain(scenario, 2, 1, log_success=True))
    scenario.add(2, plain(scenario, 3, 1, bus=1, log_success=True))
    scenario.add(head, plain(scenario, 5, 4, log_success=True))
    scenario.add(behind, plain(scenario, 6, 2, log_success=True))
    length = span(scenario, scenario.descriptors[head])
    limit = FIRST_END + gap + length + gap + 300
    scenario.schedule(0, 1, FIRST_OFFSET)
    scenario.schedule(0, 2, limit)

    # frame times: the unasked status word's sync starts SYNC_HALF before its
    # mid-sync, and the held head last fits FIT_LEAD + length + GAP before the
    # fixed start
    mid = FIRST_END + gap - 20
    onset = mid - SYNC_HALF
    last_fit = limit - length - gap - FIT_LEAD
    flush_at = [onset - 100, onset, onset + 100, last_fit - 100] + list(range(last_fit - 8, last_fit + 41)) \
        + [last_fit + 200, onset + WORD + 100]
    await scenario.load()
    await scenario.begin(len(flush_at), aperiodic=True)

    host = scenario.host
    pushed, unasked, flushes, statuses = [], [], [], []
    for frame, at in enumerate(flush_at):
        t0 = scenario.ticks[frame]
        await bench.wait_until(t0 + PUSH_AT)
        for index in (head, behind):
            await host.reg_write(REGS.APER_PUSH, index)
            pushed.append((bench.axi.last_write_time, index))
        lag = pushed[-2][0] - (t0 + PUSH_AT)
        unasked.append((t0 + mid, inject_status(bench, 29, 0, t0 + mid), 0))
        await bench.wait_until(t0 + at - lag)
        await host.reg_write(REGS.COMMAND, REGS.COMMAND_FLUSH)
        flushes.append(bench.axi.last_write_time)
        statuses.append((bench.now(), await host.reg_read(REGS.APER_STATUS)))
    await finish(scenario)
    await scenario.collect()

    checker = scenario.checker
    checker.equal([time - t0 for time, t0 in zip(flushes, scenario.ticks)], flush_at, "flush frame times")
    command = scenario.descriptors[head].command1
    outcomes = []
    for t0 in scenario.ticks:
        outcomes.append(any(item.words and item.words[0].data == command and t0 <= start < t0 + 40_000
                            for _, start, item in bench.starts()))
    model = predict(scenario)
    for time, index in pushed:
        model.push(time, index)
    for time, word, bus in unasked:
        model.unasked_response(time, word, bus)
    for time, spared in zip(flushes, outcomes):
        model.flush(time, spared)
    model.run_schedule(scenario.lists, scenario.ticks, scenario.frames)

    spared_at = [at - last_fit for at, spared in zip(flush_at, outcomes) if spared]
    open_at = [time - t0 - last_fit for (time, decided), t0 in zip(model.flush_results, scenario.ticks)
               if decided is None]
    dut._log.info(f"flushes from the held head's last fit: {[at - last_fit for at in flush_at]}; the head was"
                  f" spared at {spared_at}, and the model left {open_at} open")
    checker.equal([index for index, _ in model.withdrawn], [head] * len(flush_at), "model: withdrawals")
    checker.equal(outcomes, sorted(outcomes, reverse=True), "the head spared by every flush up to one, by none after")
    checker.expect(True in outcomes and False in outcomes, "the sweep did not cross the head's return")
    for (time, value), spared in zip(statuses, outcomes):
        checker.equal(value, int(spared), f"APER_STATUS at {time}, after the flush")
        checker.equal(value, model.queue_length(time), f"model: APER_STATUS at {time}")
    check_end_order(checker, model, scenario.log.entries)
    await verify(scenario, model)
    checker.check()


def never_fits_settings():
    """GAP 200 and TIMEOUT 1079 make a 27-word RT-BC one clock longer than a
    12-word RT-BC with one retry; MINOR_PERIOD sits between them."""
    gap, timeout = 200, 1079
    longer = 1280 * 29 + timeout
    return dict(gap=gap, timeout=timeout, resp_max=1000, minor_period=longer + gap - 1)


@cocotb.test()
async def oversized_head_ahead_of_a_normal_entry(dut):
    """A head whose worst case plus GAP is one clock over MINOR_PERIOD fails as NEVER_FITS when it is captured,
    after the only entry of the frame, and the entry behind it fits in the rest of the frame and runs there, ahead
    of the next frame's entry, which is already captured."""
    rng = rng_for(23)
    bench, scenario = await open_scenario(dut, "oversized_head_ahead_of_a_normal_entry", minor_count=2,
                                          **never_fits_settings())
    good_rts(scenario, rng, 300, 700)
    scenario.add(1, plain(scenario, 2, 1))
    scenario.add(2, plain(scenario, 3, 1, bus=1))
    scenario.add(3, make_descriptor(scenario, rng, "rt_bc", 6, 0, words=27))
    scenario.add(4, plain(scenario, 7, 2))
    settings = scenario.settings
    assert span(scenario, scenario.descriptors[3]) + settings.gap == settings.minor_period + 1
    scenario.schedule(0, 1, 1000)
    scenario.schedule(1, 2, 1000)
    await scenario.load()
    await scenario.begin(3, aperiodic=True)
    pusher, times = schedule_pushes(scenario, [(0, 8000, 3), (0, 8000, 4)])
    await pusher
    await finish(scenario)
    model = await check_run(scenario, pushes=times)
    checker = scenario.checker
    checker.equal([m.index for m in model.of_outcome(NEVER_FITS)], [3], "model: NEVER_FITS ends")
    checker.check()


def dense_schedule(scenario, rng):
    """Three fixed entries in each of three minor frames, a head exactly as
    long as MINOR_PERIOD less GAP (4), one too long for every gap (5) and a
    mode code (6) to queue behind them."""
    good_rts(scenario, rng, 300, 700)
    scenario.settings.policies[1] = Policy(1, True, no_response=True)
    for index, rt in ((1, 2), (2, 3), (3, 8)):
        scenario.add(index, plain(scenario, rt, 1, bus=index & 1))
    scenario.add(4, make_descriptor(scenario, rng, "rt_bc", 6, 0, words=12))
    scenario.descriptors[4].policy = 1
    scenario.add(5, make_descriptor(scenario, rng, "rt_bc", 7, 1, words=12))
    scenario.add(6, make_descriptor(scenario, rng, "mode", 9, 0))
    for minor in range(3):
        for index, offset in ((1, 0), (2, 13_000), (3, 26_000)):
            scenario.schedule(minor, index, offset)


@cocotb.test()
async def head_that_fits_no_gap_times_out(dut):
    """A head exactly as long as MINOR_PERIOD less GAP, and one too long for every gap of a dense schedule,
    each end as FIT_TIMEOUT after MINOR_COUNT ticks, recorded once the entry armed before that tick has ended;
    the entry behind them then runs."""
    rng = rng_for(24)
    bench, scenario = await open_scenario(dut, "head_that_fits_no_gap_times_out", minor_count=3,
                                          **never_fits_settings())
    dense_schedule(scenario, rng)
    settings = scenario.settings
    assert span(scenario, scenario.descriptors[4]) + settings.gap == settings.minor_period
    frames = 8
    await scenario.load()
    await scenario.begin(frames, aperiodic=True)
    pusher, times = schedule_pushes(scenario, [(0, 6000, 4), (0, 6000, 5), (0, 6000, 6)])
    await pusher
    await finish(scenario)
    model = await check_run(scenario, pushes=times)
    checker = scenario.checker
    timeouts = model.of_outcome(FIT_TIMEOUT)
    checker.equal([(m.index, m.cause) for m in timeouts], [(4, scenario.ticks[3]), (5, scenario.ticks[6])],
                  "model: FIT_TIMEOUT decided at the third tick after each capture")
    checker.check()


# heads after the last entry of a frame

# a mode code without data takes at most 3456 clocks at TIMEOUT 896, so in a
# frame of 12000 clocks a head fits when checked by frame time 8416, and
# ahead of an entry at offset 4000 when checked by 416
SHORT_PERIOD = 12_000


async def heads_beside_the_next_frames_entry(dut, name, seed, lists, pushes, frames, places):
    """Mode codes without data over short frames: `lists` holds (index,
    offset) for each minor frame and `pushes` (frame, frame time, index) for
    the heads. Each head must start in the frame and before the frame time
    that `places` gives it, every fixed entry within a clock of its offset,
    and APER_STATUS 2000 clocks after each push must match the model."""
    rng = rng_for(seed)
    bench, scenario = await open_scenario(dut, name, minor_period=SHORT_PERIOD, minor_count=len(lists), gap=128,
                                          timeout=896)
    good_rts(scenario, rng)
    indices = sorted({index for entries in lists for index, _ in entries} | {index for _, _, index in pushes})
    for index in indices:
        scenario.add(index, make_descriptor(scenario, rng, "mode", 1 + index, index & 1))
    for minor, entries in enumerate(lists):
        for index, offset in entries:
            scenario.schedule(minor, index, offset)
    await scenario.load()
    await scenario.begin(frames, aperiodic=True)

    times, statuses = [], []
    for frame, offset, index in pushes:
        await bench.wait_until(scenario.ticks[frame] + offset)
        await scenario.host.reg_write(REGS.APER_PUSH, index)
        times.append((bench.axi.last_write_time, index))
        await bench.wait_until(times[-1][0] + 2000)
        statuses.append((bench.now(), await scenario.host.reg_read(REGS.APER_STATUS)))
    await finish(scenario)
    model = await check_run(scenario, pushes=times)

    checker = scenario.checker
    for time, value in statuses:
        checker.equal(value, model.queue_length(time), f"APER_STATUS at {time}")
    check_end_order(checker, model, scenario.log.entries)
    for index, (frame, before) in places.items():
        command1 = scenario.descriptors[index].command1
        seen = [start - scenario.ticks[frame] for _, start, item in bench.starts()
                if item.words and item.words[0].data == command1]
        checker.expect(len(seen) == 1 and 0 <= seen[0] < before,
                       f"head {index}: starts at {seen} from T0 of frame {frame}, expected one before {before}")
    deviations = start_deviations(scenario)
    worst = max(abs(deviation) for deviation in deviations)
    checker.expect(worst <= 1, f"a fixed start was {worst} clocks off T0 + offset")
    checker.check()


@cocotb.test()
async def head_fits_after_the_last_entry_of_the_frame(dut):
    """MINOR_COUNT 1 and one fixed mode code at offset 1000; a mode code pushed at frame time 5000, once the fixed
    one has ended, fits before MINOR_PERIOD and must start in the same frame, although the next frame's entry is
    already captured."""
    await heads_beside_the_next_frames_entry(
        dut, "head_fits_after_the_last_entry_of_the_frame", 25, [[(1, 1000)]], [(0, 5000, 2)], 2,
        {2: (0, SHORT_PERIOD)})


@cocotb.test()
async def heads_fit_while_the_next_frames_entry_waits(dut):
    """MINOR_COUNT 2 with one fixed mode code in each frame, at 1000 and 4000. Head 2 fits after frame 0's entry,
    head 4, pushed late in frame 0, fits only before frame 1's entry at 4000, and head 5 fits after frame 1's entry
    while frame 2's waits; each starts there and every fixed entry keeps its offset."""
    await heads_beside_the_next_frames_entry(
        dut, "heads_fit_while_the_next_frames_entry_waits", 26, [[(1, 1000)], [(3, 4000)]],
        [(0, 5000, 2), (0, 9500, 4), (1, 8000, 5)], 3, {2: (0, SHORT_PERIOD), 4: (1, 4000), 5: (1, SHORT_PERIOD)})


def engine_held(model, time):
    return any(accepted <= time < end for accepted, end in model.engine_busy)


@cocotb.test()
async def heads_fit_before_frame_zeros_only_entry(dut):
    """Frame 0's only entry is a BC-RT at offset 20000. A head queued while frames wait for the first tick and one
    pushed at frame time 300 both fit ahead of it: the first starts right after the tick, the second at its gap
    release after the first, and the fixed entry still starts within a clock of its offset. Neither the retry
    engine nor STATUS.MESSAGE is held by the fixed entry before it is accepted."""
    rng = rng_for(27)
    period, offset, lead = 26_000, 20_000, 3000
    bench, scenario = await open_scenario(dut, "heads_fit_before_frame_zeros_only_entry", minor_period=period,
                                          minor_count=1, gap=200, timeout=900)
    good_rts(scenario, rng)
    scenario.add(1, plain(scenario, 30, 1, log_success=True))
    scenario.add(2, plain(scenario, 5, 2, log_success=True))
    scenario.add(3, plain(scenario, 6, 3, bus=1, log_success=True))
    scenario.schedule(0, 1, offset)
    await scenario.load()
    await scenario.begin(2, lead, aperiodic=True)
    host = scenario.host
    checker = scenario.checker
    t0 = scenario.ticks[0]

    # before the first tick
    await host.reg_write(REGS.APER_PUSH, 2)
    times = [(bench.axi.last_write_time, 2)]
    await bench.wait_until(t0 - 500)
    waiting = (bench.now(), await host.reg_read(REGS.STATUS))
    checker.equal(await host.reg_read(REGS.FRAME_STATUS), 0, "FRAME_STATUS before the first tick")
    checker.equal(await host.reg_read(REGS.APER_STATUS), 1, "APER_STATUS before the first tick")

    # frame 0, the second head pushed while the first runs
    await bench.wait_until(t0 + 300)
    await host.reg_write(REGS.APER_PUSH, 3)
    times.append((bench.axi.last_write_time, 3))
    await bench.wait_until(t0 + 15_000)
    idle = (bench.now(), await host.reg_read(REGS.STATUS))
    await check_frame_status(scenario, t0, 0, "frame 0")
    await bench.wait_until(scenario.ticks[1] + 2000)
    await check_frame_status(scenario, scenario.ticks[1], 0, "frame 1")
    await finish(scenario)
    model = await check_run(scenario, pushes=times)

    check_end_order(checker, model, scenario.log.entries)
    checker.equal(bus_order(scenario), [2, 3, 1, 1], "descriptors on the bus in order")
    for time, status in (waiting, idle):
        checker.equal(bool(status & REGS.STATUS_MESSAGE), engine_held(model, time), f"STATUS.MESSAGE at {time}")
        checker.expect(not status & REGS.STATUS_MESSAGE, f"STATUS.MESSAGE set at {time} with no message accepted")
    starts = {index: [start for _, start, item in bench.starts()
                      if item.words and item.words[0].data == scenario.descriptors[index].command1]
              for index in (2, 3)}
    if checker.expect(all(len(seen) == 1 for seen in starts.values()), f"head starts {starts}"):
        first, second = starts[2][0], starts[3][0]
        checker.expect(t0 <= first <= t0 + ARM_SLACK, f"first head started at {first - t0} from T0")
        release = line_idle(bench, second) + scenario.settings.gap
        checker.expect(0 <= second - release <= 1, f"second head started {second - release:+d} from its gap release")
    deviations = start_deviations(scenario)
    checker.equal(len(deviations), 2, "fixed starts")
    checker.expect(max(map(abs, deviations)) <= 1, f"fixed starts {deviations} off T0 + offset")
    checker.check()


# ends and heads beside an entry accepted early

# clocks from the start of a host write to its answer, with no read pending
WRITE_CLOCKS = 2
TICK_LEADS = tuple(range(68, 6, -2))
EARLY_PERIOD = 20_000


def row_ends(scenario, index):
    return (end_count(scenario.last_rows[index]) - end_count(scenario.first_rows[index])) & 0xFF


async def end_just_before_each_tick(dut, name, seed, flush):
    """MINOR_COUNT 1 and one BC-RT at offset 0, which is accepted as soon as the previous frame's instance has
    ended. In frame k an aperiodic end is caused TICK_LEADS[k] clocks before the next tick, which comes on time:
    a push of a head that can never fit, or a flush of a head pushed 1000 clocks before the tick, too late to
    fit. E + 64 <= L fails until that tick, so the end record must follow the next frame's entry, which must
    start at T0 within a clock with no LATE_START."""
    rng = rng_for(seed)
    bench, scenario = await open_scenario(dut, name, minor_period=EARLY_PERIOD, minor_count=1, gap=200, timeout=900)
    good_rts(scenario, rng)
    entry, head = 1, 2
    scenario.add(entry, plain(scenario, 3, 1, log_success=True))
    if flush:
        scenario.add(head, plain(scenario, 4, 1, bus=1))
    else:
        scenario.add(head, make_descriptor(scenario, rng, "rt_bc", 4, 0, words=32))
        assert span(scenario, scenario.descriptors[head]) + scenario.settings.gap > EARLY_PERIOD
    scenario.schedule(0, entry, 0)
    await scenario.load()
    first = bench.now() + 3000
    frames = len(TICK_LEADS) + 2
    await begin_ticks(scenario, [first + k * EARLY_PERIOD for k in range(frames)], aperiodic=True, reader=False)
    ticks = scenario.ticks
    host = scenario.host
    checker = scenario.checker

    # the log is read only once the frames are over, because a read in
    # progress delays a write's answer past its clock
    scenario.reader = start_log_reader(bench, scenario.log, period=EARLY_PERIOD * (frames + 2))
    for frame, lead in enumerate(TICK_LEADS):
        tick = ticks[frame + 1]
        if flush:
            await bench.wait_until(tick - 1000)
            await host.reg_write(REGS.APER_PUSH, head)
        await bench.wait_until(tick - lead - WRITE_CLOCKS)
        if flush:
            await host.reg_write(REGS.COMMAND, REGS.COMMAND_FLUSH)
        else:
            await host.reg_write(REGS.APER_PUSH, head)
        checker.equal(tick - bench.axi.last_write_time, lead, f"frame {frame}: clocks from the write to the tick")
    await finish(scenario)
    await scenario.collect()

    deviations = start_deviations(scenario)
    checker.equal(len(deviations), len(ticks), "entry starts")
    checker.expect(max(map(abs, deviations)) <= 1, f"entry starts {deviations} off T0")
    late = [item.detail for item in scenario.log.entries if item.code == REGS.EV_LATE_START]
    checker.equal(late, [], "LATE_START records")
    checker.equal(scenario.counters["late"], 0, "CNT_LATE")
    checker.equal(bus_order(scenario), [entry] * len(ticks), "descriptors on the bus")

    outcome, code = (SKIPPED, REGS.EV_END_SKIPPED) if flush else (NEVER_FITS, REGS.EV_END_FAILED)
    records = [(item.index, item.code) for item in scenario.log.entries if item.code in END_CODES]
    expected = [(entry, REGS.EV_END_COMPLETED)] + [(entry, REGS.EV_END_COMPLETED), (head, code)] * len(TICK_LEADS)
    expected += [(entry, REGS.EV_END_COMPLETED)]
    checker.equal(records, expected, "end records in order")
    completions = [item.tag for item in scenario.log.entries
                   if item.code == REGS.EV_END_COMPLETED and item.index == entry]
    heads = [item for item in scenario.log.entries if item.code == code and item.index == head]
    for frame, (lead, item) in enumerate(zip(TICK_LEADS, heads)):
        what = f"end of the head {lead} clocks before tick {frame + 1}"
        checker.equal(item.detail & 0xF, outcome, f"{what}: outcome")
        if frame + 1 < len(completions):
            after = item.tag - completions[frame + 1]
            checker.expect(0 <= after <= LOG_LATENCY,
                           f"{what}: recorded {after} clocks after the next frame's entry ended")
    counted = "skipped" if flush else "failed"
    checker.equal(scenario.counters[counted], len(TICK_LEADS), f"CNT_{counted.upper()}")
    checker.equal(row_ends(scenario, head), len(TICK_LEADS), "head ends")
    checker.equal(decode_result(scenario.last_rows[head])["outcome"], outcome, "head outcome")
    dut._log.info(f"entry starts from T0 {deviations}; head ends after the next entry's end "
                  f"{[item.tag - tag for item, tag in zip(heads, completions[1:])]}")
    checker.check()


@cocotb.test()
async def never_fits_heads_pushed_just_before_each_tick(dut):
    """A head that can never fit pushed 68 to 8 clocks before an on-time tick, one clock position per frame: the
    entry at offset 0 of the next frame starts at T0 every time, and each NEVER_FITS end follows it."""
    await end_just_before_each_tick(dut, "never_fits_heads_pushed_just_before_each_tick", 36, flush=False)


@cocotb.test()
async def heads_flushed_just_before_each_tick(dut):
    """A head that does not fit flushed 68 to 8 clocks before an on-time tick, one clock position per frame: the
    entry at offset 0 of the next frame starts at T0 every time, and each SKIPPED end follows it."""
    await end_just_before_each_tick(dut, "heads_flushed_just_before_each_tick", 37, flush=True)


YIELD_INDICES = (1, 2, 3)


async def yield_scenario(dut, name):
    """MINOR_COUNT 1 with descriptor 1 at offset 40, with a descriptor error,
    descriptor 2 at 20, out of order, and descriptor 3 for the head."""
    rng = rng_for(38)
    bench, scenario = await open_scenario(dut, name, minor_period=EARLY_PERIOD, minor_count=1, gap=200, timeout=900)
    good_rts(scenario, rng)
    broken, waiting, head = YIELD_INDICES
    scenario.add(broken, plain(scenario, 5, 4))
    scenario.descriptors[broken].buffer0 = REGS.DATA_ROW_BASE - 1
    scenario.add(waiting, plain(scenario, 6, 1, log_success=True))
    scenario.add(head, plain(scenario, 7, 1, bus=1, log_success=True))
    scenario.schedule(0, broken, 40)
    scenario.schedule(0, waiting, 20)
    await scenario.load()
    return bench, scenario


@cocotb.test()
async def out_of_order_entry_logged_once_when_it_yields(dut):
    """MINOR_COUNT 1 with descriptor 1 at offset 40, with a descriptor error, and descriptor 2 at 20, out of
    order. Once a frame's descriptor 2 has ended, the next frame's descriptor 1 is accepted and ends as
    DESC_ERROR, and that frame's descriptor 2 is accepted and waits in the retry engine. A short head pushed at
    frame time 8000 takes its place, so descriptor 2 is accepted a second time. Each instance of descriptor 2
    must log exactly one OUT_OF_ORDER record and start once in its own frame."""
    frames = 4
    bench, scenario = await yield_scenario(dut, "out_of_order_entry_logged_once_when_it_yields")
    broken, waiting, head = YIELD_INDICES
    first = bench.now() + 3000
    await begin_ticks(scenario, [first + k * EARLY_PERIOD for k in range(frames)], aperiodic=True)
    ticks = scenario.ticks
    host = scenario.host
    checker = scenario.checker

    waits = []
    for frame in range(frames - 1):
        await bench.wait_until(ticks[frame] + 7000)
        waits.append(await host.reg_read(REGS.STATUS) & REGS.STATUS_MESSAGE)
        await bench.wait_until(ticks[frame] + 8000)
        await host.reg_write(REGS.APER_PUSH, head)
    await finish(scenario)
    await scenario.collect()

    checker.expect(all(waits), f"STATUS.MESSAGE at frame time 7000 {waits}: the next instance was not accepted")
    records = [item for item in scenario.log.entries if item.code == REGS.EV_OUT_OF_ORDER]
    bounds = [0] + ticks + [1 << 64]
    counts = [sum(1 for item in records if low <= item.tag < high) for low, high in zip(bounds, bounds[1:])]
    checker.equal(counts, [1] * (frames + 1), "OUT_OF_ORDER records before, between and after the ticks")
    checker.equal({(item.index, item.detail) for item in records}, {(waiting, 20)}, "OUT_OF_ORDER index and offset")
    commands = {scenario.descriptors[index].command1: index for index in (waiting, head)}
    for frame, tick in enumerate(ticks):
        following = ticks[frame + 1] if frame + 1 < frames else tick + EARLY_PERIOD
        seen = [commands.get(item.words[0].data) for _, start, item in bench.starts()
                if tick <= start < following and item.words]
        checker.equal(seen, [waiting, head] if frame < frames - 1 else [waiting], f"frame {frame}: starts")
    checker.equal(row_ends(scenario, broken), frames + 1, "descriptor errors")
    checker.equal(decode_result(scenario.last_rows[broken])["outcome"], DESC_ERROR, "descriptor 1 outcome")
    checker.equal(row_ends(scenario, waiting), frames, "descriptor 2 ends")
    checker.check()


# ENABLE cleared around an out-of-order entry that yields

YIELD_PUSH = 8000
YIELD_RESTART = 17_000


async def yield_cleared(dut, name, trials):
    """The scenario of yield_scenario with the head pushed at YIELD_PUSH in
    every frame. The first frame runs whole and gives
    the frame time of the head's end record. In each later frame ENABLE is
    cleared at (anchor, clocks): "frame" from T0, before the push, "push"
    from the push's answer and "end" from that end record; then START_TIME
    is set to the next sync and ENABLE set again at YIELD_RESTART. Returns
    the scenario and (T0, clear, head end) of each trial."""
    bench, scenario = await yield_scenario(dut, name)
    _, waiting, head = YIELD_INDICES
    first = bench.now() + 3000
    await begin_ticks(scenario, [first + k * EARLY_PERIOD for k in range(len(trials) + 2)], aperiodic=True)
    ticks = scenario.ticks
    host = scenario.host

    await bench.wait_until(ticks[0] + YIELD_PUSH)
    await host.reg_write(REGS.APER_PUSH, head)
    await bench.wait_until(ticks[0] + YIELD_RESTART)
    head_end = [entry.tag for entry in await scenario.log.drain() if entry.index == head][-1] - ticks[0]

    clears = []
    for (anchor, clocks), t0, following in zip(trials, ticks[1:], ticks[2:]):
        cleared = None
        if anchor == "frame":
            await bench.wait_until(t0 + clocks - WRITE_CLOCKS)
            cleared = await bench.enable(aperiodic=True, on=False)
        await bench.wait_until(t0 + YIELD_PUSH)
        await host.reg_write(REGS.APER_PUSH, head)
        if cleared is None:
            base = bench.axi.last_write_time if anchor == "push" else t0 + head_end
            await bench.wait_until(base + clocks - WRITE_CLOCKS)
            cleared = await bench.enable(aperiodic=True, on=False)
        await bench.wait_until(t0 + YIELD_RESTART)
        await host.reg_write(REGS.START_TIME_LO, (following - 1) & 0xFFFFFFFF)
        await host.reg_write(REGS.START_TIME_HI, (following - 1) >> 32)
        await bench.enable(aperiodic=True)
        clears.append(cleared)
    await finish(scenario)
    await scenario.collect()

    # each trial from its ENABLE to the next
    checker = scenario.checker
    command = scenario.descriptors[waiting].command1
    seen = []
    for (anchor, clocks), t0, following, cleared in zip(trials, ticks[1:], ticks[2:], clears):
        what = f"ENABLE cleared at {anchor} {clocks:+d}"
        low, high = t0 - EARLY_PERIOD + YIELD_RESTART, following - EARLY_PERIOD + YIELD_RESTART
        records = [entry for entry in scenario.log.entries if low <= entry.tag < high]
        ordered = [entry.tag for entry in records if entry.code == REGS.EV_OUT_OF_ORDER and t0 <= entry.tag <= cleared]
        checker.equal(len(ordered), 1, f"{what}: OUT_OF_ORDER records of the next instance before the clear")
        late = [(REGS.event_name(entry.code), entry.index) for entry in records
                if entry.tag > cleared and entry.index != head]
        checker.equal(late, [], f"{what}: records after the clear")
        ends = [entry.tag for entry in records if entry.index == head and entry.code == REGS.EV_END_COMPLETED]
        checker.equal(len(ends), 1, f"{what}: head ends")
        starts = [start - t0 for _, start, item in bench.starts()
                  if t0 <= start < high and item.words and item.words[0].data == command]
        checker.expect(len(starts) == 1 and starts[0] <= 1, f"{what}: descriptor 2 started at T0 + {starts}")
        seen.append((t0, cleared, ends[0] if ends else None))
    return scenario, seen


@cocotb.test()
async def enable_clear_swept_across_the_yield_of_an_out_of_order_entry(dut):
    """ENABLE cleared while the next frame's out-of-order entry waits accepted, while it is withdrawn for the head,
    while the head is offered and runs, and once the entry is accepted again: it never starts or ends, logs one
    OUT_OF_ORDER record, and the head ends once."""
    trials = [("frame", 5000)] + [("push", clocks) for clocks in range(9, 20)] + [("push", 300), ("end", 40)]
    scenario, _ = await yield_cleared(dut, "enable_clear_swept_across_the_yield_of_an_out_of_order_entry", trials)
    scenario.checker.check()


@cocotb.test()
async def enable_clear_swept_across_the_offer_after_a_yield(dut):
    """ENABLE cleared from 1 clock before to 8 after the head's end record, while the out-of-order entry that
    yielded to the head is offered again and waits for the retry engine: the entry never starts or ends and
    logs no second OUT_OF_ORDER record."""
    trials = [("end", clocks) for clocks in range(-1, 9)]
    scenario, seen = await yield_cleared(dut, "enable_clear_swept_across_the_offer_after_a_yield", trials)
    reached = {cleared - end for _, cleared, end in seen if end is not None}
    scenario.checker.expect(set(range(1, 7)) <= reached, f"clears after the head's end record {sorted(reached)}")
    scenario.checker.check()


# flushes that free the queue's places

LONG_OFFSET = 2000
LONG_WORDS = 32
QUEUE_AT = 6000
ARMED_LEAD = 12_000
FLUSH = ("flush",)
RETRIES = 1000
STATUS = ("status",)


def pushes(indices):
    return [("push", index) for index in indices]


def retries(indices):
    return [("retry", index) for index in indices]


def queue_descriptor(scenario, index):
    """A BC-RT of one to four words; the pair of RT and word count differs for
    every index below 116, so each entry shows on the bus by its command."""
    return plain(scenario, 1 + index % 29, 1 + index % 4, bus=index & 1, log_success=True)


async def queue_steps(scenario, steps):
    """Pushes, pushes repeated until taken, flushes, APER_STATUS reads, an
    ENABLE clear and waits for a frame time, one after the other; returns
    (kind, time, index, response or value) of each."""
    host = scenario.host
    axi = scenario.bench.axi
    seen = []
    for step in steps:
        if step[0] == "push":
            response = await host.reg_write(REGS.APER_PUSH, step[1], expect=None)
            seen.append(("push", axi.last_write_time, step[1], response))
        elif step[0] == "retry":
            for _ in range(RETRIES):
                response = await host.reg_write(REGS.APER_PUSH, step[1], expect=None)
                seen.append(("push", axi.last_write_time, step[1], response))
                if response == OKAY:
                    break
        elif step[0] == "flush":
            await host.reg_write(REGS.COMMAND, REGS.COMMAND_FLUSH)
            seen.append(("flush", axi.last_write_time, None, None))
        elif step[0] == "stop":
            await host.reg_write(REGS.CTRL, REGS.CTRL_APER_ENABLE)
            seen.append(("stop", axi.last_write_time, None, None))
        elif step[0] == "wait":
            await scenario.bench.wait_until(scenario.ticks[0] + step[1])
            seen.append(("wait", scenario.bench.now(), None, None))
        else:
            value = await host.reg_read(REGS.APER_STATUS)
            seen.append(("status", scenario.bench.now(), None, value))
    return seen


def feed(model, seen):
    for kind, time, index, value in seen:
        if kind == "push":
            model.push(time, index, taken=value == OKAY)
        elif kind == "flush":
            model.flush(time)


def check_queue(checker, model, seen):
    """Push responses and APER_STATUS against the model."""
    taken = {time: result for time, _, result in model.push_results}
    for kind, time, index, value in seen:
        if kind == "push":
            if not checker.expect(time in taken, f"model: push of {index} at {time} never delivered"):
                continue
            if taken[time] is None:
                checker.expect(value in (OKAY, SLVERR), f"push of {index} at {time}: response {value}")
            else:
                checker.equal(value, OKAY if taken[time] else SLVERR, f"push of {index} at {time}: response")
        elif kind == "status":
            checker.equal(value, model.queue_length(time), f"APER_STATUS at {time}")


def bus_order(scenario):
    commands = {descriptor.command1: index for index, descriptor in scenario.descriptors.items()}
    return [commands.get(item.words[0].data) for _, _, item in scenario.bench.starts() if item.words]


def end_records(entries):
    """(index, code) of every end record in the log, in order."""
    return [(entry.index, entry.code) for entry in entries if entry.code in END_CODES]


async def flush_in_frame(dut, name, steps, fixed_offset=LONG_OFFSET, fixed_words=LONG_WORDS, queue_at=QUEUE_AT,
                         frames=1, during=None, setup=None, minor_period=200_000, lead=3000):
    """Minor frames that each hold one fixed BC-RT to RT 30, and the queue
    steps from frame time `queue_at` of the first on; every step before the
    first wait must be answered before the first fixed message has left the
    engine. `during` runs beside the steps from the first tick on, and
    `setup` adds descriptors of its own before the queue's."""
    rng = rng_for(31)
    bench, scenario = await open_scenario(dut, name, minor_period=minor_period, minor_count=frames)
    good_rts(scenario, rng)
    scenario.add(1, plain(scenario, 30, fixed_words, log_success=True))
    if setup:
        setup(scenario, rng)
    for index in sorted({step[1] for step in steps if step[0] == "push"} - set(scenario.descriptors)):
        scenario.add(index, queue_descriptor(scenario, index))
    for minor in range(frames):
        scenario.schedule(minor, 1, fixed_offset)
    await scenario.load()
    await scenario.begin(frames, lead, aperiodic=True)
    beside = cocotb.start_soon(during(scenario)) if during else None
    await bench.wait_until(scenario.ticks[0] + queue_at)
    seen = await queue_steps(scenario, steps)
    if beside:
        await beside
    await finish(scenario)
    await scenario.collect()
    model = predict(scenario)
    feed(model, seen)
    stop = next((time for kind, time, _, _ in seen if kind == "stop"), None)
    model.run_schedule(scenario.lists, scenario.ticks, scenario.frames, stop=stop)
    checker = scenario.checker
    fixed = [message for message in model.messages if message.index == 1]
    waits = [number for number, item in enumerate(seen) if item[0] == "wait"]
    last = seen[waits[0] - 1 if waits else -1][1]
    if checker.expect(len(fixed) == frames and fixed[0].attempts, "model: the fixed message runs once a frame"):
        checker.expect(last < fixed[0].end, f"the queue steps ended at {last}, after the fixed message ended at"
                                            f" {fixed[0].end}")
    return scenario, model, seen


async def judge(scenario, model, seen, **options):
    """The queue and the end order against the model, then the whole run."""
    checker = scenario.checker
    check_queue(checker, model, seen)
    check_end_order(checker, model, scenario.log.entries)
    await verify(scenario, model, **options)
    checker.check()


async def predict_stopped(scenario, seen, served):
    """Quiet buses, then the run with frames stopped predicted from the
    queue steps, the queue being served from `served` on."""
    await settle(scenario.bench)
    scenario.ticks = []
    scenario.frames = 0
    await scenario.collect()
    model = predict(scenario)
    feed(model, seen)
    model.run_unscheduled(served)
    return model


def responses(seen):
    return [value for kind, _, _, value in seen if kind == "push"]


def statuses(seen):
    return [value for kind, _, _, value in seen if kind == "status"]


def check_flushed_and_new(scenario, flushed, new, fixed=1, later=0):
    """Each flushed push ends once as skipped with no attempt, then each new
    push runs once, in push order, after the `fixed` fixed messages and
    before `later` more."""
    checker = scenario.checker
    entries = scenario.log.entries
    skipped = [index for index, code in end_records(entries) if code == REGS.EV_END_SKIPPED]
    completed = [index for index, code in end_records(entries) if code == REGS.EV_END_COMPLETED]
    order = [1] * fixed + list(new) + [1] * later
    checker.equal(skipped, list(flushed), "END_SKIPPED records in order")
    checker.equal(completed, order, "END_COMPLETED records in order")
    checker.equal(bus_order(scenario), order, "descriptors on the bus in order")
    counts = {}
    for index in list(flushed) + list(new):
        counts[index] = counts.get(index, 0) + 1
    for index, count in sorted(counts.items()):
        before = decode_result(scenario.first_rows[index])
        after = decode_result(scenario.last_rows[index])
        checker.equal((after["end_count"] - before["end_count"]) & 0xFF, count, f"descriptor {index}: ends")
        checker.equal(after["outcome"], 0 if index in new else SKIPPED, f"descriptor {index}: last outcome")
    counters = scenario.counters
    checker.equal(counters["skipped"], len(flushed), "CNT_SKIPPED")
    checker.equal(counters["completed"], fixed + len(new) + later, "CNT_COMPLETED")


@cocotb.test()
async def flush_of_a_full_queue_during_a_long_message_frees_every_place(dut):
    """Sixteen entries fill the queue while a 32-word BC-RT runs; a flush frees every place at once, so sixteen
    pushes at once are all answered OKAY. The flushed entries end once each as skipped after the long message,
    and the new ones run in order after them."""
    flushed, new = range(10, 26), range(40, 56)
    scenario, model, seen = await flush_in_frame(
        dut, "flush_of_a_full_queue_during_a_long_message", pushes(flushed) + [STATUS, FLUSH, STATUS]
        + pushes(new) + [STATUS])
    checker = scenario.checker
    checker.equal(responses(seen), [OKAY] * 32, "push responses")
    checker.equal(statuses(seen), [16, 0, 16], "APER_STATUS when full, after the flush and after the pushes")
    check_flushed_and_new(scenario, flushed, new)
    await judge(scenario, model, seen)


@cocotb.test()
async def flushed_ends_pass_while_the_host_reads_the_ram(dut):
    """The full-queue flush during a 32-word BC-RT with host RAM reads back to back from frame time 43000 to
    49000, across the end of the long message, while the flushed ends pass the retry engine: the ends and the
    new entries keep their order, and the first new entry starts within the model's allowance."""
    flushed, new = range(10, 26), range(40, 56)

    async def read_ram(scenario):
        bench = scenario.bench
        await bench.wait_until(scenario.ticks[0] + 43_000)
        while bench.now() < scenario.ticks[0] + 49_000:
            await scenario.host.read32(0x2000)

    scenario, model, seen = await flush_in_frame(
        dut, "flushed_ends_pass_while_the_host_reads_the_ram", pushes(flushed) + [FLUSH] + pushes(new),
        during=read_ram)
    scenario.checker.equal(responses(seen), [OKAY] * 32, "push responses")
    check_flushed_and_new(scenario, flushed, new)
    await judge(scenario, model, seen)


@cocotb.test()
async def flush_of_a_partly_full_queue_frees_every_place(dut):
    """Five entries queued and flushed during a 32-word BC-RT; sixteen pushes are taken and a seventeenth
    answers SLVERR."""
    flushed, new = range(10, 15), range(40, 56)
    scenario, model, seen = await flush_in_frame(
        dut, "flush_of_a_partly_full_queue", pushes(flushed) + [STATUS, FLUSH, STATUS] + pushes(new)
        + [STATUS] + pushes([60]) + [STATUS])
    checker = scenario.checker
    checker.equal(responses(seen), [OKAY] * 21 + [SLVERR], "push responses")
    checker.equal(statuses(seen), [5, 0, 16, 16], "APER_STATUS")
    check_flushed_and_new(scenario, flushed, new)
    await judge(scenario, model, seen)


@cocotb.test()
async def flush_with_a_fixed_entry_armed_frees_every_place(dut):
    """Frames wait for their first tick and a one-word fixed BC-RT at offset 40 is accepted ahead of it when a full
    queue is flushed with nothing on the bus; sixteen pushes are taken, the flushed ends follow the fixed message
    and the new entries run after them in order."""
    flushed, new = range(10, 26), range(40, 56)
    scenario, model, seen = await flush_in_frame(
        dut, "flush_with_a_fixed_entry_armed", pushes(flushed) + [STATUS, FLUSH, STATUS] + pushes(new)
        + [STATUS], fixed_offset=40, fixed_words=1, queue_at=-ARMED_LEAD + 1000, lead=ARMED_LEAD)
    checker = scenario.checker
    checker.equal(responses(seen), [OKAY] * 32, "push responses")
    checker.equal(statuses(seen), [16, 0, 16], "APER_STATUS")
    starts = scenario.bench.starts()
    checker.expect(starts and starts[0][1] >= scenario.ticks[0] + 40 and seen[-1][1] < scenario.ticks[0],
                   "the queue steps must end before the first tick, with nothing on the bus")
    check_flushed_and_new(scenario, flushed, new)
    await judge(scenario, model, seen)


@cocotb.test()
async def pushes_after_a_flush_reuse_the_flushed_indices(dut):
    """The sixteen pushes after the flush name the sixteen flushed descriptors again: each descriptor ends once
    as skipped and then once as completed, in queue order."""
    indices = range(10, 26)
    scenario, model, seen = await flush_in_frame(
        dut, "pushes_after_a_flush_reuse_the_flushed_indices", pushes(indices) + [FLUSH] + pushes(indices)
        + [STATUS])
    checker = scenario.checker
    checker.equal(responses(seen), [OKAY] * 32, "push responses")
    checker.equal(statuses(seen), [16], "APER_STATUS after the pushes")
    check_flushed_and_new(scenario, indices, indices)
    checker.equal([code for _, code in end_records(scenario.log.entries)],
                  [REGS.EV_END_COMPLETED] + [REGS.EV_END_SKIPPED] * 16 + [REGS.EV_END_COMPLETED] * 16,
                  "end record codes in order")
    await judge(scenario, model, seen)


@cocotb.test()
async def second_flush_right_after_the_first(dut):
    """A full queue flushed twice back to back during a 32-word BC-RT, then refilled: every push is taken, the
    flushed set ends once as skipped and the new set runs."""
    flushed, new = range(10, 26), range(40, 56)
    scenario, model, seen = await flush_in_frame(
        dut, "second_flush_right_after_the_first", pushes(flushed) + [FLUSH, FLUSH, STATUS] + pushes(new)
        + [STATUS])
    checker = scenario.checker
    checker.equal(responses(seen), [OKAY] * 32, "push responses")
    checker.equal(statuses(seen), [0, 16], "APER_STATUS")
    check_flushed_and_new(scenario, flushed, new)
    await judge(scenario, model, seen)


@cocotb.test()
async def flush_while_earlier_flushed_ends_are_owed(dut):
    """During a 32-word BC-RT a full queue is flushed, refilled and flushed again, so 32 flushed ends are owed:
    a third set of sixteen pushes is refused while they are owed and taken once the long message has ended. The
    third set fits in the rest of the first frame and runs there, ahead of the second frame's fixed entry, which
    is already captured."""
    first, second, third = range(10, 26), range(40, 56), range(70, 86)
    scenario, model, seen = await flush_in_frame(
        dut, "flush_while_earlier_flushed_ends_are_owed", pushes(first) + [FLUSH] + pushes(second)
        + [FLUSH, STATUS] + pushes(third) + [STATUS, ("wait", 50_000)] + pushes(third) + [STATUS], frames=2)
    checker = scenario.checker
    checker.equal(responses(seen), [OKAY] * 32 + [SLVERR] * 16 + [OKAY] * 16, "push responses")
    last_read = [time for kind, time, _, _ in seen if kind == "status"][-1]
    command1 = scenario.descriptors[third[0]].command1
    begun = sum(1 for _, start, item in scenario.bench.starts()
                if start <= last_read and item.words and item.words[0].data == command1)
    checker.equal(statuses(seen), [0, 0, 16 - begun], "APER_STATUS")
    check_flushed_and_new(scenario, list(first) + list(second), third, later=1)
    await judge(scenario, model, seen)


@cocotb.test()
async def flush_with_nothing_running_frees_every_place(dut):
    """While the queue waits for frame 0 a full queue is flushed and refilled at once: the flushed ends are
    recorded at once, sixteen pushes are taken and a seventeenth is refused, and once ENABLE is cleared the new
    entries run in order."""
    rng = rng_for(32)
    flushed, new = range(10, 26), range(40, 56)
    bench, scenario = await open_scenario(dut, "flush_with_nothing_running")
    good_rts(scenario, rng)
    for index in list(flushed) + list(new) + [60]:
        scenario.add(index, queue_descriptor(scenario, index))
    await scenario.load()
    await scenario.program(start_time=bench.now() + (1 << 40))
    scenario.reader = start_log_reader(bench, scenario.log)
    await bench.enable(aperiodic=True)
    host = scenario.host
    checker = scenario.checker
    seen = await queue_steps(scenario, pushes(flushed) + [STATUS, FLUSH, STATUS] + pushes(new) + [STATUS]
                             + pushes([60]) + [STATUS])
    await bench.sleep(2000)
    early = await results(host, list(flushed) + list(new))
    for index in list(flushed) + list(new):
        before = decode_result(scenario.first_rows[index])
        checker.equal((early[index]["end_count"] - before["end_count"]) & 0xFF, int(index in flushed),
                      f"descriptor {index}: ends 2000 clocks after the flush")
    checker.expect(not bench.starts(), "a queued entry reached the bus before ENABLE was cleared")
    served = await bench.enable(aperiodic=True, on=False)
    await bench.sleep(2000)
    model = await predict_stopped(scenario, seen, served)
    checker.equal(responses(seen), [OKAY] * 32 + [SLVERR], "push responses")
    checker.equal(statuses(seen), [16, 0, 16, 16], "APER_STATUS")
    entries = scenario.log.entries
    checker.equal([index for index, code in end_records(entries) if code == REGS.EV_END_SKIPPED],
                  list(flushed), "END_SKIPPED records in order")
    checker.equal(bus_order(scenario), list(new), "descriptors on the bus in order")
    await judge(scenario, model, seen, late=False)


async def long_transmission(bench, step=200, limit=100_000, skip=0):
    """Wait until a transmission at the pins after the first `skip` has
    ended; returns it."""
    for _ in range(limit // step):
        if len(bench.starts()) > skip:
            return bench.starts()[skip]
        await bench.sleep(step)
    raise AssertionError(f"no transmission ended within {limit} clocks")


async def long_message_from_the_queue(dut, name, seed, indices, **settings):
    """Frames stopped and a 32-word BC-RT to RT 30 (descriptor 1) pushed and
    on the bus, with the queue descriptors laid out; returns the bench, the
    scenario, the time the queue is served from and the queue steps so far."""
    rng = rng_for(seed)
    bench, scenario = await open_scenario(dut, name, **settings)
    good_rts(scenario, rng)
    scenario.add(1, plain(scenario, 30, LONG_WORDS, log_success=True))
    for index in indices:
        scenario.add(index, queue_descriptor(scenario, index))
    await scenario.load()
    await scenario.program()
    scenario.reader = start_log_reader(bench, scenario.log)
    served = await bench.enable(aperiodic=True, on=False)
    seen = await queue_steps(scenario, pushes([1]))
    await bench.sleep(500)
    return bench, scenario, served, seen


@cocotb.test()
async def flush_spares_an_accepted_head_waiting_for_its_start(dut):
    """Frames stopped and GAP 4000: a 32-word BC-RT runs, the next head is accepted at its end and waits out the
    gap, and the fifteen entries behind it are flushed. The waiting head keeps its place, so fifteen pushes are
    taken and the sixteenth is refused; it runs and ends before the flushed ends, and the new entries follow."""
    long_index, waiting, flushed, new = 1, 2, range(10, 25), range(40, 55)
    bench, scenario, served, seen = await long_message_from_the_queue(
        dut, "flush_spares_an_accepted_head_waiting_for_its_start", 33, [waiting] + list(flushed) + list(new) + [60],
        gap=4000)
    checker = scenario.checker
    seen += await queue_steps(scenario, pushes([waiting] + list(flushed)) + [STATUS])

    # the status ends at most 1852 clocks after the long transmission, and the
    # waiting head starts GAP after the status
    _, _, long_item = await long_transmission(bench)
    await bench.wait_until(bench.timebase.cycle(long_item.end_ps) + 3000)
    seen += await queue_steps(scenario, [STATUS, FLUSH, STATUS] + pushes(new) + [STATUS] + pushes([60]) + [STATUS])
    model = await predict_stopped(scenario, seen, served)

    checker.equal(responses(seen), [OKAY] * 32 + [SLVERR], "push responses")
    checker.equal(statuses(seen), [16, 16, 1, 16, 16], "APER_STATUS")
    flush_time = next(time for kind, time, _, _ in seen if kind == "flush")
    starts = bench.starts()
    if checker.expect(len(starts) >= 2, "the waiting head never started"):
        checker.expect(starts[0][2].end_ps < bench.timebase.ps(flush_time) and starts[1][1] > flush_time,
                       "the flush must come after the long message and before the waiting head's start")
    completed, skipped = REGS.EV_END_COMPLETED, REGS.EV_END_SKIPPED
    checker.equal(end_records(scenario.log.entries),
                  [(long_index, completed), (waiting, completed)] + [(index, skipped) for index in flushed]
                  + [(index, completed) for index in new], "end records in order")
    checker.equal(bus_order(scenario), [long_index, waiting] + list(new), "descriptors on the bus in order")
    await judge(scenario, model, seen, late=False)


@cocotb.test()
async def pushes_repeated_while_owed_flushed_ends_pass(dut):
    """Frames stopped: while a 32-word BC-RT from the queue runs, two full sets are flushed, so 32 flushed ends are
    owed when it ends. From the end of its transmission a third set is pushed, each push repeated until it is
    taken. Pushes are refused while the owed ends fill the shared places, may go either way while they pass and
    are taken once they have passed; the third set then runs in order."""
    long_index, first, second, third = 1, range(10, 26), range(40, 56), range(70, 86)
    bench, scenario, served, seen = await long_message_from_the_queue(
        dut, "pushes_repeated_while_owed_flushed_ends_pass", 34, list(first) + list(second) + list(third))
    checker = scenario.checker
    seen += await queue_steps(scenario, pushes(first) + [FLUSH] + pushes(second) + [FLUSH, STATUS])
    await long_transmission(bench)
    seen += await queue_steps(scenario, retries(third))
    model = await predict_stopped(scenario, seen, served)

    checker.equal(responses(seen)[:33], [OKAY] * 33, "push responses of the long message and the two flushed sets")
    checker.equal(statuses(seen), [0], "APER_STATUS after the second flush")
    repeated = [(index, value) for kind, _, index, value in seen if kind == "push" and index in third]
    checker.equal([index for index, value in repeated if value == OKAY], list(third), "third set taken in order")
    undecided = sum(1 for _, _, taken in model.push_results if taken is None)
    dut._log.info(f"third set: {len(repeated)} pushes, {sum(value == SLVERR for _, value in repeated)} refused,"
                  f" {undecided} left open by the model")
    completed, skipped = REGS.EV_END_COMPLETED, REGS.EV_END_SKIPPED
    checker.equal(end_records(scenario.log.entries),
                  [(long_index, completed)] + [(index, skipped) for index in list(first) + list(second)]
                  + [(index, completed) for index in third], "end records in order")
    checker.equal(bus_order(scenario), [long_index] + list(third), "descriptors on the bus in order")
    await judge(scenario, model, seen, late=False)


NEVER_FITS_INDEX = 3


def never_fitting_head(scenario, rng):
    """A 32-word RT-BC with one retry, whose worst case exceeds a minor frame
    of 60000 clocks."""
    scenario.settings.policies[1] = Policy(1, True, no_response=True)
    descriptor = scenario.add(NEVER_FITS_INDEX, make_descriptor(scenario, rng, "rt_bc", 6, 0, words=32))
    descriptor.policy = 1
    assert span(scenario, descriptor) + scenario.settings.gap > scenario.settings.minor_period


@cocotb.test()
async def flush_after_a_head_has_ended_as_never_fits(dut):
    """Frames run and a 32-word BC-RT is in progress when a head that can never fit is pushed, with an entry
    behind it, and the queue is flushed 2000 clocks later, once the head has been captured. The head has ended as
    NEVER_FITS and keeps its place until its end record, so the flush ends only the entry behind it; both end
    records follow the long message, the head's first."""
    behind = 40
    scenario, model, seen = await flush_in_frame(
        dut, "flush_after_a_head_has_ended_as_never_fits", pushes([NEVER_FITS_INDEX, behind])
        + [("wait", QUEUE_AT + 2000), STATUS, FLUSH, STATUS], setup=never_fitting_head, minor_period=60_000)
    checker = scenario.checker
    checker.equal(responses(seen), [OKAY] * 2, "push responses")
    checker.equal(statuses(seen), [2, 1], "APER_STATUS before and after the flush")
    completed, failed, skipped = REGS.EV_END_COMPLETED, REGS.EV_END_FAILED, REGS.EV_END_SKIPPED
    checker.equal(end_records(scenario.log.entries), [(1, completed), (NEVER_FITS_INDEX, failed), (behind, skipped)],
                  "end records in order")
    checker.equal(decode_result(scenario.last_rows[NEVER_FITS_INDEX])["outcome"], NEVER_FITS, "head outcome")
    checker.equal(bus_order(scenario), [1], "descriptors on the bus")
    await judge(scenario, model, seen)


@cocotb.test()
async def enable_cleared_after_a_head_has_ended_as_never_fits(dut):
    """Frames run and a 32-word BC-RT is in progress when a head that can never fit is pushed, with an entry
    behind it, and ENABLE is cleared with APER_ENABLE kept. The head has already ended as NEVER_FITS and must
    never reach the bus; the entry behind it runs once the long message has ended."""
    behind = 40
    scenario, model, seen = await flush_in_frame(
        dut, "enable_cleared_after_a_head_has_ended_as_never_fits", pushes([NEVER_FITS_INDEX, behind])
        + [("stop",)], setup=never_fitting_head, minor_period=60_000)
    checker = scenario.checker
    checker.equal(responses(seen), [OKAY] * 2, "push responses")
    completed, failed = REGS.EV_END_COMPLETED, REGS.EV_END_FAILED
    checker.equal(end_records(scenario.log.entries), [(1, completed), (NEVER_FITS_INDEX, failed), (behind, completed)],
                  "end records in order")
    checker.equal(decode_result(scenario.last_rows[NEVER_FITS_INDEX])["outcome"], NEVER_FITS, "head outcome")
    checker.equal(bus_order(scenario), [1, behind], "descriptors on the bus in order")
    await judge(scenario, model, seen)


@cocotb.test()
async def flush_after_a_head_has_timed_out(dut):
    """The schedule of head_that_fits_no_gap_times_out for four frames: the first head ends as FIT_TIMEOUT at the
    third tick after its capture, while the frame's first entry is armed, and the queue is flushed 300 clocks
    into that frame. The timed-out head keeps its outcome and the two entries behind it end as skipped, all three
    recorded in queue order once the armed entry has ended."""
    rng = rng_for(24)
    bench, scenario = await open_scenario(dut, "flush_after_a_head_has_timed_out", minor_count=3,
                                          **never_fits_settings())
    dense_schedule(scenario, rng)
    await scenario.load()
    await scenario.begin(4, aperiodic=True)
    pusher, times = schedule_pushes(scenario, [(0, 6000, 4), (0, 6000, 5), (0, 6000, 6)])
    await pusher
    await bench.wait_until(scenario.ticks[3] + 300)
    await scenario.host.reg_write(REGS.COMMAND, REGS.COMMAND_FLUSH)
    flushed = bench.axi.last_write_time
    await finish(scenario)
    await scenario.collect()
    model = predict(scenario)
    for time, index in times:
        model.push(time, index)
    model.flush(flushed)
    model.run_schedule(scenario.lists, scenario.ticks, scenario.frames)
    checker = scenario.checker
    failed, skipped = REGS.EV_END_FAILED, REGS.EV_END_SKIPPED
    ends = [(index, code) for index, code in end_records(scenario.log.entries) if index in (4, 5, 6)]
    checker.equal(ends, [(4, failed), (5, skipped), (6, skipped)], "end records of the queued entries in order")
    checker.equal(decode_result(scenario.last_rows[4])["outcome"], FIT_TIMEOUT, "timed-out head outcome")
    check_end_order(checker, model, scenario.log.entries)
    await verify(scenario, model)
    checker.check()


@cocotb.test()
async def flush_swept_across_the_offer_of_the_next_head(dut):
    """Frames stopped and GAP 400: a one-word BC-RT runs with a head and three entries queued behind it, and the
    flush is moved one clock at a time across the moment the head is offered once the BC-RT has ended. Either
    the head is flushed and never reaches the bus, or it is spared and runs; APER_STATUS after the flush is 1
    exactly when it was spared, 16 less that many pushes are taken and the next is refused, and every entry ends
    exactly once. Both outcomes must appear along the sweep."""
    rng = rng_for(35)
    response = 500
    held, head, behind, fillers = 1, 2, (3, 4, 5), range(10, 27)
    bench, scenario = await open_scenario(dut, "flush_swept_across_the_offer_of_the_next_head", gap=400)
    good_rts(scenario, rng)
    scenario.behave(30, Behaviour(Reply(response_time=response)))
    scenario.add(held, plain(scenario, 30, 1))
    for index in (head,) + behind + tuple(fillers):
        scenario.add(index, queue_descriptor(scenario, index))
    await scenario.load()
    await scenario.program()
    host = scenario.host
    checker = scenario.checker
    await bench.enable(aperiodic=True, on=False)
    indices = sorted(scenario.descriptors)
    outcomes = []
    for delay in range(-10, 91):
        what = f"flush {delay} clocks after the held message's end"
        before = await results(host, indices)
        first = len(bench.starts())
        await push_all(host, (held, head) + behind)
        sent = await long_transmission(bench, step=16, skip=first)

        # the held message ends when its status word does, R + 1149 clocks
        # after its own transmission
        end = bench.timebase.cycle(sent[2].end_ps) + response + 1149
        await bench.wait_until(end + delay)
        await host.reg_write(REGS.COMMAND, REGS.COMMAND_FLUSH)
        status = await host.reg_read(REGS.APER_STATUS)
        answers = [await host.reg_write(REGS.APER_PUSH, index, expect=None)
                   for index in fillers[:REGS.APER_DEPTH - status + 1]]
        last_push = bench.axi.last_write_time
        await host.reg_write(REGS.COMMAND, REGS.COMMAND_FLUSH)
        await settle(bench, 3000)
        after = await results(host, indices)

        commands = {scenario.descriptors[index].command1: index for index in indices}
        ran = [(commands.get(item.words[0].data), start) for _, start, item in bench.starts()[first:] if item.words]
        spared = any(index == head for index, _ in ran)
        outcomes.append(spared)
        head_start = next((start for index, start in ran if index == head), None)
        if head_start is not None and head_start < last_push:
            checker.errors.append(f"{what}: the head started at {head_start}, before the pushes ended")
            continue
        checker.equal(status, int(spared), f"{what}: APER_STATUS after the flush")
        checker.equal(answers, [OKAY] * (REGS.APER_DEPTH - status) + [SLVERR], f"{what}: push responses")
        taken = fillers[:REGS.APER_DEPTH - status]
        for index in indices:
            count = ends(before, after, index)
            expected = int(index in (held, head) + behind + tuple(taken))
            checker.equal(count, expected, f"{what}: descriptor {index} ends")
            if not count:
                continue
            outcome = after[index]["outcome"]
            on_bus = any(number == index for number, _ in ran)
            checker.equal(outcome, 0 if on_bus else SKIPPED, f"{what}: descriptor {index} outcome")
            checker.equal(after[index]["attempts"], int(on_bus), f"{what}: descriptor {index} attempts")
    dut._log.info(f"head spared at {outcomes.count(True)} of {len(outcomes)} flush times")
    checker.expect(True in outcomes and False in outcomes, "the sweep did not cross the offer of the head")
    checker.check()


# heads beside a next-frame entry at a short offset

SHORT_OFFSET_PERIOD = 20_000


@cocotb.test()
async def head_runs_while_a_short_offset_entry_waits_for_its_tick(dut):
    """MINOR_PERIOD 20000 and MINOR_COUNT 7, minor frame m holding one transmit-status mode code at offset m. Once
    it has ended, the next frame's entry is accepted and waits for its tick, and a mode code pushed at frame time
    7000, 9000 or 16000 fits before MINOR_PERIOD. The head must run in its own frame, and the next frame's entry must
    start within a clock of T0 + offset with no LATE_START, both with the next tick exactly at MINOR_PERIOD and with
    it early, from 700 to 9900 clocks after the head's response has ended."""
    rng = rng_for(37)
    period = SHORT_OFFSET_PERIOD
    offsets = range(7)
    bench, scenario = await open_scenario(dut, "head_runs_while_a_short_offset_entry_waits_for_its_tick",
                                          minor_period=period, minor_count=len(offsets))
    good_rts(scenario, rng)
    for minor, offset in enumerate(offsets):
        status = mode_command(minor + 3, 1, MODE_TRANSMIT_STATUS)
        scenario.add(minor + 1, Descriptor(status, preferred_bus=minor & 1))
        scenario.schedule(minor, minor + 1, offset)

    # even frames end at MINOR_PERIOD, odd ones early at the given frame time
    frames = 2 * len(offsets) + 1
    early_ends = cycle((11_000, 13_000, 15_500, 18_000, 19_900, 12_000, 17_000))
    heads, cycles = [], [bench.now() + 4000]
    for frame in range(frames - 1):
        exact = frame % 2 == 0
        push_at = (16_000 if frame % 4 == 0 else 9_000) if exact else 7_000
        index = 20 + frame
        scenario.add(index, make_descriptor(scenario, rng, "mode", 10 + frame % 20, frame & 1))
        heads.append((frame, push_at, index))
        cycles.append(cycles[-1] + (period if exact else next(early_ends)))
    await scenario.load()
    await begin_ticks(scenario, cycles, aperiodic=True, start_time=cycles[0] - 2000)
    pusher, times = schedule_pushes(scenario, heads)
    await pusher
    await finish(scenario)
    model = await check_run(scenario, pushes=times)

    checker = scenario.checker
    check_end_order(checker, model, scenario.log.entries)
    ticks = scenario.ticks
    for frame, push_at, index in heads:
        t0, tick = ticks[frame], ticks[frame + 1]
        what = f"frame {frame}, next tick at frame time {tick - t0}, head pushed at {push_at}"
        seen = [start for _, start, item in bench.starts()
                if item.words and item.words[0].data == scenario.descriptors[index].command1]
        if not checker.expect(len(seen) == 1 and t0 <= seen[0] < min(tick, t0 + period),
                              f"{what}: head starts {[start - t0 for start in seen]} from T0"):
            continue
        idle = line_idle(bench, tick)
        checker.expect(seen[0] < idle < tick, f"{what}: the lines went idle at frame time {idle - t0}")
        runs = [message for message in model.messages if message.index == index and message.attempts]
        checker.expect(runs and runs[0].attempts[0].start < tick and runs[0].end < tick,
                       f"model: {what}: the head must run and end in its frame")
        dut._log.info(f"{what}: head started at frame time {seen[0] - t0}, lines idle at {idle - t0}")
    entries = schedule_entries(scenario.lists, ticks, len(offsets), scenario.frames)
    deviations = start_deviations(scenario)
    checker.equal(len(deviations), len(entries), "scheduled starts")
    for entry, deviation in zip(entries, deviations):
        checker.expect(abs(deviation) <= 1, f"frame {entry.frame}: entry started {deviation:+d} clocks from"
                                            f" T0 + offset")
    dut._log.info(f"entry start minus T0 + offset by frame: {deviations}")
    check_on_time(checker, scenario, model)
    checker.check()


# early ticks around the moment a head takes the place of the waiting entry

SWEEP_PUSH_AT = 10_000
SWEEP_RESPONSE = 500


async def sweep_round(bench, scenario, offset, after_push, push_at=SWEEP_PUSH_AT):
    """One round of the tick sweep: every minor frame holds the transmit-status
    mode code 1 at `offset`, and in every frame the mode code 2 is pushed at
    SWEEP_PUSH_AT. Frame 0 lasts MINOR_PERIOD, and each later frame ends the
    next of `after_push` clocks after its push is answered. Returns (answer,
    tick) of each of those pushes and the tick that ends its frame."""
    host = scenario.host
    for rt in range(31):
        scenario.behave(rt, Behaviour(Reply(response_time=SWEEP_RESPONSE)))
    scenario.add(1, Descriptor(mode_command(3, 1, MODE_TRANSMIT_STATUS)))
    scenario.add(2, Descriptor(mode_command(5, 1, MODE_TRANSMIT_STATUS), preferred_bus=1))
    for minor in range(scenario.settings.minor_count):
        scenario.schedule(minor, 1, offset)
    await scenario.load()
    await scenario.program(start_time=bench.now())
    scenario.reader = start_log_reader(bench, scenario.log)
    await bench.enable(aperiodic=True)
    period = scenario.settings.minor_period
    pulses = int(bench.dut.tick_count.value)
    ticks = [bench.now() + 3000]
    await bench.sync(ticks[0] - 1, 1 << 31)

    # the push latency, from a head in frame 0
    issue = ticks[0] + push_at
    await bench.wait_until(issue)
    await host.reg_write(REGS.APER_PUSH, 2)
    latency = bench.axi.last_write_time - issue
    ticks.append(ticks[0] + period)
    await bench.wait_until(ticks[-1] - 100)
    await bench.sync(ticks[-1] - 1, 1 << 31)

    # each sync pulse is loaded before the push, since a load in the cycle of
    # a pulse drops it
    trials = []
    for clocks in after_push:
        issue = ticks[-1] + push_at
        tick = issue + latency + clocks
        await bench.wait_until(issue - 100)
        await bench.sync(tick - 1, 1 << 31)
        await bench.wait_until(issue)
        await host.reg_write(REGS.APER_PUSH, 2)
        trials.append((bench.axi.last_write_time, tick))
        ticks.append(tick)
    await bench.wait_until(ticks[-1] + 16)
    bench.sync_off()
    pulses = int(bench.dut.tick_count.value) - pulses
    assert pulses == len(ticks), f"{pulses} sync pulses for {len(ticks)} ticks"
    await settle(bench)
    await scenario.collect()
    scenario.ticks = ticks
    scenario.frames = len(ticks)
    return trials


def sweep_trials(scenario, offset, trials):
    """For each trial: the tick minus the push answer, the head's first start
    after the answer from T0, the entry's starts in the new frame from
    T0 + offset, and the LATE_START records of the entry tagged in that frame
    as (tag from T0, lateness)."""
    starts = scenario.bench.starts()
    commands = {descriptor.command1: index for index, descriptor in scenario.descriptors.items()}
    found = [(start, commands.get(item.words[0].data)) for _, start, item in starts if item.words]
    late = [(entry.tag, entry.detail) for entry in scenario.log.entries
            if entry.code == REGS.EV_LATE_START and entry.index == 1]
    rows = []
    for number, (answered, tick) in enumerate(trials):
        following = trials[number + 1][1] if number + 1 < len(trials) else tick + scenario.settings.minor_period
        head = next((start - tick for start, index in found if index == 2 and start >= answered), None)
        entry = [start - tick - offset for start, index in found if index == 1 and tick <= start < following]
        records = [(tag - tick, detail) for tag, detail in late if tick <= tag < following]
        rows.append((tick - answered, head, entry, records))
    return rows


async def sweep_rounds(dut, name, cases, after_push):
    """The tick sweep for each (MINOR_COUNT, offset), each round after a
    reset; returns the case, the scenario and the trial rows of each round."""
    bench = None
    rounds = []
    for minor_count, offset in cases:
        settings = dict(minor_period=SHORT_OFFSET_PERIOD, minor_count=minor_count)
        round_name = f"{name}_{minor_count}_{offset}"
        if bench is None:
            bench, scenario = await open_scenario(dut, round_name, **settings)
        else:
            scenario = await next_scenario(bench, round_name, **settings)
        trials = await sweep_round(bench, scenario, offset, after_push)
        rounds.append((f"MINOR_COUNT {minor_count} offset {offset}", scenario, sweep_trials(scenario, offset, trials)))
    return rounds


@cocotb.test()
async def early_tick_swept_across_a_head_taking_the_entrys_place(dut):
    """MINOR_PERIOD 20000, MINOR_COUNT 2, GAP 128, TIMEOUT 896 and every RT answering 500 clocks after mid-parity.
    Both minor frames hold one transmit-status mode code at offset 0, 3 or 6, and in each frame, with the next
    frame's entry accepted and waiting, a mode code is pushed at frame time 10000, where it fits before MINOR_PERIOD.
    The next tick is moved one clock a frame from 3 clocks before the push is answered to 36 clocks after. Every late
    start of the entry must be logged as LATE_START with its lateness. For each tick the test reports where the head
    started and the entry's start, both from T0 + offset, and the LATE_START records."""
    after_push = range(-3, 37)
    rounds = await sweep_rounds(dut, "early_tick_swept_across_a_head", [(2, offset) for offset in (0, 3, 6)],
                                after_push)
    errors = []
    for case, scenario, rows in rounds:
        for after, head, entry, records in rows:
            what = f"{case}, tick {after:+d} from the push answer"
            dut._log.info(f"{what}: head start from T0 {head}, entry start minus T0 + offset {entry},"
                          f" LATE_START (tag from T0, lateness) {records}")
            late = [lateness for lateness in entry if lateness > 1]
            if late and [detail for _, detail in records] != late:
                errors.append(f"{what}: entry {late} clocks late, LATE_START records {records}")
        if scenario.counters["late"] < sum(1 for row in rows for lateness in row[2] if lateness > 1):
            errors.append(f"{case}: CNT_LATE {scenario.counters['late']} below the late starts seen")
        lateness = sorted({value for row in rows for value in row[2] if value > 1})
        dut._log.info(f"{case}: lateness seen {lateness}")
    assert not errors, f"{len(errors)} mismatches:\n  " + "\n  ".join(errors[:40])


@cocotb.test()
async def entry_ends_once_with_the_tick_just_after_a_head_is_pushed(dut):
    """The stimulus of early_tick_swept_across_a_head_taking_the_entrys_place with the tick from 0 to 12 clocks
    after the push is answered, with MINOR_COUNT 2 and with MINOR_COUNT 1, where a head pushed before the tick and
    not yet accepted ends as FIT_TIMEOUT at it. Every frame's entry must either start once or end as SKIPPED, so its
    end count moves once a frame."""
    cases = [(minor_count, offset) for minor_count in (2, 1) for offset in (0, 3, 6)]
    rounds = await sweep_rounds(dut, "entry_ends_once_with_the_tick_just_after", cases, range(13))
    errors = []
    for case, scenario, rows in rounds:
        ends = (decode_result(scenario.last_rows[1])["end_count"]
                - decode_result(scenario.first_rows[1])["end_count"]) & 0xFF
        skipped = [entry for entry in scenario.log.entries
                   if entry.code == REGS.EV_END_SKIPPED and entry.index == 1]
        started = sum(1 for _, start, item in scenario.bench.starts()
                      if item.words and item.words[0].data == scenario.descriptors[1].command1)
        if ends != scenario.frames or started + len(skipped) != scenario.frames:
            errors.append(f"{case}: {scenario.frames} frames, {ends} ends, {started} starts and"
                          f" {len(skipped)} END_SKIPPED records of the entry")
        timeouts = [entry for entry in scenario.log.entries if entry.code == REGS.EV_END_FAILED and entry.index == 2
                    and entry.detail & 0xF == FIT_TIMEOUT]
        if case.startswith("MINOR_COUNT 1") and not timeouts:
            errors.append(f"{case}: no head ended as FIT_TIMEOUT at a tick")
        for after, head, entry, records in rows:
            if len(entry) != 1:
                errors.append(f"{case}, tick {after:+d} from the push answer: entry starts {entry},"
                              f" head start from T0 {head}")
    assert not errors, f"{len(errors)} mismatches:\n  " + "\n  ".join(errors[:40])


@cocotb.test()
async def early_tick_while_an_accepted_head_waits_out_the_gap(dut):
    """The stimulus of early_tick_swept_across_a_head_taking_the_entrys_place with GAP 4000 and the head pushed at
    frame time 3600, so it is accepted at once and waits out the gap after the entry's status. The next tick comes
    1000 to 2500 clocks after the push is answered, inside that gap, in one round each. The head must go back to the
    queue at the tick, so the new frame's entry starts at the gap release and the head only after it."""
    gap = 4000
    errors = []
    bench = None
    for offset, after in ((0, 1000), (6, 1000), (0, 1700), (6, 2500)):
        name = f"early_tick_while_an_accepted_head_waits_{offset}_{after}"
        settings = dict(minor_period=SHORT_OFFSET_PERIOD, minor_count=2, gap=gap)
        if bench is None:
            bench, scenario = await open_scenario(dut, name, **settings)
        else:
            scenario = await next_scenario(bench, name, **settings)
        trials = await sweep_round(bench, scenario, offset, (after,), push_at=3600)
        for after, head, entry, records in sweep_trials(scenario, offset, trials):
            what = f"offset {offset}, tick {after:+d} from the push answer"
            dut._log.info(f"{what}: head start from T0 {head}, entry start minus T0 + offset {entry},"
                          f" LATE_START (tag from T0, lateness) {records}")
            if len(entry) != 1 or head is None or not 0 <= entry[0] < gap or head <= entry[0] + offset:
                errors.append(f"{what}: entry {entry} after T0 + offset, head at T0 + {head}")
            late = [lateness for lateness in entry if lateness > 1]
            if late and [detail for _, detail in records] != late:
                errors.append(f"{what}: entry {late} clocks late, LATE_START records {records}")
    assert not errors, f"{len(errors)} mismatches:\n  " + "\n  ".join(errors)
