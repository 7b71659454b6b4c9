from dataclasses import dataclass, field

from bus import SYNC_HALF, WORD
from model import FIT_TIMEOUT, INPUT_LATENCY, NEVER_FITS, SKIPPED, Message, Model
from regs import REGS

# the fit check's least lead from the check to the start
FIT_LEAD = 8

# a start that no gap, target or hold decides comes within this many clocks
# of the moment the block may take the message
ARM_SLACK = 64

# an entry of the current frame is accepted no earlier than this many clocks
# before its start, so a head can run ahead of it until then; an entry of the
# next frame whose offset is below it is accepted as soon as the engine is
# free. While frames run, an end record without bus activity passes the
# engine only while it fits this many clocks ahead of the next fixed start
ACCEPT_LEAD = 64

# places shared by queued entries and flushed entries whose ends have not
# passed the retry engine
SHARED_PLACES = 32

# the most clocks the retry engine may spend closing the message it holds
# before the first owed flushed end, and on each owed end before the next;
# the specification gives no figures, so these are the model's allowances
END_LEAD = 64
END_PASS = 16

# clocks from the first cycle in which a held head no longer fits within
# which the block returns it to the queue; a flush in them may find the head
# accepted or queued
RETURN_SLACK = 32


@dataclass
class Head:
    index: int
    pushed: int
    captured: int = None
    settings: object = None
    ticks: int = 0
    judged: bool = False
    accepted: int = None
    withdrawn: int = None
    behind: list = field(default_factory=list)


class FrameModel(Model):
    """The reference model with the frame scheduler around it: frames started
    by ticks, the aperiodic queue with its fit check, flushes that free the
    queue's places at once, an ENABLE clear and register changes that apply
    from the next capture.

    The engine takes one message at a time. Whenever it is free, a captured
    aperiodic head runs if it fits before the next scheduled start, and the
    next scheduled entry is taken otherwise. Skips and immediate failures pass
    the engine too, so they are recorded after the message it holds.
    """

    def __init__(self, settings, descriptors, behaviours=None, end_counts=None, changes=(), **options):
        super().__init__(settings, descriptors, behaviours, end_counts, **options)
        self.first_end_counts = dict(self.end_counts)
        self.register_settings = self.settings
        self.changes = sorted(((time, new.effective()) for time, new in changes), key=lambda item: item[0])
        self.queue = []
        self.queue_events = []
        self.push_results = []
        self.seen_pushes = {}
        self.flush_results = []
        self.seen_flushes = {}
        self.lengths = []
        self.accepted_heads = []
        self.failed = []
        self.flushed = []
        self.free = 0
        self.arm_slack = 0
        self.gap_slack = 0
        self.observed = None
        self.observed_position = 0
        self.withdrawn = []
        self.unasked = []
        self.frames_running = False
        self.engine_busy = []
        self.claims = []
        self.held_ends = []
        self.accepted_ahead = None
        self.ahead_frame_end = None

    # register snapshots

    def settings_at(self, time):
        current = self.register_settings
        for when, new in self.changes:
            if when <= time:
                current = new
        return current

    def descriptor_at(self, index, time):
        """The configuration row a capture at `time` reads."""
        return self.descriptors[index]

    def duration(self, head):
        descriptor = self.descriptor_at(head.index, head.captured)
        settings = head.settings
        return descriptor.duration(settings, settings.policies[descriptor.policy])

    def run(self, message, earliest, hold=None):
        """Run one message from the snapshot taken at its capture."""
        registers = self.settings
        self.settings = getattr(message, "snapshot", None) or registers
        self.settle_unasked(earliest)
        if hold is None:
            hold = self.hold_at(max(earliest, self.release()))
        try:
            super().run(message, earliest, hold)
        finally:
            self.settings = registers
        self.free = message.end
        accepted = getattr(message, "accepted", None)
        if accepted is not None:
            self.engine_busy.append((accepted, message.end))
            self.claims.append((getattr(message, "claimed", accepted), message.end))
        return message

    def next_start(self, earliest, hold=None):
        start, slack = super().next_start(earliest, hold)
        slack += self.arm_slack if start == earliest else self.gap_slack
        self.arm_slack = 0
        self.gap_slack = 0
        return start, slack

    def anchor(self, starts):
        """Start cycles seen at the pins, in order. An attempt whose seen start
        lies inside its predicted window runs from that start, so that a
        start the model leaves free does not move the ones after it."""
        self.observed = list(starts)
        self.observed_position = 0

    def attempt(self, message, number, bus, start, slack):
        if self.observed is not None and self.observed_position < len(self.observed):
            seen = self.observed[self.observed_position]
            self.observed_position += 1
            if start <= seen <= start + slack:
                record = super().attempt(message, number, bus, seen, 1)
                record.window = (start, slack)
                return record
        return super().attempt(message, number, bus, start, slack)

    # responses that no attempt asked for

    def unasked_response(self, mid, word, bus, words=1):
        """A valid response of `words` words with its first mid-sync at `mid`
        while no attempt is open: logged as late, its end is a gap reference
        and it holds a start while it arrives."""
        onset = mid - SYNC_HALF
        end = onset + WORD * words
        self.unasked.append((onset, end))
        self.log(REGS.EV_LATE_RESPONSE, 0, bus, 0, word | 1 << 16, mid, check_index=False, check_attempt=False)

    def hold_at(self, start):
        for onset, end in self.unasked:
            if onset <= start - INPUT_LATENCY and end > start:
                return onset, end
        return None

    def settle_unasked(self, time):
        for onset, end in self.unasked:
            if end <= time and (self.reference is None or end > self.reference):
                self.reference = end
                self.reference_slack = 0

    # aperiodic queue

    def push(self, time, index, taken=None):
        """An APER_PUSH answered at `time`; `taken` is what the block
        answered, used only where the specification leaves it open."""
        self.queue_events.append((time, "push", index))
        if taken is not None:
            self.seen_pushes[time] = taken

    def flush(self, time, spared=None):
        """A COMMAND.FLUSH answered at `time`; `spared` tells whether the
        block spared the head, used only where the model leaves it open."""
        self.queue_events.append((time, "flush", None))
        if spared is not None:
            self.seen_flushes[time] = spared

    def deliver(self, until):
        """Queue writes up to `until`, in order. A flush ends every entry
        queued before it and frees their places at once, although their ends
        still wait for the engine. A push is refused when the queue is full,
        or when the queued entries and the flushed ones whose ends are still
        owed fill the shared places. A push that the passing of owed ends
        leaves open is recorded as undecided and follows the block."""
        self.queue_events.sort(key=lambda item: item[0])
        while self.queue_events and self.queue_events[0][0] <= until:
            time, kind, index = self.queue_events.pop(0)
            if kind == "push":
                queued = len(self.queue) + self.held_heads(time)
                fewest, most = self.owed(time)
                if queued >= REGS.APER_DEPTH or queued + fewest >= SHARED_PLACES:
                    taken = False
                elif queued + most < SHARED_PLACES:
                    taken = True
                else:
                    taken = None
                self.push_results.append((time, index, taken))
                if taken or (taken is None and self.seen_pushes.get(time)):
                    self.queue.append(Head(index, time))
            else:
                kept = self.queue[:1] if self.queue and self.spares(self.queue[0], time) else []
                for head in self.queue[len(kept):]:
                    message = self.skip(head.index, time, scheduled=False)
                    if kept:
                        kept[0].behind.append((self.held_ends.pop(), len(self.flushed)))
                        self.flushed.append(None)
                    else:
                        self.flushed.append(time)
                    self.leave(head, message)
                self.queue = kept
            self.note_length(time)
            self.capture_head(time)

    def spares(self, head, time):
        """A head that a hold withdrew is accepted from its acceptance until
        the block has returned it to the queue, and a flush meanwhile spares
        it. Near either edge the block's answer is followed."""
        spared = head.accepted is not None and head.accepted <= time <= head.withdrawn + RETURN_SLACK
        if spared and (time <= head.accepted + ARM_SLACK or time >= head.withdrawn):
            self.flush_results.append((time, None))
            return bool(self.seen_flushes.get(time))
        self.flush_results.append((time, spared))
        return spared

    def leave(self, head, message):
        """The flushed ends that waited behind a spared head pass the engine
        one after the other right after the head's own end."""
        for step, (held, position) in enumerate(head.behind, 1):
            held[0].after = (message, step)
            self.flushed[position] = (message, step)
            self.held_ends.append(held)
        head.behind = []

    def note_length(self, time):
        self.lengths.append((time, len(self.queue)))

    def held_heads(self, time):
        """Heads that hold a queue place at `time` outside the queue: accepted
        and not started, or ended by the scheduler with the end record still
        waiting for the engine."""
        waiting = sum(1 for accepted, start in self.accepted_heads if accepted <= time < start)
        return waiting + sum(1 for cause in self.failed if cause <= time < self.passes_engine(cause))

    def queue_length(self, time):
        """Entries queued at `time` as APER_STATUS counts them, with the heads
        that hold a place outside the queue."""
        length = 0
        for when, count in sorted(self.lengths, key=lambda item: item[0]):
            if when <= time:
                length = count
        return length + self.held_heads(time)

    def capture_head(self, time):
        """The head is captured once it reaches the head; while frames run,
        one that can never fit ends at once."""
        while self.queue:
            head = self.queue[0]
            if head.captured is None:
                head.captured = max(time, head.pushed)
                head.settings = self.settings_at(head.captured)
            if not self.frames_running or head.judged:
                return
            head.judged = True
            if self.duration(head) + head.settings.gap > head.settings.minor_period:
                self.queue.pop(0)
                self.note_length(max(time, head.captured))
                self.fail(head.index, NEVER_FITS, max(time, head.captured))
                self.failed.append(max(time, head.captured))
                continue
            return

    # ends that no attempt decides

    def fail(self, index, outcome, cause):
        message = Message(index, self.descriptors[index], False)
        self.finish(message, outcome, cause)
        self.hold_end(message)
        return message

    def skip(self, index, cause, scheduled=True, frame=None, target=None):
        message = super().skip(index, cause, scheduled, frame=frame, target=target)
        self.hold_end(message)
        return message

    def hold_end(self, message):
        """A skip or an immediate failure is decided at `cause` but reaches the
        log through the retry engine, once the message it holds has ended."""
        message.cause = message.end
        self.held_ends.append((message, self.events[-1]))

    def pass_engine(self):
        """Move each held end behind the message that was accepted and not
        ended at its cause, one clock after that message's end so that the
        records keep their order. The end of a message armed ahead is known
        only once the frames are run, so this waits until then."""
        for message, event in self.held_ends:
            after = getattr(message, "after", None)
            if after:
                message.end = event.cause = after[0].end + after[1]
            else:
                passes = self.passes_engine(message.cause)
                message.end = event.cause = passes + (passes != message.cause)
        self.held_ends = []

    def passes_engine(self, cause):
        """When an end decided at `cause` passes the engine, as far as the
        messages run so far tell: after the message that claims the engine
        at `cause`."""
        for claimed, end in self.claims:
            if claimed < cause < end:
                return end
        return cause

    def owed_ends(self):
        """(decided, earliest, latest) of each flushed end in order: when it
        reaches the engine and the window in which it leaves it. The ends
        pass one at a time, each taking at least one clock."""
        times = []
        earliest = latest = None
        for decided in sorted(map(self.decided, self.flushed)):
            earliest = max(decided, earliest if earliest is not None else decided) + 1
            latest = max(decided + END_LEAD, latest if latest is not None else decided) + END_PASS
            times.append((decided, earliest, latest))
        return times

    def decided(self, cause):
        """When a flushed end reaches the engine; one that waits behind a
        spared head is owed until that head has ended."""
        if cause is None:
            return float("inf")
        if isinstance(cause, tuple):
            return cause[0].end + cause[1]
        return self.passes_engine(cause)

    def owed(self, time):
        """The fewest and the most flushed ends still owed at `time`; a push
        while they pass can be answered either way."""
        times = self.owed_ends()
        return sum(earliest > time for _, earliest, _ in times), sum(latest > time for _, _, latest in times)

    def owed_delay(self, now):
        """Clocks by which flushed ends still passing the engine can hold
        back a head offered at `now`."""
        latest = [latest for decided, _, latest in self.owed_ends() if decided <= now]
        return max(0, latest[-1] - now) if latest else 0

    def fits(self, head, now, t0, limit):
        settings = head.settings
        earliest = now - t0 + max(self.release_for(settings) - now, FIT_LEAD)
        return earliest + self.duration(head) + settings.gap <= limit

    def release_for(self, settings):
        if self.reference is None:
            return 0
        return self.reference + settings.gap

    def run_head(self, now, t0=None, bound=None):
        """Run the head from `now`. A head whose start a hold delays until it
        no longer fits is withdrawn to the head of the queue with no end."""
        head = self.queue[0]
        settings = head.settings
        self.settle_unasked(now)
        start = max(now, self.release_for(settings))
        hold = self.hold_at(start)
        if hold is not None and t0 is not None:
            held = hold[1] + settings.gap
            if held - t0 + self.duration(head) + settings.gap > bound:
                self.withdrawn.append((head.index, hold))
                head.accepted = now
                head.withdrawn = max(hold[0], t0 + bound - self.duration(head) - settings.gap - FIT_LEAD + 1)
                self.free = hold[0] + 1
                return None
        self.queue.pop(0)
        self.note_length(now)
        message = Message(head.index, self.descriptor_at(head.index, head.captured), False)
        message.snapshot = settings
        message.accepted = now
        owed = self.owed_delay(now)
        self.arm_slack = ARM_SLACK + owed
        self.gap_slack = (0 if self.frames_running else FIT_LEAD) + (ARM_SLACK + owed if owed else 0)
        self.run(message, now, hold)
        if self.accepted_ahead is not None:
            # the head took the place of the entry accepted ahead, which is
            # accepted again once the engine is free
            self.accepted_ahead = message.end
        self.leave(head, message)
        self.accepted_heads.append((now, message.attempts[0].start if message.attempts else message.end))
        self.capture_head(self.free)
        return message

    def tick_heads(self, tick):
        """A head that has not fitted for MINOR_COUNT ticks ends."""
        if not self.queue or self.queue[0].captured is None or self.queue[0].captured >= tick:
            return
        head = self.queue[0]
        head.ticks += 1
        if head.ticks >= self.settings_at(tick).minor_count:
            self.queue.pop(0)
            self.note_length(tick)
            self.leave(head, self.fail(head.index, FIT_TIMEOUT, tick))
            self.failed.append(tick)
            self.capture_head(tick)

    # frames

    def run_schedule(self, lists, ticks, frames=None, enable=0, stop=None, aperiodic=True, after=None):
        """Scheduled operation from the first of `ticks` on, with the
        aperiodic queue served when `aperiodic` is set. `stop` is the time
        ENABLE is cleared; the queue then runs as soon as it can, up to
        `after`."""
        ticks = list(ticks)
        count = len(ticks) if frames is None else frames
        self.free = enable
        self.walk_time = enable
        self.frames_running = False
        self.deliver(ticks[0] if ticks else enable)
        self.frames_running = True
        self.capture_head(ticks[0] if ticks else enable)
        self.overran = False
        self.last_scheduled = None

        # while frames wait, only a first entry of frame 0 whose offset is
        # below the lead is accepted, and at once
        free = max([enable] + [end for _, end in self.engine_busy])
        first = lists[0][0][1] if lists and lists[0] else None
        early = first is not None and first < ACCEPT_LEAD
        self.accepted_ahead = free if early and ticks and free < ticks[0] else None
        self.ahead_frame_end = None
        self.minor_count = self.settings_at(ticks[0] if ticks else enable).minor_count
        for frame in range(count):
            t0 = ticks[frame]
            if stop is not None and t0 > stop:
                break
            next_tick = ticks[frame + 1] if frame + 1 < len(ticks) else None
            limit = next_tick
            if stop is not None and (next_tick is None or stop < next_tick):
                limit = stop
            self.begin_frame(frame, t0)
            self.run_frame(frame, t0, limit, lists, aperiodic, overrun=limit == next_tick)
            if limit is not None and limit == stop:
                break
        if stop is not None:
            self.deliver(stop)
            self.frames_running = False
            self.run_unscheduled(max(self.free, stop), after, aperiodic)
        self.renumber()
        return self.messages

    def begin_frame(self, frame, t0):
        self.deliver(t0)
        if frame == 0:
            return
        self.tick_heads(t0)
        last = self.last_scheduled
        in_progress = last is not None and last.frame == frame - 1 and last.end >= t0
        if self.overran or in_progress:
            self.counters["overrun"] += 1
            self.log(REGS.EV_FRAME_OVERRUN, 0, 0, 0, (frame - 1) % self.settings_at(t0).minor_count, t0,
                     check_index=False, check_bus=False, check_attempt=False, detail_mask=0x3F)
        self.overran = False

    def run_frame(self, frame, t0, limit, lists, aperiodic, overrun):
        """One minor frame up to `limit`, the next tick or the ENABLE clear;
        entries that have not started by then end as skipped."""
        settings = self.settings_at(t0)
        minor = frame % settings.minor_count
        entries = list(lists[minor]) if minor < len(lists) else []
        position = 0
        previous = None
        while True:
            now = max(self.free, t0)
            if limit is not None and now >= limit:
                break
            self.deliver(now)
            waiting = aperiodic and self.queue and self.queue[0].captured is not None
            if waiting:
                bound = entries[position][1] if position < len(entries) else settings.minor_period
                if self.fits(self.queue[0], now, t0, bound):
                    if self.run_head(now, t0, bound) is not None:
                        continue
                    now = max(self.free, t0)
            if position < len(entries):
                index, offset = entries[position]
                out_of_order = previous is not None and offset < previous
                if aperiodic and not waiting and not out_of_order:
                    # a head pushed before the entry is accepted, or before an
                    # entry accepted ahead of its frame starts, can go first
                    if self.accepted_ahead is not None:
                        until = t0 + offset
                    else:
                        until = self.acceptance(t0, offset, False, now)
                    arrivals = [time for time, kind, _ in self.queue_events
                                if kind == "push" and now < time < until and (limit is None or time < limit)]
                    if arrivals:
                        self.free = min(arrivals)
                        continue
                previous = offset
                if not self.run_entry(frame, t0, limit, index, offset, out_of_order, now):
                    break
                position += 1
                continue
            # the list is done: the next frame's first entry is accepted as
            # soon as the engine is free when its offset is short, and a head
            # that fits before MINOR_PERIOD still takes its place
            following = (frame + 1) % settings.minor_count
            entry = lists[following][0] if following < len(lists) and lists[following] else None
            if entry is not None and entry[1] < ACCEPT_LEAD and self.accepted_ahead is None:
                self.accepted_ahead = now
            self.ahead_frame_end = t0 + settings.minor_period
            if waiting:
                break
            arrivals = [time for time, kind, _ in self.queue_events
                        if kind == "push" and time > now and (limit is None or time < limit)]
            if not aperiodic or not arrivals:
                break
            self.free = min(arrivals)
        if position < len(entries):
            self.accepted_ahead = None
            for index, _ in entries[position:]:
                self.skip(index, limit, frame=frame)
            self.overran = overrun
            self.walk_time = limit

    def run_entry(self, frame, t0, limit, index, offset, out_of_order, now):
        """One scheduled entry, taken when the engine is free; False when it
        would start after `limit` (a start in the cycle of the tick wins)."""
        target = t0 + offset
        descriptor = self.descriptor_at(index, self.walk_time)
        if out_of_order:
            self.log(REGS.EV_OUT_OF_ORDER, index, descriptor.preferred_bus, 0, offset, now, check_attempt=False,
                     early=now - self.walk_time + 4)
        earliest = now if out_of_order else max(target, now)
        message = Message(index, descriptor, True, frame=frame, target=target, out_of_order=out_of_order)
        message.snapshot = self.settings_at(self.walk_time)
        message.accepted = self.acceptance(t0, offset, out_of_order, now)
        registers = self.settings
        self.settings = message.snapshot
        message.claimed = self.claimed(message.accepted, t0, offset, out_of_order, now)
        self.settle_unasked(earliest)
        start, _ = super().next_start(earliest, self.hold_at(max(earliest, self.release())))
        self.settings = registers
        if limit is not None and start > limit:
            return False
        # the entry after this one is captured once this one holds the engine
        self.walk_time = max(message.accepted, message.claimed)
        self.accepted_ahead = None
        if out_of_order:
            self.arm_slack = ARM_SLACK
        self.run(message, earliest)
        self.last_scheduled = message
        return True

    def acceptance(self, t0, offset, out_of_order, now):
        """When the engine takes a scheduled entry: an entry accepted ahead of
        its frame (the next frame's, once the list before it is done, or frame
        0's first while frames wait) when the engine was last free for it, an
        out-of-order entry at once, and any other once the engine is free and
        not before ACCEPT_LEAD ahead of its start."""
        if self.accepted_ahead is not None:
            return self.accepted_ahead
        if out_of_order:
            return now
        return max(now, t0 + offset - ACCEPT_LEAD)

    def claimed(self, accepted, t0, offset, out_of_order, now):
        """From when the entry keeps an end record without bus activity from
        passing the engine. While frames run such a record passes only while
        E + ACCEPT_LEAD <= L, so an entry of the frame blocks it from
        ACCEPT_LEAD + FIT_LEAD before its start, or from the end of the message
        before it when that message's gap release leaves no such room. An
        entry accepted ahead of its tick blocks it from the same lead before
        MINOR_PERIOD of the frame that accepted it, or from its tick when that
        comes first; frame 0's first, accepted while frames wait, at once."""
        if out_of_order or (self.accepted_ahead is not None and self.ahead_frame_end is None):
            return accepted
        lead = ACCEPT_LEAD + FIT_LEAD
        if self.accepted_ahead is not None:
            return max(accepted, min(self.ahead_frame_end - lead, t0))
        target = t0 + offset
        if self.release() + ACCEPT_LEAD > target:
            return min(now, target - lead)
        return target - lead

    def run_unscheduled(self, now, until=None, aperiodic=True):
        """ENABLE clear: queued entries run as soon as they can."""
        self.free = now
        while aperiodic:
            self.deliver(self.free)
            if self.queue:
                self.queue[0].captured = self.queue[0].captured or self.free
                self.queue[0].settings = self.queue[0].settings or self.settings_at(self.free)
                self.run_head(self.free)
                continue
            arrivals = [time for time, kind, _ in self.queue_events
                        if kind == "push" and (until is None or time < until)]
            if not arrivals:
                break
            self.free = max(self.free, min(arrivals))
        self.renumber()
        return self.messages

    def renumber(self):
        """Order the ends by time and count them again per descriptor."""
        self.pass_engine()
        self.messages.sort(key=lambda message: message.end)
        counts = dict(self.first_end_counts)
        for message in self.messages:
            if message.index in counts:
                counts[message.index] = (counts[message.index] + 1) & 0xFF
                message.end_count = counts[message.index]
        self.end_counts = counts

    def ends(self):
        """Predicted ends per descriptor."""
        found = {}
        for message in self.messages:
            found[message.index] = found.get(message.index, 0) + 1
        return found

    def of_outcome(self, outcome):
        return [message for message in self.messages if message.outcome == outcome]

    def skipped(self):
        return self.of_outcome(SKIPPED)
