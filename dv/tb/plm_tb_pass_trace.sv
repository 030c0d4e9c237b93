// Decode pass trace

module plm_tb_pass_trace
  import plm_pkg::*;
  import plm_rx_decode_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [                 63:0] edge_i,
    input logic                         boundary_i,
    input logic                         issue_i,
    input logic [PLM_ROUTER_FIFO_W-1:0] dropped_i,
    input logic [    PLM_CNT_INC_W-1:0] skipped_inc_i
);

  import plm_tb_pkg::*;

  longint      pass_edge = -1;
  int unsigned pass_issued = 0;

  // Note every fall of the reset, because a pulse between two edges is never sampled low
  bit          reset_fell = 1'b0;

  always @(negedge rst_ni) reset_fell = 1'b1;

  // Write every pass at the next boundary, by which it has applied its last group, and every
  // skip count on its own, because a pass can report skips after that boundary
  // A reset closes the open pass. After a pulse between two edges the edge that follows it is
  // then taken as usual, since the block runs from that edge on.
  always @(posedge clk_i) begin
    if (!rst_ni || reset_fell) begin
      if (pass_edge >= 0)
        trace_put(TRACE_P, $sformatf("P %0d %0d %0d", edge_i, pass_edge, pass_issued));
      pass_edge   = -1;
      reset_fell  = 1'b0;
    end
    if (rst_ni) begin
      if (boundary_i) begin
        if (pass_edge >= 0)
          trace_put(TRACE_P, $sformatf("P %0d %0d %0d", edge_i, pass_edge, pass_issued));
        pass_edge   = longint'(edge_i);
        pass_issued = 0;
      end
      if (issue_i) pass_issued++;

      // Take back the groups the router dropped, which were issued but never applied
      pass_issued -= int'(dropped_i);
      if (skipped_inc_i != '0) trace_put(TRACE_K, $sformatf("K %0d %0d", edge_i, skipped_inc_i));
    end
  end

endmodule

// Follow the decode loop of every receive core
bind plm_rx_core plm_tb_pass_trace u_pass_trace (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .edge_i       (tb_top.edge_count),
    .boundary_i   (u_decode.boundary_i),
    .issue_i      (u_decode.issue),
    .dropped_i    (u_decode.router_drop),
    .skipped_inc_i(u_decode.skipped_inc_o)
);
