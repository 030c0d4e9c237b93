// Transmit line monitor

module plm_tb_line_monitor
  import plm_pkg::*;
(
    input logic             clk_i,
    input logic [     63:0] edge_i,
    input logic             line_valid_i,
    input logic [PLM_W-1:0] line_data_i
);

  import plm_tb_pkg::*;

  longint line_words = 0;

  // Log every valid line word
  always @(posedge clk_i) begin
    if (line_valid_i) begin
      trace_put(TRACE_L, $sformatf("L %0d %h", edge_i, line_data_i));
      line_words++;
    end
  end

endmodule
