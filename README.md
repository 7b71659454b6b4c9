# Epernay-BC

Epernay-BC is a dual-redundant MIL-STD-1553B bus controller IP block in
SystemVerilog. It runs a time-triggered major/minor-frame schedule of 256
message descriptors, retries failed messages with automatic A/B bus
switching, keeps a 31-terminal bus-health table and time-tags every received
word with the chip time. The target is IHP SG13G2 at one 64 MHz clock, and a
chip instantiates four copies that share the clock, the chip time and the
minor-frame sync strobe.

This is version 1.0 of the block. The results and the known issues below are
those of this version.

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
`mutants-ci` (every row of the mutant table) and `coverage`. On a clean
clone with 8 cores, `lint`, `elab`, `test` and `formal` took 15 minutes, and
`mutants-ci` and `coverage` took 26 minutes each when run side by side. The
testbench tops switch the assertions off at time zero and on once the first
reset has been seen, so a random start state cannot fire them. The tool
commands are kept in `tools/`. Further targets, all outside CI:

| Target | What it runs |
| --- | --- |
| `make synth` | synthesis of the whole block for IHP SG13G2, slow corner, with the RAM macro |
| `make pnr` | synthesis, then layout of the whole block with the stock OpenROAD flow from `syn/config.mk` and `syn/ep_bc.sdc`; prints the sign-off figures, fails on any unmet criterion and then checks the routed netlist's equivalence with the RTL |
| `make equiv-synth` | equivalence of the synthesized netlist with the RTL |
| `make equiv-routed ROUTED_NETLIST=FILE` | equivalence of the layout's final netlist with the RTL |
| `make gate` | the reset-from-X check and the one-message BC-RT test on the synthesized netlist, with the kit's cell and RAM models and no timing |
| `make jitter` | the decoder's jitter patterns, 10,000 words each |
| `make jitter-sweep` | the largest jitter at which every decoder pattern decodes with no word error, for information |
| `make model` | the Murphi protocol models |
| `make formal` | the SymbiYosys proofs and their SVA twins |
| `make mutants` | the 30 deliberate one-line faults of `dv/mutants/mutants.tsv` |
| `make coverage` | line and branch coverage of the top-level tests on Verilator |

The block has about 31,000 cells after synthesis, fewer than 40,000, so
`make pnr` lays it out whole. A `make pnr` run took about 4 minutes with five
layout threads, synthesis and the routed equivalence check included.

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
  sync confirmation at 76 clocks per half, a half-bit grid that tracks the
  middle of the crossings' spread, half-bit decisions by the majority of 16
  samples, error flags, contiguity, mid-sync time tags exact to one clock,
  own-echo blanking, start holds.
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
  `NEVER_FITS` and `FIT_TIMEOUT`, a flush that gives the queue's places back
  at once, withdrawal, late-start and overrun records.
- Host unit: AXI4-Lite slave, registers and saturating counters, RAM arbiter,
  descriptor commit, ping-pong state with the host's swap toggle, event log
  ring with overflow count, SLVERR on refused accesses.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| scheduled start against `T0 + offset` | within one clock | worst 0 clocks over 166 starts | `make test-sched` |
| alternate-bus retry start against `D + GAP` | within one clock | worst 0 clocks over 107 retries | `make test-retry` |
| retry start after a silent RT with `TIMEOUT` 0 to 33, against `GAP` after the later of `D` and the end of the last word | within one clock | 0 clocks | `make test-retry` |
| response time | within one clock | error 0 clocks in 91 responses swept clock by clock | `make test-corners` |
| response time and word tags with every RT crossing at exactly ±120 ns in five patterns | within one clock | error 0 clocks in 91 swept responses, tags within one clock | `make test-jitter` |
| decoder word errors, 10,000 words, ±120 ns uniform jitter | 0 | 0 | `make jitter` |
| decoder word errors, 10,000 words in each of 13 further patterns with every crossing at exactly ±120 ns | 0 | 0 in 12 patterns, 105 in `random_sign_transitions` | `make jitter` |
| largest peak jitter with no word error in any pattern, 2,000 words a pattern, for information | none | 118 ns, first failure at 120 ns | `make jitter-sweep` |
| decoder and top-level tests | all pass | 135 passed, 0 failed, with 1 listed known failure (`random_sign_transitions`, which decoded its 800 words with no error in this run) | `make test` |
| line and branch coverage of `rtl/` | 90 % | 98.8 % of 1,302 points after the listed exclusions; 143 of 143 test-plan cover points | `make coverage` |
| formal properties | proved | 36 proved by k-induction, 1 bounded to 18 clocks, and their SVA twins pass on the simulator | `make formal` |
| mutants | every one killed, at most two waived | 26 killed, 2 proved equivalent (9, 22), 2 waived (21, 32); rows 6, 12 and 14 timed out beside a coverage run and were killed when rerun alone | `make mutants` |
| protocol models | no error, no deadlock | both pass | `make model` |
| synthesis, IHP SG13G2 slow corner, 64 MHz | no negative slack | 30,862 cells (5,710 flops), area 994,007 µm² with the RAM macro, met with 0.10 ns by the synthesis estimate of the layout | `make synth` |
| layout, IHP SG13G2, whole block, 64 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | 40,797 cells (fill excluded) with the RAM macro, 1,117,916 µm² in a 1,457,531 µm² core (76.7 %), die 1280 × 1220 µm; worst setup slack +3.829 ns slow, +5.379 ns fast; worst hold slack +0.356 ns slow, +0.166 ns fast; 0 router DRC violations, 0 unrouted nets | `make pnr` |
| equivalence, routed netlist against RTL | proved | equivalent, 47 outputs and 288 RAM macro pins compared, 0 differences | `make pnr` (`make equiv-routed`) |
| equivalence, synthesized netlist against RTL | proved | equivalent, 47 outputs and 288 RAM macro pins compared, 0 differences | `make equiv-synth` |
| synthesized netlist started from X | every control output known after reset | bus pins known and idle from the first edge after `rst_ni` falls, AXI valids and readies known and 0 in reset, one write and one read served after reset | `make gate` (`gate-reset`) |
| one BC-RT message on the synthesized netlist | passes | passes: a 4-word BC-RT at offset 0, start deviation 0 clocks, checked against the model | `make gate` (`gate-bc-rt`) |

## Known issues

| Issue | Reason |
| --- | --- |
| The decoder loses 105 of 10,000 words when onsets and ends, as well as every zero crossing, sit at exactly ±120 ns with random signs (`random_sign_transitions`, listed in `dv/known_failures.txt`), so `make jitter` fails; every pattern decodes with no error at 118 ns | where the sync's crossings and the next crossing sit at the limit on one side and the following one on the other, the two readings of a crossing differ by less than a sampling clock. The decoder holds one such crossing for a half-bit, but a chain of them needs a decision that waits for several crossings. Of the first 40 errors that a 10,000-word run lists, every wrong word carried an error flag and the others were words marked not contiguous, which the sequencer rejects as a format error, so none was seen to pass as good; the other 65 were not inspected. Uniform jitter at ±120 ns and every pattern with onsets in place pass 10,000 words |
| Two decoder weaknesses found by reasoning and not measured | one filtered pulse of 4 or more clocks inside a word can move the grid by up to 8 clocks, and the late mid-bit rule can hide a Manchester error when the next crossing is about 16 clocks early (the parity check still applies) |
| No decoder test has a sender whose bit rate is offset | tracking of a drifting sender is reasoned from the grid's spread, not measured |
| The decoder jitter patterns use idle gaps of 24 clocks and more, and the top-level patterned RT replies give every word's mid-sync crossing the status word's displacement | shorter gaps merge the holds of two responses, which the decoder testbench does not model, and the common displacement keeps the model's `S`, end and `P2` on its 1280-clock grid |
| `rtl/dec/ep_mnch_dec.sv` has 668 lines of logic, past the split point of about 600 | the grid and decision logic should move to a module of its own |
| After a flush, a refill and a second flush inside one message, pushes are refused until the owed ends pass | queued entries and flushed entries still owed an end share 32 places, because each owed end needs its descriptor index; the specification states it |
| Push answers while flushed ends pass the retry engine, and aperiodic start times after them, are checked only against model allowances (64 clocks, then 1 to 16 clocks for each end) | the specification gives no figure for the time a flushed end takes; 30 to 40 clocks and then 12 for each end were seen |
| A flush in the cycle in which the retry engine accepts the head, and a flush while a hold returns an accepted head to the queue, are missing from the specification's table of requests that meet | found by the design review of the flush; the first meeting is swept by `test_aperiodic.flush_swept_across_the_offer_of_the_next_head`, the second has no test |
| 16 line and branch points of `rtl/` are not reached: 12 in the decoder (the held crossing, the offset clamps and words beyond the jitter limit, which only the decoder testbench drives), `failures` at 0xFFFF (65,535 faults), the frame time at its maximum (2^24 clocks without a tick), an attempt ending with a RAM access pending (a fail-safe trip in a data read) and a sequencer event held back by a full log queue (no stimulus found) | `doc/testplan.rst` lists each point with its reason |
| `make ci` is estimated at 40 to 50 minutes when its targets run one after another, past the half-hour aim | every mutant row now runs in CI, and the decoder patterns, jitter and closure tests were added; no target was moved out, and no timed sequential run was made |
| The exclusions of retry, sequencer and lookahead points added with the closure tests rest on reading the RTL | no formal proof was run for them |
| Mutant 21 is waived, not proved | its equivalence proof on the whole sequencer did not finish within 25 minutes |
| The fail-safe cannot trip through the ports | the `FAILSAFE` minimum (43,520 clocks) exceeds the longest legal transmission (42,240 clocks), so its test forces a lower value on an internal net |
| End records of entries withdrawn at a tick, and immediate `NEVER_FITS`, `FIT_TIMEOUT` and flush ends, are written only after the message in progress or armed ends | every end passes through the retry engine, which holds one message at a time; the specification states it |
| A noise onset shortly before a retry's gap release delays the retry by up to the 193-clock decision time | invariant 1 requires the hold; the retry-timing target is met only where no onset falls in that window |
| The log writer's row contents are proved only to 18 clocks from reset | k-induction does not close over the writer's event queue |
| The SVA twins in `dv/formal/sim` do not build under Verilator | Verilator refuses property local variables across a repetition in the consequent, so the twins run on the team's simulator only |
| The timing of reset assertion against the RAM macro is not shown by any test | the internal reset is asserted synchronously by design; RTL simulation cannot show setup and hold of an asynchronous input |
| The layout's GDS has not been checked with the kit's DRC and LVS decks | only the router's DRC was run (detailed routing, and a check of the final layout with fill) |
| The 0.2 ns hold margin costs about 6,500 hold buffers (about 9 % of cell area) and is not reached at the fast corner (+0.166 ns) | the clock tree's latency spans about 0.16 to 1.03 ns; hold is met at both corners |
| Gate-level runs are zero-delay and hold none of the RTL's internal assertions, and the gate-level BC-RT test runs one message of 4 words | timing is signed off by the layout's static timing, and the netlist carries no assertions; the simulator runs the netlist about 200 times slower under cocotb, so the 32-message test would take hours |
| The equivalence check took 10 minutes to find a planted fault in a probe | its budget is 30 minutes |
