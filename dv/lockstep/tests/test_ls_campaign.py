import os
import random
from collections import Counter
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer

from ls_bench import (FAULT_ALERT, FAULT_FLIP, FAULT_NO_HALT, FAULT_OUTPUT, FAULT_STATE_READ, NEVER,
                      BenchError, LockstepBench)
from ls_iss import STATE_WORDS, Iss, run_program
from ls_model import (ALERT_A, ALERT_B, CKPT_INTERVAL, CONTROL, EVENT_CHECKPOINT, EVENT_FATAL, EVENT_ROLLBACK,
                      EVENT_SLOT_FIXED, FATAL, HALT_TIMEOUT, HALT_TIMEOUT_CAUSE, MAX_ROLLBACKS, MISMATCH, PARITY,
                      RESET_HOLD, ROLLBACK_LIMIT, SLOT_ERROR, STATUS, BlockCheck, access_key, differing_clock,
                      mismatch_clock, report_of)
from ls_programs import random_program

CI_SEEDS = tuple(range(101, 1701, 100))

OUTPUT_WIDTHS = {"instr_addr": 32, "data_addr": 32, "data_wdata": 32, "data_be": 4, "state_rdata": 32}
KINDS = ("flip", "output", "state_read", "alert", "no_halt", "no_halt_both", "slot_one", "slot_two", "entry")
WEIGHTS = (5, 6, 2, 3, 1, 1, 2, 1, 3)
TIMED_SLOTS = (0, 1, 2)
READ_SLOT = 3
STORE_DEPTH = 32


@dataclass
class Fault:
    kind: str
    core: int = 0
    time: int = 0
    word: int = 0
    bit: int = 0
    field: str = None
    mask: int = 0
    slot: int = 0
    fired: bool = False
    before: int = None


@dataclass
class Outcome:
    runs: int = 0
    faults: int = 0
    rollbacks: int = 0
    fatal: int = 0
    kinds: Counter = field(default_factory=Counter)
    causes: Counter = field(default_factory=Counter)
    checked: Counter = field(default_factory=Counter)
    problems: list = field(default_factory=list)

    def add(self, other):
        self.runs += other.runs
        self.faults += other.faults
        self.rollbacks += other.rollbacks
        self.fatal += other.fatal
        self.kinds.update(other.kinds)
        self.causes.update(other.causes)
        self.checked.update(other.checked)
        self.problems += other.problems


def campaign_seeds():
    first = os.environ.get("LS_CAMPAIGN_FIRST")
    if first is None:
        return CI_SEEDS
    count = int(os.environ.get("LS_CAMPAIGN_SEEDS", "1"))
    return tuple(range(int(first), int(first) + count))


async def store_nearby(dut, clocks=3):
    """Whether core A presents a store in any of the next clocks, waited out
    edge by edge. A store pushes or merges into the buffer a clock or two
    later, and a buffered entry is not flipped then, because the block's
    assertions take the older entries as unchanged across a push."""
    seen = False
    for _ in range(clocks):
        await FallingEdge(dut.clk)
        seen = seen or bool(int(dut.core_data_req.value) & 1 and int(dut.core_data_we.value) & 1)
    return seen


def lowest(mask):
    return (mask & -mask).bit_length() - 1


class Campaign:

    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.bench = LockstepBench(dut, seed=seed)
        self.check = BlockCheck(self.bench, dut._log)
        self.faults = []
        self.next_slot = 0
        self.touched_words = set()
        self.committed_seen = False
        self.outcome = Outcome(runs=1)

    # settings

    def configure(self):
        rng = self.rng
        bench = self.bench
        for port in ("instr", "data"):
            bench.set_backpressure(port, rng.choice((100, 90, 70, 50, 40, 25)), (1, rng.randint(1, bench.latency)))
        bench.set_stores_after_halt(rng.randint(0, 2))
        bench.set_watchdog(0)
        self.interval = rng.choice((256, 400, 700, 1200, 2500))
        self.max_rollbacks = rng.choice((0, 1, 2, 3, 3, 5))
        self.reset_hold = rng.randint(1, 8)
        self.halt_timeout = rng.randint(2 * bench.halt_bound, 6 * bench.halt_bound)
        self.fault_budget = rng.randint(12, 24)
        self.burst = rng.random() < 0.15

    def pick(self, late):
        """A random fault. An uncorrectable slot word ends the run, so it is
        kept for the last few faults."""
        rng = self.rng
        kind = rng.choices(KINDS, WEIGHTS)[0]
        if kind == "slot_two" and not late:
            kind = "slot_one"
        core = rng.randint(0, 1)
        if kind == "flip":
            return Fault(kind, core, word=rng.randint(1, STATE_WORDS - 1), bit=rng.randrange(32))
        if kind == "output":
            name = rng.choice(tuple(OUTPUT_WIDTHS))
            width = OUTPUT_WIDTHS[name]
            mask = 1 << rng.randrange(width)
            if rng.random() < 0.3:
                mask |= rng.getrandbits(width)
            return Fault(kind, core, field=name, mask=mask)
        if kind == "state_read":
            return Fault(kind, core, word=rng.randrange(self.bench.state_words), mask=1 << rng.randrange(32))
        if kind == "slot_two":
            first, second = rng.sample(range(39), 2)
            return Fault(kind, word=rng.randrange(self.bench.state_words), mask=1 << first | 1 << second)
        if kind == "slot_one":
            return Fault(kind, word=rng.randrange(self.bench.state_words), mask=1 << rng.randrange(39))
        if kind == "entry":
            return Fault(kind, bit=rng.randrange(68))
        return Fault(kind, core)

    # injection

    def _slot(self):
        slot = TIMED_SLOTS[self.next_slot % len(TIMED_SLOTS)]
        self.next_slot += 1
        return slot

    def disarm(self):
        for slot in TIMED_SLOTS + (READ_SLOT,):
            self.bench.arm_fault(FAULT_ALERT, 0, at=NEVER, slot=slot)

    def running(self):
        dut = self.dut
        return int(dut.core_rst_a.value) == 1 and int(dut.halt_req_a.value) == 0

    async def inject(self, fault):
        bench = self.bench
        at = bench.now() + 4
        fault.time = at
        if fault.kind == "flip":
            fault.slot = self._slot()
            bench.arm_fault(FAULT_FLIP, fault.core, at=at, word=fault.word, bit=fault.bit, slot=fault.slot)
        elif fault.kind == "output":
            fault.slot = self._slot()
            bench.arm_fault(FAULT_OUTPUT, fault.core, at=at, field=fault.field, mask=fault.mask, slot=fault.slot)
        elif fault.kind == "alert":
            fault.slot = self._slot()
            bench.arm_fault(FAULT_ALERT, fault.core, at=at, slot=fault.slot)
        elif fault.kind == "no_halt":
            fault.slot = self._slot()
            bench.arm_fault(FAULT_NO_HALT, fault.core, at=at, slot=fault.slot)
        elif fault.kind == "no_halt_both":
            fault.slot = TIMED_SLOTS[0]
            bench.arm_fault(FAULT_NO_HALT, 0, at=at, slot=TIMED_SLOTS[0])
            # core B's copy fires Stagger clocks later, on the same point of the program
            bench.arm_fault(FAULT_NO_HALT, 1, at=at + bench.stagger, slot=TIMED_SLOTS[1])
        elif fault.kind == "state_read":
            if bench.fault_armed(READ_SLOT):
                return False
            fault.slot = READ_SLOT
            fault.time = None
            bench.arm_fault(FAULT_STATE_READ, fault.core, word=fault.word, mask=fault.mask, slot=READ_SLOT)
        else:
            return await self.flip_stored(fault)
        fault.before = bench.fault_fired(fault.slot)[0]
        return True

    async def flip_stored(self, fault):
        """Stored bits are flipped between clock edges, only while core A runs
        with its halt request low, so that no restore, parity check or drain is
        under way."""
        bench = self.bench
        nearby = await store_nearby(self.dut)
        if not self.running():
            return False
        fault.time = bench.now()
        if fault.kind == "entry":
            count = int(self.dut.u_dut.u_store.count_q.value)
            if count == 0 or nearby:
                return False
            fault.slot = self.rng.randrange(min(count, STORE_DEPTH))
            bench.flip_stored_bit("entry", fault.bit, (fault.slot,))
        else:
            if not self.committed_seen:
                return False
            fault.slot = int(self.dut.u_dut.u_ckpt.u_slots.committed_q.value)
            if (fault.slot, fault.word) in self.touched_words:
                return False
            self.touched_words.add((fault.slot, fault.word))
            for bit in range(39):
                if fault.mask >> bit & 1:
                    bench.flip_stored_bit("slot", bit, (fault.slot, fault.word))
                    # a value written by python reads back only in a later time step
                    await Timer(1, "ns")
        fault.fired = True
        return True

    # run

    async def wait_event(self, clocks):
        """Waits clocks, or less if the program ends or the block turns
        fatal. The log is read between waits rather than by a background
        reader, whose read in progress would overlap a final read."""
        dut = self.dut
        if int(dut.program_end.value) or int(dut.fatal.value):
            return
        timer = Timer(clocks * 10, "ns")
        await First(RisingEdge(dut.program_end), RisingEdge(dut.fatal), timer)

    async def run(self):
        bench, check, rng = self.bench, self.check, self.rng
        self.configure()
        program = random_program(self.seed, blocks=rng.randint(400, 700))
        self.expected = run_program(program)

        await check.start(program, interval=self.interval, enable=False)
        await check.write(MAX_ROLLBACKS, self.max_rollbacks)
        await check.write(RESET_HOLD, self.reset_hold)
        await check.write(HALT_TIMEOUT, self.halt_timeout)
        await check.write(CONTROL, 1)

        injected = 0
        follow = False
        burst_left = self.max_rollbacks + 2 if self.burst else 0
        deadline = bench.now() + 400_000
        while injected < self.fault_budget and bench.now() < deadline:
            if follow:
                gap = rng.randint(10, 40)
            elif burst_left:
                gap = rng.randint(150, 260)
            else:
                gap = rng.randint(100, 900)
            await self.wait_event(gap)
            await check.read_log()
            if int(self.dut.program_end.value) or int(self.dut.fatal.value):
                break
            if not self.committed_seen:
                self.committed_seen = bool(await bench.read(STATUS) >> 5 & 1)
            self.collect()
            if follow or burst_left:
                fault = Fault("output", rng.randint(0, 1), field="instr_addr", mask=1 << rng.randrange(32))
            else:
                fault = self.pick(injected >= self.fault_budget - 3)
            if await self.inject(fault):
                self.check.note(f"fault {fault.kind} core {fault.core} at {fault.time} word {fault.word} "
                                f"bit {fault.bit} {fault.field or ''} {fault.mask:#x} slot {fault.slot}")
                self.faults.append(fault)
                injected += 1
                burst_left = max(0, burst_left - 1)
                # a rollback soon after a slot flip restores from the flipped slot
                follow = fault.kind in ("slot_one", "slot_two")
        await self.bench.wait_clocks(8)
        self.collect()
        self.disarm()

        fatal = await self.finish(deadline)
        self.outcome.faults = sum(fault.fired for fault in self.faults)
        self.outcome.kinds.update(fault.kind for fault in self.faults if fault.fired)
        await self.judge(fatal)
        return self.outcome

    async def finish(self, deadline):
        """The final checkpoint of a run that ends at the stop loop, or the
        wait for the fatal state."""
        bench, check, dut = self.bench, self.check, self.dut
        while not int(dut.fatal.value):
            if bench.now() > deadline:
                raise BenchError(f"no program end or fatal state by clock {deadline}")
            if not int(dut.program_end.value):
                await self.wait_event(500)
                await check.read_log()
            elif await bench.phase() == "RUN":
                # a final checkpoint that is abandoned is asked for again from the stop loop
                await check.write(CKPT_INTERVAL, 0)
                try:
                    if await check.checkpoint():
                        break
                except BenchError:
                    if not int(dut.fatal.value):
                        raise
            else:
                await bench.wait_clocks(64)
        # the host request may meet an interval checkpoint already under way and start one more
        for _ in range(50):
            await bench.wait_clocks(300)
            if int(dut.fatal.value) or await bench.phase() == "RUN":
                break
        else:
            raise BenchError("the block did not return to the run phase after the final checkpoint")
        fatal = bool(int(dut.fatal.value))
        if fatal:
            await bench.wait_clocks(20)
        await check.read_log()
        return fatal

    def collect(self):
        """Takes the firing clock of each armed fault before its slot is
        armed again."""
        for fault in self.faults:
            if fault.fired or fault.kind in ("slot_one", "slot_two", "entry") or fault.before is None:
                continue
            count, when = self.bench.fault_fired(fault.slot)
            if count > fault.before:
                fault.fired = True
                fault.time = when
            elif fault.kind != "state_read" or not self.bench.fault_armed(READ_SLOT):
                fault.before = None

    # judgement

    def fail(self, message):
        self.check.fail(message)

    async def judge(self, fatal):
        check = self.check
        entries = check.entries
        rollbacks = [entry for entry in entries if entry.kind == EVENT_ROLLBACK]
        self.outcome.rollbacks = len(rollbacks)
        self.outcome.causes.update(entry.cause for entry in rollbacks)
        self.attribute(rollbacks)
        self.timed_reports(entries)
        self.stored_faults(entries)

        if fatal:
            self.outcome.fatal = 1
            await self.fatal_state(entries)
            await check.conclude(None, phase=FATAL)
        else:
            reads, writes = self.bench.device_counts()
            if writes != self.expected.device_writes:
                self.fail(f"device writes {writes}, expected {self.expected.device_writes}")
            if any(seen < want for seen, want in zip(reads, self.expected.device_reads)):
                self.fail(f"device reads {reads}, expected at least {self.expected.device_reads}")
            await check.conclude(self.expected)

    def attribute(self, rollbacks):
        """Every rollback needs a fault that can cause it."""
        fired = Counter()
        for fault in self.faults:
            if fault.fired:
                fired[fault.kind, fault.core] += 1
        def count(*kinds):
            return sum(fired[kind, core] for kind in kinds for core in (0, 1))

        # a never-halting pair that meets a halt already under way can give a mismatch, and two
        # single never-halting cores with no halt between them give a halt timeout
        allowed = {MISMATCH: count("flip", "output", "state_read", "no_halt", "no_halt_both"),
                   ALERT_A: fired["alert", 0], ALERT_B: fired["alert", 1],
                   HALT_TIMEOUT_CAUSE: count("no_halt_both", "no_halt"), PARITY: count("entry")}
        seen = Counter(entry.cause for entry in rollbacks)
        if len(rollbacks) > sum(fired.values()):
            self.fail(f"{len(rollbacks)} rollbacks from {sum(fired.values())} faults")
            self.dump()
        for cause, count in seen.items():
            if count > allowed.get(cause, 0):
                self.fail(f"{count} rollbacks of cause {cause}, only {allowed.get(cause, 0)} faults can cause one")
                self.dump()

    def dump(self):
        for fault in self.faults:
            self.dut._log.info(f"fault {fault}")
        for entry in self.check.entries:
            self.dut._log.info(f"entry {entry}")
        for edge in self.check.edges(0):
            self.dut._log.info(f"edge {edge}")

    def quiet(self, start, end, report):
        """Core A out of reset with its halt request low from start to end,
        and no rollback started from 300 clocks before start to the report."""
        level = {"halt": 0, "reset": 1}
        edges = self.check.edges(0)
        # the edge record keeps the last 1024 edges, so an older window is not judged
        if not edges or edges[0].time > start - 300:
            return False
        for edge in edges:
            if edge.time > end:
                break
            if edge.kind in ("halt_req_rise", "halt_req_fall"):
                if edge.time >= start:
                    return False
                level["halt"] = edge.kind == "halt_req_rise"
            if edge.kind in ("reset_assert", "reset_release"):
                if edge.time >= start:
                    return False
                level["reset"] = edge.kind == "reset_release"
        if level["halt"] or not level["reset"]:
            return False
        return not any(entry.kind in (EVENT_ROLLBACK, EVENT_FATAL) and start - 300 <= entry.time < report
                       for entry in self.check.entries)

    def timed_reports(self, entries):
        """An output or state read fault with a known clock, away from any
        halt, reset or rollback, gives its rollback entry in t + 3 with the
        comparator's group and first bit."""
        stagger = self.bench.stagger
        for fault in self.faults:
            if not fault.fired or fault.kind not in ("output", "state_read", "alert"):
                continue
            if fault.kind == "output":
                t = differing_clock(fault.core, fault.time, stagger)
                when, cause = mismatch_clock(t), MISMATCH
                group, bit = report_of(fault.field, fault.mask)
                window = (fault.time - 8, when - 1)
            elif fault.kind == "alert":
                when, cause = fault.time + 2, (ALERT_A, ALERT_B)[fault.core]
                group = bit = 0
                window = (fault.time - 8, when - 1)
            else:
                read = fault.time + 1
                t = differing_clock(fault.core, read, stagger)
                when, cause = mismatch_clock(t), MISMATCH
                group, bit = report_of("state_rdata", fault.mask)
                window = None
            if window and not self.quiet(*window, when):
                self.outcome.checked["timing skipped"] += 1
                continue
            if window is None and any(entry.kind in (EVENT_ROLLBACK, EVENT_FATAL)
                                      and fault.time - 300 <= entry.time < when for entry in entries):
                self.outcome.checked["timing skipped"] += 1
                continue
            found = [entry for entry in entries if entry.kind == EVENT_ROLLBACK and entry.time == when]
            self.outcome.checked[f"timing {fault.kind}"] += 1
            if not found:
                later = [str(entry) for entry in entries if entry.kind == EVENT_ROLLBACK and entry.time > fault.time]
                self.fail(f"{fault.kind} fault on core {fault.core} in clock {fault.time} ({fault.field} "
                          f"{fault.mask:#x}, word {fault.word}): no rollback entry in clock {when}, next {later[:1]}")
                continue
            entry = found[0]
            if entry.cause != cause or entry.group != group or entry.bit != bit:
                self.fail(f"{fault.kind} fault on core {fault.core} in clock {fault.time}: {entry}, expected "
                          f"cause {cause} group {group} bit {bit}")

    def stored_faults(self, entries):
        """A flipped buffer entry must abandon the next checkpoint unless a
        rollback empties the buffer first. A flipped slot word is corrected
        (one bit) or ends fatal (two bits) at the next restore from it."""
        for fault in self.faults:
            if not fault.fired or fault.kind not in ("entry", "slot_one", "slot_two"):
                continue
            after = [entry for entry in entries if entry.time > fault.time
                     and entry.kind in (EVENT_CHECKPOINT, EVENT_ROLLBACK, EVENT_FATAL)]
            if not after:
                continue
            first = after[0]
            if fault.kind == "entry":
                self.outcome.checked["entry flip"] += 1
                if first.kind == EVENT_CHECKPOINT:
                    self.fail(f"buffer entry {fault.slot} bit {fault.bit} flipped in clock {fault.time}, "
                              f"then {first} with no parity rollback")
                continue
            if first.kind != EVENT_ROLLBACK or first.no_slot:
                continue
            tail = [entry for entry in entries if entry.time >= first.time]
            following = tail[1] if len(tail) > 1 else None
            if following and following.kind == EVENT_FATAL and following.cause == ROLLBACK_LIMIT:
                continue
            restore = [entry for entry in tail[1:] if entry.kind in (EVENT_SLOT_FIXED, EVENT_FATAL, EVENT_CHECKPOINT)]
            self.outcome.checked[fault.kind] += 1
            if fault.kind == "slot_one":
                fixed = [entry for entry in restore if entry.kind == EVENT_SLOT_FIXED and entry.value == fault.word]
                if not fixed:
                    self.fail(f"slot {fault.slot} word {fault.word} bit {lowest(fault.mask)} flipped in clock "
                              f"{fault.time}, restored by {first}, with no SLOT_FIXED entry for the word")
            else:
                restore = restore[:next((i for i, e in enumerate(restore) if e.kind == EVENT_CHECKPOINT),
                                        len(restore))]
                if not any(entry.kind == EVENT_FATAL and entry.cause == SLOT_ERROR for entry in restore):
                    self.fail(f"slot {fault.slot} word {fault.word} two bits flipped in clock {fault.time}, "
                              f"restored by {first}, then {[str(e) for e in restore[:2]]} and no FATAL "
                              f"SLOT_ERROR")
        flipped = {fault.word for fault in self.faults if fault.fired and fault.kind == "slot_one"}
        for entry in entries:
            if entry.kind == EVENT_SLOT_FIXED and entry.value not in flipped:
                self.fail(f"{entry} for a word that was not flipped")

    async def fatal_state(self, entries):
        """The fatal state: cores in reset with their halt requests low, an
        empty buffer, and memory equal to the committed image."""
        bench, dut = self.bench, self.dut
        fatals = [entry for entry in entries if entry.kind == EVENT_FATAL]
        if not fatals:
            self.fail("fatal_o high with no FATAL entry")
            return
        cause = fatals[-1].cause
        self.outcome.causes[f"fatal {cause}"] += 1
        if cause == SLOT_ERROR and not any(fault.fired and fault.kind == "slot_two" for fault in self.faults):
            self.fail("fatal with cause SLOT_ERROR and no uncorrectable slot word flipped")
        status = await bench.status()
        if status["entries"] or int(dut.core_rst_n.value) != 0 or int(dut.core_halt_req.value) != 0:
            self.fail(f"fatal state with {status['entries']} buffered entries, core resets "
                      f"{int(dut.core_rst_n.value):02b}, halt requests {int(dut.core_halt_req.value):02b}")
        if await bench.read(CONTROL) & 1:
            self.fail("ENABLE reads 1 in the fatal state")
        bad_words = {fault.word for fault in self.faults if fault.fired and fault.kind == "slot_two"}
        problems = await committed_image_problems(bench, bench.program, bad_words)
        for problem in problems:
            self.fail(problem)


async def committed_image_problems(bench, program, skip_words=(), device_writes=None, since=0):
    """Memory and device stores against the fault-free run stopped where its
    state equals the committed slot (the program's start when no slot is
    committed). With state words left out, every point that matches is
    tried. device_writes gives the devices' write counts at the start."""
    committed = await bench.read(STATUS) >> 5 & 1
    slot = await bench.slot_words() if committed else None
    memory = await bench.memory_words()
    stores = [access_key(access) for access in bench.device_log() if access.write and access.time >= since]
    iss = Iss(program)
    if device_writes:
        iss.device_writes = list(device_writes)
    words = [word for word in range(STATE_WORDS) if word not in skip_words]
    first = None
    for _ in range(200_000):
        if slot is None or all(iss.state[word] == slot[word] for word in words):
            wanted = bench.expected_words(iss.run(limit=0))
            differ = [index for index, (seen, want) in enumerate(zip(memory, wanted)) if seen != want]
            problems = [f"memory 0x{4 * i:05x} is 0x{memory[i]:08x}, committed image 0x{wanted[i]:08x}"
                        for i in differ[:8]]
            wanted_stores = [access_key(access) for access in iss.device_log if access.write]
            if stores != wanted_stores:
                problems.append(f"device stores {stores}, committed image {wanted_stores}")
            if not problems or slot is None:
                return problems
            first = first or problems
        if not iss.step():
            break
    return first or [f"no point of the fault-free run has the committed state {slot}"]


def summary_line(outcome):
    return (f"campaign: {outcome.runs} runs, {outcome.faults} faults injected, {outcome.rollbacks} rollbacks, "
            f"{outcome.fatal} fatal")


@cocotb.test()
async def fault_campaign(dut):
    """Random programs with many faults of every kind at random times, each
    run ending with the fault-free memory and state or in a fatal state
    that the faults and the log account for."""
    total = Outcome()
    for seed in campaign_seeds():
        campaign = Campaign(dut, seed)
        try:
            outcome = await campaign.run()
        except (AssertionError, BenchError) as error:
            outcome = campaign.outcome
            outcome.problems.append(f"seed {seed}: {error}")
        dut._log.info(f"seed {seed}: {summary_line(outcome)}, kinds {dict(outcome.kinds)}, "
                      f"causes {dict(outcome.causes)}, checked {dict(outcome.checked)}")
        total.add(outcome)

    dut._log.info(summary_line(total))
    failed = len({problem.split(":")[0] for problem in total.problems})
    with open("campaign.txt", "w") as handle:
        handle.write(f"{total.runs} {total.faults} {total.rollbacks} {total.fatal} {failed}\n")
    assert not total.problems, "\n".join(total.problems[:40])
