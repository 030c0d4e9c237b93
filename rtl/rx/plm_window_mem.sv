// Receive window memory

`include "plm_assert.svh"

module plm_window_mem
  import plm_pkg::*;
  import plm_wm_pkg::*;
#(
    parameter int unsigned FLIP_LANES = 8,
    parameter int unsigned READ_LANES = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [PLM_WM_SLOT_W-1:0] arrive_slot_i,
    input plm_rx_row_t arrive_row_i[PLM_RX_ROW_LANES],
    input logic [READ_LANES-1:0] read_valid_i,
    input logic [READ_LANES-1:0][PLM_WM_SLOT_W-1:0] read_slot_i,
    input logic [READ_LANES-1:0][PLM_WM_HALFROW_W-1:0] read_halfrow_i,
    output logic [READ_LANES-1:0] read_valid_o,
    output logic [READ_LANES-1:0][PLM_WM_HALF_BITS-1:0] read_data_o,
    input logic [FLIP_LANES-1:0] flip_valid_i,
    input logic [FLIP_LANES-1:0][PLM_WM_SLOT_W-1:0] flip_slot_i,
    input logic [FLIP_LANES-1:0][PLM_WM_HALFROW_W-1:0] flip_halfrow_i,
    input logic [FLIP_LANES-1:0][PLM_WM_HALF_BITS-1:0] flip_mask_i,
    output logic flip_ready_o,
    output logic [PLM_BLOCK_SLOTS-1:0] settled_o,
    output logic [PLM_WM_TOTAL_W-1:0] corr_ones_o,
    output logic [PLM_WM_TOTAL_W-1:0] corr_zeros_o
);

  localparam int unsigned Banks = PLM_WM_BANKS;
  localparam int unsigned Slots = PLM_BLOCK_SLOTS;
  localparam int unsigned Halves = 2 * PLM_RX_ROW_LANES;
  localparam int unsigned HalfW = $clog2(Halves);
  localparam int unsigned PendingW = PLM_WM_PENDING_W;
  localparam int unsigned CountW = PLM_WM_QUEUE_COUNT_W;
  localparam int unsigned LaneCountW = $clog2(FLIP_LANES + 1);
  localparam int unsigned BankCountW = $clog2(Banks + 1);
  localparam int unsigned RoomW = $clog2(PLM_WM_QUEUE_DEPTH + 3 * FLIP_LANES + 1);

  // Arrival stage
  logic [Halves-1:0] arrive_valid_q;
  plm_wm_write_t arrive_q[Halves];
  logic [Halves-1:0] arrive_valid;
  plm_wm_write_t arrive[Halves];

  always_comb begin
    plm_wm_halfrow_t halfrow;
    for (int lane = 0; lane < PLM_RX_ROW_LANES; lane++) begin
      for (int half = 0; half < 2; half++) begin
        halfrow = {arrive_row_i[lane].row, 1'(half)};
        arrive_valid[2*lane+half] = arrive_row_i[lane].valid;
        arrive[2*lane+half].bank = plm_wm_bank(arrive_slot_i[0], halfrow);
        arrive[2*lane+half].addr = plm_wm_addr(arrive_slot_i, halfrow);
        arrive[2*lane+half].data = arrive_row_i[lane].bits[half*PLM_WM_HALF_BITS+:PLM_WM_HALF_BITS];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) arrive_valid_q <= '0;
    else arrive_valid_q <= arrive_valid;
  end

  always_ff @(posedge clk_i) begin
    arrive_q <= arrive;
  end

  // Read request stage
  logic [READ_LANES-1:0] read_valid_q;
  plm_wm_read_t [READ_LANES-1:0] read_q;
  plm_wm_read_t [READ_LANES-1:0] read;

  always_comb begin
    for (int lane = 0; lane < READ_LANES; lane++) begin
      read[lane].bank = plm_wm_bank(read_slot_i[lane][0], read_halfrow_i[lane]);
      read[lane].addr = plm_wm_addr(read_slot_i[lane], read_halfrow_i[lane]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_valid_q <= '0;
    else read_valid_q <= read_valid_i;
  end

  always_ff @(posedge clk_i) begin
    read_q <= read;
  end

  // Fold the lanes of one cycle that name the same half-row into the first of
  // them, so a bank never sees two lanes for one address
  logic flip_ready_q;
  logic [FLIP_LANES-1:0] accept;
  plm_wm_bank_t [FLIP_LANES-1:0] lane_bank;
  plm_wm_addr_t [FLIP_LANES-1:0] lane_addr;
  logic [FLIP_LANES-1:0][FLIP_LANES-1:0] same;
  logic [FLIP_LANES-1:0] leader;
  plm_wm_stage_t stage[FLIP_LANES];
  logic [FLIP_LANES-1:0] stage_valid_q;
  plm_wm_stage_t stage_q[FLIP_LANES];

  assign accept = flip_valid_i & {FLIP_LANES{flip_ready_q}};

  always_comb begin
    for (int lane = 0; lane < FLIP_LANES; lane++) begin
      lane_bank[lane] = plm_wm_bank(flip_slot_i[lane][0], flip_halfrow_i[lane]);
      lane_addr[lane] = plm_wm_addr(flip_slot_i[lane], flip_halfrow_i[lane]);
    end
    for (int lane = 0; lane < FLIP_LANES; lane++) begin
      for (int other = 0; other < FLIP_LANES; other++) begin
        same[lane][other] = accept[lane] && accept[other] &&
            (flip_slot_i[lane] == flip_slot_i[other]) &&
            (flip_halfrow_i[lane] == flip_halfrow_i[other]);
      end
    end
  end

  always_comb begin
    plm_wm_half_t mask;
    for (int lane = 0; lane < FLIP_LANES; lane++) begin
      leader[lane] = accept[lane];
      for (int other = 0; other < lane; other++) begin
        if (same[lane][other]) leader[lane] = 1'b0;
      end
      mask = flip_mask_i[lane];
      for (int other = lane + 1; other < FLIP_LANES; other++) begin
        if (same[lane][other]) mask = mask ^ flip_mask_i[other];
      end
      stage[lane].bank = lane_bank[lane];
      stage[lane].flip.slot = flip_slot_i[lane];
      stage[lane].flip.addr = lane_addr[lane];
      stage[lane].flip.mask = mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stage_valid_q <= '0;
    else stage_valid_q <= leader;
  end

  always_ff @(posedge clk_i) begin
    stage_q <= stage;
  end

  // Bank requests
  logic [Banks-1:0] bank_arrive;
  logic [Banks-1:0][HalfW-1:0] arrive_pick;
  logic [Banks-1:0] bank_read;
  plm_wm_addr_t [Banks-1:0] bank_read_addr;
  logic [Banks-1:0] collision;
  logic [Banks-1:0][FLIP_LANES-1:0] bank_flip_valid;

  always_comb begin
    int unsigned users;
    for (int bank = 0; bank < Banks; bank++) begin
      users = 0;
      bank_arrive[bank] = 1'b0;
      arrive_pick[bank] = '0;
      for (int half = 0; half < Halves; half++) begin
        if (arrive_valid_q[half] && arrive_q[half].bank == PLM_WM_BANK_W'(bank)) begin
          bank_arrive[bank] = 1'b1;
          arrive_pick[bank] = HalfW'(half);
          users++;
        end
      end

      bank_read[bank] = 1'b0;
      bank_read_addr[bank] = '0;
      for (int lane = 0; lane < READ_LANES; lane++) begin
        if (read_valid_q[lane] && read_q[lane].bank == PLM_WM_BANK_W'(bank)) begin
          bank_read[bank] = 1'b1;
          bank_read_addr[bank] = bank_read_addr[bank] | read_q[lane].addr;
          users++;
        end
      end
      collision[bank] = users > 1;

      for (int lane = 0; lane < FLIP_LANES; lane++) begin
        bank_flip_valid[bank][lane] = stage_valid_q[lane] &&
            stage_q[lane].bank == PLM_WM_BANK_W'(bank);
      end
    end
  end

  // Banks
  plm_wm_flip_t stage_flip[FLIP_LANES];
  plm_wm_half_t bank_data[Banks];
  logic [Banks-1:0][FLIP_LANES-1:0] bank_merged;
  logic [Banks-1:0][CountW-1:0] queue_count;
  logic [Banks-1:0] flip_pop;
  plm_wm_addr_t [Banks-1:0] flip_pop_addr;
  logic [Banks-1:0] flip_write;
  plm_wm_slot_t [Banks-1:0] flip_write_slot;
  plm_wm_addr_t [Banks-1:0] flip_write_addr;
  logic [Banks-1:0][PLM_WM_COUNT_W-1:0] bank_ones;
  logic [Banks-1:0][PLM_WM_COUNT_W-1:0] bank_zeros;

  always_comb begin
    for (int lane = 0; lane < FLIP_LANES; lane++) stage_flip[lane] = stage_q[lane].flip;
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    plm_wm_bank #(
        .LANES(FLIP_LANES)
    ) u_bank (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .arrive_write_i   (bank_arrive[bank]),
        .arrive_addr_i    (arrive_q[arrive_pick[bank]].addr),
        .arrive_data_i    (arrive_q[arrive_pick[bank]].data),
        .read_i           (bank_read[bank]),
        .read_addr_i      (bank_read_addr[bank]),
        .read_data_o      (bank_data[bank]),
        .flip_valid_i     (bank_flip_valid[bank]),
        .flip_i           (stage_flip),
        .flip_merged_o    (bank_merged[bank]),
        .queue_count_o    (queue_count[bank]),
        .flip_pop_o       (flip_pop[bank]),
        .flip_pop_addr_o  (flip_pop_addr[bank]),
        .flip_write_o     (flip_write[bank]),
        .flip_write_slot_o(flip_write_slot[bank]),
        .flip_write_addr_o(flip_write_addr[bank]),
        .corr_ones_o      (bank_ones[bank]),
        .corr_zeros_o     (bank_zeros[bank])
    );
  end

  // Sum the corrected-bit counts of the banks in two stages
  localparam int unsigned CountGroups = 4;
  localparam int unsigned GroupBanks = Banks / CountGroups;
  localparam int unsigned GroupW = $clog2(GroupBanks * PLM_WM_HALF_BITS + 1);

  logic [CountGroups-1:0][GroupW-1:0] group_ones_d;
  logic [CountGroups-1:0][GroupW-1:0] group_zeros_d;
  logic [CountGroups-1:0][GroupW-1:0] group_ones_q;
  logic [CountGroups-1:0][GroupW-1:0] group_zeros_q;
  logic [PLM_WM_TOTAL_W-1:0] total_ones;
  logic [PLM_WM_TOTAL_W-1:0] total_zeros;
  logic [PLM_WM_TOTAL_W-1:0] total_ones_q;
  logic [PLM_WM_TOTAL_W-1:0] total_zeros_q;

  always_comb begin
    total_ones  = '0;
    total_zeros = '0;
    for (int group = 0; group < CountGroups; group++) begin
      group_ones_d[group]  = '0;
      group_zeros_d[group] = '0;
      for (int member = 0; member < GroupBanks; member++) begin
        group_ones_d[group]  = group_ones_d[group] + GroupW'(bank_ones[group*GroupBanks+member]);
        group_zeros_d[group] = group_zeros_d[group] + GroupW'(bank_zeros[group*GroupBanks+member]);
      end
      total_ones  = total_ones + PLM_WM_TOTAL_W'(group_ones_q[group]);
      total_zeros = total_zeros + PLM_WM_TOTAL_W'(group_zeros_q[group]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_ones_q  <= '0;
      group_zeros_q <= '0;
      total_ones_q  <= '0;
      total_zeros_q <= '0;
    end else begin
      group_ones_q  <= group_ones_d;
      group_zeros_q <= group_zeros_d;
      total_ones_q  <= total_ones;
      total_zeros_q <= total_zeros;
    end
  end

  assign corr_ones_o  = total_ones_q;
  assign corr_zeros_o = total_zeros_q;

  // Read return
  logic [READ_LANES-1:0] return_valid_q;
  plm_wm_bank_t [READ_LANES-1:0] return_bank_q;
  logic [READ_LANES-1:0] read_valid_out_q;
  logic [READ_LANES-1:0][PLM_WM_HALF_BITS-1:0] read_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      return_valid_q   <= '0;
      read_valid_out_q <= '0;
    end else begin
      return_valid_q   <= read_valid_q;
      read_valid_out_q <= return_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < READ_LANES; lane++) begin
      return_bank_q[lane] <= read_q[lane].bank;
      read_data_q[lane]   <= bank_data[return_bank_q[lane]];
    end
  end

  assign read_valid_o = read_valid_out_q;
  assign read_data_o  = read_data_q;

  // Raise ready only when every queue can hold the staged flips, the flips
  // taken now and another FLIP_LANES. The flag is registered, and merges with
  // queued entries are not counted.
  logic [Banks-1:0] room;

  always_comb begin
    logic [LaneCountW-1:0] staged;
    logic [LaneCountW-1:0] incoming;
    logic [RoomW-1:0] need;
    for (int bank = 0; bank < Banks; bank++) begin
      staged   = '0;
      incoming = '0;
      for (int lane = 0; lane < FLIP_LANES; lane++) begin
        staged   = staged + LaneCountW'(bank_flip_valid[bank][lane]);
        incoming = incoming + LaneCountW'(leader[lane] && lane_bank[lane] == PLM_WM_BANK_W'(bank));
      end
      need = RoomW'(queue_count[bank]) + RoomW'(staged) + RoomW'(incoming) + RoomW'(FLIP_LANES);
      room[bank] = need <= RoomW'(PLM_WM_QUEUE_DEPTH);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flip_ready_q <= 1'b0;
    else flip_ready_q <= &room;
  end

  assign flip_ready_o = flip_ready_q;

  // Count queue entries and writes in flight per slot
  logic [Slots-1:0][PendingW-1:0] pending_q;
  logic [FLIP_LANES-1:0] merged_any;
  logic [Slots-1:0] staged_slot;

  always_comb begin
    for (int lane = 0; lane < FLIP_LANES; lane++) begin
      merged_any[lane] = 1'b0;
      for (int bank = 0; bank < Banks; bank++) begin
        merged_any[lane] = merged_any[lane] | bank_merged[bank][lane];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [LaneCountW-1:0] added;
    logic [BankCountW-1:0] written;
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        added   = '0;
        written = '0;
        for (int lane = 0; lane < FLIP_LANES; lane++) begin
          added = added + LaneCountW'(stage_valid_q[lane] && !merged_any[lane] &&
              stage_q[lane].flip.slot == PLM_WM_SLOT_W'(slot));
        end
        for (int bank = 0; bank < Banks; bank++) begin
          written = written + BankCountW'(flip_write[bank] &&
              flip_write_slot[bank] == PLM_WM_SLOT_W'(slot));
        end
        pending_q[slot] <= pending_q[slot] + PendingW'(added) - PendingW'(written);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      staged_slot[slot] = 1'b0;
      for (int lane = 0; lane < FLIP_LANES; lane++) begin
        if (stage_valid_q[lane] && stage_q[lane].flip.slot == PLM_WM_SLOT_W'(slot))
          staged_slot[slot] = 1'b1;
      end
      settled_o[slot] = (pending_q[slot] == '0) && !staged_slot[slot];
    end
  end

  // Request rules
  logic arrival_active;
  logic flip_into_arrival;
  logic bad_index;

  assign arrival_active = arrive_valid != '0;

  always_comb begin
    flip_into_arrival = 1'b0;
    bad_index = 1'b0;
    for (int lane = 0; lane < FLIP_LANES; lane++) begin
      if (accept[lane] && flip_slot_i[lane] == arrive_slot_i && arrival_active)
        flip_into_arrival = 1'b1;
      if (flip_valid_i[lane] && 32'(flip_halfrow_i[lane]) >= PLM_WM_HALFROWS) bad_index = 1'b1;
    end
    for (int lane = 0; lane < READ_LANES; lane++) begin
      if (read_valid_i[lane] && 32'(read_halfrow_i[lane]) >= PLM_WM_HALFROWS) bad_index = 1'b1;
    end
    for (int lane = 0; lane < PLM_RX_ROW_LANES; lane++) begin
      if (arrive_row_i[lane].valid && 32'(arrive_row_i[lane].row) >= PLM_N) bad_index = 1'b1;
    end
  end

  `PLM_ASSERT(NoBankCollision, clk_i, rst_ni, collision == '0)
  `PLM_ASSERT(ArrivalSlotSettled, clk_i, rst_ni, arrival_active |-> settled_o[arrive_slot_i])
  `PLM_ASSERT(NoFlipIntoArrival, clk_i, rst_ni, !flip_into_arrival)
  `PLM_ASSERT(IndexInRange, clk_i, rst_ni, !bad_index)
  `PLM_ASSERT(ReadLatency, clk_i, rst_ni, read_valid_o == $past(read_valid_i, PLM_WM_READ_LATENCY))

`ifndef SYNTHESIS
  // Ghost accounting of single flips. A pop takes every flip queued for its
  // address, and a write retires what its pop took.
  int unsigned ghost_queued[Banks][PLM_WM_RAM_DEPTH];
  int unsigned ghost_flight[Banks][PLM_WM_RAM_DEPTH];
  longint unsigned ghost_accepted[Slots];
  longint unsigned ghost_written[Slots];
  int unsigned lane_flips[FLIP_LANES];
  int unsigned stage_flips_q[FLIP_LANES];
  longint unsigned accepted_step[Slots];
  longint unsigned written_step[Slots];
  logic ghost_pop_empty;
  logic ghost_write_empty;
  logic ghost_settled_wrong;

  always_comb begin
    for (int lane = 0; lane < FLIP_LANES; lane++) begin
      lane_flips[lane] = 0;
      for (int other = lane; other < FLIP_LANES; other++) begin
        if (same[lane][other]) lane_flips[lane]++;
      end
    end
    for (int slot = 0; slot < Slots; slot++) begin
      accepted_step[slot] = 0;
      written_step[slot]  = 0;
      for (int lane = 0; lane < FLIP_LANES; lane++) begin
        if (accept[lane] && flip_slot_i[lane] == PLM_WM_SLOT_W'(slot)) accepted_step[slot]++;
      end
      for (int bank = 0; bank < Banks; bank++) begin
        if (flip_write[bank] && flip_write_slot[bank] == PLM_WM_SLOT_W'(slot))
          written_step[slot] += longint'(ghost_flight[bank][flip_write_addr[bank]]);
      end
    end
    ghost_pop_empty   = 1'b0;
    ghost_write_empty = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      if (flip_pop[bank] && ghost_queued[bank][flip_pop_addr[bank]] == 0) ghost_pop_empty = 1'b1;
      if (flip_write[bank] && ghost_flight[bank][flip_write_addr[bank]] == 0)
        ghost_write_empty = 1'b1;
    end
    ghost_settled_wrong = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (settled_o[slot] != (ghost_accepted[slot] == ghost_written[slot]))
        ghost_settled_wrong = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int addr = 0; addr < PLM_WM_RAM_DEPTH; addr++) begin
          ghost_queued[bank][addr] <= 0;
          ghost_flight[bank][addr] <= 0;
        end
      end
      for (int slot = 0; slot < Slots; slot++) begin
        ghost_accepted[slot] <= 0;
        ghost_written[slot]  <= 0;
      end
      for (int lane = 0; lane < FLIP_LANES; lane++) stage_flips_q[lane] <= 0;
    end else begin
      for (int bank = 0; bank < Banks; bank++) begin
        if (flip_pop[bank]) begin
          ghost_flight[bank][flip_pop_addr[bank]] <= ghost_queued[bank][flip_pop_addr[bank]];
          ghost_queued[bank][flip_pop_addr[bank]] <= 0;
        end
        if (flip_write[bank]) ghost_flight[bank][flip_write_addr[bank]] <= 0;
      end
      for (int lane = 0; lane < FLIP_LANES; lane++) begin
        if (stage_valid_q[lane]) begin
          if (flip_pop[stage_q[lane].bank] &&
              flip_pop_addr[stage_q[lane].bank] == stage_q[lane].flip.addr)
            ghost_queued[stage_q[lane].bank][stage_q[lane].flip.addr] <= stage_flips_q[lane];
          else
            ghost_queued[stage_q[lane].bank][stage_q[lane].flip.addr] <=
                ghost_queued[stage_q[lane].bank][stage_q[lane].flip.addr] + stage_flips_q[lane];
        end
        stage_flips_q[lane] <= leader[lane] ? lane_flips[lane] : 0;
      end
      for (int slot = 0; slot < Slots; slot++) begin
        ghost_accepted[slot] <= ghost_accepted[slot] + accepted_step[slot];
        ghost_written[slot]  <= ghost_written[slot] + written_step[slot];
      end
    end
  end

  `PLM_ASSERT(GhostPopHasFlips, clk_i, rst_ni, !ghost_pop_empty)
  `PLM_ASSERT(GhostWriteHasFlips, clk_i, rst_ni, !ghost_write_empty)
  `PLM_ASSERT(GhostSettled, clk_i, rst_ni, !ghost_settled_wrong)
`endif

  `PLM_ASSERT_INIT(LanesFit, FLIP_LANES <= PLM_WM_QUEUE_DEPTH / 2)

endmodule
