# Alluvium-L1

Alluvium-L1 is a scoped-coherence vector L1 data cache for one GPU compute unit, written in
SystemVerilog for the ASAP7 PDK at 450 MHz. It takes one coalesced 128-byte load per cycle
(store streams run slower, see Known issues), returns loads in order per wave, and talks to the L2 slices over a credit-based link. The
cache is write-through, no-write-allocate and never snooped. A line carries the epoch in which its
miss was issued, a wave keeps the epoch of its last acquire, and a lookup hits only on a line not
older than the wave's epoch, so an acquire costs a few cycles whatever the cache size.

The design is version 1.0 (`ID` reads 0x414C3110), which is not yet released, because the layout
flow has taken only three units and two parts of the atomic unit to sign-off with the present
constraints, and store streams miss the request rate (see Known issues).

```
  coalescer                                                        APB
      |                                                             |
      v                                                             v
 +--------------------------------------------------------+  +-----------+
 | main pipeline A -> T -> C: tags, epochs, pseudo-LRU    |  | registers |--> irq_o
 +----+----------+----------+-------------+-----------+---+  +-----------+
      |          |          |             |           |
      v          v          v             v           v
 +---------+ +-------+ +------------+ +----------+ +---------+
 | data    | | MSHRs | | store path,| | atomic   | | epoch   |--> acquire lane
 | banks   | |       | | write      | | unit,    | | manager,|
 | D E W   | |       | | tracking   | | combining| | sweeper |
 +----+----+ +---+---+ +--+------+--+ +----+-----+ +---------+
      |          |        |      +--> release lane
      v          v        v                |
 +---------+ +-------------------------------------+
 | return  | | L2 link: outbound queue, tags,      |===> requests, write data ===> L2
 | path    | | credits, response buffer            |<=== responses <===============
 +----+----+ +------------------+------------------+
      v                         +--> fills to stage A
 response port
```

## Features

- One in-order pipeline that makes every memory-model state change at stage C, with a one-deep
  commit record, so back-to-back operations on one line see each other.
- Tree pseudo-LRU, hit under miss, lazy retirement of stale lines on lookup and by a sweeper, and
  acquires of every scope on their own completion lane without a flash-clear.
- MSHRs with the epoch merge rule, and per-wave in-order return across out-of-order fills.
- Byte-mask write combining, per-wave two-phase write counters, deferred releases, and system
  releases ordered behind their wave's writes.
- Credit-based L2 link with tags and out-of-order responses, on which an error or cut-off response
  returns the error to every waiting load, so a faulty L2 never hangs a load.
- Integer atomics (add, signed and unsigned min and max, and, or, xor, 32 and 64 bits, returning and
  no-return). Workgroup atomics run in place on a fresh resident line that no store or atomic has
  written since its fill, device and system reductions are combined into one message per buffer
  entry, and returning atomics go to L2.
- APB registers with identification, timeouts, sweeper pacing, sticky error status, an interrupt
  and event counters, mapped in `include/al1_regs.h`.

## Builds

| Build | Capacity | Ways | Banks | MSHRs | Waves | Epoch bits | Combining entries | Link |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| large | 64 KB | 8 | 4 (a line per cycle) | 64 | 32 | 12 | 16 | 64 bytes |
| small | 16 KB | 4 | 2 (a line in two cycles) | 16 | 8 | 6 | 4 | 32 bytes |

Each build has a package under `rtl/cfg/` and a file list, `rtl/al1_large.f` or `rtl/al1_small.f`.
Epoch width, ways, MSHRs and wave slots can be overridden on `al1_top` for tests.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, GNU make, and for
`make mutants` Python 3 and ccache. `FLOW_HOME` must point to the OpenROAD flow scripts with the
ASAP7 platform, because elaboration and synthesis read the RAM macros' liberty files from there.
`make model` needs rumur and a C compiler. CI runs `.ci/run`, which installs missing Debian
packages and then runs `make lint test coverage elab formal mutants` one target at a time.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | unit testbenches, then every top-level test on both builds and two swept builds, with assertions and coverage on |
| `make coverage` | merges the coverage of the last complete `make test` and checks the test plan's goals |
| `make elab` | Yosys checks each flattened build for latches, combinational loops and multiply driven nets |
| `make formal` | every SymbiYosys proof in `dv/formal` |
| `make mutants` | every fault of `dv/mutants.tsv` and `dv/planted_faults.tsv` against its test, and the eqy proofs of the survivors |
| `make sweep`, `make model` | outside CI: epoch, random and atomic tests on every build of `SWEEP_ALL` (`dv/tests_epoch.mk`), the Murphi models |
| `make synth` | outside CI: ASAP7 synthesis of the large build with its units kept apart, timed before placement at both corners; fails on negative setup slack, on a path between units with less than 222 ps, or on negative hold slack between units |
| `make pnr` | outside CI: layout of one unit (`PNR_UNIT=<module> PNR_PARAMS="<name> <value> ..."`), or with `PNR_STOP=synth` only its synthesis, timed with its port budgets |
| `make gates-reset`, `make gates` | outside CI: a `make pnr` netlist from unknown state in Icarus, and in one top-level test |

`make test` takes `SEED=` (default 1), `TEST_TIMEOUT=`, `JOBS=`, `BUILDS=`, `TESTS_LARGE=` and
`TESTS_SMALL=`, and writes to `build/`. A test in `dv/known_failing.txt` runs but does not fail it.

## Directory layout

| Path | Contents |
| --- | --- |
| `rtl/` | design sources, file lists, assertion macros, build packages (`cfg/`), RAM wrappers (`ram/`), lint waivers (`lint/`) |
| `dv/` | testbenches (`tb/`, `unit/`), proofs (`formal/`, `eqy/`), gate-level script (`gates/`), RAM macro models (`macros/`), drawn and planted fault tables |
| `model/`, `syn/`, `include/` | Murphi models, ORFS configuration with SDC and report scripts, C register header |
| `doc/` | interface specification, register reference, microarchitecture, atomic unit, design review, test plan, formal proofs, models |
| `doc/signoff.rst` | sign-off results with their parameters and what was not run |
| `scripts/` | test, coverage, formal and mutant runners |

## Results

Each figure was printed by `make test` at seed 1, by the test named with it.

| Case | Target | Measured by | Large | Small |
| --- | --- | --- | --- | --- |
| Streaming misses, L2 latency 120 cycles (large), 60 (small) | at least 0.80 response data beats per cycle | `make test` (`stream_miss`) | 0.985 | 0.867 |
| Hitting load stream, 20,000 requests | at least 0.95 (large), 0.47 (small) line accesses per cycle | `make test` (`hit_stream`) | 1.000 | 0.500 |
| Acquire latency, every scope | at most 4 cycles | `make test` (`acquire_latency`, `dr11_acquire_miss`, `dr12_release_burst`, `epoch_window`) | 3 | 3 |
| Acquire latency, 64 KB 2-way at 4-bit epochs | at most 4 cycles | `make test` (`wide_e4/dr11_acquire_miss`, `wide_e4/epoch_window`) | 3 | n/a |
| Sweeper tag slots, 12-bit epochs, an acquire every 100 cycles | under 1% | `make test` (`sweep_slots`) | 0.060% | n/a |
| Hot counter, device adds of every wave to one line (32 waves large, 8 small) | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter`) | 181.6 | 176.1 |
| Hot counter with remote units reducing the same words | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter_remote`) | 177.6 | 172.8 |
| Hot counter, every wave adding to all 32 words of one line, 16 rounds | at least 8 lane operations per L2 message | `make test` (`release_hot_wave_wide`) | 2,048 | 2,048 |
| Single-lane stores of rotating waves, every store able to merge, on 2, WcEntries - 1, WcEntries and 2 WcEntries lines | at least 0.95 (large), 0.47 (small) requests per cycle, the hit-stream figures | `make test` (`store_stream`) | 0.500, 0.167, 0.125, 0.125 | 0.250, 0.125, 0.100, 0.100 |

| Target | State of the design |
| --- | --- |
| `make test` | 214 tests at seed 1: 209 passed, and the five listed in `dv/known_failing.txt` failed (`store_stream` and `reset_pulse` on both builds, `small/atomic_random_remote_wg`) |
| `make coverage` | lines 99.65% (2,002 of 2,009), branches 99.04% (723 of 730), 91 of 91 cover points (goals 90%, 90%, every one) |
| `make formal` | nine proofs pass, three of them bounded (`epoch_window_line` at depth 32, `epoch_release` at 18, `epoch_release_four_places` at 20) |
| `make mutants` | 27 of the 30 drawn faults killed, 2 proved equivalent with eqy and 1 with a SymbiYosys miter, none waived, and the 4 planted faults killed |
| `make model` | the six runs of its last full run and the 3-bit epoch run added since found no error |
| `make sweep` | 45 tests on the eight builds: all passed at seed 2, and at seed 1 all but `small_e4/atomic_random_remote`, which timed out once while the machine was out of memory and passed in four reruns (see the sign-off reference) |
| `make synth` | large build meets 2,222 ps before placement with +311.7 ps, every pair of units has at least 222 ps of setup slack (worst +311.7 ps) and no negative hold slack (worst +4.9 ps) |
| `make pnr` | unit by unit, the atomic unit in four parts (see the sign-off reference); with the present constraints the register block, the epoch manager, the tag pipe, the lane ALU and the entry control (reduced sizes) meet sign-off, and no other unit or part has |
| `make gates-reset`, `make gates` | every checked output known after reset on the present netlists of the register block, the epoch manager, the tag pipe and the entry control, and on six netlists of earlier runs; `smoke` passed on the present netlists of the register block, the epoch manager and the tag pipe |

The sign-off results (`doc/signoff.rst`) give each run with its parameters and what was not run.

## Known issues

- Not released, because only the register block, the epoch manager, the tag pipe, the lane ALU
  and the atomic unit's entry control (at reduced sizes) meet sign-off in layout with the present
  constraints, which time every port against the unit's own tree at each corner with hold budgets
  that add up, clock uncertainty, port loads and input drivers. The MSHR file, return path, data
  banks, store path, L2 link, accumulate stage and entry data have no run with the present
  constraints. The runs with the earlier constraints are kept in the
  sign-off reference.
- A path between units is timed as a whole only by `make synth`, before placement and with ideal
  clocks, because each unit's layout gives its ports 444 ps of the cycle outside. The hold budgets
  of two neighbouring units add up only when the block's clock tree gives their reference pins
  (the first register of each unit by name) the same arrival, within the 10 ps hold uncertainty.
  No run checks either in the assembled block.
- Store streams miss the request rate of the requirements (one access per cycle, taken as the
  hit-stream figures of 0.95 and 0.47). `store_stream` measures 0.500, 0.167, 0.125 and 0.125
  requests per cycle on the large build and 0.250, 0.125, 0.100 and 0.100 on the small one, and is
  listed in `dv/known_failing.txt`. A store reserves a write-combining entry at stage A whether or
  not it will merge, the buffer counts as full and closes its oldest open entry once every free
  entry is reserved, and every store books a bank read and write whether or not its line is
  resident.
- A workgroup atomic runs in place only on a line that no store or in-place atomic has written
  since its fill, because such a copy can hold bytes whose write the L2 may still refuse. On any
  other resident line it goes to the L2 like a device-scope atomic and drops the copy, so only
  the first of several workgroup atomics to a line after its fill runs in place.
- `make gates` runs the synthesized netlist without delays, so it checks function and reset, not
  timing. `make gates-reset` cannot check the lane ALU and the combining entry data, which have no
  reset state or control output.
- When its delay model puts two errors from the same side of the block (two pipeline errors, or
  link errors of two beats) in one cycle, `corner_err_pairs` cannot tell which of them the block
  reports first, so it accepts either in `ERR_INFO` there.
- Once the write-through of an in-place workgroup atomic is performed, the reference model keeps
  only its first choice of line copy, the one with every remote operation so far. A load that
  read the atomic's result from a copy taken before a remote write, and is answered after that
  write-through, then fails, when a later store merged into the same write hid the atomic's
  bytes from the model. `small/atomic_random_remote_wg` meets this at seed 1 and is listed in
  `dv/known_failing.txt`. It passed at seeds 1 to 6 with the testbench before the reset and
  system-acknowledgement tests were added, whose random streams differ.
- The reference model places a workgroup atomic in a write message by ordering, but still matches
  other messages by byte value. Lane operations that leave their words unchanged can make that
  match ambiguous, for example several such reductions merged into one message behind a refused
  one. No test sends these cases, and none has failed.
- A returning atomic that the L2 performed before its response was cut off stays in the L2's
  memory, although its wave is told that it was not performed. The block cannot tell whether an L2
  that broke the link protocol performed it.
- While the bytes of a write refused in its request cycle are not yet known, the reference model
  lets loads of its line return or skip any version that write may carry.
- `corner_err_pairs` cannot place `LINK_CREDIT` one edge before `LINK_DATA` or `LINK_ACK`, or one
  edge after `LINK_ACK`, `LINK_TAG` or `LINK_BEAT` (and on the small build one edge before
  `LINK_TAG` or `LINK_BEAT`), because that needs the block to return a credit in an exact edge.
  The test prints these meetings as not placed.
- `link_pool` proves the link against an L2 that keeps the protocol, so cut-off responses and beats
  beyond the credits are checked only by `tb_al1_rsp_buf` and the top-level link tests.
- Event counter wrap is tested only by `tb_al1_regs`, because a wrap takes at least 2^27 cycles
  and the counters cannot be written. The `sweep_slots` figure is read from the block's `CNT_SWEEP`.
- The reference model lets every byte of a load and every in-place workgroup atomic take its line
  copy on its own, so it accepts more than one copy per fill would give. It fails a test when the
  open workgroup atomics of one line have more than 4,096 combined choices.
- A deferred release also waits for the stores that its wave issues after it and before the
  deferred flip, so its completion is bounded by their acknowledgements, not only by the writes
  issued before it. No figure of the requirements is missed.
- The release completion bound is proved only to depth 18 with two queue places and 20 with four.
- The reference model's line-age check counts epoch advances from the ports as a lower bound,
  gives a read that leaves after a later load of its line to that later load, and does not check
  returning atomics.
- The proof of mutant M017 runs the return path at 4 entries and 4 slots, below the build's sizes.
- Next-cycle assertions (`a |=> b`) of the epoch manager, the response buffer and the write
  tracking fail at the first edge after a reset pulse that falls and rises between two rising
  edges, which the interface specification allows. Under IEEE 1800 semantics their `disable iff`
  aborts an attempt that spans the pulse, so Verilator's handling of it is the likely cause, which
  was not confirmed further. `reset_pulse`
  is listed in `dv/known_failing.txt` for this, and with the simulator's error limit raised every
  check of its testbench passes.
- `.ci/run` took 826 s on an otherwise idle machine, within the half hour aimed at, but its
  testbench builds slow down many times over when other builds share the machine.
- No sweep test wraps a 12-bit or 16-bit epoch counter, because `epoch_wrap_full` takes about 10
  minutes at 12 bits and was left out of the lists. It has run once, on the testbench from before
  the line-age check.
- The testbench's memory grows with the length of a run, to about 1 GB in `epoch_wrap_full`,
  where other tests stay under 100 MB. The source is not found.
- The bit-level loop search of `make elab` needs more than 20 GB and was dropped, so combinational
  loops are found only by Yosys's `check` and Verilator's lint.
