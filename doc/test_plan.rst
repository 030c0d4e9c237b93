Test plan
=========

Every rule of the specification that a test must exercise has a cover point,
and the tables below tie each point to the tests that reach it. A point is a
``cover property`` written with ``PLM_COVER`` (``rtl/common/plm_assert.svh``),
and its label is the name in the first column. Points that one RTL unit can
see are placed in that unit, next to its assertions. Points that need
testbench history, or facts from more than one unit, are placed in modules of
``dv/tb/plm_tb_cover.sv``, which are bound into the RTL and compiled into the
top-level testbench only. The decode loop points are bound into
``plm_rx_decode`` from ``dv/tb/plm_tb_cover_decode.sv``, which the decode loop
testbench (``dv/unit/rx_decode``) compiles as well. The other unit testbenches
collect the RTL points alone.

Collecting coverage
-------------------

The points are counted when you build the testbench with Verilator's
``--coverage-user``. Each simulation then writes ``coverage.dat`` into its
test folder. A point's record there has the type ``user``, its label in the
comment field and its instance in the hierarchy field. Read the counts from
these files, because ``get_coverage()`` returns 0 in Verilator. A point is
reached when its count is above zero in at least one test.

The tests named below are the ones that reached each point when the
testbenches were built with ``--coverage-user`` and these tests were run: the
``top_*`` lists, ``regfile_unit``, the ``tx_framer`` tests, and
``rx_decode_t4``, ``rx_decode_writeback``, ``rx_decode_writeback_t3``,
``rx_decode_crowd``, ``rx_decode_noisy_lane`` and ``rx_decode_noisy_lane_t3``.
Where several tests reach a point, at most three are named, those with the most
hits first. A point that no test reaches has ``none`` in the tests column and
its reason in its row.

Transmit
--------

The transmit points sit in ``plm_tx_framer``, and those of the register writes
in ``plm_regfile``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``tx_commit_t3``
     - A frame commits in T3.
     - ``rx_gaps_boundary``, ``cover_switch_far``, ``ctrl_inject_t3``
   * - ``tx_commit_t4``
     - A frame commits in T4.
     - ``cover_passes_walk``, ``rx_gaps_count``, ``rx_gaps_pass``
   * - ``tx_switch_t3_to_t4``
     - The switch frame of a switch from T3 to T4 commits.
     - ``tx_switch_phases``, ``ctrl_irq``, ``rx_count_untrusted``
   * - ``tx_switch_t4_to_t3``
     - The switch frame of a switch from T4 to T3 commits.
     - ``tx_switch_phases``, ``cover_switch_unagreed``, ``rx_forge_early``
   * - ``tx_switch_lead_min``
     - A ``TX_SWITCH_AT`` target 16 frames after the committing frame is accepted.
     - ``tx_switch_phases``, ``cover_switch_unagreed``, ``rx_switch_back``
   * - ``tx_switch_lead_max``
     - A ``TX_SWITCH_AT`` target 1023 frames after the committing frame is accepted.
     - ``cover_switch_far``, ``tx_refuse``
   * - ``tx_switch_across_wrap``
     - An accepted target lies beyond the frame-count wrap. No test reaches it. The transmit
       frame count starts at 0 after every reset and cannot be preset, so the first target
       beyond the wrap is accepted only after 64,513 frames, about 29 million cycles of top-
       level simulation. The receive side of a switch across the wrap is reached from lines that
       the model writes (``rx_switch_across_wrap``), and the proof ``plm_tx_framer_switch``
       covers the transmit side at a 5-bit frame count.
     - none
   * - ``tx_switch_at_in_commit_cycle``
     - A ``TX_SWITCH_AT`` write in a commit cycle is accepted against the frame after the one
       that commits.
     - ``tx_framer_t3``, ``tx_framer_t4``, ``tx_switch_phases``
   * - ``tx_switch_at_refused_pending``
     - A ``TX_SWITCH_AT`` write while a switch is pending is refused.
     - ``cover_switch_far``, ``tx_framer_t3``, ``tx_framer_t4``
   * - ``tx_switch_at_refused_short``
     - A ``TX_SWITCH_AT`` target fewer than 16 frames ahead is refused.
     - ``cover_switch_far``, ``tx_refuse``, ``tx_framer_reset``
   * - ``tx_switch_at_refused_far``
     - A ``TX_SWITCH_AT`` target more than 1023 frames ahead is refused.
     - ``cover_switch_far``, ``tx_refuse``, ``ctrl_irq``
   * - ``tx_code_next_refused_pending``
     - A ``TX_CODE_NEXT`` write while a switch is pending is refused.
     - ``cover_switch_far``, ``rx_switch_refused``, ``regfile_unit``
   * - ``tx_code_next_in_reset``
     - A ``TX_CODE_NEXT`` write is accepted while the transmitter is held in soft reset.
     - ``cover_passes_walk``, ``cover_count_rules``, ``cover_switch_unagreed``
   * - ``tx_write_refused_in_reset``
     - A ``TX_SWITCH_AT`` or ``TX_INJECT`` write is refused while the transmitter is held in
       soft reset.
     - ``regfile_unit``, ``tx_refuse``, ``tx_soft_reset``
   * - ``tx_inject_row_first``
     - A flip in row 0 is committed with its frame.
     - ``cover_switch_far``, ``ctrl_inject_t3``, ``ctrl_inject_t4``
   * - ``tx_inject_row_last``
     - A flip in row 479 is committed with its frame.
     - ``cover_switch_far``, ``tx_inject``, ``ctrl_inject_t3``
   * - ``tx_inject_col_first``
     - A flip in column 0 is committed with its frame.
     - ``cover_switch_far``, ``tx_framer_reset``, ``tx_framer_t3``
   * - ``tx_inject_col_last``
     - A flip in column 479 is committed with its frame.
     - ``cover_switch_far``, ``tx_framer_t3``, ``tx_framer_t4``
   * - ``tx_inject_parity_col``
     - A flip in a parity column of the frame's code is committed with its frame.
     - ``cover_switch_far``, ``tx_inject``, ``ctrl_inject_t3``
   * - ``tx_inject_refused_range``
     - A ``TX_INJECT`` row or column above 479 is refused.
     - ``tx_refuse``, ``tx_framer_reset``, ``tx_framer_t3``
   * - ``tx_inject_cancelled``
     - A ``TX_INJECT`` write with ``arm`` clear cancels an armed flip.
     - ``cover_switch_far``, ``tx_framer_reset``, ``tx_framer_t3``

Receive framer
--------------

These points sit in ``plm_rx_framer``, except relock, which the testbench
follows.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``rx_lock``
     - The hunt ends in lock.
     - ``cover_switch_far``, ``cover_passes_walk``, ``rx_align_relock``
   * - ``rx_frame_good_agreed``
     - A locked frame at the expected offset is good and agreed.
     - ``cover_passes_walk``, ``cover_switch_far``, ``rx_gaps_boundary``
   * - ``rx_frame_good_unagreed``
     - A locked frame at the expected offset is good but not agreed, so it keeps the expected
       count.
     - ``rx_switch_unagreed_t3_t4``, ``rx_switch_unagreed_t4_t3``, ``rx_forge_lone_count``
   * - ``rx_slip_dropped_bit``
     - A slip to an earlier offset, which a dropped bit causes.
     - ``cover_count_rules``, ``rx_slip_drop_t3``, ``rx_slip_random``
   * - ``rx_slip_inserted_bit``
     - A slip to a later offset, which an inserted bit causes.
     - ``rx_slip_insert_t4``, ``rx_slip_random``, ``rx_slip_word_edge``
   * - ``rx_slip_word_earlier``
     - A slip moves the frame into the line word before the expected one.
     - ``rx_slip_word_edge``
   * - ``rx_slip_word_later``
     - A slip moves the frame into the line word after the expected one.
     - ``rx_slip_word_edge``
   * - ``rx_bad_frame_first``
     - The first bad frame in a row is taken as a block.
     - ``rx_false_frame``, ``rx_count_untrusted``, ``cover_count_rules``
   * - ``rx_bad_frame_second``
     - The second bad frame in a row is taken as a block.
     - ``cover_switch_far``, ``rx_align_relock``, ``rx_loss_relock``
   * - ``rx_bad_frame_third``
     - The third bad frame in a row is taken as a block.
     - ``cover_switch_far``, ``rx_align_relock``, ``rx_loss_relock``
   * - ``rx_loss``
     - The fourth bad frame in a row is a loss of lock.
     - ``cover_switch_far``, ``rx_align_relock``, ``rx_loss_relock``
   * - ``rx_bad_hit_without_crc_near_slip``
     - A hit at the expected offset without a CRC-valid copy is a bad frame although a slip
       target lies nearby. No test reaches it, and no line can. The alignment word differs from
       each of its shifts by 1 to 51 bits in at least 13 places, so two hits of at most 6
       mismatches lie at least 52 bits apart, and a hit at the expected offset leaves no slip
       target within 8 bits.
     - none
   * - ``rx_bad_run_ended_by_good``
     - A good frame ends a run of bad frames.
     - ``rx_false_frame``, ``rx_count_untrusted``, ``ctrl_rx_count_t3``
   * - ``rx_bad_run_ended_by_slip``
     - A slip ends a run of bad frames.
     - ``cover_count_rules``
   * - ``rx_relock``
     - The receiver locks again after a loss of lock.
     - ``cover_switch_far``, ``rx_align_relock``, ``rx_loss_relock``

Code schedule
-------------

These points sit in ``plm_rx_sched``, the mixed pairs in a testbench module
bound into ``plm_rx_core``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``rx_block_t3``
     - A block is taken in T3.
     - ``cover_switch_far``, ``rx_gaps_boundary``, ``ctrl_inject_t3``
   * - ``rx_block_t4``
     - A block is taken in T4.
     - ``cover_passes_walk``, ``cover_count_rules``, ``ctrl_inject_t4``
   * - ``rx_lock_in_countdown``
     - The lock block carries an announced switch, so the schedule is loaded with it.
     - ``cover_switch_far``, ``rx_switch_back``
   * - ``rx_switch_announced``
     - An agreed frame announces a switch that the schedule takes.
     - ``cover_switch_far``, ``cover_switch_unagreed``, ``rx_forge_early``
   * - ``rx_switch_announced_lead_min``
     - The announcing frame carries a countdown of 16.
     - ``cover_switch_unagreed``, ``rx_switch_refused``, ``ctrl_irq``
   * - ``rx_switch_announced_lead_max``
     - The announcing frame carries a countdown of 1023.
     - ``cover_switch_far``
   * - ``rx_schedule_override``
     - Agreed copies that differ from the expected fields override the schedule.
     - ``ctrl_irq``, ``rx_switch_unagreed_t3_t4``, ``rx_switch_unagreed_t4_t3``
   * - ``rx_switch_t3_to_t4``
     - The schedule takes the switch frame of a switch from T3 to T4.
     - ``ctrl_irq``, ``rx_count_untrusted``, ``rx_forge_early``
   * - ``rx_switch_t4_to_t3``
     - The schedule takes the switch frame of a switch from T4 to T3.
     - ``cover_switch_unagreed``, ``rx_forge_early``, ``rx_forge_lone_count``
   * - ``rx_switch_at_unagreed_frame``
     - The switch frame is taken from the schedule while it is not agreed.
     - ``cover_switch_unagreed``
   * - ``rx_switch_across_wrap``
     - A block inside an announced countdown lies before the frame-count wrap and its switch
       frame after it.
     - ``rx_wrap_switch_zero``, ``rx_wrap_switch``
   * - ``rx_switch_dropped_at_loss``
     - A loss of lock drops an announced switch.
     - ``cover_switch_far``, ``rx_switch_unlocked``
   * - ``rx_mixed_pair_age_1``
     - The pair that straddles a switch is decoded as the newest pair of the window.
     - ``cover_switch_unagreed``, ``ctrl_irq``, ``rx_forge_early``
   * - ``rx_mixed_pair_age_2``
     - The pair that straddles a switch is decoded as the second newest pair.
     - ``cover_switch_unagreed``, ``ctrl_irq``, ``rx_forge_early``
   * - ``rx_mixed_pair_age_3``
     - The pair that straddles a switch is decoded as the third newest pair.
     - ``cover_switch_unagreed``, ``ctrl_irq``, ``rx_forge_early``
   * - ``rx_mixed_pair_age_4``
     - The pair that straddles a switch is decoded as the fourth newest pair.
     - ``cover_switch_unagreed``, ``ctrl_irq``, ``rx_forge_early``
   * - ``rx_mixed_pair_age_5``
     - The pair that straddles a switch is decoded as the oldest pair.
     - ``cover_switch_unagreed``, ``ctrl_irq``, ``rx_forge_early``

Bad flag and word count
-----------------------

The flag points sit in ``plm_deframer`` and are taken when the flag of a block
is fixed. The count points are taken in a testbench module bound into
``plm_deframer`` when the count check of a block returns.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``rx_flag_clear``
     - An unmarked block with a trusted count, zero syndromes and its own code is delivered
       without the flag.
     - ``cover_passes_walk``, ``cover_switch_far``, ``rx_gaps_boundary``
   * - ``rx_flag_marked``
     - A marked block is flagged.
     - ``rx_slip_random``, ``rx_slip_word_edge``, ``cover_switch_far``
   * - ``rx_flag_untrusted_count``
     - A block is flagged for an untrusted count alone.
     - ``cover_count_rules``, ``rx_count_untrusted``, ``rx_own_code``
   * - ``rx_flag_nonzero_syndrome``
     - A block is flagged for a nonzero syndrome alone.
     - ``rx_gaps_boundary``, ``ctrl_rx_count_t3``, ``ctrl_rx_count_t4``
   * - ``rx_flag_own_code``
     - A block is flagged because its own copies name the other code, alone.
     - ``rx_switch_unagreed_t3_t4``, ``rx_own_code``
   * - ``rx_count_no_crc``
     - No copy of the next block passes its CRC.
     - ``rx_count_untrusted``
   * - ``rx_count_copies_disagree``
     - Two CRC-valid copies of the next block differ.
     - ``cover_count_rules``, ``rx_own_code``
   * - ``rx_count_above_slots``
     - The agreed count is above the slot count of the block's code.
     - ``rx_switch_unagreed_t4_t3``, ``cover_count_rules``
   * - ``rx_count_above_t4_slots``
     - The agreed count of a T4 block is 413 to 421, above its slots but within those of T3.
     - ``rx_switch_unagreed_t4_t3``, ``cover_count_rules``
   * - ``rx_count_one_copy``
     - A single CRC-valid copy gives a trusted count.
     - ``cover_count_rules``, ``rx_forge_lone_count``, ``rx_switch_unagreed_t4_t3``
   * - ``rx_count_two_copies``
     - Two identical CRC-valid copies give a trusted count while the third fails its CRC.
     - ``cover_count_rules``

RX_PASSES
---------

These points are taken in a testbench module bound into ``plm_regfile`` at the
receive block boundary.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``rx_passes_1``
     - One pass takes effect at a boundary.
     - ``cover_passes_walk``, ``rx_passes_change``
   * - ``rx_passes_2``
     - Two passes take effect at a boundary.
     - ``cover_passes_walk``, ``rx_passes_change``
   * - ``rx_passes_3``
     - Three passes take effect at a boundary.
     - ``ctrl_reset_rx``, ``rx_noisy_lane``, ``cover_passes_walk``
   * - ``rx_passes_4``
     - Four passes take effect at a boundary.
     - ``ctrl_reset_tx``, ``cover_passes_walk``
   * - ``rx_passes_5``
     - Five passes take effect at a boundary.
     - ``cover_switch_far``, ``rx_gaps_boundary``, ``cover_count_rules``
   * - ``rx_passes_write_at_boundary``
     - An ``RX_PASSES`` write lands in a boundary cycle.
     - ``rx_passes_change``
   * - ``rx_passes_1_to_2``
     - The value in effect changes from 1 to 2.
     - ``cover_passes_walk``
   * - ``rx_passes_1_to_3``
     - The value in effect changes from 1 to 3.
     - ``cover_passes_walk``, ``rx_passes_change``
   * - ``rx_passes_1_to_4``
     - The value in effect changes from 1 to 4.
     - ``cover_passes_walk``
   * - ``rx_passes_1_to_5``
     - The value in effect changes from 1 to 5.
     - ``cover_passes_walk``
   * - ``rx_passes_2_to_1``
     - The value in effect changes from 2 to 1.
     - ``cover_passes_walk``
   * - ``rx_passes_2_to_3``
     - The value in effect changes from 2 to 3.
     - ``cover_passes_walk``
   * - ``rx_passes_2_to_4``
     - The value in effect changes from 2 to 4.
     - ``cover_passes_walk``
   * - ``rx_passes_2_to_5``
     - The value in effect changes from 2 to 5.
     - ``cover_passes_walk``
   * - ``rx_passes_3_to_1``
     - The value in effect changes from 3 to 1.
     - ``cover_passes_walk``
   * - ``rx_passes_3_to_2``
     - The value in effect changes from 3 to 2.
     - ``cover_passes_walk``, ``rx_passes_change``
   * - ``rx_passes_3_to_4``
     - The value in effect changes from 3 to 4.
     - ``cover_passes_walk``
   * - ``rx_passes_3_to_5``
     - The value in effect changes from 3 to 5.
     - ``cover_passes_walk``, ``rx_noisy_lane``
   * - ``rx_passes_4_to_1``
     - The value in effect changes from 4 to 1.
     - ``cover_passes_walk``
   * - ``rx_passes_4_to_2``
     - The value in effect changes from 4 to 2.
     - ``cover_passes_walk``
   * - ``rx_passes_4_to_3``
     - The value in effect changes from 4 to 3.
     - ``cover_passes_walk``
   * - ``rx_passes_4_to_5``
     - The value in effect changes from 4 to 5.
     - ``cover_passes_walk``
   * - ``rx_passes_5_to_1``
     - The value in effect changes from 5 to 1.
     - ``cover_passes_walk``, ``rx_passes_change``
   * - ``rx_passes_5_to_2``
     - The value in effect changes from 5 to 2.
     - ``cover_passes_walk``
   * - ``rx_passes_5_to_3``
     - The value in effect changes from 5 to 3.
     - ``cover_passes_walk``, ``rx_noisy_lane``
   * - ``rx_passes_5_to_4``
     - The value in effect changes from 5 to 4.
     - ``cover_passes_walk``

Decode loop
-----------

These points are taken in a testbench module bound into ``plm_rx_decode``, so
that they stay clear of changes inside the router and the store.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``rx_router_hold``
     - The router holds on a bank room flag.
     - ``rx_noisy_lane``, ``rx_decode_noisy_lane``, ``rx_decode_noisy_lane_t3``
   * - ``rx_router_extra``
     - The router takes an extra cycle for a group.
     - ``rx_noisy_lane``, ``rx_decode_noisy_lane``, ``rx_decode_noisy_lane_t3``
   * - ``rx_read_merged``
     - An issue read takes in crossing updates still queued in a store bank.
     - ``rx_noisy_lane``, ``rx_decode_writeback_t3``, ``rx_decode_noisy_lane``
   * - ``rx_writeback_rmw``
     - A write-back reads, modifies and writes a store entry.
     - ``rx_noisy_lane``, ``rx_decode_writeback_t3``, ``rx_decode_writeback``
   * - ``rx_group_skipped``
     - The issue deadline skips groups.
     - ``rx_noisy_lane``, ``rx_decode_noisy_lane``, ``rx_decode_noisy_lane_t3``
   * - ``rx_pass_late``
     - A pass starts late because groups of the previous pass are in flight.
     - Excluded as unreachable, because the router's admission bound empties the
       loop before every boundary (``dv/coverage/exclusions.txt``)
   * - ``rx_store_fifo_room_mark``
     - A store bank FIFO reaches its room mark, so its room flag falls.
     - ``rx_noisy_lane``, ``rx_decode_noisy_lane``, ``rx_decode_noisy_lane_t3``
   * - ``rx_flip_fifo_room_mark``
     - A window memory flip FIFO reaches its room mark, so its room flag falls.
     - ``rx_false_frame``, ``cover_switch_far``, ``rx_slip_random``

Line gaps
---------

These points are taken in the testbench module bound into ``plm_rx_core``. The
block start is taken from the framer's count of line words to the next frame.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``rx_gap_at_boundary``
     - The framed word stream has a gap right after the last word of a block or right after its
       first word, while locked.
     - ``rx_gaps_boundary``
   * - ``rx_gap_in_pass``
     - The line has a gap while a pass runs.
     - ``rx_gaps_pass``, ``rx_t4_offset``

Interrupts
----------

Each source is covered when it is set while enabled, set while masked, and
cleared by a write of one while set. The points sit in ``plm_regfile``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``irq_tx_refused_set``
     - ``TX_REFUSED`` is set while enabled.
     - ``tx_refuse``, ``regfile_unit``, ``ctrl_irq``
   * - ``irq_tx_refused_masked``
     - ``TX_REFUSED`` is set while masked.
     - ``cover_switch_far``, ``regfile_unit``, ``rx_switch_refused``
   * - ``irq_tx_refused_cleared``
     - ``TX_REFUSED`` is cleared by a write of one.
     - ``regfile_unit``, ``rx_switch_refused``, ``tx_refuse``
   * - ``irq_tx_switched_set``
     - ``TX_SWITCHED`` is set while enabled.
     - ``regfile_unit``, ``ctrl_irq``, ``tx_refuse``
   * - ``irq_tx_switched_masked``
     - ``TX_SWITCHED`` is set while masked.
     - ``tx_switch_phases``, ``cover_switch_unagreed``, ``rx_forge_early``
   * - ``irq_tx_switched_cleared``
     - ``TX_SWITCHED`` is cleared by a write of one.
     - ``regfile_unit``, ``ctrl_irq``, ``rx_switch_refused``
   * - ``irq_rx_lock_change_set``
     - ``RX_LOCK_CHANGE`` is set while enabled.
     - ``cover_count_rules``, ``ctrl_irq``, ``ctrl_reset_hard``
   * - ``irq_rx_lock_change_masked``
     - ``RX_LOCK_CHANGE`` is set while masked.
     - ``cover_switch_far``, ``rx_align_relock``, ``rx_loss_relock``
   * - ``irq_rx_lock_change_cleared``
     - ``RX_LOCK_CHANGE`` is cleared by a write of one.
     - ``cover_count_rules``, ``regfile_unit``, ``ctrl_irq``
   * - ``irq_rx_slip_set``
     - ``RX_SLIP`` is set while enabled.
     - ``cover_count_rules``, ``regfile_unit``
   * - ``irq_rx_slip_masked``
     - ``RX_SLIP`` is set while masked.
     - ``rx_slip_random``, ``rx_slip_word_edge``, ``ctrl_slip_mid_pass_t3``
   * - ``irq_rx_slip_cleared``
     - ``RX_SLIP`` is cleared by a write of one.
     - ``cover_count_rules``, ``regfile_unit``, ``rx_slip_word_edge``
   * - ``irq_rx_switch_seen_set``
     - ``RX_SWITCH_SEEN`` is set while enabled.
     - ``ctrl_irq``, ``regfile_unit``
   * - ``irq_rx_switch_seen_masked``
     - ``RX_SWITCH_SEEN`` is set while masked.
     - ``cover_switch_far``, ``cover_switch_unagreed``, ``rx_forge_early``
   * - ``irq_rx_switch_seen_cleared``
     - ``RX_SWITCH_SEEN`` is cleared by a write of one.
     - ``ctrl_irq``, ``regfile_unit``, ``rx_slip_pending``
   * - ``irq_rx_code_disagree_set``
     - ``RX_CODE_DISAGREE`` is set while enabled.
     - ``ctrl_irq``, ``regfile_unit``
   * - ``irq_rx_code_disagree_masked``
     - ``RX_CODE_DISAGREE`` is set while masked.
     - ``regfile_unit``, ``rx_switch_unagreed_t3_t4``, ``rx_switch_unagreed_t4_t3``
   * - ``irq_rx_code_disagree_cleared``
     - ``RX_CODE_DISAGREE`` is cleared by a write of one.
     - ``regfile_unit``, ``ctrl_irq``
   * - ``irq_rx_bad_block_set``
     - ``RX_BAD_BLOCK`` is set while enabled.
     - ``cover_count_rules``, ``ctrl_irq``, ``ctrl_reset_hard``
   * - ``irq_rx_bad_block_masked``
     - ``RX_BAD_BLOCK`` is set while masked.
     - ``rx_slip_random``, ``rx_slip_pending``, ``rx_slip_word_edge``
   * - ``irq_rx_bad_block_cleared``
     - ``RX_BAD_BLOCK`` is cleared by a write of one.
     - ``cover_count_rules``, ``ctrl_irq``, ``regfile_unit``
   * - ``irq_cnt_saturated_set``
     - ``CNT_SATURATED`` is set while enabled.
     - ``regfile_unit``
   * - ``irq_cnt_saturated_masked``
     - ``CNT_SATURATED`` is set while masked. No test reaches it. Only ``regfile_unit``
       saturates a counter, which takes 16.8 million cycles, and it does so once, with the
       source enabled.
     - none
   * - ``irq_cnt_saturated_cleared``
     - ``CNT_SATURATED`` is cleared by a write of one.
     - ``regfile_unit``

Counters
--------

The points sit in ``plm_regfile``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``cnt_snapshot_taken``
     - A snapshot alone is taken.
     - ``ctrl_slip_mid_pass_t3``, ``ctrl_slip_mid_pass_t4``, ``ctrl_rx_count_t3``
   * - ``cnt_clear_taken``
     - A clear alone is taken.
     - ``regfile_unit``, ``ctrl_rx_count_t3``, ``ctrl_rx_count_t4``
   * - ``cnt_snapshot_and_clear``
     - Snapshot and clear are written together.
     - ``ctrl_rx_count_t3``, ``ctrl_rx_count_t4``, ``regfile_unit``
   * - ``cnt_snapshot_on_increment``
     - A snapshot meets a counter increment in the same cycle.
     - ``ctrl_slip_mid_pass_t3``, ``ctrl_slip_mid_pass_t4``, ``ctrl_rx_count_t3``
   * - ``cnt_clear_on_increment``
     - A clear meets a counter increment in the same cycle.
     - ``ctrl_rx_count_t3``, ``ctrl_rx_count_t4``, ``regfile_unit``
   * - ``cnt_saturation``
     - A live counter reaches its maximum.
     - ``regfile_unit``

Resets
------

These points are taken in a testbench module bound into ``plm_fec_top``.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Cover point
     - Shows
     - Tests
   * - ``tx_soft_reset_in_traffic``
     - ``CTRL.tx_reset`` is set alone while the line runs and the receiver is locked.
     - ``ctrl_irq``, ``ctrl_reset_tx``
   * - ``rx_soft_reset_in_traffic``
     - ``CTRL.rx_reset`` is set alone while line words arrive and the receiver is locked.
     - ``ctrl_irq``, ``ctrl_reset_rx``, ``rx_soft_reset``
   * - ``hard_reset_in_traffic``
     - ``rst_ni`` falls while the line runs and the receiver is locked.
     - ``ctrl_reset_hard``
   * - ``tx_client_word_after_tx_reset``
     - A client word is accepted at the first edge after the transmit soft reset ends at which
       the port takes one.
     - ``tx_soft_reset``, ``ctrl_irq``, ``ctrl_reset_tx``
   * - ``rx_line_word_after_rx_reset``
     - A line word arrives at the first edge after the receive soft reset ends at which the port
       takes one.
     - ``ctrl_irq``, ``ctrl_reset_rx``, ``rx_soft_reset``
   * - ``apb_access_after_hard_reset``
     - An APB access completes at the first edge after ``rst_ni`` ends.
     - ``cover_passes_walk``, ``cover_switch_far``, ``rx_gaps_boundary``
   * - ``apb_access_after_tx_reset``
     - An APB access starts as the transmit soft reset ends and completes within two edges.
     - ``ctrl_reset_tx``
   * - ``apb_access_after_rx_reset``
     - An APB access starts as the receive soft reset ends and completes within two edges.
     - ``ctrl_reset_rx``
