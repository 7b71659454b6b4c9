import random

from cocotb.triggers import Lock, ReadOnly, RisingEdge

from bus import resolvable, rising_edges
from regs import REGS

OKAY = 0
SLVERR = 2


class AxiError(Exception):
    pass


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
    def __init__(self, dut, timeout=4000, backpressure=None, prefix="s_axi_"):
        self.dut = dut
        self.clk = dut.clk
        self.timeout = timeout
        self.backpressure = backpressure or Backpressure()
        self.port = {name: getattr(dut, prefix + name) for name in (
            "awvalid", "awready", "awaddr", "awprot", "wvalid", "wready", "wdata", "wstrb",
            "bvalid", "bready", "bresp", "arvalid", "arready", "araddr", "arprot",
            "rvalid", "rready", "rdata", "rresp")}
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.last_write_time = None
        self.errors = []

    def idle(self):
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            self.port[name].value = 0

    async def cycles(self, count):
        await rising_edges(self.clk, count)

    async def _handshake(self, valid, ready, what):
        for _ in range(self.timeout):
            await ReadOnly()
            done = value(self.port[valid]) == 1 and value(self.port[ready]) == 1
            await RisingEdge(self.clk)
            if done:
                return
        raise AxiError(f"{what}: no handshake in {self.timeout} cycles")

    async def write(self, address, data, strb=0xF, expect=OKAY):
        async with self.write_lock:
            await RisingEdge(self.clk)
            await self.cycles(self.backpressure.draw(self.backpressure.valid_gap))
            p = self.port
            p["awaddr"].value = address
            p["awprot"].value = 0
            p["wdata"].value = data & 0xFFFFFFFF
            p["wstrb"].value = strb
            skew = self.backpressure.draw(self.backpressure.skew)
            first, second = ("awvalid", "wvalid") if self.backpressure.random.random() < 0.5 else ("wvalid", "awvalid")
            p[first].value = 1
            if skew == 0:
                p[second].value = 1
            pending = {"awvalid": "awready", "wvalid": "wready"}
            waited = 0
            while pending:
                await ReadOnly()
                taken = [v for v, r in pending.items() if value(p[v]) == 1 and value(p[r]) == 1]
                await RisingEdge(self.clk)
                for name in taken:
                    p[name].value = 0
                    del pending[name]
                waited += 1
                if waited >= skew and second in pending:
                    p[second].value = 1
                if waited > self.timeout:
                    raise AxiError(f"write 0x{address:04x}: address or data not taken")
            await self.cycles(self.backpressure.draw(self.backpressure.ready_delay))
            p["bready"].value = 1
            for _ in range(self.timeout):
                await ReadOnly()
                done = value(p["bvalid"]) == 1
                response = value(p["bresp"]) if done else None
                time = value(self.dut.chip_time)
                await RisingEdge(self.clk)
                if done:
                    break
            else:
                raise AxiError(f"write 0x{address:04x}: no response")
            p["bready"].value = 0
            self.last_write_time = time
        self._check(f"write 0x{address:04x} = 0x{data & 0xFFFFFFFF:08x}", response, expect)
        return response

    async def read(self, address, expect=OKAY):
        async with self.read_lock:
            await RisingEdge(self.clk)
            await self.cycles(self.backpressure.draw(self.backpressure.valid_gap))
            p = self.port
            p["araddr"].value = address
            p["arprot"].value = 0
            p["arvalid"].value = 1
            await self._handshake("arvalid", "arready", f"read 0x{address:04x}")
            p["arvalid"].value = 0
            await self.cycles(self.backpressure.draw(self.backpressure.ready_delay))
            p["rready"].value = 1
            for _ in range(self.timeout):
                await ReadOnly()
                done = value(p["rvalid"]) == 1
                if done:
                    response = value(p["rresp"])
                    data = p["rdata"].value
                await RisingEdge(self.clk)
                if done:
                    break
            else:
                raise AxiError(f"read 0x{address:04x}: no data")
            p["rready"].value = 0
        self._check(f"read 0x{address:04x}", response, expect)
        if not resolvable(data):
            raise AxiError(f"read 0x{address:04x} returned {data}")
        return int(data)

    def _check(self, what, response, expect):
        if expect is not None and response != expect:
            message = f"{what}: response {response}, expected {expect}"
            self.errors.append(message)
            raise AxiError(message)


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
