import cocotb

from rt_bench import open_bench
from rt_buffers import SINGLE, Config
from rt_bus import cmd
from rt_model import BUSY_BIT, ME

ADDRESS = 21
PEER = 6
GAP = 3000


def words_of(rng, count):
    return [rng.randrange(0x10000) for _ in range(count)]


async def prepare(bench):
    for subaddress in range(1, 9):
        await bench.descriptor(0, subaddress, Config(SINGLE, log_success=True, buffer0=0x300 + 0x40 * subaddress))
        await bench.write_words(0x300 + 0x40 * subaddress, [0] * 32)
        await bench.descriptor(1, subaddress, Config(SINGLE, log_success=True, buffer0=0x600 + 0x40 * subaddress))
        await bench.write_words(0x600 + 0x40 * subaddress, words_of(bench.random, 32))
        bench.touched |= {(0, subaddress), (1, subaddress)}


def transfer(bench, bus, s, receiver, subaddress, count, delay, fault=None, flags=0, data_faults=None,
             sent=None):
    """A receive command, the transmit command for the peer, and the peer's
    answer with its status S at P2 + delay; returns where the round may go on."""
    rng = bench.random
    bench.send(bench.bc.send(bus, [cmd(receiver, 0, subaddress, count), cmd(PEER, 1, 2, count)], s))
    p2 = s + 1280 + 1152
    values = words_of(rng, count if sent is None else sent)
    bench.send(bench.peer.answer(bus, p2 + delay, PEER, values, flags=flags, fault=fault, data_faults=data_faults))
    return p2 + delay + 1280 * (len(values) + 2) + 768 + GAP


@cocotb.test()
async def rtrt_receive_good(dut):
    """This RT receives RT-RT transfers of 1 to 32 words, own and broadcast,
    on both buses, with the peer answering from 4 to 40 us after P2."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await prepare(bench)
    for first in range(0, 32, 8):
        s = bench.soon()
        for count in range(first + 1, first + 9):
            receiver = 31 if count % 5 == 0 else ADDRESS
            s = transfer(bench, count % 2, s, receiver, 1 + count % 8, count, rng.randrange(256, 2560))
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["OK"] * 8, "good RT-RT")
    for subaddress in range(1, 9):
        await bench.check_words(0x300 + 0x40 * subaddress, 32)
    bench.finish()


SENDER_FAULTS = [
    ("silent", dict(fault="silent"), "NO_STATUS"),
    ("wrong_address", dict(fault="wrong_address"), "BAD_STATUS"),
    ("busy", dict(flags=BUSY_BIT), "BAD_STATUS"),
    ("message_error", dict(flags=ME), "BAD_STATUS"),
    ("data_sync", dict(fault="data_sync"), "BAD_STATUS"),
    ("parity", dict(fault="parity"), "BAD_STATUS"),
    ("data_parity", dict(data_faults={1: {"parity_error": True}}), "DATA_ERROR"),
    ("data_gap", dict(data_faults={2: {"gap": 80}}), "WORD_COUNT"),
    ("short", dict(sent=3), "WORD_COUNT"),
    ("long", dict(sent=5), "WORD_COUNT"),
]


@cocotb.test()
async def rtrt_sender_faults(dut):
    """A transmitting RT that is silent, wrongly addressed, busy, in error,
    of data sync or bad parity, or whose data words are bad, short or long:
    each followed by a status mode code that shows ME."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    for bus in (0, 1):
        for name, options, outcome in SENDER_FAULTS:
            s = bench.soon()
            s = transfer(bench, bus, s, ADDRESS, 3, 4, 500, **options)
            if name == "silent":
                s += 3648
            bench.send(bench.bc.send(bus, [cmd(ADDRESS, 1, 0, 2)], s))
            ends = await bench.check_round()
            bench.expect_outcomes(ends, [outcome, "OK"], f"sender {name} on bus {bus}")
    bench.finish()


@cocotb.test()
async def rtrt_decision_at_q(dut):
    """The peer's status S at Q is taken and at Q + 1 is not, for RTRT_TIMEOUT
    across its range."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    cases = 0
    for timeout in (256, 257, 1000, 3648, 5001, 8191):
        await bench.set_rtrt_timeout(timeout)
        for late in (0, 1):
            s = bench.soon()
            s = transfer(bench, cases % 2, s, ADDRESS, 4, 2, timeout + late)
            ends = await bench.check_round()
            bench.expect_outcomes(ends, ["NO_STATUS" if late else "OK"], f"status at Q + {late}, timeout {timeout}")
            cases += 1
    failures = len(bench.checker.failures)
    dut._log.info(f"RESULT rt-rt decision: {cases} cases at Q and Q + 1 over RTRT_TIMEOUT 256 to 8191, "
                  f"{'exact to one clock' if not failures else f'{failures} mismatches'} (target: exact to one clock)")
    bench.finish()


@cocotb.test()
async def broadcast_rtrt_as_sender(dut):
    """A broadcast receive followed contiguously by a transmit command for
    this RT: the receive leaves no BCR, ME, log entry or count, and the
    transmit is served; a receive to another RT ahead of a transmit to this
    RT is an ordinary transmit."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    for bus in (0, 1):
        s = bench.soon()
        bench.send(bench.bc.send(bus, [cmd(31, 0, 7, 4), cmd(ADDRESS, 1, 2, 4)], s))
        s += 1280 * 7 + 768 + GAP
        bench.send(bench.bc.send(bus, [cmd(ADDRESS, 1, 0, 2)], s))
        s += 1280 * 3 + 768 + GAP
        bench.send(bench.bc.send(bus, [cmd(PEER, 0, 7, 3), cmd(ADDRESS, 1, 3, 3)], s))
        s += 1280 * 6 + 768 + GAP
        bench.send(bench.bc.send(bus, [cmd(ADDRESS, 1, 0, 18)], s))
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["OK"] * 4, f"broadcast RT-RT sender on bus {bus}")
    bench.finish()


@cocotb.test()
async def rtrt_status_of_sender_not_a_command(dut):
    """The receive command followed by a transmit command to this RT's own
    address, to 31, to a mode code or a receive command is no RT-RT: a
    command for this RT supersedes as a word count error, the others are
    data errors."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    for second, outcomes in (((ADDRESS, 1, 2, 4), ["WORD_COUNT", "OK"]), ((31, 1, 2, 4), ["WORD_COUNT", "ILLEGAL"]),
                             ((PEER, 1, 0, 2), ["DATA_ERROR"]), ((PEER, 0, 2, 4), ["DATA_ERROR"])):
        s = bench.soon()
        bench.send(bench.bc.send(0, [cmd(ADDRESS, 0, 5, 4), cmd(*second)], s))
        ends = await bench.check_round()
        bench.expect_outcomes(ends, outcomes, f"second command {second}")
    bench.finish()

