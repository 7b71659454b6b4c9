import random

import cocotb

from bench import Bench, start_log_reader
from model import Descriptor, Settings, decode_result
from model_host import HostModel
from monitors import (check_late_starts, check_one_transmitter, compare_counters, compare_health, compare_log,
                      compare_results, compare_starts, schedule_entries)
from regs import REGS
from rt import Behaviour, Reply, build_response, command
from scenario import Scenario
from transfers import make_descriptor

KINDS = ("bc_rt", "rt_bc", "rt_rt", "mode", "mode_bc_data", "mode_rt_data")
END_CODES = (REGS.EV_END_COMPLETED, REGS.EV_END_FAILED, REGS.EV_END_SKIPPED)


async def open_scenario(dut, name, seed=None, **settings):
    seed = cocotb.RANDOM_SEED if seed is None else seed
    bench = Bench(dut, seed=seed)
    await bench.start()
    await bench.wait_clear()
    settings.setdefault("demote_n", 0)
    scenario = Scenario(bench, Settings(**settings), name)
    return bench, scenario


async def next_scenario(bench, name, **settings):
    """A fresh scenario on the same bench after a reset."""
    await bench.reset()
    await bench.wait_clear()
    bench.new_round()
    settings.setdefault("demote_n", 0)
    return Scenario(bench, Settings(**settings), name)


async def fresh_scenario(dut, bench, name, **settings):
    """A scenario on a new bench, or on `bench` after a reset."""
    if bench is None:
        return await open_scenario(dut, name, **settings)
    return bench, await next_scenario(bench, name, **settings)


def good_rts(scenario, rng, low=300, high=700):
    for rt in range(31):
        scenario.behave(rt, Behaviour(Reply(response_time=rng.randrange(low, high))))


def random_descriptor(scenario, rng, kind=None, words=None, bus=None, **flags):
    """A descriptor of a random transfer type to a random RT, broadcast
    forms included where the type has one."""
    kind = kind or rng.choice(KINDS)
    bus = rng.randrange(2) if bus is None else bus
    broadcast = kind in ("bc_rt", "rt_rt", "mode", "mode_bc_data") and rng.random() < 0.2
    rt = 31 if broadcast else rng.randrange(1, 31)
    sender = rng.randrange(1, 31) if kind == "rt_rt" else None
    while sender is not None and sender == rt:
        sender = rng.randrange(1, 31)
    descriptor = make_descriptor(scenario, rng, kind, rt, bus, words=words, sender=sender, **flags)
    if kind == "mode" and broadcast:
        descriptor.command1 = command(31, 0, 0, rng.choice((1, 3, 4, 5, 6, 7, 8)))
    return descriptor


def span(scenario, descriptor, settings=None):
    """Worst-case duration of a descriptor under the scenario's registers."""
    settings = settings or scenario.settings
    return descriptor.duration(settings, settings.policies[descriptor.policy])


def end_count(row):
    return decode_result(row)["end_count"]


def check_end_counts(checker, scenario, model):
    """Every end the model predicts, and no other, moved the end count."""
    expected = model.ends()
    bounds = {}
    for message in model.messages:
        settings = getattr(message, "snapshot", None) or scenario.settings
        bound = 1 + settings.policies[message.descriptor.policy].retries
        bounds[message.index] = max(bounds.get(message.index, 0), bound)
    for index, descriptor in sorted(scenario.descriptors.items()):
        before = end_count(scenario.first_rows[index])
        after = end_count(scenario.last_rows[index])
        checker.equal((after - before) & 0xFF, expected.get(index, 0) & 0xFF, f"descriptor {index}: ends")
        if after == before:
            continue
        bound = bounds.get(index, 1 + scenario.settings.policies[descriptor.policy].retries)
        attempts = decode_result(scenario.last_rows[index])["attempts"]
        checker.expect(attempts <= bound, f"descriptor {index}: {attempts} attempts, bound {bound}")


def start_deviations(scenario):
    """Start minus T0 + offset of every in-order scheduled entry, each matched
    to the first start of its command word inside its frame; entries with no
    such start are left out."""
    bench = scenario.bench
    entries = schedule_entries(scenario.lists, scenario.ticks, scenario.settings.minor_count, scenario.frames)
    starts = bench.starts()
    taken = set()
    deviations = []
    for entry in entries:
        if entry.out_of_order:
            continue
        command1 = scenario.descriptors[entry.index].command1
        frame_start = scenario.ticks[entry.frame]
        for number, (_, start, item) in enumerate(starts):
            if number in taken or not item.words or item.words[0].data != command1:
                continue
            if start < frame_start or (entry.next_tick is not None and start >= entry.next_tick):
                continue
            taken.add(number)
            deviations.append(start - entry.target)
            break
    return deviations


async def settle(bench, clocks=6000, limit=4_000_000):
    """Wait until neither bus line has moved for `clocks`."""
    waited = 0
    while waited < limit:
        await bench.sleep(clocks)
        waited += clocks
        if any(monitor.start_ps is not None for monitor in bench.lines):
            continue
        ends = [monitor.transmissions[-1].end_ps for monitor in bench.lines if monitor.transmissions]
        if not ends or bench.timebase.cycle(max(ends)) <= bench.now() - clocks:
            return
    raise AssertionError("the buses never went quiet")


async def run_frames(scenario, frames, aperiodic=False, lead=3000):
    await scenario.begin(frames, lead, aperiodic)
    await finish(scenario)


async def finish(scenario, clocks=6000):
    """The last tick, the last frame's entries and quiet buses."""
    bench = scenario.bench
    await scenario.stopper
    last = scenario.lists[(scenario.frames - 1) % scenario.settings.minor_count]
    await bench.wait_until(scenario.ticks[-1] + max((offset for _, offset in last), default=0) + 16)
    await settle(bench, clocks)


def predict(scenario, changes=(), **options):
    """The frame model for the scenario, anchored on the starts seen."""
    end_counts = {index: end_count(row) for index, row in scenario.first_rows.items()}
    model = HostModel(scenario.settings, scenario.descriptors, scenario.behaviours, end_counts, changes=changes,
                      **options)
    model.anchor(start for _, start, _ in scenario.bench.starts())
    return model


async def verify(scenario, model, health=True, buffers=True, late=True, data=True):
    """The run against the model, then the three invariants."""
    scenario.model = model
    checker = scenario.checker
    bench = scenario.bench
    compare_starts(checker, model, bench, scenario.buffer_words if data else None)
    compare_results(checker, model, scenario.last_rows)
    compare_counters(checker, model, scenario.counters)
    compare_log(checker, model, scenario.log.entries, scenario.overflow)
    if data:
        scenario.compare_data()
    if health:
        await compare_health(checker, model, scenario.host)
    check_one_transmitter(checker, bench)
    check_end_counts(checker, scenario, model)
    if late:
        entries = schedule_entries(scenario.lists, scenario.ticks, scenario.settings.minor_count, scenario.frames)
        check_late_starts(checker, bench, entries, scenario.descriptors, scenario.log.entries,
                          scenario.counters["late"], scenario.overflow)
    for problem in bench.rts.problems:
        checker.errors.append(problem)
    if buffers:
        await scenario.compare_received_buffers()
    scenario.dump()


async def check_run(scenario, pushes=(), changes=(), unasked=(), rows=(), **options):
    """Collect the run, predict it with the frame model and verify it."""
    await scenario.collect()
    model = predict(scenario, changes=changes)
    for time, index in pushes:
        model.push(time, index)
    for time, index, descriptor in rows:
        model.write_row(time, index, descriptor)
    for mid, word, bus in unasked:
        model.unasked_response(mid, word, bus)
    model.run_schedule(scenario.lists, scenario.ticks, scenario.frames)
    await verify(scenario, model, **options)
    return model


def check_on_time(checker, scenario, model):
    """No LATE_START record, CNT_LATE 0 and no late start in the model."""
    late = [(entry.index, entry.detail) for entry in scenario.log.entries if entry.code == REGS.EV_LATE_START]
    checker.equal(late, [], "LATE_START records (index, lateness)")
    checker.equal(scenario.counters["late"], 0, "CNT_LATE")
    predicted = [(message.index, message.lateness) for message in model.messages
                 if message.scheduled and message.lateness > 1]
    checker.equal(predicted, [], "model: late starts (index, lateness)")


def check_end_order(checker, model, entries):
    predicted = [(event.code, event.index) for event in model.expected_events() if event.code in END_CODES]
    logged = [(entry.code, entry.index) for entry in entries if entry.code in END_CODES]
    checker.equal(logged, predicted, "end records in log order")


def plain(scenario, rt, words=1, bus=0, **flags):
    """A BC-RT of `words` words with a fresh buffer."""
    row = scenario.allocate(words)
    scenario.fill(row, [(0x1000 * rt + k) & 0xFFFF for k in range(words)])
    return Descriptor(command(rt, 0, 1, words & 31), buffer0=row, preferred_bus=bus, **flags)


def rng_for(offset=0):
    return random.Random(cocotb.RANDOM_SEED * 7919 + offset)


async def read_status(host):
    return await host.reg_read(REGS.STATUS)


async def drive_ticks(bench, cycles):
    """sync_i high in each of the given cycles, then off."""
    for cycle in cycles:
        await bench.wait_until(cycle - 8)
        await bench.sync(cycle, 1 << 31)
    await bench.wait_until(cycles[-1] + 16)
    bench.sync_off()


async def begin_ticks(scenario, sync_cycles, aperiodic=False, start_time=None, enable=True, reader=True):
    """Program the registers, enable and drive ticks in the given cycles."""
    bench = scenario.bench
    await scenario.program(start_time=bench.now() if start_time is None else start_time)
    if reader:
        scenario.reader = start_log_reader(bench, scenario.log)
    scenario.enabled_at = await bench.enable(aperiodic=aperiodic, on=enable)
    scenario.ticks = [cycle + 1 for cycle in sync_cycles]
    scenario.frames = len(sync_cycles)
    scenario.stopper = cocotb.start_soon(drive_ticks(bench, sync_cycles))


def inject_status(bench, rt, bus, mid_cycle):
    """A valid status word of `rt` that no attempt asked for, its mid-sync at
    the pins in `mid_cycle`; returns the word."""
    response = build_response(rt, Reply(), bus, 0, [])
    bench.rts.send_at_pin_cycle(response, mid_cycle)
    return response.status


async def check_frame_status(scenario, tick, minor, what):
    """FRAME_STATUS read after `tick` names `minor` and the frame time of the
    read, and STATUS.RUNNING is set."""
    bench = scenario.bench
    host = scenario.host
    checker = scenario.checker
    before = bench.now()
    frame_status = await host.reg_read(REGS.FRAME_STATUS)
    after = bench.now()
    status = await host.reg_read(REGS.STATUS)
    checker.expect(status & REGS.STATUS_RUNNING, f"{what}: STATUS.RUNNING while frames run")
    checker.equal(frame_status & REGS.FRAME_INDEX_MASK, minor, f"{what}: FRAME_STATUS minor frame")
    time = frame_status >> REGS.FRAME_TIME_SHIFT
    low, high = before - tick, after - tick
    checker.expect(low - 4 <= time <= high, f"{what}: FRAME_STATUS frame time {time}, read between {low} and {high}")


def line_idle(bench, before):
    """The cycle in which the receive pins went idle after the last line
    transmission that ended before `before`."""
    ends = [item.end_ps for monitor in bench.lines for item in monitor.transmissions
            if bench.timebase.cycle(item.end_ps + bench.xcvr_delay_ps) < before]
    return bench.timebase.cycle(max(ends) + bench.xcvr_delay_ps)
