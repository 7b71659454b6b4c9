"""Instruction-set model of the testbench cores' RV32I subset.

It runs a program without faults and gives what the block must leave
behind: the final memory, the 40 state words and the ordered device
accesses. It follows the core model where the subset leaves a choice:

* an unknown instruction is skipped,
* a fetch answered with an error writes its address to state word 38 (csr
  0x7c5) and goes on at the next word,
* a load answered with an error leaves its register alone and increments
  state word 39 (csr 0x7c6),
* csrs 0x7c0 to 0x7c6 are state words 33 to 39, other csrs read 0.
"""
from dataclasses import dataclass, field

from ls_programs import DEVICES, MEMORY_WORDS, encode_j

MASK = 0xFFFF_FFFF
PC_WORD = 32
CSR_FIRST = 33
FETCH_ERROR_WORD = 38
DATA_ERROR_WORD = 39
STATE_WORDS = 40


def is_device(address):
    return bool(address & 0x8000_0000)


def device_index(address):
    return ((address >> 2) & 0xF) % DEVICES


def device_value(address, writes):
    """What a device register returns, after its device has seen writes."""
    word = address & ~3 & MASK
    return ((word * 0x9E37_79B1) ^ (writes * 0x85EB_CA6B) ^ 0x5A5A_0000) & MASK


def signed(value):
    value &= MASK
    return value - (1 << 32) if value & 0x8000_0000 else value


@dataclass
class DeviceAccess:
    """One device access as the system's log holds it. data is the store's
    data lanes or the word the device returned."""
    write: bool
    address: int
    be: int
    data: int
    time: int = None
    error: bool = False

    def same(self, other):
        """Equal in kind, word address, byte enables and enabled bytes."""
        lanes = 0
        for lane in range(4):
            if self.be >> lane & 1:
                lanes |= 0xFF << (8 * lane)
        return (self.write == other.write and self.address >> 2 == other.address >> 2 and self.be == other.be
                and (self.data & lanes) == (other.data & lanes))


@dataclass
class IssResult:
    state: list
    memory: dict
    device_log: list
    device_reads: list
    device_writes: list
    retired: int
    stopped: bool
    trace: list = field(default_factory=list)

    @property
    def registers(self):
        return self.state[:32]

    @property
    def pc(self):
        return self.state[PC_WORD]


class Iss:
    """Runs a Program (ls_programs.Program). error_fetch and error_data are
    sets of byte addresses whose word the system answers with an error."""

    def __init__(self, program, error_fetch=(), error_data=(), trace=False):
        self.program = program
        self.memory = dict(program.image)
        self.state = [0] * STATE_WORDS
        self.state[PC_WORD] = 0
        self.device_log = []
        self.device_reads = [0] * DEVICES
        self.device_writes = [0] * DEVICES
        self.error_fetch = {a >> 2 for a in error_fetch}
        self.error_data = {a >> 2 for a in error_data}
        self.keep_trace = trace
        self.trace = []
        self.retired = 0

    def read_word(self, address):
        return self.memory.get((address >> 2) % MEMORY_WORDS, 0)

    def write_bytes(self, address, be, data):
        index = (address >> 2) % MEMORY_WORDS
        word = self.memory.get(index, 0)
        for lane in range(4):
            if be >> lane & 1:
                word = (word & ~(0xFF << 8 * lane)) | (data & (0xFF << 8 * lane))
        self.memory[index] = word & MASK

    def reg(self, index):
        return self.state[index] if index else 0

    def set_reg(self, index, value):
        if index:
            self.state[index] = value & MASK

    def data_access(self, write, address, be, data):
        """The word the system returns, with its error flag."""
        if address >> 2 in self.error_data:
            if is_device(address):
                self.device_log.append(DeviceAccess(write, address & ~3, be, data, error=True))
            return 0, True
        if is_device(address):
            index = device_index(address)
            if write:
                self.device_writes[index] += 1
                self.device_log.append(DeviceAccess(True, address & ~3, be, data))
                return 0, False
            value = device_value(address, self.device_writes[index])
            self.device_reads[index] += 1
            self.device_log.append(DeviceAccess(False, address & ~3, be, value))
            return value, False
        if write:
            self.write_bytes(address, be, data)
            return 0, False
        return self.read_word(address), False

    def step(self):
        """Executes one instruction; returns False at the stop loop."""
        pc = self.state[PC_WORD]
        if self.keep_trace:
            self.trace.append(pc)
        self.retired += 1
        if is_device(pc) or pc >> 2 in self.error_fetch:
            self.state[FETCH_ERROR_WORD] = pc
            self.state[PC_WORD] = (pc + 4) & MASK
            return True
        instr = self.read_word(pc)
        if instr == encode_j(0, 0):
            return False
        opcode = instr & 0x7F
        rd = (instr >> 7) & 0x1F
        funct3 = (instr >> 12) & 7
        rs1 = self.reg((instr >> 15) & 0x1F)
        rs2 = self.reg((instr >> 20) & 0x1F)
        imm_i = signed(instr) >> 20
        imm_s = ((signed(instr) >> 25) << 5) | ((instr >> 7) & 0x1F)
        imm_b = ((signed(instr) >> 31) << 12) | (((instr >> 7) & 1) << 11) | (((instr >> 25) & 0x3F) << 5) | \
            (((instr >> 8) & 0xF) << 1)
        imm_j = ((signed(instr) >> 31) << 20) | (((instr >> 12) & 0xFF) << 12) | (((instr >> 20) & 1) << 11) | \
            (((instr >> 21) & 0x3FF) << 1)
        next_pc = pc + 4

        if opcode == 0b0110111:
            self.set_reg(rd, instr & 0xFFFF_F000)
        elif opcode == 0b0010111:
            self.set_reg(rd, pc + (instr & 0xFFFF_F000))
        elif opcode == 0b1101111:
            self.set_reg(rd, pc + 4)
            next_pc = pc + imm_j
        elif opcode == 0b1100111:
            self.set_reg(rd, pc + 4)
            next_pc = (rs1 + imm_i) & ~1
        elif opcode == 0b1100011:
            if self.taken(funct3, rs1, rs2):
                next_pc = pc + imm_b
        elif opcode in (0b0000011, 0b0100011):
            store = opcode == 0b0100011
            address = (rs1 + (imm_s if store else imm_i)) & MASK
            offset = address & 3
            size = funct3 & 3
            be = {0: 0b0001, 1: 0b0011}.get(size, 0b1111) << offset & 0xF
            word_address = address & ~3
            if store:
                _, error = self.data_access(True, word_address, be, (rs2 << 8 * offset) & MASK)
            else:
                value, error = self.data_access(False, word_address, be, 0)
                if not error:
                    self.set_reg(rd, self.load_value(funct3, offset, value))
            if error:
                self.state[DATA_ERROR_WORD] = (self.state[DATA_ERROR_WORD] + 1) & MASK
        elif opcode == 0b0010011:
            alt = funct3 == 5 and bool(instr >> 30 & 1)
            self.set_reg(rd, self.alu(funct3, alt, rs1, imm_i & MASK))
        elif opcode == 0b0110011:
            self.set_reg(rd, self.alu(funct3, bool(instr >> 30 & 1), rs1, rs2))
        elif opcode == 0b1110011:
            number = instr >> 20
            known = (number >> 3) == (0x7C0 >> 3) and (number & 7) != 7
            word = CSR_FIRST + (number & 7)
            old = self.state[word] if known else 0
            operand = ((instr >> 15) & 0x1F) if funct3 & 4 else rs1
            if known:
                if funct3 & 3 == 1:
                    self.state[word] = operand & MASK
                elif funct3 & 3 == 2:
                    self.state[word] = (old | operand) & MASK
                elif funct3 & 3 == 3:
                    self.state[word] = old & ~operand & MASK
            if funct3 & 3:
                self.set_reg(rd, old)
        self.state[PC_WORD] = next_pc & MASK
        return True

    @staticmethod
    def taken(funct3, a, b):
        return {0: a == b, 1: a != b, 4: signed(a) < signed(b), 5: signed(a) >= signed(b), 6: a < b,
                7: a >= b}.get(funct3, False)

    @staticmethod
    def alu(funct3, alt, a, b):
        shift = b & 0x1F
        if funct3 == 0:
            return (a - b if alt else a + b) & MASK
        if funct3 == 1:
            return (a << shift) & MASK
        if funct3 == 2:
            return int(signed(a) < signed(b))
        if funct3 == 3:
            return int(a < b)
        if funct3 == 4:
            return a ^ b
        if funct3 == 5:
            return (signed(a) >> shift) & MASK if alt else a >> shift
        if funct3 == 6:
            return a | b
        return a & b

    @staticmethod
    def load_value(funct3, offset, word):
        shifted = word >> 8 * offset
        if funct3 == 0:
            return signed(shifted << 24) >> 24 & MASK
        if funct3 == 1:
            return signed(shifted << 16) >> 16 & MASK
        if funct3 == 4:
            return shifted & 0xFF
        if funct3 == 5:
            return shifted & 0xFFFF
        return word

    def run(self, limit=200_000):
        """Runs to the stop loop, at most limit instructions."""
        stopped = False
        for _ in range(limit):
            if not self.step():
                stopped = True
                break
        if stopped:
            # the stop loop itself retires as a jump
            self.retired -= 1
        return IssResult(state=list(self.state), memory=dict(self.memory), device_log=list(self.device_log),
                         device_reads=list(self.device_reads), device_writes=list(self.device_writes),
                         retired=self.retired, stopped=stopped, trace=self.trace)


def run_program(program, **options):
    """The fault-free result of a program."""
    return Iss(program, **options).run()
