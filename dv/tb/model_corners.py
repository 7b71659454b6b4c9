from bus import SYNC_HALF, SYNC_TO_PARITY, WORD
from model import OK, RT_RT, TX_FAULT, Attempt, Model
from regs import REGS
from scenario import Scenario


class CornerModel(Model):
    """The reference model with a transmitter fail-safe below the register
    minimum, the receiving RT's status inside an RT-RT attempt whose first
    window failed after words were heard, and no health event for any
    broadcast."""

    def __init__(self, *args, failsafe=None, **options):
        super().__init__(*args, **options)
        self.failsafe = failsafe

    def attempt(self, message, number, bus, start, slack):
        desc = message.descriptor
        if self.failsafe is not None and WORD * desc.sent() > self.failsafe:
            return self.tripped(message, number, bus, start, slack)
        record = super().attempt(message, number, bus, start, slack)
        if desc.kind == RT_RT and record.outcome != OK and not desc.broadcast:
            self.receiver_after_failure(desc, record, bus)
        if desc.broadcast:
            record.health = []
        return record

    def tripped(self, message, number, bus, start, slack):
        """The transmitter inhibits itself FAILSAFE clocks after its start; the
        first idle cycle is the trip's gap reference."""
        desc = message.descriptor
        trip = start + self.failsafe
        record = Attempt(number, bus, start, slack, TX_FAULT, 0, 0, 0, trip, trip, trip)
        record.responses.append(None)
        if not desc.broadcast:
            self.reply_for(desc.first.rt, bus)
            record.health.append((desc.first.rt, False))
        self.log(REGS.EV_FAILSAFE_TRIP, message.index, bus, number, 0, trip)
        return record

    def receiver_after_failure(self, desc, record, bus):
        """The attempt stays open through the second window, measured from the
        last word heard, so the receiving RT's status sets the gap reference,
        or holds the next start as a late response past that window's D."""
        sender = record.responses[0] if record.responses else None
        if sender is None or sender.junk or sender.bus != bus or record.late_event is not None:
            return
        first = desc.first
        receiver_reply = self.behaviour(first.rt).reply(bus, self.commands[first.rt] - 1)
        if not self.receiver_answers(desc, sender, receiver_reply):
            return
        last_mid = record.p + sender.reply.response_time + WORD * (len(sender.words) - 1)
        p2 = last_mid + SYNC_TO_PARITY
        detail, mid, end = self.receiver_status(desc, receiver_reply, bus, p2)
        if mid <= p2 + self.settings.timeout:
            record.reference = end
            return
        record.late_event = (detail, mid)
        record.late_onset = mid - SYNC_HALF
        record.late_end = end


class CornerScenario(Scenario):
    """A scenario predicted by the corner model."""

    failsafe = None

    def predict(self, **options):
        end_counts = {index: row >> REGS.RES_END_COUNT_SHIFT & REGS.RES_END_COUNT_MASK
                      for index, row in self.first_rows.items()}
        self.model = CornerModel(self.settings, self.descriptors, self.behaviours, end_counts,
                                 failsafe=self.failsafe, **options)
        self.model.health_changes = list(self.health_changes)
        self.model.run_frames(self.lists, self.ticks, self.frames)
        return self.model
