// Receive client monitor

module plm_tb_rx_monitor
  import plm_pkg::*;
(
    input logic             clk_i,
    input logic [     63:0] edge_i,
    input logic             tvalid_i,
    input logic [PLM_W-1:0] tdata_i,
    input logic             tuser_i,
    input logic             tlast_i
);

  import plm_tb_pkg::*;

  longint client_words = 0;

  // Log every delivered client word
  always @(posedge clk_i) begin
    if (tvalid_i) begin
      trace_put(TRACE_X, $sformatf("X %0d %h %0d %0d", edge_i, tdata_i, tuser_i, tlast_i));
      client_words++;
    end
  end

endmodule
