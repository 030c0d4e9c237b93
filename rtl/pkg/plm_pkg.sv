// Palmira-FEC shared definitions

package plm_pkg;

  // Block geometry
  localparam int unsigned PLM_N = 480;
  localparam int unsigned PLM_M = 10;
  localparam int unsigned PLM_W = 512;
  localparam int unsigned PLM_CW_LEN = 2 * PLM_N;
  localparam int unsigned PLM_WORDS = PLM_N * PLM_N / PLM_W;
  localparam int unsigned PLM_ROW_W = $clog2(PLM_N);
  localparam int unsigned PLM_WORD_IDX_W = $clog2(PLM_WORDS);

  // Line cadence: 16 rows complete in every 15 line words
  localparam int unsigned PLM_CADENCE_WORDS = 15;
  localparam int unsigned PLM_CADENCE_ROWS = 16;

  // Decoder organisation
  localparam int unsigned PLM_NDEC = 8;
  localparam int unsigned PLM_WIN_PAIRS = 5;
  localparam int unsigned PLM_BLOCK_SLOTS = 8;
  localparam int unsigned PLM_PAIR_SLOTS = 8;
  localparam int unsigned PLM_GROUP_CYCLES = PLM_N / PLM_NDEC;

  // Codes
  typedef enum logic {
    PLM_CODE_T3 = 1'b0,
    PLM_CODE_T4 = 1'b1
  } plm_code_e;

  localparam int unsigned PLM_PAR_T3 = 30;
  localparam int unsigned PLM_PAR_T4 = 40;
  localparam int unsigned PLM_PAR_MAX = PLM_PAR_T4;
  localparam int unsigned PLM_INFO_T3 = PLM_N - PLM_PAR_T3;
  localparam int unsigned PLM_INFO_T4 = PLM_N - PLM_PAR_T4;

  // Field and generators, bit k is the coefficient of x^k
  localparam logic [PLM_M:0] PLM_GF_POLY = 11'h409;
  localparam logic [PLM_PAR_T3:0] PLM_GEN_T3 = 31'h50A9_1113;
  localparam logic [PLM_PAR_T4:0] PLM_GEN_T4 = 41'h182_EBE9_1E9B;

  // Frame overhead
  localparam int unsigned PLM_AW_BITS = 64;
  localparam int unsigned PLM_FF_BITS = 64;
  localparam int unsigned PLM_FF_COPIES = 3;
  localparam int unsigned PLM_OH_BITS = PLM_AW_BITS + PLM_FF_COPIES * PLM_FF_BITS;
  localparam logic [PLM_AW_BITS-1:0] PLM_ALIGN_WORD = 64'h0000_4283_E19A_7FFF;
  localparam int unsigned PLM_AW_MAX_ERRORS = 6;

  localparam int unsigned PLM_PAYLOAD_T3 = PLM_N * PLM_INFO_T3 - PLM_OH_BITS;
  localparam int unsigned PLM_PAYLOAD_T4 = PLM_N * PLM_INFO_T4 - PLM_OH_BITS;
  localparam int unsigned PLM_SLOTS_T3 = PLM_PAYLOAD_T3 / PLM_W;
  localparam int unsigned PLM_SLOTS_T4 = PLM_PAYLOAD_T4 / PLM_W;
  localparam int unsigned PLM_SLOT_CNT_W = 9;

  // CRC-16 over the first 48 bits of a frame-field copy
  localparam logic [15:0] PLM_CRC_POLY = 16'h3D65;
  localparam logic [15:0] PLM_CRC_INIT = 16'hFFFF;
  localparam int unsigned PLM_CRC_DATA_BITS = 48;

  // Frame-field copy, bit k is sent k-th
  typedef struct packed {
    logic [15:0]               crc;
    logic [10:0]               reserved;
    logic [PLM_SLOT_CNT_W-1:0] prev_words;
    logic [9:0]                countdown;
    plm_code_e                 next_code;
    plm_code_e                 code;
    logic [15:0]               frame_count;
  } plm_ff_t;

  localparam int unsigned PLM_COUNTDOWN_W = 10;
  localparam int unsigned PLM_SWITCH_MIN = 16;
  localparam int unsigned PLM_SWITCH_MAX = 1023;

  // Transmit timing, in cycles before word 0 of a frame leaves on the line
  localparam int unsigned PLM_TX_COMMIT_LEAD = 16;
  localparam int unsigned PLM_TX_SLOT_LEAD = 12;
  localparam int unsigned PLM_TX_FIFO_DEPTH = 512;

  // Syndromes S1, S3, S5, S7 of one codeword
  typedef struct packed {
    logic [PLM_M-1:0] s7;
    logic [PLM_M-1:0] s5;
    logic [PLM_M-1:0] s3;
    logic [PLM_M-1:0] s1;
  } plm_syn_t;

  // Transmit row from the framer to the encoder
  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic [PLM_ROW_W-1:0]  row;
    plm_code_e             code;
    logic                  flip;
    logic [PLM_ROW_W-1:0]  flip_col;
    logic [PLM_N-1:0]      bits;
  } plm_tx_row_t;

  localparam int unsigned PLM_TX_ROW_LANES = 2;

  // Cycles from a row at the encoder input to the line word holding its bit 0
  localparam int unsigned PLM_TX_ENC_LATENCY = 4;

  // Component decoder result
  typedef enum logic [1:0] {
    PLM_DEC_CLEAN = 2'd0,
    PLM_DEC_CORRECTED = 2'd1,
    PLM_DEC_FAILED = 2'd2
  } plm_dec_status_e;

  localparam int unsigned PLM_POS_W = $clog2(PLM_CW_LEN);
  localparam int unsigned PLM_T_MAX = 4;
  localparam int unsigned PLM_DEC_LATENCY = 12;

  typedef struct packed {
    plm_dec_status_e                          status;
    logic [2:0]                               count;
    logic [PLM_T_MAX-1:0]                     pos_valid;
    logic [PLM_T_MAX-1:0][PLM_POS_W-1:0]      pos;
  } plm_dec_result_t;

  // Per-block facts from the receive framer, valid with aligned word 0
  typedef struct packed {
    logic        valid;
    logic [15:0] frame_count;
    plm_code_e   code;
    logic        marked;
    logic        copies_disagree;
    logic [$clog2(PLM_W)-1:0] bit_offset;
  } plm_rx_info_t;

  // Completed receive row of the arriving block
  typedef struct packed {
    logic                 valid;
    logic [PLM_ROW_W-1:0] row;
    logic [PLM_N-1:0]     bits;
  } plm_rx_row_t;

  // Syndrome contribution to one codeword of a pair, applied by XOR
  typedef struct packed {
    logic                 valid;
    logic [PLM_ROW_W-1:0] codeword;
    plm_syn_t             value;
  } plm_syn_upd_t;

  localparam int unsigned PLM_RX_ROW_LANES = 2;

  // Aligned receive word from the framer
  typedef struct packed {
    logic                      valid;
    logic [PLM_WORD_IDX_W-1:0] index;
    logic [PLM_W-1:0]          data;
  } plm_rx_word_t;

  // APB register map, byte addresses
  localparam int unsigned PLM_APB_AW = 12;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_ID = 12'h000;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_CTRL = 12'h004;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_IRQ_STATUS = 12'h008;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_IRQ_ENABLE = 12'h00C;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_TX_CODE_NEXT = 12'h010;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_TX_SWITCH_AT = 12'h014;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_TX_STATUS = 12'h018;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_TX_INJECT = 12'h01C;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_RX_PASSES = 12'h020;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_RX_STATUS = 12'h024;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_CNT_CTRL = 12'h028;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_CNT_CORR_ONES = 12'h030;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_CNT_CORR_ZEROS = 12'h034;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_CNT_FAILED_CW = 12'h038;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_CNT_BAD_BLOCKS = 12'h03C;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_CNT_SLIPS = 12'h040;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_CNT_SKIPPED = 12'h044;
  localparam logic [PLM_APB_AW-1:0] PLM_REG_CNT_LATE_PASSES = 12'h048;

  localparam logic [31:0] PLM_ID_VALUE = 32'h504C_4D46;

  // Interrupt sources, bit positions in IRQ_STATUS and IRQ_ENABLE
  typedef enum int unsigned {
    PLM_IRQ_TX_REFUSED = 0,
    PLM_IRQ_TX_SWITCHED = 1,
    PLM_IRQ_RX_LOCK_CHANGE = 2,
    PLM_IRQ_RX_SLIP = 3,
    PLM_IRQ_RX_SWITCH_SEEN = 4,
    PLM_IRQ_RX_CODE_DISAGREE = 5,
    PLM_IRQ_RX_BAD_BLOCK = 6,
    PLM_IRQ_CNT_SATURATED = 7
  } plm_irq_e;
  localparam int unsigned PLM_IRQ_COUNT = 8;

  localparam int unsigned PLM_RX_PASSES_RESET = PLM_WIN_PAIRS;
  localparam int unsigned PLM_PASSES_W = 3;

  // Receive counters
  typedef enum int unsigned {
    PLM_CNT_CORR_ONES = 0,
    PLM_CNT_CORR_ZEROS = 1,
    PLM_CNT_FAILED_CW = 2,
    PLM_CNT_BAD_BLOCKS = 3,
    PLM_CNT_SLIPS = 4,
    PLM_CNT_SKIPPED = 5,
    PLM_CNT_LATE_PASSES = 6
  } plm_cnt_e;
  localparam int unsigned PLM_CNT_COUNT = 7;
  localparam int unsigned PLM_CNT_INC_W = 8;

  // Transmit register write forwarded by the register file
  typedef struct packed {
    logic        code_next_wr;
    logic        switch_at_wr;
    logic        inject_wr;
    plm_code_e   code_next;
    logic [31:0] wdata;
  } plm_tx_req_t;

  // Transmit status back to the register file
  typedef struct packed {
    logic             pending;
    logic             pending_after;
    logic             inject_armed;
    logic [15:0]      switch_at;
    plm_code_e        code;
    plm_code_e        next_code;
    logic [10:0]      frames_to_go;
    logic [15:0]      frame_count;
    logic             commit;
    logic             switched;
    logic             refused;
  } plm_tx_stat_t;

  // Receive status back to the register file
  typedef struct packed {
    logic             locked;
    plm_code_e        code;
    logic             switch_seen;
    logic             code_disagree;
    logic [15:0]      frame_count;
    logic             block_start;
    logic             lock_change;
    logic             slip;
    logic             switch_event;
    logic             disagree_event;
    logic             bad_block;
  } plm_rx_stat_t;

endpackage
