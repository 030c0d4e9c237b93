// Decoder netlist testbench

`timescale 1ns / 1ps

module plm_bch_dec_netlist_tb;

  import plm_pkg::*;

  localparam int unsigned TAG_W = 16;
  localparam int unsigned MAX_VECTORS = 1 << TAG_W;
  localparam int unsigned BURST_VECTORS = 2000;
  localparam int unsigned STALL_MAX = 24;
  localparam int unsigned CYCLE_LIMIT = 400000;
  localparam int unsigned REPORT_LIMIT = 50;
  localparam int unsigned FIFO_DEPTH = 64;

  logic clk;
  logic rst_n;
  logic enable;
  logic valid_in;
  plm_code_e code_in;
  plm_syn_t syn_in;
  logic [TAG_W-1:0] tag_in;
  logic valid_out;
  plm_code_e code_out;
  logic [TAG_W-1:0] tag_out;
  plm_dec_result_t result_out;

  // Vectors from the reference model
  logic [0:0] vector_code[MAX_VECTORS];
  plm_syn_t vector_syn[MAX_VECTORS];
  logic [1:0] vector_status[MAX_VECTORS];
  int unsigned vector_count[MAX_VECTORS];
  int unsigned vector_pos[MAX_VECTORS*PLM_T_MAX];
  int unsigned total;

  // Accepted vectors with the enabled edge that took them
  int unsigned fifo_index[FIFO_DEPTH];
  longint unsigned fifo_edge[FIFO_DEPTH];
  int unsigned fifo_head;
  int unsigned fifo_tail;
  bit head_checked;

  int unsigned sent;
  int unsigned compared;
  int unsigned mismatches;
  int unsigned freeze_edges;
  int unsigned reported;
  int unsigned cycles;
  longint unsigned enabled_edges;
  logic last_enable;
  logic last_valid_out;
  plm_code_e last_code_out;
  logic [TAG_W-1:0] last_tag_out;
  plm_dec_result_t last_result_out;

  plm_bch_dec u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .enable_i(enable),
      .valid_i (valid_in),
      .code_i  (code_in),
      .syn_i   (syn_in),
      .tag_i   (tag_in),
      .valid_o (valid_out),
      .code_o  (code_out),
      .tag_o   (tag_out),
      .result_o(result_out)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  int random_state;

  function automatic int unsigned next_random();
    return $random(random_state);
  endfunction

  task automatic fail_now(input string text);
    $display("%s", text);
    $display("netlist: compared %0d vectors, %0d mismatches", compared, mismatches + 1);
    $fatal(1, "TEST FAILED");
  endtask

  task automatic mismatch(input int unsigned index, input string field, input longint expected,
                          input longint seen);
    mismatches++;
    if (mismatches <= REPORT_LIMIT) begin
      $display("MISMATCH vector %0d cycle %0d %s: expected %0d, seen %0d", index, cycles, field,
               expected, seen);
    end
  endtask

  task automatic mismatch_x(input int unsigned index, input string field);
    mismatches++;
    if (mismatches <= REPORT_LIMIT) begin
      $display("MISMATCH vector %0d cycle %0d %s: unknown value", index, cycles, field);
    end
  endtask

  // Load the vectors written by gen_vectors.py
  task automatic load_vectors(input string path);
    int handle;
    string key;
    int unsigned fields[11];
    plm_syn_t syn;
    handle = $fopen(path, "r");
    if (handle == 0) fail_now($sformatf("netlist: cannot open %s", path));
    if ($fscanf(
            handle, "%s", key
        ) != 1 || $fscanf(
            handle, "%d", total
        ) != 1 || total == 0 || total > MAX_VECTORS)
      fail_now($sformatf("netlist: bad header in %s", path));
    for (int unsigned index = 0; index < total; index++) begin
      if ($fscanf(
              handle,
              "%d %d %d %d %d %d %d %d %d %d %d",
              fields[0],
              fields[1],
              fields[2],
              fields[3],
              fields[4],
              fields[5],
              fields[6],
              fields[7],
              fields[8],
              fields[9],
              fields[10]
          ) != 11)
        fail_now($sformatf("netlist: cannot parse vector %0d of %s", index, path));
      vector_code[index] = fields[0][0];
      syn.s1 = fields[1][PLM_M-1:0];
      syn.s3 = fields[2][PLM_M-1:0];
      syn.s5 = fields[3][PLM_M-1:0];
      syn.s7 = fields[4][PLM_M-1:0];
      vector_syn[index] = syn;
      vector_status[index] = fields[5][1:0];
      vector_count[index] = fields[6];
      for (int unsigned lane = 0; lane < PLM_T_MAX; lane++)
      vector_pos[index*PLM_T_MAX+lane] = fields[7+lane];
    end
    $fclose(handle);
    $display("netlist: loaded %0d vectors from %s", total, path);
  endtask

  // Compare the visible result with its vector
  task automatic check_result(input int unsigned index);
    int unsigned count;
    int unsigned found[PLM_T_MAX];
    int unsigned swap;
    logic [PLM_T_MAX-1:0] expected_valid;
    logic [PLM_T_MAX*PLM_POS_W-1:0] positions;
    logic [PLM_POS_W-1:0] position;
    count = vector_count[index];
    expected_valid = PLM_T_MAX'((1 << count) - 1);
    compared++;

    if (^tag_out === 1'bx) mismatch_x(index, "tag");
    else if (tag_out != TAG_W'(index)) mismatch(index, "tag", index, tag_out);
    if (^code_out === 1'bx) mismatch_x(index, "code");
    else if (code_out != vector_code[index]) mismatch(index, "code", vector_code[index], code_out);
    if (^result_out.status === 1'bx) mismatch_x(index, "status");
    else if (result_out.status != vector_status[index])
      mismatch(index, "status", vector_status[index], result_out.status);
    if (^result_out.count === 1'bx) mismatch_x(index, "count");
    else if (result_out.count != 3'(count)) mismatch(index, "count", count, result_out.count);
    if (^result_out.pos_valid === 1'bx) mismatch_x(index, "pos_valid");
    else if (result_out.pos_valid != expected_valid)
      mismatch(index, "pos_valid", expected_valid, result_out.pos_valid);

    // Sort the reported positions before comparing
    positions = result_out.pos;
    for (int unsigned lane = 0; lane < PLM_T_MAX; lane++) begin
      found[lane] = 0;
      position = positions[lane*PLM_POS_W+:PLM_POS_W];
      if (lane < count) begin
        if (^position === 1'bx) mismatch_x(index, $sformatf("pos[%0d]", lane));
        else found[lane] = position;
      end
    end
    for (int unsigned pass = 0; pass < PLM_T_MAX; pass++) begin
      for (int unsigned lane = 0; lane + 1 < count && lane + 1 < PLM_T_MAX; lane++) begin
        if (found[lane] > found[lane+1]) begin
          swap = found[lane];
          found[lane] = found[lane+1];
          found[lane+1] = swap;
        end
      end
    end
    for (int unsigned lane = 0; lane < count && lane < PLM_T_MAX; lane++) begin
      if (found[lane] != vector_pos[index*PLM_T_MAX+lane])
        mismatch(index, $sformatf("sorted pos[%0d]", lane), vector_pos[index*PLM_T_MAX+lane],
                 found[lane]);
    end
  endtask

  // Hold every output across a disabled edge
  task automatic check_freeze();
    freeze_edges++;
    if (valid_out !== last_valid_out || code_out !== last_code_out || tag_out !== last_tag_out
        || result_out !== last_result_out) begin
      mismatches++;
      if (mismatches <= REPORT_LIMIT)
        $display("MISMATCH cycle %0d freeze: outputs changed at a disabled edge", cycles);
    end
  endtask

  // Judge the outputs after each edge, at the falling edge
  task automatic check_edge();
    longint unsigned age;
    if (!last_enable) check_freeze();

    // Retire the result taken at an enabled edge
    while (fifo_head != fifo_tail
           && enabled_edges - fifo_edge[fifo_head%FIFO_DEPTH] >= PLM_DEC_LATENCY) begin
      fifo_head++;
      head_checked = 1'b0;
    end

    if (fifo_head != fifo_tail) age = enabled_edges - fifo_edge[fifo_head%FIFO_DEPTH];
    else age = 0;
    if (valid_out === 1'bx) begin
      mismatch_x(fifo_index[fifo_head%FIFO_DEPTH], "valid");
    end else if (fifo_head != fifo_tail && age == PLM_DEC_LATENCY - 1) begin
      if (!valid_out) mismatch(fifo_index[fifo_head%FIFO_DEPTH], "valid", 1, 0);
      else if (!head_checked) check_result(fifo_index[fifo_head%FIFO_DEPTH]);
      head_checked = 1'b1;
    end else if (valid_out) begin
      mismatches++;
      if (mismatches <= REPORT_LIMIT)
        $display("MISMATCH cycle %0d valid: result without a vector due", cycles);
    end

    last_valid_out = valid_out;
    last_code_out = code_out;
    last_tag_out = tag_out;
    last_result_out = result_out;
  endtask

  // Drive vectors back to back first, then with gaps and freezes
  initial begin
    string path;
    int unsigned stall;
    int unsigned seed;
    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    compared = 0;
    mismatches = 0;
    freeze_edges = 0;
    reported = 0;
    cycles = 0;
    enabled_edges = 0;
    fifo_head = 0;
    fifo_tail = 0;
    head_checked = 1'b0;
    sent = 0;
    stall = 0;
    random_state = seed;
    load_vectors(path);

    rst_n = 1'b0;
    enable = 1'b1;
    valid_in = 1'b0;
    code_in = PLM_CODE_T3;
    syn_in = '0;
    tag_in = '0;
    last_enable = 1'b1;
    repeat (PLM_DEC_LATENCY + 2) begin
      @(negedge clk);
      cycles++;
      if (valid_out !== 1'b0) fail_now("netlist: valid_o is not low in reset");
    end
    last_valid_out = valid_out;
    last_code_out = code_out;
    last_tag_out = tag_out;
    last_result_out = result_out;
    rst_n = 1'b1;
    $display("netlist: reset released, driving %0d vectors", total);

    while (sent < total || fifo_head != fifo_tail) begin
      @(negedge clk);
      cycles++;
      if (cycles > CYCLE_LIMIT)
        fail_now($sformatf(
                 "netlist: watchdog, %0d of %0d compared after %0d cycles", compared, total, cycles
                 ));

      // Account for the edge that just passed
      if (enable) begin
        enabled_edges++;
        if (valid_in) begin
          if (fifo_tail - fifo_head >= FIFO_DEPTH) fail_now("netlist: too many vectors in flight");
          fifo_index[fifo_tail%FIFO_DEPTH] = sent;
          fifo_edge[fifo_tail%FIFO_DEPTH]  = enabled_edges;
          fifo_tail++;
          sent++;
        end
      end
      last_enable = enable;
      check_edge();
      if (compared >= reported + 1000) begin
        reported = compared;
        $display("netlist: compared %0d of %0d vectors", compared, total);
      end

      // Offer the next vector
      if (sent >= total) begin
        valid_in = 1'b0;
        enable   = 1'b1;
      end else if (sent < BURST_VECTORS) begin
        enable   = 1'b1;
        valid_in = 1'b1;
      end else begin
        if (stall > 0) stall--;
        else if (next_random() % 100 < 3) stall = next_random() % (STALL_MAX + 1);
        enable = stall == 0 && next_random() % 100 >= 10;

        // Hold an offered vector through a freeze
        if (last_enable && valid_in || !valid_in) valid_in = next_random() % 100 >= 30;
      end
      if (sent < total) begin
        code_in = plm_code_e'(vector_code[sent]);
        syn_in  = vector_syn[sent];
        tag_in  = TAG_W'(sent);
      end
    end

    $display("netlist: %0d cycles, %0d enabled edges, %0d disabled edges checked for freeze",
             cycles, enabled_edges, freeze_edges);
    $display("netlist: compared %0d vectors, %0d mismatches", compared, mismatches);
    if (mismatches == 0 && compared == total) begin
      $display("TEST PASSED");
      $finish;
    end
    $fatal(1, "TEST FAILED");
  end

endmodule
