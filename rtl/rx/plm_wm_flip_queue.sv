// Window memory flip FIFO

`include "plm_assert.svh"

module plm_wm_flip_queue
  import plm_wm_pkg::*;
  import plm_rx_decode_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic          [  PLM_ROUTE_K-1:0] push_valid_i,
    input  plm_wm_entry_t                     push_entry_i[PLM_ROUTE_K],
    output logic                              room_o,
    output logic          [  PLM_WM_FOLD-1:0] head_valid_o,
    output plm_wm_entry_t                     head_o      [PLM_WM_FOLD],
    input  logic          [PLM_WM_FOLD_W-1:0] pop_i
);

  // Entry n sits in way n mod Ways, row n / Ways, so that the Ways entries at
  // the head and at the tail each fall in different ways.
  localparam int unsigned Depth = PLM_FLIP_FIFO_DEPTH;
  localparam int unsigned Ways = PLM_WM_FOLD;
  localparam int unsigned Rows = Depth / Ways;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PushW = $clog2(PLM_ROUTE_K + 1);

  plm_wm_entry_t entry_q[Rows][Ways];
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic room_q;

  // Rank the pushed entries in port order
  logic [PLM_ROUTE_K-1:0][PushW-1:0] rank;
  logic [PushW-1:0] pushed;

  always_comb begin
    pushed = '0;
    for (int port = 0; port < PLM_ROUTE_K; port++) begin
      rank[port] = pushed;
      pushed = pushed + PushW'(push_valid_i[port]);
    end
  end

  // Steer the pushed entries into their ways at the tail
  logic [WayW-1:0] tail_way;
  logic [RowW-1:0] tail_row;
  logic [Ways-1:0] way_write;
  logic [Ways-1:0][RowW-1:0] way_write_row;
  plm_wm_entry_t way_entry[Ways];

  assign tail_way = tail_q[WayW-1:0];
  assign tail_row = tail_q[PtrW-1:WayW];

  always_comb begin
    logic [WayW-1:0] offset;
    for (int way = 0; way < Ways; way++) begin
      offset = WayW'(way) - tail_way;
      way_write[way] = 1'b0;
      way_write_row[way] = tail_row + RowW'(WayW'(way) < tail_way);
      way_entry[way] = '0;
      for (int port = 0; port < PLM_ROUTE_K; port++) begin
        if (push_valid_i[port] && rank[port] == PushW'(offset)) begin
          way_write[way] = 1'b1;
          way_entry[way] = way_entry[way] | push_entry_i[port];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int way = 0; way < Ways; way++) begin
      for (int row = 0; row < Rows; row++) begin
        if (way_write[way] && way_write_row[way] == RowW'(row)) entry_q[row][way] <= way_entry[way];
      end
    end
  end

  // Update the pointers, the count and the room flag
  logic [CountW-1:0] count_d;

  assign count_d = count_q + CountW'(pushed) - CountW'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      room_q  <= 1'b1;
    end else begin
      head_q  <= head_q + PtrW'(pop_i);
      tail_q  <= tail_q + PtrW'(pushed);
      count_q <= count_d;
      room_q  <= count_d <= CountW'(Depth - PLM_ROOM_MARK);
    end
  end

  assign room_o = room_q;

  // Read one row of every way, then rotate the ways into head order
  logic [WayW-1:0] head_way;
  logic [RowW-1:0] head_row;
  plm_wm_entry_t way_head[Ways];

  assign head_way = head_q[WayW-1:0];
  assign head_row = head_q[PtrW-1:WayW];

  always_comb begin
    logic [RowW-1:0] row;
    for (int way = 0; way < Ways; way++) begin
      row = head_row + RowW'(WayW'(way) < head_way);
      way_head[way] = entry_q[row][way];
    end
    for (int index = 0; index < PLM_WM_FOLD; index++) begin
      head_valid_o[index] = count_q > CountW'(index);
      head_o[index] = way_head[head_way+WayW'(index)];
    end
  end

`ifndef SYNTHESIS
  // Track the flag over the cycles in which a write may still follow it
  localparam int unsigned History = PLM_ROUTE_INFLIGHT > 1 ? PLM_ROUTE_INFLIGHT - 1 : 1;

  logic [History-1:0] room_history_q;
  logic write_allowed;
  logic [CountW:0] count_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) room_history_q <= '0;
    else room_history_q <= History'({room_history_q, room_o});
  end

  assign write_allowed = room_o || (PLM_ROUTE_INFLIGHT > 1 && room_history_q != '0);
  assign count_next = (CountW + 1)'(count_q) + (CountW + 1)'(pushed) - (CountW + 1)'(pop_i);

  `PLM_ASSERT(RoomContract, clk_i, rst_ni, push_valid_i != '0 |-> write_allowed)
  `PLM_ASSERT(NoOverflow, clk_i, rst_ni, count_next <= (CountW + 1)'(Depth))
  `PLM_ASSERT(PopWithinCount, clk_i, rst_ni, (CountW + 1)'(pop_i) <= (CountW + 1)'(count_q))
  `PLM_ASSERT(PopWithinFold, clk_i, rst_ni, 32'(pop_i) <= PLM_WM_FOLD)
  `PLM_ASSERT(RoomMeansFree, clk_i, rst_ni, room_o |-> 32'(count_q) + PLM_ROOM_MARK <= Depth)
  `PLM_ASSERT(PointersMatchCount, clk_i, rst_ni, PtrW'(tail_q - head_q) == PtrW'(count_q))
`endif

  `PLM_ASSERT_INIT(DepthPowerOfTwo, (1 << PtrW) == Depth)
  `PLM_ASSERT_INIT(WaysPowerOfTwo, (1 << WayW) == Ways && Ways > 1 && Rows > 1)
  `PLM_ASSERT_INIT(PushesFitWays, PLM_ROUTE_K <= Ways)
  `PLM_ASSERT_INIT(MarkFits,
                   PLM_ROOM_MARK >= PLM_ROUTE_K * PLM_ROUTE_INFLIGHT && PLM_ROOM_MARK < Depth)

endmodule
