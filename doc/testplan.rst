Test plan
=========

The block is verified by self-checking simulation in Verilator. The top-level testbench drives the
front side from a coalescer model, answers the link from an L2 model with golden memory, random
latency, out-of-order responses and credit backpressure, and checks every response and completion
against the transaction-level reference model. Unit testbenches cover the RAM wrappers, the FIFO,
the response buffer, the atomic unit, the lane ALU and the register block on their own. Every
top-level test runs on the large and the small build, and the sweep builds of ``make test`` repeat
the epoch and random tests at other epoch widths, way counts, MSHR counts and wave counts.

Coverage is measured on every test of ``make test``. The coverage goals are:

* at least 90% of the source lines of ``rtl/``,
* at least 90% of the branches of ``rtl/``,
* every cover point below hit at least once.

Running coverage
----------------

Every testbench of ``make test`` is built with ``--coverage-line --coverage-user``, and every test
writes its own coverage data file to ``build/test/coverage``. ``make coverage`` reads the results of
the last complete run of the default test lists in ``build/test`` and fails when there is none, so
``make test`` must run first. It merges the data files of the unit, top-level and sweep builds with
``verilator_coverage`` and writes to ``build/coverage``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``report.txt``
     - line and branch figures, the count of every cover point, and every error
   * - ``holes.txt``
     - every branch and source line of ``rtl/`` with a zero count
   * - ``merged.dat``
     - the merged coverage data
   * - ``annotated/``
     - the sources annotated by ``verilator_coverage``

Only the tests that passed are counted. A failed test usually writes no data file (the simulator
leaves on ``$fatal`` before it writes one), and a data file that it did write is ignored, so the
goals never rest on a test listed in ``dv/known_failing.txt``. Every failed test is named in the
output.

The target fails when any of these holds:

* a test of the default lists has no result, or a test that passed left no data file,
* the merged data hold no line or no branch of ``rtl/``, or a source file of ``rtl/`` has no points,
* lines or branches are below 90%,
* a cover point of this plan has a zero count or is missing from the data, or a cover point in the
  data is not in this plan,
* a waiver has no reason or matches nothing,
* a line of the merged data cannot be parsed.

Counting lines and branches
---------------------------

Only points in files under ``rtl/`` are counted. Points of one source location in several
instances or builds are added together.

Verilator writes two kinds of points for ``--coverage-line``. A ``line`` point stands for a block
of statements and lists the source lines of that block. A ``branch`` point stands for one arm of an
``if`` (``if`` or ``else``, an ``else`` arm is written even when the source has none) or of a
conditional operator (``cond_then`` or ``cond_else``). Each item of a ``case`` statement, default
included, is written as a ``line`` point with the comment ``case``.

* A source line is counted once. It is hit when any line or branch point that lists it has a
  nonzero count.
* The branches are the ``branch`` points and the ``case`` items. Each is hit when its count is
  nonzero.

Code in a ``generate`` branch that no build elaborates has no points, so it counts neither way.

Waivers
-------

Points that no legal test can reach are listed in ``dv/coverage_waivers.txt``, one a line, as
``file:line`` or ``file:line:comment`` followed by the reason. A waiver takes every point of that
source line (or only the arm named by the comment) out of both counts. Logic is never waived only
because no test reaches it yet.

Cover points
------------

The cover points sit in the testbench module ``tb_cover``, which is instantiated in ``tb_top`` and
reads internal signals by hierarchical reference, except the two of the response buffer that only
its unit testbench can reach. Their counts are read from the merged coverage data, because
``get_coverage()`` returns 0 in Verilator.

Operations by scope and outcome
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The covergroup ``cg_access`` is sampled at stage C on every legal front-side operation. The outcome
of a load is a hit, a merge into an open MSHR, or a miss that allocates one. A store hits when it
updates a resident line, merges when it joins an open write-combining entry, and otherwise misses.
An atomic runs in place, merges into an open combining entry, or misses (it opens an entry or goes
to L2 as a returning atomic). Acquires and releases have no outcome. A system-scope load never hits
or merges, and only workgroup atomics run in place, so those bins do not exist.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Case
   * - ``cg_access.access.load_wg_hit``
     - workgroup load hits
   * - ``cg_access.access.load_wg_miss``
     - workgroup load allocates an MSHR
   * - ``cg_access.access.load_wg_merge``
     - workgroup load merges into an MSHR
   * - ``cg_access.access.load_dev_hit``
     - device load hits
   * - ``cg_access.access.load_dev_miss``
     - device load allocates an MSHR
   * - ``cg_access.access.load_dev_merge``
     - device load merges into an MSHR
   * - ``cg_access.access.load_sys_miss``
     - system load allocates a closed MSHR
   * - ``cg_access.access.store_wg_hit``
     - workgroup store updates a resident line
   * - ``cg_access.access.store_wg_miss``
     - workgroup store opens an entry, line not resident
   * - ``cg_access.access.store_wg_merge``
     - workgroup store joins an open entry
   * - ``cg_access.access.store_dev_hit``
     - device store updates a resident line
   * - ``cg_access.access.store_dev_miss``
     - device store opens an entry, line not resident
   * - ``cg_access.access.store_dev_merge``
     - device store joins an open entry
   * - ``cg_access.access.store_sys_hit``
     - system store updates a resident line
   * - ``cg_access.access.store_sys_miss``
     - system store opens an entry, line not resident
   * - ``cg_access.access.store_sys_merge``
     - system store joins an open entry
   * - ``cg_access.access.atomic_wg_inplace``
     - workgroup atomic runs in the in-place ALU
   * - ``cg_access.access.atomic_wg_miss``
     - workgroup atomic misses and opens an entry or goes to L2
   * - ``cg_access.access.atomic_wg_merge``
     - workgroup atomic misses and merges into an open entry
   * - ``cg_access.access.atomic_dev_miss``
     - device atomic opens an entry or goes to L2
   * - ``cg_access.access.atomic_dev_merge``
     - device reduction merges into an open entry
   * - ``cg_access.access.atomic_sys_miss``
     - system atomic opens an entry or goes to L2
   * - ``cg_access.access.atomic_sys_merge``
     - system reduction merges into an open entry
   * - ``cg_access.access.acquire_wg``
     - workgroup acquire
   * - ``cg_access.access.acquire_dev``
     - device acquire
   * - ``cg_access.access.acquire_sys``
     - system acquire
   * - ``cg_access.access.release_wg``
     - workgroup release
   * - ``cg_access.access.release_dev``
     - device release
   * - ``cg_access.access.release_sys``
     - system release

Errors
~~~~~~

Every error cause that the block raises is covered. ``ERR_UNSUPPORTED`` is never raised. A beat
beyond the credits cannot come from a legal L2, so ``ERR_LINK_CREDIT`` is covered in the unit
testbench of the response buffer.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Case
   * - ``cov_err_bad_op``
     - illegal request at C with ``ERR_BAD_OP``
   * - ``cov_err_bad_scope``
     - illegal request at C with ``ERR_BAD_SCOPE``
   * - ``cov_err_bad_wave``
     - illegal request at C with ``ERR_BAD_WAVE``
   * - ``cov_err_bad_amo``
     - illegal atomic at C with ``ERR_BAD_AMO``
   * - ``cov_err_amo_mask``
     - illegal atomic at C with ``ERR_AMO_MASK``
   * - ``cov_err_amo_align``
     - illegal atomic at C with ``ERR_AMO_ALIGN``
   * - ``cov_err_link_data``
     - data response with the error flag
   * - ``cov_err_link_ack``
     - acknowledgement with the error flag
   * - ``cov_err_link_tag``
     - beat with an unknown tag dropped
   * - ``cov_err_link_beat``
     - data response cut off, or a lone data beat with a nonzero beat index
   * - ``cov_err_link_credit``
     - beat beyond the credits (unit testbench)

Combining buffer, releases and epochs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Case
   * - ``cov_cmb_release``
     - a release closes an open combining entry that holds its wave
   * - ``cov_cmb_same_wave``
     - an access to the line by a wave of the entry pushes the entry
   * - ``cov_cmb_full``
     - a full buffer closes its oldest open entry
   * - ``cov_cmb_timeout``
     - an open entry reaches ``CTRL.cmb_timeout``
   * - ``cov_rel_defer``
     - a release waits in ``REL_DEFER``
   * - ``cov_rel_drain``
     - a release waits in ``REL_DRAIN``
   * - ``cov_rel_sys_issued``
     - a system release waits in ``REL_SYS_ISSUED``
   * - ``cov_rel_sys_ack``
     - a system release waits in ``REL_SYS_ACK``
   * - ``cov_rel_done``
     - a release waits in ``REL_DONE`` for the lane
   * - ``cov_rel_sys_deferred``
     - a system release is deferred behind an earlier release
   * - ``cov_rel_bad_wave``
     - a release from a wave slot at or above ``Waves`` completes
   * - ``cov_sweep_idle``
     - the sweeper takes an idle slot
   * - ``cov_sweep_urgent``
     - the sweeper takes an urgent slot
   * - ``cov_clamp``
     - an advance clamps a wave epoch forward
   * - ``cov_mshr_retire_close``
     - an advance closes an open MSHR at the retire threshold
   * - ``cov_epoch_wrap``
     - the epoch counter wraps around
   * - ``cov_epoch_forward_acquire``
     - a load is at T while an acquire of its wave is at C
   * - ``cov_epoch_forward_clamp``
     - a load is at T while an advance at C clamps the acquire epoch of its wave

Link and ports
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - Case
   * - ``cov_req_credit_empty``
     - a request waits with no request credit
   * - ``cov_wd_credit_empty``
     - write data wait with no write-data credit
   * - ``cov_rsp_credit_empty``
     - the L2 holds no response credit
   * - ``cov_rsp_backpressure``
     - a response is held by ``rsp_ready_i``
   * - ``cov_acq_backpressure``
     - an acquire completion is held by ``acq_cpl_ready_i``
   * - ``cov_rel_backpressure``
     - a release completion is held by ``rel_cpl_ready_i``

Design review cases
~~~~~~~~~~~~~~~~~~~

Each finding of the design review has a cover point that shows its failing case happened. DR-9 is
shown by ``cov_err_link_tag`` above, and RR-6 by ``cov_sr5_overcredit``, which the ``overcredit`` test
reaches at the top level.

.. list-table::
   :header-rows: 1
   :widths: 45 10 45

   * - Cover point
     - Row
     - Case
   * - ``cov_dr1_write_closes_mshr``
     - DR-1
     - a store or atomic meets an open MSHR of its line at C
   * - ``cov_dr2_merge_on_record``
     - DR-2
     - a load merges into the MSHR allocated by the operation just ahead
   * - ``cov_dr3_wg_release_waits``
     - DR-3
     - a workgroup release finds writes of its wave outstanding or a release pending
   * - ``cov_dr4_wc_data_pending``
     - DR-4
     - the write-data channel holds a write-combining entry whose in-place result is pending
   * - ``cov_dr5_sys_release_drains``
     - DR-5
     - a system release waits for the writes of its old phase
   * - ``cov_dr6_store_pushes_closed``
     - DR-6
     - a store meets the closed entry of its line and pushes it
   * - ``cov_dr7_flip_closes_entry``
     - DR-7
     - a deferred phase flip closes an entry that holds its wave
   * - ``cov_dr8_inval_resident``
     - DR-8
     - an invalidate after an error acknowledgement finds the line resident
   * - ``cov_dr10_acquire_error``
     - DR-10
     - an acquire completes with the error flag
   * - ``cov_dr10_release_error``
     - DR-10
     - a release completes with the error flag
   * - ``cov_dr11_acquire_passes_sweep``
     - DR-11
     - an acquire is admitted while the sweeper is urgent
   * - ``cov_dr12_both_lanes``
     - DR-12
     - acquire and release completions are valid in the same cycle
   * - ``cov_dr13_merge_bypass``
     - DR-13
     - a merge takes the accumulated value of the merge just ahead by bypass
   * - ``cov_sr1_wg_acquire_advance``
     - SR-1
     - a workgroup acquire advances the epoch
   * - ``cov_sr2_load_pushes_pending``
     - SR-2
     - a load pushes a combining entry whose data are pending
   * - ``cov_sr3_tag_bypass``
     - SR-3
     - a tag write at C and a read at A meet on one set of way 0
   * - ``cov_sr4_flip_shared``
     - SR-4
     - one deferred flip moves two or more releases of a wave
   * - ``cov_sr5_overcredit``
     - SR-5
     - a beat arrives while the L2 holds no credit (unit testbench)
   * - ``cov_rr1_cut_off``
     - RR-1
     - the response buffer cuts off a partial response
   * - ``cov_rr2_write_tag_held``
     - RR-2
     - a write tag acknowledged with an error is held for its invalidate
   * - ``cov_rr3_return_pushes_entry``
     - RR-3
     - a returning atomic pushes the unpushed combining entry of its line
   * - ``cov_rr4_atomic_data_error``
     - RR-4
     - the data response of a returning atomic carries the error flag
   * - ``cov_rr4_reduce_ack_error``
     - RR-4
     - a reduction is acknowledged with the error flag
   * - ``cov_rr4_reset_open_entry``
     - RR-4
     - reset is asserted while a combining entry is open
   * - ``cov_rr5_sweep_ahead_of_access``
     - RR-5
     - the urgent sweeper takes the tag slot ahead of a load, store or atomic that could go
   * - ``cov_rr16_written_atomic_out``
     - RR-16
     - a workgroup atomic finds its line resident and fresh but written since its fill, and goes
       to the L2
   * - ``cov_rr16_inplace_after_refill``
     - RR-16
     - a fill installs a line in a way whose written bit was set, and a workgroup atomic then runs
       in place on that way

Throughput tests
----------------

These top-level tests measure the rates of the interface specification (Targets) on both builds.
Each prints its figure on a line that starts with ``FIGURE``, with the target and whether it was
met, and fails when the target was missed. The L2 model returns every credit at once, and the
reference model checks every response and final line as in the other tests.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Test
     - Traffic and figure
   * - ``stream_miss``
     - Loads of new lines from rotating waves, 3,000 on the large build and 1,500 on the small one,
       with the L2 latency fixed at 120 and 60 cycles. The figure is response data beats per cycle
       from the first quarter of the loads until the last one is queued, and it must be at least
       0.80.
   * - ``hit_stream``
     - 20,000 loads of rotating waves to half the ways of every set, all loaded beforehand, one in
       three for the whole line and the others for random lanes. The figure is line accesses per
       cycle from the first accepted load to the last, and it must be at least 0.95 on the large
       build and 0.47 on the small one.
   * - ``store_stream``
     - Single-lane stores of rotating waves on 2, ``WcEntries - 1``, ``WcEntries`` and
       ``2 * WcEntries`` lines that are not resident, one shape after the other. The stores go to
       the lines in turn and move on by one lane at every pass, so each one can merge into an open
       write-combining entry of its line. A store is offered in every cycle, the timeouts keep their
       reset values and the L2 acknowledges after 4 cycles. The figure of a shape is front-side
       handshakes per cycle over 2,400 stores after the first 200, and every wave is released
       before the next shape. After the last shape the L2 must hold every store, and each shape
       must then reach the rate of the hitting load stream, because the block takes one request
       per cycle whatever its operation. The test also fails when the coalescer model left a cycle
       of a window without a store.

``store_stream`` fails on both builds and is listed in ``dv/known_failing.txt``. It gave the figures
below at seeds 1 and 2, the same at both seeds, because the L2 latency is fixed and nothing that
the seed draws changes the timing. In every run the L2 held every store as the reference model
expected.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Lines
     - Large, requests per cycle
     - Small, requests per cycle
   * - 2
     - 0.500
     - 0.250
   * - ``WcEntries - 1`` (7 large, 3 small)
     - 0.167
     - 0.125
   * - ``WcEntries`` (8 large, 4 small)
     - 0.125
     - 0.100
   * - ``2 * WcEntries`` (16 large, 8 small)
     - 0.125
     - 0.100

Coverage tests
--------------

These top-level tests exist to reach cover points that the functional tests leave alone. They
run on both builds and check every result against the reference model like any other test.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Traffic
   * - ``cover_scopes``
     - random loads, stores, atomics, acquires and releases of every scope on a pool of lines that
       mostly hit
   * - ``cover_credits``
     - misses and stores to fresh lines while the L2 returns request and write-data credits late
   * - ``cover_full``
     - one wave fills the combining buffer and another the write-combining buffer with open
       entries, then a reduction outlives a short combining timeout
   * - ``cover_releases``
     - stores and chains of four releases of one wave behind a slow L2, with system releases
       deferred behind device ones
   * - ``cover_retire``
     - one fill held back while another wave drives more than the retire threshold of advances
   * - ``cover_link_beat``
     - every kind of cut-off response and lone beat once per round, each on a fresh line that is
       not read again (the read after a cut-off is checked by ``link_beat_break``). After each,
       ``ERR_STATUS`` must hold ``LINK_BEAT`` alone, with ``LINK_TAG`` besides only for a cut by
       beat 0 of an unknown tag, and ``LINK_BEAT`` must be recorded with the line of the cut-off
       or known read, or with line 0 for a lone beat of an unknown tag
   * - ``cover_atomic_errors``
     - a returning atomic answered with a data error and a reduction acknowledged with an error,
       with the error status checked after each
   * - ``cover_dr4_pending``
     - a workgroup atomic that runs in place on a fresh line, followed zero to three cycles later
       by a device or system no-return atomic of another wave on the same line, which pushes the
       write-combining entry while the in-place result is pending

Corner tests
------------

These top-level tests place two events in one cycle that the functional tests reach only by
chance. They run on both builds, and each one counts in the testbench the cycles in which the
events met and fails when there were none.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Traffic and checks
   * - ``corner_err_same_cycle``
     - A scope-3 store against a read answered with the error flag, then against a write
       acknowledged with it. A lone run of each gives the edge of its report from the rise of
       ``irq_o``, and the store is then placed so that its report comes from three cycles before
       that of the link error to three after. Every run checks ``ERR_STATUS``, ``ERR_INFO``, the
       error line, the interrupt, the clearing of each status bit on its own, the waiting loads or
       the writer's release, the release of the store's wave, and the hit, miss, merge and release
       counts.
   * - ``corner_err_pairs``
     - Every pair of eleven error sources: the six front-side causes, each on a store or
       no-return atomic, a read answered with the error flag, a write acknowledged with it, an
       acknowledgement of an unknown tag, a lone data beat with a nonzero index and a data beat
       beyond the credits. A lone run of
       each source gives the cycles from its launch and from its port event to its report, read
       from the rise of ``irq_o``. Each pair is then launched so that the second report comes from
       two cycles before the first to two after. Every run checks that both status bits are set,
       the recorded cause and line, the interrupt, and that clearing the recorded bit alone keeps
       the other bit, the record and the interrupt. The earlier report is recorded, and in one
       cycle a front-side error is recorded ahead of a link error. Two front-side errors or two
       link errors reported in one cycle may record either, because the register reference does
       not order them, and the test prints the one it saw. Each front-side source also follows
       itself in the next cycle, which keeps the first line, and each pair of front-side causes
       that fits one request is sent as one. Such a request must set only the bit of its first
       cause in the order of the interface specification (Errors) and record that cause with its
       line. Every source is
       then reported one cycle before, in and after the cycle of a write to ``ERR_STATUS`` that
       clears an earlier error, or that clears the earlier bit and its own. Every beat of a data
       response with the error flag counts as a report of ``LINK_DATA`` there. A read is then cut off
       by beat 0 of an unknown tag, which must record ``LINK_BEAT`` with the read's line. Last, the
       starved L2 model sends one beat beyond the credits with a tag that nobody holds in each of
       five forms: data beat 0 with and without the error flag, an acknowledgement with and
       without it, and data beat 1 with it. Each must set ``LINK_CREDIT`` alone and record it with
       line 0, and the L2 must hold all its credits afterwards. A run
       whose ``irq_o`` does not rise at the cycle the lone runs predict is checked only for its
       status bits and for a record of one of its two errors, and does not count as reaching a
       meeting. The test fails when a meeting that the ports allow was not reached. Two beats
       cannot share a cycle, no beat of another response comes inside a data response, and the
       front side takes one request per cycle, so the meetings these rule out are listed in the
       log.

       A beat beyond the credits needs an L2 that holds no response credit, and only the L1
       decides when it frees buffer space. Every run with ``LINK_CREDIT`` therefore starts with
       the L2 model holding the reads of ``Mshrs`` less four misses (at most 40) and sending them
       back to back, while stores to two resident lines take stage A and the data banks, until it
       has held no credit for four edges. The stores stay in their write-combining entries under
       the longest ``WC_TIMEOUT``, so they add no acknowledgement, and they leave the front side
       free in the two edges ahead of a front-side launch. The L2 model sends the beat beyond the
       credits in the first cycle from the planned one in which it holds no credit and has a beat
       of a data response to send. Another link source waits for a credit on the starved link,
       so with one of them the L2 model keeps the order instead. Aimed at or ahead of the other
       source, the beat beyond the credits is a lone data beat of a tag that nobody holds, sent
       between responses, and the other source follows at the next credit. Aimed after it, the
       beat beyond the credits is sent from the aimed number of cycles after the other source's
       first beat. A run with ``LINK_CREDIT`` that misses the meeting it aimed at is repeated up to
       three times, one edge later in the starved phase each time. Two link beats one edge apart
       need the L1 to return a credit, or to return none, in the edge between them, which the L2
       model cannot choose. A meeting of ``LINK_CREDIT`` with another link source that the runs did
       not reach is therefore listed in the log as not placed and does not fail the test. So is a
       run of such a pair in which the L2 model had its credits back before it could send the beat
       beyond the credits, 400 edges after the other source, and the test then checks nothing
       more in that run.
   * - ``corner_credit_same_cycle``
     - Misses and stores while the L2 returns request and write-data credits after a fixed delay,
       swept from 0 to 24 cycles and then drawn from 0 to 16. A burst with returns held back gives
       the cycles from the first send on the credits to the last, and the delay is then set from
       two below that figure to one above it. Fills are then held in the response buffer behind a stream of stores, so that
       acknowledgements take the L2's last response credit. The credits of every channel are
       counted at the ports. At the end every credit is back, and with returns held back the L1
       spends exactly ``ReqCredits`` request credits and ``WdCredits`` write-data credits.
   * - ``corner_epoch_forward``
     - An acquire of a wave, of each scope in turn, followed in the next cycle by a load of the
       wave from a line that a remote write changed after its fetch, so the load must miss on the
       acquire epoch that the acquire wrote one cycle earlier. Then misses and acquires of another
       wave advance the epoch until the first wave's acquire epoch is one advance from its clamp,
       and the advance that clamps it has a load of that wave right behind it. The test counts
       the cycles in which a load at T met either event and checks that the clamped wave ends
       one advance below the retire threshold.

       Sixteen rounds, over different waves, take a scope-3 acquire of a wave and a load of the
       same wave on the next edge. The line was fetched by that wave and hit once, and a remote
       write then changed it in the L2. In every other round an acquire of another wave advances
       the epoch between the fetch and the hit. The acquire must complete with the error flag,
       and because it changes nothing the load must hit: no read of the line is sent,
       ``CNT_HIT`` and ``CNT_ACQUIRE`` rise by one, and ``CNT_MISS``, ``CNT_ADVANCE`` and
       ``ERR_STATUS`` stay. The reference model accepts the remote write's value as well, so the
       hit is checked at the link and the counters. A legal acquire and a load of the wave then
       follow, and the reference model makes that load return the remote write. Sixteen more
       rounds take a legal acquire of one wave, of each scope in turn, and on the next edge a load
       of another wave to a line that this other wave holds in the same way. ``CNT_ADVANCE`` must
       rise by one and the load must hit, and a load of the acquiring wave must then return the
       remote write. Every pair must be taken on consecutive edges.
   * - ``corner_beat_on_request``
     - The L2 model answers a request in the cycle in which it is on the request channel: a read
       and a returning atomic with beat 0 of their data response, a system acquire and a system
       release with their acknowledgement. It answers only a request that it can perform at once,
       while no other beat is due, and sends the later beats of an atomic once its operands have
       arrived and it has been performed. Each kind is placed alone six times on a quiet block,
       with loads of the line from two waves behind it, then in eight bursts of all four kinds,
       then under 1,500 random requests in which half of the requests that can be answered at
       once are. The testbench counts at the ports the beats that carry the tag of the request in
       their own cycle, and fails when a placed round has none or a kind is never answered. The
       reference model checks every load and returning atomic, every request must complete
       within 2,000 cycles, ``ERR_STATUS`` must stay zero, and ``irq_o`` must stay low with
       ``IRQ_EN`` set. A write or reduction is never answered in its request cycle, because its
       data follow on the write-data channel and the L2 acknowledges it only once it has been
       applied.
   * - ``corner_beat_before_read``
     - A load on a quiet block gives the edges from its handshake to its read request. Each round
       then has the L2 hold 0, 1 or 5 reads, so that the next read takes the lowest free MSHR, and
       sends a data beat with that read's tag one or two edges before the read is on the request
       channel, once with beat index 0 and once with a nonzero index. A round fails when the read
       does not carry that tag or the beat misses its edge. Beat 0 must set ``LINK_TAG`` alone and
       the other index ``LINK_BEAT`` alone, each recording line 0, with the interrupt under
       ``IRQ_EN`` in every other round. The beat's credit must come back, and the response that
       follows must answer the read and a load of another wave that merged into it, which the
       reference model checks against the L2's data.

On seeds 1 to 3 of both builds, ``corner_err_pairs`` made 374 runs on the large build and 380 on
the small one, 12 of them with two causes in one request, and every run came at the cycles that
the lone runs predicted. Every source was reported two cycles after its port event, so two
front-side errors met in one cycle only within one request, and two link errors met in one cycle
only in the cut-off read. Of the 165 meetings of the 55 pairs, 17 cannot occur at the ports
(three front-side pairs that cannot share a request, and link pairs whose beats would share a
cycle or fall inside a data response). The L2 model ran out of credits in 72 runs on the large
build and 78 on the small one, and every meeting of ``LINK_CREDIT`` with a front-side source and
with a clear of ``ERR_STATUS`` was reached, a front-side error in the same cycle being the one
recorded. With another link source it did not place 5 meetings on the large build and 7 on the
small one: ``LINK_CREDIT`` one edge before ``LINK_DATA`` and before ``LINK_ACK`` on both builds,
one edge after ``LINK_ACK``, ``LINK_TAG`` and ``LINK_BEAT`` on both builds, and one edge before
``LINK_TAG`` and ``LINK_BEAT`` on the small build. In 5 runs on the small build, all with
``LINK_ACK``, the L2 model had its credits back before it could send the beat beyond the credits.
Every other meeting was reached. Without instrumentation the test took 10 s on each build before
``LINK_CREDIT`` was added, and 24 s on the large build and 17 s on the small one after.

The same-cycle runs of seed 1 were one of seven for each link error in ``corner_err_same_cycle``
on both builds. In ``corner_credit_same_cycle`` a credit came back as the L1 spent its last 115
times for requests and 37 times for write data on the small build, and 41 and 35 times on the
large build. An acknowledgement took the L2's last response credit in a cycle with a credit
returned 157 times on the small build and 193 times on the large build.

On seeds 1 to 4 of both builds, ``corner_beat_on_request`` had from 77 to 102 reads, 13 to 22
returning atomics, 8 to 26 system acquires and 14 to 17 system releases answered in their request
cycle, and every request completed without an error. A load on a quiet block sent its read four
edges after its handshake on both builds, and ``corner_beat_before_read`` placed all 12 of its
beats at the planned edge in every run. At seed 1 the two tests took from 3 to 10 s on a shared
machine.

In ``corner_epoch_forward`` on seeds 1 to 3 of both builds, all 32 pairs of the illegal and
other-wave rounds were taken on consecutive edges and every load of them hit. The rounds took the
test from 10,304 to 14,840 cycles on the large build and from 1,438 to 6,230 on the small one, and
from 13 to 15 s to 15 to 18 s and from 0.7 to 1.0 s to 2.5 to 2.8 s of run time on a shared
machine. The three seeds gave the same cycle counts, because the test uses a fixed L2 latency and
no backpressure.

With the exact error checks, ``corner_err_pairs``, ``corner_beat_before_read``,
``corner_beat_on_request`` and ``cover_link_beat`` passed at seeds 1 to 3 on both builds. In
``corner_err_pairs`` every request with two front-side causes reported only the first, every form of
the unknown-tag beat beyond the credits set ``LINK_CREDIT`` alone, and no run reported two errors of
one side in one cycle.

Write-combining tests
---------------------

These top-level tests aim at the data path of the write-combining buffer: merges by byte mask,
every cause that closes an entry, the in-place write-through, write data that wait for credits,
and entries that a reset discards. They run on both builds, every load, write message and final
line is checked by the reference model, and each test adds the checks at the link given below.
The L2 model can return write-data credits on a delay of its own for them.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Traffic and checks
   * - ``wc_merge``
     - Bursts of 6 to 30 stores with byte, word and random masks into one line from four waves.
       The entry must stay open for 40 cycles and then leave as exactly one ``LINK_WRITE`` when a
       load of another wave, a load of a merged wave or a release of a merged wave meets it. A
       release of a wave outside the entry must leave it open. Lines are opened one at a time up
       to two beyond ``WcEntries``. No entry may leave while ``WcEntries - 2`` are open, at least
       the surplus must leave before any release, and the messages must come in opening order.
       With ``WC_TIMEOUT`` at 20, 45 and 90 and merges up to 12 cycles before it, the line must
       leave as one message 0 to 48 cycles after the timeout. Random store bursts then run over
       more lines than entries with every timeout from 8 to 1,000 cycles, device and system
       loads, releases, acquires and remote writes, and there must be fewer write messages than
       stores.
   * - ``wc_line_byte``
     - Full-line stores and single-byte stores of three waves interleaved on resident and other
       lines, with loads of the writing wave and of other waves between them at gaps of zero to
       three cycles, a device or system acquire and load, a system load and a release. Then random
       traffic of the same kinds over six lines, half of them resident at the start.
   * - ``wc_inplace``
     - Workgroup atomics of every opcode and width, one in four returning, on resident lines with
       zero to three combined stores pending, each followed directly by a store of
       another wave to the atomic's lanes or other bytes, a second in-place atomic and a store, a
       load or a release. Every line is resident and fresh for every wave, and an atomic on a line
       that a store wrote since its fill must reach the L2 as a ``LINK_REDUCE`` or
       ``LINK_ATOMIC``. Then, on a fresh line, an in-place atomic behind a
       store burst is met zero to three cycles later by a load of a wave that acquired after the
       fill, a device reduction, a release or a store of another wave.
   * - ``wc_wd_backpressure``
     - Store bursts, device and system loads, releases and acquires while the L2
       returns write-data credits after 200 to 400 cycles, 20 to 40, 0 to 12 and a fixed 60,
       with request credits back within two cycles. Write data must wait with no credit left for
       at least 20 cycles in each of the first two phases. Then, while a line's message waits
       for its data, new stores of that line open a second entry and a load of another wave
       pushes it, and the line must leave in at least two messages.
   * - ``wc_reset``
     - Twelve resets in mid-traffic of store bursts, loads, in-place atomics, releases and
       acquires, with long or short timeouts and, in every third round, write-data credits on a
       10 to 40 cycle delay. A store of one to three bytes to a line that had stores pending is
       offered through the reset and must be taken in the first cycle after it. It is followed
       by sparse stores and loads of other waves on the same lines, so that bytes left in an
       entry from before the reset would reach the L2 or a load. Once every wave is released,
       lines are opened one at a time up to ``WcEntries - 2`` and none may leave, because the
       reset freed every entry and reservation. At least six resets must find stores that the L2
       had not performed, and one must find write data waiting.
   * - ``wc_stage_race``
     - On fresh resident lines, a store of one wave opens an entry and a store of a second wave
       opens another, whose release and an in-place atomic of the first wave on the first line
       follow 12 cycles before to 3 cycles after the 24-cycle ``WC_TIMEOUT``, zero to two cycles
       apart, in 48 rounds. The atomic can then merge in the cycle its entry times out, and a
       drain admitted for the released entry pushes the older entry, so the write-data channel
       asks for its first beat in the cycle in which the result is written. A line written by a store
       no longer takes an in-place atomic, so every atomic of this traffic must reach the L2 as a
       reduction, and only beats that wait for a result are counted.
   * - ``wc_empty_mask``
     - 16 stores with an empty mask to fresh lines, half of them resident. Half are alone and
       half join an entry that a store of another wave opened in the cycle before, half are
       written at the release and half at a 12-cycle ``WC_TIMEOUT`` before it, and half of the
       writes are acknowledged with the error flag. A ``LINK_WRITE`` of the line must follow the
       empty store, the release of the empty store's wave must be offered only after that write's
       acknowledgement, and it must carry the error flag exactly when the write failed, as must
       the release of the other wave. ``ERR_STATUS`` must then hold ``LINK_ACK`` alone with line 0
       for a failed write and nothing otherwise. The reference model does not follow a store
       without bytes, so its release error check is relaxed in the failing rounds, and the test
       checks both releases itself.

All five passed at seed 1 on both builds, each in 8 to 17 s on the large build and 5 to 10 s on
the small one. With the entry data in register-file macros behind the write stage, all six passed
at seed 1 on both builds. In ``wc_stage_race`` one beat waited for the write stage on the large
build and none on the small one. The faults below are deliberate test bugs, each planted in a copy of
``al1_store_path`` and never in the product, and each made the tests named fail at seed 1 on the
small build. Where a test failed on an assertion of the store path rather
than on a check of the testbench, the assertion is named.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Tests that failed
   * - a merge replaces the entry's byte mask with that of the merging store
     - all five
   * - a merge writes every byte of the store data, not only the enabled ones
     - all five
   * - an opened entry keeps the byte mask of the previous use of its slot
     - all five
   * - the in-place result is written through on the bytes outside the atomic's mask
     - ``wc_inplace``, ``wc_reset``
   * - an open entry closes on ``CMB_TIMEOUT`` instead of ``WC_TIMEOUT``
     - ``wc_merge``
   * - a full buffer closes its oldest closed entry instead of its oldest open one
     - all five, on ``ReservedBeyondFree`` in ``wc_merge`` and ``OneUnpushedPerLine`` in the
       others
   * - the end of any write message frees every entry
     - all five, on ``WdDoneOnPushed`` in ``wc_inplace`` and ``SentWriteOnPushed`` in
       ``wc_wd_backpressure``

With the in-place result written from the W registers of the data banks, ``wc_stage_race``,
``wc_inplace``, ``wc_merge``, ``wc_line_byte``, ``wc_wd_backpressure`` and ``wc_reset`` passed at
seed 1 on both builds. In ``wc_stage_race`` a beat waited for the write of its result in 1 cycle
on the large build and in 5 cycles on the small one.

A fault that never marks an entry written through by an in-place atomic as data-pending was
planted in a copy of that design, also as a deliberate test bug. It cannot send stale write data
to the L2. The entry can be pushed no earlier than by the operation at C one cycle after the
atomic, and its first beat is then taken two cycles later, in the cycle in which the last result
beat is written. The RAM wrapper answers that read with the write data, which hold the result in
the atomic's bytes and the line read from the bank elsewhere. That line agrees with every byte
of the open entry, because a store to a resident line also updates the line, and a line that was
not resident becomes so only through the fill of a later load miss, which pushes the entry at its
C, since a store closes every open MSHR of its line. The beat therefore leaves one cycle
earlier than in the design, with the same data, so the mark changes the timing at the link and
is kept. On the small build at seed 1 the copy failed ``cover_dr4_pending``, ``wc_stage_race``
and ``atomic_random`` on ``ReadOfResultRow`` and ``wc_inplace`` on the wrapper's
``PartialWriteRead``, and passed the other four write-combining tests, ``atomic_dr4_release`` and
``random_mix``. Run again with the simulator's error limit raised, so that they continue past
the assertions, the four failing tests found no wrong data at the link, and in ``wc_stage_race`` no beat waited for the write of its result, which that test now
requires on both builds.

``wc_empty_mask`` passed at seeds 1 to 3 on both builds.

Reset tests
-----------

The interface specification gives no minimum length of ``rst_ni``, and a pulse that falls and
rises between two rising edges also resets the whole block. The other tests hold it low for four
rising edges or more. ``reset_short`` holds it for one edge or two. Every reset of that test is
asserted an eighth of a clock period after a rising edge, or before the first edge at power-up,
and released at the falling edge after its last edge in reset. ``reset_pulse`` holds it low only
between two rising edges, so no edge samples it low. The reference model, the L2 model and the
epoch monitor therefore take a reset at the falling edge of ``rst_ni`` as well as at the edges in
reset.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Traffic and checks
   * - ``reset_short``
     - The power-up reset lasts one edge, and a load, store or system release, chosen by the seed,
       is offered through it and must be taken in the first cycle after it. Then come 36 resets
       (up to 48 when the aims below are not yet met) in mid-traffic of device and system loads,
       stores, device and system atomics, releases and acquires of every scope, and remote
       writes, with acknowledgements 20 to 150 cycles late. Every third reset lasts two edges and
       the others one. Before each reset a store and a request of the same wave go back to back,
       followed by two random requests, and the reset is asserted while the second request is
       at T or at C. The test aims at a workgroup, device and system release, a store and an
       acquire at each stage under either length, and fails unless every one of these 20 cases
       was met and unless half the resets found stores that the L2 had not performed and
       releases outstanding. The request offered at the reset stays through it and must be
       taken in the first cycle after it. The L2 model and the reference model restart in the
       state that the specification gives after reset, so every store that the L2 had not
       performed is lost and every load must return values no older than the L2 held at the
       reset. Loads of every line, a store and a release of each scope and random traffic
       follow, and once the block is quiet the hit, miss, acquire and release counters must
       match the reference model's counts since the reset and ``ERR_STATUS`` must read zero.

   * - ``reset_pulse``
     - The power-up reset is a pulse before the first rising edge, from random initial state, and a
       load, store or system release, chosen by the seed, is offered during it and must be taken
       at the first edge. Then come 24 pulses in the traffic of ``reset_short``. Before each one
       ``CTRL`` (with ``IRQ_EN``) and ``TIMEOUT`` are written with other than their reset values
       and a scope-3 store sets ``ERR_STATUS``, and ``irq_o`` must be high. A store, a release, an
       acquire, a load and a system release go back to back, and the pulse comes zero to three
       edges after the edge that takes the acquire. In turn it falls and rises before the falling
       edge of ``clk_i``, spans that edge, or falls and rises after it. While ``rst_ni`` is low,
       ``req_ready_o``, every valid output, ``link_rsp_credit_o``, ``apb_pready_o`` and ``irq_o``
       must be low, and ``apb_pready_o`` must be high at the first edge after the pulse. At every
       other pulse the request that the front side offers stays offered and must be taken at that
       edge. At the others the front side is idle, no response, completion, link transfer or
       credit may follow in 12 edges, and every counter but ``CNT_SWEEP`` must read zero. After
       every pulse ``CTRL``, ``TIMEOUT``, ``ERR_STATUS``, ``ERR_INFO`` and the error line must read
       their reset values. At six idle pulses credits come back 20 to 40 cycles late before the
       pulse and 150 cycles late after it, and stores to five lines must then send exactly
       ``WdCredits`` write-data beats, and misses to twelve lines exactly ``ReqCredits`` requests,
       within 100 cycles. A load of every line of the pool must then read the L2. Four releases
       of a wave that had releases outstanding, a store and a release of each scope and random
       traffic follow, and the counters and ``ERR_STATUS`` are checked as in ``reset_short``. The
       test fails unless half the pulses met stores that the L2 had not performed, loads and
       releases outstanding, a third met an acquire outstanding, and one credit check found the
       L1 short of request credits and one of write-data credits at the pulse.

``reset_short`` passed on both builds at seeds 1 to 4. At seed 1 it took 29 s on the large build
and 27 s on the small one, each with 36 resets, every one of which met stores not yet performed
and releases outstanding.

``reset_pulse`` fails on both builds at seeds 1 to 3 and is listed in ``dv/known_failing.txt``.
Every run stops on an assertion of the block at the first rising edge after a pulse. At seed 1
on the large build the fourth pulse falls at 4,973.25 ns, spans the falling edge, and
``AcqNextCycle`` and ``AdvanceCommits`` of ``al1_epoch_mgr`` fail at 4,975 ns. Run again with the
simulator's error limit raised, every run passed every check of the testbench and the reference
model, and every assertion failure came at the first edge after a pulse. In the six runs 7 to 12
of the 24 pulses were followed by one, from ``AcqNextCycle``, ``AdvanceCommits`` and
``AcqValidStable`` of ``al1_epoch_mgr``, ``FillStable`` of ``al1_rsp_buf`` and
``LaneHoldsUntilReady`` of ``al1_wr_track``. The ports showed nothing wrong at those edges, and the
cause inside the block was not examined. From 16 to 21 pulses of a run met an acquire
outstanding, and every pulse met stores not performed and loads and releases outstanding.

Returning-atomic error tests
----------------------------

These top-level tests aim at returning atomics whose response completes with the error flag. The
L2 model can fail such an atomic and set the error flag on every beat of its response or on one
beat alone, whose other beats then carry random data. It can also cut off the response of an
atomic it has performed, by any of the four cut-off modes, either on a line named by the test or
at a drawn rate, and it can send beats beyond the credits on any data response. The reference
model owes the error of every such response to the wave that sent the atomic. An atomic that the
L2 failed is in no later value, while one that the L2 performed before its response was cut off
or lost a beat stays in the L2, and later loads and atomics must see it. An atomic with an empty
mask leaves no value to match, so the model takes the L2's message as that of the oldest
unclaimed one of its line, opcode and width. It fails the test when a workgroup atomic that may
have run in place makes this ambiguous. A returning workgroup atomic that leaves its words
unchanged also fits the write message ahead of it, which may take its version although the atomic
missed and goes to the L2 in a ``LINK_ATOMIC`` message of its own. When that message finds no
pending atomic of its class, the model gives it to a workgroup atomic of that class whose words a
write took, which the L2's operation leaves unchanged, whose own message has not been seen and
whose response has not returned. Two such atomics leave the owner open, and the model fails the
test. The model also fails a release that completes before the response of an earlier returning
atomic of its wave.

Every test runs on both builds and checks each load, atomic return and release completion
against the reference model, and the test adds the checks given below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Traffic and checks
   * - ``amoerr_data``
     - 32 returning atomics of every scope, width and opcode, one in eight with an empty mask, each
       answered with the error flag on every beat, on the first, on the last or on one drawn at
       random. Each is followed by a load and two releases of its wave, and by an atomic and a
       load of the line from another wave. The wave must get exactly one response with error, and
       its first release must complete with the error flag and the second without it, also for an
       empty mask. The L2 model pauses the response channel after beat 0 of the response, where
       ``ERR_STATUS`` is read and cleared. It must hold ``LINK_DATA`` alone, recorded with line 0,
       when beat 0 carried the error flag and be clear otherwise. After the response it must hold
       ``LINK_DATA`` alone exactly when a later beat carried the flag, because every such beat
       reports it and the completion adds nothing. The interrupt level must match ``IRQ_EN`` at
       each read.
   * - ``amoerr_cut``
     - 32 returning atomics whose responses are cut off after the L2 performed them, eight times
       by each mode and after every beat that can be cut. For the modes that switch to another
       response, another wave sends a read or a write just after the atomic, and the L2 latency
       is fixed so that its response is ready only after the atomic's response has started. A
       load and an atomic of another wave then read the line. The checks of the wave's responses
       and releases are those of ``amoerr_data``. ``ERR_STATUS`` must hold ``LINK_BEAT`` alone,
       with ``LINK_TAG`` besides only for a cut by beat 0 of an unknown tag. A cut by the same tag
       has a nonzero beat index and reports ``LINK_BEAT`` again. ``ERR_INFO`` must give
       ``LINK_BEAT`` with the atomic's line, and the L2 must hold all its response credits.
   * - ``amoerr_mixed``
     - 24 bursts of one wave that interleave loads that hit and miss with three returning
       atomics, on a line of its own, a line shared with a background of other waves and a line
       it has just missed on. In two bursts of every three each atomic fails at the L2 with a
       chance of one half, and in two of every three the response of the atomic on the wave's
       own line is cut off. The wave must get one
       response with error for each atomic that was failed or cut off and no other, and its
       release must report them. Random traffic of every wave follows, with 15% of the
       returning atomics failed and 12% of their responses cut off. At the end the responses
       with error must equal the atomics failed or cut off, and every credit must be back.
       ``ERR_STATUS`` must hold ``LINK_BEAT``, ``LINK_DATA`` exactly when a data beat with the
       error flag arrived, ``LINK_TAG`` exactly when a response was cut off by beat 0 of an
       unknown tag, and nothing else.
   * - ``amoerr_overcredit``
     - The traffic of ``overcredit`` with three of every four misses replaced by device atomics
       to fresh lines. At least four rounds are run, and more until an atomic response has taken
       a beat beyond the credits. The checks of ``overcredit`` apply.

At seed 1 ``amoerr_mixed`` had failed on the large build in cycle 4370, where the reference model
found the block completing returning atomic tag 41 with the error flag before the L2 model had
performed or failed it (cycle 7524 and tag 42 in a build without coverage instrumentation). The
block was right. A workgroup signed maximum that missed left its two
words unchanged, so the model matched the write ahead of it (the line's write-combining entry) to
the atomic's version, and when the atomic's own message was performed later the model recorded no
owner for its tag. The response was then cut off by an acknowledgement of another tag, as the L2
model meant to do, and the block returned the atomic with the error flag in its wave's order and
reported it on the wave's next release, as the interface specification requires. With the model
giving such a message its owner as described above, the four tests passed at seed 1 on both
builds, and ``amoerr_mixed`` passed at seeds 1 to 3 on the small build and at seeds 1 and 3 on
the large build.

At seed 2 on the large build ``amoerr_mixed`` then failed in cycle 6272 on the L2 model's check
that a write tag is not reused while its request is outstanding. The L2 model cut off the
response of returning atomic tag 0x44 with beat 0 of a tag it held free, 0x4e, and the block put
its next returning atomic on the request channel with tag 0x4e in the following cycle. The block
took the earlier beat as beat 0 of that atomic's response, completed the atomic with the error
flag when the next beat cut it off, freed the tag once its error fill had passed C and its
invalidate was admitted, and sent a system release with tag 0x4e while the L2 still held the
atomic. The block was wrong, because a beat never answers a request sent after it (design review
RR-15). With the fix ``amoerr_mixed`` passed at seeds 1 to 3 on both builds.

The faults below are deliberate test bugs, planted by hand in a copy of the RTL and never in the
product, to show that the reference model catches a returning-atomic error that goes wrong. They
are the rows of ``dv/planted_faults.tsv``, which ``make mutants`` runs as it does the drawn
mutants, each against the test it names. Each fault was run at seed 1 on both builds against
``amoerr_data``, ``amoerr_cut``, ``amoerr_overcredit``, ``atomic_ret_error`` and
``cover_atomic_errors``. ``amoerr_mixed`` was run as well, but on the copy that holds the
faults it also failed with none selected, on both builds, where the reference model found a
returning atomic completing with the error flag before the L2 model had performed or failed it
(cycle 7524 on the large build, 2948 on the small one). It therefore counts for no fault.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Row
     - Fault
     - Tests that failed
   * - P1
     - a response with the error flag is presented on the wave of the other parity
       (``al1_ret_path``)
     - all five, on the model's response checks
   * - P2
     - the fill of a returning atomic drops the error flag of its response (``al1_tag_pipe``)
     - all five, on the model's check that a failed atomic returns with the error flag
   * - P3
     - the acknowledgement that the last beat of a returning atomic's response gives the write
       tracking loses the error, so the wave's next release completes without it
       (``al1_rsp_buf``)
     - all but ``amoerr_cut``, on the model's release check. A cut-off response gives its
       acknowledgement on another path, which the fault leaves intact.
   * - P4
     - the return slot of a returning atomic is read from the tag table entry of the neighbouring
       tag (``al1_atomic``)
     - all five. The model's check of the old value failed in ``amoerr_overcredit``. In the
       others an assertion of the return path failed first, as the slot of an idle tag is out of
       range, free or already written (``WriteAddrInRange`` of the slot RAM on the large build,
       ``SlotWriteInRange`` on the small one, ``SlotWriteOwned`` in ``atomic_ret_error``).

In ``make mutants`` at seed 1, a check of the reference model killed each of the four rows in the
test that the row names.

With the exact error checks (each response beat reporting one cause, ``LINK_DATA`` checked at the
held beat 0 and after the response), the four tests above passed at seeds 1 to 3 on both builds. In
``amoerr_mixed`` at seed 3 the large build saw 233 data beats with the error flag and 34 beats 0 of
unknown tags, and the small build 225 and 43.

Remote operations on workgroup atomics
--------------------------------------

These top-level tests put remote writes and remote adds on the words of workgroup atomics, both
while the atomics are pending in the L1 and on lines that the L1 holds when the atomics arrive. A
workgroup atomic on a line that is resident and fresh for its wave runs in place on the L1's copy
of the line, and its result reaches the L2 as a write. The copy holds the line as one read of the
L2 returned it, plus every write of this block since, so a remote operation that the L2 applied
after that read is overwritten on the atomic's words, as the atomic unit reference gives under
"Remote operations on the same word". A workgroup atomic that misses is performed by the L2 like a
device atomic, in whichever order the L2 applies it and the remote operation.

The reference model sees neither whether an atomic ran in place nor which read filled its copy.
It takes every read of the line that the L2 performed after the wave's last acquire took effect as
a copy that the atomic may have used, and adds the L2's own order, which is also what an atomic
that the L2 performs sees. The L2 model performs a read ahead of a remote operation of the same
cycle. A remote operation applied before the acquire took effect is in every copy, and a write of
this block ahead of the atomic hides the remote operations under its bytes. A load of any wave may
return a value that any choice of copies gives. The old values of a returning atomic, and the write
message that carries an in-place result, must each match one choice, and the first choice that
matches is kept for the atomic, so later loads and atomics are checked against one value. When a
write message matches several choices that give a returning atomic different old values, its
response may carry any of them. The model fails the test when the open atomics of one line have
more than 4,096 combined choices.

Both tests run on both builds and check each load, atomic return, release completion, link
message and final line against the reference model, and each test adds the checks given below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Traffic and checks
   * - ``atomic_remote_wg``
     - 96 rounds, each on a fresh line, of a workgroup atomic that adds or xors random operands, at
       both widths, returning or not, meeting a remote write or a remote add that covers its words
       and others. In five of the eight variants the line is filled for the atomic's wave after an
       acquire, and the remote operation is applied before the atomic, before an atomic of another
       wave, before each of two atomics of the same wave, before a store of another wave to part
       of the atomic's words, or before the atomic and once more after its write-through. The
       atomic must run in place in these rounds, so the model must have found that its
       write-through overwrote the remote operation, except behind the store of another wave,
       where the line is written and the atomic must go to the L2. In the other variants the remote operation
       is applied 0 to 12 cycles after the atomic's handshake, or 0 to 44 cycles after a release
       of the wave that sends the write-through, or the wave acquires between the remote operation and the
       atomic, which then misses and must include the remote operation, or the line is not
       resident and the atomic follows a device atomic of another wave. Each round ends with
       loads of both waves, their releases, and an acquire and a load of the atomic's wave. At
       least one remote operation must reach the L2 while a workgroup atomic is pending.
   * - ``atomic_random_remote_wg``
     - The traffic of ``atomic_random_remote`` on ``Ways + 3`` shared lines, half of whose atomics
       are workgroup atomics, while two remote units write and reduce the same lines. Workgroup
       atomics and device no-return atomics add or xor random operands, so no atomic leaves its
       words unchanged and each write message has one reading. At least one remote operation
       must reach the L2 while a workgroup atomic is pending, and at least one in-place atomic
       must have worked on a copy that lacked a remote operation.

Both tests passed at seeds 1 to 6 on both builds, ``atomic_remote_wg`` in 5 to 10 s and
``atomic_random_remote_wg`` in 14 to 31 s of run time on a shared machine. The counts below are
the reference model's, over the six seeds of each build.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Count
     - ``atomic_remote_wg`` large
     - ``atomic_remote_wg`` small
     - ``atomic_random_remote_wg`` large
     - ``atomic_random_remote_wg`` small
   * - remote operations applied while a workgroup atomic of their bytes was pending
     - 32 to 33
     - 32 to 33
     - 296 to 357
     - 254 to 328
   * - in-place atomics whose copy lacked a remote operation
     - 68 to 69
     - 68 to 69
     - 43 to 59
     - 21 to 34
   * - in-place atomics whose copy held every remote operation ahead of them
     - 0
     - 0
     - 29 to 48
     - 10 to 19

In each run of ``atomic_remote_wg``, the remote operation reached the L2 after the write-through
in three or four of the six rounds that release the wave ahead of it, and before it in the others.
A deliberate test fault, planted in a copy of the L2 model and never in the
product, made every read within 40 cycles of a remote operation return the line without that
operation. Both tests, as they were before the release rounds were added, then failed at seed 1
on the small build, on the reference model's check of a load.

Write-error tests
-----------------

A write or reduction fails when the L2 acknowledges it with the error flag. An L2 that keeps the
protocol performs a write only after its data has arrived, so it can acknowledge one in the cycle
of its request only with the error flag, and it can name the failed bytes only later. The L2 model
can refuse writes and reductions in this way. It reports a refused message as failed, with its
data, once the data has arrived and every earlier message of its line has been performed, and it
sends no other response for it. The reference model keeps a message acknowledged with the error
flag before the L2 named it in its line's order, with the cycle of the acknowledgement, from which
the grace of loads and the reporting release are timed once its bytes are known. Until then a
store that the message may carry lets a release of its wave complete, and the model fails the
test if that store is later performed or fails in another message. A load may return or skip a
version that such a message may carry, and the error accounting of a release offered after the
acknowledgement waits, in its wave's order, until every earlier such message has been named.

A write message carries a workgroup atomic only as its first request, because an in-place atomic
needs a line not written since its fill, and the read of that fill follows every earlier write of
the line. The model therefore never lets a write message carry a workgroup atomic that a pending
request of its line precedes, even one whose operand left its words unchanged, and such an atomic
is matched to a reduction or atomic message of its own.

Every failed message replays the pending atomics of its line, workgroup atomics included, on the
values from before it, as the interface specification gives under Memory model. A failed write
message that carries the result of an in-place atomic is matched against every copy that the
atomic may have used, as a performed one is. A returning atomic that answers while earlier
stores or atomics of its words are still pending is checked on the assumption that they will be
performed, and it is checked again on the values without one of them that fails, because its
old value must leave out a failed write.

Both tests run on both builds and check each load, atomic return, release completion, link
message and final line against the reference model, and each test adds the checks given below.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Traffic and checks
   * - ``refuse_on_request``
     - 16 rounds, each on a fresh line, in which the L2 refuses in its request cycle the write of
       one store, the write of two stores of two waves, or the reduction message of two device
       reductions of two waves, or the write of a store to a line that is not resident. A load
       of a third wave follows, and the releases of the writing waves. Every round must refuse a
       message, the first must leave ``LINK_ACK`` in ``ERR_STATUS`` with line 0, and after the
       grace a load of each wave must read the L2 where the line held the stores' bytes. The
       writer's next store and release must complete without error. Random traffic on six lines
       follows, with loads, stores, device reductions, returning device atomics, acquires,
       releases and remote writes, in which the L2 refuses 15% of the writes and reductions in
       their request cycle and fails 3% of the others with a later acknowledgement, under random
       write-data credit delays and front-side backpressure. Writes and reductions must both have
       been refused, the refusals seen at the ports must equal those the L2 sent, and the model
       must have named every one of them.
   * - ``write_error_remote_wg``
     - 48 rounds, each on a fresh line filled for two waves, in which a store of one wave fails
       and a remote write or add and a workgroup atomic of the other wave, adding or xoring random
       operands, meet it on the line. The remote operation comes before the failing store and the
       atomic works on other words, or the atomic has been written through and the store to its
       words fails with the remote operation 0 to 12 cycles later, or the atomic follows on the
       failed words after the release that reported them, or store, remote operation and atomic
       on the same words all fall in a stretch in which every write message fails. Random
       traffic on three shared lines follows, with workgroup atomics, stores, loads, acquires and
       releases, while a remote unit writes and reduces the same lines and the L2 fails 6% of the
       write messages. Writes must have failed in both parts, and in the random traffic at least
       one remote operation must reach the L2 while a workgroup atomic is pending.
   * - ``write_inplace_error``
     - 45 rounds, each on a fresh line that wave 0 fills first, in which the L2 acknowledges one
       write with the error flag 60 cycles after its request and a workgroup add of 1 to word 0
       is offered so that it can be accepted at a set distance from that acknowledgement. In 30
       rounds a store of wave 1 to word 0, accepted in cycle 31 of the round, fails after its
       device release in cycle 32, and a returning add of wave 0 follows, 55 cycles before the
       acknowledgement first and then from 56 before to 8 after it, every cycle from 8 before
       on included. Wave 0 releases 7 cycles after the acknowledgement, or 2 cycles after a
       later add. In 7 rounds the add returns nothing, and an acquire and a load of wave 0
       follow. In 8 rounds the failing write is the write-through of a returning in-place add
       of wave 0, and the add of wave 1 follows from 50 cycles before to 6 cycles after the
       acknowledgement. The fill must be back before the failing write is accepted, and the
       acknowledgement must come at its planned cycle. The add must return the value from
       before the failed write, and the L2 must end with that value plus one, both as the
       reference model expects, and the model must agree with the word that the L2 held before
       the round. The wave of the failed write must see the error flag on its release and the
       other wave must not. The test prints the cycle at which each add was accepted, because
       the front side may hold it.
   * - ``atomic_identity_behind_error``
     - 64 rounds, each on a fresh line filled for two waves, in which a store or an in-place
       workgroup add of one wave writes the line, in a quarter of the rounds followed by that
       wave's release, and 0 to 5 cycles after its handshake a workgroup atomic of the other wave
       follows whose operand leaves the written words unchanged: zero for add, or and xor, all
       ones for and, and the written value for each minimum and maximum. The atomic covers word 0
       and a few other words within the bytes of the write, at both widths, returning or not. The
       L2 refuses the write in two rounds of three. The atomic must send a message of its own,
       and the L2 must end with the atomic applied to the written words, or to the words from
       before a refused write.

``refuse_on_request`` passed at seeds 1 to 3 on both builds. Over these runs the L2 refused 61
to 81 messages in their request cycle (42 to 46 writes and 23 to 38 reductions on the large
build, 30 to 44 writes and 18 to 35 reductions on the small one), and the model named every one.
It held 18 to 86 release completions for them, let 0 to 3 releases pass a store that such a
message carried, and checked 8 or 9 loads leniently in each run.

``write_error_remote_wg`` passed at seeds 1 to 3 on both builds once a workgroup atomic ran in
place only on a line not written since its fill (design review RR-16). Before that it failed on
the large build at seeds 1 and 2, where workgroup atomics accepted before the error
acknowledgement of a write to their words were applied to the failed bytes.

``atomic_written`` (atomic tests) runs 48 rounds of a workgroup atomic 0 to 5 cycles behind a
store or an in-place atomic of another wave to the same line, in every fourth round behind the
release that sends that write, with the write refused in odd rounds. The atomic must send a
message of its own to the L2, and a returning one must see the write's bytes, or the value from
before a refused write. In every third round the atomic adds or xors zero, and in the others its
operands are random. It fails on the design before RR-16 in its first round.

``atomic_identity_behind_error`` and ``atomic_written`` passed at seeds 1 to 3 on both builds, as
did ``write_inplace_error``, ``write_error_remote_wg``, ``atomic_remote_wg``, ``atomic_random``,
``atomic_random_remote`` and ``random_mix``. Before the model placed the cut of a write message at
a workgroup atomic behind a pending request, ``atomic_identity_behind_error`` failed at seed 1 on
both builds in its first round. There the atomic added zero behind a refused store, and the
model took it for part of the refused ``LINK_WRITE`` and required its wave's release, which
completed 28 cycles after the error acknowledgement (29 on the small build), to report the error.
On the large build the atomic had sent a ``LINK_REDUCE`` of its own behind that write, which the
L2 performed.

On the design before RR-16, ``write_inplace_error`` failed at seeds 1 to 3 on both builds. Every
run stopped at the error acknowledgement of the first round, in cycle 100, where the returning add
of wave 0, accepted 55 cycles before it, had returned 0x11111111, the failed store's word, against
an expected old value of 0x36c32f33. With the stop on the first error disabled, every add accepted
from 56 cycles before to 3 cycles after the acknowledgement had run in place on the failed bytes.
The add offered 4 cycles after the acknowledgement is held by the front side until 5 cycles after,
so that offset is not placed.

System message error test
-------------------------

A system acquire or release whose message the L2 acknowledges with the error flag was not
performed by the L2. The acquire has completed by then, because its completion does not wait for
the message, so its error shows only in ``ERR_STATUS``. The system release completes on the
acknowledgement, on the release lane and to its own wave, with the error flag. Either sets
``LINK_ACK`` and records line 0, and neither is a failed write, so no later release reports it.
The L2 model can acknowledge system acquires, system releases or both with the error flag at a
given rate. A link message carries no wave, so the reference model gives a system release message
to the release that sent it only when that release was the only one whose writes had all been
acknowledged as the message left. It fails the test when an acknowledgement with the error flag
comes for a message that it cannot place in this way, and otherwise requires that release to
complete with the error flag.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Traffic and checks
   * - ``sys_ack_error``
     - 16 rounds, in turn a system acquire and a system release of one wave whose message the L2
       fails, each in four variants. The release is sent alone, or behind a store of its wave with
       a store and a device release of another wave and a device release of its own wave behind
       it, or behind a store with a system release of another wave sent once the failing message
       has left, or with a system acquire and a load of its wave behind it. The acquire is sent
       with a load, or among a store, a device release, a device acquire and a load of another
       wave, or ahead of a system release of its wave behind a store, or together with a system
       acquire of another wave whose message also fails. In four rounds a scope-3 store sets
       ``BAD_SCOPE`` first, and ``IRQ_EN`` is set in half the rounds. The acknowledgement comes 30
       to 60 cycles after the message, and ``ERR_STATUS`` must hold no new bit before it. Each round
       ends with a store, a system release, a system acquire, loads and a device release of the
       wave. The failing release must complete with the error flag, and every acquire and every
       other release of both waves without it, in request order. ``ERR_STATUS`` must then hold
       ``LINK_ACK`` besides any earlier bit, ``ERR_INFO`` and the error line must give ``LINK_ACK``
       with line 0, or the earlier ``BAD_SCOPE`` with its line, and ``irq_o`` must follow
       ``IRQ_EN``. Random traffic of every wave follows, with acquires of every scope, in which the
       L2 fails a quarter of the system messages and a system release is sent only while no other
       waits for its message. The release completions with the error flag must equal the failed
       system releases, both kinds must have failed, the reference model must have seen every
       failed message, ``ERR_STATUS`` must hold ``LINK_ACK`` alone with line 0, and
       ``CNT_ACQUIRE`` and ``CNT_RELEASE`` must count every completion.

``sys_ack_error`` passed at seeds 1 to 3 on both builds. In the random traffic of each run the L2
failed 15 to 25 system acquires and 8 to 18 system releases, and as many releases completed with
the error flag.

Line age
--------

The epoch monitor and the assertion ``LineEpochInWindow`` read a line's epoch only when its set is
looked up, and a line whose age has wrapped past the counter range reads as young there. The
reference model therefore keeps its own record of line age, taken from the ports alone and held
in 64 bits, so that it never wraps. It reads no signal inside the block, and it needs none,
because the rule below holds for every load whether it hit, merged or missed.

Every read on the link request channel is kept with the first and the last legal load of its line
that can have allocated its MSHR. Reads of one line leave in the order in which their loads passed
stage C. Of the loads of the line accepted before the read was sent, the first is therefore the
earliest after the first load of the line's previous read, and the last is the latest. A
read for which no such load exists fails the test. The read is filled when its data response
completes without the error flag. Every legal acquire is kept in front-side order.

Epoch advances are counted between two places in the front-side order as a lower bound. The first
legal acquire after a read advances the epoch, because the read is an allocation since the last
advance. A later acquire is counted when some read has all its candidate loads between that
acquire and the acquire counted before it. Only the 32 reads sent first after an acquire are
searched for that read.

A legal load of device or workgroup scope that returns without the error flag must have a read of
its line that was filled before the response, that its first load places at or before the load,
that its last load places after the last legal acquire of the load's wave, and that lies fewer
than ``T = 2^(EpochW-2)`` counted advances before the load. A system-scope load must have a read
that it can have allocated itself. The rule follows from the design. A line takes the issue
epoch of the MSHR that filled it, an acquire leaves every MSHR allocated before it older than the
wave's new epoch, a merge needs an MSHR not older than the wave's epoch, and a line or an open MSHR
of age ``T`` is retired or closed (microarchitecture reference, sections Hits, misses and fills,
and Epochs, acquire, clamp and sweeper). When a load passes, the next older filled read of its
line that fails the rule is counted as an old copy turned down.

The check cannot see the following.

* A read sent after a later load of its line was accepted may belong to either load, and the
  check gives it to the later one. A load right behind an acquire that merged into a miss of the
  same line from before the acquire is therefore caught by this check only when the read was sent
  before that load was accepted. The value check catches it when the line changed in between.
* Advances that no read places with certainty are not counted, so a line can be older than the
  count. The count can therefore miss a line a few advances past ``T`` when the reads between the
  acquires queued behind other messages, but it never makes a young line look old.
* Returning atomics are not checked. A workgroup atomic performed in place on a resident line
  reads the line's age as a load does, but the ports do not tell it from one performed by the
  L2.

The test ``epoch_age`` aims the check at wrapped ages. It loads every way of the even sets, then
runs steps of a load and an acquire of one wave until the epoch has wrapped three times (six times
at 8 bits or fewer) and gone ``T - 1`` advances further. The load of a step is to a line in an odd
set that the same wave loaded before its last acquire, so it misses and the acquire advances the
epoch exactly once. Each old line is loaded again once, after its own number of advances. The
ages are ``T``, ``T + 1``, half the counter range, the counter range less one, and each whole
number of wraps plus 0, 1, ``T/2`` and ``T - 1``, where a wrapped age reads as young. Half the
old lines are loaded again by wave 0, which never acquires, so only the age limit keeps them from
hitting, and the other half by waves that acquire. Some lines are loaded again by wave 0 at ages
``T/2`` and ``T - 1``, where they may still hit, and the test prints how many did. The test fails when ``CNT_ADVANCE`` did not
rise by exactly the number of steps, when no old line was loaded at a wrapped age, and when the
check did not turn down the old copy of every old line. It runs on the large and small builds
and on ``wide_e4`` in ``make test``, and on the other 4-bit and 6-bit sweep builds in
``make sweep``.

``epoch_age`` passed at seeds 1 to 3 on the large build and 1 to 4 on the small build and on
``wide_e4``, with the same counts at every seed. These runs were built without coverage. The other
sweep builds were not run. Every load again just below ``T`` hit, so the check accepted hits at
age ``T - 1``.

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 16 14 12 20

   * - Build
     - Old lines
     - Advances
     - Old lines at a wrapped age below ``T``
     - Old copies turned down
     - Loads just below ``T``, hits
     - Cycles at seed 1, run time
   * - large
     - 228
     - 13,311
     - 172
     - 228
     - 28, 28
     - 41,896, 44 to 97 s
   * - small
     - 60
     - 399
     - 52
     - 60
     - 4, 4
     - 2,877, 2 s
   * - ``wide_e4``
     - 240
     - 99
     - 208
     - 240
     - 16, 16
     - 14,110, 10 s

Every test of the default lists passed under the check at seed 1 on both builds, with coverage,
and on the small build the check passed 69,354 loads. Those runs used ``epoch_age`` without the
loads just below ``T``. On the large build the tests other than the epoch tests and
``corner_epoch_forward`` ran with a version of the check that kept only the 16 newest reads of
each line, which passes no load that the present check fails.

Each of these changes, made to the check in a copy of the reference model, made ``epoch_age`` fail
at seed 1 on the small build, on the load of wave 0 that hit a line eight advances old. The block
itself was not changed, so no fault of the sweeper or of the retire compare was planted.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Change to the check
     - Outcome
   * - the age limit is ``T/2`` instead of ``T``
     - fails, while ``epoch_window`` and ``random_mix`` pass, because the check counted none of
       their loads on a line ``T/2`` or more advances old
   * - the acquire rule takes the last legal acquire of any wave
     - fails, and so do ``epoch_window`` and ``random_mix``

Event counter wrap
------------------

A wrap of the event counters takes at least 2^32 cycles at the top level, or 2^27 for
``CNT_LANES``, so it is tested in the unit testbench ``tb_al1_regs`` alone. The counters cannot be
written through APB, so the testbench deposits each preset into the counter flops of ``al1_regs``
by hierarchical reference. It keeps its own count of every counter, modulo 2^32 as the register
reference states, and checks every APB read against it. A read must return the count without the
events of its own access phase, and a write to a counter must be ignored without an error.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Run
     - Traffic and checks
   * - one counter
     - Each counter in turn is preset 1, 3 and 17 counts below the wrap (1, 63 and 1,000 for
       ``CNT_LANES``) and 3 below bit 31, then every counter is driven with random events and 0,
       1, 32, 63 or a random number of lane operations a cycle. Most reads and every write of zero,
       all ones or random data go to the preset counter, until it is 16 counts past the wrap or
       bit 31 (252 for ``CNT_LANES``) and four accesses more have been made.
   * - every counter
     - Every event and 63 lane operations are reported in every cycle, and each preset places the
       wrap of a counter in the access phase of its first read. The counters are read in turn
       four times.
   * - reset
     - Every counter is preset two counts below the wrap and counts one cycle of every event,
       then reset is asserted for two cycles with events still reported. ``apb_pready_o`` must be
       low in reset, and the counters must read the events counted since reset.

The test fails when a counter wrapped fewer than four times, or was never read in the cycle of a
wrap, after a wrap or in a cycle of one of its increments. The port carries up to 63 lane
operations a cycle, more than the 32 that the atomic unit can merge, and the testbench drives the
full range. The test passed at seeds 1 to 11.

Each of these faults, planted in a copy of ``al1_regs``, made the test fail at seed 1.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Fault
     - Errors
   * - every counter saturates at 0xFFFFFFFF
     - 401
   * - the carry out of bit 15 is taken only from an increment of one
     - 28, all in ``CNT_LANES``
   * - every counter wraps at 2^31
     - 298
   * - a read returns the count with the events of its own cycle
     - 448
   * - a write to a counter loads the written data
     - 464
   * - ``CNT_LANES`` adds only bits 4:0 of the lane count
     - 56

Lane ALU
--------

The unit testbench ``tb_al1_amo_alu`` checks ``al1_amo_alu`` alone at ``Bytes`` of 8 (one pair),
32 (a bank beat) and 128 (a line). Its model works on 32-bit words and builds a 64-bit lane from
the two words of an aligned pair, taking the carry into the high word and the order of equal high
words from the low word. A result byte is the old byte where the mask bit is clear, the operand
byte where the prior bit is clear, and the byte of the lane result otherwise. Every vector is held
for one cycle and the whole result is compared.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Run
     - Traffic and checks
   * - edge values
     - Every opcode at both widths with each of the 400 ordered pairs of 20 edge values as old
       value and operand, with every mask and prior bit set. Each pair of the line holds another
       combination in every vector, so every pair position sees all 400. The values are zero, all
       ones, the signed limits of 32 and 64 bits, sums that carry across bit 31 and bit 63, values
       with one half equal and the sign bit set in the other half of one of them, and equal values.
   * - random
     - 6,400 vectors of random opcode and width. An operand word is random, an edge value, a
       small value, or the old word itself, plus or minus one or with its sign bit inverted. Mask
       and prior are random by byte, by word or by pair, or all set.

The test fails on any mismatch, when an opcode and width of an instance saw other than 400 edge
vectors or fewer than 200 random ones, and when the instances are not done within 1,000 cycles
of the planned vector count. It prints the check counts of every opcode and width of each
instance and the first eight mismatches of each instance.

Each of these faults, planted in a copy of ``al1_amo_alu``, made the test fail at seed 1. All but
the last two were planted in a copy written as one datapath per pair, with the adder's carry cut
at bit 32 for 32-bit operations and minimum and maximum taken from per-half compares, which
passes the test. Errors are the failing vectors of the three instances together.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Fault
     - Errors
   * - the carry of a 32-bit add enters the high word
     - 1,372
   * - a 64-bit add drops the carry at bit 32
     - 1,414
   * - the signed compare of the high half is unsigned
     - 6,962
   * - the signed compare of the low half is unsigned
     - 3,448
   * - a 64-bit compare ignores the low half when the high halves are equal
     - 2,283
   * - a 64-bit signed compare orders the low halves as signed
     - 1,370
   * - minimum and maximum are swapped at 64 bits
     - 8,753
   * - a 32-bit compare of the low word takes the result of the high word
     - 6,569
   * - the high four bytes of a pair take the prior bits of the low four
     - 4,607
   * - high halves that differ only in the sign bit count as equal
     - 1,225
   * - a 32-bit signed compare is unsigned (per-width design)
     - 3,975
   * - signed maximum returns the minimum (per-width design)
     - 4,402

Status
------

The coverage of the present design, measured by ``make coverage`` on a full ``make test``, is given
in the sign-off reference.
