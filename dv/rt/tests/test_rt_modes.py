import cocotb
from cocotb.triggers import ReadOnly

from rt_bench import LOG_BASE, LOG_SIZE, open_bench
from rt_buffers import CIRCULAR, PING_PONG, SINGLE, Config
from rt_bus import cmd, data
from rt_model import Call
from rt_regs import REGS, desc_byte, ram

ADDRESS = 12
RESP_DELAY = 384
COUNT = 8
REPLY_AFTER_COMMAND = 1152 + RESP_DELAY - 96
COMMAND_END = 1184
MODES = {SINGLE: "single", PING_PONG: "ping-pong", CIRCULAR: "circular"}

# one subaddress per mode, the same number in both directions
LAYOUT = {
    (0, 3): Config(SINGLE, log_success=True, buffer0=0x300),
    (0, 4): Config(PING_PONG, log_success=True, buffer0=0x340, buffer1=0x360),
    (0, 5): Config(CIRCULAR, log_success=True, buffer0=0x380, ring_log2=4),
    (1, 3): Config(SINGLE, log_success=True, buffer0=0x400),
    (1, 4): Config(PING_PONG, log_success=True, buffer0=0x440, buffer1=0x460),
    (1, 5): Config(CIRCULAR, log_success=True, buffer0=0x480, ring_log2=4),
}


def payload(tag, count=COUNT):
    return [(tag << 8 | k) & 0xFFFF for k in range(count)]


async def write_in_traffic(bench, byte, value, strb=0xF, model_time=None):
    """A RAM write while the bus runs: the model takes it among the words at
    its response, or at model_time when a test decides that order itself."""
    await bench.axi.write(ram(byte), value, strb=strb)
    time = bench.axi.last_write_time if model_time is None else model_time
    bench.events.append(Call(time, lambda: bench.model.ram.write32(byte, value, strb)))
    return bench.axi.last_write_time


async def words_in_traffic(bench, address, values):
    for k in range(0, len(values), 2):
        pair = values[k:k + 2]
        byte = 2 * (address + k)
        if len(pair) == 2 and not byte & 2:
            await write_in_traffic(bench, byte, pair[0] | pair[1] << 16)
        else:
            for j, value in enumerate(pair):
                word_byte = byte + 2 * j
                lane = word_byte & 2
                await write_in_traffic(bench, word_byte & ~3, value << 8 * lane, strb=0x3 << lane)


async def state_row(bench, transmit, subaddress):
    return await bench.ram_read64(desc_byte(transmit, subaddress) + 8)


def model_state(bench, transmit, subaddress):
    return bench.model.buffers.state(transmit, subaddress)


async def lay_out(bench, layout=LAYOUT):
    for (transmit, subaddress), config in layout.items():
        await bench.descriptor(transmit, subaddress, config)
        size = 32 if config.mode != CIRCULAR else 1 << config.ring_log2
        await bench.write_words(config.buffer0, payload(0xE0 + subaddress + 16 * transmit, size))
        if config.mode == PING_PONG:
            await bench.write_words(config.buffer1, payload(0xF0 + subaddress + 16 * transmit, 32))
        bench.touched.add((transmit, subaddress))


def message(transmit, subaddress, values, count=COUNT):
    if transmit:
        return [cmd(ADDRESS, 1, subaddress, count & 31)]
    return [cmd(ADDRESS, 0, subaddress, len(values) & 31)] + [data(v) for v in values]


async def check_buffers(bench, layout=LAYOUT):
    for config in layout.values():
        size = 32 if config.mode != CIRCULAR else 1 << config.ring_log2
        await bench.check_words(config.buffer0, size, f"{MODES[config.mode]} buffer 0")
        if config.mode == PING_PONG:
            await bench.check_words(config.buffer1, size, "ping-pong buffer 1")


async def watch_stable(bench, address, values, until, what):
    """Host reads during traffic of a buffer the block must not write."""
    while bench.now() < until:
        bench.checker.equal(await bench.read_words(address, len(values)), values, what)
        await bench.sleep(bench.random.randrange(20, 600))


@cocotb.test()
async def swap_swept_across_a_transmit_command(dut):
    """A swap_toggle write swept clock by clock across the command word of a
    ping-pong transmit. A write answered before the word ends must swap for
    this message, one answered once the reply has started must not, and in
    between either is allowed. The buffer sent is always whole and matches
    current and swap_applied in the state row."""
    bench = await open_bench(dut, ADDRESS)
    check = bench.checker
    subaddress = 4
    config = Config(PING_PONG, log_success=True, buffer0=0x440, buffer1=0x460)
    await bench.descriptor(1, subaddress, config)
    await bench.write_words(0x440, payload(0xA0, 32))
    await bench.write_words(0x460, payload(0xB0, 32))
    bench.touched.add((1, subaddress))
    count = 2
    offsets = list(range(-16, 65)) + list(range(80, REPLY_AFTER_COMMAND - COMMAND_END + 160, 16))
    swapped_at = []
    for n, offset in enumerate(offsets):
        bus = n % 2
        s = bench.soon(2000)
        bench.send(bench.bc.send(bus, message(1, subaddress, [], count), s))
        end = s + COMMAND_END
        state = model_state(bench, 1, subaddress)
        before = (state.current, state.swap_applied)
        await bench.sleep(end + offset - 4 - bench.now())
        config.swap_toggle = not config.swap_toggle
        low = config.pack() & 0xFFFFFFFF
        await bench.axi.write(ram(desc_byte(1, subaddress)), low)
        answered = bench.axi.last_write_time
        await bench.sleep(s + REPLY_AFTER_COMMAND + 1280 * (count + 1) + 400 - bench.now())
        sent = [[w.data for w in item.words[1:]] for _, _, _, item in bench.pins.transmissions()]
        buffers = [[bench.model.ram.word(base + k) for k in range(count)] for base in (0x440, 0x460)]
        what = f"toggle answered {answered - end} clocks after the command word"
        if not check.expect(len(sent) == 1 and sent[0] in buffers, f"{what}: sent {sent}, buffers {buffers}"):
            break
        swapped = buffers.index(sent[0]) != before[0]
        if config.swap_toggle != before[1]:
            if answered < end:
                check.expect(swapped, f"{what}: the old buffer was sent")
            if answered >= s + REPLY_AFTER_COMMAND:
                check.expect(not swapped, f"{what}: the buffer swapped after the reply started")
        if swapped:
            swapped_at.append(answered - end)
        # the model takes the write on the side of the command's delivery that the block chose
        model_time = min(answered, s + 1199) if swapped else max(answered, s + 1201)
        bench.events.append(Call(model_time, lambda value=low: bench.model.ram.write32(desc_byte(1, subaddress),
                                                                                      value)))
        await bench.check_round()
        s = bench.soon()
        bench.send(bench.bc.send(bus, message(1, subaddress, [], 1), s))
        await bench.check_round()
    dut._log.info(f"swap taken with the toggle answered up to {max(swapped_at, default=None)} clocks after "
                  f"the command word")
    bench.finish()


@cocotb.test()
async def unlock_swept_across_a_commit(dut):
    """An unlock swept clock by clock from 24 clocks before to 40 after the
    valid end of a ping-pong receive whose other buffer already held a
    message taken while locked. The state row read after the response
    names a buffer that holds a whole message, and after the round the
    last message is current with fresh clear."""
    bench = await open_bench(dut, ADDRESS)
    check = bench.checker
    subaddress = 4
    config = LAYOUT[(0, subaddress)]
    await lay_out(bench, {(0, subaddress): config})
    bases = (config.buffer0, config.buffer1)
    count = 3
    tag = 1
    for offset in range(-24, 41):
        await bench.set_lock(1 << subaddress)
        s = bench.soon()
        bench.send(bench.bc.send(0, message(0, subaddress, payload(tag, count)), s))
        await bench.check_round()
        held = [bench.model.ram.word(bases[model_state(bench, 0, subaddress).current] + k) for k in range(count)]
        s = bench.soon()
        bench.send(bench.bc.send(1, message(0, subaddress, payload(tag + 1, count)), s))
        end = s + 1280 * count + REPLY_AFTER_COMMAND + 1280
        await bench.sleep(end + offset - bench.now())
        await bench.set_lock(0, in_traffic=True)
        row = await state_row(bench, 0, subaddress)
        seen = await bench.read_words(bases[row >> 13 & 1], count)
        check.expect(seen in (held, payload(tag + 1, count)),
                     f"unlock {offset} clocks from the end: buffer {row >> 13 & 1} read as {[hex(w) for w in seen]}")
        check.equal(row >> 14 & 1, 0, f"unlock {offset} clocks from the end: fresh after the response")
        await bench.check_round()
        check.equal(await bench.read_words(bases[model_state(bench, 0, subaddress).current], count),
                    payload(tag + 1, count), f"unlock {offset} clocks from the end: current buffer after the round")
        tag += 2
    await check_buffers(bench, {(0, subaddress): config})
    bench.finish()


@cocotb.test()
async def interruptions_in_every_mode(dut):
    """In each mode and direction, a message cut by a superseding command on
    the other bus, by reset remote terminal on the other bus, and for a
    receive by reset remote terminal in place of a data word, commits
    nothing: message_count, tag and ring pointer stay, the ping-pong current
    buffer stays (a transmit swap requested before the command stands), and
    the next valid message carries on from there."""
    bench = await open_bench(dut, ADDRESS)
    check = bench.checker
    await lay_out(bench)
    cuts = {0: ("supersede", "reset_rt_other", "reset_rt_same"), 1: ("supersede", "reset_rt_other")}
    tag = 0x10
    for (transmit, subaddress), config in LAYOUT.items():
        for cut in cuts[transmit]:
            what = f"{MODES[config.mode]} {'transmit' if transmit else 'receive'} cut by {cut}"
            s = bench.soon()
            bench.send(bench.bc.send(0, message(transmit, subaddress, payload(tag)), s))
            await bench.check_round()
            if config.mode == PING_PONG and transmit:
                config.swap_toggle = not config.swap_toggle
                await bench.descriptor(transmit, subaddress, config)
            before = await state_row(bench, transmit, subaddress)
            s = bench.soon()
            words = message(transmit, subaddress, payload(tag + 1))
            # mid-word 3 of the data (receive) or of the reply (transmit)
            middle = s + 1280 * 4 - 600 if not transmit else s + REPLY_AFTER_COMMAND + 1280 * 3 + 600
            if cut == "reset_rt_same":
                words = words[:4] + [cmd(ADDRESS, 1, 0, 8)]
            bench.send(bench.bc.send(0, words, s))
            current = LAYOUT[(0, 4)]
            current = (current.buffer0, current.buffer1)[model_state(bench, 0, 4).current]
            watched = [(current, f"{what}: current receive ping-pong buffer read during the message")]
            if transmit:
                watched.append((config.buffer0, f"{what}: transmit buffer read during the message"))
            watchers = [cocotb.start_soon(watch_stable(bench, address, [bench.model.ram.word(address + k)
                                                                         for k in range(16)],
                                                       middle + 2000, text)) for address, text in watched]
            if cut == "supersede":
                bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 0, 2)], middle))
            elif cut == "reset_rt_other":
                bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 0, 8)], middle))
            for watcher in watchers:
                await watcher
            ends = await bench.check_round()
            first = "WORD_COUNT" if cut == "reset_rt_same" else "SUPERSEDED"
            bench.expect_outcomes(ends, [first, "OK"], what)
            after = await state_row(bench, transmit, subaddress)
            keep = 0xFFFFFFFF_FF00_0000 | 0x1FFF | (0xFF << 16)
            if not (config.mode == PING_PONG and transmit):
                keep |= 1 << 13
            if config.mode == PING_PONG and not transmit:
                check.equal(after >> 14 & 1, 0, f"{what}: fresh after the cut")
            check.equal(after & keep, before & keep, f"{what}: state row fields a commit changes")
            if config.mode == PING_PONG and transmit:
                check.equal(after >> 15 & 1, int(config.swap_toggle), f"{what}: swap_applied")
            s = bench.soon()
            bench.send(bench.bc.send(1, message(transmit, subaddress, payload(tag + 2)), s))
            ends = await bench.check_round()
            bench.expect_outcomes(ends, ["OK"], f"{what}: the next message")
            tag += 4
        await check_buffers(bench)
    bench.finish()


@cocotb.test()
async def descriptor_rewritten_during_a_message(dut):
    """A host rewrite of a descriptor while its message runs (new buffer
    addresses, and for some a new mode) leaves that message on the old
    configuration; the next command to the subaddress uses the new one."""
    bench = await open_bench(dut, ADDRESS)
    await lay_out(bench)
    rewrites = {
        (0, 3): Config(SINGLE, log_success=True, buffer0=0x500),
        (0, 4): Config(PING_PONG, log_success=True, buffer0=0x520, buffer1=0x540),
        (0, 5): Config(PING_PONG, log_success=True, buffer0=0x600, buffer1=0x560),
        (1, 3): Config(CIRCULAR, log_success=True, buffer0=0x580, ring_log2=3),
        (1, 4): Config(PING_PONG, log_success=True, swap_toggle=True, buffer0=0x5A0, buffer1=0x5C0),
        (1, 5): Config(CIRCULAR, log_success=True, buffer0=0x5E0, ring_log2=5),
    }
    for base in range(0x500, 0x620, 0x20):
        await bench.write_words(base, payload(base >> 5, 32))
    tag = 0x40
    for (transmit, subaddress), config in rewrites.items():
        s = bench.soon()
        bench.send(bench.bc.send(0, message(transmit, subaddress, payload(tag)), s))
        middle = s + 1280 * 3 if not transmit else s + REPLY_AFTER_COMMAND + 1280 * 2
        await bench.sleep(middle - bench.now())
        row = config.pack()
        byte = desc_byte(transmit, subaddress)
        await write_in_traffic(bench, byte, row & 0xFFFFFFFF)
        await write_in_traffic(bench, byte + 4, row >> 32)
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["OK"], f"message during the rewrite of {transmit}/{subaddress}")
        for k in range(2):
            s = bench.soon()
            bench.send(bench.bc.send(k, message(transmit, subaddress, payload(tag + 1 + k), 6), s))
            ends = await bench.check_round()
            bench.expect_outcomes(ends, ["OK"], f"message {k + 1} after the rewrite of {transmit}/{subaddress}")
        tag += 4
    await check_buffers(bench, rewrites)
    await check_buffers(bench)
    bench.finish()


@cocotb.test()
async def reset_in_ping_pong_traffic(dut):
    """rst_ni in the middle of ping-pong traffic (receiving data, replying,
    and just after a commit), with the receive subaddress locked and a
    transmit swap requested in the descriptor: after the post-reset pass every state row reads 0, the RAM
    is kept, and the first messages after ENABLE use buffer 1 for a receive
    and apply the pending swap for a transmit."""
    bench = await open_bench(dut, ADDRESS)
    check = bench.checker
    await lay_out(bench)
    tag = 0x60
    script = [(0, 4), (1, 4), (0, 4), (1, 4), (0, 5), (0, 4)]
    for point in ("receive_data", "transmit_reply", "after_commit"):
        config = LAYOUT[(1, 4)]
        config.swap_toggle = not config.swap_toggle
        await write_in_traffic(bench, desc_byte(1, 4), config.pack() & 0xFFFFFFFF)
        await bench.set_lock(1 << 4, in_traffic=True)
        first = bench.soon()
        starts = [first + n * (1280 * (COUNT + 2) + REPLY_AFTER_COMMAND + 2000) for n in range(len(script))]
        if point == "receive_data":
            cut = starts[2] + 1280 * 4 + 600
        elif point == "transmit_reply":
            cut = starts[3] + REPLY_AFTER_COMMAND + 1280 * 2 + 600
        else:
            cut = starts[2] + 1280 * COUNT + REPLY_AFTER_COMMAND + 1280 + 40
        for n, (transmit, subaddress) in enumerate(script):
            if starts[n] < cut:
                bench.send(bench.bc.send(n % 2, message(transmit, subaddress, payload(tag + n)), starts[n]))
        quiet = max(e.s for e in bench.events if hasattr(e, "s")) + 1280
        await bench.sleep(cut - bench.now())
        # the model takes every word delivered before the reset, so that the
        # words a cut receive stored are in its RAM image
        bench.model.run([e for e in bench.events if e.delivery < cut], until=cut)
        dut.rst_n.value = 0
        await ReadOnly()
        check.equal(int(dut.tx_inh.value), 3, f"{point}: both transmitters inhibited in reset")
        await bench.cycles(8)
        bench.axi.idle()
        dut.rst_n.value = 1
        bench.forget()
        await bench.wait_ready()
        check.equal(await bench.read(REGS.RegLock), 0, f"{point}: LOCK after reset")
        for index in range(64):
            row = await bench.ram_read64(16 * index + 8)
            check.equal(row, 0, f"{point}: state row {index} after the post-reset pass")
        await check_buffers(bench)
        await bench.set_log(LOG_BASE, LOG_SIZE)
        if quiet > bench.now():
            await bench.sleep(quiet - bench.now())
        await bench.set_ctrl(True, True)
        s = bench.soon()
        bench.send(bench.bc.send(1, message(0, 4, payload(tag + 8)), s))
        bench.send(bench.bc.send(0, message(1, 4, []), s + 1280 * (COUNT + 2) + REPLY_AFTER_COMMAND + 2000))
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["OK", "OK"], f"{point}: first messages after ENABLE")
        check.equal((await state_row(bench, 0, 4)) >> 13 & 1, 1, f"{point}: receive current after the first message")
        check.equal((await state_row(bench, 1, 4)) >> 15 & 1, int(config.swap_toggle),
                    f"{point}: swap_applied after the first transmit")
        await check_buffers(bench)
        tag += 0x10
    bench.finish()
