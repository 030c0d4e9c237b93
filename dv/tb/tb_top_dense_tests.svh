// Dense correction sweep

localparam int unsigned DENSE_SWEEP_FIRST_MAX = 10;
localparam int unsigned DENSE_SWEEP_FRAMES_MIN = 10;
localparam int unsigned DENSE_SWEEP_FRAMES_SPREAD = 5;
localparam int unsigned DENSE_SWEEP_RATES = 5;

// Lock and the first boundary come two to three block periods after the line starts, later with
// gaps, so allow eight periods of the longest kind before the written passes must show
localparam longint DENSE_SWEEP_BOUNDARY_PERIODS = 8;

// Background rates, the first without random errors
function automatic real dense_sweep_rate(int unsigned index);
  case (index)
    1: return 1.0e-4;
    2: return 3.0e-4;
    3: return 6.0e-4;
    4: return 1.0e-3;
    default: return 0.0;
  endcase
endfunction

// Poll RX_STATUS until the receiver is locked with the written passes in effect
task automatic dense_sweep_wait_passes(int unsigned passes, longint limit);
  logic [31:0] status;
  forever begin
    wait_edge(longint'(edge_count) + random_offset(60, 400));
    read_reg(PLM_REG_RX_STATUS, status);
    if (status[RX_STATUS_LOCKED] && rx_passes_in_effect(status) == passes) break;
    if (last_done > limit) begin
      fail($sformatf("RX_STATUS %08h at edge %0d, locked with %0d passes in effect expected by edge %0d",
                     status, last_done, passes, limit));
    end
  end
  link_seen_lock = 1'b1;
  $display("[%0d] receiver locked, %0d passes in effect", last_done, passes);
endtask

// Dense columns with random settings, in one code
task automatic test_dense_sweep(plm_code_e code);
  int unsigned errors = code == PLM_CODE_T4 ? 4 : 3;
  int unsigned first_row;
  link_dense_e rows;
  int unsigned passes;
  int unsigned rate_index;
  real         ber;
  int unsigned dense_quarters;
  longint      first_dense;
  longint      last_frame;
  bit          gaps;
  longint      total = 0;
  longint      period_edges = FRAME_EDGES;
  int unsigned dense_frames = 0;
  logic [31:0] skipped;
  logic [31:0] late;

  // Draw the settings
  first_row = 1 + random_below(random_state, LINK_DENSE_STRIDE - 1);
  rows = random_below(random_state, 2) == 0 ? LINK_DENSE_ALL : LINK_DENSE_HALF;
  passes = 1 + random_below(random_state, 5);
  rate_index = random_below(random_state, DENSE_SWEEP_RATES);
  ber = dense_sweep_rate(rate_index);
  dense_quarters = 2 + random_below(random_state, 3);
  first_dense = longint'(random_below(random_state, DENSE_SWEEP_FIRST_MAX + 1));
  last_frame = first_dense + DENSE_SWEEP_FRAMES_MIN +
      longint'(random_below(random_state, DENSE_SWEEP_FRAMES_SPREAD + 1));
  gaps = random_below(random_state, 2) != 0;
  link_shift = longint'(random_below(random_state, PLM_W));
  link_start_offset = int'(link_shift);
  $display("[%0d] dense sweep: %0d errors a column in rows %0d + 32 i, %s, from frame %0d",
           edge_count, errors, first_row, rows == LINK_DENSE_HALF ? "even i" : "every i", first_dense);
  $display("[%0d] dense sweep: %0d of 4 frames dense, BER %0.2e, %0d passes, offset %0d, %s, last frame %0d",
           edge_count, dense_quarters, ber, passes, link_start_offset,
           gaps ? "gap in every period" : "continuous line", last_frame);

  // Plan the dense frames, which always keep row 0 intact for the framer
  for (longint frame = first_dense; frame <= last_frame + 2; frame++) begin
    if (frame == first_dense || random_below(random_state, 4) < dense_quarters) begin
      link_dense_frame(frame, first_row, rows, errors);
      dense_frames++;
    end
  end
  $display("[%0d] dense sweep: %0d dense frames planned", edge_count, dense_frames);

  // Plan one gap in the middle of every period
  if (gaps) begin
    total = link_plan_mid_gaps(last_frame);
    period_edges += LINK_MID_GAP_MAX;
    $display("[%0d] dense sweep: %0d cycles of planned gaps", edge_count, total);
  end

  // Start with the drawn passes, flagged blocks allowed
  link_limit(last_frame, total);
  u_channel.set_code(0, code);
  rx_start(code, passes, link_start_offset, ber, 0);
  u_trace.metadata("rx_clean_after_startup", "0");
  dense_sweep_wait_passes(passes, longint'(edge_count) + DENSE_SWEEP_BOUNDARY_PERIODS * period_edges);

  link_run(frame_end_edge(last_frame) + total, 1'b1);
  $display("[%0d] channel flipped %0d bits, left %0d valid gaps", edge_count,
           u_channel.flipped_bits, u_channel.gap_cycles);

  // Report the skips and require that no pass was late
  link_report_lane_counters(skipped, late);
  check_value("RX_CNT_LATE_PASSES", late, 32'h0);
endtask

// Run the named dense sweep, found stays low for other names
task automatic run_dense_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "rx_dense_sweep_t3": test_dense_sweep(PLM_CODE_T3);
    "rx_dense_sweep_t4": test_dense_sweep(PLM_CODE_T4);
    default: found = 1'b0;
  endcase
endtask
