// Receive window memory

`include "plm_assert.svh"

module plm_window_mem
  import plm_pkg::*;
  import plm_wm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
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
    input plm_flip_entry_t flip_i[PLM_FLIP_BANKS][PLM_ROUTE_K],
    output logic [PLM_FLIP_BANKS-1:0] flip_room_o,
    output logic [PLM_FLIP_BANKS-1:0][PLM_LEVELS-1:0] flip_level_o,
    output logic [PLM_BLOCK_SLOTS-1:0] settled_o,
    output logic [PLM_WM_TOTAL_W-1:0] corr_ones_o,
    output logic [PLM_WM_TOTAL_W-1:0] corr_zeros_o
);

  localparam int unsigned Banks = PLM_WM_BANKS;
  localparam int unsigned Slots = PLM_BLOCK_SLOTS;
  localparam int unsigned Halves = 2 * PLM_RX_ROW_LANES;
  localparam int unsigned HalfW = $clog2(Halves);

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

  // Bank requests
  logic [Banks-1:0] bank_arrive;
  logic [Banks-1:0][HalfW-1:0] arrive_pick;
  logic [Banks-1:0] bank_read;
  plm_wm_addr_t [Banks-1:0] bank_read_addr;
  logic [Banks-1:0] collision;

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
    end
  end

  // Banks
  plm_wm_half_t bank_data[Banks];
  logic [Banks-1:0][Slots-1:0] bank_pending;
  logic [Banks-1:0][PLM_WM_COUNT_W-1:0] bank_ones;
  logic [Banks-1:0][PLM_WM_COUNT_W-1:0] bank_zeros;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_bank
    plm_wm_bank u_bank (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .arrive_write_i(bank_arrive[bank]),
        .arrive_addr_i (arrive_q[arrive_pick[bank]].addr),
        .arrive_data_i (arrive_q[arrive_pick[bank]].data),
        .read_i        (bank_read[bank]),
        .read_addr_i   (bank_read_addr[bank]),
        .read_data_o   (bank_data[bank]),
        .flip_i        (flip_i[bank]),
        .room_o        (flip_room_o[bank]),
        .level_o       (flip_level_o[bank]),
        .pending_o     (bank_pending[bank]),
        .corr_ones_o   (bank_ones[bank]),
        .corr_zeros_o  (bank_zeros[bank])
    );
  end

  // Settle a slot once no bank holds its flips and none arrives
  logic [Slots-1:0] incoming;
  logic [Slots-1:0] settled_d;
  logic [Slots-1:0] settled_q;

  always_comb begin
    incoming = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int port = 0; port < PLM_ROUTE_K; port++) begin
        if (flip_i[bank][port].valid) incoming[flip_i[bank][port].block] = 1'b1;
      end
    end
    for (int slot = 0; slot < Slots; slot++) begin
      settled_d[slot] = !incoming[slot];
      for (int bank = 0; bank < Banks; bank++) begin
        if (bank_pending[bank][slot]) settled_d[slot] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= '1;
    else settled_q <= settled_d;
  end

  assign settled_o = settled_q;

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

  // Request rules
  logic arrival_active;
  logic flip_into_arrival;
  logic flip_wrong_bank;
  logic bad_index;

  assign arrival_active = arrive_valid != '0;

  always_comb begin
    flip_into_arrival = 1'b0;
    flip_wrong_bank = 1'b0;
    bad_index = 1'b0;
    for (int bank = 0; bank < Banks; bank++) begin
      for (int port = 0; port < PLM_ROUTE_K; port++) begin
        if (flip_i[bank][port].valid) begin
          if (flip_i[bank][port].block == arrive_slot_i && arrival_active) flip_into_arrival = 1'b1;
          if (plm_wm_bank(
                  flip_i[bank][port].block[0], flip_i[bank][port].halfrow
              ) != PLM_WM_BANK_W'(bank))
            flip_wrong_bank = 1'b1;
          if (32'(flip_i[bank][port].halfrow) >= PLM_WM_HALFROWS ||
              32'(flip_i[bank][port].byte_index) >= PLM_WM_BYTES)
            bad_index = 1'b1;
        end
      end
    end
    for (int lane = 0; lane < READ_LANES; lane++) begin
      if (read_valid_i[lane] && 32'(read_halfrow_i[lane]) >= PLM_WM_HALFROWS) bad_index = 1'b1;
    end
    for (int lane = 0; lane < PLM_RX_ROW_LANES; lane++) begin
      if (arrive_row_i[lane].valid && 32'(arrive_row_i[lane].row) >= PLM_N) bad_index = 1'b1;
    end
  end

  `PLM_RESET_AGE(reset_age_q, clk_i, rst_ni)

  `PLM_ASSERT(NoBankCollision, clk_i, rst_ni, collision == '0)
  `PLM_ASSERT(ArrivalSlotSettled, clk_i, rst_ni, arrival_active |-> settled_o[arrive_slot_i])
  `PLM_ASSERT(NoFlipIntoArrival, clk_i, rst_ni, !flip_into_arrival)
  `PLM_ASSERT(FlipInOwnBank, clk_i, rst_ni, !flip_wrong_bank)
  `PLM_ASSERT(IndexInRange, clk_i, rst_ni, !bad_index)
  `PLM_ASSERT(ReadLatency, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, PLM_WM_READ_LATENCY)
                                          |-> read_valid_o == $past(read_valid_i,
                                                                    PLM_WM_READ_LATENCY))

`ifndef SYNTHESIS
  // Check settled_o against the recount of every bank
  logic [Banks-1:0][Slots-1:0] scan_busy;
  logic [Slots-1:0] scan_clear;

  for (genvar bank = 0; bank < Banks; bank++) begin : gen_scan
    always_comb begin
      for (int slot = 0; slot < Slots; slot++) begin
        scan_busy[bank][slot] = gen_bank[bank].u_bank.slot_scan[slot] != '0;
      end
    end
  end

  always_comb begin
    scan_clear = '1;
    for (int bank = 0; bank < Banks; bank++) scan_clear = scan_clear & ~scan_busy[bank];
  end

  `PLM_ASSERT(SettledMeansEmpty, clk_i, rst_ni, (settled_o & ~scan_clear) == '0)
  `PLM_ASSERT(SettledExact, clk_i, rst_ni, `PLM_RESET_HELD(reset_age_q, 1) |-> settled_o == $past
                                           (scan_clear & ~incoming))
`endif

  `PLM_ASSERT_INIT(BanksMatch, PLM_FLIP_BANKS == PLM_WM_BANKS)

endmodule
