Design review
=============

The microarchitecture was reviewed before design work by reviewers who had only the requirements
and the plan. They worked concrete cases through it and reported only faults they could show with
a failing case. A second review of the plan added the findings SR-1 to SR-5, and a review of the
running block added RR-1 to RR-12. A review of the changes that cut paths between units (the
acquire epoch read at T, the in-place result leaving the data banks at W and the drain request
formed from registers) added RR-13 and RR-14, and faults that tests found added RR-15 and RR-16.
The table keeps each finding, its severity, the fix now in the design and the test that covers it. A test named here fails without its fix unless the row says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A load miss leaves an MSHR open on line L. A write to L (store, reduction or workgroup
       atomic) is applied. The fill, read before the write, then installs the old data, and later
       loads hit it.
     - serious
     - Every write-type operation that meets an open MSHR of its line closes it at C. The fill
       still serves its older waiters but installs nothing.
     - ``dr1_store_fill`` (stores), ``atomic_dr1_fill`` (reduction and workgroup atomic)
   * - DR-2
     - Tag lookups at T are one operation stale. Two stores in a row open two entries, two misses
       allocate two MSHRs, a load right behind an acquire hits a line fetched before it, and a
       load merges into an MSHR freed that cycle by an error fill.
     - serious
     - One-deep commit record at C in every unit, and the acquire epoch read at C.
     - ``dr2_pairs`` (every ordered pair of load, store, acquire and fill, acquire then load,
       two stores in one message, error fill with a merge behind it)
   * - DR-3
     - A workgroup release flips the phase, so a later device release waits only on the new phase
       and completes while an earlier store is still unacknowledged.
     - serious
     - Workgroup releases behave as device releases (see SR-1), so both wait for their own older
       writes and a release behind a pending one is deferred.
     - ``dr3_release``
   * - DR-4
     - A workgroup atomic hit joins a write-combining entry, a release pushes the entry at once,
       and the link reads it before the ALU result is written.
     - serious
     - Data-pending bit on buffer entries from C until the result is written (E in the combining
       buffer, W for a write-combining entry). No send while it is set.
     - ``atomic_dr4_release`` on both builds with an idle link, ``atomic_random``
   * - DR-5
     - A system release sends its message while its wave's writes still wait in the buffer. A
       system acquire that waited for its acknowledgement broke the four-cycle acquire latency.
     - serious
     - A system release drains its old phase before it sends its message. A system acquire
       completes at C and posts its message.
     - ``dr5_sys_release`` (the reference model checks that the system-release message reaches
       the L2 after the acknowledgements of every earlier write of its wave), ``sys_release_order``,
       ``acquire_latency`` for system acquires
   * - DR-6
     - Keeping one entry per line, open or closed, forces a stall after A when an operation meets
       a closed entry whose data is still being sent.
     - moderate
     - At most one unpushed entry per line. Pushed entries leave the lookup.
     - ``atomic_hot_release`` (hot counter with releases interleaved), ``atomic_store_reduce``
       (store and reduction to one line back to back), ``random_mix``
   * - DR-7
     - A deferred release waits on a phase that holds a combining entry opened after it, and
       nothing closes that entry.
     - moderate
     - The deferred release's phase flip is an internal pipeline operation that closes every entry
       holding the wave.
     - ``dr7_release_pair`` (maximum timeouts, a store behind the deferred release, watchdog
       bound)
   * - DR-8
     - A store updates resident line L and the L2 acknowledges it with an error. Another wave hits
       L and reads a value the L2 never held.
     - moderate
     - An error acknowledgement invalidates the line through an internal operation.
     - ``link_ack_error`` (directed and under random traffic)
   * - DR-9
     - Beats with unknown tags or beyond the credits are dropped without their credit, and a line
       that lost a beat never completes.
     - moderate
     - A line that lost a beat completes with the error flag. Credits follow SR-5.
     - ``link_unknown_tag`` and the unit test ``tb_al1_rsp_buf`` (unknown tags, over-credit
       beats, credit balance) and the top-level ``overcredit`` test, see RR-6.
   * - DR-10
     - An acquire or release with an illegal scope only sets the error status and never completes.
     - moderate
     - It completes at C with the error flag and changes nothing.
     - ``dr10_illegal``, ``regs_illegal``, ``atomic_illegal``
   * - DR-11
     - At narrow epochs the urgent sweeper takes slots ahead of acquires, so acquire latency grows
       with the number of sets.
     - serious
     - The sweeper keeps one advance in reserve and, when behind, goes ahead of loads and stores
       only.
     - ``dr11_acquire_miss`` on both builds and on a 64 KB 2-way build at 4-bit epochs, with
       acquire latency checked on every acquire and the epoch window asserted in the RTL
   * - DR-12
     - Thirty-two waves release together and one completion port delays an acquire by about 29
       cycles.
     - moderate
     - Separate acquire and release lanes.
     - ``dr12_release_burst``
   * - DR-13
     - Combining data in a RAM needs two reads and a write per cycle, and an accumulate at C leaves
       no time for a 64-bit add.
     - moderate
     - Per-entry registers, accumulate at E with a bypass.
     - ``atomic_dr13_drain`` (one merge per cycle while an entry drains), and the combining
       accumulate path in ``make synth``
   * - SR-1
     - A leader wave performs a device acquire and a workgroup release, and a second wave performs
       a workgroup acquire and hits a stale line. In the other direction a workgroup release leaves
       a store in the buffer that a remote unit then misses.
     - serious
     - Workgroup acquires and releases behave as device-scope ones.
     - ``leader_wave`` (fails when a workgroup acquire leaves the epoch alone)
   * - SR-2
     - A load right behind a reduction to the same line cannot push the data-pending combining
       entry, so its read overtakes the reduction.
     - serious
     - C pushes the entry's descriptor while its data is pending. The link reads the data when it
       sends, after the bit has cleared.
     - ``atomic_load_pending`` (a load to a word with a pending combined reduction, from the
       same wave and another wave)
   * - SR-3
     - With a synchronous tag RAM, a tag write at C and a read at A in the same cycle leave the
       lookup stale by two operations, so a load of an evicted line hits the new line.
     - serious
     - The tag and epoch RAM wrapper returns data written in the same cycle (write-first bypass).
     - ``evict_race_timed`` (fails without the bypass), ``evict_race``
   * - SR-4
     - Deferred releases of one wave that complete together lose a completion, and a device
       release behind a system release completes first and is taken for it.
     - serious
     - A bounded per-wave release queue completes releases in request order. A release is held at
       the front side while its wave's queue is full.
     - ``sys_release_order``
   * - SR-5
     - A beat beyond the granted credits is dropped but its credit is returned, so the L2 keeps an
       extra credit and every later burst overflows.
     - moderate
     - No credit is returned for a beat beyond the granted credits.
     - ``tb_al1_rsp_buf`` (unit test) and the top-level ``overcredit`` test, see RR-6.
   * - RR-1
     - The L2 sends beat 0 of a read and then an acknowledgement or another response's beat before
       the next beat. The beat was dropped as an unknown tag, the partial response never
       completed, and every load waiting on its line hung with its buffer line and credits held.
     - moderate
     - The partial response is cut off. It completes at once as an error fill, its credits are
       returned as its space is freed, ``ERR_LINK_BEAT`` is recorded with its line, and the new
       beat is handled as if nothing were being assembled.
     - ``tb_al1_rsp_buf`` cut-off cases (checked to fail with the cut-off removed from a copy).
       ``link_beat_break`` on both builds, see RR-8.
   * - RR-2
     - Every write is acknowledged with an error while stage A is busy. A write tag was freed at
       its acknowledgement and reused before its invalidate entered the pipe, so more invalidates
       than write tags could queue, and a lost invalidate leaves bytes in a resident line that the
       L2 never took.
     - moderate
     - A write tag acknowledged with an error is held until its invalidate is admitted at A, so
       the invalidate queue never holds more entries than there are write tags. Invalidates go
       ahead of system releases among the store path's operations, to avoid a wait on a held tag.
       Since stage A admits each invalidate in the cycle after its push (RR-12), the queue holds
       two entries, enough for an acknowledgement on each of two consecutive cycles.
     - ``link_ack_storm`` (more error acknowledgements than write tags in flight), assertions
       ``InvalOverflow`` and ``InvalNextCycle``, formal proof ``tag_holder``. Not run on the
       design without the fix. A copy with a one-entry queue fails ``link_ack_storm`` on
       ``InvalOverflow``.
   * - RR-3
     - A remote unit adds to word X while a combining entry holds a local add and a returning
       atomic to X waits behind it. The reference model computed atomics when they were accepted,
       so it could not accept any order at the L2, and lost or doubled lane operations were not
       checked.
     - moderate
     - The atomic unit reference states the allowed outcomes. The reference model replays pending
       atomics in the order the L2 applies them and counts every lane operation.
     - ``atomic_hot_counter_remote``, ``atomic_random_remote``
   * - RR-4
     - A returning atomic gets a data error, or a reduction or written-through workgroup atomic is
       acknowledged with an error, or the block is reset with combining entries open, pushed and
       being sent and returning atomics outstanding. None of these cases was tested.
     - moderate
     - None needed in the design. Tests added.
     - ``atomic_reset``, ``atomic_ack_error``, ``atomic_ret_error`` (the reference model times the
       data error of a returning atomic from the last beat of its response)
   * - RR-5
     - At 4-bit epochs with the most sets, a sweeper that falls behind would let a line age past
       half the counter range, after which it compares as young and a load hits stale data. No
       check covered the epochs of resident lines.
     - serious
     - None needed in the design (the urgent sweeper holds loads). Added the assertion
       ``LineEpochInWindow`` at C, a testbench monitor of the counter, every wave epoch, every open
       MSHR and every line read at C, and the formal proofs ``epoch_window`` and
       ``epoch_window_line``.
     - ``epoch_window`` on the large, small and ``wide_e4`` builds, and ``epoch_age``, whose loads
       of lines at wrapped ages the reference model checks against a line age counted at the
       ports. Not run on a copy with the sweeper disabled.
   * - RR-6
     - The top-level over-credit test could not create its condition, because the L2 model never
       sent beyond the credits it was granted.
     - low
     - The L2 model can be given credits it was never granted, and the test holds the fill drain
       back until a beat really arrives with no buffer space.
     - ``overcredit`` on both builds
   * - RR-7
     - A release of wave W waits for the acknowledgement of an older write while a write of W's
       newer phase is acknowledged with an error. The write tracking kept one error bit per wave
       and phase, and a release reported only the bit of its own old phase. The older release,
       the first to complete after the error, did not report it, and the bit stayed set after a
       release had reported it, so a later release could report the same error again.
     - moderate
     - One error bit per wave, set by every error acknowledgement of a write the wave took part
       in and cleared when a legal release completion that reports it is loaded into the release
       lane register. The interface specification (Errors) gives the cycles after the
       acknowledgement from which a release must report it, and the reference model expects
       exactly one report.
     - ``link_release_error`` (an older release, with and without a deferred one behind it,
       completes after a newer write failed), ``link_ack_error``, ``link_ack_storm``,
       ``atomic_ack_error``. On a copy with the per-phase bits, on the small build,
       ``link_release_error`` failed at seeds 1 to 5, ``link_ack_error`` at seeds 2 to 5,
       ``link_ack_storm`` at seeds 1 to 5 and ``atomic_ack_error`` at seed 1. ``link_ack_error``
       passed there at seed 1.
   * - RR-8
     - The load that follows a cut-off response was sent, and the test then waited for the
       wave's loads in the reference model. The model queues a load only when the front side
       accepts it, so the wait ended before the load was accepted, and the check of a new L2 read
       failed although the load went on to miss and read the L2.
     - low
     - None needed in the design, which installs nothing on an error fill. The test waits for
       every load it sends to be accepted before it waits for the responses.
     - ``link_beat_break`` on both builds
   * - RR-9
     - A response that took a beat beyond the credits kept its line, which then held fewer credits
       than beats. The L2 could later send beat 0 of another response within its credits while
       every line was taken, and that response completed with the error flag although it lost no
       beat.
     - moderate
     - A response gives up its line at its first beat beyond the credits and returns the credits
       of its earlier beats. Every line that completes holds the credits of all its beats, so a
       beat 0 within the credits always finds a free line (assertion ``CreditedStartHasLine``).
     - ``tb_al1_rsp_buf`` (beats beyond the credits at a response start and, in random traffic,
       inside a response) and ``overcredit`` on both builds.
   * - RR-10
     - The response buffer kept one extra line without data for cut-off responses. A second
       cut-off while the fill of the first still waited for stage A kept its own line. A response
       that then started while every line was taken completed with the error flag, or was dropped
       when the extra line was taken too, and its loads never returned.
     - serious
     - A cut-off response frees its line and returns its credits at once. Every response without a
       line is kept as one bit per read or write tag and offered to stage A as an error fill
       without data, so any number of them can wait and every response that starts completes.
     - ``tb_al1_rsp_buf`` cut-off case 10 (run alone on a copy with the former buffer, it fails
       when the dropped response reports ``ERR_LINK_CREDIT``) and random cut-offs in a row.
       ``link_beat_break_double`` (a chain of cut-offs in consecutive cycles under stores to
       resident lines) passes on both builds.
   * - RR-11
     - With ``CTRL.SWEEP_PACE`` at 1 the sweeper visited a set every second idle cycle. The pace
       request was cleared in the cycle of its visit even when a new pace tick fell in that
       cycle, so the tick was lost.
     - low
     - A pace tick sets the request ahead of the visit that clears it, so pace 1 gives a visit
       in every idle cycle.
     - ``release_sweep_pace`` (paces 1, 4, 37 and 255, each visit counted against the pace)
   * - RR-12
     - Every write is acknowledged with an error while completed fills wait at stage A. Fills
       went ahead of invalidates, so an invalidate waited behind every fill that was ready, and its
       delay after the acknowledgement had no fixed bound. Loads were held meanwhile, because the
       urgent store-path operations go ahead of the front side, so no load was found that read the
       failed bytes past the bound of the interface specification.
     - low
     - An invalidate goes ahead of fills at A and is admitted four cycles after its acknowledgement
       beat, or five behind the acknowledgement of a cut-off atomic (assertions
       ``InvalNextCycle`` and ``InvalNeverWaits``, formal proof ``tag_holder``). The interface
       bound on loads after a failed write is 5 cycles.
     - ``link_ack_storm`` (failed stores to resident lines while the fills of earlier misses
       arrive, with loads of the line in every cycle, and counts of the loads accepted 5 to 15
       cycles after the acknowledgement and of the cycles in which an invalidate met a fill at A).
       On a copy with fills ahead of invalidates, on the large build at seed 1, every load of the
       test read what the five-cycle bound allows and only the two assertions failed. On a copy in
       which an invalidate waits behind the front side, the test failed on loads that returned
       failed bytes.
   * - RR-13
     - The acquire epoch is read at T and carried to C with a forward for an acquire or clamp of
       the same wave at C. The pipeline model ran the forward only at 2-bit epochs, where every
       advance clamps every wave to the current epoch, so a model without the acquire forward
       gave the same hits and could not fail.
     - low
     - ``make model`` also runs the epoch mix at 3-bit epochs (pipeline-epochs-wide). The RTL
       compares the carried epoch with a read at C in every test (``CarriedWaveEpoch``), and the
       proof ``epoch_window`` proves the same equality.
     - pipeline-epochs-wide, and the fault run mutant-no-acquire-forward at 3-bit epochs, which
       finds a stale hit. ``corner_epoch_forward`` places both forwards on both builds, and also an
       illegal acquire of the wave and an acquire of another wave right ahead of a load.
   * - RR-14
     - The in-place result is written into the write-combining entry at W. The plan named only
       stores in the bank schedule, the same-line hold and the reservations at A, so a store to
       the same line, or a second workgroup atomic, admitted in the next cycle would read the
       line before the result was written, and a store of another line could meet the result at
       the entry data's one write port.
     - moderate
     - Plan text only. Stage A already books a store's bank read and write slots and the
       same-line hold for every workgroup atomic and reserves a write-combining entry for it.
       The microarchitecture reference now says so.
     - ``wc_inplace`` (a second workgroup atomic and a store right behind an in-place atomic),
       assertion ``StoreMeetsAmoResult``. Not run on a design without the booking.
   * - RR-15
     - The response buffer classifies a beat in the cycle after it arrives, against tag state that
       already holds the request sent in that cycle. An L2 sends a beat with a write tag that
       neither side holds, and the L1 sends its next request with that tag in the following
       cycle. The beat is taken as that request's acknowledgement or as beat 0 of its atomic
       response, so a release can complete before its write is performed, an atomic that the L2
       performs is reported failed, and the tag is reused while the L2 still holds the request.
     - serious
     - A beat whose tag is that of the request on the request channel in the cycle of its
       classification is handled as one whose tag is not outstanding (assertion
       ``TakenTagSentBefore``). The interface specification states the cycle from which a tag is
       outstanding.
     - ``link_unknown_tag_next`` (unknown-tag beats with the lowest free write tag, counting those
       that come in the cycle before a request with their tag) and ``amoerr_mixed`` at seed 2 on
       the large build, where a cut with an unknown tag came in the cycle before a returning
       atomic with that tag. ``amoerr_mixed`` fails there without the fix.
       ``link_unknown_tag_next`` fails on a copy without the fix (small build, seed 1), on
       ``TakenTagSentBefore``.
   * - RR-16
     - Wave 0 loads line X, whose word 0 holds V in the L2, and the fill installs it. Wave 1
       stores 0x11111111 to word 0, which updates the resident copy, and releases at device
       scope, so the write leaves as ``LINK_WRITE``. Wave 0 then sends a workgroup-scope
       returning add of 1 to word 0, which finds X resident and fresh and runs in place. The L2
       acknowledges the write with the error flag 60 cycles after its request. The atomic
       returns 0x11111111 and its write-through leaves 0x11111112 in the L2, where the memory
       model requires V and V + 1. Any atomic from 55 cycles before the acknowledgement to 3
       cycles after it fails the same way, because the resident copy holds the bytes of stores
       and in-place results whose writes the L2 has not acknowledged.
     - serious
     - Each way has a written bit beside its valid bit. A store hit or an in-place atomic sets it
       at C, an install clears it, and the commit record corrects it like the valid bits. A
       workgroup atomic runs in place only on a copy that is resident, fresh and not written, and
       otherwise goes to the L2 behind the write-combining entry of its line and drops the copy
       (assertions ``InPlaceNotWritten`` and ``ThroughOnUnpushedEntry``, proof ``tag_holder``).
     - ``write_inplace_error`` on both builds, ``write_error_remote_wg``, and ``atomic_written``
       (a workgroup atomic 0 to 5 cycles behind a store or in-place atomic of its line, with that
       write refused in half the rounds). Without the fix ``write_error_remote_wg`` fails on the
       large build at seed 1 on a returning atomic's old value, and ``atomic_written`` fails in its
       first round, where the atomic runs in place.
