// Router input FIFO

`include "plm_assert.svh"

module plm_route_fifo
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned DEPTH = PLM_ROUTER_FIFO_DEPTH,
    parameter int unsigned WIDTH = PLM_PAIR_SLOT_W + PLM_GROUP_W + 2 * PLM_BLOCK_SLOT_W +
        PLM_CANDIDATES * (1 + PLM_POS_W),
    localparam int unsigned PointerW = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_i,
    input  logic [ WIDTH-1:0] push_data_i,
    input  logic              pop_i,
    input  logic              flush_i,
    output logic [CountW-1:0] count_o,
    output logic [ WIDTH-1:0] head_o
);

  // Register file, never refused
  // The scheduler issues a group only against a credit, and a credit comes back when a group
  // leaves here, so a write always finds a free entry.
  logic [PointerW-1:0] write_pointer_q;
  logic [PointerW-1:0] read_pointer_q;
  logic [PointerW-1:0] read_pointer_d;
  logic [  CountW-1:0] count_q;
  logic [   WIDTH-1:0] read_data;

  function automatic logic [PointerW-1:0] pointer_next(logic [PointerW-1:0] pointer);
    return pointer == PointerW'(DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  // Empty the FIFO on a flush, which never meets a push or a pop
  always_comb begin
    if (flush_i) read_pointer_d = write_pointer_q;
    else if (pop_i) read_pointer_d = pointer_next(read_pointer_q);
    else read_pointer_d = read_pointer_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_pointer_q <= '0;
      read_pointer_q <= '0;
      count_q <= '0;
    end else begin
      if (push_i) write_pointer_q <= pointer_next(write_pointer_q);
      read_pointer_q <= read_pointer_d;
      count_q <= flush_i ? '0 : count_q + CountW'(push_i) - CountW'(pop_i);
    end
  end

  assign count_o = count_q;

  // Register each write, then keep it one more cycle
  // The macro pins are driven from flops only, to avoid a hold race from the input port. The
  // head is read one cycle ahead, from the pointer it will have, and a read returns the old word
  // of an entry written in the same cycle. An entry that becomes the head within two cycles of
  // its arrival is therefore taken from one of the two copies.
  logic [WIDTH-1:0] new_entry_q;
  logic [WIDTH-1:0] old_entry_q;
  logic new_valid_q;
  logic old_valid_q;
  logic [PointerW-1:0] new_pointer_q;
  logic [PointerW-1:0] old_pointer_q;

  always_ff @(posedge clk_i) begin
    new_entry_q <= push_data_i;
    old_entry_q <= new_entry_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_valid_q   <= 1'b0;
      old_valid_q   <= 1'b0;
      new_pointer_q <= '0;
      old_pointer_q <= '0;
    end else begin
      new_valid_q   <= push_i;
      old_valid_q   <= new_valid_q;
      new_pointer_q <= write_pointer_q;
      old_pointer_q <= new_pointer_q;
    end
  end

  plm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk_i       (clk_i),
      .write_en_i  (new_valid_q),
      .write_addr_i(new_pointer_q),
      .write_data_i(new_entry_q),
      .read_en_i   (1'b1),
      .read_addr_i (read_pointer_d),
      .read_data_o (read_data)
  );

  always_comb begin
    if (new_valid_q && new_pointer_q == read_pointer_q) begin
      head_o = new_entry_q;
    end else if (old_valid_q && old_pointer_q == read_pointer_q) begin
      head_o = old_entry_q;
    end else begin
      head_o = read_data;
    end
  end

`ifndef SYNTHESIS
  // Keep the entries in a plain FIFO beside the register file and its bypass
  logic [WIDTH-1:0] plain_q[DEPTH];
  logic [CountW:0] pointer_span;

  always_ff @(posedge clk_i) begin
    if (push_i) plain_q[write_pointer_q] <= push_data_i;
  end

  assign pointer_span = (CountW + 1)'(write_pointer_q) +
      (read_pointer_q > write_pointer_q ? (CountW + 1)'(DEPTH) : '0) -
      (CountW + 1)'(read_pointer_q);

  `PLM_PROVE(FifoHeadInOrder, clk_i, rst_ni, count_q == '0 || head_o == plain_q[read_pointer_q])
  `PLM_PROVE(FifoPointersMatchCount, clk_i, rst_ni,
             32'(pointer_span) == (32'(count_q) == DEPTH ? 0 : 32'(count_q)))
`endif

  `PLM_PROVE(FifoNeverFull, clk_i, rst_ni, !push_i || count_q < CountW'(DEPTH))
  `PLM_ASSERT(FifoPopHeld, clk_i, rst_ni, pop_i |-> count_q != '0)
  `PLM_ASSERT(FlushAlone, clk_i, rst_ni, flush_i |-> !push_i && !pop_i)

endmodule
