from dataclasses import dataclass, field

from rt_buffers import CIRCULAR, PING_PONG, RESERVED, SINGLE, Config
from rt_bus import cmd, data
from rt_model import BROADCAST, BUSY_BIT, DELIVERY, ME, MID_SYNC, SYNC_TO_PARITY, WORD, Cmd

# supersede and host timing keeps this far from any instant at which the
# model's order of events could differ from the block's by the decoder's
# delivery latency (a lone word is handed over 64 clocks early)
GUARD_BEFORE = 110
GUARD_AFTER = 180
EARLY_LONE_WORD = 64

SUBADDRESSES = range(1, 11)
REGION_WORDS = 128
DATA_FIRST = 0x300
HOST_WINDOW = 900


def region(transmit, subaddress):
    return DATA_FIRST + REGION_WORDS * (int(bool(transmit)) * len(SUBADDRESSES) + subaddress - 1)


def random_config(rng, transmit, subaddress, mode=None):
    base = region(transmit, subaddress)
    mode = rng.choice((SINGLE, SINGLE, PING_PONG, PING_PONG, CIRCULAR, CIRCULAR, RESERVED)) if mode is None else mode
    config = Config(mode, irq=rng.random() < 0.3, log_success=rng.random() < 0.7, swap_toggle=rng.random() < 0.5)
    if mode == PING_PONG:
        config.buffer0 = base + rng.randrange(0, 33)
        config.buffer1 = base + 64 + rng.randrange(0, 33)
    elif mode == CIRCULAR:
        config.ring_log2 = rng.randrange(0, 7)
        config.buffer0 = base + rng.randrange(0, 64)
    else:
        config.buffer0 = base + rng.randrange(0, 97)
    return config


@dataclass
class Item:
    """One message of a round, as scheduled on the lines."""
    kind: str
    bus: int
    s: int
    words: list
    end: int = 0
    reply_start: int = None
    reply_end: int = None
    p: int = None
    peer: tuple = None
    supersede: object = None
    deliveries: list = field(default_factory=list)
    clean: bool = True


class Planner:
    """Draws the random traffic of a round and keeps the state that decides
    the length of each message (legality, busy, response delay)."""

    def __init__(self, rng, address, peer, other, model):
        self.rng = rng
        self.address = address
        self.peer = peer
        self.other = other
        self.model = model
        self.table = {}
        self.busy = False
        self.broadcast = True
        self.shutdown_possible = False

    # legality and reply length as the block will see them

    def illegal(self, word):
        command = Cmd(word)
        if command.forbidden():
            return True
        index = command.table_index
        return self.table.get(index, self.model.table_bit(index))

    def reply_words(self, word):
        command = Cmd(word)
        if command.broadcast:
            return 0
        if self.illegal(word) or (self.busy and not command.is_mode):
            return 1
        return 1 + command.words_out()

    # command words

    def mode_command(self, broadcast=False):
        rng = self.rng
        code = rng.randrange(32)
        legal_transmit = not (code in (17, 20, 21) or (22 <= code and rng.random() < 0.5))
        transmit = legal_transmit if rng.random() < 0.8 else not legal_transmit
        rt = BROADCAST if broadcast else self.address
        return cmd(rt, transmit, rng.choice((0, 31)), code)

    def subaddress_command(self, transmit, broadcast=False, count=None):
        rng = self.rng
        count = rng.randrange(1, 33) if count is None else count
        rt = BROADCAST if broadcast else self.address
        return cmd(rt, transmit, rng.choice(SUBADDRESSES), count & 31)

    def table_command(self):
        """A command whose table bit the round has set, when there is one."""
        marked = [index for index, value in self.table.items() if value]
        if not marked:
            return None
        index = self.rng.choice(marked)
        broadcast = index >> 11 & 1
        if broadcast and not self.broadcast:
            return None
        return cmd(BROADCAST if broadcast else self.address, index >> 10 & 1, index >> 5 & 31, index & 31)

    def payload(self, count):
        return [data(self.rng.randrange(0x10000)) for _ in range(count)]

    # one message

    def message(self, s, bus, allow_faults=True):
        rng = self.rng
        kind = rng.choices(("receive", "transmit", "mode", "rtrt_receive", "rtrt_send", "other_rt", "illegal"),
                           (24, 22, 22, 10, 8, 4, 6))[0]
        broadcast = self.broadcast and rng.random() < 0.2
        peer = None
        if kind == "illegal":
            word = self.table_command()
            if word is None:
                kind = "mode"
            else:
                words = [word] + self.payload(Cmd(word.data).words_in())
        if kind == "receive":
            word = self.subaddress_command(False, broadcast)
            words = [word] + self.payload(Cmd(word.data).count)
        elif kind == "transmit":
            words = [self.subaddress_command(True, broadcast and rng.random() < 0.3)]
        elif kind == "mode":
            word = self.mode_command(broadcast)
            words = [word] + self.payload(Cmd(word.data).words_in())
        elif kind == "rtrt_receive":
            first = self.subaddress_command(False, broadcast)
            count = Cmd(first.data).count
            words = [first, cmd(self.peer, 1, rng.choice(SUBADDRESSES), count & 31)]
            peer = self.peer_answer(count)
        elif kind == "rtrt_send":
            second = self.subaddress_command(True)
            count = Cmd(second.data).count
            first_rt = BROADCAST if broadcast else self.other
            words = [cmd(first_rt, 0, rng.choice(SUBADDRESSES), count & 31), second]
        elif kind == "other_rt":
            count = rng.randrange(1, 33)
            words = [cmd(self.other, 0, rng.choice(SUBADDRESSES), count & 31)] + self.payload(count)
        item = Item(kind, bus, s, words, peer=peer)
        if peer is not None:
            delay, values, options = peer
            item.clean = not options and len(values) == Cmd(words[0].data).count and delay < self.model.rtrt_timeout
        if allow_faults and rng.random() < 0.3:
            self.fault(item)
        self.timing(item)
        return item

    def peer_answer(self, count):
        rng = self.rng
        timeout = self.model.rtrt_timeout
        options = {}
        roll = rng.random()
        if roll < 0.06:
            options["fault"] = "silent"
        elif roll < 0.16:
            options["fault"] = rng.choice(("wrong_address", "data_sync", "parity"))
        elif roll < 0.22:
            options["flags"] = rng.choice((BUSY_BIT, ME))
        elif roll < 0.3:
            options["data_faults"] = {rng.randrange(count): rng.choice(({"parity_error": True},
                                                                        {"manchester_bit": rng.randrange(17)}))}
        elif roll < 0.34 and count > 1:
            options["data_faults"] = {rng.randrange(1, count): {"gap": rng.randrange(64, 400)}}
        sent = count
        if rng.random() < 0.08:
            sent = max(0, count + rng.choice((-1, 1)))
        roll = rng.random()
        if roll < 0.1:
            delay = timeout + rng.choice((0, 1))
        elif roll < 0.18:
            delay = timeout + rng.randrange(200, 2000)
        else:
            delay = rng.randrange(256, max(257, timeout - GUARD_AFTER))
        values = [rng.randrange(0x10000) for _ in range(sent)]
        return delay, values, options

    def fault(self, item):
        """A bus fault in the command or the data words."""
        rng = self.rng
        words = item.words
        first = words[0]
        data_words = [k for k in range(1, len(words)) if words[k].sync == 0]
        choice = rng.choice(("command", "data", "data", "few", "many", "gap", "command_sync", "same_bus"))
        if choice == "command":
            fault = rng.choice(("parity", "manchester", "bits" if len(words) == 1 else "parity"))
            if fault == "parity":
                first.parity_error = True
            elif fault == "manchester":
                first.manchester_bit = rng.randrange(17)
            else:
                first.bits = rng.randrange(12, 16)
            item.kind += ".bad_command"
            item.clean = False
            return
        if not data_words or item.kind.startswith("rtrt"):
            return
        k = rng.choice(data_words)
        if choice == "data":
            if rng.random() < 0.5:
                words[k].parity_error = True
            elif k == len(words) - 1 and rng.random() < 0.5:
                words[k].bits = rng.randrange(12, 16)
            else:
                words[k].manchester_bit = rng.randrange(17)
        elif choice == "few":
            del words[rng.randrange(1, len(words)):]
        elif choice == "many":
            words += self.payload(rng.randrange(1, 3))
        elif choice == "gap" and k > 1:
            words[k].gap = rng.randrange(64, 600)
        elif choice == "command_sync":
            word = cmd(self.other if rng.random() < 0.5 else self.peer, rng.random() < 0.5, rng.randrange(32),
                       rng.randrange(32))
            words[k] = word
        elif choice == "same_bus":
            # a command for this RT in place of a data word, or right after the last
            message = self.message(0, item.bus, allow_faults=False)
            if message.kind.startswith("rtrt"):
                return
            if rng.random() < 0.5:
                words[k:] = message.words
            else:
                words += message.words
        item.kind += "." + choice
        item.clean = False

    # times of one message

    def timing(self, item):
        """Word times, P, the reply window, the deliveries on the message's
        bus and the latest end, each from the planner's state."""
        offset = 0
        times = []
        for k, word in enumerate(item.words):
            if k and word.gap:
                offset += word.gap
            times.append(item.s + offset)
            offset += WORD - (16 - word.bits) * 64
        item.deliveries = [t + DELIVERY for t in times]
        last = times[-1]
        end = last + WORD
        first = item.words[0]
        resp = self.model.resp_delay
        if item.peer is not None:
            delay, values, options = item.peer
            p2 = times[1] + SYNC_TO_PARITY
            end = max(end, p2 + self.model.rtrt_timeout + 200)
            if options.get("fault") != "silent":
                peer_s = p2 + delay
                item.deliveries += [peer_s + DELIVERY + WORD * k for k in range(len(values) + 1)]
                last = peer_s + WORD * len(values)
                end = max(end, last + WORD + 200 + sum(v.get("gap", 0) for v in options.get("data_faults", {}).values()))
            item.deliveries.append(p2 + self.model.rtrt_timeout)
        words = 1
        for k, word in enumerate(item.words):
            if word.valid and word.sync == 1 and self.for_me(word.data):
                words = max(words, self.reply_words(word.data))
            elif k == 1 and word.sync == 1 and not item.peer:
                end = max(end, times[1] + SYNC_TO_PARITY + self.model.rtrt_timeout + 200)
        item.p = last + SYNC_TO_PARITY
        item.reply_start = item.p + resp - MID_SYNC
        item.reply_end = item.reply_start + WORD * words
        item.end = max(end, item.reply_end + 500)

    def for_me(self, word):
        rt = word >> 11
        return rt == self.address or (rt == BROADCAST and self.broadcast)

    def clear_of(self, item, t, reply_started=False):
        """No instant of the message lies near t, or near t less the early
        hand-over of a lone word."""
        instants = item.deliveries + [item.p, item.reply_end]
        if not reply_started:
            instants.append(item.reply_start)
        return all(not (x - GUARD_BEFORE <= when <= x + GUARD_AFTER) for x in instants
                   for when in (t, t - EARLY_LONE_WORD))

    def supersede(self, item):
        """A command for this RT on the other bus at a random point of the
        message, a third of them in the first clocks of the reply."""
        rng = self.rng
        other = 1 - item.bus
        broadcast = Cmd(item.words[0].data).broadcast
        for _ in range(20):
            first_clocks = rng.random() < 0.3 and not broadcast
            if first_clocks:
                target = item.reply_start + rng.randrange(70, 200)
            else:
                target = rng.randrange(item.s + DELIVERY + 100, item.reply_end - 50)
            if not self.clear_of(item, target, first_clocks):
                continue
            message = self.message(target - DELIVERY, other, allow_faults=False)
            if message.kind not in ("receive", "transmit", "mode") or not self.for_me(message.words[0].data):
                continue
            item.supersede = message
            item.end = max(item.end, message.end)
            return message
        return None

    def noise(self, item, junk):
        """Line activity that forms no sync: just ahead of the reply (which
        is then late), well ahead of it (on time), or on the idle other bus."""
        rng = self.rng
        roll = rng.random()
        first = Cmd(item.words[0].data)
        plain = (item.kind in ("transmit", "receive", "mode") and not first.broadcast and first.rt == self.address
                 and not self.shutdown_possible)
        # a steady level, so that no leading glitch shorter than the filter moves the onset
        if roll < 0.4 and plain:
            return junk.glitch(item.bus, item.reply_start - rng.randrange(20, 29), rng.randrange(30, 70))
        # kept 100 clocks clear of the command or last data word, which activity right
        # after its parity can spoil (a case of its own in the found tests)
        if roll < 0.6 and plain and item.reply_start - 200 > item.p + 110:
            start = rng.randrange(item.p + 100, item.reply_start - 200)
            return junk.noise(item.bus, start, rng.randrange(10, 60))
        start = rng.randrange(item.s, item.end - 600)
        return junk.noise(1 - item.bus, start, rng.randrange(20, 400))
