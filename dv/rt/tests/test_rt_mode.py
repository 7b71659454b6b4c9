import cocotb

from rt_bench import open_bench
from rt_buffers import SINGLE, Config
from rt_bus import cmd, data

ADDRESS = 9


def mode_words(rt, transmit, code, value, subaddress=0):
    words = [cmd(rt, transmit, subaddress, code)]
    if code >= 16 and not transmit:
        words.append(data(value))
    return words


@cocotb.test()
async def mode_codes_every_form(dut):
    """All 32 mode codes with T/R set and clear, own and broadcast, on
    subaddress 0 or 31 and on either bus, in random order, against the
    model; shutdowns are restored between rounds."""
    bench = await open_bench(dut, ADDRESS, dbc=True)
    rng = bench.random
    await bench.set_status_bits(terminal_flag=True, subsystem=True, service=True)
    await bench.set_words(vector=0x1357, bit_word=0xA5C3)
    forms = [(rt, transmit, code) for rt in (ADDRESS, 31) for transmit in (0, 1) for code in range(32)]
    rng.shuffle(forms)
    for first in range(0, len(forms), 16):
        bench.play([(rng.randrange(2), mode_words(rt, transmit, code, rng.randrange(0x10000), rng.choice((0, 31))))
                    for rt, transmit, code in forms[first:first + 16]])
        await bench.check_round()
        bench.play([(0, [cmd(ADDRESS, 1, 0, 8)])])
        await bench.check_round()
    bench.finish()


@cocotb.test()
async def mode_status_and_last_command(dut):
    """Transmit status word and transmit last command after a good, an
    errored, a broadcast and an illegal message: they report the state as it
    was and change neither ME, BCR nor LAST_COMMAND."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await bench.descriptor(0, 4, Config(SINGLE, buffer0=0x300))
    await bench.table_bit(0x0A0 | 6, True)
    probes = [[cmd(ADDRESS, 1, 0, 2)], [cmd(ADDRESS, 1, 0, 18)], [cmd(ADDRESS, 1, 31, 2)]]
    cases = [
        [cmd(ADDRESS, 0, 4, 2), data(1), data(2)],
        [cmd(ADDRESS, 0, 4, 2), data(1, parity_error=True), data(2)],
        [cmd(31, 0, 4, 1), data(3)],
        [cmd(ADDRESS, 0, 5, 6)] + [data(k) for k in range(6)],
        [cmd(ADDRESS, 1, 0, 1)],
    ]
    for case in cases:
        bench.play([(rng.randrange(2), words) for words in [case] + probes])
        await bench.check_round()
    bench.finish()


@cocotb.test()
async def mode_synchronize_and_data_words(dut):
    """Synchronize with and without a data word pulse sync_o and set
    SYNC_TAG and SYNC_DATA; vector, BIT and selected-transmitter words go
    where the table says, own and broadcast."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    for round_number in range(3):
        await bench.set_words(vector=rng.randrange(0x10000), bit_word=rng.randrange(0x10000))
        codes = ((1, 1), (17, 0), (16, 1), (19, 1), (20, 0), (21, 0), (18, 1))
        bench.play([(rng.randrange(2), mode_words(rt, transmit, code, rng.randrange(0x10000)))
                    for rt in (ADDRESS, 31) for code, transmit in codes])
        await bench.check_round()
    bench.finish()


@cocotb.test()
async def mode_terminal_flag_and_bus_control(dut):
    """Inhibit and override of the terminal flag, and dynamic bus control
    with DBC_ACCEPT clear and set."""
    bench = await open_bench(dut, ADDRESS)
    await bench.set_status_bits(terminal_flag=True)
    sequence = [(1, 6), (1, 2), (1, 0), (1, 7), (1, 2), (1, 0)]
    for dbc in (False, True):
        await bench.set_ctrl(True, True, dbc)
        s = bench.soon()
        for transmit, code in sequence:
            bench.send(bench.bc.send(s % 2, [cmd(ADDRESS, transmit, 0, code)], s))
            s += 6000
        s += 1000
        bench.send(bench.bc.send(0, [cmd(31, 1, 0, 6)], s))
        bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 0, 2)], s + 6000))
        bench.send(bench.bc.send(1, [cmd(31, 1, 0, 7)], s + 12000))
        bench.send(bench.bc.send(0, [cmd(ADDRESS, 1, 0, 2)], s + 18000))
        await bench.check_round()
    bench.finish()


@cocotb.test()
async def mode_reset_remote_terminal_mid_traffic(dut):
    """Reset remote terminal between and among receive and transmit messages
    on both buses clears ME, BCR, the shutdowns and the inhibit after its
    reply, raises RESET_RT and ends nothing else."""
    bench = await open_bench(dut, ADDRESS)
    rng = bench.random
    await bench.set_irq_mask(0xF)
    await bench.set_status_bits(terminal_flag=True)
    for subaddress in (2, 3):
        await bench.descriptor(0, subaddress, Config(SINGLE, log_success=True, buffer0=0x300 + 0x40 * subaddress))
        await bench.descriptor(1, subaddress, Config(SINGLE, log_success=True, buffer0=0x400 + 0x40 * subaddress))
        await bench.write_words(0x400 + 0x40 * subaddress, [rng.randrange(0x10000) for _ in range(32)])
        bench.touched |= {(0, subaddress), (1, subaddress)}
    script = [
        (0, [cmd(ADDRESS, 1, 0, 4)]),
        (0, [cmd(ADDRESS, 1, 0, 6)]),
        (0, [cmd(ADDRESS, 0, 2, 3), data(1), data(2, parity_error=True), data(3)]),
        (0, [cmd(31, 0, 3, 2), data(4), data(5)]),
        (0, [cmd(ADDRESS, 1, 0, 8)]),
        (1, [cmd(ADDRESS, 1, 2, 4)]),
        (0, [cmd(ADDRESS, 0, 3, 5)] + [data(k) for k in range(5)]),
        (1, [cmd(ADDRESS, 1, 0, 4)]),
        (1, [cmd(31, 1, 0, 8)]),
        (0, [cmd(ADDRESS, 1, 3, 2)]),
        (0, [cmd(ADDRESS, 1, 0, 2)]),
    ]
    bench.play(script)
    await bench.check_round()
    await bench.clear_irq(0xF)
    await bench.check_state()
    bench.finish()
