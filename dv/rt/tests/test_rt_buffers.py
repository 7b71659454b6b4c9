import cocotb

from rt_bench import open_bench
from rt_buffers import PING_PONG, Config
from rt_bus import cmd, data
from rt_regs import REGS, desc_byte

ADDRESS = 8
SUBADDRESS = 6
BUFFERS = (0x300, 0x320)
COUNT = 8


def message_words(tag, count=COUNT):
    return [tag << 8 | k for k in range(count)]


async def ping_pong(bench):
    await bench.descriptor(0, SUBADDRESS, Config(PING_PONG, log_success=True, buffer0=BUFFERS[0],
                                                 buffer1=BUFFERS[1]))
    await bench.write_words(BUFFERS[0], [0] * 64)


async def current(bench):
    return (await bench.ram_read64(desc_byte(0, SUBADDRESS) + 8)) >> 13 & 1


def receive(bench, s, values, bus=0):
    return bench.send(bench.bc.send(bus, [cmd(ADDRESS, 0, SUBADDRESS, len(values) & 31)]
                                    + [data(v) for v in values], s))


@cocotb.test()
async def lock_swept_across_a_commit(dut):
    """A LOCK write swept from 20 clocks before to 32 clocks after the valid
    end of a ping-pong receive: after the response, the buffer that the
    state row names current holds a whole message and is not written while
    the lock holds, though a further message is received."""
    bench = await open_bench(dut, ADDRESS)
    await ping_pong(bench)
    tag = 1
    for offset in range(-20, 33):
        s = bench.soon()
        receive(bench, s, message_words(tag))
        end = s + 1280 * COUNT + 1152 + 384 - 96 + 1280
        await bench.sleep(end + offset - bench.now())
        await bench.write(REGS.RegLock, 1 << SUBADDRESS)
        held = await current(bench)
        before = await bench.read_words(BUFFERS[held], COUNT)
        bench.checker.expect(before in (message_words(tag), message_words(tag - 1)) or tag == 1,
                             f"offset {offset}: current buffer {held} holds {[hex(w) for w in before]}")
        s = bench.soon()
        receive(bench, s, message_words(tag + 1), bus=1)
        await bench.settle()
        bench.checker.equal(await current(bench), held, f"offset {offset}: current buffer while locked")
        bench.checker.equal(await bench.read_words(BUFFERS[held], COUNT), before,
                            f"offset {offset}: current buffer written while locked")
        await bench.write(REGS.RegLock, 0)
        tag += 2
        bench.pins.clear()
    bench.finish()


@cocotb.test()
async def failed_message_never_current(dut):
    """While locked, a valid message fills the other buffer, then a message
    that fails after writing words of it (parity, gap, a superseding command
    on the other bus, reset remote terminal in place of a data word) clears
    fresh, so the unlock leaves the current buffer as it was."""
    bench = await open_bench(dut, ADDRESS)
    await ping_pong(bench)
    bench.touched.add((0, SUBADDRESS))
    failures = ["parity", "gap", "supersede", "reset_rt"]
    for k, failure in enumerate(failures):
        await bench.set_lock(1 << SUBADDRESS)
        s = bench.soon()
        receive(bench, s, message_words(0x10 + k))
        await bench.check_round()
        s = bench.soon()
        words = [cmd(ADDRESS, 0, SUBADDRESS, COUNT)] + [data(v) for v in message_words(0x20 + k)]
        if failure == "parity":
            words[4].parity_error = True
        elif failure == "gap":
            words[5].gap = 100
        elif failure == "reset_rt":
            words = words[:4] + [cmd(ADDRESS, 1, 0, 8)]
        bench.send(bench.bc.send(0, words, s))
        if failure == "supersede":
            bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 0, 2)], s + 1280 * 4 - 600))
        ends = await bench.check_round()
        bench.checker.expect(ends and ends[0].outcome != 0, f"{failure}: the message must fail")
        await bench.set_lock(0)
        await bench.check_state()
        for base in BUFFERS:
            await bench.check_words(base, COUNT, f"{failure}: buffer")
    bench.finish()


@cocotb.test()
async def unlock_during_a_message(dut):
    """An unlock 200 clocks after the command word of a receive message and
    before its first data word is decided at its end: a valid end makes the
    written buffer current, a failure after a data word keeps the current
    one, and a superseding command before any data word flips to the
    earlier message."""
    bench = await open_bench(dut, ADDRESS)
    await ping_pong(bench)
    bench.touched.add((0, SUBADDRESS))
    for k, ending in enumerate(("valid", "parity", "supersede")):
        await bench.set_lock(1 << SUBADDRESS)
        s = bench.soon()
        receive(bench, s, message_words(0x30 + k))
        await bench.check_round()
        s = bench.soon(2000)
        words = [cmd(ADDRESS, 0, SUBADDRESS, COUNT)] + [data(v) for v in message_words(0x40 + k)]
        if ending == "parity":
            words[3].parity_error = True
        bench.send(bench.bc.send(0, words, s))
        if ending == "supersede":
            bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 0, 2)], s + 700))
        # more than 128 clocks after the command word, where the unlock is
        # decided at the message end
        await bench.sleep(s + 1184 + 200 - bench.now())
        await bench.set_lock(0, in_traffic=True)
        await bench.check_round()
        for base in BUFFERS:
            await bench.check_words(base, COUNT, f"{ending}: buffer")
    bench.finish()


@cocotb.test()
async def swap_never_during_a_message(dut):
    """A ping-pong transmit buffer refilled and its swap_toggle inverted
    while a message sends it: that message sends the old buffer throughout,
    the next one the new buffer."""
    bench = await open_bench(dut, ADDRESS)
    config = Config(PING_PONG, log_success=True, buffer0=0x400, buffer1=0x440)
    await bench.descriptor(1, SUBADDRESS, config)
    await bench.write_words(0x400, message_words(0x50, 32))
    await bench.write_words(0x440, message_words(0x51, 32))
    bench.touched.add((1, SUBADDRESS))
    for k in range(3):
        s = bench.soon()
        bench.send(bench.bc.send(k % 2, [cmd(ADDRESS, 1, SUBADDRESS, 0)], s))
        bench.model.run(bench.events, until=s + 1280)
        bench.events = []
        await bench.sleep(s + 1152 + 384 + 1280 * 3 - bench.now())
        idle = 0x400 if (await current_tx(bench)) else 0x440
        config.swap_toggle = not config.swap_toggle
        await bench.write_words(idle, message_words(0x60 + k, 32))
        await bench.descriptor(1, SUBADDRESS, config)
        await bench.check_round()
        s = bench.soon()
        bench.send(bench.bc.send(k % 2, [cmd(ADDRESS, 1, SUBADDRESS, 4)], s))
        await bench.check_round()
    bench.finish()


async def current_tx(bench):
    return (await bench.ram_read64(desc_byte(1, SUBADDRESS) + 8)) >> 13 & 1
