import copy

from rt_regs import REGS


class Candidates:
    """The two orders of an ENABLE clear and a command delivered close to
    it. The specification ignores a command that meets the clear, but does
    not state when a decoder delivers a word, so near the delivery either
    order may be seen and the host's view must match one of them in full."""

    def __init__(self, bench, time):
        self.bench = bench
        events = bench.events
        bench.events = []
        last = max(event.delivery for event in events)

        self.ignored = copy.deepcopy(bench.model)
        self.ignored.set_ctrl(0, time=time)
        self.ignored.run(events, until=last)

        self.counted = copy.deepcopy(bench.model)
        self.counted.run(events, until=last)
        self.counted.set_ctrl(0, time=time)

    async def choose(self):
        """Make the order that LOG_WR_INDEX shows the bench's model, and
        return whether the command was ignored."""
        bench = self.bench
        index = await bench.read(REGS.RegLogWrIndex)
        ignored = index == self.ignored.log_wr
        bench.checker.expect(ignored or index == self.counted.log_wr,
                             f"LOG_WR_INDEX {index} fits neither order of the clear and the command "
                             f"({self.ignored.log_wr} ignored, {self.counted.log_wr} counted)")
        bench.model = self.ignored if ignored else self.counted
        return ignored
