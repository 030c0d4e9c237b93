// Receive core definitions

package plm_rx_core_pkg;

  import plm_pkg::*;

  localparam int unsigned PLM_RX_SLOT_W = $clog2(PLM_BLOCK_SLOTS);
  localparam int unsigned PLM_RX_PAIR_W = $clog2(PLM_PAIR_SLOTS);
  localparam int unsigned PLM_RX_STAMP_W = 8;
  localparam int unsigned PLM_RX_FRAME_COUNT_W = 16;

  // Blocks between arrival and delivery, B(m-7) leaves while B(m) arrives
  localparam int unsigned PLM_RX_DELIVERY_AGE = PLM_BLOCK_SLOTS - 1;

  // Delivery replays a block this many aligned words behind arrival. Arrival
  // then writes 6 to 8 half-rows ahead of the delivery reads, or up to 14
  // after 3 words of drift, clear of the bank rotations at 0 and 16.
  localparam int unsigned PLM_RX_DELIVERY_LAG = 4;

  // Aligned words of the arriving block at which the deframer reads row 0 of
  // B(m-6) for the word count and row 0 of B(m-7) for the own-code check
  localparam int unsigned PLM_RX_COUNT_WORD = 1;
  localparam int unsigned PLM_RX_OWN_CODE_WORD = 2;

  // Cycles from an aligned word to its rows on the syndrome engine outputs
  localparam int unsigned PLM_RX_ROW_LATENCY = 5;

  // Delivery read lanes into the window memory
  localparam int unsigned PLM_RX_READ_LANES = 4;

  // Block slot of the ring
  typedef struct packed {
    logic                            valid;
    logic                            marked;
    plm_code_e                       code;
    logic [PLM_RX_FRAME_COUNT_W-1:0] frame_count;
    logic [PLM_RX_STAMP_W-1:0]       stamp;
    logic [$clog2(PLM_W)-1:0]        bit_offset;
  } plm_rx_block_t;

  // Pair slot of the ring, pair i joins B(i-1) and B(i) in the code of B(i)
  typedef struct packed {
    logic                     valid;
    logic                     skip;
    plm_code_e                code;
    logic [PLM_RX_SLOT_W-1:0] older;
    logic [PLM_RX_SLOT_W-1:0] newer;
  } plm_rx_pair_t;

endpackage
