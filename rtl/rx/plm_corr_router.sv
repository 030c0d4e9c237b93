// Correction router

`include "plm_assert.svh"

module plm_corr_router
  import plm_pkg::*;
  import plm_gf_pkg::*;
  import plm_wm_pkg::*;
  import plm_rx_decode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic boundary_i,
    input plm_pair_slot_t forming_pair_i,
    input logic dec_valid_i,
    input plm_dec_group_t dec_group_i,
    output logic [PLM_ROUTER_FIFO_W-1:0] credit_return_o,
    output logic [PLM_ROUTER_FIFO_W-1:0] retire_o,
    output logic [PLM_ROUTER_FIFO_W-1:0] backlog_o,
    output plm_writeback_t writeback_o,
    output plm_bank_op_t upd_o[PLM_STORE_BANKS][PLM_ROUTE_K],
    input logic [PLM_STORE_BANKS-1:0] upd_room_i,
    input logic [PLM_STORE_BANKS-1:0][PLM_LEVELS-1:0] upd_level_i,
    output plm_flip_entry_t flip_o[PLM_FLIP_BANKS][PLM_ROUTE_K],
    input logic [PLM_FLIP_BANKS-1:0] flip_room_i,
    input logic [PLM_FLIP_BANKS-1:0][PLM_LEVELS-1:0] flip_level_i,
    output logic cut_o,
    output logic [PLM_ROUTER_FIFO_W-1:0] drop_o,
    output logic hold_o,
    output logic extra_o
);

  localparam int unsigned Candidates = PLM_CANDIDATES;
  localparam int unsigned CandidateW = $clog2(Candidates);
  localparam int unsigned IndexW = $clog2(PLM_T_MAX);
  localparam int unsigned Depth = PLM_ROUTER_FIFO_DEPTH;
  localparam int unsigned K = PLM_ROUTE_K;
  localparam int unsigned FlipK = PLM_ROUTE_K;

  // Use PLM_STORE_K of the write ports of each store bank
  // A pass at the target error rates then needs at most five extra router cycles in the long
  // runs (make test-long), and the selection and delta logic of the fourth port are saved.
  localparam int unsigned StoreK = PLM_STORE_K;
  localparam int unsigned FewestK = StoreK < FlipK ? StoreK : FlipK;
  localparam int unsigned MostK = StoreK > FlipK ? StoreK : FlipK;
  localparam int unsigned SlotW = $clog2(MostK);
  localparam int unsigned RankW = $clog2(Candidates);
  localparam int unsigned Steps = (Candidates + FewestK - 1) / FewestK;
  localparam int unsigned StepW = $clog2(Steps);
  localparam int unsigned TargetW = PLM_ROW_W;
  localparam int unsigned HalfGroups = PLM_GROUP_CYCLES / 2;
  localparam int unsigned T3Positions = 3;
  localparam logic [PLM_PAIR_SLOT_W:0] RingStep = 1;
  localparam logic [PLM_PAIR_SLOT_W:0] RingBack = (PLM_PAIR_SLOT_W + 1)'(PLM_PAIR_SLOTS - 1);

  typedef logic [CandidateW-1:0] candidate_t;
  typedef logic [RankW-1:0] rank_t;
  typedef logic [StepW-1:0] step_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [TargetW-1:0] target_t;
  typedef logic [$clog2(StoreK + 1)-1:0] store_most_t;
  typedef logic [$clog2(FlipK + 1)-1:0] flip_most_t;

  // Cycle and write port of the entry of each rank within its bank
  typedef struct packed {
    step_t step;
    slot_t slot;
  } place_t;

  typedef place_t [Candidates-1:0] place_table_t;

  function automatic place_table_t build_places(int unsigned ports);
    for (int unsigned rank = 0; rank < Candidates; rank++) begin
      build_places[rank].step = step_t'(rank / ports);
      build_places[rank].slot = slot_t'(rank % ports);
    end
  endfunction

  localparam place_table_t StorePlace = build_places(StoreK);
  localparam place_table_t FlipPlace = build_places(FlipK);

  // Group fields the stages carry along
  typedef struct packed {
    plm_pair_slot_t  slot;
    plm_group_t      group;
    plm_block_slot_t older_block;
    plm_block_slot_t newer_block;
  } info_t;

  // Write-back of a group, presented when the group starts to scatter
  typedef struct packed {
    logic [PLM_NDEC-1:0]     lanes;
    logic [PLM_NDEC-1:0]     plain;
    plm_syn_t [PLM_NDEC-1:0] value;
  } writeback_t;

  // Input FIFO entry, candidate c is position c mod 4 of lane c / 4
  typedef struct packed {
    info_t                                info;
    writeback_t                           writeback;
    logic [Candidates-1:0]                valid;
    logic [Candidates-1:0][PLM_POS_W-1:0] position;
  } entry_t;

  // Candidate after the position compare
  // A row-part candidate (part set) targets codeword position - 480 of the next pair, a column
  // part candidate codeword position of the previous pair. lead names the first candidate of
  // the same position, which is the candidate itself for a leader.
  typedef struct packed {
    logic       valid;
    logic       part;
    target_t    target;
    logic       leader;
    candidate_t lead;
  } derived_t;

  // Candidate with its ranks in its store bank and window bank
  typedef struct packed {
    logic                       valid;
    logic                       part;
    target_t                    target;
    place_t                     store_place;
    plm_wm_bank_t               flip_bank;
    place_t                     flip_place;
    logic [PLM_FLIP_BYTE_W-1:0] row_byte;
  } ranked_t;

  typedef plm_syn_t [PLM_NDEC-1:0] lane_syn_t;

  // Build the syndromes of the crossing position of each lane in group 0
  function automatic lane_syn_t build_lane_syn(int unsigned first_degree);
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      build_lane_syn[lane] = syn_of_degree(first_degree - lane);
    end
  endfunction

  localparam lane_syn_t ColumnBase = build_lane_syn(PLM_N - 1);
  localparam lane_syn_t RowBase = build_lane_syn(PLM_CW_LEN - 1);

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

  // Form the write-back of the decoded entries as the group arrives
  // A T4 lane and S1 to S5 of a T3 lane are corrected to zero, so w equals the issue value
  // there. Only S7 of a T3 lane needs the powers of its at most three positions.
  writeback_t writeback_d;
  logic [PLM_NDEC-1:0] t3_fourth;
  logic [PLM_NDEC-1:0] lane_repeats;
  logic [PLM_NDEC-1:0] count_differs;

  always_comb begin
    writeback_d = '0;
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      plm_dec_result_t result;
      logic corrected;
      plm_syn_t issue;
      plm_syn_t fixed;
      result = dec_group_i.result[lane];
      corrected = result.status == PLM_DEC_CORRECTED;
      issue = dec_group_i.issue[lane];

      // Form the syndromes of the corrected positions
      fixed = issue;
      if (dec_group_i.info.code == PLM_CODE_T3) begin
        fixed.s7 = '0;
        for (int unsigned index = 0; index < T3Positions; index++) begin
          if (result.pos_valid[index]) fixed.s7 = fixed.s7 ^ position_seventh(result.pos[index]);
        end
      end
      writeback_d.lanes[lane] = corrected;
      writeback_d.plain[lane] = !dec_group_i.merged[lane];
      writeback_d.value[lane] = dec_group_i.merged[lane] ? fixed : issue ^ fixed;

      // Check the result encoding the router relies on
      t3_fourth[lane] = dec_group_i.info.code == PLM_CODE_T3 && corrected &&
          result.pos_valid[PLM_T_MAX-1];
      count_differs[lane] = corrected && result.pos_valid != PLM_T_MAX'((1 << result.count) - 1);
      lane_repeats[lane] = 1'b0;
      for (int unsigned index = 0; index < PLM_T_MAX; index++) begin
        for (int unsigned other = 0; other < index; other++) begin
          if (corrected && result.pos_valid[index] && result.pos_valid[other] &&
              result.pos[index] == result.pos[other]) begin
            lane_repeats[lane] = 1'b1;
          end
        end
      end
    end
  end

  // Keep only the positions of corrected lanes
  entry_t entry_in;

  always_comb begin
    entry_in.info.slot = dec_group_i.info.slot;
    entry_in.info.group = dec_group_i.info.group;
    entry_in.info.older_block = dec_group_i.info.older_block;
    entry_in.info.newer_block = dec_group_i.info.newer_block;
    entry_in.writeback = writeback_d;
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      for (int unsigned index = 0; index < PLM_T_MAX; index++) begin
        entry_in.valid[lane*PLM_T_MAX+index] = dec_group_i.result[lane].status ==
            PLM_DEC_CORRECTED && dec_group_i.result[lane].pos_valid[index];
        entry_in.position[lane*PLM_T_MAX+index] = dec_group_i.result[lane].pos[index];
      end
    end
  end

  // Flow control between the FIFO, the two stage registers and the scatter
  // The scatter steps through the group held in stage B while the room flags allow, and stage B
  // takes the next group in the cycle of the last step. An empty stage fills even while held.
  logic hold_q;
  logic a_valid_q;
  logic b_valid_q;
  step_t step_q;
  step_t last_step_q;
  logic [PLM_ROUTER_FIFO_W-1:0] fifo_count;
  logic b_last;
  logic emit;
  logic b_free;
  logic a_free;
  logic pop;
  logic drop;
  logic cut_q;
  logic refuse;
  logic [PLM_ROUTER_FIFO_W-1:0] dropped;

  assign b_last = step_q == last_step_q;
  assign emit = b_valid_q && !hold_q && !drop;
  assign b_free = !b_valid_q || drop || (b_last && !hold_q);
  assign a_free = !a_valid_q || b_free;
  assign pop = fifo_count != '0 && a_free && !drop;

  // Refuse the groups that arrive once the pass is cut, and those of the cut cycle
  assign refuse = dec_valid_i && (cut_q || drop);
  assign dropped = (drop ? PLM_ROUTER_FIFO_W'(1) + PLM_ROUTER_FIFO_W'(a_valid_q) + fifo_count : '0) +
      PLM_ROUTER_FIFO_W'(refuse);

  // Input FIFO in a register file, never refused
  entry_t head;

  plm_route_fifo #(
      .DEPTH(Depth),
      .WIDTH($bits(entry_t))
  ) u_route_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (dec_valid_i && !refuse),
      .push_data_i(entry_in),
      .pop_i      (pop),
      .flush_i    (drop),
      .count_o    (fifo_count),
      .head_o     (head)
  );

  // Return the credits of a flushed FIFO and of refused groups at once
  assign credit_return_o = PLM_ROUTER_FIFO_W'(pop) + (drop ? fifo_count : '0) +
      PLM_ROUTER_FIFO_W'(refuse);

  // Stage A: derive the candidates and compare positions
  // Updates of one store entry name one position, because the bank count divides 480 and the
  // two parts cross into different pair slots. Positions within a lane differ, so at most one
  // candidate of each earlier lane can match, and the first matching lane names the leader.
  derived_t derived[Candidates];

  always_comb begin
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      for (int unsigned index = 0; index < PLM_T_MAX; index++) begin
        logic [PLM_POS_W-1:0] position;
        logic [PLM_NDEC-1:0] lane_match;
        logic [PLM_NDEC-1:0][IndexW-1:0] match_index;
        int unsigned candidate;
        candidate = lane * PLM_T_MAX + index;
        position = head.position[candidate];

        // Compare with every candidate of the earlier lanes
        lane_match = '0;
        match_index = '0;
        for (int unsigned earlier = 0; earlier < lane; earlier++) begin
          for (int unsigned other = 0; other < PLM_T_MAX; other++) begin
            if (head.valid[earlier*PLM_T_MAX+other] &&
                head.position[earlier*PLM_T_MAX+other] == position) begin
              lane_match[earlier]  = 1'b1;
              match_index[earlier] = IndexW'(other);
            end
          end
        end

        // Point at the first matching lane
        derived[candidate].lead = candidate_t'(candidate);
        for (int earlier = int'(lane) - 1; earlier >= 0; earlier--) begin
          if (lane_match[earlier]) begin
            derived[candidate].lead = {PLM_LANE_W'(earlier), match_index[earlier]};
          end
        end

        derived[candidate].valid = head.valid[candidate];
        derived[candidate].part = position >= PLM_POS_W'(PLM_N);
        derived[candidate].target = derived[candidate].part ?
            target_t'(position - PLM_POS_W'(PLM_N)) : target_t'(position);
        derived[candidate].leader = head.valid[candidate] && lane_match == '0;
      end
    end
  end

  info_t a_info_q;
  writeback_t a_writeback_q;
  derived_t [Candidates-1:0] a_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (a_free) begin
      a_valid_q <= pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_free) begin
      a_info_q <= head.info;
      a_writeback_q <= head.writeback;
      for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
        a_q[candidate] <= derived[candidate];
      end
    end
  end

  // Stage B: locate each candidate in its store bank and window bank
  // A column-part flip of position p sits in half-row 2p + h of the older block, h set for the
  // upper 30 groups, at byte group mod 30. A row-part flip of lane l sits in half-row
  // 2 (8 group + l) + h' of the newer block, h' set for a target of 240 or more.
  logic [PLM_BANK_W-1:0] store_bank[Candidates];
  plm_wm_bank_t flip_bank[Candidates];
  logic [PLM_FLIP_BYTE_W-1:0] row_byte[Candidates];
  logic [Candidates-1:0] flip_leader;

  always_comb begin
    for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
      target_t target;
      logic upper;
      target_t half_target;
      plm_wm_halfrow_t halfrow;
      target = a_q[candidate].target;
      upper = target >= target_t'(PLM_HALF_BITS);
      half_target = upper ? target - target_t'(PLM_HALF_BITS) : target;
      store_bank[candidate] = plm_store_bank(target);
      row_byte[candidate] = PLM_FLIP_BYTE_W'(half_target >> $clog2(PLM_FLIP_MASK_W));
      if (a_q[candidate].part) begin
        halfrow = {a_info_q.group, PLM_LANE_W'(candidate / PLM_T_MAX), upper};
        flip_bank[candidate] = plm_wm_bank(a_info_q.newer_block[0], halfrow);
      end else begin
        halfrow = {target, a_info_q.group >= plm_group_t'(HalfGroups)};
        flip_bank[candidate] = plm_wm_bank(a_info_q.older_block[0], halfrow);
      end
      flip_leader[candidate] = a_q[candidate].valid &&
          (a_q[candidate].part || a_q[candidate].leader);
    end
  end

  // Rank the leaders within their banks by counting the leaders ahead
  rank_t leader_store_rank[Candidates];
  rank_t leader_flip_rank [Candidates];

  always_comb begin
    for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
      logic [Candidates-1:0] store_ahead;
      logic [Candidates-1:0] flip_ahead;
      store_ahead = '0;
      flip_ahead  = '0;
      for (int unsigned earlier = 0; earlier < candidate; earlier++) begin
        store_ahead[earlier] = a_q[earlier].leader && store_bank[earlier] == store_bank[candidate];
        flip_ahead[earlier]  = flip_leader[earlier] && flip_bank[earlier] == flip_bank[candidate];
      end
      leader_store_rank[candidate] = count_ones(store_ahead);
      leader_flip_rank[candidate]  = count_ones(flip_ahead);
    end
  end

  // Give every follower the rank of its leader
  ranked_t ranked[Candidates];

  always_comb begin
    for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
      ranked[candidate].valid = a_q[candidate].valid;
      ranked[candidate].part = a_q[candidate].part;
      ranked[candidate].target = a_q[candidate].target;
      ranked[candidate].store_place = StorePlace[leader_store_rank[a_q[candidate].lead]];
      ranked[candidate].flip_bank = flip_bank[candidate];
      ranked[candidate].flip_place = FlipPlace[a_q[candidate].part ?
          leader_flip_rank[candidate] : leader_flip_rank[a_q[candidate].lead]];
      ranked[candidate].row_byte = row_byte[candidate];
    end
  end

  // Find the cycles the group needs from the fullest bank
  // Each leader is tested against every step at once rather than through a chain of maximum
  // stages.
  logic [Steps-1:0] reached;
  step_t last_step;

  always_comb begin
    reached = '0;
    for (int unsigned step = 1; step < Steps; step++) begin
      for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
        if ((a_q[candidate].leader && int'(leader_store_rank[candidate]) >= step * StoreK) ||
            (flip_leader[candidate] && int'(leader_flip_rank[candidate]) >= step * FlipK)) begin
          reached[step] = 1'b1;
        end
      end
    end
    last_step = '0;
    for (int unsigned step = 1; step < Steps; step++) begin
      if (reached[step]) last_step = step_t'(step);
    end
  end

  // Find the most entries one step of the group sends to one bank
  store_most_t store_most;
  flip_most_t  flip_most;

  always_comb begin
    store_most = '0;
    flip_most  = '0;
    for (int unsigned count = 1; count <= StoreK; count++) begin
      for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
        if (a_q[candidate].leader && int'(leader_store_rank[candidate]) >= count - 1) begin
          store_most = store_most_t'(count);
        end
      end
    end
    for (int unsigned count = 1; count <= FlipK; count++) begin
      for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
        if (flip_leader[candidate] && int'(leader_flip_rank[candidate]) >= count - 1) begin
          flip_most = flip_most_t'(count);
        end
      end
    end
  end

  // Scale the crossing syndromes of each lane by the group
  plm_syn_t  group_factor;
  lane_syn_t column_delta;
  lane_syn_t row_delta;

  assign group_factor = PLM_GROUP_SYN[a_info_q.group];

  always_comb begin
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      column_delta[lane] = syn_scale(group_factor, ColumnBase[lane]);
      row_delta[lane] = syn_scale(group_factor, RowBase[lane]);
    end
  end

  info_t b_info_q;
  writeback_t b_writeback_q;
  store_most_t b_store_most_q;
  flip_most_t b_flip_most_q;
  ranked_t [Candidates-1:0] b_q;
  lane_syn_t b_column_delta_q;
  lane_syn_t b_row_delta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      step_q <= '0;
      last_step_q <= '0;
    end else if (b_free) begin
      b_valid_q <= a_valid_q && !drop;
      step_q <= '0;
      last_step_q <= last_step;
    end else if (emit) begin
      step_q <= step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_free) begin
      b_info_q <= a_info_q;
      b_writeback_q <= a_writeback_q;
      b_store_most_q <= store_most;
      b_flip_most_q <= flip_most;
      for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
        b_q[candidate] <= ranked[candidate];
      end
      b_column_delta_q <= column_delta;
      b_row_delta_q <= row_delta;
    end
  end

  // Scatter: pick the candidates of the current step
  logic [Candidates-1:0] store_now;
  logic [Candidates-1:0] flip_now;
  logic [Candidates-1:0] row_part;
  plm_pair_slot_t previous_slot;
  plm_pair_slot_t next_slot;
  logic [PLM_FLIP_BYTE_W-1:0] column_byte;

  always_comb begin
    for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
      store_now[candidate] = b_q[candidate].valid && b_q[candidate].store_place.step == step_q;
      flip_now[candidate]  = b_q[candidate].valid && b_q[candidate].flip_place.step == step_q;
      row_part[candidate]  = b_q[candidate].part;
    end
  end

  assign previous_slot = pair_slot_add(b_info_q.slot, RingBack);
  assign next_slot = pair_slot_add(b_info_q.slot, RingStep);
  assign column_byte = b_info_q.group >= plm_group_t'(HalfGroups) ?
      PLM_FLIP_BYTE_W'(b_info_q.group - plm_group_t'(HalfGroups)) :
      PLM_FLIP_BYTE_W'(b_info_q.group);

  // Fill each store bank write port from the candidates of its rank
  // Candidates of one position share their rank, so their fields are OR-ed and their lanes
  // collected. The delta is formed from the lanes after the selection, which keeps the
  // selection to five bits of each candidate.
  plm_bank_op_t upd_d[PLM_STORE_BANKS][K];

  always_comb begin
    upd_d = '{default: '0};
    for (int unsigned bank = 0; bank < PLM_STORE_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < StoreK; slot++) begin
        logic [Candidates-1:0] hit;
        logic [PLM_NDEC-1:0] lanes;
        logic part;
        plm_store_row_t row;
        plm_syn_t value;
        for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
          hit[candidate] = store_now[candidate] && plm_store_bank(b_q[candidate].target) ==
              PLM_BANK_W'(bank) && b_q[candidate].store_place.slot == slot_t'(slot);
        end
        for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
          lanes[lane] = hit[lane*PLM_T_MAX+:PLM_T_MAX] != '0;
        end
        part = (hit & row_part) != '0;
        row  = '0;
        for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
          if (hit[candidate]) begin
            row = row | plm_store_row(b_q[candidate].target);
          end
        end
        value = '0;
        for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
          if (lanes[lane]) begin
            value = value ^ (part ? b_row_delta_q[lane] : b_column_delta_q[lane]);
          end
        end
        upd_d[bank][slot].valid = hit != '0;
        upd_d[bank][slot].key.slot = part ? next_slot : previous_slot;
        upd_d[bank][slot].key.row = row;
        upd_d[bank][slot].value = value;
      end
    end
  end

  // Fill each window bank write port from the candidates of its rank
  // The bank fixes the low half-row bits of every entry it can hold, so only the upper target
  // bits of a column-part entry and the byte of a row-part entry are selected. Row-part flips
  // reach bank b from lane (b / 2) mod 8 only.
  plm_flip_entry_t flip_d[PLM_FLIP_BANKS][K];

  always_comb begin
    flip_d = '{default: '0};
    for (int unsigned bank = 0; bank < PLM_FLIP_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < FlipK; slot++) begin
        logic [Candidates-1:0] hit;
        logic [PLM_NDEC-1:0] lanes;
        logic [PLM_WM_BANK_W-1:0] bank_bits;
        int unsigned row_lane;
        logic is_row;
        logic [TargetW-5:0] column_upper;
        logic [PLM_FLIP_BYTE_W-1:0] byte_index;
        logic [$clog2(PLM_FLIP_MASK_W)-1:0] bit_index;
        bank_bits = PLM_WM_BANK_W'(bank);
        row_lane  = (bank / 2) % PLM_NDEC;
        for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
          hit[candidate] = flip_now[candidate] &&
              b_q[candidate].flip_bank == bank_bits &&
              b_q[candidate].flip_place.slot == slot_t'(slot);
        end
        for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
          lanes[lane] = hit[lane*PLM_T_MAX+:PLM_T_MAX] != '0;
        end
        column_upper = '0;
        for (int unsigned candidate = 0; candidate < Candidates; candidate++) begin
          if (hit[candidate] && !row_part[candidate]) begin
            column_upper = column_upper | b_q[candidate].target[TargetW-1:4];
          end
        end
        is_row = 1'b0;
        byte_index = '0;
        bit_index = '0;
        for (int unsigned index = 0; index < PLM_T_MAX; index++) begin
          if (hit[row_lane*PLM_T_MAX+index] && row_part[row_lane*PLM_T_MAX+index]) begin
            is_row = 1'b1;
            byte_index = byte_index | b_q[row_lane*PLM_T_MAX+index].row_byte;
            bit_index = bit_index | b_q[row_lane*PLM_T_MAX+index].target[2:0];
          end
        end
        flip_d[bank][slot].valid = hit != '0;
        if (is_row) begin
          flip_d[bank][slot].block = b_info_q.newer_block;
          flip_d[bank][slot].halfrow = {b_info_q.group, bank_bits[3:1], bank_bits[0]};
          flip_d[bank][slot].byte_index = byte_index;
          flip_d[bank][slot].mask = PLM_FLIP_MASK_W'(1) << bit_index;
        end else begin
          flip_d[bank][slot].block = b_info_q.older_block;
          flip_d[bank][slot].halfrow = {
            column_upper, bank_bits[4] ^ b_info_q.older_block[0], bank_bits[3:1], bank_bits[0]
          };
          flip_d[bank][slot].byte_index = column_byte;
          flip_d[bank][slot].mask = lanes;
        end
      end
    end
  end

  // Register the write ports, empty while held
  logic [PLM_STORE_BANKS-1:0][K-1:0] upd_valid_q;
  plm_store_key_t [PLM_STORE_BANKS-1:0][K-1:0] upd_key_q;
  plm_syn_t [PLM_STORE_BANKS-1:0][K-1:0] upd_value_q;
  logic [PLM_FLIP_BANKS-1:0][K-1:0] flip_valid_q;
  plm_block_slot_t [PLM_FLIP_BANKS-1:0][K-1:0] flip_block_q;
  logic [PLM_FLIP_BANKS-1:0][K-1:0][PLM_HALFROW_W-1:0] flip_halfrow_q;
  logic [PLM_FLIP_BANKS-1:0][K-1:0][PLM_FLIP_BYTE_W-1:0] flip_byte_q;
  logic [PLM_FLIP_BANKS-1:0][K-1:0][PLM_FLIP_MASK_W-1:0] flip_mask_q;
  logic [PLM_ROUTER_FIFO_W-1:0] retire_q;
  logic [PLM_ROUTER_FIFO_W-1:0] dropped_q;
  logic extra_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q <= '0;
      flip_valid_q <= '0;
      retire_q <= '0;
      dropped_q <= '0;
      extra_q <= 1'b0;
    end else begin
      for (int unsigned bank = 0; bank < PLM_STORE_BANKS; bank++) begin
        for (int unsigned slot = 0; slot < K; slot++) begin
          upd_valid_q[bank][slot] <= emit && upd_d[bank][slot].valid;
        end
      end
      for (int unsigned bank = 0; bank < PLM_FLIP_BANKS; bank++) begin
        for (int unsigned slot = 0; slot < K; slot++) begin
          flip_valid_q[bank][slot] <= emit && flip_d[bank][slot].valid;
        end
      end
      retire_q  <= PLM_ROUTER_FIFO_W'(emit && b_last) + dropped;
      dropped_q <= dropped;
      extra_q   <= emit && step_q != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < PLM_STORE_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < K; slot++) begin
        upd_key_q[bank][slot]   <= upd_d[bank][slot].key;
        upd_value_q[bank][slot] <= upd_d[bank][slot].value;
      end
    end
    for (int unsigned bank = 0; bank < PLM_FLIP_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < K; slot++) begin
        flip_block_q[bank][slot]   <= flip_d[bank][slot].block;
        flip_halfrow_q[bank][slot] <= flip_d[bank][slot].halfrow;
        flip_byte_q[bank][slot]    <= flip_d[bank][slot].byte_index;
        flip_mask_q[bank][slot]    <= flip_d[bank][slot].mask;
      end
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < PLM_STORE_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < K; slot++) begin
        upd_o[bank][slot].valid = upd_valid_q[bank][slot];
        upd_o[bank][slot].key   = upd_key_q[bank][slot];
        upd_o[bank][slot].value = upd_value_q[bank][slot];
      end
    end
    for (int unsigned bank = 0; bank < PLM_FLIP_BANKS; bank++) begin
      for (int unsigned slot = 0; slot < K; slot++) begin
        flip_o[bank][slot].valid      = flip_valid_q[bank][slot];
        flip_o[bank][slot].block      = flip_block_q[bank][slot];
        flip_o[bank][slot].halfrow    = flip_halfrow_q[bank][slot];
        flip_o[bank][slot].byte_index = flip_byte_q[bank][slot];
        flip_o[bank][slot].mask       = flip_mask_q[bank][slot];
      end
    end
  end

  // Present the write-back with the first scatter step
  // A dropped group never scatters, so it leaves no write-back in the store.
  logic first_step;
  logic writeback_valid_q;
  plm_pair_slot_t writeback_slot_q;
  plm_group_t writeback_group_q;
  writeback_t writeback_q;

  assign first_step = emit && step_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_valid_q <= 1'b0;
    end else begin
      writeback_valid_q <= first_step && b_writeback_q.lanes != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_step) begin
      writeback_slot_q  <= b_info_q.slot;
      writeback_group_q <= b_info_q.group;
      writeback_q       <= b_writeback_q;
    end
  end

  assign writeback_o.valid = writeback_valid_q;
  assign writeback_o.slot = writeback_slot_q;
  assign writeback_o.group = writeback_group_q;
  assign writeback_o.lane_valid = writeback_q.lanes;
  assign writeback_o.plain = writeback_q.plain;
  assign writeback_o.value = writeback_q.value;

  assign retire_o = retire_q;
  assign extra_o = extra_q;
  assign hold_o = hold_q && b_valid_q;

  // Hold on any low room flag, sampled into one register
  // A write presented in cycle y was loaded while hold_q was low in cycle y-1, so every flag
  // was high in cycle y-2, when its bank had at least its room mark free. Between that flag and
  // the write the bank takes only the writes of cycles y-2, y-1 and y, which PLM_ROOM_MARK and
  // PLM_STORE_ROOM_MARK cover.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b1;
    end else begin
      hold_q <= upd_room_i != '1 || flip_room_i != '1;
    end
  end

  // Admit a group at its first scatter step only if it ends in time
  // Every admitted group must finish scattering before a boundary 449 cycles after the last
  // one, so that the next pass starts with the loop empty. A group of the three oldest pairs
  // must also have its store updates applied, because they change the pairs summarized at the
  // boundary, and a group of the departing pair or the pair after it its flips, because the
  // deframer reads their blocks from then on. The first group that fails is dropped together
  // with every group behind it, and later arrivals of the pass are refused, so the applied
  // groups stay a prefix of the issue order and a cut costs no time.
  //
  // The router holds only while some bank FIFO is above its room mark. Entries reach a bank in
  // order, so only those after the first mark-many can lift it above the mark, and each such
  // entry keeps it there for one service interval, 2 cycles in a store bank and 3 in a window
  // bank, and the hold follows two cycles later. A store bank can fall PLM_STORE_LAG cycles
  // behind its interval, so its hold and its settle time each take that lag once. The entries
  // counted are the fill at the end of the cycle two before the decision, taken as the lowest
  // level mark that every bank is at or below, the entries of the two emits since, each weighed
  // at the most its step sends to one bank, and the group's own steps before its last. The fill
  // never exceeds the FIFO depth.
  //
  // A group is judged in every cycle in which it could take its first step. While the router
  // holds, it is dropped only from cycle ScatterLimit on, because the bound taken during a hold
  // counts the fill before the hold and the group is judged again, on fresher levels, when the
  // hold ends.
  localparam int unsigned CycleW = $clog2(PLM_WORDS + 1);
  localparam int unsigned ScatterLimit = PLM_WORDS - 3;
  localparam int unsigned SettleLimit = PLM_WORDS - 1 - PLM_CUT_MARGIN;
  localparam int unsigned StoreMark = PLM_UPD_FIFO_DEPTH - PLM_STORE_ROOM_MARK;
  localparam int unsigned FlipMark = PLM_FLIP_FIFO_DEPTH - PLM_ROOM_MARK;
  localparam logic [CycleW-1:0] CycleMax = '1;

  function automatic int unsigned hold_bound(int unsigned held, int unsigned mark,
                                             int unsigned service, int unsigned lag);
    return held > mark ? service * (held - mark) + lag : 0;
  endfunction

  logic [CycleW-1:0] cycle_q;
  logic [CycleW-1:0] cycle_d;
  logic [PLM_LEVELS-1:0] store_level;
  logic [PLM_LEVELS-1:0] flip_level;
  store_most_t store_emitted_q;
  flip_most_t flip_emitted_q;
  store_most_t store_emitted;
  flip_most_t flip_emitted;
  store_most_t store_pending;
  flip_most_t flip_pending;
  logic [Steps-1:0] scatter_fits_d;
  logic [Steps-1:0] store_fits_d;
  logic [Steps-1:0] flip_fits_d;
  logic [Steps-1:0] scatter_fits_q;
  logic [Steps-1:0] store_fits_q;
  logic [Steps-1:0] flip_fits_q;
  plm_pair_slot_t departing_q;
  logic judge_held_q;
  logic summarized;
  logic flipped_read;
  logic fits;

  always_comb begin
    if (boundary_i) cycle_d = CycleW'(1);
    else if (cycle_q != CycleMax) cycle_d = cycle_q + 1'b1;
    else cycle_d = cycle_q;
  end

  // Take the level of the fullest bank of each kind
  always_comb begin
    store_level = '1;
    flip_level  = '1;
    for (int unsigned bank = 0; bank < PLM_STORE_BANKS; bank++) begin
      store_level &= upd_level_i[bank];
    end
    for (int unsigned bank = 0; bank < PLM_FLIP_BANKS; bank++) begin
      flip_level &= flip_level_i[bank];
    end
  end

  // Weigh an emit at the most entries its step sends to one bank
  assign store_emitted = last_step_q != '0 ? store_most_t'(StoreK) : b_store_most_q;
  assign flip_emitted  = last_step_q != '0 ? flip_most_t'(FlipK) : b_flip_most_q;
  assign store_pending = b_valid_q ? store_emitted : '0;
  assign flip_pending  = b_valid_q ? flip_emitted : '0;

  // Test every step count against the next cycle
  always_comb begin
    int unsigned store_held;
    int unsigned flip_held;
    int unsigned store_before;
    int unsigned flip_before;
    int unsigned store_after;
    int unsigned flip_after;
    int unsigned scatter_end;
    store_held = PLM_UPD_FIFO_DEPTH;
    flip_held  = PLM_FLIP_FIFO_DEPTH;
    for (int level = PLM_LEVELS - 1; level >= 0; level--) begin
      if (store_level[level]) store_held = plm_store_level_mark(level);
      if (flip_level[level]) flip_held = plm_flip_level_mark(level);
    end
    store_held = store_held + 32'(store_emitted_q) + 32'(store_pending);
    flip_held  = flip_held + 32'(flip_emitted_q) + 32'(flip_pending);
    if (store_held > PLM_UPD_FIFO_DEPTH) store_held = PLM_UPD_FIFO_DEPTH;
    if (flip_held > PLM_FLIP_FIFO_DEPTH) flip_held = PLM_FLIP_FIFO_DEPTH;
    for (int unsigned step = 0; step < Steps; step++) begin
      store_before = store_held + StoreK * step;
      flip_before  = flip_held + FlipK * step;
      store_after  = store_before + StoreK;
      flip_after   = flip_before + FlipK;
      if (store_after > PLM_UPD_FIFO_DEPTH) store_after = PLM_UPD_FIFO_DEPTH;
      if (flip_after > PLM_FLIP_FIFO_DEPTH) flip_after = PLM_FLIP_FIFO_DEPTH;
      scatter_end = 32'(cycle_d) + step +
          hold_bound(store_before, StoreMark, PLM_STORE_SERVICE, PLM_STORE_LAG) +
          hold_bound(flip_before, FlipMark, PLM_FLIP_SERVICE, 0);
      scatter_fits_d[step] = cycle_d != CycleMax && scatter_end <= ScatterLimit;
      store_fits_d[step] = cycle_d != CycleMax && scatter_end + PLM_STORE_SERVICE * store_after +
          PLM_STORE_LAG + PLM_SETTLE_CYCLES <= SettleLimit;
      flip_fits_d[step] = cycle_d != CycleMax &&
          scatter_end + PLM_FLIP_SERVICE * flip_after + PLM_SETTLE_CYCLES <= SettleLimit;
    end
  end

  // Select the bounds of the group's pair
  // The departing pair flips into the block delivered next and the block whose count is read
  // at the boundary, and the pair after it flips into that count block too.
  always_comb begin
    logic [PLM_PAIR_SLOT_W:0] step;
    summarized   = 1'b0;
    flipped_read = 1'b0;
    for (int unsigned ahead = 0; ahead < 3; ahead++) begin
      step = (PLM_PAIR_SLOT_W + 1)'(ahead);
      if (b_info_q.slot == pair_slot_add(departing_q, step)) summarized = 1'b1;
      if (ahead < 2 && b_info_q.slot == pair_slot_add(departing_q, step)) flipped_read = 1'b1;
    end
  end

  assign fits = scatter_fits_q[last_step_q] && (!summarized || store_fits_q[last_step_q]) &&
      (!flipped_read || flip_fits_q[last_step_q]);
  assign drop = b_valid_q && step_q == '0 && !fits && (!hold_q || judge_held_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= CycleMax;
      store_emitted_q <= '0;
      flip_emitted_q <= '0;
      scatter_fits_q <= '0;
      store_fits_q <= '0;
      flip_fits_q <= '0;
      departing_q <= '0;
      judge_held_q <= 1'b1;
      cut_q <= 1'b0;
    end else begin
      cycle_q <= cycle_d;
      store_emitted_q <= emit ? store_emitted : '0;
      flip_emitted_q <= emit ? flip_emitted : '0;
      scatter_fits_q <= scatter_fits_d;
      store_fits_q <= store_fits_d;
      flip_fits_q <= flip_fits_d;
      if (boundary_i) departing_q <= pair_slot_add(forming_pair_i, PLM_DEPARTING_STEP);
      judge_held_q <= 32'(cycle_d) >= ScatterLimit;
      cut_q <= !boundary_i && (cut_q || drop);
    end
  end

  assign cut_o  = cut_q;
  assign drop_o = dropped_q;

  // Count the groups not yet retired
  logic [PLM_ROUTER_FIFO_W-1:0] backlog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backlog_q <= '0;
    end else begin
      backlog_q <= backlog_q + PLM_ROUTER_FIFO_W'(dec_valid_i) - PLM_ROUTER_FIFO_W'(emit && b_last) -
          dropped;
    end
  end

  assign backlog_o = backlog_q;

`ifndef SYNTHESIS
  // Count the writes to each bank since its flag was last seen high
  int unsigned upd_since_q[PLM_STORE_BANKS];
  int unsigned flip_since_q[PLM_FLIP_BANKS];
  int unsigned upd_since[PLM_STORE_BANKS];
  int unsigned flip_since[PLM_FLIP_BANKS];

  always_comb begin
    for (int unsigned bank = 0; bank < PLM_STORE_BANKS; bank++) begin
      upd_since[bank] = upd_room_i[bank] ? 0 : upd_since_q[bank];
      upd_since[bank] = upd_since[bank] + $countones(upd_valid_q[bank]);
    end
    for (int unsigned bank = 0; bank < PLM_FLIP_BANKS; bank++) begin
      flip_since[bank] = flip_room_i[bank] ? 0 : flip_since_q[bank];
      flip_since[bank] = flip_since[bank] + $countones(flip_valid_q[bank]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_since_q  <= '{default: 0};
      flip_since_q <= '{default: 0};
    end else begin
      upd_since_q  <= upd_since;
      flip_since_q <= flip_since;
    end
  end

  for (genvar bank = 0; bank < PLM_STORE_BANKS; bank++) begin : g_upd_mark
    `PLM_ASSERT(UpdWithinMark, clk_i, rst_ni, upd_since[bank] <= PLM_STORE_ROOM_MARK)
  end

  for (genvar bank = 0; bank < PLM_FLIP_BANKS; bank++) begin : g_flip_mark
    `PLM_ASSERT(FlipWithinMark, clk_i, rst_ni, flip_since[bank] <= PLM_ROOM_MARK)
    for (genvar slot = 0; slot < K; slot++) begin : g_slot
      `PLM_ASSERT(FlipInOwnBank, clk_i, rst_ni,
                  flip_o[bank][slot].valid |-> plm_wm_bank(
                      flip_o[bank][slot].block[0], flip_o[bank][slot].halfrow
                  ) == PLM_WM_BANK_W'(bank))
    end
  end
`endif

  `PLM_ASSERT(T3FourthEmpty, clk_i, rst_ni, dec_valid_i |-> t3_fourth == '0)
  `PLM_ASSERT(PositionsFromFirst, clk_i, rst_ni, dec_valid_i |-> count_differs == '0)
  `PLM_ASSERT(LanePositionsDiffer, clk_i, rst_ni, dec_valid_i |-> lane_repeats == '0)
  `PLM_ASSERT(StepInRange, clk_i, rst_ni, b_valid_q |-> step_q <= last_step_q)
  `PLM_ASSERT(DropBeforeScatter, clk_i, rst_ni, drop |-> step_q == '0 && !emit)
  `PLM_ASSERT(CutLeavesRouterEmpty, clk_i, rst_ni,
              cut_q |-> fifo_count == '0 && !a_valid_q && !b_valid_q)
  `PLM_ASSERT(ScatterBeforeBoundary, clk_i, rst_ni, emit |-> 32'(cycle_q) <= ScatterLimit)
  `PLM_ASSERT(
      BacklogCountsStages, clk_i, rst_ni,
      backlog_q == fifo_count + PLM_ROUTER_FIFO_W'(a_valid_q) + PLM_ROUTER_FIFO_W'(b_valid_q))
  `PLM_ASSERT_INIT(BankOfEitherPart, PLM_N % PLM_STORE_BANKS == 0)
  `PLM_ASSERT_INIT(GroupInOneHalf, PLM_HALF_BITS % PLM_NDEC == 0)
  `PLM_ASSERT_INIT(PartsInOtherSlots, PLM_PAIR_SLOTS > 2)
  `PLM_ASSERT_INIT(PortsInRange, StoreK <= K && FlipK <= K && FewestK >= 1)
  `PLM_ASSERT_INIT(MarkCoversPipeline, PLM_ROOM_MARK >= 3 * FlipK)
  `PLM_ASSERT_INIT(StoreMarkCoversPipeline,
                   PLM_STORE_INFLIGHT >= 3 && PLM_STORE_ROOM_MARK >= PLM_STORE_INFLIGHT * StoreK)
  `PLM_ASSERT_INIT(BacklogFits, Depth + 3 < (1 << PLM_ROUTER_FIFO_W))

endmodule
