// Trace writer

module plm_tb_trace_writer (
    input logic        clk_i,
    input logic [63:0] edge_i
);

  import plm_tb_pkg::*;

  int trace_file = 0;
  bit trace_open = 1'b0;

  // Open the trace and write the test metadata
  function automatic void open(string test_name, int unsigned seed);
    trace_file = $fopen("trace.txt", "w");
    if (trace_file == 0) begin
      $display("TEST FAILED: cannot open trace.txt");
      $fatal(1, "trace file");
    end
    trace_open = 1'b1;
    $fdisplay(trace_file, "M test %s", test_name);
    $fdisplay(trace_file, "M seed %0d", seed);
  endfunction

  function automatic void metadata(string key, string value);
    if (trace_open) $fdisplay(trace_file, "M %s %s", key, value);
  endfunction

  // Write the lines of the last edge, grouped by kind
  function automatic void flush();
    if (!trace_open) begin
      trace_pending.delete();
      return;
    end
    for (int kind = 0; kind < TRACE_KINDS; kind++) begin
      foreach (trace_pending[i]) begin
        if (int'(trace_pending[i].kind) == kind) $fdisplay(trace_file, "%s", trace_pending[i].text);
      end
    end
    trace_pending.delete();
  endfunction

  // Close the trace with the end marker of the last sampled edge
  function automatic void close();
    flush();
    if (trace_open) begin
      $fdisplay(trace_file, "E %0d", edge_i - 1);
      $fclose(trace_file);
    end
    trace_open = 1'b0;
  endfunction

  // Flush between edges
  always @(negedge clk_i) begin
    flush();
  end

endmodule
