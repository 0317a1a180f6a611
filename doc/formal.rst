Formal proofs
=============

``make formal`` runs every ``dv/formal/*.sby`` with SymbiYosys, several at a time, each with a
time limit (``FORMAL_TIMEOUT``, 900 s by default). The target passes only if every proof ends in
PASS. A failed, undecided or timed-out proof fails it. The results and run times are given in the
sign-off results.

Each harness instantiates one unit at the small sizes given below. The unit is read with
``SYNTHESIS`` defined, so its own concurrent assertions are left out, because Yosys takes only
single-expression properties. The harness states the properties as immediate assertions, constrains
the inputs by assumptions to what the neighbouring units and the L2 can send, and keeps in shadow
state the history that a property needs. Reset is asserted in the first cycle. Every property is
also written as a concurrent assertion in its unit, so each top-level test checks it in Verilator.

``ret_path`` and ``mshr_alloc`` are proved by k-induction. Their harnesses also assert invariants
that tie each state register of the unit to the shadow state, so the induction step closes at a
small depth. The invariants are proved along with the properties and are not assumed.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 13 15 22 38 12

   * - Proof
     - Unit
     - Sizes
     - Property
     - Mode and depth
   * - ``link_pool``
     - ``al1_link`` with ``al1_outq`` and ``al1_rsp_buf``
     - 4 MSHRs, 2 write tags, 2 response lines of 2 beats (``LinkBytes`` 64), outbound queue 2,
       2 request and 2 write-data credits, write-data queue 2
     - A write tag is handed out only while free and acknowledged once after its response. Each
       data response is offered once as a fill. Requests leave in push order, exactly when a
       credit, a free tag and write-data queue room allow. Write-data beats leave exactly when a
       credit allows, ``LinkBeats`` per message. Request, write-data and response credits stay
       between zero and the grant, and the L1 returns a response credit exactly when it owes one.
       A legal L2 causes no tag, beat or credit error and cuts off no response.
     - prove
   * - ``epoch_window``
     - ``al1_epoch_mgr``
     - 4 sets, 2 waves, 4-bit epochs
     - Every wave acquire epoch is younger than the retire threshold (4). The sweeper debt never
       exceeds ``UrgentDebt - 1 + 2 * Sets``. The acquire epoch carried from T equals the epoch
       of the wave at C.
     - prove
   * - ``epoch_window_line``
     - ``al1_epoch_mgr``
     - 4 sets, 2 waves, 4-bit epochs
     - The tracked line is younger than half the counter range (8) while it is valid.
     - bmc, depth 32
   * - ``epoch_acquire``
     - ``al1_epoch_mgr``
     - 4 sets, 2 waves, 4-bit epochs, 4 completion places
     - Acquire completions leave in the order in which the acquires reached C, none lost or
       repeated. While the lane is ready, an acquire at C is on the lane in the next cycle, three
       cycles after its front-side handshake, because a request takes two cycles from A to C.
     - prove
   * - ``epoch_release``
     - ``al1_wr_track``
     - 2 waves, 1 write-combining and 1 combining entry, 2 write tags, release queues of 2
     - Every release completion is accepted within ``RelQueueDepth`` + 6 counted cycles (8) of
       the later of the release reaching C and the acknowledgement of the last write it waits
       on. The lane may stall, a deferred flip may wait at A, and system and illegal releases
       are included.
     - bmc, depth 18
   * - ``epoch_release_four_places``
     - ``al1_wr_track``
     - as ``epoch_release``, with release queues of 4 as in both builds
     - The same bound, 10 counted cycles.
     - bmc, depth 20
   * - ``ret_path``
     - ``al1_ret_path``
     - 2 waves and the extra list, 4 return entries, 4 return slots
     - Responses of each wave leave in the order their requests took return entries.
       Entry and slot free bits, slot reference counts and the offered entry and slot always
       match the waiters counted by the harness.
     - prove, k-induction, depth 2 (Bitwuzla)
   * - ``mshr_alloc``
     - ``al1_mshr``
     - 4 MSHRs, 2 lines, 4-bit epochs
     - An entry is allocated only when free and freed exactly at its fill. Every miss merges or
       allocates. A merge joins the one installable MSHR of its line and gets its slot. At most
       one MSHR per line is open, and a fill is installable only if nothing superseded it.
     - prove, k-induction, depth 8 (Yices)
   * - ``tag_holder``
     - ``al1_tag_pipe`` with ``al1_tag_array`` and ``al1_plru``
     - 2 sets, 2 ways, 4 tags per set, 4-bit epochs, two-beat lines
     - Two valid ways of one set never hold the same tag. The lookup at C, corrected by the
       commit record, equals the tag, epoch, valid and written arrays. No atomic runs in place
       on a way that a store or in-place atomic has written since its last install, counted
       from the data operations sent to the banks alone. An invalidate offered at A is admitted in the same
       cycle.
     - prove, PDR (ABC)

``epoch_window_line`` did not finish as an unbounded proof (``abc pdr`` passed 37 frames in about
200 s), so it is bounded. The two release proofs are bounded too, because each further step of
the search takes about four times as long as the one before. With two queue places depth 19 took
102 s and depth 20 did not finish within 500 s. With four, depth 21 did not finish within 300 s.
A bound one cycle lower fails at step 13 with two queue places and at step 17 with four, so both
depths reach past the longest case. Unbounded runs with ``abc pdr`` reached frame 11 without a
result, in 330 s with two places and in 300 s with four. k-induction of the two-place proof
(Yices) had not closed at length 9 after 300 s. An induction would need invariants that tie the
harness's release queues, write counts and tags to the unit's, and a measure of each release's
remaining steps, and none is written. The window and acquire properties are proved at 4 sets
only.

Harnesses
---------

Link
~~~~

The link harness models stage C and the L2. Stage C reserves and pushes messages as the outbound
queue expects them, reads reuse an MSHR index only after its fill was taken, and the atomic unit
frees the tag of a returning atomic only after its fill was taken. A write tag acknowledged with
the error flag stays held until the store path admits its invalidate. The L2 returns only the
request and write-data credits it owes, sends a response beat only while it holds a response
credit, answers every outstanding request exactly once, and keeps the beats of one data response
together. The harness checks the unit against a model of the queue, the tag pools and the three
credit counters built from port events alone. It requires that a request is sent exactly in the
cycles in which the model allows one, which shows that no credit or tag is lost or invented.

Epoch manager
~~~~~~~~~~~~~

The epoch harnesses model stages A, T and C around the epoch manager. Stage A admits one
operation per cycle, admits the sweeper only when it asks and never admits a load while the
sweeper is urgent. The window proofs track one line of a chosen set. The line is installed by a
fill with an epoch younger than the retire threshold (the issue epoch of an open MSHR) and is
cleared when a sweeper visit of its set reaches C with the line's age at the threshold or above.
Lookups by other operations, which also retire old lines, are left out, so only the sweeper
retires the line.

Release completion
~~~~~~~~~~~~~~~~~~

The release harness models stage A and C, the link and the release lane around the write tracking
unit. Stores join their wave in its current phase, writes are sent on free tags with a wave and
phase that joined them, and every message is acknowledged once, with or without the error flag. A
deferred flip and a system release operation are admitted at A only while offered, and either can
wait there for any number of cycles. A system release operation pushes its message at C, and the
message is sent on a free tag like a write. The release lane may be not ready in any cycle, and an
invalidate is taken as soon as it is offered. Releases of device and system scope are driven,
legal or illegal. A workgroup release is sequenced exactly like a device release, so it is left
out.

The harness keeps its own queue of the releases of each wave, from C until the lane accepts the
completion. A release taken at C is cut by its own phase flip, which the harness sees as a change
of ``phase_o`` in the next cycle, and a deferred release is cut by the flip of its wave at C. From
then on it waits on the writes of the phase it left, as counted from the harness's own records of
joins, sends and acknowledgements, and a system release also waits on the acknowledgement of its
message. Before the cut it waits on nothing of its own. A release that has once found its phase
drained stays drained, because the unit flips into a phase only when it is drained
(``FlipBeforeDrain``). Each release counts the cycles since it reached C, and the count restarts
while it or an earlier release of its wave waits. Cycles in which a finished release of the wave
waits for the lane, or its deferred flip waits at A, are not counted. The harness reads these two
conditions from the unit by hierarchical reference, because the ports do not show which waves
have a finished release. Every count must stay below ``RelQueueDepth`` + 6.

``ReleaseWithinBound`` in ``al1_wr_track`` states the same bound in the unit, for every build.
Every release keeps its own count from the cycle in which it reaches C, and the count goes with
the completion into the lane register. It restarts while the release, or an earlier release of
its wave, waits. A release taken at C, or one whose deferred flip has passed C, waits while the
counter of its old phase is not zero. A system release then waits until its message is
acknowledged. Stores that the wave sends after the flip of a release do not restart its count, so
a late flip is seen even while the wave keeps writing. Cycles in which a finished release of the
wave waits for the lane, because ``rel_cpl_ready_i`` is low or another wave takes the lane, and
cycles in which its deferred flip is offered but not admitted at A, are not counted. The count
must not exceed ``RelQueueDepth`` + 4, which is 8 in both builds, because a counter clears two
cycles after the acknowledgement reaches the unit. The longest case is a release that drains on
the acknowledgement with three deferred releases behind it, which complete one per cycle after
their shared flip. A completion is therefore accepted within ``RelQueueDepth`` + 6 counted cycles
(10) of the later of the release reaching C and the acknowledgement of the last write it waits
on. A count printed from a copy of the unit reached 6 in ``dr3_release``, ``release_lanes``,
``random_mix`` and ``random_mix_wide`` on the large build.

Note that a deferred release waits on every write that its wave joined before the deferred flip,
including stores issued after the release reached C. The acknowledgements of those stores restart
its count, so the bound does not limit the time from the last write issued before the release.
Such a release completes no earlier than four cycles after the acknowledgement of the last store
that its wave issued before the flip, however long the L2 takes.

Return path
~~~~~~~~~~~

The harness stands for the pipeline around ``al1_ret_path``. A request is taken only while the
unit offers an entry and a slot, and it reaches C two cycles later. There it becomes a hit, a
primary miss or a merge into the slot of another miss whose MSHR is still open. A fill closes an
open slot in any cycle without a front-side operation at C, so fills come back in any order. A
slot is written once with free data and a free error flag, in any cycle after its hit or fill
passed C. This allows more than the real E-stage timing. The response port ready is free.

Waves 0 and 1 are legal. Wave 2 stands for the illegal waves, which share the extra list, and a
second illegal wave on that list is not driven. Every request carries its position in its wave's
take order in lanes 0 to 3. A response must carry the next position of its wave and must not
leave before its request was taken. The harness counts an entry as a waiter on its slot from the
take until the pop, and moves it to the primary's slot at a merge. The lane masks and waves are
read from the entry RAM's flops (the wrapper keeps an array this small in flops), and the harness
also checks that the RAM's output is the stored word of the entry at the issue stage.

MSHRs
~~~~~

The harness feeds ``al1_mshr`` a stream of operations through A, T and C with no stalls. The
source, operation, scope, illegal flag, line and return slot of each operation are free, and the
hit flag at C is free. A load is admitted at A only while ``avail_o`` is set. The response buffer
sends one fill per read request, for an entry whose read was sent, with the line that the unit
returns at A. The epoch advances by one, and only for an acquire at C. The acquire epoch of the
wave at C is younger than the retire age (4 at 4-bit epochs), as the epoch manager ensures.

The harness marks an entry busy from its read request to the C stage of its fill. It marks an
entry superseded when a store, an atomic or a newer miss of its line passes C, and when a
system-scope load allocated it. An entry must be open exactly while it is busy, not superseded
and younger than the retire age. Because each miss merges or allocates and a merge gets the slot
of the primary, which the fill of that entry writes, every waiter is counted on exactly one
slot.

Tag pipeline
~~~~~~~~~~~~

The harness instantiates the whole ``al1_tag_pipe``: the A-stage arbiter and reservations, the
bank schedule, the same-line hold, the tag and epoch arrays (flops at this size), the valid bits,
the pseudo-LRU tree, the read-modify-write tracking and the commit record. Nothing in the unit is
abstracted. Front-side requests, fills, internal work, sweeps and every reservation input are
free, and requests need not be held while not ready. Lines are limited to four tags per set. The
MSHR's installable flag and fill epoch are free, except that a fill with a data error is never
installable. Fills of any line may therefore install, including two installable fills of one
line back to back, which is more than ``al1_mshr`` allows. The epoch advances by one at a time
and the wave's acquire epoch is younger than the retire age.

Concurrent assertions
---------------------

The assertions below restate the proved properties in the units, and run in every top-level test
of ``make test``. They run beside the units' other assertions on the same rules, such as
``AllocHasFree``, ``FillOfLiveEntry`` and ``FreeCountMatches`` in ``al1_mshr`` and
``OneHolderPerLine`` in ``al1_tag_pipe``.

.. list-table::
   :header-rows: 1
   :widths: 18 18 26 38

   * - Proof
     - Unit
     - Assertion
     - Checks
   * - ``link_pool``
     - ``al1_link``
     - ``WriteTagHandedOnce``, ``WriteTagsConserved``, ``DoneOfWaitingTag``, ``TagFreeTwice``,
       ``ReqCreditsBounded``, ``WdCreditsBounded``
     - the write tag and request credit rules of the proof
   * - ``link_pool``
     - ``al1_rsp_buf``
     - ``L2CreditsBounded``, ``CreditsConserved``
     - the response credit rules of the proof
   * - ``epoch_window``, ``epoch_window_line``
     - ``al1_epoch_mgr``
     - ``WaveEpochInWindow``, ``DebtBounded``, ``CarriedWaveEpoch``
     - every wave epoch is younger than the retire threshold, the sweeper debt bound, and the
       acquire epoch carried from T
   * - ``epoch_window``, ``epoch_window_line``
     - ``al1_tag_pipe``
     - ``LineEpochInWindow``
     - every valid way looked up at C is younger than half the counter range
   * - ``epoch_acquire``
     - ``al1_epoch_mgr``
     - ``AcqNextCycle``
     - an acquire at C that finds the completion FIFO drained is on the lane in the next cycle
   * - ``epoch_release``, ``epoch_release_four_places``
     - ``al1_wr_track``
     - ``ReleaseWithinBound``
     - the release completion bound above, per release
   * - ``ret_path``
     - ``al1_ret_path``
     - ``PopInTakeOrder``
     - The entry popped from a list is the oldest one taken for that list.
   * - ``ret_path``
     - ``al1_ret_path``
     - ``SlotRefsCountWaiters``
     - Each slot's reference count equals the number of live entries that point to it.
   * - ``ret_path``
     - ``al1_ret_path``
     - ``SlotFreeWithoutWaiters``
     - A slot is free exactly when no live or appending entry points to it.
   * - ``ret_path``
     - ``al1_ret_path``
     - ``EntryFreeWhenNotLive``
     - An entry is free exactly when it is neither live nor being appended.
   * - ``mshr_alloc``
     - ``al1_mshr``
     - ``OneOpenEntryPerLine``
     - At most one open entry holds the line of the previous operation at C. A second open entry
       can only come from an allocation, so this catches it in the cycle it appears.
   * - ``mshr_alloc``
     - ``al1_mshr``
     - ``WriteClosesLine``
     - No entry of a line is open in the cycle after a store or atomic to that line passed C.
   * - ``mshr_alloc``
     - ``al1_mshr``
     - ``ReservationsFit``
     - Loads reserved between A and C never outnumber the free entries.
   * - ``tag_holder``
     - ``al1_tag_pipe``
     - ``InstallKeepsOneHolder``
     - A fill installs into the way that already holds its line, if any.

In the top-level testbench ``tb_epoch_monitor`` checks on every cycle that the counter moves by
at most one, and that every wave epoch, every open MSHR and every valid way read at C is younger
than half the counter range. The test ``epoch_window`` fills every way of every set, then runs
acquires with misses and random probes of the resident lines, first with the pipe idle between
steps and then busy. It also runs on the sweep build ``wide_e4`` (256 sets at 4-bit epochs).
Neither sees a line whose age has wrapped while its set was not looked up. The reference model
counts line age at the ports instead, without wrapping, and the test ``epoch_age`` loads lines at
such ages (test plan, section Line age).
