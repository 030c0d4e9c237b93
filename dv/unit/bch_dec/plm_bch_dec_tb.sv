// Component decoder testbench

`include "plm_assert.svh"

module plm_bch_dec_tb;

  import plm_pkg::*;

  localparam int unsigned TAG_W = 16;
  localparam int unsigned MAX_VECTORS = 1 << TAG_W;
  localparam int unsigned BURST_VECTORS = 2000;
  localparam int unsigned STALL_MAX = 24;
  localparam int unsigned CYCLE_LIMIT = 400000;
  localparam int unsigned FIFO_DEPTH = 64;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH);

  typedef struct {
    plm_code_e       code;
    plm_syn_t        syn;
    plm_dec_status_e status;
    int unsigned     count;
    int unsigned     pos[PLM_T_MAX];
  } vector_t;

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

  vector_t vectors[MAX_VECTORS];
  int unsigned total;
  int unsigned sent;
  int unsigned received;
  int unsigned errors;
  int unsigned cycles;
  longint unsigned enabled_edges;
  int unsigned status_seen[2][3];

  // In-flight tags with the enabled edge at which they entered
  logic [TAG_W-1:0] fifo_tag[FIFO_DEPTH];
  longint unsigned fifo_edge[FIFO_DEPTH];
  logic [FIFO_W:0] fifo_head;
  logic [FIFO_W:0] fifo_tail;
  logic [TAG_W-1:0] expected_tag;
  longint unsigned expected_edge;

  plm_bch_dec #(
      .TAG_W(TAG_W)
  ) u_dut (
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

  // Load the galois vectors
  task automatic load_vectors(string path);
    int handle;
    int unsigned code;
    int unsigned status;
    int unsigned count;
    int unsigned fields[4];
    int unsigned positions[PLM_T_MAX];
    string key;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("cannot open %s, run dv/unit/bch_dec/gen_vectors.py first", path);
      $display("TEST FAILED");
      $fatal(1);
    end
    if ($fgets(
            key, handle
        ) == 0 || $fscanf(
            handle, "%d", total
        ) != 1 || total == 0 || total > MAX_VECTORS) begin
      $display("bad header in %s", path);
      $display("TEST FAILED");
      $fatal(1);
    end
    for (int unsigned index = 0; index < total; index++) begin
      if ($fscanf(
              handle,
              "%d %d %d %d %d %d %d %d %d %d %d",
              code,
              fields[0],
              fields[1],
              fields[2],
              fields[3],
              status,
              count,
              positions[0],
              positions[1],
              positions[2],
              positions[3]
          ) != 11) begin
        $display("cannot parse vector %0d of %s", index, path);
        $display("TEST FAILED");
        $fatal(1);
      end
      vectors[index].code = plm_code_e'(code);
      vectors[index].syn.s1 = PLM_M'(fields[0]);
      vectors[index].syn.s3 = PLM_M'(fields[1]);
      vectors[index].syn.s5 = PLM_M'(fields[2]);
      vectors[index].syn.s7 = PLM_M'(fields[3]);
      vectors[index].status = plm_dec_status_e'(status);
      vectors[index].count = count;
      vectors[index].pos = positions;
    end
    $fclose(handle);
    $display("loaded %0d vectors from %s", total, path);
  endtask

  // Compare one result with its vector
  task automatic check_result(int unsigned index);
    int unsigned found[PLM_T_MAX];
    int unsigned swap;
    logic good;
    good = result_out.status == vectors[index].status && code_out == vectors[index].code
        && result_out.count == 3'(vectors[index].count)
        && result_out.pos_valid == PLM_T_MAX'((1 << vectors[index].count) - 1);
    for (int unsigned lane = 0; lane < PLM_T_MAX; lane++) begin
      found[lane] = (lane < vectors[index].count) ? int'(result_out.pos[lane]) : 0;
    end

    // Sort the reported positions before comparing
    for (int unsigned pass = 0; pass < PLM_T_MAX; pass++) begin
      for (int unsigned lane = 0; lane + 1 < vectors[index].count; lane++) begin
        if (found[lane] > found[lane+1]) begin
          swap = found[lane];
          found[lane] = found[lane+1];
          found[lane+1] = swap;
        end
      end
    end
    for (int unsigned lane = 0; lane < vectors[index].count; lane++) begin
      if (found[lane] != vectors[index].pos[lane]) good = 1'b0;
    end
    if (!good) begin
      errors++;
      if (errors <= 20) begin
        $display(
            "vector %0d code %0d syn %h: got %s count %0d pos %p, expected %s count %0d pos %p",
            index, vectors[index].code, vectors[index].syn, result_out.status.name(),
            result_out.count, found, vectors[index].status.name(), vectors[index].count,
            vectors[index].pos);
      end
    end
    status_seen[int'(vectors[index].code)][int'(vectors[index].status)]++;
  endtask

  // Drive vectors, back to back first, then with gaps and freezes
  initial begin
    string path;
    int unsigned stall;
    int unsigned seed;
    logic accepted;
    if (!$value$plusargs("vectors=%s", path)) path = "vectors.txt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_vectors(path);

    rst_n = 1'b0;
    enable = 1'b1;
    valid_in = 1'b0;
    code_in = PLM_CODE_T3;
    syn_in = '0;
    tag_in = '0;
    sent = 0;
    stall = 0;
    repeat (PLM_DEC_LATENCY + 2) @(negedge clk);
    rst_n = 1'b1;

    while (sent < total) begin
      @(negedge clk);
      accepted = valid_in && enable;
      if (accepted) sent++;
      if (sent == total) break;

      if (sent < BURST_VECTORS) begin
        enable   = 1'b1;
        valid_in = 1'b1;
      end else begin
        if (stall > 0) begin
          stall--;
        end else if ($urandom_range(99) < 3) begin
          stall = $urandom_range(STALL_MAX);
        end
        enable = stall == 0 && $urandom_range(99) >= 10;

        // Hold an offered vector through a freeze
        if (accepted || !valid_in) valid_in = $urandom_range(99) >= 30;
      end
      code_in = vectors[sent].code;
      syn_in  = vectors[sent].syn;
      tag_in  = TAG_W'(sent);
    end
    valid_in = 1'b0;
    enable   = 1'b1;
    $display("sent %0d vectors", sent);
  end

  // Track in-flight vectors and check every result in order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_head <= '0;
      fifo_tail <= '0;
      enabled_edges <= 0;
    end else if (enable) begin
      enabled_edges <= enabled_edges + 1;
      if (valid_in) begin
        fifo_tag[fifo_tail[FIFO_W-1:0]] <= tag_in;
        fifo_edge[fifo_tail[FIFO_W-1:0]] <= enabled_edges;
        fifo_tail <= fifo_tail + 1'b1;
      end
      if (valid_out) begin
        if (fifo_head == fifo_tail) begin
          errors++;
          $display("result with tag %0d but nothing in flight", tag_out);
        end else begin
          fifo_head <= fifo_head + 1'b1;
          check_result(int'(tag_out));
          received++;
          if (received % 1000 == 0) $display("checked %0d of %0d results", received, total);
        end
      end
    end
  end

  assign expected_tag  = fifo_tag[fifo_head[FIFO_W-1:0]];
  assign expected_edge = fifo_edge[fifo_head[FIFO_W-1:0]];

  // Check order, latency and freeze
  `PLM_RESET_AGE(reset_age_q, clk, rst_n)

  `PLM_ASSERT(result_in_order, clk, rst_n, enable && valid_out |-> tag_out == expected_tag)
  `PLM_ASSERT(result_latency, clk, rst_n,
              enable && valid_out |-> enabled_edges - expected_edge == PLM_DEC_LATENCY)
  `PLM_ASSERT(freeze_holds_output, clk, rst_n, `PLM_RESET_HELD(reset_age_q, 1) && $past(!enable)
                                               |-> $stable(valid_out) && $stable(tag_out)
                                               && $stable(result_out))
  `PLM_ASSERT(nothing_without_input, clk, rst_n, valid_out |-> fifo_head != fifo_tail)
  `PLM_ASSERT(in_flight_bound, clk, rst_n, (FIFO_W + 1)'(fifo_tail - fifo_head) <= PLM_DEC_LATENCY)

  // Finish when every result is back, or give up
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (rst_n && total != 0 && received == total) begin
      foreach (status_seen[code, status]) begin
        $display("  %s %s: %0d", plm_code_e'(code), plm_dec_status_e'(status),
                 status_seen[code][status]);
      end
      $display("checked %0d vectors in %0d cycles, %0d mismatches", received, cycles, errors);
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      if (errors == 0) $finish;
      else $fatal(1);
    end
    if (cycles > CYCLE_LIMIT) begin
      $display("watchdog: %0d of %0d results after %0d cycles", received, total, cycles);
      $display("TEST FAILED");
      $fatal(1);
    end
  end

  initial begin
    cycles = 0;
    received = 0;
    errors = 0;
    total = 0;
  end

endmodule
