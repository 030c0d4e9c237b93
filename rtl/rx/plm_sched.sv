// Decode pass scheduler

`include "plm_assert.svh"

module plm_sched
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned ISSUE_TO_RETIRE = PLM_ISSUE_TO_RETIRE,
    parameter int unsigned DEADLINE_MARGIN = 4,
    parameter int unsigned WORDS = PLM_WORDS,
    parameter int unsigned GROUP_CYCLES = PLM_GROUP_CYCLES,
    parameter int unsigned CREDITS = PLM_ROUTER_FIFO_DEPTH
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   boundary_i,
    input  plm_pair_slot_t                         forming_pair_i,
    input  logic           [     PLM_PASSES_W-1:0] passes_i,
    input  logic           [   PLM_PAIR_SLOTS-1:0] pair_marked_i,
    input  logic           [PLM_ROUTER_FIFO_W-1:0] credit_return_i,
    input  logic           [PLM_ROUTER_FIFO_W-1:0] retire_i,
    input  logic           [PLM_ROUTER_FIFO_W-1:0] router_backlog_i,
    input  logic                                   router_cut_i,
    input  logic           [PLM_ROUTER_FIFO_W-1:0] dropped_i,
    input  logic                                   summary_taken_i,
    output logic                                   issue_o,
    output plm_pair_slot_t                         issue_slot_o,
    output plm_group_t                             issue_group_o,
    output logic                                   loop_empty_o,
    output logic                                   summary_clear_o,
    output logic           [    PLM_CNT_INC_W-1:0] skipped_inc_o,
    output logic                                   late_pass_o,
    output logic                                   pass_busy_o
);

  // Last cycle after the boundary at which a group may still be issued
  // The next boundary is assumed at cycle 449, one early as after a slip. A group issued in
  // cycle t retires in cycle t + 1 + ISSUE_TO_RETIRE plus the router backlog, and must retire by
  // cycle 448 so that the loop reads empty at that boundary.
  localparam int unsigned IssueLimit = WORDS - 3 - ISSUE_TO_RETIRE - DEADLINE_MARGIN;

  localparam int unsigned CycleW = $clog2(WORDS + 1);
  localparam int unsigned CreditW = PLM_ROUTER_FIFO_W;
  localparam int unsigned InflightW = $clog2(CREDITS + ISSUE_TO_RETIRE + 1);
  localparam int unsigned PairGroups = GROUP_CYCLES;
  localparam int unsigned SkipW = $clog2(2 * PLM_WIN_PAIRS * PairGroups + 1);
  localparam int unsigned DeadlineW = CycleW + 1;
  localparam plm_group_t LastGroup = plm_group_t'(PairGroups - 1);
  localparam logic [PLM_PAIR_SLOT_W:0] RingStep = 1;
  localparam logic [PLM_PAIR_SLOT_W:0] RingTurn = (PLM_PAIR_SLOT_W + 1)'(PLM_PAIR_SLOTS);
  localparam logic [CycleW-1:0] CycleMax = '1;

  typedef enum logic [1:0] {
    SCHED_IDLE,
    SCHED_ISSUE,
    SCHED_FINISH
  } state_e;

  state_e state_q;
  state_e state_d;
  logic [CycleW-1:0] cycle_q;
  logic [CycleW-1:0] cycle_d;
  logic deadline_q;
  logic [PLM_PASSES_W-1:0] pairs_left_q;
  logic [PLM_PASSES_W-1:0] pairs_left_d;
  plm_pair_slot_t slot_q;
  plm_pair_slot_t slot_d;
  plm_group_t group_q;
  plm_group_t group_d;
  logic [CreditW-1:0] credits_q;
  logic [InflightW-1:0] inflight_q;
  logic [InflightW-1:0] inflight_d;
  logic loop_empty_q;
  plm_pair_slot_t inflight_slot_q;
  plm_pair_slot_t inflight_slot_d;
  plm_pair_slot_t guard_q;
  plm_pair_slot_t guard_d;
  logic summary_clear_q;
  logic summary_clear_d;
  logic late_q;
  logic late_d;
  logic late_pass_q;
  logic [SkipW-1:0] skip_pending_q;
  logic [SkipW-1:0] skip_pending_d;
  logic [PLM_CNT_INC_W-1:0] skipped_q;
  logic [PLM_CNT_INC_W-1:0] skip_step;
  logic issue_q;
  plm_pair_slot_t issue_slot_q;
  plm_group_t issue_group_q;

  logic marked;
  logic pair_start;
  logic start_ready;
  logic issue;
  logic next_pair;
  logic [SkipW-1:0] remaining;

  assign marked = pair_marked_i[slot_q];
  assign pair_start = group_q == '0;

  // Hold the first read of a pair until the previous pair has left the router
  // At the start of a pass it also waits for the store to take the summaries. Their flag is
  // still high from the previous pass in the boundary cycle, which never issues.
  assign start_ready = loop_empty_q && summary_taken_i;

  // Stop as well once the router has cut the pass
  logic stop;

  assign stop = deadline_q || router_cut_i;

  assign issue = state_q == SCHED_ISSUE && !boundary_i && !stop && credits_q != '0 &&
      !(pair_start && (marked || !start_ready));

  // Count the groups that the pass will not issue, the current pair and the unmarked rest
  always_comb begin
    logic [PLM_PAIR_SLOT_W:0] step;
    step = '0;
    remaining = '0;
    if (state_q == SCHED_ISSUE) begin
      if (!(pair_start && marked)) remaining = SkipW'(PairGroups) - SkipW'(group_q);
      for (int unsigned ahead = 1; ahead < PLM_WIN_PAIRS; ahead++) begin
        step = (PLM_PAIR_SLOT_W + 1)'(ahead);
        if (ahead < 32'(pairs_left_q) && !pair_marked_i[pair_slot_add(slot_q, step)]) begin
          remaining = remaining + SkipW'(PairGroups);
        end
      end
    end
  end

  // Walk the pairs of the pass, oldest first
  always_comb begin
    state_d = state_q;
    pairs_left_d = pairs_left_q;
    slot_d = slot_q;
    group_d = group_q;
    skip_pending_d = skip_pending_q - SkipW'(skip_step) + SkipW'(dropped_i);
    late_d = late_q && !issue;
    next_pair = 1'b0;

    unique case (state_q)
      SCHED_ISSUE: begin
        if (stop) begin
          skip_pending_d = skip_pending_d + remaining;
          state_d = SCHED_FINISH;
          late_d = 1'b0;
        end else if (pair_start && marked) begin
          next_pair = 1'b1;
        end else if (issue) begin
          group_d   = group_q + 1'b1;
          next_pair = group_q == LastGroup;
        end
      end
      SCHED_FINISH: begin
        if (loop_empty_q) state_d = SCHED_IDLE;
      end
      default: ;
    endcase

    if (next_pair) begin
      group_d = '0;
      slot_d = pair_slot_add(slot_q, RingStep);
      pairs_left_d = pairs_left_q - 1'b1;
      if (pairs_left_q == PLM_PASSES_W'(1)) begin
        state_d = SCHED_FINISH;
        late_d  = 1'b0;
      end
    end

    // End the old pass and start one over the newest pairs
    // A pass that the boundary cuts short counts its unissued groups as skipped. The new pass
    // is late if groups of the old one are still in flight.
    if (boundary_i) begin
      skip_pending_d = skip_pending_q - SkipW'(skip_step) + SkipW'(dropped_i) + remaining;
      state_d = passes_i != '0 ? SCHED_ISSUE : SCHED_FINISH;
      pairs_left_d = passes_i;
      slot_d = pair_slot_add(forming_pair_i, RingTurn - (PLM_PAIR_SLOT_W + 1)'(passes_i));
      group_d = '0;
      late_d = passes_i != '0 && !loop_empty_q;
    end
  end

  // Report skipped groups at most one pair a cycle
  assign skip_step = skip_pending_q > SkipW'(PairGroups) ? PLM_CNT_INC_W'(PairGroups) :
      PLM_CNT_INC_W'(skip_pending_q);

  // Count the cycles after the boundary, which is cycle 0
  always_comb begin
    if (boundary_i) cycle_d = CycleW'(1);
    else if (cycle_q != CycleMax) cycle_d = cycle_q + 1'b1;
    else cycle_d = cycle_q;
  end

  // Count credits and groups in flight
  assign inflight_d = inflight_q + InflightW'(issue) - InflightW'(retire_i);

  // Clear the summaries once no group in flight can still change the summarised pairs
  // Only the draining and departing pairs and the pair after them update those slots, and
  // they are decoded first in a pass. Groups in flight all belong to one pair, so the newest
  // issue names it, and a late pass that is already past them does not delay the summaries.
  assign inflight_slot_d = issue ? slot_q : inflight_slot_q;
  assign guard_d = boundary_i ? forming_pair_i : guard_q;

  always_comb begin
    logic [PLM_PAIR_SLOT_W:0] step;
    summary_clear_d = 1'b1;
    for (int unsigned ahead = 1; ahead <= 3; ahead++) begin
      step = (PLM_PAIR_SLOT_W + 1)'(ahead);
      if (inflight_slot_d == pair_slot_add(guard_d, step)) summary_clear_d = 1'b0;
    end
    if (inflight_d == '0) summary_clear_d = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SCHED_IDLE;
      cycle_q <= CycleMax;
      deadline_q <= 1'b1;
      pairs_left_q <= '0;
      slot_q <= '0;
      group_q <= '0;
      credits_q <= CreditW'(CREDITS);
      inflight_q <= '0;
      loop_empty_q <= 1'b1;
      inflight_slot_q <= '0;
      guard_q <= '0;
      summary_clear_q <= 1'b1;
      late_q <= 1'b0;
      late_pass_q <= 1'b0;
      skip_pending_q <= '0;
      skipped_q <= '0;
      issue_q <= 1'b0;
      issue_slot_q <= '0;
      issue_group_q <= '0;
    end else begin
      state_q <= state_d;
      cycle_q <= cycle_d;
      deadline_q <= DeadlineW'(cycle_d) + DeadlineW'(router_backlog_i) > DeadlineW'(IssueLimit);
      pairs_left_q <= pairs_left_d;
      slot_q <= slot_d;
      group_q <= group_d;
      credits_q <= credits_q - CreditW'(issue) + credit_return_i;
      inflight_q <= inflight_d;
      loop_empty_q <= inflight_d == '0;
      inflight_slot_q <= inflight_slot_d;
      guard_q <= guard_d;
      summary_clear_q <= summary_clear_d;
      late_q <= late_d;
      late_pass_q <= late_q && issue;
      skip_pending_q <= skip_pending_d;
      skipped_q <= skip_step;
      issue_q <= issue;
      if (issue) begin
        issue_slot_q  <= slot_q;
        issue_group_q <= group_q;
      end
    end
  end

  assign issue_o = issue_q;
  assign issue_slot_o = issue_slot_q;
  assign issue_group_o = issue_group_q;
  assign loop_empty_o = loop_empty_q;
  assign summary_clear_o = summary_clear_q;
  assign skipped_inc_o = skipped_q;
  assign late_pass_o = late_pass_q;
  assign pass_busy_o = state_q != SCHED_IDLE;

  `PLM_ASSERT(PassesInRange, clk_i, rst_ni, boundary_i |-> 32'(passes_i) <= PLM_WIN_PAIRS)
  `PLM_PROVE(PairsLeftInRange, clk_i, rst_ni, 32'(pairs_left_q) <= PLM_WIN_PAIRS)
  `PLM_PROVE(GroupInRange, clk_i, rst_ni, group_q <= LastGroup)
  `PLM_PROVE(IssueWithCredit, clk_i, rst_ni, !issue || credits_q != '0)
  `PLM_PROVE(CreditsInRange, clk_i, rst_ni, 32'(credits_q) <= CREDITS)
  `PLM_ASSERT(CreditReturnOwed, clk_i, rst_ni, 32'(credits_q) + 32'(credit_return_i) <= CREDITS)
  `PLM_ASSERT(RetireOwed, clk_i, rst_ni, 32'(retire_i) <= 32'(inflight_q))
  `PLM_ASSERT(InflightBounded, clk_i, rst_ni, inflight_q != '1)
  `PLM_ASSERT(DropOfGroupInFlight, clk_i, rst_ni, 32'(dropped_i) <= 32'(inflight_q))

  // Read a new pair, and the first pair of a pass, only with no group in flight
  `PLM_PROVE(PairStartsEmpty, clk_i, rst_ni, !(issue && pair_start) || inflight_q == '0)
  `PLM_PROVE(EmptyMatchesInflight, clk_i, rst_ni, loop_empty_q == (inflight_q == '0))
  `PLM_PROVE(PairWithinPass, clk_i, rst_ni, !issue || (pairs_left_q != '0 && cycle_q != CycleMax))
  `PLM_ASSERT(SkipPendingBounded, clk_i, rst_ni,
              skip_pending_q <= SkipW'(2 * PLM_WIN_PAIRS * PairGroups))
  `PLM_ASSERT_INIT(
      DeadlineLeavesPass,
      IssueLimit > PLM_WIN_PAIRS * GROUP_CYCLES + PLM_WIN_PAIRS * (ISSUE_TO_RETIRE + 2))

endmodule
