// Palmira-FEC top level

`include "plm_assert.svh"

module plm_fec_top
  import plm_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  apb_psel_i,
    input  logic                  apb_penable_i,
    input  logic                  apb_pwrite_i,
    input  logic [PLM_APB_AW-1:0] apb_paddr_i,
    input  logic [          31:0] apb_pwdata_i,
    input  logic [           3:0] apb_pstrb_i,
    input  logic [           2:0] apb_pprot_i,
    output logic                  apb_pready_o,
    output logic [          31:0] apb_prdata_o,
    output logic                  apb_pslverr_o,
    output logic                  irq_o,
    input  logic                  tx_client_tvalid_i,
    input  logic [     PLM_W-1:0] tx_client_tdata_i,
    output logic                  tx_client_tready_o,
    output logic                  tx_line_valid_o,
    output logic [     PLM_W-1:0] tx_line_data_o,
    input  logic                  rx_line_valid_i,
    input  logic [     PLM_W-1:0] rx_line_data_i,
    output logic                  rx_client_tvalid_o,
    output logic [     PLM_W-1:0] rx_client_tdata_o,
    output logic                  rx_client_tuser_o,
    output logic                  rx_client_tlast_o
);

  // Connect the register file
  logic                                                tx_reset;
  logic                                                rx_reset;
  plm_tx_req_t                                         tx_req;
  plm_code_e                                           tx_code_next;
  plm_tx_stat_t                                        tx_stat;
  plm_rx_stat_t                                        rx_stat;
  logic         [ PLM_PASSES_W-1:0]                    rx_passes;
  logic         [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] cnt_inc;

  plm_regfile u_regfile (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .apb_psel_i    (apb_psel_i),
      .apb_penable_i (apb_penable_i),
      .apb_pwrite_i  (apb_pwrite_i),
      .apb_paddr_i   (apb_paddr_i),
      .apb_pwdata_i  (apb_pwdata_i),
      .apb_pstrb_i   (apb_pstrb_i),
      .apb_pprot_i   (apb_pprot_i),
      .apb_pready_o  (apb_pready_o),
      .apb_prdata_o  (apb_prdata_o),
      .apb_pslverr_o (apb_pslverr_o),
      .irq_o         (irq_o),
      .tx_reset_o    (tx_reset),
      .rx_reset_o    (rx_reset),
      .tx_req_o      (tx_req),
      .tx_code_next_o(tx_code_next),
      .tx_stat_i     (tx_stat),
      .rx_stat_i     (rx_stat),
      .rx_passes_o   (rx_passes),
      .cnt_inc_i     (cnt_inc)
  );

  // Combine the transmit reset
  // CTRL.tx_reset comes straight from a flop, so the combined reset cannot
  // glitch and its release is synchronous to clk_i.
  logic tx_rst_n;

  plm_rst_gate u_tx_rst_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .hold_i(tx_reset),
      .rst_no(tx_rst_n)
  );

  // Frame and encode
  plm_tx_row_t tx_rows          [PLM_TX_ROW_LANES];
  logic        tx_client_tready;
  logic        tx_line_valid;

  plm_tx_framer u_tx_framer (
      .clk_i          (clk_i),
      .rst_ni         (tx_rst_n),
      .client_tvalid_i(tx_client_tvalid_i),
      .client_tdata_i (tx_client_tdata_i),
      .client_tready_o(tx_client_tready),
      .req_i          (tx_req),
      .code_init_i    (tx_code_next),
      .stat_o         (tx_stat),
      .row_o          (tx_rows)
  );

  plm_stair_encoder u_stair_encoder (
      .clk_i       (clk_i),
      .rst_ni      (tx_rst_n),
      .row_i       (tx_rows),
      .line_valid_o(tx_line_valid),
      .line_data_o (tx_line_data_o)
  );

  // Gate the transmit enables with CTRL.tx_reset
  // The gate is taken from the CTRL flop, not from the cleared framer and encoder, so the ports
  // are low at the edge after the write however long the clear takes to spread.
  assign tx_client_tready_o = tx_client_tready && !tx_reset;
  assign tx_line_valid_o = tx_line_valid && !tx_reset;

  // Combine the receive reset
  logic rx_rst_n;

  plm_rst_gate u_rx_rst_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .hold_i(rx_reset),
      .rst_no(rx_rst_n)
  );

  // Deframe and deliver
  logic rx_client_tvalid;

  plm_rx_core u_rx_core (
      .clk_i          (clk_i),
      .rst_ni         (rx_rst_n),
      .line_valid_i   (rx_line_valid_i),
      .line_data_i    (rx_line_data_i),
      .passes_i       (rx_passes),
      .client_tvalid_o(rx_client_tvalid),
      .client_tdata_o (rx_client_tdata_o),
      .client_tuser_o (rx_client_tuser_o),
      .client_tlast_o (rx_client_tlast_o),
      .stat_o         (rx_stat),
      .cnt_inc_o      (cnt_inc)
  );

  // Gate the client valid from a flop of its own
  // When rx_reset powers up high, the combined reset never falls and the
  // receive flops clear only at the first clock edge, so the gate keeps the
  // port low before that edge. The gate is not taken from the combined reset,
  // because that net reaches every receive flop and would put its whole tree
  // on the path to the port. CTRL.rx_reset gates it as well, so the port is low
  // at the edge after the write that sets the bit.
  logic rx_valid_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rx_valid_enable_q <= 1'b0;
    else rx_valid_enable_q <= !rx_reset;
  end

  assign rx_client_tvalid_o = rx_client_tvalid && rx_valid_enable_q && !rx_reset;

  // Check the transmit soft reset
  `PLM_ASSERT(TxIdleInSoftReset, clk_i, rst_ni,
              tx_reset |-> !(tx_client_tready_o || tx_line_valid_o))
  `PLM_ASSERT(
      TxStatusClearInSoftReset, clk_i, rst_ni,
      tx_reset |-> !(tx_stat.pending || tx_stat.inject_armed || tx_stat.switched) && tx_stat.code == PLM_CODE_T3 && tx_stat.next_code == PLM_CODE_T3 && tx_stat.frames_to_go == '0 && tx_stat.frame_count == '0)

  // Check the receive soft reset
  `PLM_ASSERT(RxIdleInSoftReset, clk_i, rst_ni,
              rx_reset |-> !(rx_client_tvalid_o || rx_stat.locked || rx_stat.block_start))

  // Check that the soft reset masks change no cycle
  // Simulation clears a direction at the edge that sets its CTRL bit, so whatever the masks
  // hide must already be quiet at the next edge.
  `PLM_ASSERT(
      TxMaskedSourcesQuiet, clk_i, rst_ni,
      tx_reset |-> !(tx_client_tready || tx_line_valid || tx_stat.pending_after || tx_stat.switched || tx_stat.refused))
  `PLM_ASSERT(
      RxMaskedSourcesQuiet, clk_i, rst_ni,
      rx_reset |-> !(rx_client_tvalid || rx_stat.lock_change || rx_stat.slip || rx_stat.switch_event || rx_stat.disagree_event || rx_stat.bad_block) && cnt_inc == '0)

endmodule
