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
    output plm_syn_t issue_data_o[PLM_NDEC],
    input logic writeback_i,
    input plm_pair_slot_t writeback_slot_i,
    input plm_group_t writeback_group_i,
    input plm_syn_t writeback_data_i[PLM_NDEC],
    input plm_bank_op_t push_i[PLM_STORE_BANKS][PLM_ROUTER_SLOTS],
    output logic [PLM_STORE_BANKS-1:0] push_ready_o,
    output logic idle_o,
    output logic departing_valid_o,
    output logic departing_nonzero_o,
    output logic [8:0] departing_failed_o,
    output logic cleared_nonzero_o
);

  localparam int unsigned Banks = PLM_STORE_BANKS;
  localparam int unsigned Lanes = PLM_RX_ROW_LANES;
  localparam int unsigned BankCountW = $clog2(PLM_STORE_ROWS + 1);
  localparam int unsigned SumBanks = 4;
  localparam int unsigned Partials = Banks / SumBanks;
  localparam int unsigned PartialW = $clog2(SumBanks * PLM_STORE_ROWS + 1);
  localparam int unsigned TotalW = $clog2(PLM_N + 1);
  localparam logic [PLM_PAIR_SLOT_W:0] RingStep = 1;

  typedef logic [PLM_BANK_W-1:0] bank_t;
  typedef logic [$clog2(PLM_GROUP_BANKS)-1:0] quarter_t;

  // Banks of a group are eight in a row, the row is the group over four
  function automatic bank_t group_bank(quarter_t quarter, logic [PLM_LANE_W-1:0] lane);
    return bank_t'(quarter) * bank_t'(PLM_NDEC) + bank_t'(lane);
  endfunction

  function automatic plm_store_row_t group_row(plm_group_t group);
    return plm_store_row_t'(group >> $bits(quarter_t));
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
  logic [Banks-1:0] issue_read;
  plm_store_key_t issue_key;

  assign issue_key.slot = issue_slot_i;
  assign issue_key.row  = group_row(issue_group_i);

  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      arrive_op[bank] = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (arrive_upd_i[lane].valid && arrive_upd_i[lane].codeword[PLM_BANK_W-1:0] == bank_t'(bank)) begin
          arrive_op[bank].valid = 1'b1;
          arrive_op[bank].key.slot = arrival_slot;
          arrive_op[bank].key.row = plm_store_row_t'(arrive_upd_i[lane].codeword >> PLM_BANK_W);
          arrive_op[bank].value = arrive_upd_i[lane].value;
        end
      end
      writeback_op[bank] = '0;
      issue_read[bank]   = 1'b0;
    end
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      issue_read[group_bank(quarter_t'(issue_group_i), PLM_LANE_W'(lane))] = issue_i;
      writeback_op[group_bank(quarter_t'(writeback_group_i), PLM_LANE_W'(lane))].valid =
          writeback_i;
      writeback_op[group_bank(quarter_t'(writeback_group_i), PLM_LANE_W'(lane))].key.slot =
          writeback_slot_i;
      writeback_op[group_bank(quarter_t'(writeback_group_i), PLM_LANE_W'(lane))].key.row =
          group_row(writeback_group_i);
      writeback_op[group_bank(quarter_t'(writeback_group_i), PLM_LANE_W'(lane))].value =
          writeback_data_i[lane];
    end
  end

  // Banks
  plm_pair_slot_t departing_slot;
  plm_syn_t bank_issue_data[Banks];
  logic [Banks-1:0] bank_idle;
  logic [Banks-1:0][BankCountW-1:0] bank_count;
  logic [Banks-1:0] bank_clear_nonzero;

  assign departing_slot = pair_slot_add(forming_pair_i, RingStep);

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    plm_syn_bank u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .pair_code_i    (pair_code_i),
        .clear_i        (boundary_i),
        .clear_slot_i   (forming_pair_i),
        .issue_i        (issue_read[bank]),
        .issue_key_i    (issue_key),
        .issue_data_o   (bank_issue_data[bank]),
        .writeback_i    (writeback_op[bank]),
        .arrive_i       (arrive_op[bank]),
        .push_i         (push_i[bank]),
        .push_ready_o   (push_ready_o[bank]),
        .summary_slot_i (departing_slot),
        .summary_count_o(bank_count[bank]),
        .clear_nonzero_o(bank_clear_nonzero[bank]),
        .idle_o         (bank_idle[bank])
    );
  end

  assign idle_o = &bank_idle;

  // Pick the issue data of the group read in the previous cycle
  quarter_t issue_quarter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_quarter_q <= '0;
    end else if (issue_i) begin
      issue_quarter_q <= issue_group_i[$bits(quarter_t)-1:0];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
      issue_data_o[lane] = bank_issue_data[bank_t'(issue_quarter_q) * bank_t'(PLM_NDEC) + bank_t'(lane)];
    end
  end

  // Summarise the departing pair over three cycles
  logic [Banks-1:0][BankCountW-1:0] count_q;
  logic [Partials-1:0][PartialW-1:0] partial_q;
  logic [2:0] summary_valid_q;
  logic [2:0] summary_marked_q;
  logic [TotalW-1:0] total_q;

  logic [Partials-1:0][PartialW-1:0] partial_sum;
  logic [TotalW-1:0] total_sum;

  always_comb begin
    total_sum = '0;
    for (int unsigned part = 0; part < Partials; part++) begin
      partial_sum[part] = '0;
      for (int unsigned bank = 0; bank < SumBanks; bank++) begin
        partial_sum[part] = partial_sum[part] + PartialW'(count_q[part*SumBanks+bank]);
      end
      total_sum = total_sum + TotalW'(partial_q[part]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      partial_q <= '0;
      total_q <= '0;
      summary_valid_q <= '0;
      summary_marked_q <= '0;
    end else begin
      summary_valid_q  <= {summary_valid_q[1:0], boundary_i};
      summary_marked_q <= {summary_marked_q[1:0], pair_marked_i[departing_slot]};
      if (boundary_i) count_q <= bank_count;
      if (summary_valid_q[0]) partial_q <= partial_sum;
      if (summary_valid_q[1]) total_q <= total_sum;
    end
  end

  // Summarise the cleared slot beside it
  logic [Banks-1:0] clear_nonzero_q;
  logic [Partials-1:0] clear_partial_q;
  logic cleared_nonzero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_nonzero_q   <= '0;
      clear_partial_q   <= '0;
      cleared_nonzero_q <= 1'b0;
    end else begin
      if (boundary_i) clear_nonzero_q <= bank_clear_nonzero;
      if (summary_valid_q[0]) begin
        for (int unsigned part = 0; part < Partials; part++) begin
          clear_partial_q[part] <= |clear_nonzero_q[part*SumBanks+:SumBanks];
        end
      end
      if (summary_valid_q[1]) cleared_nonzero_q <= |clear_partial_q;
    end
  end

  assign cleared_nonzero_o   = cleared_nonzero_q;
  assign departing_valid_o   = summary_valid_q[2];
  assign departing_nonzero_o = total_q != '0;
  assign departing_failed_o  = summary_marked_q[2] ? '0 : total_q;

  `PLM_ASSERT(
      ArrivalLanesApart, clk_i, rst_ni,
      arrive_upd_i[0].valid && arrive_upd_i[1].valid |-> arrive_upd_i[0].codeword[PLM_BANK_W-1:0] != arrive_upd_i[1].codeword[PLM_BANK_W-1:0])
  `PLM_ASSERT(RowZeroOnFirstLane, clk_i, rst_ni,
              !(arrive_upd_i[1].valid && arrive_upd_i[1].codeword == '0))
  `PLM_ASSERT(ArrivalCodewordInRange, clk_i, rst_ni,
              arrive_upd_i[0].valid |-> 32'(arrive_upd_i[0].codeword) < PLM_N)
  `PLM_ASSERT_INIT(TotalFitsPort, TotalW <= 9)

endmodule
