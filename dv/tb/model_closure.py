from bus import MID_PARITY, WORD
from model import RT_RT, Attempt
from model_corners import CornerModel, CornerScenario
from regs import REGS


class ClosureModel(CornerModel):
    """The corner model with words that a test puts into the silent window
    of a broadcast. silent_words maps a descriptor index to one item per
    attempt, in order: None, or (rt, reply) for a response of that RT."""

    def __init__(self, *args, silent_words=None, silent_response_time=True, **options):
        super().__init__(*args, **options)
        self.silent_words = {index: list(items) for index, items in (silent_words or {}).items()}
        self.silent_response_time = silent_response_time

    def attempt(self, message, number, bus, start, slack):
        desc = message.descriptor
        items = self.silent_words.get(message.index)
        if not desc.broadcast or desc.kind == RT_RT or not items:
            return super().attempt(message, number, bus, start, slack)
        item = items.pop(0)
        if item is None:
            return super().attempt(message, number, bus, start, slack)
        rt, reply = item
        p = start + WORD * (desc.sent() - 1) + MID_PARITY
        record = Attempt(number, bus, start, slack, 0, 0, 0, 0, p, p, p + self.settings.timeout)
        window, response = self.window(message.index, number, bus, rt, reply, 0, p, desc.first, silent=True)
        record.responses.append(response)
        record.outcome = window.outcome
        record.status1 = 0
        # the first word of the only window, valid or not, gives the response time
        record.response_time = reply.response_time if window.heard else 0
        if not self.silent_response_time:
            record.response_time = None
        record.reference = window.reference
        self.note_late(record, window)
        return record


class ClosureScenario(CornerScenario):
    """A scenario predicted by the closure model."""

    silent_words = None
    silent_response_time = True

    def predict(self, **options):
        end_counts = {index: row >> REGS.RES_END_COUNT_SHIFT & REGS.RES_END_COUNT_MASK
                      for index, row in self.first_rows.items()}
        self.model = ClosureModel(self.settings, self.descriptors, self.behaviours, end_counts,
                                  failsafe=self.failsafe, silent_words=self.silent_words,
                                  silent_response_time=self.silent_response_time, **options)
        self.model.health_changes = list(self.health_changes)
        self.model.run_frames(self.lists, self.ticks, self.frames)
        return self.model
