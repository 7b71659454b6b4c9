import cocotb
from cocotb.triggers import RisingEdge, ValueChange

from bus import PERIOD_PS
from rt_bench import LOG_BASE, LOG_SIZE, open_bench
from rt_buffers import SINGLE, Config
from rt_bus import cmd, data
from rt_closure_model import Candidates
from rt_regs import REGS
from test_rt_receive import words_of

ADDRESS = 9
CLEAR_FIRST = 1150
CLEAR_LAST = 1230


async def prepare(bench):
    await bench.descriptor(0, 4, Config(SINGLE, log_success=True, buffer0=0x340))
    await bench.descriptor(0, 5, Config(SINGLE, log_success=True, buffer0=0x3A0))
    await bench.descriptor(1, 3, Config(SINGLE, log_success=True, buffer0=0x360))
    await bench.write_words(0x340, [0] * 0x20)
    await bench.write_words(0x360, words_of(bench.random, 0x20))
    await bench.write_words(0x3A0, [0] * 0x20)
    bench.touched |= {(0, 4), (0, 5), (1, 3)}


async def receive_after(bench, bus, subaddress, base, what):
    """A good receive after the case, stored where its descriptor says."""
    rng = bench.random
    bench.play([(bus, [cmd(ADDRESS, 0, subaddress, 4)] + [data(v) for v in words_of(rng, 4)])])
    ends = await bench.check_round()
    bench.expect_outcomes(ends, ["OK"], f"{what}: the next receive")
    await bench.check_words(base, 8, f"{what}: buffer of subaddress {subaddress}")


@cocotb.test()
async def enable_cleared_around_the_hand_over(dut):
    """ENABLE cleared in each clock from before a transmit command's word is
    delivered to after its hand-over. Before the delivery the command is
    ignored; after it the message ends as DISABLED with no reply. Each
    clear is followed by a good receive once ENABLE is set again."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    rng = bench.random
    seen = []
    for offset in range(CLEAR_FIRST, CLEAR_LAST + 1):
        what = f"ENABLE cleared at S + {offset}"
        s = bench.soon()
        bench.send(bench.bc.send(offset % 2, [cmd(ADDRESS, 1, 3, 2)], s))
        await bench.sleep(s + offset - bench.now())
        written = bench.now()
        await bench.write(REGS.RegCtrl, 0)
        candidates = Candidates(bench, written)
        await bench.settle()
        ignored = await candidates.choose()
        seen.append(ignored)
        bench.check_replies()
        await bench.check_state()
        ends = bench.model.ends[bench.ends_done:]
        bench.ends_done = len(bench.model.ends)
        bench.expect_outcomes(ends, [] if ignored else ["DISABLED"], what)
        await bench.set_ctrl(True, True)
        await receive_after(bench, rng.randrange(2), 4, 0x340, what)
    # ignored up to one clear offset, and counted from there on
    switch = seen.index(False) if False in seen else len(seen)
    bench.checker.expect(0 < switch < len(seen) and not any(seen[switch:]),
                         f"ignored (True) or ended as DISABLED (False) by clear offset: {seen}")
    dut._log.info(f"commands counted from a clear at S + {CLEAR_FIRST + switch} on")
    bench.finish()


@cocotb.test()
async def superseded_during_an_illegal_receive(dut):
    """An illegal receive command, marked in the table, is superseded by a
    command on the other bus while it takes its data words and while it
    waits to reply; the illegal message ends as ILLEGAL, not SUPERSEDED."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    rng = bench.random
    illegal = cmd(ADDRESS, 0, 5, 6)
    # own, receive, subaddress 5, six words
    await bench.table_bit(5 << 5 | 6)
    for bus in (0, 1):
        for offset in (1280 * 3 + 200, 1280 * 6 + 1152 + 100):
            s = bench.soon()
            bench.send(bench.bc.send(bus, [illegal] + [data(v) for v in words_of(rng, 6)], s))
            bench.send(bench.bc.send(1 - bus, [cmd(ADDRESS, 1, 0, 2)], s + offset))
            ends = await bench.check_round()
            bench.expect_outcomes(ends, ["ILLEGAL", "OK"], f"superseded at S + {offset} on bus {1 - bus}")
    await bench.check_words(0x3A0, 8, "buffer of the illegal subaddress")
    bench.finish()


async def stream_writes(bench, offset, value, until):
    """AXI writes of one register held back to back until `until`, one
    every three clocks, which the AxiLite driver cannot reach. The stream
    ends at the edge of the first address taken in or after `until`."""
    dut = bench.dut
    async with bench.axi.write_lock:
        await RisingEdge(dut.clk)
        dut.s_axi_awaddr.value = offset
        dut.s_axi_awprot.value = 0
        dut.s_axi_wdata.value = value
        dut.s_axi_wstrb.value = 0xF
        dut.s_axi_bready.value = 1
        dut.s_axi_awvalid.value = 1
        dut.s_axi_wvalid.value = 1
        first = int(dut.host_aw_taken.value)
        await bench.timebase.wait_until(until, -(PERIOD_PS // 2))
        await ValueChange(dut.host_aw_taken)
        writes = (int(dut.host_aw_taken.value) - first) & 0xFFFFFFFF
        dut.s_axi_awvalid.value = 0
        dut.s_axi_wvalid.value = 0
        await bench.cycles(8)
        dut.s_axi_bready.value = 0
    return writes


async def ends_under_log_restarts(bench, count, spacing):
    """`count` transmit status word mode codes on alternate buses while
    LOG_BASE is rewritten with its own value as fast as the port allows;
    every end must be counted once. Where the entries land depends on when
    each write restarts the writer, so only the counters are compared, and
    the ring is restarted once more after the writes."""
    s = bench.soon()
    for k in range(count):
        bench.send(bench.bc.send(k % 2, [cmd(ADDRESS, 1, 0, 2)], s + k * spacing))
    writes = await stream_writes(bench, REGS.RegLogBase, LOG_BASE, s + count * spacing)
    await bench.settle()
    ends = bench.model.ends[bench.ends_done:]
    bench.ends_done = len(bench.model.ends)
    bench.expect_outcomes(ends, ["OK"] * count, f"{count} mode codes {spacing} clocks apart")
    bench.check_replies()
    for k, name in enumerate(("CntValid", "CntError", "CntIllegal", "CntSuperseded")):
        bench.checker.equal(await bench.read(getattr(REGS, "Reg" + name)), bench.model.counters[k],
                            f"{name} after {count} ends {spacing} clocks apart under {writes} LOG_BASE writes")
    await bench.set_log(LOG_BASE, LOG_SIZE)
    bench.entries_done = len(bench.model.entries)
    await bench.check_state()


@cocotb.test()
async def five_ends_under_log_restarts(dut):
    """Five ends while a stream of LOG_BASE writes holds the log writer:
    four fill its queue and the fifth waits in the message engine until
    the writes stop."""
    bench = await open_bench(dut, ADDRESS)
    for spacing in (3000, 3400):
        await ends_under_log_restarts(bench, 5, spacing)
    bench.finish()


@cocotb.test()
async def seven_ends_under_log_restarts(dut):
    """Seven ends while a stream of LOG_BASE writes holds the log writer:
    its queue of four and the engine's two places are full before the
    seventh end, which must still be counted."""
    bench = await open_bench(dut, ADDRESS)
    await ends_under_log_restarts(bench, 7, 3000)
    bench.finish()
