// Decode loop cover points

`include "plm_assert.svh"

module plm_tb_cover_decode (
    input logic clk_i,
    input logic rst_ni,
    input logic router_hold_i,
    input logic router_extra_i,
    input logic read_merged_i,
    input logic writeback_rmw_i,
    input logic skipped_i,
    input logic late_pass_i,
    input logic store_full_i,
    input logic flip_full_i
);

  `PLM_COVER(rx_router_hold, clk_i, rst_ni, router_hold_i)
  `PLM_COVER(rx_router_extra, clk_i, rst_ni, router_extra_i)
  `PLM_COVER(rx_read_merged, clk_i, rst_ni, read_merged_i)
  `PLM_COVER(rx_writeback_rmw, clk_i, rst_ni, writeback_rmw_i)
  `PLM_COVER(rx_group_skipped, clk_i, rst_ni, skipped_i)
  `PLM_COVER(rx_pass_late, clk_i, rst_ni, late_pass_i)
  `PLM_COVER(rx_store_fifo_room_mark, clk_i, rst_ni, store_full_i)
  `PLM_COVER(rx_flip_fifo_room_mark, clk_i, rst_ni, flip_full_i)

endmodule

bind plm_rx_decode plm_tb_cover_decode u_cover_decode (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .router_hold_i  (router_hold_o),
    .router_extra_i (router_extra_o),
    .read_merged_i  (read_valid && read_merged != '0),
    .writeback_rmw_i((writeback.lane_valid & ~writeback.plain) != '0),
    .skipped_i      (skipped_inc_o != '0),
    .late_pass_i    (late_pass_o),
    .store_full_i   (upd_room != '1),
    .flip_full_i    (flip_room_i != '1)
);
