from dataclasses import dataclass, field, replace

from bus import END_AFTER_SYNC, MID_PARITY, SYNC_HALF, SYNC_TO_PARITY, WORD
from regs import REGS
from rt import MODE_TRANSMIT_LAST_COMMAND, MODE_TRANSMIT_STATUS, STATUS_BUSY, \
    STATUS_MESSAGE_ERROR, Behaviour, Command, build_response, response_word_segments

OK = REGS.OUT_OK
NO_RESPONSE = REGS.OUT_NO_RESPONSE
FORMAT = REGS.OUT_FORMAT
MSG_ERROR = REGS.OUT_MSG_ERROR
BUSY = REGS.OUT_BUSY
TX_FAULT = REGS.OUT_TX_FAULT
DESC_ERROR = REGS.OUT_DESC_ERROR
SKIPPED = REGS.OUT_SKIPPED
NEVER_FITS = REGS.OUT_NEVER_FITS
FIT_TIMEOUT = REGS.OUT_FIT_TIMEOUT

INPUT_LATENCY = 6
PARITY_TO_END = WORD - MID_PARITY
LOG_LATENCY = 256

BC_RT, RT_BC, RT_RT, MODE, MODE_BC_DATA, MODE_RT_DATA = range(6)
TRANSMITS = (BC_RT, MODE_BC_DATA)
RECEIVES = (RT_BC, RT_RT, MODE_RT_DATA)


def bit(value, position):
    return value >> position & 1


@dataclass
class Policy:
    retries: int = 0
    alternate_first: bool = False
    no_response: bool = False
    format: bool = False
    msg_error: bool = False
    busy: bool = False

    def register(self):
        value = self.retries & REGS.POLICY_RETRIES_MASK
        for flag, mask in ((self.alternate_first, REGS.POLICY_ALTERNATE_FIRST),
                           (self.no_response, REGS.POLICY_TRIG_NO_RESPONSE),
                           (self.format, REGS.POLICY_TRIG_FORMAT),
                           (self.msg_error, REGS.POLICY_TRIG_MSG_ERROR),
                           (self.busy, REGS.POLICY_TRIG_BUSY)):
            if flag:
                value |= mask
        return value

    def triggers(self, outcome):
        return {NO_RESPONSE: self.no_response, TX_FAULT: self.no_response, FORMAT: self.format,
                MSG_ERROR: self.msg_error, BUSY: self.busy}.get(outcome, False)


@dataclass
class Settings:
    minor_period: int = 64000
    minor_count: int = 1
    gap: int = 128
    timeout: int = 896
    resp_min: int = 256
    resp_max: int = 768
    failsafe: int = 46080
    demote_n: int = 3
    restore_m: int = 4
    log_base: int = 0x3C00
    log_size: int = 4
    start_time: int = 0
    policies: list = field(default_factory=lambda: [Policy() for _ in range(8)])

    def effective(self):
        """The values the registers hold after the writes, with the stated clamps."""
        return replace(self, gap=max(REGS.MIN_GAP, self.gap & 0xFFF),
                       failsafe=max(REGS.MIN_FAILSAFE, self.failsafe & 0x1FFFF),
                       minor_count=min(64, max(1, self.minor_count & 0x7F)),
                       log_size=min(9, max(4, self.log_size & 0xF)),
                       timeout=self.timeout & 0xFFF, resp_min=self.resp_min & 0xFFF,
                       resp_max=self.resp_max & 0xFFF)

    def writes(self):
        yield REGS.MINOR_PERIOD, self.minor_period
        yield REGS.MINOR_COUNT, self.minor_count
        yield REGS.GAP, self.gap
        yield REGS.TIMEOUT, self.timeout
        yield REGS.RESP_WINDOW, (self.resp_min << REGS.RESP_MIN_SHIFT | self.resp_max << REGS.RESP_MAX_SHIFT)
        yield REGS.FAILSAFE, self.failsafe
        yield REGS.HEALTH_CFG, (self.demote_n << REGS.DEMOTE_N_SHIFT | self.restore_m << REGS.RESTORE_M_SHIFT)
        yield REGS.LOG_BASE, self.log_base
        yield REGS.LOG_SIZE, self.log_size
        yield REGS.START_TIME_LO, self.start_time & 0xFFFFFFFF
        yield REGS.START_TIME_HI, self.start_time >> 32
        for index, policy in enumerate(self.policies):
            yield REGS.policy(index), policy.register()


@dataclass
class Descriptor:
    command1: int
    command2: int = 0
    buffer0: int = 0
    buffer1: int = 0
    policy: int = 0
    preferred_bus: int = 0
    forced_bus: bool = False
    rt_rt: bool = False
    ping_pong: bool = False
    tag_words: bool = False
    log_success: bool = False
    swap_toggle: bool = False

    def row(self):
        value = (self.command1 << REGS.CFG_COMMAND1_SHIFT | self.command2 << REGS.CFG_COMMAND2_SHIFT
                 | (self.buffer0 & REGS.CFG_BUFFER_MASK) << REGS.CFG_BUFFER0_SHIFT
                 | (self.buffer1 & REGS.CFG_BUFFER_MASK) << REGS.CFG_BUFFER1_SHIFT
                 | (self.policy & REGS.CFG_POLICY_MASK) << REGS.CFG_POLICY_SHIFT)
        for flag, position in ((self.preferred_bus, REGS.CFG_PREFERRED_BUS_BIT),
                               (self.forced_bus, REGS.CFG_FORCED_BUS_BIT),
                               (self.rt_rt, REGS.CFG_RT_RT_BIT),
                               (self.ping_pong, REGS.CFG_PING_PONG_BIT),
                               (self.tag_words, REGS.CFG_TAG_WORDS_BIT),
                               (self.log_success, REGS.CFG_LOG_SUCCESS_BIT),
                               (self.swap_toggle, REGS.CFG_SWAP_TOGGLE_BIT)):
            if flag:
                value |= 1 << position
        return value

    @property
    def first(self):
        return Command(self.command1)

    @property
    def second(self):
        return Command(self.command2)

    @property
    def kind(self):
        first = self.first
        if self.rt_rt:
            return RT_RT
        if first.is_mode:
            if not first.mode_data:
                return MODE
            return MODE_RT_DATA if first.transmit else MODE_BC_DATA
        return RT_BC if first.transmit else BC_RT

    @property
    def words(self):
        kind = self.kind
        if kind in (MODE_BC_DATA, MODE_RT_DATA):
            return 1
        if kind == MODE:
            return 0
        return self.first.count

    @property
    def broadcast(self):
        return self.first.broadcast

    def rows(self):
        words = self.words
        return -(-words // 2) if self.tag_words else -(-words // 4)

    def error(self):
        first, second = self.first, self.second
        kind = self.kind
        if self.rt_rt:
            if (first.transmit or not second.transmit or first.is_mode or second.is_mode
                    or first.count != second.count or second.broadcast or first.rt == second.rt):
                return True
        elif kind in (RT_BC, MODE_RT_DATA) and first.broadcast:
            return True
        if self.words:
            rows = self.rows()
            buffers = [self.buffer0, self.buffer1] if self.ping_pong else [self.buffer0]
            for buffer in buffers:
                if buffer < REGS.DATA_ROW_BASE or buffer + rows > 0x800:
                    return True
        return False

    def sent(self):
        return {BC_RT: 1 + self.words, RT_BC: 1, RT_RT: 2, MODE: 1, MODE_BC_DATA: 2, MODE_RT_DATA: 1}[self.kind]

    def windows(self):
        """Words received in each response window, 0 for a silent one."""
        kind = self.kind
        if kind == RT_RT:
            return [1 + self.words, 0 if self.broadcast else 1]
        if kind == RT_BC:
            return [1 + self.words]
        if kind == MODE_RT_DATA:
            return [2]
        return [0 if self.broadcast else 1]

    def duration(self, settings, policy):
        attempt = WORD * self.sent() + sum(settings.timeout + WORD * received for received in self.windows())
        return (policy.retries + 1) * attempt + policy.retries * settings.gap


@dataclass
class Event:
    code: int
    index: int
    bus: int
    attempt: int
    detail: int
    cause: int
    check_index: bool = True
    check_bus: bool = True
    check_attempt: bool = True
    detail_mask: int = 0xFFFFFFFF
    detail_slack: int = 0
    early: int = 4
    optional: bool = False

    def describe(self):
        return (f"{REGS.event_name(self.code)} index {self.index} bus {self.bus} attempt {self.attempt}"
                f" detail 0x{self.detail:x} at {self.cause}")


@dataclass
class Window:
    outcome: int = OK
    status: int = None
    response_time: int = None
    reference: int = 0
    heard: bool = False
    last_mid: int = None
    faulty: bool = False
    late_onset: int = None
    late_end: int = None
    late_event: tuple = None
    extra_late: tuple = None


@dataclass
class Attempt:
    number: int
    bus: int
    start: int
    slack: int
    outcome: int
    status1: int
    status2: int
    response_time: int
    reference: int
    p: int
    d: int
    health: list = field(default_factory=list)
    responses: list = field(default_factory=list)
    late_onset: int = None
    late_end: int = None
    late_event: tuple = None
    extra_late: tuple = None
    extra_hold: tuple = None

    @property
    def holds(self):
        """Responses after this attempt's windows that can hold a later start."""
        found = [] if self.late_onset is None else [(self.late_onset, self.late_end)]
        return found + ([self.extra_hold] if self.extra_hold is not None else [])


@dataclass
class Message:
    index: int
    descriptor: Descriptor
    scheduled: bool
    frame: int = None
    target: int = None
    out_of_order: bool = False
    attempts: list = field(default_factory=list)
    outcome: int = None
    end: int = None
    bus: int = 0
    status1: int = None
    status2: int = None
    response_time: int = None
    end_count: int = None
    current_buffer: int = None
    swap_applied: int = None
    buffer: int = None
    lateness: int = 0
    late_slack: int = 1

    @property
    def result_fields(self):
        return {"status1": self.status1, "status2": self.status2, "response_time": self.response_time,
                "outcome": self.outcome, "attempts": len(self.attempts), "bus": self.bus,
                "current_buffer": self.current_buffer, "swap_applied": self.swap_applied,
                "end_count": self.end_count}


@dataclass
class HealthEntry:
    failures: int = 0
    consecutive: int = 0
    good_streak: int = 0
    demoted: bool = False
    last_good: int = None
    last_good_cause: int = None

    def row0(self):
        return (self.failures | self.consecutive << REGS.HEALTH_CONSEC_SHIFT
                | self.good_streak << REGS.HEALTH_STREAK_SHIFT | int(self.demoted) << REGS.HEALTH_DEMOTED_BIT)


def decode_result(row):
    return {
        "status1": row >> REGS.RES_STATUS1_SHIFT & 0xFFFF,
        "status2": row >> REGS.RES_STATUS2_SHIFT & 0xFFFF,
        "response_time": row >> REGS.RES_RESP_TIME_SHIFT & REGS.RES_RESP_TIME_MASK,
        "outcome": row >> REGS.RES_OUTCOME_SHIFT & REGS.RES_OUTCOME_MASK,
        "attempts": row >> REGS.RES_ATTEMPTS_SHIFT & REGS.RES_ATTEMPTS_MASK,
        "bus": bit(row, REGS.RES_BUS_BIT),
        "current_buffer": bit(row, REGS.RES_CURRENT_BUFFER_BIT),
        "swap_applied": bit(row, REGS.RES_SWAP_APPLIED_BIT),
        "end_count": row >> REGS.RES_END_COUNT_SHIFT & REGS.RES_END_COUNT_MASK,
        "reserved": bit(row, 63),
    }


def response_end(mid, response):
    """The gap reference of a response whose first S is mid: the End of its
    last word, S + 1184, or the idle line where that is later. A word cut
    short goes idle before its End."""
    words = response_word_segments(response)
    last = mid - SYNC_HALF + sum(clocks for word in words[:-1] for _, clocks in word)
    idle = last + sum(clocks for _, clocks in words[-1])
    return max(idle, last + SYNC_HALF + END_AFTER_SYNC)


class Model:
    """Message-level prediction of the scheduler, retry engine and health table.

    Times are chip times in clocks. Starts are given as the earliest cycle and
    a slack; the block may start anywhere in [start, start + slack].
    """

    def __init__(self, settings, descriptors, behaviours=None, end_counts=None, terminals=range(31),
                 d_always_reference=False):
        self.settings = settings.effective()
        self.descriptors = dict(descriptors)
        self.behaviours = behaviours if behaviours is not None else {}
        self.terminals = set(terminals)
        self.commands = {rt: 0 for rt in range(32)}
        self.end_counts = dict(end_counts or {})
        self.health = {(rt, bus): HealthEntry() for rt in range(31) for bus in (0, 1)}
        self.health_changes = []
        self.history = {}
        self.current = {}
        self.swap_applied = {}
        self.messages = []
        self.events = []
        self.counters = {"completed": 0, "failed": 0, "skipped": 0, "late": 0, "overrun": 0}
        self.reference = None
        self.reference_slack = 0
        self.holds = []
        self.d_always_reference = d_always_reference

    # helpers

    def behaviour(self, rt):
        return self.behaviours.get(rt, Behaviour())

    def log(self, code, index, bus, attempt, detail, cause, **options):
        self.events.append(Event(code, index, bus, attempt, detail, cause, **options))

    def release(self):
        if self.reference is None:
            return 0
        return self.reference + self.settings.gap

    def demoted(self, rt, bus):
        return rt < 31 and self.health[(rt, bus)].demoted

    def thresholds(self, cause):
        demote_n, restore_m = self.settings.demote_n, self.settings.restore_m
        for time, new_demote, new_restore in self.health_changes:
            if time <= cause:
                demote_n, restore_m = new_demote, new_restore
        return demote_n, restore_m

    # health

    def health_event(self, rt, bus, good, cause):
        if rt >= 31:
            return
        entry = self.health[(rt, bus)]
        self.history.setdefault((rt, bus), [replace(entry)])
        demote_n, restore_m = self.thresholds(cause)
        if good:
            entry.consecutive = 0
            entry.good_streak = min(255, entry.good_streak + 1)
            entry.last_good_cause = cause
            if entry.demoted and entry.good_streak >= restore_m:
                entry.demoted = False
                entry.good_streak = 0
                self.log(REGS.EV_RESTORED, 0, bus, 0, rt | bus << 8, cause,
                         check_index=False, check_attempt=False)
        else:
            entry.failures = min(0xFFFF, entry.failures + 1)
            entry.consecutive = min(255, entry.consecutive + 1)
            entry.good_streak = 0
            if not entry.demoted and demote_n and entry.consecutive >= demote_n:
                entry.demoted = True
                self.log(REGS.EV_DEMOTED, 0, bus, 0, rt | bus << 8, cause,
                         check_index=False, check_attempt=False)
        self.history[(rt, bus)].append(replace(entry))

    def host_restore(self, rt, bus, cause):
        entry = self.health[(rt, bus)]
        if entry.demoted:
            self.log(REGS.EV_RESTORED, 0, bus, 0, rt | bus << 8, cause, check_index=False, check_attempt=False)
        self.history.setdefault((rt, bus), [replace(entry)])
        entry.failures = entry.consecutive = entry.good_streak = 0
        entry.demoted = False
        self.history[(rt, bus)].append(replace(entry))

    # one response window

    def reply_for(self, rt, bus):
        if rt not in self.terminals:
            return None
        reply = self.behaviour(rt).reply(bus, self.commands[rt])
        self.commands[rt] += 1
        return reply

    def window(self, index, attempt_number, bus, rt, reply, returned, p, cmd, silent=False, unexpected=None):
        """Judge the words an RT sends after mid-parity (or P2) p."""
        s = self.settings
        d = p + s.timeout
        # the last word before the window ends 32 clocks after p, later than D when TIMEOUT is below 32
        result = Window(reference=max(d, p + PARITY_TO_END))
        response = None
        if reply is not None:
            response = build_response(rt, reply, bus, returned, [0] * max(1, returned), cmd)
        if response is None:
            result.outcome = OK if silent else NO_RESPONSE
            result.faulty = not silent
            return result, None
        mid = p + reply.response_time
        end = response_end(mid, response)
        first_sync, first_word, _ = response.words[0]
        if response.junk:
            # the broken status sync is no sync, but a data word behind it starts a response
            if len(response.words) < 2:
                result.outcome = OK if silent else NO_RESPONSE
                result.faulty = not silent
                return result, response
            mid += WORD
            first_sync, first_word, _ = response.words[1]
            if mid > d:
                # the RT's data word values are not modelled here, so only the sync type is compared
                result.late_event = (first_sync << 16, mid, 1 << 16)
                result.outcome = OK if silent else NO_RESPONSE
                result.faulty = not silent
                result.late_onset = mid - SYNC_HALF
                result.late_end = end
                return result, response
            result.heard = True
            result.reference = end if not self.d_always_reference else max(d, end)
            result.last_mid = mid + WORD * (len(response.words) - 2)
            result.outcome = FORMAT
            result.faulty = not silent
            return result, response
        if response.bus != bus:
            self.log(REGS.EV_WRONG_BUS, index, bus, attempt_number, first_word | first_sync << 16, mid,
                     check_bus=False)
            result.outcome = OK if silent else NO_RESPONSE
            result.faulty = not silent
            result.reference = max(result.reference, end)
            result.late_onset = mid - SYNC_HALF
            result.late_end = end
            return result, response
        if mid > d:
            result.late_event = (first_word | first_sync << 16, mid)
            result.outcome = OK if silent else NO_RESPONSE
            result.faulty = not silent
            result.late_onset = mid - SYNC_HALF
            result.late_end = end
            return result, response
        result.heard = True
        result.reference = end if not self.d_always_reference else max(d, end)
        result.last_mid = mid + WORD * (len(response.words) - 1)
        if silent:
            result.outcome = FORMAT
            return result, response
        corrupt = [k for k, w in enumerate(response.words) if w[2]]
        if unexpected is not None and 0 not in corrupt and first_sync == 1 and first_word >> 11 == unexpected:
            self.log(REGS.EV_UNEXPECTED, index, bus, attempt_number, first_word, mid, check_bus=False)
            result.outcome = NO_RESPONSE
            result.faulty = True
            result.heard = False
            return result, response
        status_ok = 0 not in corrupt and first_sync == 1 and first_word >> 11 == rt
        if not status_ok:
            result.outcome = FORMAT
            result.faulty = True
            result.response_time = None
            return result, response
        result.status = first_word
        result.response_time = reply.response_time
        retained = cmd is not None and cmd.is_mode and cmd.field in (MODE_TRANSMIT_STATUS, MODE_TRANSMIT_LAST_COMMAND)
        data_words = len(response.words) - 1
        if not retained and first_word & (STATUS_MESSAGE_ERROR | STATUS_BUSY):
            result.outcome = MSG_ERROR if first_word & STATUS_MESSAGE_ERROR else BUSY
            if data_words:
                result.outcome = FORMAT
                result.faulty = True
            return result, response
        if reply.response_time < s.resp_min or reply.response_time > s.resp_max:
            result.outcome = FORMAT
            result.faulty = True
            return result, response
        if data_words != returned or corrupt or any(w[0] != 0 for w in response.words[1:]):
            result.outcome = FORMAT
            result.faulty = True
            return result, response
        return result, response

    # one attempt

    def attempt(self, message, number, bus, start, slack):
        desc = message.descriptor
        s = self.settings
        kind = desc.kind
        first = desc.first
        p = start + WORD * (desc.sent() - 1) + MID_PARITY
        record = Attempt(number, bus, start, slack, OK, 0, 0, 0, p, p, p + s.timeout)
        if kind == RT_RT:
            second = desc.second
            sender_reply = self.reply_for(second.rt, bus)
            receiver_reply = None if first.broadcast else self.reply_for(first.rt, bus)
            one, sender = self.window(message.index, number, bus, second.rt, sender_reply, desc.words, p, second,
                                      unexpected=first.rt)
            record.response_time = one.response_time if one.heard else 0
            record.status2 = one.status or 0
            record.responses.append(sender)
            unsolicited = receiver_reply is not None and receiver_reply.unsolicited
            if unsolicited and receiver_reply.kind != "mute":
                mid = p + receiver_reply.response_time
                if mid <= p + s.timeout and one.outcome == NO_RESPONSE and not one.heard:
                    self.log(REGS.EV_UNEXPECTED, message.index, bus, number,
                             (first.rt << 11) | receiver_reply.flags, mid, check_bus=False)
                    record.status1 = None
                    record.response_time = None
                    record.outcome = NO_RESPONSE
                    if not desc.broadcast:
                        record.health.append((second.rt, False))
                    end = mid - SYNC_HALF + WORD
                    record.reference = max(p + s.timeout, end)
                    record.d = p + s.timeout
                    return record
            if one.outcome != OK:
                if one.late_event is not None and self.sender_status(desc, sender):
                    self.late_sender(desc, record, one, sender, receiver_reply, bus)
                record.outcome = one.outcome
                if one.faulty and not desc.broadcast:
                    record.health.append((second.rt, False))
                record.reference = one.reference
                record.d = p + s.timeout
                if one.heard and one.last_mid is not None:
                    p2 = one.last_mid + SYNC_TO_PARITY
                    record.reference = max(record.reference, p2 + s.timeout)
                    record.status1 = None
                self.note_late(record, one)
                return record
            p2 = one.last_mid + SYNC_TO_PARITY
            complete = sender is not None and len(sender.words) == desc.words + 1
            reply = receiver_reply if (complete and not unsolicited) else None
            if receiver_reply is not None and receiver_reply.kind == "mute":
                reply = None
            two, receiver = self.window(message.index, number, bus, first.rt, reply, 0, p2, first,
                                        silent=first.broadcast)
            record.responses.append(receiver)
            record.status1 = two.status or 0
            record.outcome = two.outcome
            record.reference = two.reference
            record.d = p2 + s.timeout
            if not first.broadcast:
                if two.outcome == OK:
                    record.health += [(second.rt, True), (first.rt, True)]
                elif two.faulty:
                    record.health.append((first.rt, False))
            self.note_late(record, two)
            return record
        silent = first.broadcast
        reply = None if silent else self.reply_for(first.rt, bus)
        returned = {RT_BC: desc.words, MODE_RT_DATA: 1}.get(kind, 0)
        one, response = self.window(message.index, number, bus, first.rt, reply, returned, p, first, silent=silent)
        record.responses.append(response)
        record.outcome = one.outcome
        record.status1 = one.status or 0
        record.response_time = one.response_time if one.heard else 0
        record.reference = one.reference
        if not silent:
            if one.outcome == OK:
                record.health.append((first.rt, True))
            elif one.faulty:
                record.health.append((first.rt, False))
        self.note_late(record, one)
        return record

    @staticmethod
    def sender_status(desc, sender):
        """The first word heard is a valid status from the transmitting RT."""
        if sender is None or sender.junk or not sender.words:
            return False
        sync, status, corruption = sender.words[0]
        return sync == 1 and corruption is None and status >> 11 == desc.second.rt

    def late_sender(self, desc, record, window, sender, receiver_reply, bus):
        """A transmitting RT's status past D is followed by the receiving RT's
        window from its own P2. The start is held until that window's D, or
        until the receiving RT's status heard in it has ended."""
        s = self.settings
        last_mid = window.late_event[1] + WORD * (len(sender.words) - 1)
        p2 = last_mid + SYNC_TO_PARITY
        d = p2 + s.timeout
        if not self.receiver_answers(desc, sender, receiver_reply):
            window.late_end = max(window.late_end, d)
            return
        detail, mid, end = self.receiver_status(desc, receiver_reply, bus, p2)
        record.extra_late = (detail, mid)
        if mid <= d:
            window.late_end = max(window.late_end, end)
            return
        window.late_end = max(window.late_end, d)
        record.extra_hold = (mid - SYNC_HALF, end)

    @staticmethod
    def receiver_status(desc, reply, bus, p2):
        """The receiving RT's status after P2: its word and sync, S and end."""
        response = build_response(desc.first.rt, reply, bus, 0, [], desc.first)
        sync, word, _ = response.words[0]
        mid = p2 + reply.response_time
        return word | sync << 16, mid, response_end(mid, response)

    @staticmethod
    def receiver_answers(desc, sender, receiver_reply):
        """The receiving RT answers only after a whole, valid reply of the sender."""
        if desc.broadcast or receiver_reply is None or receiver_reply.unsolicited or sender is None:
            return False
        if receiver_reply.kind == "mute":
            return False
        words = sender.words
        status_sync, status, _ = words[0]
        return (len(words) == desc.words + 1 and not any(w[2] for w in words) and status_sync == 1
                and status >> 11 == desc.second.rt and not status & (STATUS_BUSY | STATUS_MESSAGE_ERROR)
                and not sender.junk)

    def note_late(self, record, window):
        record.late_onset = window.late_onset
        record.late_end = window.late_end
        record.late_event = window.late_event

    def widen(self, mark, early):
        """Events decided anywhere inside an attempt may be recorded before its
        last activity ends."""
        for event in self.events[mark:]:
            event.early = max(event.early, early)

    # next start

    def next_start(self, earliest, hold=None):
        """Start cycle and slack for a start allowed from `earliest` on. Every
        response (onset, end) that the model carries, and `hold`, one more
        response or a list of them, can hold it."""
        extra = [hold] if isinstance(hold, tuple) else list(hold or [])
        holds = [(onset, end) for onset, end in self.holds + extra if onset is not None]
        start = max(earliest, self.release())
        slack = 1 + self.reference_slack

        # one hold can move the start into the next one
        moved = True
        while moved:
            moved = False
            for onset, end in holds:
                if onset <= start - INPUT_LATENCY and end > start:
                    start = end + self.settings.gap
                    moved = True

        for onset, end in holds:
            if start - INPUT_LATENCY < onset < start and end > start:
                slack = max(slack, end + self.settings.gap - start + 1)
        return start, slack

    # a whole message

    def choose_bus(self, desc):
        preferred = desc.preferred_bus
        if desc.forced_bus:
            return preferred
        rts = [desc.first.rt] + ([desc.second.rt] if desc.rt_rt else [])
        if any(self.demoted(rt, preferred) for rt in rts) and not any(self.demoted(rt, 1 - preferred) for rt in rts):
            return 1 - preferred
        return preferred

    def next_bus(self, desc, policy, previous, number):
        if desc.forced_bus:
            return desc.preferred_bus
        if policy.alternate_first or number >= 2:
            return 1 - previous
        return previous

    def accept_buffers(self, message):
        desc = message.descriptor
        index = message.index
        if not desc.ping_pong:
            message.buffer = desc.buffer0
            return
        current = self.current.setdefault(index, 0)
        applied = self.swap_applied.setdefault(index, 0)
        if desc.kind in TRANSMITS and int(desc.swap_toggle) != applied:
            current ^= 1
            applied = int(desc.swap_toggle)
            self.current[index] = current
            self.swap_applied[index] = applied
        buffers = (desc.buffer0, desc.buffer1)
        message.buffer = buffers[current] if desc.kind in TRANSMITS else buffers[1 - current]

    def finish(self, message, outcome, cause):
        desc = message.descriptor
        index = message.index
        message.outcome = outcome
        message.end = cause
        if message.attempts:
            last = message.attempts[-1]
            message.bus = last.bus
            message.status1 = last.status1
            message.status2 = last.status2 if desc.rt_rt else None
            message.response_time = last.response_time
        else:
            message.bus = desc.preferred_bus
            message.status1 = 0
            message.status2 = None
            message.response_time = 0
        if desc.ping_pong:
            if outcome == OK and desc.kind in RECEIVES:
                self.current[index] = self.current.get(index, 0) ^ 1
            message.current_buffer = self.current.get(index, 0)
            message.swap_applied = self.swap_applied.get(index, 0)
        if index in self.end_counts:
            self.end_counts[index] = (self.end_counts[index] + 1) & 0xFF
            message.end_count = self.end_counts[index]
        attempts = len(message.attempts)
        status1 = message.status1 if message.status1 is not None else 0
        detail = outcome | min(attempts, 15) << 4 | status1 << 16
        mask = 0xFF if message.status1 is None else 0xFFFFFFFF
        if outcome == OK:
            self.counters["completed"] += 1
            if desc.log_success:
                self.log(REGS.EV_END_COMPLETED, index, message.bus, 0, detail, cause,
                         check_attempt=False, detail_mask=mask)
        elif outcome == SKIPPED:
            self.counters["skipped"] += 1
            self.log(REGS.EV_END_SKIPPED, index, message.bus, 0, detail, cause,
                     check_attempt=False, check_bus=False, detail_mask=mask)
        else:
            self.counters["failed"] += 1
            self.log(REGS.EV_END_FAILED, index, message.bus, 0, detail, cause,
                     check_attempt=False, detail_mask=mask)
        self.messages.append(message)

    def run(self, message, earliest, hold=None):
        """Run an accepted message from `earliest`; returns the message."""
        desc = message.descriptor
        s = self.settings
        policy = s.policies[desc.policy]
        if desc.error():
            message.bus = desc.preferred_bus
            self.finish(message, DESC_ERROR, earliest)
            self.events[-1].early = 4 * self.settings.minor_period
            return message
        self.accept_buffers(message)
        bus = self.choose_bus(desc)
        start, slack = self.next_start(earliest, hold)
        if message.scheduled and message.target is not None and not message.out_of_order:
            message.lateness = start - message.target
            if message.lateness > 1:
                message.late_slack = slack
                self.counters["late"] += 1
                self.log(REGS.EV_LATE_START, message.index, desc.preferred_bus, 0, message.lateness, start,
                         check_attempt=False, detail_slack=slack)
        number = 0
        while True:
            record = self.attempt(message, number, bus, start, slack)
            message.attempts.append(record)
            self.reference = record.reference
            self.reference_slack = 0
            cause = record.reference
            mark = len(self.events)
            for rt, good in record.health:
                self.health_event(rt, bus, good, cause)
            self.widen(mark, cause - record.start)
            if record.outcome == OK or not policy.triggers(record.outcome) or number >= policy.retries:
                self.holds += record.holds
                if record.late_event is not None:
                    self.late_response(message, record, None, None, None)
                mark = len(self.events)
                self.finish(message, record.outcome, cause)
                self.widen(mark, cause - record.start)
                return message
            self.log(REGS.EV_ATTEMPT_FAILED, message.index, bus, number, record.outcome, cause,
                     early=cause - record.start)
            number += 1
            bus = self.next_bus(desc, policy, bus, number)
            candidate, _ = self.next_start(record.reference, hold)
            self.holds += record.holds
            start, slack = self.next_start(record.reference, hold)
            if record.late_event is not None:
                self.late_response(message, record, candidate, bus, number)

    def late_response(self, message, record, candidate, bus, number):
        """A status after D is a late response when no attempt is open, and
        words on the other bus of the next attempt once that has started."""
        detail, mid = record.late_event[:2]
        mask = record.late_event[2] if len(record.late_event) > 2 else 0xFFFFFFFF
        onset = record.late_onset
        held = candidate is None or onset <= candidate - INPUT_LATENCY
        if record.extra_late is not None:
            extra_detail, extra_mid = record.extra_late
            self.log(REGS.EV_LATE_RESPONSE, message.index, record.bus, record.number, extra_detail, extra_mid,
                     check_index=False, check_attempt=False, optional=not held)
        late = dict(check_index=False, check_attempt=False, detail_mask=mask)
        wrong = dict(check_bus=False, detail_mask=mask)
        if held:
            self.log(REGS.EV_LATE_RESPONSE, message.index, record.bus, record.number, detail, mid, **late)
        elif onset >= candidate:
            if bus != record.bus:
                self.log(REGS.EV_WRONG_BUS, message.index, bus, number, detail, mid, **wrong)
        else:
            self.log(REGS.EV_LATE_RESPONSE, message.index, record.bus, record.number, detail, mid, optional=True,
                     **late)
            self.log(REGS.EV_WRONG_BUS, message.index, bus, number, detail, mid, optional=True, **wrong)

    def skip(self, index, cause, scheduled=True, frame=None, target=None):
        message = Message(index, self.descriptors[index], scheduled, frame=frame, target=target)
        self.finish(message, SKIPPED, cause)
        return message

    # frames

    def run_frames(self, lists, ticks, frames=None, enable=0, until=None):
        """Scheduled operation. lists[i] holds (descriptor, offset) for minor
        frame i; ticks are the T0 cycles from the first tick at or after
        enable and START_TIME on. The last frame given runs to its end."""
        s = self.settings
        ticks = list(ticks)
        count = len(ticks) if frames is None else frames
        pending = []
        for frame in range(count):
            t0 = ticks[frame]
            next_tick = ticks[frame + 1] if frame + 1 < len(ticks) else None
            minor = frame % s.minor_count
            overrun = False
            if self.messages and self.messages[-1].scheduled and self.messages[-1].end is not None \
                    and self.messages[-1].frame == frame - 1 and self.messages[-1].end >= t0:
                overrun = True
            if pending:
                overrun = True
            if overrun and frame > 0:
                self.counters["overrun"] += 1
                self.log(REGS.EV_FRAME_OVERRUN, 0, 0, 0, (frame - 1) % s.minor_count, t0,
                         check_index=False, check_bus=False, check_attempt=False, detail_mask=0x3F)
            pending = []
            previous = None
            entries = lists[minor] if minor < len(lists) else []
            for position, (index, offset) in enumerate(entries):
                out_of_order = previous is not None and offset < previous
                previous = offset
                target = t0 + offset
                if out_of_order:
                    self.log(REGS.EV_OUT_OF_ORDER, index, 0, 0, offset, t0, check_bus=False,
                             check_attempt=False)
                earliest = max(t0, self.release()) if out_of_order else target
                start, _ = self.next_start(earliest)
                if next_tick is not None and start >= next_tick:
                    pending = entries[position:]
                    for skipped, _ in pending:
                        self.skip(skipped, next_tick, frame=frame)
                    break
                message = Message(index, self.descriptors[index], True, frame=frame, target=target,
                                  out_of_order=out_of_order)
                self.run(message, earliest)
        return self.messages

    def run_asap(self, indices, earliest):
        """Messages run one after the other as soon as allowed."""
        for index in indices:
            message = Message(index, self.descriptors[index], False)
            self.run(message, earliest)
        return self.messages

    # predicted log entries

    def expected_events(self):
        return sorted(self.events, key=lambda e: e.cause)

