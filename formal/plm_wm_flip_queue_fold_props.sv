// Flip FIFO fold proof harness

`include "plm_assert.svh"

module plm_wm_flip_queue_fold_props
  import plm_pkg::*;
  import plm_wm_pkg::*;
  import plm_rx_decode_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 8,
    parameter int unsigned FOLD = 2,
    parameter int unsigned PORTS = 2,
    parameter int unsigned INFLIGHT = 2,
    parameter int unsigned ROOM_MARK = 4
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        arrive_write_i,
    input plm_wm_addr_t                arrive_addr_i,
    input plm_wm_half_t                arrive_data_i,
    input logic                        read_i,
    input plm_wm_addr_t                read_addr_i,
    input plm_flip_entry_t [PORTS-1:0] flip_i
);

  plm_flip_entry_t flip[PORTS];
  logic room;
  logic [PLM_BLOCK_SLOTS-1:0] pending;
  plm_wm_half_t read_data;
  logic [PLM_WM_COUNT_W-1:0] corr_ones;
  logic [PLM_WM_COUNT_W-1:0] corr_zeros;

  always_comb begin
    for (int port = 0; port < PORTS; port++) flip[port] = flip_i[port];
  end

  plm_wm_bank #(
      .FIFO_DEPTH(FIFO_DEPTH),
      .FOLD      (FOLD),
      .PORTS     (PORTS),
      .INFLIGHT  (INFLIGHT),
      .ROOM_MARK (ROOM_MARK)
  ) u_bank (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .arrive_write_i(arrive_write_i),
      .arrive_addr_i (arrive_addr_i),
      .arrive_data_i (arrive_data_i),
      .read_i        (read_i),
      .read_addr_i   (read_addr_i),
      .read_data_o   (read_data),
      .flip_i        (flip),
      .room_o        (room),
      .pending_o     (pending),
      .corr_ones_o   (corr_ones),
      .corr_zeros_o  (corr_zeros)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Push flips only while the room flag was high in this cycle or one of the last INFLIGHT - 1
  logic [INFLIGHT-1:0] room_seen_q;
  logic [PORTS-1:0] push;
  logic write_allowed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) room_seen_q <= '0;
    else room_seen_q <= {room_seen_q[INFLIGHT-2:0], room};
  end

  assign write_allowed = room || room_seen_q[INFLIGHT-2:0] != '0;

  // Address flips within the window, never into the arriving slot
  logic [PORTS-1:0] flip_out_of_range;
  logic [PORTS-1:0] flip_into_arrival;
  plm_wm_slot_t arrive_slot;

  assign arrive_slot = plm_wm_addr_slot(arrive_addr_i);

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      push[port] = flip_i[port].valid;
      flip_out_of_range[port] = flip_i[port].valid &&
          (32'(flip_i[port].block) >= PLM_BLOCK_SLOTS ||
           32'(flip_i[port].halfrow) >= PLM_WM_HALFROWS ||
           32'(flip_i[port].byte_index) >= PLM_WM_BYTES);
      flip_into_arrival[port] = arrive_write_i && flip_i[port].valid &&
          flip_i[port].block == arrive_slot;
    end
  end

  // Flip the first bit of half-rows 0 to 63 of slots 0 and 1 only, so that four bank addresses
  // collide often and the queued entries stay narrow
  logic [PORTS-1:0] flip_outside_corner;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      flip_outside_corner[port] = flip_i[port].valid &&
          (32'(flip_i[port].block) > 1 || 32'(flip_i[port].halfrow) > 63 ||
           flip_i[port].byte_index != '0 || flip_i[port].mask != 8'd1);
    end
  end

  `PLM_ASSUME(FlipInCorner, clk_i, rst_ni, flip_outside_corner == '0)
  `PLM_ASSUME(PushUnderRoom, clk_i, rst_ni, push == '0 || write_allowed)
  `PLM_ASSUME(FlipInRange, clk_i, rst_ni, flip_out_of_range == '0)
  `PLM_ASSUME(NoFlipIntoArrival, clk_i, rst_ni, flip_into_arrival == '0)

  // Write a half-row only into a settled slot, and serve one requester a cycle
  `PLM_ASSUME(ArrivalInRange, clk_i, rst_ni,
              !arrive_write_i || 32'(arrive_addr_i) < PLM_BLOCK_SLOTS * PLM_WM_SLOT_WORDS)
  `PLM_ASSUME(ArrivalSlotSettled, clk_i, rst_ni, !arrive_write_i || !pending[arrive_slot])
  `PLM_ASSUME(OneRequester, clk_i, rst_ni, !(arrive_write_i && read_i))

endmodule
