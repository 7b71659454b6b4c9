# Epernay-BC

Epernay-BC is a set of IP blocks in SystemVerilog for IHP SG13G2: a
MIL-STD-1553B bus controller and remote terminal at one 64 MHz clock, and
companion blocks for the same avionics chip, of which the dual-core lockstep
comparator at 100 MHz is the first. Each block is usable alone.

| Block | Top | File list | State |
| --- | --- | --- | --- |
| bus controller | `ep_bc` | `rtl/ep_bc.f` | version 1.1 (changes since 1.0 below) |
| remote terminal | `ep_rt` | `rtl/ep_rt.f` | version 1.0 |
| lockstep comparator | `ep_lockstep` | `rtl/ep_lockstep.f` | version 1.0, its first, with every feature of its specification built and tested at the top level |

Each block's `VERSION` register gives its version, the major number in bits
15:8 and the minor in bits 7:0 (`0x00000101` for the bus controller).

The units that two blocks use (Manchester encoder, decoder, synchronizer,
reset and RAM wrappers, AXI4-Lite slave, RAM arbiter) and the word-level types
of `ep_common_pkg` are in `rtl/common/`, which no block owns. Each block's
file list holds its own units and the common ones only. The lockstep
comparator takes the reset synchronizer and the AXI4-Lite slave from there.

## Bus controller

The bus controller `ep_bc` is a dual-redundant bus controller. It runs a
time-triggered major/minor-frame schedule of 256 message descriptors, retries
failed messages with automatic A/B bus switching, keeps a 31-terminal
bus-health table and time-tags every received word with the chip time. A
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
  own-echo blanking, start holds, senders up to 0.1 % off the nominal bit
  rate.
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

### Changes in 1.1

- The shared units moved to `rtl/common/`. The synthesized netlist of 1.0 was
  proved equivalent to the moved RTL (`make equiv-routed` on that netlist).
- The decoder's half-bit grid, held crossing and majority decision moved to
  `ep_mnch_dec_grid`. The decoder before the split was proved equivalent to
  the split RTL (`make equiv-unit`, before the hold changes below).
- The decoder flags a Manchester error when the crossing after a late
  mid-bit crossing comes 34 to 48 clocks later, so a bit with no mid-bit
  crossing followed by an early crossing is no longer taken as good.
- The decoder forms a word's tag from the registered pin time and a
  registered copy of its upper part less one, so no 64-bit carry chain
  follows the sync decision. The tag at the outputs is unchanged: the
  decoder before the change was proved equivalent to the new RTL
  (`make equiv-unit`, before the hold changes below).
- The encoder has a stop input (`stop_i`) that the remote terminal uses. The
  bus controller ties it to 0.
- A flush while a hold returns an accepted aperiodic head to the queue is
  specified and swept clock by clock
  (`test_aperiodic.flush_swept_across_a_hold_that_returns_the_head`).
- Synthesis builds for nine tenths of the period and times the netlist at
  the real clock, so the estimate shows the logic's own margin rather than
  the area recovery's.
- The retry engine accepts an entry of the current frame no earlier than 64
  clocks before its start, and an entry of the next frame with an offset
  below 64 as soon as it is free, so that entry starts on time after a tick
  that comes early. An aperiodic head that fits ahead of such a waiting
  entry takes its place and runs first. An accepted entry used to hold the
  engine for up to a frame, and such a head ended as `FIT_TIMEOUT`.
- An end record without bus activity (`NEVER_FITS`, `FIT_TIMEOUT`, a flush)
  passes the retry engine only 64 clocks or more ahead of the next fixed
  start.
- An `ENABLE` clear after the frames were started again inside one message
  withdraws the frame that the last tick began, not the next one.
- The decoder holds a start until the end of a received word that an idle
  line cuts short, so the gap after a faulty response is kept, and its
  decision hold lasts while the line stays active. The remote terminal's
  reply waits in the same way.
- The decoder ends a response that outlasts a status word and 32 data words
  (42,271 clocks after its first sync's mid-sync crossing) and ignores the
  line until it goes idle, so a line stuck after a sync no longer holds the
  starts on both buses.
- `VERSION` reads `0x00000101`, and the register header gives its fields.
- The AXI slave's request assertions are switched off from the fall of
  `rst_ni`, so a manager may drop its valids as reset falls.
- The layout places the kit's decap cells with the fillers.

Layout, equivalence and the gate-level runs were repeated on the 1.1 RTL
with these changes, for the remote terminal and the lockstep comparator as
well.

## Remote terminal

The remote terminal `ep_rt` answers commands sent to its strapped RT address,
and to the broadcast address when enabled, on either bus. It stores and sends
data through per-subaddress buffers in single, ping-pong or circular mode,
refuses commands marked in a 4,096-bit illegal-command table, executes every
mode code of the standard and logs messages with a time tag.

```
   rt_addr_i     chip_time_i                               AXI4-Lite slave
       |              |                                          |
  +----v----+   +-----v-----------------+   ends    +------------v--------------+
  | straps  |   |  ep_rt_msg            |---------->|  ep_rt_host               |
  | 2-flop  |   |  one message, reply   |           |  registers, counters, irq |
  +----+----+   |  timer, status word,  |           |  arbiter, log writer,     |
       |        |  mode codes, RT-RT    |           |  post-reset pass          |
       +------->+--^---------+------^---+           |  +---------------------+  |
                   | command | data |               |  | message RAM 2048x64 |  |
  +----------------+--+  +---v------+------------+  |  +---------------------+  |
  |  ep_rt_cmd        |  |  ep_rt_buf            |  +---^------------^----------+
  |  address, strobe, |  |  single, ping-pong,   |      | RAM        | RAM
  |  legality, RT-RT  |  |  circular, lock, swap |------+            |
  +---^----------+----+  +-----------------------+                   |
      | words    +---------------------------------------------------+ table
  +---+------------+  +-------------+
  | ep_mnch_dec x2 |  | ep_mnch_enc | x2, stopped by a superseding command
  +---^------------+  +------+------+
      |                      |
   rx_p/rx_n         tx_p/tx_n/tx_inh        irq_o, sync_o
```

Each feature below is in the unit the remote terminal's architecture names,
wired into `ep_rt`, and driven through the ports by at least one passing
top-level test checked against the Python reference model in `dv/rt/tb`.

- Command unit: commands for this RT from both decoders, the supersede
  strobe in the cycle the word leaves the decoder, the illegal-command table
  and the standard's forbidden forms, the second command of an RT-RT
  transfer, the sender side of a broadcast RT-RT.
- Message engine: receive, transmit, RT-RT receive, broadcast and every mode
  code of the standard, the reply at `RESP_DELAY` exactly, the hold on line
  activity before the reply, the RT-RT decision at `Q`, superseding commands
  in every phase with the other bus idle one clock after the decoder's word,
  the status word rules, busy, transmitter shutdown and override, the
  terminal-flag inhibit, reset remote terminal, both synchronize codes on
  `sync_o`, commands on a shut-down bus, the fail-safe trip and its recovery.
- Buffer manager: descriptors read at validation, single, ping-pong receive
  with lock and fresh flag, ping-pong transmit with swap toggle, circular
  receive and transmit with wrap count, state in flops mirrored into each
  descriptor's state row, the lock's write response held until a decided
  commit is written.
- Host unit: AXI4-Lite slave, registers with range checks, straps latched at
  `ENABLE` with parity and address checks, saturating counters, sticky
  interrupt causes with a mask and `irq_o`, event log ring with overflow
  count, RAM arbiter, post-reset pass over every state row.

The decoder's hold changes and the AXI slave's assertion change listed
under the bus controller's changes in 1.1 apply to the remote terminal as
well, and its layout was repeated with them.

## Lockstep comparator

The lockstep comparator `ep_lockstep` runs two identical processor cores as
one, at 100 MHz. Core A talks to the system, and core B runs the same
program `Stagger` clocks behind it (1 to 4, default 2) on a replay of core
A's inputs. The block compares 137 output bits of the two cores in every
clock, holds core A's stores in a buffer until a checkpoint has verified
them, and on a difference rolls both cores back to the last checkpoint, a
SECDED-protected copy of their architectural state. It works with any core
that meets the core contract of its specification.

```
              AXI4-Lite slave, time_i                       irq_o, fatal_o
                        |                                         ^
          +-------------v-------------+    events    +------------+----------+
          | ep_lockstep_host          |<-------------| ep_lockstep_ckpt      |
          | registers, counters,      |------------->| phases, halt, reset,  |
          | event log, interrupts     |   settings   | state port, two slots |
          +-------------+-------------+              +---+-----------+---+---+
                        | self-test          reports     |   grants, |   | drain,
          +-------------v-------------+<-----------------+   drop    |   | flush
 core A ->| ep_lockstep_compare       |                              |   |
 core B ->| core A delayed against B  |---- verdicts ----+           |   |
          +---------------------------+                  |           |   |
                                                    +----v-----------v-+ |
 core A data requests ----------------------------->| ep_lockstep_data |<+--> system data port
                                                    +--------^---------+ |
                                                             |           |
                                                    +--------v-----------v-+
                                                    | ep_lockstep_store     |
                                                    | 32 entries, forwarding|
                                                    +-----------------------+
 core A fetches --> ep_lockstep_fetch ----------------------------------------> system instruction port

 core A inputs (checkpoint controller, fetch, data, irq_i) --> ep_lockstep_replay --> core B inputs
```

Each feature below is in the unit the lockstep comparator's architecture
names, wired into `ep_lockstep`, and driven through the ports by at least one
passing top-level test checked against the Python reference model and the
instruction-set model in `dv/lockstep/tb`.

- Input replay: core B's whole input vector is core A's `Stagger` clocks
  later, core resets, halt requests, state-port traffic and interrupts
  included.
- Comparator: core A's outputs delayed to core B's timeline in four groups
  (fetch, data, state, control), the lowest differing bit, a report two
  clocks after core B drives the difference, an equal verdict in every clock
  for the device load hold, and the self-test in report and mismatch modes.
- Fetch path: a one-entry slice to the system instruction port with one
  request a clock and one clock of added latency, responses passed in the
  clock they arrive, device-region fetches refused with an error.
- Data path: four device regions, normal loads through a slice with two
  clocks of added latency and store-buffer forwarding, stores answered by
  the block, device loads held for the comparator's verdict and issued only
  with the buffer empty, in-order responses.
- Store buffer: 32 program-order entries with parity, merging only into the
  youngest open entry, device stores in entries of their own, forwarding
  with the youngest byte winning, a high-water mark derived from the halt
  path, a drain with up to 8 writes outstanding.
- Checkpoint controller: checkpoints by the interval timer, the high-water
  mark, device accesses and the host; the halt, state read, comparison wait,
  parity check, drain and commit; rollbacks with quiesce, reset, halt and
  restore from the committed slot, or a restart before the first
  checkpoint; two slots with a Hsiao (39,32) SECDED code; `MAX_ROLLBACKS`,
  `HALT_TIMEOUT`, the fatal state, and `ENABLE` clear and set.
- Host unit: AXI4-Lite slave, registers with their stored-value rules,
  13 saturating counters, interrupt causes with a mask, a 16-entry event log
  with an overflow count, the read window on the committed slot.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | bus controller: ports, registers, message RAM, timing reference points and every rule seen from outside |
| `doc/microarchitecture.rst` | bus controller: units and the contracts between them, and the common units |
| `doc/rt/interface.rst` | remote terminal: ports, registers, message RAM, timing reference points, errors, mode codes, buffers and every rule seen from outside |
| `doc/rt/microarchitecture.rst` | remote terminal: units and the contracts between them |
| `doc/lockstep/interface.rst` | lockstep comparator: ports, the core contract, ordering, checkpoints, rollbacks, registers, timing reference points and the outcome wherever requests meet |
| `doc/lockstep/microarchitecture.rst` | lockstep comparator: units, the contracts between them and the fault injection points |
| `doc/lockstep/testplan.rst` | lockstep comparator test plan, cover points and coverage |
| `doc/design_review.rst` | review findings of every block, fixes and covering tests |
| `doc/models.rst` | protocol models of every block and what they decided |
| `doc/formal.rst` | formal properties and results |
| `doc/testplan.rst` | bus controller test plan and cover points |
| `doc/rt/testplan.rst` | remote terminal test plan |
| `sw/include/ep_bc_regs.h` | bus controller register and RAM layout header for software |
| `sw/include/ep_rt_regs.h` | remote terminal register and RAM layout header for software |
| `sw/include/ep_lockstep_regs.h` | lockstep comparator register header for software |
| `tools/README.rst` | the tools and the step each one runs |

## Building and testing

The test command, which CI runs, is:

```
make ci
```

It runs, for every block, `lint` (Verilator `-Wall` and slang on the
simulation and synthesis builds, waivers with reasons in
`rtl/lint/verilator.vlt`, `rtl/lint/ep_rt.vlt` and `rtl/lint/ep_lockstep.vlt`),
`elab` (synthesis reads the whole design and refuses latches, combinational
loops, undriven and multiply driven nets), `test` (the decoder testbench and
every top-level cocotb test of every block on the team's simulator, each
once, in parallel,
from a random initial state with assertions on; it closes with one
`N passed, N failed` line, which `make ci` prints again last), `formal` (the
proofs side by side, and the SVA twins of the proved properties on the
simulator) and `mutants-ci` (every row of both blocks' mutant tables, each
against the one test case named in its row or by its equivalence proof).
Every step takes its jobs from one pool of as many jobs as there are cores,
in the order of `CI_STEPS`, and `make ci` closes with a table of each step's
elapsed and processor time by block (`build/ci-times.txt`). The testbench
tops switch the assertions off at time zero and on once the first reset has
been seen, so a random start state cannot fire them. The tool commands are
kept in `tools/`.

Line and branch coverage is not part of `make ci`. The tests run once in CI,
on the simulator, because a run of every test there takes less processor
time than the same tests under Verilator with coverage (the figures are in
[CI](#ci)). `make coverage` runs the top-level tests of both blocks under
Verilator with line, branch and cover point coverage, and is run at each
release and at each coverage closure. CI therefore does not measure line and
branch coverage, does not check the test plan's cover points and does not
run any test under Verilator. The simulator also runs what Verilator cannot:
the SVA twins of the formal properties (`dv/formal/sim`, in `make formal`),
which do not build under Verilator, and the gate-level runs (`make gate`,
`make gate-rt`, outside CI) with the kit's cell models.

A block joins `make ci` from its own make include. It appends the names of
its steps to `CI_STEPS` and its test module targets to `CI_TEST_TARGETS`,
which the closing summary counts, and gives each step a target `ci-NAME`
that runs the step as `$(TIMED) STEP BLOCK -- COMMAND`, so that the step's
time is written to the table. `CI_MAKE` runs a sub-make that shares the
job pool, and `CI_TEST` does the same with the regression's summary file
(for example `ci-test-ls: ; +@$(TIMED) test ls -- $(CI_TEST)
--output-sync=target $(LS_TEST_TARGETS)`). Its coverage run follows the same
rule and stays out of CI.

Further targets, all outside CI:

| Target | What it runs |
| --- | --- |
| `make synth` | synthesis of the whole bus controller for IHP SG13G2, slow corner, with the RAM macro |
| `make synth-rt` | the same for the remote terminal |
| `make synth-rt-paths` | the five latest paths of the remote terminal and of each of its units, from the netlist of `make synth-rt` |
| `make pnr-rt` | synthesis, then layout of the whole remote terminal from `syn/rt_config.mk` and `syn/ep_rt.sdc`, its sign-off figures, and the routed netlist's equivalence with the RTL |
| `make equiv-synth-rt` | equivalence of the remote terminal's synthesized netlist with the RTL |
| `make gate-rt` | the reset-from-X check and one receive and one transmit message on the remote terminal's synthesized netlist |
| `make rt-soak` | the remote terminal's random regression on many seeds (`SOAK_SEEDS`, `SOAK_FIRST`, `SOAK_ROUNDS`) |
| `make pnr` | synthesis, then layout of the whole bus controller with the stock OpenROAD flow from `syn/config.mk` and `syn/ep_bc.sdc`; prints the sign-off figures, fails on any unmet criterion and then checks the routed netlist's equivalence with the RTL |
| `make equiv-synth` | equivalence of the bus controller's synthesized netlist with the RTL |
| `make equiv-routed ROUTED_NETLIST=FILE` | equivalence of a bus controller netlist (the layout's, or an earlier synthesis) with the RTL |
| `make synth-unit`, `make equiv-unit` | synthesis of one unit as its own top, and the equivalence of such a netlist with the unit's RTL |
| `make gate` | the reset-from-X check and the one-message BC-RT test on the bus controller's synthesized netlist, with the kit's cell and RAM models and no timing |
| `make jitter` | the decoder's jitter patterns, 10,000 words each |
| `make jitter-sweep` | the largest jitter at which every decoder pattern decodes with no word error, for information |
| `make model` | the Murphi protocol models of every block |
| `make mutants`, `make mutants-rt` | every row of `dv/mutants/mutants.tsv` and `dv/mutants/rt_mutants.tsv`, deliberate one-line test bugs |
| `make coverage` | line, branch and cover point coverage of every block's top-level tests under Verilator, against a 90 % goal, run at each release and each coverage closure |
| `make coverage-rt` | the remote terminal's share of `make coverage` alone |
| `make rt-illegal-sweep` | every one of the 4,096 illegal-command table bits against the remote terminal's model |
| `make synth-lockstep` | synthesis of the whole lockstep comparator for IHP SG13G2, slow corner, 100 MHz |
| `make pnr-lockstep` | synthesis, then layout of the whole lockstep comparator from `syn/ls_config.mk` and `syn/ep_lockstep.sdc`, its sign-off figures, and the routed netlist's equivalence with the RTL |
| `make equiv-synth-lockstep` | equivalence of the lockstep comparator's synthesized netlist with the RTL |
| `make gate-lockstep` | the reset-from-X check and the smoke test's program on the lockstep comparator's synthesized netlist |
| `make lockstep-campaign` | the lockstep fault campaign on many seeds at every `Stagger` (`CAMPAIGN_SEEDS`, `CAMPAIGN_FIRST`, `CAMPAIGN_STAGGERS`, `CAMPAIGN_JOBS`) |
| `make coverage-lockstep` | the lockstep comparator's share of `make coverage` alone |
| `make mutants-lockstep` | every row of `dv/mutants/ls_mutants.tsv`, deliberate one-line test bugs |
| `make test-ls-NAME LS_STAGGER=N` | one lockstep test module on a build with `Stagger` N (1 to 4) |

The bus controller has about 31,000 cells after synthesis and the remote
terminal about 23,000, fewer than 40,000, so `make pnr` and `make pnr-rt`
lay each out whole. The lockstep comparator has about 55,000, and
`make pnr-lockstep` lays it out whole too, because that run finished in
101 seconds with four layout threads. A `make pnr` run took 59 seconds
with four layout threads, synthesis and the routed equivalence check
included. The empty rows of every layout hold the kit's decap cells
(`sg13g2_decap_8`, `sg13g2_decap_4`) and fill cells, placed after routing. The message RAM wrapper `rtl/common/lib/ep_sram_2048x64.sv`
instantiates `RM_IHPSG13_1P_2048x64_c2_bm_bist` when `SYNTHESIS` is defined
and holds a behavioural model otherwise.

## Measured results

### CI

The 90 minutes of `make ci` on 2 cores are shared out as follows: the bus
controller and the remote terminal 30 together (60 processor-minutes), the
lockstep comparator 30 and the time-triggered Ethernet end system 30.

Each run below was made on a clean clone with an empty `HOME` and cores of
its own (`taskset`), on the machine of 8 cores that the project was built on.

| Figure | Aim | Measured | Make target |
| --- | --- | --- | --- |
| the steps of the bus controller and the remote terminal at commit 55c86b4, 2 cores (`taskset -c 0,1`), beside the 6-core run below for its first 6 minutes, `CI_STEPS` and `CI_TEST_TARGETS` set to the two blocks' steps and tests on the command line | 30 minutes and 60 processor-minutes | 16.1 minutes and 31.5 processor-minutes (bus controller 22.6, remote terminal 8.6); 279 passed, 0 failed with 4 listed known failures; every step passed | `make ci` |
| the steps of the lockstep comparator at commit d1964c2, 2 cores (`taskset -c 2,3`), `CI_STEPS` and `CI_TEST_TARGETS` set to its steps and tests; its RTL and tests have not changed since | 30 minutes | 2.0 minutes and 3.9 processor-minutes (test 1.8, formal 1.4, mutants 0.7); 110 passed, 0 failed | `make ci` |
| `.ci/run` for every block at commit 55c86b4, 6 cores (`taskset -c 2-7`), beside the 2-core run above | within CI's two hours | 5.9 minutes and 33.5 processor-minutes; 389 passed, 0 failed with 4 listed known failures; every step passed | `make ci` |

Processor time of each step in the 2-core run of 55c86b4, in minutes
(`build/ci-times.txt`), and the lockstep comparator's from its run of
d1964c2:

| Step | Bus controller | Remote terminal | Lockstep comparator |
| --- | --- | --- | --- |
| lint | 0.0 | 0.0 | 0.0 |
| elab | 0.0 | 0.0 | 0.0 |
| test | 15.9 | 4.6 | 1.8 |
| formal | 2.2 | 0.2 | 1.4 |
| mutants | 4.5 | 3.8 | 0.7 |

The same steps at commit dcc2a83 took 35.7 minutes and 70.0
processor-minutes on 2 cores of this machine, and those of d1964c2 19.4
minutes and 37.4 processor-minutes when they were first measured. The
tests added since dcc2a83 take about 20 seconds of processor time together,
so most of the spread lies in the machine, whose speed varied from one
measurement to the next.

An earlier run of the bus controller's and remote terminal's steps on 2
cores, at commit 94cda46 and on a machine that ran other simulation work
beside it, took 39.3 minutes and 74.1 processor-minutes.

Every test runs once, on the simulator, because that took less processor
time than running the tests under Verilator with coverage. One run of each,
on the same testbenches and a shared machine, gave these figures.

| Run | Processor-minutes |
| --- | --- |
| every test module of both blocks on the simulator (36 runs) | 49.0 |
| the 31 runs that `make coverage` holds, on the simulator | 41.2 |
| the same 31 runs under Verilator with line, branch and cover point coverage | 40.8 |
| the three Verilator builds of `make coverage` | 11.5 |

Under Verilator, the decoder testbench and the remote terminal's random and
found modules (7.7 processor-minutes on the simulator) would have to be
added for every test to run there. Before these changes `make ci` ran the
top-level tests on both simulators, and a run on 8 cores used 180
processor-minutes.

### Bus controller

Rows marked 1.0 give the figure that version 1.0's run printed; the tests
behind them pass in `make ci` on 1.1, and their printed figures were not
read again.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| scheduled start against `T0 + offset` | within one clock | worst 0 clocks over 166 starts (1.0) | `make test-sched` |
| alternate-bus retry start against `D + GAP` | within one clock | worst 0 clocks over 107 retries (1.0) | `make test-retry` |
| retry start after a silent RT with `TIMEOUT` 0 to 33, against `GAP` after the later of `D` and the end of the last word | within one clock | 0 clocks (1.0) | `make test-retry` |
| response time | within one clock | error 0 clocks in 91 responses swept clock by clock (1.0) | `make test-corners` |
| response time and word tags with every RT crossing at exactly ±120 ns in five patterns | within one clock | error 0 clocks in 91 swept responses, tags within one clock (1.0) | `make test-jitter` |
| word tags of RT replies 0.1 % fast and 0.1 % slow | within one clock | within one clock, last `S` up to 41 clocks off the 1280-clock grid | `make test-jitter` |
| decoder word errors, 10,000 words, ±120 ns uniform jitter | 0 | 0 | `make jitter` |
| decoder word errors, 10,000 words in each of the 27 further patterns (every crossing at exactly ±120 ns, and the sender 0.1 % fast and slow) | 0 | 0 in 24 patterns; 117 in `random_sign_transitions`, 48 and 65 in its fast and slow forms | `make jitter`, its patterns run one a process with its seeds |
| largest peak jitter with no word error in any pattern, 2,000 words a pattern, for information | none | about 116 ns, first failure at 118 ns (the three random-sign transition patterns run at 110 to 118 ns, the others at 118 ns, except three not run) | `make jitter-sweep`, its levels run one a process |
| decoder and top-level tests of the bus controller | all pass | 208 passed, 0 failed, with 4 listed known failures (`random_sign_transitions` and its fast and slow forms, and `test_sched.overrun_logged_while_the_earlier_frames_skip_ends_pass`), in the 2-core run of commit 55c86b4 | `make ci` (`ci-test-bc`) |
| line and branch coverage of the bus controller's RTL | 90 % | 98.2 % of 1,332 points after the listed exclusions; 143 of 143 test-plan cover points | `make coverage` |
| formal properties | proved | 36 proved by k-induction, 1 bounded to 18 clocks, and their SVA twins pass on the simulator | `make formal` |
| mutants | every one killed, at most two waived | 26 killed, each by the one test case its row names, 2 proved equivalent (9, 22), 2 waived (21, 32) | `make mutants` |
| protocol models | no error, no deadlock | both pass | `make model` |
| synthesis, IHP SG13G2 slow corner, 64 MHz, built for nine tenths of the period | no negative slack; aim 1.5 ns by the estimate | 31,250 cells (5,779 flops), area 1,000,631 µm² with the RAM macro, met with 1.71 ns by the synthesis estimate at 64 MHz | `make synth` (in `make pnr`) |
| layout, IHP SG13G2, whole block, 64 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | 41,364 cells (fill and decap excluded) with the RAM macro, 1,127,243 µm² in a 1,457,531 µm² core (77.3 %), die 1280 × 1220 µm, and 24,656 decap and 15,603 fill cells; worst setup slack +3.382 ns slow (`chip_time_i[0]` to `u_sched.u_timer.start_reached_q`), +5.250 ns fast; worst hold slack +0.237 ns slow, +0.159 ns fast; 0 router DRC violations, 0 unrouted nets | `make pnr` |
| equivalence, routed and synthesized netlists against RTL | proved | equivalent, 47 outputs and 288 RAM macro pins compared, 0 differences, for each | `make pnr` (`make equiv-routed`), `make equiv-synth` |
| equivalence, the decoder before the split against the split RTL, and the decoder before the tag change against the new RTL, both before the hold changes | proved | equivalent, 155 outputs compared, 0 differences, in each (1.1 before the hold changes) | `make equiv-unit` |
| equivalence, a netlist of the current decoder against its RTL | proved | equivalent, 155 outputs compared, 0 differences | `make synth-unit`, `make equiv-unit` |
| Metal1 rules of the kit's DRC deck on the final GDS, with the decap cells | no violation | 0 markers (the deck's `metal1` table alone, without the density and extra rules) | the kit's `run_drc.py` on the GDS of `make pnr`, run by hand |
| synthesized netlist started from X | every control output known after reset | bus pins known and idle from the first edge after `rst_ni` falls (checked over 616 cycles), AXI valids and readies known and 0 in reset (614 cycles), one write and one read served after reset | `make gate` (`gate-reset`) |
| one BC-RT message on the synthesized netlist | passes | passes: a 4-word BC-RT at offset 0, start deviation 0 clocks, checked against the model | `make gate` (`gate-bc-rt`) |

The five latest paths of `make synth` at the slow corner:

| Slack | Start | End |
| --- | --- | --- |
| 1.71 ns | `u_seq.send_plan_q[1]` | `u_sched.u_aper.earliest_q[23]` |
| 1.78 ns | `u_seq.send_plan_q[1]` | `u_sched.u_aper.earliest_q[24]` |
| 1.79 ns | `u_host.u_regs.sched_cfg_q[32]` | `u_sched.u_timer.start_before_q[63]` |
| 1.84 ns | `u_host.u_regs.sched_cfg_q[32]` | `u_sched.u_timer.start_before_q[62]` |
| 1.90 ns | `sync_i` | `g_bus[1].u_enc.tx_n_q` |

### Remote terminal

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| response time `R - P` against `RESP_DELAY`, 96 replies over 12 values from 320 to 768 and 8 command forms | within one clock | worst deviation 0 clocks | `make test-rt-timing` |
| clocks from a superseding command word leaving the decoder to idle pins on the other bus, 70 cases | at most two | worst 1 clock | `make test-rt-supersede` |
| RT-RT decision, transmitting RT's status at `Q` and at `Q + 1`, `RTRT_TIMEOUT` 256 to 8191 | exact to one clock | exact in 12 cases | `make test-rt-rtrt` |
| word errors of RT words with every zero crossing moved by up to ±120 ns | 0 | 0 in 1,188 words | `make test-rt-jitter` |
| top-level tests of the remote terminal, with the random regression on three seeds | all pass | 71 passed, 0 failed in 20 runs of 18 modules, in the 2-core run of commit 55c86b4 | `make ci` (`ci-test-rt`) |
| constrained-random regression against the model, three seeds of 20 rounds | no mismatch | 223 messages, 0 mismatches | `make test-rt-random` |
| the same, many seeds outside CI | no mismatch | seeds 4000 to 4015 of 30 rounds on the final RTL: 2,194 messages, 13 seeds clean, 3 seeds with 11 mismatches, all three traced to the model (an RT-RT receive ended at `Q` rather than a delivery time later, and a ring pointer cut at a message start), fixed, and those three seeds rerun clean (411 messages); the other 13 were not rerun with the fixed model | `make rt-soak` |
| illegal-command table, all 4,096 bits against the model | all pass | 8 of 8 shares of 512 bits passed | `make rt-illegal-sweep` |
| buffer ownership model (one subaddress, two buffers of two words, four messages) | no error, no deadlock | passes, 49,377 states; four rejected rules each give their counterexample | `make model` |
| buffer manager ownership and lock response, at two subaddresses and up to three words | proved | 7 properties proved by k-induction (depth 8), cover reached, SVA twins pass on the simulator | `make formal` |
| one transmitter at a time, none on a shut-down bus, both buses idle within two clocks of a supersede strobe, one end record for every validated command, each end within 45,343 clocks of the message's last event | proved | 6 properties proved by k-induction (depth 4) on the command unit, message engine and both encoders with the product's widths; SVA twins pass under random traffic on both buses | `make formal` (`formal-rt_msg`, `formal-sva`) |
| mutants, 30 rows | every one killed, at most two waived | 27 killed, each by the one test case its row names, 2 proved equivalent on harnesses of their own (13, 18), 1 waived (2); all 30 in CI | `make mutants-rt` |
| line and branch coverage of `rtl/rt` | 90 % | 99.0 % of 608 points after the listed exclusions (`rtl/common` 94.5 % of 361, reported apart); 155 of 155 test-plan cover points | `make coverage-rt` (in `make coverage`) |
| synthesis, IHP SG13G2 slow corner, 64 MHz, built for nine tenths of the period | no negative slack; aim 1.5 ns by the estimate | 23,209 cells (4,393 flops), area 875,833 µm² with the RAM macro, met with 1.64 ns by the synthesis estimate at 64 MHz | `make synth-rt` (in `make pnr-rt`) |
| layout, IHP SG13G2, whole block, 64 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | 30,206 cells (fill and decap excluded) with the RAM macro, 966,881 µm² in a 1,227,569 µm² core (78.8 %), die 1160 × 1140 µm, and 19,462 decap and 11,358 fill cells; worst setup slack +4.620 ns slow (`chip_time_i[0]` to `g_bus[0].u_dec.pin_time_q[63]`), +5.636 ns fast (`s_axi_wvalid_i` to `s_axi_awready_o`); worst hold slack +0.360 ns slow, +0.161 ns fast; 0 router DRC violations, 0 unrouted nets | `make pnr-rt` |
| Metal1 rules of the kit's DRC deck on the final GDS, with the decap cells | no violation | 0 markers (the deck's `metal1` table alone, without the density and extra rules) | the kit's `run_drc.py` on the GDS of `make pnr-rt`, run by hand |
| equivalence, routed and synthesized netlists against RTL | proved | equivalent, 49 outputs and 288 RAM macro pins compared, 0 differences, for each | `make pnr-rt`, `make equiv-synth-rt` |
| synthesized netlist started from X | every control output known after reset | bus pins known and idle from the first edge after `rst_ni` falls (checked over 616 cycles), `irq_o`, `sync_o` and the AXI valids and readies known (614 cycles), one write and one read served after reset | `make gate-rt` (`gate-rt-reset`) |
| one receive and one transmit message on the synthesized netlist | passes | passes: a 4-word receive on bus A and a 4-word transmit on bus B, checked against the model | `make gate-rt` (`gate-rt-message`) |

The five latest paths of `make synth-rt` at the slow corner:

| Slack | Start | End |
| --- | --- | --- |
| 1.64 ns | `chip_time_i[1]` | `g_bus[0].u_dec.pin_upper_less_q[63]` |
| 1.70 ns | `chip_time_i[1]` | `g_bus[0].u_dec.pin_time_q[63]` |
| 1.76 ns | `chip_time_i[1]` | `g_bus[0].u_dec.pin_time_q[58]` |
| 1.77 ns | `chip_time_i[1]` | `g_bus[0].u_dec.pin_upper_less_q[62]` |
| 1.78 ns | `g_bus[1].u_dec.blank_count_q[0]` | `u_msg.u_end.entry_q[48]` |

### Lockstep comparator

The figures below were measured at `Stagger` 2, `StateWords` 40, a system
response bound `L` of 8 and a core halt bound `H` of 64 in the testbench,
unless a row says otherwise.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| a difference on a compared output reported | within two clocks of core B driving it | reported two clocks after core B drives it; the rollback and its log entry at `t + 3` in every group, at every `Stagger` | `make test-ls-timing`, `make test-ls-rollback` |
| added fetch latency, added load latency | at most one and two clocks | 1 clock for 366 fetches, 2 clocks for 43 loads; stores answered in the clock after their grant | `make test-ls-timing` |
| requests per clock on the system ports | one a clock | the data port granted in 11 consecutive clocks and the fetch port in 2, the core model's limit of two outstanding fetches | `make test-ls-timing` |
| checkpoint duration, first halted clock to the halt release | at most `StateWords + Stagger + n + L + 16` | 80 clocks for 29 stores against 95, 67 for 16 against 82 with responses in the next clock; 90 against 95 and 75 against 82 with every response 8 clocks after its grant | `make test-ls-timing` |
| rollback duration, core B's difference to the halt release | at most `RESET_HOLD + StateWords + Stagger + n + H + 2L + 32` | 58 clocks against 158 and 88 against 194; 86 against 187 for a fault during a drain of 29 stores | `make test-ls-timing` |
| one fault, one rollback | exactly one, every `Stagger` | exactly one for every fault kind on either core at `Stagger` 1 to 4 with `RESET_HOLD` 1 | `make test-ls-stagger1` to `test-ls-stagger4` |
| top-level tests, 17 modules at `Stagger` 2 and `test_ls_stagger` at 1 to 4 | all pass | 110 passed, 0 failed in the `.ci/run` of commit d1964c2 | `make ci` (`ci-test-ls`) |
| random programs with many faults each, against the fault-free run | same memory and state, or the fatal state for a stated reason; every device access as in the fault-free run but for marked repeats | 600 runs, 150 seeds at each `Stagger` from 1 to 4: 8,253 faults injected, 7,031 rollbacks, 224 ends in the fatal state (201 for the rollback limit, 23 for an uncorrectable slot word), 0 failed runs; 16 seeds at `Stagger` 2 in CI | `make lockstep-campaign`, `make test-ls-campaign` |
| protocol models: ordering, device accesses exactly once, no device load before its verdict or ahead of a store, forwarding | no error, no deadlock | 61,398 and 3,869 states, no error; each of the nine rejected rules gives its counterexample | `make model` |
| formal properties | proved | 18 properties proved by k-induction (depth 4 to 20) on the replay and comparator (at `Stagger` 1, 2 and 4), the store buffer and data path, and the checkpoint controller; the forwarding rule bounded to 8 clocks; SVA twins pass under random traffic | `make formal-ls` (in `make ci`) |
| mutants, 30 rows | every one killed, at most two waived | 30 killed, each by the one test case its row names; all 30 in CI, 30 seconds on 6 jobs | `make mutants-lockstep` |
| line and branch coverage of `rtl/lockstep` | 90 % | 99.8 % of 537 points after 21 listed exclusions (`rtl/common` 96.7 % of 30, reported apart); 107 of 107 test-plan cover points; 50 of 56 RTL cover properties of `rtl/lockstep` | `make coverage-lockstep` |
| synthesis, IHP SG13G2 slow corner, 100 MHz, built for nine tenths of the period | no negative slack | 55,179 cells (9,618 flops), area 897,429 µm², met with 1.03 ns by the synthesis estimate; latest path `core_data_addr_i[7]` to `core_data_gnt_o[0]` | `make synth-lockstep` |
| layout, IHP SG13G2, whole block, 100 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | 73,642 cells (fill and decap excluded), 1,108,339 µm² in a 1,685,295 µm² core (65.8 %), die 1340 × 1340 µm, and 44,178 decap and 27,882 fill cells; worst setup slack +1.114 ns slow, +2.649 ns fast (both `core_data_addr_i[22]` to `core_data_gnt_o[0]`); worst hold slack +0.339 ns slow, +0.166 ns fast; 0 router DRC violations, 0 unrouted nets | `make pnr-lockstep` |
| Metal1 rules of the kit's DRC deck on the final GDS, with the decap cells | no violation | 0 markers (the deck's `metal1` table alone, without the density and extra rules) | the kit's `run_drc.py` on the GDS of `make pnr-lockstep`, run by hand |
| equivalence, routed and synthesized netlists against RTL | proved | equivalent, 370 outputs compared, 0 differences, for each | `make pnr-lockstep`, `make equiv-synth-lockstep` |
| synthesized netlist started from X | every control output known after reset | the outputs that `rst_ni` holds low known and 0 from its fall (626 cycles), the other control outputs known and 0 in reset (624 cycles), one write and one read served after reset | `make gate-lockstep` (`gate-ls-reset`) |
| the smoke test's program on the synthesized netlist | passes | passes: memory, slot and device log equal to the instruction-set model | `make gate-lockstep` (`gate-ls-smoke`) |

## Known issues

### Bus controller and remote terminal

| Issue | Reason |
| --- | --- |
| The decoder loses words when onsets and ends, as well as every zero crossing, sit at exactly ±120 ns with random signs: 117 of 10,000 in `random_sign_transitions`, 48 and 65 with the sender 0.1 % fast and slow (all three in `dv/known_failures.txt`), so `make jitter` fails; the jitter sweep's clean level is about 116 ns | where the sync's crossings and the next crossing sit at the limit on one side and the following one on the other, the two readings of a crossing differ by less than a sampling clock, and a chain of them needs a decision that waits for several crossings. Of the 117 lost words of `random_sign_transitions`, 95 carry a Manchester flag (with parity or bit-count flags in 42) and 22 are marked not contiguous with right data; none is missing, extra or valid with wrong data, and the offset forms show the same. The Manchester-error rule for a late mid-bit crossing lost 12 more words at the limit (105 before), because at exactly ±120 ns a valid word and a word with no mid-bit crossing give the same sampled crossings |
| Decoder weaknesses found by reasoning and not measured | one filtered pulse of 4 or more clocks inside a word can move the grid by up to 8 clocks; a bit with no mid-bit crossing whose next crossing is also early by the full limit, and a parity bit with no mid-bit crossing followed by a contiguous word, are not flagged as Manchester errors (the parity check still applies) |
| The decoder jitter patterns use idle gaps of 24 clocks and more, and the bus controller's patterned RT replies give every word's mid-sync crossing the status word's displacement | shorter gaps merge the holds of two responses, which the decoder testbench does not model, and the common displacement keeps the model's `S`, end and `P2` on its 1280-clock grid |
| A response whose sync begins more than 178 clocks after an onset, on a line that has stayed active since, holds a start only from its sync confirmation, so a start can overlap its first 170 or so clocks | noise that outlasts the decision time must not hold a retry (`test_retry.noise_on_failed_bus_leaves_retry_at_timeout_plus_gap`), so the hold cannot last while the line is active; the bound is 185 clocks for a crossing at the pins and 178 for one taken through a low-low stretch, which the decoder takes up to 7 clocks late; the specification states the bound |
| `rst_ni` low across only one rising edge is outside the specifications: a held AXI response is still delivered after such a reset, and the decoder filter's `ChangeMatchesLine_A` fires | the reset synchronizer then gives an internal reset of one clock that begins after `rst_ni` has risen; the specifications require at least two edges |
| The fail-safe of either block cannot trip through the ports | the minimum (43,520 clocks) exceeds the longest legal transmission (42,240 clocks), so their tests force a lower value on an internal net |
| The timing of reset assertion against the RAM macro is not shown by any test | the internal reset is asserted synchronously by design; RTL simulation cannot show setup and hold of an asynchronous input |
| `make jitter` and `make jitter-sweep` were not run as single make commands after the decoder change | the machine was loaded, so their patterns and levels were run one a process with the targets' seeds; three sweep patterns (`uniform_crossings`, `slow_late_crossings`, `sender_slow_uniform_crossings`) were not run at 118 ns |

### Bus controller

| Issue | Reason |
| --- | --- |
| After a flush, a refill and a second flush inside one message, pushes are refused until the owed ends pass | queued entries and flushed entries still owed an end share 32 places, because each owed end needs its descriptor index; the specification states it |
| Push answers while flushed ends pass the retry engine, and aperiodic start times after them, are checked only against model allowances (64 clocks, then 1 to 16 clocks for each end) | the specification gives no figure for the time a flushed end takes; 30 to 40 clocks and then 12 for each end were seen |
| A flush while a hold returns an accepted head spares the head up to 10 clocks after its last fit; the model follows the block within 32 clocks | the specification states that a flush before the head is back in the queue spares it, but gives no figure for the time the return takes |
| 24 line and branch points of `rtl/` are not reached in `make coverage` (98.2 % of 1,332): 18 in the decoder (the held crossing, the late mid-bit and deferred-start paths, the offset clamps and words beyond the jitter limit, which only the decoder testbench drives), the encoder's stop branch (the bus controller ties `stop_i` to 0), `failures` at 0xFFFF (65,535 faults), the frame time at its maximum (2^24 clocks without a tick), an attempt ending with a RAM access pending (a fail-safe trip in a data read), the sequencer's word count held at 63 (the decoder now ends a response after 34 words) and a sequencer event held back by a full log queue (no stimulus found) | `doc/testplan.rst` lists each point with its reason; the decoder's `mid_missed` branch is driven by `test_dec.manchester_error_before_early_crossing` on the decoder testbench, which the coverage run does not include, and that test fails on a copy with the branch tied off |
| The exclusions of retry, sequencer and lookahead points added with the closure tests rest on reading the RTL | no formal proof was run for them |
| Mutants 21 and 32 are waived, not proved | their equivalence proofs on the whole sequencer (25 minutes) and the whole decoder (15 minutes) did not finish |
| A tick that withdraws the entries of the frame it ends logs no `FRAME_OVERRUN` and counts none when it comes while the end records of the frame before are still passing the retry engine (27 to about 46 clocks after the End of a 32-word RT-BC that ran across the previous tick with four entries withdrawn there; `test_sched.overrun_logged_while_the_earlier_frames_skip_ends_pass`, in `dv/known_failures.txt`) | the lookahead slot still holds the earlier frame's withdrawn entries, so the walker has not yet read the ending frame's list and the overrun check sees none of its entries; found by a random probe of the scheduler and not mended |
| After a tick that withdraws unstarted entries, an entry of the new frame with a short offset starts late, by about 11 clocks with one withdrawn entry and up to 63 with eight (offsets of 63 and more start on time), and each such start is logged as `LATE_START`; the specification's list of what delays a start does not name these end records | every end record passes through the retry engine, which holds one message at a time; found by a random probe, no test in the suite measures it |
| The frame model departs from the block in cases that only a random probe of the scheduler reached (mixed and out-of-order lists, early and late ticks, long messages, pushes, flushes and `ENABLE` clears): it counts an overrun only for the frame's last scheduled message, holds a tick's withdrawn ends behind the next frame's entry, ends a descriptor error at its target time instead of at acceptance, and does not predict the `OUT_OF_ORDER` record of an out-of-order entry accepted ahead of a frame that an `ENABLE` clear then drops. `check_late_starts` also counts a retry that starts after the next tick as a late first start | the suite's tests do not reach these cases, and the probe is not part of the suite; the model was not changed |
| End records of entries withdrawn at a tick, and immediate `NEVER_FITS`, `FIT_TIMEOUT` and flush ends, are written only after the message in progress or accepted ends | every end passes through the retry engine, which holds one message at a time; the specification states it |
| A tick that comes earlier than `MINOR_PERIOD` in the 13 clocks in which an aperiodic head takes the place of a waiting next-frame entry makes that entry late: by up to 9 clocks when the head is withdrawn, and by the whole head message when the head was 6 clocks or less from its start (measured in `test_aperiodic.early_tick_swept_across_a_head_taking_the_entrys_place`, each late start logged as `LATE_START`) | the retry engine holds one message at a time, and an armed start that close to the pins is not withdrawn; the specification states both bounds |
| The frame model does not hold the immediate end of an aperiodic head or of a flushed entry until `E + 64 <= L`, so `test_aperiodic.never_fits_heads_pushed_just_before_each_tick` and `heads_flushed_just_before_each_tick` check those records against the log directly | the model predicts such a record up to 72 clocks early where it falls in a frame's last clocks, which the log check's window absorbs elsewhere |
| An entry of the next frame with a descriptor error still ends as `DESC_ERROR` when `CTRL.ENABLE` is cleared in the 6 clocks in which its early offer waits for the retry engine (after a message with health events), although the specification ends it so only when it was accepted before the clear (found by sweeping the clear clock by clock; no test in the suite) | the drop reaches the retry engine one clock after it has chosen the entry's end from its descriptor check. The host cannot see the acceptance, and the entry never starts |
| The stuck-line tests of the bus controller drive the held line from the testbench's noise source, so its pin check of invariant 1 does not see it as a response, and the tests bound the starts themselves | the pin check holds a response until the line goes idle and cannot end it at the decoder's length limit |
| The reference model counts a scheduled message as in progress for `FRAME_OVERRUN` only up to its last word's End or `D`, while the block counts it up to 25 clocks after its last response's line goes idle, or to `D + 87` (measured by sweeping a tick clock by clock, the specification states it) | no test places a tick in that window, so the model was not changed |
| A noise onset shortly before a retry's gap release delays the retry by up to the 193-clock decision time, and by up to about 391 clocks while the line stays active past it | invariant 1 requires the hold; the retry-timing target is met only where no onset falls in that window |
| The log writer's row contents are proved only to 18 clocks from reset | k-induction does not close over the writer's event queue |
| The SVA twins in `dv/formal/sim` do not build under Verilator | Verilator refuses property local variables across a repetition in the consequent, so the twins run on the team's simulator only |
| The layout's GDS has been checked with the Metal1 rules of the kit's DRC deck only, and not with its LVS deck | the router's DRC (detailed routing, and a check of the final layout with fill and decap cells) and the deck's `metal1` table were run; the whole deck was not run on the final layout |
| The 0.2 ns hold margin costs about 6,500 hold buffers (about 9 % of cell area, measured on 1.0) and is not reached at the fast corner (+0.145 ns) | the clock tree's latency spans about 0.16 to 1.03 ns; hold is met at both corners |
| Gate-level runs are zero-delay and hold none of the RTL's internal assertions, and the gate-level BC-RT test runs one message of 4 words | timing is signed off by the layout's static timing, and the netlist carries no assertions; the simulator runs the netlist about 200 times slower under cocotb, so the 32-message test would take hours |
| The equivalence check took 10 minutes to find a planted fault in a probe | its budget is 30 minutes |

### Remote terminal

| Issue | Reason |
| --- | --- |
| Six line and branch points of `rtl/rt` are not reached: the command unit's state default, an end waiting for its last RAM write, a start withdrawn while the previous end is applied, a data word that is not contiguous, a transmitting RT's status sync after `Q`, and a second end queued behind one not yet taken | `doc/rt/testplan.rst` gives each point, the sweeps tried for it and why they did not reach it; the state default cannot be named by the exclusion format |
| The proofs of mutant rows 13 and 18 rest on assumptions read from the RTL: at most one word a bus in 64 clocks, a RAM grant within four clocks with read data two clocks later, and for row 18 that the register is read only in the transmit phase | those neighbour rules are not proved; the proofs fail when the assumptions are loosened, so they are not vacuous |
| The message engine proof assumes the decoders' and the RAM arbiter's rules, observes end records where the engine pushes them and leaves out the rule that no transmission starts on a line another sender occupies; its end bound limits the time between two events of a message, not a whole message | the decoder has no proof; the start rule is checked by the testbench's pin assertions only; 27 lemmas name internal registers of `ep_rt_cmd`, `ep_rt_msg` and `ep_mnch_enc` and must follow their changes |
| The random regression keeps host actions out of the windows where the specification leaves the order free, compares nothing before a mid-traffic reset, supersedes only messages without faults, and has no fail-safe trip or jitter in its mix | those windows and cases are covered by the directed tests only |
| The formal proof of the buffer manager runs at two subaddresses and up to three words, and the `LOCK` rule is proved for ping-pong descriptors only | the proof needs 18 lemmas on internal registers; single and circular modes are covered by simulation only |
| `CurrentNotWritten_A` in `ep_rt_buf` holds by construction | the invariant it names is covered by the formal proof and the model's check of every locked read |
| The tests keep meetings of words on the two buses away from the decoder's delivery time, except in `test_rt_meet` | a decoder delivers the last word on a line about 64 clocks earlier than a word that another word follows; the specification gives both delivery times, but only `test_rt_meet` sweeps meetings across them |
| For a reply cut by a superseding command or `ENABLE`, the log entry's status, word count and data address are not compared with the model | the model does not predict how much of a cut reply reached the pins |
| Not tested: counter saturation, a `LOG_RD_INDEX` write racing an append, the exact cycle at which `irq_o` rises, a counter clear in the same cycle as a counted end | no test was written for them |
| The log's data address is right only if the buffer manager answers a start before the first data word arrives, about 1,280 clocks later | an assertion checks it; the RAM arbiter bounds the buffer manager's wait, but no test loads the RAM to that limit |
| The buffer manager keeps the state of all 64 descriptors in about 1,000 flops, although subaddresses 0 and 31 are never used | the flops were kept regular |
| The remote terminal's log writer, RAM window and register block repeat runs of about 20 to 50 lines of the bus controller's (`ep_host_log`, `ep_host_ramport`, `ep_host_regs`), and `tb_gate_rt_reset.sv` repeats about 58 lines of `tb_gate_reset.sv` | those units read the bus controller's package and entry format, so they could not be reused as they are |
| The final GDS has been checked with the Metal1 rules of the kit's DRC deck only, and the fast-corner hold slack (+0.114 ns) is below the layout's 0.2 ns hold repair margin | the whole deck (without the density and extra rules) was run on the layout before the decoder's hold changes, with decap cells, and its only markers were `metal1_pin_Offgrid` on pin shapes inside the RAM macro's own cells; LVS was not run; hold is met at both corners |
| Gate-level runs are zero-delay, and the gate-level message test runs one 4-word receive and one 4-word transmit | timing is signed off by the layout's static timing; the netlist run took about 8 minutes for those two messages |
| The equivalence check can end undecided on a real fault: an AND swapped for an OR in the routed netlist gave no answer after 177 s in a probe, where an inverted output was found in 140 s | an undecided check fails `make pnr-rt`, so such a fault cannot pass, but the checker does not name it |
| The AXI slave's ready outputs depend on the valid inputs in the same cycle, so the fast corner's latest path runs from `s_axi_wvalid_i` to `s_axi_awready_o` | AXI4-Lite allows it and it meets timing, but the port budget of that path is shared with the master |
| Tests run on seed 1 in CI; the random regression runs three seeds | a seed sweep of the directed tests was not run |

### Lockstep comparator

| Issue | Reason |
| --- | --- |
| A store that finds the store buffer full and is withdrawn at the halt request is not shown by any top-level test | a core that meets the contract never fills the buffer: the halt request rises two clocks after the 27th store is granted, so the buffer peaks at 30 entries (`test_ls_full`); the withdrawal is shown by the protocol model (`NO_WITHDRAW_AT_HALT`) only |
| A store buffer entry whose bit flips after the checkpoint's parity check, during its drain, is written to the system unseen | parity is checked once, in the clock before the drain, as the specification states; the fault campaign leaves such flips out |
| The forwarding property is bounded to 8 clocks from reset, and the checkpoint budget proof takes the drain's length as given | k-induction of the forwarding rule did not close within a CI run's time; the full 32-entry case is covered by its SVA twin in simulation and by the top-level tests |
| The fetch path, the host unit and the top level's reset gating have no formal proof | their rules are covered by the top-level tests and assertions only |
| CI runs the lockstep test modules at `Stagger` 2, and `test_ls_stagger` at 1 to 4 | the other modules were run at 1, 3 and 4 outside CI, and the campaign covers every `Stagger` in `make lockstep-campaign`; coverage is measured at `Stagger` 2 |
| One line and branch point of `rtl/lockstep` (the log's overflow count saturating at 65,535) and 6 of its 56 RTL cover properties are not reached: a self-test that expires after 256 clocks, the saturation, a self-test entry dropped for the last free log place, a refused device fetch behind a system fetch, a fetch answered with an error, and a full store buffer | `doc/lockstep/testplan.rst` (Coverage) lists each with its reason and the stimulus it needs; no legal stimulus fills the buffer |
| The 0.2 ns hold margin costs 10,477 hold buffers (most of the growth from 55,179 to 73,642 cells) and is not reached at the fast corner (+0.166 ns) | hold is met at both corners |
| The latest path at both corners runs from `core_data_addr_i` to `core_data_gnt_o[0]` through the region decode in one clock | the store grant is given in the clock the store is presented, as the specification requires; it meets timing but uses both port budgets |
| The layout's GDS has been checked with the Metal1 rules of the kit's DRC deck only, not with the rest of the deck or its LVS deck; the gate-level runs are zero-delay and at the default `Stagger` and `StateWords` | the router's DRC and the deck's `metal1` table were run; timing is signed off by the layout's static timing |
| `syn/ls_signoff.mk`, `dv/lockstep/coverage.mk` and `tb_gate_ls_reset.sv` repeat the shape of the remote terminal's files | the recipes read each block's own variables |
| Tests run on seed 1 in CI | a seed sweep was run for the random fault modules only (`LS_RANDOM_SEEDS`, 160 runs) and for the campaign |
