import random

import cocotb

from axi import Backpressure
from bench import Bench
from model import Policy, Settings
from rt import Behaviour, Reply
from scenario import Scenario
from transfers import FRAME, make_descriptor, run

FAULTS = ("mute", "busy", "msg_error", "wrong_address", "noisy", "wrong_count", "late", "wrong_bus")


def random_reply(rng, settings, fault_rate):
    time = rng.randrange(max(220, settings.resp_min), max(221, min(settings.resp_max, settings.timeout) + 1))
    if rng.random() >= fault_rate:
        return Reply(response_time=time)
    kind = rng.choice(FAULTS)
    if kind == "late":
        # late, yet early enough to hold the retry: a later reply would collide
        # with a same-bus retry, which no RT model can answer
        return Reply(response_time=settings.timeout + rng.randrange(40, settings.gap + 80))
    if kind == "wrong_count":
        return Reply(kind=kind, response_time=time, count_delta=1)
    return Reply(kind=kind, response_time=time)


def random_settings(rng):
    timeout = rng.randrange(400, 1600)
    resp_min = rng.randrange(0, 260)
    policies = [Policy(retries=rng.randrange(0, 4), alternate_first=rng.random() < 0.5,
                       no_response=rng.random() < 0.8, format=rng.random() < 0.5,
                       msg_error=rng.random() < 0.3, busy=rng.random() < 0.5) for _ in range(8)]
    return Settings(minor_period=FRAME, minor_count=64, gap=rng.randrange(128, 700), timeout=timeout,
                    resp_min=resp_min, resp_max=rng.randrange(700, 4096), demote_n=rng.randrange(0, 5),
                    restore_m=rng.randrange(0, 4), policies=policies)


@cocotb.test()
async def random_schedules_with_host_backpressure(dut):
    """Random descriptors, RT behaviours, policies and timing on fixed seeds, the host with random
    ready delays, valid gaps and address-data skew."""
    seed = cocotb.RANDOM_SEED
    rng = random.Random(seed)
    bench = Bench(dut, seed=seed, backpressure=Backpressure(seed, valid_gap=0.3, ready_delay=0.3, skew=0.3,
                                                            longest=5))
    await bench.start()
    await bench.wait_clear()
    for round_number in range(3):
        if round_number:
            await bench.reset()
            await bench.wait_clear()
            bench.new_round()
        scenario = Scenario(bench, random_settings(rng), f"random_schedules_round_{round_number}")
        settings = scenario.settings
        fault_rate = (0.1, 0.3, 0.5)[round_number]
        sequences = {rt: [random_reply(rng, settings, fault_rate) for _ in range(12)] for rt in range(1, 31)}
        for rt, sequence in sequences.items():
            scenario.behave(rt, Behaviour(Reply(response_time=sequence[-1].response_time), sequence=sequence))
        order = []
        count = rng.randrange(12, 24)
        for index in range(1, count + 1):
            kind = rng.choice(("bc_rt", "rt_bc", "rt_rt", "mode", "mode_bc_data", "mode_rt_data"))
            rt = rng.randrange(1, 32) if kind in ("bc_rt", "mode", "mode_bc_data", "rt_rt") else rng.randrange(1, 31)
            if kind == "rt_rt" and rt == 31 and rng.random() < 0.5:
                rt = rng.randrange(1, 31)
            sender = rng.choice([r for r in range(1, 31) if r != rt])
            descriptor = make_descriptor(scenario, rng, kind, rt, rng.randrange(2), sender=sender,
                                         log_success=rng.random() < 0.3, tag_words=kind in ("rt_bc", "rt_rt")
                                         and rng.random() < 0.3)
            descriptor.policy = rng.randrange(8)
            descriptor.forced_bus = rng.random() < 0.1
            scenario.add(index, descriptor)
            order.append(index)
        repeats = [rng.choice(order) for _ in range(count // 3)]
        await run(scenario, order + repeats, spare=rng.randrange(300, 2500))
