import os

import cocotb

from rt_bench import open_bench
from rt_buffers import SINGLE, Config
from rt_bus import LineWord, data
from rt_model import Cmd, command_word

ADDRESS = 17
SAMPLE = 48


def command_of_index(index, address=ADDRESS):
    """The command word whose table bit is `index`."""
    broadcast = index >> 11 & 1
    transmit = index >> 10 & 1
    return command_word(31 if broadcast else address, transmit, index >> 5 & 31, index & 31)


def message(word, rng):
    """The command and the data words the bus controller sends with it."""
    command = Cmd(word)
    return [LineWord(word, 1)] + [data(rng.randrange(0x10000)) for _ in range(command.words_in())]


async def prepare(bench):
    """Descriptors for every subaddress, each on its own buffer."""
    for transmit in (0, 1):
        for subaddress in range(1, 31):
            base = 0x300 + 0x20 * (transmit * 32 + subaddress)
            await bench.descriptor(transmit, subaddress, Config(SINGLE, buffer0=base))
    await bench.write_words(0x300, [0x0F0F] * 0x800)


async def run_indices(bench, indices, set_bits, per_round=12):
    """Send the command of each table index, with its bit set or not, and
    check the block against the model; the bits are cleared again after."""
    rng = bench.random
    for first in range(0, len(indices), per_round):
        group = indices[first:first + per_round]
        if set_bits:
            for index in group:
                await bench.table_bit(index, True)
        bench.play([(rng.randrange(2), message(command_of_index(index), rng)) for index in group])
        await bench.check_round()
        if set_bits:
            for index in group:
                await bench.table_bit(index, False)
        # a shutdown from mode code 4 would hide the next round's replies
        bench.play([(0, [LineWord(command_word(ADDRESS, 1, 0, 8), 1)])])
        await bench.check_round()


@cocotb.test()
async def forbidden_forms(dut):
    """Every form the standard forbids is illegal with an empty table: mode
    codes 0 to 15 and 16, 18, 19 with T/R clear, 17, 20, 21 with T/R set, a
    broadcast transmit to a subaddress and broadcasts of 0, 2, 16, 18, 19."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    forms = [code for code in range(16)] + [16, 18, 19]
    indices = [0 << 10 | sa << 5 | code for code in forms for sa in (0, 31)]
    indices += [1 << 10 | sa << 5 | code for code in (17, 20, 21) for sa in (0, 31)]
    indices += [1 << 11 | 1 << 10 | sa << 5 | wc for sa, wc in ((1, 1), (15, 0), (30, 7))]
    indices += [1 << 11 | 1 << 10 | code for code in (0, 2, 16, 18, 19)]
    for index in indices:
        bench.checker.expect(Cmd(command_of_index(index)).forbidden(), f"model: index 0x{index:03x} not forbidden")
    bench.random.shuffle(indices)
    await run_indices(bench, indices, set_bits=False)
    bench.finish()


@cocotb.test()
async def table_sample_and_every_mode_code(dut):
    """A random sample of table bits and the bits of every mode code, own
    and broadcast, set a dozen at a time with their commands sent."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    rng = bench.random
    mode_indices = [b << 11 | t << 10 | sa << 5 | code for b in (0, 1) for t in (0, 1) for sa in (0, 31)
                    for code in range(32) if sa == 0 or code % 4 == 0]
    sample = rng.sample(range(4096), SAMPLE)
    indices = sorted(set(mode_indices + sample), key=lambda _: rng.random())
    await run_indices(bench, indices, set_bits=True)
    bench.finish()


@cocotb.test()
async def table_write_applies_to_next_command(dut):
    """A table write answered before a command's word ends applies to it;
    the bit then reads back and a clear makes the command legal again."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    index = 0 << 10 | 3 << 5 | 4
    for value in (True, False, True, False):
        await bench.table_bit(index, value)
        s = bench.soon(200)
        words = message(command_of_index(index), bench.random)
        bench.send(bench.bc.send(0, words, s))
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["ILLEGAL" if value else "OK"], f"table bit {value}")
    bench.finish()


SWEEP = os.environ.get("RT_SWEEP")

if SWEEP:
    PART, PARTS = (int(value) for value in SWEEP.split("/"))

    @cocotb.test()
    async def every_table_bit(dut):
        """Every table bit of one share of the 4,096, each set with its
        command sent."""
        bench = await open_bench(dut, ADDRESS)
        await prepare(bench)
        await run_indices(bench, list(range(PART, 4096, PARTS)), set_bits=True, per_round=16)
        bench.finish()
