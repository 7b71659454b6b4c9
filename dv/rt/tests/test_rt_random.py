import os
from collections import Counter

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from rt_bench import LOG_BASE, LOG_SIZE, RtBench
from rt_buffers import PING_PONG
from rt_model import OUTCOME_NAMES, Call, Cmd
from rt_random_stim import HOST_WINDOW, REGION_WORDS, SUBADDRESSES, Planner, random_config, region
from rt_regs import REGS, TABLE_BYTE, desc_byte, ram

ROUNDS = int(os.environ.get("RT_RANDOM_ROUNDS", "8"))
ROUND_ITEMS = (2, 7)
TRACE = bool(os.environ.get("RT_RANDOM_TRACE"))


class Settings:
    """Register values the test chose, put back after every reset."""

    def __init__(self):
        self.resp_delay = 384
        self.rtrt_timeout = 3648
        self.vector = 0
        self.bit_word = 0
        self.irq_mask = 0
        self.broadcast = True
        self.dbc = False
        self.status_bits = 0
        self.log_size = LOG_SIZE

    def ctrl(self, enable=True):
        return int(enable) | int(self.broadcast) << 1 | int(self.dbc) << 2


class RandomRun:
    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.random
        rng = self.rng
        self.address = rng.randrange(1, 31)
        choices = [rt for rt in range(1, 31) if rt != self.address]
        self.peer, self.other = rng.sample(choices, 2)
        self.settings = Settings()
        self.planner = Planner(rng, self.address, self.peer, self.other, bench.model)
        self.messages = 0
        self.outcomes = Counter()
        self.kinds = Counter()
        self.rounds = Counter()
        self.disabled = False

    # bring-up

    async def apply_settings(self):
        bench = self.bench
        settings = self.settings
        await bench.set_log(LOG_BASE, settings.log_size)
        await bench.set_resp_delay(settings.resp_delay)
        await bench.set_rtrt_timeout(settings.rtrt_timeout)
        await bench.set_words(settings.vector, settings.bit_word)
        await bench.set_irq_mask(settings.irq_mask)
        await bench.write(REGS.RegStatusBits, settings.status_bits)
        bench.model.set_status_bits(settings.status_bits)
        await bench.set_ctrl(True, settings.broadcast, settings.dbc)
        self.planner.busy = bool(settings.status_bits & 4)
        self.planner.broadcast = settings.broadcast
        self.planner.shutdown_possible = False

    async def fill(self, transmit, subaddress):
        values = [self.rng.randrange(0x10000) for _ in range(REGION_WORDS)]
        await self.bench.write_words(region(transmit, subaddress), values)

    async def start(self):
        bench = self.bench
        await bench.start(self.address)
        await bench.wait_ready()
        await bench.clear_table()
        await bench.clear_descriptors()
        for transmit in (0, 1):
            for subaddress in SUBADDRESSES:
                await bench.descriptor(transmit, subaddress, random_config(self.rng, transmit, subaddress))
                await self.fill(transmit, subaddress)
                bench.touched.add((transmit, subaddress))
        for _ in range(self.rng.randrange(4, 12)):
            index = self.table_index()
            await bench.table_bit(index)
            self.planner.table[index] = True
        self.settings.irq_mask = self.rng.randrange(16)
        await self.apply_settings()

    def table_index(self):
        """A table bit of a command the traffic can send."""
        rng = self.rng
        broadcast = rng.random() < 0.3
        transmit = rng.random() < 0.5
        subaddress = rng.choice((0, 31) + tuple(SUBADDRESSES))
        return int(broadcast) << 11 | int(transmit) << 10 | subaddress << 5 | rng.randrange(32)

    # host actions in traffic: each is taken by the model at its response

    async def host_write(self, offset, value, action, strb=0xF):
        bench = self.bench
        await bench.axi.write(offset, value, strb=strb)
        answered = bench.axi.last_write_time
        bench.events.append(Call(answered, action))
        return answered

    async def clear_enable(self):
        """ENABLE cleared; the model ends a message in progress at the response."""
        bench = self.bench
        value = self.settings.ctrl(False)
        await bench.axi.write(REGS.RegCtrl, value)
        answered = bench.axi.last_write_time
        bench.events.append(Call(answered, lambda: bench.model.set_ctrl(value, time=answered)))
        return answered

    async def ram_write(self, byte, value, strb=0xF):
        model = self.bench.model
        return await self.host_write(ram(byte), value, lambda: model.ram.write32(byte, value, strb), strb)

    def gap_actions(self):
        """Host actions for a gap between messages, drawn now so that the
        planner knows their effect on the next messages."""
        rng = self.rng
        bench = self.bench
        model = bench.model
        planner = self.planner
        actions = []
        for _ in range(rng.randrange(1, 3)):
            kind = rng.choices(("lock", "descriptor", "swap", "table", "status", "counters", "irq", "ctrl",
                                "off", "reads"), (14, 12, 8, 10, 12, 3, 4, 4, 3, 8))[0]
            if kind == "off" and self.disabled:
                continue
            self.kinds["host." + kind] += 1
            self.trace(f"host action {kind}")
            if kind == "lock":
                mask = sum(1 << sa for sa in SUBADDRESSES if rng.random() < 0.4)
                actions.append(lambda mask=mask: self.host_write(REGS.RegLock, mask,
                                                                 lambda: model.buffers.set_locks(mask)))
            elif kind == "descriptor":
                transmit, subaddress = rng.randrange(2), rng.choice(SUBADDRESSES)
                row = random_config(rng, transmit, subaddress).pack()
                byte = desc_byte(transmit, subaddress)

                async def rewrite(byte=byte, row=row):
                    await self.ram_write(byte, row & 0xFFFFFFFF)
                    await self.ram_write(byte + 4, row >> 32)
                actions.append(rewrite)
            elif kind == "swap":
                subaddress = rng.choice(SUBADDRESSES)
                actions.append(lambda subaddress=subaddress: self.swap(subaddress))
            elif kind == "table":
                index = self.table_index()
                value = not planner.table.get(index, model.table_bit(index))
                planner.table[index] = value
                byte = TABLE_BYTE + index // 8
                bits = 0
                for k in range(8):
                    bit = (index & ~7) + k
                    bits |= int(planner.table.get(bit, model.table_bit(bit))) << k
                lane = byte & 3
                actions.append(lambda byte=byte, bits=bits, lane=lane:
                               self.ram_write(byte & ~3, bits << 8 * lane, 1 << lane))
            elif kind == "status":
                value = rng.randrange(16) if rng.random() < 0.6 else rng.choice((0, 0, 4))
                self.settings.status_bits = value
                planner.busy = bool(value & 4)
                actions.append(lambda value=value: self.host_write(REGS.RegStatusBits, value,
                                                                   lambda: model.set_status_bits(value)))
            elif kind == "counters":
                actions.append(lambda: self.host_write(REGS.RegCommand, 1, model.clear_counters))
            elif kind == "irq":
                mask = rng.randrange(1, 16)

                def clear(mask=mask):
                    model.irq_status &= ~mask
                actions.append(lambda mask=mask, clear=clear: self.host_write(REGS.RegIrqStatus, mask, clear))
            elif kind == "ctrl":
                self.settings.broadcast = rng.random() < 0.7
                self.settings.dbc = rng.random() < 0.5
                planner.broadcast = self.settings.broadcast
                value = self.settings.ctrl()
                actions.append(lambda value=value: self.host_write(
                    REGS.RegCtrl, value, lambda: model.set_ctrl(value, bench.straps)))
            elif kind == "off":
                # the next message is sent while ENABLE is clear, and the gap after it sets it again
                self.disabled = True
                actions.append(self.clear_enable)
            else:
                transmit, subaddress = rng.randrange(2), rng.choice(SUBADDRESSES)

                async def reads(base=region(transmit, subaddress)):
                    for k in range(rng.randrange(1, 6)):
                        await bench.ram_read32(2 * (base + 2 * k))
                    await bench.read(REGS.RegStatus)
                actions.append(reads)
        return actions

    async def swap(self, subaddress):
        """New data in both buffers of a transmit subaddress, then the swap
        toggle inverted; the model takes each write at its response."""
        rng = self.rng
        model = self.bench.model
        config = model.buffers.config(1, subaddress)
        if config.mode != PING_PONG:
            return
        for base in (config.buffer0, config.buffer1):
            for k in range(0, rng.randrange(2, 32), 2):
                await self.ram_write(2 * (base + k) & ~3, rng.randrange(1 << 32))
        row = model.ram.row(desc_byte(1, subaddress)) ^ 1 << 4
        await self.ram_write(desc_byte(1, subaddress), row & 0xFFFFFFFF)

    async def run_actions(self, time, actions, limit):
        bench = self.bench
        await bench.sleep(max(0, time - bench.now()))
        for action in actions:
            await action()
        self.trace(f"host actions from {time} done at {bench.now()}")
        bench.checker.expect(bench.now() < limit, f"host actions at {time} ran past {limit}, into the next message")

    # one round of traffic

    def schedule(self, item):
        bench = self.bench
        if TRACE:
            words = " ".join(f"{'c' if w.sync else 'd'}{w.data:04x}" + ("!" if not w.valid else "")
                             + (f"+{w.gap}" if w.gap else "") for w in item.words)
            bench.dut._log.info(f"trace {item.kind} bus {item.bus} s {item.s} p {item.p} reply {item.reply_start}"
                                f" to {item.reply_end} end {item.end}: {words} peer {item.peer}")
        bench.send(bench.bc.send(item.bus, item.words, item.s))
        if item.peer is not None:
            delay, values, options = item.peer
            p2 = item.s + 1280 + 1152
            bench.send(bench.peer.answer(item.bus, p2 + delay, self.peer, values, **options))
        for kind in item.kind.split("."):
            self.kinds[kind] += 1
        if any(Cmd(word.data).is_mode and word.data & 31 == 4 for word in item.words if word.sync):
            self.planner.shutdown_possible = True

    async def round(self, flavour):
        bench = self.bench
        rng = self.rng
        planner = self.planner
        planner.shutdown_possible = any(bench.model.shutdown)
        s = bench.soon(1500)
        first = s
        tasks = []
        disable = []
        for _ in range(rng.randrange(*ROUND_ITEMS)):
            item = planner.message(s, rng.randrange(2))
            self.schedule(item)
            roll = rng.random()
            if item.clean and roll < 0.3:
                superseding = planner.supersede(item)
                if superseding is not None:
                    self.schedule(superseding)
                    self.kinds["supersede.other_bus"] += 1
            elif roll < 0.5:
                activity = bench.send(planner.noise(item, bench.junk))
                self.trace(f"noise {activity}")
                self.kinds["noise"] += 1
            elif (roll < 0.56 and flavour == "host" and item.kind in ("receive", "transmit")
                  and not Cmd(item.words[0].data).broadcast and not self.disabled):
                disable.append(self.disable_at(item))
                tasks.append(disable[-1])
            elif roll < 0.7 and flavour == "host" and item.kind == "receive":
                tasks.append(cocotb.start_soon(self.lock_in_message(item)))
            gap = rng.randrange(300, 2500) if rng.random() < 0.9 else rng.randrange(2500, 12000)
            if flavour == "host" and (rng.random() < 0.5 or disable or self.disabled):
                gap = max(gap, HOST_WINDOW)
                again = disable or self.disabled
                actions = [] if disable else self.gap_actions()
                if again:
                    actions.append(self.enable_again)
                    disable = []
                    self.disabled = False
                gap = max(gap, HOST_WINDOW * (1 + len(actions)))
                tasks.append(cocotb.start_soon(self.run_actions(item.end + 100, actions, item.end + gap - 50)))
            s = item.end + gap
        if flavour == "reads":
            tasks.append(cocotb.start_soon(self.reader(s)))
        reset = None
        if flavour == "reset":
            reset = rng.randrange(first, s)
            tasks.append(cocotb.start_soon(self.reset_at(reset)))
        for task in tasks:
            await task
        if reset is not None:
            await self.after_reset(s)
            return
        ends = await bench.check_round(consume_log=self.settings.log_size == LOG_SIZE)
        for end in ends:
            self.trace(f"end {end.describe()} at {end.time}")
        self.messages += len(ends)
        for end in ends:
            self.outcomes[OUTCOME_NAMES[end.outcome]] += 1
        await self.check_buffers(receive_only=True)

    def trace(self, text):
        if TRACE:
            self.bench.dut._log.info("trace " + text)

    def disable_at(self, item):
        """ENABLE cleared after the last received word and away from the
        reply start, so that the model and the block agree on the words
        stored and on whether the reply began."""
        rng = self.rng
        windows = [(item.p + 150, item.reply_start - 150), (item.reply_start + 150, item.reply_end - 150)]
        low, high = rng.choice([w for w in windows if w[1] > w[0]])
        when = rng.randrange(low, high)
        bench = self.bench

        async def clear():
            await bench.sleep(max(0, when - bench.now()))
            await self.clear_enable()
        self.kinds["disable.mid_message"] += 1
        self.trace(f"ENABLE cleared at {when}")
        return cocotb.start_soon(clear())

    async def lock_in_message(self, item):
        """A LOCK write while a receive message is in progress, after the
        first 128 clocks in which an unlock may flip at once, and away from
        the end."""
        rng = self.rng
        bench = self.bench
        model = bench.model
        low = item.s + 1184 + 128 + 60
        high = item.reply_end - 200
        if high <= low:
            return
        when = rng.randrange(low, high)
        mask = sum(1 << sa for sa in SUBADDRESSES if rng.random() < 0.5)
        self.kinds["host.lock_in_message"] += 1
        await bench.sleep(max(0, when - bench.now()))
        answered = await self.host_write(REGS.RegLock, mask, lambda: model.buffers.set_locks(mask))
        self.trace(f"LOCK 0x{mask:08x} answered at {answered}")

    async def enable_again(self):
        bench = self.bench
        value = self.settings.ctrl()
        await self.host_write(REGS.RegCtrl, value, lambda: bench.model.set_ctrl(value, bench.straps))

    async def reader(self, until):
        """Host reads of registers and buffers back to back during the traffic."""
        bench = self.bench
        rng = self.rng
        while bench.now() < until:
            transmit, subaddress = rng.randrange(2), rng.choice(SUBADDRESSES)
            await bench.ram_read32(2 * region(transmit, subaddress) + 4 * rng.randrange(REGION_WORDS // 2))
            await bench.read(rng.choice((REGS.RegStatus, REGS.RegCntValid, REGS.RegLogWrIndex)))
            await bench.cycles(rng.randrange(0, 200))

    async def reset_at(self, time):
        bench = self.bench
        await bench.sleep(max(0, time - bench.now()))
        bench.dut.rst_n.value = 0
        await ReadOnly()
        bench.checker.equal(int(bench.dut.tx_inh.value), 3, f"both transmitters inhibited in the reset at {time}")
        await RisingEdge(bench.dut.clk)
        await bench.cycles(self.rng.randrange(2, 30))
        bench.dut.rst_n.value = 1
        self.kinds["reset.mid_traffic"] += 1

    async def after_reset(self, quiet):
        """The round's words still on the lines meet a terminal that is not
        enabled; then the model restarts, the buffers get known contents
        again and the registers their values."""
        bench = self.bench
        bench.checker.equal(await bench.read(REGS.RegId), REGS.IdValue, "ID read in the first cycle after reset")
        await bench.sleep(max(0, quiet + 2000 - bench.now()))
        bench.forget()
        await bench.wait_ready()
        await bench.check_state()
        for transmit in (0, 1):
            for subaddress in SUBADDRESSES:
                await self.fill(transmit, subaddress)
        await self.apply_settings()

    async def check_buffers(self, receive_only=False):
        bench = self.bench
        for transmit in (0,) if receive_only else (0, 1):
            for subaddress in SUBADDRESSES:
                await bench.check_words(region(transmit, subaddress), REGION_WORDS,
                                        f"{'transmit' if transmit else 'receive'} region of subaddress {subaddress}")

    # between rounds, with the lines quiet

    async def retune(self):
        bench = self.bench
        rng = self.rng
        settings = self.settings
        roll = rng.random()
        if roll < 0.25:
            settings.resp_delay = rng.choice((320, 321, 384, 500, 640, 768, rng.randrange(320, 769)))
            await bench.set_resp_delay(settings.resp_delay)
        elif roll < 0.4:
            settings.rtrt_timeout = rng.choice((256, 1000, 3648, rng.randrange(256, 4000)))
            await bench.set_rtrt_timeout(settings.rtrt_timeout)
        elif roll < 0.5:
            settings.vector, settings.bit_word = rng.randrange(0x10000), rng.randrange(0x10000)
            await bench.set_words(settings.vector, settings.bit_word)
        elif roll < 0.6:
            settings.irq_mask = rng.randrange(16)
            await bench.set_irq_mask(settings.irq_mask)
        elif roll < 0.7:
            # a small log that is not read for a few rounds fills and overflows
            settings.log_size = 4 if settings.log_size == LOG_SIZE else LOG_SIZE
            await bench.set_log(LOG_BASE, settings.log_size)


def flavour_of(rng):
    return rng.choices(("plain", "host", "reads", "reset"), (4, 5, 2, 1))[0]


async def random_rounds(dut, rounds):
    bench = RtBench(dut)
    run = RandomRun(bench)
    await run.start()
    for _ in range(rounds):
        flavour = flavour_of(run.rng)
        run.rounds[flavour] += 1
        await run.round(flavour)
        await run.retune()
    await run.check_buffers()
    seed = os.environ.get("COCOTB_RANDOM_SEED")
    dut._log.info(f"RESULT random: seed {seed}, {run.messages} messages in {rounds} rounds "
                  f"({', '.join(f'{k} {v}' for k, v in sorted(run.rounds.items()))}), "
                  f"{len(bench.checker.failures)} mismatches")
    dut._log.info("outcomes: " + ", ".join(f"{k} {v}" for k, v in sorted(run.outcomes.items())))
    dut._log.info("stimulus: " + ", ".join(f"{k} {v}" for k, v in sorted(run.kinds.items())))
    with open("random_messages.txt", "w") as handle:
        handle.write(f"{seed} {run.messages} {len(bench.checker.failures)}\n")
    bench.finish()


@cocotb.test(timeout_time=25 * ROUNDS + 20, timeout_unit="ms")
async def random_traffic(dut):
    """Constrained-random traffic on both buses with bus faults, superseding
    commands, noise, host actions between messages and resets in traffic,
    every reply, end, log entry, register, state row and buffer word
    against the model."""
    await random_rounds(dut, ROUNDS)
