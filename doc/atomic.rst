Atomic unit
===========

The atomic unit executes the integer atomics of the front side: add, signed and unsigned minimum
and maximum, and, or, xor, at 32 bits (one lane per word) and 64 bits (one lane per aligned 8-byte
pair), returning and no-return. It follows three rules of "MOESI-D: delegated state for commutative
atomics": an operation is applied before it is acknowledged (section III-B), every operation in
flight is counted in a pending-operation account that fences wait on (section III-D), and a line
with an operation in flight is never evicted (section VI-F).

An atomic takes one of three paths, decided at stage C:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Atomic
     - Path
   * - Workgroup scope, line resident, fresh for the wave and not written since its fill
     - In-place ALU in the data banks. The old line is read at D, the result is computed at E and
       written back at W. The old value goes to the return slot if asked. The result is written
       through at W as a store into the write-combining buffer.
   * - Any other no-return atomic
     - Reduction. Merged into the combining buffer and sent to L2 as one ``LINK_REDUCE`` message
       per entry.
   * - Any other returning atomic
     - Sent to L2 as its own ``LINK_ATOMIC`` message. The old line comes back as a DATA response
       and is returned in per-wave order.

A resident copy counts as written from the C of a store or in-place atomic that updates it until
a fill installs the line again. Such a copy can hold bytes whose write the L2 has not yet
acknowledged and may still refuse, so an atomic on it would compute on bytes that the memory
model may later exclude. A fill carries the L2's own state, because the L2 reads it after every
earlier write to the line. The tag pipe keeps the written bit of every way beside its valid bit
and corrects it with the commit record like the valid bits.

Every reduction and every atomic that goes to L2 invalidates the resident copy of its line at C.
An atomic that goes to L2 first pushes the line's unpushed write-combining entry, which holds any
store or in-place result not yet sent, so the L2 performs that write first and the atomic works
on its bytes, or on the value from before it when the write is refused.
Every legal atomic closes an open MSHR of its line at C, so a fill that was read before the atomic
installs nothing.

The unit is ``al1_atomic``, which connects four parts and holds no logic of its own. The in-place
ALU is another instance of the lane ALU ``al1_amo_alu``, inside ``al1_data_banks``.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - Instance
     - Module
     - Contents
   * - ``u_ctrl``
     - ``al1_cmb_ctrl``
     - Entry control: states, line, opcode, width, valid bytes, waves, phases, return slot, age
       and age order of every entry, the reservation count, the line and opcode matches made at
       T, the stage C rules and pushes, the drain, the order of pushed entries, the write-data
       mask with its staging register, the returning-atomic tag table and the events.
   * - ``u_accum``
     - ``al1_cmb_accum``
     - Accumulate stage: the D and E registers of a merge or open and the bypass register.
   * - ``u_alu``
     - ``al1_amo_alu``
     - Lane ALU across the line, combinational from the E registers to the entry write.
   * - ``u_data``
     - ``al1_cmb_data`` (``rtl/ram``)
     - Entry data: the accumulated line of every entry in flops, with the accumulate read, the
       line write and the write-data read with its one-line staging register.

The entry data stay in flops because the hot-counter case reads two entries and writes one in
every cycle (design review DR-13). Each part is laid out on its own by ``make pnr``, because the
unit as a whole is too large for one layout run.

Legality
--------

Legality is decoded at A. An illegal atomic has no memory effect.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Cause
     - Condition (checked in this order after op, scope and wave)
   * - ``ERR_BAD_AMO``
     - ``amo`` is 8 to 15.
   * - ``ERR_AMO_MASK``
     - A word of the byte mask is neither all set nor all clear.
   * - ``ERR_AMO_ALIGN``
     - 64-bit atomic (``amo_wide``) and an aligned 8-byte pair of the mask is neither all set nor
       all clear.

A returning illegal atomic returns in order on the response port with the error flag, zero data and
the lanes of its mask. A no-return illegal atomic sets the sticky error status with the cause and
line. The cause ``ERR_UNSUPPORTED`` is never raised. An atomic with an empty mask is legal and performs
nothing at L2 (its message carries an all-zero mask).

Lane operation
--------------

For every enabled lane, ``new = old op operand``, where ``operand`` is the request's data in that
lane. ``smin`` and ``smax`` compare as two's complement numbers of the lane width, ``umin`` and
``umax`` as unsigned numbers, and ``add`` wraps modulo the lane width. Bytes outside the mask are
unchanged. A returning atomic's response has the request's lanes (one per word with any mask bit)
and carries the old value in them: word k of the response is word k of the line before the
operation.

The ALU has one datapath per aligned 8-byte pair that serves both widths. A single adder adds the
pair, and its carry from bit 31 into bit 32 is cut for 32-bit operations. Each half has one
less-than compare, made signed by inverting the half's sign bit. In a 32-bit operation each half
picks its minimum or maximum on its own compare. In a 64-bit operation both halves pick on the
high half's compare, or on the unsigned compare of the low halves when the high halves are equal.

Combining buffer
----------------

The buffer holds ``CmbEntries`` entries (16 large, 4 small) in per-entry registers:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Contents
   * - state
     - free, open, closed or pushed
   * - kind
     - reduction or returning atomic
   * - line, amo, wide
     - line address, opcode and width of every merged operation
   * - bytes
     - per-byte valid bits, the OR of the merged masks
   * - data
     - accumulated operands: a lane holds the first operand for it, combined with every later one
       by the entry's opcode
   * - waves, phases
     - wave mask of contributing waves and the release phase each wave joined in
   * - slot
     - return data slot of a returning atomic
   * - age
     - cycles since the entry opened (not restarted by merges)

A reduction merges into the open entry of its line when the opcode and width match. Otherwise it
pushes the line's unpushed entry, if any, and opens a new entry. A wave joins the entry (and is
counted in its current phase) the first time it contributes.

An open entry is closed by:

- a release (or deferred release phase flip) of a wave in its mask,
- any other access to its line at C (load of any scope, store, returning atomic, workgroup atomic,
  reduction with another opcode or width), which also pushes it ahead of its own message,
- a full buffer: when no free entry is left beyond the reserved ones and no entry is closed or
  pushed, the oldest open entry is closed,
- its timeout: the age reaches ``TIMEOUT.CMB_TIMEOUT`` (reset value 64).

A closed entry is pushed by the C-stage operation that meets it or by the combining drain, an
internal operation (``SRC_CMB_DRAIN``) that pushes the oldest closed entry at its C. The drain is
offered while more entries are closed than drains are in flight between A and C, and it becomes
urgent when a closed entry has waited more than 16 cycles or no entry is left to reserve. It
shares the internal-operation port of stage A with the store path: urgent store-path work goes
first, then an urgent combining drain, then background store-path work, then a background
combining drain.

The drain request (``int_valid_o``, ``int_urgent_o`` and the line in ``int_o``) leaves the unit
from registers, so that the entry states are not on the path of the arbiter at A. Each cycle the
request for the next cycle is formed from the entries that are certain to be closed then: every
closed entry and every open entry closing in this cycle, less the entry that the drain at C pushes
and any entry whose line the operation at C meets with a load, store or atomic, which pushes a
closed entry. The in-flight count is that of the next cycle, with the drain at C taken off and
the drain taken at A in this cycle added, so a request never asks for more drains than there are
closed entries. The line is that of the oldest of these entries. The request can lag the entry
states by one cycle in two cases, and never leads them:

- an entry that closes while the operation at C meets its line is counted a cycle later, because
  whether that operation pushes it depends on the in-place decision of the tag lookup,
- urgency for a full buffer compares the free and reserved entries of the present cycle.

The waiting time of a closed entry is exact, so a drain is urgent in the first cycle after the
entry has waited more than 16 cycles, as before. A request taken at A always names a closed entry.
Between A and C that entry can still be pushed by a load, store or atomic of its line, and more
entries can close. The drain at C therefore does not look at the line it carried: it pushes the
oldest entry closed at that time, or nothing if none is left. The outbound queue places it
reserved at A are given back at C either way.

At most one unpushed entry (open or closed) exists per line across the write-combining buffer and
the combining buffer. A pushed entry leaves the line lookup and keeps its data until the link sends
its first write-data beat. In that cycle the whole line and its valid bytes are copied into a
one-line staging register, from which the remaining beats are sent, and the entry is free.

Pushed entries are kept in a FIFO of entry numbers in push order, the flush port before the read
port in one cycle. The outbound queue sends requests in push order and the link sends write data
in request order, so the link always reads the oldest pushed entry. The write-data read, the
staging copy, the free and ``wd_pending_o`` are selected by the head of this FIFO, which is a
register, and ``wd_index_i`` is only checked against it. The link's wait on a data-pending entry
therefore needs no round trip through the unit in the cycle. An entry's age restarts on every
state change except the free on the first write-data beat, because the age of a free entry is not
used and the link's take would otherwise reach every age register.

Every legal front atomic reserves one entry at A and gives the reservation back at its C. The
reservation is available when the free entries, plus the one given back by the atomic at C in the
same cycle unless that atomic would open an entry, exceed the reserved ones. Merges into one open
entry therefore need no free entry beyond the reservations of the atomics in flight. Whether the
atomic at C would open an entry is judged as if it did not run in place, because the in-place
decision comes from the tag lookup at C and would put the tag compare and the wave's epoch on the
arbiter's path at A. A workgroup atomic that runs in place can thus hold back an atomic at A for
one cycle when a single entry is left. The free entries are counted in a register that falls when
an entry opens and rises on an entry's first write-data beat, and whether the line's entry takes
the atomic's opcode is compared at T, like the line, so that neither the entry states nor the
opcode's fanout sit in front of the arbiter.

Accumulation timing
~~~~~~~~~~~~~~~~~~~

The merge decision is made at C. The entry is read at D and the combined value is written at E.
When the operation ahead in the pipe wrote the same entry, its E result is bypassed into the next
merge, so merges into one entry are accepted at one per cycle. An entry is data-pending while an
operation for it is at D or E. A data-pending entry may be closed and pushed. The link reads an
entry's data only when it sends the write data and holds the first beat while the entry is
data-pending. A write-combining entry written through by an in-place atomic is data-pending from
the atomic's C until its result has been written at W, and the link waits for it in the same way.

Returning atomics
-----------------

A returning atomic that goes to L2 takes a combining entry, which is pushed at once (kind returning
atomic, never merged). At C it first pushes the line's unpushed write-combining or combining entry
on the flush port, then its ``LINK_ATOMIC`` message on the read port, so L2 sees the line's
messages in pipe order. When the link sends the message with write-pool tag t, the unit records
the line and return slot under t. The DATA response for t is assembled in the response buffer and
enters A like a fill (``SRC_AMORET``). It installs nothing. At D it reads the response buffer line,
at E it writes the whole old line into the slot and the return path sends it in per-wave order. The
write tag is freed when the operation passes C.

A response with the error flag on any beat, or one cut off by a faulty beat, takes the same path.
The slot is marked with the error, and the return path sends zero data with the lanes of the
request, still in the wave's order. The L2 did not apply the atomic, so it takes no place in the
order of its words, and no load can see its result, because the L1 never computes it. The
response counts as a write acknowledged with the error flag: the write tracking queues an
invalidate of the line, the write tag stays held until that invalidate is admitted at A, and a
release of the wave reports the error as the interface specification gives under Errors. A cut-off
response is handled the same way, although the L1 cannot know whether an L2 that broke the link
protocol applied the atomic.

Accounting
----------

Every reduction and atomic counts toward its wave's next release exactly as a store does. The
write tracking table records, under the message's write-pool tag, the wave mask and phases of the
combining entry (or the single wave of a returning atomic). The acknowledgement is the ACK of a
``LINK_REDUCE`` or ``LINK_WRITE`` message, and the completion (last beat) of the DATA response of a
``LINK_ATOMIC`` message, which L2 sends only after performing the atomic. The write-through of an
in-place atomic is counted through its write-combining entry.

Remote operations on the same word
----------------------------------

Other compute units write and reduce the same memory, and their operations reach the L2 on their
own paths. The L2 applies every write, reduction and atomic to a word as one indivisible step, one
at a time, in the order in which it receives them. The order between an operation of a remote unit
and a message of this block is free. The messages of this block to one line arrive in pipe order,
which is the order in which the front side accepted their requests.

When a remote write or a remote reduction meets pending reductions and atomics of this block that
the L2 performs on the same word, exactly these outcomes are allowed:

- The final value of the word is the result of applying every operation once, in some order that
  keeps the order of each source. Each remote unit is one source, and this block is another.
- The old value returned by a returning atomic is the value of the word just before that atomic,
  in the same order.

Nothing else may be observed. In particular no lane operation is lost or applied twice, and no
word or 64-bit pair ends with part of one step and part of another. A workgroup atomic performed in
place is not one of these operations, because the L2 sees only its write-through. The cases below
give the outcome on each path.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - This block
     - Outcome against a remote write or reduction
   * - Reductions merged in one combining entry
     - They reach the L2 as one message, which is applied in one step. The remote operation lands
       before or after all of them.
   * - Returning atomic
     - Its old value includes the remote operation exactly when the L2 applied that operation
       first.
   * - Workgroup atomic performed in place
     - The result is computed on the copy in the L1 and reaches the L2 as a write. The atomic acts
       toward remote units as a store of its result, so a remote write or reduction applied
       between the line's fill and that store is overwritten on the atomic's words.
   * - Reduction acknowledged with an error, or returning atomic answered with a data error
     - It was not performed and takes no place in the order.

Unit ports (``al1_atomic``)
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``avail_o``
     - out
     - A free entry exists beyond the reserved ones (see above).
   * - ``a_take_i``
     - in
     - Reserve one entry at A (every legal front atomic). Released at the atomic's C.
   * - ``t_valid_i``, ``t_op_i``
     - in
     - Operation at T, for the line match of the unpushed entries.
   * - ``c_valid_i``, ``c_op_i``, ``c_data_i``
     - in
     - Operation and its data at C.
   * - ``c_inplace_i``
     - in
     - The atomic at C runs in the in-place ALU.
   * - ``phase_i[Waves]``
     - in
     - Current release phase of every wave.
   * - ``c_push_valid_o``, ``c_push_o``
     - out
     - Push on the flush port: the line's entry or the drained entry (``LINK_REDUCE``,
       ``DATA_CMB``).
   * - ``c_amo_push_valid_o``, ``c_amo_push_o``
     - out
     - Push of a ``LINK_ATOMIC`` message on the read port (``DATA_CMB``).
   * - ``c_join_o``
     - out
     - The wave of the operation at C joins a combining entry (counted in its phase).
   * - ``int_valid_o``, ``int_urgent_o``, ``int_ready_i``, ``int_o``
     - both
     - Combining drain offered to A, from registers.
   * - ``wd_index_i``, ``wd_beat_i``
     - in
     - Entry and link beat read by the link. The entry must be the oldest pushed entry, and
       ``wd_index_i`` is used by assertions only.
   * - ``wd_data_o``, ``wd_mask_o``
     - out
     - Data and valid bytes of that beat of the oldest pushed entry (combinational from
       registers).
   * - ``wd_pending_o``
     - out
     - Beat 0 is selected and the oldest pushed entry is data-pending (combinational from
       registers and ``wd_beat_i``).
   * - ``wd_take_i``
     - in
     - The link sends the selected beat of a combining entry in this cycle. On beat 0 the line is
       copied to the staging register and the entry is freed.
   * - ``sent_valid_i``, ``sent_tag_i``, ``sent_entry_i``
     - in
     - The link sent a message with that write tag.
   * - ``sent_waves_o``, ``sent_phases_o``
     - out
     - Wave mask and phases of the entry named by ``sent_entry_i``.
   * - ``a_ret_tag_i``, ``a_ret_line_o``
     - both
     - Line of the returning atomic with write tag index ``a_ret_tag_i`` (for the A stage).
   * - ``c_ret_slot_o``
     - out
     - Return slot of the returning atomic at C (tag index ``c_op_i.link_index``).
   * - ``tag_free_o``, ``tag_free_index_o``
     - out
     - The returning atomic at C releases its write tag.
   * - ``ctrl_i``
     - in
     - ``cmb_timeout``.
   * - ``perf_o``
     - out
     - ``lanes_combined`` and ``reduce_sent``.

Part interfaces
---------------

The control starts an accumulate at C for every merge and every opened entry. The opcode, width,
mask and operand come straight from the operation at C.

.. list-table:: ``al1_cmb_ctrl`` ports to the accumulate stage
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``acc_start_o``
     - out
     - A merge or an opened entry at C.
   * - ``acc_entry_o``
     - out
     - Its entry: the line's open entry on a merge, otherwise the lowest free entry.
   * - ``acc_prior_o``
     - out
     - Valid bytes of the entry before the merge, zero for an opened entry.
   * - ``acc_pending_i[CmbEntries]``
     - in
     - Entries with an operation at D or E, which gives ``wd_pending_o``.
   * - ``wd_entry_o``
     - out
     - Oldest pushed entry, whose data the link reads next.

.. list-table:: ``al1_cmb_accum`` ports
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``start_i``, ``entry_i``, ``prior_i``
     - in
     - ``acc_start_o``, ``acc_entry_o`` and ``acc_prior_o`` of the control.
   * - ``amo_i``, ``wide_i``, ``mask_i``, ``operand_i``
     - in
     - Opcode, width, byte mask and data of the operation at C.
   * - ``read_index_o``, ``read_data_i``
     - both
     - Entry read at D. The line is taken into the E registers at the end of D.
   * - ``e_amo_o``, ``e_wide_o``, ``e_mask_o``, ``e_prior_o``, ``e_operand_o``
     - out
     - Lane ALU inputs from the E registers.
   * - ``e_old_o``
     - out
     - Lane ALU's old line: the line read at D, or the bypass register (below).
   * - ``e_result_i``
     - in
     - Lane ALU result, kept in the bypass register at the end of E.
   * - ``write_valid_o``, ``write_index_o``
     - out
     - The ALU result is written into this entry at the end of E.
   * - ``pending_o[CmbEntries]``
     - out
     - Entries with an operation at D or E, one-hot registers of each stage.

A line read at D while the operation ahead writes the same entry at E is the old line. The E
result is then taken from the bypass register, which holds the last result written.

.. list-table:: ``al1_cmb_data`` ports
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Meaning
   * - ``acc_index_i``, ``acc_data_o``
     - both
     - Accumulate read, combinational.
   * - ``write_valid_i``, ``write_index_i``, ``write_data_i``
     - in
     - Line write at the clock edge, from the accumulate stage and the lane ALU.
   * - ``wd_entry_i``
     - in
     - ``wd_entry_o`` of the control.
   * - ``wd_beat_i``, ``wd_take_i``
     - in
     - Write-data read of the link, as at the unit's ports.
   * - ``wd_data_o``
     - out
     - Beat 0 from the entry, later beats from the staging register, combinational. On a taken
       beat 0 the line is copied to the staging register.

The link never takes beat 0 of an entry that is being written, because the entry is data-pending
at E.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Counted
   * - ``lanes_combined``
     - Lane operations merged into an already open entry, per cycle (words for 32-bit, pairs for
       64-bit operations). The first operation of an entry is not counted.
   * - ``reduce_sent``
     - ``LINK_REDUCE`` messages sent by the link.

They are read as ``CNT_LANES`` and ``CNT_REDUCE`` in the register block.
