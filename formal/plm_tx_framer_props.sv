// Transmit switch proof harness

`include "plm_assert.svh"

module plm_tx_framer_props
  import plm_pkg::*;
#(
    parameter int unsigned FRAME_WORDS   = 3,
    parameter int unsigned FRAME_COUNT_W = 5,
    parameter int unsigned SWITCH_MIN    = 3,
    parameter int unsigned SWITCH_MAX    = 20
) (
    input logic        clk_i,
    input logic        rst_ni,
    input plm_tx_req_t req_i,
    input plm_code_e   code_init_i
);

  plm_tx_stat_t stat;
  logic         client_tready;
  plm_tx_row_t  rows           [PLM_TX_ROW_LANES];

  plm_tx_framer #(
      .FRAME_WORDS  (FRAME_WORDS),
      .FRAME_COUNT_W(FRAME_COUNT_W),
      .SWITCH_MIN   (SWITCH_MIN),
      .SWITCH_MAX   (SWITCH_MAX)
  ) u_framer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .client_tvalid_i(1'b0),
      .client_tdata_i ('0),
      .client_tready_o(client_tready),
      .req_i          (req_i),
      .code_init_i    (code_init_i),
      .stat_o         (stat),
      .row_o          (rows)
  );

  // Start in reset
  logic first_q = 1'b1;

  always @(posedge clk_i) first_q <= 1'b0;

  always @(*) begin
    if (first_q) FirstCycleInReset : assume (!rst_ni);
  end

  // Send at most one request a cycle, as the register file does
  `PLM_ASSUME(OneRequest, clk_i, rst_ni, 2'(req_i.code_next_wr) + 2'(req_i.switch_at_wr) +
                                         2'(req_i.inject_wr) <= 2'd1)

  // Reach a switch that crosses the count wrap
  logic wrapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wrapped_q <= 1'b0;
    else if (stat.pending && stat.switch_at < stat.frame_count) wrapped_q <= 1'b1;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      ReachSwitchAcrossWrap : cover (wrapped_q && stat.switched);
      ReachRefusedSwitch : cover (stat.refused && req_i.switch_at_wr && stat.pending);
    end
  end

endmodule
