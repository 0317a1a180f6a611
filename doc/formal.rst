Formal proofs
=============

``make formal`` runs every ``dv/formal/*.sby`` with SymbiYosys, several at a time, each with a
time limit (``FORMAL_TIMEOUT``, 900 s by default). The target passes only if every proof ends in
PASS. A failed, undecided or timed-out proof fails it.

Link and epoch proofs
---------------------

Each harness instantiates one unit with the sizes given in the table. The unit is read with
``SYNTHESIS`` defined, so its own concurrent assertions are left out, and the harness states the
properties as immediate assertions. Its inputs are constrained to the legal protocol by
assumptions, and shadow state in the harness keeps the history that a property needs. Reset is
asserted in the first cycle.

The RTL carries the same rules as concurrent assertions, which run in every top-level test.

.. list-table::
   :header-rows: 1

   * - Proof
     - Concurrent assertions
   * - ``link_pool``
     - ``WriteTagHandedOnce``, ``WriteTagsConserved``, ``ReleaseOfBusyTag``, ``TagFreeTwice``,
       ``ReqCreditsBounded``, ``WdCreditsBounded`` (``al1_link``), ``L2CreditsBounded``,
       ``CreditsConserved`` (``al1_rsp_buf``)
   * - ``epoch_window``, ``epoch_window_line``
     - ``WaveEpochInWindow``, ``DebtBounded`` (``al1_epoch_mgr``), ``LineEpochInWindow``
       (``al1_tag_pipe``)
   * - ``epoch_acquire``
     - ``AcqNextCycle`` (``al1_epoch_mgr``)
   * - ``epoch_release``
     - none yet, because the bound holds only while deferred flips are admitted at once

The link harness models stage C and the L2. Stage C reserves and pushes messages as the outbound
queue expects them, reads reuse an MSHR index only after its fill was taken, and the atomic unit
frees the tag of a returning atomic only after its fill was taken. The L2 returns only the
request and write-data credits it owes, sends a response beat only while it holds a response
credit, answers every outstanding request exactly once, and keeps the beats of one data response
together. The harness checks the unit against a model of the queue, the tag pools and the three
credit counters built from port events alone. It requires that a request is sent exactly in the
cycles in which the model allows one, which shows that no credit or tag is lost or invented.

The epoch harnesses model stages A, T and C around the epoch manager. Stage A admits one
operation per cycle, admits the sweeper only when it asks and never admits a load while the
sweeper is urgent. The window proofs track one line of a chosen set. The line is installed by a
fill with an epoch younger than the retire threshold (the issue epoch of an open MSHR) and is
cleared when a sweeper visit of its set reaches C with the line's age at the threshold or above.
Lookups by other operations, which also retire old lines, are left out, so only the sweeper
retires the line.

The release harness models stage C and the link for the write tracking unit. Stores join their
wave in its current phase, writes are sent on free tags with a wave and phase that joined them,
and each is acknowledged once. The release lane is always ready and a deferred phase flip is
admitted at A in the cycle it is offered. System releases are not included.

.. list-table::
   :header-rows: 1
   :widths: 14 12 18 34 10 12

   * - Proof
     - Unit
     - Sizes
     - Property
     - Mode and depth
     - Result and run time
   * - ``link_pool``
     - ``al1_link`` with ``al1_outq`` and ``al1_rsp_buf``
     - 4 MSHRs, 2 write tags, 2 response lines of 2 beats (``LinkBytes`` 64), outbound queue 2,
       2 request and 2 write-data credits, write-data queue 2
     - A write tag is handed out only while free and acknowledged once after its response. Each
       data response is offered once as a fill. Requests leave in push order, exactly when a
       credit, a free tag and write-data queue room allow. Write-data beats leave exactly when a
       credit allows, ``LinkBeats`` per message. Request, write-data and response credits stay
       between zero and the grant, and the L1 returns a response credit exactly when it owes one.
       A legal L2 causes no tag or credit error.
     - prove
     - PASS, 235 s
   * - ``epoch_window``
     - ``al1_epoch_mgr``
     - 4 sets, 2 waves, 4-bit epochs
     - Every wave acquire epoch is younger than the retire threshold (4). The sweeper debt never
       exceeds ``UrgentDebt - 1 + 2 * Sets``.
     - prove
     - PASS, 6 s
   * - ``epoch_window_line``
     - ``al1_epoch_mgr``
     - 4 sets, 2 waves, 4-bit epochs
     - The tracked line is younger than half the counter range (8) while it is valid.
     - bmc, depth 32
     - PASS, 94 s
   * - ``epoch_acquire``
     - ``al1_epoch_mgr``
     - 4 sets, 2 waves, 4-bit epochs, 4 completion places
     - Acquire completions leave in the order in which the acquires reached C, none lost or
       repeated. While the lane is ready, an acquire at C is on the lane in the next cycle, three
       cycles after its front-side handshake, because a request takes two cycles from A to C.
     - prove
     - PASS, 45 s
   * - ``epoch_release``
     - ``al1_wr_track``
     - 2 waves, 1 write-combining and 1 combining entry, 2 write tags, release queues of 2
     - Every release completion is accepted at most 9 cycles after the acknowledgement of the
       last counted write of its wave reaches the unit, or after the release reaches C when no
       write is left. With a bound of 8 the check fails at step 14.
     - bmc, depth 20
     - PASS, 44 s

Run times are wall-clock times from one ``make formal`` with all five proofs running side by
side on a shared machine of 8 cores. The largest processor time was 179 s (``link_pool``).

The window proof at 4-bit epochs was also run with the sweeper's retirement removed from the
harness. It then fails at step 19, within the depth of ``epoch_window_line``. The window and
acquire properties were proved at 4 sets only. ``epoch_window_line`` did not finish as an
unbounded proof (``abc pdr`` passed 37 frames in about 200 s) and ``epoch_release`` did not
finish as one within 5 minutes, so both are bounded.

In the top-level testbench ``tb_epoch_monitor`` checks on every cycle that the counter moves by
at most one, and that every wave epoch, every open MSHR and every valid way read at C is younger
than half the counter range. The test ``epoch_window`` fills every way of every set, then runs
acquires with misses and random probes of the resident lines, first with the pipe idle between
steps and then busy. It also runs on the sweep build ``wide_e4`` (256 sets at 4-bit epochs).
The monitor, the test and the new concurrent assertions have not yet been run in simulation, and
the check that the monitor fails with the sweeper disabled has not been run either.
