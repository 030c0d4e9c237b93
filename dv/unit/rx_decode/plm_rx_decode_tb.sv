// Decode loop testbench

module plm_rx_decode_tb;

  import plm_pkg::*;
  import plm_rx_decode_pkg::*;

  localparam int unsigned FlipLanes = 8;
  localparam int unsigned PeriodCycles = PLM_WORDS;
  localparam int unsigned RowLatency = 5;
  localparam int unsigned MaxPeriods = 64;
  localparam int unsigned Banks = PLM_STORE_BANKS;
  localparam int unsigned Depth = PLM_STORE_DEPTH;
  localparam int unsigned Lanes = PLM_RX_ROW_LANES;

  logic clk;
  logic rst_n;

  // Stimulus
  int unsigned periods;
  plm_code_e block_code[MaxPeriods];
  logic block_marked[MaxPeriods];
  logic [2:0] period_passes[MaxPeriods];
  plm_syn_t arrival[MaxPeriods][PLM_N];
  int unsigned row_cycle[PLM_N];
  int unsigned stall_percent;

  // Design under test
  logic boundary;
  logic [2:0] forming_pair;
  logic [PLM_PAIR_SLOTS-1:0] pair_marked;
  plm_code_e pair_code[PLM_PAIR_SLOTS];
  logic [PLM_PAIR_SLOTS-1:0][2:0] pair_older_block;
  logic [PLM_PAIR_SLOTS-1:0][2:0] pair_newer_block;
  logic [2:0] passes;
  plm_syn_upd_t arrive_upd[Lanes];
  logic [FlipLanes-1:0] flip_valid;
  logic [FlipLanes-1:0][2:0] flip_slot;
  logic [FlipLanes-1:0][9:0] flip_halfrow;
  logic [FlipLanes-1:0][239:0] flip_mask;
  logic flip_ready;
  logic departing_valid;
  logic departing_nonzero;
  logic [8:0] departing_failed;
  logic cleared_nonzero;
  logic [PLM_CNT_INC_W-1:0] skipped_inc;
  logic pass_busy;
  logic freeze;

  plm_rx_decode #(
      .FLIP_LANES(FlipLanes)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boundary_i         (boundary),
      .forming_pair_i     (forming_pair),
      .pair_marked_i      (pair_marked),
      .pair_code_i        (pair_code),
      .pair_older_block_i (pair_older_block),
      .pair_newer_block_i (pair_newer_block),
      .passes_i           (passes),
      .arrive_upd_i       (arrive_upd),
      .flip_valid_o       (flip_valid),
      .flip_slot_o        (flip_slot),
      .flip_halfrow_o     (flip_halfrow),
      .flip_mask_o        (flip_mask),
      .flip_ready_i       (flip_ready),
      .departing_valid_o  (departing_valid),
      .departing_nonzero_o(departing_nonzero),
      .departing_failed_o (departing_failed),
      .cleared_nonzero_o  (cleared_nonzero),
      .skipped_inc_o      (skipped_inc),
      .pass_busy_o        (pass_busy),
      .freeze_o           (freeze)
  );

  initial clk = 1'b0;
  always #2 clk = !clk;

  int trace;
  int unsigned period_now;
  int unsigned cycle_now;
  logic running;

  // Copy the store at the last edge of a period
  logic dump_armed;
  logic dump_busy;
  plm_syn_t image[Banks][Depth];
  logic [PLM_PAIR_SLOTS-1:0][PLM_STORE_ROWS-1:0] image_written[Banks];

  // Coverage of the access protocol corners
  int unsigned cov_queue_forward;
  int unsigned cov_issue_bypass;
  int unsigned cov_arrival_same_bank;
  int unsigned cov_arrival_same_entry;
  int unsigned cov_head_not_merged;
  int unsigned bank_forward[Banks];
  int unsigned bank_bypass[Banks];
  int unsigned bank_arrival_bank[Banks];
  int unsigned bank_arrival_entry[Banks];
  int unsigned bank_head_push[Banks];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_peek
    always @(posedge clk) begin
      if (dump_armed) begin
        for (int unsigned address = 0; address < Depth; address++) begin
          image[bank][address] = dut.u_store.g_bank[bank].u_bank.u_ram.mem_q[address];
        end
        image_written[bank] = dut.u_store.g_bank[bank].u_bank.written_q;
      end
      if (rst_n) begin
        if (dut.u_store.g_bank[bank].u_bank.issue_taken_d != '0) bank_forward[bank]++;
        if (dut.u_store.g_bank[bank].u_bank.issue_i && dut.u_store.g_bank[bank].u_bank.stage_q.valid &&
            dut.u_store.g_bank[bank].u_bank.stage_q.key == dut.u_store.g_bank[bank].u_bank.issue_key_i) begin
          bank_bypass[bank]++;
        end
        if (dut.u_store.g_bank[bank].u_bank.arrive_q.valid) begin
          if (dut.u_store.g_bank[bank].u_bank.queue_valid_q != '0 || dut.u_store.push_i[bank][0].valid) begin
            bank_arrival_bank[bank]++;
          end
          for (int unsigned entry = 0; entry < PLM_QUEUE_DEPTH; entry++) begin
            if (dut.u_store.g_bank[bank].u_bank.queue_valid_q[entry] &&
                dut.u_store.g_bank[bank].u_bank.queue_key_q[entry] ==
                dut.u_store.g_bank[bank].u_bank.arrive_q.key) begin
              bank_arrival_entry[bank]++;
            end
          end
        end
        for (int unsigned slot = 0; slot < PLM_ROUTER_SLOTS; slot++) begin
          if (dut.u_store.g_bank[bank].u_bank.push_accept && dut.u_store.push_i[bank][slot].valid &&
              dut.u_store.g_bank[bank].u_bank.queue_valid_q[dut.u_store.g_bank[bank].u_bank.head_q] &&
              dut.u_store.g_bank[bank].u_bank.head_key == dut.u_store.push_i[bank][slot].key) begin
            bank_head_push[bank]++;
          end
        end
      end
    end
  end

  int unsigned cov_update_merge;
  int unsigned cov_bank_overflow;
  int unsigned cov_flip_overflow;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_router.enable_o) begin
        for (int unsigned index = 0; index < PLM_CANDIDATES; index++) begin
          if (dut.u_router.derived[index].valid && !dut.u_router.update_leader[index]) begin
            cov_update_merge++;
            break;
          end
        end
        if (dut.u_router.update_steps != '0) cov_bank_overflow++;
        if (dut.u_router.flip_steps != '0) cov_flip_overflow++;
      end
    end
  end

  // Sort frozen cycles by their cause
  int unsigned freeze_by_bank;
  int unsigned freeze_by_flip_ready;
  int unsigned freeze_by_steps;

  always @(posedge clk) begin
    if (rst_n && !dut.u_router.enable_o) begin
      if (!dut.u_router.register_clears) freeze_by_bank++;
      else if (!dut.u_router.flips_clear) freeze_by_flip_ready++;
      else freeze_by_steps++;
    end
  end

  // Measure the store queues from the issue deadline on
  localparam int unsigned IssueDeadline = 406;

  int unsigned queue_fill[Banks];
  int unsigned queue_at_deadline;
  int unsigned queue_deadline_bank;
  int unsigned queue_after_deadline;
  int unsigned queue_last_cycle;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_fill
    assign queue_fill[bank] = $countones(dut.u_store.g_bank[bank].u_bank.queue_valid_q);
  end

  always @(posedge clk) begin
    if (running && cycle_now >= IssueDeadline) begin
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (cycle_now == IssueDeadline && queue_fill[bank] > queue_at_deadline) begin
          queue_at_deadline   = queue_fill[bank];
          queue_deadline_bank = bank;
        end
        if (queue_fill[bank] > queue_after_deadline) queue_after_deadline = queue_fill[bank];
        if (queue_fill[bank] != 0) queue_last_cycle = cycle_now;
      end
    end
  end

  // Record flips, summaries and pass statistics as the unit reports them
  int unsigned busy_cycles;
  int unsigned busy_last;
  int unsigned issue_last;
  int unsigned freeze_cycles;
  int unsigned skipped;

  always @(posedge clk) begin
    if (running) begin
      for (int unsigned lane = 0; lane < FlipLanes; lane++) begin
        if (flip_valid[lane] && flip_ready) begin
          $fwrite(trace, "F %0d %0d %0d %h\n", period_now, flip_slot[lane], flip_halfrow[lane],
                  flip_mask[lane]);
        end
      end
      if (departing_valid) begin
        $fwrite(trace, "D %0d %0d %0d %0d\n", period_now, departing_nonzero, departing_failed,
                cleared_nonzero);
      end
      if (pass_busy) begin
        busy_cycles <= busy_cycles + 1;
        busy_last   <= cycle_now;
        if (freeze) freeze_cycles <= freeze_cycles + 1;
      end
      if (dut.issue) issue_last <= cycle_now;
      skipped <= skipped + skipped_inc;
      if (boundary && pass_busy) $fwrite(trace, "E %0d pass busy at the boundary\n", period_now);
      if (dump_armed) dump_busy <= pass_busy;
    end
  end

  // Pair ring as the receive control would drive it during a period
  function automatic int pair_newer(int unsigned period, int unsigned slot);
    return int'(period) - ((int'(period) - int'(slot)) % int'(PLM_PAIR_SLOTS) + int'(PLM_PAIR_SLOTS)) %
        int'(PLM_PAIR_SLOTS);
  endfunction

  function automatic logic block_is_marked(int index);
    if (index < -1) return 1'b1;
    if (index < 0) return 1'b0;
    return block_marked[index];
  endfunction

  task automatic drive_ring(int unsigned period);
    for (int unsigned slot = 0; slot < PLM_PAIR_SLOTS; slot++) begin
      int newer;
      newer = pair_newer(period, slot);
      pair_marked[slot] = block_is_marked(newer) || block_is_marked(newer - 1);
      pair_code[slot] = newer >= 0 ? block_code[newer] : PLM_CODE_T3;
      pair_newer_block[slot] = 3'(newer);
      pair_older_block[slot] = 3'(newer - 1);
    end
  endtask

  // Rows of the arriving block and the tail of the previous one
  task automatic drive_rows(int unsigned period, int unsigned cycle);
    int unsigned lane;
    lane = 0;
    for (int unsigned lane_index = 0; lane_index < Lanes; lane_index++) arrive_upd[lane_index] = '0;
    for (int unsigned row = 0; row < PLM_N; row++) begin
      if (period > 0 && row_cycle[row] == cycle + PeriodCycles) begin
        arrive_upd[lane].valid = 1'b1;
        arrive_upd[lane].codeword = PLM_ROW_W'(row);
        arrive_upd[lane].value = arrival[period-1][row];
        lane++;
      end
    end
    if (period < periods) begin
      for (int unsigned row = 0; row < PLM_N; row++) begin
        if (row_cycle[row] == cycle) begin
          arrive_upd[lane].valid = 1'b1;
          arrive_upd[lane].codeword = PLM_ROW_W'(row);
          arrive_upd[lane].value = arrival[period][row];
          lane++;
        end
      end
    end
  endtask

  task automatic write_store(int unsigned period);
    $fwrite(trace, "B %0d %0d\n", period, dump_busy);
    for (int unsigned slot = 0; slot < PLM_PAIR_SLOTS; slot++) begin
      $fwrite(trace, "S %0d %0d", period, slot);
      for (int unsigned codeword = 0; codeword < PLM_N; codeword++) begin
        int unsigned bank;
        int unsigned row;
        plm_syn_t value;
        bank  = codeword % Banks;
        row   = codeword / Banks;
        value = image_written[bank][slot][row] ? image[bank][slot*PLM_STORE_ROWS+row] : '0;
        $fwrite(trace, " %h", value);
      end
      $fwrite(trace, "\n");
    end
  endtask

  initial begin
    string stimulus_path;
    string trace_path;
    int stimulus;
    int fields;
    int unsigned code_value;
    int unsigned marked_value;
    int unsigned passes_value;
    int unsigned seed;
    int unsigned longest;
    int unsigned tail_most;
    int unsigned freeze_total;
    int unsigned freeze_most;
    int unsigned skipped_total;
    int unsigned queue_most;
    int unsigned queue_most_period;
    int unsigned queue_most_bank;

    if (!$value$plusargs("stimulus=%s", stimulus_path)) $fatal(1, "TEST FAILED: no +stimulus");
    if (!$value$plusargs("trace=%s", trace_path)) trace_path = "trace.txt";
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // Read the stimulus
    stimulus = $fopen(stimulus_path, "r");
    if (stimulus == 0) $fatal(1, "TEST FAILED: cannot open %s", stimulus_path);
    fields = $fscanf(stimulus, "%d", periods);
    if (fields != 1 || periods == 0 || periods > MaxPeriods)
      $fatal(1, "TEST FAILED: bad period count");
    for (int unsigned period = 0; period < periods; period++) begin
      fields = $fscanf(stimulus, "%d %d %d", code_value, marked_value, passes_value);
      if (fields != 3) $fatal(1, "TEST FAILED: bad header of period %0d", period);
      block_code[period] = plm_code_e'(code_value);
      block_marked[period] = marked_value != 0;
      period_passes[period] = 3'(passes_value);
      for (int unsigned row = 0; row < PLM_N; row++) begin
        fields = $fscanf(stimulus, "%h", arrival[period][row]);
        if (fields != 1) $fatal(1, "TEST FAILED: bad syndrome %0d of period %0d", row, period);
      end
    end
    $fclose(stimulus);
    $display("read %0d periods from %s", periods, stimulus_path);

    // Row r is complete in the word holding stream bit 480r + 479
    for (int unsigned row = 0; row < PLM_N; row++) begin
      row_cycle[row] = (PLM_N * row + PLM_N - 1) / PLM_W + RowLatency;
    end

    trace = $fopen(trace_path, "w");
    if (trace == 0) $fatal(1, "TEST FAILED: cannot open %s", trace_path);
    $fwrite(trace, "stimulus %s\n", stimulus_path);

    // Reset with a real falling edge so that the asynchronous resets act before the first clock
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    running = 1'b0;
    dump_armed = 1'b0;
    boundary = 1'b0;
    forming_pair = '0;
    passes = '0;
    flip_ready = 1'b1;
    drive_ring(0);
    for (int unsigned lane = 0; lane < Lanes; lane++) arrive_upd[lane] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    running = 1'b1;

    // One block period of 450 cycles for each block
    longest = 0;
    tail_most = 0;
    freeze_total = 0;
    freeze_most = 0;
    skipped_total = 0;
    queue_most = 0;
    queue_most_period = 0;
    queue_most_bank = 0;
    for (int unsigned period = 0; period < periods; period++) begin
      queue_at_deadline = 0;
      queue_deadline_bank = 0;
      queue_after_deadline = 0;
      queue_last_cycle = 0;
      busy_cycles = 0;
      freeze_cycles = 0;
      skipped = 0;
      busy_last = 0;
      issue_last = 0;
      for (int unsigned cycle = 0; cycle < PeriodCycles; cycle++) begin
        period_now = period;
        cycle_now  = cycle;
        boundary   = cycle == 0;
        if (cycle == 0) begin
          forming_pair = 3'(period % PLM_PAIR_SLOTS);
          passes = period_passes[period];
          drive_ring(period);
        end
        drive_rows(period, cycle);
        flip_ready = stall_percent == 0 || ($urandom % 100) >= stall_percent;
        dump_armed = cycle == PeriodCycles - 1;
        @(negedge clk);
      end
      dump_armed = 1'b0;
      write_store(period);
      $fwrite(trace, "P %0d %0d %0d %0d %0d %0d\n", period, busy_cycles, busy_last, freeze_cycles,
              skipped, issue_last);
      if (busy_last > longest) longest = busy_last;
      if (issue_last != 0 && busy_last - issue_last > tail_most) tail_most = busy_last - issue_last;
      if (freeze_cycles > freeze_most) freeze_most = freeze_cycles;
      freeze_total += freeze_cycles;
      skipped_total += skipped;
      if (queue_at_deadline > queue_most) begin
        queue_most = queue_at_deadline;
        queue_most_period = period;
        queue_most_bank = queue_deadline_bank;
      end
      if (queue_at_deadline > PLM_ROUTER_SLOTS) begin
        $display(
            "period %0d: bank %0d holds %0d queued updates at the deadline, up to %0d later, until cycle %0d",
            period, queue_deadline_bank, queue_at_deadline, queue_after_deadline, queue_last_cycle);
      end
      if (period % 4 == 3 || period == periods - 1) begin
        $display("period %0d done: pass ended at cycle %0d, %0d freeze cycles, %0d skipped",
                 period, busy_last, freeze_cycles, skipped);
      end
    end
    running = 1'b0;

    // Sum the coverage over the banks
    cov_queue_forward = 0;
    cov_issue_bypass = 0;
    cov_arrival_same_bank = 0;
    cov_arrival_same_entry = 0;
    cov_head_not_merged = 0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      cov_queue_forward += bank_forward[bank];
      cov_issue_bypass += bank_bypass[bank];
      cov_arrival_same_bank += bank_arrival_bank[bank];
      cov_arrival_same_entry += bank_arrival_entry[bank];
      cov_head_not_merged += bank_head_push[bank];
    end
    $fwrite(trace, "C queue_forward %0d\n", cov_queue_forward);
    $fwrite(trace, "C issue_bypass %0d\n", cov_issue_bypass);
    $fwrite(trace, "C arrival_same_bank %0d\n", cov_arrival_same_bank);
    $fwrite(trace, "C arrival_same_entry %0d\n", cov_arrival_same_entry);
    $fwrite(trace, "C head_not_merged %0d\n", cov_head_not_merged);
    $fwrite(trace, "C update_merge %0d\n", cov_update_merge);
    $fwrite(trace, "C bank_overflow %0d\n", cov_bank_overflow);
    $fwrite(trace, "C flip_overflow %0d\n", cov_flip_overflow);
    $fwrite(trace, "END\n");
    $fclose(trace);

    $display("longest pass ended at cycle %0d, at most %0d cycles after its last issue", longest,
             tail_most);
    $display("freeze %0d cycles in all, at most %0d in a pass, %0d groups skipped", freeze_total,
             freeze_most, skipped_total);
    $display(
        "frozen cycles by cause: %0d for a store bank, %0d for flip_ready, %0d for hand-over steps",
        freeze_by_bank, freeze_by_flip_ready, freeze_by_steps);
    $display("most updates queued in a store bank at the issue deadline: %0d, period %0d, bank %0d",
             queue_most, queue_most_period, queue_most_bank);
    $display("simulation done, trace in %s", trace_path);
    $display("TEST PASSED");
    $finish;
  end

endmodule
