// Receive decode loop

`include "plm_assert.svh"

module plm_rx_decode
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned FLIP_LANES = 8
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     boundary_i,
    input  logic         [               2:0]        forming_pair_i,
    input  logic         [PLM_PAIR_SLOTS-1:0]        pair_marked_i,
    input  plm_code_e                                pair_code_i        [  PLM_PAIR_SLOTS],
    input  logic         [PLM_PAIR_SLOTS-1:0][  2:0] pair_older_block_i,
    input  logic         [PLM_PAIR_SLOTS-1:0][  2:0] pair_newer_block_i,
    input  logic         [               2:0]        passes_i,
    input  plm_syn_upd_t                             arrive_upd_i       [PLM_RX_ROW_LANES],
    output logic         [    FLIP_LANES-1:0]        flip_valid_o,
    output logic         [    FLIP_LANES-1:0][  2:0] flip_slot_o,
    output logic         [    FLIP_LANES-1:0][  9:0] flip_halfrow_o,
    output logic         [    FLIP_LANES-1:0][239:0] flip_mask_o,
    input  logic                                     flip_ready_i,
    output logic                                     departing_valid_o,
    output logic                                     departing_nonzero_o,
    output logic         [               8:0]        departing_failed_o,
    output logic                                     cleared_nonzero_o,
    output logic         [ PLM_CNT_INC_W-1:0]        skipped_inc_o,
    output logic                                     pass_busy_o,
    output logic                                     freeze_o
);

  // Issue deadline in cycles after the boundary
  // The last group needs the decoder latency plus read, hand-over and router register cycles to
  // reach the queues, then the backlog of one bank, one arrival and the store pipeline to land.
  // The backlog budget is 8 updates, well below the queue depth, because a full queue is left
  // only by dense groups issued last. The reserve covers freeze cycles after the last issue.
  localparam int unsigned IssueToRegister = PLM_DEC_LATENCY + 4;
  localparam int unsigned FinalBacklog = 8;
  localparam int unsigned FinalDrain = IssueToRegister + FinalBacklog + 3;
  localparam int unsigned FreezeReserve = 16;
  localparam int unsigned IssueDeadline = PLM_WORDS - 1 - FinalDrain - FreezeReserve;

  localparam int unsigned SynBits = $bits(plm_syn_t);
  localparam int unsigned InfoBits = $bits(plm_group_info_t);
  localparam int unsigned TagW = SynBits + InfoBits;
  localparam int unsigned InflightW = $clog2(IssueToRegister + 2);

  typedef struct packed {
    plm_group_info_t info;
    plm_syn_t [PLM_NDEC-1:0] data;
  } issued_t;

  logic enable;
  logic drained;
  logic idle;
  logic store_idle;
  logic register_empty;
  logic flips_empty;
  logic router_stage_valid;

  // Schedule the pass
  logic issue;
  plm_pair_slot_t issue_slot;
  plm_group_t issue_group;

  plm_sched #(
      .ISSUE_DEADLINE(IssueDeadline)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .boundary_i    (boundary_i),
      .forming_pair_i(plm_pair_slot_t'(forming_pair_i)),
      .passes_i      (passes_i),
      .pair_marked_i (pair_marked_i),
      .enable_i      (enable),
      .drained_i     (drained),
      .idle_i        (idle),
      .issue_o       (issue),
      .issue_slot_o  (issue_slot),
      .issue_group_o (issue_group),
      .skipped_inc_o (skipped_inc_o),
      .pass_busy_o   (pass_busy_o)
  );

  // Read the group from the store
  plm_syn_t issue_data[PLM_NDEC];
  logic writeback;
  plm_pair_slot_t writeback_slot;
  plm_group_t writeback_group;
  plm_syn_t writeback_data[PLM_NDEC];
  plm_bank_op_t push[PLM_STORE_BANKS][PLM_ROUTER_SLOTS];
  logic [PLM_STORE_BANKS-1:0] push_ready;

  plm_syn_store u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary_i),
      .forming_pair_i     (plm_pair_slot_t'(forming_pair_i)),
      .pair_marked_i      (pair_marked_i),
      .pair_code_i        (pair_code_i),
      .arrive_upd_i       (arrive_upd_i),
      .issue_i            (issue),
      .issue_slot_i       (issue_slot),
      .issue_group_i      (issue_group),
      .issue_data_o       (issue_data),
      .writeback_i        (writeback),
      .writeback_slot_i   (writeback_slot),
      .writeback_group_i  (writeback_group),
      .writeback_data_i   (writeback_data),
      .push_i             (push),
      .push_ready_o       (push_ready),
      .idle_o             (store_idle),
      .departing_valid_o  (departing_valid_o),
      .departing_nonzero_o(departing_nonzero_o),
      .departing_failed_o (departing_failed_o),
      .cleared_nonzero_o  (cleared_nonzero_o)
  );

  // Carry the group facts beside the read
  logic read_valid_q;
  plm_group_info_t read_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_info_q  <= '0;
    end else begin
      read_valid_q <= issue;
      if (issue) begin
        read_info_q.slot <= issue_slot;
        read_info_q.group <= issue_group;
        read_info_q.code <= pair_code_i[issue_slot];
        read_info_q.older_block <= plm_block_slot_t'(pair_older_block_i[issue_slot]);
        read_info_q.newer_block <= plm_block_slot_t'(pair_newer_block_i[issue_slot]);
      end
    end
  end

  // Hold read groups for the decoders
  // The read data arrives a cycle after the issue whatever the enable does, so two entries
  // absorb a freeze that starts right after an issue.
  issued_t fifo_q[2];
  logic [1:0] fifo_count_q;
  issued_t fifo_in;
  logic fifo_pop;

  always_comb begin
    fifo_in.info = read_info_q;
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) fifo_in.data[lane] = issue_data[lane];
  end

  assign fifo_pop = enable && fifo_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q <= '0;
    end else begin
      fifo_count_q <= fifo_count_q + 2'(read_valid_q) - 2'(fifo_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) fifo_q[0] <= fifo_q[1];
    if (read_valid_q) begin
      if (fifo_pop) begin
        fifo_q[fifo_count_q[1]] <= fifo_in;
      end else begin
        fifo_q[fifo_count_q[0]] <= fifo_in;
      end
    end
  end

  // Decode eight codewords a cycle
  logic [PLM_NDEC-1:0] dec_valid;
  plm_code_e dec_code[PLM_NDEC];
  plm_dec_result_t dec_result[PLM_NDEC];
  plm_syn_t dec_issue[PLM_NDEC];
  plm_group_info_t dec_info;

  for (genvar lane = 0; lane < PLM_NDEC; lane++) begin : g_dec
    // Carry the group facts on lane 0 only, beside the syndromes of every lane
    localparam int unsigned LaneTagW = lane == 0 ? TagW : SynBits;

    logic [LaneTagW-1:0] tag_in;
    logic [LaneTagW-1:0] tag_out;

    if (lane == 0) begin : g_info
      assign tag_in   = {fifo_q[0].info, fifo_q[0].data[lane]};
      assign dec_info = tag_out[TagW-1:SynBits];
    end else begin : g_syn
      assign tag_in = fifo_q[0].data[lane];
    end

    plm_bch_dec #(
        .TAG_W(LaneTagW)
    ) u_dec (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(enable),
        .valid_i (fifo_count_q != '0),
        .code_i  (fifo_q[0].info.code),
        .syn_i   (fifo_q[0].data[lane]),
        .tag_i   (tag_in),
        .valid_o (dec_valid[lane]),
        .code_o  (dec_code[lane]),
        .tag_o   (tag_out),
        .result_o(dec_result[lane])
    );

    assign dec_issue[lane] = tag_out[SynBits-1:0];

    `PLM_ASSERT(LaneInStep, clk_i, rst_ni, dec_valid[lane] == dec_valid[0])
    `PLM_ASSERT(LaneCode, clk_i, rst_ni, dec_valid[lane] |-> dec_code[lane] == dec_info.code)
  end

  // Route corrections to the store and the window memory
  plm_flip_t flip[FLIP_LANES];

  plm_corr_router #(
      .FLIP_LANES(FLIP_LANES)
  ) u_router (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dec_valid_i      (dec_valid[0]),
      .dec_result_i     (dec_result),
      .dec_issue_i      (dec_issue),
      .dec_info_i       (dec_info),
      .push_ready_i     (push_ready),
      .flip_ready_i     (flip_ready_i),
      .enable_o         (enable),
      .push_o           (push),
      .writeback_o      (writeback),
      .writeback_slot_o (writeback_slot),
      .writeback_group_o(writeback_group),
      .writeback_data_o (writeback_data),
      .flip_o           (flip),
      .stage_valid_o    (router_stage_valid),
      .register_empty_o (register_empty),
      .flips_empty_o    (flips_empty)
  );

  always_comb begin
    for (int unsigned lane = 0; lane < FLIP_LANES; lane++) begin
      flip_valid_o[lane] = flip[lane].valid;
      flip_slot_o[lane] = 3'(flip[lane].block);
      flip_halfrow_o[lane] = 10'(flip[lane].halfrow);
      flip_mask_o[lane] = 240'(flip[lane].mask);
    end
  end

  // Count groups between issue and the router register
  logic [InflightW-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(issue) - InflightW'(writeback);
    end
  end

  assign drained = inflight_q == '0 && register_empty;
  assign idle = drained && flips_empty && store_idle;
  assign freeze_o = !enable;

  `PLM_ASSERT(FifoNeverOverflows, clk_i, rst_ni, fifo_count_q <= 2'd2)
  `PLM_ASSERT(FifoRoomForRead, clk_i, rst_ni, read_valid_q |-> fifo_count_q < 2'd2 || fifo_pop)
  `PLM_ASSERT(InflightBounded, clk_i, rst_ni, 32'(inflight_q) <= IssueToRegister + 1)
  `PLM_ASSERT(RouterStageCounted, clk_i, rst_ni, router_stage_valid |-> inflight_q != '0)
  `PLM_ASSERT(DepartingAfterBoundary, clk_i, rst_ni, boundary_i |-> ##3 departing_valid_o)
  `PLM_ASSERT_INIT(
      DeadlineLeavesPass,
      IssueDeadline > PLM_WIN_PAIRS * PLM_GROUP_CYCLES + (PLM_WIN_PAIRS - 1) * (IssueToRegister + 1))

endmodule
