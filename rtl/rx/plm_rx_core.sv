// Receive core

`include "plm_assert.svh"

module plm_rx_core
  import plm_pkg::*;
  import plm_wm_pkg::*;
  import plm_rx_core_pkg::*;
  import plm_rx_decode_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                line_valid_i,
    input  logic         [        PLM_W-1:0]                    line_data_i,
    input  logic         [ PLM_PASSES_W-1:0]                    passes_i,
    output logic                                                client_tvalid_o,
    output logic         [        PLM_W-1:0]                    client_tdata_o,
    output logic                                                client_tuser_o,
    output logic                                                client_tlast_o,
    output plm_rx_stat_t                                        stat_o,
    output logic         [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] cnt_inc_o
);

  localparam int unsigned CorrW = 16;
  localparam int unsigned FailedW = PLM_SLOT_CNT_W;
  localparam logic [FailedW-1:0] IncMax = FailedW'({PLM_CNT_INC_W{1'b1}});

  // Find the frame and align the words
  plm_rx_word_t word;
  plm_rx_info_t info;
  logic pace;
  logic locked;
  plm_code_e code;
  logic switch_seen;
  logic lock_change;
  logic slip;
  logic disagree;

  plm_rx_framer u_framer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .line_valid_i (line_valid_i),
      .line_data_i  (line_data_i),
      .word_o       (word),
      .info_o       (info),
      .pace_o       (pace),
      .locked_o     (locked),
      .code_o       (code),
      .switch_seen_o(switch_seen),
      .lock_change_o(lock_change),
      .slip_o       (slip),
      .disagree_o   (disagree)
  );

  // Cut rows and their syndrome updates
  plm_rx_row_t rows[PLM_RX_ROW_LANES];
  plm_syn_upd_t syn_updates[PLM_RX_ROW_LANES];

  plm_syndrome_engine u_syndrome_engine (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .word_i(word),
      .row_o (rows),
      .syn_o (syn_updates)
  );

  // Track block and pair slots
  logic [PLM_RX_SLOT_W-1:0] head;
  plm_rx_block_t [PLM_BLOCK_SLOTS-1:0] blocks;
  logic [PLM_RX_PAIR_W-1:0] forming_pair;
  plm_rx_pair_t [PLM_PAIR_SLOTS-1:0] pairs;
  logic bad_block;
  plm_rx_stat_t stat;

  plm_rx_ctrl u_ctrl (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .info_i        (info),
      .locked_i      (locked),
      .switch_seen_i (switch_seen),
      .lock_change_i (lock_change),
      .slip_i        (slip),
      .disagree_i    (disagree),
      .bad_block_i   (bad_block),
      .head_o        (head),
      .blocks_o      (blocks),
      .forming_pair_o(forming_pair),
      .pairs_o       (pairs),
      .stat_o        (stat)
  );

  // Switch the arrival slot with row 0
  // The rows trail the aligned words by the syndrome engine latency, so the
  // slot follows row 0 rather than the block start.
  logic row_start;
  logic [PLM_RX_SLOT_W-1:0] row_slot_q;
  logic [PLM_RX_SLOT_W-1:0] arrive_slot;

  assign row_start   = rows[0].valid && (rows[0].row == '0);
  assign arrive_slot = row_start ? head : row_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) row_slot_q <= '0;
    else if (row_start) row_slot_q <= head;
  end

  // Start the decode pass the cycle after the word count request
  // The pass of the period can then never change row 0 of B(m-6) before the
  // deframer reads it, whatever gaps the line has. By then the control has
  // stepped its rings and the register file has committed RX_PASSES at the
  // status block_start, so the pass uses the value RX_STATUS shows.
  logic count_request;
  logic boundary;

  assign count_request = word.valid && (word.index == PLM_WORD_IDX_W'(PLM_RX_COUNT_WORD));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) boundary <= 1'b0;
    else boundary <= count_request;
  end

  // Hold the syndrome update of row 0 until the boundary has passed
  // The store clears the forming slot and takes its number at the boundary.
  // Row 0 leaves the syndrome engine 5 cycles after aligned word 0, which a
  // gap before aligned word 1 can put ahead of the boundary.
  logic awaiting_q;
  logic held_q;
  plm_syn_upd_t held_update_q;
  logic row_zero_update;
  logic hold_update;
  logic release_update;
  plm_syn_upd_t decode_updates[PLM_RX_ROW_LANES];
  plm_syn_upd_t decode_updates_q[PLM_RX_ROW_LANES];

  assign row_zero_update = syn_updates[0].valid && (syn_updates[0].codeword == '0);
  assign hold_update = row_zero_update && awaiting_q;
  assign release_update = held_q && !awaiting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awaiting_q <= 1'b0;
      held_q <= 1'b0;
      held_update_q <= '0;
    end else begin
      if (info.valid) awaiting_q <= 1'b1;
      else if (boundary) awaiting_q <= 1'b0;
      if (hold_update) begin
        held_q <= 1'b1;
        held_update_q <= syn_updates[0];
      end else if (release_update) begin
        held_q <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < PLM_RX_ROW_LANES; lane++) begin
      decode_updates[lane] = hold_update ? '0 : syn_updates[lane];
    end
    if (release_update) decode_updates[0] = held_update_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < PLM_RX_ROW_LANES; lane++) decode_updates_q[lane] <= '0;
    end else begin
      decode_updates_q <= decode_updates;
    end
  end

  // Unpack the pair tables
  logic [PLM_PAIR_SLOTS-1:0] pair_marked;
  plm_code_e pair_code[PLM_PAIR_SLOTS];
  plm_block_slot_t pair_older[PLM_PAIR_SLOTS];
  plm_block_slot_t pair_newer[PLM_PAIR_SLOTS];

  always_comb begin
    for (int pair = 0; pair < PLM_PAIR_SLOTS; pair++) begin
      pair_marked[pair] = pairs[pair].skip;
      pair_code[pair]   = pairs[pair].code;
      pair_older[pair]  = pairs[pair].older;
      pair_newer[pair]  = pairs[pair].newer;
    end
  end

  // Decode the window
  plm_flip_entry_t flip[PLM_FLIP_BANKS][PLM_ROUTE_K];
  logic [PLM_FLIP_BANKS-1:0] flip_room;
  logic [PLM_FLIP_BANKS-1:0][PLM_LEVELS-1:0] flip_level;
  logic [PLM_BLOCK_SLOTS-1:0] settled;
  logic [PLM_WM_TOTAL_W-1:0] corr_ones;
  logic [PLM_WM_TOTAL_W-1:0] corr_zeros;
  logic summary_valid;
  logic departing_nonzero;
  logic [PLM_SLOT_CNT_W-1:0] departing_failed;
  logic draining_nonzero;
  logic [PLM_CNT_INC_W-1:0] skipped_inc;
  logic late_pass;
  logic pass_busy;
  logic router_hold;
  logic router_extra;

  plm_rx_decode u_decode (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary),
      .forming_pair_i     (forming_pair),
      .pair_marked_i      (pair_marked),
      .pair_code_i        (pair_code),
      .pair_older_block_i (pair_older),
      .pair_newer_block_i (pair_newer),
      .passes_i           (passes_i),
      .arrive_upd_i       (decode_updates_q),
      .flip_o             (flip),
      .flip_room_i        (flip_room),
      .flip_level_i       (flip_level),
      .summary_valid_o    (summary_valid),
      .departing_nonzero_o(departing_nonzero),
      .departing_failed_o (departing_failed),
      .draining_nonzero_o (draining_nonzero),
      .skipped_inc_o      (skipped_inc),
      .late_pass_o        (late_pass),
      .pass_busy_o        (pass_busy),
      .router_hold_o      (router_hold),
      .router_extra_o     (router_extra)
  );

  // The pass status, router statistics and schedule code are read by testbenches only
  logic unused_status;
  assign unused_status = ^{pass_busy, router_hold, router_extra, code};

  // Hold the window
  logic [PLM_RX_READ_LANES-1:0] read_request;
  logic [PLM_RX_READ_LANES-1:0][PLM_WM_SLOT_W-1:0] read_slot;
  logic [PLM_RX_READ_LANES-1:0][PLM_WM_HALFROW_W-1:0] read_halfrow;
  logic [PLM_RX_READ_LANES-1:0] read_valid;
  logic [PLM_RX_READ_LANES-1:0][PLM_WM_HALF_BITS-1:0] read_data;

  plm_window_mem #(
      .READ_LANES(PLM_RX_READ_LANES)
  ) u_window_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .arrive_slot_i (arrive_slot),
      .arrive_row_i  (rows),
      .read_valid_i  (read_request),
      .read_slot_i   (read_slot),
      .read_halfrow_i(read_halfrow),
      .read_valid_o  (read_valid),
      .read_data_o   (read_data),
      .flip_i        (flip),
      .flip_room_o   (flip_room),
      .flip_level_o  (flip_level),
      .settled_o     (settled),
      .corr_ones_o   (corr_ones),
      .corr_zeros_o  (corr_zeros)
  );

  // Deliver the client words
  plm_deframer u_deframer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .step_i             (word.valid),
      .pace_i             (pace),
      .index_i            (word.index),
      .head_i             (head),
      .blocks_i           (blocks),
      .summary_valid_i    (summary_valid),
      .draining_nonzero_i (draining_nonzero),
      .departing_nonzero_i(departing_nonzero),
      .settled_i          (settled),
      .read_valid_o       (read_request),
      .read_slot_o        (read_slot),
      .read_halfrow_o     (read_halfrow),
      .read_valid_i       (read_valid),
      .read_data_i        (read_data),
      .client_tvalid_o    (client_tvalid_o),
      .client_tdata_o     (client_tdata_o),
      .client_tuser_o     (client_tuser_o),
      .client_tlast_o     (client_tlast_o),
      .bad_block_o        (bad_block)
  );

  // Spread the failed codewords of a pair over two cycles
  // A pair can report up to 480, the counter takes at most 255 a cycle, and
  // the next report is a block period away.
  logic [FailedW-1:0] failed_left_q;
  logic [FailedW-1:0] failed_step;

  assign failed_step = (failed_left_q > IncMax) ? IncMax : failed_left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) failed_left_q <= '0;
    else if (summary_valid) failed_left_q <= departing_failed;
    else failed_left_q <= failed_left_q - failed_step;
  end

  // Hand the corrected bits to the counters at up to 255 a cycle
  // The decoders correct at most 32 bits a cycle, so the backlog drains
  // between bursts. It saturates rather than wraps if that ever fails.
  logic [CorrW-1:0] ones_left_q;
  logic [CorrW-1:0] zeros_left_q;
  logic [CorrW-1:0] ones_step;
  logic [CorrW-1:0] zeros_step;
  logic [CorrW:0] ones_next;
  logic [CorrW:0] zeros_next;
  logic [PLM_CNT_INC_W-1:0] corr_ones_inc;
  logic [PLM_CNT_INC_W-1:0] corr_zeros_inc;

  assign ones_step = (ones_left_q > CorrW'(IncMax)) ? CorrW'(IncMax) : ones_left_q;
  assign zeros_step = (zeros_left_q > CorrW'(IncMax)) ? CorrW'(IncMax) : zeros_left_q;
  assign ones_next = (CorrW + 1)'(ones_left_q - ones_step) + (CorrW + 1)'(corr_ones);
  assign zeros_next = (CorrW + 1)'(zeros_left_q - zeros_step) + (CorrW + 1)'(corr_zeros);
  assign corr_ones_inc = PLM_CNT_INC_W'(ones_step);
  assign corr_zeros_inc = PLM_CNT_INC_W'(zeros_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ones_left_q  <= '0;
      zeros_left_q <= '0;
    end else begin
      ones_left_q  <= ones_next[CorrW] ? '1 : ones_next[CorrW-1:0];
      zeros_left_q <= zeros_next[CorrW] ? '1 : zeros_next[CorrW-1:0];
    end
  end

  // Report status and count events
  assign stat_o = stat;

  always_comb begin
    cnt_inc_o = '0;
    cnt_inc_o[PLM_CNT_CORR_ONES] = corr_ones_inc;
    cnt_inc_o[PLM_CNT_CORR_ZEROS] = corr_zeros_inc;
    cnt_inc_o[PLM_CNT_FAILED_CW] = PLM_CNT_INC_W'(failed_step);
    cnt_inc_o[PLM_CNT_BAD_BLOCKS] = PLM_CNT_INC_W'(stat.bad_block);
    cnt_inc_o[PLM_CNT_SLIPS] = PLM_CNT_INC_W'(stat.slip);
    cnt_inc_o[PLM_CNT_SKIPPED] = skipped_inc;
    cnt_inc_o[PLM_CNT_LATE_PASSES] = PLM_CNT_INC_W'(late_pass);
  end

  // Watch row 0 of B(m-6) from the word count request until its read
  localparam int unsigned CountWindow = PLM_RX_ROW_LATENCY + 1;
  logic [  CountWindow-1:0] count_window_q;
  logic [PLM_RX_SLOT_W-1:0] count_slot;

  assign count_slot = head - PLM_RX_SLOT_W'(PLM_RX_DELIVERY_AGE - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) count_window_q <= '0;
    else count_window_q <= {count_window_q[CountWindow-2:0], count_request};
  end

  for (genvar bank = 0; bank < PLM_FLIP_BANKS; bank++) begin : gen_count_checks
    for (genvar entry = 0; entry < PLM_ROUTE_K; entry++) begin : gen_entry
      `PLM_ASSERT(NoFlipBeforeCountRead, clk_i, rst_ni,
                  flip[bank][entry].valid && flip[bank][entry].block == count_slot &&
                  flip[bank][entry].halfrow < PLM_HALFROW_W'(2) |-> count_window_q == '0)
    end
  end

  // The deframer delays its reads by the same latency to meet arrival in step
  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_ASSERT(RowsTrailWords, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, PLM_RX_ROW_LATENCY)
                                             && $past(word.valid, PLM_RX_ROW_LATENCY)
                                             |-> rows[0].valid)
  `PLM_ASSERT(NoRowWithoutWord, clk_i, rst_ni, !word.valid |-> ##PLM_RX_ROW_LATENCY !rows[0].valid)
  `PLM_ASSERT(CorrBacklogNeverSaturates, clk_i, rst_ni, !ones_next[CorrW] && !zeros_next[CorrW])
  `PLM_ASSERT(FailedDrainedBeforeNext, clk_i, rst_ni, summary_valid |-> failed_left_q <= IncMax)
  `PLM_ASSERT(RowZeroAfterBoundary, clk_i, rst_ni,
              decode_updates_q[0].valid && decode_updates_q[0].codeword == '0 |-> !awaiting_q)
  `PLM_ASSERT(HeldUpdateAlone, clk_i, rst_ni, held_q |-> !syn_updates[0].valid)
  `PLM_ASSERT(BoundaryOncePerBlock, clk_i, rst_ni, boundary |-> awaiting_q)
  `PLM_ASSERT(RowZeroWithWordZero, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, PLM_RX_ROW_LATENCY)
                                                  && $past(word.valid && word.index == '0,
                                                           PLM_RX_ROW_LATENCY) |-> row_start)

endmodule
