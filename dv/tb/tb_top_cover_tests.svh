// Cover point tests

// RX_PASSES values in an order that makes every change between 1 and 5 once
localparam int unsigned PASSES_WALK_LENGTH = 21;
localparam int unsigned PASSES_WALK[PASSES_WALK_LENGTH] = '{
    1, 2, 1, 3, 1, 4, 1, 5, 2, 3, 2, 4, 2, 5, 3, 4, 3, 5, 4, 5, 1
};

// Step RX_PASSES once a period through the walk, under a light error rate
task automatic test_cover_passes_walk();
  longint first_frame = 8;
  longint last_frame = first_frame + longint'(PASSES_WALK_LENGTH) + 6;
  max_edges = (last_frame + 4) * FRAME_EDGES;
  rx_start(PLM_CODE_T4, PASSES_WALK[0], 0, 2.0e-4, 0);

  // One pass may leave errors to the next block's flag
  u_trace.metadata("rx_clean_after_startup", "0");

  // Write once a frame, so that every period takes a new value
  for (int unsigned step = 1; step < PASSES_WALK_LENGTH; step++) begin
    rx_run_until(commit_edge(first_frame + longint'(step)) + 200);
    write_reg(PLM_REG_RX_PASSES, 32'(PASSES_WALK[step]));
    $display("[%0d] RX_PASSES %0d written", last_done, PASSES_WALK[step]);
  end
  rx_run_until(frame_end_edge(last_frame));
endtask

// Arm a switch at the most distant target, refuse writes around it and flip corner bits, then
// invert frames 24 to 27 so that the receiver loses lock and relocks inside the countdown
task automatic test_cover_switch_far();
  longint last_frame = 40;
  longint now_frame;
  longint target;
  max_edges = (last_frame + 4) * FRAME_EDGES;
  rx_start(PLM_CODE_T3, 5, 0, 0.0, 0);
  u_trace.metadata("rx_clean_after_startup", "0");
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");

  // Flip the first and last row and column and a parity column
  inject_in(5, 0, 0);
  inject_in(6, PLM_N - 1, 0);
  inject_in(7, 0, PLM_N - 1);
  inject_in(8, 17, PLM_INFO_T3 + random_below(random_state, PLM_PAR_T3));

  // Arm a flip and cancel it before the commit
  wait_edge(commit_edge(9) + 60);
  write_reg(PLM_REG_TX_INJECT, inject_value(33, 44));
  write_reg(PLM_REG_TX_INJECT, 32'(33));
  read_only(PLM_REG_TX_INJECT);
  rx_run_until(commit_edge(10) + 50);

  // Refuse targets one frame short of the lead and one frame beyond the farthest
  now_frame = frame_at(longint'(edge_count) + 2);
  write_reg(PLM_REG_TX_SWITCH_AT, 32'((now_frame + SWITCH_MIN) % FRAME_COUNT_WRAP));
  read_only(PLM_REG_TX_STATUS);
  now_frame = frame_at(longint'(edge_count) + 2);
  write_reg(PLM_REG_TX_SWITCH_AT, 32'((now_frame + 1 + SWITCH_MAX + 1) % FRAME_COUNT_WRAP));
  read_only(PLM_REG_TX_STATUS);

  // Take the farthest target, then refuse both writes while it is pending
  arm_switch(PLM_CODE_T4, SWITCH_MAX, target);
  write_reg(PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T3));
  read_only(PLM_REG_TX_STATUS);
  write_reg(PLM_REG_TX_SWITCH_AT, 32'((target + 1) % FRAME_COUNT_WRAP));
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_TX_SWITCH_AT);
  write_reg(PLM_REG_IRQ_STATUS, irq_bit(PLM_IRQ_TX_REFUSED));

  // Count the flips in a quiet stretch while the countdown runs on
  rx_run_until(commit_edge(22));
  exact_snapshot_at(commit_edge(22) + 100);

  // Lose lock in the countdown and relock before its end
  u_channel.set_burst(24 * longint'(PLM_N) * longint'(PLM_N), 4 * PLM_N * PLM_N);
  rx_run_until(commit_edge(last_frame - 1));
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_RX_STATUS);

  // Snapshot after the relock, where blocks marked at the loss still leave, so not exactly
  snapshot_counters(CNT_SNAPSHOT);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Break the word count of blocks in each way, and slip with every interrupt enabled
task automatic test_cover_count_rules();
  longint last_frame = 36;
  plm_ff_t value = '0;
  plm_ff_t mask = '0;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);

  // Name a count that fits T3 but not T4 in every copy of frame 9
  value.prev_words = PLM_SLOT_CNT_W'(PLM_SLOTS_T3 - 1);
  mask.prev_words = '1;
  for (int unsigned copy = 0; copy < PLM_FF_COPIES; copy++) begin
    u_channel.forge_copy(9, copy, value, mask, 1'b1);
  end

  // Keep two copies of frame 6 and one of frame 15, and let one copy of frame 12 disagree
  // The slip below flushes blocks 15 to 21, whose counts are then never read.
  u_channel.destroy_copy(6, 2, 1'b1);
  value.prev_words = PLM_SLOT_CNT_W'(1);
  u_channel.forge_copy(12, 0, value, mask, 1'b1);
  link_keep_one(15, 1, 1'b1);

  // Make frame 21 bad and end that run of one with a slip
  link_break_copies(21);
  link_drop(link_bit(21, LINK_FRAME_BITS / 2 + longint'(random_below(random_state, PLM_W))));

  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  link_start(PLM_CODE_T4, link_start_offset, 0.0, 1'b0);
  link_run(commit_edge(6), 1'b0);
  link_clear_irq();
  link_run(commit_edge(last_frame - 4), 1'b1);

  // Clear the slip and the flags of the broken counts
  link_check_read("IRQ_STATUS after the slip", PLM_REG_IRQ_STATUS, link_irq(PLM_IRQ_RX_SLIP),
                  link_irq(PLM_IRQ_RX_SLIP));
  clear_irq(IRQ_ALL);
  link_check_read("IRQ_STATUS after the clear", PLM_REG_IRQ_STATUS, link_irq(PLM_IRQ_RX_SLIP),
                  32'h0);
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_slips(link_slips);
endtask

// Switch with a switch frame that keeps one CRC-valid copy, so the schedule alone takes it
task automatic test_cover_switch_unagreed();
  longint last_frame = 36;
  longint target;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  link_start(PLM_CODE_T4, link_start_offset, 0.0, 1'b0);
  link_run(commit_edge(5) + random_offset(0, FRAME_EDGES - 40), 1'b0);
  link_arm(PLM_CODE_T3, SWITCH_MIN, target);
  link_keep_one(target, 1, 1'b0);
  $display("[%0d] switch frame %0d carries one CRC-valid copy", edge_count, target);
  link_run(frame_end_edge(last_frame), 1'b1);
  link_check_read("RX_STATUS after the switch", PLM_REG_RX_STATUS,
                  (32'(1) << LINK_RX_CODE) | (32'(1) << LINK_RX_SWITCH_SEEN),
                  32'(PLM_CODE_T3) << LINK_RX_CODE);
endtask

// Run the named cover test, found stays low for other names
task automatic run_cover_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "cover_passes_walk": test_cover_passes_walk();
    "cover_switch_far": test_cover_switch_far();
    "cover_count_rules": test_cover_count_rules();
    "cover_switch_unagreed": test_cover_switch_unagreed();
    default: found = 1'b0;
  endcase
endtask
