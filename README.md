# Epernay-BC

Epernay-BC is a dual-redundant MIL-STD-1553B bus controller IP block in
SystemVerilog. It runs a time-triggered major/minor-frame schedule of 256
message descriptors, retries failed messages with automatic A/B bus
switching, keeps a 31-terminal bus-health table and time-tags every received
word with the chip time. The target is IHP SG13G2 at one 64 MHz clock, and a
chip instantiates four copies that share the clock, the chip time and the
minor-frame sync strobe.

```
             sync_i  chip_time_i                       AXI4-Lite slave
                |        |                                   |
        +-------v--------v------+   offers   +---------------v---------------+
        |  ep_sched             |            |  ep_host                      |
        |  frames, lists,       |            |  registers, counters, arbiter |
        |  duration, aperiodic  |            |  commit, ping-pong, event log |
        +-----------+-----------+            |  +-------------------------+  |
                    | offer                  |  | message RAM 2048 x 64   |  |
        +-----------v-----------+   ends     |  +-------------------------+  |
        |  ep_retry             |----------->|                               |
        |  policies, bus choice |            +--^------------^------------^--+
        +-----+-----------+-----+               | RAM        | RAM        | RAM
              | attempt   | health events       |            |            |
        +-----v------+  +-v-----------+         |            |            |
        | ep_msg_seq |  | ep_health   |---------+            |            |
        | one attempt|  | per RT, bus |                      |            |
        +--+------^--+  +-------------+                      |            |
           |      |        ep_msg_seq ------------------------+            |
   +-------v---+ ++-----------+                   ep_sched ----------------+
   |ep_mnch_enc| |ep_mnch_dec |   x2, bus A and bus B
   +----+------+ +-----^------+
        |              |
   tx_p/tx_n/tx_inh    rx_p/rx_n
```

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | ports, registers, message RAM, timing reference points and every rule seen from outside |
| `doc/microarchitecture.rst` | units and the contracts between them |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/models.rst` | protocol models and what they decided |
| `doc/formal.rst` | formal properties and results |
| `doc/testplan.rst` | test plan and cover points |
| `sw/include/ep_bc_regs.h` | register and RAM layout header for software |
| `tools/README.rst` | the tools and the step each one runs |

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs `lint` (Verilator `-Wall` and slang on the simulation and synthesis
builds, waivers with reasons in `rtl/lint/verilator.vlt`), `elab` (synthesis
reads the whole design and refuses latches, combinational loops, undriven and
multiply driven nets), `test` (the decoder testbench and every top-level
cocotb test on the team's simulator, in parallel, from a random initial state
with assertions on; it closes with one `N passed, N failed` line), `formal`,
`mutants-ci` and `coverage`. A run on a clean clone took 24 minutes on 8
cores. The tool commands are kept in `tools/`. Further targets:

| Target | What it runs |
| --- | --- |
| `make synth` | synthesis of the whole block for IHP SG13G2, slow corner, with the RAM macro |
| `make jitter` | the decoder's 10,000-word jitter target |
| `make model` | the Murphi protocol models (outside CI) |
| `make formal` | the SymbiYosys proofs and their SVA twins |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv` |
| `make coverage` | line and branch coverage of the top-level tests on Verilator |

The RTL file list is `rtl/ep_bc.f`. The message RAM wrapper
`rtl/lib/ep_sram_2048x64.sv` instantiates `RM_IHPSG13_1P_2048x64_c2_bm_bist`
when `SYNTHESIS` is defined and holds a behavioural model otherwise.

## Features

Each feature below is in the unit the architecture names, wired into `ep_bc`,
and driven through the ports by at least one passing top-level test checked
against the Python reference model in `dv/tb`.

- Manchester II encoders for both buses: command/status and data syncs, odd
  parity, 32-clock half-bits, start at a target frame time, shared gap timer,
  transmitter fail-safe.
- Oversampling decoders listening on both buses at all times: glitch filter,
  sync confirmation at 76 clocks per half, zero-crossing tracking, error
  flags, contiguity, mid-sync time tags exact to one clock, own-echo
  blanking, start holds.
- Message sequencer for BC-RT, RT-BC, RT-RT, mode codes with and without
  data, and broadcast BC-RT, RT-RT and mode codes, with up to 32 data words,
  status and response-time checks, tagged buffers, wrong-bus and late
  response records.
- Retry and bus-switch engine with eight policies (retry count, same-bus or
  alternate first, trigger mask), first-bus choice from the health bitmap,
  forced bus, descriptor checks, ping-pong buffers.
- Bus-health table per RT and bus in the message RAM, demoted bitmap,
  demotion and restoration with hysteresis, torn-free snapshots, restore
  command, post-reset clear.
- Frame scheduler with `START_TIME`, minor and major frames, lookahead
  capture across frames, worst-case duration, aperiodic queue with fit check,
  `NEVER_FITS` and `FIT_TIMEOUT`, withdrawal, late-start and overrun records.
- Host unit: AXI4-Lite slave, registers and saturating counters, RAM arbiter,
  descriptor commit, ping-pong state with the host's swap toggle, event log
  ring with overflow count, SLVERR on refused accesses.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| scheduled start against `T0 + offset` | within one clock | worst 0 clocks over 166 starts | `make test-sched` |
| alternate-bus retry start against `D + GAP` | within one clock | worst 0 clocks over 107 retries | `make test-retry` |
| response time | within one clock | error 0 clocks in 91 responses swept clock by clock | `make test-corners` |
| decoder word errors, 10,000 words, ±120 ns jitter | 0 | 0 | `make jitter` |
| decoder and top-level tests | all pass | 87 passed, 0 failed | `make test` |
| line and branch coverage of `rtl/` | 90 % | 97.6 % of 1,237 points after 11 listed exclusions; 137 of 143 test-plan cover points | `make coverage` |
| formal properties | proved | 35 proved by k-induction, 1 bounded to 18 clocks | `make formal` |
| mutants | every one killed, at most two waived | 25 of 30 killed, 2 waived, 3 survive | `make mutants` |
| protocol models | no error, no deadlock | both pass | `make model` |
| synthesis, IHP SG13G2 slow corner, 64 MHz | no negative slack | 29,270 cells (5,463 flops), area 969,842 µm² with the RAM macro, met with 0.08 ns by the synthesis estimate of the layout; synthesis spends spare time on area, and its estimate for a speed build is about 5.4 ns of slack | `make synth` |

The mutants in CI (`mutants-ci`) are those of the encoder, retry engine,
health table and host, the units none of whose mutants survive. `make model`,
`make jitter`, `make synth` and the full `make mutants` run outside CI.

## Known issues

| Issue | Reason |
| --- | --- |
| Mutants 9 (scheduler), 28 (sequencer) and 29 (decoder) survive, so `make mutants` fails and those three units' shares are not in CI | 9 changes a reset value that is overwritten before `ENABLE` can be set, 28 moves the no-response decision by two clocks, which no specified output shows, and 29 moves the decoder's grid by half a clock, which changed no output inside the jitter limit; no eqy or mcy proof was completed, and the two waivers are used by mutants 21 and 22 |
| 30 line and branch points and 6 cover points of the test plan are not reached | `doc/testplan.rst` lists the cover points and `make coverage` writes the points to `build/cov/summary.txt`; they need further tests |
| The decoder fails about a quarter of words when every zero crossing sits at exactly ±120 ns, and some words when slow crossings carry jitter beyond ±90 ns on their middle | the jitter target (uniformly distributed ±120 ns) passes with no error; at the corners a crossing can land in the cycle of the bit-centre sample |
| The fail-safe cannot trip through the ports | the `FAILSAFE` minimum (43,520 clocks) exceeds the longest legal transmission (42,240 clocks), so its test forces a lower value on an internal net |
| End records of entries withdrawn at a tick, and immediate `NEVER_FITS`, `FIT_TIMEOUT` and flush ends, are written only after the message in progress or armed ends | every end passes through the retry engine, which holds one message at a time; the specification states it |
| A push right after flushing a full aperiodic queue can get SLVERR while a message runs | flushed entries keep their queue places until their ends pass the retry engine |
| A noise onset shortly before a retry's gap release delays the retry by up to the 193-clock decision time | invariant 1 requires the hold; the retry-timing target is met only where no onset falls in that window |
| The log writer's row contents are proved only to 18 clocks from reset | k-induction does not close over the writer's event queue |
| The timing of reset assertion against the RAM macro is not shown by any test | the internal reset is asserted synchronously by design; RTL simulation cannot show setup and hold of an asynchronous input |
| The testbench tops `dv/tb/tb_ep_bc.sv` and `dv/tb/tb_ep_bc_lane.sv` repeat about 190 lines | the four-instance top was built from a copy of the single-block top; the single-block top should instantiate the lane |
| Layout (`make pnr`), equivalence checking of a routed netlist and gate-level simulation were not run | not built yet; they belong to a release, not to each landing |
