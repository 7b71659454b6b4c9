from collections import Counter
from dataclasses import dataclass, field

from rt import Command
from rt import command as command_word
from rt_buffers import Buffers, Ram
from rt_regs import TABLE_BYTE

BROADCAST = 31
WORD = 1280
MID_SYNC = 96
SYNC_TO_PARITY = 1152
COMMAND_SYNC = 1
DATA_SYNC = 0

# time from S until the decoder hands the word over, and the slack allowed
# for contiguity; neither is a figure of the specification, both only order
# the model's events
DELIVERY = 1200
CONTIGUOUS_SLACK = 16
HOLD_SURE = 30
SYNC_DECISION = 193
WORD_END = WORD - MID_SYNC
QUARTER_BIT = 16
# end of a level after a parity bit, from End, that spares the word its
# bit-count error
HELD_CLEAR = 71
RESPONSE_END = 19
# a status word and 32 data words, from S of the response's first word
RESPONSE_LIMIT = 42272

# outcome codes
OK = 0
ILLEGAL = 1
DATA_ERROR = 2
WORD_COUNT = 3
SUPERSEDED = 4
NO_STATUS = 5
BAD_STATUS = 6
BUSY = 7
SHUTDOWN = 8
FAILSAFE = 9
LATE_REPLY = 10
DISABLED = 11

OUTCOME_NAMES = {OK: "OK", ILLEGAL: "ILLEGAL", DATA_ERROR: "DATA_ERROR", WORD_COUNT: "WORD_COUNT",
                 SUPERSEDED: "SUPERSEDED", NO_STATUS: "NO_STATUS", BAD_STATUS: "BAD_STATUS", BUSY: "BUSY",
                 SHUTDOWN: "SHUTDOWN", FAILSAFE: "FAILSAFE", LATE_REPLY: "LATE_REPLY", DISABLED: "DISABLED"}

SETS_ME = {ILLEGAL, DATA_ERROR, WORD_COUNT, NO_STATUS, BAD_STATUS}
VALID_ENDS = {OK, LATE_REPLY, SHUTDOWN, BUSY}
COUNTER_OF = {OK: 0, BUSY: 0, SHUTDOWN: 0, LATE_REPLY: 0, DATA_ERROR: 1, WORD_COUNT: 1, NO_STATUS: 1,
              BAD_STATUS: 1, ILLEGAL: 2, SUPERSEDED: 3}

# status word bits
ME = 1 << 10
SR = 1 << 8
BCR = 1 << 4
BUSY_BIT = 1 << 3
SSF = 1 << 2
DBCA = 1 << 1
TF = 1 << 0

# identification registers, version 1.0 with the major number in bits 15:8
ID_VALUE = 0x45505254
VERSION_MAJOR = 1
VERSION_MINOR = 0
VERSION_VALUE = VERSION_MAJOR << 8 | VERSION_MINOR

# interrupt causes
IRQ_LOG = 1
IRQ_OVERFLOW = 2
IRQ_FAILSAFE = 4
IRQ_RESET_RT = 8

BROADCAST_MODES = {1, 3, 4, 5, 6, 7, 8, 17, 20, 21}
FORBIDDEN_BROADCAST_MODES = {0, 2, 16, 18, 19}
RETAINED_MODES = {2, 18}


def mode_word(rt, transmit, code, subaddress=0):
    return command_word(rt, transmit, subaddress, code)


class Cmd(Command):
    """A command word with the legality and word-count rules of the terminal."""

    @property
    def table_index(self):
        return int(self.broadcast) << 11 | int(self.transmit) << 10 | self.subaddress << 5 | self.field

    def forbidden(self):
        """A form that the standard forbids, whatever the table holds."""
        if self.is_mode:
            code = self.field
            if code <= 15 and not self.transmit:
                return True
            if code in (16, 18, 19) and not self.transmit:
                return True
            if code in (17, 20, 21) and self.transmit:
                return True
            if self.broadcast and code in FORBIDDEN_BROADCAST_MODES:
                return True
            return False
        return self.broadcast and self.transmit

    def words_in(self):
        """Data words that follow the command from the bus controller."""
        if self.is_mode:
            return 1 if self.field >= 16 and not self.transmit else 0
        return 0 if self.transmit else self.count

    def words_out(self):
        """Data words of a legal reply."""
        if self.is_mode:
            return 1 if self.field >= 16 and self.transmit else 0
        return self.count if self.transmit else 0


@dataclass
class RxWord:
    """A word as the block's decoder delivers it."""
    bus: int
    s: int
    sync: int
    data: int
    valid: bool = True
    source: str = "bc"
    # end of the decoder's response when a held level follows the word
    response_end: int = None

    @property
    def delivery(self):
        return self.s + DELIVERY


@dataclass
class Activity:
    """Line activity on a bus that never forms a sync, from onset to idle."""
    bus: int
    start: int
    end: int
    # end of its first bus level, where that level is longer than a bit
    level_end: int = None

    @property
    def delivery(self):
        return self.start


@dataclass
class Call:
    """A host action that the model takes at a given time among the words."""
    time: int
    action: object

    @property
    def delivery(self):
        return self.time


@dataclass
class Reply:
    """A transmission the block must make."""
    bus: int
    start: int
    words: list
    late: bool = False
    cut: int = None
    p: int = 0
    resp_delay: int = 0
    onset: int = None
    # held by the rest of its own response, so started when that ends
    held: bool = False

    @property
    def end(self):
        return self.start + WORD * len(self.words)


@dataclass
class End:
    outcome: int
    time: int
    tag: int
    command: int
    bus: int
    broadcast: bool
    status: int = 0
    second: int = 0
    data_addr: int = 0
    words: int = 0
    logged: bool = True
    irq: bool = False
    loose: tuple = ()

    def row0(self):
        return (self.tag & ((1 << 48) - 1)) | (self.status & 0xFFFF) << 48

    def row1(self):
        return (self.command | self.second << 16 | (self.data_addr & 0x1FFF) << 32 | (self.words & 0x3F) << 45
                | (self.outcome & 0xF) << 51 | self.bus << 55 | int(self.broadcast) << 56)

    def describe(self):
        return (f"{OUTCOME_NAMES.get(self.outcome, self.outcome)} cmd 0x{self.command:04x} bus {self.bus}"
                f" tag {self.tag} status 0x{self.status:04x} second 0x{self.second:04x}"
                f" data 0x{self.data_addr:04x}/{self.words}")


def unpack_entry(row0, row1):
    return {"tag": row0 & ((1 << 48) - 1), "status": row0 >> 48 & 0xFFFF, "command": row1 & 0xFFFF,
            "second": row1 >> 16 & 0xFFFF, "data_addr": row1 >> 32 & 0x1FFF, "words": row1 >> 45 & 0x3F,
            "outcome": row1 >> 51 & 0xF, "bus": row1 >> 55 & 1, "broadcast": row1 >> 56 & 1,
            "reserved": row1 >> 57}


@dataclass
class Message:
    cmd: Cmd
    bus: int
    tag: int
    legal: bool
    busy: bool
    resp_delay: int
    rtrt_timeout: int
    phase: str = "rx"
    expected: int = 0
    received: list = field(default_factory=list)
    next_s: int = 0
    p: int = 0
    q: int = 0
    second: int = 0
    transfer: object = None
    reply: Reply = None
    shutdown: bool = False
    no_reply_end: int = 0
    mode_data: int = 0
    status: int = 0
    late: bool = False
    onset: int = None
    hold_end: int = None
    saved_me_bcr: tuple = (False, False)
    saved_last_command: tuple = (0, False)


class RtModel:
    """Transaction model of the remote terminal, fed with the words its
    decoders deliver and the host's register writes."""

    def __init__(self):
        self.ram = Ram()
        self.buffers = Buffers(self.ram)
        self.cover = Counter()
        self.reset()

    def reset(self):
        self.enable = False
        self.broadcast_enable = False
        self.dbc_accept = False
        self.address = 0
        self.address_valid = False
        self.status_bits = 0
        self.resp_delay = 384
        self.rtrt_timeout = 3648
        self.vector = 0
        self.bit_word = 0
        self.log_base = 0x3C00
        self.log_size = 4
        self.log_wr = 0
        self.log_rd = 0
        self.log_overflow = 0
        self.irq_status = 0
        self.irq_mask = 0
        self.counters = [0, 0, 0, 0]
        self.me = False
        self.bcr = False
        self.shutdown = [False, False]
        self.tf_inhibit = False
        self.last_command = 0
        self.last_command_valid = False
        self.last_status = 0
        self.selected_word = 0
        self.sync_data = 0
        self.sync_tag = 0
        self.sync_pulses = []
        self.buffers.reset()
        self.msg = None
        self.pending = []
        self.failsafe = None
        self.replies = []
        self.ends = []
        self.entries = []

    # host side

    def set_ctrl(self, value, straps=None, time=None):
        enable = bool(value & 1)
        if enable and not self.enable and straps is not None:
            self.address = straps
            self.address_valid = True
        if not enable and self.msg is not None:
            self.finish(DISABLED, time or self.msg.tag, cut=time)
        self.enable = enable
        self.broadcast_enable = bool(value & 2)
        self.dbc_accept = bool(value & 4)

    def set_status_bits(self, value):
        self.status_bits = value & 0xF

    def set_log(self, base=None, size=None):
        if base is not None:
            self.log_base = base & 0x3FF0
        if size is not None:
            self.log_size = size
        self.log_wr = 0
        self.log_rd = 0

    def clear_counters(self):
        self.counters = [0, 0, 0, 0]
        self.log_overflow = 0

    def table_bit(self, index):
        byte = TABLE_BYTE + index // 8
        word = self.ram.word(byte // 2)
        return bool(word >> (8 * (byte & 1) + index % 8) & 1)

    def status_word(self, dbca=False):
        bits = self.status_bits
        word = self.address << 11
        word |= ME if self.me else 0
        word |= SR if bits & 8 else 0
        word |= BCR if self.bcr else 0
        word |= BUSY_BIT if bits & 4 else 0
        word |= SSF if bits & 2 else 0
        word |= DBCA if dbca else 0
        word |= TF if bits & 1 and not self.tf_inhibit else 0
        return word

    def irq(self):
        return bool(self.irq_status & self.irq_mask)

    # bus side

    def for_me(self, word):
        if not (word.valid and word.sync == COMMAND_SYNC and self.enable):
            return False
        rt = word.data >> 11
        return rt == self.address or (rt == BROADCAST and self.broadcast_enable)

    def run(self, events, until=1 << 62):
        """Feed one batch of decoder words, line activity and host actions,
        in time order, and run on to `until`."""
        self.pending = sorted(events, key=lambda e: e.delivery)
        self.mark_followed_words(self.pending)
        while self.pending:
            event = self.pending[0]
            self.advance(event.delivery)
            self.pending.pop(0)
            if isinstance(event, Activity):
                self.activity(event)
            elif isinstance(event, Call):
                event.action()
            else:
                self.word(event)
        self.advance(until)

    @staticmethod
    def mark_followed_words(events):
        """A word whose line is not quiet for a quarter bit after its parity
        bit, and whose activity forms no sync, has a bit-count error, unless
        that activity holds its first bus level until End + 71 or later. The
        decoder then takes the level for the rest of the word's response,
        which ends when the line goes idle or at the length limit from the
        response's first S."""
        words = [event for event in events if isinstance(event, RxWord)]
        for word in words:
            if not word.valid:
                continue
            end = word.s + WORD_END
            for other in events:
                if not (isinstance(other, Activity) and other.bus == word.bus
                        and end <= other.start < end + QUARTER_BIT):
                    continue
                if other.level_end is None or other.level_end < end + HELD_CLEAR:
                    word.valid = False
                    continue
                first = word
                while True:
                    before = [earlier for earlier in words if earlier.bus == word.bus
                              and abs(earlier.s - (first.s - WORD)) <= CONTIGUOUS_SLACK]
                    if not before:
                        break
                    first = before[0]
                word.response_end = min(other.end + RESPONSE_END, first.s + RESPONSE_LIMIT)

    def sync_before(self, msg, time):
        """A word still to be delivered on the message's bus that ends it
        before `time`: any sync before the reply start, or for a broadcast
        only a word contiguous with its last one."""
        return any(isinstance(e, RxWord) and e.bus == msg.bus and e.s - MID_SYNC < time
                   and self.extra_word(msg, e) for e in self.pending)

    def status_pending(self, msg):
        """A word still to be delivered on the message's bus whose S is at
        or before Q; without one, the message ends at Q."""
        return any(isinstance(e, RxWord) and e.bus == msg.bus and e.s <= msg.q for e in self.pending)

    def extra_word(self, msg, word):
        if not msg.cmd.broadcast:
            return True
        return abs(word.s - (msg.p - SYNC_TO_PARITY + WORD)) <= CONTIGUOUS_SLACK

    def advance(self, time):
        msg = self.msg
        while msg is not None and msg is self.msg:
            if msg.phase == "rx" and time > msg.next_s + DELIVERY + CONTIGUOUS_SLACK:
                self.finish(WORD_COUNT, msg.next_s - MID_SYNC)
            elif msg.phase == "status" and time > msg.q and not self.status_pending(msg):
                self.finish(NO_STATUS, msg.q)
            elif (msg.phase == "wait" and time >= self.reply_start(msg)
                  and not self.sync_before(msg, self.reply_start(msg))):
                self.start_reply(msg)
            elif msg.phase == "tx" and self.failsafe and msg.reply.end - msg.reply.start > self.failsafe \
                    and time >= msg.reply.start + self.failsafe:
                trip = msg.reply.start + self.failsafe
                self.irq_status |= IRQ_FAILSAFE
                self.finish(FAILSAFE, trip, cut=trip)
            elif msg.phase == "tx" and time >= msg.reply.end:
                self.finish(self.valid_outcome(msg), msg.reply.end)
            elif msg.phase == "silent" and time >= msg.no_reply_end:
                self.finish(self.valid_outcome(msg), msg.no_reply_end)
            else:
                break

    def reply_start(self, msg):
        start = msg.p + msg.resp_delay - MID_SYNC
        return start if msg.hold_end is None else max(start, msg.hold_end)

    def activity(self, event):
        # the decoder may decide that activity forms no sync well before one
        # sync decision time, so a reply is only expected late when the onset
        # comes within HOLD_SURE clocks of its start, or when the activity is
        # still on the line then, because no reply starts on an active line
        msg = self.msg
        if msg is None or event.bus != msg.bus or msg.phase != "wait":
            return
        start = self.reply_start(msg)
        if msg.p <= event.start < start and (event.start >= start - HOLD_SURE or event.end > start):
            msg.late = True
            msg.onset = event.start

    def word(self, word):
        msg = self.msg
        mine = self.for_me(word)
        if msg is not None and word.bus != msg.bus:
            if mine:
                phase = msg.phase
                if phase == "tx":
                    phase = "tx_status" if word.delivery < msg.reply.start + WORD else "tx_data"
                self.cover[f"supersede.{phase}"] += 1
                self.finish(SUPERSEDED, word.delivery, cut=word.delivery)
                self.command(word)
            return
        if msg is not None:
            if msg.phase == "rx":
                if abs(word.s - msg.next_s) > CONTIGUOUS_SLACK:
                    self.finish(WORD_COUNT, msg.next_s - MID_SYNC)
                else:
                    self.data_word(msg, word, mine)
                    return
            elif msg.phase == "status":
                self.status_of_sender(msg, word)
                return
            elif msg.phase == "wait":
                if word.s - MID_SYNC < self.reply_start(msg) and self.extra_word(msg, word):
                    self.finish(WORD_COUNT, word.s)
                else:
                    return
            else:
                return
        if mine:
            self.command(word)

    def data_word(self, msg, word, mine):
        cmd = msg.cmd
        k = len(msg.received)
        other = Cmd(word.data)
        rtrt_second = (word.valid and word.sync == COMMAND_SYNC and other.transmit and not other.is_mode
                       and other.rt not in (self.address, BROADCAST))
        if k == 0 and not msg.second and not cmd.is_mode and not cmd.transmit and rtrt_second:
            self.cover["rtrt.receive_broadcast" if cmd.broadcast else "rtrt.receive"] += 1
            msg.second = word.data
            msg.phase = "status"
            msg.q = word.s + SYNC_TO_PARITY + msg.rtrt_timeout
            return
        if (k == 0 and mine and cmd.broadcast and not cmd.is_mode and not cmd.transmit
                and other.rt == self.address and other.transmit):
            self.drop_for_sender(msg)
            self.cover["rtrt.sender_of_broadcast"] += 1
            self.command(word)
            return
        if mine:
            self.finish(WORD_COUNT, word.delivery)
            self.command(word)
            return
        if not word.valid or word.sync == COMMAND_SYNC:
            self.finish(DATA_ERROR, word.delivery)
            return
        if msg.transfer is not None:
            self.buffers.store(msg.transfer, k, word.data)
        msg.received.append(word.data)
        msg.next_s = word.s + WORD
        if len(msg.received) == msg.expected:
            self.received_all(msg, word)

    def status_of_sender(self, msg, word):
        if word.s > msg.q:
            self.finish(NO_STATUS, msg.q)
            return
        second = Cmd(msg.second)
        good = (word.valid and word.sync == COMMAND_SYNC and word.data >> 11 == second.rt
                and not word.data & (ME | BUSY_BIT))
        if not good:
            self.finish(BAD_STATUS, word.delivery)
            return
        msg.phase = "rx"
        msg.next_s = word.s + WORD

    def drop_for_sender(self, msg):
        """The broadcast receive of an RT-RT in which this RT sends leaves no trace."""
        self.me, self.bcr = msg.saved_me_bcr
        self.last_command, self.last_command_valid = msg.saved_last_command
        self.msg = None

    def command(self, word):
        cmd = Cmd(word.data)
        legal = not cmd.forbidden() and not self.table_bit(cmd.table_index)
        busy = bool(self.status_bits & 4)
        msg = Message(cmd, word.bus, word.s, legal, busy, self.resp_delay, self.rtrt_timeout)
        msg.saved_me_bcr = (self.me, self.bcr)
        msg.saved_last_command = (self.last_command, self.last_command_valid)
        self.msg = msg
        retained = cmd.is_mode and cmd.field in RETAINED_MODES
        if not retained:
            self.last_command = cmd.word
            self.last_command_valid = True
        if not retained or not legal:
            self.me = False
            self.bcr = False
        if cmd.broadcast:
            self.bcr = True
        msg.shutdown = self.shutdown[word.bus]
        form = "broadcast" if cmd.broadcast else "own"
        if cmd.is_mode:
            self.cover[f"mode.{cmd.field}.{'tx' if cmd.transmit else 'rx'}.{form}"] += 1
        else:
            self.cover[f"subaddress.{'tx' if cmd.transmit else 'rx'}.{form}"] += 1
        if not legal:
            self.cover["illegal.forbidden" if cmd.forbidden() else "illegal.table"] += 1
        if legal and not cmd.is_mode and not busy:
            msg.transfer = self.buffers.start(cmd.transmit, cmd.subaddress, cmd.count, word.s)
        msg.expected = cmd.words_in()
        msg.next_s = word.s + WORD
        if cmd.is_mode and cmd.transmit and cmd.field >= 16:
            data = {16: self.vector, 18: msg.saved_last_command[0], 19: self.bit_word}
            msg.mode_data = data.get(cmd.field, 0)
        if msg.expected:
            msg.phase = "rx"
        else:
            self.received_all(msg, word)

    def received_all(self, msg, word):
        msg.p = word.s + SYNC_TO_PARITY
        msg.phase = "wait"
        start = self.reply_start(msg)
        if word.response_end is not None and word.response_end > start:
            msg.hold_end = word.response_end
            msg.late = word.response_end > start + 1

    def reply_words(self, msg):
        cmd = msg.cmd
        dbca = cmd.is_mode and cmd.field == 0 and msg.legal and self.dbc_accept
        if not msg.legal:
            self.me = True
        status = self.status_word(dbca)
        words = [(COMMAND_SYNC, status)]
        if not msg.legal or (msg.busy and not cmd.is_mode):
            return words
        if cmd.is_mode:
            if cmd.transmit and cmd.field >= 16:
                words.append((DATA_SYNC, msg.mode_data))
            return words
        if cmd.transmit:
            for k in range(cmd.count):
                words.append((DATA_SYNC, self.buffers.send(msg.transfer, k)))
        return words

    def start_reply(self, msg):
        start = self.reply_start(msg)
        if msg.cmd.broadcast:
            if not msg.legal:
                self.me = True
            msg.phase = "silent"
            msg.no_reply_end = start
            return
        words = self.reply_words(msg)
        msg.status = words[0][1]
        if msg.shutdown:
            msg.phase = "silent"
            msg.no_reply_end = start + WORD * len(words)
            msg.status = 0
            return
        msg.reply = Reply(msg.bus, start, words, late=msg.late, p=msg.p, resp_delay=msg.resp_delay,
                          onset=msg.onset, held=msg.hold_end is not None)
        self.replies.append(msg.reply)
        self.last_status = msg.status
        msg.phase = "tx"

    def valid_outcome(self, msg):
        if not msg.legal:
            return ILLEGAL
        if msg.shutdown and not msg.cmd.broadcast:
            return SHUTDOWN
        if msg.busy and not msg.cmd.is_mode:
            return BUSY
        if msg.late:
            return LATE_REPLY
        return OK

    def finish(self, outcome, time, cut=None):
        msg = self.msg
        self.msg = None
        cmd = msg.cmd
        # an illegal command is found first, so it names the end
        if not msg.legal and outcome not in (DISABLED, FAILSAFE):
            outcome = ILLEGAL
        if msg.reply is not None and cut is not None and cut < msg.reply.end:
            msg.reply.cut = cut
            sent = max(0, (cut - msg.reply.start) // WORD)
            if sent == 0:
                msg.status = 0
        if outcome in SETS_ME:
            self.me = True
        commit = outcome in (OK, LATE_REPLY) or (outcome == SHUTDOWN and not cmd.transmit)
        end = End(outcome, time, msg.tag, cmd.word, msg.bus, cmd.broadcast, status=msg.status)
        if msg.transfer is not None:
            self.buffers.end(msg.transfer, commit and msg.transfer is not None)
            if cmd.transmit:
                if msg.reply is not None:
                    sent = len(msg.reply.words) - 1
                    if msg.reply.cut is not None:
                        sent = max(0, min(sent, (msg.reply.cut - msg.reply.start) // WORD - 1))
                        end.loose += ("words", "data_addr")
                    msg.transfer.words_done = sent
                else:
                    msg.transfer.words_done = 0
            end.data_addr = msg.transfer.data_addr
            end.words = msg.transfer.words_done
            end.irq = msg.transfer.config.irq
            if outcome in (OK, BUSY) and not msg.transfer.config.log_success:
                end.logged = False
        elif not cmd.is_mode and msg.legal:
            config = self.buffers.config(cmd.transmit, cmd.subaddress)
            end.irq = config.irq
            if outcome in (OK, BUSY) and not config.log_success:
                end.logged = False
        if msg.second:
            end.second = msg.second
        elif cmd.is_mode and cmd.field >= 16 and msg.legal:
            if cmd.transmit:
                end.second = msg.mode_data
            elif msg.received:
                end.second = msg.received[0]
        elif cmd.is_mode and cmd.field >= 16 and msg.received:
            end.second = msg.received[0]
        if msg.reply is not None and msg.reply.cut is not None:
            end.loose += ("status",)
        if outcome in VALID_ENDS and outcome != BUSY and cmd.is_mode and msg.legal:
            self.mode_effect(msg)
        self.ends.append(end)
        self.cover[f"outcome.{OUTCOME_NAMES[outcome]}"] += 1
        counter = COUNTER_OF.get(outcome)
        if counter is not None:
            self.counters[counter] = min(self.counters[counter] + 1, 0xFFFFFFFF)
        if end.logged:
            self.append_log(end)

    def mode_effect(self, msg):
        cmd = msg.cmd
        code = cmd.field
        other = 1 - msg.bus
        if code == 1:
            self.sync_tag = msg.tag
            self.sync_pulses.append(msg.tag)
        elif code == 4:
            self.shutdown[other] = True
        elif code == 5:
            self.shutdown[other] = False
        elif code == 6:
            self.tf_inhibit = True
        elif code == 7:
            self.tf_inhibit = False
        elif code == 8:
            self.me = False
            self.bcr = False
            self.shutdown = [False, False]
            self.tf_inhibit = False
            self.irq_status |= IRQ_RESET_RT
        elif code == 17:
            self.sync_data = msg.received[0]
            self.sync_tag = msg.tag
            self.sync_pulses.append(msg.tag)
        elif code in (20, 21):
            self.selected_word = msg.received[0]

    def append_log(self, end):
        size = 1 << self.log_size
        if (self.log_wr + 1) % size == self.log_rd:
            self.log_overflow = min(self.log_overflow + 1, 0xFFFF)
            self.irq_status |= IRQ_OVERFLOW
            return
        self.entries.append((self.log_wr, end))
        self.log_wr = (self.log_wr + 1) % size
        if end.irq:
            self.irq_status |= IRQ_LOG

    def consume_log(self, index):
        self.log_rd = index % (1 << self.log_size)
