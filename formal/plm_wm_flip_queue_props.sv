// Flip FIFO proof harness

`include "plm_assert.svh"

module plm_wm_flip_queue_props #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned FOLD = 2,
    parameter int unsigned PORTS = 2,
    parameter int unsigned INFLIGHT = 2,
    parameter int unsigned ROOM_MARK = 4,
    parameter int unsigned ENTRY_W = 2,
    localparam int unsigned FoldW = $clog2(FOLD + 1)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [PORTS-1:0]              push_valid_i,
    input logic [PORTS-1:0][ENTRY_W-1:0] push_entry_i,
    input logic [FoldW-1:0]              pop_i
);

  // Narrow entries, the queue never looks at their contents
  typedef logic [ENTRY_W-1:0] entry_t;

  entry_t push_entry[PORTS];
  logic room;
  logic [FOLD-1:0] head_valid;
  entry_t head[FOLD];

  always_comb begin
    for (int port = 0; port < PORTS; port++) push_entry[port] = push_entry_i[port];
  end

  plm_wm_flip_queue #(
      .DEPTH    (DEPTH),
      .FOLD     (FOLD),
      .PORTS    (PORTS),
      .INFLIGHT (INFLIGHT),
      .ROOM_MARK(ROOM_MARK),
      .entry_t  (entry_t)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_entry_i(push_entry),
      .room_o      (room),
      .head_valid_o(head_valid),
      .head_o      (head),
      .pop_i       (pop_i)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Push only while the room flag was high in this cycle or one of the last INFLIGHT - 1
  logic [INFLIGHT-1:0] room_seen_q;
  logic write_allowed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) room_seen_q <= '0;
    else room_seen_q <= {room_seen_q[INFLIGHT-2:0], room};
  end

  assign write_allowed = room || room_seen_q[INFLIGHT-2:0] != '0;

  `PLM_ASSUME(PushUnderRoom, clk_i, rst_ni, push_valid_i == '0 || write_allowed)

  // Pop only valid head entries, as the bank does
  logic pop_heads_valid;

  always_comb begin
    pop_heads_valid = 32'(pop_i) <= FOLD;
    for (int index = 0; index < FOLD; index++) begin
      if (32'(pop_i) > index && !head_valid[index]) pop_heads_valid = 1'b0;
    end
  end

  `PLM_ASSUME(PopValidHeads, clk_i, rst_ni, pop_heads_valid)

endmodule
