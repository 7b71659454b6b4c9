import cocotb
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from axi import OKAY, SLVERR, reset_at_wait
from bus import PERIOD_PS
from rt_bench import LOG_BASE, LOG_SIZE, RtBench, strap_parity
from rt_buffers import PING_PONG, SINGLE, Config
from rt_bus import cmd, data
from rt_model import ID_VALUE
from rt_regs import REGS, desc_byte


def straps_value(address, parity):
    good = (bin(address).count("1") + parity) % 2 == 1
    return address | parity << 5 | int(good) << 6


async def started(dut, address):
    bench = RtBench(dut)
    await bench.start(address)
    return bench


@cocotb.test()
async def straps_change_before_enable(dut):
    """Straps that change during reset and again before ENABLE: STRAPS shows
    the live value, ENABLE latches the value at its write, and only that
    address is answered."""
    bench = await started(dut, 3)
    check = bench.checker
    dut.rst_n.value = 0
    bench.set_straps(22)
    await bench.cycles(5)
    bench.set_straps(9)
    await bench.cycles(5)
    dut.rst_n.value = 1
    bench.forget()
    await bench.wait_ready()
    check.equal(await bench.read(REGS.RegStraps) & 0x7F, straps_value(9, strap_parity(9)), "STRAPS live after reset")
    check.equal(await bench.read(REGS.RegStraps) >> REGS.StrapsLatchedValidBit & 1, 0, "no address latched yet")
    bench.set_straps(13)
    await bench.cycles(4)
    await bench.clear_table()
    await bench.clear_descriptors()
    await bench.set_log(LOG_BASE, LOG_SIZE)
    await bench.set_ctrl(True, False)
    straps = await bench.read(REGS.RegStraps)
    check.equal(straps >> REGS.StrapsLatchedLsb & 31, 13, "latched address")
    check.equal(straps >> REGS.StrapsLatchedValidBit & 1, 1, "latched address valid")
    bench.set_straps(9)
    await bench.cycles(4)
    check.equal(await bench.read(REGS.RegStraps) & 31, 9, "STRAPS follows the live straps while enabled")
    s = bench.soon()
    for k, rt in enumerate((13, 9, 22, 13)):
        bench.send(bench.bc.send(k % 2, [cmd(rt, 1, 0, 2)], s))
        s += 5000
    ends = await bench.check_round()
    bench.expect_outcomes(ends, ["OK", "OK"], "commands to the latched address only")
    bench.finish()


@cocotb.test()
async def refused_straps(dut):
    """An ENABLE write with even strap parity, with address 31, or while the
    post-reset pass runs gets SLVERR and changes nothing; good straps are
    then taken."""
    bench = await started(dut, 6)
    check = bench.checker
    await bench.wait_ready()
    for address, parity in ((6, 1 - strap_parity(6)), (31, strap_parity(31)), (31, 1 - strap_parity(31))):
        bench.set_straps(address, parity)
        await bench.cycles(4)
        await bench.set_ctrl(True, expect=SLVERR)
        check.equal(await bench.read(REGS.RegCtrl), 0, f"CTRL after a refused enable with straps {address}/{parity}")
        check.equal(await bench.read(REGS.RegStraps) >> 5 & 3, straps_value(address, parity) >> 5,
                    "STRAPS parity bits")
    bench.set_straps(6)
    dut.rst_n.value = 0
    await bench.cycles(4)
    dut.rst_n.value = 1
    bench.forget()
    await bench.cycles(3)
    await bench.set_ctrl(True, expect=SLVERR)
    await bench.wait_ready()
    check.equal(await bench.read(REGS.RegCtrl), 0, "CTRL after an enable during the post-reset pass")
    await bench.set_ctrl(True)
    check.equal(await bench.read(REGS.RegStatus) >> REGS.StatusEnabledBit & 1, 1, "enabled")
    s = bench.soon()
    bench.send(bench.bc.send(1, [cmd(6, 1, 0, 2)], s))
    await bench.check_round()
    bench.finish()


@cocotb.test()
async def reset_in_mid_message(dut):
    """rst_ni during a reply idles the pins at once; after it every register
    is at its reset value, the RAM keeps its contents, the state rows read 0
    and the ping-pong state restarts; an access in the first cycle after
    reset is served."""
    bench = await started(dut, 27)
    check = bench.checker
    await bench.wait_ready()
    await bench.clear_table()
    await bench.clear_descriptors()
    await bench.set_log(LOG_BASE, LOG_SIZE)
    await bench.descriptor(0, 5, Config(PING_PONG, log_success=True, buffer0=0x300, buffer1=0x320))
    await bench.descriptor(1, 5, Config(SINGLE, buffer0=0x340))
    await bench.write_words(0x300, [0] * 64)
    await bench.write_words(0x340, list(range(0x100, 0x120)))
    bench.touched |= {(0, 5), (1, 5)}
    await bench.set_ctrl(True, True)
    for _ in range(3):
        s = bench.soon()
        bench.send(bench.bc.send(0, [cmd(27, 0, 5, 8)] + [data(bench.random.randrange(0x10000)) for _ in range(8)], s))
        await bench.check_round()
    s = bench.soon()
    bench.send(bench.bc.send(1, [cmd(27, 1, 5, 20)], s))
    reply = s + 1152 + 384 - 96
    await bench.sleep(reply + 1280 * 3 + 500 - bench.now())
    dut.rst_n.value = 0
    await ReadOnly()
    check.equal(int(dut.tx_inh.value), 3, "both transmitters inhibited as reset is asserted")
    await RisingEdge(dut.clk)
    await bench.cycles(6)
    bench.axi.idle()
    dut.rst_n.value = 1
    kept = [bench.model.ram.word(0x340 + k) for k in range(32)]
    bench.forget()
    check.equal(await bench.read(REGS.RegId), ID_VALUE, "ID read in the first cycle after reset")
    for name, value in (("RegCtrl", 0), ("RegLogWrIndex", 0), ("RegLock", 0), ("RegCntValid", 0),
                        ("RegLogBase", 0x3C00), ("RegLastCommand", 0)):
        check.equal(await bench.read(getattr(REGS, name)), value, f"{name} after reset")
    await bench.wait_ready()
    for transmit in (0, 1):
        check.equal(await bench.ram_read64(desc_byte(transmit, 5) + 8), 0, f"state row {transmit}/5 after reset")
    check.equal(await bench.read_words(0x340, 32), kept, "RAM kept through reset")
    await bench.set_log(LOG_BASE, LOG_SIZE)
    await bench.set_ctrl(True, True)
    s = bench.soon()
    bench.send(bench.bc.send(0, [cmd(27, 0, 5, 8)] + [data(0x7000 + k) for k in range(8)], s))
    await bench.check_round()
    await bench.check_words(0x320, 8, "ping-pong buffer 1 after reset")
    bench.finish()


@cocotb.test()
async def access_in_first_cycle_after_reset(dut):
    """A write and a read presented from the first cycle after rst_ni rises
    are served; the write of ENABLE in that cycle is refused."""
    bench = await started(dut, 4)
    check = bench.checker
    await bench.wait_ready()
    for value in (0x1234, 0xBEEF):
        dut.rst_n.value = 0
        await bench.cycles(5)
        dut.rst_n.value = 1
        bench.forget()
        check.equal(await bench.axi.write(REGS.RegVector, value), OKAY, "VECTOR write at the first cycle")
        check.equal(await bench.read(REGS.RegVector), value, "VECTOR after the first-cycle write")
        dut.rst_n.value = 0
        await bench.cycles(5)
        dut.rst_n.value = 1
        check.equal(await bench.axi.write(REGS.RegCtrl, 1, expect=None), SLVERR, "ENABLE in the first cycle")
    bench.finish()


async def cut_by_reset(bench, write, taken, clocks):
    """Reads of ID, or writes of VECTOR, presented back to back: the access
    after `taken` handshakes is cut by rst_ni, low for `clocks` clocks from
    the first edge at which it waits for its ready."""
    port = bench.axi.port
    if write:
        port["awaddr"].value = REGS.RegVector
        port["wdata"].value = 0xC0DE
        port["wstrb"].value = 0xF
        for name in ("awvalid", "wvalid", "bready"):
            port[name].value = 1
    else:
        port["araddr"].value = REGS.RegId
        port["arvalid"].value = 1
        port["rready"].value = 1
    await reset_at_wait(bench.dut, write, taken, clocks, Timer(200 * PERIOD_PS, "step"))
    bench.forget()


def handshakes(dut):
    return [int(getattr(dut, f"host_{channel}_taken").value) for channel in ("aw", "w", "b", "ar", "r")]


@cocotb.test()
async def host_access_cut_by_reset(dut):
    """Reads of ID and writes of VECTOR back to back, one of them cut by
    rst_ni low for 2 to 4 clocks while it waits for its ready, the master
    dropping its valids as rst_ni falls: no assertion fires, the accesses
    answered before the reset are right, and the first read and write after
    the reset are served with one handshake on each channel they use."""
    bench = await started(dut, 7)
    check = bench.checker
    await bench.wait_ready()
    bench.axi.drop_at_reset()
    for clocks in (2, 3, 4):
        for write in (False, True):
            what = f"after a {'write' if write else 'read'} cut by a reset of {clocks} clocks"
            await cut_by_reset(bench, write, clocks, clocks)
            if write:
                check.equal(int(dut.host_b_resp.value), OKAY, "write response before the reset")
            else:
                check.equal((int(dut.host_r_resp.value), int(dut.host_r_data.value)), (OKAY, ID_VALUE),
                            "read response before the reset")
            before = handshakes(dut)
            if write:
                check.equal(await bench.axi.write(REGS.RegVector, 0x5A00 | clocks), OKAY, f"first write {what}")
                check.equal(await bench.read(REGS.RegVector), 0x5A00 | clocks, f"VECTOR {what}")
            else:
                check.equal(await bench.read(REGS.RegRespDelay), 384, f"first read {what}")
                check.equal(await bench.read(REGS.RegVector), 0, f"VECTOR {what}")
            await bench.cycles(2)
            added = [after - first for after, first in zip(handshakes(dut), before)]
            check.equal(added, [1, 1, 1, 1, 1] if write else [0, 0, 0, 2, 2], f"AW, W, B, AR and R handshakes {what}")
    bench.finish()
