"""Python side of the lockstep testbench (top tb_ep_lockstep).

The clock, reset, cores, memory, devices, AXI master, fault hooks and
monitors are SystemVerilog in the testbench top. This bench hands them whole
transactions and reads their records, and it never waits on a loop of clock
edges: it waits on a strobe, an edge of a slow signal or a timer to a
computed time.

Times are clocks of the top's time base (``time_i`` of the block, also
``chip_time`` of the top), which counts from 0 at the start of the
simulation and is never reset. One clock is 10 ns.

A typical test::

    bench = LockstepBench(dut)
    program = random_program(seed)
    expected = run_program(program)
    await bench.run(program)
    assert await bench.differences(expected) == []
"""
import os
from dataclasses import dataclass
from pathlib import Path

from cocotb.handle import ArrayObject
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, First, Lock, RisingEdge, Timer, ValueChange

from ls_iss import STATE_WORDS, DeviceAccess, device_index
from ls_programs import DEVICE_BASE, DEVICES, MEMORY_WORDS

__all__ = ["LockstepBench", "BenchError", "AxiLost", "REGS", "PHASES", "CAUSES", "EVENTS", "COUNTERS", "OKAY", "SLVERR",
           "FAULT_FLIP", "FAULT_OUTPUT", "FAULT_STATE_READ", "FAULT_ALERT", "FAULT_NO_HALT", "FIELDS",
           "PortRecord", "ControlEdge", "LogEntry"]

PERIOD_NS = 10

OKAY = 0
SLVERR = 2

# register offsets
REGS = {
    "ID": 0x000, "VERSION": 0x004, "CONTROL": 0x008, "COMMAND": 0x00C, "STATUS": 0x010,
    "CKPT_INTERVAL": 0x014, "MAX_ROLLBACKS": 0x018, "RESET_HOLD": 0x01C, "HALT_TIMEOUT": 0x020,
    "SELFTEST": 0x024, "SELFTEST_STATUS": 0x028, "IRQ_STATUS": 0x02C, "IRQ_MASK": 0x030,
    "LAST_MISMATCH": 0x034, "COMMIT_SEQ": 0x038, "LOG_WR_INDEX": 0x03C, "LOG_RD_INDEX": 0x040,
    "LOG_OVERFLOW": 0x044,
}
DEV_BASE = 0x080
DEV_MASK = 0x084
COUNTER_FIRST = 0x0C0
LOG_FIRST = 0x100
SLOT_FIRST = 0x200

PHASES = ["DISABLED", "RUN", "CKPT_HALT", "CKPT_READ", "CKPT_COMPARE", "CKPT_PARITY", "CKPT_DRAIN",
          "CKPT_COMMIT", "RB_QUIESCE", "RB_RESET", "RB_HALT", "RB_RESTORE", "RB_RELEASE", "STOPPING", "FATAL"]
CAUSES = ["NONE", "MISMATCH", "ALERT_A", "ALERT_B", "HALT_TIMEOUT", "PARITY", "SELFTEST", "ROLLBACK_LIMIT",
          "SLOT_ERROR"]
EVENTS = ["NONE", "CHECKPOINT", "ROLLBACK", "FATAL", "DRAIN_ERROR", "SELFTEST", "SLOT_FIXED"]
COUNTERS = ["CHECKPOINTS", "ROLLBACKS", "MISMATCH_FETCH", "MISMATCH_DATA", "MISMATCH_STATE", "MISMATCH_CONTROL",
            "ALERTS", "HALT_TIMEOUTS", "SLOT_CORRECTED", "SLOT_UNCORRECTABLE", "PARITY_ERRORS", "DRAIN_ERRORS",
            "SELFTESTS"]

# fault kinds of the top's fault slots
FAULT_FLIP = 1
FAULT_OUTPUT = 2
FAULT_STATE_READ = 3
FAULT_ALERT = 4
FAULT_NO_HALT = 5
FAULT_SLOTS = 4

# output fields that FAULT_OUTPUT can corrupt
FIELDS = {"instr_addr": 1, "data_addr": 2, "data_wdata": 3, "data_be": 4, "state_rdata": 5}

# edge kinds of the top's edge recorder
EDGE_KINDS = {1: "halt_req_rise", 2: "halt_req_fall", 3: "halted_rise", 4: "halted_fall", 5: "reset_assert",
              6: "reset_release"}

# documented fault injection points: path below the block, packed element
# width and the sizes of the indexed dimensions
STORED = {
    "slot": ("u_ckpt.u_slots.code_q", 39),
    "committed": ("u_ckpt.u_slots.committed_q", None),
    "entry": ("u_store.entry_q", 68),
    "count": ("u_store.count_q", None),
}

NEVER = (1 << 64) - 1


class BenchError(Exception):
    pass


class AxiLost(BenchError):
    """A host transfer that rst_ni ended, with the master's reset drop on."""


@dataclass
class PortRecord:
    """One granted request on a monitored port: the clock it was first
    presented, its grant clock, its response clock (None if none came, for
    example across a rollback), address, store flag and error flag."""
    first: int
    grant: int
    response: int
    address: int
    write: bool
    error: bool


@dataclass
class ControlEdge:
    """A change of a core control signal of the block: time, core (0 is A)
    and kind (halt_req_rise, halt_req_fall, halted_rise, halted_fall,
    reset_assert, reset_release). The time is the clock in which the new
    value is first seen."""
    time: int
    core: int
    kind: str


@dataclass
class LogEntry:
    """One entry of the block's event log, decoded."""
    time: int
    kind: str
    cause: str
    group: int
    first_bit: int
    device_repeat: bool
    abandoned: bool
    no_slot: bool
    passed: bool
    value: int


def _int(handle):
    return int(handle.value)


class AxiMaster:
    """One AXI4-Lite transfer at a time through the top's master (u_axi):
    the transfer is handed over with a strobe and its end is a strobe, so a
    transfer wakes python twice."""

    def __init__(self, dut, timeout=1000):
        self.engine = dut.u_axi
        self.engine.timeout.value = timeout
        self.timeout = timeout
        self.lock = Lock()
        self.last_time = None
        self.last_step = None

    def drop_at_reset(self, enabled=True):
        """Lowers the valids and readies as rst_ni is asserted, ending the
        transfer in progress with AxiLost."""
        self.engine.reset_drop.value = int(enabled)

    async def transfer(self, write, address, data=0, strobe=0xF, count=1):
        """(response, read data) of one transfer, or of the last of count
        accesses to the same address presented back to back."""
        async with self.lock:
            e = self.engine
            e.write.value = int(write)
            e.address.value = address
            e.write_data.value = data & 0xFFFF_FFFF
            e.strobe.value = strobe
            e.count.value = count
            e.go.value = (_int(e.go) + 1) & 0xFFFF_FFFF
            timer = Timer((self.timeout + 8) * count * PERIOD_NS, "ns")
            if await First(ValueChange(e.done), timer) is timer:
                raise BenchError(f"AXI {'write' if write else 'read'} 0x{address:03x}: the master did not finish")
            if _int(e.lost):
                raise AxiLost(f"AXI {'write' if write else 'read'} 0x{address:03x}: lost in reset after "
                              f"{_int(e.answered)} of {count} answered")
            if _int(e.timed_out):
                raise BenchError(f"AXI {'write' if write else 'read'} 0x{address:03x}: no handshake or response "
                                 f"in {self.timeout} clocks")
            self.last_time = _int(e.done_time)
            self.last_step = get_sim_time("step")
            return _int(e.response), _int(e.read_data)


class LockstepBench:
    """The lockstep testbench seen from a cocotb test.

    Settings made before
    start() (backpressure, errors, stores after halt, watchdog) take effect at
    the reset that start() applies; the random generators of the system model
    are seeded at every reset.

    Parameters of the build are read from the environment that the make rule
    sets: LS_STAGGER (default 2), LS_STATE_WORDS (40), LS_LATENCY (8, the
    system's response bound L) and LS_HALT_BOUND (64, the cores' halt bound
    H). seed defaults to COCOTB_RANDOM_SEED.
    """

    def __init__(self, dut, seed=None):
        self.dut = dut
        self.stagger = int(os.environ.get("LS_STAGGER", "2"))
        self.state_words = int(os.environ.get("LS_STATE_WORDS", "40"))
        self.latency = int(os.environ.get("LS_LATENCY", "8"))
        self.halt_bound = int(os.environ.get("LS_HALT_BOUND", "64"))
        self.seed = int(seed if seed is not None else os.environ.get("COCOTB_RANDOM_SEED", "1"))
        self.axi = AxiMaster(dut)
        self.system = dut.u_system
        self.folder = Path.cwd()
        self.program = None
        self.error_slots = [(0, 0)] * 8

    # clocks and time

    def now(self):
        """The current clock of the time base."""
        # in the time step that ends a transfer, return the clock the master
        # recorded, because simulators differ in whether chip_time has moved
        # by the time python wakes on done
        if self.axi.last_step == get_sim_time("step"):
            return self.axi.last_time
        return _int(self.dut.chip_time)

    async def wait_clocks(self, count):
        """Waits count clocks with one timer."""
        if count > 0:
            await Timer(count * PERIOD_NS, "ns")

    async def wait_until(self, clock):
        """Waits until the time base reads clock (returns at once if past)."""
        await self.wait_clocks(clock - self.now())

    async def _wait_for(self, trigger, clocks, what):
        """Waits for trigger, at most clocks; raises BenchError on time-out."""
        timer = Timer(clocks * PERIOD_NS, "ns")
        fired = await First(trigger, timer)
        if fired is timer:
            raise BenchError(f"{what}: nothing after {clocks} clocks")

    # settings, before start()

    def set_backpressure(self, port, grant_percent=100, latency=(1, 1)):
        """Random grants and response latencies of a system port ("instr" or
        "data"): a grant in each clock with grant_percent probability, and a
        response latency drawn from latency (low, high) clocks after the grant,
        high at most L. Responses stay in order."""
        if port not in ("instr", "data"):
            raise BenchError(f"no port {port}")
        low, high = latency
        if not 1 <= low <= high <= self.latency:
            raise BenchError(f"latency {latency} outside 1 to {self.latency}")
        getattr(self.system, f"{port}_grant_percent").value = grant_percent
        getattr(self.system, f"{port}_latency_min").value = low
        getattr(self.system, f"{port}_latency_max").value = high

    def set_errors(self, addresses, port="data"):
        """Error responses on the words of the given byte addresses (at most
        8) of a system port; an empty list clears the port's set. Stores to an
        error address leave memory and devices unchanged."""
        # kept here, because values written in this time step do not read back yet
        bit = {"instr": 1, "data": 2}[port]
        slots = [(a, p & ~bit) for a, p in self.error_slots]
        for address in addresses:
            free = next((i for i, (_, p) in enumerate(slots) if p == 0), None)
            if free is None:
                raise BenchError("more than 8 error addresses")
            slots[free] = (address & ~3, bit)
        self.error_slots = slots
        for i, (address, ports) in enumerate(slots):
            self.system.error_addr[i].value = address
            self.system.error_ports[i].value = ports

    def set_stores_after_halt(self, count):
        """How many stores (0 to 2) both cores may issue after a halt request."""
        if not 0 <= count <= 2:
            raise BenchError("stores after halt must be 0 to 2")
        self.dut.stores_after_halt.value = count

    def set_back_to_back(self, enabled=True, loads=False):
        """Lets both cores keep up to 2 data requests outstanding: stores
        issue back to back and retire at their grant, and a load follows a
        store without waiting for its response. With loads, a load also
        retires at its grant and writes its register at the response, so a
        load or store that uses none of the registers of the outstanding
        loads issues behind them. The mode holds across core resets; set it
        before start() and leave it for the whole test."""
        for core in (0, 1):
            model = self.dut.g_core[core].u_core
            model.back_to_back.value = int(enabled)
            model.loads_behind_loads.value = int(enabled and loads)

    def data_waits(self, core=0):
        """Ungranted data requests of a core since the start of the
        simulation: clocks in which a store waited with the halt request
        low, and stores and loads withdrawn at a halt request."""
        model = self.dut.g_core[core].u_core
        return {"store_waits": _int(model.store_waits), "withdrawn_stores": _int(model.withdrawn_stores),
                "withdrawn_loads": _int(model.withdrawn_loads)}

    def set_watchdog(self, clocks):
        """Ends the simulation with an error once clocks clocks have passed
        since the last reset (0 turns the watchdog off). The default is
        1,000,000."""
        self.dut.watchdog_limit.value = clocks

    # reset and program

    def write_program(self, program):
        """Writes a program's image to ls_program.hex in the test's build
        folder, where the system model reads it."""
        program.write_hex(self.folder / "ls_program.hex")
        self.program = program

    async def load_program(self, program):
        """Loads a program into the memory, which is cleared first, and clears
        the device counts and log. Meant for the time before enable()."""
        self.write_program(program)
        done = _int(self.system.load_done)
        self.system.load_go.value = (_int(self.system.load_go) + 1) & 0xFFFF_FFFF
        await self._wait_for(ValueChange(self.system.load_done), 10, "program load")
        if _int(self.system.load_done) == done:
            raise BenchError("program load did not finish")

    async def reset(self, clocks=8):
        """Applies rst_ni for clocks clocks from the next falling clock edge
        and returns once it is released."""
        self.dut.reset_clocks.value = clocks
        self.dut.reset_go.value = (_int(self.dut.reset_go) + 1) & 0xFFFF_FFFF
        await self._wait_for(ValueChange(self.dut.reset_done), clocks + 4, "reset")

    async def start(self, program=None, reset_clocks=8):
        """Seeds the system model, loads program (if any) and resets the
        block and the system. The block is then disabled with both cores in
        reset, and the AXI port takes transfers from the second clock after
        the reset."""
        await Timer(1, "ns")
        self.system.seed.value = self.seed & 0xFFFF_FFFF or 1
        if program is not None:
            await self.load_program(program)
        await self.reset(reset_clocks)
        await self.wait_clocks(2)

    # host port

    async def read(self, offset, expect=OKAY):
        """AXI read of a byte offset; raises BenchError unless the response
        is expect (None accepts any). Returns the data."""
        response, data = await self.axi.transfer(False, offset)
        if expect is not None and response != expect:
            raise BenchError(f"read 0x{offset:03x}: response {response}, expected {expect}")
        return data

    async def read_response(self, offset):
        """(response, data) of an AXI read."""
        return await self.axi.transfer(False, offset)

    async def write(self, offset, value, expect=OKAY, strobe=0xF):
        """AXI write of a byte offset; raises BenchError unless the response
        is expect (None accepts any). Returns the response. The clock of the
        write response is then in self.axi.last_time."""
        response, _ = await self.axi.transfer(True, offset, value, strobe)
        if expect is not None and response != expect:
            raise BenchError(f"write 0x{offset:03x} = 0x{value:08x}: response {response}, expected {expect}")
        return response

    async def read_reg(self, name, expect=OKAY):
        """Read of a register by its name in REGS."""
        return await self.read(REGS[name], expect=expect)

    async def write_reg(self, name, value, expect=OKAY):
        """Write of a register by its name in REGS."""
        return await self.write(REGS[name], value, expect=expect)

    async def read_counter(self, name):
        return await self.read(COUNTER_FIRST + 4 * COUNTERS.index(name))

    async def counters(self):
        """Every counter, by name."""
        return {name: await self.read_counter(name) for name in COUNTERS}

    async def status(self):
        """STATUS decoded: phase (name), fatal, committed, quiet, selftest_busy,
        entries, fatal_cause (name) and the raw word."""
        word = await self.read_reg("STATUS")
        phase = word & 0xF
        return {"phase": PHASES[phase] if phase < len(PHASES) else phase, "fatal": bool(word >> 4 & 1),
                "committed": bool(word >> 5 & 1), "quiet": bool(word >> 6 & 1), "selftest_busy": bool(word >> 7 & 1),
                "entries": word >> 8 & 0x3F, "fatal_cause": CAUSES[word >> 16 & 0xF] if (word >> 16 & 0xF) < 9
                else word >> 16 & 0xF, "raw": word}

    async def phase(self):
        return (await self.status())["phase"]

    async def set_region(self, index, base, mask):
        await self.write(DEV_BASE + 8 * index, base)
        await self.write(DEV_MASK + 8 * index, mask)

    async def setup_devices(self):
        """Device region 0 at DEVICE_BASE with mask 0x8000_0000, which
        matches the system model's device area; the other regions off."""
        await self.set_region(0, DEVICE_BASE, 0x8000_0000)
        for index in range(1, 4):
            await self.set_region(index, 0, 0)

    async def enable(self, expect=OKAY):
        """Sets ENABLE. The cores leave reset from the next clock."""
        return await self.write_reg("CONTROL", 1, expect=expect)

    async def disable(self):
        """Clears ENABLE and waits for the disabled or fatal phase."""
        await self.write_reg("CONTROL", 0)
        for _ in range(200):
            if await self.phase() in ("DISABLED", "FATAL"):
                return
            await self.wait_clocks(50)
        raise BenchError("block not disabled after clearing ENABLE")

    async def log_entries(self, consume=True):
        """Reads the unread log entries from LOG_RD_INDEX to LOG_WR_INDEX and,
        with consume, advances LOG_RD_INDEX over them."""
        write = await self.read_reg("LOG_WR_INDEX") & 0x1F
        read = await self.read_reg("LOG_RD_INDEX") & 0x1F
        entries = []
        index = read
        while (write - index) % 32 and len(entries) < 16:
            base = LOG_FIRST + 16 * (index % 16)
            words = [await self.read(base + 4 * w) for w in range(4)]
            entries.append(self.decode_log(words))
            index = (index + 1) % 32
        if consume:
            await self.write_reg("LOG_RD_INDEX", index)
        return entries

    @staticmethod
    def decode_log(words):
        info = words[2]
        kind = info & 0xF
        cause = info >> 4 & 0xF
        return LogEntry(time=words[0] | words[1] << 32, kind=EVENTS[kind] if kind < len(EVENTS) else kind,
                        cause=CAUSES[cause] if cause < len(CAUSES) else cause, group=info >> 8 & 3,
                        first_bit=info >> 10 & 0xFF, device_repeat=bool(info >> 18 & 1),
                        abandoned=bool(info >> 19 & 1), no_slot=bool(info >> 20 & 1), passed=bool(info >> 21 & 1),
                        value=words[3])

    async def slot_words(self):
        """The committed slot through the read window, StateWords words."""
        return [await self.read(SLOT_FIRST + 4 * w) for w in range(self.state_words)]

    # running

    async def wait_program_end(self, clocks=200_000, settle=64):
        """Waits until both cores sit in their stop loop and the block is in
        the run phase. Raises BenchError when that is not reached within
        clocks. The phase is read over AXI, and a checkpoint in progress is
        waited out with timers of settle clocks."""
        limit = self.now() + clocks
        while True:
            if not _int(self.dut.program_end):
                await self._wait_for(RisingEdge(self.dut.program_end), max(1, limit - self.now()),
                                     "program end")
            if await self.phase() == "RUN" and _int(self.dut.program_end):
                return
            if self.now() >= limit:
                raise BenchError(f"program end: phase {await self.phase()} after {clocks} clocks")
            await self.wait_clocks(settle)

    async def checkpoint(self, clocks=20_000):
        """Asks for a checkpoint (COMMAND bit 0) and returns the new
        COMMIT_SEQ once it has committed and the block is back in the run
        phase. Each wait is on the halt release of core A. A release that
        commits nothing ended a rollback, which used up the request, so the
        cores are let run to their stop loop again and the request is made
        again."""
        sequence = await self.read_reg("COMMIT_SEQ")
        await self.write_reg("COMMAND", 1)
        limit = self.now() + clocks
        while self.now() < limit:
            await self._wait_for(FallingEdge(self.dut.halt_req_a), max(1, limit - self.now()),
                                 "checkpoint commit")
            await self.wait_clocks(2)
            now = await self.read_reg("COMMIT_SEQ")
            if await self.phase() != "RUN":
                continue
            if now != sequence:
                return now
            await self.wait_program_end(max(1, limit - self.now()))
            await self.write_reg("COMMAND", 1)
        raise BenchError(f"no checkpoint commit within {clocks} clocks")

    async def run(self, program, interval=None, arm=None, clocks=200_000):
        """start(program), device region 0, CKPT_INTERVAL (when given),
        arm() (when given, after the reset), enable(), wait_program_end()
        and a final checkpoint(). Returns the final COMMIT_SEQ."""
        await self.start(program)
        if arm:
            arm()
        await self.setup_devices()
        if interval is not None:
            await self.write_reg("CKPT_INTERVAL", interval)
        await self.enable()
        await self.wait_program_end(clocks)
        return await self.checkpoint()

    async def differences(self, expected, device_loads=True):
        """What differs from an instruction-set model result after a final
        checkpoint, as a list of messages (empty when all agrees): memory, the
        committed slot read over AXI, the device stores (exactly once and in
        order), with device_loads the whole device log and the device counts,
        fetches into the device area and replay rule errors."""
        found = []
        memory = await self.memory_words()
        wanted = self.expected_words(expected)
        differ = [i for i, (seen, want) in enumerate(zip(memory, wanted)) if seen != want]
        found += [f"memory 0x{4 * i:05x} is 0x{memory[i]:08x}, expected 0x{wanted[i]:08x}" for i in differ[:8]]

        slot = await self.slot_words()
        found += [f"slot word {w} is 0x{v:08x}, expected 0x{expected.state[w]:08x}"
                  for w, v in enumerate(slot) if w < STATE_WORDS and v != expected.state[w]]

        log = self.device_log()
        stores = [access for access in log if access.write]
        wanted_stores = [access for access in expected.device_log if access.write]
        if len(stores) != len(wanted_stores) or not all(a.same(b) for a, b in zip(stores, wanted_stores)):
            found.append(f"device stores {stores}, expected {wanted_stores}")
        if device_loads:
            if len(log) != len(expected.device_log) or not all(a.same(b) for a, b in zip(log, expected.device_log)):
                found.append(f"device accesses {log}, expected {expected.device_log}")
            reads, writes = self.device_counts()
            if reads != expected.device_reads or writes != expected.device_writes:
                found.append(f"device counts {reads} {writes}, expected {expected.device_reads} "
                             f"{expected.device_writes}")
        if self.device_fetches():
            found.append(f"{self.device_fetches()} fetches reached the device area")
        if self.replay_errors():
            found.append(f"{self.replay_errors()} clocks broke the replay rule")
        return found

    async def wait_halt_release(self, clocks=20_000):
        """Waits for the next falling edge of core A's halt request."""
        await self._wait_for(FallingEdge(self.dut.halt_req_a), clocks, "halt release")

    async def wait_rollback(self, clocks=20_000):
        """Waits for the next reset of core A by the block (a rollback, a stop
        or the fatal state) and returns its clock."""
        await self._wait_for(FallingEdge(self.dut.core_rst_a), clocks, "core A reset")
        return self.now()

    async def wait_irq(self, clocks=20_000):
        await self._wait_for(RisingEdge(self.dut.irq), clocks, "irq_o")

    def set_irq(self, level):
        """Drives the block's irq_i."""
        self.dut.irq_in.value = int(level)

    # faults

    def arm_fault(self, kind, core, at=None, after_retires=None, word=0, bit=0, field=None, mask=0, slot=0):
        """Arms a fault slot (0 to 3) of the top on one core (0 is A, 1 is B).

        The fault fires in the clock whose time base equals at, or in the
        clock in which the core's retire strobe is high for the
        after_retires-th time since arming. Arm at least 2 clocks ahead of at.
        Kinds:

        * FAULT_FLIP: state word word (1 to 39, 32 is the pc) has bit
          inverted at the end of the firing clock.
        * FAULT_OUTPUT: mask is XORed onto the output field (a FIELDS key)
          during the firing clock.
        * FAULT_STATE_READ: the next state port read of word returns the word
          XOR mask; at and after_retires are ignored, and fault_fired() gives
          the clock of that read's address.
        * FAULT_ALERT: alert is high in the clock after the firing clock.
        * FAULT_NO_HALT: from the firing clock the core ignores its halt
          request until its next reset. On one core this makes the cores
          differ at the next halt request (a mismatch); for a halt timeout,
          arm it on both cores in two slots.
        """
        if kind not in (FAULT_FLIP, FAULT_OUTPUT, FAULT_STATE_READ, FAULT_ALERT, FAULT_NO_HALT):
            raise BenchError(f"no fault kind {kind}")
        if kind not in (FAULT_STATE_READ,) and (at is None) == (after_retires is None):
            raise BenchError("give exactly one of at and after_retires")
        d = self.dut
        d.fault_kind[slot].value = kind
        d.fault_core[slot].value = core
        d.fault_by_count[slot].value = int(after_retires is not None)
        d.fault_time[slot].value = at if at is not None else NEVER
        d.fault_count[slot].value = after_retires or 0
        d.fault_word[slot].value = word
        d.fault_bit[slot].value = bit
        d.fault_field[slot].value = FIELDS[field] if field else 0
        d.fault_mask[slot].value = mask & 0xFFFF_FFFF
        d.fault_go[slot].value = (_int(d.fault_go[slot]) + 1) & 0xFFFF_FFFF

    def fault_fired(self, slot=0):
        """(times fired, clock of the last firing) of a fault slot."""
        return _int(self.dut.fault_fired[slot]), _int(self.dut.fault_fired_time[slot])

    def fault_armed(self, slot=0):
        return bool(_int(self.dut.fault_armed[slot]))

    def _stored(self, point):
        if point not in STORED:
            raise BenchError(f"no fault injection point {point}; known: {sorted(STORED)}")
        handle = self.dut.u_dut
        path, width = STORED[point]
        for name in path.split("."):
            handle = getattr(handle, name)
        return handle, width

    def flip_stored_bit(self, point, bit, index=()):
        """Inverts stored bits of the block through a documented fault
        injection point: "slot" (index (slot, word), bit 0 to 38, data in
        31:0 and check in 38:32), "committed", "entry" (index (entry,), a
        bit of store_entry_t) or "count". bit is one bit or a list of bits
        of the same element, which are inverted together: two calls on one
        element in one time step keep only the second. Indices that fall in
        packed dimensions are taken as descending ranges. Returns the new
        value of the flipped element."""
        handle, width = self._stored(point)
        index = list(index)
        sizes = list({"slot": (2, self.state_words), "entry": (32,)}.get(point, ()))
        while index and isinstance(handle, ArrayObject):
            handle = handle[index.pop(0)]
            sizes.pop(0)
        position = 0
        stride = width or 0
        for value, size in zip(reversed(index), reversed(sizes)):
            position += value * stride
            stride *= size
        bits = [bit] if isinstance(bit, int) else list(bit)
        number = int(handle.value)
        for one in bits:
            number ^= 1 << (position + one)
        handle.value = number
        return number >> position & ((1 << width) - 1) if width else number

    # results

    async def memory_words(self):
        """The whole system memory as a list of MEMORY_WORDS words, dumped by
        the system model to ls_memory.hex."""
        path = self.folder / "ls_memory.hex"
        if path.exists():
            path.unlink()
        self.system.dump_go.value = (_int(self.system.dump_go) + 1) & 0xFFFF_FFFF
        await self._wait_for(ValueChange(self.system.dump_done), 10, "memory dump")
        await Timer(1, "ns")
        words = [0] * MEMORY_WORDS
        index = 0
        for line in path.read_text().split("\n"):
            line = line.split("//", 1)[0].strip()
            if not line:
                continue
            for token in line.split():
                if token.startswith("@"):
                    index = int(token[1:], 16)
                    continue
                words[index] = int(token, 16) if "x" not in token.lower() else 0
                index += 1
        return words

    @staticmethod
    def expected_words(result):
        """An instruction-set model result's memory as a list like
        memory_words()."""
        words = [0] * MEMORY_WORDS
        for index, value in result.memory.items():
            words[index % MEMORY_WORDS] = value
        return words

    def device_log(self):
        """The system's ordered device accesses, as ls_iss.DeviceAccess with
        time (the grant clock) and error set."""
        count = min(_int(self.system.log_count), 1024)
        log = []
        for i in range(count):
            info = _int(self.system.log_info[i])
            log.append(DeviceAccess(write=bool(info >> 4 & 1), address=_int(self.system.log_addr[i]),
                                    be=info & 0xF, data=_int(self.system.log_data[i]),
                                    time=_int(self.system.log_time[i]), error=bool(info >> 5 & 1)))
        return log

    def device_counts(self):
        """(reads, writes) of every device, lists of DEVICES counts."""
        reads = [_int(self.system.device_reads[i]) for i in range(DEVICES)]
        writes = [_int(self.system.device_writes[i]) for i in range(DEVICES)]
        return reads, writes

    def device_fetches(self):
        """System fetches that reached the device area, which the block must
        never issue."""
        return _int(self.system.device_fetches)

    def core_state(self, core):
        """The 40 state words of a core model read directly (not through the
        block): registers 0 to 31, the pc, csrs 0x7c0 to 0x7c6."""
        value = int(self.dut.core_arch[core].value)
        return [(value >> (32 * w)) & 0xFFFF_FFFF for w in range(STATE_WORDS)]

    def core_pc(self, core):
        return _int(self.dut.core_pc[core])

    # measurements

    def port_records(self, port):
        """Records of a monitored port: "fetch_a" and "data_a" (core A's
        ports of the block) or "fetch_sys" and "data_sys" (system ports).
        The monitors keep the last 4096 records."""
        monitor = getattr(self.dut, f"u_{port}")
        count = _int(monitor.count)
        first = max(0, count - 4096)
        records = []
        for n in range(first, count):
            i = n % 4096
            response = _int(monitor.record_response[i])
            info = _int(monitor.record_info[i])
            records.append(PortRecord(first=_int(monitor.record_first[i]), grant=_int(monitor.record_grant[i]),
                                      response=None if response == NEVER else response,
                                      address=_int(monitor.record_addr[i]), write=bool(info & 1),
                                      error=bool(info >> 1 & 1)))
        return records

    def grant_rate(self, port):
        """(grants, grants in the clock right after a grant, longest run of
        grants in consecutive clocks) of a monitored port, counted from the
        start of the simulation."""
        monitor = getattr(self.dut, f"u_{port}")
        return _int(monitor.grants), _int(monitor.back_to_back), _int(monitor.longest_run)

    def added_latency(self, kind):
        """Added latency of each core A request that went to the system:
        kind "fetch" or "load". Each entry is (core grant clock, clocks from
        the core grant to the system request, added clocks), where added is
        the core's grant-to-response time less the system's request-to-response
        time. The specification gives 1 and 2 added clocks."""
        core = self.port_records("fetch_a" if kind == "fetch" else "data_a")
        system = self.port_records("fetch_sys" if kind == "fetch" else "data_sys")
        by_first = {}
        for record in system:
            if record.write:
                continue
            by_first.setdefault((record.first, record.address & ~3), record)
        out = []
        for record in core:
            if record.write or record.response is None:
                continue
            match = None
            for delay in range(1, 2 * self.latency + 8):
                match = by_first.get((record.grant + delay, record.address & ~3))
                if match:
                    break
            if match is None or match.response is None:
                continue
            added = (record.response - record.grant) - (match.response - match.first)
            out.append((record.grant, match.first - record.grant, added))
        return out

    def edges(self):
        """Recorded edges of the cores' halt requests, halted flags and
        resets, oldest first (the last 1024)."""
        count = _int(self.dut.event_count)
        out = []
        for n in range(max(0, count - 1024), count):
            kind = _int(self.dut.event_kind[n % 1024])
            out.append(ControlEdge(time=_int(self.dut.event_time[n % 1024]), core=kind >> 3,
                             kind=EDGE_KINDS.get(kind & 7, str(kind & 7))))
        return out

    def halt_durations(self, core=0):
        """(first clock with halted high, first clock with the halt request
        low after it, clocks between) for every halt of a core in the edge
        record: the checkpoint duration of the specification when the halt
        was a checkpoint's."""
        out = []
        halted = None
        for edge in self.edges():
            if edge.core != core:
                continue
            if edge.kind == "halted_rise":
                halted = edge.time
            elif edge.kind == "halt_req_fall" and halted is not None:
                out.append((halted, edge.time, edge.time - halted))
                halted = None
            elif edge.kind == "reset_assert":
                halted = None
        return out

    def halt_stores(self, core=0):
        """Stores of a core granted while its halt request was high."""
        return _int(self.dut.halt_stores[core])

    def replay_errors(self):
        """Clocks in which core B's inputs differed from core A's of Stagger
        clocks before (each also an $error of the top)."""
        return _int(self.dut.replay_errors)

    def retired(self, core):
        """Instructions retired by a core since the start, across resets."""
        return _int(self.dut.retired_count[core])


def device_summary(log):
    """(reads, writes) per device of a device access list."""
    reads = [0] * DEVICES
    writes = [0] * DEVICES
    for access in log:
        if access.error:
            continue
        if access.write:
            writes[device_index(access.address)] += 1
        else:
            reads[device_index(access.address)] += 1
    return reads, writes

