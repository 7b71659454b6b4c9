"""Assembler for the RV32I subset of the testbench cores, and a seeded
random program generator.

Code starts at address 0, the cores' reset vector. Normal data lives in
DATA_BASE to DATA_BASE + DATA_BYTES, and the device registers of the system
model are at DEVICE_BASE + 4 * k for k below DEVICES.
"""
import random
from dataclasses import dataclass, field

RESET_VECTOR = 0x0000_0000
DATA_BASE = 0x0000_8000
DATA_BYTES = 0x400
DEVICE_BASE = 0x8000_0000
DEVICES = 16
MEMORY_WORDS = 16384
CSR_BASE = 0x7C0
CSRS = 7

# registers the generator keeps for itself
DATA_POINTER = 5
DEVICE_POINTER = 6
LOOP_COUNTER = 7
FREE = [r for r in range(1, 32) if r not in (DATA_POINTER, DEVICE_POINTER, LOOP_COUNTER)]

OP_IMM = {"addi": 0, "slti": 2, "sltiu": 3, "xori": 4, "ori": 6, "andi": 7}
SHIFT_IMM = {"slli": (1, 0), "srli": (5, 0), "srai": (5, 0x20)}
OP = {"add": (0, 0), "sub": (0, 0x20), "sll": (1, 0), "slt": (2, 0), "sltu": (3, 0), "xor": (4, 0),
      "srl": (5, 0), "sra": (5, 0x20), "or": (6, 0), "and": (7, 0)}
BRANCH = {"beq": 0, "bne": 1, "blt": 4, "bge": 5, "bltu": 6, "bgeu": 7}
LOAD = {"lb": 0, "lh": 1, "lw": 2, "lbu": 4, "lhu": 5}
STORE = {"sb": 0, "sh": 1, "sw": 2}
CSR = {"csrrw": 1, "csrrs": 2, "csrrc": 3, "csrrwi": 5, "csrrsi": 6, "csrrci": 7}


class AssemblyError(Exception):
    pass


def _check_reg(reg):
    if not 0 <= reg < 32:
        raise AssemblyError(f"no register x{reg}")
    return reg


def _fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def encode_i(opcode, funct3, rd, rs1, imm):
    if not _fits(imm, 12):
        raise AssemblyError(f"immediate {imm} does not fit 12 bits")
    return ((imm & 0xFFF) << 20) | (_check_reg(rs1) << 15) | (funct3 << 12) | (_check_reg(rd) << 7) | opcode


def encode_r(opcode, funct3, funct7, rd, rs1, rs2):
    return (funct7 << 25) | (_check_reg(rs2) << 20) | (_check_reg(rs1) << 15) | (funct3 << 12) | \
        (_check_reg(rd) << 7) | opcode


def encode_s(funct3, rs1, rs2, imm):
    if not _fits(imm, 12):
        raise AssemblyError(f"offset {imm} does not fit 12 bits")
    imm &= 0xFFF
    return ((imm >> 5) << 25) | (_check_reg(rs2) << 20) | (_check_reg(rs1) << 15) | (funct3 << 12) | \
        ((imm & 0x1F) << 7) | 0b0100011


def encode_b(funct3, rs1, rs2, offset):
    if offset % 2 or not _fits(offset, 13):
        raise AssemblyError(f"branch offset {offset} out of range")
    imm = offset & 0x1FFF
    return (((imm >> 12) & 1) << 31) | (((imm >> 5) & 0x3F) << 25) | (_check_reg(rs2) << 20) | \
        (_check_reg(rs1) << 15) | (funct3 << 12) | (((imm >> 1) & 0xF) << 8) | (((imm >> 11) & 1) << 7) | 0b1100011


def encode_j(rd, offset):
    if offset % 2 or not _fits(offset, 21):
        raise AssemblyError(f"jump offset {offset} out of range")
    imm = offset & 0x1FFFFF
    return (((imm >> 20) & 1) << 31) | (((imm >> 1) & 0x3FF) << 21) | (((imm >> 11) & 1) << 20) | \
        (((imm >> 12) & 0xFF) << 12) | (_check_reg(rd) << 7) | 0b1101111


def encode_u(opcode, rd, upper):
    return ((upper & 0xFFFFF) << 12) | (_check_reg(rd) << 7) | opcode


def split_constant(value):
    """Upper and lower parts of a 32-bit constant for lui and addi."""
    value &= 0xFFFF_FFFF
    low = value & 0xFFF
    if low & 0x800:
        low -= 0x1000
    upper = ((value - low) >> 12) & 0xFFFFF
    return upper, low


class Assembler:
    """Builds a program word by word. Branch and jump targets may be labels,
    which are resolved by words(); every method returns the address of the
    instruction it placed."""

    def __init__(self, base=RESET_VECTOR):
        self.base = base
        self.items = []
        self.labels = {}

    @property
    def here(self):
        return self.base + 4 * len(self.items)

    def label(self, name):
        if name in self.labels:
            raise AssemblyError(f"label {name} placed twice")
        self.labels[name] = self.here
        return self.here

    def _place(self, item):
        address = self.here
        self.items.append(item)
        return address

    def word(self, value):
        return self._place(value & 0xFFFF_FFFF)

    def _target(self, target, address):
        if isinstance(target, str):
            if target not in self.labels:
                raise AssemblyError(f"no label {target}")
            return self.labels[target] - address
        return target

    # upper immediates and jumps
    def lui(self, rd, upper):
        return self._place(encode_u(0b0110111, rd, upper))

    def auipc(self, rd, upper):
        return self._place(encode_u(0b0010111, rd, upper))

    def jal(self, rd, target):
        return self._place(lambda address: encode_j(rd, self._target(target, address)))

    def jalr(self, rd, rs1, imm=0):
        return self._place(encode_i(0b1100111, 0, rd, rs1, imm))

    def branch(self, name, rs1, rs2, target):
        funct3 = BRANCH[name]
        return self._place(lambda address: encode_b(funct3, rs1, rs2, self._target(target, address)))

    # memory
    def load(self, name, rd, rs1, imm=0):
        return self._place(encode_i(0b0000011, LOAD[name], rd, rs1, imm))

    def store(self, name, rs2, rs1, imm=0):
        return self._place(encode_s(STORE[name], rs1, rs2, imm))

    # arithmetic
    def op_imm(self, name, rd, rs1, imm):
        if name in SHIFT_IMM:
            funct3, funct7 = SHIFT_IMM[name]
            return self._place(encode_r(0b0010011, funct3, funct7, rd, rs1, imm & 0x1F))
        return self._place(encode_i(0b0010011, OP_IMM[name], rd, rs1, imm))

    def op(self, name, rd, rs1, rs2):
        funct3, funct7 = OP[name]
        return self._place(encode_r(0b0110011, funct3, funct7, rd, rs1, rs2))

    def csr(self, name, rd, number, source):
        """source is rs1 for csrrw, csrrs and csrrc, and a 5-bit immediate
        for the i forms."""
        return self._place(encode_i(0b1110011, CSR[name], rd, source & 0x1F, 0) | ((number & 0xFFF) << 20))

    # pseudo instructions
    def li(self, rd, value):
        upper, low = split_constant(value)
        first = self.lui(rd, upper)
        self.op_imm("addi", rd, rd, low)
        return first

    def la(self, rd, label):
        """auipc and addi of a label's address, placed before or after."""
        first = self._place(lambda address: encode_u(0b0010111, rd, split_constant(
            self._target(label, address))[0]))
        self._place(lambda address: encode_i(0b0010011, 0, rd, rd, split_constant(
            self._target(label, address - 4))[1]))
        return first

    def nop(self):
        return self.op_imm("addi", 0, 0, 0)

    def stop(self):
        """The stop loop: a jump to itself."""
        return self.jal(0, 0)

    def words(self):
        out = []
        for index, item in enumerate(self.items):
            address = self.base + 4 * index
            out.append(item(address) if callable(item) else item)
        return out


@dataclass
class Program:
    """A memory image (word address to word) and where its stop loop is."""
    image: dict
    stop_address: int
    seed: int = 0
    notes: list = field(default_factory=list)

    def hex_lines(self):
        lines = []
        for index in sorted(self.image):
            lines.append(f"@{index:x}")
            lines.append(f"{self.image[index] & 0xFFFF_FFFF:08x}")
        return lines

    def write_hex(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.hex_lines()) + "\n")


def program_from(assembler, data=None, seed=0):
    """Program of an assembler's code (ending in stop()) and data words
    given as {byte address: word}."""
    words = assembler.words()
    image = {(assembler.base >> 2) + i: w for i, w in enumerate(words)}
    for address, value in (data or {}).items():
        image[address >> 2] = value & 0xFFFF_FFFF
    stop = None
    for i, w in enumerate(words):
        if w == encode_j(0, 0):
            stop = assembler.base + 4 * i
    if stop is None:
        raise AssemblyError("program has no stop loop")
    return Program(image=image, stop_address=stop, seed=seed)


class Generator:
    """Seeded random programs. Every program initialises its registers and
    data area, then runs a random sequence of the blocks below, then stops."""

    BLOCKS = ("alu", "alu", "store", "store_load", "byte_stores", "load", "device", "branch", "loop", "csr",
              "call")

    def __init__(self, seed, blocks=40, devices=True, csrs=True, device_count=4):
        self.random = random.Random(seed)
        self.seed = seed
        self.blocks = blocks
        self.devices = devices
        self.csrs = csrs
        self.device_count = device_count
        self.asm = Assembler()
        self.labels = 0

    def _label(self):
        self.labels += 1
        return f"l{self.labels}"

    def _reg(self):
        return self.random.choice(FREE)

    def _source(self):
        return self.random.choice(FREE + [0])

    def _data_offset(self, size):
        return self.random.randrange(0, DATA_BYTES, size)

    def _device_offset(self):
        return 4 * self.random.randrange(self.device_count)

    def alu(self):
        kind = self.random.random()
        if kind < 0.4:
            name = self.random.choice(list(OP))
            self.asm.op(name, self._reg(), self._source(), self._source())
        elif kind < 0.8:
            name = self.random.choice(list(OP_IMM) + list(SHIFT_IMM))
            imm = self.random.randrange(32) if name in SHIFT_IMM else self.random.randrange(-2048, 2048)
            self.asm.op_imm(name, self._reg(), self._source(), imm)
        elif kind < 0.9:
            self.asm.lui(self._reg(), self.random.randrange(1 << 20))
        else:
            self.asm.auipc(self._reg(), self.random.randrange(1 << 20))

    def store(self):
        name = self.random.choice(list(STORE))
        size = {"sb": 1, "sh": 2, "sw": 4}[name]
        self.asm.store(name, self._source(), DATA_POINTER, self._data_offset(size))

    def load(self):
        name = self.random.choice(list(LOAD))
        size = {"lb": 1, "lbu": 1, "lh": 2, "lhu": 2, "lw": 4}[name]
        self.asm.load(name, self._reg(), DATA_POINTER, self._data_offset(size))

    def store_load(self):
        word = self._data_offset(4)
        name = self.random.choice(list(STORE))
        size = {"sb": 1, "sh": 2, "sw": 4}[name]
        self.asm.store(name, self._source(), DATA_POINTER, word + self.random.randrange(0, 4, size))
        self.asm.load(self.random.choice(list(LOAD)[:3]), self._reg(), DATA_POINTER,
                      word + self.random.randrange(0, 4, 4))

    def byte_stores(self):
        word = self._data_offset(4)
        lanes = list(range(4))
        self.random.shuffle(lanes)
        for lane in lanes[:self.random.randint(2, 4)]:
            self.asm.store("sb", self._source(), DATA_POINTER, word + lane)
        self.asm.load("lw", self._reg(), DATA_POINTER, word)
        self.asm.load("lbu", self._reg(), DATA_POINTER, word + self.random.randrange(4))

    def device(self):
        if not self.devices:
            return self.store()
        offset = self._device_offset()
        if self.random.random() < 0.5:
            self.asm.store("sw", self._source(), DEVICE_POINTER, offset)
            if self.random.random() < 0.3:
                self.asm.store("sw", self._source(), DEVICE_POINTER, offset)
        else:
            self.asm.load(self.random.choice(["lw", "lbu", "lh"]), self._reg(), DEVICE_POINTER, offset)

    def branch(self):
        skip = self._label()
        self.asm.branch(self.random.choice(list(BRANCH)), self._source(), self._source(), skip)
        for _ in range(self.random.randint(1, 3)):
            self.alu()
        self.asm.label(skip)

    def loop(self):
        top = self._label()
        self.asm.op_imm("addi", LOOP_COUNTER, 0, self.random.randint(1, 4))
        self.asm.label(top)
        for _ in range(self.random.randint(1, 3)):
            self.alu()
        if self.random.random() < 0.5:
            self.store()
        self.asm.op_imm("addi", LOOP_COUNTER, LOOP_COUNTER, -1)
        self.asm.branch("bne", LOOP_COUNTER, 0, top)

    def csr(self):
        if not self.csrs:
            return self.alu()
        name = self.random.choice(list(CSR))
        number = CSR_BASE + self.random.randrange(5)
        source = self.random.randrange(32) if name.endswith("i") else self._source()
        self.asm.csr(name, self._reg(), number, source)

    def call(self):
        after = self._label()
        if self.random.random() < 0.5:
            self.asm.jal(self._reg(), after)
        else:
            link = self._reg()
            self.asm.la(link, after)
            self.asm.jalr(self._reg(), link, 0)
        self.alu()
        self.asm.label(after)

    def program(self):
        data = {DATA_BASE + 4 * i: self.random.getrandbits(32) for i in range(DATA_BYTES // 4)}
        self.asm.li(DATA_POINTER, DATA_BASE)
        self.asm.li(DEVICE_POINTER, DEVICE_BASE)
        for reg in FREE:
            if self.random.random() < 0.6:
                self.asm.li(reg, self.random.getrandbits(32))
        for _ in range(self.blocks):
            getattr(self, self.random.choice(self.BLOCKS))()
        self.asm.stop()
        return program_from(self.asm, data, seed=self.seed)


def random_program(seed, blocks=40, devices=True, csrs=True):
    """A random program of the given seed; devices and csrs can be left out."""
    return Generator(seed, blocks=blocks, devices=devices, csrs=csrs).program()
