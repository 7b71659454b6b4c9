import cocotb
from cocotb.handle import Force, Release

from axi import SLVERR
from bus import cycles_until
from rt_bench import LOG_BASE, find_scopes, open_bench
from rt_buffers import PING_PONG, SINGLE, Config
from rt_bus import cmd, data
from rt_model import (ID_VALUE, IRQ_FAILSAFE, IRQ_LOG, IRQ_OVERFLOW, VERSION_MAJOR, VERSION_MINOR,
                      VERSION_VALUE)
from rt_regs import REGS, desc_byte

ADDRESS = 19
GAP = 2500

RESET_VALUES = [
    ("RegId", ID_VALUE), ("RegVersion", VERSION_VALUE), ("RegCtrl", 0), ("RegStatusBits", 0),
    ("RegRespDelay", 384), ("RegRtrtTimeout", 3648), ("RegVector", 0), ("RegBitWord", 0), ("RegSyncData", 0),
    ("RegSyncTagLo", 0), ("RegSyncTagHi", 0), ("RegLastCommand", 0), ("RegLastStatus", 0),
    ("RegSelectedWord", 0), ("RegLock", 0), ("RegLogBase", 0x3C00), ("RegLogSize", 4), ("RegLogWrIndex", 0),
    ("RegLogRdIndex", 0), ("RegLogOverflow", 0), ("RegIrqStatus", 0), ("RegIrqMask", 0), ("RegCntValid", 0),
    ("RegCntError", 0), ("RegCntIllegal", 0), ("RegCntSuperseded", 0),
]


@cocotb.test()
async def registers_reset_and_access(dut):
    """Reset values, read-write masks, range checks, read-only registers,
    strobes, unlisted offsets, addresses outside both windows, and refused
    writes of state rows."""
    from rt_bench import RtBench
    bench = RtBench(dut)
    await bench.start(ADDRESS)
    await bench.wait_ready()
    check = bench.checker
    for name, value in RESET_VALUES:
        check.equal(await bench.read(getattr(REGS, name)), value, f"{name} after reset")
    version = await bench.read(REGS.RegVersion)
    check.equal((version >> 16, version >> 8 & 0xFF, version & 0xFF), (0, VERSION_MAJOR, VERSION_MINOR),
                "VERSION bits 31:16, major and minor")
    for name, value in (("RegRespDelay", 319), ("RegRespDelay", 769), ("RegRespDelay", 1 << 16 | 400),
                        ("RegRtrtTimeout", 255), ("RegRtrtTimeout", 8192), ("RegLogSize", 3),
                        ("RegLogSize", 10), ("RegLogRdIndex", 16)):
        await bench.write(getattr(REGS, name), value, expect=SLVERR)
    check.equal(await bench.read(REGS.RegRespDelay), 384, "RESP_DELAY after refused writes")
    for name, value in (("RegRespDelay", 320), ("RegRespDelay", 768), ("RegRtrtTimeout", 256),
                        ("RegRtrtTimeout", 8191), ("RegLogSize", 9), ("RegVector", 0xFFFF),
                        ("RegBitWord", 0x1234), ("RegIrqMask", 0xF), ("RegStatusBits", 0xF)):
        await bench.write(getattr(REGS, name), value)
        check.equal(await bench.read(getattr(REGS, name)), value, f"{name} read back")
    await bench.write(REGS.RegLock, 0xFFFFFFFF)
    check.equal(await bench.read(REGS.RegLock), 0x7FFFFFFE, "LOCK bits 0 and 31 read 0")
    await bench.write(REGS.RegLock, 0)
    await bench.write(REGS.RegLogBase, 0xFFFFFFFF)
    check.equal(await bench.read(REGS.RegLogBase), 0x3FF0, "LOG_BASE mask")
    for name in ("RegId", "RegVersion", "RegStatus", "RegStraps", "RegSyncData", "RegSyncTagLo",
                 "RegLastCommand", "RegLastStatus", "RegLogWrIndex", "RegLogOverflow", "RegCntValid"):
        await bench.write(getattr(REGS, name), 0, expect=SLVERR)
    await bench.axi.write(REGS.RegVector, 0x5555, strb=0x3, expect=SLVERR)
    check.equal(await bench.read(REGS.RegVector), 0xFFFF, "VECTOR after a partial-strobe write")
    check.equal(await bench.read(REGS.RegCommand), 0, "COMMAND reads 0")
    for address in (0x074, 0x0FFC, 0x1000, 0x3FFC):
        await bench.axi.read(address, expect=SLVERR)
        await bench.axi.write(address, 1, expect=SLVERR)
    await bench.ram_write32(0x3FFC, 0xCAFEF00D)
    check.equal(await bench.ram_read32(0x3FFC), 0xCAFEF00D, "last RAM word")
    await bench.ram_write32(0x3FF8, 0x11223344)
    await bench.ram_write32(0x3FF8, 0x0000AB00, strb=0x2)
    check.equal(await bench.ram_read32(0x3FF8), 0x1122AB44, "RAM byte strobe")
    for transmit, subaddress in ((0, 1), (1, 30), (0, 0)):
        await bench.axi.write(0x4000 + desc_byte(transmit, subaddress) + 8, 1, expect=SLVERR)
        await bench.axi.write(0x4000 + desc_byte(transmit, subaddress) + 12, 1, expect=SLVERR)
    bench.finish()


@cocotb.test()
async def busy_and_mode_codes(dut):
    """With busy set a subaddress command gets a status-only reply after its
    data words and ends as BUSY with nothing stored or sent; broadcast
    receives are BUSY without reply; mode codes run normally."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await bench.descriptor(0, 4, Config(SINGLE, log_success=True, buffer0=0x300))
    await bench.descriptor(1, 4, Config(SINGLE, buffer0=0x340))
    await bench.write_words(0x300, [0x1111] * 8)
    await bench.write_words(0x340, [rng.randrange(0x10000) for _ in range(8)])
    bench.touched |= {(0, 4), (1, 4)}
    for busy in (True, False):
        await bench.set_status_bits(busy=busy, service=True)
        script = [
            (0, [cmd(ADDRESS, 0, 4, 3), data(1), data(2), data(3)]),
            (1, [cmd(ADDRESS, 1, 4, 5)]),
            (0, [cmd(31, 0, 4, 2), data(4), data(5)]),
            (1, [cmd(ADDRESS, 1, 0, 2)]),
            (0, [cmd(ADDRESS, 1, 0, 16)]),
            (1, [cmd(ADDRESS, 0, 0, 17), data(0x4242)]),
        ]
        bench.play(script)
        ends = await bench.check_round()
        names = ["BUSY", "BUSY", "BUSY", "OK", "OK", "OK"] if busy else ["OK"] * 6
        bench.expect_outcomes(ends, names, f"busy {busy}")
        await bench.check_words(0x300, 8)
    bench.finish()


@cocotb.test()
async def shutdown_and_override(dut):
    """Transmitter shutdown of the other bus: a command there is processed,
    stored and logged as SHUTDOWN with no word sent; the override from the
    good bus restores it; both orders of buses, own and broadcast."""
    bench = await open_bench(dut, ADDRESS)
    await bench.descriptor(0, 6, Config(SINGLE, log_success=True, buffer0=0x300))
    await bench.descriptor(1, 6, Config(SINGLE, log_success=True, buffer0=0x340))
    await bench.write_words(0x300, [0] * 8)
    await bench.write_words(0x340, [0x600D + k for k in range(8)])
    bench.touched |= {(0, 6), (1, 6)}
    for bus in (0, 1):
        other = 1 - bus
        for rt in (ADDRESS, 31):
            script = [
                (bus, [cmd(rt, 1, 0, 4)]),
                (other, [cmd(ADDRESS, 0, 6, 2), data(0x5A5A), data(0xA5A5)]),
                (other, [cmd(ADDRESS, 1, 6, 4)]),
                (other, [cmd(ADDRESS, 1, 0, 2)]),
                (bus, [cmd(ADDRESS, 1, 0, 2)]),
                (bus, [cmd(rt, 1, 0, 5)]),
                (other, [cmd(ADDRESS, 1, 6, 2)]),
            ]
            bench.play(script)
            ends = await bench.check_round()
            bench.expect_outcomes(ends, ["OK", "SHUTDOWN", "SHUTDOWN", "SHUTDOWN", "OK", "OK", "OK"],
                                  f"shutdown of bus {other} by {'broadcast' if rt == 31 else 'own'} command")
            await bench.check_words(0x300, 8)
    bench.finish()


@cocotb.test()
async def counters_interrupts_and_log(dut):
    """Counters of every class and their clear, the LOG interrupt from a
    descriptor with irq set, the mask and irq_o, a full log that drops and
    counts, and a write of LOG_SIZE that restarts both indices."""
    bench = await open_bench(dut, ADDRESS)
    await bench.descriptor(0, 8, Config(SINGLE, irq=True, log_success=True, buffer0=0x300))
    await bench.descriptor(0, 9, Config(SINGLE, buffer0=0x340))
    await bench.write_words(0x300, [0] * 64)
    bench.touched |= {(0, 8), (0, 9)}
    await bench.table_bit(0x0 << 10 | 9 << 5 | 3, True)
    await bench.set_log(LOG_BASE, 4)
    for mask in (0, IRQ_LOG | IRQ_OVERFLOW):
        await bench.set_irq_mask(mask)
        s = bench.soon()
        for k in range(20):
            words = [cmd(ADDRESS, 0, 8 + k % 2, 2 + k % 3)] + [data(k)] * (2 + k % 3)
            if k % 7 == 3:
                words[-1].parity_error = True
            bench.send(bench.bc.send(k % 2, words, s))
            s += 1280 * (len(words) + 2) + 384 + GAP
        await bench.check_round(consume_log=False)
        await bench.clear_irq(IRQ_LOG | IRQ_OVERFLOW)
        await bench.write(REGS.RegCommand, 1)
        bench.model.clear_counters()
        bench.model.log_overflow = 0
        await bench.set_log(LOG_BASE, 4)
        await bench.check_state()
    bench.finish()


@cocotb.test()
async def host_reads_while_traffic_runs(dut):
    """Host reads of a ping-pong receive subaddress's current buffer, of a
    transmit buffer and of registers while messages run on both buses: each
    read returns a whole, committed buffer."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await bench.descriptor(0, 10, Config(PING_PONG, log_success=True, buffer0=0x300, buffer1=0x320))
    await bench.descriptor(1, 11, Config(SINGLE, buffer0=0x380))
    await bench.write_words(0x300, [0] * 64)
    static = [rng.randrange(0x10000) for _ in range(16)]
    await bench.write_words(0x380, static)
    bench.touched |= {(0, 10), (1, 11)}
    messages = []
    s = bench.soon(3000)
    for k in range(6):
        values = [k << 8 | j for j in range(16)]
        messages.append(values)
        bench.send(bench.bc.send(k % 2, [cmd(ADDRESS, 0, 10, 16)] + [data(v) for v in values], s))
        s += 1280 * 17 + 384 + 1280 + GAP
        bench.send(bench.bc.send(1 - k % 2, [cmd(ADDRESS, 1, 11, 16)], s))
        s += 1280 * 18 + 384 + GAP
    end = s
    reads = torn = 0
    while bench.now() < end:
        state = await bench.ram_read64(desc_byte(0, 10) + 8)
        current = state >> 13 & 1
        words = await bench.read_words(0x320 if current else 0x300, 16)
        if words != [0] * 16 and words not in messages:
            torn += 1
            bench.checker.expect(False, f"current buffer {current} read as {[hex(w) for w in words]}")
        bench.checker.equal(await bench.read_words(0x380, 16), static, "transmit buffer during traffic")
        reads += 1
    await bench.check_round()
    dut._log.info(f"{reads} buffer reads during traffic, {torn} torn")
    bench.finish()


@cocotb.test()
async def enable_cleared_mid_message(dut):
    """Clearing ENABLE during a reply stops it within two clocks and ends the
    message as DISABLED, counted nowhere; the RT ignores the buses until
    ENABLE is set again."""
    bench = await open_bench(dut, ADDRESS)
    await bench.descriptor(1, 12, Config(SINGLE, buffer0=0x300))
    await bench.write_words(0x300, list(range(32)))
    bench.touched.add((1, 12))
    s = bench.soon()
    bench.send(bench.bc.send(0, [cmd(ADDRESS, 1, 12, 20)], s))
    reply = s + 1152 + 384 - 96
    await bench.sleep(reply + 1280 * 4 - bench.now())
    await bench.write(REGS.RegCtrl, 0)
    written = bench.now()
    clocks = await cycles_until(dut.tx_inh, lambda pins: int(pins) & 1, 12)
    clocks = 11 if clocks is None else clocks
    bench.checker.expect(clocks <= 2, f"pins idle {clocks} clocks after the ENABLE clear at {written}")
    bench.model.run(bench.events, until=written)
    bench.events = []
    bench.model.set_ctrl(0, time=written)
    ends = await bench.check_round()
    bench.expect_outcomes(ends, ["DISABLED"], "cleared ENABLE")
    s = bench.soon()
    bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 0, 2)], s))
    await bench.check_round()
    await bench.set_ctrl(True, True)
    s = bench.soon()
    bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 0, 2)], s))
    await bench.check_round()
    bench.finish()


FORCED_FAILSAFE = 3000


@cocotb.test()
async def failsafe_trip(dut):
    """The longest legal reply cannot reach the fail-safe time, so each
    encoder's fail-safe input is forced to 3,000 clocks: a 4-word transmit
    reply then trips, idles the pins, ends as FAILSAFE counted nowhere and
    raises the FAILSAFE cause; the next command on that bus is answered,
    and after the release the same transmit completes."""
    bench = await open_bench(dut, ADDRESS)
    await bench.descriptor(1, 13, Config(SINGLE, buffer0=0x300))
    await bench.write_words(0x300, [0x1000 + k for k in range(4)])
    await bench.set_irq_mask(IRQ_FAILSAFE)
    encoders = find_scopes(dut.u_dut, ("failsafe_i", "tx_inh_o"))
    if len(encoders) != 2:
        raise AssertionError(f"expected two encoders below the block, found {[e._path for e in encoders]}")
    for encoder in encoders:
        encoder.failsafe_i.value = Force(FORCED_FAILSAFE)
    bench.model.failsafe = FORCED_FAILSAFE
    for bus in (0, 1):
        bench.play([(bus, [cmd(ADDRESS, 1, 13, 4)]), (bus, [cmd(ADDRESS, 1, 0, 2)])])
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["FAILSAFE", "OK"], f"fail-safe trip on bus {bus}")
    for encoder in encoders:
        encoder.failsafe_i.value = Release()
    bench.model.failsafe = None
    await bench.clear_irq(IRQ_FAILSAFE)
    bench.play([(0, [cmd(ADDRESS, 1, 13, 4)])])
    ends = await bench.check_round()
    bench.expect_outcomes(ends, ["OK"], "after the release")
    bench.finish()


@cocotb.test()
async def sync_tag_high_half_latched(dut):
    """SYNC_TAG_HI reads 0 after reset, and otherwise the high half latched
    by the last SYNC_TAG_LO read, even when a synchronize mode code moves
    the tag across a 2^32 boundary of the chip time in between."""
    boundary = 5 << 32
    bench = await open_bench(dut, ADDRESS, time=boundary - 60_000)
    check = bench.checker
    check.equal(await bench.read(REGS.RegSyncTagHi), 0, "SYNC_TAG_HI after reset")
    bench.play([(0, [cmd(ADDRESS, 1, 0, 1)])])
    await bench.check_round()
    first = bench.model.sync_tag
    check.equal(first >> 32, 4, "the first tag lies below the boundary")
    check.equal(await bench.read(REGS.RegSyncTagLo), first & 0xFFFFFFFF, "SYNC_TAG_LO of the first tag")
    await bench.sleep(boundary + 100 - bench.now())
    bench.play([(1, [cmd(ADDRESS, 1, 0, 1)])])
    await bench.settle()
    check.equal(await bench.read(REGS.RegSyncTagHi), 4, "SYNC_TAG_HI as latched before the second tag")
    await bench.check_round()
    check.equal(bench.model.sync_tag >> 32, 5, "the second tag lies above the boundary")
    bench.finish()
