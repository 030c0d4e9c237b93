// Receive framer

`include "plm_assert.svh"

module plm_rx_framer
  import plm_pkg::*;
  import plm_rx_framer_pkg::*;
#(
    // Proofs shorten the frame, delivery downstream needs PLM_WORDS
    parameter int unsigned FRAME_WORDS = PLM_WORDS
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     line_valid_i,
    input  logic         [PLM_W-1:0] line_data_i,
    output plm_rx_word_t             word_o,
    output plm_rx_info_t             info_o,
    output logic                     pace_o,
    output logic                     locked_o,
    output plm_code_e                code_o,
    output logic                     switch_seen_o,
    output logic                     lock_change_o,
    output logic                     slip_o,
    output logic                     disagree_o
);

  // The output tap trails the frame decision by one word, so a slip that
  // moves the frame one word earlier still finds its first word in the line.
  localparam int unsigned LatencyWords = PLM_RX_LATENCY_WORDS;
  localparam int unsigned ShiftStages = 2;
  localparam int unsigned OutTap = LatencyWords - ShiftStages;
  localparam int unsigned LineDepth = OutTap + 1;
  localparam int unsigned LastIndex = FRAME_WORDS - 1;
  localparam int unsigned LastTailStep = PLM_RX_TAIL_STEPS - 1;
  localparam int unsigned FrameCountW = 16;
  localparam int unsigned CoarseW = 4;
  localparam int unsigned CoarseBits = PLM_W + (1 << CoarseW) - 1;
  localparam int unsigned SlipLanes = 3 * PLM_RX_LANES;

  typedef logic [PLM_WORD_IDX_W-1:0] index_t;
  typedef logic [$bits(plm_rx_at_e)-1:0] wait_t;

  // Register the line input
  logic step_q;
  logic [PLM_W-1:0] data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) step_q <= 1'b0;
    else step_q <= line_valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (line_valid_i) data_q <= line_data_i;
  end

  // Delay the line words for the copy cut and the output shift
  logic [LineDepth-1:0][PLM_W-1:0] line_q;
  logic primed_q;

  always_ff @(posedge clk_i) begin
    if (step_q) begin
      line_q[0] <= data_q;
      for (int tap = 1; tap < LineDepth; tap++) begin
        line_q[tap] <= line_q[tap-1];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) primed_q <= 1'b0;
    else if (step_q) primed_q <= 1'b1;
  end

  // Search every offset of every word
  logic locked_q;
  logic [PLM_RX_OFS_W-1:0] offset_q;
  logic [FrameCountW-1:0] expect_count_q;
  plm_rx_lane_t [PLM_RX_LANES-1:0] lanes;

  plm_rx_align u_align (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .step_i          (step_q),
      .next_word_i     (data_q),
      .word_i          (line_q[0]),
      .window_real_i   (primed_q),
      .copy_next_word_i(line_q[1]),
      .copy_word_i     (line_q[2]),
      .lock_offset_i   (offset_q),
      .expect_count_i  (expect_count_q),
      .lanes_o         (lanes)
  );

  // Track candidate runs while hunting
  logic [PLM_RX_LANES-1:0] lock_lanes;

  plm_rx_hunt #(
      .FRAME_WORDS(FRAME_WORDS)
  ) u_hunt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .step_i      (step_q),
      .lanes_i     (lanes),
      .hunting_i   (!locked_q),
      .lock_lanes_o(lock_lanes)
  );

  // Keep the words around the frame word
  plm_rx_lane_t [PLM_RX_LANES-1:0] frame_lanes_q;
  plm_rx_lane_t [PLM_RX_LANES-1:0] prev_lanes_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_lanes_q <= '0;
      prev_lanes_q  <= '0;
    end else if (step_q) begin
      frame_lanes_q <= lanes;
      prev_lanes_q  <= frame_lanes_q;
    end
  end

  function automatic plm_rx_lane_t pick_lane(logic [PLM_RX_LANES-1:0] select,
                                             plm_rx_lane_t [PLM_RX_LANES-1:0] lanes_in);
    plm_rx_lane_t picked;
    picked = '0;
    for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
      if (select[lane]) picked = picked | lanes_in[lane];
    end
    return picked;
  endfunction

  // Classify the lanes of the frame word
  logic [PLM_RX_LANES-1:0] exact_lanes;
  logic [PLM_RX_LANES-1:0] hunt_lanes;
  logic [SlipLanes-1:0] slip_lanes;
  plm_rx_lane_t [SlipLanes-1:0] slip_source;
  plm_rx_at_e [SlipLanes-1:0] slip_at;
  // Only some fields of a picked lane matter to the decision
  /* verilator lint_off UNUSEDSIGNAL */
  plm_rx_lane_t exact_lane;
  plm_rx_lane_t hunt_lane;
  /* verilator lint_on UNUSEDSIGNAL */
  plm_rx_lane_t slip_lane;
  plm_rx_at_e slip_to;
  wait_t slip_to_bits;
  logic exact_hit;
  logic slip_found;
  logic frame_due;

  always_comb begin
    for (int lane = 0; lane < PLM_RX_LANES; lane++) begin
      exact_lanes[lane] = frame_lanes_q[lane].hit && frame_lanes_q[lane].exact;
      slip_lanes[lane] = prev_lanes_q[lane].hit && prev_lanes_q[lane].near_before &&
          prev_lanes_q[lane].count_ok;
      slip_lanes[PLM_RX_LANES+lane] = frame_lanes_q[lane].hit &&
          frame_lanes_q[lane].near_same && frame_lanes_q[lane].count_ok;
      slip_lanes[2*PLM_RX_LANES+lane] = lanes[lane].hit && lanes[lane].near_after &&
          lanes[lane].count_ok;
      slip_source[lane] = prev_lanes_q[lane];
      slip_source[PLM_RX_LANES+lane] = frame_lanes_q[lane];
      slip_source[2*PLM_RX_LANES+lane] = lanes[lane];
      slip_at[lane] = PLM_RX_AT_PREV;
      slip_at[PLM_RX_LANES+lane] = PLM_RX_AT_SAME;
      slip_at[2*PLM_RX_LANES+lane] = PLM_RX_AT_NEXT;
    end

    // Take the lowest lane if two runs complete in one word
    hunt_lanes = lock_lanes & (~lock_lanes + 1'b1);

    exact_hit = |exact_lanes;
    exact_lane = pick_lane(exact_lanes, frame_lanes_q);
    hunt_lane = pick_lane(hunt_lanes, frame_lanes_q);

    slip_found = |slip_lanes;
    slip_lane = '0;
    slip_to_bits = '0;
    for (int source = 0; source < SlipLanes; source++) begin
      if (slip_lanes[source]) begin
        slip_lane = slip_lane | slip_source[source];
        slip_to_bits = slip_to_bits | slip_at[source];
      end
    end
    slip_to = slip_found ? plm_rx_at_e'(slip_to_bits) : PLM_RX_AT_SAME;
  end

  // Follow the frame once a frame
  logic locked_d;
  logic [PLM_RX_OFS_W-1:0] offset_d;
  logic [FrameCountW-1:0] expect_count_d;
  index_t words_to_frame_q;
  index_t words_to_frame_d;
  logic [PLM_RX_BAD_W-1:0] bad_count_q;
  logic [PLM_RX_BAD_W-1:0] bad_count_d;
  plm_rx_decision_t decision_d;
  plm_rx_decision_t decision_q;
  logic lock_change_d;
  logic slip_d;
  logic lock_change_q;
  logic slip_q;

  assign frame_due = locked_q && (words_to_frame_q == '0);

  always_comb begin
    locked_d = locked_q;
    offset_d = offset_q;
    expect_count_d = expect_count_q;
    words_to_frame_d = (words_to_frame_q == '0) ? '0 : words_to_frame_q - 1'b1;
    bad_count_d = bad_count_q;
    decision_d = '0;
    decision_d.at = PLM_RX_AT_SAME;
    decision_d.offset = offset_q;
    decision_d.frame_count = expect_count_q;
    lock_change_d = 1'b0;
    slip_d = 1'b0;

    if (!locked_q) begin
      if (|hunt_lanes) begin
        locked_d = 1'b1;
        offset_d = hunt_lane.offset;
        expect_count_d = hunt_lane.copy.frame_count + 1'b1;
        words_to_frame_d = index_t'(LastIndex);
        bad_count_d = '0;
        lock_change_d = 1'b1;
        decision_d.block = 1'b1;
        decision_d.first = 1'b1;
        decision_d.offset = hunt_lane.offset;
        decision_d.marked = 1'b1;
        decision_d.good = 1'b1;
        decision_d.agreed = hunt_lane.agreed;
        decision_d.frame_count = hunt_lane.copy.frame_count;
        decision_d.copy = hunt_lane.copy;
      end
    end else if (frame_due) begin
      if (exact_hit && exact_lane.good) begin
        // Trust the count of an agreed frame only, so a lone forged copy cannot move it
        expect_count_d = (exact_lane.agreed ? exact_lane.copy.frame_count : expect_count_q) + 1'b1;
        words_to_frame_d = index_t'(LastIndex);
        bad_count_d = '0;
        decision_d.block = 1'b1;
        decision_d.good = 1'b1;
        decision_d.agreed = exact_lane.agreed;
        decision_d.frame_count = exact_lane.agreed ? exact_lane.copy.frame_count : expect_count_q;
        decision_d.copy = exact_lane.copy;
      end else if (!exact_hit && slip_found) begin
        // Move at once. The new frame can start one word earlier or later
        offset_d = slip_lane.offset;
        expect_count_d = expect_count_q + 1'b1;
        words_to_frame_d = index_t'(LastIndex) + index_t'(slip_to) - 1'b1;
        bad_count_d = '0;
        slip_d = 1'b1;
        decision_d.block = 1'b1;
        decision_d.at = slip_to;
        decision_d.offset = slip_lane.offset;
        decision_d.marked = 1'b1;
        decision_d.good = 1'b1;
        decision_d.agreed = slip_lane.agreed;
        decision_d.copy = slip_lane.copy;
      end else if (bad_count_q == PLM_RX_BAD_W'(PLM_RX_LOSS_FRAMES - 1)) begin
        locked_d = 1'b0;
        bad_count_d = '0;
        lock_change_d = 1'b1;
        decision_d.loss = 1'b1;
      end else begin
        expect_count_d = expect_count_q + 1'b1;
        words_to_frame_d = index_t'(LastIndex);
        bad_count_d = bad_count_q + 1'b1;
        decision_d.block = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      offset_q <= '0;
      expect_count_q <= '0;
      words_to_frame_q <= '0;
      bad_count_q <= '0;
      decision_q <= '0;
    end else if (step_q) begin
      locked_q <= locked_d;
      offset_q <= offset_d;
      expect_count_q <= expect_count_d;
      words_to_frame_q <= words_to_frame_d;
      bad_count_q <= bad_count_d;
      decision_q <= decision_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_change_q <= 1'b0;
      slip_q <= 1'b0;
    end else begin
      lock_change_q <= step_q && lock_change_d;
      slip_q <= step_q && slip_d;
    end
  end

  // Apply the code schedule
  plm_rx_start_t start;

  plm_rx_sched u_sched (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .step_i       (step_q),
      .decision_i   (decision_q),
      .start_o      (start),
      .code_o       (code_o),
      .switch_seen_o(switch_seen_o),
      .disagree_o   (disagree_o)
  );

  // Hold a block start until its first word reaches the output tap
  plm_rx_start_t pending_q;
  plm_rx_start_t arriving;
  wait_t arriving_wait;
  wait_t pending_wait_q;
  logic start_now;

  always_comb begin
    if (start.valid) begin
      // The start position also counts the words left to wait
      arriving = start;
      arriving_wait = wait_t'(start.at);
    end else begin
      arriving = pending_q;
      arriving_wait = pending_wait_q;
    end
    start_now = arriving.valid && (arriving_wait == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      pending_wait_q <= '0;
    end else if (step_q) begin
      if (start_now || !arriving.valid) begin
        pending_q <= '0;
        pending_wait_q <= '0;
      end else begin
        pending_q <= arriving;
        pending_wait_q <= arriving_wait - 1'b1;
      end
    end
  end

  // Count words through the block
  // A line word without an aligned word still steps delivery while a tail
  // runs after a loss, or between a block and a slip block that starts one
  // word late, so the block being delivered keeps its latency.
  logic block_open_q;
  logic tail_open_q;
  index_t index_q;
  logic [PLM_RX_OFS_W-1:0] out_offset_q;
  logic emit;
  logic tail_step;
  logic pace;
  index_t emit_index;
  logic [PLM_RX_OFS_W-1:0] emit_offset;

  always_comb begin
    emit = (start_now && !arriving.tail) || block_open_q;
    tail_step = (start_now && arriving.tail) || tail_open_q;
    pace = tail_step || (pending_q.valid && !start_now);
    emit_index = start_now ? '0 : index_q + 1'b1;
    emit_offset = start_now ? arriving.offset : out_offset_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_open_q <= 1'b0;
      tail_open_q <= 1'b0;
      index_q <= '0;
      out_offset_q <= '0;
    end else if (step_q) begin
      if (emit || tail_step) index_q <= emit_index;
      if (emit) block_open_q <= (emit_index != index_t'(LastIndex));
      if (tail_step) tail_open_q <= (emit_index != index_t'(LastTailStep));
      out_offset_q <= emit_offset;
    end
  end

  // Shift by whole nibbles, then by bits
  logic [2*PLM_W-1:0] out_window;
  logic [CoarseBits-1:0] coarse_q;
  logic [CoarseW-1:0] fine_q;
  logic shift_emit_q;
  logic shift_pace_q;
  index_t shift_index_q;
  plm_rx_info_t shift_info_q;
  plm_rx_info_t shift_info_d;

  logic [$clog2(2*PLM_W)-1:0] coarse_start;

  assign out_window   = {line_q[OutTap-1], line_q[OutTap]};
  assign coarse_start = {1'b0, emit_offset[PLM_RX_OFS_W-1:CoarseW], {CoarseW{1'b0}}};

  always_comb begin
    shift_info_d = '0;
    shift_info_d.valid = start_now && !arriving.tail;
    shift_info_d.frame_count = arriving.frame_count;
    shift_info_d.code = arriving.code;
    shift_info_d.marked = arriving.marked;
    shift_info_d.copies_disagree = arriving.copies_disagree;
    shift_info_d.bit_offset = arriving.offset;
  end

  always_ff @(posedge clk_i) begin
    if (step_q) begin
      coarse_q <= out_window[coarse_start+:CoarseBits];
      fine_q   <= emit_offset[CoarseW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_emit_q  <= 1'b0;
      shift_pace_q  <= 1'b0;
      shift_index_q <= '0;
      shift_info_q  <= '0;
    end else if (step_q) begin
      shift_emit_q  <= emit;
      shift_pace_q  <= pace;
      shift_index_q <= emit_index;
      shift_info_q  <= shift_info_d;
    end
  end

  // Present the aligned word
  logic [PLM_W-1:0] word_data_q;
  logic word_valid_q;
  logic pace_q;
  index_t word_index_q;
  plm_rx_info_t info_q;

  always_ff @(posedge clk_i) begin
    if (step_q) word_data_q <= coarse_q[$clog2(CoarseBits)'(fine_q)+:PLM_W];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      pace_q <= 1'b0;
      word_index_q <= '0;
      info_q <= '0;
    end else begin
      word_valid_q <= step_q && shift_emit_q;
      pace_q <= step_q && shift_pace_q;
      info_q.valid <= step_q && shift_info_q.valid;
      if (step_q) begin
        word_index_q <= shift_index_q;
        info_q.frame_count <= shift_info_q.frame_count;
        info_q.code <= shift_info_q.code;
        info_q.marked <= shift_info_q.marked;
        info_q.copies_disagree <= shift_info_q.copies_disagree;
        info_q.bit_offset <= shift_info_q.bit_offset;
      end
    end
  end

  assign word_o.valid = word_valid_q;
  assign word_o.index = word_index_q;
  assign word_o.data = word_data_q;
  assign info_o = info_q;
  assign pace_o = pace_q;
  assign locked_o = locked_q;
  assign lock_change_o = lock_change_q;
  assign slip_o = slip_q;

  // Cover lock, frames, slips and loss
  `PLM_COVER(rx_lock, clk_i, rst_ni, step_q && !locked_q && hunt_lanes != '0)
  `PLM_COVER(rx_frame_good_agreed, clk_i, rst_ni,
             step_q && frame_due && exact_hit && exact_lane.good && exact_lane.agreed)
  `PLM_COVER(rx_frame_good_unagreed, clk_i, rst_ni,
             step_q && frame_due && exact_hit && exact_lane.good && !exact_lane.agreed)
  `PLM_COVER(rx_slip_dropped_bit, clk_i, rst_ni, step_q && slip_d &&
             (slip_to == PLM_RX_AT_PREV || (slip_to == PLM_RX_AT_SAME && slip_lane.offset < offset_q)))
  `PLM_COVER(rx_slip_inserted_bit, clk_i, rst_ni, step_q && slip_d &&
             (slip_to == PLM_RX_AT_NEXT || (slip_to == PLM_RX_AT_SAME && slip_lane.offset > offset_q)))
  `PLM_COVER(rx_slip_word_earlier, clk_i, rst_ni, step_q && slip_d && slip_to == PLM_RX_AT_PREV)
  `PLM_COVER(rx_slip_word_later, clk_i, rst_ni, step_q && slip_d && slip_to == PLM_RX_AT_NEXT)
  `PLM_COVER(rx_bad_frame_first, clk_i, rst_ni,
             step_q && frame_due && decision_d.block && !decision_d.good && bad_count_q == 2'd0)
  `PLM_COVER(rx_bad_frame_second, clk_i, rst_ni,
             step_q && frame_due && decision_d.block && !decision_d.good && bad_count_q == 2'd1)
  `PLM_COVER(rx_bad_frame_third, clk_i, rst_ni,
             step_q && frame_due && decision_d.block && !decision_d.good && bad_count_q == 2'd2)
  `PLM_COVER(rx_loss, clk_i, rst_ni, step_q && decision_d.loss)
  `PLM_COVER(rx_bad_hit_without_crc_near_slip, clk_i, rst_ni,
             step_q && frame_due && exact_hit && !exact_lane.good && slip_found)
  `PLM_COVER(rx_bad_run_ended_by_good, clk_i, rst_ni,
             step_q && frame_due && bad_count_q != '0 && exact_hit && exact_lane.good)
  `PLM_COVER(rx_bad_run_ended_by_slip, clk_i, rst_ni, step_q && slip_d && bad_count_q != '0)

  `PLM_ASSERT(InfoOnFirstWord, clk_i, rst_ni, info_q.valid |-> word_valid_q && (word_index_q == '0))
  `PLM_ASSERT(IndexInBlock, clk_i, rst_ni, word_valid_q |-> (word_index_q <= index_t'(LastIndex)))
  `PLM_ASSERT(SingleSlipTarget, clk_i, rst_ni, !(step_q && frame_due) || $onehot0(slip_lanes))
  `PLM_ASSERT(StartsApart, clk_i, rst_ni, start.valid |-> !pending_q.valid)
  `PLM_ASSERT(SlipWhileLocked, clk_i, rst_ni, slip_q |-> locked_q)
  `PLM_ASSERT(PaceWithoutWord, clk_i, rst_ni, !(pace_q && word_valid_q))
  `PLM_ASSERT(PaceOutsideBlock, clk_i, rst_ni, step_q && pace |-> !block_open_q)

`ifndef SYNTHESIS
  // Count bad frames in a row apart from the lock tracker
  logic       frame_step;
  logic       frame_good;
  logic       frame_bad;
  logic       lock_rise;
  logic       lock_fall;
  logic [2:0] ref_bad_run_q;

  assign frame_step = step_q && frame_due;
  assign frame_good = frame_step && ((exact_hit && exact_lane.good) || (!exact_hit && slip_found));
  assign frame_bad  = frame_step && !frame_good;
  assign lock_rise  = step_q && !locked_q && locked_d;
  assign lock_fall  = step_q && locked_q && !locked_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ref_bad_run_q <= '0;
    else if (lock_rise || frame_good || lock_fall) ref_bad_run_q <= '0;
    else if (frame_bad) ref_bad_run_q <= ref_bad_run_q + 1'b1;
  end

  `PLM_PROVE(LockOnCompletedRun, clk_i, rst_ni, lock_rise == (step_q && !locked_q && |lock_lanes))
  `PLM_PROVE(LossOnFourthBad, clk_i, rst_ni,
             lock_fall == (frame_bad && ref_bad_run_q == 3'(PLM_RX_LOSS_FRAMES - 1)))
  `PLM_PROVE(
      BadRunAsReference, clk_i, rst_ni,
      ref_bad_run_q < 3'(PLM_RX_LOSS_FRAMES) && (!locked_q || bad_count_q == PLM_RX_BAD_W'(ref_bad_run_q)))
  `PLM_PROVE(HuntWithoutBadRun, clk_i, rst_ni, locked_q || ref_bad_run_q == '0)
`endif

endmodule
