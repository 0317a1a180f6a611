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
  the error flag returns the error to every waiting load.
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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, and GNU make. `FLOW_HOME` must
point to the OpenROAD flow scripts with the ASAP7 platform, because elaboration and synthesis read
the liberty files of the RAM macros from there. `make model` also needs rumur and a C compiler.
CI runs `.ci/run`, which calls

```
make lint test elab
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make test` | unit testbenches, then every top-level test on both builds, with assertions on |
| `make elab` | Yosys reads each build and checks for latches, combinational loops, undriven and multiply driven nets |
| `make coverage` | merges the coverage data of `make test` and checks line, branch and cover point goals (see the test plan) |
| `make sweep` | the top-level random tests at every swept parameter value |
| `make model` | runs the Murphi models of the protocol and of the main pipeline under rumur (outside CI) |
| `make synth` | ASAP7 synthesis of the large build and slow-corner timing before placement (outside CI) |
| `make mutants` | applies each fault of `dv/mutants.tsv` to a copy and runs its test (outside CI) |

`make test` takes `SEED=` (default 1), `TEST_TIMEOUT=` in seconds per test, and `JOBS=` for the
Verilator build. Results go to `build/`. A test listed in `dv/known_failing.txt` still runs and
prints its failure, marked as a known issue, but does not fail the run.

## Directory layout

| Path | Contents |
| --- | --- |
| `rtl/` | design sources, file lists, assertion macros |
| `rtl/cfg/` | parameter package of each build |
| `rtl/ram/` | RAM wrappers |
| `rtl/lint/` | Verilator waivers |
| `dv/tb/` | top-level testbench, coalescer and L2 models, reference model, tests |
| `dv/unit/` | unit testbenches |
| `dv/macros/` | behavioural models of the ASAP7 RAM macros for simulation |
| `model/` | Murphi models and their run script |
| `syn/` | ORFS configuration, SDC and timing report scripts |
| `include/` | C register header |
| `doc/` | interface specification, register reference, microarchitecture, design review |
| `scripts/` | test runner and mutant script |

## Measured results

Each figure was printed by `make test` (seed 1) on both builds. The test that measures it is named
in the table.

| Case | Build | Target | Measured by | Value |
| --- | --- | --- | --- | --- |
| Streaming misses, L2 latency 120 cycles | large | at least 0.80 response data beats per cycle | `make test` (`stream_miss`) | 0.985 |
| Streaming misses, L2 latency 60 cycles | small | at least 0.80 response data beats per cycle | `make test` (`stream_miss`) | 0.867 |
| Hitting load stream, 20,000 requests | large | at least 0.95 line accesses per cycle | `make test` (`hit_stream`) | 1.000 |
| Hitting load stream, 20,000 requests | small | at least 0.47 line accesses per cycle | `make test` (`hit_stream`) | 0.500 |
| Acquire latency, every scope | large | at most 4 cycles | `make test` (`acquire_latency`, `dr11_acquire_miss`, `dr12_release_burst`) | 3 |
| Acquire latency, every scope | small | at most 4 cycles | `make test` (`acquire_latency`, `dr11_acquire_miss`, `dr12_release_burst`) | 3 |
| Acquire latency, 64 KB 2-way at 4-bit epochs | large | at most 4 cycles | `make test` (`wide_e4/dr11_acquire_miss`) | 3 |
| Sweeper tag slots, 12-bit epochs, an acquire every 100 cycles | large | under 1% | `make test` (`sweep_slots`) | 0.060% |
| Hot counter, 32 waves of device adds to one line | large | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter`) | 180.6 |
| Hot counter, 8 waves of device adds to one line | small | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter`) | 177.5 |

`make model` checks six model configurations. Each finishes within 300 s of processor time, and
the whole target took about 8 minutes on one thread per run.

## Known issues

- `overcredit` (both builds) fails. No legal L2 can send a response beat beyond the credits the
  L1 has granted, because credits that an L2 holds back still count as granted, so the test never
  creates its condition. The rule is checked by the unit test `tb_al1_rsp_buf` instead.
- Timing at 450 MHz is not signed off. A synthesis of the large build taken before the return
  path was pipelined missed the 2,222 ps clock by 530 ps, all of it in the return path's output
  choice. That path has since been pipelined, but `make synth` has not been run to completion on
  the current design, which also adds the atomic unit. Cell count of that run was about 379,000.
- `make pnr` does not exist yet.
- `make coverage` has not been run to completion. Line and branch coverage of the whole design
  and the counts of the test plan's cover points are not known, and the coverage tests
  (`dv/tests_cover.mk`) have not been simulated.
- The mutant table `dv/mutants.tsv` is drawn, but `make mutants` is not part of CI. A run on the
  design before the atomic unit was merged left M017 (a reset value in the return path) and M026
  (a sweeper debt compare) surviving, beyond the two waived equivalent mutants in
  `dv/mutants_waived.txt`, and several rows did not build because that machine ran out of memory.
- The response buffer keeps one extra line without data for responses that are cut off by a beat
  that does not continue them. A second cut-off while the fill of the first still waits for stage
  A keeps its own line, and a response that then starts while every line is taken completes with
  the error flag, or is dropped and never completes if the extra line is taken as well. Only an
  L2 that breaks the link protocol twice in quick succession can cause it.
- The specification leaves open whether a release of a wave reports the data error of one of its
  returning atomics. The reference model accepts either.
- The reference model cannot order a remote operation against a pending workgroup atomic, so the
  tests keep remote units off the lines that workgroup atomics use.
- CI takes longer than the ten minutes aimed at. On 8 cores `make lint test` took about 11
  minutes, most of it compiling the four testbench builds, and `make elab` spends about a quarter
  of an hour in Yosys's check of the flattened large build. The bit-level loop search that elab
  ran before the atomic unit was merged needs more than 20 GB on the current design and was
  dropped; loops are found by Yosys's check and by Verilator's lint.
