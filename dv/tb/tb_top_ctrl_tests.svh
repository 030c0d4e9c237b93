// Counter, interrupt, injection and reset tests

localparam logic [31:0] CNT_SNAPSHOT = 32'h1;
localparam logic [31:0] CNT_CLEAR = 32'h2;
localparam logic [31:0] IRQ_ALL = 32'((1 << PLM_IRQ_COUNT) - 1);
localparam int unsigned RX_STATUS_DISAGREE = 3;

// Sources the interrupt test must see set
localparam logic [31:0] IRQ_RAISED = 32'h77;

// Alignment word bit 3 is one and bit 50 is zero
localparam int unsigned ALIGN_ONE_COL = 3;
localparam int unsigned ALIGN_ZERO_COL = 50;

// Complete frames held back before the replay reaches the receive line
localparam int unsigned REPLAY_RESERVE = 8;

int unsigned inject_count = 0;
int unsigned exact_snapshots = 0;

// Replay of complete transmit frames
bit replay_on = 1'b0;
logic [PLM_W-1:0] replay_partial[$];
logic [PLM_W-1:0] replay_ready[$];
int unsigned replay_frames = 0;

function automatic void replay_push_oldest();
  for (int i = 0; i < int'(PLM_WORDS); i++) u_rx_driver.push(1'b1, replay_ready.pop_front());
endfunction

// Record the line, releasing a frame once the reserve behind it is complete
always @(posedge clk) begin
  if (replay_on && tx_line_valid) begin
    replay_partial.push_back(tx_line_data);
    if (replay_partial.size() == PLM_WORDS) begin
      foreach (replay_partial[i]) replay_ready.push_back(replay_partial[i]);
      replay_partial.delete();
      replay_frames++;
      if (replay_ready.size() > REPLAY_RESERVE * PLM_WORDS) replay_push_oldest();
    end
  end
end

// Stop recording and send every complete frame, dropping a partial one
function automatic void replay_flush();
  replay_on = 1'b0;
  replay_partial.delete();
  while (replay_ready.size() != 0) replay_push_oldest();
endfunction

function automatic logic [31:0] irq_bit(plm_irq_e source);
  return 32'(1) << source;
endfunction

// Read the seven counter snapshots
task automatic read_counters();
  read_only(PLM_REG_CNT_CORR_ONES);
  read_only(PLM_REG_CNT_CORR_ZEROS);
  read_only(PLM_REG_CNT_FAILED_CW);
  read_only(PLM_REG_CNT_BAD_BLOCKS);
  read_only(PLM_REG_CNT_SLIPS);
  read_only(PLM_REG_CNT_SKIPPED);
  read_only(PLM_REG_CNT_LATE_PASSES);
endtask

task automatic snapshot_counters(logic [31:0] request);
  write_reg(PLM_REG_CNT_CTRL, request);
  read_counters();
endtask

// Take a snapshot that the checker must find exact
task automatic exact_snapshot_at(longint done_edge);
  write_at(done_edge, PLM_REG_CNT_CTRL, CNT_SNAPSHOT);
  read_counters();
  exact_snapshots++;
  u_trace.metadata("ctrl_exact_snapshots", $sformatf("%0d", exact_snapshots));
  $display("[%0d] counter snapshot %0d in a quiet stretch", done_edge, exact_snapshots);
endtask

// Snapshot back to back, with or without a clear, until the given edge
task automatic snapshot_until(longint end_edge, logic [31:0] request);
  int unsigned count = 0;
  while (longint'(edge_count) + 16 < end_edge) begin
    snapshot_counters(request);
    count++;
  end
  $display("[%0d] %0d snapshots with CNT_CTRL %0h", edge_count, count, request);
endtask

// Arm a flip for the given frame from inside the frame before it
task automatic inject_in(longint frame, int unsigned row, int unsigned col);
  longint done_edge;
  string  place;
  done_edge = commit_edge(frame - 1) + random_offset(20, FRAME_EDGES - 20);
  if (done_edge < longint'(edge_count) + 4) done_edge = longint'(edge_count) + 4;
  if (done_edge >= commit_edge(frame)) begin
    fail($sformatf("no room to arm a flip for frame %0d", frame));
  end
  write_at(done_edge, PLM_REG_TX_INJECT, inject_value(row, col));
  if (last_error !== 1'b0) fail("TX_INJECT write got PSLVERR");
  place = $sformatf("%0d %0d %0d", frame, row, col);
  u_trace.metadata($sformatf("inject_%0d", inject_count), place);
  inject_count++;
  $display("[%0d] flip armed for frame %0d, row %0d, column %0d", done_edge, frame, row, col);
endtask

// Poll IRQ_STATUS and RX_STATUS in turn, back to back, until the given edge
task automatic poll_status_until(longint end_edge);
  while (longint'(edge_count) + 4 < end_edge) begin
    read_only(PLM_REG_IRQ_STATUS);
    read_only(PLM_REG_RX_STATUS);
  end
endtask

// Clear interrupt sources and read the result
task automatic clear_irq(logic [31:0] sources);
  write_reg(PLM_REG_IRQ_STATUS, sources);
  read_only(PLM_REG_IRQ_STATUS);
endtask

// Change the channel error rate without restarting its gearbox
function automatic void set_channel_ber(real ber);
  u_channel.bit_error_rate = ber;
  u_channel.next_error = u_channel.draw_error_gap();
  $display("[%0d] channel: BER %0.2e", edge_count, ber);
endfunction

// Resume the paused channel so that its first word is sampled at the given edge
task automatic resume_channel_at(longint word_edge);
  fork
    begin
      automatic longint release_edge = word_edge - 2;
      wait_edge(release_edge);
      @(negedge clk);
      u_channel.pause_output(1'b0);
    end
  join_none
endtask

// Single flips in the overhead, the parity and the payload, then one in every frame
task automatic test_ctrl_inject(plm_code_e code);
  int unsigned parity;
  int unsigned row;
  longint last_frame = 64;
  parity = code == PLM_CODE_T3 ? PLM_PAR_T3 : PLM_PAR_T4;
  max_edges = (last_frame + 4) * FRAME_EDGES;
  rx_start(code, 5, 0, 0.0, 0);
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");

  // One flip in the alignment word, counted alone
  inject_in(5, 0, ALIGN_ONE_COL);
  read_only(PLM_REG_TX_INJECT);
  rx_run_until(commit_edge(16));
  exact_snapshot_at(commit_edge(16) + 100);
  inject_in(18, 0, ALIGN_ZERO_COL);
  rx_run_until(commit_edge(28));
  exact_snapshot_at(commit_edge(28) + 200);

  // Frame-field copies, parity columns and the last bit
  inject_in(30, 0, PLM_AW_BITS + random_below(random_state, PLM_FF_BITS));
  inject_in(31, 0, PLM_AW_BITS + PLM_FF_BITS + random_below(random_state, PLM_FF_BITS));
  inject_in(32, 0, PLM_AW_BITS + 2 * PLM_FF_BITS + random_below(random_state, PLM_FF_BITS));
  inject_in(34, 0, PLM_N - 1 - random_below(random_state, parity));
  row = 1 + random_below(random_state, PLM_N - 1);
  inject_in(36, row, PLM_N - 1 - random_below(random_state, parity));
  inject_in(38, PLM_N - 1, PLM_N - 1);
  snapshot_counters(CNT_SNAPSHOT);

  // A flip in every frame
  for (longint frame = 40; frame < 52; frame++) begin
    row = random_below(random_state, PLM_N);
    inject_in(frame, row, random_below(random_state, PLM_N));
  end
  rx_run_until(commit_edge(63));
  exact_snapshot_at(commit_edge(63) + 300);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Counters against the model, with snapshots and clears in the middle of corrections
task automatic test_ctrl_rx_count(plm_code_e code, real ber);
  longint last_frame = 50;
  max_edges = (last_frame + 4) * FRAME_EDGES;

  // Five whole rows inverted in frame 12 leave codewords and blocks that cannot be corrected
  u_channel.set_burst(12 * longint'(PLM_N) * longint'(PLM_N) + 100 * longint'(PLM_N), 5 * PLM_N);
  rx_start(code, 5, 0, 0.0, 0);
  u_trace.metadata("rx_clean_after_startup", "0");
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");
  rx_run_until(commit_edge(5));

  // Random errors with snapshot and clear together
  set_channel_ber(ber);
  snapshot_until(commit_edge(15), CNT_SNAPSHOT | CNT_CLEAR);
  set_channel_ber(0.0);
  rx_run_until(commit_edge(28));

  // Snapshot in the quiet stretch, clear there and read zero
  exact_snapshot_at(commit_edge(28) + 50);
  write_reg(PLM_REG_CNT_CTRL, CNT_CLEAR);
  read_counters();
  exact_snapshot_at(longint'(edge_count) + 20);

  // Random errors again with snapshots alone, two clean frames after the exact snapshots
  rx_run_until(commit_edge(30));
  set_channel_ber(ber);
  snapshot_until(commit_edge(35), CNT_SNAPSHOT);
  set_channel_ber(0.0);
  rx_run_until(commit_edge(49));
  exact_snapshot_at(commit_edge(49) + 100);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Every interrupt source that the ports can raise, with irq_o checked against each status read
task automatic test_ctrl_irq();
  longint last_frame = 48;
  longint target;
  longint reset_end;
  max_edges = (last_frame + 4) * FRAME_EDGES;
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  read_only(PLM_REG_IRQ_STATUS);
  rx_start(PLM_CODE_T3, 5, 0, 0.0, 0);
  u_trace.metadata("rx_clean_after_startup", "0");
  u_trace.metadata("ctrl_irq_sources", $sformatf("%02h", IRQ_RAISED));

  // Refused write
  write_reg(PLM_REG_TX_SWITCH_AT, 32'(frame_at(longint'(edge_count) + 2)));
  read_only(PLM_REG_IRQ_STATUS);
  clear_irq(irq_bit(PLM_IRQ_TX_REFUSED));

  // Lock
  wait_edge(commit_edge(2));
  poll_status_until(commit_edge(3) + 100);
  clear_irq(irq_bit(PLM_IRQ_RX_LOCK_CHANGE));

  // Announced switch seen by the receiver
  arm_switch(PLM_CODE_T4, PLM_SWITCH_MIN, target);
  poll_status_until(commit_edge(frame_at(longint'(edge_count)) + 2) + 100);
  clear_irq(irq_bit(PLM_IRQ_RX_SWITCH_SEEN));

  // Lock block delivered with tuser, with the enables changed on the way
  wait_edge(commit_edge(8) + 200);
  write_reg(PLM_REG_IRQ_ENABLE, irq_bit(PLM_IRQ_RX_BAD_BLOCK));
  poll_status_until(commit_edge(10) + 200);
  write_reg(PLM_REG_IRQ_ENABLE, 32'h0);
  read_only(PLM_REG_IRQ_STATUS);
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  read_only(PLM_REG_IRQ_STATUS);
  clear_irq(irq_bit(PLM_IRQ_RX_BAD_BLOCK));

  // Clear TX_SWITCHED in the cycle it is set, then after
  rx_run_until(commit_edge(target) - 30);
  read_only(PLM_REG_IRQ_STATUS);
  write_at(commit_edge(target), PLM_REG_IRQ_STATUS, irq_bit(PLM_IRQ_TX_SWITCHED));
  read_only(PLM_REG_IRQ_STATUS);
  read_only(PLM_REG_TX_STATUS);
  clear_irq(irq_bit(PLM_IRQ_TX_SWITCHED));

  // Restart the transmitter in T3 right after the last word of a frame, so the copies override
  rx_run_until(commit_edge(target + 4) - 20);
  write_at(commit_edge(target + 4) + COMMIT_LEAD - 1, PLM_REG_CTRL, CTRL_TX_RESET);
  tx_hold_from = last_done + 1;
  tx_start = NEVER;
  write_reg(PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T3));
  soft_reset_off();
  poll_status_until(commit_edge(2));
  clear_irq(irq_bit(PLM_IRQ_RX_CODE_DISAGREE));
  read_only(PLM_REG_RX_STATUS);
  rx_run_until(commit_edge(10));
  poll_status_until(commit_edge(11));
  clear_irq(IRQ_ALL);

  // Receive soft reset, then relock
  write_reg(PLM_REG_CTRL, CTRL_RX_RESET);
  $display("[%0d] receive soft reset set", last_done);
  read_only(PLM_REG_IRQ_STATUS);
  read_only(PLM_REG_RX_STATUS);
  rx_run_until(longint'(edge_count) + 300);
  u_channel.pause_output(1'b1);
  write_reg(PLM_REG_CTRL, 32'h0);
  reset_end = last_done + 1;
  resume_channel_at(reset_end + 1);
  $display("[%0d] receive soft reset cleared, reset ends at edge %0d", last_done, reset_end);
  read_only(PLM_REG_IRQ_STATUS);
  poll_status_until(longint'(edge_count) + 4 * FRAME_EDGES);
  rx_run_until(frame_end_edge(last_frame - target - 4));
endtask

// Transmit soft reset in mid-frame while the receiver takes a replay of earlier frames
task automatic test_ctrl_reset_tx();
  longint last_frame = 14;
  longint reset_frame = 20;
  logic [31:0] data;
  max_edges = (reset_frame + last_frame + 4) * FRAME_EDGES;
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  write_reg(PLM_REG_RX_PASSES, 32'h4);
  u_trace.metadata("rx_passes", "4");
  u_trace.metadata("rx_clean_after_startup", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");
  u_source.set_flow(u_source.FLOW_SATURATE);
  wait_edge(commit_edge(0) + 5);
  replay_on = 1'b1;

  // Reset the transmitter with the receiver locked and delivering
  run_until(commit_edge(reset_frame) + 211);
  read_only(PLM_REG_RX_STATUS);
  replay_flush();
  $display("[%0d] %0d frames replayed, receive line runs on", edge_count, replay_frames);
  soft_reset_on();
  read_reg(PLM_REG_TX_STATUS, data);
  check_value("TX_STATUS in soft reset", data & ~(32'(1) << STATUS_REFUSED), 32'h0);
  read_only(PLM_REG_RX_STATUS);
  read_only(PLM_REG_IRQ_ENABLE);
  read_only(PLM_REG_IRQ_STATUS);
  rx_run_until(longint'(edge_count) + 150);

  // Client word and register read at the first edge after the reset
  soft_reset_off();
  expect_accept_at = tx_start + 1;
  read_only(PLM_REG_TX_STATUS);
  if (last_done != tx_start + 1) fail($sformatf("read completed at edge %0d", last_done));
  read_only(PLM_REG_RX_STATUS);
  rx_run_until(commit_edge(1));
  read_only(PLM_REG_IRQ_STATUS);
  rx_run_until(commit_edge(last_frame));
  if (!u_rx_driver.idle()) fail("replay still running at the end");
  snapshot_counters(CNT_SNAPSHOT);
  run_until(frame_end_edge(last_frame));
endtask

// Receive soft reset in mid-traffic with the counters and the transmitter running on
task automatic test_ctrl_reset_rx();
  longint last_frame = 40;
  longint reset_end;
  logic [31:0] data;
  max_edges = (last_frame + 4) * FRAME_EDGES;
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  rx_start(PLM_CODE_T4, 3, 0, 0.0, 0);
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");
  rx_run_until(commit_edge(5));
  set_channel_ber(1.0e-3);
  rx_run_until(commit_edge(9));
  set_channel_ber(0.0);
  rx_run_until(commit_edge(22));
  exact_snapshot_at(commit_edge(22) + 10);

  // Hold the receiver in reset while words keep arriving, then stop the line just before the end
  write_reg(PLM_REG_CTRL, CTRL_RX_RESET);
  $display("[%0d] receive soft reset set", last_done);
  read_reg(PLM_REG_RX_STATUS, data);
  check_value("RX_STATUS in receive reset", data, 32'h0);
  read_reg(PLM_REG_RX_PASSES, data);
  check_value("RX_PASSES in receive reset", data, 32'h3);
  read_reg(PLM_REG_IRQ_ENABLE, data);
  check_value("IRQ_ENABLE in receive reset", data, IRQ_ALL);
  exact_snapshot_at(longint'(edge_count) + 20);
  read_only(PLM_REG_IRQ_STATUS);
  rx_run_until(longint'(edge_count) + 600);
  u_channel.pause_output(1'b1);
  rx_run_until(longint'(edge_count) + 100);

  // Line word and register read at the first edge after the reset
  write_reg(PLM_REG_CTRL, 32'h0);
  reset_end = last_done + 1;
  resume_channel_at(reset_end + 1);
  $display("[%0d] receive soft reset cleared, reset ends at edge %0d", last_done, reset_end);
  read_only(PLM_REG_RX_STATUS);
  if (last_done != reset_end + 1) fail($sformatf("read completed at edge %0d", last_done));
  rx_run_until(commit_edge(38));
  exact_snapshot_at(commit_edge(38) + 10);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Pulse rst_ni in mid-traffic with both directions running
task automatic test_ctrl_reset_hard();
  longint last_frame = 22;
  longint reset_end;
  logic [31:0] data;
  max_edges = (12 + last_frame + 4) * FRAME_EDGES;
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  rx_start(PLM_CODE_T4, 5, 0, 0.0, 0);
  u_trace.metadata("ctrl_exact_snapshots", "0");
  set_channel_ber(1.0e-3);
  rx_run_until(commit_edge(12) + 77);
  snapshot_counters(CNT_SNAPSHOT);

  // Hold the line back across the reset so that a word arrives at the first edge after it
  u_channel.pause_output(1'b1);
  hard_reset_pulse(3, reset_end);
  resume_channel_at(reset_end + 1);
  expect_accept_at = reset_end + 1;
  read_reg(PLM_REG_RX_STATUS, data);
  if (last_done != reset_end + 1) fail($sformatf("first access completed at edge %0d", last_done));
  check_value("RX_STATUS after rst_ni", data, 32'h0);
  read_reg(PLM_REG_IRQ_STATUS, data);
  check_value("IRQ_STATUS after rst_ni", data, 32'h0);
  read_reg(PLM_REG_RX_PASSES, data);
  check_value("RX_PASSES after rst_ni", data, 32'(PLM_RX_PASSES_RESET));
  read_counters();
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  set_channel_ber(0.0);
  rx_run_until(commit_edge(last_frame));
  exact_snapshot_at(commit_edge(last_frame) + 10);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Edge at which line word 1 of a transmitted frame reaches the receiver over a channel at offset 0
function automatic longint ctrl_word1_edge(longint frame);
  return commit_edge(frame) + COMMIT_LEAD + 2;
endfunction

// Check the registers and the ports at the first edges after rst_ni ends
task automatic ctrl_after_hard_reset(longint reset_end);
  logic [31:0] data;
  resume_channel_at(reset_end + 1);
  expect_accept_at = reset_end + 1;
  read_reg(PLM_REG_RX_STATUS, data);
  if (last_done != reset_end + 1) fail($sformatf("first access completed at edge %0d", last_done));
  check_value("RX_STATUS after rst_ni", data, 32'h0);
  read_reg(PLM_REG_IRQ_STATUS, data);
  check_value("IRQ_STATUS after rst_ni", data, 32'h0);
  read_reg(PLM_REG_RX_PASSES, data);
  check_value("RX_PASSES after rst_ni", data, 32'(PLM_RX_PASSES_RESET));
  read_counters();
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
endtask

// Pulse rst_ni low for one edge, then for two, in mid-period while blocks are delivered
task automatic test_ctrl_reset_hard_short();
  longint last_frame = 22;
  longint fall_edge;
  longint reset_end;
  max_edges = (2 * 14 + last_frame + 4) * FRAME_EDGES;
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  rx_start(PLM_CODE_T4, 5, 0, 0.0, 0);
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");

  for (int unsigned low_edges = 1; low_edges <= 2; low_edges++) begin
    // Let the receiver lock and deliver, then pick the first low edge 250 to 380 cycles into a period
    rx_run_until(commit_edge(12));
    snapshot_counters(CNT_SNAPSHOT);
    fall_edge = ctrl_word1_edge(13) + random_offset(260, 370);
    rx_run_until(fall_edge - 1);

    // Hold the line back across the reset so that a word arrives at the first edge after it
    u_channel.pause_output(1'b1);
    hard_reset_pulse(low_edges, reset_end);
    $display("[%0d] rst_ni fell %0d cycles after line word 1 of frame 13 and was low at %0d edge(s)",
             edge_count, fall_edge - ctrl_word1_edge(13), low_edges);
    if (reset_end != fall_edge + low_edges) begin
      fail($sformatf("rst_ni low from edge %0d to %0d, wanted %0d edge(s) from %0d", fall_edge,
                     reset_end - 1, low_edges, fall_edge));
    end
    ctrl_after_hard_reset(reset_end);
  end

  // Relock and deliver in T3, then take an exact snapshot
  rx_run_until(commit_edge(last_frame));
  exact_snapshot_at(commit_edge(last_frame) + 10);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Hold the receiver in soft reset for two edges shortly after line word 1 of a block, three times
task automatic test_ctrl_reset_rx_short();
  localparam int unsigned Rounds = 3;
  localparam longint RoundFrames = 13;
  longint last_frame = Rounds * RoundFrames + 14;
  longint frame;
  longint set_edge;
  longint reset_end;
  logic [31:0] data;
  max_edges = (last_frame + 4) * FRAME_EDGES;
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  rx_start(PLM_CODE_T4, 5, 0, 0.0, 0);
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");

  for (int unsigned round = 0; round < Rounds; round++) begin
    // Set rx_reset up to 20 cycles after word 1 of a block arrives and clear it with the next access
    frame = longint'(round + 1) * RoundFrames;
    set_edge = ctrl_word1_edge(frame) + random_offset(1, 20);
    rx_run_until(set_edge - 20);
    snapshot_counters(CNT_SNAPSHOT);
    write_at(set_edge, PLM_REG_CTRL, CTRL_RX_RESET);
    write_reg(PLM_REG_CTRL, 32'h0);
    reset_end = last_done + 1;
    if (reset_end != set_edge + 3) fail($sformatf("rx_reset cleared at edge %0d", last_done));
    $display("[%0d] rx_reset set %0d cycles after line word 1 of frame %0d, held at edges %0d and %0d",
             last_done, set_edge - ctrl_word1_edge(frame), frame, set_edge + 1, set_edge + 2);

    // Access at the first edge after the reset, with a line word arriving there
    read_reg(PLM_REG_RX_STATUS, data);
    if (last_done != reset_end + 1) fail($sformatf("read completed at edge %0d", last_done));
    check_value("RX_STATUS after the receive soft reset", data, 32'h0);
    read_reg(PLM_REG_RX_PASSES, data);
    check_value("RX_PASSES after the receive soft reset", data, 32'h5);
  end

  // Relock and deliver, then take an exact snapshot
  rx_run_until(commit_edge(last_frame - 1));
  exact_snapshot_at(commit_edge(last_frame - 1) + 10);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Hold the transmitter in soft reset for two edges shortly after line word 1 of a frame
task automatic test_ctrl_reset_tx_short();
  longint last_frame = 24;
  longint set_edge;
  logic [31:0] data;
  max_edges = (14 + last_frame + 4) * FRAME_EDGES;
  write_reg(PLM_REG_IRQ_ENABLE, IRQ_ALL);
  rx_start(PLM_CODE_T4, 5, 0, 0.0, 0);
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");
  rx_run_until(commit_edge(12));
  snapshot_counters(CNT_SNAPSHOT);

  // Set tx_reset up to 20 cycles after word 1 of the frame leaves and clear it with the next access
  set_edge = commit_edge(13) + COMMIT_LEAD + 1 + random_offset(1, 20);
  rx_run_until(set_edge - 20);
  write_at(set_edge, PLM_REG_CTRL, CTRL_TX_RESET);
  tx_hold_from = last_done + 1;
  tx_start = NEVER;
  soft_reset_off();
  if (tx_start != set_edge + 3) fail($sformatf("tx_reset cleared at edge %0d", tx_start - 1));

  // Client word and register read at the first edge after the reset
  expect_accept_at = tx_start + 1;
  read_reg(PLM_REG_TX_STATUS, data);
  if (last_done != tx_start + 1) fail($sformatf("read completed at edge %0d", last_done));
  check_value("TX_STATUS after the transmit soft reset", data & ~(32'(1) << STATUS_REFUSED),
              32'(PLM_CODE_T4) << 2 | 32'(PLM_CODE_T4) << 3);
  read_only(PLM_REG_RX_STATUS);

  // Relock on the restarted line, then take an exact snapshot
  rx_run_until(commit_edge(last_frame - 1));
  exact_snapshot_at(commit_edge(last_frame - 1) + 10);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Bit of a transmitted frame that reaches the receiver about 200 cycles into the pass of its period
localparam int unsigned MID_PASS_WORD = 200;

function automatic longint mid_pass_bit();
  return longint'(MID_PASS_WORD * PLM_W) + longint'(random_below(random_state, PLM_W));
endfunction

// Slips on the line while a pass has groups in flight, at the target rate, with counters checked
task automatic test_ctrl_slip_mid_pass(plm_code_e code, real ber);
  longint last_frame = 40;
  max_edges = (last_frame + 6) * FRAME_EDGES;
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);

  // Drop a bit in mid-pass of frame 9 and insert one in mid-pass of frame 17
  link_drop(link_bit(9, mid_pass_bit()));
  link_insert(link_bit(17, mid_pass_bit()));
  link_start(code, link_start_offset, ber, 1'b0);
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");
  link_run(commit_edge(6), 1'b0);

  // Snapshots through both slips, then a quiet stretch for an exact one
  snapshot_until(commit_edge(24), CNT_SNAPSHOT);
  set_channel_ber(0.0);
  link_run(commit_edge(last_frame - 1), 1'b1);
  exact_snapshot_at(commit_edge(last_frame - 1) + 100);
  link_run(frame_end_edge(last_frame), 1'b1);
  $display("[%0d] %0d slips made, channel flipped %0d bits", edge_count, link_slips,
           u_channel.flipped_bits);
endtask

// Loss of lock to a stretch of inverted line that starts in mid-pass, at the target rate
task automatic test_ctrl_loss_mid_pass(plm_code_e code, real ber);
  longint last_frame = 40;
  longint first;
  max_edges = (last_frame + 6) * FRAME_EDGES;
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);

  // Invert from mid-pass of frame 12 to the start of frame 17, so frame 16 is the fourth bad one
  first = link_bit(12, mid_pass_bit());
  u_channel.set_burst(first, int'(link_bit(17, 0) - first));
  $display("[%0d] line inverted from bit %0d to the start of frame 17", edge_count, first);
  link_start(code, link_start_offset, ber, 1'b0);
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");
  link_run_losses(commit_edge(11));
  snapshot_counters(CNT_SNAPSHOT);

  // Snapshots at random points through the loss and the relock
  for (longint frame = 12; frame < 24; frame++) begin
    link_run_losses(commit_edge(frame) + random_offset(0, FRAME_EDGES - 40));
    snapshot_counters(CNT_SNAPSHOT);
  end
  set_channel_ber(0.0);
  link_run_losses(commit_edge(last_frame - 1));
  exact_snapshot_at(commit_edge(last_frame - 1) + 100);
  link_run_losses(frame_end_edge(last_frame));
  if (link_losses != 1) fail($sformatf("receiver lost lock %0d times, expected 1", link_losses));
  link_check_read("RX_STATUS.locked at the end", PLM_REG_RX_STATUS, 32'h1, 32'h1);
endtask

// Read RX_STATUS back to back until the given edge. One idle cycle in the middle of every
// transmitted frame moves the reads to the other parity, so that over two block starts the
// reads land in every cycle after a start.
task automatic status_reads_until(longint end_edge);
  longint pause_edge;
  int unsigned reads = 0;
  longint first = longint'(edge_count);
  pause_edge = commit_edge(frame_at(longint'(edge_count))) + COMMIT_LEAD + FRAME_EDGES / 2;
  while (longint'(edge_count) + 3 < end_edge) begin
    if (longint'(edge_count) >= pause_edge) begin
      @(posedge clk);
      pause_edge += FRAME_EDGES;
    end
    read_only(PLM_REG_RX_STATUS);
    reads++;
  end
  $display("[%0d] %0d RX_STATUS reads back to back from edge %0d", last_done, reads, first);
  wait_edge(end_edge);
endtask

// RX_STATUS read back to back over block starts in T3, across a switch to T4, in T4 and across
// the switch back
task automatic test_ctrl_rx_status_blocks();
  longint last_frame = 50;
  longint first_target;
  longint second_target;
  link_limit(last_frame, 0);
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  link_start(PLM_CODE_T3, link_start_offset, 0.0, 1'b1);
  u_trace.metadata("ctrl_rx_status_blocks", "1");
  $display("[%0d] line offset %0d bits", edge_count, link_start_offset);

  // Read from before lock through T3, arming the switch to T4 away from a block start
  status_reads_until(commit_edge(4) + random_offset(100, 300));
  link_arm(PLM_CODE_T4, SWITCH_MIN + random_offset(0, 3), first_target);
  status_reads_until(commit_edge(12));
  link_run(commit_edge(first_target - 4), 1'b1);

  // Cross the switch and stay in T4, arming the switch back on the way
  status_reads_until(commit_edge(first_target + 1) + random_offset(100, 300));
  link_arm(PLM_CODE_T3, SWITCH_MIN, second_target);
  if (second_target + 6 > last_frame) fail($sformatf("switch target %0d is too late", second_target));
  status_reads_until(commit_edge(first_target + 10));
  link_run(commit_edge(second_target - 3), 1'b1);

  // Cross the switch back to T3
  status_reads_until(commit_edge(second_target + 4));
  link_run(frame_end_edge(second_target + 6), 1'b1);
endtask

// Random reset sweep in mid-traffic

typedef enum int unsigned {
  RESET_SWEEP_PULSE,
  RESET_SWEEP_HARD,
  RESET_SWEEP_SOFT
} reset_sweep_kind_e;

localparam int unsigned RESET_SWEEP_EVENTS_MIN = 4;
localparam int unsigned RESET_SWEEP_EVENTS_MAX = 6;

// Periods allowed from an event to the unlocked read, to the relock and to unflagged words
localparam longint RESET_SWEEP_UNLOCK_PERIODS = 8;
localparam longint RESET_SWEEP_LOCK_PERIODS = 6;
localparam longint RESET_SWEEP_TRAFFIC_PERIODS = 16;

// Unflagged client words after the relock before the next event, about one block
localparam longint RESET_SWEEP_CLEAN_WORDS = 400;

// Quiet periods before the final snapshot and before a receive soft reset, enough for every
// corrected block to be delivered and for the checker's window of periods around an edge
localparam longint RESET_SWEEP_QUIET_PERIODS = 12;

localparam int unsigned RESET_SWEEP_HALF_PS = TB_HALF_PERIOD;

longint reset_sweep_clean_words = 0;

// Count the unflagged client words
always @(posedge clk) begin
  if (rx_client_tvalid && !rx_client_tuser) reset_sweep_clean_words++;
end

// Pick the edge at which an event acts, at a random place in the block period
// Places are counted from the edge at which line word 1 of a block reaches the receiver.
function automatic longint reset_sweep_place(output string place);
  longint word1;
  longint offset;
  longint now = longint'(edge_count);
  word1 = ctrl_word1_edge(frame_at(now) + 1);
  case (random_below(random_state, 3))
    0: begin
      offset = random_offset(1, 3);
      place  = "right after aligned word 1";
    end
    1: begin
      offset = random_offset(250, 380);
      place  = "in mid-pass";
    end
    default: begin
      offset = random_offset(0, FRAME_EDGES - 1);
      place  = "at a random cycle";
    end
  endcase
  while (word1 + offset < now + 8) word1 += FRAME_EDGES;
  place = $sformatf("%0d cycles after line word 1 (%s)", offset, place);
  return word1 + offset;
endfunction

// Restore the transmit code that rst_ni set back to T3
task automatic reset_sweep_restore(plm_code_e code);
  if (code != PLM_CODE_T3) start_in_code(code);
endtask

// Pulse rst_ni between the two edges before the given one
task automatic reset_sweep_pulse(longint end_edge, plm_code_e code);
  int unsigned fall_ps;
  int unsigned rise_ps;
  longint      seen_end;
  fall_ps = 1 + random_below(random_state, 2 * RESET_SWEEP_HALF_PS - 4);
  rise_ps = fall_ps + 1 + random_below(random_state, 2 * RESET_SWEEP_HALF_PS - 3 - fall_ps);
  wait_edge(end_edge - 2);
  u_clock.pulse_reset(fall_ps, rise_ps, seen_end);
  if (seen_end != end_edge) begin
    fail($sformatf("reset pulse ends at edge %0d, wanted %0d", seen_end, end_edge));
  end
  tx_hold_from = seen_end;
  tx_start = seen_end;
  $display("[%0d] rst_ni pulsed low from %0d to %0d ps after edge %0d, reset ends at edge %0d",
           edge_count, fall_ps, rise_ps, seen_end - 1, seen_end);
  reset_sweep_restore(code);
endtask

// Hold rst_ni low from the given edge for one to three edges, sometimes longer
task automatic reset_sweep_hard(longint first_low, plm_code_e code);
  int unsigned low_edges;
  longint      reset_end;
  logic [31:0] data;
  low_edges = random_below(random_state, 4) == 0 ? 4 + random_below(random_state, 40)
                                                 : 1 + random_below(random_state, 3);
  wait_edge(first_low - 1);
  hard_reset_pulse(low_edges, reset_end);
  if (reset_end != first_low + low_edges) begin
    fail($sformatf("rst_ni low from edge %0d to %0d, wanted %0d edge(s) from %0d", first_low,
                   reset_end - 1, low_edges, first_low));
  end

  // First access at the first edge after the reset
  read_reg(PLM_REG_RX_STATUS, data);
  if (last_done != reset_end + 1) fail($sformatf("first access completed at edge %0d", last_done));
  check_value("RX_STATUS after rst_ni", data, 32'h0);
  reset_sweep_restore(code);
endtask

// Set tx_reset, rx_reset or both at the given edge and clear them one or more accesses later
task automatic reset_sweep_soft(longint set_edge, logic [31:0] value);
  logic [31:0] data;
  int unsigned between;

  // A transmit reset alone must cut a frame short, or the receiver keeps its lock
  if (value == CTRL_TX_RESET &&
      (set_edge - tx_start - COMMIT_LEAD) % FRAME_EDGES == FRAME_EDGES - 1) begin
    set_edge++;
  end
  write_at(set_edge, PLM_REG_CTRL, value);
  if (value[0]) begin
    tx_hold_from = last_done + 1;
    tx_start = NEVER;
  end
  $display("[%0d] CTRL set to %0h", last_done, value);

  // Accesses while held, then the clears
  between = random_below(random_state, 4);
  repeat (between) begin
    case (random_below(random_state, 3))
      0: read_only(PLM_REG_TX_STATUS);
      1: read_only(PLM_REG_CTRL);
      default: begin
        read_reg(PLM_REG_RX_STATUS, data);
        if (value[1]) check_value("RX_STATUS in receive reset", data, 32'h0);
      end
    endcase
  end
  if (value == (CTRL_TX_RESET | CTRL_RX_RESET) && random_below(random_state, 2) == 0) begin
    value = random_below(random_state, 2) == 0 ? CTRL_TX_RESET : CTRL_RX_RESET;
    write_reg(PLM_REG_CTRL, value);
    if (!value[0]) tx_start = last_done + 1;
    $display("[%0d] CTRL set to %0h", last_done, value);
    repeat (random_below(random_state, 3)) read_only(PLM_REG_RX_STATUS);
  end
  write_reg(PLM_REG_CTRL, 32'h0);
  if (value[0]) tx_start = last_done + 1;
  $display("[%0d] CTRL cleared after %0d accesses, reset ends at edge %0d", last_done, between,
           last_done + 1);
endtask

// Wait for an unlocked read, the relock and a block of unflagged client words
task automatic reset_sweep_recover(int unsigned number, longint event_edge);
  logic [31:0] status;
  longint      deadline;
  longint      lock_edge;
  longint      clean_start;
  bit          unlocked = 1'b0;

  // Poll RX_STATUS until it reads unlocked and then locked
  deadline = event_edge + RESET_SWEEP_UNLOCK_PERIODS * FRAME_EDGES;
  forever begin
    read_reg(PLM_REG_RX_STATUS, status);
    if (!status[RX_STATUS_LOCKED]) begin
      if (!unlocked) deadline = last_done + RESET_SWEEP_LOCK_PERIODS * FRAME_EDGES;
      unlocked = 1'b1;
    end else if (unlocked) begin
      break;
    end
    if (last_done > deadline) begin
      fail($sformatf("event %0d at edge %0d: RX_STATUS reads %s at edge %0d", number, event_edge,
                     unlocked ? "unlocked" : "locked without a loss", last_done));
    end
    repeat (30 + random_below(random_state, 120)) @(posedge clk);
  end
  lock_edge = last_done;

  // Count unflagged client words from the relock on
  clean_start = reset_sweep_clean_words;
  deadline = lock_edge + RESET_SWEEP_TRAFFIC_PERIODS * FRAME_EDGES;
  while (reset_sweep_clean_words < clean_start + RESET_SWEEP_CLEAN_WORDS) begin
    if (longint'(edge_count) > deadline) begin
      fail($sformatf("event %0d: %0d unflagged client words in %0d periods after the relock at %0d",
                     number, reset_sweep_clean_words - clean_start,
                     RESET_SWEEP_TRAFFIC_PERIODS, lock_edge));
    end
    rx_run_until(longint'(edge_count) + 100);
  end
  $display("[%0d] event %0d: relocked at edge %0d, %0d unflagged client words since", edge_count,
           number, lock_edge, reset_sweep_clean_words - clean_start);
  snapshot_counters(CNT_SNAPSHOT);
endtask

// Resets of every kind at random places, each followed by a relock and clean traffic
task automatic reset_sweep_test(plm_code_e code, real ber);
  int unsigned       events;
  reset_sweep_kind_e kind;
  logic [31:0]       value;
  longint            at;
  string             place;
  bit                quiet;
  bit                uncertain = 1'b0;
  events = RESET_SWEEP_EVENTS_MIN +
      random_below(random_state, RESET_SWEEP_EVENTS_MAX - RESET_SWEEP_EVENTS_MIN + 1);
  max_edges = longint'(events * 42 + 70) * FRAME_EDGES;
  rx_start(code, 5, 0, ber, 0);
  u_trace.metadata("ctrl_end_to_end", "1");
  u_trace.metadata("ctrl_exact_snapshots", "0");
  $display("[%0d] reset sweep: %0d events in T%0d at BER %0.1e", edge_count, events,
           code == PLM_CODE_T3 ? 3 : 4, ber);

  // Lock and deliver before the first event
  reset_sweep_recover(0, longint'(edge_count));

  for (int unsigned number = 1; number <= events + 1; number++) begin
    case (random_below(random_state, 8))
      0, 1, 2: kind = RESET_SWEEP_PULSE;
      3, 4: kind = RESET_SWEEP_HARD;
      default: kind = RESET_SWEEP_SOFT;
    endcase

    // Close with a pulse only when a receive soft reset came in noise since the last rst_ni
    if (number > events) begin
      if (!uncertain) break;
      kind = RESET_SWEEP_PULSE;
    end
    value = kind == RESET_SWEEP_SOFT ? 32'(1 + random_below(random_state, 3)) : 32'h0;

    // Quiet the line before half of the receive soft resets
    // The live counters run on through a receive soft reset, and the checker bounds the counts
    // of the closed receive epoch only to a window of periods around its end, because a pass
    // cut short counts up to a cycle that the model does not follow. A reset in noise thus
    // keeps every later snapshot from being exact until rst_ni clears the counters.
    quiet = value[1] && random_below(random_state, 2) == 0;
    if (quiet) begin
      set_channel_ber(0.0);
      rx_run_until(longint'(edge_count) + RESET_SWEEP_QUIET_PERIODS * FRAME_EDGES);
    end
    at = reset_sweep_place(place);
    $display("[%0d] event %0d: %s %0h at edge %0d, %s", edge_count, number, kind.name(), value,
             at, place);
    case (kind)
      RESET_SWEEP_PULSE: reset_sweep_pulse(at, code);
      RESET_SWEEP_HARD: reset_sweep_hard(at, code);
      default: reset_sweep_soft(at, value);
    endcase
    if (quiet) set_channel_ber(ber);
    if (kind != RESET_SWEEP_SOFT) uncertain = 1'b0;
    else if (value[1] && !quiet) uncertain = 1'b1;
    reset_sweep_recover(number, at);
  end

  // Quiet line, then the final snapshot against the model
  set_channel_ber(0.0);
  rx_run_until(longint'(edge_count) + RESET_SWEEP_QUIET_PERIODS * FRAME_EDGES);
  exact_snapshot_at(longint'(edge_count) + 10);
  rx_run_until(longint'(edge_count) + 2 * FRAME_EDGES);
endtask

// Run the named control test, found stays low for other names
task automatic run_ctrl_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "ctrl_inject_t3": test_ctrl_inject(PLM_CODE_T3);
    "ctrl_inject_t4": test_ctrl_inject(PLM_CODE_T4);
    "ctrl_rx_count_t3": test_ctrl_rx_count(PLM_CODE_T3, 1.5e-3);
    "ctrl_rx_count_t4": test_ctrl_rx_count(PLM_CODE_T4, 2.0e-3);
    "ctrl_irq": test_ctrl_irq();
    "ctrl_reset_tx": test_ctrl_reset_tx();
    "ctrl_reset_rx": test_ctrl_reset_rx();
    "ctrl_reset_hard": test_ctrl_reset_hard();
    "ctrl_reset_hard_short": test_ctrl_reset_hard_short();
    "ctrl_reset_rx_short": test_ctrl_reset_rx_short();
    "ctrl_reset_tx_short": test_ctrl_reset_tx_short();
    "ctrl_slip_mid_pass_t3": test_ctrl_slip_mid_pass(PLM_CODE_T3, 2.0e-3);
    "ctrl_slip_mid_pass_t4": test_ctrl_slip_mid_pass(PLM_CODE_T4, 3.0e-3);
    "ctrl_loss_mid_pass_t3": test_ctrl_loss_mid_pass(PLM_CODE_T3, 2.0e-3);
    "ctrl_loss_mid_pass_t4": test_ctrl_loss_mid_pass(PLM_CODE_T4, 3.0e-3);
    "ctrl_rx_status_blocks": test_ctrl_rx_status_blocks();
    "ctrl_reset_sweep_t3": reset_sweep_test(PLM_CODE_T3, 1.0e-3);
    "ctrl_reset_sweep_t4": reset_sweep_test(PLM_CODE_T4, 1.5e-3);
    default: found = 1'b0;
  endcase
endtask
