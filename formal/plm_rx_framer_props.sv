// Receive lock proof harness

`include "plm_assert.svh"

module plm_rx_framer_props
  import plm_pkg::*;
  import plm_rx_framer_pkg::*;
#(
    parameter int unsigned FRAME_WORDS = 3,
    parameter int          GAP_MAX     = -1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic line_valid_i
);

  plm_rx_word_t word;
  plm_rx_info_t info;
  logic         pace;
  logic         locked;
  plm_code_e    code;
  logic         switch_seen;
  logic         lock_change;
  logic         slip;
  logic         disagree;

  // The alignment search is cut out, so its lanes are free inputs of the lock tracker
  plm_rx_framer #(
      .FRAME_WORDS(FRAME_WORDS)
  ) u_framer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .line_valid_i (line_valid_i),
      .line_data_i  ('0),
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

  // Start in reset
  logic first_q = 1'b1;

  always @(posedge clk_i) first_q <= 1'b0;

  always @(*) begin
    if (first_q) FirstCycleInReset : assume (!rst_ni);
  end

  // Bound the gaps between valid line words when GAP_MAX is not negative
  if (GAP_MAX >= 0) begin : g_gap_max
    logic [3:0] gap_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) gap_q <= '0;
      else if (line_valid_i) gap_q <= '0;
      else if (gap_q != '1) gap_q <= gap_q + 1'b1;
    end

    `PLM_ASSUME(GapsBounded, clk_i, rst_ni, line_valid_i || 32'(gap_q) < GAP_MAX)
  end

  // Give the lanes what the alignment search guarantees
  // Its lane register is reset, so the first step sees no hit, and a lane only reports hits in
  // its own span.
  logic stepped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stepped_q <= 1'b0;
    else if (u_framer.step_q) stepped_q <= 1'b1;
  end

  `PLM_ASSUME(NoHitAtFirstStep, clk_i, rst_ni, stepped_q || u_framer.lanes == '0)

  for (genvar lane = 0; lane < PLM_RX_LANES; lane++) begin : g_lane
    localparam int unsigned Base = lane * PLM_RX_LANE_SPAN;
    localparam int unsigned Limit =
        Base + PLM_RX_LANE_SPAN < PLM_W ? Base + PLM_RX_LANE_SPAN : PLM_W;

    `PLM_ASSUME(OffsetInLane, clk_i, rst_ni, !u_framer.lanes[lane].hit || (
                32'(u_framer.lanes[lane].offset) >= Base &&
                32'(u_framer.lanes[lane].offset) < Limit))
  end

  // Reach a lock, and a loss after it
  logic was_locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) was_locked_q <= 1'b0;
    else if (locked) was_locked_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      ReachLock : cover (locked && u_framer.bad_count_q == '0);
      ReachLoss : cover (was_locked_q && !locked);
      ReachRelock : cover (was_locked_q && lock_change && locked && u_framer.step_q);
    end
  end

endmodule
