import random

import cocotb
from cocotb.handle import HierarchyArrayObject, HierarchyObject
from cocotb.triggers import RisingEdge, Timer

from axi import OKAY, AxiLite, Backpressure
from bus import PERIOD_PS, LineMonitor, TimeBase, rising_edges
from rt_buffers import Config
from rt_bus import BusController, PinMonitor, Source, TransmittingRt
from rt_model import COMMAND_SYNC, OUTCOME_NAMES, SYNC_DECISION, Call, Cmd, RtModel, RxWord, unpack_entry
from rt_regs import REGS, TABLE_BYTE, desc_byte, ram

ENTRY_FIELDS = ("tag", "status", "command", "second", "data_addr", "words", "outcome", "bus", "broadcast")


def find_scopes(root, names, depth=4):
    """Instances below root that carry every one of the given port names."""
    found = []

    def walk(handle, level):
        for child in handle:
            if not isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                continue
            if isinstance(child, HierarchyObject) and all(hasattr(child, name) for name in names):
                found.append(child)
            elif level < depth:
                walk(child, level + 1)

    walk(root, 0)
    return found


def strap_parity(address):
    """The parity strap that makes the six strap bits odd."""
    return 0 if bin(address & 31).count("1") % 2 else 1


class Checker:
    def __init__(self, log):
        self.log = log
        self.failures = []

    def expect(self, condition, message):
        if not condition:
            self.failures.append(message)
            self.log.error(message)
        return condition

    def equal(self, seen, expected, what):
        return self.expect(seen == expected, f"{what}: seen {fmt(seen)}, expected {fmt(expected)}")

    def check(self):
        if self.failures:
            raise AssertionError(f"{len(self.failures)} mismatches, first: {self.failures[0]}")


def fmt(value):
    if isinstance(value, int) and not isinstance(value, bool):
        return f"0x{value:x}"
    return str(value)


class RtBench:
    """The remote terminal with its clock, time base, host, bus senders,
    pin monitors and transaction model."""

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED if seed is None else seed
        self.random = random.Random(self.seed)
        self.xcvr_delay_ps = int(dut.XcvrDelayPs.value)
        self.timebase = TimeBase(dut)
        self.axi = AxiLite(dut, backpressure=Backpressure(self.seed))
        self.model = RtModel()
        self.bc = BusController(self, [dut.bc_a, dut.bc_b], "bc", self.seed)
        self.peer = TransmittingRt(self, [dut.peer_a, dut.peer_b], "peer", self.seed + 1)
        self.junk = Source(self, [dut.junk_a, dut.junk_b], "junk", self.seed + 2)
        self.pins = PinMonitor(self)
        self.lines = [LineMonitor(dut.u_line_a_monitor, 0), LineMonitor(dut.u_line_b_monitor, 1)]
        self.checker = Checker(dut._log)
        self.events = []
        self.sync_seen = []
        self.replies_done = 0
        self.ends_done = 0
        self.entries_done = 0
        self.sync_done = 0
        self.response_times = []
        self.late_starts = []
        self.touched = set()
        self.straps = 5
        self.started = False
        self.state_mask = (1 << 64) - 1

    # bring-up

    async def start(self, address=5, time=None):
        self.axi.idle()
        self.set_straps(address)
        self.dut.rst_n.value = 0
        start = time if time is not None else (1 << 40) + self.random.randrange(1 << 32)
        await self.timebase.load(start)
        self.pins.start()
        for monitor in self.lines:
            monitor.start()
        cocotb.start_soon(self.watch_sync())
        await self.reset()
        self.started = True

    async def reset(self, cycles=10):
        self.dut.rst_n.value = 0
        await self.cycles(cycles)
        self.dut.rst_n.value = 1
        self.forget()
        await self.cycles(3)

    def forget(self):
        """After a reset of the block: the model restarts and the round's
        traffic and pin records are dropped."""
        self.model.reset()
        self.replies_done = self.ends_done = self.entries_done = self.sync_done = 0
        self.events = []
        self.pins.clear()
        self.sync_seen.clear()

    async def wait_ready(self, limit=400):
        """Poll STATUS until the post-reset pass has finished."""
        for _ in range(limit // 8):
            value = await self.read(REGS.RegStatus)
            if not value >> REGS.StatusInitBusyBit & 1:
                return
            await self.cycles(8)
        raise AssertionError(f"post-reset pass still running {limit} clocks after reset")

    def set_straps(self, address, parity=None):
        self.straps = address & 31
        self.dut.rt_addr.value = address & 31
        self.dut.rt_addr_par.value = strap_parity(address) if parity is None else parity

    async def cycles(self, count):
        await rising_edges(self.dut.clk, count)

    async def sleep(self, clocks):
        await Timer(clocks * PERIOD_PS, "step")

    def now(self):
        return self.timebase.now()

    async def watch_sync(self):
        while True:
            await RisingEdge(self.dut.sync_pulse)
            if self.started:
                self.sync_seen.append(self.now())

    # host port

    async def write(self, offset, value, expect=OKAY):
        return await self.axi.write(offset, value, expect=expect)

    async def read(self, offset, expect=OKAY):
        return await self.axi.read(offset, expect=expect)

    async def ram_write32(self, byte, value, strb=0xF, expect=OKAY):
        response = await self.axi.write(ram(byte), value, strb=strb, expect=expect)
        if response == OKAY:
            self.model.ram.write32(byte, value, strb)
        return response

    async def ram_read32(self, byte):
        return await self.axi.read(ram(byte))

    async def ram_read64(self, byte):
        low = await self.ram_read32(byte)
        return low | await self.ram_read32(byte + 4) << 32

    async def write_words(self, address, values):
        """16-bit words from word address `address`."""
        k = 0
        while k < len(values):
            byte = 2 * (address + k)
            if byte & 2 or k + 1 == len(values):
                lane = byte & 2
                await self.ram_write32(byte & ~3, (values[k] & 0xFFFF) << (8 * lane), strb=0x3 << lane)
                k += 1
            else:
                await self.ram_write32(byte, values[k] & 0xFFFF | (values[k + 1] & 0xFFFF) << 16)
                k += 2

    async def read_words(self, address, count):
        words = []
        byte = 2 * address & ~3
        first = address & 1
        while len(words) < count + first:
            value = await self.ram_read32(byte & 0x3FFF)
            words += [value & 0xFFFF, value >> 16]
            byte += 4
        return words[first:first + count]

    async def descriptor(self, transmit, subaddress, config):
        byte = desc_byte(transmit, subaddress)
        row = config.pack()
        await self.ram_write32(byte, row & 0xFFFFFFFF)
        await self.ram_write32(byte + 4, row >> 32)

    async def table_bit(self, index, value=True):
        byte = TABLE_BYTE + (index // 32) * 4
        word = await self.ram_read32(byte)
        bit = 1 << (index % 32)
        word = word | bit if value else word & ~bit
        await self.ram_write32(byte, word)

    async def clear_table(self):
        for byte in range(TABLE_BYTE, TABLE_BYTE + 0x200, 4):
            await self.ram_write32(byte, 0)

    async def clear_descriptors(self):
        for index in range(64):
            await self.descriptor(index >> 5, index & 31, Config())

    async def set_ctrl(self, enable=True, broadcast=False, dbc=False, expect=OKAY):
        value = int(enable) << REGS.CtrlEnableBit | int(broadcast) << REGS.CtrlBroadcastBit
        value |= int(dbc) << REGS.CtrlDbcAcceptBit
        response = await self.write(REGS.RegCtrl, value, expect=expect)
        if response == OKAY:
            self.model.set_ctrl(value, self.straps)
        return response

    async def set_status_bits(self, terminal_flag=False, subsystem=False, busy=False, service=False):
        value = int(terminal_flag) | int(subsystem) << 1 | int(busy) << 2 | int(service) << 3
        await self.write(REGS.RegStatusBits, value)
        self.model.set_status_bits(value)

    async def set_resp_delay(self, clocks):
        await self.write(REGS.RegRespDelay, clocks)
        self.model.resp_delay = clocks

    async def set_rtrt_timeout(self, clocks):
        await self.write(REGS.RegRtrtTimeout, clocks)
        self.model.rtrt_timeout = clocks

    async def set_words(self, vector=None, bit_word=None):
        if vector is not None:
            await self.write(REGS.RegVector, vector)
            self.model.vector = vector
        if bit_word is not None:
            await self.write(REGS.RegBitWord, bit_word)
            self.model.bit_word = bit_word

    async def set_irq_mask(self, mask):
        await self.write(REGS.RegIrqMask, mask)
        self.model.irq_mask = mask

    async def set_lock(self, mask, in_traffic=False):
        """A LOCK write; in traffic the model takes it at its response, among
        the round's words."""
        await self.write(REGS.RegLock, mask)
        self.host_action(lambda: self.model.buffers.set_locks(mask), in_traffic)

    async def clear_irq(self, mask, in_traffic=False):
        await self.write(REGS.RegIrqStatus, mask)

        def clear():
            self.model.irq_status &= ~mask
        self.host_action(clear, in_traffic)

    def host_action(self, action, in_traffic):
        if in_traffic:
            self.events.append(Call(self.now(), action))
        else:
            action()

    async def set_log(self, base=None, size=None):
        if base is not None:
            await self.write(REGS.RegLogBase, base)
        if size is not None:
            await self.write(REGS.RegLogSize, size)
        self.model.set_log(base, size)

    async def bring_up(self, address=5, broadcast=True, dbc=False, table=True, descriptors=True):
        """Reset state to a known configuration and enable the terminal."""
        await self.wait_ready()
        if table:
            await self.clear_table()
        if descriptors:
            await self.clear_descriptors()
        self.set_straps(address)
        await self.cycles(4)
        await self.set_ctrl(True, broadcast, dbc)

    # bus traffic

    def send(self, records):
        self.events += records
        return records

    def soon(self, clocks=1500):
        return self.now() + clocks

    def play(self, items, s=None, gap=2500):
        """Send (bus, words) items one after another, each given the time of
        its longest reply; returns where the round may go on."""
        s = self.soon() if s is None else s
        for bus, words in items:
            self.send(self.bc.send(bus, words, s))
            reply = Cmd(words[0].data).words_out() + 1 if words[0].sync == COMMAND_SYNC else 1
            s += 1280 * (len(words) + reply) + 768 + gap
        return s

    async def settle(self, margin=2500):
        """Run the model over the round's traffic and wait until the block
        must be done with it and the lines are quiet."""
        self.model.run(self.events)
        last = max([e.s + 1280 if isinstance(e, RxWord) else getattr(e, "end", e.delivery) for e in self.events]
                   + [self.now()])
        for reply in self.model.replies[self.replies_done:]:
            last = max(last, reply.end + 400)
        for end in self.model.ends[self.ends_done:]:
            last = max(last, end.time)
        target = last + margin
        if target > self.now():
            await self.sleep(target - self.now())
        for _ in range(200):
            if not self.pins.busy() and all(m.start_ps is None for m in self.lines):
                break
            await self.sleep(500)
        self.events = []

    # checks

    def check_replies(self, exact=True):
        check = self.checker
        expected = self.model.replies[self.replies_done:]
        self.replies_done = len(self.model.replies)
        seen = self.pins.transmissions()
        self.pins.clear()
        check.equal(len(seen), len(expected), "transmissions of the round "
                    + f"(seen {[(b, s, [hex(w.data) for w in t.words]) for b, s, _, t in seen]},"
                    + f" expected {[(r.bus, r.start, [hex(w) for _, w in r.words]) for r in expected]})")
        for (bus, start, end, item), reply in zip(seen, expected):
            what = f"reply on bus {reply.bus} expected at {reply.start}"
            check.equal(bus, reply.bus, f"{what}: bus")
            words = [(w.sync, w.data, w.valid) for w in item.words]
            wanted = [(sync, value, True) for sync, value in reply.words]
            if reply.cut is None:
                check.equal(words, wanted, f"{what}: words")
                if reply.late and reply.held:
                    check.expect(abs(start - reply.start) <= 1,
                                 f"{what}: reply held by its own response started at {start}")
                elif reply.late:
                    self.late_starts.append((reply.onset, start))
                    latest = reply.onset + SYNC_DECISION
                    check.expect(reply.start + 2 <= start <= latest,
                                 f"{what}: late reply started at {start}, outside {reply.start + 2} to {latest}")
                elif exact:
                    response = start + 96 - reply.p
                    self.response_times.append((reply.resp_delay, response))
                    check.expect(abs(response - reply.resp_delay) <= 1,
                                 f"{what}: response time {response}, RESP_DELAY {reply.resp_delay}")
            else:
                full = [w for w in words if w[2]]
                check.equal(full, wanted[:len(full)], f"{what}: words sent before the cut")
        for bus, cycle, text in self.pins.problems():
            if not any(r.cut is not None and r.bus == bus and abs(r.start - cycle) < 50000 for r in expected):
                check.expect(False, f"bus {bus} pins at {cycle}: {text}")

    async def check_state(self, consume_log=True):
        check = self.checker
        model = self.model
        check.equal(int(self.dut.violations.value), 0, "pin rule violations")
        wr = await self.read(REGS.RegLogWrIndex)
        check.equal(wr, model.log_wr, "LOG_WR_INDEX")
        for slot, end in model.entries[self.entries_done:]:
            base = model.log_base + 16 * slot
            row0 = await self.ram_read64(base)
            row1 = await self.ram_read64(base + 8)
            seen = unpack_entry(row0, row1)
            wanted = unpack_entry(end.row0(), end.row1())
            for name in ENTRY_FIELDS:
                if name in end.loose:
                    continue
                check.equal(seen[name], wanted[name], f"log entry {slot} ({end.describe()}): {name}")
            check.equal(seen["reserved"], 0, f"log entry {slot}: reserved bits")
        self.entries_done = len(model.entries)
        for k, name in enumerate(("CntValid", "CntError", "CntIllegal", "CntSuperseded")):
            check.equal(await self.read(getattr(REGS, "Reg" + name)), model.counters[k], name)
        last = await self.read(REGS.RegLastCommand)
        check.equal(last, model.last_command | int(model.last_command_valid) << 16, "LAST_COMMAND")
        check.equal(await self.read(REGS.RegLastStatus), model.last_status, "LAST_STATUS")
        status = await self.read(REGS.RegStatus)
        check.equal(status >> REGS.StatusShutdownABit & 1, int(model.shutdown[0]), "STATUS bus A shut down")
        check.equal(status >> REGS.StatusShutdownBBit & 1, int(model.shutdown[1]), "STATUS bus B shut down")
        check.equal(status >> REGS.StatusTfInhibitBit & 1, int(model.tf_inhibit), "STATUS terminal flag inhibit")
        check.equal(status >> REGS.StatusMessageBit & 1, 0, "STATUS message in progress after the round")
        check.equal(await self.read(REGS.RegSyncData), model.sync_data, "SYNC_DATA")
        check.equal(await self.read(REGS.RegSelectedWord), model.selected_word, "SELECTED_WORD")
        check.equal(await self.read(REGS.RegIrqStatus), model.irq_status, "IRQ_STATUS")
        check.equal(await self.read(REGS.RegLogOverflow), model.log_overflow, "LOG_OVERFLOW")
        check.equal(int(self.dut.irq.value), int(model.irq()), "irq_o")
        low = await self.read(REGS.RegSyncTagLo)
        high = await self.read(REGS.RegSyncTagHi)
        check.equal(low | high << 32, model.sync_tag, "SYNC_TAG")
        pulses = model.sync_pulses[self.sync_done:]
        self.sync_done = len(model.sync_pulses)
        check.equal(len(self.sync_seen), len(pulses), "sync_o pulses")
        self.sync_seen.clear()
        for transmit, subaddress in sorted(self.touched):
            row = await self.ram_read64(desc_byte(transmit, subaddress) + 8) & self.state_mask
            check.equal(row, model.buffers.state_row(transmit, subaddress) & self.state_mask,
                        f"state row of {'transmit' if transmit else 'receive'} subaddress {subaddress}")
        if consume_log and model.log_wr != model.log_rd:
            await self.write(REGS.RegLogRdIndex, model.log_wr)
            model.consume_log(model.log_wr)

    async def check_words(self, address, count, what="buffer"):
        seen = await self.read_words(address, count)
        wanted = [self.model.ram.word(address + k) for k in range(count)]
        self.checker.equal(seen, wanted, f"{what} at word 0x{address:04x}")

    async def check_round(self, consume_log=True, exact=True):
        """Settle, compare the pins and the host's view with the model, and
        return the model's message ends of the round."""
        await self.settle()
        self.check_replies(exact)
        await self.check_state(consume_log)
        ends = self.model.ends[self.ends_done:]
        self.ends_done = len(self.model.ends)
        return ends

    def expect_outcomes(self, ends, names, what):
        """The model's outcomes must be those the test meant to provoke."""
        seen = [OUTCOME_NAMES[e.outcome] for e in ends]
        self.checker.equal(seen, list(names), f"{what}: model outcomes")

    def finish(self):
        """Log the model's cover points reached by the test, then fail on
        any mismatch."""
        cover = self.model.cover
        self.dut._log.info("cover: " + ", ".join(f"{name} {cover[name]}" for name in sorted(cover)))
        self.checker.check()


LOG_BASE = 0x3000
LOG_SIZE = 6
DATA_FIRST = 0x300
DATA_END = 0x1800


async def open_bench(dut, address=5, broadcast=True, dbc=False, resp_delay=None, time=None):
    """A started, reset and enabled terminal with a clean table, clean
    descriptors and a 64-entry log."""
    bench = RtBench(dut)
    await bench.start(address, time)
    await bench.wait_ready()
    await bench.clear_table()
    await bench.clear_descriptors()
    await bench.set_log(LOG_BASE, LOG_SIZE)
    if resp_delay is not None:
        await bench.set_resp_delay(resp_delay)
    await bench.set_ctrl(True, broadcast, dbc)
    return bench
