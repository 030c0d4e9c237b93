// Window memory bank

`include "plm_assert.svh"

module plm_wm_bank
  import plm_wm_pkg::*;
#(
    parameter int unsigned LANES = 8
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    arrive_write_i,
    input  plm_wm_addr_t                            arrive_addr_i,
    input  plm_wm_half_t                            arrive_data_i,
    input  logic                                    read_i,
    input  plm_wm_addr_t                            read_addr_i,
    output plm_wm_half_t                            read_data_o,
    input  logic         [               LANES-1:0] flip_valid_i,
    input  plm_wm_flip_t                            flip_i           [LANES],
    output logic         [               LANES-1:0] flip_merged_o,
    output logic         [PLM_WM_QUEUE_COUNT_W-1:0] queue_count_o,
    output logic                                    flip_pop_o,
    output plm_wm_addr_t                            flip_pop_addr_o,
    output logic                                    flip_write_o,
    output plm_wm_slot_t                            flip_write_slot_o,
    output plm_wm_addr_t                            flip_write_addr_o,
    output logic         [      PLM_WM_COUNT_W-1:0] corr_ones_o,
    output logic         [      PLM_WM_COUNT_W-1:0] corr_zeros_o
);

  localparam int unsigned Ops = PLM_WM_RMW_OPS;
  localparam int unsigned OpPtrW = $clog2(Ops);
  localparam int unsigned PadW = PLM_WM_RAM_WIDTH - PLM_WM_HALF_BITS;

  logic head_valid;
  plm_wm_flip_t head;
  logic pop;

  logic [Ops-1:0] op_valid_q;
  logic [Ops-1:0] op_full_q;
  plm_wm_slot_t op_slot_q[Ops];
  plm_wm_addr_t op_addr_q[Ops];
  plm_wm_half_t op_bits_q[Ops];
  logic [OpPtrW-1:0] op_head_q;
  logic [OpPtrW-1:0] op_tail_q;
  logic capture_q;
  logic [OpPtrW-1:0] capture_index_q;

  logic ram_enable;
  logic ram_write;
  plm_wm_addr_t ram_addr;
  logic [PLM_WM_RAM_WIDTH-1:0] ram_write_data;
  logic [PLM_WM_RAM_WIDTH-1:0] ram_read_data;

  plm_wm_flip_queue #(
      .LANES(LANES)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lane_valid_i (flip_valid_i),
      .lane_flip_i  (flip_i),
      .lane_merged_o(flip_merged_o),
      .head_valid_o (head_valid),
      .head_o       (head),
      .pop_i        (pop),
      .count_o      (queue_count_o)
  );

  // Schedule the read-modify-write around arrival and read lanes
  logic busy;
  logic head_full;
  logic hazard;
  logic write_back;

  assign busy = arrive_write_i || read_i;
  assign head_full = op_valid_q[op_head_q] && op_full_q[op_head_q];

  // Hold a queued address back while an older update of it is in flight
  always_comb begin
    hazard = 1'b0;
    for (int op = 0; op < Ops; op++) begin
      if (op_valid_q[op] && op_addr_q[op] == head.addr) hazard = 1'b1;
    end
  end

  assign write_back = !busy && head_full;
  assign pop = !busy && !head_full && head_valid && !op_valid_q[op_tail_q] && !hazard;

  // Track operations in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= '0;
      op_full_q <= '0;
      op_head_q <= '0;
      op_tail_q <= '0;
      capture_q <= 1'b0;
      capture_index_q <= '0;
    end else begin
      if (pop) begin
        op_valid_q[op_tail_q] <= 1'b1;
        op_full_q[op_tail_q] <= 1'b0;
        op_tail_q <= op_tail_q + 1'b1;
      end
      if (capture_q) op_full_q[capture_index_q] <= 1'b1;
      if (write_back) begin
        op_valid_q[op_head_q] <= 1'b0;
        op_head_q <= op_head_q + 1'b1;
      end
      capture_q <= pop;
      capture_index_q <= op_tail_q;
    end
  end

  // Load the mask, then fold in the read data
  always_ff @(posedge clk_i) begin
    if (pop) begin
      op_slot_q[op_tail_q] <= head.slot;
      op_addr_q[op_tail_q] <= head.addr;
      op_bits_q[op_tail_q] <= head.mask;
    end
    if (capture_q) begin
      op_bits_q[capture_index_q] <= op_bits_q[capture_index_q] ^
          ram_read_data[PLM_WM_HALF_BITS-1:0];
    end
  end

  // Count corrected bits by their value before the flip
  // The capture cycle already carries the macro read, so only 16-bit slices
  // are counted there and the slices are summed a cycle later.
  localparam int unsigned SliceBits = 16;
  localparam int unsigned Slices = PLM_WM_HALF_BITS / SliceBits;
  localparam int unsigned SliceW = $clog2(SliceBits + 1);

  plm_wm_half_t old_bits;
  logic [Slices-1:0][SliceW-1:0] ones_slice_d;
  logic [Slices-1:0][SliceW-1:0] zeros_slice_d;
  logic [Slices-1:0][SliceW-1:0] ones_slice_q;
  logic [Slices-1:0][SliceW-1:0] zeros_slice_q;
  logic slices_valid_q;
  logic [PLM_WM_COUNT_W-1:0] ones_sum;
  logic [PLM_WM_COUNT_W-1:0] zeros_sum;
  logic [PLM_WM_COUNT_W-1:0] ones_q;
  logic [PLM_WM_COUNT_W-1:0] zeros_q;

  assign old_bits = ram_read_data[PLM_WM_HALF_BITS-1:0];

  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      ones_slice_d[slice]  = '0;
      zeros_slice_d[slice] = '0;
      for (int bit_index = 0; bit_index < SliceBits; bit_index++) begin
        ones_slice_d[slice] = ones_slice_d[slice] + SliceW'(
            op_bits_q[capture_index_q][slice*SliceBits+bit_index] &&
            old_bits[slice*SliceBits+bit_index]);
        zeros_slice_d[slice] = zeros_slice_d[slice] + SliceW'(
            op_bits_q[capture_index_q][slice*SliceBits+bit_index] &&
            !old_bits[slice*SliceBits+bit_index]);
      end
    end
    ones_sum  = '0;
    zeros_sum = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      ones_sum  = ones_sum + PLM_WM_COUNT_W'(ones_slice_q[slice]);
      zeros_sum = zeros_sum + PLM_WM_COUNT_W'(zeros_slice_q[slice]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slices_valid_q <= 1'b0;
      ones_slice_q <= '0;
      zeros_slice_q <= '0;
      ones_q <= '0;
      zeros_q <= '0;
    end else begin
      slices_valid_q <= capture_q;
      if (capture_q) begin
        ones_slice_q  <= ones_slice_d;
        zeros_slice_q <= zeros_slice_d;
      end
      ones_q  <= slices_valid_q ? ones_sum : '0;
      zeros_q <= slices_valid_q ? zeros_sum : '0;
    end
  end

  assign corr_ones_o  = ones_q;
  assign corr_zeros_o = zeros_q;

  // Drive the port, arrival first
  always_comb begin
    ram_enable = arrive_write_i || read_i || write_back || pop;
    ram_write  = arrive_write_i || write_back;
    if (arrive_write_i) ram_addr = arrive_addr_i;
    else if (read_i) ram_addr = read_addr_i;
    else if (write_back) ram_addr = op_addr_q[op_head_q];
    else ram_addr = head.addr;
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

  assign read_data_o = ram_read_data[PLM_WM_HALF_BITS-1:0];

  logic unused_pad;
  assign unused_pad = ^ram_read_data[PLM_WM_RAM_WIDTH-1:PLM_WM_HALF_BITS];
  assign flip_pop_o = pop;
  assign flip_pop_addr_o = head.addr;
  assign flip_write_o = write_back;
  assign flip_write_slot_o = op_slot_q[op_head_q];
  assign flip_write_addr_o = op_addr_q[op_head_q];

  // Port and pipeline invariants
  `PLM_ASSERT(OneRequester, clk_i, rst_ni, !(arrive_write_i && read_i))
  `PLM_ASSERT(PopIntoFreeOp, clk_i, rst_ni, pop |-> !op_valid_q[op_tail_q])
  `PLM_ASSERT(CaptureReading, clk_i, rst_ni,
              capture_q |-> op_valid_q[capture_index_q] && !op_full_q[capture_index_q])
  `PLM_ASSERT(WriteAfterCapture, clk_i, rst_ni, write_back |-> op_full_q[op_head_q])
  `PLM_ASSERT(OpsDistinct, clk_i, rst_ni, &op_valid_q |-> op_addr_q[0] != op_addr_q[Ops-1])
  `PLM_ASSERT_INIT(TwoOps, Ops == 2)
  `PLM_ASSERT_INIT(SlicesCoverHalfRow, Slices * SliceBits == PLM_WM_HALF_BITS)

endmodule
