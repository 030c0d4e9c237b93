// Syndrome engine testbench

module plm_syndrome_engine_tb;

  import plm_pkg::*;

  localparam int unsigned Lanes = PLM_RX_ROW_LANES;
  localparam int unsigned DrainCycles = 16;
  localparam int unsigned ProgressCycles = 2000;

  logic clk;
  logic rst_n;
  plm_rx_word_t word;
  plm_rx_row_t rows[Lanes];
  plm_syn_upd_t syns[Lanes];

  int trace;
  int unsigned cycle;
  int unsigned errors;
  int unsigned rows_seen;
  int unsigned words_seen;

  plm_syndrome_engine u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .word_i(word),
      .row_o (rows),
      .syn_o (syns)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Record what the engine samples at every edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (trace != 0) begin
      if (!rst_n) begin
        $fwrite(trace, "R %0d\n", cycle);
      end else if (word.valid) begin
        $fwrite(trace, "W %0d %0d %h\n", cycle, word.index, word.data);
        words_seen <= words_seen + 1;
      end
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (rows[lane].valid || syns[lane].valid) begin
          $fwrite(trace, "O %0d %0d %0d %0d %h %0d %0d %h\n", cycle, lane, rows[lane].valid,
                  rows[lane].row, rows[lane].bits, syns[lane].valid, syns[lane].codeword,
                  syns[lane].value);
        end
      end
    end
  end

  // Check that each syndrome update travels with its row
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (rows[lane].valid != syns[lane].valid) begin
          $display("cycle %0d lane %0d: row valid %0b but syndrome valid %0b", cycle, lane,
                   rows[lane].valid, syns[lane].valid);
          errors <= errors + 1;
        end
        if (rows[lane].valid && syns[lane].codeword != rows[lane].row) begin
          $display("cycle %0d lane %0d: codeword %0d with row %0d", cycle, lane,
                   syns[lane].codeword, rows[lane].row);
          errors <= errors + 1;
        end
      end
      rows_seen <= rows_seen + (rows[0].valid ? 1 : 0) + (rows[1].valid ? 1 : 0);
    end
  end

  // Drive the stimulus, one cycle a line
  initial begin
    string stimulus_path;
    int stimulus;
    int fields;
    int unsigned line_number;
    int unsigned rst_value;
    int unsigned valid_value;
    int unsigned index_value;
    logic [PLM_W-1:0] data_value;

    cycle = 0;
    errors = 0;
    rows_seen = 0;
    words_seen = 0;
    trace = 0;
    rst_n = 1'b0;
    word = '0;

    if (!$value$plusargs("stimulus=%s", stimulus_path)) begin
      $display("TEST FAILED: no +stimulus given");
      $fatal(1);
    end
    stimulus = $fopen(stimulus_path, "r");
    if (stimulus == 0) begin
      $display("TEST FAILED: cannot open %s", stimulus_path);
      $fatal(1);
    end
    trace = $fopen("trace.txt", "w");
    if (trace == 0) begin
      $display("TEST FAILED: cannot open trace.txt");
      $fatal(1);
    end
    $fwrite(trace, "S %s\n", stimulus_path);
    $display("driving %s", stimulus_path);

    line_number = 0;
    while (!$feof(
        stimulus
    )) begin
      fields = $fscanf(stimulus, "%d %d %d %h\n", rst_value, valid_value, index_value, data_value);
      if (fields == -1) break;
      if (fields != 4) begin
        $display("TEST FAILED: line %0d of %s does not parse", line_number + 1, stimulus_path);
        $fatal(1);
      end
      @(posedge clk);
      rst_n <= rst_value[0];
      word.valid <= valid_value[0];
      word.index <= PLM_WORD_IDX_W'(index_value);
      word.data <= data_value;
      line_number++;
      if (line_number % ProgressCycles == 0) begin
        $display("cycle %0d: %0d words in, %0d rows out", cycle, words_seen, rows_seen);
      end
    end
    $fclose(stimulus);

    @(posedge clk);
    word.valid <= 1'b0;
    repeat (DrainCycles) @(posedge clk);
    $fclose(trace);
    trace = 0;

    $display("%0d cycles, %0d words in, %0d rows out, %0d lane errors", line_number, words_seen,
             rows_seen, errors);
    if (line_number == 0 || rows_seen == 0 || errors != 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
