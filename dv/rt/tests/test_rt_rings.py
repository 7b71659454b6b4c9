import cocotb

from rt_bench import open_bench
from rt_buffers import CIRCULAR, PING_PONG, SINGLE, Config
from rt_bus import cmd, data
from rt_model import Call
from rt_regs import desc_byte
from test_rt_modes import REPLY_AFTER_COMMAND, payload, state_row, write_in_traffic, words_in_traffic

ADDRESS = 21


def ring_words(config):
    size = 1 << config.ring_log2
    base = config.buffer0 & ~(size - 1)
    return base, size


@cocotb.test()
async def ring_wrapped_twice(dut):
    """Receive and transmit rings passed end to end more than twice, with
    messages that stop exactly at the end, that straddle it, and that go
    round a small ring twice in one message, while the host reads the ring.
    Each state row is checked for its pointer and wrap count, each log entry
    for its data address and word count, and every word the host reads
    during a message is the word before or after it."""
    bench = await open_bench(dut, ADDRESS)
    check = bench.checker
    rings = {
        (0, 7): (Config(CIRCULAR, log_success=True, buffer0=0x60A, ring_log2=4), (5, 11, 7, 9, 3, 16, 16, 1)),
        (0, 8): (Config(CIRCULAR, log_success=True, buffer0=0x640, ring_log2=3), (20, 12, 3, 8)),
        (0, 9): (Config(CIRCULAR, log_success=True, buffer0=0x650, ring_log2=0), (3, 1, 2)),
        (1, 7): (Config(CIRCULAR, log_success=True, buffer0=0x661, ring_log2=4), (5, 11, 7, 9, 3, 16, 16, 1)),
        (1, 8): (Config(CIRCULAR, log_success=True, buffer0=0x680, ring_log2=3), (20, 12, 3, 8)),
        (1, 9): (Config(CIRCULAR, log_success=True, buffer0=0x688, ring_log2=0), (3, 1, 2)),
    }
    for (transmit, subaddress), (config, _) in rings.items():
        await bench.descriptor(transmit, subaddress, config)
        base, size = ring_words(config)
        await bench.write_words(base, payload(0x70 + subaddress + 8 * transmit, size))
        bench.touched.add((transmit, subaddress))
    tag = 0x80
    for (transmit, subaddress), (config, counts) in rings.items():
        base, size = ring_words(config)
        pointer = wraps = 0
        for n, count in enumerate(counts):
            what = f"{'transmit' if transmit else 'receive'} ring {subaddress} message {n}"
            before = [bench.model.ram.word(base + k) for k in range(size)]
            s = bench.soon()
            if transmit:
                words = [cmd(ADDRESS, 1, subaddress, count & 31)]
            else:
                words = [cmd(ADDRESS, 0, subaddress, count & 31)] + [data(v) for v in payload(tag, count)]
            bench.send(bench.bc.send(n % 2, words, s))
            reads = []
            while bench.now() < s + 1280 * (count + 2) + REPLY_AFTER_COMMAND:
                reads.append(await bench.read_words(base, size))
                await bench.sleep(bench.random.randrange(1, 400))
            ends = await bench.check_round()
            bench.expect_outcomes(ends, ["OK"], what)
            # a word of the ring may be written more than once in one message
            allowed = [{value} for value in before]
            if not transmit:
                for k, value in enumerate(payload(tag, count)):
                    allowed[(pointer + k) % size].add(value)
            for seen in reads:
                torn = [k for k in range(size) if seen[k] not in allowed[k]]
                check.expect(not torn, f"{what}: ring words {torn} read as no value of the message")
            row = await state_row(bench, transmit, subaddress)
            check.equal(row >> 16 & 0xFF, (wraps + (pointer + count) // size) & 0xFF, f"{what}: wrap_count")
            check.equal(row & 0x1FFF, (pointer + count) % size, f"{what}: ring_pointer")
            check.equal(ends[0].data_addr, base + pointer, f"{what}: model's data address")
            check.equal(ends[0].words, count, f"{what}: model's word count")
            wraps += (pointer + count) // size
            pointer = (pointer + count) % size
            tag += 1
        check.expect(wraps >= 2, f"{'transmit' if transmit else 'receive'} ring {subaddress}: wrapped {wraps} times")
    bench.finish()


# random traffic: fixed word counts per subaddress, so a read of a ping-pong
# buffer holds exactly one message
TRAFFIC = {
    (0, 10): (Config(PING_PONG, log_success=True, buffer0=0x700, buffer1=0x720), 6),
    (0, 11): (Config(PING_PONG, log_success=True, buffer0=0x740, buffer1=0x760), 12),
    (1, 12): (Config(PING_PONG, log_success=True, buffer0=0x780, buffer1=0x7A0), 9),
    (0, 13): (Config(CIRCULAR, log_success=True, buffer0=0x7C0, ring_log2=5), 10),
    (1, 13): (Config(CIRCULAR, log_success=True, buffer0=0x7E0, ring_log2=4), 7),
    (0, 14): (Config(SINGLE, log_success=True, buffer0=0x800), 4),
    (1, 14): (Config(SINGLE, log_success=False, buffer0=0x820), 5),
}
RECEIVE_PING_PONG = (10, 11)


class Schedule:
    """One round of bus traffic and the windows in which a host action
    would meet it in an order the specification leaves free."""

    def __init__(self):
        self.items = []
        self.quiet = {}
        self.last = 0

    def keep_clear(self, key, start, end):
        self.quiet.setdefault(key, []).append((start, end))

    def clear_at(self, key, time):
        """The end of the window that holds time, or None."""
        for start, end in self.quiet.get(key, ()):
            if start <= time <= end:
                return end
        return None


def plan_round(bench, tag, messages=10):
    rng = bench.random
    schedule = Schedule()
    s = bench.soon(3000)
    for _ in range(messages):
        transmit, subaddress = rng.choice(list(TRAFFIC))
        count = TRAFFIC[(transmit, subaddress)][1]
        bus = rng.randrange(2)
        if transmit:
            words = [cmd(ADDRESS, 1, subaddress, count)]
            end = s + REPLY_AFTER_COMMAND + 1280 * (count + 1)
        else:
            words = [cmd(ADDRESS, 0, subaddress, count)] + [data(v) for v in payload(tag, count)]
            end = s + 1280 * count + REPLY_AFTER_COMMAND + 1280
        fault = rng.random()
        cut = None
        if not transmit and fault < 0.15:
            k = rng.randrange(count)
            words[1 + k].parity_error = True
            cut = s + 1280 * (k + 1) + 1200
        elif fault < 0.25:
            cut = rng.randrange(s + 1400, end - 200)
            schedule.items.append((1 - bus, [cmd(ADDRESS, 1, 0, 2)], cut - 1200))
            end = max(end, cut + REPLY_AFTER_COMMAND + 1280)
        schedule.items.append((bus, words, s))
        key = (transmit, subaddress)
        schedule.keep_clear(key, s + 1184 - 64, s + 1184 + 128 + REPLY_AFTER_COMMAND)
        schedule.keep_clear(key, end - 1500, end + 150)
        if cut is not None:
            schedule.keep_clear(key, cut - 150, cut + 150)
        tag += 1
        s = end + rng.randrange(300, 3000)
    schedule.last = s
    return schedule, tag


async def when_clear(bench, schedule, key, latency=40):
    while True:
        now = bench.now()
        wait = schedule.clear_at(key, now) or schedule.clear_at(key, now + latency)
        if wait is None:
            return
        await bench.sleep(wait + 1 - now)


async def reader(bench, schedule, records, held):
    """Lock a receive ping-pong subaddress, read the buffer the state row
    names current, unlock; the model snapshots that buffer at the lock."""
    rng = bench.random
    while bench.now() < schedule.last - 4000:
        await bench.sleep(rng.randrange(200, 4000))
        subaddress = rng.choice(RECEIVE_PING_PONG)
        config, count = TRAFFIC[(0, subaddress)]
        key = (0, subaddress)
        await when_clear(bench, schedule, key)
        record = {"subaddress": subaddress}

        def snapshot(record=record, config=config, count=count):
            state = bench.model.buffers.state(0, record["subaddress"])
            base = (config.buffer0, config.buffer1)[state.current]
            record["current"] = state.current
            record["words"] = [bench.model.ram.word(base + k) for k in range(count)]

        held[0] |= 1 << subaddress
        await bench.set_lock(held[0], in_traffic=True)
        bench.events.append(Call(bench.now(), snapshot))
        row = await state_row(bench, 0, subaddress)
        record["seen_current"] = row >> 13 & 1
        record["seen"] = await bench.read_words((config.buffer0, config.buffer1)[row >> 13 & 1], count)
        records.append(record)
        if rng.random() < 0.7:
            await bench.sleep(rng.randrange(10, 3000))
            await when_clear(bench, schedule, key)
            held[0] &= ~(1 << subaddress)
            await bench.set_lock(held[0], in_traffic=True)


async def swapper(bench, schedule, tag):
    """Refill the idle transmit buffer and invert swap_toggle, once the
    previous swap has been applied."""
    rng = bench.random
    config, count = TRAFFIC[(1, 12)]
    key = (1, 12)
    while bench.now() < schedule.last - 6000:
        await bench.sleep(rng.randrange(500, 6000))
        row = await state_row(bench, 1, 12)
        if (row >> 15 & 1) != int(config.swap_toggle):
            continue
        idle = (config.buffer0, config.buffer1)[(row >> 13 & 1) ^ 1]
        await words_in_traffic(bench, idle, payload(tag, count))
        tag += 1
        await when_clear(bench, schedule, key)
        config.swap_toggle = not config.swap_toggle
        await write_in_traffic(bench, desc_byte(1, 12), config.pack() & 0xFFFFFFFF)
    return tag


async def browser(bench, schedule):
    """Reads of the single and circular buffers that add host traffic."""
    rng = bench.random
    while bench.now() < schedule.last - 2000:
        config, count = rng.choice([TRAFFIC[key] for key in TRAFFIC if TRAFFIC[key][0].mode != PING_PONG])
        await bench.read_words(config.buffer0, 16)
        await bench.sleep(rng.randrange(50, 1500))


@cocotb.test()
async def host_never_reads_a_torn_buffer(dut):
    """Random traffic to ping-pong, circular and single subaddresses in both
    directions with parity errors and superseding commands, while the host
    locks, reads and unlocks the receive ping-pong buffers, refills and
    swaps the transmit one, and reads the others. Every read of a current
    buffer equals the model's buffer at the lock, which is a whole message."""
    bench = await open_bench(dut, ADDRESS)
    check = bench.checker
    sent = {subaddress: set() for subaddress in RECEIVE_PING_PONG}
    for (transmit, subaddress), (config, count) in TRAFFIC.items():
        await bench.descriptor(transmit, subaddress, config)
        await bench.write_words(config.buffer0, payload(0x10 + subaddress, 32))
        if config.mode == PING_PONG:
            await bench.write_words(config.buffer1, payload(0x30 + subaddress, 32))
        if subaddress in sent:
            sent[subaddress] |= {tuple(payload(0x10 + subaddress, count)), tuple(payload(0x30 + subaddress, count))}
        bench.touched.add((transmit, subaddress))
    tag = 0x40
    swap_tag = 0x100
    reads = 0
    for _ in range(8):
        schedule, next_tag = plan_round(bench, tag)
        for bus, words, s in schedule.items:
            bench.send(bench.bc.send(bus, words, s))
            if words[0].data >> 10 & 1 == 0 and (words[0].data >> 5 & 31) in sent:
                sent[words[0].data >> 5 & 31].add(tuple(w.data for w in words[1:]))
        tag = next_tag
        records = []
        held = [0]
        tasks = [cocotb.start_soon(reader(bench, schedule, records, held)), cocotb.start_soon(browser(bench, schedule))]
        swap = cocotb.start_soon(swapper(bench, schedule, swap_tag))
        for task in tasks:
            await task
        swap_tag = await swap
        await bench.check_round()
        for record in records:
            what = f"read of receive ping-pong subaddress {record['subaddress']}"
            check.equal(record["seen_current"], record.get("current"), f"{what}: current at the lock")
            check.equal(record["seen"], record.get("words"), f"{what}: buffer")
            check.expect(tuple(record.get("words", ())) in sent[record["subaddress"]],
                         f"{what}: the model's buffer at the lock is no whole message")
        reads += len(records)
        await bench.set_lock(0)
        await bench.check_round()
    dut._log.info(f"{reads} locked reads of a current receive buffer")
    check.expect(reads >= 20, f"only {reads} locked reads")
    bench.finish()
