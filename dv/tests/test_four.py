import cocotb

from bench import Bench, start_log_reader
from frames import good_rts, plain, predict, rng_for, settle, verify
from model import Settings
from regs import REGS
from rt import RtSet
from scenario import Scenario

LANES = 4
PERIOD = 14_000
MINOR_COUNT = 4


class LaneView:
    """One block of the four-block testbench seen as the one-block top: a
    name the lane holds comes from it, any other from the top."""

    def __init__(self, top, lane):
        self._top = top
        self._lane = lane

    def __getattr__(self, name):
        try:
            return getattr(self._lane, name)
        except AttributeError:
            return getattr(self._top, name)


async def start_lanes(dut):
    """Four benches on one time base and one reset."""
    seed = cocotb.RANDOM_SEED
    benches = [Bench(LaneView(dut, getattr(dut, f"u_lane{lane}")), seed=seed + lane) for lane in range(LANES)]
    for bench in benches:
        bench.axi.idle()
    dut.rst_n.value = 0
    await benches[0].timebase.load((1 << 40) + benches[0].random.randrange(1 << 32))
    for bench in benches:
        bench.timebase = benches[0].timebase
        for monitor in bench.lines + bench.pins:
            monitor.start()
        bench.rts = RtSet(bench, seed=bench.seed)
        bench.violations = int(bench.dut.violations.value)
    await benches[0].cycles(10)
    dut.rst_n.value = 1
    await benches[0].cycles(3)
    for bench in benches:
        await bench.wait_clear()
    return benches


def lane_scenario(bench, lane, rng):
    """Every minor frame holds two BC-RTs to RTs of this lane, at offsets
    that differ from lane to lane."""
    scenario = Scenario(bench, Settings(minor_period=PERIOD, minor_count=MINOR_COUNT, demote_n=0), f"lane{lane}")
    good_rts(scenario, rng)
    for minor in range(MINOR_COUNT):
        for slot in range(2):
            index = 1 + 2 * minor + slot
            scenario.add(index, plain(scenario, 1 + (7 * lane + index) % 30, 1 + slot, bus=(lane + slot) & 1))
            scenario.schedule(minor, index, (0, 5000)[slot] + 100 * lane + 50 * minor)
    return scenario


def minors_run(scenario, ticks):
    """The minor frame each tick's frame ran, judged by the first descriptor
    started in it, or None."""
    bench = scenario.bench
    by_command = {scenario.descriptors[index].command1: minor for minor, entries in enumerate(scenario.lists)
                  for index, _ in entries}
    found = []
    for number, tick in enumerate(ticks):
        end = ticks[number + 1] if number + 1 < len(ticks) else tick + PERIOD
        minors = [by_command.get(item.words[0].data) for _, start, item in bench.starts()
                  if tick <= start < end and item.words]
        found.append(minors[0] if minors else None)
    return found


async def frame_status_together(benches):
    """FRAME_STATUS of every lane, the reads started in the same cycle."""
    tasks = [cocotb.start_soon(bench.host.reg_read(REGS.FRAME_STATUS)) for bench in benches]
    return [await task for task in tasks]


@cocotb.test()
async def four_instances_stay_aligned(dut):
    """Four blocks given one START_TIME and enabled at different times begin frame 0 at the same tick and keep
    their minor frames in step; one of them, disabled mid-frame and enabled again with a START_TIME on a major
    frame boundary, rejoins in phase."""
    rng = rng_for(41)
    benches = await start_lanes(dut)
    scenarios = [lane_scenario(bench, lane, rng) for lane, bench in enumerate(benches)]
    for scenario in scenarios:
        await scenario.load()
    now = benches[0].now()
    first_sync = now + 20_000
    frames = 16
    sync_cycles = [first_sync + k * PERIOD for k in range(frames + 6)]
    start_time = sync_cycles[3] - 2000
    begins = 3
    for lane, scenario in enumerate(scenarios):
        await scenario.program(start_time=start_time)
        scenario.reader = start_log_reader(scenario.bench, scenario.log)
        await benches[lane].sleep(rng.randrange(100, 3000))
        await scenario.bench.enable()
    await benches[0].sync(first_sync, PERIOD)
    ticks = [cycle + 1 for cycle in sync_cycles]

    await benches[0].wait_until(ticks[begins + 2] + 4200)
    statuses = await frame_status_together(benches)
    indices = {status & REGS.FRAME_INDEX_MASK for status in statuses}
    times = [status >> REGS.FRAME_TIME_SHIFT for status in statuses]
    checker = scenarios[0].checker
    checker.equal(indices, {2}, "FRAME_STATUS minor frame of the four blocks")
    checker.expect(max(times) - min(times) <= 4, f"FRAME_STATUS frame times {times}")

    late_lane = 2
    stop_at = ticks[begins + 5] + 1500
    await benches[0].wait_until(stop_at)
    await benches[late_lane].enable(on=False)
    stopped = benches[late_lane].axi.last_write_time
    resume = begins + 12
    host = benches[late_lane].host
    await host.reg_write(REGS.START_TIME_LO, sync_cycles[resume] & 0xFFFFFFFF)
    await host.reg_write(REGS.START_TIME_HI, sync_cycles[resume] >> 32)
    await benches[0].wait_until(ticks[begins + 8])
    enabled = await benches[late_lane].enable()

    last = begins + frames
    await benches[0].wait_until(ticks[last - 1] + 16)
    benches[0].sync_off()
    for bench in benches:
        await settle(bench)
    minors = []
    for lane, scenario in enumerate(scenarios):
        scenario.ticks = ticks[begins:last]
        scenario.frames = len(scenario.ticks)
        await scenario.collect()
        model = predict(scenario)
        if lane == late_lane:
            model.run_schedule(scenario.lists, ticks[begins:begins + 6], 6, stop=stopped, aperiodic=False)
            model.run_schedule(scenario.lists, ticks[resume:last], last - resume, enable=enabled)
        else:
            model.run_schedule(scenario.lists, scenario.ticks, scenario.frames)
        await verify(scenario, model, health=False, late=lane != late_lane)
        minors.append(minors_run(scenario, ticks[begins:last]))
    expected = [frame % MINOR_COUNT for frame in range(last - begins)]
    for lane, seen in enumerate(minors):
        if lane == late_lane:
            seen = [minor if not begins + 6 <= begins + frame < resume else "off"
                    for frame, minor in enumerate(seen)]
            want = [minor if not begins + 6 <= begins + frame < resume else "off"
                    for frame, minor in enumerate(expected)]
        else:
            want = expected
        checker.equal(seen, want, f"lane {lane}: minor frame run at each tick")
    for scenario in scenarios:
        checker.errors += [f"{scenario.name}: {error}" for error in scenario.checker.errors
                           if scenario is not scenarios[0]]
    checker.check()
