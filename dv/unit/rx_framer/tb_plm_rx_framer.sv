// Receive framer testbench

module tb_plm_rx_framer;

  import plm_pkg::*;

  localparam time HalfPeriod = 1ns;

  logic clk;
  logic rst_n;
  logic line_valid;
  logic [PLM_W-1:0] line_data;
  plm_rx_word_t word;
  plm_rx_info_t info;
  logic pace;
  logic locked;
  plm_code_e code;
  logic switch_seen;
  logic lock_change;
  logic slip;
  logic disagree;

  plm_rx_framer dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .line_valid_i (line_valid),
      .line_data_i  (line_data),
      .word_o       (word),
      .info_o       (info),
      .pace_o       (pace),
      .locked_o     (locked),
      .code_o       (code),
      .switch_seen_o(switch_seen),
      .lock_change_o(lock_change),
      .slip_o       (slip),
      .disagree_o   (disagree)
  );

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  int unsigned edge_count;
  always @(posedge clk) edge_count <= edge_count + 1;

  // Log what the framer registered at the last edge
  int trace;
  plm_code_e last_code;
  logic last_switch_seen;

  task automatic log_outputs();
    if (word.valid) $fdisplay(trace, "W %0d %0d %0h", edge_count, word.index, word.data);
    if (info.valid) begin
      $fdisplay(trace, "F %0d %0d %0d %0d %0d", edge_count, info.frame_count, info.code,
                info.marked, info.copies_disagree);
    end
    if (pace) $fdisplay(trace, "P %0d", edge_count);
    if (lock_change) $fdisplay(trace, "L %0d %0d", edge_count, locked);
    if (slip) $fdisplay(trace, "S %0d", edge_count);
    if (disagree) $fdisplay(trace, "D %0d", edge_count);
    if (code != last_code || switch_seen != last_switch_seen) begin
      $fdisplay(trace, "C %0d %0d %0d", edge_count, code, switch_seen);
      last_code = code;
      last_switch_seen = switch_seen;
    end
  endtask

  // Replay the stimulus one line a cycle
  initial begin
    string stim_name;
    string trace_name;
    string kind;
    int stim;
    int lines;
    int words;
    logic [PLM_W-1:0] value;

    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("trace=%s", trace_name)) begin
      $display("TEST FAILED: +stim= and +trace= are required");
      $fatal(1);
    end
    stim  = $fopen(stim_name, "r");
    trace = $fopen(trace_name, "w");
    if (stim == 0 || trace == 0) begin
      $display("TEST FAILED: cannot open %s or %s", stim_name, trace_name);
      $fatal(1);
    end

    edge_count = 0;
    rst_n = 1'b0;
    line_valid = 1'b0;
    line_data = '0;
    last_code = PLM_CODE_T3;
    last_switch_seen = 1'b0;
    lines = 0;
    words = 0;

    @(negedge clk);
    $fdisplay(trace, "B %0d", edge_count);
    while ($fscanf(
        stim, "%s", kind
    ) == 1) begin
      log_outputs();
      if (kind == "R") begin
        rst_n = 1'b0;
        line_valid = 1'b0;
        $fdisplay(trace, "R %0d", edge_count);
      end else if (kind == "I") begin
        rst_n = 1'b1;
        line_valid = 1'b0;
        line_data = {PLM_W / 32{$urandom}};
      end else if (kind == "V") begin
        if ($fscanf(stim, "%h", value) != 1) begin
          $display("TEST FAILED: unparsed word at stimulus line %0d", lines + 1);
          $fatal(1);
        end
        rst_n = 1'b1;
        line_valid = 1'b1;
        line_data = value;
        words++;
      end else begin
        $display("TEST FAILED: unknown stimulus line '%s' at line %0d", kind, lines + 1);
        $fatal(1);
      end
      lines++;
      if (lines % 20000 == 0) $display("replayed %0d lines, %0d words", lines, words);
      @(negedge clk);
    end

    log_outputs();
    $fdisplay(trace, "E %0d", edge_count);
    $fclose(trace);
    $fclose(stim);
    $display("replayed %0d lines, %0d words", lines, words);
    $display("TRACE DONE");
    $finish;
  end

endmodule
