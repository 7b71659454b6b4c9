import random

import cocotb
from cocotb.triggers import First, Lock, RisingEdge, ValueChange

from bus import resolvable, rising_edges
from regs import REGS

OKAY = 0
SLVERR = 2

# end codes of the testbench's handshake logic
NOT_TAKEN = 1
NO_RESPONSE = 2
UNKNOWN = 3
LOST = 4


class AxiError(Exception):
    pass


class AxiLost(AxiError):
    """A transfer that reset ended, with the master's reset drop on."""


class Backpressure:
    """Random ready delays and valid gaps of the master, drawn from its own generator."""

    def __init__(self, seed=1, valid_gap=0.0, ready_delay=0.0, skew=0.0, longest=4):
        self.random = random.Random(seed)
        self.valid_gap = valid_gap
        self.ready_delay = ready_delay
        self.skew = skew
        self.longest = longest

    def draw(self, probability):
        if probability and self.random.random() < probability:
            return self.random.randint(1, self.longest)
        return 0


def value(signal):
    sample = signal.value
    if not resolvable(sample):
        raise AxiError(f"{signal._name} is {sample}")
    return int(sample)


class AxiLite:
    """The master's side of the host port. A transfer's valids are raised
    here and the testbench top takes the handshakes and the response, so
    that a transfer wakes this driver at its start and its end only."""

    def __init__(self, dut, timeout=4000, backpressure=None, prefix="s_axi_"):
        self.dut = dut
        self.clk = dut.clk
        self.timeout = timeout
        self.backpressure = backpressure or Backpressure()
        self.port = {name: getattr(dut, prefix + name) for name in (
            "awvalid", "awready", "awaddr", "awprot", "wvalid", "wready", "wdata", "wstrb",
            "bvalid", "bready", "bresp", "arvalid", "arready", "araddr", "arprot",
            "rvalid", "rready", "rdata", "rresp")}
        self.engine = {name: getattr(dut, "host_" + name) for name in (
            "timeout", "write_go", "write_done", "write_skew", "write_data_second", "write_delay", "write_end",
            "write_resp", "write_time", "read_go", "read_done", "read_delay", "read_end", "read_resp",
            "read_data", "reset_drop")}
        self.engine["timeout"].value = timeout
        self.engine["reset_drop"].value = 0
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.last_write_time = None
        self.errors = []

    def idle(self):
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            self.port[name].value = 0

    def drop_at_reset(self, enabled=True):
        """Lower the valids and readies as reset is asserted, ending the
        transfers in progress with AxiLost."""
        self.engine["reset_drop"].value = int(enabled)

    async def cycles(self, count):
        await rising_edges(self.clk, count)

    async def _finish(self, channel):
        """Raise go for the channel and return the end code once done moves."""
        go = self.engine[channel + "_go"]
        done = self.engine[channel + "_done"]
        go.value = (int(go.value) + 1) & 0xFFFFFFFF
        await ValueChange(done)
        return int(self.engine[channel + "_end"].value)

    async def take(self, write=False, read=False):
        """Finish transfers whose valids and readies the caller raised on
        the port in this cycle: each valid drops at its handshake and each
        response is taken. Returns (end code, bresp) of the write and (end
        code, rresp, rdata) of the read, None for a channel not asked for."""
        e = self.engine
        waits = []
        if write:
            e["write_skew"].value = 0
            e["write_delay"].value = 0
            waits.append(cocotb.start_soon(self._finish("write")))
        if read:
            e["read_delay"].value = 0
            waits.append(cocotb.start_soon(self._finish("read")))
        ends = [await wait for wait in waits]
        written = (ends.pop(0), int(e["write_resp"].value)) if write else None
        fetched = (ends.pop(0), int(e["read_resp"].value), e["read_data"].value) if read else None
        return written, fetched

    async def write(self, address, data, strb=0xF, expect=OKAY):
        async with self.write_lock:
            await RisingEdge(self.clk)
            await self.cycles(self.backpressure.draw(self.backpressure.valid_gap))
            p = self.port
            e = self.engine
            p["awaddr"].value = address
            p["awprot"].value = 0
            p["wdata"].value = data & 0xFFFFFFFF
            p["wstrb"].value = strb
            skew = self.backpressure.draw(self.backpressure.skew)
            first, second = ("awvalid", "wvalid") if self.backpressure.random.random() < 0.5 else ("wvalid", "awvalid")
            p[first].value = 1
            if skew == 0:
                p[second].value = 1
            e["write_skew"].value = skew
            e["write_data_second"].value = int(second == "wvalid")
            e["write_delay"].value = self.backpressure.draw(self.backpressure.ready_delay)
            end = await self._finish("write")
            if end == NOT_TAKEN:
                raise AxiError(f"write 0x{address:04x}: address or data not taken")
            if end == NO_RESPONSE:
                raise AxiError(f"write 0x{address:04x}: no response")
            if end == UNKNOWN:
                raise AxiError(f"write 0x{address:04x}: unknown value on the write channel")
            if end == LOST:
                raise AxiLost(f"write 0x{address:04x}: lost in reset")
            response = int(e["write_resp"].value)
            self.last_write_time = int(e["write_time"].value)
        self._check(f"write 0x{address:04x} = 0x{data & 0xFFFFFFFF:08x}", response, expect)
        return response

    async def read(self, address, expect=OKAY):
        async with self.read_lock:
            await RisingEdge(self.clk)
            await self.cycles(self.backpressure.draw(self.backpressure.valid_gap))
            p = self.port
            e = self.engine
            p["araddr"].value = address
            p["arprot"].value = 0
            p["arvalid"].value = 1
            e["read_delay"].value = self.backpressure.draw(self.backpressure.ready_delay)
            end = await self._finish("read")
            if end == NOT_TAKEN:
                raise AxiError(f"read 0x{address:04x}: no handshake in {self.timeout} cycles")
            if end == NO_RESPONSE:
                raise AxiError(f"read 0x{address:04x}: no data")
            if end == UNKNOWN:
                raise AxiError(f"read 0x{address:04x}: unknown value on the read channel")
            if end == LOST:
                raise AxiLost(f"read 0x{address:04x}: lost in reset")
            response = int(e["read_resp"].value)
            data = e["read_data"].value
        self._check(f"read 0x{address:04x}", response, expect)
        if not resolvable(data):
            raise AxiError(f"read 0x{address:04x} returned {data}")
        return int(data)

    def _check(self, what, response, expect):
        if expect is not None and response != expect:
            message = f"{what}: response {response}, expected {expect}"
            self.errors.append(message)
            raise AxiError(message)


async def reset_at_wait(dut, write, after, clocks, limit):
    """Has the testbench top pull rst_ni low for `clocks` clocks from the
    first edge, after `after` handshakes, at which the host's write or read
    waits for its ready. Returns the clock in which rst_ni rises, or raises
    AxiError when the limit (a Timer) passes first."""
    dut.reset_pulse_write.value = int(write)
    dut.reset_pulse_after.value = after
    dut.reset_pulse_clocks.value = clocks
    dut.reset_pulse_go.value = (int(dut.reset_pulse_go.value) + 1) & 0xFFFFFFFF
    if await First(ValueChange(dut.reset_pulse_done), limit) is limit:
        raise AxiError(f"no {'write' if write else 'read'} waited for its ready after {after} handshakes")
    return int(dut.reset_pulse_release.value)


class Host:
    """Register and message RAM access through the register header."""

    def __init__(self, axi):
        self.axi = axi

    async def reg_write(self, offset, data, expect=OKAY):
        return await self.axi.write(offset, data, expect=expect)

    async def reg_read(self, offset, expect=OKAY):
        return await self.axi.read(offset, expect=expect)

    async def write32(self, byte, data, strb=0xF, expect=OKAY):
        return await self.axi.write(REGS.ram(byte), data, strb=strb, expect=expect)

    async def read32(self, byte):
        return await self.axi.read(REGS.ram(byte))

    async def write64(self, byte, data):
        await self.write32(byte, data & 0xFFFFFFFF)
        await self.write32(byte + 4, data >> 32)

    async def read64(self, byte):
        low = await self.read32(byte)
        high = await self.read32(byte + 4)
        return low | high << 32

    async def write16(self, byte, data):
        lane = byte & 2
        await self.write32(byte & ~3, (data & 0xFFFF) << (8 * lane), strb=0x3 << lane)

    async def write_words(self, byte, words):
        """16-bit words, little endian, from a 4-byte aligned address."""
        padded = list(words) + [0] * (len(words) & 1)
        for k in range(0, len(padded), 2):
            strb = 0xF if k + 1 < len(words) else 0x3
            await self.write32(byte + 2 * k, padded[k] | padded[k + 1] << 16, strb=strb)

    async def read_words(self, byte, count):
        words = []
        for k in range(0, count, 2):
            data = await self.read32(byte + 2 * k)
            words += [data & 0xFFFF, data >> 16]
        return words[:count]

    async def write_descriptor(self, index, row):
        await self.write64(REGS.desc(index), row)

    async def commit_descriptor(self, index, row):
        await self.reg_write(REGS.COMMIT_LO, row & 0xFFFFFFFF)
        await self.reg_write(REGS.COMMIT_HI, row >> 32)
        await self.reg_write(REGS.COMMIT_INDEX, index)

    async def read_result(self, index):
        return await self.read64(REGS.result(index))

    async def write_minor(self, index, list_byte, count):
        entry = (list_byte & REGS.MINOR_LIST_MASK) | (count & REGS.MINOR_COUNT_MASK) << REGS.MINOR_COUNT_SHIFT
        await self.write32(REGS.minor(index), entry)

    async def write_list(self, byte, entries):
        for k, (index, offset) in enumerate(entries):
            await self.write32(byte + 4 * k, (offset & REGS.LIST_OFFSET_MASK) | index << REGS.LIST_INDEX_SHIFT)

    async def read_log_entry(self, base, slot):
        byte = base + REGS.LOG_ENTRY_BYTES * slot
        return await self.read64(byte), await self.read64(byte + 8)

    async def health_entry(self, rt, bus):
        await self.reg_write(REGS.HEALTH_SELECT, rt | bus << REGS.HEALTH_BUS_SHIFT)
        words = [await self.reg_read(REGS.HEALTH_SNAP0 + 4 * k) for k in range(4)]
        return words[0] | words[1] << 32, words[2] | words[3] << 32

    async def set_policy(self, index, retries, alternate_first=False, triggers=0):
        data = retries & REGS.POLICY_RETRIES_MASK | triggers
        if alternate_first:
            data |= REGS.POLICY_ALTERNATE_FIRST
        await self.reg_write(REGS.policy(index), data)
