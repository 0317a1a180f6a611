Alluvium-L1 microarchitecture
=============================

Alluvium-L1 is built around one in-order main pipeline that every operation passes through once.
Front-side requests, fills, sweeper visits and the internal operations of the store path all enter
at stage A, and every piece of state that the memory model depends on (valid bits, tags, line
epochs, MSHRs, write-combining entries, wave epochs, release phases and the outbound queue) is
decided and updated at stage C. Operations that meet on one line or one resource are therefore
ordered by their position in the pipe. Every resource an operation may need is reserved when it
is admitted at A, so nothing stalls after admission. One clock and one active-low asynchronous
reset serve the whole block, the L2 link included.

The ports and registers are specified in the interface specification and the register
reference.

Block diagram
-------------

::

     front side     fills from the     store-path internal      sweeper
     (coalescer)    response buffer    ops (drain, flip,        (epoch
         |                |            invalidate, sys rel)     manager)
         v                v                    v                   v
   +------------------------------------------------------------------+
   | A  arbitrate, reserve, book bank slots, hold same-line ops       |
   | T  read tags, epochs, valid bits, PLRU, CAM MSHRs and WC         |
   | C  commit: hit, merge, allocate, install, close, push, epochs,   |
   |    phases, release queue                                         |
   +------+---------------+----------------+---------------+----------+
          |               |                |               |
          v               v                v               v
   +-------------+  +-----------+  +---------------+  +-----------+
   | D  E  W     |  | MSHRs     |  | store path,   |  | epoch     |
   | data banks  |  |           |  | WC buffer,    |  | manager   |
   |             |  |           |  | write track   |  |           |
   +------+------+  +-----+-----+  +---+-------+---+  +-----+-----+
          |               |            |       |            |
          |               |            |       v            v
          |               |            |  release lane  acquire lane
          v               v            v
   +-------------+  +--------------------------+
   | return path |  | outbound queue           |
   +------+------+  +------------+-------------+
          |                      v
          v         +--------------------------+  request, write data
    response port   | L2 link, tags, credits,  |======================> L2
                    | response buffer          |<======================
                    +------------+-------------+  responses
                                 |
                                 +--> fills to stage A

The register block sits beside the pipeline. It takes error events from stage C and the link,
counts pipeline events and drives the control fields and ``irq_o``.

Units and files
---------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``rtl/al1_top.sv``
     - Top level, unit wiring and the merge of counted events.
   * - ``rtl/al1_pkg.sv``
     - Shared types: request, response, link and pipeline structs, operation and cause enums.
   * - ``rtl/cfg/large/al1_cfg_pkg.sv``, ``rtl/cfg/small/al1_cfg_pkg.sv``
     - Build parameters. One of the two is compiled, chosen by the file list.
   * - ``rtl/al1_tag_pipe.sv``
     - Stages A, T and C: arbitration, reservations, bank schedule, same-line hold, hit and
       install decisions, commit record, data operation handed to D.
   * - ``rtl/al1_tag_array.sv``
     - Per-way tag and epoch RAMs, the valid bits and the written bits.
   * - ``rtl/al1_plru.sv``
     - Tree pseudo-LRU state and victim choice.
   * - ``rtl/al1_epoch_mgr.sv``
     - Epoch counter, wave acquire epochs, clamp, sweeper, acquire completion lane.
   * - ``rtl/al1_mshr.sv``
     - MSHR entries, line CAM, merge and close rules, read requests and system acquire messages.
   * - ``rtl/al1_data_banks.sv``
     - Stages D, E and W: bank slices, fill writes, store merge, return slot writes.
   * - ``rtl/al1_ret_path.sv``
     - Return entries and data slots, per-wave lists, response port.
   * - ``rtl/al1_store_path.sv``
     - Write-combining buffer, drain, arbitration of the internal operations.
   * - ``rtl/al1_wr_track.sv``
     - Release phases and outstanding counters, per-wave release queues, tracking table by
       write tag, invalidate queue, release completion lane.
   * - ``rtl/al1_link.sv``, ``rtl/al1_outq.sv``
     - Outbound request queue, request and write-data channels, write tags and credits.
   * - ``rtl/al1_rsp_buf.sv``
     - Response channel, line assembly, response credits, link error events.
   * - ``rtl/al1_regs.sv``
     - APB register block, error status, event counters, interrupt.
   * - ``rtl/al1_fifo.sv``
     - Flop FIFO used by several units.
   * - ``rtl/ram/al1_ram_1r1w.sv``, ``rtl/ram/al1_ram_sp.sv``
     - RAM wrappers, flops or ASAP7 macros.
   * - ``rtl/al1_assert.svh``
     - Assertion macros.
   * - ``rtl/al1_large.f``, ``rtl/al1_small.f``
     - File lists of the two builds.

Internal sizes that the interface does not show are set in the build packages.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
     - Use
   * - ``RetSlots``
     - 80
     - 32
     - return data slots (``Mshrs + 16``)
   * - ``RetEntries``
     - 96
     - 48
     - return queue entries (``Mshrs + 32``)
   * - ``OutqDepth``
     - 16
     - 16
     - outbound queue entries
   * - ``RspLines``
     - 6
     - 4
     - response buffer lines
   * - ``WriteTags``
     - 64
     - 32
     - write tag pool
   * - ``WcEntries``
     - 8
     - 4
     - write-combining entries

Main pipeline
-------------

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - A
     - Pick one candidate, reserve what it may need, book its data bank slots, start the tag and
       epoch RAM read of its set.
   * - T
     - Take the tag and epoch RAM outputs, read the set's valid bits and pseudo-LRU tree, compare
       tags, CAM the open MSHRs and the write-combining entries by line, read the wave's acquire
       epoch.
   * - C
     - Correct the T results with the commit record, read the wave's phase, then decide hit,
       merge, allocate, install, close and push, and write valid bits, tags,
       epochs, pseudo-LRU, MSHRs, buffer entries, wave epochs, phases and release queues.
   * - D
     - Data bank read for a hit or a store, or fill write from the response buffer. One cycle in
       the large build, two in the small build.
   * - E
     - Merge store bytes into the line read at D or compute the in-place atomic result, write the
       return data slot.
   * - W
     - Write the merged store line or the atomic result back to the bank, and pass the result from
       the W registers to the store path.

Admission
~~~~~~~~~

Stage A admits at most one operation per cycle, in this order of priority:

#. an invalidate after a failed write,
#. a fill, when it is the fill's turn or the front side cannot go,
#. another urgent store-path operation (system release, deferred phase flip, or a drain that is
   overdue),
#. an urgent sweeper visit, unless the front side offers an acquire or a release that can go,
#. the front side,
#. an ordinary drain,
#. an ordinary sweeper visit.

When a fill and a front-side request both wait they take turns, so the front side waits at most
one cycle behind fills. An urgent sweeper visit goes ahead of loads and stores only, because an
acquire must never wait for the sweeper.

An invalidate needs no reservation and nothing can block it, so it is admitted in the cycle after
its error acknowledgement reaches the invalidate queue, four cycles after the acknowledgement beat
arrives on the link, or five when the acknowledgement waits behind that of a cut-off atomic. The
link brings at most one acknowledgement per cycle, so the queue never holds an invalidate for more
than that one cycle, and a load accepted five or more cycles after the beat looks up the line after
its invalidate. Holding a load at A while an invalidate of its line is queued would also keep the
bound, but it puts a compare against every queued line into the path of ``req_ready_o``. Fills,
the sweeper and the other operations lose at most one slot per acknowledgement, and the sweeper
has no bound in cycles to keep, because its debt grows only with epoch advances.

A front-side request is admitted only when everything it may need is free. ``req_ready_o`` is
the front-side grant itself, so it depends on ``req_valid_i`` and ``req_i`` and is low during
reset.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Request
     - Reserved at A
   * - load
     - an MSHR (whether it hits is known only at C), a return entry and slot, two outbound queue
       places, bank read slots
   * - store
     - a write-combining entry, two outbound queue places, bank read and write slots
   * - workgroup atomic
     - a write-combining entry and a combining entry (whether it runs in place is known only at
       C), two outbound queue places, bank read and write slots, and a return entry and slot
       when it returns its old value
   * - device or system atomic
     - a combining entry, two outbound queue places, and a return entry, slot and bank read
       slots when it returns its old value
   * - acquire
     - a place in the acquire completion FIFO, and two outbound queue places at system scope
   * - release
     - a place in the wave's release queue
   * - illegal load, returning atomic
     - a return entry and slot, bank read slots

Drains and system releases reserve two outbound queue places as well. Each reservation is
returned at C, where the operation pushes at most two messages.

Bank schedule
~~~~~~~~~~~~~

The data banks have one single-port access per cycle. Stage A keeps a shift register of booked
bank cycles and admits an operation only if none of the cycles it needs is taken. Cycles are
counted from admission.

.. list-table::
   :header-rows: 1

   * - Access
     - Large build
     - Small build
   * - Read at D (loads, stores, workgroup atomics, returning atomics, error returns)
     - 3
     - 3 and 4
   * - Fill write at D
     - 3
     - 3 and 4
   * - Store or in-place result write at W
     - 5
     - 5 and 6

A store or workgroup atomic books both its read and its write, whether or not it will hit or
run in place. In the small build every load takes two bank cycles, so a hitting stream runs at one
line every two cycles.

Same-line hold
~~~~~~~~~~~~~~

A store to a resident line and an in-place atomic are a read at D and a write at W, because the
bank macros have no write mask. For ``LineBeats + 1`` cycles after a store or workgroup atomic is
admitted (two in the large build, three in the small one), A holds every load, store, workgroup
atomic or fill of the same line, so the next access to the line reads the bank after the write.
Stage C also tracks the set and way of every store or in-place write between its C and its last
W, and the victim choice never takes such a way.

Commit record
~~~~~~~~~~~~~

A lookup made at T is stale by exactly one operation, the one at C in the same cycle. Each unit
therefore keeps a one-deep record of its C-stage update and the next operation corrects its T
results with it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Recorded at C and applied to the next operation
   * - tag pipe
     - the set's new valid and written bits, the installed way with its epoch, the new pseudo-LRU
       tree
   * - MSHRs
     - the entry just allocated, with its index, epoch and return slot
   * - store path
     - the line of the entry being opened, compared with the line of the operation at T

MSHR open bits, write-combining entry states, the epoch counter and phases are read at C
directly, so they are always current.

Acquire epoch forward
~~~~~~~~~~~~~~~~~~~~~

The wave's acquire epoch is read at T, from the wave of the operation at T, into a register of
the epoch manager that reaches C with the operation. A read at C would start the hit and merge
decisions with a select across every wave slot. The only writes to a wave epoch are made at C, so
the register takes, in this order of priority:

#. the new epoch, when the operation at C is a legal acquire of the same wave,
#. the clamped epoch, when the operation at C advances the epoch and the epoch read at T is the
   one the advance clamps,
#. the epoch read at T.

The carried epoch is therefore exactly what a read at C gives. The assertion
``CarriedWaveEpoch`` of the epoch manager compares the two in every test, and the
``epoch_window`` proof proves it.

Tag RAM bypass
~~~~~~~~~~~~~~

The tag and epoch RAM is read at A and written at C. When a write at C and a read at A address
the same set of one way in the same cycle, the RAM wrapper returns the data being written
(write-first). The operation at T in that cycle is corrected by the commit record and the one
at A by the bypass, so neither sees the set as it was before the write.

Hits, misses and fills
----------------------

Ages are taken modulo the counter range, as the current epoch minus the line's epoch. A way is
resident when it is valid, its tag matches and its age is below the retire threshold
``T = 2^(EpochW-2)`` (1024 in the large build, 16 in the small). A load hits when a resident way
is not older than the wave's acquire epoch, that is, when the line's age is at most the wave's.
A system-scope load never hits. Every lookup of a set (load, store, fill, invalidate or sweeper
visit) clears the valid bits of the ways in that set whose age has reached ``T``.

A load that does not hit merges into an MSHR when the MSHR holds its line, is open, and its issue
epoch is not older than the wave's acquire epoch. A system-scope load never merges. Otherwise the
load allocates the lowest free MSHR, tagged with the current epoch, and pushes a read onto the
outbound queue. A system-scope load allocates a closed MSHR, so its fill serves only that load. An
MSHR is closed when

* a newer miss to its line allocates another MSHR,
* a store meets it at C, because its read was sent before the store,
* an epoch advance brings its age to ``T``.

At most one open MSHR exists per line, so at most one fill can install it. A closed MSHR still
serves the waiters it already has.

When the fill reaches C its MSHR is freed. The line is installed only if the MSHR is still open
and the response has no error. The way is chosen in this order:

#. the way that already holds the line,
#. the lowest-numbered way that is invalid or retired,
#. the pseudo-LRU victim.

If the chosen way has a store write in flight, the fill serves its waiters without installing.
The installed line takes the MSHR's issue epoch, not the current epoch. The fill writes the bank
at D from the response buffer and writes the return slot of the MSHR at E. The pseudo-LRU tree of
the set is updated on every hit and install.

Return path
-----------

Every load and returning atomic takes a return entry and a return data slot at A, and its entry
is appended to its wave's list one cycle later. A wave slot at or above ``Waves`` uses one shared
extra list, so illegal loads still return in order. A merged miss gives back its own slot at C
and points its entry at the primary's slot, which counts its references. A hit, a fill or an
error writes its slot at E, which marks every entry on that slot ready.

Each cycle the output picks, round-robin, a wave whose head entry is ready, reads the slot RAM,
zeroes the words of unrequested lanes (and every word of an error response) and presents the
response in a registered stage. Lane *k* is word *k* of the line, so no shifting is needed. The
slot is freed when its last reference leaves. Entries and slots are free-listed in flops, and the
next free candidates are computed a cycle ahead. Each entry's lane mask and wave are written once,
at append, into a register-file RAM, which is read with the chosen entry when the issue stage
loads, so its output stands in for the issue-stage registers. The successor, slot and error of
each entry stay in flops, because the choice and the slot writes look at every entry.

Epochs, acquire, clamp and sweeper
----------------------------------

The epoch manager holds the current epoch ``E`` (``EpochW`` bits) and one acquire epoch per wave.
With ``H`` half the counter range and the retire threshold ``T = H/2``, wave epochs and open MSHRs
always stay younger than ``T``, and the sweeper clears every retired line before its age reaches
``H``, so the modular compare is exact.

A legal acquire of any scope is taken at C. It advances ``E`` only if an MSHR was allocated since
the last advance, and it then copies the new ``E`` into its wave's slot. When ``E`` advances,
every wave whose acquire epoch reaches age ``T`` is clamped forward to age ``T - 1`` and every open
MSHR of age ``T`` is closed. A clamp only adds misses. The completion is pushed into a four-entry
acquire FIFO at C and is valid on the acquire lane in the next cycle, three cycles after the
front-side handshake. A system-scope acquire also pushes a system acquire message at C and does
not wait for its acknowledgement. Workgroup acquires behave as device acquires. An illegal
acquire completes with the error flag and changes nothing.

The sweeper visits one set per pipe slot in a fixed rotation and clears the valid bits of its
retired ways at C. It keeps a debt counter that grows by ``Sets`` on every advance and falls by
``VisitCredit`` on every visit. It requests a slot while the debt is at least ``VisitCredit``, and
the request becomes urgent when the debt reaches ``VisitCredit + Sets/4``. ``VisitCredit`` is chosen
so that every set is still visited within ``T`` advances, with room for an advance that finds the
debt just below the urgent level and for one more advance tagged by loads already past A. A nonzero
``CTRL.SWEEP_PACE`` adds a visit every ``SWEEP_PACE`` cycles on top of the debt.

.. list-table::
   :header-rows: 1

   * - Build
     - ``EpochW``
     - ``T``
     - Sets
     - ``VisitCredit``
     - Urgent debt
     - Visits per advance
   * - large
     - 12
     - 1024
     - 64
     - 1007
     - 1023
     - 0.064
   * - small
     - 6
     - 16
     - 32
     - 14
     - 22
     - 2.3
   * - large at 4-bit epochs
     - 4
     - 4
     - 64
     - 2
     - 18
     - 32

``VisitCredit = max(1, floor(((T - 1) * Sets + 1 - Sets/4) / (Sets + 1)))``. With these values a
whole pass over the sets takes ``VisitCredit`` advances. In the large build one visit is owed per
about 16 advances, so with an advancing acquire every 100 cycles the sweeper takes about one tag
slot in 1,600 (0.06%). At 4-bit epochs an advance owes 32 visits in the large build, so under
frequent acquires the urgent sweeper holds loads and stores for part of the time.

Stores, write combining and release
-----------------------------------

The L1 is write-through and no-write-allocate. A store updates any resident copy of its line
(read at D, merged at E, written at W), closes any open MSHR of its line, and merges into a
write-combining entry by byte mask.

Write-combining entries
~~~~~~~~~~~~~~~~~~~~~~~

Each entry holds a line address, a byte mask, 128 bytes of data, a mask of contributing waves,
the phase in which each wave joined, and an age counter. The data are held in RAM (see Entry data
below), and the rest of the entry in registers.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - State
     - Meaning
   * - ``WC_FREE``
     - unused
   * - ``WC_OPEN``
     - accepts merges from stores to its line
   * - ``WC_CLOSED``
     - takes no more merges and waits to be pushed
   * - ``WC_PUSHED``
     - its write is in the outbound queue or being sent, and it has left the line lookup

At most one unpushed entry exists per line. At C

* a store merges into the open entry of its line, or else opens a new entry, pushing a closed
  entry of its line first,
* a load that misses pushes the unpushed entry of its line ahead of its own read,
* a load that hits pushes nothing, because the store already updated the resident line.

An open entry is closed by its timeout (``TIMEOUT.WC_TIMEOUT`` cycles from its opening, not
restarted by merges), by a release or deferred phase flip of a wave in its mask, or by a full
buffer. The buffer counts as full when every free entry is reserved and no entry is closed or
pushed, and it then closes its oldest open entry. A closed entry is pushed by a drain operation,
which enters the pipe like any other operation and pushes the oldest closed entry. A drain takes
idle slots and becomes urgent once an entry has been closed for more than 16 cycles or every free
entry is reserved. An entry returns to ``WC_FREE`` when its last write-data beat is sent. Per-line
message order is therefore the pipe order.

Entry data
~~~~~~~~~~

The entry data are kept in one 1R1W RAM per link beat, each with a row of ``LinkBytes`` bytes per
entry, so a line is written as one row of every RAM in a single cycle. Three writers share one
write port.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Writer
     - Stage
     - Bytes written
   * - store that opens an entry
     - C
     - the whole line, with zeros in the bytes the store does not carry
   * - store that merges into an open entry
     - C
     - the store's bytes
   * - in-place atomic result
     - W
     - the result's bytes, into the entry at the head of the write-through queue

A store's write is captured in a write stage of flops (row, byte mask, line data and a write
enable per link beat) and is written into the RAMs from there in the next cycle, because its
write enable depends on the in-place decision at C, which comes too late for the macros' write
pins. The row and mask are chosen from the line lookup and loaded every cycle, so that decision
reaches only the write enables. A beat RAM is enabled only when the write has bytes in its beat.

The in-place result leaves the data banks from their W registers and is written into the RAMs
in the same cycle, past the write stage. The two paths never meet at the write port. The write
stage in a result's W cycle would hold a store that reached C in the atomic's E cycle, and such
a store would have been admitted at A while the atomic held the bank slots it needs, so stage A
holds it back. A store that reaches C in the result's W cycle is written a cycle later, so the
RAMs keep the pipe order where the two write the same bytes. The store path asserts that the
write stage is empty whenever a result is written (``StoreMeetsAmoResult``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Register
     - Contents
   * - ``stage_write_q``
     - write enable of each beat RAM, reset to zero
   * - ``stage_row_q``
     - entry written
   * - ``stage_mask_q``
     - byte mask of the line
   * - ``stage_line_q``
     - line data

An entry written through by an in-place atomic is data-pending from the atomic's C until the
cycle in which its last result beat is written, and the store path reports it as pending to the
write-data channel (``wd_pending_o``). Its slot is queued at C in a four-entry write-through
queue, whose head names the entry of each result, and the bit clears as the last result beat
leaves the queue. A pending entry may be closed by a release, a timeout or a full buffer, and it
may be pushed, but its data are not read before the bit clears. An in-place result always opens
a new entry, because its line was not written since its fill and the miss of that fill pushed
every entry of the line (``ThroughOnUnpushedEntry``). Reset clears the queue, the bits and the
result valid of the data banks together.

The write-data channel reads one beat of a pushed entry per cycle, and the RAM returns it in the
next cycle. A read never meets a write of its row in the same cycle, because stores and
in-place atomics at C write only open entries, the write stage empties before such an entry can
be read, and an in-place result is written while its entry is still pending. The store path
asserts each of the three (``ReadOfWrittenRow``, ``ReadOfStagedRow`` and ``ReadOfResultRow``).
A written-through entry is therefore read no earlier than the cycle after its last result beat
is written.

In simulation the store path keeps a copy of the entry data in plain registers, written by the
same writers in the writer's cycle with the result ahead of a store in the same cycle, and
asserts that every beat read returns that copy's bytes (``ReadSeesNewestBytes``).

Phases and counters
~~~~~~~~~~~~~~~~~~~

Each wave has a phase bit, one outstanding-write counter per phase and one error bit. A wave
is counted once per entry, in its phase at the time it first joins the entry. When the write
request is sent, the entry's wave mask and phase vector are written into a tracking table indexed
by write tag. An acknowledgement reads the table a cycle later and decrements the counter of each
listed wave in its recorded phase. An acknowledgement with the error flag also sets the error bit
of each listed wave and queues the line for an invalidate operation, because a resident
copy may hold bytes that the L2 never took. The queue entry also carries the write tag, which
the link keeps out of the free pool until the invalidate is admitted at A. Stage A takes an
invalidate in the cycle after it is queued (see Admission), so the queue holds at most one
invalidate from one cycle to the next. It has two entries, because an error acknowledgement on the
next cycle is pushed in the cycle in which the first invalidate is popped, and the FIFO refuses a
push when it is full even if it pops in the same cycle.

Release sequencing
~~~~~~~~~~~~~~~~~~

Each wave has a release queue of four entries. A place is reserved at A and given back when the
completion is accepted, so a fifth release of a wave waits at the front side. Releases of every
scope are sequenced alike, except for the system message.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Release state
     - Left when
   * - ``REL_DEFER``
     - every earlier release of the wave is done and the deferred flip has passed C
   * - ``REL_DRAIN``
     - the counter of its old phase is zero, and for a system release its system release
       operation is admitted at A
   * - ``REL_SYS_ISSUED``
     - its system release operation passes C and pushes the message
   * - ``REL_SYS_ACK``
     - the system release message is acknowledged
   * - ``REL_DONE``
     - its completion moves to the release lane, in request order for the wave

A release that finds no earlier release pending is taken at C. It closes every open entry that
holds its wave and flips the wave's phase. A device or workgroup release whose old phase is
already drained completes at once, and otherwise it waits in ``REL_DRAIN``. A release that finds
an earlier one pending is deferred. Once the earlier ones are done, an internal flip operation
goes down the pipe, closes every entry that holds the wave and flips the phase again, and every
release deferred so far moves to ``REL_DRAIN`` on that one flip. A deferred release therefore also
waits for the stores that its wave issues after it and before that flip, because they join the
phase that the flip drains. Its completion is bounded by the acknowledgement of those stores, not
only of the writes issued before it.

A system release drains its old phase first. It then requests a system release operation, which
pushes the system release message at C, and it completes on that message's acknowledgement.

Once a wave has no write outstanding, its pending releases are accepted on the lane within
``RelQueueDepth`` + 6 cycles (10) of the later of its last write acknowledgement and its last store
or release at C. Cycles in which a completion of the wave waits for the lane, or its deferred flip
waits at A, are not counted, and a system release counts its own message as an outstanding write.

A release completes with the error flag when its system message was acknowledged with an error, or
when its wave's error bit is set in the cycle its completion is loaded into the release lane
register. Loading a legal release clears the bit, so each error acknowledgement is reported once, by
the next legal release of the wave to leave, whatever the phase of the write. The acknowledgement
beat is registered in the response buffer and again on its way to the write tracking, where the
table read takes one more cycle, so the bit is set four cycles after the beat arrives, or five
when the acknowledgement waits in the response buffer behind that of a cut-off atomic. A release
that drains the phase of the failed write is freed by the same acknowledgement and leaves a cycle
later than the bit is set, so it never misses the error. An illegal release is done at once with
the error flag and neither reports nor clears the bit, and a release from a wave slot at or above
``Waves`` completes through a separate FIFO with the error flag.

Completions that are ready together leave round-robin across waves on the release lane, which is
independent of the acquire lane.

Store-path operations
~~~~~~~~~~~~~~~~~~~~~

The store path offers one internal operation at a time to stage A, chosen in this order:
invalidate after a failed write, system release, overdue drain, deferred phase flip, ordinary
drain. The invalidate goes first because it needs no outbound queue place, while a system release
may wait for one behind a request that waits for the write tag the invalidate holds. All
but the ordinary drain are urgent.

L2 link
-------

Outbound queue and tags
~~~~~~~~~~~~~~~~~~~~~~~

The outbound queue is a 16-entry FIFO of message descriptors that takes up to two pushes per cycle
at C, the store path's write or system release first, then the MSHR unit's read or system acquire.
Write data stay in their write-combining entry until the write-data channel sends them. The head is
sent when the L1 holds a request credit, a write tag is free for a message that needs one, and the
four-entry write-data queue has room for a message with data. The request leaves on a registered
output.

A read uses the tag ``{0, MSHR index}``. Writes and system messages take the lowest free tag
``{1, index}`` from the write tag pool. A read tag is freed when its whole response has been seen
or cut off. A write tag stops counting as outstanding on the same events, but it returns to the
pool only when its acknowledgement has been passed to the write tracking, or for a returning
atomic when its old line has passed C. A write, reduction or atomic acknowledged with the error
flag also stays out of the pool until its invalidate is admitted at A.

The write-data channel sends each queued message's ``LinkBeats`` beats in request order, one beat
per cycle while it holds a write-data credit. The head of the write-data queue is held in flops,
because the entry it names is checked for pending data and freed in the same cycle by the store
path or the atomic unit. When a beat is taken, its byte mask is read from the
entry's registers into the output register, the data of a combining entry are registered as well,
and the RAM of a write-combining entry is read. In the next cycle ``link_wd_data_o`` takes the
RAM output, without a register of its own, so a
beat leaves in the cycle after it is taken from either buffer. The L1 starts with 8 request credits and 8 write-data credits in both
builds.

Response buffer and credits
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every response beat is registered and then checked against the outstanding tags. The beats of a
data response are assembled into one of ``RspLines`` line buffers (flops), and a complete line is
queued in completion order and offered to stage A as a fill. The head of that queue is held in
flops, because its tag selects the MSHR's or the atomic unit's line, which stage A compares and
arbitrates on in the same cycle. The fill reads the line at D and frees it after its last D cycle.

The L2 starts with ``RspLines * LinkBeats`` response credits (12 in the large build, 16 in the
small). The credit of a data beat is returned when its line is freed, and the credit of an
acknowledgement or a dropped beat is returned at once. Credits go back one per cycle.

A response that will complete with the error flag because it lost beats keeps no line. It is
assembled on index ``RspLines``, which has no data, and its beats within the credits return their
credits at once. When it completes, or is cut off, its tag is set in a vector of one bit per read
tag and one per write tag. The lowest set bit is pushed into the ready queue as an error fill on
index ``RspLines``, in a cycle in which no line completes and while no such fill is already
queued, so the queue needs only one entry beyond the lines. A tag is not reused before its fill
has passed C, so the vector never loses a response however many are cut off in a row.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Beat
     - Handling
   * - beat within the credits that does not continue the response being assembled
     - The response is cut off. Its line is freed and the credits of its beats are returned, so
       the line can take this beat, and its tag goes to the vector of responses without a line.
       ``LINK_BEAT`` is reported with the tag of the cut-off response, and the beat is classified
       again as if nothing were being assembled.
   * - data beat within the credits with a nonzero index while nothing is assembled
     - The beat is dropped, its credit is returned and ``LINK_BEAT`` is reported.
   * - unknown tag
     - The beat is dropped, its credit is returned and ``LINK_TAG`` is reported.
   * - arrives while the L2 holds no credit
     - No credit is returned, the data are not stored and ``LINK_CREDIT`` is reported. A data
       response with such a beat gives up its line, returns the credits of its earlier beats and
       completes with the error flag without a line. Such an acknowledgement counts as an error
       acknowledgement.
   * - error flag set
     - ``LINK_DATA`` or ``LINK_ACK`` is reported. A data response installs nothing and returns the
       error to every waiter.

Errors and reset
----------------

Stage A decodes the front-side error cause in this order: unknown operation, scope 3, wave slot
at or above ``Waves``, then for atomics an opcode above 7, a mask that is not whole words and a
64-bit mask that is not whole aligned pairs. An illegal request changes no state. An illegal load or returning
atomic takes a return entry and comes back in order with the error flag and zero data. An illegal
acquire or release completes on its lane with the error flag. Any other illegal request reports
its cause and line to the register block at C, which sets the sticky status and raises ``irq_o``
when enabled. Link errors reach the register block from the response buffer one cycle after the
beat, as a cause and a tag. The top level looks up the line of a ``LINK_BEAT`` tag in the MSHR
line array or the atomic tag table, which still hold it then, and reports every other link error
with line address 0. A cut-off and the beat that caused it can report in the same cycle, so the
register block takes two link events per cycle and records the cut-off first.

The tracking of a cut-off returning atomic needs an acknowledgement in the same cycle as the beat
that cut it off, which may be an acknowledgement itself. The cut-off one is reported first,
because the atomic's write tag can be freed soon after, and the other waits one cycle in a
deferred register. That register is empty again by the next data beat, since an acknowledgement
beat never starts an assembly.

``rst_ni`` resets every control register, including the valid and written bits and the
pseudo-LRU trees, which are flops. A reset therefore empties the cache in one cycle, and the
first cycle after reset can accept a request. RAM contents are don't-care after reset, and the
simulation models start them with random contents. While reset is low no front-side request is
accepted and no valid output or link credit is asserted. The L2 partner must be reset with the
block.

RAM wrappers and macro mapping
------------------------------

Every RAM sits behind one of two wrappers. ``al1_ram_sp`` builds an array of at most 4,096 bits
from flops and tiles a larger one from ``fakeram7_64x256`` for depths up to 64 and
``fakeram7_256x256`` otherwise. ``al1_ram_1r1w`` uses flops for an array of at most
``FlopMaxBits`` bits (4,096 by default) that has fewer than 32 rows or at most 1,024 bits, and
otherwise ``fakeregfile_64x64`` for depths up to 64 and ``fakeregfile_128x64`` beyond. Macro tiles
are padded to whole macro widths. The write-combining data set ``FlopMaxBits`` to zero, so they
are placed in macros although each beat RAM holds exactly 4,096 bits in the large build.

The 1R1W wrapper writes under a mask of ``MaskWidth`` bits, each covering an equal part of the
word, and passes it to the macro's bit mask. Where no mask is connected, whole words are written.
When a read and a write meet on one address, the wrapper returns the write data, because the
macro leaves that read undefined. Such a write must therefore cover the whole word, which the
wrapper asserts. Both wrappers hold the last read result, because the macro output is valid only
in the cycle after a read.

.. list-table::
   :header-rows: 1
   :widths: 24 14 31 31

   * - Array
     - Wrapper
     - Large build
     - Small build
   * - data bank slices
     - single port
     - 4 slices of 512 x 256, 8 ``fakeram7_256x256``
     - 2 slices of 256 x 256, 2 ``fakeram7_256x256``
   * - return data slots
     - 1R1W
     - 80 x 1024, 16 ``fakeregfile_128x64``
     - 32 x 1024, 16 ``fakeregfile_64x64``
   * - write tracking table
     - 1R1W
     - 64 x 107, 2 ``fakeregfile_64x64``
     - 32 x 59, 1 ``fakeregfile_64x64``
   * - write-combining data, one per link beat
     - 1R1W
     - 2 of 8 x 512, 16 ``fakeregfile_64x64``
     - 4 of 4 x 256, 16 ``fakeregfile_64x64``
   * - tag and epoch, one per way
     - 1R1W
     - 8 of 64 x 47, 8 ``fakeregfile_64x64``
     - 4 of 32 x 42, 4 ``fakeregfile_64x64``

Swept sizes with fewer than 32 sets build the tag arrays from flops through the same wrapper. The
valid and written bits, pseudo-LRU trees, MSHRs and response buffer lines are flops in every
build.

Atomic unit
-----------

The atomic unit (``rtl/al1_atomic.sv`` with the lane ALU in ``rtl/al1_amo_alu.sv``) holds the
reduction combining buffer, the drain of its entries and the table of returning atomics by write
tag. The in-place ALU of workgroup atomics runs in the data banks at E. Its paths, the combining
rules and its ports are described in the atomic unit's reference.

A workgroup atomic runs in place when its line is resident, fresh for its wave and not written
since its fill. Each way has a written bit beside its valid bit, which a store that updates the
resident copy or an in-place atomic sets at C and an install clears. The in-place decision
adds only this bit, masked into the fresh ways, to the lookup at C.
