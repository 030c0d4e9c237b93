// Syndrome store

`include "plm_assert.svh"

module plm_syn_store
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic boundary_i,
    input plm_pair_slot_t forming_pair_i,
    input logic [PLM_PAIR_SLOTS-1:0] pair_marked_i,
    input plm_code_e pair_code_i[PLM_PAIR_SLOTS],
    input plm_syn_upd_t arrive_upd_i[PLM_RX_ROW_LANES],
    input logic issue_i,
    input plm_pair_slot_t issue_slot_i,
    input plm_group_t issue_group_i,
    output logic issue_valid_o,
    output plm_syn_t issue_data_o[PLM_NDEC],
    output logic [PLM_NDEC-1:0] issue_merged_o,
    input plm_writeback_t writeback_i,
    input plm_bank_op_t upd_i[PLM_STORE_BANKS][PLM_ROUTE_K],
    output logic [PLM_STORE_BANKS-1:0] upd_room_o,
    output logic [PLM_STORE_BANKS-1:0][PLM_LEVELS-1:0] upd_level_o,
    input logic summary_clear_i,
    output logic summary_taken_o,
    output logic summary_valid_o,
    output logic departing_nonzero_o,
    output logic [PLM_SLOT_CNT_W-1:0] departing_failed_o,
    output logic draining_nonzero_o,
    output logic idle_o
);

  localparam int unsigned Banks = PLM_STORE_BANKS;
  localparam int unsigned Lanes = PLM_RX_ROW_LANES;
  localparam int unsigned Rows = PLM_STORE_ROWS;
  localparam int unsigned BankCountW = $clog2(Rows + 1);
  localparam int unsigned SumBanks = 4;
  localparam int unsigned Partials = Banks / SumBanks;
  localparam int unsigned PartialW = $clog2(SumBanks * Rows + 1);
  localparam int unsigned TotalW = $clog2(PLM_N + 1);

  typedef logic [PLM_BANK_W-1:0] bank_t;
  typedef logic [PLM_ROW_W-1:0] codeword_t;
  typedef logic [BankCountW-1:0] bank_count_t;
  typedef logic [PartialW-1:0] partial_t;

  // Store bank of each lane of a group, all lanes share one row
  function automatic bank_t group_bank(plm_group_t group, logic [PLM_LANE_W-1:0] lane);
    return plm_store_bank({group, lane});
  endfunction

  function automatic plm_store_row_t group_row(plm_group_t group);
    return plm_store_row({group, PLM_LANE_W'(0)});
  endfunction

  // Count the ones of a bank's rows in a balanced tree
  function automatic bank_count_t count_rows(logic [Rows-1:0] bits);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    logic [15:0] padded;
    padded = 16'(bits);
    for (int unsigned index = 0; index < 8; index++) begin
      pairs[index] = 2'(padded[2*index]) + 2'(padded[2*index+1]);
    end
    for (int unsigned index = 0; index < 4; index++) begin
      quads[index] = 3'(pairs[2*index]) + 3'(pairs[2*index+1]);
    end
    for (int unsigned index = 0; index < 2; index++) begin
      octets[index] = 4'(quads[2*index]) + 4'(quads[2*index+1]);
    end
    return bank_count_t'(octets[0] + octets[1]);
  endfunction

  // Follow the forming slot from the first arrival row of each block
  plm_pair_slot_t next_arrival_slot_q;
  plm_pair_slot_t arrival_slot_q;
  plm_pair_slot_t arrival_slot;
  logic row_start;

  assign row_start = arrive_upd_i[0].valid && arrive_upd_i[0].codeword == '0;
  assign arrival_slot = row_start ? next_arrival_slot_q : arrival_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_arrival_slot_q <= '0;
      arrival_slot_q <= '0;
    end else begin
      if (boundary_i) next_arrival_slot_q <= forming_pair_i;
      if (row_start) arrival_slot_q <= next_arrival_slot_q;
    end
  end

  // Route arrivals, issue reads and write-backs to their banks
  plm_bank_op_t arrive_op[Banks];
  plm_bank_op_t writeback_op[Banks];
  logic [Banks-1:0] writeback_plain;
  logic [Banks-1:0] issue_read;
  plm_store_key_t issue_key;
  plm_store_key_t writeback_key;

  assign issue_key.slot = issue_slot_i;
  assign issue_key.row = group_row(issue_group_i);
  assign writeback_key.slot = writeback_i.slot;
  assign writeback_key.row = group_row(writeback_i.group);

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      arrive_op[bank] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (arrive_upd_i[lane].valid && plm_store_bank(
                arrive_upd_i[lane].codeword
            ) == PLM_BANK_W'(bank)) begin
          arrive_op[bank].valid = 1'b1;
          arrive_op[bank].key.slot = arrival_slot;
          arrive_op[bank].key.row = plm_store_row(arrive_upd_i[lane].codeword);
          arrive_op[bank].value = arrive_upd_i[lane].value;
        end
      end
      writeback_op[bank] = '0;
      writeback_plain[bank] = 1'b0;
      issue_read[bank] = 1'b0;
    end
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      issue_read[group_bank(issue_group_i, PLM_LANE_W'(lane))] = issue_i;
      writeback_op[group_bank(
        writeback_i.group, PLM_LANE_W'(lane)
      )] =
      '{
          valid: writeback_i.valid && writeback_i.lane_valid[lane],
          key: writeback_key,
          value: writeback_i.value[lane]
      };
      writeback_plain[group_bank(writeback_i.group, PLM_LANE_W'(lane))] = writeback_i.plain[lane];
    end
  end

  // Register the summarised slots at the boundary
  plm_pair_slot_t departing_slot_q;
  plm_pair_slot_t draining_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departing_slot_q <= '0;
      draining_slot_q  <= '0;
    end else if (boundary_i) begin
      departing_slot_q <= pair_slot_add(forming_pair_i, PLM_DEPARTING_STEP);
      draining_slot_q  <= pair_slot_add(forming_pair_i, PLM_DRAINING_STEP);
    end
  end

  // Banks
  plm_syn_t bank_issue_data[Banks];
  logic [Banks-1:0] bank_issue_merged;
  logic [Banks-1:0] bank_idle;
  logic [Banks-1:0][PLM_PAIR_SLOTS-1:0] bank_slot_idle;
  logic [Banks-1:0][Rows-1:0] bank_summary_nonzero;
  logic summary_draining;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    plm_syn_bank u_bank (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .clear_i           (boundary_i),
        .clear_slot_i      (forming_pair_i),
        .issue_i           (issue_read[bank]),
        .issue_key_i       (issue_key),
        .issue_data_o      (bank_issue_data[bank]),
        .issue_merged_o    (bank_issue_merged[bank]),
        .writeback_i       (writeback_op[bank]),
        .writeback_plain_i (writeback_plain[bank]),
        .arrive_i          (arrive_op[bank]),
        .upd_i             (upd_i[bank]),
        .upd_room_o        (upd_room_o[bank]),
        .upd_level_o       (upd_level_o[bank]),
        .pair_code_i       (pair_code_i),
        .summary_draining_i(summary_draining),
        .summary_nonzero_o (bank_summary_nonzero[bank]),
        .slot_idle_o       (bank_slot_idle[bank]),
        .idle_o            (bank_idle[bank])
    );
  end

  assign idle_o = &bank_idle;

  // Register the issued group's data from its eight banks
  logic issue_q;
  plm_group_t issue_group_q;
  logic issue_valid_q;
  plm_syn_t issue_data_q[PLM_NDEC];
  logic [PLM_NDEC-1:0] issue_merged_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= 1'b0;
      issue_group_q <= '0;
      issue_valid_q <= 1'b0;
      issue_merged_q <= '0;
      for (int unsigned lane = 0; lane < PLM_NDEC; lane++) issue_data_q[lane] <= '0;
    end else begin
      issue_q <= issue_i;
      if (issue_i) issue_group_q <= issue_group_i;
      issue_valid_q <= issue_q;
      if (issue_q) begin
        for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
          issue_data_q[lane]   <= bank_issue_data[group_bank(issue_group_q, PLM_LANE_W'(lane))];
          issue_merged_q[lane] <= bank_issue_merged[group_bank(issue_group_q, PLM_LANE_W'(lane))];
        end
      end
    end
  end

  assign issue_valid_o  = issue_valid_q;
  assign issue_data_o   = issue_data_q;
  assign issue_merged_o = issue_merged_q;

  // Wait for the scheduler's clear and idle summarised slots in every bank
  // The bank flags are registered, and the AND over the banks is registered again before the
  // capture, so no bank reaches another bank's state in one cycle.
  logic [PLM_PAIR_SLOTS-1:0] slot_idle;
  logic summary_pending_q;
  logic summary_start;
  logic capture_q;
  logic summary_taken_q;

  always_comb begin
    slot_idle = '1;
    for (int unsigned bank = 0; bank < Banks; bank++) slot_idle &= bank_slot_idle[bank];
  end

  assign summary_start = summary_pending_q && !boundary_i && summary_clear_i &&
      slot_idle[departing_slot_q] && slot_idle[draining_slot_q];

  // summary_taken_o rises with the capture and is high out of reset, when no pass waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_pending_q <= 1'b0;
      capture_q <= 1'b0;
      summary_taken_q <= 1'b1;
    end else begin
      capture_q <= summary_start;
      if (boundary_i) begin
        summary_pending_q <= 1'b1;
      end else if (summary_start) begin
        summary_pending_q <= 1'b0;
      end
      if (boundary_i) begin
        summary_taken_q <= 1'b0;
      end else if (capture_q) begin
        summary_taken_q <= 1'b1;
      end
    end
  end

  assign summary_taken_o = summary_taken_q;

  // Count the departing rows at the capture, then take the draining rows a cycle later
  // The bank registers hold the departing slot's rows until capture_q switches their select,
  // and neither slot is written for many cycles after the capture, so no copy is kept here.
  logic [Banks-1:0][BankCountW-1:0] bank_count_q;
  logic [Banks-1:0] bank_draining_q;
  partial_t [Partials-1:0] partial_q;
  logic [Partials-1:0] partial_draining_q;
  logic [TotalW-1:0] total_q;
  logic draining_q;
  logic [2:0] summary_stage_q;
  logic [2:0] summary_marked_q;

  assign summary_draining = capture_q;

  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        bank_count_q[bank] <= count_rows(bank_summary_nonzero[bank]);
      end
    end
    if (summary_stage_q[0]) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        bank_draining_q[bank] <= |bank_summary_nonzero[bank];
      end
    end
    if (summary_stage_q[1]) begin
      for (int unsigned part = 0; part < Partials; part++) begin
        partial_q[part] <=
            (partial_t'(bank_count_q[SumBanks*part]) + partial_t'(bank_count_q[SumBanks*part+1])) +
            (partial_t'(bank_count_q[SumBanks*part+2]) + partial_t'(bank_count_q[SumBanks*part+3]));
        partial_draining_q[part] <= |bank_draining_q[SumBanks*part+:SumBanks];
      end
    end
    if (summary_stage_q[2]) begin
      total_q <= ((TotalW'(partial_q[0]) + TotalW'(partial_q[1])) +
                  (TotalW'(partial_q[2]) + TotalW'(partial_q[3]))) +
                 ((TotalW'(partial_q[4]) + TotalW'(partial_q[5])) +
                  (TotalW'(partial_q[6]) + TotalW'(partial_q[7])));
      draining_q <= |partial_draining_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      summary_stage_q  <= '0;
      summary_marked_q <= '0;
      summary_valid_o  <= 1'b0;
    end else begin
      summary_stage_q  <= {summary_stage_q[1:0], capture_q};
      summary_marked_q <= {summary_marked_q[1:0], pair_marked_i[departing_slot_q]};
      summary_valid_o  <= summary_stage_q[2];
    end
  end

  // The marked flag follows the capture by the same three stages
  logic departing_marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departing_marked_q <= 1'b0;
    end else if (summary_stage_q[2]) begin
      departing_marked_q <= summary_marked_q[2];
    end
  end

  assign departing_nonzero_o = total_q != '0;
  assign departing_failed_o  = departing_marked_q ? '0 : PLM_SLOT_CNT_W'(total_q);
  assign draining_nonzero_o  = draining_q;

  `PLM_ASSERT(ArrivalLanesApart, clk_i, rst_ni,
              arrive_upd_i[0].valid && arrive_upd_i[1].valid |-> plm_store_bank(
              arrive_upd_i[0].codeword) != plm_store_bank(arrive_upd_i[1].codeword))
  `PLM_ASSERT(RowZeroOnFirstLane, clk_i, rst_ni,
              !(arrive_upd_i[1].valid && arrive_upd_i[1].codeword == '0))
  `PLM_ASSERT(ArrivalCodewordInRange, clk_i, rst_ni,
              arrive_upd_i[0].valid |-> 32'(arrive_upd_i[0].codeword) < PLM_N)
  `PLM_ASSERT(IssueGroupInRange, clk_i, rst_ni, issue_i |-> 32'(issue_group_i) < PLM_GROUP_CYCLES)
  `PLM_ASSERT(BoundaryAfterSummary, clk_i, rst_ni, boundary_i |-> !summary_pending_q && !capture_q)
  // Interleave checks over every codeword
  // Each scan is linear and keeps a bank mask, to stay within the constant evaluation limits.
  function automatic logic group_lanes_apart();
    logic [Banks-1:0] seen;
    group_lanes_apart = 1'b1;
    for (int unsigned group = 0; group < PLM_GROUP_CYCLES; group++) begin
      seen = '0;
      for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
        if (seen[group_bank(plm_group_t'(group), PLM_LANE_W'(lane))]) group_lanes_apart = 1'b0;
        seen[group_bank(plm_group_t'(group), PLM_LANE_W'(lane))] = 1'b1;
      end
    end
  endfunction

  // Group g takes the aligned block 8 ((g mod 4) XOR q[4:3]) and lane i bank i XOR q[2:0]
  function automatic logic group_banks_aligned();
    int unsigned row;
    int unsigned block;
    group_banks_aligned = 1'b1;
    for (int unsigned group = 0; group < PLM_GROUP_CYCLES; group++) begin
      row   = group / PLM_GROUP_BANKS;
      block = (group % PLM_GROUP_BANKS) ^ (row / PLM_NDEC);
      for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
        if (32'(group_bank(
                plm_group_t'(group), PLM_LANE_W'(lane)
            )) != PLM_NDEC * block + (lane ^ (row % PLM_NDEC))) begin
          group_banks_aligned = 1'b0;
        end
      end
    end
  endfunction

  // Groups issued one and two apart, also across the end of a pair, read other banks
  function automatic logic issue_banks_apart();
    logic [Banks-1:0] banks[PLM_GROUP_CYCLES];
    plm_group_t later;
    issue_banks_apart = 1'b1;
    for (int unsigned group = 0; group < PLM_GROUP_CYCLES; group++) begin
      banks[group] = '0;
      for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
        banks[group][group_bank(plm_group_t'(group), PLM_LANE_W'(lane))] = 1'b1;
      end
    end
    for (int unsigned group = 0; group < PLM_GROUP_CYCLES; group++) begin
      for (int unsigned distance = 1; distance < 3; distance++) begin
        later = plm_group_t'((group + distance) % PLM_GROUP_CYCLES);
        if ((banks[group] & banks[later]) != '0) issue_banks_apart = 1'b0;
      end
    end
  endfunction

  // The two rows that arrive in one cycle are consecutive codewords
  function automatic logic arrival_banks_apart();
    arrival_banks_apart = 1'b1;
    for (int unsigned codeword = 0; codeword + 1 < PLM_N; codeword++) begin
      if (plm_store_bank(codeword_t'(codeword)) == plm_store_bank(codeword_t'(codeword + 1))) begin
        arrival_banks_apart = 1'b0;
      end
    end
  endfunction

  // The codewords of one residue mod 32 are the targets of one line lane's row-part bits
  function automatic logic lane_targets_apart();
    logic [Banks-1:0] seen;
    lane_targets_apart = 1'b1;
    for (int unsigned residue = 0; residue < Banks; residue++) begin
      seen = '0;
      for (int unsigned row = 0; row < Rows; row++) begin
        if (seen[plm_store_bank(codeword_t'(Banks*row+residue))]) lane_targets_apart = 1'b0;
        seen[plm_store_bank(codeword_t'(Banks*row+residue))] = 1'b1;
      end
    end
  endfunction

  // Every bank holds exactly Rows codewords a slot, at the rows the inverse gives back
  function automatic logic banks_filled();
    int unsigned count[Banks];
    bank_t bank;
    plm_store_row_t row;
    banks_filled = 1'b1;
    for (int unsigned index = 0; index < Banks; index++) count[index] = 0;
    for (int unsigned codeword = 0; codeword < PLM_N; codeword++) begin
      bank = plm_store_bank(codeword_t'(codeword));
      row  = plm_store_row(codeword_t'(codeword));
      count[bank]++;
      if (32'(row) >= Rows || 32'(plm_store_codeword(bank, row)) != codeword) banks_filled = 1'b0;
    end
    for (int unsigned index = 0; index < Banks; index++) begin
      if (count[index] != Rows) banks_filled = 1'b0;
    end
  endfunction

  `PLM_ASSERT_INIT(GroupLanesApart, group_lanes_apart())
  `PLM_ASSERT_INIT(GroupBanksAligned, group_banks_aligned())
  `PLM_ASSERT_INIT(IssueBanksApart, issue_banks_apart())
  `PLM_ASSERT_INIT(ArrivalBanksApart, arrival_banks_apart())
  `PLM_ASSERT_INIT(LaneTargetsApart, lane_targets_apart())
  `PLM_ASSERT_INIT(BanksFilled, banks_filled())
  `PLM_ASSERT_INIT(TotalFitsPort, TotalW <= PLM_SLOT_CNT_W)
  `PLM_ASSERT_INIT(ReadLatencyTwo, PLM_STORE_READ_LATENCY == 2)
  `PLM_ASSERT_INIT(EightPartials, Partials == 8)

endmodule
