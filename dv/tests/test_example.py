import cocotb

from frames import check_run, finish, good_rts, open_scenario, rng_for
from monitors import LogReader
from regs import REGS
from transfers import make_descriptor

MESSAGES = 128
LIST_ENTRIES = 384
MINOR_FRAMES = 64
LOG_ENTRIES_LOG2 = 6
WORDS = (4, 8, 12, 16, 20, 24, 28)
RUN_FRAMES = 5

# the data area, from the end of the minor-frame table to the end of the RAM
DATA_START = REGS.DATA_BASE
RAM_END = 0x4000


def word_counts():
    """128 counts from a set symmetric about 16, so that they average 16."""
    counts = []
    while len(counts) < MESSAGES:
        for words in WORDS:
            counts += [words, 32 - words] if words != 16 else [16, 16]
    return counts[:MESSAGES]


def lay_out(scenario, rng):
    """128 descriptors, half of them ping-pong RT-BC, their buffers from the
    start of the data area, 384 list entries after them and the 64-entry log
    after the lists. Returns the byte addresses of the lists and the log."""
    counts = word_counts()
    rng.shuffle(counts)
    for number, words in enumerate(counts):
        rt = 1 + number % 30
        if number % 2 == 0:
            descriptor = make_descriptor(scenario, rng, "rt_bc", rt, (number >> 1) & 1, words=words,
                                         ping_pong=True)
        elif number % 8 == 7:
            descriptor = make_descriptor(scenario, rng, "rt_rt", rt, 0, words=words, sender=1 + (rt + 7) % 30)
        else:
            descriptor = make_descriptor(scenario, rng, "bc_rt", rt, 1, words=words)
        scenario.add(number, descriptor)
    lists = 8 * scenario.next_row
    log = (lists + 4 * LIST_ENTRIES + 15) & ~15
    assert lists - DATA_START == sum(2 * 2 * w if n % 2 == 0 else 2 * w for n, w in enumerate(counts))
    assert log + 16 * (1 << LOG_ENTRIES_LOG2) <= RAM_END, "the example does not fit the RAM map"
    settings = scenario.settings
    longest = 0
    scenario.lists = [[] for _ in range(MINOR_FRAMES)]
    for number in range(MESSAGES):
        for shift in (0, 21, 42):
            scenario.lists[(number // 2 + shift) % MINOR_FRAMES].append(number)
    for minor, members in enumerate(scenario.lists):
        offset = rng.randrange(0, 4)
        entries = []
        for index in members:
            descriptor = scenario.descriptors[index]
            entries.append((index, offset))
            offset += descriptor.duration(settings, settings.policies[descriptor.policy]) + settings.gap + 200
        scenario.lists[minor] = entries
        longest = max(longest, offset)
    assert sum(len(entries) for entries in scenario.lists) == LIST_ENTRIES
    settings.minor_period = longest + 1000
    return lists, log


async def place_lists(scenario, lists):
    """The schedule lists moved to `lists`, right after the buffers, and the
    minor-frame table pointed at them."""
    byte = lists
    for minor, entries in enumerate(scenario.lists):
        await scenario.host.write_list(byte, entries)
        await scenario.host.write_minor(minor, byte, len(entries))
        byte += 4 * len(entries)


@cocotb.test()
async def example_schedule_of_the_design_review(dut):
    """128 messages averaging 16 words, half of them ping-pong RT-BC, in 384 list entries over 64 minor frames,
    with a 64-entry log, all laid out in the message RAM; the first minor frames run."""
    rng = rng_for(51)
    bench, scenario = await open_scenario(dut, "example_schedule_of_the_design_review",
                                          minor_count=MINOR_FRAMES, gap=160, timeout=900)
    good_rts(scenario, rng, 300, 700)
    lists, log = lay_out(scenario, rng)
    scenario.settings.log_base = log
    scenario.settings.log_size = LOG_ENTRIES_LOG2
    scenario.log = LogReader(scenario.host, log, LOG_ENTRIES_LOG2)
    dut._log.info(f"buffers 0x{DATA_START:04x} to 0x{lists - 1:04x}, lists 0x{lists:04x}, log 0x{log:04x} to"
                  f" 0x{log + (16 << LOG_ENTRIES_LOG2) - 1:04x}, minor frames of"
                  f" {scenario.settings.minor_period} clocks")
    await scenario.load()
    await place_lists(scenario, lists)
    await scenario.begin(RUN_FRAMES)
    await finish(scenario)
    await check_run(scenario)
    scenario.checker.check()
