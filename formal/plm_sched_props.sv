// Decode pass scheduler proof harness

`include "plm_assert.svh"

module plm_sched_props
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned ISSUE_TO_RETIRE = 2,
    parameter int unsigned DEADLINE_MARGIN = 2,
    parameter int unsigned WORDS = 40,
    parameter int unsigned GROUP_CYCLES = 2,
    parameter int unsigned CREDITS = 4,
    parameter int unsigned ROUTER_STALLS = 1
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                boundary_i,
    input plm_pair_slot_t                      forming_pair_i,
    input logic           [  PLM_PASSES_W-1:0] passes_i,
    input logic           [PLM_PAIR_SLOTS-1:0] pair_marked_i,
    input logic                                summary_taken_i,
    input logic                                stall_i,
    input logic                                cut_i
);

  localparam int unsigned CountW = $clog2(CREDITS + ISSUE_TO_RETIRE + 2);
  localparam int unsigned SinceW = $clog2(WORDS + 1);
  localparam int unsigned StallW = $clog2(ROUTER_STALLS + 2);

  logic [PLM_ROUTER_FIFO_W-1:0] credit_return;
  logic [PLM_ROUTER_FIFO_W-1:0] retire;
  logic [PLM_ROUTER_FIFO_W-1:0] dropped;
  logic cut_q;
  logic [PLM_ROUTER_FIFO_W-1:0] backlog;
  logic issue;
  plm_pair_slot_t issue_slot;
  plm_group_t issue_group;
  logic loop_empty;
  logic summary_clear;
  logic [PLM_CNT_INC_W-1:0] skipped_inc;
  logic late_pass;
  logic pass_busy;

  plm_sched #(
      .ISSUE_TO_RETIRE(ISSUE_TO_RETIRE),
      .DEADLINE_MARGIN(DEADLINE_MARGIN),
      .WORDS          (WORDS),
      .GROUP_CYCLES   (GROUP_CYCLES),
      .CREDITS        (CREDITS)
  ) u_sched (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .boundary_i      (boundary_i),
      .forming_pair_i  (forming_pair_i),
      .passes_i        (passes_i),
      .pair_marked_i   (pair_marked_i),
      .credit_return_i (credit_return),
      .retire_i        (retire),
      .router_backlog_i(backlog),
      .router_cut_i    (cut_q),
      .dropped_i       (dropped),
      .summary_taken_i (summary_taken_i),
      .issue_o         (issue),
      .issue_slot_o    (issue_slot),
      .issue_group_o   (issue_group),
      .loop_empty_o    (loop_empty),
      .summary_clear_o (summary_clear),
      .skipped_inc_o   (skipped_inc),
      .late_pass_o     (late_pass),
      .pass_busy_o     (pass_busy)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Space the boundaries by at least WORDS - 1 cycles, one early as after a slip
  logic [SinceW-1:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_q <= SinceW'(WORDS);
    else if (boundary_i) since_q <= SinceW'(1);
    else if (32'(since_q) < WORDS) since_q <= since_q + 1'b1;
  end

  `PLM_ASSUME(BoundarySpacing, clk_i, rst_ni, !boundary_i || 32'(since_q) >= WORDS - 1)
  `PLM_ASSUME(PassesInRange, clk_i, rst_ni, !boundary_i || 32'(passes_i) <= PLM_WIN_PAIRS)

  // Carry each issued group ISSUE_TO_RETIRE cycles to the router, which retires one group a
  // cycle and returns its credit, stalling at most ROUTER_STALLS cycles between boundaries
  // The router can cut a pass in any cycle. It then drops every group it holds at once and
  // every later arrival of the pass as it comes, and the scheduler sees the cut a cycle later.
  logic [ISSUE_TO_RETIRE-1:0] pipe_q;
  logic [CountW-1:0] router_q;
  logic [StallW-1:0] stalls_q;
  logic [CountW-1:0] outstanding;
  logic stall;
  logic arrival;
  logic cut;
  logic served;

  assign stall = stall_i && 32'(stalls_q) < ROUTER_STALLS;
  assign arrival = pipe_q[ISSUE_TO_RETIRE-1];
  assign cut = cut_i && !cut_q && router_q != '0;
  assign served = router_q != '0 && !stall && !cut;
  assign dropped = (cut ? PLM_ROUTER_FIFO_W'(router_q) : '0) +
      PLM_ROUTER_FIFO_W'(arrival && (cut || cut_q));
  assign retire = PLM_ROUTER_FIFO_W'(served) + dropped;
  assign credit_return = retire;
  assign backlog = PLM_ROUTER_FIFO_W'(router_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q   <= '0;
      router_q <= '0;
      stalls_q <= '0;
      cut_q    <= 1'b0;
    end else begin
      pipe_q <= {pipe_q, issue};
      if (cut || cut_q) router_q <= '0;
      else router_q <= router_q + CountW'(arrival) - CountW'(served);
      if (boundary_i) stalls_q <= '0;
      else if (stall && router_q != '0) stalls_q <= stalls_q + 1'b1;
      cut_q <= !boundary_i && (cut_q || cut);
    end
  end

  always_comb begin
    outstanding = router_q;
    for (int stage = 0; stage < ISSUE_TO_RETIRE; stage++) begin
      outstanding = outstanding + CountW'(pipe_q[stage]);
    end
  end

  // Remember the pair of the last issue
  plm_pair_slot_t last_slot_q;
  logic issued_any_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_slot_q  <= '0;
      issued_any_q <= 1'b0;
    end else if (issue) begin
      last_slot_q  <= issue_slot;
      issued_any_q <= 1'b1;
    end
  end

  // Check the interlocks against the groups still between issue and retirement
  `PLM_PROVE(PairInterlock, clk_i, rst_ni,
             !(issue && (issue_group == '0 || issue_slot != last_slot_q)) || outstanding == '0)
  `PLM_PROVE(NewPairFromGroupZero, clk_i, rst_ni,
             !(issue && issued_any_q && issue_slot != last_slot_q) || issue_group == '0)
  `PLM_PROVE(CreditsCoverOutstanding, clk_i, rst_ni,
             32'(u_sched.credits_q) + 32'(outstanding) + 32'(issue) == CREDITS)

  // Check that every pass has drained when the next boundary comes
  `PLM_PROVE(DrainedAtBoundary, clk_i, rst_ni, !boundary_i || (outstanding == '0 && !issue))
  `PLM_PROVE(NoLatePass, clk_i, rst_ni, !late_pass)

endmodule
