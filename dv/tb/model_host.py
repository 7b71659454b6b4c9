from dataclasses import dataclass, replace

from model import TRANSMITS
from model_frames import FrameModel


class HostModel(FrameModel):
    """The frame model with configuration rows that the host rewrites over
    time, directly or by commit. A capture reads the row in force at its
    time; the ping-pong swap reads the host's latest swap toggle at
    acceptance, never a captured one."""

    def __init__(self, *args, **options):
        super().__init__(*args, **options)
        self.rows = {}

    def write_row(self, time, index, descriptor):
        """A host write of a whole configuration row, in force from `time`."""
        self.rows.setdefault(index, []).append((time, descriptor))
        self.rows[index].sort(key=lambda item: item[0])

    def descriptor_at(self, index, time):
        current = self.descriptors[index]
        for when, descriptor in self.rows.get(index, []):
            if time is not None and when <= time:
                current = descriptor
        return current

    def accept_buffers(self, message):
        descriptor = message.descriptor
        if descriptor.ping_pong and descriptor.kind in TRANSMITS:
            latest = self.descriptor_at(message.index, getattr(message, "accepted", None))
            if latest.swap_toggle != descriptor.swap_toggle:
                message.descriptor = replace(descriptor, swap_toggle=latest.swap_toggle)
        super().accept_buffers(message)


@dataclass
class Published:
    """One buffer content the host made current by inverting the toggle."""
    version: int
    words: list
    issued: int
    answered: int


def sent_versions(transmissions, published, previous_ends):
    """Check a ping-pong transmit descriptor against what the host published.

    transmissions: (start, data words) in start order; previous_ends: for
    each transmission, the end of the message before it, which bounds its
    acceptance from below. Returns (version or None, problem or None) per
    transmission: the data must be exactly one published buffer, published
    before the start, and no later buffer may have been published whole
    before the previous message ended."""
    outcomes = []
    last = -1
    by_words = {tuple(item.words): item for item in published}
    for (start, words), previous_end in zip(transmissions, previous_ends):
        item = by_words.get(tuple(words))
        if item is None:
            outcomes.append((None, f"transmission at {start} sent {words}, no buffer the host published"))
            continue
        problem = None
        if item.issued > start:
            problem = f"transmission at {start} sent version {item.version}, published only at {item.issued}"
        newer = [other.version for other in published
                 if other.version > item.version and other.answered < previous_end]
        if newer:
            problem = (f"transmission at {start} sent version {item.version} although version {max(newer)} was"
                       f" published before the previous end at {previous_end}")
        if item.version < last:
            problem = f"transmission at {start} went back to version {item.version} after {last}"
        last = max(last, item.version)
        outcomes.append((item.version, problem))
    return outcomes


class LogRing:
    """The event log ring of 2 ^ size_log2 entries, which holds one less."""

    def __init__(self, size_log2):
        self.size = 1 << size_log2

    def replay(self, count, reads=()):
        """Which of `count` appends, in order, the ring keeps when the host
        moves the read index to the given values between them; reads are
        (append position before which it happens, new read index)."""
        kept = []
        dropped = 0
        write = 0
        read = 0
        pending = sorted(reads)
        for position in range(count):
            while pending and pending[0][0] <= position:
                read = pending.pop(0)[1]
            if (write + 1) % self.size == read:
                dropped += 1
                continue
            kept.append(position)
            write = (write + 1) % self.size
        return kept, dropped, write
