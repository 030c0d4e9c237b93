// Receive test sequences over the loopback channel

localparam int unsigned RX_STATUS_LOCKED = 0;
localparam int unsigned RX_STATUS_PASSES_LSB = 4;
localparam int unsigned RX_PASSES_WIDTH = 3;
localparam int unsigned BURST_BITS = 512;

// Read RX_STATUS at random points until the given edge
task automatic rx_run_until(longint end_edge);
  longint next;
  forever begin
    next = longint'(edge_count) + random_offset(60, 400);
    if (next >= end_edge) break;
    read_at(next, PLM_REG_RX_STATUS);
  end
  wait_edge(end_edge);
endtask

// Set the code and passes, then loop the line back through the channel
task automatic rx_start(plm_code_e code, int unsigned passes, int unsigned offset, real ber,
                        int unsigned gaps);
  if (code == PLM_CODE_T4) start_in_code(code);
  write_reg(PLM_REG_RX_PASSES, 32'(passes));
  u_trace.metadata("rx_passes", $sformatf("%0d", passes));
  u_trace.metadata("rx_offset", $sformatf("%0d", offset));
  u_trace.metadata("rx_ber", $sformatf("%0.2e", ber));
  u_trace.metadata("rx_clean_after_startup", "1");
  u_channel.start(offset, ber, gaps);
  u_source.set_flow(u_source.FLOW_SATURATE);
endtask

function automatic int unsigned rx_passes_in_effect(logic [31:0] status);
  return int'(status[RX_STATUS_PASSES_LSB+:RX_PASSES_WIDTH]);
endfunction

// Snapshot the counters and require that no group was skipped and no pass started late
task automatic rx_check_loop_counters();
  logic [31:0] data;
  write_reg(PLM_REG_CNT_CTRL, 32'h1);
  read_reg(PLM_REG_CNT_SKIPPED, data);
  check_value("RX_CNT_SKIPPED", data, 32'h0);
  read_reg(PLM_REG_CNT_LATE_PASSES, data);
  check_value("RX_CNT_LATE_PASSES", data, 32'h0);
endtask

// Error-free line without decoding
task automatic test_rx_clean(plm_code_e code);
  longint last_frame = 22;
  max_edges = longint'(last_frame + 4) * FRAME_EDGES;
  rx_start(code, 0, 0, 0.0, 0);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Shift the line across word boundaries and leave valid gaps
task automatic test_rx_offset(plm_code_e code);
  longint last_frame = 24;
  max_edges = longint'(last_frame + 4) * FRAME_EDGES;
  rx_start(code, 5, 301, 0.0, 20);
  rx_run_until(frame_end_edge(last_frame));
  $display("[%0d] channel left %0d valid gaps", edge_count, u_channel.gap_cycles);
endtask

// Random errors near the design limit of the code
task automatic test_rx_ber(plm_code_e code, real ber);
  longint last_frame = 32;
  max_edges = longint'(last_frame + 4) * FRAME_EDGES;
  rx_start(code, 5, 0, ber, 0);
  rx_run_until(frame_end_edge(last_frame));
  $display("[%0d] channel flipped %0d bits", edge_count, u_channel.flipped_bits);
  rx_check_loop_counters();
endtask

// Payload made of alignment words must not disturb lock
task automatic test_rx_align_payload();
  longint last_frame = 22;
  max_edges = longint'(2 * last_frame + 8) * FRAME_EDGES;
  u_source.set_pattern(u_source.PATTERN_ALIGN);
  rx_start(PLM_CODE_T3, 5, 0, 0.0, 0);
  rx_run_until(frame_end_edge(last_frame / 2));
  u_source.set_pattern(u_source.PATTERN_ALIGN_ROTATED);
  rx_run_until(frame_end_edge(last_frame));

  // Repeat in T4 with both directions restarted together
  write_reg(PLM_REG_CTRL, CTRL_TX_RESET | CTRL_RX_RESET);
  tx_hold_from = last_done + 1;
  tx_start = NEVER;
  write_reg(PLM_REG_TX_CODE_NEXT, 32'(PLM_CODE_T4));
  u_source.set_pattern(u_source.PATTERN_ALIGN);
  write_reg(PLM_REG_CTRL, 32'h0);
  tx_start = last_done + 1;
  $display("[%0d] both directions restart in T4, frame 0 commits at edge %0d", last_done, tx_start);
  rx_run_until(frame_end_edge(last_frame / 2));
  u_source.set_pattern(u_source.PATTERN_ALIGN_ROTATED);
  rx_run_until(frame_end_edge(last_frame));
endtask

// One 512-bit burst starting inside a row at a low background error rate
task automatic test_rx_burst();
  longint last_frame = 24;
  longint burst_frame = 9;
  longint burst_bit;
  max_edges = longint'(last_frame + 4) * FRAME_EDGES;
  burst_bit = burst_frame * longint'(PLM_N) * longint'(PLM_N) + 200 * longint'(PLM_N) + 17;
  u_channel.set_burst(burst_bit, BURST_BITS);
  rx_start(PLM_CODE_T4, 5, 0, 1.0e-4, 0);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Find the edge at which a new RX_PASSES value takes effect by polling every other edge
task automatic find_boundary(int unsigned value, output longint first, output longint last);
  logic   [31:0] status;
  longint        previous_done;
  longint        poll_start;
  read_reg(PLM_REG_RX_STATUS, status);
  previous_done = last_done;
  poll_start = last_done;
  forever begin
    read_reg(PLM_REG_RX_STATUS, status);
    if (last_done != previous_done + 2) fail("RX_STATUS polling is not back to back");
    if (rx_passes_in_effect(status) == value) break;
    previous_done = last_done;
    if (last_done > poll_start + 2 * FRAME_EDGES) fail("RX_PASSES never took effect");
  end

  // The read at last_done shows the state left by last_done - 1
  first = previous_done;
  last  = last_done - 1;
endtask

// Change RX_PASSES mid-run, once in a block-boundary cycle
task automatic test_rx_passes_change();
  longint        last_frame = 34;
  longint        first;
  longint        last;
  longint        boundary;
  logic   [31:0] status;
  max_edges = longint'(last_frame + 4) * FRAME_EDGES;
  rx_start(PLM_CODE_T3, 5, 0, 1.0e-3, 0);

  // Allow flagged blocks, because a single pass cannot keep up with this error rate
  u_trace.metadata("rx_clean_after_startup", "0");
  rx_run_until(commit_edge(12) + 200);

  // Step down to one pass and locate the boundary
  write_reg(PLM_REG_RX_PASSES, 32'h1);
  find_boundary(1, first, last);
  $display("[%0d] RX_PASSES 1 took effect at edge %0d or %0d", edge_count, first, last);
  rx_run_until(commit_edge(17) + 200);

  // Step up to three a whole number of periods after the first candidate
  boundary = first;
  while (boundary < longint'(edge_count) + 10) boundary += FRAME_EDGES;
  write_at(boundary, PLM_REG_RX_PASSES, 32'h3);
  wait_edge(boundary + 1);
  read_reg(PLM_REG_RX_STATUS, status);
  if (rx_passes_in_effect(status) == 3) begin
    boundary += 1;
    $display("[%0d] RX_PASSES 3 written one edge before the boundary at %0d", edge_count, boundary);
  end else begin
    $display("[%0d] RX_PASSES 3 written in the boundary cycle %0d", edge_count, boundary);
  end
  rx_run_until(commit_edge(23) + 200);

  // Write in a boundary cycle, now that its phase is known
  while (boundary < longint'(edge_count) + 10) boundary += FRAME_EDGES;
  write_at(boundary, PLM_REG_RX_PASSES, 32'h2);
  $display("[%0d] RX_PASSES 2 written in the boundary cycle %0d", edge_count, boundary);
  read_at(boundary + 2, PLM_REG_RX_STATUS);
  read_at(boundary + FRAME_EDGES + 2, PLM_REG_RX_STATUS);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Hold the receiver in soft reset mid-traffic and let it relock
task automatic test_rx_soft_reset();
  longint last_frame = 40;
  longint reset_end;
  max_edges = longint'(last_frame + 4) * FRAME_EDGES;
  rx_start(PLM_CODE_T4, 5, 0, 5.0e-4, 0);
  rx_run_until(commit_edge(16) + 123);

  // Enter reset, stop the line, then leave reset with a word and a read at the first edge
  write_reg(PLM_REG_CTRL, CTRL_RX_RESET);
  $display("[%0d] receive soft reset set", last_done);
  u_channel.pause_output(1'b1);
  rx_run_until(longint'(edge_count) + 700);
  write_reg(PLM_REG_CTRL, 32'h0);
  u_channel.pause_output(1'b0);
  reset_end = last_done + 1;
  $display("[%0d] receive soft reset cleared, reset ends at edge %0d", last_done, reset_end);
  read_at(reset_end + 1, PLM_REG_RX_STATUS);
  rx_run_until(frame_end_edge(last_frame));
endtask

// Drive the receiver from a line file that the reference model wrote
task automatic test_rx_line_file();
  localparam longint DrainEdges = 10 * FRAME_EDGES;
  string       path;
  int unsigned words;
  if (!$value$plusargs("line=%s", path)) fail("no +line=<file> given");
  write_reg(PLM_REG_RX_PASSES, 32'd5);
  u_trace.metadata("rx_passes", "5");
  u_trace.metadata("rx_clean_after_startup", "1");
  words = u_rx_driver.load(path);
  if (words == 0) fail($sformatf("no line words in %s", path));
  $display("[%0d] %0d line words queued from %s", edge_count, words, path);
  max_edges = longint'(edge_count) + longint'(words) + 2 * DrainEdges;
  rx_run_until(longint'(edge_count) + longint'(words) + DrainEdges);
  if (!u_rx_driver.idle()) fail("line file not sent by the end");
endtask
