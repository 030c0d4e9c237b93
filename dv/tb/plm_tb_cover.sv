// Testbench cover points

`include "plm_assert.svh"

// Resets in traffic and the first transfer after them
module plm_tb_cover_top (
    input logic clk_i,
    input logic rst_ni,
    input logic apb_access_i,
    input logic tx_reset_i,
    input logic rx_reset_i,
    input logic tx_client_take_i,
    input logic tx_line_valid_i,
    input logic rx_line_valid_i,
    input logic rx_locked_i
);

  // Follow rst_ni itself, so no disable
  hard_reset_in_traffic :
  cover property (@(posedge clk_i) (rst_ni && rx_locked_i && tx_line_valid_i) ##1 !rst_ni);
  apb_access_after_hard_reset :
  cover property (@(posedge clk_i) !rst_ni ##1 rst_ni ##1 apb_access_i);

  `PLM_COVER(tx_soft_reset_in_traffic, clk_i, rst_ni,
             (!tx_reset_i && !rx_reset_i && tx_line_valid_i && rx_locked_i) ##1
             (tx_reset_i && !rx_reset_i))
  `PLM_COVER(rx_soft_reset_in_traffic, clk_i, rst_ni,
             (!rx_reset_i && !tx_reset_i && rx_line_valid_i && rx_locked_i) ##1
             (rx_reset_i && !tx_reset_i))

  // Count only soft resets that a write ends
  // A pulse of rst_ni between two edges also clears CTRL, and disable iff never sees it, so the
  // last step of each sequence below requires that no reset came after its first step.
  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_COVER(tx_client_word_after_tx_reset, clk_i, rst_ni,
             tx_reset_i ##1 !tx_reset_i ##1 (tx_client_take_i && `PLM_RESET_HELD(reset_age_q, 2)))
  `PLM_COVER(rx_line_word_after_rx_reset, clk_i, rst_ni,
             rx_reset_i ##1 !rx_reset_i ##1 (rx_line_valid_i && `PLM_RESET_HELD(reset_age_q, 2)))

  // Count an access whose setup phase starts as the soft reset ends, the earliest one
  `PLM_COVER(apb_access_after_tx_reset, clk_i, rst_ni,
             tx_reset_i ##1 !tx_reset_i ##[0:2] (apb_access_i && `PLM_RESET_HELD(reset_age_q, 3)))
  `PLM_COVER(apb_access_after_rx_reset, clk_i, rst_ni,
             rx_reset_i ##1 !rx_reset_i ##[0:2] (apb_access_i && `PLM_RESET_HELD(reset_age_q, 3)))

endmodule

// RX_PASSES at the receive block boundary
module plm_tb_cover_passes
  import plm_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    boundary_i,
    input logic                    write_i,
    input logic [PLM_PASSES_W-1:0] stored_i,
    input logic [PLM_PASSES_W-1:0] active_i
);

  // Name each value that takes effect
  `PLM_COVER(rx_passes_1, clk_i, rst_ni, boundary_i && stored_i == 3'd1)
  `PLM_COVER(rx_passes_2, clk_i, rst_ni, boundary_i && stored_i == 3'd2)
  `PLM_COVER(rx_passes_3, clk_i, rst_ni, boundary_i && stored_i == 3'd3)
  `PLM_COVER(rx_passes_4, clk_i, rst_ni, boundary_i && stored_i == 3'd4)
  `PLM_COVER(rx_passes_5, clk_i, rst_ni, boundary_i && stored_i == 3'd5)
  `PLM_COVER(rx_passes_write_at_boundary, clk_i, rst_ni, boundary_i && write_i)

  // Name each change
  `PLM_COVER(rx_passes_1_to_2, clk_i, rst_ni, boundary_i && active_i == 3'd1 && stored_i == 3'd2)
  `PLM_COVER(rx_passes_1_to_3, clk_i, rst_ni, boundary_i && active_i == 3'd1 && stored_i == 3'd3)
  `PLM_COVER(rx_passes_1_to_4, clk_i, rst_ni, boundary_i && active_i == 3'd1 && stored_i == 3'd4)
  `PLM_COVER(rx_passes_1_to_5, clk_i, rst_ni, boundary_i && active_i == 3'd1 && stored_i == 3'd5)
  `PLM_COVER(rx_passes_2_to_1, clk_i, rst_ni, boundary_i && active_i == 3'd2 && stored_i == 3'd1)
  `PLM_COVER(rx_passes_2_to_3, clk_i, rst_ni, boundary_i && active_i == 3'd2 && stored_i == 3'd3)
  `PLM_COVER(rx_passes_2_to_4, clk_i, rst_ni, boundary_i && active_i == 3'd2 && stored_i == 3'd4)
  `PLM_COVER(rx_passes_2_to_5, clk_i, rst_ni, boundary_i && active_i == 3'd2 && stored_i == 3'd5)
  `PLM_COVER(rx_passes_3_to_1, clk_i, rst_ni, boundary_i && active_i == 3'd3 && stored_i == 3'd1)
  `PLM_COVER(rx_passes_3_to_2, clk_i, rst_ni, boundary_i && active_i == 3'd3 && stored_i == 3'd2)
  `PLM_COVER(rx_passes_3_to_4, clk_i, rst_ni, boundary_i && active_i == 3'd3 && stored_i == 3'd4)
  `PLM_COVER(rx_passes_3_to_5, clk_i, rst_ni, boundary_i && active_i == 3'd3 && stored_i == 3'd5)
  `PLM_COVER(rx_passes_4_to_1, clk_i, rst_ni, boundary_i && active_i == 3'd4 && stored_i == 3'd1)
  `PLM_COVER(rx_passes_4_to_2, clk_i, rst_ni, boundary_i && active_i == 3'd4 && stored_i == 3'd2)
  `PLM_COVER(rx_passes_4_to_3, clk_i, rst_ni, boundary_i && active_i == 3'd4 && stored_i == 3'd3)
  `PLM_COVER(rx_passes_4_to_5, clk_i, rst_ni, boundary_i && active_i == 3'd4 && stored_i == 3'd5)
  `PLM_COVER(rx_passes_5_to_1, clk_i, rst_ni, boundary_i && active_i == 3'd5 && stored_i == 3'd1)
  `PLM_COVER(rx_passes_5_to_2, clk_i, rst_ni, boundary_i && active_i == 3'd5 && stored_i == 3'd2)
  `PLM_COVER(rx_passes_5_to_3, clk_i, rst_ni, boundary_i && active_i == 3'd5 && stored_i == 3'd3)
  `PLM_COVER(rx_passes_5_to_4, clk_i, rst_ni, boundary_i && active_i == 3'd5 && stored_i == 3'd4)

endmodule

// Mixed pairs in the pass, line gaps and relock
module plm_tb_cover_core
  import plm_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    line_valid_i,
    input logic                    word_valid_i,
    input logic [PLM_WORD_IDX_W-1:0] word_index_i,
    input logic                    pass_busy_i,
    input logic                    locked_i,
    input logic                    issue_i,
    input logic                    pair_start_i,
    input logic [PLM_PASSES_W-1:0] pair_age_i,
    input logic                    mixed_i
);

  // Remember a loss until the next lock, and the index of the last framed word
  logic locked_q;
  logic lost_q;
  logic [PLM_WORD_IDX_W-1:0] last_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      lost_q <= 1'b0;
      last_index_q <= '0;
    end else begin
      if (word_valid_i) last_index_q <= word_index_i;
      locked_q <= locked_i;
      if (locked_i) lost_q <= 1'b0;
      else if (locked_q) lost_q <= 1'b1;
    end
  end

  `PLM_COVER(rx_relock, clk_i, rst_ni, lost_q && locked_i)
  // Take the gap from the framed word stream, which trails the line by the framer's pipeline
  `PLM_COVER(rx_gap_at_boundary, clk_i, rst_ni,
             locked_i && !word_valid_i &&
             (last_index_q == PLM_WORD_IDX_W'(PLM_WORDS - 1) || last_index_q == '0))
  `PLM_COVER(rx_gap_in_pass, clk_i, rst_ni, pass_busy_i && !line_valid_i)

  // Age 1 is the newest pair of the window, age 5 the oldest
  `PLM_COVER(rx_mixed_pair_age_1, clk_i, rst_ni,
             issue_i && pair_start_i && mixed_i && pair_age_i == 3'd1)
  `PLM_COVER(rx_mixed_pair_age_2, clk_i, rst_ni,
             issue_i && pair_start_i && mixed_i && pair_age_i == 3'd2)
  `PLM_COVER(rx_mixed_pair_age_3, clk_i, rst_ni,
             issue_i && pair_start_i && mixed_i && pair_age_i == 3'd3)
  `PLM_COVER(rx_mixed_pair_age_4, clk_i, rst_ni,
             issue_i && pair_start_i && mixed_i && pair_age_i == 3'd4)
  `PLM_COVER(rx_mixed_pair_age_5, clk_i, rst_ni,
             issue_i && pair_start_i && mixed_i && pair_age_i == 3'd5)

endmodule

// Reasons for an untrusted word count
module plm_tb_cover_count
  import plm_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      check_i,
    input logic                      result_i,
    input logic                      count_check_i,
    input logic [PLM_FF_COPIES-1:0]  crc_ok_i,
    input logic                      agree_i,
    input logic                      fits_i,
    input logic [PLM_SLOT_CNT_W-1:0] count_i
);

  // Hold the reasons until the result comes out with its tag
  logic [PLM_FF_COPIES-1:0] crc_ok_q;
  logic agree_q;
  logic fits_q;
  logic fits_t3_q;

  always_ff @(posedge clk_i) begin
    if (check_i) begin
      crc_ok_q <= crc_ok_i;
      agree_q <= agree_i;
      fits_q <= fits_i;
      fits_t3_q <= count_i <= PLM_SLOT_CNT_W'(PLM_SLOTS_T3);
    end
  end

  `PLM_COVER(rx_count_no_crc, clk_i, rst_ni, result_i && count_check_i && crc_ok_q == '0)
  `PLM_COVER(rx_count_copies_disagree, clk_i, rst_ni,
             result_i && count_check_i && crc_ok_q != '0 && !agree_q)
  `PLM_COVER(rx_count_above_slots, clk_i, rst_ni,
             result_i && count_check_i && crc_ok_q != '0 && agree_q && !fits_q)
  // A count that fits T3 but not its own code can only be a T4 block's
  `PLM_COVER(rx_count_above_t4_slots, clk_i, rst_ni,
             result_i && count_check_i && crc_ok_q != '0 && agree_q && !fits_q && fits_t3_q)
  `PLM_COVER(rx_count_one_copy, clk_i, rst_ni,
             result_i && count_check_i && $onehot(crc_ok_q) && fits_q)
  `PLM_COVER(rx_count_two_copies, clk_i, rst_ni,
             result_i && count_check_i && $countones(crc_ok_q) == 2 && agree_q && fits_q)

endmodule

// Attach the cover modules
bind plm_fec_top plm_tb_cover_top u_cover_top (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .apb_access_i    (apb_psel_i && apb_penable_i && apb_pready_o),
    .tx_reset_i      (tx_reset),
    .rx_reset_i      (rx_reset),
    .tx_client_take_i(tx_client_tvalid_i && tx_client_tready_o),
    .tx_line_valid_i (tx_line_valid_o),
    .rx_line_valid_i (rx_line_valid_i),
    .rx_locked_i     (rx_stat.locked)
);

bind plm_regfile plm_tb_cover_passes u_cover_passes (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .boundary_i(rx_stat_i.block_start && !rx_reset_q),
    .write_i   (write_passes),
    .stored_i  (passes_q),
    .active_i  (passes_active_q)
);

bind plm_rx_core plm_tb_cover_core u_cover_core (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .line_valid_i (line_valid_i),
    .word_valid_i (u_framer.word_o.valid),
    .word_index_i (u_framer.word_o.index),
    .pass_busy_i  (pass_busy),
    .locked_i     (u_framer.locked_o),
    .issue_i      (u_decode.u_sched.issue),
    .pair_start_i (u_decode.u_sched.pair_start),
    .pair_age_i   (u_decode.u_sched.pairs_left_q),
    .mixed_i      (blocks[pair_older[u_decode.u_sched.slot_q]].code !=
                   pair_code[u_decode.u_sched.slot_q])
);

bind plm_deframer plm_tb_cover_count u_cover_count (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .check_i      (u_overhead.check_valid_q),
    .result_i     (overhead_valid),
    .count_check_i(check_tag.check == CHECK_COUNT),
    .crc_ok_i     (u_overhead.crc_ok_q),
    .agree_i      (u_overhead.agree),
    .fits_i       (u_overhead.fits_q[u_overhead.first]),
    .count_i      (u_overhead.counts_q[u_overhead.first])
);
