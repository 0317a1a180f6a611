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
- APB register block with build identification, the write-combining timeout, sweeper pacing,
  sticky error status with the failing line, an interrupt and event counters. The register map is in `include/al1_regs.h`.

## Builds

| Build | Capacity | Ways | Banks | MSHRs | Waves | Epoch bits | Link |
| --- | --- | --- | --- | --- | --- | --- | --- |
| large | 64 KB | 8 | 4 (a line per cycle) | 64 | 32 | 12 | 64 bytes |
| small | 16 KB | 4 | 2 (a line in two cycles) | 16 | 8 | 6 | 32 bytes |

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
| `make model` | runs the Murphi models of the protocol under rumur |
| `make synth` | ASAP7 synthesis of the large build and slow-corner timing before placement |
| `make mutants` | applies each fault of `dv/mutants.tsv` to a copy and runs its test |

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

| Case | Build | Target | Measured by | Value |
| --- | --- | --- | --- | --- |
| Streaming misses, L2 latency 120 cycles | large | at least 0.80 response data beats per cycle | `make test` (`stream_miss`) | |
| Streaming misses, L2 latency 60 cycles | small | at least 0.80 response data beats per cycle | `make test` (`stream_miss`) | |
| Hitting load stream, 20,000 requests | large | at least 0.95 line accesses per cycle | `make test` (`hit_stream`) | |
| Hitting load stream, 20,000 requests | small | at least 0.47 line accesses per cycle | `make test` (`hit_stream`) | |
| Acquire latency | large | at most 4 cycles | `make test` (`acquire_latency`) | |
| Acquire latency | small | at most 4 cycles | `make test` (`acquire_latency`) | |

## Known issues

- Atomics are not built. The atomic unit (in-place ALU, reduction combining buffer and forwarding
  of returning atomics) is missing, so every atomic is rejected as unsupported and the hot-counter
  use case cannot be run.
- The `overcredit` test fails on both builds. The L2 model cannot drive its response credits to
  zero, so the beat beyond the credits is never sent.
