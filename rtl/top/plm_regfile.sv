// APB register file

`include "plm_assert.svh"

module plm_regfile
  import plm_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                apb_psel_i,
    input  logic                                                apb_penable_i,
    input  logic                                                apb_pwrite_i,
    input  logic         [   PLM_APB_AW-1:0]                    apb_paddr_i,
    input  logic         [             31:0]                    apb_pwdata_i,
    input  logic         [              3:0]                    apb_pstrb_i,
    input  logic         [              2:0]                    apb_pprot_i,
    output logic                                                apb_pready_o,
    output logic         [             31:0]                    apb_prdata_o,
    output logic                                                apb_pslverr_o,
    output logic                                                irq_o,
    output logic                                                tx_reset_o,
    output logic                                                rx_reset_o,
    output plm_tx_req_t                                         tx_req_o,
    output plm_code_e                                           tx_code_next_o,
    input  plm_tx_stat_t                                        tx_stat_i,
    input  plm_rx_stat_t                                        rx_stat_i,
    output logic         [ PLM_PASSES_W-1:0]                    rx_passes_o,
    input  logic         [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] cnt_inc_i
);

  localparam int unsigned DataW = 32;
  localparam int unsigned CntW = 32;
  localparam int unsigned PassesW = PLM_PASSES_W;
  localparam logic [CntW-1:0] CntMax = '1;
  localparam logic [PassesW-1:0] PassesMax = PassesW'(PLM_WIN_PAIRS);
  localparam logic [PLM_ROW_W-1:0] LastIndex = PLM_ROW_W'(PLM_N - 1);

  // Register layouts
  typedef struct packed {
    logic [DataW-3:0] reserved;
    logic             rx_reset;
    logic             tx_reset;
  } ctrl_reg_t;

  typedef struct packed {
    logic [DataW-3:0] reserved;
    logic             clear;
    logic             snapshot;
  } cnt_ctrl_reg_t;

  typedef struct packed {
    logic [15:0] frame_count;
    logic        reserved;
    logic [10:0] frames_to_go;
    plm_code_e   next_code;
    plm_code_e   code;
    logic        refused;
    logic        pending;
  } tx_status_reg_t;

  typedef struct packed {
    logic                 arm;
    logic [12:0]          reserved;
    logic [PLM_ROW_W-1:0] col;
    logic [PLM_ROW_W-1:0] row;
  } tx_inject_reg_t;

  typedef struct packed {
    logic [15:0]        frame_count;
    logic [8:0]         reserved;
    logic [PassesW-1:0] passes;
    logic               code_disagree;
    logic               switch_seen;
    plm_code_e          code;
    logic               locked;
  } rx_status_reg_t;

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelCtrl,
    SelIrqStatus,
    SelIrqEnable,
    SelTxCodeNext,
    SelTxSwitchAt,
    SelTxStatus,
    SelTxInject,
    SelRxPasses,
    SelRxStatus,
    SelCntCtrl,
    SelCntCorrOnes,
    SelCntCorrZeros,
    SelCntFailedCw,
    SelCntBadBlocks,
    SelCntSlips,
    SelCntSkipped,
    SelCntLatePasses
  } reg_sel_e;

  function automatic reg_sel_e decode_address(logic [PLM_APB_AW-1:0] word_address);
    unique case (word_address)
      PLM_REG_ID: return SelId;
      PLM_REG_CTRL: return SelCtrl;
      PLM_REG_IRQ_STATUS: return SelIrqStatus;
      PLM_REG_IRQ_ENABLE: return SelIrqEnable;
      PLM_REG_TX_CODE_NEXT: return SelTxCodeNext;
      PLM_REG_TX_SWITCH_AT: return SelTxSwitchAt;
      PLM_REG_TX_STATUS: return SelTxStatus;
      PLM_REG_TX_INJECT: return SelTxInject;
      PLM_REG_RX_PASSES: return SelRxPasses;
      PLM_REG_RX_STATUS: return SelRxStatus;
      PLM_REG_CNT_CTRL: return SelCntCtrl;
      PLM_REG_CNT_CORR_ONES: return SelCntCorrOnes;
      PLM_REG_CNT_CORR_ZEROS: return SelCntCorrZeros;
      PLM_REG_CNT_FAILED_CW: return SelCntFailedCw;
      PLM_REG_CNT_BAD_BLOCKS: return SelCntBadBlocks;
      PLM_REG_CNT_SLIPS: return SelCntSlips;
      PLM_REG_CNT_SKIPPED: return SelCntSkipped;
      PLM_REG_CNT_LATE_PASSES: return SelCntLatePasses;
      default: return SelNone;
    endcase
  endfunction

  function automatic logic is_read_only(reg_sel_e sel);
    return sel inside {SelId, SelTxStatus, SelRxStatus, SelCntCorrOnes, SelCntCorrZeros,
                       SelCntFailedCw, SelCntBadBlocks, SelCntSlips, SelCntSkipped,
                       SelCntLatePasses};
  endfunction

  // Track APB phases
  logic pready_q;
  logic setup;
  logic access;
  logic read_access;

  assign setup = apb_psel_i && !apb_penable_i;
  assign access = apb_psel_i && apb_penable_i && pready_q;
  assign read_access = access && !apb_pwrite_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  // Decode in the setup phase
  // APB holds address, data and strobes stable into the access phase, so the
  // select and the error response are registered here to keep the decode off
  // the access-cycle paths.
  reg_sel_e sel_d;
  reg_sel_e sel_q;
  logic     error_d;
  logic     error_q;

  always_comb begin
    sel_d   = decode_address({apb_paddr_i[PLM_APB_AW-1:2], 2'b00});
    error_d = sel_d == SelNone;
    if (apb_pwrite_i) begin
      if (is_read_only(sel_d) || apb_pstrb_i != '1) begin
        error_d = 1'b1;
      end
      if (sel_d == SelRxPasses && apb_pwdata_i[PassesW-1:0] > PassesMax) begin
        error_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q   <= SelNone;
      error_q <= 1'b0;
    end else if (setup) begin
      sel_q   <= sel_d;
      error_q <= error_d;
    end
  end

  // Qualify register writes
  logic write_ok;
  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_code_next;
  logic write_switch_at;
  logic write_inject;
  logic write_passes;
  logic write_cnt_ctrl;

  assign write_ok = access && apb_pwrite_i && !error_q;
  assign write_ctrl = write_ok && sel_q == SelCtrl;
  assign write_irq_status = write_ok && sel_q == SelIrqStatus;
  assign write_irq_enable = write_ok && sel_q == SelIrqEnable;
  assign write_code_next = write_ok && sel_q == SelTxCodeNext;
  assign write_switch_at = write_ok && sel_q == SelTxSwitchAt;
  assign write_inject = write_ok && sel_q == SelTxInject;
  assign write_passes = write_ok && sel_q == SelRxPasses;
  assign write_cnt_ctrl = write_ok && sel_q == SelCntCtrl;

  ctrl_reg_t      wdata_ctrl;
  cnt_ctrl_reg_t  wdata_cnt_ctrl;
  tx_inject_reg_t wdata_inject;

  assign wdata_ctrl = ctrl_reg_t'(apb_pwdata_i);
  assign wdata_cnt_ctrl = cnt_ctrl_reg_t'(apb_pwdata_i);
  assign wdata_inject = tx_inject_reg_t'(apb_pwdata_i);

  // Hold soft resets
  logic tx_reset_q;
  logic rx_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_reset_q <= 1'b0;
      rx_reset_q <= 1'b0;
    end else if (write_ctrl) begin
      tx_reset_q <= wdata_ctrl.tx_reset;
      rx_reset_q <= wdata_ctrl.rx_reset;
    end
  end

  assign tx_reset_o = tx_reset_q;
  assign rx_reset_o = rx_reset_q;

  // Mask the inputs of a direction held in soft reset
  // The masks are taken from the CTRL flops, so from the edge after the write that sets a bit,
  // no register here depends on how fast the clear spreads through that direction's reset
  // tree. The masked values are those of the cleared direction.
  plm_tx_stat_t                                        tx_stat;
  plm_rx_stat_t                                        rx_stat;
  logic         [PLM_CNT_COUNT-1:0][PLM_CNT_INC_W-1:0] cnt_inc;

  assign tx_stat = tx_reset_q ? '0 : tx_stat_i;
  assign rx_stat = rx_reset_q ? '0 : rx_stat_i;
  assign cnt_inc = rx_reset_q ? '0 : cnt_inc_i;

  // Forward transmit requests
  // TX_CODE_NEXT is judged against the pending flag as it stands after this
  // cycle, so a write in the commit cycle of the switch frame is accepted.
  plm_code_e                 code_next_q;
  logic                      code_next_accept;
  logic                      tx_refused_here;
  logic      [PLM_ROW_W-1:0] inject_row_q;
  logic      [PLM_ROW_W-1:0] inject_col_q;
  logic                      inject_in_range;

  assign code_next_accept = write_code_next && !tx_stat.pending_after;
  assign tx_refused_here = (write_code_next && tx_stat.pending_after)
                         || ((write_switch_at || write_inject) && tx_reset_q);

  always_comb begin
    tx_req_o = '0;
    tx_req_o.code_next_wr = code_next_accept;
    tx_req_o.switch_at_wr = write_switch_at && !tx_reset_q;
    tx_req_o.inject_wr = write_inject && !tx_reset_q;
    tx_req_o.code_next = code_next_q;
    tx_req_o.wdata = apb_pwdata_i;
  end

  assign tx_code_next_o = code_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_next_q <= PLM_CODE_T3;
    end else if (code_next_accept) begin
      code_next_q <= plm_code_e'(apb_pwdata_i[0]);
    end
  end

  // Keep the read-back of row and column for injections the framer accepts
  // An out-of-range row or column is refused by the framer, and a refused
  // write must not change the register, so the range is checked here as well.
  assign inject_in_range = wdata_inject.row <= LastIndex && wdata_inject.col <= LastIndex;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_row_q <= '0;
      inject_col_q <= '0;
    end else if (tx_req_o.inject_wr && inject_in_range) begin
      inject_row_q <= wdata_inject.row;
      inject_col_q <= wdata_inject.col;
    end
  end

  // Keep the read-back of accepted switch targets
  // The framer's own copy is cleared by the transmit soft reset, which must
  // not change a register, so the accepted target is held here. The framer
  // judges the request in the same cycle and flags a refusal combinationally.
  logic [15:0] switch_at_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      switch_at_q <= '0;
    end else if (tx_req_o.switch_at_wr && !tx_stat.refused) begin
      switch_at_q <= apb_pwdata_i[15:0];
    end
  end

  // Store the pass count
  logic [PassesW-1:0] passes_q;
  logic [PassesW-1:0] passes_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_q <= PassesW'(PLM_RX_PASSES_RESET);
    end else if (write_passes) begin
      passes_q <= apb_pwdata_i[PassesW-1:0];
    end
  end

  // Commit at the receive block boundary
  // The value in effect is receive state, so it clears with the receive
  // direction and stays 0 until the first boundary after a reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passes_active_q <= '0;
    end else if (rx_reset_q) begin
      passes_active_q <= '0;
    end else if (rx_stat.block_start) begin
      passes_active_q <= passes_q;
    end
  end

  assign rx_passes_o = passes_active_q;

  // Count receive events
  logic [PLM_CNT_COUNT-1:0][CntW-1:0] live_q;
  logic [PLM_CNT_COUNT-1:0][CntW-1:0] live_d;
  logic [PLM_CNT_COUNT-1:0][CntW-1:0] snap_q;
  logic [PLM_CNT_COUNT-1:0]           cnt_reached_max;
  logic                               cnt_snapshot;
  logic                               cnt_clear;

  assign cnt_snapshot = write_cnt_ctrl && wdata_cnt_ctrl.snapshot;
  assign cnt_clear = write_cnt_ctrl && wdata_cnt_ctrl.clear;

  // Split each counter at the increment width
  // An increment carries at most one into the upper part, so the counter
  // reaches the maximum only when the upper part is all ones. This keeps the
  // saturation test off the carry chain of the full add.
  always_comb begin
    for (int cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin
      logic [       PLM_CNT_INC_W:0] low_sum;
      logic [CntW-PLM_CNT_INC_W-1:0] upper;
      logic                          upper_full;
      low_sum = {1'b0, live_q[cnt][PLM_CNT_INC_W-1:0]} + {1'b0, cnt_inc[cnt]};
      upper = live_q[cnt][CntW-1:PLM_CNT_INC_W];
      upper_full = &upper;
      if (upper_full && low_sum[PLM_CNT_INC_W]) begin
        live_d[cnt] = CntMax;
      end else begin
        live_d[cnt] = {
          upper + (CntW - PLM_CNT_INC_W)'(low_sum[PLM_CNT_INC_W]), low_sum[PLM_CNT_INC_W-1:0]
        };
      end
      cnt_reached_max[cnt] = upper_full && (low_sum[PLM_CNT_INC_W] || &low_sum[PLM_CNT_INC_W-1:0])
                             && live_q[cnt] != CntMax && !cnt_clear;
      if (cnt_clear) begin
        live_d[cnt] = CntW'(cnt_inc[cnt]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else begin
      live_q <= live_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q <= '0;
    end else if (cnt_snapshot) begin
      snap_q <= live_q;
    end
  end

  // Collect interrupt sources
  logic [PLM_IRQ_COUNT-1:0] irq_set;
  logic [PLM_IRQ_COUNT-1:0] irq_clear;
  logic [PLM_IRQ_COUNT-1:0] irq_status_q;
  logic [PLM_IRQ_COUNT-1:0] irq_enable_q;
  logic                     irq_q;

  always_comb begin
    irq_set = '0;
    irq_set[PLM_IRQ_TX_REFUSED] = tx_refused_here || tx_stat.refused;
    irq_set[PLM_IRQ_TX_SWITCHED] = tx_stat.switched;
    irq_set[PLM_IRQ_RX_LOCK_CHANGE] = rx_stat.lock_change;
    irq_set[PLM_IRQ_RX_SLIP] = rx_stat.slip;
    irq_set[PLM_IRQ_RX_SWITCH_SEEN] = rx_stat.switch_event;
    irq_set[PLM_IRQ_RX_CODE_DISAGREE] = rx_stat.disagree_event;
    irq_set[PLM_IRQ_RX_BAD_BLOCK] = rx_stat.bad_block;
    irq_set[PLM_IRQ_CNT_SATURATED] = |cnt_reached_max;
  end

  assign irq_clear = write_irq_status ? apb_pwdata_i[PLM_IRQ_COUNT-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (write_irq_enable) begin
      irq_enable_q <= apb_pwdata_i[PLM_IRQ_COUNT-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Assemble status words
  tx_status_reg_t tx_status;
  tx_inject_reg_t tx_inject;
  rx_status_reg_t rx_status;

  always_comb begin
    tx_status = '0;
    tx_status.pending = tx_stat.pending;
    tx_status.refused = irq_status_q[PLM_IRQ_TX_REFUSED];
    tx_status.code = tx_stat.code;
    tx_status.next_code = tx_stat.next_code;
    tx_status.frames_to_go = tx_stat.frames_to_go;
    tx_status.frame_count = tx_stat.frame_count;

    tx_inject = '0;
    tx_inject.arm = tx_stat.inject_armed;
    tx_inject.row = inject_row_q;
    tx_inject.col = inject_col_q;

    // Show the reset value while the receive direction is held in reset
    rx_status = '0;
    if (!rx_reset_q) begin
      rx_status.locked = rx_stat.locked;
      rx_status.code = rx_stat.code;
      rx_status.switch_seen = rx_stat.switch_seen;
      rx_status.code_disagree = irq_status_q[PLM_IRQ_RX_CODE_DISAGREE];
      rx_status.passes = passes_active_q;
      rx_status.frame_count = rx_stat.frame_count;
    end
  end

  // Select read data
  logic [DataW-1:0] read_data;

  always_comb begin
    read_data = '0;
    unique case (sel_q)
      SelId: read_data = PLM_ID_VALUE;
      SelCtrl: read_data = DataW'({rx_reset_q, tx_reset_q});
      SelIrqStatus: read_data = DataW'(irq_status_q);
      SelIrqEnable: read_data = DataW'(irq_enable_q);
      SelTxCodeNext: read_data = DataW'(code_next_q);
      SelTxSwitchAt: read_data = DataW'(switch_at_q);
      SelTxStatus: read_data = tx_status;
      SelTxInject: read_data = tx_inject;
      SelRxPasses: read_data = DataW'(passes_q);
      SelRxStatus: read_data = rx_status;
      SelCntCorrOnes: read_data = snap_q[PLM_CNT_CORR_ONES];
      SelCntCorrZeros: read_data = snap_q[PLM_CNT_CORR_ZEROS];
      SelCntFailedCw: read_data = snap_q[PLM_CNT_FAILED_CW];
      SelCntBadBlocks: read_data = snap_q[PLM_CNT_BAD_BLOCKS];
      SelCntSlips: read_data = snap_q[PLM_CNT_SLIPS];
      SelCntSkipped: read_data = snap_q[PLM_CNT_SKIPPED];
      SelCntLatePasses: read_data = snap_q[PLM_CNT_LATE_PASSES];
      default: read_data = '0;
    endcase
  end

  assign apb_pready_o  = pready_q;
  assign apb_prdata_o  = read_access ? read_data : '0;
  assign apb_pslverr_o = access && error_q;

  // Mark unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{apb_pprot_i, apb_paddr_i[1:0], tx_stat.commit, tx_stat.switch_at, rx_stat.code_disagree,
                           wdata_ctrl.reserved, wdata_cnt_ctrl.reserved, wdata_inject.arm,
                           wdata_inject.reserved};

  // Cover refusals, interrupts and counters
  `PLM_COVER(tx_code_next_refused_pending, clk_i, rst_ni, write_code_next && tx_stat.pending_after)
  `PLM_COVER(tx_code_next_in_reset, clk_i, rst_ni, code_next_accept && tx_reset_q)
  `PLM_COVER(tx_write_refused_in_reset, clk_i, rst_ni, (write_switch_at || write_inject) && tx_reset_q)
  `PLM_COVER(irq_tx_refused_set, clk_i, rst_ni, irq_set[PLM_IRQ_TX_REFUSED] && irq_enable_q[PLM_IRQ_TX_REFUSED])
  `PLM_COVER(irq_tx_refused_masked, clk_i, rst_ni, irq_set[PLM_IRQ_TX_REFUSED] && !irq_enable_q[PLM_IRQ_TX_REFUSED])
  `PLM_COVER(irq_tx_refused_cleared, clk_i, rst_ni,
             irq_clear[PLM_IRQ_TX_REFUSED] && irq_status_q[PLM_IRQ_TX_REFUSED] && !irq_set[PLM_IRQ_TX_REFUSED])
  `PLM_COVER(irq_tx_switched_set, clk_i, rst_ni, irq_set[PLM_IRQ_TX_SWITCHED] && irq_enable_q[PLM_IRQ_TX_SWITCHED])
  `PLM_COVER(irq_tx_switched_masked, clk_i, rst_ni, irq_set[PLM_IRQ_TX_SWITCHED] && !irq_enable_q[PLM_IRQ_TX_SWITCHED])
  `PLM_COVER(irq_tx_switched_cleared, clk_i, rst_ni,
             irq_clear[PLM_IRQ_TX_SWITCHED] && irq_status_q[PLM_IRQ_TX_SWITCHED] && !irq_set[PLM_IRQ_TX_SWITCHED])
  `PLM_COVER(irq_rx_lock_change_set, clk_i, rst_ni, irq_set[PLM_IRQ_RX_LOCK_CHANGE] && irq_enable_q[PLM_IRQ_RX_LOCK_CHANGE])
  `PLM_COVER(irq_rx_lock_change_masked, clk_i, rst_ni, irq_set[PLM_IRQ_RX_LOCK_CHANGE] && !irq_enable_q[PLM_IRQ_RX_LOCK_CHANGE])
  `PLM_COVER(irq_rx_lock_change_cleared, clk_i, rst_ni,
             irq_clear[PLM_IRQ_RX_LOCK_CHANGE] && irq_status_q[PLM_IRQ_RX_LOCK_CHANGE] && !irq_set[PLM_IRQ_RX_LOCK_CHANGE])
  `PLM_COVER(irq_rx_slip_set, clk_i, rst_ni, irq_set[PLM_IRQ_RX_SLIP] && irq_enable_q[PLM_IRQ_RX_SLIP])
  `PLM_COVER(irq_rx_slip_masked, clk_i, rst_ni, irq_set[PLM_IRQ_RX_SLIP] && !irq_enable_q[PLM_IRQ_RX_SLIP])
  `PLM_COVER(irq_rx_slip_cleared, clk_i, rst_ni,
             irq_clear[PLM_IRQ_RX_SLIP] && irq_status_q[PLM_IRQ_RX_SLIP] && !irq_set[PLM_IRQ_RX_SLIP])
  `PLM_COVER(irq_rx_switch_seen_set, clk_i, rst_ni, irq_set[PLM_IRQ_RX_SWITCH_SEEN] && irq_enable_q[PLM_IRQ_RX_SWITCH_SEEN])
  `PLM_COVER(irq_rx_switch_seen_masked, clk_i, rst_ni, irq_set[PLM_IRQ_RX_SWITCH_SEEN] && !irq_enable_q[PLM_IRQ_RX_SWITCH_SEEN])
  `PLM_COVER(irq_rx_switch_seen_cleared, clk_i, rst_ni,
             irq_clear[PLM_IRQ_RX_SWITCH_SEEN] && irq_status_q[PLM_IRQ_RX_SWITCH_SEEN] && !irq_set[PLM_IRQ_RX_SWITCH_SEEN])
  `PLM_COVER(irq_rx_code_disagree_set, clk_i, rst_ni, irq_set[PLM_IRQ_RX_CODE_DISAGREE] && irq_enable_q[PLM_IRQ_RX_CODE_DISAGREE])
  `PLM_COVER(irq_rx_code_disagree_masked, clk_i, rst_ni, irq_set[PLM_IRQ_RX_CODE_DISAGREE] && !irq_enable_q[PLM_IRQ_RX_CODE_DISAGREE])
  `PLM_COVER(irq_rx_code_disagree_cleared, clk_i, rst_ni,
             irq_clear[PLM_IRQ_RX_CODE_DISAGREE] && irq_status_q[PLM_IRQ_RX_CODE_DISAGREE] && !irq_set[PLM_IRQ_RX_CODE_DISAGREE])
  `PLM_COVER(irq_rx_bad_block_set, clk_i, rst_ni, irq_set[PLM_IRQ_RX_BAD_BLOCK] && irq_enable_q[PLM_IRQ_RX_BAD_BLOCK])
  `PLM_COVER(irq_rx_bad_block_masked, clk_i, rst_ni, irq_set[PLM_IRQ_RX_BAD_BLOCK] && !irq_enable_q[PLM_IRQ_RX_BAD_BLOCK])
  `PLM_COVER(irq_rx_bad_block_cleared, clk_i, rst_ni,
             irq_clear[PLM_IRQ_RX_BAD_BLOCK] && irq_status_q[PLM_IRQ_RX_BAD_BLOCK] && !irq_set[PLM_IRQ_RX_BAD_BLOCK])
  `PLM_COVER(irq_cnt_saturated_set, clk_i, rst_ni, irq_set[PLM_IRQ_CNT_SATURATED] && irq_enable_q[PLM_IRQ_CNT_SATURATED])
  `PLM_COVER(irq_cnt_saturated_masked, clk_i, rst_ni, irq_set[PLM_IRQ_CNT_SATURATED] && !irq_enable_q[PLM_IRQ_CNT_SATURATED])
  `PLM_COVER(irq_cnt_saturated_cleared, clk_i, rst_ni,
             irq_clear[PLM_IRQ_CNT_SATURATED] && irq_status_q[PLM_IRQ_CNT_SATURATED] && !irq_set[PLM_IRQ_CNT_SATURATED])
  `PLM_COVER(cnt_snapshot_taken, clk_i, rst_ni, cnt_snapshot && !cnt_clear)
  `PLM_COVER(cnt_clear_taken, clk_i, rst_ni, cnt_clear && !cnt_snapshot)
  `PLM_COVER(cnt_snapshot_and_clear, clk_i, rst_ni, cnt_snapshot && cnt_clear)
  `PLM_COVER(cnt_snapshot_on_increment, clk_i, rst_ni, cnt_snapshot && cnt_inc != '0)
  `PLM_COVER(cnt_clear_on_increment, clk_i, rst_ni, cnt_clear && cnt_inc != '0)
  `PLM_COVER(cnt_saturation, clk_i, rst_ni, cnt_reached_max != '0)

  // Check APB protocol
  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_ASSERT(ApbEnableNeedsSelect, clk_i, rst_ni, apb_penable_i |-> apb_psel_i)
  // A reset in an access phase stretches it by a wait state, because pready_q is low at the
  // first edge after the reset, so the access phase may repeat there and at the edge after.
  `PLM_ASSERT(ApbAccessFollowsSetup, clk_i, rst_ni,
              (apb_psel_i && apb_penable_i) |-> $past(apb_psel_i && !apb_penable_i)
              || (!`PLM_RESET_HELD(reset_age_q, 2) && $past(apb_psel_i && apb_penable_i)))
  `PLM_ASSERT(ApbSetupLeadsToAccess, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1) && $past(setup)
                                                    |-> apb_psel_i && apb_penable_i)
  `PLM_ASSERT(ApbStableInAccess, clk_i, rst_ni, (apb_psel_i && apb_penable_i) |-> ($stable
                                                (apb_paddr_i) && $stable(apb_pwrite_i) && $stable
                                                (apb_pwdata_i) && $stable(apb_pstrb_i)))
  `PLM_ASSERT(ReadyAfterReset, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1) |-> apb_pready_o)
  `PLM_ASSERT(ErrorOnlyInAccess, clk_i, rst_ni, apb_pslverr_o |-> (apb_psel_i && apb_penable_i))
  `PLM_ASSERT(ReadDataOnlyInRead, clk_i, rst_ni, !read_access |-> apb_prdata_o == '0)

  // Check transmit requests
  `PLM_ASSERT(TxRequestOneHot, clk_i, rst_ni,
              $onehot0({tx_req_o.code_next_wr, tx_req_o.switch_at_wr, tx_req_o.inject_wr}))
  `PLM_ASSERT(
      TxRequestInWrite, clk_i, rst_ni,
      (tx_req_o.code_next_wr || tx_req_o.switch_at_wr || tx_req_o.inject_wr) |-> (access && apb_pwrite_i && !apb_pslverr_o))
  `PLM_ASSERT(
      TxRefusedNotForwarded, clk_i, rst_ni,
      tx_refused_here |-> !(tx_req_o.code_next_wr || tx_req_o.switch_at_wr || tx_req_o.inject_wr))
  `PLM_ASSERT(TxRequestsHeldInReset, clk_i, rst_ni,
              tx_reset_q |-> !(tx_req_o.switch_at_wr || tx_req_o.inject_wr))

  // Check register invariants
  `PLM_ASSERT(PassesLegal, clk_i, rst_ni, passes_q <= PassesMax && passes_active_q <= PassesMax)
  `PLM_ASSERT(IrqStatusSticky, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1) && $past
                                              (!write_irq_status) |-> (irq_status_q & $past
                                              (irq_status_q)) == $past(irq_status_q))
  `PLM_ASSERT(IrqFollowsStatus, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1)
                                               |-> irq_o == $past(|(irq_status_q & irq_enable_q)))

`ifndef SYNTHESIS
  // Change nothing but the refused flag on a refused transmit write
  logic                      tx_refused;
  logic                      past_refused_q;
  logic                      past_block_start_q;
  logic                      past_rx_reset_q;
  plm_code_e                 past_code_next_q;
  logic      [         15:0] past_switch_at_q;
  logic      [PLM_ROW_W-1:0] past_inject_row_q;
  logic      [PLM_ROW_W-1:0] past_inject_col_q;
  logic                      past_tx_reset_q;
  logic      [  PassesW-1:0] past_passes_q;
  logic      [  PassesW-1:0] past_passes_active_q;
  logic                      past_irq_pending_q;

  assign tx_refused = tx_refused_here || tx_stat.refused;

  always_ff @(posedge clk_i) begin
    past_refused_q       <= tx_refused;
    past_block_start_q   <= rx_stat.block_start;
    past_rx_reset_q      <= rx_reset_q;
    past_code_next_q     <= code_next_q;
    past_switch_at_q     <= switch_at_q;
    past_inject_row_q    <= inject_row_q;
    past_inject_col_q    <= inject_col_q;
    past_tx_reset_q      <= tx_reset_q;
    past_passes_q        <= passes_q;
    past_passes_active_q <= passes_active_q;
    past_irq_pending_q   <= |(irq_status_q & irq_enable_q);
  end

  `PLM_PROVE(
      RefusedChangesNothing, clk_i, rst_ni, !`PLM_RESET_HELD(reset_age_q, 1)
      || !past_refused_q || (code_next_q == past_code_next_q && switch_at_q == past_switch_at_q && inject_row_q == past_inject_row_q && inject_col_q == past_inject_col_q && tx_reset_q == past_tx_reset_q && passes_q == past_passes_q))
  `PLM_PROVE(RefusedSetsFlag, clk_i, rst_ni, !`PLM_RESET_HELD(reset_age_q, 1)
             || !past_refused_q || irq_status_q[PLM_IRQ_TX_REFUSED])
  `PLM_PROVE(RefusedWithoutError, clk_i, rst_ni, !tx_refused || !apb_pslverr_o)
  `PLM_PROVE(IrqOneEdgeBehind, clk_i, rst_ni, !`PLM_RESET_HELD(reset_age_q, 1)
             || irq_o == past_irq_pending_q)

  // Commit the pass count only at a receive block boundary
  `PLM_PROVE(PassesAtBlockStart, clk_i, rst_ni, !`PLM_RESET_HELD(reset_age_q, 1)
             || past_block_start_q || past_rx_reset_q || passes_active_q == past_passes_active_q)
`endif

  // Check the soft reset masks
  `PLM_ASSERT(
      TxStatusMaskedInSoftReset, clk_i, rst_ni,
      tx_reset_q |-> tx_status == tx_status_reg_t'(DataW'(tx_status.refused) << 1) && !tx_inject.arm)
  `PLM_ASSERT(
      TxEventsMaskedInSoftReset, clk_i, rst_ni,
      tx_reset_q |-> !irq_set[PLM_IRQ_TX_SWITCHED] && irq_set[PLM_IRQ_TX_REFUSED] == tx_refused_here)
  `PLM_ASSERT(TxCodeNextInSoftReset, clk_i, rst_ni,
              (tx_reset_q && write_code_next) |-> code_next_accept)
  `PLM_ASSERT(RxStatusMaskedInSoftReset, clk_i, rst_ni, rx_reset_q |-> rx_status == '0)
  `PLM_ASSERT(
      RxEventsMaskedInSoftReset, clk_i, rst_ni,
      rx_reset_q |-> !(irq_set[PLM_IRQ_RX_LOCK_CHANGE] || irq_set[PLM_IRQ_RX_SLIP] || irq_set[PLM_IRQ_RX_SWITCH_SEEN] || irq_set[PLM_IRQ_RX_CODE_DISAGREE] || irq_set[PLM_IRQ_RX_BAD_BLOCK]))
  `PLM_ASSERT(RxCountersHeldInSoftReset, clk_i, rst_ni,
              (rx_reset_q && !cnt_clear)
              |=> !`PLM_RESET_HELD(reset_age_q, 1) || live_q == $past(live_q))
  `PLM_ASSERT(RxCountersClearInSoftReset, clk_i, rst_ni, (rx_reset_q && cnt_clear) |=> live_q == '0)

  // Check counters
  for (genvar cnt = 0; cnt < PLM_CNT_COUNT; cnt++) begin : g_counter_check
    `PLM_ASSERT(CounterHoldsMax, clk_i, rst_ni,
                `PLM_RESET_HELD(reset_age_q, 1)
                && $past(
                    live_q[cnt] == CntMax && !cnt_clear
                ) |-> live_q[cnt] == CntMax)
    `PLM_ASSERT(
        CounterNeverFalls, clk_i, rst_ni,
        `PLM_RESET_HELD(reset_age_q, 1) && $past(!cnt_clear) |-> live_q[cnt] >= $past(live_q[cnt]))
  end

endmodule
