Model checking
==============

The acquire, release and epoch protocol and the main pipeline are model-checked with rumur, which
comes from the Debian package of the same name. The sources are ``model/protocol.m`` and
``model/pipeline.m``. ``make model`` copies a model into the build folder with the constants of
each run set, generates the verifier, compiles it with ``-O2 -mcx16`` and runs it on one thread
(``THREADS`` selects up to two). A run fails when the verifier reports an error, when a cover
property is never reached or when it does not finish within 300 s of processor time.
``make -C model mutants`` runs the plan as first written and a set of single faults. Each of those
runs must end in a property failure, and its trace is left in the build folder.

Both models are cut down from the full design. Each model is therefore run in three
configurations, and each configuration leaves out what the table under Runs names. The parts that
a configuration leaves out interact with the rest only through entry closes and pushes, which stay
nondeterministic in every run.

Protocol model
--------------

The protocol model takes every L1 operation at its commit point in one step. It contains loads
(device and system scope), stores, device-scope reductions, acquires and releases of device and
system scope, fills, acknowledgements, entry timeouts and drains, sweeper visits and the phase flip
of deferred releases. The L2 takes requests from the outbound queue, which stands for the queue and
the link together. It performs a request only when no older request to the same line is queued,
takes a system message only from the head and lets nothing pass one. It applies a write before it
acknowledges it, and its responses return in any order. The remote writer writes either line at any
time. A message that the receiving state does not expect stops the run with an assertion. A
workgroup acquire or release takes exactly the device path, so the models fire the device rule for
it, except in the runs that select the plan as first written.

The tables are the resident lines with valid bit and epoch, the MSHRs with line, epoch and closed
state, the write-combining and combining entries with wave mask and phase vector, the outbound
queue, the write tags with their tracking entries, and per wave the acquire epoch, the phase, two
outstanding counters, the release queue and the return queue.

Pipeline model
--------------

The pipeline model steps the stages A, T, C, D, E and W one clock cycle per rule. A admits one
operation per cycle from the front side (load, store, reduction, acquire, release), the response
buffer (fill), the drain or the sweeper, and the choice among them is free. The L2, the
acknowledgements, the remote writer, the release completion and the response port act between
cycles. Only the stalls and bypasses of the plan are modelled:

* the one-deep commit record at C,
* the acquire epoch of a load's wave, read at T and carried to C, with the forward of an acquire
  of that wave or a clamp of that epoch at C in the same cycle,
* the same-line hold at A (a store at T or C, or a read-modify-write at D, E or W, holds every
  load, store, reduction and fill of its line),
* the data-bank write slot (A admits no load, store or fill while a store is at C),
* the tag and epoch RAM read at A with the write-first bypass of the tag RAM wrapper,
* the E-stage bypass of back-to-back merges into one entry.

Every operation reserves at A the worst case of what it may need: a load an MSHR, its return entry,
two queue slots and a write tag, a store or reduction a buffer entry, a queue slot and a write tag,
a drain a queue slot and a write tag. The commit stage asserts that every resource it takes is
free, so a stall after admission shows as an assertion.

The tables that C reads (tag, epoch and valid bit of the way, MSHRs, buffer entries) are written
only at C, the entry timeout included. The view that C uses is therefore the current table, which
is what a lookup stale by one operation gives after the commit record is applied. For the runs that
switch the record off or read the tag RAM without the bypass, the model keeps the rows as they were
before the last commit and, for the tag RAM, before the one ahead of it, and builds the stale view
from them.

The write-combining and combining entries share one pool of two entries in the model. A line has
128 bytes in the design and one word in the model, so a store overwrites the whole line and a
read-modify-write differs from a plain write only in its timing.

Data values
-----------

Neither model carries data. Every copy of a line's data (resident line, fill in the response
buffer, fill and store data in the pipe) carries ghost bits instead: whether it is not older than
what the L2 holds now, whether it is not older than what the L2 held when the observed wave's last
acquire completed, whether it is not older than the last write the L1 accepted to the line, and
which unapplied write it holds if any. The waves are symmetric, so only wave 0 carries them. A load
is judged when its value is fixed: at a hit, at a merge into an MSHR whose read the L2 has already
performed, or when the L2 performs the read. In the last case the load records the newest write to
its line that the L2 had not applied when it committed, and that write must be applied before the
read.

Epochs
------

Both models keep the current epoch at zero and move every stored epoch back by one on an advance.
Every compare in the design is made against the current epoch (ages, and the equality compares of
the clamp and the MSHR close with the current epoch minus T), so the rotation only merges states
that behave alike. Every compare then crosses the wrap point, since every older epoch is stored as
a number above the current one. At 2-bit epochs the retire threshold T is 1, so every advance
retires every line, closes every open MSHR and clamps every wave to the current epoch. A secondary
miss from a newer epoch and a fill older than an advance that still installs cannot happen there,
so the protocol model is also run at 4-bit epochs (H = 8, T = 4).

Properties
----------

Both models check the following in every state or at the step where it applies.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Load freshness
     - A load of the observed wave returns a value not older than the L2 held when the wave's last
       acquire completed and not older than the last write that the L1 accepted to the line
       before the load. Values come only from writes, and a hit must read data of its own line.
   * - Release order
     - No release of the observed wave completes before the L2 has applied every write of the
       wave accepted before it. A system release completes only after the L2 performed its system
       release message.
   * - Exactly once
     - The parity of accepted writes and reduction operations of a line equals the parity of those
       the L2 applied whenever the line has no write in the L1.
   * - Epoch window
     - Every valid line, open MSHR and wave acquire epoch is at most H older than the current epoch.
   * - Progress
     - From every state a state with every queue, buffer, MSHR, tag, return entry and release
       empty is reachable (rumur liveness).
   * - Structure
     - At most one unpushed entry per line, at most one open MSHR per line (protocol), no queue,
       tag, entry or MSHR overflow after admission, every release completion belongs to a pending
       release.
   * - Link order (pipeline)
     - A read is never pushed while an older write to its line is still unpushed, and no write
       data reaches an entry after the link has sent it.
   * - Acquire epoch forward (pipeline)
     - The acquire epoch that a load carries from T equals its wave's acquire epoch at C.

Covers mark the corner cases of the requirements and of the design review. A run fails if one of
the covers that its operation mix can reach is never reached.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Cover
     - Runs
   * - Acquire while a fill is in flight (the fill returns after it)
     - protocol-epochs, protocol-wide, pipeline-epochs
   * - Fill issued before an advance installs after it
     - protocol-wide
   * - Advance with a resident line across the wrap point
     - protocol-epochs, protocol-wide
   * - Load to a line with a pending combined reduction
     - protocol-epochs, pipeline-data
   * - Secondary miss from a newer epoch on an older MSHR
     - protocol-wide
   * - Store to a line whose fill is in flight
     - protocol-epochs, pipeline-data, pipeline-evict
   * - Release deferred behind a system release
     - protocol-releases
   * - Two releases of a wave complete from one phase flip
     - protocol-releases
   * - Operation right behind a commit to its line
     - pipeline runs
   * - Entry pushed while its data is pending, write merged into a pending entry
     - pipeline-data
   * - Fill not installed because of a read-modify-write in flight, fill evicts the other line
     - pipeline-evict (eviction also pipeline-epochs)
   * - Advance while a sweep is still owed
     - pipeline-epochs
   * - Acquire at C of the wave of a load at T, clamp at C of the acquire epoch of a load at T
     - pipeline-epochs

Runs
----

Sizes common to the runs: two waves, two MSHRs, one return entry per wave, one way per set.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Run
     - Contents
     - Left out
   * - protocol-epochs
     - 2-bit epochs, two lines in two sets, loads of device and system scope, stores, reductions,
       device and system acquires, remote writes, sweeper. One write-combining entry, one combining
       entry, a 2-deep queue, one write tag.
     - Releases and counters.
   * - protocol-releases
     - One line, stores and reductions of both waves, device and system releases of wave 0 with a
       2-deep release queue, acquires. One write-combining entry, one combining entry, a 2-deep
       queue, two write tags.
     - Loads, remote writes, releases of wave 1.
   * - protocol-wide
     - 4-bit epochs, two lines in two sets, loads of device scope, acquires, remote writes,
       sweeper.
     - Stores, reductions, system scope, releases.
   * - pipeline-data
     - One line, loads, stores, reductions and a release of wave 0, stores of wave 1, drains,
       fills, entry timeouts. Two pooled entries, a 3-deep queue, two write tags, one release
       per wave.
     - Acquires, remote writes, sweeper, evictions.
   * - pipeline-epochs
     - Two lines in one set, loads and acquires of both waves, remote writes, sweeper, fills,
       evictions. A 2-deep queue.
     - Stores, reductions, releases.
   * - pipeline-epochs-wide
     - The mix of pipeline-epochs at 3-bit epochs. At 2-bit epochs every advance clamps every wave
       to the current epoch, so only this run can tell a missing acquire forward at T.
     - Stores, reductions, releases.
   * - pipeline-evict
     - Two lines in one set, loads and stores of both waves, fills, evictions, read-modify-writes
       against fills. A 2-deep queue, one write tag.
     - Reductions, releases, acquires, remote writes.

All pipeline runs allow at most three operations between T and W at once.

Each run is limited to 300 s of processor time rather than wall time, so that a loaded machine
does not fail it. The state counts and times of ``make model`` are in the sign-off reference.

Plan switches and faults
------------------------

Each constant below is zero in the committed models. ``make -C model mutants`` sets one at a time
and requires a failure. Where the plan as first written fails a review case, the switch reproduces
it and the default model carries the fix.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Run (constant)
     - Change
     - Failure found
   * - plan-workgroup-acquire (``PlanWorkgroup``)
     - Workgroup acquires and releases complete at C and change nothing.
     - A load after a workgroup acquire hits a line fetched before a remote write and returns a
       value older than the L2 held at the acquire.
   * - plan-workgroup-release (``PlanWorkgroup``)
     - As above, on the release run.
     - A workgroup release completes before the wave's store is applied.
   * - plan-release-bits (``PlanReleaseBits`` = 1)
     - Per-wave done bits, and deferred releases kept as a count without their scope. Device scope
       only.
     - A second release of a wave completes while the first completion still waits in the done
       bit, and one completion is lost.
   * - plan-release-scope (``PlanReleaseBits`` = 2)
     - Deferred releases kept as a count without their scope, every completion kept.
     - A system release deferred behind a device release completes as a device release, without
       its system release message.
   * - plan-no-pending-push-load (``PlanNoPendingPush``)
     - An entry whose data is pending is closed but not pushed. No stores.
     - A load right behind a reduction to its line pushes its read ahead of the reduction.
   * - plan-no-pending-push-store (``PlanNoPendingPush``)
     - As above, no loads.
     - A store right behind a reduction to its line opens a second unpushed entry for the line.
   * - plan-tag-read-first (``PlanTagReadFirst``)
     - The tag RAM read at A misses the write of the same cycle.
     - A load two cycles behind a fill that replaced its line hits on the old tag and returns the
       other line's data.
   * - mutant-no-flush (``MutNoFlush``)
     - A miss does not push the line's entry ahead of its read.
     - A load after a reduction by its own wave misses the reduction.
   * - mutant-store-keeps-mshr (``MutStoreKeepsMshr``)
     - A store leaves the open MSHR of its line open.
     - The fill installs data without the store and a later load hits it.
   * - mutant-always-reuse (``MutAlwaysReuse``)
     - An acquire never advances the epoch.
     - A load after an acquire hits a line fetched before a remote write.
   * - mutant-no-clamp (``MutNoClamp``)
     - No clamp of wave epochs.
     - Epoch window of the waves.
   * - mutant-no-urgent (``MutNoUrgent``)
     - Loads and stores are not held while a sweep is owed.
     - Epoch window of the lines.
   * - mutant-no-record (``MutNoRecord``)
     - C uses the T lookup without the commit record.
     - A load right behind a reduction to its line does not see the new entry and its read
       overtakes the reduction.
   * - mutant-no-line-hold (``MutNoLineHold``)
     - No same-line hold at A.
     - A load right behind a read-modify-write store reads the bank before W and returns the old
       value.
   * - mutant-link-ignores-pending (``MutLinkIgnoresPending``)
     - The link sends an entry whose data is pending.
     - The reduction's operand never reaches the L2 (exactly-once fails).
   * - mutant-no-victim-check (``MutNoVictimCheck``)
     - A fill may replace a way with a read-modify-write in flight.
     - The read-modify-write writes its line's data into a way that now holds the other line.
   * - mutant-lazy-sweep (``SweepUrgent`` = 1)
     - Loads and stores wait only while more than one sweeper visit is owed.
     - Epoch window of the lines at 2-bit epochs.
   * - mutant-no-acquire-forward (``MutNoAcquireForward``)
     - A load at T does not take the acquire of its wave at C, and the compare with the wave's
       epoch is left out. Run at 3-bit epochs, because at 2-bit epochs every line older than the
       current epoch is retired, so the stale acquire epoch decides nothing.
     - A load right behind an acquire of its wave hits a line fetched before a remote write.

Findings
--------

The models reproduce the four cases of the second design review (SR-1 to SR-4 in the design review
table) on the plan as first written and pass with the fixes. They also found the following.

* With a one-deep commit record and a tag RAM without the same-cycle bypass, a lookup is stale by
  two operations. The bypass of the tag RAM wrapper is required, not only convenient.
* When the plan keeps a pending entry unpushed, a store right behind a reduction to the same line
  needs a second unpushed entry or a stall after admission, besides the read that overtakes the
  reduction. Pushing the descriptor while the data is pending removes both.
* The sweeper pacing must allow for the operations already admitted when the debt grows. A load
  admitted before an advance can still miss in the new epoch, so one more advance can commit before
  the held loads take effect. With S sets, D = H - T and g visits owed per advance, counting gives
  D * g - U >= S as the condition for the window, where U is the number of owed visits at which
  loads and stores start to wait. The pipeline fails with U = 1 at 2-bit epochs and one set
  (mutant-lazy-sweep). The protocol model has no admitted operations in flight and allows one
  more advance: run by hand at 4-bit epochs and two sets, it passes with U = 3 and fails with
  U = 4.
* At 2-bit epochs the threshold T is 1, and the epoch machinery reduces to a flush of the cache on
  every advance. The corner cases of older MSHRs and older fills need 3 or more bits.
* With one way the data-bank write slot is never needed: the same-line hold keeps loads and stores
  of the line off D, and the victim rule keeps fills of the other line out of the way. The model
  keeps the slot and asserts that the bank is never used at D and W in one cycle, but no run can
  show the slot on its own.
* With a 2-deep outbound queue and worst-case reservation at A, a load cannot follow a store by
  fewer than two cycles, because the pair may need three queue slots. The pipeline run with writes
  uses a 3-deep queue for that reason.

Counterexamples and their tests
-------------------------------

Each counterexample of a plan switch is a directed top-level test. The tests are tasks of the
testbench and read no input file.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Counterexample
     - Review case
     - Test
   * - A remote write, then a workgroup acquire and a load of a line fetched before it
     - SR-1
     - ``leader_wave``
   * - A store, then a workgroup release with the acknowledgement held back
     - SR-1, DR-3
     - ``dr3_release``
   * - Two releases of one wave with nothing to wait for while the release lane is not ready
     - SR-4
     - ``rel_lane_stall``
   * - A device release, then a system release of the same wave
     - SR-4
     - ``sys_release_order``
   * - A reduction, then a load of the same line in the next cycle
     - SR-2
     - ``atomic_load_pending``
   * - A reduction, then a store to the same line in the next cycle
     - SR-2
     - ``atomic_store_reduce``
   * - A fill replaces a line while a load of that line is at A
     - SR-3
     - ``evict_race_timed``

The RTL differs from the models in one choice. It sets the reuse flag on every MSHR allocation,
a system load's included, so a system load can cause one more epoch advance than the models
allow. An extra advance only adds misses.

Modelling choices
-----------------

The models fix the following points that the plan leaves open. The RTL must follow them or the
specification must say otherwise and the models be changed with it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Point
     - Rule in the models
   * - Hit and merge compare
     - Ages are taken against the current epoch. A lookup hits when the line's age is at most the
       wave's age, and a miss merges into an open MSHR when the MSHR's age is at most the wave's.
       A line of age T or more is invalidated by the lookup.
   * - Clamp and MSHR close
     - After the advance, a wave epoch equal to the current epoch minus T becomes the current epoch
       minus (T - 1), and an open MSHR with that epoch is closed.
   * - Reuse
     - The flag that lets an acquire advance is set by every MSHR allocation except that of a
       system-scope load, and cleared by the advance.
   * - System-scope load
     - It allocates an MSHR that is closed from the start. It never merges, never installs and
       closes no other MSHR.
   * - Stores
     - A store to a resident line of age below T updates it and keeps the line's epoch, whatever
       the wave's epoch. A store to a retired line invalidates it. A reduction invalidates the line.
   * - Entry close and push
     - Any access to a line other than a compatible merge (hit loads included) closes the line's
       unpushed entry and pushes it at C ahead of its own message, also while the entry's data is
       pending. The entry timeout takes effect at C and is part of the commit record.
   * - Outstanding counters
     - A wave is counted when it first joins an entry at C, in its phase at that time, and not at
       the push. The acknowledgement decrements the counter of the phase kept in the tracking entry.
   * - Release queue
     - A release that finds its wave's queue empty closes the wave's entries, flips the phase and
       waits on the old phase. Otherwise it is queued without a flip. When the head completes and
       the next release has not flipped yet, one internal operation closes the wave's entries and
       flips the phase for every queued release. A system release sends its message once its
       phase has drained and completes on the acknowledgement. Completions leave in request order.
   * - System acquire
     - Its message gets no response.
   * - Sweeper
     - The sweeper owes ceil(S / (H - T)) set visits per advance. A visit is counted when the sweep
       operation is admitted at A. Loads and stores wait at A while any visit is owed. Acquires and
       reductions never wait for it.
   * - Fill
     - A fill takes its line from the response buffer at A, installs at C only when its MSHR is
       open and the way has no read-modify-write at D, E or W, writes the bank at D and frees the
       MSHR at C. Its waiters become ready at C.
   * - Same-line hold and bank slot
     - As listed under Pipeline model.

Left out
--------

Neither model has atomics other than device-scope reductions (no workgroup atomics in the ALU, no
returning atomics), link errors and error acknowledgements, illegal requests, credits, beats,
the APB registers, reset in mid-operation, pseudo-LRU and more than one way, lane masks and byte
masks within a line, or the completion port timing. The protocol model has no pipeline timing.
The pipeline model has one release queue entry for wave 0 only, no system scope, and the one-cycle
bank access of the large build. Widths above 4 bits and the fractional sweeper debt of wide epochs
(fewer visits than one per advance) are not reached by either model.
