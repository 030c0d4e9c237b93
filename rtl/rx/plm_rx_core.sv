// Receive core

`include "plm_assert.svh"

module plm_rx_core
  import plm_pkg::*;
  import plm_wm_pkg::*;
  import plm_rx_core_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                line_valid_i,
    input  logic         [        PLM_W-1:0]                    line_data_i,
    input  logic         [              2:0]                    passes_i,
    output logic                                                client_tvalid_o,
    output logic         [        PLM_W-1:0]                    client_tdata_o,
    output logic                                                client_tuser_o,
    output logic                                                client_tlast_o,
    output plm_rx_stat_t                                        stat_o,
    output logic         [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] cnt_inc_o
);

  localparam int unsigned FlipLanes = PLM_NDEC;

  // Find the frame and align the words
  plm_rx_word_t word;
  plm_rx_info_t info;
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
  logic [PLM_RX_PAIR_W-1:0] departing_pair;
  plm_rx_pair_t [PLM_PAIR_SLOTS-1:0] pairs;
  logic bad_block;
  plm_rx_stat_t stat;

  plm_rx_ctrl u_ctrl (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .info_i          (info),
      .locked_i        (locked),
      .code_i          (code),
      .switch_seen_i   (switch_seen),
      .lock_change_i   (lock_change),
      .slip_i          (slip),
      .disagree_i      (disagree),
      .bad_block_i     (bad_block),
      .head_o          (head),
      .blocks_o        (blocks),
      .forming_pair_o  (forming_pair),
      .departing_pair_o(departing_pair),
      .pairs_o         (pairs),
      .stat_o          (stat)
  );

  // Switch the arrival slot with row 0
  // The rows trail the aligned words by the syndrome engine latency, so the
  // slot and the forming pair follow row 0 rather than the block start.
  logic row_start;
  logic [PLM_RX_SLOT_W-1:0] row_slot_q;
  logic [PLM_RX_PAIR_W-1:0] row_pair_q;
  logic [PLM_RX_SLOT_W-1:0] arrive_slot;
  logic [PLM_RX_PAIR_W-1:0] update_pair;

  assign row_start   = rows[0].valid && (rows[0].row == '0);
  assign arrive_slot = row_start ? head : row_slot_q;
  assign update_pair = row_start ? forming_pair : row_pair_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_slot_q <= '0;
      row_pair_q <= '0;
    end else if (row_start) begin
      row_slot_q <= head;
      row_pair_q <= forming_pair;
    end
  end

  // Decode hooks
  // The syndrome store, scheduler, correction router and component decoders
  // connect here. Until they do, no pair reports a nonzero syndrome, no bit is
  // flipped and the decode counters stay at zero.
  logic [PLM_PAIR_SLOTS-1:0] pair_nonzero;
  logic [FlipLanes-1:0] flip_valid;
  logic [FlipLanes-1:0][PLM_WM_SLOT_W-1:0] flip_slot;
  logic [FlipLanes-1:0][PLM_WM_HALFROW_W-1:0] flip_halfrow;
  logic [FlipLanes-1:0][PLM_WM_HALF_BITS-1:0] flip_mask;
  logic flip_ready;
  logic [PLM_BLOCK_SLOTS-1:0] settled;

  assign pair_nonzero = '0;
  assign flip_valid = '0;
  assign flip_slot = '0;
  assign flip_halfrow = '0;
  assign flip_mask = '0;

  logic unused_decode;
  assign unused_decode = ^{passes_i, pairs, departing_pair, update_pair, flip_ready,
                           syn_updates[0], syn_updates[1]};

  // Hold the window
  logic [PLM_RX_READ_LANES-1:0] read_request;
  logic [PLM_RX_READ_LANES-1:0][PLM_WM_SLOT_W-1:0] read_slot;
  logic [PLM_RX_READ_LANES-1:0][PLM_WM_HALFROW_W-1:0] read_halfrow;
  logic [PLM_RX_READ_LANES-1:0] read_valid;
  logic [PLM_RX_READ_LANES-1:0][PLM_WM_HALF_BITS-1:0] read_data;

  plm_window_mem #(
      .FLIP_LANES(FlipLanes),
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
      .flip_valid_i  (flip_valid),
      .flip_slot_i   (flip_slot),
      .flip_halfrow_i(flip_halfrow),
      .flip_mask_i   (flip_mask),
      .flip_ready_o  (flip_ready),
      .settled_o     (settled)
  );

  // Deliver the client words
  plm_deframer u_deframer (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .step_i          (word.valid),
      .index_i         (word.index),
      .head_i          (head),
      .blocks_i        (blocks),
      .departing_pair_i(departing_pair),
      .pair_nonzero_i  (pair_nonzero),
      .settled_i       (settled),
      .read_valid_o    (read_request),
      .read_slot_o     (read_slot),
      .read_halfrow_o  (read_halfrow),
      .read_valid_i    (read_valid),
      .read_data_i     (read_data),
      .client_tvalid_o (client_tvalid_o),
      .client_tdata_o  (client_tdata_o),
      .client_tuser_o  (client_tuser_o),
      .client_tlast_o  (client_tlast_o),
      .bad_block_o     (bad_block)
  );

  // Report status and count events
  assign stat_o = stat;

  always_comb begin
    cnt_inc_o = '0;
    cnt_inc_o[PLM_CNT_BAD_BLOCKS] = PLM_CNT_INC_W'(stat.bad_block);
    cnt_inc_o[PLM_CNT_SLIPS] = PLM_CNT_INC_W'(stat.slip);
  end

  // The deframer delays its reads by the same latency to meet arrival in step
  `PLM_ASSERT(RowsTrailWords, clk_i, rst_ni, word.valid |-> ##PLM_RX_ROW_LATENCY rows[0].valid)
  `PLM_ASSERT(NoRowWithoutWord, clk_i, rst_ni, !word.valid |-> ##PLM_RX_ROW_LATENCY !rows[0].valid)
  `PLM_ASSERT(RowZeroWithWordZero, clk_i, rst_ni,
              word.valid && word.index == '0 |-> ##PLM_RX_ROW_LATENCY row_start)

endmodule
