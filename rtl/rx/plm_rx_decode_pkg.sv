// Receive decode loop definitions

package plm_rx_decode_pkg;

  import plm_pkg::*;
  import plm_gf_pkg::*;

  // Syndrome store layout, bank = codeword mod 32
  localparam int unsigned PLM_STORE_BANKS = 32;
  localparam int unsigned PLM_STORE_ROWS = PLM_N / PLM_STORE_BANKS;
  localparam int unsigned PLM_STORE_DEPTH = PLM_PAIR_SLOTS * PLM_STORE_ROWS;
  localparam int unsigned PLM_BANK_W = $clog2(PLM_STORE_BANKS);
  localparam int unsigned PLM_STORE_ROW_W = $clog2(PLM_STORE_ROWS);
  localparam int unsigned PLM_STORE_ADDR_W = $clog2(PLM_STORE_DEPTH);
  localparam int unsigned PLM_PAIR_SLOT_W = $clog2(PLM_PAIR_SLOTS);
  localparam int unsigned PLM_BLOCK_SLOT_W = $clog2(PLM_BLOCK_SLOTS);

  // Update queue per bank and router register entries per bank
  localparam int unsigned PLM_QUEUE_DEPTH = 32;
  localparam int unsigned PLM_ROUTER_SLOTS = 8;

  // Issue groups, eight consecutive codewords each
  localparam int unsigned PLM_GROUP_W = $clog2(PLM_GROUP_CYCLES);
  localparam int unsigned PLM_GROUP_BANKS = PLM_STORE_BANKS / PLM_NDEC;
  localparam int unsigned PLM_LANE_W = $clog2(PLM_NDEC);

  // Correction candidates of one group, one per decoder position
  localparam int unsigned PLM_CANDIDATES = PLM_NDEC * PLM_T_MAX;

  // Window memory flip format
  localparam int unsigned PLM_HALF_BITS = PLM_N / 2;
  localparam int unsigned PLM_HALFROW_W = $clog2(2 * PLM_N);
  localparam int unsigned PLM_HALF_BIT_W = $clog2(PLM_HALF_BITS);

  typedef logic [PLM_PAIR_SLOT_W-1:0] plm_pair_slot_t;
  typedef logic [PLM_BLOCK_SLOT_W-1:0] plm_block_slot_t;
  typedef logic [PLM_STORE_ROW_W-1:0] plm_store_row_t;
  typedef logic [PLM_GROUP_W-1:0] plm_group_t;

  // Entry of the store, a pair slot and a row within every bank
  typedef struct packed {
    plm_pair_slot_t slot;
    plm_store_row_t row;
  } plm_store_key_t;

  // Syndrome delta or plain value addressed to one bank
  typedef struct packed {
    logic           valid;
    plm_store_key_t key;
    plm_syn_t       value;
  } plm_bank_op_t;

  // Group travelling with the codewords from issue to router
  typedef struct packed {
    plm_pair_slot_t  slot;
    plm_group_t      group;
    plm_code_e       code;
    plm_block_slot_t older_block;
    plm_block_slot_t newer_block;
  } plm_group_info_t;

  // Data flip lane towards the window memory
  typedef struct packed {
    logic                     valid;
    plm_block_slot_t          block;
    logic [PLM_HALFROW_W-1:0] halfrow;
    logic [PLM_HALF_BITS-1:0] mask;
  } plm_flip_t;

  // Step around the pair ring by up to a full turn
  function automatic plm_pair_slot_t pair_slot_add(plm_pair_slot_t slot,
                                                   logic [PLM_PAIR_SLOT_W:0] offset);
    logic [PLM_PAIR_SLOT_W:0] sum;
    sum = (PLM_PAIR_SLOT_W + 1)'(slot) + offset;
    if (sum >= (PLM_PAIR_SLOT_W + 1)'(PLM_PAIR_SLOTS))
      sum = sum - (PLM_PAIR_SLOT_W + 1)'(PLM_PAIR_SLOTS);
    return plm_pair_slot_t'(sum);
  endfunction

  // Syndromes of a single one at position p, which has degree 959 - p
  typedef plm_syn_t [PLM_CW_LEN-1:0] plm_position_syn_t;

  function automatic plm_syn_t syn_step_up(plm_syn_t value);
    syn_step_up = value;
    syn_step_up.s1 = gf_times_alpha(syn_step_up.s1);
    for (int unsigned step = 0; step < 3; step++) syn_step_up.s3 = gf_times_alpha(syn_step_up.s3);
    for (int unsigned step = 0; step < 5; step++) syn_step_up.s5 = gf_times_alpha(syn_step_up.s5);
    for (int unsigned step = 0; step < 7; step++) syn_step_up.s7 = gf_times_alpha(syn_step_up.s7);
  endfunction

  // Step from the last position upwards to stay within constant evaluation limits
  function automatic plm_position_syn_t build_position_syn();
    plm_syn_t weight;
    weight = syn_of_degree(0);
    for (int position = PLM_CW_LEN - 1; position >= 0; position--) begin
      build_position_syn[position] = weight;
      weight = syn_step_up(weight);
    end
  endfunction

  // Zero test under the code of a pair, T3 leaves S7 out
  function automatic logic syn_nonzero(plm_syn_t value, plm_code_e code);
    if (code == PLM_CODE_T4) return |value;
    return |{value.s5, value.s3, value.s1};
  endfunction

endpackage
