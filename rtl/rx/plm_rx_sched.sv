// Receive code schedule

`include "plm_assert.svh"

module plm_rx_sched
  import plm_pkg::*;
  import plm_rx_framer_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             step_i,
    input  plm_rx_decision_t decision_i,
    output plm_rx_start_t    start_o,
    output plm_code_e        code_o,
    output logic             switch_seen_o,
    output logic             disagree_o
);

  localparam int unsigned CountW = 16;

  plm_code_e current_q;
  plm_code_e current_d;
  plm_code_e next_q;
  plm_code_e next_d;
  logic pending_q;
  logic pending_d;
  logic [CountW-1:0] switch_at_q;
  logic [CountW-1:0] switch_at_d;
  plm_rx_start_t start_d;
  plm_rx_start_t start_q;
  logic disagree_d;
  logic disagree_q;

  // Predict the copy fields of this frame
  logic [CountW-1:0] frame_count;
  logic at_switch;
  logic ahead;
  plm_code_e scheduled_code;
  plm_code_e expect_next;
  logic [CountW-1:0] expect_countdown;
  logic copies_match;
  logic announce;
  logic [CountW-1:0] announced_at;
  logic [CountW-1:0] copy_switch_at;

  assign frame_count = decision_i.frame_count;
  assign at_switch = pending_q && (frame_count == switch_at_q);
  assign ahead = pending_q && !at_switch;
  assign scheduled_code = at_switch ? next_q : current_q;
  assign expect_next = ahead ? next_q : scheduled_code;
  assign expect_countdown = ahead ? switch_at_q - frame_count : '0;
  assign copies_match = (decision_i.copy.code == scheduled_code) &&
      (decision_i.copy.next_code == expect_next) &&
      (CountW'(decision_i.copy.countdown) == expect_countdown);
  assign announce = !pending_q && (decision_i.copy.code == scheduled_code) &&
      (decision_i.copy.countdown != '0);
  assign announced_at = frame_count + CountW'(decision_i.copy.countdown);
  assign copy_switch_at = decision_i.copy.frame_count + CountW'(decision_i.copy.countdown);

  // Update the schedule once per block
  always_comb begin
    current_d = current_q;
    next_d = next_q;
    pending_d = pending_q;
    switch_at_d = switch_at_q;
    disagree_d = 1'b0;

    // A loss starts the tail that completes the delivery in progress
    start_d = '0;
    start_d.valid = decision_i.block || decision_i.loss;
    start_d.tail = decision_i.loss;
    start_d.at = decision_i.at;
    start_d.offset = decision_i.offset;
    start_d.frame_count = frame_count;
    start_d.marked = decision_i.marked;
    start_d.code = scheduled_code;

    if (decision_i.block) begin
      if (decision_i.first) begin
        // Take the schedule from the copies of the locking frame
        current_d = decision_i.copy.code;
        next_d = decision_i.copy.next_code;
        pending_d = decision_i.copy.countdown != '0;
        switch_at_d = copy_switch_at;
        start_d.code = decision_i.copy.code;
      end else if (decision_i.good && decision_i.agreed && !copies_match && announce) begin
        current_d = scheduled_code;
        next_d = decision_i.copy.next_code;
        pending_d = 1'b1;
        switch_at_d = announced_at;
      end else if (decision_i.good && decision_i.agreed && !copies_match) begin
        current_d = decision_i.copy.code;
        next_d = decision_i.copy.next_code;
        pending_d = decision_i.copy.countdown != '0;
        switch_at_d = copy_switch_at;
        start_d.code = decision_i.copy.code;
        start_d.copies_disagree = 1'b1;
        disagree_d = 1'b1;
      end else begin
        current_d = scheduled_code;
        if (at_switch) pending_d = 1'b0;
      end
    end

    if (decision_i.loss) pending_d = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= PLM_CODE_T3;
      next_q <= PLM_CODE_T3;
      pending_q <= 1'b0;
      switch_at_q <= '0;
      start_q <= '0;
    end else if (step_i) begin
      current_q <= current_d;
      next_q <= next_d;
      pending_q <= pending_d;
      switch_at_q <= switch_at_d;
      start_q <= start_d;
    end
  end

  // Pulse for one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) disagree_q <= 1'b0;
    else disagree_q <= step_i && disagree_d;
  end

  assign start_o = start_q;
  assign code_o = current_q;
  assign switch_seen_o = pending_q;
  assign disagree_o = disagree_q;

  // Cover the schedule rules
  `PLM_COVER(rx_block_t3, clk_i, rst_ni, step_i && decision_i.block && start_d.code == PLM_CODE_T3)
  `PLM_COVER(rx_block_t4, clk_i, rst_ni, step_i && decision_i.block && start_d.code == PLM_CODE_T4)
  `PLM_COVER(rx_lock_in_countdown, clk_i, rst_ni,
             step_i && decision_i.block && decision_i.first && decision_i.copy.countdown != '0)
  `PLM_COVER(rx_switch_announced, clk_i, rst_ni, step_i && decision_i.block && !decision_i.first &&
             decision_i.good && decision_i.agreed && !copies_match && announce)
  `PLM_COVER(rx_switch_announced_lead_min, clk_i, rst_ni, step_i && decision_i.block &&
             !decision_i.first && decision_i.good && decision_i.agreed && !copies_match && announce &&
             decision_i.copy.countdown == PLM_COUNTDOWN_W'(PLM_SWITCH_MIN))
  `PLM_COVER(rx_switch_announced_lead_max, clk_i, rst_ni, step_i && decision_i.block &&
             !decision_i.first && decision_i.good && decision_i.agreed && !copies_match && announce &&
             decision_i.copy.countdown == PLM_COUNTDOWN_W'(PLM_SWITCH_MAX))
  `PLM_COVER(rx_schedule_override, clk_i, rst_ni, step_i && disagree_d)
  `PLM_COVER(rx_switch_t3_to_t4, clk_i, rst_ni, step_i && decision_i.block && !decision_i.first &&
             at_switch && current_q == PLM_CODE_T3 && current_d == PLM_CODE_T4)
  `PLM_COVER(rx_switch_t4_to_t3, clk_i, rst_ni, step_i && decision_i.block && !decision_i.first &&
             at_switch && current_q == PLM_CODE_T4 && current_d == PLM_CODE_T3)
  `PLM_COVER(rx_switch_at_unagreed_frame, clk_i, rst_ni, step_i && decision_i.block &&
             !decision_i.first && at_switch && !(decision_i.good && decision_i.agreed))
  `PLM_COVER(rx_switch_across_wrap, clk_i, rst_ni,
             step_i && decision_i.block && ahead && switch_at_q < frame_count)
  `PLM_COVER(rx_switch_dropped_at_loss, clk_i, rst_ni, step_i && decision_i.loss && pending_q)

  `PLM_ASSERT(DisagreeOnBlock, clk_i, rst_ni, disagree_q |-> start_q.valid)
  `PLM_ASSERT(BlockOrLoss, clk_i, rst_ni, !(decision_i.block && decision_i.loss))

endmodule
