// Register file and transmit commit proof harness

`include "plm_assert.svh"

module plm_regfile_props
  import plm_pkg::*;
#(
    parameter int unsigned FRAME_WORDS   = 3,
    parameter int unsigned FRAME_COUNT_W = 5,
    parameter int unsigned SWITCH_MIN    = 3,
    parameter int unsigned SWITCH_MAX    = 20
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  apb_psel_i,
    input logic                  apb_penable_i,
    input logic                  apb_pwrite_i,
    input logic [PLM_APB_AW-1:0] apb_paddr_i,
    input logic [          31:0] apb_pwdata_i,
    input logic [           3:0] apb_pstrb_i,
    input plm_rx_stat_t          rx_stat_i
);

  logic                                                apb_pready;
  logic         [             31:0]                    apb_prdata;
  logic                                                apb_pslverr;
  logic                                                irq;
  logic                                                tx_reset;
  logic                                                rx_reset;
  plm_tx_req_t                                         tx_req;
  plm_code_e                                           tx_code_next;
  plm_tx_stat_t                                        tx_stat;
  logic         [ PLM_PASSES_W-1:0]                    rx_passes;
  logic         [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] cnt_inc;

  assign cnt_inc = '0;

  plm_regfile u_regfile (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_psel_i    (apb_psel_i),
      .apb_penable_i (apb_penable_i),
      .apb_pwrite_i  (apb_pwrite_i),
      .apb_paddr_i   (apb_paddr_i),
      .apb_pwdata_i  (apb_pwdata_i),
      .apb_pstrb_i   (apb_pstrb_i),
      .apb_pprot_i   (3'b000),
      .apb_pready_o  (apb_pready),
      .apb_prdata_o  (apb_prdata),
      .apb_pslverr_o (apb_pslverr),
      .irq_o         (irq),
      .tx_reset_o    (tx_reset),
      .rx_reset_o    (rx_reset),
      .tx_req_o      (tx_req),
      .tx_code_next_o(tx_code_next),
      .tx_stat_i     (tx_stat),
      .rx_stat_i     (rx_stat_i),
      .rx_passes_o   (rx_passes),
      .cnt_inc_i     (cnt_inc)
  );

  // Connect the transmitter as the top does
  logic        tx_rst_n;
  logic        client_tready;
  plm_tx_row_t rows          [PLM_TX_ROW_LANES];

  plm_rst_gate u_tx_rst_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .hold_i(tx_reset),
      .rst_no(tx_rst_n)
  );

  plm_tx_framer #(
      .FRAME_WORDS  (FRAME_WORDS),
      .FRAME_COUNT_W(FRAME_COUNT_W),
      .SWITCH_MIN   (SWITCH_MIN),
      .SWITCH_MAX   (SWITCH_MAX)
  ) u_framer (
      .clk_i          (clk_i),
      .rst_ni         (tx_rst_n),
      .client_tvalid_i(1'b0),
      .client_tdata_i ('0),
      .client_tready_o(client_tready),
      .req_i          (tx_req),
      .code_init_i    (tx_code_next),
      .stat_o         (tx_stat),
      .row_o          (rows)
  );

  // Start in reset
  logic first_q = 1'b1;

  always @(posedge clk_i) first_q <= 1'b0;

  always @(*) begin
    if (first_q) FirstCycleInReset : assume (!rst_ni);
  end

  // Drive APB by the protocol
  logic                  past_setup_q;
  logic [PLM_APB_AW-1:0] past_paddr_q;
  logic                  past_pwrite_q;
  logic [          31:0] past_pwdata_q;
  logic [           3:0] past_pstrb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_setup_q <= 1'b0;
    end else begin
      past_setup_q <= apb_psel_i && !apb_penable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    past_paddr_q  <= apb_paddr_i;
    past_pwrite_q <= apb_pwrite_i;
    past_pwdata_q <= apb_pwdata_i;
    past_pstrb_q  <= apb_pstrb_i;
  end

  `PLM_ASSUME(EnableNeedsSelect, clk_i, rst_ni, !apb_penable_i || apb_psel_i)
  `PLM_ASSUME(AccessAfterSetup, clk_i, rst_ni, !(apb_psel_i && apb_penable_i) || past_setup_q)
  `PLM_ASSUME(SetupLeadsToAccess, clk_i, rst_ni, !past_setup_q || (apb_psel_i && apb_penable_i))
  `PLM_ASSUME(StableInAccess, clk_i, rst_ni, !(apb_psel_i && apb_penable_i) || (
              apb_paddr_i == past_paddr_q && apb_pwrite_i == past_pwrite_q &&
              apb_pwdata_i == past_pwdata_q && apb_pstrb_i == past_pstrb_q))

  // Refuse only a forwarded transmit request
  `PLM_PROVE(RefusedOnRequest, clk_i, rst_ni, !tx_stat.refused || tx_req.switch_at_wr ||
             tx_req.inject_wr)

  // Read back the target the transmitter holds
  `PLM_PROVE(SwitchReadBack, clk_i, rst_ni, !tx_stat.pending || (
             u_regfile.switch_at_q[FRAME_COUNT_W-1:0] == tx_stat.switch_at[FRAME_COUNT_W-1:0]))
  `PLM_PROVE(NextCodeReadBack, clk_i, rst_ni, tx_stat.pending || tx_reset ||
             tx_stat.next_code == tx_stat.code)

  // Reach refusals of each kind and a switch
  logic access_write;

  assign access_write = apb_psel_i && apb_penable_i && apb_pwrite_i && !apb_pslverr;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      ReachRefusedCodeNext : cover (access_write && apb_paddr_i == PLM_REG_TX_CODE_NEXT &&
                                    tx_stat.pending && u_regfile.tx_refused);
      ReachRefusedSwitchAt : cover (access_write && apb_paddr_i == PLM_REG_TX_SWITCH_AT &&
                                    tx_stat.pending && u_regfile.tx_refused);
      ReachRefusedInject : cover (access_write && apb_paddr_i == PLM_REG_TX_INJECT &&
                                  !tx_reset && u_regfile.tx_refused);
      ReachSwitch : cover (tx_stat.switched && !tx_reset);
    end
  end

endmodule
