// Correction router

`include "plm_assert.svh"

module plm_corr_router
  import plm_pkg::*;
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
  localparam plm_position_syn_t PositionSyn = build_position_syn();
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

  // Split each corrected position into its update, flip and write-back share
  candidate_t derived[Candidates];
  plm_syn_t derived_writeback[PLM_NDEC];

  always_comb begin
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      logic [CodewordW-1:0] codeword;
      plm_syn_t column_delta;
      plm_syn_t row_delta;
      codeword = CodewordW'(dec_info_i.group) * CodewordW'(PLM_NDEC) + CodewordW'(lane);
      column_delta = PositionSyn[PLM_N+32'(codeword)];
      row_delta = PositionSyn[codeword];
      derived_writeback[lane] = dec_issue_i[lane];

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

        if (candidate.valid)
          derived_writeback[lane] = derived_writeback[lane] ^ PositionSyn[position];
      end
    end
  end

  function automatic logic same_entry(bank_t lhs_bank, plm_store_key_t lhs_key, bank_t rhs_bank,
                                      plm_store_key_t rhs_key);
    return lhs_bank == rhs_bank && lhs_key == rhs_key;
  endfunction

  function automatic logic same_halfrow(
      plm_block_slot_t lhs_block, logic [PLM_HALFROW_W-1:0] lhs_halfrow, plm_block_slot_t rhs_block,
      logic [PLM_HALFROW_W-1:0] rhs_halfrow);
    return lhs_block == rhs_block && lhs_halfrow == rhs_halfrow;
  endfunction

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
    logic [Candidates-1:0] ahead;
    for (int unsigned index = 0; index < Candidates; index++) begin
      update_leader[index] = derived[index].valid;
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        if (derived[earlier].valid && same_entry(
                derived[earlier].bank, derived[earlier].key, derived[index].bank, derived[index].key
            ))
          update_leader[index] = 1'b0;
      end
    end
    for (int unsigned index = 0; index < Candidates; index++) begin
      ahead = '0;
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        ahead[earlier] = update_leader[earlier] && derived[earlier].bank == derived[index].bank;
      end
      leader_bank_rank[index] = count_ones(ahead);
    end
    for (int unsigned index = 0; index < Candidates; index++) begin
      update_rank[index] = '0;
      for (int unsigned earlier = 0; earlier <= index; earlier++) begin
        if (update_leader[earlier] && same_entry(
                derived[earlier].bank, derived[earlier].key, derived[index].bank, derived[index].key
            )) begin
          update_rank[index] = update_rank[index] | leader_bank_rank[earlier];
        end
      end
    end
  end

  // Merge flips per half-row and rank the half-rows
  logic [Candidates-1:0] flip_leader;
  rank_t leader_rank[Candidates];
  rank_t flip_rank[Candidates];

  always_comb begin
    logic [Candidates-1:0] ahead;
    for (int unsigned index = 0; index < Candidates; index++) begin
      flip_leader[index] = derived[index].valid;
      for (int unsigned earlier = 0; earlier < index; earlier++) begin
        if (derived[earlier].valid && same_halfrow(
                derived[earlier].block,
                derived[earlier].halfrow,
                derived[index].block,
                derived[index].halfrow
            ))
          flip_leader[index] = 1'b0;
      end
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
        if (flip_leader[earlier] && same_halfrow(
                derived[earlier].block,
                derived[earlier].halfrow,
                derived[index].block,
                derived[index].halfrow
            )) begin
          flip_rank[index] = flip_rank[index] | leader_rank[earlier];
        end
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
        if (update_leader[index] && 32'(update_step(leader_bank_rank[index])) >= step) begin
          update_reached[step] = 1'b1;
        end
        if (flip_leader[index] && 32'(flip_step(leader_rank[index])) >= step) begin
          flip_reached[step] = 1'b1;
        end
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
        register_d[bank][slot] = '0;
        for (int unsigned index = 0; index < Candidates; index++) begin
          if (update_select[index] && stage_q[index].bank == bank_t'(bank) &&
              stage_update_rank_q[index][SlotW-1:0] == SlotW'(slot)) begin
            register_d[bank][slot].valid = 1'b1;
            register_d[bank][slot].key   = register_d[bank][slot].key | stage_q[index].key;
            register_d[bank][slot].value = register_d[bank][slot].value ^ stage_q[index].delta;
          end
        end
      end
    end
    for (int unsigned lane = 0; lane < FLIP_LANES; lane++) begin
      flip_d[lane] = '0;
      for (int unsigned index = 0; index < Candidates; index++) begin
        if (flip_select[index] && stage_flip_rank_q[index][LaneW-1:0] == LaneW'(lane)) begin
          flip_d[lane].valid = 1'b1;
          flip_d[lane].block = flip_d[lane].block | stage_q[index].block;
          flip_d[lane].halfrow = flip_d[lane].halfrow | stage_q[index].halfrow;
          flip_d[lane].mask[stage_q[index].bit_index] = 1'b1;
        end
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

  // The decoder has already applied the code
  logic unused_code;
  assign unused_code = dec_info_i.code;

  `PLM_ASSERT(FlipLanesFromZero, clk_i, rst_ni, $onehot0(flip_busy + 1'b1))
  `PLM_ASSERT(HeldFlipsStay, clk_i, rst_ni, flip_busy != '0 && !flip_ready_i |=> $stable(flip_busy))
  `PLM_ASSERT(StepInRange, clk_i, rst_ni, step_q <= last_step_q)
  `PLM_ASSERT_INIT(RouterSlotsFit, Slots <= Candidates && FLIP_LANES <= Candidates)
  `PLM_ASSERT_INIT(FlipLanesPowerOfTwo, FLIP_LANES == (1 << LaneW))

endmodule
