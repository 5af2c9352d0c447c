Churu-XBAR interface specification
===================================

Churu-XBAR is an input-queued cell crossbar. Line cards send fixed 256-byte cells over full-duplex fabric links. A central scheduler grants each card one cell per slot on the strength of the occupancy reports that the cards put in every uplink header. The card answers a grant exactly L slots later, and the crossbar routes the answer by the grant that it expects. The scheduler is an interleaved epsilon-auction as described in the reference paper on iterative scheduling algorithms (Section II-B, with the memory of Section II-E and the constant epsilon of Section II-D), followed by a round-robin fill of idle pairs.

One parameter, ``NPORTS``, selects the build. The large build has 32 ports and the small build 8. Everything in this document applies to both unless a build is named.

Clock, reset and slots
----------------------

The block has one clock (480 MHz, 2.083 ns) and one active-low reset, ``rst_n``. ``rst_n`` is asserted asynchronously and released through a three-stage synchronizer, so the logic leaves reset three rising edges after ``rst_n`` rises. A reset returns every register of the block to its reset value: every port is DOWN, every counter is zero, the configuration takes its reset values, and no grant is in flight.

Cycles are counted from the first rising edge at which the logic is out of reset (cycle 0). A slot is four cycles. Slot ``s`` is cycles ``4s`` to ``4s+3`` and the phase of cycle ``c`` is ``c mod 4``. Slot numbers wrap at 2\ :sup:`16`. Stamps are slot numbers mod 256.

While the block is in reset, ``pcs_tx_valid``, ``irq`` and ``trace_valid`` are low and the receive ports are ignored. ``pcs_tx_data`` is zero while the block is in reset and in cycles 0 to 2 after it. The first downlink cell after a reset starts in cycle 3 with ``pcs_tx_sop``, so no word of a cell that the reset cut is ever sent.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low
   * - ``pcs_rx_valid``
     - in
     - NPORTS
     - A receive word is present on the port
   * - ``pcs_rx_sop``
     - in
     - NPORTS
     - The word is word 0 of a cell
   * - ``pcs_rx_error``
     - in
     - NPORTS
     - The PCS flags the word as errored
   * - ``pcs_rx_link_up``
     - in
     - NPORTS
     - The PCS has lock
   * - ``pcs_rx_data``
     - in
     - NPORTS x 512
     - Receive word, port ``p`` in bits ``512p+511 .. 512p``
   * - ``pcs_tx_valid``
     - out
     - NPORTS
     - A transmit word is present (high in every cycle out of reset)
   * - ``pcs_tx_sop``
     - out
     - NPORTS
     - The word is word 0 of a cell
   * - ``pcs_tx_data``
     - out
     - NPORTS x 512
     - Transmit word
   * - ``apb_paddr``
     - in
     - 16
     - APB4 address (byte address, bits 1:0 ignored)
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``apb_pstrb``
     - in
     - 4
     - APB4 byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``apb_prdata``
     - out
     - 32
     - APB4 read data
   * - ``apb_pready``
     - out
     - 1
     - APB4 ready
   * - ``apb_pslverr``
     - out
     - 1
     - APB4 error
   * - ``irq``
     - out
     - 1
     - Interrupt, active high, level
   * - ``trace_valid``
     - out
     - 1
     - A matching and its grants are on the trace ports (one cycle in each slot that strobes a delivered matching)
   * - ``trace_slot``
     - out
     - 16
     - The tx slot that carries the grants
   * - ``trace_context``
     - out
     - 2
     - Auction context that produced the matching
   * - ``trace_converged``
     - out
     - 1
     - Every scheduled input held an output at the end of the matching
   * - ``trace_epsilon``
     - out
     - 13
     - Epsilon used by the matching
   * - ``trace_match_valid``, ``trace_match_output``
     - out
     - NPORTS, NPORTS x 5
     - Pre-fill auction matching, per input, output 0 for an input that holds no output
   * - ``trace_match_weight``
     - out
     - 18
     - Sum of the snapshot weights of the pre-fill matching
   * - ``trace_grant_valid``, ``trace_grant_output``, ``trace_grant_class``
     - out
     - NPORTS, NPORTS x 5, NPORTS x 1
     - Final grants, per input

Cell format
-----------

A cell is four 512-bit words. Byte ``k`` of a cell is in word ``k / 64``, bits ``8(k mod 64)+7 .. 8(k mod 64)``. Bytes 0 to 15 are the header and bytes 16 to 255 the payload.

The header fields occupy bytes 0 to 13. Header bit ``8k+j`` is bit ``j`` of byte ``k``, so the fields form a 112-bit little-endian value ``H``. Bytes 14 and 15 hold the CRC-16/CCITT-FALSE (polynomial 0x1021, initial value 0xFFFF, no reflection, no final XOR) of bytes 0 to 13, high byte in byte 14.

Bytes 16 to 251 of a data cell are the card's own data. Bytes 252 to 255 hold the CRC-32 of bytes 16 to 251 as ``zlib.crc32`` computes it, least significant byte first. The fabric checks it on data cells only and never rewrites the payload. Idle cells carry a zero payload and are never CRC-32 errors.

Uplink header (card to fabric)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits of H
     - Field
     - Meaning
   * - 111:110
     - reserved
     - Zero
   * - 109:108
     - type
     - 0 idle, 1 data; 2 and 3 are header errors
   * - 107:103
     - dest
     - Output port of a data cell
   * - 102
     - class
     - 0 high, 1 low
   * - 101:94
     - stamp
     - Answer stamp copied from the grant
   * - 93
     - report A valid
     -
   * - 92:88
     - report A port
     - Output port of the reported VOQ
   * - 87
     - report A class
     -
   * - 86:75
     - report A occupancy
     - Cells in the VOQ
   * - 74:63
     - report A grant count
     - Grants served with a data cell, cumulative mod 4096
   * - 62:32
     - report B
     - Same layout as report A, 31 bits lower
   * - 31:16
     - freed, class 1
     - Cumulative freed-cell count of the card as egress, mod 65536
   * - 15:0
     - freed, class 0
     -

Every uplink cell, idle or data, carries reports and freed counts.

Downlink header (fabric to card)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits of H
     - Field
     - Meaning
   * - 111:92
     - reserved
     - Zero
   * - 91:90
     - type
     - 0 idle, 1 data
   * - 89:85
     - source
     - Input port of a data cell, zero on idle cells
   * - 84
     - class
     - Class of a data cell, from the grant
   * - 83
     - mark degraded
     - The input port was DEGRADED in cycle ``4s + 4``, where ``s`` is the slot in which the cell entered the crossbar
   * - 82
     - mark PCS error
     - A payload word of the cell carried a PCS error
   * - 81
     - mark CRC error
     - The payload CRC-32 failed at the fabric
   * - 80
     - grant valid
     - The card is granted
   * - 79:75
     - grant port
     - Output port of the granted VOQ
   * - 74
     - grant class
     -
   * - 73:66
     - grant stamp
     - Answer slot mod 256
   * - 65:64
     - fence state
     - 0 DOWN, 1 RESYNC, 2 UP, 3 DEGRADED
   * - 63:48
     - delivered, class 1
     - Cells of the class forwarded to this card, cumulative mod 65536, this cell included
   * - 47:32
     - delivered, class 0
     -
   * - 31:16
     - freed, class 1
     - Freed count of this card as the fabric last accepted it
   * - 15:0
     - freed, class 0
     -

Idle downlink cells carry the control fields (grant, fence state, counts), zero source, class and marks, and a zero payload. A header without a grant has all grant fields zero. The fence state and freed counts in the header of tx slot ``t`` are those of cycle ``4t + 1``.

Timing at the pins
------------------

Transmit
~~~~~~~~

Every port sends one cell in every slot. Word ``k`` of the cell of tx slot ``t`` is on ``pcs_tx_data`` in cycle ``4t + 3 + k``, with ``pcs_tx_sop`` high with word 0.

Receive and alignment
~~~~~~~~~~~~~~~~~~~~~

A card may start its cells at any of the four phases, but it keeps its phase while its port is out of DOWN. A cell whose word 0 is on the receive pins in cycle ``c`` enters the crossbar in slot ``s = ceil((c + 2) / 4)``, so word 0 must arrive in one of cycles ``4s-5`` to ``4s-2``. A card at phase ``p`` (0 to 3) puts word 0 of the cell for slot ``s`` in cycle ``4s-2-p``. Words 1 to 3 must follow in the next three cycles with ``pcs_rx_valid`` high. A start-of-cell inside a cell, or a cell whose words are not back to back, is a framing error and the cell is discarded. A discarded cell is not checked for a header error, so it counts only as a framing error. Every cut counts as one framing error, so a stray start-of-cell counts two when the words it opens are cut in turn by the next start-of-cell, and up to four framing errors can end in one slot. A framing error found after the cell's slot has begun (word 2 or 3 of a cell at phase 0, word 3 of a cell at phase 1) cannot stop the cell: its words from the cut on are sent as zero, and the cell is marked with a CRC error and a PCS error. It is counted as a framing error, and as a payload error if its header was good and it is a data cell. It is never counted as a header error. When such a cell is the fragment that a stray start-of-cell opened, its header is not a real one, so its slot usually takes the fate of a header error (the grant is written off). It counts in ``FRAMING_ERRORS`` and, in a granted slot, in ``HEADER_LOSSES``, but never in ``HEADER_ERRORS``. A cell cut late takes its slot, so it counts in ``CELLS_RX``, and a discarded cell does not. It counts in ``PCS_ERRORS`` when the PCS flagged a word of it that arrived before the cut. The marks that the fabric puts on a cell cut late are not PCS flags at the receive pins, so they do not count in ``PCS_ERRORS``.

While ``pcs_rx_link_up`` is low the receive words are ignored. A cell that this cuts is discarded or cut late by the rules above but is not counted in ``FRAMING_ERRORS``. The slot of a cell that this discards adds one to the run of lost headers (Fence).

Loop contract
~~~~~~~~~~~~~

The loop latency ``L`` is a register, from 2 to 64 slots. A grant in the downlink header of tx slot ``t`` names answer slot ``t + L`` and carries the stamp ``(t + L) mod 256``. The granted card answers so that its cell enters the crossbar in slot ``t + L``: a data cell of the granted VOQ carrying the stamp, or an idle cell if that VOQ is empty. With the downlink start-of-cell of tx slot ``t`` in cycle ``d = 4t + 3``, a card with phase ``p`` (0 to 3) puts word 0 of its answer on the receive pins in cycle ``d + 4L - 5 - p``. At ``L = 2`` that leaves no reaction cycle for phase 3, so cards at phase 3 need ``L >= 3``.

The reports in the uplink cell that enters in slot ``s`` reflect the VOQ after the card has served every grant whose answer slot is at most ``s``, and none later. A report's grant count is the card's cumulative count of grants it served with a data cell for that VOQ, mod 4096.

A grant needs a nonzero estimate as commit sees it. For the grants of tx slot ``t`` that is the estimate after the reports of slot ``t - 4``, less the grants of the VOQ that commit issued or decided for tx slots ``t - 3`` to ``t - 1``. The reports of slots ``t - 3`` to ``t - 1`` are applied before the grant is charged. When one of them lowers the estimate, which happens only after a served cell that the fabric did not forward, the estimate can fall below zero at the grant, and the grant is answered with an idle cell unless a new cell has arrived.

The fabric therefore charges no more grants against a report than the occupancy it carried, apart from the three grants decided before commit sees it, and those are in flight when they are charged. ``(G - C) mod 4096`` stays at or below the larger of ``VOQ_LIMIT`` and the grants in flight (at most ``L + 1``). Both are below the grant count modulus, so the count never wraps ahead of the card, however many reports of a VOQ are lost in a row. A VOQ limit at or above the modulus would let the fabric grant a cell twice.

A data cell that the card served and the fabric did not forward (a header error, a mismatch, or an answer outside its slot) leaves the estimate one cell high until the fabric accepts the next report of that VOQ. A grant issued on that excess is answered with an idle cell and counted as an empty slot, so no cell is lost uncounted and none is forwarded twice. Note that the write-off of such a grant restores the excess, so the missing cell can be granted again in every loop until commit sees the report (the grants of tx slots up to ``r + 3`` for a report in slot ``r``). On the 32-port build, where a VOQ can go 32 slots between reports, one late cell at ``L = 3`` cost five empty slots besides its own. A grant lost on the downlink is answered idle and written off at its answer slot, so the estimate is low by one until then and never high. Once a report is accepted, the estimate equals the card's occupancy less the grants still in flight, or zero if those are more.

Every VOQ is reported at least once every 32 slots. Report A walks the card's VOQs round-robin. On the 32-port build report B walks the other half of the VOQs round-robin. On the 8-port build report A covers all 16 VOQs every 16 slots and report B reports the VOQ with the oldest unreported change. A full report round is 16 slots on the 8-port build and 32 on the 32-port build.

A card computes its freed count per class as the last delivered count it read from a good downlink header minus the cells of that class it still holds.

Fate of a cell
--------------

The fabric looks at the cell that enters the crossbar in each slot on each input and at the grant it expects for that slot.

.. list-table::
   :header-rows: 1

   * - Case
     - Fate
     - Counter
   * - Data cell, good header, destination, class and stamp match the grant
     - Forwarded by the grant to its output in the next tx slot
     - forwarded (input), delivered (output)
   * - Bad CRC-16, a PCS error on word 0, or a reserved type
     - Dropped; its reports and freed counts are discarded; a grant for the slot is written off and its credit returned
     - header error, and header loss (input) in a granted slot
   * - Good header, but destination, class or stamp differ from the grant
     - Dropped; grant written off, credit returned
     - mismatch
   * - Data cell with no grant
     - Dropped
     - unexpected
   * - Idle cell or no cell in a granted slot
     - Grant written off, credit returned, the output sends an idle cell
     - empty slot
   * - Data cell with bad CRC-32 or a PCS error on words 1 to 3 or on the payload of word 0
     - Forwarded unchanged, marked in the downlink header
     - payload error
   * - Start-of-cell inside a cell, or words not back to back
     - Discarded
     - framing error
   * - Data cell from, or granted to, a port that is not scheduled
     - Dropped; credit returned. The grant is written off unless the header is good and its destination, class and stamp match the grant, because the card then served it
     - fenced

Every granted slot has exactly one fate, taken from the first of these that applies:

#. fenced, when the input or the granted output is not scheduled,
#. empty slot, when no cell entered,
#. header error,
#. empty slot, when the cell is idle,
#. forwarded, when the data cell matches the grant,
#. mismatch.

A slot without a grant counts a data cell with a good header as unexpected, or as fenced when the input is not scheduled. The fate of answer slot ``s`` uses the fence states of cycle ``4s``, so a fence transition at the start of slot ``s`` applies from slot ``s + 1``. For example, a data cell with no grant from a port that is not scheduled is fenced, and an idle cell, no cell, a header error or a mismatch in a reclaimed slot are fenced too, with the grant written off.

The fate counters (``FORWARDED``, ``EMPTY_SLOTS``, ``MISMATCHES``, ``HEADER_LOSSES``, ``UNEXPECTED`` and ``FENCED``) count at most one fate a slot, and every granted slot counts in exactly one of them, ``HEADER_LOSSES`` taking the granted slots whose fate is a header error. ``CELLS_RX``, ``HEADER_ERRORS``, ``PAYLOAD_ERRORS``, ``FRAMING_ERRORS`` and ``PCS_ERRORS`` count at the receive link whatever the fate. A header error in a reclaimed slot is therefore counted as a header error and as fenced, and a data cell with a good header and a payload error counts as a payload error whether it is forwarded, mismatched, unexpected or fenced.

Reports whose port is at or above ``NPORTS``, reports with an occupancy above the VOQ limit, and freed counts that would put freed ahead of granted are protocol errors. An occupancy above the limit is clamped to the limit and used; the other two are refused.

Scheduling
----------

VOQ tracking
~~~~~~~~~~~~

For every VOQ ``(input i, output o, class c)`` the fabric keeps ``Q`` (the last reported occupancy, clamped to the VOQ limit), ``C`` (the last reported grant count), ``G`` (grants charged, mod 4096), ``F`` (grants whose answer slot has not passed), the age stamp ``T`` and a boost flag. The estimate is ``max(0, Q - ((G - C) mod 4096))``.

* A grant increments ``G`` and ``F``.
* At the answer slot ``F`` decrements. If the slot was neither forwarded nor served by a matching data cell that the fence dropped, ``G`` decrements (write-off).
* A report first clamps the occupancy. Then, if ``(G - C') mod 4096`` differs from ``F``, where ``C'`` is the grant count carried by the report, ``G`` becomes ``C' + F`` and a reconcile is counted. ``Q`` and ``C`` then take the report's values.
* In one slot, a port's events are applied in the order: the answer of that slot, report A, report B, then the grant that commit issues in that slot. For slot ``s`` they are applied in cycles ``4s + 2`` (answer), ``4s + 3`` (report A), ``4s + 4`` (report B) and ``4s + 5`` (grant).
* Reports A and B may name the same VOQ. B is then applied to the record that A left, so the pair reconciles at most once.
* A port's events fall in consecutive cycles, and the grant of slot ``s`` is followed in the next cycle by the answer of slot ``s + 1``, so one VOQ can see an event in every cycle. Every event reads the record as all earlier events left it.
* ``T`` is set to the current slot when the estimate rises from zero and when the VOQ is granted. The current slot is the slot of the cycle in which the event is applied, so report B and the grant of slot ``s`` use slot ``s + 1``. At every event on the VOQ the boost flag is computed again from the values that the event leaves: it is set when the estimate is nonzero and ``(now - T) mod 4096`` is at least the age threshold, and cleared otherwise. An event that sets ``T`` therefore leaves an age of 0, so it clears the flag unless the threshold is 0, and with a threshold of 0 every VOQ with a nonzero estimate is boosted. Note that the age wraps after 4,096 slots, so a VOQ that waits that long without a grant is not boosted again until its age reaches the threshold once more.

Reports are applied whatever the fence state of the port, so the tracker is current when a port enters RESYNC. A reset clears every VOQ record, so after a reset the first accepted report of a VOQ with a nonzero grant count counts one reconcile, also on a port that is DOWN.

When a port enters RESYNC at the start of slot ``s``, every VOQ of that input counts as unreported from cycle ``4s + 1``. Until the VOQ's next accepted report (report A of slot ``s`` at the earliest), every event on it takes the estimate as zero, and the record itself is kept. The first such report that leaves a nonzero estimate therefore sets ``T``.

Entering RESYNC does not change what a VOQ shows. Its live estimate and boost flag keep the values that its last event left until its first event from cycle ``4s + 1`` on. An answer or a grant then leaves an estimate of zero and a clear boost flag, and a report leaves the values computed from the report. While the port is not scheduled its row weighs zero and commit grants it nothing, so the kept values have no effect. They can still be used for one cycle at readmission. When report A of slot ``u - 1`` (applied in cycle ``4u - 1``) completes the port's round, the port is UP from cycle ``4u + 1`` but the report is live only from cycle ``4u + 2``, so the weight matrix of cycle ``4u + 2`` is computed from the values that VOQ kept. Report B of slot ``u - 1``, applied in cycle ``4u``, counts toward the round from the boundary of slot ``u + 1``.

An event uses the age threshold and the VOQ limit that are live in the cycle in which it is applied. If the new configuration is live from cycle ``4s``, report A of slot ``s - 1`` (applied in ``4s - 1``) is clamped to the old limit and judged against the old threshold, and report B and the grant of slot ``s - 1`` take the new ones. A ``Q`` held above the new limit is kept until the VOQ's next report.

The estimate and boost flag that an event leaves are the live values from three cycles after the cycle in which the event is applied. For example, report A of slot ``s`` is live from cycle ``4s + 6`` and the grant that commit issues in slot ``s`` from cycle ``4s + 8``. The boost flag changes only at events on the VOQ.

Weights and epsilon
~~~~~~~~~~~~~~~~~~~

A class counts toward a pair's weight only while the output has credit for it. The weight of pair ``(i, o)`` is ``min(8191, (q_hi << hi_shift) + q_lo)`` over the counted classes, plus ``boost_add`` (saturating at 8191) if a counted class is boosted and has a nonzero estimate. Rows and columns of ports that are not scheduled weigh zero.

The weight matrix shown in cycle ``x`` is computed from the live estimates and boost flags of cycle ``x - 1``, the credit and the scheduled mask of cycle ``x - 1``, and ``boost_add`` of cycle ``x - 1``. The capped pair cell counts shown in cycle ``x`` use the same live estimates and the same credit. An event therefore reaches the weight matrix four cycles after it is applied, one cycle after it reaches the live estimate. For example, the grant that commit issues in slot ``s`` is in the weight matrix from cycle ``4s + 9``.

The high-class term, ``min(8191, q_hi << hi_shift)``, is held for every pair. Every tracker event on the pair's high-class VOQ recomputes it, in the cycle before the estimate that the event leaves becomes live. This includes an event that leaves the estimate unchanged, such as a forwarded answer or a report that repeats the estimate. An event on the low-class VOQ does not recompute it. In addition, in every cycle ``c`` a sweep recomputes it for output ``(c + i) mod NPORTS`` of row ``i``. A term recomputed in cycle ``c`` uses the ``hi_shift`` of cycle ``c`` and is used in the weight from cycle ``c + 2``. After ``hi_shift`` changes, a pair's weight can still be computed with the old shift for up to ``NPORTS + 1`` cycles, and every weight uses the new shift after that.

``Q*`` is the maximum of the weight matrix. In fraction mode epsilon is ``max(1, Q* >> eps_shift)``; in constant mode it is ``max(1, eps_const)``.

Epsilon in cycle ``x`` is computed from ``Q*`` of the weight matrix of cycle ``x - 4`` on the 8-port build and ``x - 6`` on the 32-port build, and from the epsilon fields of cycle ``x - 1``.

Auction
~~~~~~~

Four contexts share one four-stage datapath. The cycle of the 16-cycle frame is ``4 (slot mod 4) + phase``. Context ``k`` starts its matchings in frame cycle ``5k mod 16`` and runs one iteration every four cycles, four iterations a matching, back to back. When a matching starts, the context latches the weight matrix (its snapshot), epsilon and the scheduled mask, unassigns every input and keeps its prices from its previous matching. The latch takes the values of the cycle before the start (frame cycle ``5k - 1 mod 16``). After reset, contexts 1, 2 and 3 start their first matchings in cycles 5, 10 and 15 and context 0 in cycle 16.

Snapshot discount: a pair weighs zero in the snapshot if the cells of its counted classes number no more than the other three contexts' inputs assigned to that pair in the latch cycle. The cell count reaches the auction capped at 3, and a capped count of 3 stands for three or more, so it is never discounted. An assignment counts from the cycle after the iteration that made it: a context whose matching started in cycle ``y`` shows, in cycle ``x``, its assignment after ``floor((x - y) / 4)`` iterations (at most four), and a context whose next matching starts in cycle ``x`` still shows its previous matching's final assignment. A context that has not started since reset holds no assignment.

One iteration of context ``k`` with rotation pointer ``r`` works as follows. Every unassigned scheduled input ``i`` bids.

1. For every scheduled output ``j``, the value is ``W[i][j] - p[j]`` (signed).
2. The input's choice ``j*`` is the output of largest value. Among equal values the first output at or after ``(r + i) mod NPORTS`` in the cyclic order wins, so each input starts its tie order at its own offset and equal values give a perfect matching in the first iteration. ``v`` is that value and ``u`` is the largest value over the other scheduled outputs.
3. The increment is ``v - u + epsilon``. With one scheduled output the increment is ``max(v, 0) + epsilon``.
4. Every output that receives bids takes the largest increment; equal increments go to the first input at or after ``r`` in the order ``r, r+1, ..., NPORTS-1, 0, ...``. The output's price becomes ``p[j] + increment``, saturated at 2\ :sup:`18` - 1. An iteration in which at least one price saturates counts once in PRICE_SATURATIONS. The winner is assigned to the output and the previous owner, if any, becomes unassigned.

In the first iteration of a matching, the minimum price over the scheduled outputs at the start of the matching (zero if there are none) is subtracted from every output's price after step 4, with a floor at zero. A matching has converged when every scheduled input holds an output after the fourth iteration. A context's pointer ``r`` is the number of matchings it started since reset before this one, mod ``NPORTS``, so its first matching uses ``r = 0``. Prices reset to zero.

While the scheduled set holds still, renormalization keeps every price below 114,674, which is seven bid steps of 16,382 (the largest weight plus the largest epsilon), because the next matching takes the lowest price's rise off again. A price saturates only when the scheduled set changes between a context's matchings, so you should not expect ``PRICE_SATURATIONS`` to count in normal operation.

When every port is scheduled, every pair weighs the same and a context's prices are equal at the start of a matching, input ``i`` bids for output ``(r + i) mod NPORTS`` in the first iteration. Every output then takes one bid of increment ``epsilon``, the matching converges in that iteration with input ``i`` on output ``(r + i) mod NPORTS``, and the renormalization takes the common rise off again, so the prices stay equal. Each pair is then matched in exactly one of any ``NPORTS`` consecutive matchings of a context. With every pair eligible at commit, each pair is granted exactly four times in any ``4 NPORTS`` consecutive tx slots. Prices that differ when the weights become equal can stay apart, and the matchings then need not converge.

Finished matchings are delivered to commit at phase 3, one a slot, in the order in which they finish. A matching that starts in cycle ``s`` is delivered in the first phase-3 cycle at or after ``s + 16``. It carries the context, the converged flag, the latched epsilon and its weight, the sum of the snapshot weights of its assigned pairs. An input that holds no output is delivered with output 0.

Commit
~~~~~~

Commit turns the matching it receives at phase 3 of slot ``m`` into the grants of tx slot ``m + 3``. It decides a matching in eight cycles and takes one every slot, so two matchings are in flight: the matching of slot ``m + 1`` makes its edge check before the grants of slot ``m`` are strobed and counted.

1. Edge check. For each matched input ``i`` with output ``o``, a class is eligible when its live estimate, less the grants commit issued for that VOQ that the estimate does not yet include and less the grant that the matching of slot ``m - 1`` decided for it, is nonzero, the output has credit for the class after the grant that the matching of slot ``m - 1`` decided there, and both ports are scheduled. Commit picks a boosted eligible class first, then high, then low. An edge with no eligible class is dropped and counted.
2. Fill. Inputs and outputs left idle are matched by two iterations of round-robin request, grant and accept over eligible pairs. Outputs grant the first requesting input at or after their grant pointer, inputs accept the first granting output at or after their accept pointer, and both pointers move one past the partner only on first-iteration accepts. The class is chosen as in the edge check.

The edge check and the fill read the live estimates, credit and scheduled set of cycle ``4m + 4`` and the boost flags of cycle ``4m + 3``, which a grant issued in slot ``m - 1`` has not yet cleared. At that cycle the grants of slot ``m - 1`` are decided but not counted: the credit counts them at the end of cycle ``4m + 7``, and the estimate less commit's own grants takes them off only from the capture of slot ``m + 1``. The matching of slot ``m - 1`` grants at most one cell per VOQ and one per output, so commit forms every edge and pair flag in two forms, as if that matching granted nothing there and as if it took one cell there: the estimate less the own grants must be above zero or above one, and the output must have credit for one cell (``credit_available``) or for two (``credit_available_two``) in the class. Each flag takes the form that the grant of slot ``m - 1`` on its VOQ and on its output and class selects. That grant is taken as the matching decided it, before the mask of its strobe below, so a grant that the mask removes has still been taken off for the matching of slot ``m``. The first-iteration accepts of slot ``m - 1`` move the fill pointers before the fill of slot ``m`` reads them. Apart from the boost flags, the grants are therefore those that commit would issue if the grants of slot ``m - 1`` had been counted before cycle ``4m + 4``.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``4m + 3``
     - Capture of the matching and of the boost flags; estimates compared with the own grants issued so far, and with one more
   * - ``4m + 4``
     - Both credit flags; the edge check reads its inputs of this cycle
   * - ``4m + 5``
     - Edge and pair flags in both forms; the edges and first-iteration grants of slot ``m - 1`` choose between the forms
   * - ``4m + 6``
     - The second-iteration grants of slot ``m - 1`` choose between the forms; first-iteration grant
   * - ``4m + 7``
     - First-iteration accept
   * - ``4m + 8``
     - Second-iteration grant
   * - ``4m + 9``
     - Second-iteration accept; the pointers move
   * - ``4m + 10``
     - Grant encode and mask with the scheduled set
   * - ``4m + 11``
     - Grant strobe; ``trace_valid``, and ``MATCHINGS``, ``CONVERGED`` and ``DROPPED_EDGES`` count

The edge check and the fill of the matching delivered in slot ``m`` use the scheduled set that the fence shows in cycles ``4m + 3`` and ``4m + 4``, which is the same in both, and the grant set is masked again with the scheduled set of cycle ``4m + 10`` before it is strobed in cycle ``4m + 11``. The fence shows a new state from the second cycle of a slot. A port that enters the scheduled set at the start of slot ``u``, as at readmission, is therefore first granted in tx slot ``u + 3``. A port that leaves it at the start of slot ``u`` is granted for the last time in tx slot ``u``. In tx slots ``u + 1`` and ``u + 2`` its matching edges are dropped and counted, and its fill grants are removed with no second fill.

The matching, its grants and its counts are on the trace ports, and counted in ``MATCHINGS``, ``CONVERGED`` and ``DROPPED_EDGES``, in its strobe cycle ``4m + 11``, so a read whose setup cycle is ``4m + 12`` or later includes it. A slot in which no matching arrived has no ``trace_valid`` pulse and is not counted in ``MATCHINGS``.

Every grant set is a partial permutation: at most one grant per input and per output. Commit issues a grant set in every slot, empty when no matching arrived.

Credit
~~~~~~

Per output and class the fabric keeps 16-bit wrapping counts ``granted``, ``delivered`` and ``freed``, and a configured limit. Available credit is ``limit - ((granted - freed) mod 65536)``; a class has credit while it is positive. ``granted`` rises at every grant and falls when a granted cell is not forwarded. ``delivered`` rises at every forwarded cell. ``freed`` takes the count from every good uplink header of the egress card unless that would put it ahead of ``granted``. ``granted`` is never restarted. In a slot the answers are applied first, the freed counts of the slot's uplink headers a cycle later, and commit's grants last, each in its own cycle. A freed count is therefore compared with ``granted`` as the slot's answers left it and before the slot's grants.

For slot ``s`` the answers are counted at the end of cycle ``4s + 1``, the freed counts of the uplink cells that entered in slot ``s`` are checked in cycle ``4s + 2``, and the grants that commit issues in slot ``s`` are counted at the end of cycle ``4s + 3``. A freed count is ahead of ``granted`` when ``(freed - granted) mod 65536`` is between 1 and 32767, so a count equal to ``granted`` is taken, and a count is never refused for being lower than the last freed count. The two classes are checked separately, so a class that is ahead is refused while the other class is taken. A header with one or both classes refused counts one protocol error. Freed counts are taken whatever the fence state of the egress port.

``credit_available_two`` shows, per output and class, that the class has credit for two cells: ``limit - ((granted - freed) mod 65536)`` is at least 2. It changes in the same cycles as ``credit_available``. Commit reads both in the edge-check cycle (``4m + 4`` for the matching delivered in slot ``m``), and its grants are counted seven cycles later. The grants of the matching of slot ``m - 1`` are counted between the two, at the end of cycle ``4m + 7``, and commit takes the second flag for an output and class in which that matching decided a grant. A freed count taken between the read and the count can be lower than the last freed count, and the outstanding count ``(granted - freed) mod 65536`` can then pass the limit when the grants are counted. The grants are issued and counted all the same, and the class has no credit until the outstanding count is below the limit again. Every grant is therefore within the credit that commit read, less the grant of the matching before, and the outstanding count at a grant is below the limit whenever no freed count has raised the outstanding count since commit read it and the limit has not been lowered. A new limit is live from the first cycle of a slot, so commit's edge check in that cycle already reads the credit of the new limit. A limit applied at the start of slot ``m + 2`` is live from cycle ``4m + 8``, after the edge check of slot ``m`` and before the count of its grants: those grants are within the old limit and are counted all the same, like the grants after a freed count that moves back, and the matching of slot ``m + 1`` reads the new limit.

Multicast tracking
~~~~~~~~~~~~~~~~~~

The multicast tracker (``chx_mc_track``) keeps the fabric's side of the MC loop. It holds the group table, learns the groups of each card's MC cells from the MC reports, activates the cells at the head of each MC queue, and tells weight and commit which copy each input can send to each output. Commit's MC grants shrink the residues, and a cell whose residue is empty is released.

For every input ``i`` and class ``c`` the tracker keeps:

* the base ``B``, the number of cells released, mod 256. It is the released count that link_tx sends to card ``i``.
* the known range, the groups of the cells ``B`` to ``B + 63``. Cell ``q`` is kept in entry ``q mod 64`` with a valid bit.
* the active window, the cells ``B`` to ``B + 3``. Cell ``q`` is kept in window entry ``q mod 4``, which is its window index. An active cell has a residue (the outputs that still need a copy), a spent flag (a copy of it was granted or counted as lost) and an age. The active cells are always the first ``n`` cells from ``B``, with ``n`` from 0 to 4.

The group table maps each of the 128 groups to a set of outputs. It is written by csr and read once per activation. A reset empties every group, sets every base to zero and clears every known and active cell.

Ports
^^^^^

Bit ``j`` of an output set is output ``j``. Arrays are indexed ``[input][class][output]`` and ``[input][class][window index]``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``slot_phase``
     - in
     - 2
     - Phase of the current cycle
   * - ``fence_state``
     - in
     - NPORTS x 2
     - Fence state of each port, as the fence shows it
   * - ``rx_mc_report``
     - in
     - NPORTS x 17
     - MC report of the uplink cell of each input {valid, class, sequence number, group}, held for the cell's slot and sampled at phase 2
   * - ``commit_mc_grant``
     - in
     - NPORTS x 12
     - MC grant of each input {valid, class, window index, sequence number}, sampled with the strobe
   * - ``commit_mc_grant_outputs``
     - in
     - NPORTS x NPORTS
     - Output set ``S`` of each input's MC grant
   * - ``commit_mc_grant_strobe``
     - in
     - 1
     - The MC grants are valid (phase 3)
   * - ``csr_mc_group_write``
     - in
     - 1
     - Write strobe of the group table
   * - ``csr_mc_group_index``, ``csr_mc_group_outputs``
     - in
     - 7, NPORTS
     - Group written and its output set
   * - ``mc_sched_grantable``
     - out
     - NPORTS x 2 x NPORTS
     - An MC copy of input ``i``, class ``c`` to output ``j`` can be granted
   * - ``mc_sched_window``
     - out
     - NPORTS x 2 x NPORTS x 2
     - Window index of that copy's cell
   * - ``mc_sched_cell``
     - out
     - NPORTS x 2 x 4 x 21
     - Each window entry {active, sequence number, age}
   * - ``mc_tx_released``
     - out
     - NPORTS x 2 x 8
     - Released count ``B`` of each input and class
   * - ``mc_csr_lost``
     - out
     - NPORTS x (``clog2(9 NPORTS + 1)``)
     - Copies of the input's cells lost to the fence in one cycle, both classes
   * - ``mc_csr_conflict``
     - out
     - NPORTS
     - An MC report named a known cell with another group (pulse)
   * - ``mc_csr_past_range``
     - out
     - NPORTS
     - An MC report named a cell past the known range (pulse)

Events
^^^^^^

Sequence numbers are compared mod 256. The offset of a reported cell ``q`` is ``(q - B) mod 256``.

* Learning. A report is judged only while its input is out of DOWN. A report with offset 0 to 63 stores the group of an unknown cell. A report of a known cell with the same group changes nothing, and one with another group is refused and counted as a conflict. A report with offset 64 to 127 is refused and counted as past the range. A report with offset 128 to 255 is stale and ignored without a count.
* Activation. Each input activates at most one cell a slot. The candidate of a class is the first inactive cell of the window, cell ``B + n``, when ``n`` is below 4 and that cell is known. If both classes have a candidate, the input takes the class other than the one of its last activation (the high class after a reset). The activated cell's residue is its group's output set less the outputs that are not scheduled, and its age is 0. The copies to outputs that are not scheduled are lost and counted, and the cell is spent if there are any. A group with an empty output set gives an empty residue, so the cell is released without a copy. An input activates only while it is scheduled.
* Grant. An MC grant of input ``i`` names class ``c``, the window index and sequence number of an active cell and an output set ``S``. The cell's residue loses ``S`` and the cell is spent. Commit must grant only copies that are grantable, so ``S`` is always part of the residue. A grant that names an inactive cell or a wrong sequence number is ignored.
* Release. When the oldest active cell has an empty residue, it is released: ``B`` moves on by one and the cell's known entry and window entry are cleared. One cell of each input and class is released in a cycle at most, so a run of empty residues is released one cell a cycle.
* Age. The age of every active cell rises by one at phase 0 of every slot and stops at 4095. It counts slots from activation, because the known range keeps no time stamps. A cell learned well ahead of the window is therefore not aged until it is activated.
* Output fence. When output ``j`` leaves the scheduled set, ``j`` is removed from every residue of every input and class, each copy removed is lost and counted, and its cell is spent.
* Input fence. When input ``i`` leaves the scheduled set, which it does only by entering DOWN, ``B`` moves past the youngest spent active cell, and every copy left in the residue of a cell that it passes is lost and counted. The other active cells are deactivated without a count, because the card still holds them and no copy of them was granted or counted. Every output fence of the same cycle is applied first, the input's own port as an output included, so a cell whose copy an output fence removes in that cycle is spent. A cell that would be released in that cycle is passed as well.
* DOWN. Whenever input ``i`` enters DOWN, from any state, every known cell of both classes is forgotten and every active cell is deactivated, after the input fence above. The base is kept, so a card that lost its MC queue numbers its next cell from the released count. Reports are judged again from the first slot in which the input shows RESYNC.

A copy of cell ``s`` to output ``j`` is grantable when input ``i`` and output ``j`` are scheduled, ``j`` is in the residue of ``s``, and no older active cell of the same input and class has ``j`` in its residue. Every cell from ``B`` up to ``s`` is then known and active. Credit is not looked at here. Weight and commit mask the grantable flags with the credit of output ``j`` for class ``c``, which does not change which cell is grantable at ``j``. An output therefore receives the cells of one input and class in sequence order, and a copy is granted at most once.

Order of events
^^^^^^^^^^^^^^^

The table gives the cycle in which each event is applied for slot ``s``. An event applied in cycle ``x`` reads the state that the events of cycles up to ``x - 1`` left. Events of one cycle all read that state, and their changes are merged.

.. list-table::
   :header-rows: 1

   * - Event
     - Applied in cycle
     - Rule
   * - Grant
     - ``4s``
     - The grants that commit strobes at phase 3 of slot ``s - 1`` (cycle ``4s - 1``)
   * - Age
     - ``4s``
     - Every cell active at the start of the cycle ages by one
   * - Input and output fences, DOWN
     - ``4s + 2``
     - Taken when the fence state shown in cycle ``4s + 1`` differs from that shown in ``4s``, so a transition at the start of slot ``s`` is applied in ``4s + 2``
   * - Learning
     - ``4s + 3``
     - The MC report of the uplink cell that entered in slot ``s``, judged if the input is out of DOWN in the fence state shown in ``4s + 1``. The offset uses ``B`` at the start of the cycle, before that cycle's release.
   * - Activation of input ``i``
     - ``4s + (i mod 4)``
     - The candidate and the class are chosen from the state at the start of cycle ``x - 2``, where ``x`` is the activation cycle, and the group table is read in ``x - 1``. The activation takes place if input ``i`` is scheduled in the fence state shown in ``x - 1``. The residue is masked with the scheduled outputs of that same fence state.
   * - Release
     - every cycle
     - Judged on the residues at the start of the cycle, so a grant or a fence that empties the oldest residue in cycle ``x`` releases the cell in ``x + 1``

A group table write strobed in cycle ``w`` is read by the activations of cycle ``w + 3`` and later. The candidate of an activation in cycle ``x`` sees the cells learned up to cycle ``x - 3``. A release between the choice and the activation does not change the candidate, which stays cell ``B + n`` of the base and window at the time of the choice. A DOWN entry between the choice and the activation cancels it, because the input is then not scheduled at the activation.

The outputs show the state with a fixed delay:

* ``mc_tx_released`` in cycle ``y`` shows ``B`` after the events of cycles up to ``y - 1``.
* ``mc_sched_grantable``, ``mc_sched_window`` and ``mc_sched_cell`` in cycle ``y`` show the state after the events of cycles up to ``y - 2``, with the scheduled set of the fence state shown in cycle ``y - 2``. A grant strobed in cycle ``4s - 1`` is therefore seen in the flags from cycle ``4s + 2``, and a fence transition at the start of slot ``s`` masks the flags from cycle ``4s + 3``.
* ``mc_csr_lost`` in cycle ``y`` counts the copies lost by the events of cycle ``y - 2``.
* ``mc_csr_conflict`` and ``mc_csr_past_range`` in cycle ``y`` flag the report learned in cycle ``y - 1``.

The flags of an inactive window entry are zero. The sequence number of window entry ``w`` is the cell of that index in ``B`` to ``B + 3``, shown also for an inactive entry and in reset, and its age is zero when the entry is inactive.

Note that the released count of an input that enters DOWN at the start of slot ``t`` moves at the input fence in cycle ``4t + 2`` and is shown from ``4t + 3``, so the count of cycle ``4t + 1`` does not include the pass.

Path of a cell
~~~~~~~~~~~~~~

This section follows one cell from its arrival at the ingress card to its departure from the crossbar, with every other VOQ empty. Cycles are counted from the start of slot ``s``, the slot in which the uplink cell that carries the cell's report enters the crossbar. The card's phase is ``p``. The answer slot is ``a``.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycle
     - Rule
   * - Arrival at the card
     - before ``4s - 2 - p``
     - The card names the VOQ in a report of the next uplink cell whose header it has not yet built (report B on the 8-port build, which takes the oldest unreported change).
   * - Uplink
     - ``4s - 2 - p``
     - Word 0 of the uplink cell is on the receive pins.
   * - link_rx
     - ``4s`` to ``4s + 3``
     - The cell enters the crossbar in slot ``s`` and its reports are held for the slot.
   * - Tracker event
     - ``4s + 3`` (A), ``4s + 4`` (B)
     - The answer of slot ``s`` is applied first, in ``4s + 2``.
   * - Live estimate
     - ``4s + 6`` (A), ``4s + 7`` (B)
     - Three cycles after the event.
   * - Weight matrix
     - ``4s + 7`` (A), ``4s + 8`` (B)
     - One cycle after the live estimate.
   * - Latch
     - next latch cycle
     - Contexts 0, 1, 2 and 3 latch in frame cycles 15, 4, 9 and 14 and start one cycle later. The wait is 0 to 4 cycles.
   * - Four iterations
     - start + 16
     - One iteration every four cycles.
   * - Holding register
     - first phase-3 cycle at or after start + 16
     - The wait is 3, 2, 1 or 0 cycles for contexts 0, 1, 2 and 3. The matching is delivered to commit in slot ``m``.
   * - Commit
     - ``4m + 3`` to ``4m + 11``
     - Capture in ``4m + 3``, edge check and fill in ``4m + 4`` to ``4m + 9``, grant encode in ``4m + 10``, grant strobe in ``4m + 11``.
   * - link_tx
     - ``4(m + 3) + 3``
     - Word 0 of the downlink cell of tx slot ``t = m + 3`` carries the grant with answer slot ``a = t + L``.
   * - Answer
     - ``4t + 4L - 2 - p``
     - Word 0 of the answer cell is on the receive pins. The cell enters the crossbar in slot ``a``.
   * - Departure
     - ``4(a + 1) + 3``
     - The cell leaves on its output in tx slot ``a + 1``.

Report to grant-out through the auction therefore takes ``41 + p`` cycles from the uplink start-of-cell, or ``45 + p`` for report B when ``s mod 4`` is 2, and the cell leaves the crossbar ``L + 10`` or ``L + 11`` slots after slot ``s``.

At zero load the pair is idle in every matching, so the grant usually comes from commit's fill before any matching that holds the cell is delivered. Commit captures the live estimates at phase 3 (cycle ``4s + 7`` holds both reports of slot ``s``), fills in slots ``s + 2`` and ``s + 3`` and the grant leaves in tx slot ``s + 4``, 21 + ``p`` cycles after the uplink start-of-cell.

Fence
-----

Every port has a state: DOWN, RESYNC, UP or DEGRADED. Reset puts every port in DOWN. Only UP and DEGRADED ports are scheduled.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Condition
   * - DOWN
     - RESYNC
     - Admin enable set, ``pcs_rx_link_up`` high, and two good headers in consecutive slots
   * - RESYNC
     - UP
     - Since entering RESYNC every VOQ of the port has been reported in a good header and a good header has delivered freed counts, and the port has no grant in flight as input or as output
   * - UP
     - DEGRADED
     - A 1,024-cell error window ends with at least ``degrade_threshold`` errored cells
   * - DEGRADED
     - UP
     - A window ends with at most ``clear_threshold`` errored cells
   * - DEGRADED
     - DOWN
     - As for UP to DEGRADED, with fence-on-degrade set
   * - any
     - DOWN
     - Admin enable cleared, ``pcs_rx_link_up`` low in cycle ``4s - 1``, no start-of-cell in the cycles where word 0 of the cells of slots ``s - 1`` and ``s`` is due (``4s - 9`` to ``4s - 2``), or a run of three lost headers

The fence decides in the first cycle of every slot and shows the new state from the next cycle, so a transition at the start of slot ``s`` is decided in cycle ``4s`` and seen from ``4s + 1``. The two good headers of DOWN to RESYNC are those of the cells of slots ``s - 1`` and ``s``. A port makes at most one transition at a slot boundary, chosen from its state at that boundary. The row "any to DOWN" is tried first, then DEGRADED to DOWN through fence-on-degrade, then the one other row that leaves the state. A port therefore never enters RESYNC, UP or DEGRADED at a boundary at which a DOWN condition holds.

The run of lost headers is counted in slot order up to slot ``s``. A cell that enters its slot, also one cut late, adds one if its header has an error and clears the run if its header is good. A slot in which no cell entered adds one as well, whether its cell was discarded, by a framing error or by ``pcs_rx_link_up`` low, or never started. ``pcs_rx_link_up`` low in cycle ``4s - 1`` clears the run. A card that delivers no good header, in any mix of header errors, cut cells and slots without a cell, therefore takes its port DOWN at the start of the third slot without a good header, or sooner when a drop falls in cycle ``4s - 1`` or two slots in a row have no start-of-cell, which are DOWN conditions of their own. A single slot without a cell between good headers never makes a run of three.

An UP port whose window ends with too many errors goes to DEGRADED even with fence-on-degrade set, and it can go to DOWN only at a later window end. A DEGRADED port whose window ends with too many errors stays DEGRADED while fence-on-degrade is clear. This holds even when the same window also ends with at most ``clear_threshold`` errored cells, which can happen only when ``clear_threshold`` is at least ``degrade_threshold``. The two good headers that DOWN to RESYNC needs may arrive before the admin enable is applied.

An errored cell is one with a header error, a payload error or a framing error. The window counts places, and a window ends after 1,024 of them. At each slot boundary the slot's cell and the first framing error that ended in the slot take one place together, which is errored if the cell had a header or payload error or a framing error ended. Every further framing error of the slot takes a place of its own, errored, in the cycles after the boundary. A slot in which no cell entered and no framing error ended takes no place. The UP, DEGRADED and DOWN transitions that depend on the error window are taken at the slot boundary after a window ends, not on the degraded level of the link. A window is judged with the degrade and clear thresholds live in the slot in which it ends. A port that returns through RESYNC to UP is therefore scheduled again even if its link is still degraded, and the next window end decides its state again. Grants already issued to or from a port that leaves the scheduled set are reclaimed at their answer slots: the cells are dropped and counted as fenced and credits are returned. A grant is written off unless its slot carried the matching data cell, which the card has already counted as served.

Multicast
---------

A card keeps one multicast (MC) queue per class beside its VOQs. Every MC cell names one of 128 groups, and the group table (Multicast registers) maps each group to a set of outputs. The fabric serves each MC queue from its head with fanout splitting: in a slot an input sends at most one cell, unicast or MC, and the crossbar copies an MC cell to a subset of the outputs that still need it (its residue). Each output receives the MC cells of one input and class in queue order, and no copy is ever sent twice.

Note that the block's RTL does not carry multicast yet. The MC tracker is built as a unit of its own, and the other units, the header layouts of Cell format and the register map are those of the block without multicast. This section gives the design that they take on.

The rules below hold for each input and class separately, called a queue. Sequence numbers are 8 bits, and their sums and differences are taken mod 256. The cycles in which the fabric applies them are given in Multicast tracking (Scheduling).

Uplink header with multicast
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Multicast moves the uplink fields to make room for one MC report and a freed count of one class. With multicast the uplink header is as follows.

.. list-table::
   :header-rows: 1

   * - Bits of H
     - Field
     - Meaning
   * - 111:110
     - type
     - 0 idle, 1 data, 2 MC data; 3 is a header error
   * - 109:105
     - dest
     - Output port of a data cell. On an MC data cell, bits 4:0 of the cell's sequence number, checked against the grant
   * - 104
     - class
     - 0 high, 1 low
   * - 103:96
     - stamp
     - Answer stamp copied from the grant
   * - 95
     - report A valid
     -
   * - 94:90
     - report A port
     - Output port of the reported VOQ
   * - 89
     - report A class
     -
   * - 88:77
     - report A occupancy
     - Cells in the VOQ
   * - 76:65
     - report A grant count
     - Grants served with a data cell, cumulative mod 4096
   * - 64:34
     - report B
     - Same layout as report A, 31 bits lower
   * - 33
     - MC report valid
     -
   * - 32
     - MC report class
     - Class of the reported MC cell
   * - 31:24
     - MC report sequence number
     - Sequence number of one of the card's unreleased MC cells of that class
   * - 23:17
     - MC report group
     - Group of that cell
   * - 16
     - freed class
     - Class of the freed count in bits 15:0
   * - 15:0
     - freed
     - Cumulative freed-cell count of the card as egress for that class, mod 65536

Every uplink cell, idle or data, carries reports, the MC report field and a freed count. The card alternates the class of its freed count cell by cell.

Downlink header with multicast
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The downlink fields keep their bits, and the reserved bits carry the MC grant fields and the released counts.

.. list-table::
   :header-rows: 1

   * - Bits of H
     - Field
     - Meaning
   * - 111:104
     - released, class 1
     - MC cells of class 1 of this card that the fabric has released, cumulative mod 256
   * - 103:96
     - released, class 0
     -
   * - 95
     - grant MC
     - The grant is an MC grant
   * - 94:92
     - grant sequence number, high bits
     - Bits 7:5 of the sequence number of an MC grant, zero for a unicast grant
   * - 91:90
     - type
     - 0 idle, 1 data, 2 MC copy
   * - 89:85
     - source
     - Input port of a data cell or MC copy, zero on idle cells
   * - 84
     - class
     - Class of a data cell or MC copy, from the grant
   * - 83
     - mark degraded
     - The input port was DEGRADED in cycle ``4s + 4``, where ``s`` is the slot in which the cell entered the crossbar
   * - 82
     - mark PCS error
     - A payload word of the cell carried a PCS error
   * - 81
     - mark CRC error
     - The payload CRC-32 failed at the fabric
   * - 80
     - grant valid
     - The card is granted
   * - 79:75
     - grant port
     - Output port of the granted VOQ. On an MC grant, bits 4:0 of the sequence number
   * - 74
     - grant class
     -
   * - 73:66
     - grant stamp
     - Answer slot mod 256
   * - 65:64
     - fence state
     - 0 DOWN, 1 RESYNC, 2 UP, 3 DEGRADED
   * - 63:48
     - delivered, class 1
     - Cells and MC copies of the class forwarded to this card, cumulative mod 65536, this cell included
   * - 47:32
     - delivered, class 0
     -
   * - 31:16
     - freed, class 1
     - Freed count of this card as the fabric last accepted it
   * - 15:0
     - freed, class 0
     -

Idle downlink cells carry the control fields (grant, fence state, counts) and a zero payload. A header without a grant has all grant fields zero, the MC flag and the high sequence bits included. The fence state, the freed counts and the released counts in the header of tx slot ``t`` are those of cycle ``4t + 1``. An MC copy carries its own source, class and marks like a unicast data cell and no sequence number, because copies reach each output in queue order.

Sequence numbers and the released count
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The card numbers the cells of a queue in queue order. The fabric releases the cells of a queue in the same order, and its released count ``B`` (the base) is the number of the oldest cell that it has not released. ``B`` is sent in the released fields of every downlink header and is 0 after reset.

The card keeps ``R``, the released count of the queue from the last good downlink header. When a good header brings a new count ``R'``, every cell ``s`` with ``(s - R) mod 256`` below ``(R' - R) mod 256`` is released at the card, and ``R`` takes the value ``R'``. In normal operation ``R'`` never passes the card's next sequence number. The card numbers and reports only cells for which ``(s - R) mod 256`` is below 64, so the cells it holds unreleased lie within 64 of ``R``.

Learning
~~~~~~~~

For every queue the fabric keeps the groups of up to 64 known cells from ``B`` on. An MC report of class ``c``, sequence number ``s`` and group ``g`` in a good uplink header is judged by ``d = (s - B) mod 256``:

.. list-table::
   :header-rows: 1

   * - ``d``
     - Case
     - Effect
   * - 0 to 63, cell not known
     - New cell
     - The group is stored and the cell is known
   * - 0 to 63, cell known with group ``g``
     - Repeat
     - None
   * - 0 to 63, cell known with another group
     - Conflict
     - Counted as an MC protocol error, and the stored group is kept
   * - 64 to 127
     - Past the known range
     - Counted as an MC protocol error and ignored
   * - 128 to 255
     - Stale
     - Ignored and not counted

The report in the uplink cell of slot ``s`` is judged only if the input is RESYNC, UP or DEGRADED in cycle ``4s + 1``. In any other case, and in a cell with a header error, it is ignored and not counted.

A card that follows the rules never sends a report past the known range, and its stale reports lie at most 64 below ``B``. The card reports only cells less than 64 past its ``R``, the fabric learns only reported cells, and ``R`` never passes ``B``, so ``B`` is never more than 64 past a cell when that cell's report arrives. Half the modulus therefore separates stale reports from live ones.

Activation
~~~~~~~~~~

The active window of a queue is the cells ``B`` to ``B + 3``. A known cell in the window is activated once every older cell from ``B`` on is active, and only while the input is scheduled, so the active cells are always the oldest known ones. At activation the cell reads the entry of its group in the group table once. Its residue is the group's outputs that are scheduled, and each copy to an output that is not scheduled is counted as lost (fenced) at once. A later write to the table does not change an active cell. A cell whose group has no scheduled output is activated with an empty residue.

Eligibility and order
~~~~~~~~~~~~~~~~~~~~~

A copy of active cell ``s`` to output ``j`` is eligible when ``j`` is in the residue of ``s``, no older active cell of the queue has ``j`` in its residue, output ``j`` is scheduled and has credit for the class, and the input is scheduled. Cells are activated in order and an older cell holds its own outputs back, so each output receives the cells of a queue in queue order. The two classes of an input, and different inputs, are not ordered with each other.

Grants
~~~~~~

An input is granted at most one cell in a slot, unicast or MC. An MC grant names one cell ``s`` and an output set ``S``, which is a nonempty set of eligible copies of ``s`` chosen by commit. The downlink header carries the MC flag, the class, ``s`` and the stamp of the answer slot. ``S`` stays in the fabric's grant history. When the grant is issued, ``S`` leaves the residue of ``s`` and credit of the class is charged at every output of ``S``. The grant counts as in flight once at the input and once at every output of ``S``, so a port is readmitted only when no MC copy is in flight to or from it.

Release
~~~~~~~

The cell at ``B`` is released when it is active and its residue is empty, and ``B`` moves on by one. Several cells can be released in one slot. A cell is therefore released when its last copies are granted, before they are answered, and a cell whose residue was empty at activation is released without a grant. An input that is not scheduled activates, grants and releases nothing, so its ``B`` holds still until it is scheduled again. The released count in a header never passes a cell whose last grant is in the same or a later header.

The card
~~~~~~~~

The card answers an MC grant in the downlink header of tx slot ``t`` in slot ``t + L``. If it holds the granted cell, it sends it as an MC data cell (type 2) with bits 4:0 of the sequence number in the dest field and the class and stamp of the grant. If it does not hold the cell, it sends an idle cell.

The card drops a cell once the cell is released at the card and every grant for it that the card has received is answered. A release shows in the header after the one that carries the grant causing it (see Fences and resets), but the card must still take a header's grant before its released count, so that a count that passes the granted cell never makes it drop the cell before the answer.

The card chooses the MC cell that each uplink header reports as follows. It counts its own uplink cells from its reset. An uplink cell whose count is a multiple of 4 reports the oldest unreleased MC cell of one class, the classes taking turns. Every other uplink cell reports the MC cell not yet reported that arrived first, of either class, and when every MC cell has been reported, the next unreleased one in a round-robin walk of each class, the classes taking turns. An MC cell counts as reported once its report has been sent, and a class that has no cell to report gives its turn to the other. With no cell to report, the MC report valid bit is zero. A lost report of the cell at ``B``, which stops the queue, is therefore repeated within 8 slots.

Fate of a copy
~~~~~~~~~~~~~~

At the answer slot of an MC grant the fabric checks the cell that enters on the input. A cell with a good header, type 2, and the class, sequence bits and stamp of the grant is copied to every output of ``S``. Otherwise every copy of ``S`` is lost with the reason that the table gives, and its credit is returned. A lost copy is never sent again. An MC grant charges no VOQ, so this return of credit is its whole write-off, and the grant leaves the in-flight counts of its input and outputs at the answer slot whatever the fate of its copies. Copies to outputs that are not scheduled, and every copy when the input is not scheduled, are lost as fenced before the cell is checked, with the fence states of cycle ``4s`` as for unicast.

A copy takes at most one of these fates, counted at its input ``p``. Every copy of an activated cell takes exactly one, unless an input fence makes the cell inactive. Its copies then take their fates when it is activated again, or none if the card loses it in a reset.

.. list-table::
   :header-rows: 1

   * - Case
     - Fate
     - Counter
   * - The granted slot carries the matching MC data cell
     - Forwarded to the output in the next tx slot, delivered count raised
     - ``MC_FORWARDED``
   * - Idle cell or no cell in the granted slot
     - Lost, credit returned
     - ``MC_LOST_EMPTY``
   * - Header error in the granted slot
     - Lost, credit returned
     - ``MC_LOST_HEADER``
   * - Good header, but a unicast data cell, or an MC data cell with another class, sequence bits or stamp
     - Lost, credit returned
     - ``MC_LOST_MISMATCH``
   * - The output is not scheduled at activation
     - Lost
     - ``MC_LOST_FENCED``
   * - The output leaves the scheduled set while the copy is in a residue
     - Lost
     - ``MC_LOST_FENCED``
   * - The input leaves the scheduled set while the copy is in the residue of a cell that ``B`` passes
     - Lost
     - ``MC_LOST_FENCED``
   * - The copy is granted and its input or output is not scheduled at the answer slot
     - Lost, credit returned
     - ``MC_LOST_FENCED``

A granted MC slot also takes one slot fate and counts in the slot counters, as a unicast slot does: fenced when the input or every output of ``S`` is not scheduled, and otherwise forwarded, empty slot, header error or mismatch by the cell. ``FORWARDED`` therefore counts an MC cell once however many copies it has. An MC data cell in a slot without a grant is unexpected, or fenced when the input is not scheduled. An MC data cell in a slot with a unicast grant is a mismatch, and the unicast grant is written off. A cell that the card loses in its own reset is counted only for the copies that the fabric has already granted, which are lost at their answer slots, and for the copies in its residue when an input fence passes it.

Fences and resets
~~~~~~~~~~~~~~~~~

When an output leaves the scheduled set, it is removed from every residue of every input and class, and each removed copy is counted as lost (fenced). Copies to it that are already granted are lost as fenced at their answer slots. When it returns, only cells activated after that include it.

When an input leaves the scheduled set, which is always an entry to DOWN, ``B`` of each class moves past the youngest active cell that has a granted copy or a copy counted as lost, and every copy left in the residue of a cell that it passes is counted as lost (fenced). The other active cells have had no copy granted or counted, so they are made inactive and counted nothing. On every entry to DOWN, from any state, the fabric forgets every known cell of the input, so cells are learned again from reports after the port leaves DOWN. Grants already in flight are reclaimed at their answer slots.

Moving ``B`` past every cell that has a copy granted or counted is what keeps a copy from being sent twice or counted twice: a cell that ``B`` does not pass is learned, activated and served again from its whole group.

The released counts in the header of tx slot ``t`` do not yet show the releases that its own grant causes or the move of an input fence at the start of slot ``t``, which show from the next header on. The first header that shows an input DOWN can thus carry a count from before the fence, so a card acts on a header that shows its port DOWN only when the header of the tx slot before it was also good and showed DOWN. It then counts every MC cell as not yet reported and takes the released count ``B`` of each class as follows. If ``B`` does not pass its next sequence number and passes every cell that it has answered with a data cell, the card takes ``B`` as it takes any released count. This is always the case while the block runs, because ``B`` has then passed every cell that was ever granted, so every number is kept. Otherwise, which happens after a block reset, the card drops every cell that it has answered and every cell older than one it has answered, once it has answered the grants it holds for them, and numbers the cells it keeps from ``B`` on, in queue order.

A card that resets loses its MC queues. It must take its port to DOWN (for example, by sending no cell for two slots). Until it has read good headers of two consecutive tx slots that both show its port DOWN, it sends no MC report and answers every MC grant with an idle cell. Its next cell of each class is then numbered from the released count of the second of those headers. A card that misses every such pair and sees its port leave DOWN must take the port to DOWN again.

A block reset sets every ``B`` to 0, forgets every known cell and puts every port in DOWN. The card applies the rule for a header that shows DOWN, so it keeps no cell that it has answered and no copy is sent twice across the reset. The cells that it drops are counted nowhere.

Meetings on one cell or port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Events
     - Outcome
   * - A report of cell ``s`` and the release of ``s``
     - No effect in either order, because the report repeats a known cell or is stale
   * - A report of a known cell with another group, while the cell is active
     - Counted as an MC protocol error. The residue and the stored group are kept
   * - A report in the slot in which the input enters DOWN
     - Ignored, because the input is DOWN in cycle ``4s + 1``
   * - A report in the slot in which the input enters RESYNC
     - Learned
   * - An MC grant and the release of its cell
     - The release follows the grant that empties the residue and shows in the released count from the header after the grant's header
   * - An MC grant in the header of tx slot ``t`` and an output of ``S`` leaving the scheduled set at the start of slot ``t``
     - The copy is no longer in the residue, so the fence does not count it. It is lost as fenced at its answer slot
   * - An MC grant in the header of tx slot ``t`` and the input entering DOWN at the start of slot ``t``
     - ``B`` moves past the granted cell. The header shows DOWN and carries the grant with the released count from before the move, which shows from the header of tx slot ``t + 1``. The card takes the grant first, and every copy is lost as fenced at the answer slot
   * - An output leaving the scheduled set and the activation of a cell with that output in its group
     - The copy is counted as lost once, at the activation or at the fence
   * - An input leaving the scheduled set and the release of cells in the same slot
     - ``B`` moves past the released cells first, then the fence rule applies
   * - A card reset and grants in flight
     - The card answers them with idle cells, so their copies are lost as empty, or as fenced once the input is not scheduled

Multicast registers
~~~~~~~~~~~~~~~~~~~

Multicast adds the registers below to the register map and to ``sw/chx_regs.h``, in the same forms as the registers there. Counters are 32 bits and saturating, as the other counters.

.. list-table::
   :header-rows: 1

   * - Address or per-port offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0050
     - ``MC_AGE_SHIFT``
     - RW shadow, bits 3:0
     - 0x00000000
     - Right shift of an MC cell's age in slots in its MC weight
   * - 0x0200 + 4g
     - ``MC_GROUP``
     - RW, bits ``NPORTS``-1:0
     - 0x00000000
     - Output set of group ``g`` (0 to 127), bit ``p`` for output ``p``
   * - port + 0x78
     - ``MC_FORWARDED``
     - counter
     - 0
     - MC copies forwarded from input ``p``, one count per copy
   * - port + 0x7C
     - ``MC_LOST_EMPTY``
     - counter
     - 0
     - MC copies of input ``p`` lost because their granted slot carried an idle cell or no cell
   * - port + 0x80
     - ``MC_LOST_HEADER``
     - counter
     - 0
     - MC copies of input ``p`` lost to a header error in their granted slot
   * - port + 0x84
     - ``MC_LOST_MISMATCH``
     - counter
     - 0
     - MC copies of input ``p`` lost because their granted slot carried another cell
   * - port + 0x88
     - ``MC_LOST_FENCED``
     - counter
     - 0
     - MC copies of input ``p`` lost because their input or output was not scheduled
   * - port + 0x8C
     - ``MC_PROTOCOL_ERRORS``
     - counter
     - 0
     - MC protocol errors in the uplink of port ``p``

``IRQ_STATUS`` and ``IRQ_ENABLE`` gain bit 4, ``mc_protocol_error``, which is set at the end of the cycle in which ``MC_PROTOCOL_ERRORS`` counts an error.

The group table is not shadowed. An MC cell activated in the third cycle after the first access cycle of a write, or later, reads the new set, and a cell activated earlier reads the old one. A cell that is already active keeps the outputs it read, so you can rewrite a group while its cells are in flight. Every entry is 0 after reset, and a cell of an empty group is released with no copy.

The MC counters count copies, not cells. A copy is counted at most once, in ``MC_FORWARDED`` or in one of the four ``MC_LOST_`` counters, at its input ``p``. ``FORWARDED`` and the other slot counters count a granted MC slot once, whatever its number of copies. ``MC_PROTOCOL_ERRORS`` counts two kinds of MC report in the uplink of port ``p``, each once: a report past the known range of its queue, and a report that gives a known cell another group. Stale reports and reports that arrive while the port is DOWN are not counted. MC protocol errors do not count in ``PROTOCOL_ERRORS``.

Registers
---------

The register map is in the register description that goes with this document.
