// Receive decode loop definitions

package plm_rx_decode_pkg;

  import plm_pkg::*;
  import plm_gf_pkg::*;

  // Syndrome store layout, codeword 32 q + l in bank l XOR q at row q
  localparam int unsigned PLM_STORE_BANKS = 32;
  localparam int unsigned PLM_STORE_ROWS = PLM_N / PLM_STORE_BANKS;
  localparam int unsigned PLM_STORE_DEPTH = PLM_PAIR_SLOTS * PLM_STORE_ROWS;
  localparam int unsigned PLM_BANK_W = $clog2(PLM_STORE_BANKS);
  localparam int unsigned PLM_STORE_ROW_W = $clog2(PLM_STORE_ROWS);
  localparam int unsigned PLM_STORE_ADDR_W = $clog2(PLM_STORE_DEPTH);
  localparam int unsigned PLM_PAIR_SLOT_W = $clog2(PLM_PAIR_SLOTS);
  localparam int unsigned PLM_BLOCK_SLOT_W = $clog2(PLM_BLOCK_SLOTS);

  // Issue groups, eight consecutive codewords each
  localparam int unsigned PLM_GROUP_W = $clog2(PLM_GROUP_CYCLES);
  localparam int unsigned PLM_GROUP_BANKS = PLM_STORE_BANKS / PLM_NDEC;
  localparam int unsigned PLM_LANE_W = $clog2(PLM_NDEC);

  // Correction candidates of one group, one per decoder position
  localparam int unsigned PLM_CANDIDATES = PLM_NDEC * PLM_T_MAX;

  // Window memory flip format, one byte of one half-row
  localparam int unsigned PLM_HALF_BITS = PLM_N / 2;
  localparam int unsigned PLM_HALFROW_W = $clog2(2 * PLM_N);
  localparam int unsigned PLM_HALF_BIT_W = $clog2(PLM_HALF_BITS);
  localparam int unsigned PLM_FLIP_MASK_W = 8;
  localparam int unsigned PLM_FLIP_BYTES = PLM_HALF_BITS / PLM_FLIP_MASK_W;
  localparam int unsigned PLM_FLIP_BYTE_W = $clog2(PLM_FLIP_BYTES);
  localparam int unsigned PLM_FLIP_BANKS = 32;

  // Router writes a bank FIFO takes in one cycle
  localparam int unsigned PLM_ROUTE_K = 4;

  // Cycles of router writes that can still reach a bank FIFO after its room flag was sampled
  localparam int unsigned PLM_ROUTE_INFLIGHT = 4;

  // Free entries a bank FIFO keeps for the writes in flight, and the FIFO depths
  localparam int unsigned PLM_ROOM_MARK = PLM_ROUTE_K * PLM_ROUTE_INFLIGHT;
  localparam int unsigned PLM_UPD_FIFO_DEPTH = 16;
  localparam int unsigned PLM_FLIP_FIFO_DEPTH = 32;

  // Store bank write ports in use, and the cycles and free entries their writes need
  // The router writes a store bank on ports 0 to PLM_STORE_K - 1 only, and at most three
  // cycles after a high room flag, so the store FIFO keeps a smaller mark than the window memory.
  localparam int unsigned PLM_STORE_K = 3;
  localparam int unsigned PLM_STORE_INFLIGHT = 3;
  localparam int unsigned PLM_STORE_ROOM_MARK = PLM_STORE_K * PLM_STORE_INFLIGHT;

  // Router input FIFO, one entry per issue credit
  localparam int unsigned PLM_ROUTER_FIFO_DEPTH = 24;
  localparam int unsigned PLM_ROUTER_FIFO_W = $clog2(PLM_ROUTER_FIFO_DEPTH + 1);

  // Cycles a bank FIFO takes for each entry it applies, store and window memory
  // A store bank applies its FIFO head in every cycle that no issue read of the head's macro,
  // write-back or arrival takes, and these can keep the head waiting for several cycles.
  // Over every stretch in which the head waits, the bank still stays within PLM_STORE_LAG
  // cycles of one entry every PLM_STORE_SERVICE cycles (StoreServiceLag). A window
  // bank needs a read and a write cycle for a flip and gives way to arrival writes and delivery
  // reads. The router's admission bound rests on these figures.
  localparam int unsigned PLM_STORE_SERVICE = 2;
  localparam int unsigned PLM_STORE_LAG = 3;
  localparam int unsigned PLM_FLIP_SERVICE = 3;

  // Fill marks a bank FIFO reports to the router, lowest first
  // The fourth mark of each kind is the fill up to which the room flag stays high.
  localparam int unsigned PLM_LEVELS = 6;

  function automatic int unsigned plm_store_level_mark(int unsigned level);
    case (level)
      0: plm_store_level_mark = 0;
      1: plm_store_level_mark = 2;
      2: plm_store_level_mark = 4;
      3: plm_store_level_mark = PLM_UPD_FIFO_DEPTH - PLM_STORE_ROOM_MARK;
      4: plm_store_level_mark = 10;
      default: plm_store_level_mark = 13;
    endcase
  endfunction

  function automatic int unsigned plm_flip_level_mark(int unsigned level);
    case (level)
      0: plm_flip_level_mark = 0;
      1: plm_flip_level_mark = 3;
      2: plm_flip_level_mark = 8;
      3: plm_flip_level_mark = PLM_FLIP_FIFO_DEPTH - PLM_ROOM_MARK;
      4: plm_flip_level_mark = 22;
      default: plm_flip_level_mark = 27;
    endcase
  endfunction

  // Cycles from the router output to an applied entry, and spare cycles before a boundary
  localparam int unsigned PLM_SETTLE_CYCLES = 6;
  localparam int unsigned PLM_CUT_MARGIN = 2;

  // Cycles from issue_i to the group's syndromes on the store outputs
  localparam int unsigned PLM_STORE_READ_LATENCY = 2;

  // Cycles from an issue to the retire of its group in an empty router
  localparam int unsigned PLM_ROUTER_LATENCY = 4;
  localparam int unsigned PLM_ISSUE_TO_RETIRE =
      PLM_STORE_READ_LATENCY + PLM_DEC_LATENCY + PLM_ROUTER_LATENCY;

  typedef logic [PLM_PAIR_SLOT_W-1:0] plm_pair_slot_t;
  typedef logic [PLM_BLOCK_SLOT_W-1:0] plm_block_slot_t;
  typedef logic [PLM_STORE_ROW_W-1:0] plm_store_row_t;
  typedef logic [PLM_GROUP_W-1:0] plm_group_t;

  // Entry of the store, a pair slot and a row within every bank
  typedef struct packed {
    plm_pair_slot_t slot;
    plm_store_row_t row;
  } plm_store_key_t;

  // Syndrome delta addressed to one entry of one bank, applied by XOR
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

  // Decoded group from the decoders into the router input FIFO
  // merged is set for a lane whose issue read took in a queued or in-pipeline update.
  typedef struct packed {
    plm_group_info_t                  info;
    logic [PLM_NDEC-1:0]              merged;
    plm_syn_t [PLM_NDEC-1:0]          issue;
    plm_dec_result_t [PLM_NDEC-1:0]   result;
  } plm_dec_group_t;

  // Write-back of a decoded group, lane l goes to the store bank of codeword 8 group + l
  // A plain lane writes value; any other valid lane adds value into the stored entry.
  typedef struct packed {
    logic                    valid;
    plm_pair_slot_t          slot;
    plm_group_t              group;
    logic [PLM_NDEC-1:0]     lane_valid;
    logic [PLM_NDEC-1:0]     plain;
    plm_syn_t [PLM_NDEC-1:0] value;
  } plm_writeback_t;

  // Flip of up to eight bits of one byte of one half-row of a block slot
  // Bit b of mask inverts bit 8 byte_index + b of the half-row.
  typedef struct packed {
    logic                        valid;
    plm_block_slot_t             block;
    logic [PLM_HALFROW_W-1:0]    halfrow;
    logic [PLM_FLIP_BYTE_W-1:0]  byte_index;
    logic [PLM_FLIP_MASK_W-1:0]  mask;
  } plm_flip_entry_t;

  // Row of a codeword within its store bank
  function automatic plm_store_row_t plm_store_row(logic [PLM_ROW_W-1:0] codeword);
    plm_store_row = plm_store_row_t'(codeword >> PLM_BANK_W);
  endfunction

  // Store bank of a codeword, its low five bits XOR its row
  // A plain codeword mod 32 would put every codeword that one line lane reaches into one bank,
  // because the line word and the row are both multiples of 32 bits.
  function automatic logic [PLM_BANK_W-1:0] plm_store_bank(logic [PLM_ROW_W-1:0] codeword);
    plm_store_bank = codeword[PLM_BANK_W-1:0] ^ PLM_BANK_W'(plm_store_row(codeword));
  endfunction

  // Codeword held at a bank and row
  function automatic logic [PLM_ROW_W-1:0] plm_store_codeword(logic [PLM_BANK_W-1:0] bank,
                                                             plm_store_row_t row);
    plm_store_codeword = {row, bank ^ PLM_BANK_W'(row)};
  endfunction

  // Ring steps from the forming pair to the draining and departing pairs
  localparam logic [PLM_PAIR_SLOT_W:0] PLM_DRAINING_STEP = 1;
  localparam logic [PLM_PAIR_SLOT_W:0] PLM_DEPARTING_STEP = 2;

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
  // Every power is a product of two small tables, or of a table and a constant, because one
  // table over all 960 positions is inferred as a memory far above the flow's limit.
  localparam int unsigned PLM_GF_ORDER = (1 << PLM_M) - 1;
  localparam int unsigned PLM_POS_LOW_W = 5;
  localparam int unsigned PLM_POS_HIGH_W = PLM_POS_W - PLM_POS_LOW_W;
  localparam int unsigned PLM_GROUP_ENTRIES = 1 << PLM_GROUP_W;

  typedef gf_t [(1 << PLM_POS_LOW_W)-1:0] plm_low_power_t;
  typedef gf_t [(1 << PLM_POS_HIGH_W)-1:0] plm_high_power_t;
  typedef plm_syn_t [PLM_GROUP_ENTRIES-1:0] plm_group_syn_t;

  // Raise alpha to a signed exponent
  function automatic gf_t alpha_pow_signed(int exponent);
    int reduced;
    reduced = exponent % int'(PLM_GF_ORDER);
    if (reduced < 0) reduced = reduced + int'(PLM_GF_ORDER);
    return gf_alpha_pow(unsigned'(reduced));
  endfunction

  // Build alpha^(7 (959 - 32 h)) for the upper position bits h
  function automatic plm_high_power_t build_seventh_high();
    for (int high = 0; high < (1 << PLM_POS_HIGH_W); high++) begin
      build_seventh_high[high] =
          alpha_pow_signed(7 * (int'(PLM_CW_LEN) - 1 - high * (1 << PLM_POS_LOW_W)));
    end
  endfunction

  // Build alpha^(-7 l) for the lower position bits l
  function automatic plm_low_power_t build_seventh_low();
    for (int low = 0; low < (1 << PLM_POS_LOW_W); low++) begin
      build_seventh_low[low] = alpha_pow_signed(-7 * low);
    end
  endfunction

  localparam plm_high_power_t PLM_SEVENTH_HIGH = build_seventh_high();
  localparam plm_low_power_t PLM_SEVENTH_LOW = build_seventh_low();

  // Seventh power of the locator of a position
  function automatic gf_t position_seventh(logic [PLM_POS_W-1:0] position);
    return gf_mul(
        PLM_SEVENTH_HIGH[position[PLM_POS_W-1:PLM_POS_LOW_W]],
        PLM_SEVENTH_LOW[position[PLM_POS_LOW_W-1:0]]
    );
  endfunction

  // Build the syndrome factors alpha^(-8 j g) of issue group g
  function automatic plm_group_syn_t build_group_syn();
    for (int group = 0; group < int'(PLM_GROUP_ENTRIES); group++) begin
      build_group_syn[group].s1 = alpha_pow_signed(-8 * group);
      build_group_syn[group].s3 = alpha_pow_signed(-24 * group);
      build_group_syn[group].s5 = alpha_pow_signed(-40 * group);
      build_group_syn[group].s7 = alpha_pow_signed(-56 * group);
    end
  endfunction

  localparam plm_group_syn_t PLM_GROUP_SYN = build_group_syn();

  // Scale the factors of a group by the syndromes of a fixed position
  function automatic plm_syn_t syn_scale(plm_syn_t factor, plm_syn_t base);
    syn_scale.s1 = gf_mul(factor.s1, base.s1);
    syn_scale.s3 = gf_mul(factor.s3, base.s3);
    syn_scale.s5 = gf_mul(factor.s5, base.s5);
    syn_scale.s7 = gf_mul(factor.s7, base.s7);
  endfunction

endpackage
