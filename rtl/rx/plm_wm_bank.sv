// Window memory bank

`include "plm_assert.svh"

module plm_wm_bank
  import plm_pkg::*;
  import plm_wm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = PLM_FLIP_FIFO_DEPTH,
    parameter int unsigned FOLD = PLM_WM_FOLD,
    parameter int unsigned PORTS = PLM_ROUTE_K,
    parameter int unsigned INFLIGHT = PLM_ROUTE_INFLIGHT,
    parameter int unsigned ROOM_MARK = PLM_ROOM_MARK
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  arrive_write_i,
    input  plm_wm_addr_t                          arrive_addr_i,
    input  plm_wm_half_t                          arrive_data_i,
    input  logic                                  read_i,
    input  plm_wm_addr_t                          read_addr_i,
    output plm_wm_half_t                          read_data_o,
    input  plm_flip_entry_t                       flip_i        [PORTS],
    output logic                                  room_o,
    output logic            [     PLM_LEVELS-1:0] level_o,
    output logic            [PLM_BLOCK_SLOTS-1:0] pending_o,
    output logic            [ PLM_WM_COUNT_W-1:0] corr_ones_o,
    output logic            [ PLM_WM_COUNT_W-1:0] corr_zeros_o
);

  localparam int unsigned Ops = PLM_WM_RMW_OPS;
  localparam int unsigned OpW = $clog2(Ops);
  localparam int unsigned Fold = FOLD;
  localparam int unsigned FoldW = $clog2(FOLD + 1);
  localparam int unsigned Slots = PLM_BLOCK_SLOTS;
  localparam int unsigned SlotCountW = $clog2(FIFO_DEPTH + Ops + 1);
  localparam int unsigned RamW = PLM_WM_RAM_WIDTH;
  localparam int unsigned PadW = RamW - PLM_WM_HALF_BITS;
  localparam int unsigned FlipsW = $clog2(Fold * PLM_WM_MASK_W + 1);

  // Address the incoming flips within the bank
  logic [PORTS-1:0] push_valid;
  plm_wm_entry_t push_entry[PORTS];

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      push_valid[port] = flip_i[port].valid;
      push_entry[port].addr = plm_wm_addr(flip_i[port].block, flip_i[port].halfrow);
      push_entry[port].byte_index = flip_i[port].byte_index;
      push_entry[port].mask = flip_i[port].mask;
    end
  end

  logic [Fold-1:0] head_valid;
  plm_wm_entry_t head[Fold];
  logic [FoldW-1:0] pop;

  plm_wm_flip_queue #(
      .DEPTH    (FIFO_DEPTH),
      .FOLD     (FOLD),
      .PORTS    (PORTS),
      .INFLIGHT (INFLIGHT),
      .ROOM_MARK(ROOM_MARK)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_entry_i(push_entry),
      .room_o      (room_o),
      .level_o     (level_o),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (pop)
  );

  // Open read-modify-write operations, oldest at op_head_q
  // An operation keeps the entries it took until its read data is captured,
  // and the corrected half-row from then on.
  logic [Ops-1:0] op_valid_q;
  logic [Ops-1:0] op_full_q;
  plm_wm_addr_t op_addr_q[Ops];
  logic [Ops-1:0][Fold-1:0] op_take_q;
  plm_wm_entry_t op_entry_q[Ops][Fold];
  plm_wm_half_t op_bits_q[Ops];
  logic [OpW-1:0] op_head_q;
  logic [OpW-1:0] op_tail_q;
  logic capture_q;
  logic [OpW-1:0] capture_index_q;

  // Give the port to arrival, then delivery, then the oldest captured operation
  logic busy;
  logic write_back;

  assign busy = arrive_write_i || read_i;
  assign write_back = !busy && op_valid_q[op_head_q] && op_full_q[op_head_q];

  // Hold the head back while its half-row is open
  logic hit_any;

  always_comb begin
    hit_any = 1'b0;
    for (int op = 0; op < Ops; op++) begin
      if (head_valid[0] && op_valid_q[op] && op_addr_q[op] == head[0].addr) hit_any = 1'b1;
    end
  end

  // Open an operation in a free port cycle
  logic start;

  assign start = !busy && !write_back && head_valid[0] && !hit_any && !op_valid_q[op_tail_q];

  // Take the run of entries behind the head that name the same half-row
  logic [ Fold-1:0] run;
  logic [FoldW-1:0] run_count;

  always_comb begin
    logic same;
    same = 1'b1;
    run_count = '0;
    for (int index = 0; index < Fold; index++) begin
      if (index > 0) same = same && head_valid[index] && head[index].addr == head[0].addr;
      run[index] = same;
      run_count  = run_count + FoldW'(same);
    end
  end

  assign pop = start ? run_count : '0;

  // Track the operations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= '0;
      op_full_q <= '0;
      op_head_q <= '0;
      op_tail_q <= '0;
      capture_q <= 1'b0;
      capture_index_q <= '0;
    end else begin
      if (start) begin
        op_valid_q[op_tail_q] <= 1'b1;
        op_full_q[op_tail_q] <= 1'b0;
        op_tail_q <= op_tail_q + 1'b1;
      end
      if (capture_q) op_full_q[capture_index_q] <= 1'b1;
      if (write_back) begin
        op_valid_q[op_head_q] <= 1'b0;
        op_head_q <= op_head_q + 1'b1;
      end
      capture_q <= start;
      capture_index_q <= op_tail_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      op_addr_q[op_tail_q]  <= head[0].addr;
      op_take_q[op_tail_q]  <= run;
      op_entry_q[op_tail_q] <= head;
    end
  end

  // Spread the taken entries over the half-row being captured
  logic [RamW-1:0] ram_read_data;
  plm_wm_half_t read_bits;
  plm_wm_half_t capture_mask;
  logic [FlipsW-1:0] capture_events;

  assign read_bits = ram_read_data[PLM_WM_HALF_BITS-1:0];

  always_comb begin
    capture_mask   = '0;
    capture_events = '0;
    for (int index = 0; index < Fold; index++) begin
      for (int byte_index = 0; byte_index < PLM_WM_BYTES; byte_index++) begin
        if (op_take_q[capture_index_q][index] &&
            op_entry_q[capture_index_q][index].byte_index == PLM_WM_BYTE_W'(byte_index)) begin
          capture_mask[byte_index*PLM_WM_MASK_W+:PLM_WM_MASK_W] ^=
              op_entry_q[capture_index_q][index].mask;
        end
      end
      if (op_take_q[capture_index_q][index]) begin
        capture_events = capture_events +
            FlipsW'($countones(op_entry_q[capture_index_q][index].mask));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_q) op_bits_q[capture_index_q] <= read_bits ^ capture_mask;
  end

  // Drive the port
  logic ram_enable;
  logic ram_write;
  plm_wm_addr_t ram_addr;
  logic [RamW-1:0] ram_write_data;

  always_comb begin
    ram_enable = arrive_write_i || read_i || write_back || start;
    ram_write  = arrive_write_i || write_back;
    if (arrive_write_i) ram_addr = arrive_addr_i;
    else if (read_i) ram_addr = read_addr_i;
    else if (write_back) ram_addr = op_addr_q[op_head_q];
    else ram_addr = head[0].addr;
    if (arrive_write_i) ram_write_data = {PadW'(0), arrive_data_i};
    else ram_write_data = {PadW'(0), op_bits_q[op_head_q]};
  end

  plm_ram_sp #(
      .DEPTH(PLM_WM_RAM_DEPTH),
      .WIDTH(PLM_WM_RAM_WIDTH)
  ) u_ram (
      .clk_i       (clk_i),
      .enable_i    (ram_enable),
      .write_i     (ram_write),
      .addr_i      (ram_addr),
      .write_data_i(ram_write_data),
      .read_data_o (ram_read_data)
  );

  assign read_data_o = read_bits;

  logic unused_pad;
  assign unused_pad = ^ram_read_data[RamW-1:PLM_WM_HALF_BITS];

  // Count corrected bits by their value before the flip
  // A bit flipped twice by the taken entries is missing from the net mask, so half the
  // difference between the flipped bits and the net mask is added to both counts.
  localparam int unsigned SliceBits = 16;
  localparam int unsigned Slices = PLM_WM_HALF_BITS / SliceBits;
  localparam int unsigned SliceW = $clog2(SliceBits + 1);

  logic [Slices-1:0][SliceW-1:0] ones_slice_d;
  logic [Slices-1:0][SliceW-1:0] net_slice_d;
  logic [Slices-1:0][SliceW-1:0] ones_slice_q;
  logic [Slices-1:0][SliceW-1:0] net_slice_q;
  logic [FlipsW-1:0] slice_events_q;
  logic slices_valid_q;
  logic [PLM_WM_COUNT_W-1:0] ones_sum;
  logic [PLM_WM_COUNT_W-1:0] net_sum;
  logic [PLM_WM_COUNT_W-1:0] ones_net_q;
  logic [PLM_WM_COUNT_W-1:0] net_q;
  logic [FlipsW-1:0] net_events_q;
  logic net_valid_q;
  logic [FlipsW-1:0] repeated;
  logic [PLM_WM_COUNT_W-1:0] ones_q;
  logic [PLM_WM_COUNT_W-1:0] zeros_q;

  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      ones_slice_d[slice] = '0;
      net_slice_d[slice]  = '0;
      for (int bit_index = 0; bit_index < SliceBits; bit_index++) begin
        ones_slice_d[slice] = ones_slice_d[slice] + SliceW'(
            capture_mask[slice*SliceBits+bit_index] && read_bits[slice*SliceBits+bit_index]);
        net_slice_d[slice] = net_slice_d[slice] + SliceW'(capture_mask[slice*SliceBits+bit_index]);
      end
    end
    ones_sum = '0;
    net_sum  = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      ones_sum = ones_sum + PLM_WM_COUNT_W'(ones_slice_q[slice]);
      net_sum  = net_sum + PLM_WM_COUNT_W'(net_slice_q[slice]);
    end
    repeated = (net_events_q - FlipsW'(net_q)) >> 1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slices_valid_q <= 1'b0;
      ones_slice_q <= '0;
      net_slice_q <= '0;
      slice_events_q <= '0;
      net_valid_q <= 1'b0;
      ones_net_q <= '0;
      net_q <= '0;
      net_events_q <= '0;
      ones_q <= '0;
      zeros_q <= '0;
    end else begin
      slices_valid_q <= capture_q;
      if (capture_q) begin
        ones_slice_q   <= ones_slice_d;
        net_slice_q    <= net_slice_d;
        slice_events_q <= capture_events;
      end
      net_valid_q <= slices_valid_q;
      if (slices_valid_q) begin
        ones_net_q   <= ones_sum;
        net_q        <= net_sum;
        net_events_q <= slice_events_q;
      end
      ones_q  <= net_valid_q ? ones_net_q + PLM_WM_COUNT_W'(repeated) : '0;
      zeros_q <= net_valid_q ? net_q - ones_net_q + PLM_WM_COUNT_W'(repeated) : '0;
    end
  end

  assign corr_ones_o  = ones_q;
  assign corr_zeros_o = zeros_q;

  // Count queued entries and open operations per block slot
  logic [Slots-1:0][SlotCountW-1:0] slot_count_q;
  logic [Slots-1:0][SlotCountW-1:0] slot_count_d;
  plm_wm_slot_t head_slot;
  plm_wm_slot_t write_slot;

  assign head_slot  = plm_wm_addr_slot(head[0].addr);
  assign write_slot = plm_wm_addr_slot(op_addr_q[op_head_q]);

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_count_d[slot] = slot_count_q[slot];
      for (int port = 0; port < PORTS; port++) begin
        slot_count_d[slot] = slot_count_d[slot] + SlotCountW'(push_valid[port] &&
            flip_i[port].block == PLM_WM_SLOT_W'(slot));
      end
      if (start && head_slot == PLM_WM_SLOT_W'(slot)) begin
        slot_count_d[slot] = slot_count_d[slot] - SlotCountW'(run_count) + 1'b1;
      end
      if (write_back && write_slot == PLM_WM_SLOT_W'(slot)) begin
        slot_count_d[slot] = slot_count_d[slot] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_count_q <= '0;
    else slot_count_q <= slot_count_d;
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) pending_o[slot] = slot_count_q[slot] != '0;
  end

  // Port and operation rules
  logic op_distinct;

  always_comb begin
    op_distinct = 1'b1;
    for (int op = 1; op < Ops; op++) begin
      if (op_valid_q[0] && op_valid_q[op] && op_addr_q[0] == op_addr_q[op]) op_distinct = 1'b0;
    end
  end

  `PLM_ASSERT(OneRequester, clk_i, rst_ni, !(arrive_write_i && read_i))
  `PLM_PROVE(OnePortUser, clk_i, rst_ni,
             3'(arrive_write_i) + 3'(read_i) + 3'(write_back) + 3'(start) <= 3'd1)
  `PLM_PROVE(StartIntoFreeOp, clk_i, rst_ni, !start || !op_valid_q[op_tail_q])
  `PLM_PROVE(CaptureReading, clk_i, rst_ni,
             !capture_q || (op_valid_q[capture_index_q] && !op_full_q[capture_index_q]))
  `PLM_PROVE(WriteAfterCapture, clk_i, rst_ni, !write_back || op_full_q[op_head_q])
  `PLM_PROVE(OpsDistinct, clk_i, rst_ni, op_distinct)

`ifndef SYNTHESIS
  // Pop only valid head entries
  logic pop_heads_valid;

  always_comb begin
    pop_heads_valid = 32'(pop) <= Fold;
    for (int index = 0; index < Fold; index++) begin
      if (32'(pop) > index && !head_valid[index]) pop_heads_valid = 1'b0;
    end
  end

  `PLM_PROVE(PopValidHeads, clk_i, rst_ni, pop_heads_valid)

  // Recount the slots from the FIFO contents and the open operations
  logic [Slots-1:0][SlotCountW-1:0] slot_scan;

  always_comb begin
    slot_scan = '0;
    for (int index = 0; index < FIFO_DEPTH; index++) begin
      if (u_queue.queued_valid[index]) begin
        slot_scan[plm_wm_addr_slot(u_queue.queued[index].addr)] += 1'b1;
      end
    end
    for (int op = 0; op < Ops; op++) begin
      if (op_valid_q[op]) slot_scan[plm_wm_addr_slot(op_addr_q[op])] += 1'b1;
    end
  end

  `PLM_PROVE(SlotCountMatches, clk_i, rst_ni, slot_scan == slot_count_q)

  // Look for a queued or open flip of the half-row that arrives
  // An arrival overwrites the half-row, so a flip still waiting for it would be lost.
  logic [FIFO_DEPTH-1:0] queued_arrival_row;
  logic [Ops-1:0] open_arrival_row;

  always_comb begin
    for (int index = 0; index < FIFO_DEPTH; index++) begin
      queued_arrival_row[index] = u_queue.queued_valid[index] &&
          u_queue.queued[index].addr == arrive_addr_i;
    end
    for (int op = 0; op < Ops; op++) begin
      open_arrival_row[op] = op_valid_q[op] && op_addr_q[op] == arrive_addr_i;
    end
  end

  // Keep the open operations in ring order, with only the newest one still reading
  logic [OpW-1:0] op_newest;

  assign op_newest = op_tail_q - 1'b1;

  `PLM_PROVE(OpsFromHead, clk_i, rst_ni, op_valid_q == '0 || op_valid_q[op_head_q])
  `PLM_PROVE(OpsFillRing, clk_i, rst_ni,
             (op_head_q == op_tail_q) == (op_valid_q == '0 || op_valid_q == '1))
  `PLM_PROVE(
      ReadingOpCaptured, clk_i, rst_ni,
      (op_valid_q & ~op_full_q) == '0 || (capture_q && capture_index_q == op_newest && (op_valid_q & ~op_full_q) == Ops'(1 << op_newest)))

  `PLM_PROVE(ArrivalRowQuiet, clk_i, rst_ni,
             !arrive_write_i || (queued_arrival_row == '0 && open_arrival_row == '0))
`endif

  `PLM_ASSERT_INIT(TwoOps, Ops == 2)
  `PLM_ASSERT_INIT(RunFitsHalfRow, Fold * PLM_WM_MASK_W < (1 << PLM_WM_COUNT_W))
  `PLM_ASSERT_INIT(SlicesCoverHalfRow, Slices * SliceBits == PLM_WM_HALF_BITS)
  `PLM_ASSERT_INIT(
      EntryWidths,
      PLM_BLOCK_SLOT_W == PLM_WM_SLOT_W && PLM_HALFROW_W == PLM_WM_HALFROW_W && PLM_FLIP_BYTE_W == PLM_WM_BYTE_W && PLM_FLIP_MASK_W == PLM_WM_MASK_W)

endmodule
