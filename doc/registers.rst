Churu-XBAR registers
====================

You configure and monitor Churu-XBAR through an APB4 slave on the block's own clock. Configuration registers are shadowed: you write the shadows, then write ``APPLY``, and every shadow reaches the live configuration at the second slot boundary after that write, all at once. Counters and port states are read directly. One interrupt line, ``irq``, reports port state changes, degraded ports, protocol errors and counter saturation.

The C header ``sw/chx_regs.h`` gives every address, field mask and shift below, with a macro for the per-port registers.

Bus protocol
------------

Every transfer, read or write, takes exactly one wait state. ``apb_pready`` is low in the first cycle of the access phase and high in the second, when ``apb_prdata`` and ``apb_pslverr`` are valid. Always wait for ``apb_pready``. ``apb_pprot`` is ignored.

A read returns the value the register held in the setup cycle, the cycle before the first access cycle. A write takes effect at the end of the first access cycle. Bits 1 and 0 of ``apb_paddr`` are ignored.

``apb_pstrb`` is honoured on every write to a read-write or write-one-to-clear register: byte ``k`` of the register is written only when ``apb_pstrb[k]`` is set. A write to a counter clears it whatever the data and strobes.

``apb_pslverr`` is raised, and the transfer has no effect, in these cases:

* a read or write of an unmapped address (read data is zero),
* a write to a read-only register (``ID``, ``VERSION``, ``PORT_STATE_0``, ``PORT_STATE_1``),
* a refused apply (see `Applying the configuration`_).

The slave accepts a transfer in the first cycle after reset ends. While the block is in reset, ``apb_pready`` is low.

Register map
------------

Addresses are byte addresses. Bits not listed read as zero and ignore writes.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ``ID``
     - RO
     - 0x434858NN
     - Block identity and build
   * - 0x0004
     - ``APPLY``
     - WO
     - 0
     - Copies every shadow to the live configuration; reads return zero
   * - 0x0008
     - ``LOOP_LATENCY``
     - RW shadow
     - 0x00000008
     - Loop latency ``L`` in slots
   * - 0x000C
     - ``EPSILON``
     - RW shadow
     - 0x00010080
     - Auction epsilon mode and values
   * - 0x0010
     - ``WEIGHT``
     - RW shadow
     - 0x04000001
     - Class shift and starvation boost
   * - 0x0014
     - ``AGE_THRESHOLD``
     - RW shadow
     - 0x00000100
     - Age in slots at which a VOQ is boosted
   * - 0x0018
     - ``VOQ_LIMIT``
     - RW shadow
     - 0x00000FFF
     - Largest accepted VOQ occupancy
   * - 0x001C
     - ``WINDOW``
     - RW shadow
     - 0x00080040
     - Error window thresholds
   * - 0x0020
     - ``FENCE_CTRL``
     - RW shadow
     - 0x00000000
     - Fence policy
   * - 0x0024
     - ``ADMIN_ENABLE``
     - RW shadow
     - 0x00000000
     - Administrative enable, one bit per port
   * - 0x0028
     - ``IRQ_STATUS``
     - W1C
     - 0x00000000
     - Interrupt causes
   * - 0x002C
     - ``IRQ_ENABLE``
     - RW
     - 0x00000000
     - Interrupt enables
   * - 0x0030
     - ``MATCHINGS``
     - counter
     - 0
     - Matchings committed
   * - 0x0034
     - ``CONVERGED``
     - counter
     - 0
     - Committed matchings that converged
   * - 0x0038
     - ``PRICE_SATURATIONS``
     - counter
     - 0
     - Cycles in which the auction saturated a price
   * - 0x0040
     - ``PORT_STATE_0``
     - RO
     - 0x00000000
     - Fence state of ports 0 to 15
   * - 0x0044
     - ``PORT_STATE_1``
     - RO
     - 0x00000000
     - Fence state of ports 16 to 31
   * - 0x004C
     - ``VERSION``
     - RO
     - 0x00000100
     - Release of the register map and RTL

Per-port registers
~~~~~~~~~~~~~~~~~~

Port ``p`` has its registers at ``0x1000 + 0x100 * p`` plus the offset below. Ports at or above ``NPORTS`` are unmapped, so the 8-port build ends at 0x17FF and the 32-port build at 0x2FFF.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - ``CREDIT_LIMIT``
     - RW shadow
     - 0x00400040
     - Credit limit of output ``p`` per class
   * - 0x40
     - ``CELLS_RX``
     - counter
     - 0
     - Cells delineated on the uplink
   * - 0x44
     - ``FORWARDED``
     - counter
     - 0
     - Cells forwarded from input ``p``
   * - 0x48
     - ``HEADER_ERRORS``
     - counter
     - 0
     - Uplink cells with a header error, granted or not
   * - 0x4C
     - ``MISMATCHES``
     - counter
     - 0
     - Granted slots whose data cell had a good header and a wrong destination, class or stamp
   * - 0x50
     - ``UNEXPECTED``
     - counter
     - 0
     - Data cells received in a slot without a grant
   * - 0x54
     - ``EMPTY_SLOTS``
     - counter
     - 0
     - Granted slots answered by an idle cell or by no cell
   * - 0x58
     - ``PAYLOAD_ERRORS``
     - counter
     - 0
     - Data cells with a bad CRC-32 or a PCS error on a payload word
   * - 0x5C
     - ``FRAMING_ERRORS``
     - counter
     - 0
     - Cuts of a cell or fragment by a start-of-cell inside it or a gap in its words, before or after its slot began (link drops are not counted)
   * - 0x60
     - ``FENCED``
     - counter
     - 0
     - Cells or grants of input ``p`` dropped because a port was not scheduled
   * - 0x64
     - ``PCS_ERRORS``
     - counter
     - 0
     - Cells with at least one word flagged by the PCS
   * - 0x68
     - ``PROTOCOL_ERRORS``
     - counter
     - 0
     - Protocol errors of port ``p``
   * - 0x6C
     - ``RECONCILES``
     - counter
     - 0
     - Reports of input ``p`` that repaired a VOQ's grant count
   * - 0x70
     - ``DROPPED_EDGES``
     - counter
     - 0
     - Matched edges of input ``p`` that commit dropped
   * - 0x74
     - ``HEADER_LOSSES``
     - counter
     - 0
     - Granted slots of input ``p`` whose fate is a header error, fragments cut late included

Fields
------

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Meaning
   * - ``ID``
     - 31:8
     - magic
     - 0x434858
     - "CHX" in ASCII
   * - ``ID``
     - 7:0
     - nports
     - ``NPORTS``
     - Number of ports of the build (8 or 32)
   * - ``VERSION``
     - 15:8
     - major
     - 1
     - Major release number
   * - ``VERSION``
     - 7:0
     - minor
     - 0
     - Minor release number
   * - ``APPLY``
     - 0
     - go
     - 0
     - Write 1 to copy the shadows to the live configuration
   * - ``LOOP_LATENCY``
     - 6:0
     - latency
     - 8
     - Slots from a grant's tx slot to its answer slot, 2 to 64
   * - ``EPSILON``
     - 0
     - constant_mode
     - 0
     - 0 fraction mode, 1 constant mode
   * - ``EPSILON``
     - 7:4
     - eps_shift
     - 8
     - Fraction mode: epsilon is ``max(1, Q* >> eps_shift)``
   * - ``EPSILON``
     - 28:16
     - eps_const
     - 1
     - Constant mode: epsilon is ``max(1, eps_const)``
   * - ``WEIGHT``
     - 3:0
     - hi_shift
     - 1
     - Left shift of the high-class estimate in a pair's weight
   * - ``WEIGHT``
     - 28:16
     - boost_add
     - 1024
     - Weight added to a boosted pair, saturating at 8191
   * - ``AGE_THRESHOLD``
     - 11:0
     - threshold
     - 256
     - Slots a nonzero VOQ waits before it is boosted
   * - ``VOQ_LIMIT``
     - 11:0
     - limit
     - 4095
     - Reported occupancies above this are clamped and counted as protocol errors
   * - ``WINDOW``
     - 10:0
     - degrade_threshold
     - 64
     - Errored cells in a 1,024-cell window that make a port DEGRADED
   * - ``WINDOW``
     - 26:16
     - clear_threshold
     - 8
     - Errored cells in a window at or below which a DEGRADED port returns to UP
   * - ``FENCE_CTRL``
     - 0
     - fence_on_degrade
     - 0
     - 1 sends a DEGRADED port to DOWN when a further window ends with at least ``degrade_threshold`` errored cells
   * - ``ADMIN_ENABLE``
     - ``NPORTS``-1:0
     - enable
     - 0
     - Bit ``p`` lets port ``p`` leave DOWN
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 0
     - state_change
     - 0
     - A port changed fence state
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 1
     - degraded
     - 0
     - A port entered DEGRADED
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 2
     - protocol_error
     - 0
     - A protocol error was counted on any port
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - 3
     - counter_saturation
     - 0
     - A counter reached 0xFFFFFFFF
   * - ``PORT_STATE_0``
     - 2p+1:2p
     - state of port ``p``
     - 0
     - 0 DOWN, 1 RESYNC, 2 UP, 3 DEGRADED, for ports 0 to 15
   * - ``PORT_STATE_1``
     - 2(p-16)+1:2(p-16)
     - state of port ``p``
     - 0
     - The same for ports 16 to 31; ports at or above ``NPORTS`` read as 0
   * - ``CREDIT_LIMIT``
     - 15:0
     - class 0
     - 64
     - Credit limit of class 0 (high) at output ``p``
   * - ``CREDIT_LIMIT``
     - 31:16
     - class 1
     - 64
     - Credit limit of class 1 (low) at output ``p``

Applying the configuration
--------------------------

A read of a shadow register returns the shadow, not the live value. The live configuration drives the block and changes only through ``APPLY``.

When you write ``APPLY`` with bit 0 set (and ``apb_pstrb[0]`` set), the slave checks the request in the first access cycle. An accepted apply takes effect at the second slot boundary after that cycle: if the first access cycle is in slot ``s``, whatever its phase, the live configuration holds its old values up to cycle ``4s + 7`` and the new values from cycle ``4s + 8``. Every field changes at that one clock edge, in every unit that keeps a copy of it. The apply takes the shadows as they stood before the ``APPLY`` write, and a shadow write that follows it waits for the next apply. A write to ``APPLY`` with bit 0 clear does nothing.

You can apply again before an earlier apply has taken effect. An apply accepted in slot ``s + 1`` takes effect from cycle ``4s + 12``, so the fields of the earlier apply drive the block for exactly one slot. Two applies accepted in one slot act as one.

The apply is refused, with ``apb_pslverr`` and no effect, when:

* the ``LOOP_LATENCY`` shadow is outside 2 to 64, or
* the ``LOOP_LATENCY`` shadow differs from the latency of the last accepted apply (the live latency if none is waiting) while any grant is in flight, or while any port is not DOWN in the first access cycle or in any of the three cycles before it.

The three cycles cover a grant that the scheduler decided before its ports left the scheduled set, because such a grant is counted in flight only from the cycle after it is issued. If you read every port DOWN in ``PORT_STATE_0`` and ``PORT_STATE_1`` and then write ``LOOP_LATENCY`` before the apply, the wait has always passed. After a reset no wait is needed. A refused apply leaves the shadows as they are, so you can correct them and apply again. To change the loop latency, clear ``ADMIN_ENABLE`` and apply, wait until every port reads DOWN in ``PORT_STATE_0`` and ``PORT_STATE_1`` and the grants already issued have reached their answer slots (``L`` slots after the last grant), then write ``LOOP_LATENCY`` and apply. An apply that changes the loop latency also clears the grant history of the slot controller when it takes effect. Other fields can be applied at any time, with traffic running.

Counters
--------

Counters are 32 bits and saturate at 0xFFFFFFFF. Any write to a counter clears it. An event in the same cycle as the clearing write is counted after the clear, so no event is lost. A counter that reaches 0xFFFFFFFF at the end of cycle ``c`` sets ``IRQ_STATUS.counter_saturation`` at the end of cycle ``c+1``. A read whose setup cycle is ``c+1`` returns the saturated count with the bit still clear.

``PROTOCOL_ERRORS`` of port ``p`` counts three kinds of event, each once: a report in the uplink of port ``p`` that names a port at or above ``NPORTS``, a report in that uplink whose occupancy is above ``VOQ_LIMIT``, and a freed count from that uplink that is refused because it would put freed ahead of granted. Each is counted. For the uplink cell that enters the crossbar in slot ``s``, a refused freed count is counted at the end of cycle ``4s + 3``, an error in report A at the end of cycle ``4s + 5`` and an error in report B at the end of cycle ``4s + 6``, so a read whose setup cycle follows that cycle includes it.

``MATCHINGS`` and ``CONVERGED`` count a matching, and ``DROPPED_EDGES`` the edges commit dropped from it, at the end of the cycle in which it is on ``trace_valid``. For a matching delivered to commit in slot ``m`` that is cycle ``4m + 11``, so a read whose setup cycle is ``4m + 12`` or later includes it and a read whose setup cycle is ``4m + 11`` does not.

``HEADER_ERRORS`` counts every uplink cell with a header error, whether or not the slot was granted. A header error in a granted slot also writes the grant off, but it is counted once.

``HEADER_LOSSES`` counts the granted slots of input ``p`` whose fate is a header error. This includes a granted slot taken by a fragment that is cut after its slot has begun, which the receive link counts only in ``FRAMING_ERRORS`` when a framing error cut it and in none of its error counters when ``pcs_rx_link_up`` low cut it. A header error in a slot without a grant, or in a fenced slot, is not counted here. Each granted slot is counted once, in exactly one of ``FORWARDED``, ``EMPTY_SLOTS``, ``MISMATCHES``, ``HEADER_LOSSES`` and ``FENCED``, so you can reconcile a port's grants from these five counters. Note that ``FENCED`` also counts data cells that arrive without a grant while the input is not scheduled.

Interrupts
----------

A cause sets its bit in ``IRQ_STATUS`` whatever ``IRQ_ENABLE`` holds. ``state_change`` and ``degraded`` are set at the end of the first cycle in which ``PORT_STATE_0`` or ``PORT_STATE_1`` shows the new state, so a read of ``IRQ_STATUS`` whose setup cycle is that cycle still returns the bit clear. ``protocol_error`` is set at the end of the cycle in which ``PROTOCOL_ERRORS`` counts the error. Write 1 to a bit of ``IRQ_STATUS`` to clear it. A cause in the same cycle as the clearing write keeps the bit set; for ``counter_saturation`` that cycle is the one after the counter reached 0xFFFFFFFF. ``irq`` is high while any bit is set in both ``IRQ_STATUS`` and ``IRQ_ENABLE``.
