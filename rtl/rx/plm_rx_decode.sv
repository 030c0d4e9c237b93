// Receive decode loop

`include "plm_assert.svh"

module plm_rx_decode
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned ROUTER_LATENCY = PLM_ROUTER_LATENCY
) (
    input logic clk_i,
    input logic rst_ni,
    input logic boundary_i,
    input plm_pair_slot_t forming_pair_i,
    input logic [PLM_PAIR_SLOTS-1:0] pair_marked_i,
    input plm_code_e pair_code_i[PLM_PAIR_SLOTS],
    input plm_block_slot_t pair_older_block_i[PLM_PAIR_SLOTS],
    input plm_block_slot_t pair_newer_block_i[PLM_PAIR_SLOTS],
    input logic [PLM_PASSES_W-1:0] passes_i,
    input plm_syn_upd_t arrive_upd_i[PLM_RX_ROW_LANES],
    output plm_flip_entry_t flip_o[PLM_FLIP_BANKS][PLM_ROUTE_K],
    input logic [PLM_FLIP_BANKS-1:0] flip_room_i,
    input logic [PLM_FLIP_BANKS-1:0][PLM_LEVELS-1:0] flip_level_i,
    output logic summary_valid_o,
    output logic departing_nonzero_o,
    output logic [PLM_SLOT_CNT_W-1:0] departing_failed_o,
    output logic draining_nonzero_o,
    output logic [PLM_CNT_INC_W-1:0] skipped_inc_o,
    output logic late_pass_o,
    output logic pass_busy_o,
    output logic router_hold_o,
    output logic router_extra_o
);

  // Cycles from an issue to the retire of its group in an empty router
  localparam int unsigned IssueToRetire = PLM_STORE_READ_LATENCY + PLM_DEC_LATENCY + ROUTER_LATENCY;

  localparam int unsigned SynBits = $bits(plm_syn_t);
  localparam int unsigned InfoBits = $bits(plm_group_info_t);
  localparam int unsigned LaneBits = SynBits + 1;
  localparam int unsigned HeadBits = InfoBits + LaneBits;
  localparam int unsigned CountW = $clog2(PLM_ROUTER_FIFO_DEPTH + IssueToRetire + 1);

  // Schedule the pass
  logic issue;
  plm_pair_slot_t issue_slot;
  plm_group_t issue_group;
  logic loop_empty;
  logic summary_clear;
  logic [PLM_ROUTER_FIFO_W-1:0] credit_return;
  logic [PLM_ROUTER_FIFO_W-1:0] retire;
  logic [PLM_ROUTER_FIFO_W-1:0] router_backlog;
  logic summary_taken;
  logic router_cut;
  logic [PLM_ROUTER_FIFO_W-1:0] router_drop;

  plm_sched #(
      .ISSUE_TO_RETIRE(IssueToRetire)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boundary_i      (boundary_i),
      .forming_pair_i  (forming_pair_i),
      .passes_i        (passes_i),
      .pair_marked_i   (pair_marked_i),
      .credit_return_i (credit_return),
      .retire_i        (retire),
      .router_backlog_i(router_backlog),
      .router_cut_i    (router_cut),
      .dropped_i       (router_drop),
      .summary_taken_i (summary_taken),
      .issue_o         (issue),
      .issue_slot_o    (issue_slot),
      .issue_group_o   (issue_group),
      .loop_empty_o    (loop_empty),
      .summary_clear_o (summary_clear),
      .skipped_inc_o   (skipped_inc_o),
      .late_pass_o     (late_pass_o),
      .pass_busy_o     (pass_busy_o)
  );

  // Read the group from the store
  // The store takes the summaries once no group in flight can still change the departing or
  // draining pair, which is sooner than an empty loop after a late pass.
  logic read_valid;
  plm_syn_t read_data[PLM_NDEC];
  logic [PLM_NDEC-1:0] read_merged;
  plm_writeback_t writeback;
  plm_bank_op_t upd[PLM_STORE_BANKS][PLM_ROUTE_K];
  logic [PLM_STORE_BANKS-1:0] upd_room;
  logic [PLM_STORE_BANKS-1:0][PLM_LEVELS-1:0] upd_level;
  logic store_idle;

  plm_syn_store u_store (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .boundary_i         (boundary_i),
      .forming_pair_i     (forming_pair_i),
      .pair_marked_i      (pair_marked_i),
      .pair_code_i        (pair_code_i),
      .arrive_upd_i       (arrive_upd_i),
      .issue_i            (issue),
      .issue_slot_i       (issue_slot),
      .issue_group_i      (issue_group),
      .issue_valid_o      (read_valid),
      .issue_data_o       (read_data),
      .issue_merged_o     (read_merged),
      .writeback_i        (writeback),
      .upd_i              (upd),
      .upd_room_o         (upd_room),
      .upd_level_o        (upd_level),
      .summary_clear_i    (summary_clear),
      .summary_taken_o    (summary_taken),
      .summary_valid_o    (summary_valid_o),
      .departing_nonzero_o(departing_nonzero_o),
      .departing_failed_o (departing_failed_o),
      .draining_nonzero_o (draining_nonzero_o),
      .idle_o             (store_idle)
  );

  // Carry the group facts beside the read
  plm_group_info_t [PLM_STORE_READ_LATENCY-1:0] info_q;
  plm_group_info_t issue_info;

  always_comb begin
    issue_info.slot = issue_slot;
    issue_info.group = issue_group;
    issue_info.code = pair_code_i[issue_slot];
    issue_info.older_block = pair_older_block_i[issue_slot];
    issue_info.newer_block = pair_newer_block_i[issue_slot];
  end

  always_ff @(posedge clk_i) begin
    info_q[0] <= issue_info;
    for (int unsigned stage = 1; stage < PLM_STORE_READ_LATENCY; stage++) begin
      info_q[stage] <= info_q[stage-1];
    end
  end

  // Decode eight codewords a cycle
  // Lane 0 carries the group facts as its tag, and every lane its own issue syndromes and
  // merged flag, so the router sees the group exactly as it was read.
  logic [PLM_NDEC-1:0] dec_valid;
  plm_code_e dec_code[PLM_NDEC];
  plm_group_info_t dec_info;
  logic [PLM_NDEC-1:0] dec_merged;
  plm_syn_t [PLM_NDEC-1:0] dec_issue;
  plm_dec_result_t [PLM_NDEC-1:0] dec_result;
  plm_dec_group_t dec_group;

  for (genvar lane = 0; lane < PLM_NDEC; lane++) begin : g_dec
    localparam int unsigned TagW = lane == 0 ? HeadBits : LaneBits;

    logic [TagW-1:0] tag_in;
    logic [TagW-1:0] tag_out;

    if (lane == 0) begin : g_head
      assign tag_in   = {info_q[PLM_STORE_READ_LATENCY-1], read_merged[lane], read_data[lane]};
      assign dec_info = tag_out[HeadBits-1:LaneBits];
    end else begin : g_lane
      assign tag_in = {read_merged[lane], read_data[lane]};
    end

    plm_bch_dec #(
        .TAG_W(TagW)
    ) u_dec (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(1'b1),
        .valid_i (read_valid),
        .code_i  (info_q[PLM_STORE_READ_LATENCY-1].code),
        .syn_i   (read_data[lane]),
        .tag_i   (tag_in),
        .valid_o (dec_valid[lane]),
        .code_o  (dec_code[lane]),
        .tag_o   (tag_out),
        .result_o(dec_result[lane])
    );

    assign dec_merged[lane] = tag_out[SynBits];
    assign dec_issue[lane]  = tag_out[SynBits-1:0];

    `PLM_ASSERT(LaneInStep, clk_i, rst_ni, dec_valid[lane] == dec_valid[0])
    `PLM_ASSERT(LaneCode, clk_i, rst_ni, dec_valid[lane] |-> dec_code[lane] == dec_info.code)
  end

  always_comb begin
    dec_group.info   = dec_info;
    dec_group.merged = dec_merged;
    dec_group.issue  = dec_issue;
    dec_group.result = dec_result;
  end

  // Route corrections to the store and the window memory
  plm_corr_router u_router (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .boundary_i     (boundary_i),
      .forming_pair_i (forming_pair_i),
      .dec_valid_i    (dec_valid[0]),
      .dec_group_i    (dec_group),
      .credit_return_o(credit_return),
      .retire_o       (retire),
      .backlog_o      (router_backlog),
      .writeback_o    (writeback),
      .upd_o          (upd),
      .upd_room_i     (upd_room),
      .upd_level_i    (upd_level),
      .flip_o         (flip_o),
      .flip_room_i    (flip_room_i),
      .flip_level_i   (flip_level_i),
      .cut_o          (router_cut),
      .drop_o         (router_drop),
      .hold_o         (router_hold_o),
      .extra_o        (router_extra_o)
  );

  // Follow credits, the router input FIFO and the groups in flight
  logic [CountW-1:0] credits_used_q;
  logic [CountW-1:0] fifo_fill_q;
  logic [CountW-1:0] inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_used_q <= '0;
      fifo_fill_q <= '0;
      inflight_q <= '0;
    end else begin
      credits_used_q <= credits_used_q + CountW'(issue) - CountW'(credit_return);
      fifo_fill_q <= fifo_fill_q + CountW'(dec_valid[0]) - CountW'(credit_return);
      inflight_q <= inflight_q + CountW'(issue) - CountW'(retire);
    end
  end

  logic unused_idle;
  assign unused_idle = store_idle;

  `PLM_ASSERT(CreditsNeverNegative, clk_i, rst_ni, 32'(credit_return) <= 32'(credits_used_q))
  `PLM_ASSERT(CreditsWithinDepth, clk_i, rst_ni, 32'(credits_used_q) <= PLM_ROUTER_FIFO_DEPTH)
  `PLM_ASSERT(IssueHoldsCredit, clk_i, rst_ni,
              issue |-> 32'(credits_used_q) < PLM_ROUTER_FIFO_DEPTH || credit_return != '0)
  `PLM_ASSERT(RouterFifoNeverOverflows, clk_i, rst_ni,
              32'(fifo_fill_q) + 32'(dec_valid[0]) <= PLM_ROUTER_FIFO_DEPTH + 32'(credit_return))
  `PLM_ASSERT(RouterFifoNeverUnderflows, clk_i, rst_ni,
              32'(credit_return) <= 32'(fifo_fill_q) + 32'(dec_valid[0]))
  `PLM_ASSERT(RetireOfIssuedGroup, clk_i, rst_ni, 32'(retire) <= 32'(inflight_q))
  `PLM_ASSERT(PairAfterPreviousRetired, clk_i, rst_ni,
              issue && issue_group == '0 |-> inflight_q == '0)
  `PLM_ASSERT(LoopEmptyMeansNoneInFlight, clk_i, rst_ni, loop_empty |-> inflight_q == '0)
  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_ASSERT(ReadAfterIssue, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, PLM_STORE_READ_LATENCY)
                                             && $past(issue, PLM_STORE_READ_LATENCY) |-> read_valid)
  `PLM_ASSERT(NoReadWithoutIssue, clk_i, rst_ni, !issue |-> ##PLM_STORE_READ_LATENCY !read_valid)
  `PLM_ASSERT(SummaryAfterBoundary, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1) && $past
                                                   (boundary_i) |-> !summary_taken)

  // End every pass by the next boundary, with the summarized pairs settled in the store
  `PLM_ASSERT(LoopEmptyAtBoundary, clk_i, rst_ni, boundary_i |-> inflight_q == '0)

`ifndef SYNTHESIS
  `PLM_ASSERT(SummarizedSettledAtBoundary, clk_i, rst_ni,
              boundary_i |-> u_store.slot_idle[pair_slot_add(forming_pair_i, PLM_DRAINING_STEP
              )] && u_store.slot_idle[pair_slot_add(forming_pair_i, PLM_DEPARTING_STEP)])

  // Hold every store bank to the service the router's bound assumes
  // The lag is the most, over the cycles since the bank's FIFO was last empty, by which the
  // cycles from there exceed PLM_STORE_SERVICE for every entry applied since. The check sits
  // here rather than in the bank, because it holds only under the issue order of the scheduler
  // and the pair interlock.
  for (genvar bank = 0; bank < PLM_STORE_BANKS; bank++) begin : g_service
    logic head_valid;
    logic serve_head;
    int service_lag_q;
    int service_lag;

    assign head_valid = u_store.g_bank[bank].u_bank.head_valid;
    assign serve_head = u_store.g_bank[bank].u_bank.serve_head;
    assign service_lag = (service_lag_q > 0 ? service_lag_q : 0) +
        (serve_head ? 1 - int'(PLM_STORE_SERVICE) : 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) service_lag_q <= 0;
      else service_lag_q <= head_valid ? service_lag : 0;
    end

    `PLM_ASSERT(StoreServiceLag, clk_i, rst_ni,
                !head_valid || service_lag <= int'(PLM_STORE_LAG) +
                (serve_head ? 0 : int'(PLM_STORE_SERVICE) - 1))
  end
`endif

endmodule
