// Correction router

`include "plm_assert.svh"

module plm_corr_router
  import plm_pkg::*;
  import plm_gf_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned FLIP_LANES = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dec_valid_i,
    input plm_dec_result_t dec_result_i[PLM_NDEC],
    input plm_syn_t dec_issue_i[PLM_NDEC],
    input plm_group_info_t dec_info_i,
    input logic [PLM_STORE_BANKS-1:0] push_ready_i,
    input logic flip_ready_i,
    output logic enable_o,
    output plm_bank_op_t push_o[PLM_STORE_BANKS][PLM_ROUTER_SLOTS],
    output logic writeback_o,
    output plm_pair_slot_t writeback_slot_o,
    output plm_group_t writeback_group_o,
    output plm_syn_t writeback_data_o[PLM_NDEC],
    output plm_flip_t flip_o[FLIP_LANES],
    output logic stage_valid_o,
    output logic register_empty_o,
    output logic flips_empty_o
);

  localparam int unsigned Candidates = PLM_CANDIDATES;
  localparam int unsigned Banks = PLM_STORE_BANKS;
  localparam int unsigned Slots = PLM_ROUTER_SLOTS;
  localparam int unsigned RankW = $clog2(Candidates);
  localparam int unsigned CodewordW = $clog2(PLM_N);
  localparam logic [PLM_PAIR_SLOT_W:0] RingStep = 1;
  localparam logic [PLM_PAIR_SLOT_W:0] RingBack = (PLM_PAIR_SLOT_W + 1)'(PLM_PAIR_SLOTS - 1);

  typedef logic [PLM_BANK_W-1:0] bank_t;
  typedef logic [RankW-1:0] rank_t;

  // One corrected position: a crossing update and a data flip
  typedef struct packed {
    logic                      valid;
    bank_t                     bank;
    plm_store_key_t            key;
    plm_syn_t                  delta;
    plm_block_slot_t           block;
    logic [PLM_HALFROW_W-1:0]  halfrow;
    logic [PLM_HALF_BIT_W-1:0] bit_index;
  } candidate_t;

  // Syndromes of the crossing positions of each lane, scaled by the group later
  typedef plm_syn_t [PLM_NDEC-1:0] lane_syn_t;

  function automatic lane_syn_t build_lane_syn(int unsigned first_degree);
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      build_lane_syn[lane] = syn_of_degree(first_degree - lane);
    end
  endfunction

  localparam lane_syn_t RowBase = build_lane_syn(PLM_CW_LEN - 1);
  localparam lane_syn_t ColumnBase = build_lane_syn(PLM_N - 1);
  localparam int unsigned T3Positions = 3;

  // Split each corrected position into its update, flip and write-back share
  // A corrected codeword keeps only the S7 of a T3 pattern, because the decoder accepts a pattern
  // only when its S1, S3 and S5, and S7 in T4, equal those read. So only the S7 powers of the at
  // most three positions of a T3 pattern are formed here.
  candidate_t derived[Candidates];
  plm_syn_t derived_writeback[PLM_NDEC];
  plm_syn_t group_factor;

  assign group_factor = PLM_GROUP_SYN[dec_info_i.group];

  always_comb begin
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      logic [CodewordW-1:0] codeword;
      plm_syn_t column_delta;
      plm_syn_t row_delta;
      codeword = CodewordW'(dec_info_i.group) * CodewordW'(PLM_NDEC) + CodewordW'(lane);
      column_delta = syn_scale(group_factor, ColumnBase[lane]);
      row_delta = syn_scale(group_factor, RowBase[lane]);

      derived_writeback[lane] = dec_issue_i[lane];
      if (dec_result_i[lane].status == PLM_DEC_CORRECTED) begin
        derived_writeback[lane].s1 = '0;
        derived_writeback[lane].s3 = '0;
        derived_writeback[lane].s5 = '0;
        if (dec_info_i.code == PLM_CODE_T4) begin
          derived_writeback[lane].s7 = '0;
        end else begin
          for (int unsigned index = 0; index < T3Positions; index++) begin
            if (dec_result_i[lane].pos_valid[index]) begin
              derived_writeback[lane].s7 = derived_writeback[lane].s7 ^
                  position_seventh(dec_result_i[lane].pos[index]);
            end
          end
        end
      end

      for (int unsigned index = 0; index < PLM_T_MAX; index++) begin
        candidate_t candidate;
        logic [PLM_POS_W-1:0] position;
        logic column_part;
        logic [CodewordW-1:0] target;
        logic [CodewordW-1:0] row;
        logic [CodewordW-1:0] column;

        position = dec_result_i[lane].pos[index];
        column_part = position < PLM_POS_W'(PLM_N);
        target = column_part ? CodewordW'(position) : CodewordW'(position - PLM_POS_W'(PLM_N));
        row = column_part ? target : codeword;
        column = column_part ? codeword : target;

        candidate.valid = dec_valid_i && dec_result_i[lane].status == PLM_DEC_CORRECTED &&
            dec_result_i[lane].pos_valid[index];
        candidate.bank = target[PLM_BANK_W-1:0];
        candidate.key.slot = column_part ? pair_slot_add(dec_info_i.slot, RingBack) :
            pair_slot_add(dec_info_i.slot, RingStep);
        candidate.key.row = plm_store_row_t'(target >> PLM_BANK_W);
        candidate.delta = column_part ? column_delta : row_delta;
        candidate.block = column_part ? dec_info_i.older_block : dec_info_i.newer_block;
        candidate.halfrow = {row, 1'b0} + PLM_HALFROW_W'(column >= CodewordW'(PLM_HALF_BITS));
        candidate.bit_index = column >= CodewordW'(PLM_HALF_BITS) ?
            PLM_HALF_BIT_W'(column - CodewordW'(PLM_HALF_BITS)) : PLM_HALF_BIT_W'(column);
        derived[lane*PLM_T_MAX+index] = candidate;
      end
    end
  end

  // Check that a T3 pattern leaves the fourth position empty
  logic [PLM_NDEC-1:0] t3_fourth;

  always_comb begin
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      t3_fourth[lane] = dec_info_i.code == PLM_CODE_T3 &&
          dec_result_i[lane].status == PLM_DEC_CORRECTED && dec_result_i[lane].pos_valid[PLM_T_MAX-1];
    end
  end

  // Match candidates by their positions, ahead of the derived fields
  // Two candidates of a group update one store entry exactly when they name one position, because
  // the bank count divides 480 and the two parts cross into different pair slots. Column-part flips
  // share a half-row when their positions match, because no group straddles the middle column, and
  // row-part flips when they come from one lane and lie in one half. The flip key encodes this.
  localparam logic [PLM_POS_W-1:0] UpperHalf = PLM_POS_W'(PLM_N + PLM_HALF_BITS);

  typedef logic [PLM_POS_W-1:0] position_t;
  typedef logic [PLM_POS_W:0] flip_key_t;

  position_t candidate_position[Candidates];
  flip_key_t flip_key[Candidates];

  always_comb begin
    for (int unsigned index = 0; index < Candidates; index++) begin
      candidate_position[index] = dec_result_i[index/PLM_T_MAX].pos[index%PLM_T_MAX];
      if (candidate_position[index] < PLM_POS_W'(PLM_N)) begin
        flip_key[index] = {1'b1, candidate_position[index]};
      end else begin
        flip_key[index] = {
          1'b0,
          (PLM_POS_W - PLM_LANE_W - 1)'(0),
          PLM_LANE_W'(index / PLM_T_MAX),
          candidate_position[index] >= UpperHalf
        };
      end
    end
  end

  // Count ones in a balanced adder tree
  function automatic rank_t count_ones(logic [Candidates-1:0] bits);
    logic [Candidates-1:0][RankW:0] sums;
    for (int unsigned index = 0; index < Candidates; index++) begin
      sums[index] = (RankW + 1)'(bits[index]);
    end
    for (int unsigned width = Candidates / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        sums[index] = sums[2*index] + sums[2*index+1];
      end
    end
    return rank_t'(sums[0]);
  endfunction

  // Merge updates per codeword and rank the codewords within their bank
  // The first valid candidate of an entry leads it. A leader's rank is the number of leaders
  // ahead of it in its bank, and every candidate takes the rank of its one leader. The ranks
  // are worked out ahead of the stage register so that the shared enable only sees registered
  // hand-over counts.
  logic [Candidates-1:0] update_leader;
  rank_t leader_bank_rank[Candidates];
  rank_t update_rank[Candidates];

  always_comb begin
    logic [Candidates-1:0] match;
    logic [Candidates-1:0] ahead;
    for (int unsigned index = 0; index < Candidates; index++) begin
      match = '0;
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        match[earlier] = derived[earlier].valid &&
            candidate_position[earlier] == candidate_position[index];
      end
      update_leader[index] = derived[index].valid && match == '0;
    end
    for (int unsigned index = 0; index < Candidates; index++) begin
      ahead = '0;
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        ahead[earlier] = update_leader[earlier] &&
            candidate_position[earlier][PLM_BANK_W-1:0] == candidate_position[index][PLM_BANK_W-1:0];
      end
      leader_bank_rank[index] = count_ones(ahead);
    end
    for (int unsigned index = 0; index < Candidates; index++) begin
      update_rank[index] = '0;
      for (int unsigned earlier = 0; earlier <= index; earlier++) begin
        update_rank[index] = update_rank[index] | (leader_bank_rank[earlier] & {RankW{
            update_leader[earlier] && candidate_position[earlier] == candidate_position[index]
        }});
      end
    end
  end

  // Merge flips per half-row and rank the half-rows
  logic [Candidates-1:0] flip_leader;
  rank_t leader_rank[Candidates];
  rank_t flip_rank[Candidates];

  always_comb begin
    logic [Candidates-1:0] match;
    logic [Candidates-1:0] ahead;
    for (int unsigned index = 0; index < Candidates; index++) begin
      match = '0;
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        match[earlier] = derived[earlier].valid && flip_key[earlier] == flip_key[index];
      end
      flip_leader[index] = derived[index].valid && match == '0;
    end
    for (int unsigned index = 0; index < Candidates; index++) begin
      ahead = '0;
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        ahead[earlier] = flip_leader[earlier];
      end
      leader_rank[index] = count_ones(ahead);
    end
    for (int unsigned index = 0; index < Candidates; index++) begin
      flip_rank[index] = '0;
      for (int unsigned earlier = 0; earlier <= index; earlier++) begin
        flip_rank[index] = flip_rank[index] | (leader_rank[earlier] & {RankW{
            flip_leader[earlier] && flip_key[earlier] == flip_key[index]
        }});
      end
    end
  end

  // Count the hand-over steps the group needs
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned LaneW = $clog2(FLIP_LANES);
  localparam int unsigned StepW = RankW - SlotW;
  localparam int unsigned Steps = 1 << StepW;
  typedef logic [StepW-1:0] step_t;

  function automatic step_t update_step(rank_t rank);
    return step_t'(rank >> SlotW);
  endfunction

  function automatic step_t flip_step(rank_t rank);
    return step_t'(rank >> LaneW);
  endfunction

  // Find the steps from the leaders alone, whose ranks cover every candidate
  // Each count is tested against every threshold at once rather than through a chain of maximum
  // stages.
  logic [Steps-1:1] update_reached;
  logic [Steps-1:1] flip_reached;
  step_t update_steps;
  step_t flip_steps;
  step_t last_step;

  always_comb begin
    update_reached = '0;
    flip_reached   = '0;
    for (int unsigned step = 1; step < Steps; step++) begin
      for (int unsigned index = 0; index < Candidates; index++) begin
        update_reached[step] = update_reached[step] ||
            (update_leader[index] && 32'(update_step(leader_bank_rank[index])) >= step);
        flip_reached[step] = flip_reached[step] ||
            (flip_leader[index] && 32'(flip_step(leader_rank[index])) >= step);
      end
    end
    update_steps = '0;
    flip_steps   = '0;
    for (int unsigned step = 1; step < Steps; step++) begin
      if (update_reached[step]) update_steps = step_t'(step);
      if (flip_reached[step]) flip_steps = step_t'(step);
    end
    last_step = update_steps > flip_steps ? update_steps : flip_steps;
  end

  // Router stage, held while its updates and flips are handed over
  logic stage_valid_q;
  plm_pair_slot_t stage_slot_q;
  plm_group_t stage_group_q;
  candidate_t stage_q[Candidates];
  rank_t stage_update_rank_q[Candidates];
  rank_t stage_flip_rank_q[Candidates];
  plm_syn_t stage_writeback_q[PLM_NDEC];
  step_t last_step_q;
  step_t step_q;

  // Pick the updates and flips of the current step
  logic [Candidates-1:0] update_select;
  logic [Candidates-1:0] flip_select;

  always_comb begin
    for (int unsigned index = 0; index < Candidates; index++) begin
      update_select[index] = stage_valid_q && stage_q[index].valid &&
          update_step(stage_update_rank_q[index]) == step_q;
      flip_select[index] = stage_valid_q && stage_q[index].valid &&
          flip_step(stage_flip_rank_q[index]) == step_q;
    end
  end

  // Freeze unless the register and flip lanes empty and the stage leaves whole
  plm_bank_op_t register_q[Banks][Slots];
  plm_flip_t flip_q[FLIP_LANES];
  logic [Banks-1:0] bank_busy;
  logic [FLIP_LANES-1:0] flip_busy;
  logic register_clears;
  logic flips_clear;
  logic load;

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      bank_busy[bank] = 1'b0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        bank_busy[bank] = bank_busy[bank] || register_q[bank][slot].valid;
      end
    end
    for (int unsigned lane = 0; lane < FLIP_LANES; lane++) flip_busy[lane] = flip_q[lane].valid;
  end

  assign register_clears = (bank_busy & ~push_ready_i) == '0;
  assign flips_clear = flip_busy == '0 || flip_ready_i;
  assign load = register_clears && flips_clear;
  assign enable_o = load && !(stage_valid_q && step_q != last_step_q);

  // Fill the router register and the flip lanes from the stage
  // Candidates of one rank share their entry or half-row, so their fields are OR-ed rather
  // than picked in order.
  plm_bank_op_t register_d[Banks][Slots];
  plm_flip_t flip_d[FLIP_LANES];

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        logic [Candidates-1:0] hit;
        for (int unsigned index = 0; index < Candidates; index++) begin
          hit[index] = update_select[index] && stage_q[index].bank == bank_t'(bank) &&
              stage_update_rank_q[index][SlotW-1:0] == SlotW'(slot);
        end
        register_d[bank][slot] = '0;
        register_d[bank][slot].valid = hit != '0;
        for (int unsigned index = 0; index < Candidates; index++) begin
          register_d[bank][slot].key = register_d[bank][slot].key |
              (stage_q[index].key & {$bits(plm_store_key_t) {hit[index]}});
          register_d[bank][slot].value = register_d[bank][slot].value ^
              (stage_q[index].delta & {$bits(plm_syn_t) {hit[index]}});
        end
      end
    end
  end

  // Decode the bit of each candidate once for every flip lane
  logic [PLM_HALF_BITS-1:0] bit_onehot[Candidates];

  always_comb begin
    for (int unsigned index = 0; index < Candidates; index++) begin
      for (int unsigned bit_index = 0; bit_index < PLM_HALF_BITS; bit_index++) begin
        bit_onehot[index][bit_index] = stage_q[index].bit_index == PLM_HALF_BIT_W'(bit_index);
      end
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < FLIP_LANES; lane++) begin
      logic [Candidates-1:0] hit;
      for (int unsigned index = 0; index < Candidates; index++) begin
        hit[index] = flip_select[index] && stage_flip_rank_q[index][LaneW-1:0] == LaneW'(lane);
      end
      flip_d[lane] = '0;
      flip_d[lane].valid = hit != '0;
      for (int unsigned index = 0; index < Candidates; index++) begin
        flip_d[lane].block = flip_d[lane].block |
            (stage_q[index].block & {PLM_BLOCK_SLOT_W{hit[index]}});
        flip_d[lane].halfrow = flip_d[lane].halfrow |
            (stage_q[index].halfrow & {PLM_HALFROW_W{hit[index]}});
        flip_d[lane].mask = flip_d[lane].mask | (bit_onehot[index] & {PLM_HALF_BITS{hit[index]}});
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned slot = 0; slot < Slots; slot++) register_q[bank][slot] <= '0;
      end
      for (int unsigned lane = 0; lane < FLIP_LANES; lane++) flip_q[lane] <= '0;
    end else begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned slot = 0; slot < Slots; slot++) begin
          if (load) begin
            register_q[bank][slot] <= register_d[bank][slot];
          end else if (push_ready_i[bank]) begin
            register_q[bank][slot].valid <= 1'b0;
          end
        end
      end
      for (int unsigned lane = 0; lane < FLIP_LANES; lane++) begin
        if (load) begin
          flip_q[lane] <= flip_d[lane];
        end else if (flip_ready_i) begin
          flip_q[lane].valid <= 1'b0;
        end
      end
    end
  end

  // Take the next group or step through the one held
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      last_step_q <= '0;
      step_q <= '0;
    end else if (enable_o) begin
      stage_valid_q <= dec_valid_i;
      last_step_q <= last_step;
      step_q <= '0;
    end else if (load) begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enable_o) begin
      stage_slot_q <= dec_info_i.slot;
      stage_group_q <= dec_info_i.group;
      stage_q <= derived;
      stage_update_rank_q <= update_rank;
      stage_flip_rank_q <= flip_rank;
      stage_writeback_q <= derived_writeback;
    end
  end

  // Write back the decoded entries as the group leaves
  assign writeback_o = enable_o && stage_valid_q;
  assign writeback_slot_o = stage_slot_q;
  assign writeback_group_o = stage_group_q;
  assign writeback_data_o = stage_writeback_q;

  assign push_o = register_q;
  assign flip_o = flip_q;
  assign stage_valid_o = stage_valid_q;
  assign register_empty_o = bank_busy == '0;
  assign flips_empty_o = flip_busy == '0;

  `PLM_ASSERT(FlipLanesFromZero, clk_i, rst_ni, $onehot0(flip_busy + 1'b1))
  `PLM_ASSERT(HeldFlipsStay, clk_i, rst_ni, flip_busy != '0 && !flip_ready_i |=> $stable(flip_busy))
  `PLM_ASSERT(T3FourthEmpty, clk_i, rst_ni, dec_valid_i |-> t3_fourth == '0)
  `PLM_ASSERT(StepInRange, clk_i, rst_ni, step_q <= last_step_q)
  `PLM_ASSERT_INIT(BankOfEitherPart, PLM_N % PLM_STORE_BANKS == 0)
  `PLM_ASSERT_INIT(GroupInOneHalf, PLM_HALF_BITS % PLM_NDEC == 0)
  `PLM_ASSERT_INIT(PartsInOtherSlots, PLM_PAIR_SLOTS > 2)
  `PLM_ASSERT_INIT(RouterSlotsFit, Slots <= Candidates && FLIP_LANES <= Candidates)
  `PLM_ASSERT_INIT(FlipLanesPowerOfTwo, FLIP_LANES == (1 << LaneW))

endmodule
