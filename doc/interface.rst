Churu-XBAR interface specification
===================================

Churu-XBAR is an input-queued cell crossbar. Line cards send fixed 256-byte cells over full-duplex fabric links. A central scheduler grants each card one cell per slot on the strength of the occupancy reports that the cards put in every uplink header. The card answers a grant exactly L slots later, and the crossbar routes the answer by the grant that it expects. The scheduler is an interleaved epsilon-auction as described in the reference paper on iterative scheduling algorithms (Section II-B, with the memory of Section II-E and the constant epsilon of Section II-D), followed by a round-robin fill of idle pairs.

One parameter, ``NPORTS``, selects the build. The large build has 32 ports and the small build 8. Everything in this document applies to both unless a build is named.

Clock, reset and slots
----------------------

The block has one clock (480 MHz, 2.083 ns) and one active-low reset, ``rst_n``. ``rst_n`` is asserted asynchronously and released through a three-stage synchronizer, so the logic leaves reset three rising edges after ``rst_n`` rises. A reset returns every register of the block to its reset value: every port is DOWN, every counter is zero, the configuration takes its reset values, and no grant is in flight.

Cycles are counted from the first rising edge at which the logic is out of reset (cycle 0). A slot is four cycles. Slot ``s`` is cycles ``4s`` to ``4s+3`` and the phase of cycle ``c`` is ``c mod 4``. Slot numbers wrap at 2\ :sup:`16`. Stamps are slot numbers mod 256.

While the block is in reset, ``pcs_tx_valid`` is low and the receive ports are ignored. ``pcs_tx_data`` is zero while the block is in reset and in cycles 0 to 2 after it. The first downlink cell after a reset starts in cycle 3 with ``pcs_tx_sop``, so no word of a cell that the reset cut is ever sent.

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
     - A matching and its grants are on the trace ports (one cycle a slot)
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
     - Pre-fill auction matching, per input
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

Idle downlink cells carry the control fields (grant, fence state, counts) and a zero payload. A header without a grant has all grant fields zero. The fence state and freed counts in the header of tx slot ``t`` are those of cycle ``4t + 1``.

Timing at the pins
------------------

Transmit
~~~~~~~~

Every port sends one cell in every slot. Word ``k`` of the cell of tx slot ``t`` is on ``pcs_tx_data`` in cycle ``4t + 3 + k``, with ``pcs_tx_sop`` high with word 0.

Receive and alignment
~~~~~~~~~~~~~~~~~~~~~

A card may start its cells at any of the four phases, but it keeps its phase. A cell whose word 0 is on the receive pins in cycle ``c`` enters the crossbar in slot ``s = ceil((c + 2) / 4)``, so word 0 must arrive in one of cycles ``4s-5`` to ``4s-2``. A card at phase ``p`` (0 to 3) puts word 0 of the cell for slot ``s`` in cycle ``4s-2-p``. Words 1 to 3 must follow in the next three cycles with ``pcs_rx_valid`` high. A start-of-cell inside a cell, or a cell whose words are not back to back, is a framing error and the cell is discarded. A discarded cell is not checked for a header error, so it counts only as a framing error. Every cut counts as one framing error, so a stray start-of-cell counts two when the words it opens are cut in turn by the next start-of-cell, and up to four framing errors can end in one slot. A framing error found after the cell's slot has begun (word 2 or 3 of a cell at phase 0, word 3 of a cell at phase 1) cannot stop the cell: its words from the cut on are sent as zero, and the cell is marked with a CRC error and a PCS error. It is counted as a framing error, and as a payload error if its header was good and it is a data cell. It is never counted as a header error. When such a cell is the fragment that a stray start-of-cell opened, its header is not a real one, so its slot usually takes the fate of a header error (the grant is written off), and only ``FRAMING_ERRORS`` shows it. A cell cut late takes its slot, so it counts in ``CELLS_RX``, and a discarded cell does not. The marks that the fabric puts on a cell cut late are not PCS flags at the receive pins, so they do not count in ``PCS_ERRORS``.

Loop contract
~~~~~~~~~~~~~

The loop latency ``L`` is a register, from 2 to 64 slots. A grant in the downlink header of tx slot ``t`` names answer slot ``t + L`` and carries the stamp ``(t + L) mod 256``. The granted card answers so that its cell enters the crossbar in slot ``t + L``: a data cell of the granted VOQ carrying the stamp, or an idle cell if that VOQ is empty. With the downlink start-of-cell of tx slot ``t`` in cycle ``d = 4t + 3``, a card with phase ``p`` (0 to 3) puts word 0 of its answer on the receive pins in cycle ``d + 4L - 5 - p``. At ``L = 2`` that leaves no reaction cycle for phase 3, so cards at phase 3 need ``L >= 3``.

The reports in the uplink cell that enters in slot ``s`` reflect the VOQ after the card has served every grant whose answer slot is at most ``s``, and none later. A report's grant count is the card's cumulative count of grants it served with a data cell for that VOQ, mod 4096.

A grant needs a nonzero estimate as commit sees it. For the grants of tx slot ``t`` that is the estimate after the reports of slot ``t - 3``, less the grants of the VOQ that commit issued for tx slots ``t - 2`` and ``t - 1``. The reports of slots ``t - 2`` and ``t - 1`` are applied before the grant is charged. When one of them lowers the estimate, which happens only after a served cell that the fabric did not forward, the estimate can fall below zero at the grant, and the grant is answered with an idle cell unless a new cell has arrived.

The fabric therefore charges no more grants against a report than the occupancy it carried, apart from the two grants decided before commit sees it, and those are in flight when they are charged. ``(G - C) mod 4096`` stays at or below the larger of ``VOQ_LIMIT`` and the grants in flight (at most ``L + 1``). Both are below the grant count modulus, so the count never wraps ahead of the card, however many reports of a VOQ are lost in a row. A VOQ limit at or above the modulus would let the fabric grant a cell twice.

A data cell that the card served and the fabric did not forward (a header error, a mismatch, or an answer outside its slot) leaves the estimate one cell high until the fabric accepts the next report of that VOQ. A grant issued on that excess is answered with an idle cell and counted as an empty slot, so no cell is lost uncounted and none is forwarded twice. Note that the write-off of such a grant restores the excess, so the missing cell can be granted again in every loop until commit sees the report (the grants of tx slots up to ``r + 2`` for a report in slot ``r``). On the 32-port build, where a VOQ can go 32 slots between reports, one late cell at ``L = 3`` cost five empty slots besides its own. A grant lost on the downlink is answered idle and written off at its answer slot, so the estimate is low by one until then and never high. Once a report is accepted, the estimate equals the card's occupancy less the grants still in flight, or zero if those are more.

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

Entering RESYNC does not change what a VOQ shows. Its live estimate and boost flag keep the values that its last event left until its first event from cycle ``4s + 1`` on. An answer or a grant then leaves an estimate of zero and a clear boost flag, and a report leaves the values computed from the report. While the port is not scheduled its row weighs zero and commit grants it nothing, so the kept values have no effect. They can still be used for one cycle at readmission. When report A of slot ``u - 1`` (applied in cycle ``4u - 1``) completes the port's round, the port is UP from cycle ``4u + 1`` but the report is live only from cycle ``4u + 2``, so the weight matrix of cycle ``4u + 2`` is computed from the values that VOQ kept.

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

Commit turns the matching it receives at phase 3 of slot ``m`` into the grants of tx slot ``m + 2``.

1. Edge check. For each matched input ``i`` with output ``o``, a class is eligible when its live estimate, less the grants commit issued for that VOQ that the estimate does not yet include, is nonzero, the output has credit for the class, and both ports are scheduled. Commit picks a boosted eligible class first, then high, then low. An edge with no eligible class is dropped and counted.
2. Fill. Inputs and outputs left idle are matched by two iterations of round-robin request, grant and accept over eligible pairs. Outputs grant the first requesting input at or after their grant pointer, inputs accept the first granting output at or after their accept pointer, and both pointers move one past the partner only on first-iteration accepts. The class is chosen as in the edge check.

The edge check and the fill of the matching delivered in slot ``m`` use the scheduled set that the fence shows in cycles ``4m + 3`` and ``4m + 4``, which is the same in both, and the grant set is masked again with the scheduled set of cycle ``4m + 6`` before it is issued in cycle ``4m + 7``. The fence shows a new state from the second cycle of a slot. A port that enters the scheduled set at the start of slot ``u``, as at readmission, is therefore first granted in tx slot ``u + 2``. A port that leaves it at the start of slot ``u`` is granted for the last time in tx slot ``u``. In tx slot ``u + 1`` its matching edges are dropped and counted, and its fill grants are removed with no second fill.

Every grant set is a partial permutation: at most one grant per input and per output. Commit issues a grant set in every slot, empty when no matching arrived.

Credit
~~~~~~

Per output and class the fabric keeps 16-bit wrapping counts ``granted``, ``delivered`` and ``freed``, and a configured limit. Available credit is ``limit - ((granted - freed) mod 65536)``; a class has credit while it is positive. ``granted`` rises at every grant and falls when a granted cell is not forwarded. ``delivered`` rises at every forwarded cell. ``freed`` takes the count from every good uplink header of the egress card unless that would put it ahead of ``granted``. ``granted`` is never restarted. In a slot the answers are applied first, the freed counts of the slot's uplink headers a cycle later, and commit's grants last, each in its own cycle. A freed count is therefore compared with ``granted`` as the slot's answers left it and before the slot's grants.

For slot ``s`` the answers are counted at the end of cycle ``4s + 1``, the freed counts of the uplink cells that entered in slot ``s`` are checked in cycle ``4s + 2``, and the grants that commit issues in slot ``s`` are counted at the end of cycle ``4s + 3``. A freed count is ahead of ``granted`` when ``(freed - granted) mod 65536`` is between 1 and 32767, so a count equal to ``granted`` is taken, and a count is never refused for being lower than the last freed count. The two classes are checked separately, so a class that is ahead is refused while the other class is taken. A header with one or both classes refused counts one protocol error. Freed counts are taken whatever the fence state of the egress port.

Commit reads the credit in the edge-check cycle (``4m + 4`` for the matching delivered in slot ``m``), and its grants are counted three cycles later. A freed count taken between the two can be lower than the last freed count, and the outstanding count ``(granted - freed) mod 65536`` can then pass the limit when the grants are counted. The grants are issued and counted all the same, and the class has no credit until the outstanding count is below the limit again. Every grant is therefore within the credit that commit read, and the outstanding count at a grant is below the limit whenever no freed count has raised the outstanding count since commit read it. A new limit is live from the first cycle of a slot, so commit's edge check in that cycle already reads the credit of the new limit, and the limit cannot change between the edge check and the count of its grants.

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
     - ``4m + 3`` to ``4m + 7``
     - Capture in ``4m + 3``, edge check and fill in ``4m + 4`` to ``4m + 6``, grant strobe in ``4m + 7``.
   * - link_tx
     - ``4(m + 2) + 3``
     - Word 0 of the downlink cell of tx slot ``t = m + 2`` carries the grant with answer slot ``a = t + L``.
   * - Answer
     - ``4t + 4L - 2 - p``
     - Word 0 of the answer cell is on the receive pins. The cell enters the crossbar in slot ``a``.
   * - Departure
     - ``4(a + 1) + 3``
     - The cell leaves on its output in tx slot ``a + 1``.

Report to grant-out through the auction therefore takes ``37 + p`` cycles from the uplink start-of-cell, or ``41 + p`` for report B when ``s mod 4`` is 2, and the cell leaves the crossbar ``L + 9`` or ``L + 10`` slots after slot ``s``.

At zero load the pair is idle in every matching, so the grant usually comes from commit's fill before any matching that holds the cell is delivered. Commit captures the live estimates at phase 3 (cycle ``4s + 7`` holds both reports of slot ``s``), fills in slot ``s + 2`` and the grant leaves in tx slot ``s + 3``, 17 + ``p`` cycles after the uplink start-of-cell.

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
     - Admin enable cleared, ``pcs_rx_link_up`` low, no start-of-cell where one is due for two slots, or three consecutive cells with header errors

The fence decides in the first cycle of every slot and shows the new state from the next cycle, so a transition at the start of slot ``s`` is decided in cycle ``4s`` and seen from ``4s + 1``. A port makes at most one transition at a slot boundary, chosen from its state at that boundary. The row "any to DOWN" is tried first, then DEGRADED to DOWN through fence-on-degrade, then the one other row that leaves the state. A port therefore never enters RESYNC, UP or DEGRADED at a boundary at which a DOWN condition holds.

An UP port whose window ends with too many errors goes to DEGRADED even with fence-on-degrade set, and it can go to DOWN only at a later window end. A DEGRADED port whose window ends with too many errors stays DEGRADED while fence-on-degrade is clear. This holds even when the same window also ends with at most ``clear_threshold`` errored cells, which can happen only when ``clear_threshold`` is at least ``degrade_threshold``. The two good headers that DOWN to RESYNC needs may arrive before the admin enable is applied.

An errored cell is one with a header error, a payload error or a framing error. The window counts places, and a window ends after 1,024 of them. At each slot boundary the slot's cell and the first framing error that ended in the slot take one place together, which is errored if the cell had a header or payload error or a framing error ended. Every further framing error of the slot takes a place of its own, errored, in the cycles after the boundary. The UP, DEGRADED and DOWN transitions that depend on the error window are taken at the slot boundary after a window ends, not on the degraded level of the link. A window is judged with the degrade and clear thresholds live in the slot in which it ends. A port that returns through RESYNC to UP is therefore scheduled again even if its link is still degraded, and the next window end decides its state again. Grants already issued to or from a port that leaves the scheduled set are reclaimed at their answer slots: the cells are dropped and counted as fenced and credits are returned. A grant is written off unless its slot carried the matching data cell, which the card has already counted as served.

Registers
---------

The register map is in the register description that goes with this document.
