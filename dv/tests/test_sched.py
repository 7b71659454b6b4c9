from dataclasses import replace
from itertools import cycle

import cocotb

from bench import start_log_reader
from frames import (END_CODES, begin_ticks, check_end_order, check_frame_status, check_on_time, check_run, end_count,
                    finish, fresh_scenario, good_rts, inject_status, next_scenario, open_scenario, plain, predict,
                    random_descriptor, rng_for, run_frames, settle, span, start_deviations, verify)
from model import DESC_ERROR, LOG_LATENCY, SKIPPED, Descriptor, Policy, decode_result
from monitors import read_counters, schedule_entries
from regs import REGS
from rt import MODE_TRANSMIT_STATUS, Behaviour, Reply, mode_command
from transfers import make_descriptor

MUTE = Reply(kind="mute")


def random_lists(scenario, rng, period, first_index=1, words=8):
    """Random entries in every minor frame, packed at their worst-case
    duration plus GAP and a random spare, the first at offset 0 or a few
    clocks."""
    settings = scenario.settings
    index = first_index
    for minor in range(settings.minor_count):
        offset = rng.choice((0, 0, 1, 2, 3, rng.randrange(4, 40)))
        while True:
            descriptor = random_descriptor(scenario, rng, words=rng.randrange(1, words + 1))
            length = span(scenario, descriptor)
            if offset + length + settings.gap > period:
                break
            scenario.add(index, descriptor)
            scenario.schedule(minor, index, offset)
            index += 1
            offset += length + settings.gap + rng.choice((0, 0, rng.randrange(1, 40), rng.randrange(40, 2000)))
    return index


@cocotb.test()
async def scheduled_starts_on_time_over_random_schedules(dut):
    """Random schedules of every transfer type over short minor frames, offset 0 and small offsets included,
    for more than 16 frames with MINOR_COUNT not a power of two."""
    rng = rng_for(1)
    deviations = []
    errors = []
    bench = None
    for round_number, minor_count in enumerate((3, 5, 6, 7)):
        period = rng.choice((16_000, 20_000, 24_000))
        settings = dict(minor_period=period, minor_count=minor_count, gap=rng.randrange(128, 400),
                        timeout=rng.randrange(800, 1400))
        name = f"scheduled_starts_on_time_{round_number}"
        if bench is None:
            bench, scenario = await open_scenario(dut, name, **settings)
        else:
            scenario = await next_scenario(bench, name, **settings)
        good_rts(scenario, rng)
        random_lists(scenario, rng, period)
        frames = max(20, 3 * minor_count)
        await scenario.load()
        await run_frames(scenario, frames)
        await check_run(scenario, health=False)
        deviations += start_deviations(scenario)
        errors += [f"round {round_number}: {error}" for error in scenario.checker.errors]
    worst = max(abs(deviation) for deviation in deviations)
    dut._log.info(f"scheduled start deviation: worst {worst} clocks over {len(deviations)} starts")
    assert not errors, f"{len(errors)} mismatches:\n  " + "\n  ".join(errors[:40])
    assert worst <= 1, f"a scheduled start was {worst} clocks off T0 + offset"


@cocotb.test()
async def sync_strobe_mid_message(dut):
    """A tick while a long message runs: the rest of the frame ends as skipped once that message has ended, the
    overrun is logged and the new frame's entries whose offsets pass meanwhile start late with their lateness."""
    rng = rng_for(2)
    period = 30_000
    bench, scenario = await open_scenario(dut, "sync_strobe_mid_message", minor_period=period, minor_count=2,
                                          gap=200, timeout=900)
    good_rts(scenario, rng)
    scenario.add(1, plain(scenario, 3, 2))
    scenario.add(2, make_descriptor(scenario, rng, "rt_bc", 4, 0, words=8))
    scenario.add(3, plain(scenario, 5, 1, bus=1))
    scenario.add(4, plain(scenario, 6, 1))
    scenario.add(5, make_descriptor(scenario, rng, "mode", 7, 1))
    scenario.add(6, plain(scenario, 8, 3))
    for minor, index, offset in ((0, 1, 1000), (0, 2, period - 6000), (0, 3, period - 500),
                                 (1, 4, 0), (1, 5, 2000), (1, 6, 20_000)):
        scenario.schedule(minor, index, offset)
    await scenario.load()
    await run_frames(scenario, 4)
    await check_run(scenario)
    scenario.checker.expect(scenario.counters["overrun"] == 2 and scenario.counters["late"] >= 4,
                            f"the case did not overrun as laid out: counters {scenario.counters}")
    scenario.checker.check()


async def trial_result(host, index):
    return decode_result(await host.read_result(index))


def trial_starts(bench, first, last, command1):
    return [start for _, start, item in bench.starts()
            if first <= start < last and item.words and item.words[0].data == command1]


@cocotb.test()
async def tick_swept_across_hold_and_start(dut):
    """The tick that ends the frame lands from before the start cycle to after it, plainly and with the start
    held by a response nobody asked for: each entry ends exactly once, skipped if the tick came first."""
    rng = rng_for(3)
    offset = 3000
    settle = 14_000
    gap = 200
    bench, scenario = await open_scenario(dut, "tick_swept_across_hold_and_start", minor_period=20_000,
                                          minor_count=2, gap=gap, timeout=900)
    good_rts(scenario, rng)
    scenario.behave(29, Behaviour(MUTE))
    scenario.add(1, plain(scenario, 5, 2))
    scenario.schedule(0, 1, offset)
    trials = [(0, delta) for delta in range(-3, 4)]
    trials += [(60, delta) for delta in (-800, -61, -40, -2, -1, 0, 1, 2, 3)]
    await scenario.load()
    first = bench.now() + 4000
    cycles = []
    plan = []
    t0 = first + 1
    for hold, delta in trials:
        start = t0 + offset + hold
        cycles += [t0 - 1, start + delta - 1]
        plan.append((t0, hold, delta, start))
        t0 = start + delta + settle
    await begin_ticks(scenario, cycles)
    checker = scenario.checker
    counts = {"completed": 0, "skipped": 0, "late": 0, "overrun": 0}
    previous = await trial_result(scenario.host, 1)
    for t0, hold, delta, start in plan:
        if hold:
            await bench.wait_until(t0 + 100)
            word = inject_status(bench, 29, 0, start - gap - 1184)
        await bench.wait_until(start + delta + settle // 2)
        result = await trial_result(scenario.host, 1)
        seen = trial_starts(bench, t0, start + delta + settle // 2, scenario.descriptors[1].command1)
        what = f"hold {hold} tick {delta:+d} from the start"
        checker.equal((result["end_count"] - previous["end_count"]) & 0xFF, 1, f"{what}: ends")
        if seen:
            checker.equal(len(seen), 1, f"{what}: starts")
            checker.expect(abs(seen[0] - start) <= 1, f"{what}: started at {seen[0]}, expected {start}")
            checker.equal(result["outcome"], 0, f"{what}: outcome after a start")
            counts["completed"] += 1
            counts["late"] += hold > 1
        else:
            checker.equal(result["outcome"], SKIPPED, f"{what}: outcome with no start")
            counts["skipped"] += 1
        if delta < 0:
            checker.expect(not seen, f"{what}: started after the tick that withdrew it")
        else:
            checker.expect(bool(seen), f"{what}: withdrawn although the start came no later than the tick")
        counts["overrun"] += 1
        previous = result
    await finish(scenario)
    await scenario.collect()
    for name, value in counts.items():
        checker.equal(scenario.counters[name], value, f"CNT_{name.upper()}")
    late = [entry for entry in scenario.log.entries if entry.code == REGS.EV_LATE_START]
    checker.equal(sorted(entry.detail for entry in late), [60] * counts["late"], "LATE_START lateness")
    unasked = [entry for entry in scenario.log.entries if entry.code == REGS.EV_LATE_RESPONSE]
    checker.equal(len(unasked), sum(1 for hold, _ in trials if hold), "LATE_RESPONSE entries")
    checker.check()


@cocotb.test()
async def enable_clear_swept_across_hold_and_start(dut):
    """ENABLE cleared from before the start cycle of an entry to after it, plainly and under a hold: the entry
    ends exactly once, the rest of the frame ends as skipped and no frame runs after the clear."""
    rng = rng_for(4)
    offset = 2000
    period = 12_000
    gap = 200
    bench, scenario = await open_scenario(dut, "enable_clear_swept_across_hold_and_start", minor_period=period,
                                          minor_count=1, gap=gap, timeout=900)
    good_rts(scenario, rng)
    scenario.behave(29, Behaviour(MUTE))
    scenario.add(1, plain(scenario, 5, 2))
    scenario.add(2, plain(scenario, 6, 1, bus=1))
    scenario.schedule(0, 1, offset)
    scenario.schedule(0, 2, offset + 5000)
    trials = [(0, delta) for delta in range(-14, 10)] + [(0, -300), (0, 300)]
    trials += [(60, delta) for delta in (-800, -40, -12, -8, -6, -4, -2, 0, 2, 4)]
    await scenario.load()
    await scenario.program(start_time=0)
    first = bench.now() + 3000
    await bench.sync(first, period)
    checker = scenario.checker
    host = scenario.host
    observed = []
    results = {index: await trial_result(host, index) for index in (1, 2)}
    tick = first + period + 1
    for hold, delta in trials:
        await bench.wait_until(tick - 2000)
        await bench.enable()
        target = tick + offset
        start = target + hold
        if hold:
            inject_status(bench, 29, 0, start - gap - 1184)
        await bench.wait_until(start + delta - 1)
        issued = bench.now() + 1
        await bench.enable(on=False)
        answered = bench.axi.last_write_time
        await bench.wait_until(tick + period - 1500)
        what = f"hold {hold} clear issued {delta:+d} from the start"
        seen = trial_starts(bench, tick, tick + period, scenario.descriptors[1].command1)
        after = trial_starts(bench, tick, tick + period, scenario.descriptors[2].command1)
        now = {index: await trial_result(host, index) for index in (1, 2)}
        for index in (1, 2):
            checker.equal((now[index]["end_count"] - results[index]["end_count"]) & 0xFF, 1,
                          f"{what}: ends of descriptor {index}")
        checker.expect(not after, f"{what}: the entry after the clear started")
        checker.equal(now[2]["outcome"], SKIPPED, f"{what}: outcome of the entry after the clear")
        checker.equal(now[1]["outcome"], 0 if seen else SKIPPED, f"{what}: outcome of the swept entry")
        if seen:
            checker.expect(abs(seen[0] - start) <= 1, f"{what}: started at {seen[0]}, expected {start}")
        status = await host.reg_read(REGS.STATUS)
        checker.expect(not status & REGS.STATUS_RUNNING, f"{what}: STATUS.RUNNING 0x{status:x} after the clear")
        observed.append((hold, delta, issued - start, answered - start, bool(seen)))
        results = now
        tick += 2 * period
    bench.sync_off()
    for hold in (0, 60):
        row = sorted((issued, answered, started) for h, _, issued, answered, started in observed if h == hold)
        flips = sum(1 for a, b in zip(row, row[1:]) if a[2] != b[2])
        checker.expect(flips == 1 and not row[0][2] and row[-1][2],
                       f"hold {hold}: the entry must be skipped for early clears and run for late ones,"
                       f" seen {[(issued, started) for issued, _, started in row]}")
        switch = [(issued, answered) for issued, answered, started in row if started]
        dut._log.info(f"hold {hold}: earliest clear that let the entry run was issued {switch[0][0]:+d} and"
                      f" answered {switch[0][1]:+d} clocks from its start" if switch else f"hold {hold}: never ran")
    counters = await read_counters(host)
    ran = sum(1 for *_, started in observed if started)
    checker.equal(counters["completed"], ran, "CNT_COMPLETED")
    checker.equal(counters["skipped"], 2 * len(observed) - ran, "CNT_SKIPPED")
    checker.check()


@cocotb.test()
async def out_of_order_and_equal_offsets(dut):
    """An entry below its predecessor's offset is logged and started as soon as allowed; an entry at its
    predecessor's offset starts late with a record."""
    rng = rng_for(5)
    bench, scenario = await open_scenario(dut, "out_of_order_and_equal_offsets", minor_period=30_000,
                                          minor_count=2, gap=160)
    good_rts(scenario, rng)
    for index in range(1, 9):
        scenario.add(index, random_descriptor(scenario, rng, kind=rng.choice(("bc_rt", "rt_bc")), words=3))
    for minor, index, offset in ((0, 1, 1000), (0, 2, 9000), (0, 3, 4000), (0, 4, 20_000),
                                 (1, 5, 0), (1, 6, 0), (1, 7, 500), (1, 8, 18_000)):
        scenario.schedule(minor, index, offset)
    await scenario.load()
    await run_frames(scenario, 4)
    await check_run(scenario)
    scenario.checker.check()


@cocotb.test()
async def out_of_order_entry_skipped_behind_a_long_rt_bc(dut):
    """MINOR_PERIOD 20000, MINOR_COUNT 1, GAP 128 and TIMEOUT 896, with a 32-word RT-BC at offset 1000 and a
    transmit-status mode code after it at offset 100, 500 or 900, the round at 500 with the two ticks after the
    first 700 and 6000 clocks early. The RT-BC of frame 0 runs past the next two ticks, so the mode code of
    frame 0 and both entries of frame 1 end as SKIPPED once it has ended, and frame 2 runs both entries late.
    Every start, end and log record must match the model, and the mode code that runs must log OUT_OF_ORDER
    exactly once."""
    period = 20_000
    settings = dict(minor_period=period, minor_count=1, gap=128, timeout=896)
    rounds = ((100, (0, 0)), (500, (700, 6000)), (900, (0, 0)))
    long_transfer, status = 1, 2
    ends = [(long_transfer, REGS.EV_END_COMPLETED), (status, REGS.EV_END_SKIPPED),
            (long_transfer, REGS.EV_END_SKIPPED), (status, REGS.EV_END_SKIPPED),
            (long_transfer, REGS.EV_END_COMPLETED), (status, REGS.EV_END_COMPLETED)]
    errors = []
    bench = None
    for number, (offset, early) in enumerate(rounds):
        name = f"out_of_order_entry_skipped_{offset}" + ("_early_ticks" if any(early) else "")
        if bench is None:
            bench, scenario = await open_scenario(dut, name, **settings)
        else:
            scenario = await next_scenario(bench, name, **settings)
        rng = rng_for(44 + number)
        good_rts(scenario, rng)
        scenario.add(long_transfer, make_descriptor(scenario, rng, "rt_bc", 3, 0, words=32, log_success=True))
        scenario.add(status, Descriptor(mode_command(4, 1, MODE_TRANSMIT_STATUS), preferred_bus=1,
                                        log_success=True))
        scenario.schedule(0, long_transfer, 1000)
        scenario.schedule(0, status, offset)
        await scenario.load()
        now = bench.now()
        cycles = [now + 4000]
        for clocks in early:
            cycles.append(cycles[-1] + period - clocks)
        await begin_ticks(scenario, cycles, start_time=now + 2000)
        await finish(scenario, 2000)
        model = await check_run(scenario)

        checker = scenario.checker
        ticks = scenario.ticks
        first = next(message for message in model.messages if message.index == long_transfer)
        checker.expect(first.end > ticks[2], f"model: the first RT-BC ends at {first.end}, before the third tick"
                                             f" at {ticks[2]}")
        check_end_order(checker, model, scenario.log.entries)
        logged = [(entry.index, entry.code) for entry in scenario.log.entries if entry.code in END_CODES]
        checker.equal(logged, ends, "end records in log order")
        checker.equal(decode_result(scenario.last_rows[status])["outcome"], 0, "mode code outcome")
        checker.equal({key: scenario.counters[key] for key in ("skipped", "late", "overrun")},
                      {"skipped": 3, "late": 1, "overrun": 2}, "CNT_SKIPPED, CNT_LATE and CNT_OVERRUN")

        # the mode code runs once, in frame 2
        runs = trial_starts(bench, ticks[0], 1 << 64, scenario.descriptors[status].command1)
        checker.equal(len(runs), 1, "starts of the mode code")
        records = [entry for entry in scenario.log.entries if entry.code == REGS.EV_OUT_OF_ORDER]
        checker.equal([(entry.index, entry.detail) for entry in records], [(status, offset)],
                      "OUT_OF_ORDER records (index, offset)")
        if runs and records:
            tag = records[0].tag
            checker.expect(ticks[2] < tag <= runs[0] + LOG_LATENCY,
                           f"OUT_OF_ORDER tagged {tag}, outside frame 2 up to its start at {runs[0]}")
        errors += [f"{name}: {error}" for error in checker.errors]
    assert not errors, f"{len(errors)} mismatches:\n  " + "\n  ".join(errors[:40])


async def start_time_case(bench, scenario, rng, name, ticks_before, offset_from_sync):
    """START_TIME set `offset_from_sync` clocks after the sync cycle of the tick
    `ticks_before` ticks after ENABLE; frames must begin at the first tick
    whose sync cycle is at or past START_TIME."""
    period = scenario.settings.minor_period
    good_rts(scenario, rng)
    for minor in range(3):
        scenario.add(minor + 1, plain(scenario, minor + 3, 2, bus=minor & 1))
        scenario.schedule(minor, minor + 1, 500 + 100 * minor)
    await scenario.load()
    first = bench.now() + 4000
    cycles = [first + k * period for k in range(ticks_before + 4)]
    start_time = cycles[ticks_before] + offset_from_sync
    begins = next(k for k, cycle in enumerate(cycles) if cycle >= start_time)
    await begin_ticks(scenario, cycles, start_time=start_time)
    checker = scenario.checker
    all_ticks = scenario.ticks
    await bench.wait_until(all_ticks[begins] - 200)
    status = await scenario.host.reg_read(REGS.STATUS)
    checker.expect(not status & REGS.STATUS_RUNNING, f"{name}: STATUS.RUNNING before the first frame")
    await bench.wait_until(all_ticks[begins + 1] + 2000)
    await check_frame_status(scenario, all_ticks[begins + 1], 1, name)
    scenario.ticks = all_ticks[begins:]
    scenario.frames = len(scenario.ticks)
    await finish(scenario)
    await check_run(scenario)


@cocotb.test()
async def start_time_picks_the_first_frame(dut):
    """Frame 0 begins at the first tick at or after START_TIME, not at the first tick after ENABLE."""
    rng = rng_for(6)
    settings = dict(minor_period=8000, minor_count=3)
    bench, scenario = await open_scenario(dut, "start_time_on_a_sync_cycle", **settings)
    await start_time_case(bench, scenario, rng, "START_TIME on the sync cycle of the third tick", 3, 0)
    scenario.checker.check()
    scenario = await next_scenario(bench, "start_time_past_a_sync_cycle", **settings)
    await start_time_case(bench, scenario, rng, "START_TIME two clocks after the sync cycle of the second tick",
                          2, 2)
    scenario.checker.check()
    scenario = await next_scenario(bench, "start_time_in_the_past", **settings)
    await start_time_case(bench, scenario, rng, "START_TIME long past", 0, -50_000)
    scenario.checker.check()


@cocotb.test()
async def registers_changed_after_capture(dut):
    """TIMEOUT, GAP and a policy raised while the previous message runs: the captured entry keeps the old
    values for its timing and retries, the entry after it takes the new ones."""
    rng = rng_for(7)
    bench, scenario = await open_scenario(dut, "registers_changed_after_capture", minor_period=40_000,
                                          minor_count=1, gap=200, timeout=600, resp_min=200)
    good_rts(scenario, rng, 300, 550)
    scenario.behave(9, Behaviour(MUTE))
    scenario.behave(10, Behaviour(MUTE))
    scenario.settings.policies[1] = Policy(1, True, no_response=True)
    scenario.add(1, plain(scenario, 3, 1))
    scenario.add(2, plain(scenario, 9, 2, policy=1))
    scenario.add(3, plain(scenario, 10, 2, policy=1))
    for index, offset in ((1, 1000), (2, 12_000), (3, 26_000)):
        scenario.schedule(0, index, offset)
    await scenario.load()
    await scenario.begin(1)
    await bench.wait_until(scenario.ticks[0] + 1000 + 2000)
    new = replace(scenario.settings, timeout=1200, gap=500,
                  policies=[replace(policy) for policy in scenario.settings.policies])
    new.policies[1] = Policy(2, True, no_response=True)
    await scenario.host.reg_write(REGS.TIMEOUT, new.timeout)
    changed = bench.axi.last_write_time
    await scenario.host.reg_write(REGS.GAP, new.gap)
    await scenario.host.reg_write(REGS.policy(1), new.policies[1].register())
    await finish(scenario)
    model = await check_run(scenario, changes=[(changed, new)])
    attempts = {message.index: len(message.attempts) for message in model.messages}
    scenario.checker.equal(attempts, {1: 1, 2: 2, 3: 3}, "attempts the model gives for the case")
    scenario.checker.check()


@cocotb.test()
async def large_minor_period_with_a_start_near_the_frame_end(dut):
    """MINOR_PERIOD near 2^24, an entry 30,000 clocks before the frame end, and an aperiodic head checked
    where a 24-bit fit sum would wrap: it must wait for the next frame."""
    rng = rng_for(8)
    period = (1 << 24) - 1
    bench, scenario = await open_scenario(dut, "large_minor_period_with_a_start_near_the_frame_end",
                                          minor_period=period, minor_count=2, gap=200, timeout=900)
    good_rts(scenario, rng)
    scenario.settings.policies[2] = Policy(7, True, no_response=True, format=True)
    scenario.add(1, plain(scenario, 3, 2))
    scenario.add(2, plain(scenario, 4, 2, bus=1))
    scenario.add(3, make_descriptor(scenario, rng, "rt_bc", 6, 0, words=32))
    scenario.descriptors[3].policy = 2
    near_end = period - 30_000
    scenario.schedule(0, 1, 1000)
    scenario.schedule(0, 2, near_end)
    length = span(scenario, scenario.descriptors[3])
    pushed_at = (1 << 24) - length - scenario.settings.gap + 50_000
    total = pushed_at + length + scenario.settings.gap
    assert total > near_end and total % (1 << 24) <= near_end, "the case must wrap a 24-bit fit sum"
    await scenario.load()
    await scenario.begin(2, aperiodic=True)
    await bench.wait_until(scenario.ticks[0] + pushed_at)
    await scenario.host.reg_write(REGS.APER_PUSH, 3)
    pushed = bench.axi.last_write_time
    await finish(scenario)
    model = await check_run(scenario, pushes=[(pushed, 3)])
    runs = [message for message in model.messages if message.index == 3]
    scenario.checker.expect(runs and runs[0].attempts and runs[0].attempts[0].start >= scenario.ticks[1],
                            "the model must place the aperiodic message in the second frame")
    scenario.checker.check()


@cocotb.test()
async def enable_clear_drops_the_entry_captured_ahead(dut):
    """ENABLE cleared while the last message of a frame runs and the next frame's first entry is already
    captured ahead, then set again with START_TIME after that entry's row was rewritten: the captured entry
    never ends, and in the new frames every entry starts once at T0 + offset from a fresh capture."""
    await enable_clear_with_the_next_entry_captured(dut, "enable_clear_drops_the_entry_captured_ahead", 1000)


@cocotb.test()
async def enable_clear_drops_the_entry_accepted_early(dut):
    """The stimulus of enable_clear_drops_the_entry_captured_ahead with ENABLE cleared 9000 clocks after the
    last message of the frame started, when it has ended and the next frame's entry at offset 0 has been
    accepted early and waits for its tick: that entry is withdrawn and never ends or starts, and the new frames
    run as before."""
    await enable_clear_with_the_next_entry_captured(dut, "enable_clear_drops_the_entry_accepted_early", 9000)


async def enable_clear_with_the_next_entry_captured(dut, name, clear_after):
    rng = rng_for(9)
    period = 20_000
    bench, scenario = await open_scenario(dut, name, minor_period=period, minor_count=2, gap=200, timeout=900)
    good_rts(scenario, rng)
    scenario.add(1, plain(scenario, 3, 2))
    scenario.add(2, plain(scenario, 4, 1, bus=1))
    scenario.add(3, plain(scenario, 5, 1))
    scenario.add(4, plain(scenario, 6, 4, bus=1))
    rewritten = scenario.add(5, plain(scenario, 7, 3, bus=1))
    last_offset = 8000
    for minor, index, offset in ((0, 1, 0), (0, 2, 9000), (1, 3, 1000), (1, 4, last_offset)):
        scenario.schedule(minor, index, offset)
    await scenario.load()

    # two frames, two sync pulses while disabled, then frames again from START_TIME
    first = bench.now() + 3000
    cycles = [first + k * period for k in range(8)]
    await begin_ticks(scenario, cycles)
    ticks = scenario.ticks
    resumed = ticks[4:]
    checker = scenario.checker
    host = scenario.host

    await bench.wait_until(ticks[1] + last_offset + clear_after)
    if clear_after > 1000:
        status = await host.reg_read(REGS.STATUS)
        checker.expect(status & REGS.STATUS_MESSAGE, f"STATUS 0x{status:x}: the next frame's entry is not accepted")
    stopped = await bench.enable(on=False)
    dropped_row = await host.read_result(1)

    await bench.wait_until(cycles[3] + 5000)
    await host.write_descriptor(1, rewritten.row())
    written = bench.axi.last_write_time
    await host.reg_write(REGS.START_TIME_LO, cycles[4] & 0xFFFFFFFF)
    await host.reg_write(REGS.START_TIME_HI, cycles[4] >> 32)
    checker.equal(decode_result(await host.read_result(1))["end_count"], decode_result(dropped_row)["end_count"],
                  "end count of the entry captured ahead while frames were stopped")
    enabled = await bench.enable()

    scenario.ticks = ticks[:2] + resumed
    scenario.frames = len(scenario.ticks)
    await finish(scenario)
    await scenario.collect()
    model = predict(scenario)
    model.write_row(written, 1, rewritten)
    model.run_schedule(scenario.lists, ticks[:2], 2, stop=stopped, aperiodic=False)
    model.run_schedule(scenario.lists, resumed, len(resumed), enable=enabled)
    await verify(scenario, model)

    last = scenario.descriptors[4].command1
    running = [start for _, start, item in bench.starts()
               if ticks[1] <= start < stopped and item.words and item.words[0].data == last]
    checker.expect(running, "the last entry of the frame had not started when ENABLE was cleared")
    commands = {index: descriptor.command1 for index, descriptor in scenario.descriptors.items()}
    commands[1] = rewritten.command1
    starts = [(start, item.words[0].data) for _, start, item in bench.starts() if start > stopped and item.words]
    for entry in schedule_entries(scenario.lists, resumed, scenario.settings.minor_count):
        end = entry.next_tick or resumed[-1] + period
        seen = [start for start, word in starts
                if resumed[entry.frame] <= start < end and word == commands[entry.index]]
        what = f"descriptor {entry.index} in frame {entry.frame} after ENABLE was set again"
        checker.equal(len(seen), 1, f"{what}: starts")
        checker.expect(seen and abs(seen[0] - entry.target) <= 1,
                       f"{what}: started at {seen}, T0 + offset is {entry.target}")
    stale = [start for start, word in starts if word == scenario.descriptors[1].command1]
    checker.equal(stale, [], "starts of the row the dropped capture held")
    checker.check()


@cocotb.test()
async def enable_clear_with_a_descriptor_error_captured_ahead(dut):
    """MINOR_COUNT 2: minor 0 holds descriptor 1, with a descriptor error, and descriptor 2 at 9000, minor 1
    holds descriptors 3 and 4 at 1000 and 5000. ENABLE is cleared at frame-1 time 17000, after descriptor 4 has
    ended, with descriptor 1 at offset 30 or at 3000. At 30 it is accepted early, before its frame begins, and
    ends as DESC_ERROR at once, right after descriptor 4; descriptor 2, then captured ahead, is dropped. At 3000
    descriptor 1 is captured ahead and dropped without an end. Nothing ends after the clear."""
    period = 20_000
    clear_at = 17_000
    bench = None
    checkers = []
    for number, offset in enumerate((30, 3000)):
        name = f"enable_clear_with_a_descriptor_error_captured_ahead_{offset}"
        settings = dict(minor_period=period, minor_count=2, gap=200, timeout=900)
        if bench is None:
            bench, scenario = await open_scenario(dut, name, **settings)
        else:
            scenario = await next_scenario(bench, name, **settings)
        rng = rng_for(13 + number)
        good_rts(scenario, rng)
        scenario.add(1, plain(scenario, 5, 4))
        scenario.descriptors[1].buffer0 = REGS.DATA_ROW_BASE - 1
        scenario.add(2, plain(scenario, 4, 1, bus=1, log_success=True))
        scenario.add(3, plain(scenario, 7, 1, log_success=True))
        scenario.add(4, plain(scenario, 6, 4, bus=1, log_success=True))
        for minor, index, at in ((0, 1, offset), (0, 2, 9000), (1, 3, 1000), (1, 4, 5000)):
            scenario.schedule(minor, index, at)
        await scenario.load()
        first = bench.now() + 3000
        await begin_ticks(scenario, [first + k * period for k in range(2)])
        ticks = scenario.ticks
        host = scenario.host
        checker = scenario.checker

        await bench.wait_until(ticks[1] + clear_at - 200)
        before = {index: decode_result(await host.read_result(index)) for index in scenario.descriptors}
        counters = await read_counters(host)
        stopped = await bench.enable(on=False)
        await settle(bench)
        await scenario.collect()

        what = f"descriptor 1 at offset {offset}"
        early = offset < 64
        ends = {index: (decode_result(row)["end_count"] - end_count(scenario.first_rows[index])) & 0xFF
                for index, row in scenario.last_rows.items()}
        checker.equal(ends, {1: 1 + early, 2: 1, 3: 1, 4: 1}, f"{what}: ends")
        for index, row in scenario.last_rows.items():
            checker.equal(decode_result(row), before[index], f"{what}: descriptor {index} result after the clear")
        checker.equal(await read_counters(host), counters, f"{what}: counters after the clear")
        checker.equal(decode_result(scenario.last_rows[1])["outcome"], DESC_ERROR, f"{what}: outcome")
        records = [(item.index, item.code, item.tag) for item in scenario.log.entries if item.code in END_CODES]
        checker.equal([(index, code) for index, code, _ in records],
                      [(1, REGS.EV_END_FAILED), (2, REGS.EV_END_COMPLETED), (3, REGS.EV_END_COMPLETED),
                       (4, REGS.EV_END_COMPLETED)] + [(1, REGS.EV_END_FAILED)] * early, f"{what}: end records")
        late = [tag for _, _, tag in records if tag > stopped]
        checker.equal(late, [], f"{what}: end records after the clear")
        if early and len(records) == 5:
            after = records[4][2] - records[3][2]
            checker.expect(0 <= after <= LOG_LATENCY,
                           f"{what}: DESC_ERROR recorded {after} clocks after descriptor 4 ended")
        commands = {scenario.descriptors[index].command1: index for index in scenario.descriptors}
        seen = [commands.get(item.words[0].data) for _, _, item in bench.starts() if item.words]
        checker.equal(seen, [2, 3, 4], f"{what}: descriptors on the bus")
        checkers.append(checker)
    for checker in checkers:
        checker.check()


async def write_start_time(host, time):
    await host.reg_write(REGS.START_TIME_LO, time & 0xFFFFFFFF)
    await host.reg_write(REGS.START_TIME_HI, time >> 32)


@cocotb.test()
async def enable_clear_swept_across_an_early_offer_waiting_for_the_engine(dut):
    """MINOR_COUNT 1 with descriptor 1 at offset 40 and descriptor 2 at 5000. The next frame's descriptor 1 is
    offered as soon as descriptor 2 ends and waits while the health table takes descriptor 2's result. ENABLE is
    cleared from 1 clock before to 8 after descriptor 2's end record, and set again for the next sync, late in
    the frame or by the next host write: the offered entry never starts or ends, and every frame starts
    descriptor 1 once at T0 + 40."""
    rng = rng_for(16)
    period = 20_000
    restart = 17_000
    trials = [(delta, again) for again in (False, True) for delta in range(-1, 9)]
    bench, scenario = await open_scenario(dut, "enable_clear_swept_across_an_early_offer_waiting_for_the_engine",
                                          minor_period=period, minor_count=1, gap=200, timeout=900)
    good_rts(scenario, rng)
    early, fixed = 1, 2
    scenario.add(early, plain(scenario, 5, 1, log_success=True))
    scenario.add(fixed, plain(scenario, 6, 1, bus=1, log_success=True))
    scenario.schedule(0, early, 40)
    scenario.schedule(0, fixed, 5000)
    await scenario.load()
    first = bench.now() + 3000
    await begin_ticks(scenario, [first + k * period for k in range(len(trials) + 2)])
    ticks = scenario.ticks
    host = scenario.host

    await bench.wait_until(ticks[0] + restart)
    fixed_end = [entry.tag for entry in await scenario.log.drain() if entry.index == fixed][-1] - ticks[0]
    clears = []
    for (delta, again), t0, following in zip(trials, ticks[1:], ticks[2:]):
        await bench.wait_until(t0 + fixed_end + delta - 2)
        clears.append(await bench.enable(on=False))
        if again:
            await bench.enable()
            continue
        await bench.wait_until(t0 + restart)
        await write_start_time(host, following - 1)
        await bench.enable()
    await finish(scenario)
    await scenario.collect()

    checker = scenario.checker
    command = scenario.descriptors[early].command1
    reached = set()
    for (delta, again), t0, following, cleared in zip(trials, ticks[1:], ticks[2:], clears):
        what = f"ENABLE cleared {delta:+d} from descriptor 2's end record{' and set again' if again else ''}"
        low, high = t0 - period + restart, following - period + restart
        records = [entry for entry in scenario.log.entries if low <= entry.tag < high]
        ends = [entry.tag for entry in records if entry.index == fixed]
        checker.equal(len(ends), 1, f"{what}: descriptor 2 ends")
        reached.update(cleared - tag for tag in ends)
        late = [(REGS.event_name(entry.code), entry.index) for entry in records
                if entry.tag > cleared and entry.index != fixed]
        checker.equal(late, [], f"{what}: records after the clear")
        starts = [start - t0 for _, start, item in bench.starts()
                  if t0 <= start < high and item.words and item.words[0].data == command]
        checker.expect(len(starts) == 1 and abs(starts[0] - 40) <= 1, f"{what}: descriptor 1 started at T0 + {starts}")
    checker.expect(set(range(1, 7)) <= reached, f"clears after descriptor 2's end record {sorted(reached)}")
    checker.check()


async def long_message_frames(dut, name, seed):
    """Three minor frames of 12000 clocks with three one-word BC-RTs each, the
    first of frame 0 a 32-word RT-BC (descriptor 0) at offset 100 that
    outlasts three frames, and the sync strobe running; returns the bench,
    the scenario and the first sync cycle."""
    rng = rng_for(seed)
    period = 12_000
    bench, scenario = await open_scenario(dut, name, minor_period=period, minor_count=3)
    good_rts(scenario, rng)
    scenario.add(0, make_descriptor(scenario, rng, "rt_bc", 3, 0, words=32, log_success=True))
    for index in range(1, 9):
        scenario.add(index, plain(scenario, index + 3, 1, bus=index & 1))
    for index, offset in ((0, 100), (1, 4000), (2, 8000)):
        scenario.schedule(0, index, offset)
    for minor in (1, 2):
        for number, offset in enumerate((1000, 5000, 9000)):
            scenario.schedule(minor, 3 * minor + number, offset)
    await scenario.load()
    await scenario.program()
    scenario.reader = start_log_reader(bench, scenario.log)
    first = bench.now() + 3000
    await bench.sync(first, period)
    return bench, scenario, first


async def enable_frame_zero(bench, host, first, period):
    """Frame 0 from the first tick at least 2000 clocks ahead; returns its T0
    and the answer time of the ENABLE write."""
    ahead = bench.now() + 2000 - first
    t0 = first + 1 + period * -(-ahead // period)
    await write_start_time(host, t0 - 1)
    return t0, await bench.enable()


async def restart(bench, host, stop_at, start_time):
    """ENABLE cleared at `stop_at`, then START_TIME written and ENABLE set
    again; returns the answer times of the clear and the set."""
    await bench.wait_until(stop_at)
    stopped = await bench.enable(on=False)
    await write_start_time(host, start_time)
    return stopped, await bench.enable()


async def clear_until_quiet(scenario, at, what):
    """ENABLE cleared at `at`, then quiet buses, with frames stopped and
    FRAME_STATUS 0; returns the answer time of the clear."""
    bench = scenario.bench
    host = scenario.host
    checker = scenario.checker
    await bench.wait_until(at)
    cleared = await bench.enable(on=False)
    await settle(bench)
    status = await host.reg_read(REGS.STATUS)
    checker.expect(not status & REGS.STATUS_RUNNING, f"{what}: STATUS.RUNNING set after the clear")
    checker.equal(await host.reg_read(REGS.FRAME_STATUS), 0, f"{what}: FRAME_STATUS after the clear")
    return cleared


@cocotb.test()
async def enable_cleared_again_after_a_restart_inside_one_message(dut):
    """Frame 0 starts a 32-word RT-BC and ENABLE is cleared 5000 clocks in, which skips the rest of frame 0. START_TIME
    is set 10000 clocks after that T0 and ENABLE set again, so frame 0 begins anew at the next tick while the RT-BC
    still runs, and ENABLE is cleared a second time at one of four points of that frame. The second clear must skip
    the three entries of the new frame 0, once each after the RT-BC, and end nothing of frames 1 and 2."""
    bench, scenario, first = await long_message_frames(
        dut, "enable_cleared_again_after_a_restart_inside_one_message", 10)
    period = scenario.settings.minor_period
    host = scenario.host
    checker = scenario.checker
    runs = []
    for clear_at in (500, 4500, 8500, 11_500):
        t0, enabled = await enable_frame_zero(bench, host, first, period)
        stopped, resumed = await restart(bench, host, t0 + 5000, t0 + 10_000)

        restart_tick = t0 + period
        what = f"second clear {clear_at} clocks into the new frame 0"
        await bench.wait_until(restart_tick + 300)
        await check_frame_status(scenario, restart_tick, 0, what)
        cleared = await clear_until_quiet(scenario, restart_tick + clear_at, what)
        runs.append((t0, enabled, stopped, restart_tick, resumed, cleared))
    bench.sync_off()

    await scenario.collect()
    scenario.ticks = [tick for t0, _, _, restart_tick, _, _ in runs for tick in (t0, restart_tick)]
    model = predict(scenario)
    for t0, enabled, stopped, restart_tick, resumed, cleared in runs:
        model.run_schedule(scenario.lists, [t0], 1, enable=enabled, stop=stopped, aperiodic=False)
        model.run_schedule(scenario.lists, [restart_tick], 1, enable=resumed, stop=cleared, aperiodic=False)
    trial = [(0, REGS.EV_END_COMPLETED)] + [(index, REGS.EV_END_SKIPPED) for index in (1, 2, 0, 1, 2)]
    ends = [(entry.index, entry.code) for entry in scenario.log.entries if entry.code in END_CODES]
    checker.equal(ends, trial * len(runs), "end records in log order")
    check_end_order(checker, model, scenario.log.entries)
    await verify(scenario, model, late=False)
    checker.check()


@cocotb.test()
async def enable_cleared_after_two_restarts_inside_one_message(dut):
    """The RT-BC of frame 0 runs on while frames are stopped and started again with START_TIME twice, each stop
    3000 or 5000 clocks into frame 0 and each start at the next tick, so frame 0 begins three times inside the
    RT-BC. ENABLE is then cleared early or late in the last frame 0, or after the tick that begins frame 1. Every
    stop, and that tick, must skip the entries of the frame the last tick began, once each after the RT-BC, and
    end nothing of a frame that never began."""
    bench, scenario, first = await long_message_frames(dut, "enable_cleared_after_two_restarts_inside_one_message",
                                                      11)
    period = scenario.settings.minor_period
    host = scenario.host
    checker = scenario.checker
    runs = []
    for clear_at in (500, 11_500, period + 3000):
        t0, enabled = await enable_frame_zero(bench, host, first, period)
        stopped, resumed = await restart(bench, host, t0 + 5000, t0 + 10_000)
        second = t0 + period
        what = f"clear {clear_at} clocks after the second restart"
        await bench.wait_until(second + 300)
        await check_frame_status(scenario, second, 0, f"{what}, first restart")
        paused, again = await restart(bench, host, second + 3000, second + 10_000)

        third = second + period
        ticks = [third + period * frame for frame in range(1 + clear_at // period)]
        for frame, tick in enumerate(ticks):
            await bench.wait_until(tick + 300)
            await check_frame_status(scenario, tick, frame, f"{what}, frame {frame}")
        cleared = await clear_until_quiet(scenario, third + clear_at, what)
        runs.append(([t0], enabled, stopped))
        runs.append(([second], resumed, paused))
        runs.append((ticks, again, cleared))
    bench.sync_off()

    await scenario.collect()
    scenario.ticks = [tick for ticks, _, _ in runs for tick in ticks]
    model = predict(scenario)
    for ticks, enabled, stopped in runs:
        model.run_schedule(scenario.lists, ticks, len(ticks), enable=enabled, stop=stopped, aperiodic=False)
    expected = []
    for ticks, _, cleared in runs[2::3]:
        long_runs = [message for message in model.messages
                     if message.index == 0 and message.attempts and message.attempts[0].start < ticks[0]]
        checker.expect(long_runs and long_runs[-1].end > cleared,
                       f"model: the RT-BC must still run at the clear at {cleared}")
        skipped = (1, 2) + (0, 1, 2) * 2 + (3, 4, 5) * (len(ticks) - 1)
        expected += [(0, REGS.EV_END_COMPLETED)] + [(index, REGS.EV_END_SKIPPED) for index in skipped]
    ends = [(entry.index, entry.code) for entry in scenario.log.entries if entry.code in END_CODES]
    checker.equal(ends, expected, "end records in log order")
    check_end_order(checker, model, scenario.log.entries)
    await verify(scenario, model, late=False)
    checker.check()


@cocotb.test()
async def early_tick_before_a_short_offset(dut):
    """Each tick after the first comes 300 or 700 clocks before MINOR_PERIOD has passed, and each frame holds one
    BC-RT at offset 0, 3, 6, 10 or 40. The next frame's entry is accepted ahead of its tick, so every start must be
    within a clock of T0 + offset, with no LATE_START; the deviation seen for each offset is reported."""
    rng = rng_for(12)
    period = 12_000
    offsets = (0, 3, 6, 10, 40)
    early = (300,) * len(offsets) + (700,) * len(offsets)
    bench, scenario = await open_scenario(dut, "early_tick_before_a_short_offset", minor_period=period,
                                          minor_count=len(offsets), gap=200, timeout=900)
    good_rts(scenario, rng)
    for minor, offset in enumerate(offsets):
        scenario.add(minor + 1, plain(scenario, minor + 3, 1, bus=minor & 1, log_success=True))
        scenario.schedule(minor, minor + 1, offset)
    await scenario.load()
    cycles = [bench.now() + 3000]
    for clocks in early:
        cycles.append(cycles[-1] + period - clocks)
    await begin_ticks(scenario, cycles)
    for frame, tick in enumerate(scenario.ticks):
        await bench.wait_until(tick + 6000)
        await check_frame_status(scenario, tick, frame % len(offsets), f"frame {frame}")
    await finish(scenario)
    model = await check_run(scenario)

    checker = scenario.checker
    check_end_order(checker, model, scenario.log.entries)
    entries = schedule_entries(scenario.lists, scenario.ticks, len(offsets), scenario.frames)
    deviations = start_deviations(scenario)
    checker.equal(len(deviations), len(entries), "scheduled starts")
    seen = {offset: [] for offset in offsets}
    for frame, deviation in enumerate(deviations):
        offset = offsets[frame % len(offsets)]
        checker.expect(abs(deviation) <= 1, f"frame {frame} offset {offset}: started {deviation:+d} clocks from"
                                            f" T0 + offset")
        if frame:
            seen[offset].append(deviation)
    check_on_time(checker, scenario, model)
    for offset, values in seen.items():
        dut._log.info(f"offset {offset}: start minus T0 + offset after early ticks {values}")
    checker.check()


def early_tick_cycles(first, period, groups, early):
    """Sync cycles from `first` on, in groups of four after it: three come the
    next of `early` clocks before MINOR_PERIOD has passed since the one before
    and one exactly MINOR_PERIOD after it, at a place in the group that moves
    back by one each group."""
    amounts = cycle(early)
    cycles = [first]
    for group in range(groups):
        exact = 3 - group % 4
        for place in range(4):
            cycles.append(cycles[-1] + period - (0 if place == exact else next(amounts)))
    return cycles


@cocotb.test()
async def early_ticks_before_transmit_status_at_short_offsets(dut):
    """MINOR_PERIOD 20000, MINOR_COUNT 4 and CTRL = ENABLE alone; each minor frame's list holds one transmit-status
    mode code at an offset from 0 to 6, two rounds covering every offset. START_TIME lies a little ahead, and of
    every four ticks after the first three come 64 to 8000 clocks before MINOR_PERIOD has passed and one exactly at
    it. Every entry must start within a clock of T0 + offset, also right after an early tick, with no LATE_START,
    against the model and at the pins."""
    rng = rng_for(13)
    period = 20_000
    rounds = ((0, 3, 6, 1), (5, 2, 4, 0))
    early = (64, 8000, 2500, 700, 6000, 150, 4000, 7999, 1200, 65, 5000, 300, 3000)
    groups = 8
    errors = []
    seen = {offset: [] for minors in rounds for offset in minors}
    bench = None
    for number, offsets in enumerate(rounds):
        name = f"early_ticks_before_transmit_status_{number}"
        settings = dict(minor_period=period, minor_count=len(offsets))
        if bench is None:
            bench, scenario = await open_scenario(dut, name, **settings)
        else:
            scenario = await next_scenario(bench, name, **settings)
        good_rts(scenario, rng)
        for minor, offset in enumerate(offsets):
            status = mode_command(minor + 3, 1, MODE_TRANSMIT_STATUS)
            scenario.add(minor + 1, Descriptor(status, preferred_bus=minor & 1))
            scenario.schedule(minor, minor + 1, offset)
        await scenario.load()
        now = bench.now()
        cycles = early_tick_cycles(now + 4000, period, groups, early)
        await begin_ticks(scenario, cycles, start_time=now + 2000)
        await finish(scenario)
        model = await check_run(scenario)

        checker = scenario.checker
        entries = schedule_entries(scenario.lists, scenario.ticks, len(offsets), scenario.frames)
        deviations = start_deviations(scenario)
        checker.equal(len(deviations), len(entries), "scheduled starts")
        for frame, deviation in enumerate(deviations):
            offset = offsets[frame % len(offsets)]
            ahead = period - (scenario.ticks[frame] - scenario.ticks[frame - 1]) if frame else None
            checker.expect(abs(deviation) <= 1, f"frame {frame} offset {offset}, tick {ahead} clocks early:"
                                                f" started {deviation:+d} clocks from T0 + offset")
            if ahead:
                seen[offset].append((ahead, deviation))
        check_on_time(checker, scenario, model)
        errors += [f"round {number}: {error}" for error in checker.errors]
    for offset, values in sorted(seen.items()):
        dut._log.info(f"offset {offset}: (clocks early, start minus T0 + offset) after early ticks {values}")
    missing = [offset for offset in range(7) if not seen.get(offset)]
    assert not missing, f"offsets {missing} never followed an early tick"
    assert not errors, f"{len(errors)} mismatches:\n  " + "\n  ".join(errors[:40])


@cocotb.test()
async def overrun_logged_while_the_earlier_frames_skip_ends_pass(dut):
    """MINOR_COUNT 3: minor 0 holds a 32-word RT-BC at 1000 and four BC-RTs after it, minor 1 two BC-RTs beyond
    its tick, minor 2 nothing. Tick 1 withdraws the four while the RT-BC runs, and tick 2 comes from 20 clocks
    before to 60 after the RT-BC's End, also while their ends still pass the retry engine. Tick 2 withdraws
    minor 1's entries, so it must log FRAME_OVERRUN for frame 1 and count it every time."""
    period = 20_000
    response = 400
    offset = 1000
    end = offset + 1248 + response + 32 * 1280 + 1184
    settings = dict(minor_period=period, minor_count=3, gap=200, timeout=900)
    bench = None
    errors = []
    for number, after_end in enumerate((-20, 20, 27, 33, 40, 60)):
        name = f"overrun_logged_while_the_earlier_frames_skip_ends_pass_{number}"
        bench, scenario = await fresh_scenario(dut, bench, name, **settings)
        rng = rng_for(40 + number)
        good_rts(scenario, rng)
        scenario.behave(3, Behaviour(Reply(response_time=response)))
        scenario.add(1, make_descriptor(scenario, rng, "rt_bc", 3, 0, words=32, log_success=True))
        for index in range(2, 8):
            scenario.add(index, plain(scenario, index + 2, 1, bus=index & 1, log_success=True))
        for minor, index, at in ((0, 1, offset), (0, 2, 5000), (0, 3, 9000), (0, 4, 9500), (0, 5, 9600),
                                 (1, 6, 30_000), (1, 7, 35_000)):
            scenario.schedule(minor, index, at)
        await scenario.load()
        first = bench.now() + 3000
        await begin_ticks(scenario, [first, first + period, first + end + after_end])
        await finish(scenario)
        await check_run(scenario)

        checker = scenario.checker
        what = f"tick 2 {after_end:+d} clocks from the End"
        ticks = scenario.ticks
        overruns = [entry.detail & 0x3F for entry in scenario.log.entries for tick in ticks[1:]
                    if entry.code == REGS.EV_FRAME_OVERRUN and 0 <= entry.tag - tick <= LOG_LATENCY]
        checker.equal(overruns, [0, 1], "FRAME_OVERRUN frames")
        skipped = [entry.index for entry in scenario.log.entries if entry.code == REGS.EV_END_SKIPPED]
        checker.equal(skipped, [2, 3, 4, 5, 6, 7], "skipped entries")
        errors += [f"{what}: {error}" for error in checker.errors]
    assert not errors, f"{len(errors)} mismatches:\n  " + "\n  ".join(errors[:40])
