// Clock and reset generator

module plm_tb_clock_reset (
    output logic        clk_o,
    output logic        rst_no,
    output logic [63:0] edge_o
);

  import plm_tb_pkg::*;

  logic rst_last = 1'b1;

  initial begin
    clk_o  = 1'b0;
    rst_no = 1'b1;
    edge_o = '0;
  end

  // Toggle the clock
  always #(TB_HALF_PERIOD) clk_o = ~clk_o;

  // Count rising edges, the first one is edge 0
  always @(posedge clk_o) begin
    edge_o <= edge_o + 1;
  end

  // Log rst_ni at the first edge and on every change
  always @(posedge clk_o) begin
    if (edge_o == 0 || rst_no != rst_last) begin
      trace_put(TRACE_H, $sformatf("H %0d %0d", edge_o, rst_no));
    end
    rst_last <= rst_no;
  end

  // Pull the reset low before edge 0
  // It falls twice because the soft-reset nets inside the block start from
  // random values, and a net that is already low at the first fall gives the
  // asynchronous reset no event. The second fall reaches every reset net.
  task automatic power_on_reset();
    #1;
    rst_no = 1'b0;
    #1;
    rst_no = 1'b1;
    #1;
    rst_no = 1'b0;
  endtask

  // Assert the reset between edges, as a real asynchronous reset would
  task automatic assert_reset(output longint first_low_edge);
    @(negedge clk_o);
    #(TB_HALF_PERIOD / 2);
    rst_no = 1'b0;
    first_low_edge = longint'(edge_o);
  endtask

  // Pulse the reset low and high again between two edges, fall_ps and rise_ps after the first
  // No edge samples the pulse, so the H lines are written for the next edge by hand, low then
  // high, after the flush of the current edge. The reset ends at that edge.
  task automatic pulse_reset(int unsigned fall_ps, int unsigned rise_ps, output longint end_edge);
    if (fall_ps == 0 || rise_ps <= fall_ps || rise_ps + 2 > 2 * TB_HALF_PERIOD) begin
      $fatal(1, "reset pulse from %0d to %0d ps does not fit between two edges", fall_ps, rise_ps);
    end
    @(posedge clk_o);
    #(fall_ps);
    rst_no = 1'b0;
    #(rise_ps - fall_ps);
    rst_no = 1'b1;
    end_edge = longint'(edge_o);
    if (rise_ps < TB_HALF_PERIOD) #(TB_HALF_PERIOD - rise_ps + 1);
    else #1;
    trace_put(TRACE_H, $sformatf("H %0d 0", end_edge));
    trace_put(TRACE_H, $sformatf("H %0d 1", end_edge));
  endtask

  // Release the reset right after an edge, so it is first sampled high at the next edge
  task automatic release_reset(output longint end_edge);
    @(posedge clk_o);
    rst_no <= 1'b1;
    end_edge = longint'(edge_o) + 1;
  endtask

endmodule
