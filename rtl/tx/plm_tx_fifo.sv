// Transmit intake FIFO

`include "plm_assert.svh"

module plm_tx_fifo
  import plm_pkg::*;
#(
    parameter int unsigned DEPTH = PLM_TX_FIFO_DEPTH,
    parameter int unsigned WIDTH = PLM_W
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_valid_i,
    input  logic [WIDTH-1:0] push_data_i,
    output logic             push_ready_o,
    output logic             not_empty_o,
    input  logic             pop_i,
    output logic [WIDTH-1:0] pop_data_o
);

  localparam int unsigned AddrWidth = $clog2(DEPTH);
  localparam int unsigned CountWidth = $clog2(DEPTH + 1);
  localparam logic [CountWidth-1:0] Full = CountWidth'(DEPTH);

  logic                  push;
  logic [ AddrWidth-1:0] write_ptr_q;
  logic [ AddrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic                  ready_q;

  assign push = push_valid_i && ready_q;
  assign count_d = count_q + CountWidth'(push) - CountWidth'(pop_i);

  // Track occupancy and pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      ready_q     <= 1'b0;
    end else begin
      if (push) write_ptr_q <= write_ptr_q + 1'b1;
      if (pop_i) read_ptr_q <= read_ptr_q + 1'b1;
      count_q <= count_d;
      ready_q <= count_d != Full;
    end
  end

  // Store the words
  // No bypass is needed. A pop only takes a word counted at an earlier edge, so the RAM never
  // reads the address it writes in the same cycle.
  plm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i       (clk_i),
      .write_en_i  (push),
      .write_addr_i(write_ptr_q),
      .write_data_i(push_data_i),
      .read_en_i   (pop_i),
      .read_addr_i (read_ptr_q),
      .read_data_o (pop_data_o)
  );

  assign push_ready_o = ready_q;
  assign not_empty_o  = count_q != '0;

  // Check the invariants
  `PLM_ASSERT_INIT(DepthPowerOfTwo, DEPTH == (1 << AddrWidth))
  `PLM_ASSERT(PopNotEmpty, clk_i, rst_ni, pop_i |-> count_q != '0)
  `PLM_PROVE(CountBounded, clk_i, rst_ni, count_q <= Full)
  `PLM_PROVE(FullNotReady, clk_i, rst_ni, !(count_q == Full && ready_q))
  `PLM_PROVE(NoSameAddress, clk_i, rst_ni, !(push && pop_i) || write_ptr_q != read_ptr_q)

`ifndef SYNTHESIS
  logic [AddrWidth-1:0] pointer_gap;
  logic                 settled_q;

  assign pointer_gap = write_ptr_q - read_ptr_q;

  // Mark the edges after the first, from which tready follows the count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end

  `PLM_PROVE(PointersTrackCount, clk_i, rst_ni,
             (count_q == Full) || (count_q == CountWidth'(pointer_gap)))
  `PLM_PROVE(FullPointersMeet, clk_i, rst_ni, (count_q != Full) || (pointer_gap == '0))
  `PLM_PROVE(ReadyUnlessFull, clk_i, rst_ni, !settled_q || ready_q || (count_q == Full))
`endif

endmodule
