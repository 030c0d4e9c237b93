// Window memory flip FIFO

`include "plm_assert.svh"

module plm_wm_flip_queue
  import plm_wm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned DEPTH = PLM_FLIP_FIFO_DEPTH,
    parameter int unsigned FOLD = PLM_WM_FOLD,
    parameter int unsigned PORTS = PLM_ROUTE_K,
    parameter int unsigned INFLIGHT = PLM_ROUTE_INFLIGHT,
    parameter int unsigned ROOM_MARK = PLM_ROOM_MARK,
    parameter type entry_t = plm_wm_entry_t,
    localparam int unsigned FoldW = $clog2(FOLD + 1)
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic   [     PORTS-1:0] push_valid_i,
    input  entry_t                  push_entry_i[PORTS],
    output logic                    room_o,
    output logic   [PLM_LEVELS-1:0] level_o,
    output logic   [      FOLD-1:0] head_valid_o,
    output entry_t                  head_o      [ FOLD],
    input  logic   [     FoldW-1:0] pop_i
);

  // Entry n sits in way n mod Ways, row n / Ways, so that the Ways entries at
  // the head and at the tail each fall in different ways.
  localparam int unsigned Depth = DEPTH;
  localparam int unsigned Ways = FOLD;
  localparam int unsigned Rows = Depth / Ways;
  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PushW = $clog2(PORTS + 1);

  entry_t entry_q[Rows][Ways];
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic room_q;
  logic [PLM_LEVELS-1:0] level_q;

  // Rank the pushed entries in port order
  logic [PORTS-1:0][PushW-1:0] rank;
  logic [PushW-1:0] pushed;

  always_comb begin
    pushed = '0;
    for (int port = 0; port < PORTS; port++) begin
      rank[port] = pushed;
      pushed = pushed + PushW'(push_valid_i[port]);
    end
  end

  // Steer the pushed entries into their ways at the tail
  logic [WayW-1:0] tail_way;
  logic [RowW-1:0] tail_row;
  logic [Ways-1:0] way_write;
  logic [Ways-1:0][RowW-1:0] way_write_row;
  entry_t way_entry[Ways];

  assign tail_way = tail_q[WayW-1:0];
  assign tail_row = tail_q[PtrW-1:WayW];

  always_comb begin
    logic [WayW-1:0] offset;
    for (int way = 0; way < Ways; way++) begin
      offset = WayW'(way) - tail_way;
      way_write[way] = 1'b0;
      way_write_row[way] = tail_row + RowW'(WayW'(way) < tail_way);
      way_entry[way] = '0;
      for (int port = 0; port < PORTS; port++) begin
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
      level_q <= '1;
    end else begin
      head_q  <= head_q + PtrW'(pop_i);
      tail_q  <= tail_q + PtrW'(pushed);
      count_q <= count_d;
      room_q  <= count_d <= CountW'(Depth - ROOM_MARK);
      for (int unsigned level = 0; level < PLM_LEVELS; level++) begin
        level_q[level] <= count_d <= CountW'(plm_flip_level_mark(level));
      end
    end
  end

  assign room_o  = room_q;
  assign level_o = level_q;

  // Read one row of every way, then rotate the ways into head order
  logic [WayW-1:0] head_way;
  logic [RowW-1:0] head_row;
  entry_t way_head[Ways];

  assign head_way = head_q[WayW-1:0];
  assign head_row = head_q[PtrW-1:WayW];

  always_comb begin
    logic [RowW-1:0] row;
    for (int way = 0; way < Ways; way++) begin
      row = head_row + RowW'(WayW'(way) < head_way);
      way_head[way] = entry_q[row][way];
    end
    for (int index = 0; index < FOLD; index++) begin
      head_valid_o[index] = count_q > CountW'(index);
      head_o[index] = way_head[head_way+WayW'(index)];
    end
  end

`ifndef SYNTHESIS
  // Track the flag over the cycles in which a write may still follow it
  localparam int unsigned History = INFLIGHT > 1 ? INFLIGHT - 1 : 1;

  logic [History-1:0] room_history_q;
  logic write_allowed;
  logic [CountW:0] count_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) room_history_q <= '0;
    else room_history_q <= History'({room_history_q, room_o});
  end

  assign write_allowed = room_o || (INFLIGHT > 1 && room_history_q != '0);
  assign count_next = (CountW + 1)'(count_q) + (CountW + 1)'(pushed) - (CountW + 1)'(pop_i);

  `PLM_ASSERT(RoomContract, clk_i, rst_ni, push_valid_i != '0 |-> write_allowed)
  `PLM_ASSERT(PopWithinCount, clk_i, rst_ni, (CountW + 1)'(pop_i) <= (CountW + 1)'(count_q))
  `PLM_ASSERT(PopWithinFold, clk_i, rst_ni, 32'(pop_i) <= FOLD)
  `PLM_PROVE(NoOverflow, clk_i, rst_ni, count_next <= (CountW + 1)'(Depth))
  `PLM_PROVE(RoomMatchesCount, clk_i, rst_ni, room_q == (32'(count_q) + ROOM_MARK <= Depth))
  `PLM_PROVE(PointersMatchCount, clk_i, rst_ni, PtrW'(tail_q - head_q) == PtrW'(count_q))

  // Queue the same entries in a plain FIFO, one place per entry in port order
  entry_t plain_q[Depth];

  always_ff @(posedge clk_i) begin
    logic [PtrW-1:0] place;
    place = tail_q;
    for (int port = 0; port < PORTS; port++) begin
      if (push_valid_i[port]) begin
        plain_q[place] <= push_entry_i[port];
        place = place + 1'b1;
      end
    end
  end

  // List the queued entries from the head, for this check and for the bank's recount
  logic [Depth-1:0] queued_valid;
  entry_t queued[Depth];

  always_comb begin
    logic [PtrW-1:0] place;
    for (int offset = 0; offset < Depth; offset++) begin
      place = head_q + PtrW'(offset);
      queued_valid[offset] = 32'(offset) < 32'(count_q);
      queued[offset] = entry_q[place[PtrW-1:WayW]][place[WayW-1:0]];
    end
  end

  // Compare the head entries and every queued entry with the plain FIFO
  logic [ FOLD-1:0] head_differs;
  logic [Depth-1:0] entry_differs;

  always_comb begin
    for (int index = 0; index < FOLD; index++) begin
      head_differs[index] = head_valid_o[index] && head_o[index] != plain_q[head_q+PtrW'(index)];
    end
    for (int offset = 0; offset < Depth; offset++) begin
      entry_differs[offset] = queued_valid[offset] && queued[offset] != plain_q[head_q+PtrW'(offset)];
    end
  end

  `PLM_PROVE(HeadInOrder, clk_i, rst_ni, head_differs == '0)
  `PLM_PROVE(EntriesInOrder, clk_i, rst_ni, entry_differs == '0)
`endif

  `PLM_ASSERT_INIT(DepthPowerOfTwo, (1 << PtrW) == Depth)
  `PLM_ASSERT_INIT(WaysPowerOfTwo, (1 << WayW) == Ways && Ways > 1 && Rows > 1)
  `PLM_ASSERT_INIT(PushesFitWays, PORTS <= Ways)
  `PLM_ASSERT_INIT(MarkFits, ROOM_MARK >= PORTS * INFLIGHT && ROOM_MARK < Depth)

endmodule
