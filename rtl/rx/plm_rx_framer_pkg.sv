// Receive framer definitions

package plm_rx_framer_pkg;

  import plm_pkg::*;

  // Search lanes. Two alignment hits are always at least 52 bits apart, so a
  // lane of 52 consecutive offsets never holds more than one hit.
  localparam int unsigned PLM_RX_LANE_SPAN = 52;
  localparam int unsigned PLM_RX_LANES = (PLM_W + PLM_RX_LANE_SPAN - 1) / PLM_RX_LANE_SPAN;
  localparam int unsigned PLM_RX_LANE_POS_W = $clog2(PLM_RX_LANE_SPAN);
  localparam int unsigned PLM_RX_OFS_W = $clog2(PLM_W);

  // Acquisition rules
  localparam int unsigned PLM_RX_LOCK_FRAMES = 3;
  localparam int unsigned PLM_RX_LOSS_FRAMES = 4;
  localparam int unsigned PLM_RX_SLIP_RANGE = 8;
  localparam int unsigned PLM_RX_RUN_W = 2;
  localparam int unsigned PLM_RX_BAD_W = 2;

  // The aligned word that starts in line word w is registered one edge after
  // the edge that samples line word w + 10
  localparam int unsigned PLM_RX_LATENCY_WORDS = 10;

  // Line words after a loss of lock that still step delivery. They cover the
  // delivery lag of 4 words, 3 words of replay drift and the release of a
  // word held for its second line word.
  localparam int unsigned PLM_RX_TAIL_STEPS = 8;

  // Copy fields the receiver acts on
  typedef struct packed {
    logic [PLM_COUNTDOWN_W-1:0] countdown;
    plm_code_e                  next_code;
    plm_code_e                  code;
    logic [15:0]                frame_count;
  } plm_rx_copy_t;

  // Search result of one lane for one line word
  typedef struct packed {
    logic                    hit;
    logic [PLM_RX_OFS_W-1:0] offset;
    logic                    good;
    logic                    agreed;
    logic                    count_ok;
    logic                    exact;
    logic                    near_same;
    logic                    near_before;
    logic                    near_after;
    plm_rx_copy_t            copy;
  } plm_rx_lane_t;

  // Hunt memory entry of one lane
  typedef struct packed {
    logic                         valid;
    logic [PLM_RX_LANE_POS_W-1:0] position;
    logic [15:0]                  frame_count;
    logic [PLM_RX_RUN_W-1:0]      run;
  } plm_rx_run_t;

  // Frame start relative to the expected line word. The encoding is also the
  // number of words the output waits before the first word of the block.
  typedef enum logic [1:0] {
    PLM_RX_AT_PREV = 2'd0,
    PLM_RX_AT_SAME = 2'd1,
    PLM_RX_AT_NEXT = 2'd2
  } plm_rx_at_e;

  // Frame decision handed from the lock tracker to the schedule
  typedef struct packed {
    logic                    block;
    logic                    first;
    logic                    loss;
    plm_rx_at_e              at;
    logic [PLM_RX_OFS_W-1:0] offset;
    logic                    marked;
    logic                    good;
    logic                    agreed;
    logic [15:0]             frame_count;
    plm_rx_copy_t            copy;
  } plm_rx_decision_t;

  // Block start handed from the schedule to the output stage
  typedef struct packed {
    logic                    valid;
    logic                    tail;
    plm_rx_at_e              at;
    logic [PLM_RX_OFS_W-1:0] offset;
    logic [15:0]             frame_count;
    plm_code_e               code;
    logic                    marked;
    logic                    copies_disagree;
  } plm_rx_start_t;

endpackage
