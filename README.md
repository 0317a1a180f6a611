# Alluvium-L1

Release 1.0, which the `ID` register reports as 0x414C3110. The release is not signed off yet.
`make synth` of the whole large build meets 2,222 ps before placement, but the layout flow has
not taken every unit to sign-off (see Known issues).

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
- APB register block with the release number and build identification, the write-combining
  and combining timeouts, sweeper pacing, sticky error status with the failing line, an interrupt
  and event counters.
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
make lint test coverage elab formal mutants
```

one target at a time, printing the time each one took. Its last line is the count of `make test`.

| Target | What it does | Time |
| --- | --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build | 16 s |
| `make test` | unit testbenches, then every top-level test on both builds and on two swept-parameter builds, with assertions and coverage instrumentation on | 1,222 s |
| `make elab` | Yosys reads both builds side by side and checks each flattened design for latches, combinational loops and multiply driven nets (undriven nets fail `make lint`) | 15 s |
| `make formal` | every SymbiYosys proof in `dv/formal` (see the formal proofs reference) | 527 s |
| `make mutants` | every fault of `dv/mutants.tsv` against its test, and the eqy proofs of the faults no test can catch | 552 s |
| `make coverage` | merges the coverage data of the last complete `make test` and checks the line, branch and cover point goals of the test plan | 13 s |
| `make sweep` | the top-level epoch and random tests on every entry of `SWEEP_ALL` in `dv/tests_epoch.mk` (eight builds over epoch widths 4, 6, 12 and 16, 2 and 16 ways, 4 and 64 MSHRs, 2 and 64 wave slots), without coverage instrumentation, closed by a table of builds, tests, results and times. `SWEEP_ONLY="<entry> ..."` runs part of the list and `SWEEP_PARALLEL=` sets how many builds run side by side (outside CI) | 2,411 s for the six builds outside `make test`, one at a time |
| `make model` | the Murphi models of the protocol and of the main pipeline under rumur (outside CI) | about 8 min |
| `make synth` | ASAP7 synthesis of the large build with every unit of `al1_top` kept as a module, then slow-corner timing of the whole netlist before placement, reported by unit (outside CI) | 43 to 50 min |
| `make pnr` | the stock OpenROAD flow for one unit, `PNR_UNIT=<module>` with `PNR_PARAMS="<name> <value> ..."`, to a routed layout and its sign-off checks, or with `PNR_STOP=cts` to the clock tree that gives the unit's insertion delay (outside CI) | |
| `make gates-reset`, `make gates` | the synthesized netlist of a `make pnr` run from unknown state in Icarus, and one top-level test with that netlist in place of the unit (outside CI) | |

The times of the six targets of CI were measured in one run of `.ci/run` on an 8-core machine,
2,345 s for the six together, while small layout runs shared the machine. `make test` ran 179
tests, of which 178 passed and one, listed in `dv/known_failing.txt`, failed (see Known issues).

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
The RAM macro models of the testbench fill undefined read data from a generator per instance,
seeded from the run's seed and the instance's name, so a RAM added to the design leaves the
random traffic of the tests as it was. The hot-counter figures moved once, when the generators
replaced the shared stream (from 181.7, 182.6, 180.4 and 174.8), with the same number of L2
messages in each test.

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
| Hot counter, 32 waves of device adds to one line | large | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter`) | 181.6 |
| Hot counter, 8 waves of device adds to one line | small | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter`) | 176.1 |
| Hot counter with remote units reducing the same words | large | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter_remote`) | 177.6 |
| Hot counter with remote units reducing the same words | small | at least 8 lane operations per L2 message | `make test` (`atomic_hot_counter_remote`) | 172.8 |
| Hot counter, every wave adding to all 32 words of one line, 16 rounds | large | at least 8 lane operations per L2 message | `make test` (`release_hot_wave_wide`) | 2,048 |
| Hot counter, every wave adding to all 32 words of one line, 16 rounds | small | at least 8 lane operations per L2 message | `make test` (`release_hot_wave_wide`) | 2,048 |

`make formal` proves eight properties at small sizes, listed in the formal proofs reference, with
six unbounded proofs and two bounded ones (`epoch_window_line` at depth 32, `epoch_release` at
depth 20). `make model` checks six model configurations. Each finishes within 300 s of processor
time.

### Synthesis of the large build

`make synth` synthesizes the large build with each of the nine units of `al1_top` kept as a module
of its own, so that Yosys optimizes one unit at a time and flattens only what is inside it. The
whole netlist is then timed at the slow corner before placement, at 2,222 ps on data pins, so
paths from unit to unit are timed too. The report gives cells, flops, area and macros per unit,
the worst paths overall, the worst path ending in each unit, the worst paths between units and
the combining accumulate path of design review DR-13. The run took 44 minutes.

| Unit | Module | Cells | Flops | Area | Macros | Worst slack of paths ending in it |
| --- | --- | --- | --- | --- | --- | --- |
| `u_tag_pipe` | `al1_tag_pipe` | 16,795 | 4,103 | 4,570.3 um2 | 8 | +151.7 ps |
| `u_epoch_mgr` | `al1_epoch_mgr` | 4,607 | 461 | 589.1 um2 | 0 | +395.9 ps |
| `u_mshr` | `al1_mshr` | 31,860 | 4,034 | 4,228.1 um2 | 0 | +322.5 ps |
| `u_data_banks` | `al1_data_banks` | 50,454 | 4,424 | 28,327.4 um2 | 8 | +552.9 ps |
| `u_ret_path` | `al1_ret_path` | 32,168 | 5,621 | 9,342.4 um2 | 17 | +43.3 ps |
| `u_store_path` | `al1_store_path` | 43,651 | 6,223 | 10,020.6 um2 | 18 | +115.1 ps |
| `u_link` | `al1_link` | 48,975 | 9,091 | 6,759.2 um2 | 0 | +205.1 ps |
| `u_atomic` | `al1_atomic` | 217,231 | 29,722 | 27,809.7 um2 | 0 | +202.3 ps |
| `u_regs` | `al1_regs` | 2,161 | 404 | 334.7 um2 | 0 | +537.9 ps |
| top level | `al1_top` | 881 | 0 | 77.6 um2 | 0 | +185.1 ps (outputs) |
| whole design | | 448,783 | 64,083 | 92,059.1 um2 | 51 | +43.3 ps |

Area is that of the cells and macros. Flops count every sequential cell.

Timing is met before placement with a worst slack of +43.3 ps and no failing endpoint (`make
synth`). The worst paths start at the operation register of stage C, read the wave's acquire
epoch from the epoch manager, go through the tag compare into the MSHR file's merge decision, and
end in the slot references of the return path. The worst path into the store path (+115.1 ps)
runs from a combining entry's state through the drain request and the tag pipe's arbiter into
the release queues. The combining accumulate path of design review DR-13 has +723.1 ps.

Five complete runs led there, each on the design of its time:

| Run | Worst slack | Failing endpoints | Where the failing paths ran | Change that followed |
| --- | --- | --- | --- | --- |
| 1 | -675.5 ps | 2,716 | stage C tag compare and in-place decision into the combining availability at A, then the arbiter's grants into every unit | The availability counts the entry that the atomic at C may open as if the atomic did not run in place. |
| 2 | -34.5 ps | 10 | combining entry states through the count of free entries and the arbiter into two event counters and the tag arrays' address pins | The count of free entries is a register that moves with each opened and each freed entry, and the event counters take their events through a register. |
| 3 | -24.8 ps | 2 | opcode of the operation at C, buffered in a chain across its fanout, through the per-entry opcode compare into the availability and on into the release queues | Each entry's opcode is compared at T, like its line, and the result kept in a flop. |
| 4 | +14.2 ps | 0 | none (tightest: in-place decision at C into the per-wave outstanding-write counters) | The write-combining entry data moved into register-file macros behind a write stage, and the outstanding counters form both next counts ahead of the late join. |
| 5 | +43.3 ps | 0 | none | |

Between runs 4 and 5 a trial with the write-combining data in the same macros, written straight
from stage C, failed by 298.7 ps on 1,042 endpoints, because the store's write enable comes from
the in-place decision at C, after the acquire epoch and the tag compare, and the macros need
their write pins early in the cycle. Every write now goes through a stage of flops and reaches
the macros one cycle later (see the microarchitecture reference). The new count logic of the
write tracking was proved equivalent to the old one with eqy, outside any make target, on
`al1_store_path` and `al1_wr_track` at 4 waves, 2 write-combining entries, 4 combining entries
and 16 write tags.

The first change lets a workgroup atomic that runs in place hold back an atomic at A for one
cycle when a single combining entry is left. The second and third change no decision of the
unit, which the assertions `FreeCountStale` and `FitStale` check in every test. Event counters
now add an event one cycle after it is reported (see the register reference).

Reading the design took 27 minutes in the earliest attempts, nearly all of it in the store path,
whose write-combining data was written byte by byte into an entry chosen by a signal. Each entry
is now written in a process of its own with constant byte positions, and `make synth` reads the
design in under a minute.

The lane ALU computes each 64-bit pair once for both widths, with one adder whose carry into bit
32 is cut for 32-bit operations, and minimum and maximum taken from the compares of the two
halves, the low half's result deciding between equal high halves in 64-bit operations. It runs
across the line in the atomic unit and across a bank beat in the data banks.

`make synth` was run on the design of run 4 and on a copy of it with the earlier ALU, which
computed each pair as one 64-bit and two 32-bit operations and then picked one:

| Unit | Earlier ALU | Present ALU (run 4) |
| --- | --- | --- |
| `al1_atomic` | 225,204 cells, 28,518.7 um2 | 217,341 cells, 27,773.2 um2 |
| `al1_data_banks` | 59,480 cells, 29,333.3 um2 | 51,045 cells, 28,379.4 um2 |
| whole design | 519,455 cells, 96,553.7 um2 | 502,472 cells, 94,969.9 um2 |
| combining accumulate path (DR-13) | +716.7 ps | +535.1 ps |

The shared adder is deeper than the three parallel ones it replaced, so the accumulate path lost
182 ps of its margin. Both ALUs were checked against the testbench models of `tb_al1_amo_alu` and
`tb_al1_atomic`.

The write tracking's invalidate queue holds two entries instead of one per write tag, because
stage A admits every invalidate in the cycle after its push. `al1_wr_track` is part of
`al1_store_path` in the table above.

### Cell use of the large units

Four units are over 40,000 cells in `make synth`. Their flop counts come from the same report.
What takes the rest was found by reading the RTL and by Yosys runs of each unit cut into groups
of source lines, outside any make target, so those runs give no figure here.

| Unit | Cells | Flops | What takes the cells |
| --- | --- | --- | --- |
| `al1_atomic` | 217,231 | 29,722 | the combining entry data (16 lines in flops) and its byte-masked write, then the two line-wide 16-to-1 reads of that data (the accumulate read at D and the read for the write-data channel and its staging register), then the line-wide ALU, the entry control with its byte and wave masks, and the returning-atomic tag table |
| `al1_store_path` | 43,651 | 6,223 | the write tracking with its release queues and per-wave counters, then the write stage of the entry data (a line, its byte mask and row), and the entry control with its byte and wave masks |
| `al1_data_banks` | 50,454 | 4,424 | the in-place ALU across the line (a beat of all four slices), then the line-wide stage registers at D, E and W, the store-byte merge and the fill and result selects, and the hold registers of the eight RAM wrappers |
| `al1_link` | 48,975 | 9,091 | the response lines (6 lines in flops) with their half-line write and line-wide read, then the outbound queue, the link tags, credits and write-data registers |

The flop arrays of more than 4,096 bits, and the RAMs that hold the others, are listed below with
their ports in the large build. A register-file macro reads 64 bits of one row per cycle, so an
array read a whole line at a time needs 16 macros side by side however few lines it holds.

| Array | Unit | Size | Ports per cycle | Storage | Reason |
| --- | --- | --- | --- | --- | --- |
| data bank slices | `al1_data_banks` | 4 x 512 x 256 bits | 1 access per slice | 8 `fakeram7_256x256` | |
| tags and epochs | `al1_tag_pipe` | 8 x 64 x 47 bits | 1 read and 1 write per way | 8 `fakeregfile_64x64` | |
| return data slots | `al1_ret_path` | 80 lines | 1 read, 1 write | 16 `fakeregfile_128x64` | |
| write tracking table | `al1_wr_track` | 64 x 107 bits | 1 read, 1 write | 2 `fakeregfile_64x64` | |
| return entry lane masks and waves | `al1_ret_path` | 96 x 38 bits | 1 read, 1 write | 1 `fakeregfile_128x64` | |
| combining entry data | `al1_atomic` | 16 lines | 2 line reads, 1 line write | flops | Design review DR-13 keeps them in registers, because the hot-counter case reads two entries and writes one in every cycle, so a RAM needs two copies of 16 macros each. |
| write-combining entry data | `al1_store_path` | 8 lines | 1 half-line read, 1 byte-masked line write through a write stage | 16 `fakeregfile_64x64` | |
| response lines | `al1_link` | 6 lines | 1 half-line write, 1 line read | flops | Six lines would use 6 of the 64 rows of 16 macros, about the area of the flops. |

### Layout

Each unit is laid out on its own by `make pnr` from one configuration (`syn/config.mk`) and one
SDC (`syn/al1_top.sdc`), with the core clock `clk_i` at 2,222 ps. The registers that drive a
unit's inputs and take its outputs hang on the same clock tree as its own, so the ports are timed
against a virtual clock `clk_io` of the same period whose source latency is the unit's clock
insertion delay, with 444 ps maximum and 44 ps minimum external delays on every port. The figure
of a unit is the shortest clock arrival at its register and macro clock pins at the slow corner.
The first figure is read from a tree built without timing repair by `make pnr PNR_UNIT=<unit>
PNR_STOP=cts` and scaled by 0.79, because the tag pipe's routed tree came out that much shorter
than its unrepaired one, and once the unit is routed, it is read from its routed tree. One figure serves both corners, and the fast corner's tree is about a
third shorter, so the shortest arrival is used rather than the mean. Before placement the
virtual clock is ideal, like the core clock. Hold repair before routing aims 20 ps past zero.

A layout run fails when the unit has no figure in the SDC, when the shortest slow-corner arrival
of its own tree is more than 10% away from the figure, when the CTS or global route log shows
that timing repair stopped at its buffer limit or left hold checks unrepaired, or on any net left
unrouted, router DRC violation or negative slack.

| Unit | Parameters | Port clock latency | Cells | Cell area | Nets routed | Router DRC | WC setup / hold | BC setup / hold | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `al1_tag_pipe` | large build | 245 ps | 21,777, 8 macros | 5,007.0 um2 | all | 0 | +61.9 / +45.1 ps | +768.3 / -0.4 ps (1 endpoint) | `make pnr PNR_UNIT=al1_tag_pipe` |
| `al1_tag_pipe` | large build | 310 ps | 23,516, 8 macros | 5,134.7 um2 | all | 0 | +87.3 / +38.2 ps | +771.1 / -36.5 ps (1,604 endpoints) | `make pnr PNR_UNIT=al1_tag_pipe` |
| `al1_regs` | large build | 123 ps | 2,773 | 376.3 um2 | all | 0 | +554.9 / +30.1 ps | +983.0 / +37.8 ps | `make pnr PNR_UNIT=al1_regs` |
| `al1_epoch_mgr` | large build | 118 ps | 4,884 | 600.0 um2 | all | 0 | +614.2 / +33.9 ps | +1,015.4 / +46.3 ps | `make pnr PNR_UNIT=al1_epoch_mgr` |
| `al1_regs` | large build | 105 ps | 2,777 | 377.7 um2 | all | 0 | +523.0 / +33.8 ps | +969.9 / +37.7 ps | `make pnr PNR_UNIT=al1_regs` |
| `al1_epoch_mgr` | large build | ideal clock | 4,921 | 601.7 um2 | all | 0 | +615.8 / +5.4 ps | +1,011.6 / +17.4 ps | `make pnr PNR_UNIT=al1_epoch_mgr` |
| `al1_mshr` | small build (`Mshrs 16 Waves 8 EpochW 6`) | ideal clock | 7,785 | 1,034.9 um2 | all | 0 | +464.5 / +13.1 ps | +936.9 / +18.1 ps | `make pnr PNR_UNIT=al1_mshr PNR_PARAMS="Mshrs 16 Waves 8 EpochW 6"` |

Cells and area leave out fill and tap cells. The register block's run at 123 ps meets sign-off:
every net is routed, the router reports no DRC violation, no slack is negative at either corner,
and its routed tree (123.7 to 141.1 ps) is within 10% of the figure. Neither tag pipe run meets
sign-off. The first, at
the 310 ps of the tree built without repair, routed to a tree of 245.1 to 302.1 ps, and the
outputs failed hold at the fast corner, where the unit's own registers are clocked about 155 ps
after the edge. The second, at 245 ps, routed to a tree of 239.7 to 297.2 ps and failed hold at
the fast corner on one path, from a register to a register-file write address, by 0.4 ps, which
hold repair before routing had met. The 20 ps hold margin was added after that run and has not
been run on the tag pipe. The epoch manager and the MSHR file were routed with an earlier SDC
that took the port delays from the ideal clock.

The first runs of the epoch manager (118 ps) and the register block (105 ps) routed with every
slack positive, but their routed trees, 140.8 to 165.2 ps and 123.4 to 143.2 ps, came out longer
than the scaled figures by more than 10%, so both runs fail. The ratio of 0.79 does not hold for
units this small, whose trees barely change in repair. Their routed figures, 140 and 123 ps, are
in the SDC, and the register block's second run at 123 ps is the first row of the table.

Two more runs were stopped before sign-off, so they have no row above:

* The return path (large build, 300 ps) reached detailed routing. Hold repair after the clock
  tree inserted 4,214 buffers on 2,226 endpoints, and after global routing repair found no setup
  or hold violation at the slow corner, with +360.6 ps of setup slack. Detailed routing left
  14,055 violations after its first pass and 5,215 at 90% of its second, after 1 hour 40 minutes
  with the router at up to 15.9 GB, and the run was stopped to free the memory for test runs. Its
  tree after repair ran from 267.8 to 358.9 ps, so the shortest arrival was 10.7% below the
  figure.
* The data banks (`Banks 2`, 324 ps) were stopped in hold repair after the clock tree. Setup
  repair had left -192.6 ps on 875 endpoints, the in-place result outputs `e_amo_data_o`, which
  leave the E stage's ALU with 444 ps of the cycle given to the port. Hold repair was working
  through 2,067 endpoints, the worst -194.3 ps at the store data register `d_store_q`, whose
  inputs arrive 44 ps after a port latency well before the late end of the unit's tree (301.0 to
  457.5 ps at the fast corner before repair).

The other units take the sizes below for a layout run. A unit over 40,000 cells at the large
build's sizes is laid out at the small build's value of the parameter that scales it. Cells are
those of the unit's own synthesis in `make pnr PNR_STOP=cts`.

| Unit | Parameters | Cells | State |
| --- | --- | --- | --- |
| `al1_ret_path` | large build | 32,418, 17 macros | unrepaired tree 379.2 to 469.3 ps at the slow corner and 264.9 to 360.4 ps at the fast corner, figure 300 ps in the SDC, one run stopped in detailed routing (above) |
| `al1_data_banks` | `Banks 2` | 34,373, 8 macros | unrepaired tree 410.2 to 614.7 ps at the slow corner and 301.0 to 457.5 ps at the fast corner, figure 324 ps in the SDC, one run stopped after the clock tree (above) (50,454 cells at the large build, 46,808 at 16 KB with four banks) |
| `al1_link` | `RspLines 4` | 35,283 | tree 292.7 to 342.1 ps at the slow corner and 196.9 to 235.5 ps at the fast corner, figure 231 ps in the SDC, not yet laid out (41,925 cells at the large build, and over 40,000 with `Mshrs 16`, `WriteTags 32` or `LinkBytes 32`) |
| `al1_store_path` | large build | 43,651 (`make synth`) | over 40,000 cells, and no run at reduced sizes has been made |
| `al1_mshr` | large build | 31,860 (`make synth`) | unrepaired tree 244.0 to 296.1 ps at the slow corner and 165.6 to 209.9 ps at the fast corner, figure 193 ps in the SDC, not yet laid out |
| `al1_epoch_mgr` | large build | 4,607 (`make synth`) | one run at 118 ps (above), figure 140 ps from its routed tree |
| `al1_atomic` | none | 88,188 at `Waves 2 CmbEntries 4 WriteTags 32 LinkBytes 32` | not laid out, because the line-wide ALU (24,300 cells alone) and the line-wide stage, staging and accumulate registers scale with no swept parameter |

`make gates-reset` left reset with every checked output known, besides the payload outputs that
the Makefile lists, on the synthesized netlists of the register block (5 outputs, 123 ps run),
the tag pipe (21 outputs, 245 ps run), the return path (4), the data banks at `Banks 2` (5, with
the tag pipe's data operation taken as known, since that unit leaves reset with it known), the
atomic unit at the small build's and the smallest sizes (9 each) and the L2 link at `RspLines 4`
(14). On the netlists of the register block's 123 ps run and the tag pipe's 245 ps run, `make
gates PNR_UNIT=al1_regs` and `make gates PNR_UNIT=al1_tag_pipe` passed the top-level test
`smoke` of the large build with the netlist in place of the unit. For the earlier
runs, `make gates-reset` left reset with every checked output known (9 of the epoch manager, 7
of the MSHR file), and `make gates PNR_UNIT=al1_epoch_mgr` passed
`smoke`. `make gates` takes only a unit laid out at the large build's sizes.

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

### Parameter sweep

`make sweep SWEEP_ONLY="small_e4 large_e16 large_e6 small_e12 wide_e4_default small_e4_dr11"
SWEEP_PARALLEL=1` ran the six builds of `SWEEP_ALL` that `make test` leaves out, at seed 1, and
every test passed. The other two entries (`wide_e4` and `small_e16`) are built and run by every
`make test`.

| Build | Parameters | Tests | Result |
| --- | --- | --- | --- |
| `small_e4` | small build, EpochW = 4, Ways = 2, Mshrs = 4, Waves = 2 | `epoch_random`, `random_mix`, `epoch_wrap` | pass |
| `large_e16` | large build, EpochW = 16, Ways = 16, Mshrs = 64, Waves = 64 | `epoch_random`, `random_mix` | pass |
| `large_e6` | large build, EpochW = 6, Ways = 16, Mshrs = 4, Waves = 2 | `epoch_random`, `random_mix`, `epoch_wrap` | pass |
| `small_e12` | small build, EpochW = 12, Ways = 2, Mshrs = 64, Waves = 64 | `epoch_random`, `random_mix` | pass |
| `wide_e4_default` | large build, Ways = 2, EpochW = 4 | `dr11_acquire_miss`, `epoch_wrap`, `epoch_random` | pass |
| `small_e4_dr11` | small build, EpochW = 4 | `dr11_acquire_miss`, `epoch_wrap`, `epoch_random` | pass |

### Coverage

`make coverage` counts only the tests that passed and fails when `make test` did not complete.
It was run in the `.ci/run` whose times are given above, on the full `make test` at seed 1, and
leaves out the one test that failed there.

| Measure | Hit | Total | Goal |
| --- | --- | --- | --- |
| Lines of `rtl/` | 1,857 | 1,864 (99.6%) | 90% |
| Branches of `rtl/` | 672 | 678 (99.1%) | 90% |
| Cover points of the test plan | 87 | 87 | every one |

`dv/coverage_waivers.txt` is empty. The cover point `cov_dr4_wc_data_pending` of design review
DR-4 (a write-combining entry at the head of the write-data queue while its data are not ready)
was hit 51 times in the merged data of that run, 25 times on each build (16 in
`cover_dr4_pending`, 8 in `wc_inplace` and 1 in `wc_stage_race`) and once in
`atomic_ret_error` on the small build. The store path reports an entry as not ready while an
in-place atomic result for it is still on its way, or while the write stage writes part of the
beat that the channel would read. A device or system no-return atomic is not held at stage A
behind an in-place atomic on its line, because it neither reads the line nor takes a bank slot,
so it pushes the entry one cycle after the in-place atomic, and the entry can head the queue
while the result is pending or still in the write stage. Before the write stage was added, a
copy of the RTL without the data-pending guard passed `cover_dr4_pending`, `atomic_dr4_release`
and `cover_atomic_paths` on the small build at seed 1, so no test showed that the guard on the
result itself was needed.

## Known issues

- The release is not signed off, because the layout flow has taken no unit to sign-off with the
  present SDC (see Layout). The tag pipe was routed twice with no unrouted net, no router DRC
  violation and setup met at both corners, and failed fast-corner hold by 36.5 ps on 1,604 outputs
  at a port latency of 310 ps and by 0.4 ps on one internal path at 245 ps. After these two attempts
  it is left with the second run's figures. The register block meets sign-off at 123 ps. The
  epoch manager routed with every slack positive but with a tree more than 10% longer than its
  port latency, and its second run has not completed. The return path's run was stopped in detailed routing and the
  data banks' run after the clock tree, where the in-place result outputs failed setup by 192.6 ps
  and hold repair of the store data inputs had not finished. The L2 link (at `RspLines 4`) and the
  MSHR file have figures but no layout run, the store path is over 40,000 cells at the large build
  and has not been synthesized at reduced sizes, and the atomic unit is over 40,000 cells at every
  swept size. A routed run of the return path, 32,000 cells with 17 macros, had not finished
  detailed routing after 1 hour 40 minutes with the router at 15.9 GB.
- The timing of `make synth` is met by 43.3 ps, which placement, buffering and wires will take
  up. The tightest paths read the wave's acquire epoch and the tag compare at C to decide an MSHR
  merge, and end in the return path's slot references.
- A planted fault in a copy of the store path that never marks an entry written through by an
  in-place atomic as waiting for its result passed the five write-combining tests on the large
  build. Whether it can be seen at the ports has not been analysed, and no test is known to catch
  it.
- The interface specification and the register reference leave some outcomes open, and the
  tests accept any of them: which cause bit and line a request with two front-side causes records
  (the design records one, by a fixed priority), which record two errors reported in one cycle
  keep, whether every beat of a data response with the error flag reports `LINK_DATA` again,
  whether a cut-off response also sets `LINK_DATA`, whether a beat beyond the credits also sets
  `LINK_ACK` or `LINK_TAG`, whether an error response to a returning atomic also sets
  `LINK_ACK`, and whether a returning atomic with an empty mask answered with the error flag owes
  its wave an error (the reference model assumes it does). An atomic that the L2 performed before
  its response was cut off stays in the L2's memory, which the reference model accepts.
- The proof `link_pool` models an L2 that keeps the link protocol, so cut-off responses and beats
  beyond the credits are checked only by `tb_al1_rsp_buf` and the top-level link tests.
- The wrap of the event counters is tested at unit level only, by `tb_al1_regs`, which deposits
  counts just below the wrap into the counter flops of `al1_regs`. At the top level it is not
  tested, because it takes at least 2^32 cycles, or 2^27 for `CNT_LANES` at 32 lane operations a
  cycle, the counters cannot be written, and the top-level testbench simulates about 700 to 1,300
  cycles a second. The sweeper figure of `sweep_slots` is read from the block's own `CNT_SWEEP`
  counter.
- The reference model cannot order a remote operation against a pending workgroup atomic, so the
  tests keep remote units off the lines that workgroup atomics use.
- `amoerr_mixed` fails on the large build at seed 1 (it passes on the small build), on a fault
  of the reference model. A workgroup atomic that missed left its words unchanged, the write ahead
  of it took its version, and the model then recorded no owner for the atomic's link tag, so it
  rejected the block's error return when the L2 model cut off that response. The block returned
  the error in order and reported it on the wave's next release, as the interface specification
  requires. The fix of the model has not been made.
- The checks of returning-atomic errors in the reference model have not been run against a
  design with a planted fault.
- `corner_err_pairs` pairs ten error sources but not `LINK_CREDIT`, because the L2 model cannot
  place a beat beyond the credits at a chosen cycle. It ran at seeds 1 to 3.
- `ReleaseWithinBound` restarts a wave's count on each store or release of the wave, so a release
  whose wave keeps writing is checked only once the writes stop.
- The release completion bound of the formal proof `epoch_release` (9 cycles after the last
  acknowledgement) holds with the release lane always ready and a deferred phase flip admitted at
  once, and system releases are left out. In simulation the concurrent assertion
  `ReleaseWithinBound` checks the general bound of the formal proofs reference (10 cycles in both
  builds, not counting the cycles in which a completion waits for the lane or a deferred flip waits
  at A). That general bound was checked formally only on a copy of the proof harness, outside
  `make formal`.
- The check of line epochs at stage C and the testbench monitor see a line only when it is read.
  A line whose age has wrapped a whole counter range reads as young again, so only the formal
  proof `epoch_window_line` (4 sets, bounded at depth 32) tracks a line's true age.
- Mutants M017 and M028 are waived by reasoning from the code, not by proof.
- The `.ci/run` of the present tree took 2,345 s, over the half hour aimed at, on a machine shared
  with layout runs. The run before it, on a quiet machine with 12 fewer tests, took 1,624 s. An
  earlier run on a machine shared with layout and other builds took 3,507 s in `make mutants`
  alone, where the eqy proof of M005 hit its 900 s limit and failed the target. `make test` and
  `make elab` are not run side by side in `.ci/run`, because two testbench builds take up to about
  4 GB each. The bit-level loop search that elab ran before the atomic unit was merged needs more
  than 20 GB and was dropped, and loops are found by Yosys's check and by Verilator's lint.
