Design review
=============

The tables below record the failing cases found in the design of Palmira-FEC,
each with its severity, the change made and the test or run that covers it.
Rows whose fix belonged to the previous decode loop are kept, and each names
the row of the rebuild that replaced it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Firmware writes ``TX_CODE_NEXT`` and, a few cycles later,
       ``TX_SWITCH_AT``. The first write's commit was still outstanding, so
       the second was refused and no switch was armed unless a frame start fell
       between the writes.
     - serious
     - ``TX_CODE_NEXT`` is a staging register, free while no switch is pending.
       An accepted ``TX_SWITCH_AT`` raises ``pending`` at once and commits with
       the staged code at the next frame start.
     - ``tx_switch_phases``, ``tx_switch_t3_t4``, ``tx_switch_t4_t3``
   * - R2
     - A decoded T3 entry written to zero loses its exact S7, so stored and
       recomputed syndromes differ, and an error-free T3 codeword with its
       nonzero S7 looks failed at departure.
     - serious
     - Write-back XORs the syndromes of the corrected positions into all four
       fields. Zero tests of T3 pairs use S1, S3 and S5 only.
     - ``bch_dec_sim`` (S7 ignored for T3), ``rx_decode_t3`` (stored
       syndromes checked against recomputed ones before every boundary)
   * - R3
     - Rows 9 and 17 of one block both have an error in column 100, so two
       groups update one entry in consecutive cycles and the second
       read-modify-write overwrites the first.
     - serious
     - One read-modify-write pipeline per store bank for every writer, with a
       bypass for an address still in flight.
     - Decode pipeline model (``make model``), ``rx_decode_directed``
   * - R4
     - With a payload of back-to-back alignment words, a fixed two-checks-a-word
       priority never checks the true frame start at some offsets, so the
       receiver never locks.
     - serious
     - Every hit of a word is CRC-checked. The alignment word keeps hits at
       least 52 bits apart, so a word has at most ten.
     - ``rx_framer`` (alignment-word payload at offsets 7, 100 and 300)
   * - R5
     - The newest pair does almost all the correcting late in the period, so
       its flips cannot all reach memory before the block boundary.
     - serious
     - Flips may stay queued across the boundary. A per-slot count of
       outstanding flips shows when a slot is settled, and only the
       deframer's slots must be.
     - ``rx_decode_t4``, ``window_mem_mixed`` (reads checked once a slot is settled)
   * - R6
     - A 512-bit burst in one row sends about 80 flips to two banks while the
       queue is full and 20 cycles of groups are in flight.
     - serious
     - Previous loop. Flips to a queued address merged into its 240-bit mask,
       and a queue that could not take an entry froze the decoder and router
       through one shared enable. Replaced by D2. The flip FIFOs are plain,
       and a bank short of room holds only the router.
     - ``rx_decode_directed`` (512-bit burst), ``window_mem_mixed`` (flip
       bursts into one half-row and one bank)
   * - R7
     - A one-bit slip at a word boundary makes a 449- or 451-word block, which
       either loses half-rows of a delivered block or shifts later blocks by a
       cycle.
     - serious
     - Delivery starts at each slot's arrival stamp plus a constant, and the
       marked block of the slip absorbs the short or long period. The zero
       words of a marked block are scheduled one a step ahead of its replay,
       because a double step near the end of the block left a word waiting
       when the context switched.
     - ``rx_framer`` (slips of one and eight bits), ``rx_slip_word_edge``
       (drops and inserts at word offsets 0 and 511, every unmarked word at
       3,179 cycles), ``rx_slip_random``, ``rx_slip_marked_t3`` and
       ``rx_slip_marked_t4`` (a period that ends a word early while the lock
       block, a slip block and a flushed block are delivered)
   * - R8
     - A miscorrection after delivery makes a departing pair nonzero, and the
       block that already left would be flagged.
     - minor
     - A block's flag is fixed when its delivery starts.
     - Assertion in ``plm_deframer`` (flag and count fixed before the first
       word). No directed miscorrection test yet
   * - R9
     - The count read of row 0 and some delivery lags collide with arrival
       writes in the single-port banks.
     - minor
     - The count is read a few words into the period, and the delivery lag is
       chosen with collision-free neighbours.
     - ``rx_core_banks`` (lag of 4 words with up to 3 words of drift),
       ``NoBankCollision`` assertion in every receive test

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - In T4 at 3.0e-3 about 27 store reads a cycle meet 32 one-read banks.
       One codeword with errors at positions 480, 512 and 544 needs three
       entries of bank 0 at once, and write-back meets issue in the same banks
       after 20 cycles.
     - serious
     - Previous loop. Each bank queued its crossing updates, and an issue
       read took every queued update of its own entry, so the next pair
       waited only for the decoder and router to empty. The own write-back was
       a plain write, and a router that could not hand over its updates froze
       the loop. Replaced by D1 and D2. Queued updates now stay in place, a
       merged lane is written back by read-modify-write, and a bank short of
       room holds only the router.
     - Decode pipeline model (``make model``), ``rx_decode_t4`` (no group
       skipped at 3.0e-3 with five passes)
   * - S2
     - After a relock at a new word phase, deliveries of old marked blocks and
       arrivals of new ones meet in single-port banks, and a lost write leaves a
       good block wrong but unflagged.
     - serious
     - A marked block is delivered as flagged zero words without reading the
       window memory.
     - ``rx_core_t3``, ``rx_core_t4`` (the lock block), ``rx_loss_relock``,
       ``rx_switch_unlocked`` and ``rx_align_relock`` (relock at a new offset
       and word phase, judged by the reference model)
   * - S3
     - In T4 at 3.0e-3, two copies fail their CRC and the third passes with
       four bit errors, one of them in the code bit. It names T3 and would
       override the schedule, so parity is delivered as payload with a good
       flag.
     - serious
     - Copies override the schedule only when two CRC-valid ones agree. A block
       whose own decoded copies name another code is flagged at delivery. The
       CRC generator 0x3D65 has distance 6 over the copy.
     - ``rx_framer`` (override rule and a copy that passes its CRC by
       accident), ``rx_own_code`` (a decoded copy that passes its CRC and names
       the other code, flagged at delivery)
   * - S4
     - A steady 200 Gb/s client in T4 empties a 64-word FIFO within a frame. A
       frame that starts empty becomes all fill, and the client is held off
       for about 376 cycles.
     - serious
     - The intake FIFO holds 512 words, a whole frame of fill at the full
       client rate.
     - ``tx_steady_200g``
   * - S5
     - Lock is lost, or all copies of the next frame are destroyed, so the
       count of a block cannot be read, and the number of words delivered for
       it was undefined.
     - serious
     - A block without a trustworthy count is delivered with all its slots
       (421 in T3, 412 in T4), every word flagged.
     - ``model_window`` (reference model), ``rx_count_untrusted`` (copies of
       the next frame destroyed past correction, all slots delivered and
       flagged)

Code review
-----------

A later review read the receive path, its testbench and the README.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The invariant that stored syndromes equal syndromes recomputed from
       memory was checked only in the decode-loop unit test, against model data.
     - serious
     - A checker bound into the receive core recomputes S1 to S7 of every
       settled, unmarked pair from the window memory at every decode boundary
       and compares them with the store.
     - ``plm_tb_syn_check`` in every top-level test (125 pairs compared in
       ``rx_t4_ber``, 165 across the mixed pairs of ``rx_switch_t3_t4``) and in
       ``make test-long`` (2,060 pairs in each of ``rx_long_t3`` and
       ``rx_long_t4``). With the store pipeline's write bypass removed in a
       one-off copy of the RTL, not kept in the repository, it stopped
       ``rx_t4_ber`` at boundary 6 on two codewords of pair slot 3
   * - C2
     - With long gaps on the receive line, a pass could flip row 0 of B(m-6)
       before the deframer read its count, so the count depended on the gaps.
     - serious
     - The pass starts one cycle after the count read. Latency is specified as
       a number of valid words plus a number of cycles.
     - ``rx_gaps_boundary``, ``rx_gaps_count``, ``rx_gaps_pass``,
       ``rx_t4_offset`` (3,164 valid words plus 15 cycles for every word)
   * - C3
     - At a loss of lock, the last words of the block being delivered waited
       for line words that never came.
     - serious
     - The framer keeps stepping delivery for the tail of that block.
     - ``rx_loss_relock``, ``rx_switch_unlocked``
   * - C4
     - The untrusted-count and own-code rules had no test on the RTL.
     - minor
     - Lines that trip each rule are built in the testbench.
     - ``rx_count_untrusted``, ``rx_own_code``
   * - C5
     - The longest T4 pass came within 23 cycles of skipping groups.
     - serious
     - Previous loop. The router register held 8 updates a bank and each
       store bank a 32-entry merging pool, so a dense group cost only the
       flip-lane steps it needed anyway. A group with more than 8 half-rows of
       flips froze on the 8 flip lanes. Replaced by D2 and D6. The router
       writes ``PLM_STORE_K`` updates a store bank a cycle into a plain FIFO,
       and dense groups hold the router.
     - ``rx_decode_dense`` passes. ``rx_decode_dense_skip``,
       ``rx_decode_dense_eight``, ``rx_decode_dense_two_banks`` and
       ``rx_decode_dense_split`` passed with the previous store and are known
       failures now (D6). ``rx_decode_inverted_rows`` and
       ``ctrl_rx_count_t4``, which failed on the flip lanes of the previous
       loop, pass
   * - C6
     - The soft-reset nets were formed by gates in the top level, and the
       release of ``rst_ni`` was not specified.
     - minor
     - The soft resets are formed in ``plm_rst_gate`` cells. The
       specification requires ``rst_ni`` to be released synchronously.
     - ``rx_soft_reset``, ``tx_soft_reset``, ``ctrl_reset_tx``,
       ``ctrl_reset_rx``, ``ctrl_reset_hard``
   * - C7
     - Logic that drove nothing in the receive core and decode loop, two copies
       of the RAM model and of the macro choice.
     - minor
     - Removed, one model and one function in ``plm_ram_pkg``.
     - ``make lint``, every test
   * - C8
     - ``make elab`` took 17 minutes and the mutant runs 27 minutes.
     - minor
     - Elab reads the design flat without the slow process passes. Builds are
       shared and cached, and the runner schedules by cost.
     - ``.ci/run`` time in the README

Code switch model
-----------------

The Murphi model of the announcement protocol (``model/code_switch.m``) found
three cases. Each planted fault in ``model/run.sh`` shows one of them.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - Frame T-1 has one copy forged with count T, one intact copy and one
       lost. The good frame takes count T from its voted copy and is decoded
       with the new code.
     - serious
     - A good frame takes the voted count only when it is agreed, otherwise
       the expected count (specification, "Acquisition and lock").
     - Model fault 7, ``rx_forge_early``, ``rx_forge_lone_count``,
       ``rx_forge_two``, ``model_rxline_switch``
   * - P2
     - The lock block has one forged copy announcing a switch and one intact
       copy. The schedule takes a switch that was never sent.
     - serious
     - The lock block must be agreed. A run whose third frame is not agreed
       goes on and can lock one frame later.
     - Model fault 8, ``rx_forge_lock``, ``rx_forge_hunt``, ``rx_forge_two``,
       ``model_rxline_switch``
   * - P3
     - Every frame of a countdown loses its agreed copies, so the receiver
       misses the announcement and decodes frame T with the old code.
     - minor
     - None needed. The own-code check flags those blocks, as the
       specification now states.
     - Model faults 9 and 12, ``rx_switch_unagreed_t3_t4``,
       ``rx_switch_unagreed_t4_t3``

Store widening
--------------

These cases were found in the wider router register and store queue of C5
before their tests ran. The rebuild below replaced that store, and each row
names the row that replaced it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A T4 group whose 32 corrections reach 15 entries of pair j-1 and 15 of
       pair j+1 in one bank overflows a 16-entry queue, freezes the loop for
       15 cycles and skips groups.
     - serious
     - Previous store. The queue held 32 entries, so a 30-entry group was
       taken without a freeze of the store. Replaced by D6. The plain bank
       FIFO of 16 entries holds the router instead.
     - ``rx_decode_dense_split`` passed with the previous store without a
       skipped group. It is a known failure now (D6)
   * - W2
     - A final drain budgeted 16 cycles from issue to the router register,
       where the design takes 20, and a queue that holds more updates than the
       drain budget at the issue deadline lets a pass end after the boundary.
     - serious
     - Previous store, partly fixed. The issue deadline used 20 cycles and
       budgeted 8 queued updates a bank (``L + 8 + 3``). Split dense groups
       issued last left up to 30 updates in one bank and ended the pass after
       the boundary even with the last issue at cycle 380, because the
       hand-over steps of the groups still in the decoders were not budgeted
       either. Replaced by D3 and D6. The deadline now adds the router
       backlog, and holds after the last issue, which it cannot foresee, make
       the next pass late.
     - ``rx_decode_deadline_four`` passed with the previous store. It and
       ``rx_decode_deadline_eight``, ``_two_banks``, ``_issue`` and ``_t3``
       now skip groups and make the next pass late, for which
       ``check_rx_decode.py`` fails them. All five are known failures (D6)
   * - W3
     - If the new head were picked from the entries valid before the cycle, an
       update appended in the cycle that the head leaves would never be served.
     - serious
     - Previous store. An empty queue kept its head on the lowest free entry,
       which is where the first appended update went. Replaced by the plain
       bank FIFO of D1 and D6, which appends at its write pointer and serves
       at its read pointer.
     - ``FifoHeadValidWhenFilled`` in ``plm_syn_bank``, which requires a
       valid head in a FIFO that is not empty, in every test that contains
       the store

Decode-loop rebuild
-------------------

The decode loop was rebuilt after synthesis showed that its shared enable, the
store bank ready and the departing-pair summary missed 450 MHz, that the router
crossbar did not finish mapping, and that the window memory's merging flip
queues made it about 3 million cells. Its protocol was model-checked
(``make model``) before its RTL was written. R6, S1, C5 and W1 to W3 above
describe the previous loop, and each names the row below that replaced it. The
fix of R5 still holds. Flips stay queued across a boundary, and a bank FIFO
short of room holds only the router.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - A crossing update waits in a bank FIFO while its entry is issued. The
       read takes it in, and a write-back made without a read stores the
       corrected value, after which the queued update lands a second time.
     - serious
     - The issue read leaves the updates it takes in where they are and flags
       the lane as merged. A merged lane writes back by read-modify-write, an
       unmerged lane by a plain write.
     - ``rx_decode_writeback``, ``rx_decode_writeback_t3`` (coverage
       ``read_merged`` and ``writeback_rmw``), the D1 case of ``syn_store``,
       decode pipeline model faults ``plain_after_merged_read`` and ``issue_read_removes``
   * - D2
     - Several groups are still between the room check and a bank FIFO when
       its flag is sampled, so a one-cycle high mark lets them overflow it.
     - serious
     - The router holds on a registered OR of the room flags, and the mark
       leaves room for ``PLM_ROUTE_INFLIGHT`` cycles of ``PLM_ROUTE_K`` writes
       after a flag was seen high. Assertions in the router and in both bank
       FIFOs count the writes since each flag was last high.
     - ``rx_decode_crowd``, ``corr_router_dense``, ``syn_store_heavy``,
       ``window_mem_dense``, model fault ``room_mark_short``
   * - D3
     - A noisy line lane sends every row-part update to one store bank, the
       pass overruns, and an ``RX_PASSES`` change at that boundary lets a pair
       be read while updates of the previous pass are still in the router.
     - serious
     - The first read of a pass waits until every group of the previous pass
       has retired, and such a pass is counted in ``RX_CNT_LATE_PASSES``. The
       issue deadline is a target from registered counts. The store has eight
       pair slots and clears a slot a full period after it departs.
     - ``rx_decode_noisy_lane``, ``rx_decode_noisy_lane_t3``,
       ``rx_noisy_lane``, model faults ``no_pair_interlock`` and ``ring_short``
   * - D4
     - The stored-syndrome invariant fails on a correct design while a flip is
       in memory and its crossing update still waits in a store FIFO.
     - minor
     - The invariant counts the updates queued, in a bank pipeline or in the
       router on the stored side. With nothing in flight the stored syndromes
       equal those recomputed from memory.
     - ``dv/tb/plm_tb_syn_check.sv`` in every top-level test, which keeps the
       store side from the traffic on the store's ports, so an update counts
       from the cycle it leaves the router. The store's own RAM contents are
       checked against a reference in ``syn_store`` and in the ``rx_decode``
       tests
   * - D5
     - Row 0 of B(m-6) is crossed by the oldest pair, which the pass of period
       ``m`` decodes after the deframer has read the count, so an overhead
       correction made only in that pass comes too late.
     - minor
     - Not changed. The model counts such reads, and none occurred in
       421 blocks of each code at the target rates, so the count read stays
       where it is.
     - ``rx_long_overhead_t3``, ``rx_long_overhead_t4`` in ``make test-long``
   * - D6
     - Dense corrections far above the target rates, eight groups whose every
       codeword corrects t bits crossing into one store bank, send 15 to 30
       updates a group to that bank. A plain bank FIFO applies one a cycle, so
       the router holds and the deadline skips groups. The previous merging
       store took these cases without a skip.
     - minor
     - Not fixed. A FIFO that merges a write into a queued entry of its key was
       tried in a one-off copy of the RTL, not kept in the repository, and
       skipped nearly as many groups, because the room mark leaves 7
       entries for 15 to 30 keys. The store that would absorb them is above
       its cell budget. Skips are counted, and every pass still equals the
       model run over the groups it applied. Listed as a known issue.
     - ``rx_decode_dense_*`` and ``rx_decode_deadline_*`` (known failures),
       ``rx_decode_skip_marked``
   * - D7
     - Dense corrections in every group, on a line with or without long gaps.
       The issue deadline counted one cycle for each group waiting in the
       router, but a dense group holds the router for 15 to 30 bank cycles.
       Groups in flight drained hundreds of cycles past the next boundary, so
       the next pass was late, the summaries came after the deframer had fixed
       the flag, and delivery read slots whose flips were still queued.
     - serious
     - The router admits a group at its first scatter step only if a bound
       from registered bank fill levels says that it finishes scattering
       before a boundary 449 cycles after the last one. Groups that change
       the summarized pairs must also have their updates applied, and groups
       of the departing pair their flips. The first group that fails is
       dropped with the rest of the pass in one cycle, later arrivals are
       refused, and all are counted as skipped. The write-back travels with
       the group and is sent at its first scatter step, so a dropped group
       leaves nothing in the store.
     - ``ScatterBeforeBoundary``, ``LoopEmptyAtBoundary``,
       ``SummarizedSettledAtBoundary``, ``CutLeavesRouterEmpty``,
       ``rx_decode_row_set*``, ``rx_dense_cols_*``, ``rx_decode_dense_*``
       and ``rx_decode_deadline_*``

Router admission bound
----------------------

The change of row D7 was reviewed once by a reader who had only the
requirements, the plan and the Pass timing section of the specification. Each
case was worked by hand, and rows A1, A2, A4 and A5 were then checked against
the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A1
     - The fill levels floor a bank's fill, so a window bank at 12 entries
       that reports 8 lets a departing-pair group through whose flip lands at
       cycle 459.
     - none
     - No fault. A level is set while every bank's fill is at or below its
       mark, and the router takes the lowest set mark, so the fill it uses is
       an upper bound. The specification now says so.
     - ``SummarizedSettledAtBoundary``, ``ScatterBeforeBoundary``
   * - A2
     - With ``RX_PASSES`` at 2, a write-back sent at cycle 447 waits behind 13
       queued updates and is not yet applied when the next pass reads its
       codeword, so the read misses it and the bits are corrected twice.
     - none
     - No fault. A write-back does not queue. It has the highest priority in
       the bank pipeline and is served within three cycles, and an issue read
       of its key while it is pending is an assertion failure.
     - ``WritebackServedInTime``, ``IssueNotWrittenBack``
   * - A3
     - The count of B(m-7) is read from row 0 of B(m-6) at the start of
       period m. Column codewords of pair m-5 cross that row, but only the
       departing pair's flips must be applied before the boundary. A
       pair m-5 group admitted late in a pass, behind dense groups of the
       departing pair, can leave a flip into the overhead of B(m-6) queued
       when the count is read.
     - moderate
     - The flip bound now covers the groups of the pair after the departing
       one as well. No test aims at the case itself.
     - ``ReadSettledSlot``, ``rx_dense_cols_*``, ``rx_decode_row_set*``
   * - A4
     - The router is held until cycle 447 while groups issued at 412 to 425 wait
       in its FIFO, and they reach the scatter step after the boundary, where
       the cycle count has restarted.
     - none
     - No fault for a group in the router at the boundary. A group that
       reaches its first scatter step in the boundary cycle is judged by the
       bound of the old period, fails it and flushes the FIFO and both stages.
       Groups still in the decoders at the boundary would not be refused, and
       only the issue deadline keeps them out (README known issues).
     - ``LoopEmptyAtBoundary``
   * - A5
     - The store service interval of 2 cycles assumes the bank pipeline serves
       its FIFO every other cycle. Updates left by the previous pair share the
       macro of the pair being issued, so issue reads every third cycle, the
       write-backs and a row arrival can take four cycles in a row from them.
     - minor
     - Fixed in the bound. A single entry can wait longer than 2 cycles. The
       bank's priorities alone let an issue read, a merged write-back, an
       arrival, a second issue read three cycles later and the next write-back
       keep a queued update of the macro being issued waiting for five cycles,
       and a write-back, an arrival and a delayed write-back keep one of the
       other macro waiting for three. Updates of the macro being issued are
       only those left when the pair starts, and the pair's first write-back
       reaches the bank 19 cycles after its first read, by which time at most
       four of them remain, so over every stretch in which its head waits a
       bank stays within 3 cycles of one update every 2 cycles. The bound adds
       this lag (``PLM_STORE_LAG``) once to the store hold and once to the
       settle time, and a group held by the router is dropped only from cycle
       447 on and is judged again, on fresh levels, when the hold ends. The
       lists showed at most 2 cycles of lag, and ``rx_decode_directed`` still
       skips no group.
     - ``StoreServiceLag``, ``rx_decode_leftover``,
       ``ScatterBeforeBoundary``, ``SummarizedSettledAtBoundary``
   * - A6
     - The count read at aligned word 1 of B(m) could meet the arrival write
       of row 0 of B(m) in the same window banks, as in row R9.
     - none
     - No fault shown. The window memory asserts that no two accesses meet on
       a bank in any cycle.
     - ``NoBankCollision``

Store bank interleave
---------------------

The store bank of a codeword was its low five bits. A line word and a row are
both multiples of 32 bits, so that choice lined up every bit of one line lane
with one bank.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - E1
     - A noisy line lane loads one store bank. Line bit ``k`` always lies in
       a column ``c`` with ``c mod 32 = k mod 32``, so every row-part crossing
       update of the lane went to bank ``k mod 32``, which applies one update
       a cycle. With one lane at 3.5 %, the router held on that bank's room
       flag until the deadline skipped 19 groups (T4) and 18 groups (T3), and
       the next pass started late.
     - serious
     - Codeword ``32 q + l`` is held in row ``q`` of bank ``l XOR q``, defined
       once in ``plm_rx_decode_pkg`` and used by the router, the store and the
       testbenches. The 15 codewords of one residue lie in 15 banks, the eight
       codewords of a group and the two rows of one arrival cycle in different
       banks, and every bank holds 15 codewords. The store checks these rules
       over all codewords at the start of every simulation. A bank is now read at least three
       groups apart instead of four, which the write-back and arrival
       assertions still cover. The window memory layout was checked against
       the same patterns and left unchanged.
     - ``rx_decode_noisy_lane``, ``rx_decode_noisy_lane_t3`` (no skipped
       group and no late pass), ``rx_decode_bank_patterns``, the initial
       checks of ``plm_syn_store`` in every test that builds it

Proofs and coverage
-------------------

The proofs of ``make formal`` and the coverage check of ``make coverage``
found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 32 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - At a frame count narrower than 16 bits, ``TX_STATUS.frames_to_go``
       subtracted the frame count from the target at 11 bits, so a pending
       switch across the count wrap read the wrong number of frames. The
       shipped 16-bit count was not affected.
     - minor
     - The difference is taken at the width of the frame count.
     - ``plm_tx_framer_switch`` at a 5-bit frame count
   * - F2
     - Router stall cycles late in a pass eat into the issue deadline. With a
       deadline margin of m cycles, m or more stall cycles after the last
       issue make the pass end after the next boundary, so the next pass
       starts late.
     - minor
     - None. The deadline is a target by design, and a late pass is counted in
       ``RX_CNT_LATE_PASSES``. At the target rates the long runs end every
       pass by cycle 406 of 450.
     - ``plm_sched_interlock`` (proved with one stall cycle a pass at a margin
       of 2, fails with two), ``rx_long_t3``, ``rx_long_t4``
   * - F3
     - The proof macros expanded to nothing under ``read_slang``, which
       defines ``SYNTHESIS`` on every read, so a proof would have passed with
       no property in it.
     - serious
     - ``FORMAL`` is tested before ``SYNTHESIS`` in the assertion macros, the
       proof scripts undefine ``SYNTHESIS``, and the proof runner fails a
       proof whose model holds no assertion.
     - every proof of ``make formal``
   * - F4
     - The decode package held a zero test under the pair's code that no unit
       called, so its lines could never be covered.
     - minor
     - The function was removed.
     - ``make coverage``
   * - F5
     - A line gap while the receive framer hunts left the hunt's run memory
       unread for several cycles, and the next step used the macro's read
       word from before the gap. The register-file macro defines its output
       only in the cycle after a read, so the run chain could read garbage
       after a gap. The behavioural model held its output and hid this.
     - serious
     - The hunt keeps the read word in a register of its own from the cycle
       after each read and uses it until the next read.
     - ``HoldBetweenSteps`` with the strict macro models in the ``rx_core``
       and top-level lists (``rx_gaps_*``, ``rx_core_long_gaps``),
       ``plm_rx_framer_gaps``
