Register reference
==================

The register block is an APB3 completer on the block clock. It has a 12-bit byte address and 32-bit
registers on word boundaries. Address bits 1 and 0 are ignored. Every access completes in its access
phase. ``apb_pready_o`` is 1 outside reset and 0 while ``rst_ni`` is low, so no access completes and
no write takes effect in reset. An access to an address that holds no register completes with
``apb_pslverr_o`` set, reads zero and changes nothing. Writes to read-only registers and to
read-only fields are ignored without an error. Reserved bits read as zero.

The C header ``include/al1_regs.h`` gives the register offsets and field masks.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - Block code and release number.
   * - 0x004
     - ``CONFIG0``
     - RO
     - Cache geometry of the build.
   * - 0x008
     - ``CONFIG1``
     - RO
     - Epoch width, buffer sizes and link width of the build.
   * - 0x010
     - ``CTRL``
     - RW
     - Interrupt enable and sweeper pacing.
   * - 0x014
     - ``TIMEOUT``
     - RW
     - Write-combining and reduction-combining timeouts.
   * - 0x020
     - ``ERR_STATUS``
     - RW1C
     - Sticky error status, one bit per cause.
   * - 0x024
     - ``ERR_INFO``
     - RO
     - Cause of the first error recorded since the status was last clear.
   * - 0x028
     - ``ERR_LINE_LO``
     - RO
     - Line address of that error, bits 31 to 0.
   * - 0x02C
     - ``ERR_LINE_HI``
     - RO
     - Line address of that error, bits 40 to 32.
   * - 0x040
     - ``CNT_HIT``
     - RO
     - Front-side loads that hit.
   * - 0x044
     - ``CNT_MISS``
     - RO
     - Front-side loads that did not hit.
   * - 0x048
     - ``CNT_MERGE``
     - RO
     - Misses merged into an open MSHR.
   * - 0x04C
     - ``CNT_ADVANCE``
     - RO
     - Epoch advances.
   * - 0x050
     - ``CNT_SWEEP``
     - RO
     - Tag slots used by the sweeper.
   * - 0x054
     - ``CNT_ACQUIRE``
     - RO
     - Acquires completed.
   * - 0x058
     - ``CNT_RELEASE``
     - RO
     - Releases completed.
   * - 0x05C
     - ``CNT_LANES``
     - RO
     - Lane operations merged into an open reduction entry.
   * - 0x060
     - ``CNT_REDUCE``
     - RO
     - Reduction messages sent to L2.

Identification and configuration
--------------------------------

``ID`` holds a fixed block code and the release number of the design. It is the same in every
build and reads 0x414C3110 for release 1.0. ``CONFIG0`` and ``CONFIG1`` give the parameter values
that the block was built with, as plain binary numbers, so software can size its requests without
a build table.

.. list-table:: ID (0x000), read-only
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Value
   * - 3:0
     - ``MINOR``
     - Minor release number (0).
   * - 7:4
     - ``MAJOR``
     - Major release number (1).
   * - 31:8
     - ``BLOCK``
     - Block code 0x414C31, the characters ``AL1`` in ASCII.

.. list-table:: CONFIG0 (0x004), read-only
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Value
   * - 7:0
     - ``CACHE_KB``
     - Cache capacity in KB (64 large, 16 small).
   * - 12:8
     - ``WAYS``
     - Ways per set.
   * - 15:13
     - ``BANKS``
     - Data bank slices of 32 bytes.
   * - 22:16
     - ``MSHRS``
     - MSHR entries.
   * - 29:23
     - ``WAVES``
     - Wave slots.
   * - 31:30
     - reserved
     - 0

.. list-table:: CONFIG1 (0x008), read-only
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Value
   * - 4:0
     - ``EPOCH_W``
     - Epoch counter width in bits.
   * - 12:8
     - ``CMB_ENTRIES``
     - Reduction-combining entries.
   * - 20:16
     - ``WC_ENTRIES``
     - Write-combining entries.
   * - 31:24
     - ``LINK_BYTES``
     - Bytes per link beat (64 large, 32 small).

Bits 7:5, 15:13 and 23:21 of ``CONFIG1`` are reserved.

Control
-------

.. list-table:: CTRL (0x010), read-write
   :header-rows: 1
   :widths: 12 20 12 56

   * - Bits
     - Field
     - Reset
     - Function
   * - 0
     - ``IRQ_EN``
     - 0
     - When set, ``irq_o`` is asserted while any ``ERR_STATUS`` bit is set.
   * - 15:8
     - ``SWEEP_PACE``
     - 0
     - Sweeper pacing. When nonzero, the sweeper asks for one more set visit every
       ``SWEEP_PACE`` cycles on top of its automatic pacing, and a visit that is asked for is
       made in the next pipe slot that no request, fill or store takes. Asked visits do not
       accumulate. At most one waits for a free slot, and any sweeper visit clears it. Zero
       selects the automatic pacing alone.

.. list-table:: TIMEOUT (0x014), read-write
   :header-rows: 1
   :widths: 12 20 12 56

   * - Bits
     - Field
     - Reset
     - Function
   * - 15:0
     - ``WC_TIMEOUT``
     - 64
     - Timeout of an open write-combining entry, in cycles.
   * - 31:16
     - ``CMB_TIMEOUT``
     - 64
     - Timeout of an open reduction-combining entry, in cycles.

An open entry is closed in the first cycle in which its age (the cycles since its opening) is at or
above the present value of its timeout field. A lowered value therefore applies at once to entries
that are already open, and 0 closes an entry in the cycle after it opens.

Error status
------------

``ERR_STATUS`` holds one sticky bit per error cause. Bit *n* is set when an error with cause code
*n* is reported, and it stays set until software writes 1 to it. Writing 0 leaves a bit unchanged.
An error reported in the same cycle as a write that clears its bit leaves the bit set. The cause
codes are listed below. Bit 0 and bits 31:13 are reserved.

.. list-table:: ERR_STATUS (0x020), write 1 to clear
   :header-rows: 1
   :widths: 10 24 66

   * - Bit
     - Cause
     - Set by
   * - 1
     - ``BAD_OP``
     - A front-side request whose operation is not load, store, atomic, acquire or release.
   * - 2
     - ``BAD_SCOPE``
     - A front-side request with scope 3.
   * - 3
     - ``BAD_AMO``
     - An atomic with an opcode from 8 to 15.
   * - 4
     - ``AMO_ALIGN``
     - A 64-bit atomic whose byte mask is not made of whole 8-byte pairs.
   * - 5
     - ``AMO_MASK``
     - An atomic whose byte mask is not made of whole words.
   * - 6
     - ``BAD_WAVE``
     - A front-side request whose wave slot is at or above the build's wave count.
   * - 7
     - ``UNSUPPORTED``
     - Reserved. It is never set.
   * - 8
     - ``LINK_DATA``
     - A data response beat from L2 with the error flag, including one of a returning atomic.
   * - 9
     - ``LINK_ACK``
     - An acknowledgement from L2 with the error flag, for any request kind (including
       ``LINK_SYS_ACQ`` and ``LINK_SYS_REL``).
   * - 10
     - ``LINK_TAG``
     - A response beat 0 or acknowledgement whose tag is not outstanding for its kind.
   * - 11
     - ``LINK_CREDIT``
     - A response beat that arrived while L2 held no response credit, whatever its tag or error
       flag.
   * - 12
     - ``LINK_BEAT``
     - A data response cut off by a beat that does not continue it, or a data beat with a nonzero
       beat index while no response is being assembled.

The front-side causes (bits 1 to 7) are reported only for requests that do not answer on a port of
their own. An illegal load returns with the error flag, and an illegal acquire or release completes
on its lane with the error flag, without setting the status.

Each response beat reports at most one cause, the first that applies in this order:
``LINK_CREDIT``, ``LINK_BEAT`` (a nonzero beat index while nothing is being assembled),
``LINK_TAG``, and then ``LINK_DATA`` for a data beat or ``LINK_ACK`` for an acknowledgement that
carries the error flag. A data response with the error flag on several beats reports ``LINK_DATA``
on each of them. A cut-off response reports ``LINK_BEAT`` alone, although it completes with the
error flag.

``ERR_INFO``, ``ERR_LINE_LO`` and ``ERR_LINE_HI`` record the first error after the status was clear.
They are written when an error is reported while every ``ERR_STATUS`` bit is clear (after this
cycle's write-one-to-clear), and they hold their value until that happens again. When a pipeline
error and a link error are reported in the same cycle, the pipeline error is recorded. A beat that
cuts off a response can report a cause of its own in the same cycle (for example ``LINK_TAG``).
Both status bits are set, and ``LINK_BEAT`` of the cut-off response is the one recorded.

Link errors record line address 0, except ``LINK_BEAT``. For a cut-off response it records the
line of the cut-off read or returning atomic. For a stray data beat it records the line of the
beat's tag when that is a read or returning atomic still waiting for its response, and 0
otherwise.

.. list-table:: ERR_INFO (0x024), read-only
   :header-rows: 1
   :widths: 12 20 12 56

   * - Bits
     - Field
     - Reset
     - Function
   * - 3:0
     - ``CAUSE``
     - 0
     - Cause code of the recorded error, as numbered in ``ERR_STATUS``.

.. list-table:: ERR_LINE_LO (0x028) and ERR_LINE_HI (0x02C), read-only
   :header-rows: 1
   :widths: 20 20 12 48

   * - Register and bits
     - Field
     - Reset
     - Function
   * - ``ERR_LINE_LO`` 31:0
     - ``LINE``
     - 0
     - Line address bits 31:0 of the recorded error.
   * - ``ERR_LINE_HI`` 8:0
     - ``LINE``
     - 0
     - Line address bits 40:32 of the recorded error.

The line address is the byte address shifted right by 7.

Interrupt
---------

``irq_o`` is a level output. It is high while ``CTRL.IRQ_EN`` is set and at least one
``ERR_STATUS`` bit is set. Clearing every status bit, or clearing ``IRQ_EN``, drops it in the next
cycle.

Event counters
--------------

The nine counters at 0x040 to 0x060 are 32 bits wide, count from zero after reset, wrap from
0xFFFFFFFF to zero and cannot be written. Each counts the events reported in a cycle, so a counter
changes by at most one per cycle, except ``CNT_LANES``, which adds the lane operations merged into
an open reduction entry in that cycle, counting a word for a 32-bit and a pair for a 64-bit
operation. The operation that opens an entry is not counted. An event is added one cycle after the
cycle that reports it, so a read returns the count of the events reported before the cycle ahead of
its access phase. A reduction message is reported in the cycle after it is on the request channel,
and a merge into an open reduction entry in the cycle after it is made. This one cycle is the whole
lag of ``CNT_REDUCE`` and ``CNT_LANES`` behind the other counters.

``CNT_HIT`` and ``CNT_MISS`` count legal loads only, so an illegal load is neither a hit nor a
miss. ``CNT_MERGE`` counts misses that joined an open MSHR, and every other miss sends a read.
``CNT_ACQUIRE`` and ``CNT_RELEASE`` count every completion sent on their lanes, illegal ones
included. ``CNT_SWEEP`` counts sweeper visits that took a pipeline slot.

Reset
-----

Reset clears the control fields to the values in the tables above, every status bit, the recorded
error and every counter.
