"""Transaction-level reference model of ep_lockstep.

The model predicts what the block's registers, interrupt and event log must
show after a given series of block events, and gives the figures and rules
that tests measure the block against. It does not run clock by clock. When
an event falls in a clock that only the block can know (the clock a
register flip first reaches an output, the clock a checkpoint starts), a
test reads the event log and hands the observed entries to replay(), which
checks each against the rules and the model's state and then applies it.
"""

from collections import Counter
from dataclasses import dataclass, field

OKAY = 0
SLVERR = 2

# register offsets
ID = 0x000
VERSION = 0x004
CONTROL = 0x008
COMMAND = 0x00C
STATUS = 0x010
CKPT_INTERVAL = 0x014
MAX_ROLLBACKS = 0x018
RESET_HOLD = 0x01C
HALT_TIMEOUT = 0x020
SELFTEST = 0x024
SELFTEST_STATUS = 0x028
IRQ_STATUS = 0x02C
IRQ_MASK = 0x030
LAST_MISMATCH = 0x034
COMMIT_SEQ = 0x038
LOG_WR_INDEX = 0x03C
LOG_RD_INDEX = 0x040
LOG_OVERFLOW = 0x044
REGION_FIRST = 0x080
COUNTER_FIRST = 0x0C0
LOG_FIRST = 0x100
SLOT_FIRST = 0x200
REGISTER_END = 0x300

ID_VALUE = 0x45504C53
# version 1.0, the major number in bits 15:8 and the minor in bits 7:0
VERSION_MAJOR = 1
VERSION_MINOR = 0
VERSION_VALUE = VERSION_MAJOR << 8 | VERSION_MINOR

ENABLE_BIT = 0
COMMAND_CHECKPOINT = 1 << 0
COMMAND_CLEAR = 1 << 1
SELFTEST_REAL = 1 << 8
SELFTEST_GO = 1 << 31

NUM_REGIONS = 4
NUM_COUNTERS = 13
LOG_DEPTH = 16
STORE_DEPTH = 32
HIGH_WATER = 27
MAX_OUTSTANDING = 2
STORES_AFTER_HALT = 2
DRAIN_OUTSTANDING = 8
COMPARE_LATENCY = 2
SELFTEST_WINDOW = 256
COUNTER_MAX = (1 << 32) - 1
OVERFLOW_MAX = (1 << 16) - 1

# phases
DISABLED = 0
RUN = 1
CKPT_HALT = 2
CKPT_READ = 3
CKPT_COMPARE = 4
CKPT_PARITY = 5
CKPT_DRAIN = 6
CKPT_COMMIT = 7
RB_QUIESCE = 8
RB_RESET = 9
RB_HALT = 10
RB_RESTORE = 11
RB_RELEASE = 12
STOPPING = 13
FATAL = 14

PHASE_NAMES = ("DISABLED", "RUN", "CKPT_HALT", "CKPT_READ", "CKPT_COMPARE", "CKPT_PARITY", "CKPT_DRAIN",
               "CKPT_COMMIT", "RB_QUIESCE", "RB_RESET", "RB_HALT", "RB_RESTORE", "RB_RELEASE", "STOPPING",
               "FATAL")
CHECKPOINT_PHASES = (CKPT_HALT, CKPT_READ, CKPT_COMPARE, CKPT_PARITY, CKPT_DRAIN, CKPT_COMMIT)
ROLLBACK_PHASES = (RB_QUIESCE, RB_RESET, RB_HALT, RB_RESTORE, RB_RELEASE)
# a fault in these phases abandons the checkpoint, and from the drain on it commits first
ABANDONING_PHASES = (CKPT_HALT, CKPT_READ, CKPT_COMPARE, CKPT_PARITY)

# causes
MISMATCH = 1
ALERT_A = 2
ALERT_B = 3
HALT_TIMEOUT_CAUSE = 4
PARITY = 5
SELFTEST_CAUSE = 6
ROLLBACK_LIMIT = 7
SLOT_ERROR = 8

CAUSE_NAMES = {MISMATCH: "MISMATCH", ALERT_A: "ALERT_A", ALERT_B: "ALERT_B", HALT_TIMEOUT_CAUSE: "HALT_TIMEOUT",
               PARITY: "PARITY", SELFTEST_CAUSE: "SELFTEST", ROLLBACK_LIMIT: "ROLLBACK_LIMIT",
               SLOT_ERROR: "SLOT_ERROR"}
ROLLBACK_CAUSES = (MISMATCH, ALERT_A, ALERT_B, HALT_TIMEOUT_CAUSE, PARITY, SELFTEST_CAUSE)
FATAL_CAUSES = (ROLLBACK_LIMIT, SLOT_ERROR)

# event kinds
EVENT_CHECKPOINT = 1
EVENT_ROLLBACK = 2
EVENT_FATAL = 3
EVENT_DRAIN_ERROR = 4
EVENT_SELFTEST = 5
EVENT_SLOT_FIXED = 6

KIND_NAMES = {EVENT_CHECKPOINT: "CHECKPOINT", EVENT_ROLLBACK: "ROLLBACK", EVENT_FATAL: "FATAL",
              EVENT_DRAIN_ERROR: "DRAIN_ERROR", EVENT_SELFTEST: "SELFTEST", EVENT_SLOT_FIXED: "SLOT_FIXED"}

# counters
CHECKPOINTS = 0
ROLLBACKS = 1
MISMATCH_FETCH = 2
MISMATCH_DATA = 3
MISMATCH_STATE = 4
MISMATCH_CONTROL = 5
ALERTS = 6
HALT_TIMEOUTS = 7
SLOT_CORRECTED = 8
SLOT_UNCORRECTABLE = 9
PARITY_ERRORS = 10
DRAIN_ERRORS = 11
SELFTESTS = 12

COUNTER_NAMES = ("CHECKPOINTS", "ROLLBACKS", "MISMATCH_FETCH", "MISMATCH_DATA", "MISMATCH_STATE",
                 "MISMATCH_CONTROL", "ALERTS", "HALT_TIMEOUTS", "SLOT_CORRECTED", "SLOT_UNCORRECTABLE",
                 "PARITY_ERRORS", "DRAIN_ERRORS", "SELFTESTS")

# interrupt causes
IRQ_CHECKPOINT = 1 << 0
IRQ_ROLLBACK = 1 << 1
IRQ_FATAL = 1 << 2
IRQ_DRAIN_ERROR = 1 << 3
IRQ_SLOT_FIXED = 1 << 4
IRQ_LOG = 1 << 5
IRQ_OVERFLOW = 1 << 6
IRQ_SELFTEST = 1 << 7

# compared outputs: name, lowest bit index, width
FETCH = 0
DATA = 1
STATE = 2
CONTROL_GROUP = 3
GROUP_NAMES = ("fetch", "data", "state", "control")
GROUP_FIRST = (0, 33, 103, 135)
COMPARED_BITS = 137
FIELDS = {
    "instr_addr": (0, 32),
    "instr_req": (32, 1),
    "data_addr": (33, 32),
    "data_wdata": (65, 32),
    "data_be": (97, 4),
    "data_we": (101, 1),
    "data_req": (102, 1),
    "state_rdata": (103, 32),
    "halted": (135, 1),
    "alert": (136, 1),
}

# added latencies, in clocks
FETCH_ADDED = 1
LOAD_ADDED = 2
STORE_RESPONSE = 1


def group_of(bit):
    """Compared group of bit index `bit`."""
    if not 0 <= bit < COMPARED_BITS:
        raise ValueError(f"bit {bit} is not a compared bit")
    return sum(bit >= first for first in GROUP_FIRST) - 1


def compared_bits(name, mask):
    """Bit indices that a difference of `mask` in output field `name` touches."""
    first, width = FIELDS[name]
    if mask == 0 or mask >> width:
        raise ValueError(f"mask {mask:#x} does not fit {name}")
    return [first + k for k in range(width) if mask >> k & 1]


def report_of(name, mask):
    """Group and first bit that the comparator reports for a difference of
    `mask` in field `name`: the lowest differing index and its group."""
    lowest = compared_bits(name, mask)[0]
    return group_of(lowest), lowest


def mismatch_clock(t):
    """Clock of the rollback start and of its log entry for a difference
    that core B drives in clock `t`."""
    return t + COMPARE_LATENCY + 1


def alert_clock(a):
    """Clock of the rollback start and of its log entry for an alert in clock `a`."""
    return a + 1


def differing_clock(core, t, stagger):
    """Clock in which core B drives the differing value, for an output of
    core `core` (0 is A) corrupted in clock `t`. A corrupted core A output is
    seen when core B drives its correct copy, `stagger` clocks later."""
    return t + stagger if core == 0 else t


def selftest_report_clock(injected):
    return injected + COMPARE_LATENCY


def checkpoint_budget(state_words, stagger, stores, latency):
    """Most clocks from the first with core_halted_i[0] high to the first
    with core_halt_req_o[0] low, `stores` entries drained into a port that
    grants in every clock and answers within `latency`."""
    if latency > DRAIN_OUTSTANDING:
        raise ValueError(f"no checkpoint bound is given for a system latency of {latency}")
    return state_words + stagger + stores + latency + 16


def rollback_budget(reset_hold, state_words, stagger, stores, halt_bound, latency):
    """Most clocks from the clock in which core B drives the difference to
    the first with core_halt_req_o[0] low, `stores` being the drain in
    progress and `halt_bound` the core's own halt bound H."""
    return reset_hold + state_words + stagger + stores + halt_bound + 2 * latency + 32


def in_region(address, base, mask):
    return mask != 0 and (address & mask) == (base & mask)


def is_device(address, regions):
    """`regions` holds (base, mask) pairs as written to DEV_BASE and DEV_MASK."""
    return any(in_region(address, base, mask) for base, mask in regions)


def enable_accepted(phase, ports_quiet):
    return phase in (DISABLED, FATAL) and ports_quiet


def stored_value(offset, value):
    """Value that a register keeps for a write of `value`."""
    value &= 0xFFFFFFFF
    if offset == CONTROL:
        return value & 1
    if offset == CKPT_INTERVAL:
        value &= 0xFFFFFF
        return 256 if 1 <= value <= 255 else value
    if offset == MAX_ROLLBACKS:
        return value & 0xFF
    if offset == RESET_HOLD:
        return value & 0xFF or 1
    if offset == HALT_TIMEOUT:
        return max(value & 0xFFFF, 16)
    if offset == SELFTEST:
        return value & 0x1FF
    if offset == IRQ_MASK:
        return value & 0xFF
    if offset == LOG_RD_INDEX:
        return value & 0x1F
    return value


RESET_VALUES = {
    ID: ID_VALUE, VERSION: VERSION_VALUE, CONTROL: 0, STATUS: 0, CKPT_INTERVAL: 4096, MAX_ROLLBACKS: 3,
    RESET_HOLD: 4, HALT_TIMEOUT: 1024, SELFTEST: 0, SELFTEST_STATUS: 0, IRQ_STATUS: 0, IRQ_MASK: 0,
    LAST_MISMATCH: 0, COMMIT_SEQ: 0, LOG_WR_INDEX: 0, LOG_RD_INDEX: 0, LOG_OVERFLOW: 0,
}
READ_ONLY = (ID, VERSION, STATUS, SELFTEST_STATUS, LAST_MISMATCH, COMMIT_SEQ, LOG_WR_INDEX, LOG_OVERFLOW)
READ_WRITE = (CONTROL, CKPT_INTERVAL, MAX_ROLLBACKS, RESET_HOLD, HALT_TIMEOUT, SELFTEST, IRQ_MASK, LOG_RD_INDEX)


def region_offsets(region):
    return REGION_FIRST + 8 * region, REGION_FIRST + 8 * region + 4


def counter_offset(counter):
    return COUNTER_FIRST + 4 * counter


def log_offset(entry, word=0):
    return LOG_FIRST + 16 * entry + 4 * word


def slot_offset(word):
    return SLOT_FIRST + 4 * word


def register_kind(offset):
    """Access of the 32-bit register at byte offset `offset`: RO, RW, WO,
    W1C, LOG or SLOT, None outside the map, or HOLE for an unused offset
    below 0x300."""
    if offset >= REGISTER_END or offset < 0:
        return None
    if offset in READ_ONLY:
        return "RO"
    if offset in READ_WRITE:
        return "RW"
    if offset == COMMAND:
        return "WO"
    if offset == IRQ_STATUS:
        return "W1C"
    if REGION_FIRST <= offset < REGION_FIRST + 8 * NUM_REGIONS:
        return "RW"
    if COUNTER_FIRST <= offset < COUNTER_FIRST + 4 * NUM_COUNTERS:
        return "RO"
    if LOG_FIRST <= offset < SLOT_FIRST:
        return "LOG"
    if offset >= SLOT_FIRST:
        return "SLOT"
    return "HOLE"


@dataclass
class LogEntry:
    kind: int
    time: int = 0
    cause: int = 0
    group: int = 0
    bit: int = 0
    device_repeat: bool = False
    abandoned: bool = False
    no_slot: bool = False
    passed: bool = False
    value: int = 0

    @classmethod
    def from_words(cls, words):
        info = words[2]
        return cls(kind=info & 0xF, time=words[0] | words[1] << 32, cause=info >> 4 & 0xF,
                   group=info >> 8 & 3, bit=info >> 10 & 0xFF, device_repeat=bool(info >> 18 & 1),
                   abandoned=bool(info >> 19 & 1), no_slot=bool(info >> 20 & 1), passed=bool(info >> 21 & 1),
                   value=words[3])

    def words(self):
        info = (self.kind | self.cause << 4 | self.group << 8 | self.bit << 10 | self.device_repeat << 18
                | self.abandoned << 19 | self.no_slot << 20 | self.passed << 21)
        return [self.time & 0xFFFFFFFF, self.time >> 32 & 0xFFFFFFFF, info, self.value]

    def __str__(self):
        name = KIND_NAMES.get(self.kind, f"kind {self.kind}")
        flags = "".join(f" {flag}" for flag in ("device_repeat", "abandoned", "no_slot", "passed")
                        if getattr(self, flag))
        return (f"{name} at {self.time} cause {self.cause} group {self.group} bit {self.bit}{flags}"
                f" value {self.value:#x}")


@dataclass
class LockstepModel:
    """Registers, counters, interrupt and log of one ep_lockstep instance.

    Methods named after block events apply the event's effects. read()
    returns the expected register value, or None where the value depends on
    timing or is not specified. Methods return a list of problems where a
    rule can be broken by what the block did."""

    state_words: int = 40
    stagger: int = 2
    registers: dict = field(default_factory=dict)
    counters: list = field(default_factory=list)
    regions: list = field(default_factory=list)
    log: list = field(default_factory=list)
    slot: list = None
    phase: int = DISABLED
    fatal: bool = False
    fatal_cause: int = 0
    rollbacks_since_commit: int = 0
    fatal_pending: bool = False
    selftest_running: bool = False
    selftest_status_known: bool = True
    checkpoint_pending: bool = False
    last_time: int = 0
    covers: Counter = field(default_factory=Counter)

    def __post_init__(self):
        self.reset()

    def reset(self):
        self.registers = dict(RESET_VALUES)
        self.counters = [0] * NUM_COUNTERS
        self.regions = [[0, 0] for _ in range(NUM_REGIONS)]
        self.log = [None] * LOG_DEPTH
        self.slot = None
        self.phase = DISABLED
        self.fatal = False
        self.fatal_cause = 0
        self.rollbacks_since_commit = 0
        self.fatal_pending = False
        self.selftest_running = False
        self.selftest_status_known = True
        self.checkpoint_pending = False
        self.last_time = 0

    # host port

    def response(self, offset, write):
        """OKAY or SLVERR for an access. A refused ENABLE write is decided by
        write()."""
        kind = register_kind(offset)
        if kind in (None, "HOLE"):
            return SLVERR
        if write and kind in ("LOG", "SLOT"):
            return SLVERR
        return OKAY

    def write(self, offset, value, ports_quiet=True):
        """Apply a host write and return its response. `ports_quiet` tells
        whether both system ports were quiet when an ENABLE write arrived."""
        response = self.response(offset, True)
        if response != OKAY:
            return response
        kind = register_kind(offset)
        if offset == CONTROL:
            return self._write_control(value & 1, ports_quiet)
        if offset == COMMAND:
            if value & COMMAND_CHECKPOINT:
                self.checkpoint_pending = True
            if value & COMMAND_CLEAR:
                self.counters = [0] * NUM_COUNTERS
                self.registers[LOG_OVERFLOW] = 0
            return OKAY
        if offset == IRQ_STATUS:
            self.registers[IRQ_STATUS] &= ~value & 0xFF
            return OKAY
        if offset == SELFTEST:
            if not self.selftest_running:
                self.registers[SELFTEST] = stored_value(SELFTEST, value)
                if value & SELFTEST_GO:
                    self.selftest_running = True
            return OKAY
        if REGION_FIRST <= offset < REGION_FIRST + 8 * NUM_REGIONS:
            index = (offset - REGION_FIRST) // 8
            self.regions[index][offset >> 2 & 1] = value & 0xFFFFFFFF
            return OKAY
        if kind == "RW":
            self.registers[offset] = stored_value(offset, value)
        return OKAY

    def _write_control(self, enable, ports_quiet):
        enabled = self.registers[CONTROL] & 1
        if not enable:
            if enabled and not self.fatal:
                self.registers[CONTROL] = 0
                self.phase = STOPPING
            return OKAY
        if enabled:
            return OKAY
        if not enable_accepted(self.phase, ports_quiet):
            return SLVERR
        self.registers[CONTROL] = 1
        self.fatal_cause = 0
        self.slot = None
        self.registers[COMMIT_SEQ] = 0
        self.rollbacks_since_commit = 0
        self.fatal_pending = False
        self.fatal = False
        self.phase = RUN
        return OKAY

    def stopped(self):
        """The block has finished a clear of ENABLE."""
        self.phase = DISABLED

    def read(self, offset):
        kind = register_kind(offset)
        if kind in (None, "HOLE"):
            return None
        if kind == "WO":
            return 0
        if offset == CONTROL:
            return 0 if self.fatal else self.registers[CONTROL]
        if offset == STATUS:
            return None
        if offset == SELFTEST:
            return None if self.selftest_running else self.registers[SELFTEST]
        if offset == SELFTEST_STATUS:
            return self.registers[SELFTEST_STATUS] if self.selftest_status_known else None
        if REGION_FIRST <= offset < REGION_FIRST + 8 * NUM_REGIONS:
            return self.regions[(offset - REGION_FIRST) // 8][offset >> 2 & 1]
        if COUNTER_FIRST <= offset < COUNTER_FIRST + 4 * NUM_COUNTERS:
            return self.counters[(offset - COUNTER_FIRST) // 4]
        if kind == "LOG":
            entry = self.log[(offset - LOG_FIRST) // 16]
            return None if entry is None else entry.words()[(offset >> 2) & 3]
        if kind == "SLOT":
            word = (offset - SLOT_FIRST) // 4
            if self.slot is None or word >= self.state_words:
                return 0
            return self.slot[word] if word < len(self.slot) else None
        return self.registers[offset]

    def status(self):
        """Expected STATUS value and the mask of the bits it predicts. The
        phase is predicted only in the disabled and fatal phases, and the
        buffer count, port quiet and self-test busy bits not at all."""
        value = self.fatal << 4 | (self.slot is not None) << 5
        mask = 1 << 4 | 1 << 5
        if self.phase in (DISABLED, FATAL):
            value |= self.phase
            mask |= 0xF
        return value | self.fatal_cause << 16, mask | 0xF << 16

    def cover(self, name):
        self.covers[name] += 1

    def missing_covers(self, names):
        return [name for name in names if not self.covers[name]]

    def irq_level(self):
        return self.registers[IRQ_STATUS] & self.registers[IRQ_MASK] != 0

    def log_count(self):
        return (self.registers[LOG_WR_INDEX] - self.registers[LOG_RD_INDEX]) % 32

    def consume(self, entries=None):
        """Host consumption of `entries` log entries (all by default); returns
        the new LOG_RD_INDEX to write."""
        count = self.log_count() if entries is None else entries
        index = (self.registers[LOG_RD_INDEX] + count) & 0x1F
        self.registers[LOG_RD_INDEX] = index
        return index

    # block events

    def _count(self, counter):
        self.counters[counter] = min(self.counters[counter] + 1, COUNTER_MAX)

    def _append(self, entry):
        self.last_time = max(self.last_time, entry.time)
        if self.log_count() >= LOG_DEPTH:
            self.registers[LOG_OVERFLOW] = min(self.registers[LOG_OVERFLOW] + 1, OVERFLOW_MAX)
            self.registers[IRQ_STATUS] |= IRQ_OVERFLOW
            self.cover("log.overflow")
            return False
        self.log[self.registers[LOG_WR_INDEX] % LOG_DEPTH] = entry
        self.registers[LOG_WR_INDEX] = (self.registers[LOG_WR_INDEX] + 1) & 0x1F
        self.registers[IRQ_STATUS] |= IRQ_LOG
        return True

    def commit(self, time, words=None):
        """A checkpoint commit; `words` are the architectural state it
        copied, when the test knows them."""
        self.registers[COMMIT_SEQ] = (self.registers[COMMIT_SEQ] + 1) & 0xFFFFFFFF
        self.slot = None if words is None else [word & 0xFFFFFFFF for word in words]
        if self.slot is None:
            self.slot = [None] * self.state_words
        self.rollbacks_since_commit = 0
        self.checkpoint_pending = False
        self.phase = RUN
        self._count(CHECKPOINTS)
        self.cover("checkpoint")
        self.registers[IRQ_STATUS] |= IRQ_CHECKPOINT
        self._append(LogEntry(EVENT_CHECKPOINT, time, value=self.registers[COMMIT_SEQ]))

    def rollback(self, time, cause, group=0, bit=0, abandoned=False, device_repeat=False):
        """A rollback start. Returns True when it exceeds the limit, so the
        block must enter the fatal state next with cause ROLLBACK_LIMIT."""
        self.rollbacks_since_commit += 1
        self._count(ROLLBACKS)
        if cause in (MISMATCH, SELFTEST_CAUSE):
            self._count(MISMATCH_FETCH + group)
            self.registers[LAST_MISMATCH] = bit | group << 8 | 1 << 31
        elif cause in (ALERT_A, ALERT_B):
            self._count(ALERTS)
        elif cause == HALT_TIMEOUT_CAUSE:
            self._count(HALT_TIMEOUTS)
        elif cause == PARITY:
            self._count(PARITY_ERRORS)
        if cause not in (MISMATCH, SELFTEST_CAUSE):
            group = bit = 0
        else:
            self.cover(f"rollback.group.{GROUP_NAMES[group]}")
        self.cover(f"rollback.cause.{CAUSE_NAMES.get(cause, cause)}")
        for flag, name in ((abandoned, "abandoned"), (device_repeat, "device_repeat"), (self.slot is None, "no_slot")):
            if flag:
                self.cover(f"rollback.{name}")
        self.registers[IRQ_STATUS] |= IRQ_ROLLBACK
        self._append(LogEntry(EVENT_ROLLBACK, time, cause, group, bit, device_repeat, abandoned,
                              self.slot is None, value=self.registers[COMMIT_SEQ]))
        self.phase = RB_QUIESCE
        self.fatal_pending = self.rollbacks_since_commit > self.registers[MAX_ROLLBACKS] + 1
        return self.fatal_pending

    def enter_fatal(self, time, cause):
        if cause == SLOT_ERROR:
            self._count(SLOT_UNCORRECTABLE)
        self.cover(f"fatal.{CAUSE_NAMES.get(cause, cause)}")
        self.fatal = True
        self.fatal_cause = cause
        self.fatal_pending = False
        self.phase = FATAL
        self.registers[CONTROL] = 0
        self.registers[IRQ_STATUS] |= IRQ_FATAL
        self._append(LogEntry(EVENT_FATAL, time, cause))

    def drain_error(self, time, address):
        self._count(DRAIN_ERRORS)
        self.cover("drain.error")
        self.registers[IRQ_STATUS] |= IRQ_DRAIN_ERROR
        self._append(LogEntry(EVENT_DRAIN_ERROR, time, value=address & 0xFFFFFFFC))

    def slot_fixed(self, time, word):
        self._count(SLOT_CORRECTED)
        self.cover("slot.corrected")
        self.registers[IRQ_STATUS] |= IRQ_SLOT_FIXED
        self._append(LogEntry(EVENT_SLOT_FIXED, time, value=word))

    def selftest_end(self, time, passed, group_seen=0, bit_seen=0, reported=None):
        """End of the self-test armed by the last SELFTEST write, in either
        mode. Only a passed report-mode self-test is counted."""
        armed = self.registers[SELFTEST]
        bit = armed & 0xFF
        if reported is None:
            reported = passed
        self.selftest_running = False
        self.registers[SELFTEST_STATUS] = (1 | passed << 1 | reported << 2 | group_seen << 8
                                           | bit_seen << 16)
        self.selftest_status_known = True
        if passed and not armed & SELFTEST_REAL:
            self._count(SELFTESTS)
        self.cover("selftest.passed" if passed else "selftest.failed")
        self.registers[IRQ_STATUS] |= IRQ_SELFTEST
        self._append(LogEntry(EVENT_SELFTEST, time, passed=passed, value=bit))

    def selftest_passes(self, time):
        """A self-test whose report matched the armed bit exactly."""
        bit = self.registers[SELFTEST] & 0xFF
        self.selftest_end(time, True, group_of(bit), bit)

    # observed events

    def check(self, entry):
        """Problems with observed entry `entry` as the next event of the
        block, from the model's state and the rules that do not depend on
        timing."""
        problems = []
        seq = self.registers[COMMIT_SEQ]
        name = KIND_NAMES.get(entry.kind)
        if name is None:
            return [f"unknown entry kind in {entry}"]
        if entry.time < self.last_time:
            problems.append(f"{entry} is older than the entry before it ({self.last_time})")
        if self.fatal_pending and not (entry.kind == EVENT_FATAL and entry.cause == ROLLBACK_LIMIT):
            problems.append(f"{entry} where rollback {self.rollbacks_since_commit} since the commit must "
                            f"enter the fatal state (MAX_ROLLBACKS {self.registers[MAX_ROLLBACKS]})")
        if entry.kind not in (EVENT_ROLLBACK, EVENT_FATAL) and (entry.cause or entry.group or entry.bit):
            problems.append(f"{entry} carries a cause, group or bit")
        if entry.kind == EVENT_CHECKPOINT and entry.value != (seq + 1) & 0xFFFFFFFF:
            problems.append(f"{entry} after COMMIT_SEQ {seq}")
        if entry.kind == EVENT_ROLLBACK:
            if entry.cause not in ROLLBACK_CAUSES:
                problems.append(f"{entry} has no rollback cause")
            if entry.value != seq:
                problems.append(f"{entry} does not name the committed slot {seq}")
            if entry.no_slot != (self.slot is None):
                problems.append(f"{entry} no_slot wrong with committed slot {seq}")
            if entry.cause in (MISMATCH, SELFTEST_CAUSE):
                if entry.bit >= COMPARED_BITS or group_of(entry.bit) != entry.group:
                    problems.append(f"{entry} group does not hold its first bit")
            elif entry.group or entry.bit:
                problems.append(f"{entry} carries a group or bit for a cause other than a mismatch")
        if entry.kind == EVENT_FATAL:
            if entry.cause not in FATAL_CAUSES:
                problems.append(f"{entry} has no fatal cause")
            if entry.cause == ROLLBACK_LIMIT and not self.fatal_pending:
                problems.append(f"{entry} after {self.rollbacks_since_commit} rollbacks since the commit "
                                f"(MAX_ROLLBACKS {self.registers[MAX_ROLLBACKS]})")
            if entry.cause == SLOT_ERROR and self.slot is None:
                problems.append(f"{entry} without a committed slot")
            if entry.value or entry.group or entry.bit:
                problems.append(f"{entry} carries a value, group or bit")
        if entry.kind == EVENT_DRAIN_ERROR and entry.value & 3:
            problems.append(f"{entry} address is not a word address")
        if entry.kind == EVENT_SLOT_FIXED:
            if entry.value >= self.state_words:
                problems.append(f"{entry} word beyond StateWords {self.state_words}")
            if self.slot is None:
                problems.append(f"{entry} without a committed slot")
        if entry.kind == EVENT_SELFTEST and entry.value != self.registers[SELFTEST] & 0xFF:
            problems.append(f"{entry} for bit {self.registers[SELFTEST] & 0xFF}")
        return problems

    def apply(self, entry, words=None):
        """Apply observed entry `entry` and return the problems found."""
        problems = self.check(entry)
        if entry.kind == EVENT_CHECKPOINT:
            self.commit(entry.time, words)
        elif entry.kind == EVENT_ROLLBACK:
            self.rollback(entry.time, entry.cause, entry.group, entry.bit, entry.abandoned, entry.device_repeat)
        elif entry.kind == EVENT_FATAL:
            self.enter_fatal(entry.time, entry.cause)
        elif entry.kind == EVENT_DRAIN_ERROR:
            self.drain_error(entry.time, entry.value)
        elif entry.kind == EVENT_SLOT_FIXED:
            self.slot_fixed(entry.time, entry.value)
        elif entry.kind == EVENT_SELFTEST:
            bit = self.registers[SELFTEST] & 0xFF
            group, seen = (group_of(bit), bit) if entry.passed else (0, 0)
            self.selftest_end(entry.time, entry.passed, group, seen)
            self.selftest_status_known = entry.passed
        return problems

    def replay(self, entries):
        """Apply a series of observed entries in log order."""
        problems = []
        for entry in entries:
            problems += self.apply(entry)
        return problems

    def registers_to_check(self):
        """Offsets whose value the model predicts in its present state."""
        offsets = [ID, VERSION, CONTROL, CKPT_INTERVAL, MAX_ROLLBACKS, RESET_HOLD, HALT_TIMEOUT, IRQ_STATUS,
                   IRQ_MASK, COMMIT_SEQ, LOG_WR_INDEX, LOG_RD_INDEX, LOG_OVERFLOW]
        offsets += [counter_offset(k) for k in range(NUM_COUNTERS)]
        offsets += [offset for region in range(NUM_REGIONS) for offset in region_offsets(region)]
        offsets += [offset for offset in (SELFTEST, SELFTEST_STATUS) if self.read(offset) is not None]
        offsets.append(LAST_MISMATCH)
        return offsets


REGISTER_NAMES = {
    ID: "ID", VERSION: "VERSION", CONTROL: "CONTROL", COMMAND: "COMMAND", STATUS: "STATUS",
    CKPT_INTERVAL: "CKPT_INTERVAL", MAX_ROLLBACKS: "MAX_ROLLBACKS", RESET_HOLD: "RESET_HOLD",
    HALT_TIMEOUT: "HALT_TIMEOUT", SELFTEST: "SELFTEST", SELFTEST_STATUS: "SELFTEST_STATUS",
    IRQ_STATUS: "IRQ_STATUS", IRQ_MASK: "IRQ_MASK", LAST_MISMATCH: "LAST_MISMATCH", COMMIT_SEQ: "COMMIT_SEQ",
    LOG_WR_INDEX: "LOG_WR_INDEX", LOG_RD_INDEX: "LOG_RD_INDEX", LOG_OVERFLOW: "LOG_OVERFLOW",
}


def register_name(offset):
    if offset in REGISTER_NAMES:
        return REGISTER_NAMES[offset]
    if REGION_FIRST <= offset < COUNTER_FIRST:
        return f"DEV_{'MASK' if offset & 4 else 'BASE'}[{(offset - REGION_FIRST) // 8}]"
    if COUNTER_FIRST <= offset < COUNTER_FIRST + 4 * NUM_COUNTERS:
        return COUNTER_NAMES[(offset - COUNTER_FIRST) // 4]
    return f"{offset:#05x}"


def rollbacks_of(entries):
    return [entry for entry in entries if entry.kind == EVENT_ROLLBACK]


def device_problems(expected, observed, entries, records=()):
    """Device accesses against the fault-free run, with the loads that each
    rollback marked device_repeat taken out by the log's clocks. Loads are
    placed by clock rather than by value, because a repeated load can equal
    the next load of the program. An access counts from the clock of its
    grant to core A, one clock before the system port first shows it
    (records of that port), because a load shown but not yet granted when a
    rollback starts still reaches the device and is issued again."""
    shown = {(record.grant, record.address >> 2): record.first for record in records}
    marks = [(entry.time, 1, entry) for entry in entries if entry.kind in (EVENT_CHECKPOINT, EVENT_ROLLBACK)]
    issued = [(shown.get((access.time, access.address >> 2), access.time + 1) - 1, 0, access)
              for access in observed]
    items = sorted(issued + marks, key=lambda item: item[:2])
    kept, since, pending, problems = [], [], [], []
    for time, _, item in items:
        if isinstance(item, LogEntry):
            if item.kind == EVENT_CHECKPOINT:
                if pending:
                    problems.append(f"{len(pending)} device loads not repeated before {item}")
                since, pending = [], []
                continue
            if since and not item.device_repeat:
                problems.append(f"{item} follows {len(since)} uncommitted device loads without device_repeat")
            if item.device_repeat and not since and not pending:
                problems.append(f"{item} has device_repeat with no uncommitted device load")
            since, pending = [], since + pending
            continue
        key = access_key(item)
        if not item.write and pending and pending[0] == key:
            pending.pop(0)
            since.append(key)
            continue
        kept.append(key)
        if not item.write:
            since.append(key)
    wanted = [access_key(access) for access in expected]
    if kept != wanted:
        index = next((i for i, (a, b) in enumerate(zip(kept, wanted)) if a != b), min(len(kept), len(wanted)))
        problems.append(f"device access {index} of {len(kept)}: {kept[index:index + 2]}, expected "
                        f"{wanted[index:index + 2]} of {len(wanted)}")
    return problems


# the model beside a running testbench

DEVICE_AREA = (0x8000_0000, 0x8000_0000)


def access_key(access):
    """A device access as kind, word, byte enables and the enabled bytes."""
    lanes = sum(0xFF << 8 * lane for lane in range(4) if access.be >> lane & 1)
    return access.write, access.address >> 2, access.be, access.data & lanes


class BlockCheck:
    """A LockstepModel kept beside the block of a LockstepBench. Host writes
    go to both, log entries are read, replayed through the model and
    consumed, and what differs is collected in problems."""

    def __init__(self, bench, log=None):
        self.bench = bench
        self.log = log
        self.model = LockstepModel(bench.state_words, bench.stagger)
        self.entries = []
        self.problems = []
        self.watching = None
        self.started = 0
        self.enabled_at = None

    def records(self, port):
        """The bench's records of a monitored port since start()."""
        return [record for record in self.bench.port_records(port) if record.grant >= self.started]

    def halts(self, core=0):
        """(first clock halted, first clock with the halt request low) of
        every halt of a core since start()."""
        return [(first, release) for first, release, _ in self.bench.halt_durations(core) if first >= self.started]

    def edges(self, core=0):
        return [edge for edge in self.bench.edges() if edge.core == core and edge.time >= self.started]

    def device_log(self):
        return [access for access in self.bench.device_log() if access.time >= self.started]

    def note(self, message):
        if self.log:
            self.log.info(message)

    def fail(self, message):
        self.problems.append(message)

    def fail_unless(self, condition, message):
        if not condition:
            self.problems.append(message)

    async def write(self, offset, value, ports_quiet=True):
        response = self.model.write(offset, value, ports_quiet)
        await self.bench.write(offset, value, expect=response)
        return response

    async def start(self, program=None, interval=0, regions=(DEVICE_AREA,), arm=None, enable=True):
        """Reset with `program` loaded, regions and CKPT_INTERVAL written,
        faults armed by arm(), and ENABLE set."""
        await self.bench.start(program)
        self.started = self.bench.now()
        self.model.reset()
        self.entries = []
        if arm:
            arm()
        for index in range(NUM_REGIONS):
            base, mask = regions[index] if index < len(regions) else (0, 0)
            first, second = region_offsets(index)
            await self.write(first, base)
            await self.write(second, mask)
        await self.write(CKPT_INTERVAL, interval)
        if enable:
            await self.write(CONTROL, 1)
            self.enabled_at = self.bench.axi.last_time

    async def read_log(self):
        """Reads, replays and consumes the unread entries; returns them."""
        bench = self.bench
        write = await bench.read(LOG_WR_INDEX) & 0x1F
        index = await bench.read(LOG_RD_INDEX) & 0x1F
        entries = []
        while (write - index) % 32 and len(entries) < LOG_DEPTH:
            entries.append(LogEntry.from_words([await bench.read(log_offset(index % LOG_DEPTH, word))
                                                for word in range(4)]))
            index = (index + 1) & 0x1F
        for entry in entries:
            self.note(f"log {entry}")
        self.problems += self.model.replay(entries)
        self.entries += entries
        if entries:
            await self.write(LOG_RD_INDEX, index)
        return entries

    def watch_log(self, period=400):
        """Reads the log every `period` clocks in the background, so that a
        long run never fills the ring."""
        import cocotb

        async def loop():
            while self.watching:
                await self.bench.wait_clocks(period)
                if self.watching:
                    await self.read_log()

        self.watching = True
        cocotb.start_soon(loop())

    def stop_watch(self):
        self.watching = False

    async def register_problems(self, phase=None):
        """Registers the model predicts that read otherwise, STATUS where
        predicted (its phase too when `phase` is given), and irq_o."""
        found = []
        for offset in self.model.registers_to_check():
            want = self.model.read(offset)
            seen = await self.bench.read(offset)
            if want is not None and seen != want:
                found.append(f"{register_name(offset)} reads {seen:#x}, expected {want:#x}")
        want, mask = self.model.status()
        if phase is not None:
            want, mask = want & ~0xF | phase, mask | 0xF
        seen = await self.bench.read(STATUS)
        if (seen ^ want) & mask:
            found.append(f"STATUS reads {seen:#x}, expected {want:#x} in the bits of {mask:#x}")
        await self.bench.wait_clocks(2)
        level = int(self.bench.dut.irq.value)
        if level != self.model.irq_level():
            found.append(f"irq_o is {level} with IRQ_STATUS {self.model.registers[IRQ_STATUS]:#x} "
                         f"and IRQ_MASK {self.model.registers[IRQ_MASK]:#x}")
        return found

    async def checkpoint(self):
        """Asks for a checkpoint and waits for the next release of core A's
        halt request. Returns True when it committed, False when it was
        abandoned and rolled back."""
        sequence = await self.bench.read(COMMIT_SEQ)
        await self.write(COMMAND, COMMAND_CHECKPOINT)
        await self.bench.wait_halt_release()
        await self.bench.wait_clocks(2)
        return await self.bench.read(COMMIT_SEQ) != sequence

    async def finish_program(self, clocks=200_000, attempts=4):
        """Waits for the program end, turns the interval timer off and takes
        a final checkpoint. A host request is used up when its checkpoint
        starts, so one that is abandoned is asked for again once the cores
        have run to the end from the restored slot."""
        await self.bench.wait_program_end(clocks)
        self.stop_watch()
        await self.write(CKPT_INTERVAL, 0)
        for attempt in range(attempts):
            if attempt:
                await self.bench.wait_program_end(clocks)
            if await self.checkpoint():
                break
        else:
            self.fail(f"no final checkpoint committed in {attempts} requests")
        await self.read_log()

    async def run_problems(self, expected):
        """What differs from the fault-free run `expected` (an instruction-set
        model result) after the final checkpoint: memory, slot, device
        accesses with the repeats that rollbacks allow, both cores' state."""
        found = await self.bench.differences(expected, device_loads=False)
        found += device_problems(expected.device_log, self.bench.device_log(), self.entries,
                                 self.records("data_sys"))
        for core in (0, 1):
            state = self.bench.core_state(core)
            found += [f"core {core} state word {word} is {value:#x}, expected {expected.state[word]:#x}"
                      for word, value in enumerate(state) if value != expected.state[word]]
        return found

    async def conclude(self, expected=None, phase=RUN, covers=()):
        """Final comparison: the log, the registers, the run against
        `expected` when given, and the cover points the test meant to reach.
        Raises AssertionError with every problem found."""
        await self.read_log()
        self.problems += await self.register_problems(phase)
        if expected is not None:
            self.problems += await self.run_problems(expected)
        for name in sorted(self.model.covers):
            self.note(f"cover {name} {self.model.covers[name]}")
        self.problems += [f"cover point {name} not reached" for name in self.model.missing_covers(covers)]
        if self.problems:
            raise AssertionError("\n".join(self.problems[:40]))

    def rollbacks(self):
        return rollbacks_of(self.entries)

    def expect_rollbacks(self, wanted):
        """Compares the rollback entries seen so far with `wanted`, a list of
        dicts of LogEntry fields; a field left out is not compared."""
        seen = self.rollbacks()
        if len(seen) != len(wanted):
            self.fail(f"{len(seen)} rollbacks, expected {len(wanted)}: {[str(entry) for entry in seen]}")
            return
        for index, (entry, fields) in enumerate(zip(seen, wanted)):
            for name, value in fields.items():
                if getattr(entry, name) != value:
                    self.fail(f"rollback {index} {entry}: {name} is {getattr(entry, name)}, expected {value}")
