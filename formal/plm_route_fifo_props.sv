// Router input FIFO and scheduler credit proof harness

`include "plm_assert.svh"

module plm_route_fifo_props
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned ISSUE_TO_RETIRE = 2,
    parameter int unsigned DEADLINE_MARGIN = 2,
    parameter int unsigned WORDS = 68,
    parameter int unsigned GROUP_CYCLES = 8,
    parameter int unsigned CREDITS = 4,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 3
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                boundary_i,
    input plm_pair_slot_t                      forming_pair_i,
    input logic           [  PLM_PASSES_W-1:0] passes_i,
    input logic           [PLM_PAIR_SLOTS-1:0] pair_marked_i,
    input logic                                summary_taken_i,
    input logic                                take_i,
    input logic                                follow_i,
    input logic           [         WIDTH-2:0] payload_i,
    input logic                                cut_i
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned SinceW = $clog2(WORDS + 1);
  localparam int unsigned TotalW = $clog2(CREDITS + ISSUE_TO_RETIRE + DEPTH + 2);

  logic [PLM_ROUTER_FIFO_W-1:0] credit_return;
  logic [PLM_ROUTER_FIFO_W-1:0] backlog;
  logic [PLM_ROUTER_FIFO_W-1:0] dropped;
  logic cut_q;
  logic flush;
  logic refuse;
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
      .retire_i        (credit_return),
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

  // Carry each issued group ISSUE_TO_RETIRE cycles to the FIFO
  logic [ISSUE_TO_RETIRE-1:0] pipe_q;
  logic push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pipe_q <= '0;
    else pipe_q <= {pipe_q[ISSUE_TO_RETIRE-2:0], issue};
  end

  assign push = pipe_q[ISSUE_TO_RETIRE-1];

  // Mark the followed group in the top bit and leave it clear in every other
  logic followed_q;
  logic follow;
  logic [WIDTH-1:0] push_data;

  assign follow = push && !refuse && follow_i && !followed_q;
  assign push_data = {follow, payload_i};

  // Pop whenever the router side takes, with any stalls
  // A cut in any cycle flushes the FIFO, and the rest of the pass is refused at its input.
  logic [CountW-1:0] count;
  logic [WIDTH-1:0] head;
  logic pop;

  assign flush = cut_i && !cut_q;
  assign refuse = push && (flush || cut_q);
  assign pop = count != '0 && take_i && !flush;
  assign dropped = (flush ? PLM_ROUTER_FIFO_W'(count) : '0) + PLM_ROUTER_FIFO_W'(refuse);
  assign credit_return = PLM_ROUTER_FIFO_W'(pop) + dropped;
  assign backlog = PLM_ROUTER_FIFO_W'(count);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cut_q <= 1'b0;
    else cut_q <= !boundary_i && (cut_q || flush);
  end

  plm_route_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push && !refuse),
      .push_data_i(push_data),
      .pop_i      (pop),
      .flush_i    (flush),
      .count_o    (count),
      .head_o     (head)
  );

  // Follow the marked group from push to pop
  // ahead_q counts the groups pushed before it and still in the FIFO.
  logic waiting_q;
  logic [CountW-1:0] ahead_q;
  logic [WIDTH-2:0] payload_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      followed_q <= 1'b0;
      waiting_q  <= 1'b0;
      ahead_q    <= '0;
      payload_q  <= '0;
    end else begin
      if (follow) begin
        followed_q <= 1'b1;
        waiting_q  <= 1'b1;
        ahead_q    <= count - CountW'(pop);
        payload_q  <= payload_i;
      end else if (flush) begin
        waiting_q <= 1'b0;
      end else if (waiting_q && pop) begin
        if (ahead_q == '0) waiting_q <= 1'b0;
        else ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // Check the followed group leaves exactly at its turn with its payload, and no other does
  logic turn;

  assign turn = waiting_q && ahead_q == '0;

  `PLM_PROVE(FollowedAtItsTurn, clk_i, rst_ni, !(pop && turn) || head == {1'b1, payload_q})
  `PLM_PROVE(OthersUnmarked, clk_i, rst_ni, !(pop && !turn) || !head[WIDTH-1])
  `PLM_PROVE(FollowedHeld, clk_i, rst_ni, !waiting_q || ahead_q < count)

  // Check the credit total
  logic [TotalW-1:0] total;

  always_comb begin
    total = TotalW'(u_sched.credits_q) + TotalW'(issue) + TotalW'(count);
    for (int stage = 0; stage < ISSUE_TO_RETIRE; stage++) begin
      total = total + TotalW'(pipe_q[stage]);
    end
  end

  `PLM_PROVE(CreditsBalance, clk_i, rst_ni, 32'(total) == CREDITS)
  `PLM_PROVE(FifoWithinDepth, clk_i, rst_ni, 32'(count) <= DEPTH)

  // Reach a full FIFO and a pop behind it
  logic full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) full_q <= 1'b0;
    else if (32'(count) == DEPTH) full_q <= 1'b1;
  end

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      ReachFull : cover (32'(count) == DEPTH);
      ReachPopWhenFull : cover (32'(count) == DEPTH && pop);
      ReachFollowedBehindFull : cover (pop && turn && full_q && head[WIDTH-1]);
      ReachPushAndPop : cover (push && pop && 32'(count) == DEPTH - 1);
      ReachFlushWhenFull : cover (flush && 32'(count) == DEPTH);
      ReachRefusedArrival : cover (refuse && cut_q);
    end
  end
`endif

endmodule
