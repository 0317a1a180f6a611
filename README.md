# Alluvium-L1

Alluvium-L1 is a scoped-coherence vector L1 data cache for one GPU compute unit, written in
SystemVerilog for the ASAP7 PDK at 450 MHz. It takes one coalesced 128-byte line request per
cycle, returns loads in order per wave, and talks to the L2 slices over a credit-based link. The
cache is write-through, no-write-allocate and never snooped. Coherence rests on the scoped memory
model. Each line carries the epoch in which its miss was issued, each wave keeps the epoch of its
last acquire, and a lookup hits only on a line that is not older than the wave's epoch, so an
acquire costs a few cycles whatever the cache size.

```
  coalescer                                                   APB
      |                                                        |
      v                                                        v
 +-------------------------------------------------+     +-----------+
 | main pipeline  A -> T -> C                      |     | registers |--> irq_o
 | tags, epochs, valid bits, pseudo-LRU            |     +-----------+
 +----+------------+---------------+------------+--+
      |            |               |            |
      v            v               v            v
 +----------+  +-------+  +----------------+  +----------+
 | data     |  | MSHRs |  | store path,    |  | epoch    |
 | banks    |  |       |  | write tracking |  | manager, |
 | D  E  W  |  |       |  |                |  | sweeper  |
 +----+-----+  +---+---+  +---+--------+---+  +----+-----+
      |            |          |        |           |
      |            |          |        v           v
      |            |          |   release lane  acquire lane
      v            v          v
 +----------+  +------------------------+
 | return   |  | L2 link                |===> request, write data ===> L2
 | path     |  | outbound queue, tags,  |<=== responses <=============
 +----+-----+  | credits, response      |
      |        | buffer                 |
      v        +-----------+------------+
 response port             |
                           +--> fills to stage A
```

## Features

- One in-order pipeline in which every state change of the memory model is made at one stage,
  with a one-deep commit record so that back-to-back operations on one line see each other.
- Per-way tag and epoch arrays, tree pseudo-LRU, hit under miss, and lazy retirement of stale
  lines on lookup and by a background sweeper.
- Acquire of every scope completes on its own lane without a flash-clear. The epoch counter
  advances only when a miss was issued in the current epoch, and old wave epochs are clamped
  forward.
- MSHRs with the epoch merge rule, and closing of an MSHR when a store or a newer miss meets it.
- Per-wave in-order return across hits and out-of-order fills, with shared data slots for merged
  misses.
- Byte-mask write combining, stores that update resident lines, per-wave two-phase outstanding
  write counters, deferred releases, and system releases ordered behind their wave's writes.
- Credit-based L2 link with a tag per request and out-of-order responses. A data response with
  the error flag returns the error to every waiting load, and a response that is cut off by a beat
  that does not continue it completes with the error flag, so a faulty L2 never hangs a load.
- Integer atomics (add, signed and unsigned min and max, and, or, xor, at 32 and 64 bits,
  returning and no-return). Workgroup atomics on a fresh resident line run in an in-place ALU and
  are written through. Device and system no-return atomics merge in a reduction combining buffer
  and leave as one message per entry. Returning atomics go to L2 and their old values return in
  per-wave order.
- APB register block with build identification, the write-combining and combining timeouts,
  sweeper pacing, sticky error status with the failing line, an interrupt and event counters.
  The register map is in `include/al1_regs.h`.

## Builds

| Build | Capacity | Ways | Banks | MSHRs | Waves | Epoch bits | Link |
| --- | --- | --- | --- | --- | --- | --- | --- |
| large | 64 KB | 8 | 4 (a line per cycle) | 64 | 32 | 12 | 64 bytes |
| small | 16 KB | 4 | 2 (a line in two cycles) | 16 | 8 | 6 | 32 bytes |

The combining buffer holds 16 entries in the large build and 4 in the small one.

Each build has its own parameter package under `rtl/cfg/` and its own file list, `rtl/al1_large.f`
or `rtl/al1_small.f`. Epoch width, ways, MSHRs and wave slots can be overridden on `al1_top` for
tests.

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy and GNU make.
`FLOW_HOME` must point to the OpenROAD flow scripts with the ASAP7 platform, because elaboration
and synthesis read the liberty files of the RAM macros from there. `make mutants` also needs
Python 3 and ccache, and `make model` needs rumur and a C compiler. CI runs `.ci/run`, which
installs the Debian packages that are missing and then runs

```
make lint test elab coverage formal mutants
```

one target at a time, printing the time each one took. Its last line is the count of `make test`.
`make coverage` is not in that command yet, because its cover point goal is not met (see the known
issues).

| Target | What it does | Time |
| --- | --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build | 28 s |
| `make test` | unit testbenches, then every top-level test on both builds and on two swept-parameter builds, with assertions and coverage instrumentation on | about 15 min |
| `make elab` | Yosys reads both builds side by side and checks each flattened design for latches, combinational loops and multiply driven nets (undriven nets fail `make lint`) | about 21 min (small build about 4 min) |
| `make formal` | every SymbiYosys proof in `dv/formal` (see the formal proofs reference) | about 6 min |
| `make mutants` | every fault of `dv/mutants.tsv` against its test, and the eqy proofs of the faults no test can catch | about 8 min |
| `make coverage` | merges the coverage data of the last complete `make test` and checks the line, branch and cover point goals of the test plan | 6 s after `make test` |
| `make sweep` | the top-level random tests at every swept parameter value (outside CI) | |
| `make model` | the Murphi models of the protocol and of the main pipeline under rumur (outside CI) | about 8 min |
| `make synth` | ASAP7 synthesis of the large build and slow-corner timing before placement (outside CI) | |
| `make pnr` | the stock OpenROAD flow for one unit, `PNR_UNIT=<module>` with `PNR_PARAMS="<name> <value> ..."`, to a routed layout and its sign-off checks (outside CI) | |
| `make gates-reset`, `make gates` | the synthesized netlist of a `make pnr` run from unknown state in Icarus, and one top-level test with that netlist in place of the unit (outside CI) | |

The times were measured on an 8-core machine shared with other builds: `make lint` in a run of
`.ci/run`, `make formal` (four proofs at a time) and `make mutants` on their own, `make test`
before its builds and tests were scheduled as they are now, and `make elab` one build at a time
with the machine loaded by other builds (load average 12 to 24 on 8 cores), where the large
build took 15 min of processor time. A complete `.ci/run` of this command has not been timed.

`make test` takes `SEED=` (default 1), `TEST_TIMEOUT=` in seconds per test, `JOBS=` for the
cores that the testbench builds and the tests share, and `BUILDS=`, `TESTS_LARGE=` and
`TESTS_SMALL=` to run part of the list. At most two testbenches build at once, and the tests of
each one start as soon as it is built. Results go to `build/`. A test listed in
`dv/known_failing.txt` still runs and prints its failure, marked as a known issue, but does not
fail the run. Every test runs in its own process of the testbench, so that the C++ compiler builds
each one apart.

## Directory layout

| Path | Contents |
| --- | --- |
| `rtl/` | design sources, file lists, assertion macros |
| `rtl/cfg/` | parameter package of each build |
| `rtl/ram/` | RAM wrappers |
| `rtl/lint/` | Verilator waivers |
| `dv/tb/` | top-level testbench, coalescer and L2 models, reference model, epoch window monitor, cover points, tests |
| `dv/unit/` | unit testbenches |
| `dv/formal/` | proof harnesses and SymbiYosys files |
| `dv/eqy/` | equivalence proofs of mutants that no test can catch |
| `dv/gates/` | gate-level check script |
| `dv/macros/` | behavioural models of the ASAP7 RAM macros for simulation |
| `model/` | Murphi models and their run script |
| `syn/` | ORFS configuration, SDC and report scripts |
| `include/` | C register header |
| `doc/` | interface specification, register reference, microarchitecture, atomic unit, design review, test plan, formal proofs, models |
| `scripts/` | test, coverage, formal and mutant runners |

## Measured results

Each figure was printed by `make test` (seed 1) on both builds. The test that measures it is named
in the table.

| Case | Build | Target | Measured by | Value |
| --- | --- | --- | --- | --- |
| Streaming misses, L2 latency 120 cycles | large | at least 0.80 response data beats per cycle | `make test` (`stream_miss`) | 0.985 |
| Streaming misses, L2 latency 60 cycles | small | at least 0.80 response data beats per cycle | `make test` (`stream_miss`) | 0.867 |
| Hitting load stream, 20,000 requests | large | at least 0.95 line accesses per cycle | `make test` (`hit_stream`) | 1.000 |
| Hitting load stream, 20,000 requests | small | at least 0.47 line accesses per cycle | `make test` (`hit_stream`) | 0.500 |
| Acquire latency, every scope | large | at most 4 cycles | `make test` (`acquire_latency`, `dr11_acquire_miss`, `dr12_release_burst`, `epoch_window`) | 3 |
| Acquire latency, every scope | small | at most 4 cycles | `make test` (`acquire_latency`, `dr11_acquire_miss`, `dr12_release_burst`, `epoch_window`) | 3 |
| Acquire latency, 64 KB 2-way at 4-bit epochs | large | at most 4 cycles | `make test` (`wide_e4/dr11_acquire_miss`, `wide_e4/epoch_window`) | 3 |
| Sweeper tag slots, 12-bit epochs, an acquire every 100 cycles | large | under 1% | `make test` (`sweep_slots`) | 0.060% |
| Hot counter, 32 waves of device adds to one line | large | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter`) | 180.6 |
| Hot counter, 8 waves of device adds to one line | small | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter`) | 177.5 |
| Hot counter with remote units reducing the same words | large | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter_remote`) | 176.1 |
| Hot counter with remote units reducing the same words | small | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter_remote`) | 175.9 |

`make formal` proves eight properties at small sizes, listed in the formal proofs reference, with
six unbounded proofs and two bounded ones (`epoch_window_line` at depth 32, `epoch_release` at
depth 20). `make model` checks six model configurations. Each finishes within 300 s of processor
time.

### Mutants

`dv/mutants.tsv` holds one-line faults planted on purpose, as deliberate test bugs. Each was drawn
with `shuf` from the lines of the units, half of them in control logic, and its fault was picked
from a fixed list of operators. `make mutants` copies the repository to `build/mutants` and
rewrites the line of every row there so that `+mutant=<id>` selects its fault at run time, so each
testbench is built once. A row whose line cannot be rewritten that way gets a copy of its own.
Every test first runs without a fault and must pass, and then each row runs its own test with its
fault. A row is killed when its test fails, by a check, an assertion or the cycle watchdog. A
build error, a wall-clock time-out, a row whose text is no longer found near its line, or a
survivor that has neither a passing eqy proof in `dv/eqy` nor one of the two waivers in
`dv/mutants_waived.txt` fails the target.

| Outcome | Rows |
| --- | --- |
| killed | 26 |
| survived, proved equivalent with eqy | M005 (reset value of the assembly error flag, response buffer at 4 MSHRs, 4 write tags and 2 response lines, proved from reset), M026 (sweeper debt compare, epoch manager at the small build's sizes) |
| survived, waived | M017, M028 (reasoned from the code, not proved, see `dv/mutants_waived.txt`) |

Every row ran at seed 1 in `make mutants`. M030 left the table because its line is gone, and M033
was drawn in its place.

### Coverage

`make coverage` counts only the tests that passed. Its script was run by hand on the data of a
full `make test` at seed 1, made before the cover points of the link beat error and of the
running-block review rows RR-1 to RR-5 and their three tests (`cover_link_beat`,
`cover_atomic_errors`, `cover_atomic_paths`) were added. `make coverage` itself refuses that run,
because it did not complete. Twelve tests failed in it and were not counted: the nine listed in
`dv/known_failing.txt` and the three tests of the `wide_e4` build, whose compiler was killed when
the shared machine ran out of memory. The script took 6 s.

| Measure | Hit | Total | Goal |
| --- | --- | --- | --- |
| Lines of `rtl/` | 1,772 | 1,782 (99.4%) | 90% |
| Branches of `rtl/` | 640 | 648 (98.8%) | 90% |
| Cover points of the test plan at that time | 79 | 79 | every one |

`cov_dr4_wc_data_pending` was hit once, by `cover_scopes` on the small build. The eight cover
points added since have not been through a full `make test`, so the goal of every cover point hit
is not shown for the present plan of 87.

## Known issues

- Timing at 450 MHz is not signed off. The best figure of `make synth` for the whole large build
  is a worst slack of -529.5 ps at 2,222 ps (about 379,000 cells), measured before the return
  path's output choice was pipelined and before the atomic unit was added, with every failing
  endpoint in that output choice. On the current design `make synth` has not completed: its one
  run was stopped by the kernel for memory after 81 minutes on a machine shared with other
  builds. Before that run the combining buffer's data were an unpacked
  array, which Yosys took for a 16,384-bit memory that the flow refuses, and they are now a packed
  array. The synthesis step of `make pnr` at the large build's parameters met 2,222 ps at the slow
  corner before placement, with 444 ps input and output budgets, for `al1_epoch_mgr` (4,523 cells,
  +884.9 ps), `al1_tag_pipe` (16,887 cells and 8 macros, +325.3 ps), `al1_mshr` (27,681 cells,
  +564.2 ps) and `al1_link` (40,635 cells, +943.2 ps). These figures cover paths inside each unit
  only. The combining accumulate path of design review DR-13 has no figure, because the synthesis
  of `al1_atomic` did not finish.
- No layout has completed. `make pnr PNR_UNIT=al1_epoch_mgr` at the large build's parameters
  (4,936 cells after placement) reached detailed routing and stopped there with 212 violations
  left in the second router iteration. After clock tree synthesis, with global-route parasitics,
  its slack was +604.9 ps setup and +1.2 ps hold at WC, and +993.5 ps setup and +13.5 ps hold at
  BC. `make gates-reset` passes on the synthesized netlists of `al1_epoch_mgr`, `al1_mshr` and
  `al1_link` (for the link, `link_wd_last_o` is left out because it is registered with the write
  data and read only with `link_wd_valid_o`). `make gates` has not been run.
- `make coverage` is not in CI because its cover point goal is not met (see Coverage above).
- `link_ack_error` on the small build passed before a write tag acknowledged with an error was
  held until its invalidate, and now fails, because the changed timing exposes a fault of the write
  tracking. It keeps one error bit per wave and phase, and a release reports only the bit of its
  own phase. When an error of the newer phase arrives just before an older release completes, that
  release reports it (correctly, as the first release to complete after it), but the bit of the
  newer phase stays set and a later release reports the same error again. The fix is one error bit
  per wave, cleared by the release that reports it. It is listed in `dv/known_failing.txt` and is
  the first fault to fix. `link_ack_storm` on the small build likely fails on the same fault.
- These tests fail and are listed in `dv/known_failing.txt` with their reasons: `overcredit` on
  both builds (the large build sees an error the reference model does not expect, and on the
  small build the test cannot use up the L2's real credits), `link_beat_break` on both builds (the
  load after a cut-off response does not read the L2 again), `link_ack_storm` on the small build
  and `atomic_ack_error` on the large build (a release completes with an error the reference
  model does not expect), and `atomic_ret_error` on both builds. None of these has been traced to
  the design or to the testbench yet.
- `make sweep` has not been run to completion. Its builds ran out of memory on a shared machine.
  The two swept builds of `make test` (`wide_e4` and `small_e16`) pass.
- The response buffer keeps one extra line without data for responses that are cut off by a beat
  that does not continue them. A second cut-off while the fill of the first still waits for stage
  A keeps its own line, and a response that then starts while every line is taken completes with
  the error flag, or is dropped and never completes if the extra line is taken as well. Only an
  L2 that breaks the link protocol twice in quick succession can cause it.
- A load accepted within 16 cycles of a failed write's acknowledgement may return the failed
  bytes. Under a storm of error acknowledgements the invalidates wait behind fills at stage A, so
  that bound is not guaranteed.
- The specification leaves open whether a release of a wave reports the data error of one of its
  returning atomics. The reference model accepts either.
- The reference model cannot order a remote operation against a pending workgroup atomic, so the
  tests keep remote units off the lines that workgroup atomics use.
- The release completion bound of the formal proof `epoch_release` (9 cycles after the last
  acknowledgement) holds with the release lane always ready and a deferred phase flip admitted at
  once, and system releases are left out. No concurrent assertion checks it in simulation.
- The check of line epochs at stage C and the testbench monitor see a line only when it is read.
  A line whose age has wrapped a whole counter range reads as young again, so only the formal
  proof `epoch_window_line` (4 sets, bounded at depth 32) tracks a line's true age.
- Mutants M017 and M028 are waived by reasoning from the code, not by proof.
- CI is expected to take more than the half hour aimed at. Most of `make elab` is still Yosys's
  check, in its exact model of the byte-masked multiplexers and demultiplexers of the
  write-combining and combining buffers, which it builds in time that grows with the square of
  their width. `make test` and `make elab` are not run side by side in `.ci/run`, because two
  testbench builds (up to about 4 GB each) and the check of both builds (6.4 GB for the large
  one and 3.1 GB for the small one) would pass the 16 GB that CI may take. `make formal` next to
  `make mutants` has not been measured. The bit-level loop search that elab ran before the
  atomic unit was merged needs more than 20 GB and was dropped, and loops are found by Yosys's
  check and by Verilator's lint.
