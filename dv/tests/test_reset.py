import random

import cocotb
from cocotb.triggers import First, ReadOnly, RisingEdge, Timer, ValueChange

from axi import OKAY, SLVERR
from bus import PERIOD_PS, now_ps
from model import Settings
from regs import REGS, VERSION_VALUE
from rt import Behaviour, Reply
from scenario import Scenario
from transfers import FRAME, make_descriptor, run, setup

RESET_VALUES = {
    "ID": REGS.ID_VALUE, "VERSION": VERSION_VALUE, "CTRL": 0, "STATUS": None, "START_TIME_LO": 0,
    "START_TIME_HI": 0, "MINOR_PERIOD": 64000, "MINOR_COUNT": 1, "GAP": 128, "TIMEOUT": 896,
    "RESP_WINDOW": 256 | 768 << 16, "FAILSAFE": 46080, "HEALTH_CFG": 3 | 4 << 8, "LOG_BASE": 0x3C00,
    "LOG_SIZE": 4, "LOG_WR_INDEX": 0, "LOG_RD_INDEX": 0, "LOG_OVERFLOW": 0, "CNT_COMPLETED": 0, "CNT_FAILED": 0,
    "CNT_SKIPPED": 0, "CNT_LATE": 0, "CNT_OVERRUN": 0, "APER_STATUS": 0, "COMMIT_LO": 0, "COMMIT_HI": 0,
    "HEALTH_SELECT": 0, "DEMOTED_A": 0, "DEMOTED_B": 0,
}

READIES = ("s_axi_awready", "s_axi_wready", "s_axi_arready")


async def watch_readies(dut, cycles, seen):
    """Names every ready that is high or unknown in any of the next `cycles`
    cycles, waking on their changes only."""
    if cycles <= 0:
        return
    readies = {name: getattr(dut, name) for name in READIES}
    await RisingEdge(dut.clk)
    end = now_ps() + (cycles - 1) * PERIOD_PS + PERIOD_PS // 2
    while now_ps() < end:
        await ReadOnly()
        for name, signal in readies.items():
            value = signal.value
            if not value.is_resolvable or int(value):
                seen.append(name)
        await First(Timer(end - now_ps(), "step"), *[ValueChange(signal) for signal in readies.values()])


async def reset_pulse(bench, low_cycles=6):
    """rst_ni low for low_cycles, watching every ready from the cycle the core
    enters reset; returns what was seen high."""
    dut = bench.dut
    seen = []
    dut.rst_n.value = 0
    await bench.cycles(2)
    await watch_readies(dut, low_cycles - 2, seen)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await watch_readies(dut, 2, seen)
    return seen


async def check_reset_state(checker, host):
    for name, value in RESET_VALUES.items():
        seen = await host.reg_read(getattr(REGS, name))
        if value is not None:
            checker.equal(seen, value, f"{name} after reset")
    for index in range(8):
        checker.equal(await host.reg_read(REGS.policy(index)), 0, f"POLICY{index} after reset")


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """rst_ni asserted while a message is on the pins and a write response is pending."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench, scenario = await setup(dut, "reset_in_mid_traffic_before")
    checker = scenario.checker
    for rt in range(1, 31):
        scenario.behave(rt, Behaviour(Reply(response_time=rng.randrange(260, 700))))
    order = []
    for index in range(1, 9):
        kind = "bc_rt" if index in (2, 3) else rng.choice(("bc_rt", "rt_bc"))
        scenario.add(index, make_descriptor(scenario, rng, kind, index, index & 1, words=rng.randrange(8, 33)))
        order.append(index)
    frames = scenario.layout(order)
    await scenario.load()
    before = {index: await bench.host.read64(REGS.desc(index)) for index in order}
    buffer = scenario.descriptors[2].buffer0
    data_before = await bench.host.read_words(8 * buffer, 8)
    await scenario.begin(frames)
    scenario.log.running = False
    await scenario.reader

    # cut the third message in its data words
    target = scenario.target(3) + 1280 * 3 + rng.randrange(1280)
    await bench.wait_until(target)
    bench.dut.s_axi_bready.value = 0
    bench.axi.port["awaddr"].value = REGS.ram(0x2000)
    bench.axi.port["wdata"].value = 0x1234
    bench.axi.port["wstrb"].value = 0xF
    bench.axi.port["awvalid"].value = 1
    bench.axi.port["wvalid"].value = 1
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    bench.axi.idle()
    scenario.stopper.cancel()
    bench.sync_off()
    reset_ps = now_ps()
    active = [int(dut.tx_inh.value) ^ 3]
    seen = await reset_pulse(bench)
    checker.expect(not seen, f"AXI ready high in reset: {sorted(set(seen))}")
    checker.expect(active[0] != 0, "no bus was transmitting when rst_ni fell")
    for monitor in bench.pins:
        for item in monitor.transmissions:
            if item.start_ps < reset_ps < item.end_ps + 1:
                checker.expect(item.end_ps - reset_ps < PERIOD_PS,
                               f"bus {'AB'[monitor.bus]} still active {(item.end_ps - reset_ps) / PERIOD_PS:.1f}"
                               f" clocks after rst_ni fell")
    for monitor in bench.pins:
        if monitor.start_ps is not None:
            checker.errors.append(f"bus {'AB'[monitor.bus]} transmitting after reset")

    # state after reset
    status = await bench.host.reg_read(REGS.STATUS)
    checker.expect(status & REGS.STATUS_CLEAR_BUSY, "STATUS.CLEAR_BUSY not set right after reset")
    response = await bench.axi.write(REGS.CTRL, REGS.CTRL_ENABLE, expect=None)
    if await bench.host.reg_read(REGS.STATUS) & REGS.STATUS_CLEAR_BUSY:
        checker.equal(response, SLVERR, "ENABLE during the health clear")
    checker.equal(await bench.host.reg_read(REGS.CTRL), 0, "CTRL after a refused ENABLE")
    await bench.wait_clear(256 + 64)
    checker.equal(int(dut.s_axi_bvalid.value), 0, "write response of the transfer cut by reset")
    await check_reset_state(checker, bench.host)
    for index in order:
        checker.equal(await bench.host.read64(REGS.desc(index)), before[index], f"descriptor {index} row kept")
    checker.equal(await bench.host.read_words(8 * buffer, 8), data_before, "data buffer kept")
    for rt in range(31):
        for bus in (0, 1):
            row0 = await bench.host.read64(REGS.health(rt, bus))
            row1 = await bench.host.read64(REGS.health(rt, bus) + 8)
            checker.expect(row0 == 0 and row1 == 0, f"health RT {rt} bus {'AB'[bus]} not cleared")
    checker.check()

    # traffic resumes
    bench.new_round()
    scenario = Scenario(bench, Settings(minor_period=FRAME, minor_count=64, demote_n=0), "reset_in_mid_traffic_after")
    for rt in range(1, 31):
        scenario.behave(rt, Behaviour(Reply(response_time=rng.randrange(260, 700))))
    for index in order:
        scenario.add(index, make_descriptor(scenario, rng, rng.choice(("bc_rt", "rt_bc", "rt_rt")), index,
                                            index & 1, words=rng.randrange(1, 33), sender=(index % 30) + 1))
    await run(scenario, order)


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """Register and RAM accesses presented while in reset are served from the first cycle after it."""
    bench, scenario = await setup(dut, "access_in_first_cycle_after_reset")
    checker = scenario.checker
    port = bench.axi.port
    cases = [
        ("register write", REGS.GAP, 300, OKAY),
        ("RAM write", REGS.ram(0x2100), 0xA5A5F00D, OKAY),
        ("ENABLE write", REGS.CTRL, REGS.CTRL_ENABLE, SLVERR),
    ]
    reads = [("ID", REGS.ID, REGS.ID_VALUE), ("RAM", REGS.ram(0x2100), None), ("GAP", REGS.GAP, 128)]
    for (name, address, data, response), (read_name, read_address, read_value) in zip(cases, reads):
        await bench.host.write32(0x2100, 0x600DF00D)
        dut.rst_n.value = 0
        await bench.cycles(4)
        port["awaddr"].value = address
        port["wdata"].value = data
        port["wstrb"].value = 0xF
        port["awvalid"].value = 1
        port["wvalid"].value = 1
        port["araddr"].value = read_address
        port["arvalid"].value = 1
        port["bready"].value = 1
        port["rready"].value = 1
        await bench.cycles(2)
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        rise = bench.now()
        channels = {valid: (getattr(bench.dut, f"host_{name}_taken"), getattr(bench.dut, f"host_{name}_cycle"))
                    for valid, name in (("awvalid", "aw"), ("wvalid", "w"), ("arvalid", "ar"))}
        before = {valid: int(count.value) for valid, (count, _) in channels.items()}
        (write_end, bresp), (read_end, rresp, rdata) = await bench.axi.take(write=True, read=True)
        taken = {valid: int(cycle.value) - rise for valid, (count, cycle) in channels.items()
                 if int(count.value) != before[valid]}
        results = {}
        if not write_end:
            results["b"] = bresp
        if not read_end:
            results["r"] = (rresp, int(rdata))
        bench.axi.idle()
        for valid, delay in taken.items():
            checker.expect(delay >= 2, f"{name}: {valid} taken {delay} cycles after rst_ni rose, in reset")
            dut._log.info(f"{name}: {valid} taken {delay} cycles after rst_ni rose")
        checker.expect(len(taken) == 3, f"{name}: only {sorted(taken)} taken")
        checker.equal(results.get("b"), response, f"{name} response")
        expected_read = read_value if read_value is not None else 0x600DF00D
        if address == read_address:
            expected_read = data
        checker.equal(results.get("r"), (OKAY, expected_read), f"{read_name} read in the first cycle")
        await bench.wait_clear()
    checker.equal(await bench.host.reg_read(REGS.CTRL), 0, "CTRL after a refused ENABLE")
    checker.check()


def present(port, write, address, data=0):
    """Raise the valids of one write or read in this cycle."""
    if write:
        port["awaddr"].value = address
        port["wdata"].value = data
        port["wstrb"].value = 0xF
        port["awvalid"].value = 1
        port["wvalid"].value = 1
    else:
        port["araddr"].value = address
        port["arvalid"].value = 1


@cocotb.test()
async def valids_dropped_as_reset_falls(dut):
    """Reads of ID and then writes of GAP posted back to back with their responses held back. rst_ni falls for
    2 to 4 clocks while a transfer is presented and not yet ready, and the master drops its valids as it
    falls. No assertion fires, no held response comes, and an access presented in the first cycle after
    reset is taken in the second and served."""
    bench, scenario = await setup(dut, "valids_dropped_as_reset_falls")
    dut = bench.dut
    checker = scenario.checker
    port = bench.axi.port
    bench.axi.drop_at_reset()
    for write in (False, True):
        kind = "write" if write else "read"
        channel = "aw" if write else "ar"
        taken = getattr(dut, f"host_{channel}_taken")
        responses = getattr(dut, "host_b_taken" if write else "host_r_taken")
        for low in range(2, 5):
            lead = 1 + low % 2
            what = f"{kind}, rst_ni low {low} clocks"

            # the first transfer is taken and its response held, the second stands behind it
            await RisingEdge(dut.clk)
            count = int(taken.value)
            answered = int(responses.value)
            port["bready"].value = 0
            port["rready"].value = 0
            present(port, write, REGS.GAP if write else REGS.ID, 500)
            await First(ValueChange(taken), Timer(64 * PERIOD_PS, "step"))
            checker.expect(int(taken.value) == count + 1, f"{what}: the first transfer was not taken")
            await bench.cycles(lead)
            await Timer(5, "ns")
            checker.expect(int(port[channel + "valid"].value) == 1 and int(port[channel + "ready"].value) == 0,
                           f"{what}: no transfer stands unready {lead} cycles after the first was presented")
            dut.rst_n.value = 0
            await ReadOnly()
            checker.equal(int(port[channel + "valid"].value), 0, f"{what}: {channel}valid as rst_ni fell")
            await bench.cycles(low)
            dut.rst_n.value = 1
            port["bready"].value = 1
            port["rready"].value = 1
            leave = bench.now() + 2

            # an access in the first cycle after reset
            await bench.timebase.wait_until(leave - 1, PERIOD_PS // 2)
            await RisingEdge(dut.clk)
            present(port, write, REGS.GAP if write else REGS.ID, 300)
            written, fetched = await bench.axi.take(write=write, read=not write)
            await RisingEdge(dut.clk)
            checker.equal(int(getattr(dut, f"host_{channel}_cycle").value) - leave, 1,
                          f"{what}: cycles from the end of reset to the handshake of the first access")
            checker.equal(int(responses.value) - answered, 1, f"{what}: responses since the first transfer")
            if write:
                checker.equal(written, (0, OKAY), f"{what}: end code and response of the write after reset")
                checker.equal(await bench.host.reg_read(REGS.GAP), 300, f"{what}: GAP after the write")
            else:
                checker.equal(fetched[:2], (0, OKAY), f"{what}: end code and response of the read after reset")
                if fetched[0] == 0:
                    checker.equal(int(fetched[2]), REGS.ID_VALUE, f"{what}: ID read after reset")
            bench.axi.idle()
            await bench.wait_clear()
    checker.check()
