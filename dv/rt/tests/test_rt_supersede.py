import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from bus import cycles_until
from rt_bench import find_scopes, open_bench
from rt_buffers import SINGLE, Config
from rt_bus import cmd, data

ADDRESS = 14
PEER = 3
DELIVERY_GUESS = 1190
TARGET = 2


async def decoder_of_bus(bench, decoders, bus):
    """The decoder whose input follows bus `bus` during a command sync."""
    s = bench.soon(400)
    bench.send(bench.bc.send(bus, [cmd(ADDRESS ^ 1, 1, 1, 1)], s))
    await bench.sleep(s - 48 - bench.now())
    await ReadOnly()
    chosen = [d for d in decoders if int(d.rx_p_i.value) == 1]
    await bench.check_round()
    if len(chosen) != 1:
        raise AssertionError(f"no single decoder follows bus {bus}: {[d._path for d in chosen]}")
    return chosen[0]


async def idle_after_delivery(bench, decoder, bus, window):
    """Clocks from the superseding word's delivery to idle pins of `bus`."""
    pins = bench.dut.pins_b if bus else bench.dut.pins_a
    await RisingEdge(decoder.word_valid_o)
    delivered = bench.now()
    clocks = await cycles_until(pins, lambda view: int(view) == 0b100, window)
    return (window if clocks is None else clocks), delivered


async def prepare(bench):
    rng = bench.random
    await bench.descriptor(0, 2, Config(SINGLE, log_success=True, buffer0=0x300))
    await bench.write_words(0x300, [0] * 32)
    await bench.descriptor(1, 3, Config(SINGLE, log_success=True, buffer0=0x340))
    await bench.write_words(0x340, [rng.randrange(0x10000) for _ in range(32)])
    bench.touched |= {(0, 2), (1, 3)}


@cocotb.test()
async def supersede_every_phase(dut):
    """A command for this RT on the other bus while receiving data, while
    waiting to reply, while waiting for the transmitting RT and while
    transmitting the status or a data word ends the message as SUPERSEDED
    and is served."""
    bench = await open_bench(dut, ADDRESS, resp_delay=768)
    await prepare(bench)
    for bus in (0, 1):
        other = 1 - bus
        phases = {
            "receiving": ([cmd(ADDRESS, 0, 2, 10)] + [data(k) for k in range(10)], 1280 * 4),
            "waiting to reply": ([cmd(ADDRESS, 1, 3, 4)], 1152 + 300),
            "waiting for the sender": ([cmd(ADDRESS, 0, 2, 4), cmd(PEER, 1, 2, 4)], 1280 + 1152 + 700),
            "transmitting status": ([cmd(ADDRESS, 1, 3, 6)], 1152 + 768 - 96 + 600),
            "transmitting data": ([cmd(ADDRESS, 1, 3, 6)], 1152 + 768 - 96 + 1280 * 3 + 100),
        }
        for name, (words, offset) in phases.items():
            s = bench.soon()
            bench.send(bench.bc.send(bus, words, s))
            delivery = s + offset
            bench.send(bench.bc.send(other, [cmd(ADDRESS, 1, 0, 2)], delivery - DELIVERY_GUESS))
            ends = await bench.check_round()
            bench.expect_outcomes(ends, ["SUPERSEDED", "OK"], f"{name} on bus {bus}")
    bench.finish()


@cocotb.test()
async def supersede_both_buses_same_cycle(dut):
    """Commands for this RT delivered by both decoders in one cycle: bus A's
    is taken and superseded at once by bus B's, which is served."""
    bench = await open_bench(dut, ADDRESS)
    await prepare(bench)
    for words in ([cmd(ADDRESS, 1, 0, 2)], [cmd(ADDRESS, 1, 3, 2)], [cmd(ADDRESS, 0, 2, 1), data(7)]):
        s = bench.soon()
        bench.send(bench.bc.send(0, words, s))
        bench.send(bench.bc.send(1, [cmd(ADDRESS, 1, 0, 18)], s + 1280 * (len(words) - 1)))
        ends = await bench.check_round()
        bench.expect_outcomes(ends, ["SUPERSEDED", "OK"], f"both buses, {len(words)} words on A")
    bench.finish()


@cocotb.test()
async def supersede_abort_clocks(dut):
    """The clocks from the superseding word leaving the other bus's decoder
    to idle pins, swept over the status word and every data word of a
    reply; target at most two."""
    bench = await open_bench(dut, ADDRESS, resp_delay=320)
    await prepare(bench)
    decoders = find_scopes(dut.u_dut, ("word_valid_o", "rx_p_i"))
    if len(decoders) != 2:
        raise AssertionError(f"expected two decoders below the block, found {[d._path for d in decoders]}")
    by_bus = [await decoder_of_bus(bench, decoders, bus) for bus in (0, 1)]
    worst = 0
    cases = 0
    for bus in (0, 1):
        other = 1 - bus
        for word in range(0, 7):
            for phase in (3, 333, 700, 1100, 1270):
                s = bench.soon()
                bench.send(bench.bc.send(bus, [cmd(ADDRESS, 1, 3, 6)], s))
                reply = s + 1152 + 320 - 96
                target = reply + 1280 * word + phase
                bench.send(bench.bc.send(other, [cmd(ADDRESS, 1, 0, 2)], target - DELIVERY_GUESS))
                await bench.sleep(target - DELIVERY_GUESS + 1000 - bench.now())
                clocks, delivered = await idle_after_delivery(bench, by_bus[other], bus, 40)
                bench.checker.expect(clocks <= TARGET, f"bus {bus} word {word} phase {phase}: pins idle {clocks} "
                                     f"clocks after delivery at {delivered}")
                worst = max(worst, clocks)
                cases += 1
                await bench.check_round()
    dut._log.info(f"RESULT supersede abort: worst {worst} clocks from the decoder's word to idle pins over "
                  f"{cases} cases (target: at most {TARGET})")
    bench.finish()
