// Receive line driver

module plm_tb_rx_driver
  import plm_pkg::*;
(
    input  logic             clk_i,
    input  logic [     63:0] edge_i,
    output logic             line_valid_o,
    output logic [PLM_W-1:0] line_data_o
);

  import plm_tb_pkg::*;

  logic [PLM_W:0] word_queue[$];

  initial begin
    line_valid_o = 1'b0;
    line_data_o  = '0;
  end

  // Queue one line word, or an idle cycle when valid is low
  function automatic void push(logic valid, logic [PLM_W-1:0] data);
    word_queue.push_back({valid, data});
  endfunction

  // Queue the words of a hex file, one 128-digit word a line
  function automatic int unsigned load(string path);
    int                      file;
    int unsigned             count = 0;
    logic        [PLM_W-1:0] data;
    file = $fopen(path, "r");
    if (file == 0) return 0;
    while ($fscanf(
        file, "%h\n", data
    ) == 1) begin
      push(1'b1, data);
      count++;
    end
    $fclose(file);
    return count;
  endfunction

  function automatic bit idle();
    return word_queue.size() == 0;
  endfunction

  // Log the driven word, then drive the next one
  always @(posedge clk_i) begin
    if (line_valid_o) begin
      trace_put(TRACE_I, $sformatf("I %0d %h", edge_i, line_data_o));
    end
    if (word_queue.size() != 0) begin
      {line_valid_o, line_data_o} <= word_queue.pop_front();
    end else begin
      line_valid_o <= 1'b0;
    end
  end

endmodule
