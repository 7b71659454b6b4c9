from dataclasses import dataclass

from rt_regs import DESC_BYTES, RAM_WORDS

SINGLE = 0
PING_PONG = 1
CIRCULAR = 2
RESERVED = 3

ADDR_MASK = RAM_WORDS - 1


class Ram:
    """The message RAM as 16-bit words, word address a at byte 2 * a."""

    def __init__(self):
        self.words = [0] * RAM_WORDS

    def word(self, address):
        return self.words[address & ADDR_MASK]

    def set_word(self, address, value):
        self.words[address & ADDR_MASK] = value & 0xFFFF

    def row(self, byte):
        base = byte // 2
        return sum(self.words[(base + k) & ADDR_MASK] << (16 * k) for k in range(4))

    def set_row(self, byte, value):
        base = byte // 2
        for k in range(4):
            self.words[(base + k) & ADDR_MASK] = value >> (16 * k) & 0xFFFF

    def write32(self, byte, data, strb=0xF):
        for lane in range(4):
            if strb >> lane & 1:
                address = (byte & ~3) // 2 + lane // 2
                shift = 8 * (lane & 1)
                old = self.words[address & ADDR_MASK]
                value = data >> (8 * lane) & 0xFF
                self.words[address & ADDR_MASK] = old & ~(0xFF << shift) & 0xFFFF | value << shift


@dataclass
class Config:
    """Configuration row of a descriptor."""
    mode: int = SINGLE
    irq: bool = False
    log_success: bool = False
    swap_toggle: bool = False
    buffer0: int = 0
    buffer1: int = 0
    ring_log2: int = 0

    def pack(self):
        return (self.mode & 3 | int(self.irq) << 2 | int(self.log_success) << 3 | int(self.swap_toggle) << 4
                | (self.buffer0 & 0x1FFF) << 16 | (self.buffer1 & 0x1FFF) << 32 | (self.ring_log2 & 0xF) << 48)

    @classmethod
    def unpack(cls, row):
        return cls(row & 3, bool(row >> 2 & 1), bool(row >> 3 & 1), bool(row >> 4 & 1),
                   row >> 16 & 0x1FFF, row >> 32 & 0x1FFF, row >> 48 & 0xF)


@dataclass
class State:
    """Block-owned state of one descriptor; the state row mirrors it."""
    ring_pointer: int = 0
    current: int = 0
    fresh: bool = False
    swap_applied: bool = False
    wrap_count: int = 0
    message_count: int = 0
    tag: int = 0

    def pack(self):
        return (self.ring_pointer & 0x1FFF | self.current << 13 | int(self.fresh) << 14
                | int(self.swap_applied) << 15 | (self.wrap_count & 0xFF) << 16
                | (self.message_count & 0xFF) << 24 | (self.tag & 0xFFFFFFFF) << 32)


@dataclass
class Transfer:
    """One message's use of a descriptor, from its start to its end."""
    transmit: bool
    subaddress: int
    count: int
    tag: int
    config: Config
    addresses: list
    words_done: int = 0
    other_buffer: int = 0
    unlocked: bool = False

    @property
    def data_addr(self):
        return self.addresses[0] if self.words_done else 0


class Buffers:
    """Descriptors, buffer addresses, commits, locks and swaps of the block.

    start() is called for a legal subaddress command that stores or sends
    data, store() for each good received word in order, send() for each
    transmitted word, and end() at the message end with the commit decision.
    The RAM image is shared with the host model, so host writes of rows and
    buffers reach it directly."""

    def __init__(self, ram):
        self.ram = ram
        self.states = {}
        self.locks = 0
        self.active = None

    def reset(self):
        self.states = {}
        self.locks = 0
        self.active = None

    @staticmethod
    def index(transmit, subaddress):
        return int(bool(transmit)) << 5 | subaddress

    def state(self, transmit, subaddress):
        return self.states.setdefault(self.index(transmit, subaddress), State())

    def config(self, transmit, subaddress):
        return Config.unpack(self.ram.row(DESC_BYTES * self.index(transmit, subaddress)))

    def state_row(self, transmit, subaddress):
        return self.state(transmit, subaddress).pack()

    def locked(self, subaddress):
        return bool(self.locks >> subaddress & 1)

    # message side

    def start(self, transmit, subaddress, count, tag):
        config = self.config(transmit, subaddress)
        state = self.state(transmit, subaddress)
        mode = config.mode if config.mode != RESERVED else SINGLE
        other = 0
        if mode == CIRCULAR:
            size = 1 << config.ring_log2
            base = config.buffer0 & ~(size - 1)
            addresses = [(base + (state.ring_pointer + k) % size) & ADDR_MASK for k in range(count)]
        elif mode == PING_PONG:
            if transmit and config.swap_toggle != state.swap_applied:
                state.current ^= 1
                state.swap_applied = config.swap_toggle
            use = state.current if transmit else state.current ^ 1
            other = use
            base = config.buffer1 if use else config.buffer0
            addresses = [(base + k) & ADDR_MASK for k in range(count)]
        else:
            addresses = [(config.buffer0 + k) & ADDR_MASK for k in range(count)]
        transfer = Transfer(bool(transmit), subaddress, count, tag, config, addresses, other_buffer=other)
        self.active = transfer
        return transfer

    def store(self, transfer, k, value):
        if transfer.config.mode == PING_PONG and k == 0:
            self.state(False, transfer.subaddress).fresh = False
        self.ram.set_word(transfer.addresses[k], value)
        transfer.words_done = k + 1

    def send(self, transfer, k):
        transfer.words_done = max(transfer.words_done, k + 1)
        return self.ram.word(transfer.addresses[k])

    def read_ahead(self, transfer):
        """The words a transmit message would send, without marking them sent."""
        return [self.ram.word(a) for a in transfer.addresses]

    def end(self, transfer, commit):
        self.active = None
        config = transfer.config
        state = self.state(transfer.transmit, transfer.subaddress)
        mode = config.mode if config.mode != RESERVED else SINGLE
        if not commit:
            # an unlock during the message flips at its end only if no word was written
            if transfer.unlocked and state.fresh:
                state.current ^= 1
                state.fresh = False
            return
        if mode == CIRCULAR:
            size = 1 << config.ring_log2
            total = state.ring_pointer % size + transfer.count
            state.wrap_count = (state.wrap_count + total // size) & 0xFF
            state.ring_pointer = total % size
        elif mode == PING_PONG and not transfer.transmit:
            state.fresh = True
            if not self.locked(transfer.subaddress):
                state.current ^= 1
                state.fresh = False
        state.message_count = (state.message_count + 1) & 0xFF
        state.tag = transfer.tag & 0xFFFFFFFF

    # host side

    def set_locks(self, mask):
        mask &= 0x7FFFFFFE
        released = self.locks & ~mask
        self.locks = mask
        active = self.active
        for subaddress in range(1, 31):
            if released >> subaddress & 1:
                if (active is not None and not active.transmit and active.subaddress == subaddress
                        and active.config.mode == PING_PONG):
                    active.unlocked = True
                    continue
                state = self.state(False, subaddress)
                if state.fresh:
                    state.current ^= 1
                    state.fresh = False
