// Decode pass scheduler

`include "plm_assert.svh"

module plm_sched
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned ISSUE_DEADLINE = 406
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                boundary_i,
    input  plm_pair_slot_t                      forming_pair_i,
    input  logic           [               2:0] passes_i,
    input  logic           [PLM_PAIR_SLOTS-1:0] pair_marked_i,
    input  logic                                enable_i,
    input  logic                                drained_i,
    input  logic                                idle_i,
    output logic                                issue_o,
    output plm_pair_slot_t                      issue_slot_o,
    output plm_group_t                          issue_group_o,
    output logic           [ PLM_CNT_INC_W-1:0] skipped_inc_o,
    output logic                                pass_busy_o
);

  localparam int unsigned CycleW = $clog2(ISSUE_DEADLINE + 1);
  localparam plm_group_t LastGroup = plm_group_t'(PLM_GROUP_CYCLES - 1);
  localparam logic [PLM_PAIR_SLOT_W:0] RingStep = 1;
  localparam logic [PLM_PAIR_SLOT_W:0] RingTurn = (PLM_PAIR_SLOT_W + 1)'(PLM_PAIR_SLOTS);

  typedef enum logic [1:0] {
    SCHED_IDLE,
    SCHED_ISSUE,
    SCHED_SKIP,
    SCHED_FINISH
  } state_e;

  state_e state_q;
  state_e state_d;
  logic [CycleW-1:0] cycle_q;
  logic [2:0] pairs_left_q;
  logic [2:0] pairs_left_d;
  plm_pair_slot_t slot_q;
  plm_pair_slot_t slot_d;
  plm_group_t group_q;
  plm_group_t group_d;
  logic [PLM_CNT_INC_W-1:0] skipped_q;
  logic [PLM_CNT_INC_W-1:0] skipped_d;

  logic deadline;
  logic marked;
  logic next_pair;

  assign deadline = cycle_q >= CycleW'(ISSUE_DEADLINE);
  assign marked = pair_marked_i[slot_q];

  // Issue one group when the previous pair has drained and nothing is frozen
  assign issue_o = state_q == SCHED_ISSUE && !deadline && !(group_q == '0 && marked) &&
      (group_q != '0 || drained_i) && enable_i;
  assign issue_slot_o = slot_q;
  assign issue_group_o = group_q;

  // Walk the pairs, skipping marked ones and counting those cut by the deadline
  always_comb begin
    state_d = state_q;
    pairs_left_d = pairs_left_q;
    slot_d = slot_q;
    group_d = group_q;
    skipped_d = '0;
    next_pair = 1'b0;

    unique case (state_q)
      SCHED_ISSUE: begin
        if (deadline) begin
          state_d = SCHED_SKIP;
          if (!(group_q == '0 && marked)) begin
            skipped_d = PLM_CNT_INC_W'(PLM_GROUP_CYCLES) - PLM_CNT_INC_W'(group_q);
          end
          next_pair = 1'b1;
        end else if (group_q == '0 && marked) begin
          next_pair = 1'b1;
        end else if (issue_o) begin
          group_d   = group_q + 1'b1;
          next_pair = group_q == LastGroup;
        end
      end
      SCHED_SKIP: begin
        if (!marked) skipped_d = PLM_CNT_INC_W'(PLM_GROUP_CYCLES);
        next_pair = 1'b1;
      end
      SCHED_FINISH: begin
        if (idle_i) state_d = SCHED_IDLE;
      end
      default: ;
    endcase

    if (next_pair) begin
      group_d = '0;
      slot_d = pair_slot_add(slot_q, RingStep);
      pairs_left_d = pairs_left_q - 1'b1;
      if (pairs_left_q == 3'd1) state_d = SCHED_FINISH;
    end

    // Start a pass over the newest pairs, oldest first
    if (boundary_i) begin
      state_d = passes_i != '0 ? SCHED_ISSUE : SCHED_IDLE;
      pairs_left_d = passes_i;
      slot_d = pair_slot_add(forming_pair_i, RingTurn - (PLM_PAIR_SLOT_W + 1)'(passes_i));
      group_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SCHED_IDLE;
      cycle_q <= '0;
      pairs_left_q <= '0;
      slot_q <= '0;
      group_q <= '0;
      skipped_q <= '0;
    end else begin
      state_q <= state_d;
      pairs_left_q <= pairs_left_d;
      slot_q <= slot_d;
      group_q <= group_d;
      skipped_q <= skipped_d;
      if (boundary_i) begin
        cycle_q <= CycleW'(1);
      end else if (!deadline) begin
        cycle_q <= cycle_q + 1'b1;
      end
    end
  end

  assign skipped_inc_o = skipped_q;
  assign pass_busy_o   = state_q != SCHED_IDLE;

  `PLM_ASSERT(PassEmptyAtBoundary, clk_i, rst_ni,
              boundary_i |-> state_q == SCHED_IDLE || (state_q == SCHED_FINISH && idle_i))
  `PLM_ASSERT(PassesInRange, clk_i, rst_ni, boundary_i |-> 32'(passes_i) <= PLM_WIN_PAIRS)
  `PLM_ASSERT(PairsLeftInRange, clk_i, rst_ni, 32'(pairs_left_q) <= PLM_WIN_PAIRS)
  `PLM_ASSERT(GroupInRange, clk_i, rst_ni, group_q <= LastGroup)
  `PLM_ASSERT(IssueOnlyWhenEnabled, clk_i, rst_ni, issue_o |-> enable_i)

endmodule
