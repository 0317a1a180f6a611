Sign-off results
================

Version 1.0 is not signed off. The large build meets 2,222 ps in ``make synth`` before placement,
with at least 222 ps on every path between units, and ``make pnr`` has taken three units (the register
block, the epoch manager and the tag pipe) and two parts of the atomic unit (the lane ALU and the
entry control at reduced sizes) to sign-off with the present constraints on their present RTL. The use-case figures that
``make test`` measures are listed in the README with the test that measures each. Every figure
below was printed by the make target named with it, at seed 1 where a seed applies. A run that a
later run of the same target and parameters replaced has no row.

Continuous integration
----------------------

``.ci/run`` runs ``make lint test coverage elab formal mutants`` one target at a time and prints
the time of each. The times below come from one run on a clean clone with an empty home folder, on
an 8-core machine with 23 GiB of memory that no other job shared. The six targets took 826 s
together, within the half hour aimed at.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Target
     - Time
     - Result in that run
   * - ``make lint``
     - 7 s
     - passed
   * - ``make test``
     - 464 s
     - 214 tests, 209 passed, and the five listed in ``dv/known_failing.txt`` failed as listed
       (``store_stream`` and ``reset_pulse`` on both builds, ``small/atomic_random_remote_wg``)
   * - ``make coverage``
     - 7 s
     - goals met (see Coverage)
   * - ``make elab``
     - 6 s
     - passed
   * - ``make formal``
     - 50 s
     - nine proofs passed (see Formal proofs)
   * - ``make mutants``
     - 292 s
     - passed, 31 rows killed and 3 proved equivalent (see Mutants)

The targets outside CI took the following times.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - Time
   * - ``make sweep``
     - 4,902 s for its eight builds and 45 tests at seed 1, one build at a time with ``JOBS=3``,
       on a machine that layout runs and other testbench builds shared, and 212 s at seed 2 on the
       same builds (see Parameter sweep)
   * - ``make model``
     - 7 min 55 s with generation and compilation
   * - ``make synth``
     - about 25 min in the run below, of which synthesis took 11 min 22 s

Synthesis
---------

``make synth`` synthesizes the large build with each of the nine units of ``al1_top`` kept as a
module of its own, and times the whole netlist before placement with ideal clocks, setup and hold at both corners, at 2,222 ps with the constraints of the layout runs (see Layout).
Paths between units are therefore timed as well. The target fails on negative setup slack, on any
pair of units (``al1_top``'s own logic and the block's ports counting as one) whose worst path has
less than 222 ps, a tenth of the period, because no layout run of a single unit sees the wires
between units, and on any pair of units whose worst hold path has negative slack. Hold paths within
a unit and paths to the block's outputs are reported but do not fail the target, because the
unit's own layout repairs them. The small build is not synthesized. Area is that of the cells and
macros, and flops count every sequential cell.

.. list-table::
   :header-rows: 1
   :widths: 16 18 11 9 15 8 23

   * - Unit
     - Module
     - Cells
     - Flops
     - Area
     - Macros
     - Worst slack of paths ending in it
   * - ``u_tag_pipe``
     - ``al1_tag_pipe``
     - 20,167
     - 4,631
     - 5,046.3 um2
     - 8
     - +362.4 ps
   * - ``u_epoch_mgr``
     - ``al1_epoch_mgr``
     - 4,349
     - 473
     - 567.4 um2
     - 0
     - +617.6 ps
   * - ``u_mshr``
     - ``al1_mshr``
     - 32,769
     - 4,034
     - 4,404.9 um2
     - 0
     - +497.1 ps
   * - ``u_data_banks``
     - ``al1_data_banks``
     - 47,713
     - 4,555
     - 28,131.7 um2
     - 8
     - +687.9 ps
   * - ``u_ret_path``
     - ``al1_ret_path``
     - 32,256
     - 5,621
     - 9,355.0 um2
     - 17
     - +475.9 ps
   * - ``u_store_path``
     - ``al1_store_path``
     - 46,178
     - 6,221
     - 10,176.1 um2
     - 18
     - +316.6 ps
   * - ``u_link``
     - ``al1_link``
     - 45,866
     - 9,092
     - 6,611.7 um2
     - 0
     - +354.9 ps
   * - ``u_atomic``
     - ``al1_atomic``
     - 220,521
     - 29,869
     - 28,022.3 um2
     - 0
     - +311.7 ps
   * - ``u_regs``
     - ``al1_regs``
     - 2,151
     - 404
     - 335.5 um2
     - 0
     - +774.4 ps
   * - top level
     - ``al1_top``
     - 881
     - 0
     - 77.6 um2
     - 0
     - +366.7 ps (outputs)
   * - whole design
     -
     - 452,851
     - 64,900
     - 92,728.4 um2
     - 51
     - +311.7 ps

No endpoint fails setup. The worst setup paths run from the epoch manager's current epoch through
the in-place decision at C into the combining entries' phases (+311.7 ps), from the write tracking's
release queue back into itself (+316.6 ps) and from the current epoch to the write counters
(+320.1 ps). Every pair of units has at least 311.7 ps.

The worst hold path between two units has +4.9 ps, from the L2 link's sent strobe into a
register-file macro of the write tracking. The next are +17.7 ps (data banks into a register file of
the return path) and +28.7 ps. The block's outputs have down to -6.8 ps (``rsp_o``,
``link_wd_last_o`` and ``rel_cpl_o`` straight from registers), which is held to the output budget
by the layout of the driving unit, and a path within the return path from a register into a
register-file macro has -11.9 ps, which its layout repairs.

The combining accumulate path of design review DR-13, from the bypass register of the accumulate
stage through the lane ALU into the entry data, has +563.2 ps.

The run took about 25 minutes, and its timing step was run again after the hold check was changed
to pairs of units.

Each unit's own synthesis gives its ports 444 ps of the cycle on the far side, so a unit output
must be ready 444 ps before the edge and an input may arrive 444 ps after it. The table gives the
worst path that ends at an output of each unit (a path from an input straight to an output has
444 ps at each end), measured by ``make pnr PNR_UNIT=<unit> PNR_STOP=synth`` unless marked
otherwise, with the earlier constraints, which had no clock uncertainty, port load or input
transition (see Layout). No unit had a failing endpoint.

.. list-table::
   :header-rows: 1
   :widths: 18 30 12 40

   * - Unit
     - Parameters
     - Cells
     - Worst path to an output
   * - ``al1_tag_pipe``
     - large build
     - 16,702
     - +468.0 ps, ``cur_epoch_i`` to ``c_dop_o``
   * - ``al1_epoch_mgr``
     - large build
     - 3,915
     - +1,039.2 ps (worst path of the unit)
   * - ``al1_mshr``
     - large build
     - 31,755
     - +627.6 ps, ``cur_epoch_i`` to ``c_push_valid_o``
   * - ``al1_ret_path``
     - large build
     - 32,418
     - +1,631.7 ps, from the register of ``a_entry_o``
   * - ``al1_data_banks``
     - ``Banks 2`` (``PNR_MAX_CELLS=0``)
     - 34,182
     - +1,090.5 ps, ``e_slot_data_o``, and +1,503.3 ps for the in-place result ``w_amo_data_o``
   * - ``al1_store_path``
     - large build (``PNR_STOP=cts PNR_MAX_CELLS=0``)
     - 46,120
     - +753.5 ps (worst path of the unit, to ``int_o``)
   * - ``al1_link``
     - ``RspLines 4``, before its fill offer was registered (``make pnr``)
     - 35,283
     - +896.3 ps, ``d_rsp_line_i`` to ``d_rsp_data_o``
   * - ``al1_cmb_ctrl``
     - ``Waves 2 CmbEntries 4 WriteTags 32 LinkBytes 32`` (``PNR_STOP=cts PNR_MAX_CELLS=0``)
     - 18,479
     - +510.6 ps, ``c_op_i`` to ``acc_entry_o``
   * - ``al1_cmb_accum``
     - large build (``PNR_STOP=cts PNR_MAX_CELLS=0``)
     - 17,249
     - +1,475.2 ps
   * - ``al1_amo_alu``
     - large build (``PNR_STOP=cts PNR_MAX_CELLS=0``)
     - 24,300
     - +589.5 ps, input to output
   * - ``al1_cmb_data``
     - ``CmbEntries 4`` (``PNR_STOP=cts PNR_MAX_CELLS=0``)
     - 31,361
     - +1,072.1 ps

The register block meets sign-off in layout with its port budgets (see Layout).

Two arrays of more than 4,096 bits are kept in flops. The combining entry data (16 lines) are
read twice and written once in every cycle of the hot-counter case, so a RAM would need two copies
of 16 macros (design review DR-13). The six response lines would use 6 of the 64 rows of 16
macros, about the area of the flops. Stores reach the write-combining entry data through a stage
of flops, because a trial that wrote them straight from stage C failed by 298.7 ps on 1,042
endpoints.

Layout
------

``make pnr PNR_UNIT=<module>`` takes one unit through the stock OpenROAD flow from one
configuration (``syn/config.mk``) and one SDC (``syn/al1_top.sdc``), with ``clk_i`` at 2,222 ps.
A unit over 40,000 cells at the large build's sizes is laid out at the small build's value of the
parameter that scales it, given in ``PNR_PARAMS``.

The registers on the far side of a unit's ports hang on the same clock tree as its own, so the ports
are timed against ``clk_i`` at a reference pin, the clock pin of the unit's first register by name
(``-reference_pin``). Its arrival is propagated at each corner, so the port clock latency follows
the unit's own tree at the slow and the fast corner alike, and before placement it is zero. Every
port has 444 ps maximum external delay. An input may change 44 ps after the edge at the earliest,
and an output must not change earlier than 44 ps after it (minimum output delay -44 ps), so the
hold budgets of two neighbouring units add up. The constraints add 30 ps of setup uncertainty for
the jitter of the clock source and 10 ps of hold uncertainty for the skew between neighbouring
units' trees, a 4 fF load on every output and a BUFx2 driving every input. The reset gets a 40 ps
transition instead of a driver, because before placement it is one unbuffered net. Before placement
the recovery and removal checks of the asynchronous clears are left out, and the reset's paths into
logic keep the input budget of every other port. Hold repair before routing aims at 20 ps of slack.

These budgets add up across a port only when the reference pins of the two units see the same
clock arrival in the block, so the block's clock tree must balance the units at their reference
pins to within the 10 ps of hold uncertainty. A path that crosses units gets 444 ps at each of
their ports in the units' own runs, so only ``make synth``, before placement and with ideal
clocks, bounds its whole length, with its 222 ps margin.

The lane ALU has no register and no clock port, so its ports are timed against a virtual clock of
the same period, every path runs from port to port, and the latency cancels.

Units place with a 2 um macro halo at 40% utilization and 0.60 placement density. The return path
and the store path, which read a line across sixteen or more register files whose signal pins sit
on one edge, take a 10 um horizontal and 4 um vertical halo at 30% utilization and 0.50 density,
and so does the tag pipe, whose global routing ended with 33 overflows beside its eight macros on
the narrower floorplan.
The accumulate stage and the lane ALU, which carry whole lines in and out, have more ports than
the edge of a die at 40% utilization takes at the default pin spacing of two tracks, so they are
placed at 30% utilization with their pins one track apart.

A layout run fails when

* a clocked unit's ports are not timed against a register of its own tree,
* the CTS or global route log shows that timing repair stopped at its buffer limit or left hold
  checks unrepaired,
* a net is left unrouted, the router reports a DRC violation, or a slack is negative at either
  corner.

Units
~~~~~

Cells are those of the unit's own synthesis. The atomic unit has no parameter that brings it under
40,000 cells (88,188 at its smallest sizes), so it is laid out in four parts, one level down: the
entry control with the returning-atomic tag table, the accumulate stage, the lane ALU and the entry
data. A part over 40,000 cells at the large build's sizes takes the smallest swept sizes that bring
it under.

.. list-table::
   :header-rows: 1
   :widths: 18 26 22 34

   * - Unit
     - Parameters
     - Cells
     - State with the present constraints
   * - ``al1_regs``
     - large build
     - 2,151 (``make synth``)
     - meets sign-off
   * - ``al1_epoch_mgr``
     - large build
     - 3,915
     - meets sign-off
   * - ``al1_amo_alu`` (atomic unit)
     - large build (``Bytes 128``)
     - 24,300
     - meets sign-off
   * - ``al1_cmb_ctrl`` (atomic unit)
     - ``Waves 2 CmbEntries 4 WriteTags 32 LinkBytes 32``
     - 18,479 (57,009 at the large build)
     - meets sign-off
   * - ``al1_tag_pipe``
     - large build
     - 20,167 (``make synth``)
     - meets sign-off
   * - ``al1_mshr``
     - large build
     - 32,769 (``make synth``)
     - not laid out
   * - ``al1_ret_path``
     - large build
     - 32,418, 17 macros
     - not laid out
   * - ``al1_data_banks``
     - ``Banks 2``
     - 34,182, 8 macros (47,713 at the large build in ``make synth``)
     - not laid out
   * - ``al1_link``
     - ``RspLines 4``
     - 35,283 (41,925 at the large build)
     - not laid out
   * - ``al1_store_path``
     - ``Waves 8``
     - 30,792, 18 macros (46,120 at the large build)
     - not laid out
   * - ``al1_cmb_accum`` (atomic unit)
     - large build
     - 17,287
     - not laid out
   * - ``al1_cmb_data`` (atomic unit)
     - ``CmbEntries 4``
     - 31,361 (121,807 at the large build)
     - not laid out

Routed runs
~~~~~~~~~~~

Each row is one run of ``make pnr PNR_UNIT=<unit>`` with the parameters given and the present
constraints. Cells and area leave out fill and tap cells. Every run routed every net with no router
DRC violation. The port clock latency is the arrival at the reference pin at the slow and the fast
corner, and the tree is the range of arrivals at the register and macro clock pins.

.. list-table::
   :header-rows: 1
   :widths: 11 12 9 9 13 13 16 17

   * - Unit
     - Parameters
     - Cells
     - Cell area
     - WC setup / hold
     - BC setup / hold
     - Routed tree, WC and BC
     - Port clock latency, WC and BC
   * - ``al1_regs``
     - large build
     - 2,766
     - 376.6 um2
     - +490.1 / +21.0 ps
     - +941.5 / +18.4 ps
     - 123.8 to 144.4 ps, 62.2 to 74.8 ps
     - 124.5 ps, 62.9 ps
   * - ``al1_epoch_mgr``
     - large build
     - 4,259
     - 553.6 um2
     - +611.5 / +40.5 ps
     - +1,095.4 / +18.1 ps
     - 141.9 to 162.5 ps, 70.9 to 83.1 ps
     - 143.7 ps, 73.0 ps
   * - ``al1_amo_alu``
     - large build
     - 25,075
     - 2,579.7 um2
     - +252.4 / +104.6 ps
     - +740.8 / +43.6 ps
     - no clock
     - no clock
   * - ``al1_tag_pipe``
     - large build
     - 24,966
     - 5,435.9 um2
     - +40.9 / +40.5 ps
     - +730.2 / +12.0 ps
     - 230.1 to 287.6 ps, 139.4 to 179.9 ps
     - 250.1 ps, 149.9 ps
   * - ``al1_cmb_ctrl``
     - ``Waves 2 CmbEntries 4 WriteTags 32 LinkBytes 32``
     - 18,451
     - 2,431.3 um2
     - +24.4 / +32.5 ps
     - +823.1 / +18.3 ps
     - 153.5 to 182.0 ps, 87.8 to 106.2 ps
     - 162.3 ps, 93.0 ps

The tag pipe's first run with the present constraints and the written bit of design review RR-16
stopped in global routing with 33 overflows left on M3, M5 and M7 (GRT-0116), on the floorplan of
2 um halos at 40% utilization. The run in the table is on the wider floorplan of the return path.
Its hold repair inserted 343 buffers at the clock tree and 32 after global routing. Its detailed
router was stopped twice by the kernel for lack of memory while other builds shared the machine,
and the third start, from global routing, finished in 32 minutes with a peak of about 11 GB.

The fast corner's tree is about half the slow corner's, not two thirds, so a single latency figure
taken from the slow corner would have held the fast corner's inputs to an edge about 60 to 70 ps
later than their registers see.

Runs with the earlier constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below used the earlier constraints and do not speak for the present ones. The ports were
timed against a virtual clock whose source latency was one hand-set figure per unit (the shortest
slow-corner arrival of its tree, first from a tree built without repair and scaled by 0.79, then
from its routed tree), used at both corners. Inputs and outputs both had 44 ps of minimum external
delay, so an output could change 44 ps before the edge while an input was assumed to change no
earlier than 44 ps after it. There was no clock uncertainty, port load or input transition, and
before placement every path from ``rst_ni`` was left out. A run failed when its routed tree's
shortest slow-corner arrival was more than 10% away from the figure.

Each row is one run of ``make pnr PNR_UNIT=<unit>`` with the parameters given. Cells and area
leave out fill and tap cells. Every run routed every net with no router DRC violation.

.. list-table::
   :header-rows: 1
   :widths: 11 11 8 9 9 13 13 12 14

   * - Unit
     - Parameters
     - Port clock latency
     - Cells
     - Cell area
     - WC setup / hold
     - BC setup / hold
     - Routed tree
     - Result
   * - ``al1_regs``
     - large build
     - 123 ps
     - 2,773
     - 376.3 um2
     - +554.9 / +30.1 ps
     - +983.0 / +37.8 ps
     - 123.7 to 141.1 ps
     - meets sign-off
   * - ``al1_link``
     - ``RspLines 4``
     - 231 ps
     - 39,288
     - 5,569.0 um2
     - +386.1 / +86.3 ps
     - +812.6 / +0.8 ps
     - 213.0 to 254.1 ps
     - meets sign-off, on the RTL before the fill offer and write-data head were registered and
       before the fix of design review RR-15
   * - ``al1_tag_pipe``
     - large build
     - 245 ps
     - 21,456, 8 macros
     - 4,968.3 um2
     - +35.6 / +45.7 ps
     - +738.2 / +14.8 ps
     - 265.6 to 326.3 ps
     - meets sign-off
   * - ``al1_epoch_mgr``
     - large build
     - 140 ps
     - 4,230
     - 551.2 um2
     - +712.1 / +35.3 ps
     - +1,153.9 / +33.2 ps
     - 140.2 to 163.1 ps
     - meets sign-off
   * - ``al1_cmb_ctrl``
     - ``Waves 2 CmbEntries 4 WriteTags 32 LinkBytes 32``
     - 150 ps
     - 18,565
     - 2,439.2 um2
     - +37.4 / +62.2 ps
     - +905.1 / +42.8 ps
     - 152.5 to 183.0 ps
     - meets sign-off
   * - ``al1_ret_path``
     - large build
     - 300 ps
     - 39,075, 17 macros
     - 9,965.1 um2
     - +257.7 / +80.9 ps
     - +1,106.4 / -6.1 ps
     - 264.3 to 362.2 ps
     - fails. Fast-corner hold fails by up to 6.1 ps on 254 endpoints (-647.7 ps in total).
       The worst paths run from a register straight to a response output (``rsp_o``), because
       the routed tree starts 11.9% before the figure, so the SDC now takes 264 ps. On the wider
       floorplan, with 3,496 hold buffers from repair after the clock tree. Detailed routing left
       11,497 violations after its first pass, 1,657 after the second, 1,065 after the third and
       26 after the fourth, and none at its end, after 2 hours 19 minutes with the router at up
       to 17.2 GB
   * - ``al1_amo_alu``
     - large build
     - 0 ps, no clock
     - 25,074
     - 2,578.6 um2
     - +187.5 / +165.2 ps
     - +759.9 / +125.2 ps
     - no clock
     - meets sign-off, with its pins one track apart at 30% utilization
   * - ``al1_mshr``
     - ``Mshrs 16 Waves 8 EpochW 6`` (small build)
     - ideal clock
     - 7,785
     - 1,034.9 um2
     - +464.5 / +13.1 ps
     - +936.9 / +18.1 ps
     -
     - earlier SDC, which took the port delays from the ideal clock

The scaled figure of 0.79 does not hold for the smallest units, whose trees barely change in
repair, so the epoch manager and the register block take the figures of their routed trees. The
tag pipe's figure is 245 ps because its run at 310 ps, the figure of its unrepaired tree, routed
to a tree of 245.1 to 302.1 ps and failed fast-corner hold by 36.5 ps on 1,604 outputs. Its next
run at 245 ps, before the 20 ps hold margin, failed fast-corner hold by 0.4 ps on one path from a
register to a register-file write address, which hold repair before routing had met. The run in
the table is the third, with the hold margin and a clock tree built without dummy loads. With
dummy loads, the clock tree placed one in a pocket closed by three register-file macros and their
halos, more than 100 rows from a free site, and detailed placement after the clock tree failed.
Its routed tree starts 8.4% after the figure.

Two runs with the earlier constraints were stopped.

.. list-table::
   :header-rows: 1
   :widths: 13 10 8 69

   * - Unit
     - Parameters
     - Port clock latency
     - State when stopped
   * - ``al1_ret_path``
     - large build, earlier floorplan
     - 300 ps
     - With a 2 um macro halo, 40% utilization and 0.60 placement density. Stopped in detailed
       routing to free memory, after 1 hour 40 minutes with the router at up to 15.9 GB. Hold
       repair after the clock tree inserted 4,214 buffers on 2,226 endpoints. After global
       routing, repair found no setup or hold violation at the slow corner, with +360.6 ps of
       setup slack. Detailed routing left 14,055 violations after its first pass and 5,215 at 90%
       of its second. The repaired tree ran from 267.8 to 358.9 ps, so the shortest arrival was
       10.7% below the figure.
   * - ``al1_data_banks``
     - ``Banks 2``
     - 324 ps
     - On the RTL before the in-place result left from registers. Stopped in hold repair after
       the clock tree. Setup repair had left -192.6 ps on 875
       endpoints, the in-place result outputs ``e_amo_data_o``, which leave the E stage's ALU
       with 444 ps of the cycle given to the port. Hold repair was working through 2,067
       endpoints, the worst -194.3 ps at the store data register ``d_store_q``, whose inputs
       arrive 44 ps after a port latency well before the late end of the unit's tree.

Gate-level checks
-----------------

``make gates-reset PNR_UNIT=<unit>`` runs the synthesized netlist of a layout run from unknown
state in Icarus and passes when every checked output is known after reset. The payload outputs
that the Makefile lists for the unit are not checked, and the inputs it names as known come from
reset registers. ``make gates PNR_UNIT=<unit>`` also runs the top-level test ``smoke`` of the
large build with the netlist in place of the unit, and it takes only a unit laid out at the large
build's sizes.

.. list-table::
   :header-rows: 1
   :widths: 16 34 26 24

   * - Unit
     - Netlist
     - ``make gates-reset``, outputs checked
     - ``make gates`` (``smoke``)
   * - ``al1_regs``
     - run with the present constraints
     - all known (5)
     - passed
   * - ``al1_tag_pipe``
     - run with the present constraints and the written bit
     - all known (21)
     - passed
   * - ``al1_epoch_mgr``
     - run with the present constraints
     - all known (8)
     - passed
   * - ``al1_mshr``
     - an earlier run
     - all known (7)
     - not run
   * - ``al1_ret_path``
     - 300 ps run on the wider floorplan
     - all known (4)
     - not run
   * - ``al1_data_banks``
     - ``Banks 2``, with the tag pipe's data operation taken as known, since that unit leaves
       reset with it known
     - all known (5)
     - not possible at reduced sizes
   * - ``al1_link``
     - ``RspLines 4``
     - all known (14)
     - not possible at reduced sizes
   * - ``al1_cmb_ctrl``
     - ``Waves 2 CmbEntries 4 WriteTags 32 LinkBytes 32``, run with the present constraints
     - all known (12)
     - not possible at reduced sizes
   * - ``al1_cmb_accum``
     - large build
     - all known (2)
     - not run
   * - ``al1_amo_alu``, ``al1_cmb_data``
     - none
     - not applicable, because neither part has reset state or a control output, and the check
       stops with no output to check
     - not run
   * - ``al1_store_path``
     - none
     - not run
     - not run

The data banks and the L2 link have changed since the runs whose netlists are checked above, so
their rows do not speak for the present RTL. The RTL of the register block, the epoch manager, the MSHR
file and the return path has not changed since. The register block's netlist was made again by
``make pnr PNR_UNIT=al1_regs PNR_STOP=synth`` for ``make gates``, from the same RTL and
configuration as its layout run. At seed 1 the register block's testbench also passed
``regs_access``, ``regs_counters``, ``regs_illegal`` and ``reset_short``, and the epoch manager's
passed ``acquire_latency``, ``epoch_wrap``, ``epoch_wrap_full``, ``fill_before_acquire``,
``secondary_newer``, ``dr3_release``, ``sweep_slots``, ``epoch_random`` and ``reset_short``. A copy of that netlist with one bit of the
current epoch tied to 0 failed ``smoke`` on an assertion of the tag pipe. The tag pipe's testbench also
passed ``random_mix``, ``atomic_written``, ``write_inplace_error``, ``wc_inplace``,
``atomic_random``, ``dr1_store_fill``, ``evict_race`` and ``reset_short`` at seed 1. The runs are
without delays, so they check function and reset, not timing. The epoch manager's carried acquire epoch is a payload output, because it is
read from the wave table at the T stage's wave, which the check leaves unknown. The testbench's
reads of signals inside the units are left out of a gate-level build, which keeps none of them.

Mutants
-------

``dv/mutants.tsv`` holds 30 one-line faults, planted on purpose as deliberate test bugs and never
in the product. Each line was drawn with ``shuf`` from the lines of the units, half of them in
control logic, and its fault picked from a fixed list of operators. ``make mutants`` applies the
faults to a copy of the repository under ``build/mutants``, where ``+mutant=<id>`` selects a fault
at run time so that each testbench is built once, and a row whose line cannot be rewritten that
way gets a copy of its own. Every test first runs without a fault and must pass. A row is killed
when its test fails, by a check, an assertion or the cycle watchdog. The target fails on a build
error, a wall-clock time-out, a row whose text is no longer found near its line, or a survivor
that has neither a passing proof in ``dv/eqy`` nor a waiver in ``dv/mutants_waived.txt``. A proof
is an eqy script, or an sby miter where the mutant is equivalent only for the inputs that the
neighbouring units can send. Either runs on a copy of the RTL with the fault applied. Every row
ran at seed 1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Rows
   * - killed
     - 27
   * - survived, proved equivalent with eqy
     - M005 (reset value of the assembly error flag, response buffer at 4 MSHRs, 4 write tags and
       2 response lines, proved from reset), M026 (sweeper debt compare, epoch manager at the small
       build's sizes)
   * - survived, proved equivalent with an sby miter
     - M017 (next bit of an entry set instead of cleared at its pop, return path at 2 waves, 4
       return entries and 4 return slots)
   * - survived, waived
     - none

M030 left the table because its line is gone, and M033 was drawn in its place.

M017 and M028 were waived, on reasoning from the code, until M017 was proved by the miter below
and M028 was killed by ``reset_short``. The outcomes above are those of the full target in the
``.ci/run`` above, in which the 27 drawn and 4 planted rows that its tests kill were killed and
M005, M026 and M017 were proved equivalent.

M028 lets any valid op, or any op with the front-side source, count as a front-side op at C. It
survives every test whose resets last two clock edges or more, and a miter of two write tracking
units fed by a tag pipe proved it equivalent under that reset length. The interface specification
gives no minimum reset length, so the row names ``small/reset_short``, whose resets of one edge
kill it. With a workgroup release at T and a store of the same wave at C when such a reset comes,
the release lane afterwards offers a completion for a wave with no release outstanding. The test
killed it at seeds 1 to 4.

The miter drives the original unit and the mutated copy with the same inputs and asserts that
every output matches in every cycle. It also asserts that every register matches, which closes
the k-induction at depth 2 with Bitwuzla. Registers without a reset start from one value common
to both copies, as eqy matches them.

The M017 miter instantiates the return path harness of the formal proofs, with its assumptions on
the pipeline, and proves the harness's invariants along with its own. The next bit of an entry
that is not live is left out of the register match. The mutant sets only that bit, no choice reads
it while the entry is not live, and the append that makes the entry live again clears it. The
harness's limits apply: reset in the first cycle only, waves 0 to 2, and lanes 0 to 3 carrying
the take order. The slot data are free.

The miter was also run once in bmc mode, with the register match left out, against M018 (the
next bit of an entry set instead of cleared at its append), which the tests kill, and failed on an
output at step 10. In a run of ``make mutants MUTANTS="M017 M028" JOBS=2``, beside the testbench
build, the M017 proof took 303 s (124 s processor time). ``make equiv JOBS=2`` proved M005, M026, M017 and the since removed M028 miter
one after another in 641 s.

``dv/planted_faults.tsv`` holds four more deliberate test bugs, chosen by hand rather than drawn, to
show that the reference model's checks of returning-atomic errors catch a faulty design. ``make
mutants`` runs them in the same way. Each is caught by a check of the reference model in its test.

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Row
     - Fault
     - Caught by
   * - P1
     - the return path gives a response with the error flag to another wave
     - ``cover_atomic_errors`` (response for a wave with no outstanding load)
   * - P2
     - a returning atomic answered with an error returns without the error flag
     - ``cover_atomic_errors``
   * - P3
     - a release whose wave had a write acknowledged with an error completes without the error
     - ``cover_atomic_errors`` (release check)
   * - P4
     - a returning atomic's old value is placed by another tag's table entry
     - ``amoerr_overcredit`` (old-value check), where the other tests stop earlier on an
       assertion of the return path

Parameter sweep
---------------

``make sweep`` builds every entry of ``SWEEP_ALL`` without coverage instrumentation and runs its
tests. Every entry runs ``atomic_random`` and ``atomic_random_remote``, so the atomic unit and the
combining buffer see every swept value of Waves, Mshrs, Ways and EpochW. The three entries with 64
wave slots also run ``random_mix_wide``, because ``random_mix`` sends from at most 16 waves. The two
entries that ``make test`` runs keep their lists there and take the added tests only in
``make sweep``.

The run at seed 1 was ``make sweep SWEEP_PARALLEL=1 JOBS=3 SEED=1`` on the RTL with the written
bit of design review RR-16 and on the testbench whose reference model keeps its functions out of
line. It built the eight entries one at a time and ran their 45 tests. 44 passed, and
``small_e4/atomic_random_remote`` was stopped by the 600 s time-out with an empty log, while the
machine ran out of memory under other builds and a layout run (the kernel stopped eight processes
during the run). Four more runs of that test at seed 1 on the same testbench, one of them
``make sweep SWEEP_ONLY=small_e4 SEED=1``, passed in 10 to 16 s, each with 13,019 cycles and every
one of its 3,281 lane operations applied. The run took 4,902 s, with builds of 109 s to 155 s on
the lightly loaded machine and up to 2,246 s while it was out of memory.

The same command at ``SEED=2`` then ran the 45 tests again in 212 s, and all of them passed. Its
builds took under 2 s each, because Verilator found the sources and options unchanged and kept the
testbenches of the seed 1 run. The line-age check ran on 51,521 loads at seed 2.

.. list-table::
   :header-rows: 1
   :widths: 16 30 40 14

   * - Build
     - Parameters
     - Tests
     - Result
   * - ``wide_e4``
     - large build, Ways = 2, EpochW = 4, Waves = 64
     - ``dr11_acquire_miss``, ``epoch_wrap``, ``epoch_age``, ``epoch_window``, ``atomic_random``,
       ``atomic_random_remote``, ``random_mix_wide``
     - pass at seeds 1 and 2
   * - ``small_e16``
     - small build, EpochW = 16, Ways = 16, Mshrs = 4, Waves = 2
     - ``epoch_random``, ``random_mix``, ``atomic_random``, ``atomic_random_remote``
     - pass at seeds 1 and 2
   * - ``small_e4``
     - small build, EpochW = 4, Ways = 2, Mshrs = 4, Waves = 2
     - ``epoch_random``, ``random_mix``, ``epoch_wrap``, ``epoch_age``, ``atomic_random``,
       ``atomic_random_remote``
     - pass at seeds 1 and 2, but ``atomic_random_remote`` timed out once at seed 1 (see above)
   * - ``large_e16``
     - large build, EpochW = 16, Ways = 16, Mshrs = 64, Waves = 64
     - ``epoch_random``, ``random_mix``, ``atomic_random``, ``atomic_random_remote``,
       ``random_mix_wide``
     - pass at seeds 1 and 2
   * - ``large_e6``
     - large build, EpochW = 6, Ways = 16, Mshrs = 4, Waves = 2
     - ``epoch_random``, ``random_mix``, ``epoch_wrap``, ``epoch_age``, ``atomic_random``,
       ``atomic_random_remote``
     - pass at seeds 1 and 2
   * - ``small_e12``
     - small build, EpochW = 12, Ways = 2, Mshrs = 64, Waves = 64
     - ``epoch_random``, ``random_mix``, ``atomic_random``, ``atomic_random_remote``,
       ``random_mix_wide``
     - pass at seeds 1 and 2
   * - ``wide_e4_default``
     - large build, Ways = 2, EpochW = 4
     - ``dr11_acquire_miss``, ``epoch_wrap``, ``epoch_age``, ``epoch_random``, ``atomic_random``,
       ``atomic_random_remote``
     - pass at seeds 1 and 2
   * - ``small_e4_dr11``
     - small build, EpochW = 4
     - ``dr11_acquire_miss``, ``epoch_wrap``, ``epoch_age``, ``epoch_random``, ``atomic_random``,
       ``atomic_random_remote``
     - pass at seeds 1 and 2

The acquire latency printed by ``dr11_acquire_miss`` and ``epoch_window`` was 3 cycles on every
build and seed that runs them.

The wraparound tests of the list run only on the 4-bit and 6-bit entries. ``epoch_wrap_full`` runs
the traffic of ``epoch_wrap`` for two and a half turns of the counter at any width, and keeps the
last wave out of the acquire rotation so that it is clamped between acquires. It ran once at seed 1
on the ``small_e12`` entry, with the testbench from before the line-age check and the remote
ordering, and passed, with 10,255 advances of the 12-bit counter in 10,240 steps, 26,762 requests
and 58,751 cycles. It took 270 s of processor time and 581 s of wall time on the shared machine, and
no entry lists it, to keep every sweep test to about 3 minutes. The test ran at about 100 requests
per second of processor time. Two turns of a 12-bit counter need at least 8,192 steps of a miss and
an acquire, 16,384 requests, which at that rate is about 165 s for a variant without the probe and
store traffic. Such a variant was not written. At 16 bits the test needs 16 times the steps, about
70 minutes of processor time, and a run of it on the ``large_e16`` testbench was stopped unfinished
after 1,500 s. No test of the list therefore wraps a counter of 12 bits or more.

``random_mix`` keeps its limit of 16 waves, because sending from every wave would change its
traffic on the large build, where it uses 16 of the 32 waves. The 64-wave entries run
``random_mix_wide`` instead, which sends from every wave slot over a smaller pool of lines.

Coverage
--------

``make coverage`` ran on the data of the full ``make test`` at seed 1 of the ``.ci/run`` above.
The five listed known failures are left out of the data. ``dv/coverage_waivers.txt`` is empty.

.. list-table::
   :header-rows: 1
   :widths: 40 15 25 20

   * - Measure
     - Hit
     - Total
     - Goal
   * - Lines of ``rtl/``
     - 2,002
     - 2,009 (99.65%)
     - 90%
   * - Branches of ``rtl/``
     - 723
     - 730 (99.04%)
     - 90%
   * - Cover points of the test plan
     - 91
     - 91
     - every one

The cover point ``cov_dr4_wc_data_pending`` of design review DR-4 was hit 58 times in that run.

Formal proofs
-------------

``make formal`` proves the nine properties of the formal proofs reference at small sizes, six
unbounded and three bounded. The times below come from separate runs on a shared machine and are
wall-clock times unless processor time is named.

.. list-table::
   :header-rows: 1
   :widths: 22 38 15 25

   * - Proof
     - Mode and depth
     - Result
     - Run time
   * - ``link_pool``
     - prove
     - PASS
     - 496 s of processor time
   * - ``epoch_window``
     - prove
     - PASS
     - 6 s
   * - ``epoch_window_line``
     - bmc, depth 32
     - PASS
     - 94 s
   * - ``epoch_acquire``
     - prove
     - PASS
     - 45 s
   * - ``epoch_release``
     - bmc, depth 18
     - PASS
     - 29 s (20 s processor time)
   * - ``epoch_release_four_places``
     - bmc, depth 20
     - PASS
     - 147 s (97 s processor time)
   * - ``ret_path``
     - prove, k-induction, depth 2 (Bitwuzla)
     - PASS
     - 36 s (30 s processor time), with free slot data
   * - ``mshr_alloc``
     - prove, k-induction, depth 8 (Yices)
     - PASS
     - 8 s (6 s processor time)
   * - ``tag_holder``
     - prove, PDR
     - PASS
     - 29 s (17 s processor time)

Each harness was also run once against a planted fault, outside ``make formal``, and failed.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Proof
     - Planted fault
     - Outcome
   * - ``ret_path``
     - a list append that always starts a new list head
     - fails
   * - ``mshr_alloc``
     - a store that no longer closes the open MSHR of its line
     - fails
   * - ``tag_holder``
     - a lookup that ignores the commit record for a line installed one cycle earlier
     - fails
   * - ``tag_holder``
     - the arbiter puts fills ahead of invalidates
     - the invalidate property fails at step 1
   * - ``epoch_window``, ``epoch_window_line``
     - the sweeper's retirement removed from their shared harness, at 4-bit epochs
     - fails at step 19, within the depth of ``epoch_window_line``
   * - ``epoch_release``
     - completion bound of 7 counted cycles instead of 8
     - fails at step 13
   * - ``epoch_release_four_places``
     - completion bound of 9 counted cycles instead of 10
     - fails at step 17

Not run in ``make formal``:

* ``epoch_window_line`` did not finish as an unbounded proof (``abc pdr`` passed 37 frames in about
  200 s), so it is bounded. The release proofs are bounded because each step of the search takes
  about four times as long as the one before. With two queue places depth 19 took 102 s and depth
  20 did not finish within 500 s, and depth 21 with four places was not tried.
* The window and acquire properties were proved at 4 sets only.
* The release harness checks only the completion bound. Checks that a completion answers the
  oldest release of its wave after every write it waits on, and that the phase flips only into a
  drained phase, made the search many times slower (the phase check alone took 400 s to depth
  17), so they were left out. Ordering and
  drain are checked in simulation by the reference model and by ``FlipBeforeDrain``.
* The check that ``tb_epoch_monitor`` fails with the sweeper disabled has not been run.

Model checking
--------------

``make model`` runs the seven configurations of the model checking reference on one thread of a
shared machine, each with its own liveness proof. Every run reports no error, reaches every cover
of its operation mix and finishes within its limit of 300 s of processor time. The
pipeline-epochs-wide row was measured by the model's run script alone, with the settings that
``make model`` gives it, and the other rows by ``make model`` before that run was added to it. What each run
leaves out is listed in the model checking reference.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Run
     - States
     - Rules fired
     - Seconds
   * - protocol-epochs
     - 1,487,268
     - 12,205,154
     - 129
   * - protocol-releases
     - 738,368
     - 4,958,196
     - 44
   * - protocol-wide
     - 442,905
     - 2,260,374
     - 21
   * - pipeline-data
     - 881,766
     - 3,766,812
     - 82
   * - pipeline-epochs
     - 90,872
     - 579,788
     - 9
   * - pipeline-epochs-wide
     - 985,725
     - 6,096,614
     - 210
   * - pipeline-evict
     - 641,780
     - 2,435,703
     - 82
