// Top-level test sequences

// Saturate the client with random data
task automatic test_saturate(plm_code_e code);
  longint last_frame = 13;
  max_edges = 20 * FRAME_EDGES;
  if (code == PLM_CODE_T4) start_in_code(code);
  u_source.set_flow(u_source.FLOW_SATURATE);
  run_until(frame_end_edge(last_frame));
endtask

// Feed the client with gaps and pauses so frames end in fill
task automatic test_gaps(plm_code_e code);
  longint last_frame = 13;
  max_edges = 20 * FRAME_EDGES;
  if (code == PLM_CODE_T4) start_in_code(code);
  u_source.set_gaps(300, 1, 900);
  u_source.set_flow(u_source.FLOW_GAPS);
  run_until(frame_end_edge(last_frame));
endtask

// Stream at exactly 200 Gb/s, never held off
task automatic test_steady();
  longint last_frame = 13;
  max_edges = 20 * FRAME_EDGES;
  u_source.set_flow(u_source.FLOW_STEADY);
  expect_tready = 1'b1;
  run_until(frame_end_edge(last_frame));
  if (u_source.steady_backlog > 1) begin
    fail($sformatf("steady client is %0d words behind", u_source.steady_backlog));
  end
endtask

// Fill the payload with alignment words, in place and then rotated
task automatic test_align_payload();
  max_edges = 20 * FRAME_EDGES;
  u_source.set_pattern(u_source.PATTERN_ALIGN);
  u_source.set_flow(u_source.FLOW_SATURATE);
  run_until(frame_end_edge(5));
  u_source.set_pattern(u_source.PATTERN_ALIGN_ROTATED);
  run_until(frame_end_edge(11));
endtask

// Switch once and run past the switch frame
task automatic test_switch(plm_code_e from_code, plm_code_e to_code);
  longint target;
  max_edges = 45 * FRAME_EDGES;
  if (from_code == PLM_CODE_T4) start_in_code(from_code);
  if (from_code == PLM_CODE_T3) begin
    u_source.set_flow(u_source.FLOW_SATURATE);
  end else begin
    u_source.set_gaps(150, 1, 600);
    u_source.set_flow(u_source.FLOW_GAPS);
  end
  run_until(commit_edge(2) + random_offset(0, FRAME_EDGES - 1));
  arm_switch(to_code, SWITCH_MIN + random_offset(0, 15), target);
  read_only(PLM_REG_TX_SWITCH_AT);
  read_only(PLM_REG_TX_CODE_NEXT);

  // Read the status around the switch frame commit
  run_until(commit_edge(target) - 3);
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_IRQ_STATUS);
  run_until(frame_end_edge(target + 2));
endtask

// Place switch sequences at different offsets from a commit edge
task automatic test_switch_phases();
  phase_t    phases      [6];
  int        sequences;
  longint    previous;
  longint    code_edge;
  longint    switch_edge;
  longint    committing;
  longint    target;
  plm_code_e code;

  // Set the CODE_NEXT delay after the last switch frame and the SWITCH_AT commit offset
  phases[0] = '{code_delay: 200, switch_offset: -2};
  phases[1] = '{code_delay: 0, switch_offset: 2};
  phases[2] = '{code_delay: 1, switch_offset: 0};
  phases[3] = '{code_delay: 449, switch_offset: 1};
  phases[4] = '{code_delay: 0, switch_offset: -1};
  phases[5] = '{code_delay: 100, switch_offset: 225};
  if (!$value$plusargs("sequences=%d", sequences)) sequences = 6;
  max_edges = longint'(sequences) * 19 * FRAME_EDGES + 6 * FRAME_EDGES;

  u_source.set_gaps(200, 0, 0);
  u_source.set_flow(u_source.FLOW_GAPS);
  previous = commit_edge(1);
  code = PLM_CODE_T3;
  for (int i = 0; i < sequences; i++) begin
    phase_t phase = phases[i%6];
    code = code == PLM_CODE_T3 ? PLM_CODE_T4 : PLM_CODE_T3;

    // Find the edges of both writes
    code_edge = previous + phase.code_delay;
    switch_edge = code_edge + 2;
    while ((switch_edge - tx_start) % FRAME_EDGES !=
           (phase.switch_offset + FRAME_EDGES) % FRAME_EDGES) begin
      switch_edge++;
    end
    committing = frame_at(switch_edge) + 1;
    target = committing + SWITCH_MIN;
    $display("[%0d] sequence %0d: TX_CODE_NEXT at edge %0d, TX_SWITCH_AT at edge %0d, target %0d",
             edge_count, i, code_edge, switch_edge, target);

    // Look at the status just before the previous switch frame
    if (i > 0 && code_edge == previous) read_at(previous - 2, PLM_REG_TX_STATUS);

    write_at(code_edge, PLM_REG_TX_CODE_NEXT, 32'(code));
    write_at(switch_edge, PLM_REG_TX_SWITCH_AT, 32'(target));
    read_only(PLM_REG_TX_STATUS);
    run_until(commit_edge(target) - 4);
    previous = commit_edge(target);
  end
  run_until(frame_end_edge(frame_at(previous) + 1));
endtask

// Provoke refused writes
task automatic test_refuse();
  longint target;
  longint now_frame;
  longint switch_frame;
  logic [31:0] data;
  max_edges = 32 * FRAME_EDGES;
  u_source.set_gaps(200, 0, 0);
  u_source.set_flow(u_source.FLOW_GAPS);
  write_reg(PLM_REG_IRQ_ENABLE, 32'h3);
  run_until(commit_edge(1) + 100);

  // Refuse targets out of range
  now_frame = frame_at(longint'(edge_count) + 2);
  write_reg(PLM_REG_TX_SWITCH_AT, 32'((now_frame + SWITCH_MIN) % FRAME_COUNT_WRAP));
  read_only(PLM_REG_TX_STATUS);
  now_frame = frame_at(longint'(edge_count) + 2);
  write_reg(PLM_REG_TX_SWITCH_AT, 32'((now_frame + 1 + SWITCH_MAX + 1) % FRAME_COUNT_WRAP));
  write_reg(PLM_REG_TX_SWITCH_AT, 32'(now_frame % FRAME_COUNT_WRAP));
  write_reg(PLM_REG_TX_SWITCH_AT, 32'((now_frame + 1) % FRAME_COUNT_WRAP));
  read_only(PLM_REG_TX_SWITCH_AT);
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_IRQ_STATUS);
  write_reg(PLM_REG_IRQ_STATUS, 32'h1);
  read_only(PLM_REG_TX_STATUS);

  // Judge a commit-cycle write against the next frame
  write_at(commit_edge(2), PLM_REG_TX_SWITCH_AT, 32'(frame_at(commit_edge(2)) + SWITCH_MIN));
  read_only(PLM_REG_TX_STATUS);
  write_reg(PLM_REG_IRQ_STATUS, 32'h1);

  // Refuse bad injections
  write_reg(PLM_REG_TX_INJECT, inject_value(PLM_N, 0));
  write_reg(PLM_REG_TX_INJECT, inject_value(0, PLM_N));
  write_reg(PLM_REG_TX_INJECT, inject_value(511, 511));
  read_only(PLM_REG_TX_INJECT);
  read_only(PLM_REG_TX_STATUS);
  write_reg(PLM_REG_IRQ_STATUS, 32'h1);

  // Reject a write with a strobe low
  u_apb.apb_write_strobe(PLM_REG_TX_CODE_NEXT, 32'h1, 4'hE, last_error, last_done);
  if (last_error !== 1'b1) fail("TX_CODE_NEXT write with a strobe low did not get PSLVERR");
  read_reg(PLM_REG_TX_CODE_NEXT, data);
  check_value("TX_CODE_NEXT after a strobe-low write", data, 32'h0);

  // Arm a switch late in a frame, then write TX_CODE_NEXT in the commit cycle that takes it
  wait_edge(commit_edge(3) - 20);
  arm_switch(PLM_CODE_T4, SWITCH_MIN, switch_frame);
  write_at(commit_edge(3), PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T3));
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_TX_CODE_NEXT);

  // Write while the switch is pending
  run_until(commit_edge(5) + 50);
  write_reg(PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T3));
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_TX_CODE_NEXT);
  write_reg(PLM_REG_TX_SWITCH_AT, 32'(switch_frame + 8));
  read_only(PLM_REG_TX_SWITCH_AT);
  read_only(PLM_REG_IRQ_STATUS);
  write_reg(PLM_REG_IRQ_STATUS, 32'h3);
  read_only(PLM_REG_TX_STATUS);

  // Write in the switch frame commit cycle, after pending clears
  run_until(commit_edge(switch_frame) - 10);
  write_at(commit_edge(switch_frame), PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T3));
  read_only(PLM_REG_TX_CODE_NEXT);
  target = (switch_frame + 1 + SWITCH_MAX) % FRAME_COUNT_WRAP;
  write_reg(PLM_REG_TX_SWITCH_AT, 32'(target));
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_TX_SWITCH_AT);
  $display("[%0d] switch armed %0d frames ahead, target %0d", last_done, SWITCH_MAX, target);

  // Drop the pending switch with a soft reset
  run_until(commit_edge(switch_frame + 2) + 100);
  soft_reset_on();
  read_only(PLM_REG_TX_STATUS);
  write_reg(PLM_REG_TX_SWITCH_AT, 32'd20);
  write_reg(PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T4));
  read_only(PLM_REG_TX_STATUS);
  read_only(PLM_REG_TX_CODE_NEXT);
  read_only(PLM_REG_TX_SWITCH_AT);
  soft_reset_off();
  read_only(PLM_REG_TX_STATUS);
  run_until(frame_end_edge(3));
endtask

// Inject single bits at chosen and random places
task automatic test_inject();
  int unsigned row;
  int unsigned col;
  max_edges = 24 * FRAME_EDGES;
  u_source.set_flow(u_source.FLOW_SATURATE);
  for (int pass = 0; pass < 2; pass++) begin
    for (longint frame = 0; frame < 8; frame++) begin
      wait_edge(commit_edge(frame) + 2);
      row = random_below(random_state, PLM_N);
      col = random_below(random_state, PLM_N);
      case (frame)
        0: begin
          row = 0;
          col = random_below(random_state, PLM_AW_BITS);
        end
        1: begin
          write_at(commit_edge(frame) + 100, PLM_REG_TX_INJECT, inject_value(5, 7));
          read_only(PLM_REG_TX_INJECT);
        end
        2: begin
          row = PLM_N - 1;
          col = PLM_N - 1;
        end
        3: row = 0;
        4: col = PLM_N - 1 - random_below(random_state, PLM_PAR_T4);
        default: ;
      endcase

      // Leave frames 6 and 7 clean and aim at frame 8 from the commit cycle of frame 7
      if (frame == 5 || frame == 7) begin
        read_at(commit_edge(frame + 1) + 2, PLM_REG_TX_INJECT);
      end else if (frame == 6) begin
        write_at(commit_edge(frame + 1), PLM_REG_TX_INJECT, inject_value(row, col));
        read_only(PLM_REG_TX_INJECT);
      end else begin
        write_at(commit_edge(frame) + random_offset(150, 400), PLM_REG_TX_INJECT, inject_value(
                 row, col));
        read_only(PLM_REG_TX_INJECT);
        read_at(commit_edge(frame + 1) + 2, PLM_REG_TX_INJECT);
      end
    end
    run_until(frame_end_edge(8));

    // Restart in T4, dropping an armed injection
    if (pass == 0) begin
      write_reg(PLM_REG_TX_INJECT, inject_value(10, 10));
      start_in_code(PLM_CODE_T4);
      read_only(PLM_REG_TX_INJECT);
    end
  end
endtask

// Check reset values and PSLVERR rules
task automatic test_regs_reset();
  reg_entry_t                  table_entries[18];
  logic       [          31:0] data;
  logic       [PLM_APB_AW-1:0] unmapped     [ 4];
  longint                      change_edge;

  table_entries[0] = '{PLM_REG_ID, PLM_ID_VALUE, 1'b1};
  table_entries[1] = '{PLM_REG_CTRL, 32'h0, 1'b0};
  table_entries[2] = '{PLM_REG_IRQ_STATUS, 32'h0, 1'b0};
  table_entries[3] = '{PLM_REG_IRQ_ENABLE, 32'h0, 1'b0};
  table_entries[4] = '{PLM_REG_TX_CODE_NEXT, 32'h0, 1'b0};
  table_entries[5] = '{PLM_REG_TX_SWITCH_AT, 32'h0, 1'b0};
  table_entries[6] = '{PLM_REG_TX_STATUS, 32'h0, 1'b1};
  table_entries[7] = '{PLM_REG_TX_INJECT, 32'h0, 1'b0};
  table_entries[8] = '{PLM_REG_RX_PASSES, 32'(PLM_RX_PASSES_RESET), 1'b0};
  table_entries[9] = '{PLM_REG_RX_STATUS, 32'h0, 1'b1};
  table_entries[10] = '{PLM_REG_CNT_CTRL, 32'h0, 1'b0};
  table_entries[11] = '{PLM_REG_CNT_CORR_ONES, 32'h0, 1'b1};
  table_entries[12] = '{PLM_REG_CNT_CORR_ZEROS, 32'h0, 1'b1};
  table_entries[13] = '{PLM_REG_CNT_FAILED_CW, 32'h0, 1'b1};
  table_entries[14] = '{PLM_REG_CNT_BAD_BLOCKS, 32'h0, 1'b1};
  table_entries[15] = '{PLM_REG_CNT_SLIPS, 32'h0, 1'b1};
  table_entries[16] = '{PLM_REG_CNT_SKIPPED, 32'h0, 1'b1};
  table_entries[17] = '{PLM_REG_CNT_LATE_PASSES, 32'h0, 1'b1};
  unmapped = '{12'h02C, 12'h04C, 12'h400, 12'hFFC};
  max_edges = 6 * FRAME_EDGES;

  // Read every reset value, starting right after the reset
  read_reg(PLM_REG_ID, data);
  if (last_done != tx_start + 1) fail($sformatf("first access completed at edge %0d", last_done));
  foreach (table_entries[i]) begin
    read_reg(table_entries[i].address, data);
    if (last_error !== 1'b0) fail($sformatf("read of %03h got PSLVERR", table_entries[i].address));
    check_value($sformatf("reset value of %03h", table_entries[i].address), data,
                table_entries[i].value);
  end
  $display("[%0d] reset values match", last_done);

  // Ignore address bits 1:0
  for (int low = 1; low < 4; low++) begin
    read_reg(PLM_REG_ID | PLM_APB_AW'(low), data);
    check_value($sformatf("ID read at offset %0d", low), data, PLM_ID_VALUE);
  end

  // Reject unmapped addresses
  foreach (unmapped[i]) begin
    read_reg(unmapped[i], data);
    if (last_error !== 1'b1) fail($sformatf("read of unmapped %03h got no PSLVERR", unmapped[i]));
    write_reg(unmapped[i], 32'hFFFF_FFFF);
    if (last_error !== 1'b1) fail($sformatf("write of unmapped %03h got no PSLVERR", unmapped[i]));
  end

  // Reject writes to read-only registers
  foreach (table_entries[i]) begin
    if (table_entries[i].read_only) begin
      write_reg(table_entries[i].address, 32'hFFFF_FFFF);
      if (last_error !== 1'b1) begin
        fail($sformatf("write to read-only %03h got no PSLVERR", table_entries[i].address));
      end
    end
  end
  read_reg(PLM_REG_ID, data);
  check_value("ID after a write", data, PLM_ID_VALUE);
  read_only(PLM_REG_TX_STATUS);

  // Read reserved bits as zero
  write_reg(PLM_REG_IRQ_ENABLE, 32'hFFFF_FFFF);
  if (last_error !== 1'b0) fail("IRQ_ENABLE write got PSLVERR");
  read_reg(PLM_REG_IRQ_ENABLE, data);
  check_value("IRQ_ENABLE after writing ones", data, 32'((1 << PLM_IRQ_COUNT) - 1));
  write_reg(PLM_REG_IRQ_ENABLE, 32'h0);
  write_reg(PLM_REG_TX_CODE_NEXT, 32'hFFFF_FFFE);
  if (last_error !== 1'b0) fail("TX_CODE_NEXT write of reserved bits got PSLVERR");
  read_reg(PLM_REG_TX_CODE_NEXT, data);
  check_value("TX_CODE_NEXT after writing reserved bits", data, 32'h0);

  // Reject writes with a strobe low
  for (int lane = 0; lane < 4; lane++) begin
    u_apb.apb_write_strobe(PLM_REG_IRQ_ENABLE, 32'h0000_00FF, 4'hF & ~(4'h1 << lane), last_error,
                           last_done);
    if (last_error !== 1'b1) fail($sformatf("write with strobe %0d low got no PSLVERR", lane));
  end
  read_reg(PLM_REG_IRQ_ENABLE, data);
  check_value("IRQ_ENABLE after strobe-low writes", data, 32'h0);

  // Reject RX_PASSES values 6 and 7
  for (int value = 6; value < 8; value++) begin
    write_reg(PLM_REG_RX_PASSES, 32'(value));
    if (last_error !== 1'b1) fail($sformatf("RX_PASSES write of %0d got no PSLVERR", value));
  end
  read_reg(PLM_REG_RX_PASSES, data);
  check_value("RX_PASSES after refused values", data, 32'(PLM_RX_PASSES_RESET));
  write_reg(PLM_REG_RX_PASSES, 32'h3);
  if (last_error !== 1'b0) fail("RX_PASSES write of 3 got PSLVERR");
  read_reg(PLM_REG_RX_PASSES, data);
  check_value("RX_PASSES after writing 3", data, 32'h3);

  // Keep RX_PASSES through the receive soft reset
  write_reg(PLM_REG_CTRL, CTRL_RX_RESET);
  read_reg(PLM_REG_CTRL, data);
  check_value("CTRL with rx_reset", data, CTRL_RX_RESET);
  read_reg(PLM_REG_RX_STATUS, data);
  check_value("RX_STATUS in receive reset", data, 32'h0);
  read_reg(PLM_REG_RX_PASSES, data);
  check_value("RX_PASSES in receive reset", data, 32'h3);
  write_reg(PLM_REG_CTRL, 32'h0);
  write_reg(PLM_REG_RX_PASSES, 32'(PLM_RX_PASSES_RESET));

  // Read counter control as zero
  write_reg(PLM_REG_CNT_CTRL, 32'h3);
  if (last_error !== 1'b0) fail("CNT_CTRL write got PSLVERR");
  read_reg(PLM_REG_CNT_CTRL, data);
  check_value("CNT_CTRL read", data, 32'h0);
  read_reg(PLM_REG_CNT_CORR_ONES, data);
  check_value("RX_CNT_CORR_ONES after snapshot", data, 32'h0);

  // Raise TX_REFUSED and irq_o with a refused write
  write_reg(PLM_REG_IRQ_STATUS, 32'hFF);
  read_reg(PLM_REG_IRQ_STATUS, data);
  check_value("IRQ_STATUS after writing ones", data, 32'h0);
  write_reg(PLM_REG_IRQ_ENABLE, 32'(1) << PLM_IRQ_TX_REFUSED);
  write_reg(PLM_REG_TX_SWITCH_AT, 32'(frame_at(longint'(edge_count) + 2)));
  change_edge = last_done;
  read_reg(PLM_REG_IRQ_STATUS, data);
  check_value("IRQ_STATUS after a refused write", data, 32'(1) << PLM_IRQ_TX_REFUSED);
  if (irq !== 1'b1) fail("irq_o is low with TX_REFUSED set and enabled");
  read_only(PLM_REG_TX_STATUS);

  // Drop irq_o with the enable, then with the status
  write_reg(PLM_REG_IRQ_ENABLE, 32'h0);
  @(posedge clk);
  @(posedge clk);
  if (irq !== 1'b0) fail("irq_o stays high after the enable is cleared");
  write_reg(PLM_REG_IRQ_ENABLE, 32'(1) << PLM_IRQ_TX_REFUSED);
  write_reg(PLM_REG_IRQ_STATUS, 32'(1) << PLM_IRQ_TX_REFUSED);
  @(posedge clk);
  @(posedge clk);
  if (irq !== 1'b0) fail("irq_o stays high after the status is cleared");
  read_reg(PLM_REG_IRQ_STATUS, data);
  check_value("IRQ_STATUS after clearing", data, 32'h0);
  read_only(PLM_REG_TX_STATUS);

  run_until(frame_end_edge(2));
endtask

// Reset the transmitter in mid-traffic
task automatic test_soft_reset();
  longint target;
  logic [31:0] data;
  max_edges = 20 * FRAME_EDGES;
  u_source.set_flow(u_source.FLOW_SATURATE);
  run_until(commit_edge(2) + 100);
  arm_switch(PLM_CODE_T4, 18, target);
  write_reg(PLM_REG_TX_INJECT, inject_value(3, 3));

  // Reset in the middle of a frame
  run_until(commit_edge(3) + 222);
  soft_reset_on();
  read_reg(PLM_REG_TX_STATUS, data);
  check_value("TX_STATUS in soft reset", data & ~(32'(1) << STATUS_REFUSED), 32'h0);
  write_reg(PLM_REG_TX_SWITCH_AT, 32'd40);
  write_reg(PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T4));
  read_only(PLM_REG_TX_STATUS);
  repeat (60) @(posedge clk);
  soft_reset_off();
  expect_accept_at = tx_start + 1;
  read_only(PLM_REG_TX_STATUS);
  if (last_done != tx_start + 1) fail($sformatf("read completed at edge %0d", last_done));

  // Set the shortest reset in a commit cycle
  run_until(commit_edge(3) - 10);
  write_at(commit_edge(3), PLM_REG_CTRL, CTRL_TX_RESET);
  tx_hold_from = last_done + 1;
  tx_start = NEVER;
  soft_reset_off();
  expect_accept_at = tx_start + 1;
  read_only(PLM_REG_TX_STATUS);
  run_until(frame_end_edge(4));
endtask

// Pulse rst_ni in mid-traffic
task automatic test_hard_reset();
  longint target;
  longint reset_end;
  logic [31:0] data;
  max_edges = 20 * FRAME_EDGES;
  u_source.set_flow(u_source.FLOW_SATURATE);
  write_reg(PLM_REG_IRQ_ENABLE, 32'hFF);
  run_until(commit_edge(2) + 100);
  arm_switch(PLM_CODE_T4, 20, target);
  write_reg(PLM_REG_TX_INJECT, inject_value(100, 200));
  write_reg(PLM_REG_TX_SWITCH_AT, 32'h0);

  // Hold rst_ni low for five edges mid-frame
  run_until(commit_edge(3) + 123);
  hard_reset_pulse(5, reset_end);
  expect_accept_at = reset_end + 1;
  read_reg(PLM_REG_TX_STATUS, data);
  if (last_done != reset_end + 1) fail($sformatf("first access completed at edge %0d", last_done));
  read_reg(PLM_REG_IRQ_ENABLE, data);
  check_value("IRQ_ENABLE after rst_ni", data, 32'h0);

  // Pulse for one sampled edge
  run_until(commit_edge(3) + 300);
  hard_reset_pulse(1, reset_end);
  expect_accept_at = reset_end + 1;
  read_reg(PLM_REG_ID, data);
  if (last_done != reset_end + 1) fail($sformatf("first access completed at edge %0d", last_done));
  check_value("ID after rst_ni", data, PLM_ID_VALUE);
  run_until(frame_end_edge(3));
endtask
