Alluvium-L1 interface specification
===================================

Alluvium-L1 is the vector L1 data cache of one GPU compute unit. It takes one coalesced
line-granular request per cycle from the address coalescer, returns load data in order per wave,
signals acquire and release completion on two lanes, and talks to the L2 slices over a credit-based
link. The cache is write-through and no-write-allocate and is never snooped. Coherence rests on the
scoped memory model described below.

This specification covers everything seen at the ports and registers. The register map and fields
are given in the register reference.

Builds and parameters
---------------------

The block is built in two configurations. The parameter package of each build sets the defaults of
``al1_top``. Epoch width, ways, MSHRs and wave slots can be overridden for tests.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Swept range
   * - ``CacheBytes``
     - 65536
     - 16384
     -
   * - ``Ways``
     - 8
     - 4
     - 2 to 16
   * - Sets
     - 64
     - 32
     -
   * - ``Banks`` (32-byte slices)
     - 4, one line per cycle
     - 2, a line takes two cycles
     -
   * - ``Mshrs``
     - 64
     - 16
     - 4 to 64
   * - ``Waves``
     - 32
     - 8
     - 2 to 64
   * - ``EpochW``
     - 12
     - 6
     - 4 to 16
   * - ``CmbEntries``
     - 16
     - 4
     -
   * - ``WcEntries``
     - 8
     - 4
     -
   * - ``LinkBytes``
     - 64
     - 32
     -
   * - LinkBeats (beats per line)
     - 2
     - 4
     -
   * - ``RspLines`` (response buffer)
     - 6
     - 4
     -
   * - ``WriteTags``
     - 64
     - 32
     -
   * - ``ReqCredits`` and ``WdCredits``
     - 8 and 8
     - 8 and 8
     -

Lines are 128 bytes. A line address is the 48-bit physical address without its low seven bits.

Clock and reset
---------------

One clock, ``clk_i``, serves the cache and the link. ``rst_ni`` is an active-low asynchronous reset
of the whole block, and the L2 partner must be reset together with it. It may be asserted at any
time. It must be released synchronously to ``clk_i`` like the other inputs, by a reset synchronizer
in the system, because it also drives logic such as ``apb_pready_o``. Its release is timed with the
same input budget as every other port. The low time has no minimum, and a pulse that falls and rises
between two rising edges also resets the whole block. While ``rst_ni`` is low no port accepts a
transfer: ``req_ready_o`` is low, no valid output is asserted and no credit is returned.

A reset discards every operation in flight. Afterwards the cache is empty, the epoch counter and
every wave's acquire epoch are zero, no release is pending, the L1 holds ``ReqCredits`` request
credits and ``WdCredits`` write-data credits, and the L2 holds ``RspLines * LinkBeats`` response
credits. The contents of every RAM are don't-care after reset. The first cycle after reset can
accept a request.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``req_valid_i``, ``req_ready_o``
     - in, out
     - logic
     - front-side handshake
   * - ``req_i``
     - in
     - ``req_t``
     - request (line, mask, data, wave, op, scope, amo, amo_wide, amo_return)
   * - ``rsp_valid_o``, ``rsp_ready_i``
     - out, in
     - logic
     - response handshake
   * - ``rsp_o``
     - out
     - ``rsp_t``
     - wave, data (128 bytes), lanes (32 bits), error
   * - ``acq_cpl_valid_o``, ``acq_cpl_ready_i``, ``acq_cpl_o``
     - out, in, out
     - ``cpl_t``
     - acquire completion lane (wave, error)
   * - ``rel_cpl_valid_o``, ``rel_cpl_ready_i``, ``rel_cpl_o``
     - out, in, out
     - ``cpl_t``
     - release completion lane (wave, error)
   * - ``link_req_valid_o``, ``link_req_o``, ``link_req_credit_i``
     - out, out, in
     - ``link_req_t``
     - link request channel
   * - ``link_wd_valid_o``, ``link_wd_data_o``, ``link_wd_mask_o``, ``link_wd_last_o``,
       ``link_wd_credit_i``
     - out, out, out, out, in
     - LinkBytes wide
     - link write-data channel
   * - ``link_rsp_valid_i``, ``link_rsp_i``, ``link_rsp_data_i``, ``link_rsp_credit_o``
     - in, in, in, out
     - ``link_rsp_t``
     - link response channel
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``, ``apb_paddr_i`` (12 bits),
       ``apb_pwdata_i``, ``apb_prdata_o``, ``apb_pready_o``, ``apb_pslverr_o``
     - APB
     - 32-bit data
     - register port
   * - ``irq_o``
     - out
     - logic
     - interrupt, level

Every valid/ready pair transfers in a cycle in which both are high. A valid output holds its value
until it is accepted.

Front side
----------

A request names one line. Its fields are:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``line``
     - 41
     - line address
   * - ``mask``
     - 128
     - byte enables; byte *b* of the line is ``data[8b+7:8b]``
   * - ``data``
     - 1024
     - store data or atomic operands
   * - ``wave``
     - 6
     - wave slot, below ``Waves``
   * - ``op``
     - 3
     - ``OP_LOAD``, ``OP_STORE``, ``OP_ATOMIC``, ``OP_ACQUIRE``, ``OP_RELEASE``
   * - ``scope``
     - 2
     - ``SCOPE_WG``, ``SCOPE_DEV``, ``SCOPE_SYS``
   * - ``amo``
     - 4
     - atomic opcode: add, smin, smax, umin, umax, and, or, xor
   * - ``amo_wide``
     - 1
     - 64-bit atomic
   * - ``amo_return``
     - 1
     - returning atomic

The block accepts at most one request per cycle. ``req_ready_o`` is computed at the first pipeline
stage from the needs of the request that is offered, so it may depend on ``req_valid_i`` and
``req_i``. A valid request is always accepted eventually. The coalescer may change or withdraw a
request that has not been accepted.

Lane *k* of a request is the 32-bit word *k* of the line. A lane is requested when any of its four
byte-enable bits is set.

Operations
----------

Load
   Reads the requested bytes. The response carries every requested lane. Loads of one wave return
   in request order, and loads of different waves return in any order.

Store
   Writes the enabled bytes. A store has no response. A release of the same wave is its fence.
   A store with an empty mask is legal and is handled as any other store. It joins or opens a
   write-combining entry, the next release of its wave waits for that entry's write, and a
   failure of that write is reported to its wave.

Acquire
   Makes data that other agents released visible to the wave. Workgroup, device and system scope
   behave alike at the L1, and a system-scope acquire also sends a system-acquire message to the
   L2. The completion does not wait for that message. An acquire completes on the acquire lane at
   most four cycles after its front-side handshake, not counting cycles in which the acquire lane
   holds a completion that is not accepted.

Release
   Completes on the release lane once every store of the wave that was accepted before the
   release has been acknowledged by the L2. Workgroup, device and system scope behave alike at the
   L1, except that a system-scope release then sends a system-release message and completes on its
   acknowledgement. Releases of one wave complete in request order. A wave may have four releases
   outstanding, and a fifth is held at the front side until the first completes.

Atomic
   Applies ``amo`` to every enabled lane: a word for a 32-bit atomic, an aligned 8-byte pair
   for a 64-bit one (``amo_wide``). The operand of a lane is its bytes of ``data``. A returning
   atomic (``amo_return``) returns the lane's old values on the response port, in order with the
   wave's loads, with the lanes of its request. A no-return atomic completes silently, and a
   release of the wave is its fence exactly as for a store. A workgroup-scope atomic on a line
   that is resident, fresh for its wave and not written by a store or an in-place atomic since
   its fill is performed in the L1 and written through. Every other
   atomic is performed by the L2, and no-return ones to one line may be combined into one
   reduction message. The atomic unit's reference gives the paths in detail.

   A returning atomic that the L2 answers with the error flag was not performed. It still
   returns in its place in the wave's order, with the error flag, zero data and the lanes of its
   request. The L1 never computes the result of an atomic that the L2 performs, so no load ever
   returns the result of a failed one.

Workgroup scope is treated as device scope for acquires and releases because synchronization
inside a workgroup can pass through another wave. A leader wave that performs a device acquire and
then a workgroup barrier must make the data visible to the waves behind the barrier, and every
release must wait for the writes of its own wave whatever its scope.

Memory model
------------

Every wave slot holds the epoch of its last acquire. Each cached line holds the epoch at which its
miss was issued. A load hits only if the line's epoch is not older than the wave's acquire epoch.
The following rules hold at the ports and are what the reference model checks.

* A load word returns a value that is not older than the value the L2 held when the front side
  accepted the wave's last legal acquire (or at reset), and not newer than the newest value that
  exists when the response is sent.
* Stores accepted by the L1 are visible to every wave of the L1 that issues a load after them. A
  wave always sees its own earlier stores.
* A system-scope load always reads the L2. Its miss counts as a miss tagged with the current
  epoch, so the next acquire advances the epoch.
* No release completes before every store and atomic of its wave that was accepted before the
  release has been performed by the L2.
* Every store and every lane operation of an atomic is performed exactly once, except one that
  the L2 acknowledged or answered with the error flag, which is performed zero times. Later
  atomics to its words are applied to the value from before it, and their old values exclude it.

Requests that meet
------------------

Requests to one line are ordered by the order in which the front side accepts them, and by the
order in which the L2 performs the L1's link messages. The cases below give the outcome.

.. list-table::
   :header-rows: 1

   * - First, then second (same line)
     - Outcome
   * - store, then load from any wave
     - The load returns the store's bytes.
   * - load, then store
     - The load returns the value from before the store.
   * - store, then store
     - The L2 ends with the second store's bytes where both wrote. Stores accepted close together
       are merged into one write message while the write-combining entry is open.
   * - acquire, then load of the same wave
     - The load is checked against the new acquire epoch. A line fetched before the acquire misses
       when the acquire advanced the epoch.
   * - acquire of one wave, then load of another wave
     - The load is checked against its own wave's acquire epoch. An acquire that advances the epoch
       can move that epoch forward only by the clamp, which adds misses of lines at the retire
       age and never a hit.
   * - illegal acquire, then load of the same wave
     - The acquire completes with the error flag and leaves the wave's acquire epoch as it was, so
       a fresh line the wave hit before still hits.
   * - load miss in flight, then store
     - The store is applied to the L2 after the read. The first load returns the older value and the
       fetched line is not installed, so later loads see the store.
   * - load miss in flight, then acquire and load
     - The second load does not merge into the older miss when that miss was issued in an older
       epoch than the wave's new acquire epoch. It issues its own read.
   * - store, then release of the same wave
     - The release completes after the L2 acknowledged the store.
   * - reduction, then load (any wave)
     - The load returns a value that includes the reduction. A combined reduction to the line is
       sent to the L2 ahead of the load's read.
   * - atomic to a line whose fill is in flight
     - The fill is not installed, so later loads read a value that includes the atomic.
   * - two no-return atomics with the same opcode and width
     - They may be combined into one reduction message. The L2 applies each lane operation
       exactly once.
   * - two releases of one wave
     - Each gets its own completion, in request order.
   * - returning atomic that the L2 answers with the error flag, then load or atomic of any wave
     - The failed atomic returns the error flag and is not applied. The load returns the value
       from before it, and a later atomic is applied to that value and returns it as its old
       value.
   * - pending reduction or atomic, and a remote write or reduction to the same word
     - The order between them is free. The L2 applies each operation that it performs once and
       whole, and a returning atomic returns the value just before it in the L2's order. A
       workgroup atomic performed in place acts toward remote units as a store of its result, so
       a remote write or reduction applied between the line's fill and that store is overwritten
       on the atomic's words. The cases are listed under "Remote operations on the same word" in
       the atomic unit reference.

Requests of different waves to different lines are independent, except that they share the
pipeline, the MSHRs and the link queues. The order in which different waves' responses and
completions leave is free.

Response port
-------------

A response carries the wave, the line's data, the lane mask of the request and an error flag. Word
*k* of the data is the line's word *k* when lane *k* is set and zero otherwise. An error response
carries zero data.

Completion lanes
----------------

The acquire lane and the release lane are independent, so a burst of release completions never
delays an acquire. Each completion carries the wave and an error flag. Release completions of
different waves that are ready together are sent round-robin. A release completes with the error
flag when it is illegal, when its system-release message was acknowledged with the error flag, or
when it reports a failed write (see Errors).

L2 link
-------

The link has a request channel, a write-data channel and a response channel. Each is
credit-based, and the link shares the cache's clock. A credit returned in a cycle can be spent from
the next cycle on.

Request channel
~~~~~~~~~~~~~~~

The L1 sends a request only while it holds a request credit and spends one per request. The L2
returns one credit in every cycle in which ``link_req_credit_i`` is high. A request
(``link_req_t``) has these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``kind``
     - 3
     - request kind, one of those in the table below
   * - ``tag``
     - 7
     - link tag
   * - ``line``
     - 41
     - line address
   * - ``amo``
     - 4
     - opcode of a ``LINK_REDUCE`` or ``LINK_ATOMIC``, unused by other kinds
   * - ``amo_wide``
     - 1
     - 64-bit operation of a ``LINK_REDUCE`` or ``LINK_ATOMIC``, unused by other kinds

.. list-table::
   :header-rows: 1

   * - Kind
     - Tag pool
     - Write data
     - Response
   * - ``LINK_READ``
     - read (MSHR index)
     - none
     - data, one line
   * - ``LINK_WRITE``
     - write
     - one line
     - acknowledgement
   * - ``LINK_REDUCE``
     - write
     - one line of operands
     - acknowledgement
   * - ``LINK_ATOMIC``
     - write
     - one line of operands
     - data, one line of old values
   * - ``LINK_SYS_ACQ``
     - write
     - none
     - acknowledgement
   * - ``LINK_SYS_REL``
     - write
     - none
     - acknowledgement

The tag is 7 bits wide in both builds. A read's tag is its MSHR index with bit 6 clear. Every other
kind takes a write tag from a pool of ``WriteTags``, and a write tag is its index in the pool with
bit 6 set. A tag is not reused before its response has completed. A write, reduction or atomic whose
response carries the error flag also keeps its tag until the invalidate of its line has entered the
pipeline (see Errors), so the request channel can pause while every write tag is held this way. A
response carries the error flag when it is an acknowledgement with the flag, an atomic data response
with the flag on any beat, or a response cut off by a non-continuing beat.

Write-data channel
~~~~~~~~~~~~~~~~~~

Each write-type request is followed on the write-data channel by exactly LinkBeats beats, in
request order. Beat *k* carries line bytes ``k*LinkBytes`` to ``(k+1)*LinkBytes - 1`` with their
byte enables, and ``link_wd_last_o`` marks the last beat. A beat may have no enabled byte. Each
beat spends a write-data credit, and the L2 returns one in every cycle in which
``link_wd_credit_i`` is high.

Response channel
~~~~~~~~~~~~~~~~

The L2 sends a beat only while it holds a response credit, and every beat spends one. A beat
(``link_rsp_t``) has the fields below. Beat *k* of a data response carries line bytes
``k*LinkBytes`` to ``(k+1)*LinkBytes - 1`` on ``link_rsp_data_i`` in the same cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``tag``
     - 7
     - tag of the request that is answered
   * - ``kind``
     - 1
     - ``LINK_RSP_DATA`` or ``LINK_RSP_ACK``
   * - ``error``
     - 1
     - error flag
   * - ``beat``
     - 2
     - beat index of a data response, zero for an acknowledgement

A data response is LinkBeats beats with ``beat`` counting from zero, and no beat of another
response comes between them, although cycles without a beat may. An acknowledgement is one beat
with ``beat`` zero. Responses for different tags come in any order.

The L1 raises ``link_rsp_credit_o`` for one cycle per credit it returns. It returns the credit of
a data beat when the beat's buffer space is free again, and the credit of an acknowledgement at
once.

Duties of the L2
~~~~~~~~~~~~~~~~

The L2 must perform requests to one line in the order it receives them, and it must acknowledge a
write, reduction or atomic only after it has been applied. A write or reduction that it
acknowledges with the error flag, and an atomic that it answers with the error flag on any beat,
must leave its memory unchanged. It performs a system acquire before any later request from the
same L1. The testbench's L2 model implements these duties.

Faulty beats
~~~~~~~~~~~~

The L1 copes with an L2 that breaks the rules above, so that nothing waits forever and no credit
is lost. The terms below are used in the table.

* A beat is within the credits when the L2 held a credit as it sent the beat.
* An outstanding data tag is the tag of a read or of a returning atomic whose response has not yet
  completed or been cut off. An outstanding acknowledgement tag is the tag of any other
  write-pool request whose acknowledgement has not arrived.
* A tag becomes outstanding in the cycle in which its request is on the request channel. A beat in
  that cycle or later can answer the request, and a beat in an earlier cycle never does, even
  when the tag is the one that the next request will use.
* A data response is being assembled from its beat 0 until its last beat, or until it is cut off.
* A non-continuing beat is a beat within the credits that arrives while a data response is being
  assembled and is not the next beat of that response. It may have another tag, be an
  acknowledgement, or have the same tag with a beat index other than the next one.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Beat
     - Outcome
     - Cause and line recorded
   * - non-continuing beat
     - The response being assembled is cut off. It completes at once as a data response with the
       error flag, and its tag stops being outstanding. The beat itself is then handled in the same
       cycle as if nothing were being assembled. Beat 0 of an outstanding data tag starts a new
       response, an acknowledgement of an outstanding tag is taken as an acknowledgement, and
       any other beat follows the rows below.
     - ``ERR_LINK_BEAT``, line of the cut-off response
   * - data beat within the credits with a nonzero beat index while nothing is being assembled
     - dropped, credit returned at once
     - ``ERR_LINK_BEAT``, line of its tag if that is an outstanding data tag, otherwise 0
   * - beat 0 of a data response, or an acknowledgement, whose tag is not outstanding for its kind
     - dropped, credit returned at once
     - ``ERR_LINK_TAG``, line 0
   * - beat beyond the credits
     - No credit is returned. A data beat that continues the response being assembled, or beat 0
       of an outstanding data tag while nothing is being assembled, is taken without its data and
       that response completes with the error flag. An acknowledgement of an outstanding tag is
       taken as an acknowledgement with the error flag. Any other such beat is dropped. A beat
       beyond the credits never cuts off a response.
     - ``ERR_LINK_CREDIT``, line 0

A cut-off response is handled like any data response with the error flag. Every load and returning
atomic waiting for it gets the error flag, nothing is installed, and the MSHR of a read or the write
tag of an atomic is freed as for any error fill. Its buffer space is freed at once, and one credit
is returned for each of its beats that was received within the credits. Because the cut-off tag is
no longer outstanding, a beat with that tag that arrives from the cutting beat on, until the tag is
used by a new request, is dropped. Beat 0 reports ``ERR_LINK_TAG`` and any other beat
``ERR_LINK_BEAT`` with line 0. Responses that are not cut off carry on normally.

A data response that takes a beat beyond the credits gives up its buffer space at that beat. The
credits of its earlier beats are returned, and its later beats are taken without their data, with
their credits returned at once. A response whose beat 0 is beyond the credits holds no space from
the start. Every line in the buffer therefore holds the credits of all of its beats, and a data
response whose beat 0 is within the credits always finds a free line.

Every data response that starts completes exactly once, with its last beat or when it is cut off,
and every beat within the credits returns exactly one credit. A response without buffer space
(cut off, or with a beat beyond the credits) is passed on as an error fill without data. Any
number of these can wait for stage A at once, one per read or returning atomic at most, so cut-offs
in quick succession are handled like a single one.

Errors
------

An illegal request has no memory effect. A request is illegal when its operation is unknown
(``ERR_BAD_OP``), its scope is 3 (``ERR_BAD_SCOPE``), its wave slot is at or above ``Waves``
(``ERR_BAD_WAVE``), or it is an atomic with an opcode above 7 (``ERR_BAD_AMO``), a byte mask that is
not made of whole words (``ERR_AMO_MASK``) or, at 64 bits, of whole aligned 8-byte pairs
(``ERR_AMO_ALIGN``). A request with several of these causes reports only the first of them in the
order given. An illegal load or returning atomic returns in order with the error flag, zero data and
its lanes. An illegal acquire or release completes on its lane with the error flag and changes
nothing. Any other illegal request sets the sticky error status with its cause and line, and raises
``irq_o`` when the interrupt is enabled.

A data response with the error flag returns the error flag to every load waiting for the line and
installs nothing. An acknowledgement with the error flag means the write was not performed. The
L1 invalidates the line through an internal operation, so a load accepted up to four cycles after
the acknowledgement beat may still return the bytes of the failed write, and a load accepted five
or more cycles after it reads the L2.

A failed write is reported exactly once to every wave that had a store, reduction or atomic in it.
It is reported by the first legal release of that wave whose completion is offered on the release
lane six or more cycles after the acknowledgement beat. A completion offered five cycles after the
beat may report it first, and one offered earlier never does. A completion is offered in the first
cycle in which ``rel_cpl_valid_o`` is high with it. The reporting release may have been accepted
before the write, and a release accepted after the write reports it unless an earlier release of
the wave did. Failures reported together share one error flag. An illegal release never reports a
failed write. A returning atomic whose response carries the error flag counts as a write
acknowledged with the error flag at the last beat of that response, or at the beat that cut it
off.

A faulty response beat sets the sticky error status with ``ERR_LINK_TAG``, ``ERR_LINK_CREDIT`` or
``ERR_LINK_BEAT`` as given under Faulty beats, and raises ``irq_o`` when the interrupt is enabled.
A line that lost a beat, or was cut off, completes with the error flag to every waiting load and
is not installed, so a line that was not resident before misses on its next load and is read from
the L2 again.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Case
     - Target
   * - Streaming misses, L2 latency fixed at 120 cycles (large) or 60 cycles (small)
     - at least 80% of response-link bandwidth
   * - Hitting load stream over 20,000 requests
     - 0.95 line accesses per cycle (large), 0.47 (small)
   * - Acquire latency
     - at most 4 cycles at every size
