// Decode loop testbench

module plm_rx_decode_tb;

  import plm_pkg::*;
  import plm_rx_decode_pkg::*;

  localparam int unsigned PeriodCycles = PLM_WORDS;
  localparam int unsigned RowLatency = 5;
  localparam int unsigned MaxPeriods = 64;
  localparam int unsigned Banks = PLM_STORE_BANKS;
  localparam int unsigned FlipBanks = PLM_FLIP_BANKS;
  localparam int unsigned K = PLM_ROUTE_K;
  localparam int unsigned Lanes = PLM_RX_ROW_LANES;
  localparam int unsigned Slots = PLM_PAIR_SLOTS;
  localparam int unsigned MaxErrors = 40;

  // A skip reported this soon after a boundary belongs to the pass that the boundary cut short,
  // because a pass cannot reach its own deadline this early
  localparam int unsigned CutReportCycles = 8;

  logic clk;
  logic rst_n;

  // Stimulus
  int unsigned periods;
  plm_code_e block_code[MaxPeriods];
  logic block_marked[MaxPeriods];
  logic [PLM_PASSES_W-1:0] period_passes[MaxPeriods];
  plm_syn_t arrival[MaxPeriods][PLM_N];
  int unsigned row_cycle[PLM_N];
  int unsigned stall_percent;

  // Design under test
  logic boundary;
  plm_pair_slot_t forming_pair;
  logic [Slots-1:0] pair_marked;
  plm_code_e pair_code[Slots];
  plm_block_slot_t pair_older_block[Slots];
  plm_block_slot_t pair_newer_block[Slots];
  logic [PLM_PASSES_W-1:0] passes;
  plm_syn_upd_t arrive_upd[Lanes];
  plm_pair_slot_t arrive_slot[Lanes];
  plm_flip_entry_t flip[FlipBanks][K];
  logic [FlipBanks-1:0] flip_room;
  logic [FlipBanks-1:0][PLM_LEVELS-1:0] flip_level;
  logic summary_valid;
  logic departing_nonzero;
  logic [PLM_SLOT_CNT_W-1:0] departing_failed;
  logic draining_nonzero;
  logic [PLM_CNT_INC_W-1:0] skipped_inc;
  logic late_pass;
  logic pass_busy;
  logic router_hold;
  logic router_extra;

  plm_rx_decode dut (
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
      .flip_o             (flip),
      .flip_room_i        (flip_room),
      .flip_level_i       (flip_level),
      .summary_valid_o    (summary_valid),
      .departing_nonzero_o(departing_nonzero),
      .departing_failed_o (departing_failed),
      .draining_nonzero_o (draining_nonzero),
      .skipped_inc_o      (skipped_inc),
      .late_pass_o        (late_pass),
      .pass_busy_o        (pass_busy),
      .router_hold_o      (router_hold),
      .router_extra_o     (router_extra)
  );

  initial clk = 1'b0;
  always #2 clk = !clk;

  int trace;
  int unsigned period_now;
  int unsigned cycle_now;
  logic running;
  int unsigned errors;

  task automatic report_error(string text);
    errors++;
    if (errors <= MaxErrors) $display("error: %s", text);
    $fwrite(trace, "E %s\n", text);
  endtask

  // Follow the groups from issue to retire with the period of their pass
  // Every group of a pass retires before the next pass reads, so the router outputs of a cycle
  // belong to the oldest group in flight.
  int unsigned inflight[$];
  longint issued_at[$];
  longint decoded_at[$];
  longint cycle_count;
  longint issue_to_retire_least;
  longint decode_to_retire_least;
  int unsigned pass_end[MaxPeriods];
  int unsigned pass_last_issue[MaxPeriods];
  int unsigned pass_hold[MaxPeriods];
  int unsigned pass_extra[MaxPeriods];
  int unsigned pass_skipped[MaxPeriods];
  int unsigned pass_late[MaxPeriods];
  int unsigned summary_delay[MaxPeriods];
  int unsigned summaries[MaxPeriods];
  int unsigned router_fifo_most[MaxPeriods];
  int unsigned flip_fifo_most[MaxPeriods];
  int unsigned store_fifo_most[MaxPeriods];
  int unsigned router_fifo;

  function automatic int unsigned cycles_since(int unsigned period);
    return (period_now - period) * PeriodCycles + cycle_now;
  endfunction

  // Keep a store image from the traffic on the store ports
  // Every update is an XOR, and a plain write-back replaces the entry.
  plm_syn_t shadow[Slots][PLM_N];

  always @(posedge clk) begin
    int unsigned codeword;
    if (rst_n && running) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (arrive_upd[lane].valid) begin
          shadow[arrive_slot[lane]][arrive_upd[lane].codeword] ^= arrive_upd[lane].value;
        end
      end
      if (dut.writeback.valid) begin
        for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
          if (dut.writeback.lane_valid[lane]) begin
            codeword = PLM_NDEC * 32'(dut.writeback.group) + lane;
            if (dut.writeback.plain[lane]) begin
              shadow[dut.writeback.slot][codeword] = dut.writeback.value[lane];
            end else begin
              shadow[dut.writeback.slot][codeword] ^= dut.writeback.value[lane];
            end
          end
        end
      end
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        for (int unsigned entry = 0; entry < K; entry++) begin
          if (dut.upd[bank][entry].valid) begin
            codeword = 32'(plm_store_codeword(PLM_BANK_W'(bank), dut.upd[bank][entry].key.row));
            if (codeword >= PLM_N) begin
              report_error($sformatf(
                           "period %0d cycle %0d: update of codeword %0d on bank %0d",
                           period_now,
                           cycle_now,
                           codeword,
                           bank
                           ));
            end else begin
              shadow[dut.upd[bank][entry].key.slot][codeword] ^= dut.upd[bank][entry].value;
            end
          end
        end
      end
      if (boundary) begin
        for (int unsigned codeword_index = 0; codeword_index < PLM_N; codeword_index++) begin
          shadow[forming_pair][codeword_index] = '0;
        end
      end
    end
  end

  // Copy the store RAMs, entry flags and idle flags after the last edge of a period
  // The copy follows the edge, like the image from the ports, so an update presented at that
  // edge is either in both or keeps its slot busy. Even pair slots sit in macro 0 and odd ones
  // in macro 1, 16 addresses a slot.
  localparam int unsigned Macros = 2;
  localparam int unsigned MacroDepth = 64;
  localparam int unsigned SlotRows = 16;

  logic dump_armed;
  plm_syn_t ram_image[Banks][Macros][MacroDepth];
  logic [Slots-1:0][PLM_STORE_ROWS-1:0] nonzero_image[Banks];
  logic [Slots-1:0] slot_idle_image[Banks];
  int unsigned slots_compared;
  int unsigned slots_busy;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_store_tap
    for (genvar macro = 0; macro < Macros; macro++) begin : g_macro_tap
      always @(negedge clk) begin
        if (dump_armed) begin
          ram_image[bank][macro] = dut.u_store.g_bank[bank].u_bank.g_macro[macro].u_ram.mem_q;
        end
      end
    end
    always @(negedge clk) begin
      if (dump_armed) begin
        nonzero_image[bank]   = dut.u_store.g_bank[bank].u_bank.low_nonzero_q |
            dut.u_store.g_bank[bank].u_bank.seventh_nonzero_q;
        slot_idle_image[bank] = dut.u_store.g_bank[bank].u_bank.slot_idle_o;
      end
    end
  end

  // Read the fill of every store bank FIFO
  int unsigned store_fill[Banks];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_fill_tap
    assign store_fill[bank] = 32'(dut.u_store.g_bank[bank].u_bank.fill_q);
  end

  // Compare every slot without a queued update with the image from the store ports
  task automatic compare_store(int unsigned period);
    int unsigned bank;
    int unsigned row;
    int unsigned wrong;
    plm_syn_t stored;
    logic idle;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      idle = 1'b1;
      for (int unsigned index = 0; index < Banks; index++) idle &= slot_idle_image[index][slot];
      if (!idle) begin
        slots_busy++;
        continue;
      end
      slots_compared++;
      wrong = 0;
      for (int unsigned codeword = 0; codeword < PLM_N; codeword++) begin
        bank = 32'(plm_store_bank(PLM_ROW_W'(codeword)));
        row = 32'(plm_store_row(PLM_ROW_W'(codeword)));
        stored = nonzero_image[bank][slot][row] ?
            ram_image[bank][slot%Macros][SlotRows*(slot/Macros)+row] : '0;
        if (stored !== shadow[slot][codeword]) begin
          if (wrong == 0) begin
            report_error($sformatf(
                         "period %0d: store slot %0d codeword %0d holds %h, its ports give %h",
                         period,
                         slot,
                         codeword,
                         stored,
                         shadow[slot][codeword]
                         ));
          end
          wrong++;
        end
      end
    end
  endtask

  // Play the window memory: a FIFO a bank that takes every entry and drains one a cycle
  // The room flag trails the fill by a cycle, as a flag registered from the fill count would.
  int unsigned flip_fill[FlipBanks];
  logic [FlipBanks-1:0] room_next;
  logic [FlipBanks-1:0][PLM_LEVELS-1:0] level_next;
  logic stalled;

  // Sort the corrections of every decoded group by store bank and window bank
  // A group that needs more than K entries of one bank takes extra router cycles, and two
  // corrections that name one store entry merge into one update.
  int unsigned update_merges;
  int unsigned bank_overflows;
  int unsigned flip_overflows;

  always @(posedge clk) begin
    int unsigned store_entries[Banks];
    int unsigned flip_entries[FlipBanks];
    int unsigned target[$];
    int unsigned flip_key[$];
    int unsigned candidates;
    int unsigned position;
    int unsigned row;
    int unsigned column;
    int unsigned halfrow;
    int unsigned block;
    logic crowded;
    if (rst_n && running && dut.dec_valid[0]) begin
      target.delete();
      flip_key.delete();
      candidates = 0;
      for (int unsigned bank = 0; bank < Banks; bank++) store_entries[bank] = 0;
      for (int unsigned bank = 0; bank < FlipBanks; bank++) flip_entries[bank] = 0;
      for (int unsigned lane = 0; lane < PLM_NDEC; lane++) begin
        if (dut.dec_group.result[lane].status == PLM_DEC_CORRECTED) begin
          for (int unsigned index = 0; index < PLM_T_MAX; index++) begin
            if (dut.dec_group.result[lane].pos_valid[index]) begin
              candidates++;
              position = 32'(dut.dec_group.result[lane].pos[index]);
              row = PLM_NDEC * 32'(dut.dec_group.info.group) + lane;
              if (position < PLM_N) begin
                column = row;
                row = position;
                block = 32'(dut.dec_group.info.older_block);
                if (!(position inside {target})) begin
                  target.push_back(position);
                  store_entries[plm_store_bank(PLM_ROW_W'(position))]++;
                end
              end else begin
                column = position - PLM_N;
                block  = 32'(dut.dec_group.info.newer_block);
                if (!((PLM_N + column) inside {target})) begin
                  target.push_back(PLM_N + column);
                  store_entries[plm_store_bank(PLM_ROW_W'(column))]++;
                end
              end
              halfrow = 2 * row + 32'(column >= PLM_N / 2);
              if (!((block * 65536 + halfrow * 32 + (column % (PLM_N / 2)) / 8) inside {flip_key})) begin
                flip_key.push_back(block * 65536 + halfrow * 32 + (column % (PLM_N / 2)) / 8);
                flip_entries[(halfrow+16*(block%2))%FlipBanks]++;
              end
            end
          end
        end
      end
      if (candidates > target.size()) update_merges++;
      crowded = 1'b0;
      for (int unsigned bank = 0; bank < Banks; bank++) if (store_entries[bank] > K) crowded = 1'b1;
      if (crowded) bank_overflows++;
      crowded = 1'b0;
      for (int unsigned bank = 0; bank < FlipBanks; bank++)
      if (flip_entries[bank] > K) crowded = 1'b1;
      if (crowded) flip_overflows++;
    end
  end

  // Watch the store banks fall behind their service interval
  // A leftover head is a queued update on the macro of the pair being issued, left there by the
  // pair before, which waits for the issue reads of that macro as well as for write-backs and
  // arrivals.
  int store_lag[Banks];
  logic [Banks-1:0] leftover_waits;
  logic [Banks-1:0] leftover_meets_writeback;
  int store_lag_most;
  int unsigned store_lag_cycles;
  int unsigned leftover_wait_cycles;
  int unsigned leftover_writebacks;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_store_lag
    logic leftover;
    assign store_lag[bank] = dut.g_service[bank].service_lag_q;
    assign leftover = dut.u_store.g_bank[bank].u_bank.head_valid &&
        dut.u_store.g_bank[bank].u_bank.head.key.slot[0] == dut.issue_slot[0];
    assign leftover_waits[bank] = leftover && !dut.u_store.g_bank[bank].u_bank.serve_head;
    assign leftover_meets_writeback[bank] = leftover &&
        dut.u_store.g_bank[bank].u_bank.serve_writeback;
  end

  always @(posedge clk) begin
    logic behind;
    if (rst_n && running) begin
      behind = 1'b0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (store_lag[bank] > 0) behind = 1'b1;
        if (store_lag[bank] > store_lag_most) store_lag_most = store_lag[bank];
      end
      if (behind) store_lag_cycles++;
      if (pass_busy && leftover_waits != '0) leftover_wait_cycles++;
      if (pass_busy && leftover_meets_writeback != '0) leftover_writebacks++;
    end
  end

  // Record flips, groups, summaries and pass statistics as the unit reports them
  int unsigned issue_pass;
  int unsigned read_merged_lanes;
  int unsigned writeback_rmw_lanes;
  int unsigned hold_cycles;
  int unsigned extra_cycles;
  int unsigned credit_waits;

  always @(posedge clk) begin
    int unsigned owner;
    int unsigned written;
    if (rst_n && running) begin
      if (boundary) issue_pass = period_now;
      owner = inflight.size() != 0 ? inflight[0] : period_now;

      // Take the flips of the group in the router
      for (int unsigned bank = 0; bank < FlipBanks; bank++) begin
        room_next[bank] = int'(PLM_FLIP_FIFO_DEPTH) - int'(flip_fill[bank]) >= int'(PLM_ROOM_MARK);
        written = 0;
        for (int unsigned entry = 0; entry < K; entry++) begin
          if (flip[bank][entry].valid) begin
            written++;
            if ((32'(flip[bank][entry].halfrow) + 16 * 32'(flip[bank][entry].block[0])) % FlipBanks != bank) begin
              report_error($sformatf(
                           "period %0d cycle %0d: flip of block %0d half-row %0d on bank %0d",
                           period_now,
                           cycle_now,
                           flip[bank][entry].block,
                           flip[bank][entry].halfrow,
                           bank
                           ));
            end
            if (flip[bank][entry].mask == '0 || 32'(flip[bank][entry].byte_index) >= PLM_FLIP_BYTES ||
                32'(flip[bank][entry].halfrow) >= 2 * PLM_N) begin
              report_error($sformatf(
                           "period %0d cycle %0d: malformed flip entry %h",
                           period_now,
                           cycle_now,
                           flip[bank][entry]
                           ));
            end
            if (inflight.size() == 0) begin
              report_error(
                  $sformatf(
                  "period %0d cycle %0d: flip with no group in flight", period_now, cycle_now));
            end
            $fwrite(trace, "F %0d %0d %0d %0d %h\n", owner, flip[bank][entry].block,
                    flip[bank][entry].halfrow, flip[bank][entry].byte_index,
                    flip[bank][entry].mask);
          end
        end
        flip_fill[bank] += written;
        if (flip_fill[bank] > PLM_FLIP_FIFO_DEPTH) begin
          report_error($sformatf(
                       "period %0d cycle %0d: flip FIFO of bank %0d overflows with %0d entries",
                       period_now,
                       cycle_now,
                       bank,
                       flip_fill[bank]
                       ));
        end
        if (flip_fill[bank] > flip_fifo_most[owner]) flip_fifo_most[owner] = flip_fill[bank];
        if (flip_fill[bank] != 0 && !stalled) flip_fill[bank]--;
        for (int unsigned level = 0; level < PLM_LEVELS; level++) begin
          level_next[bank][level] = flip_fill[bank] <= plm_flip_level_mark(level);
        end
      end


      cycle_count++;
      if (dut.dec_valid[0]) decoded_at.push_back(cycle_count);
      if (dut.issue) begin
        issued_at.push_back(cycle_count);
        inflight.push_back(issue_pass);
        pass_last_issue[issue_pass] = cycles_since(issue_pass);
        if (issue_pass != period_now) begin
          report_error($sformatf(
                       "period %0d cycle %0d: issue for the pass of period %0d",
                       period_now,
                       cycle_now,
                       issue_pass
                       ));
        end
      end
      // Retire the groups in order, dropped ones with the applied one before them
      for (int unsigned count = 0; count < 32'(dut.retire); count++) begin
        if (inflight.size() == 0) begin
          report_error($sformatf(
                       "period %0d cycle %0d: retire with no group in flight", period_now, cycle_now
                       ));
        end else begin
          pass_end[inflight[0]] = cycles_since(inflight[0]);
          void'(inflight.pop_front());
          if (dut.router_drop == 0) begin
            if (cycle_count - issued_at[0] < issue_to_retire_least) begin
              issue_to_retire_least = cycle_count - issued_at[0];
            end
            if (cycle_count - decoded_at[0] < decode_to_retire_least) begin
              decode_to_retire_least = cycle_count - decoded_at[0];
            end
          end
          void'(issued_at.pop_front());
          if (decoded_at.size() != 0) void'(decoded_at.pop_front());
        end
      end

      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (store_fill[bank] > store_fifo_most[owner]) store_fifo_most[owner] = store_fill[bank];
      end
      router_fifo = router_fifo + 32'(dut.dec_valid[0]) - 32'(dut.credit_return);
      if (router_fifo > router_fifo_most[owner]) router_fifo_most[owner] = router_fifo;
      if (router_hold) begin
        pass_hold[owner]++;
        hold_cycles++;
      end
      if (router_extra) begin
        pass_extra[owner]++;
        extra_cycles++;
      end
      if (dut.read_valid) read_merged_lanes += $countones(dut.read_merged);
      if (dut.writeback.valid) begin
        writeback_rmw_lanes += $countones(dut.writeback.lane_valid & ~dut.writeback.plain);
      end
      if (dut.u_sched.credits_q == '0) credit_waits++;

      if (skipped_inc != '0) begin
        if (cycle_now < CutReportCycles && period_now > 0)
          pass_skipped[period_now-1] += skipped_inc;
        else pass_skipped[period_now] += skipped_inc;
      end
      if (late_pass) pass_late[period_now]++;

      if (summary_valid) begin
        summaries[period_now]++;
        summary_delay[period_now] = cycle_now;
        $fwrite(trace, "D %0d %0d %0d %0d %0d\n", period_now, departing_nonzero, departing_failed,
                draining_nonzero, cycle_now);
      end
    end
  end

  // Pair ring as the receive control would drive it during a period
  // The draining pair has lost its older block to the arriving one and is marked.
  function automatic int pair_newer(int unsigned period, int unsigned slot);
    return int'(period) - ((int'(period) - int'(slot)) % int'(Slots) + int'(Slots)) % int'(Slots);
  endfunction

  function automatic logic block_is_marked(int index);
    if (index < -1) return 1'b1;
    if (index < 0) return 1'b0;
    return block_marked[index];
  endfunction

  task automatic drive_ring(int unsigned period);
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      int newer;
      newer = pair_newer(period, slot);
      pair_marked[slot] = block_is_marked(newer) || block_is_marked(newer - 1) ||
          int'(period) - newer == int'(Slots) - 1;
      pair_code[slot] = newer >= 0 ? block_code[newer] : PLM_CODE_T3;
      pair_newer_block[slot] = plm_block_slot_t'(newer);
      pair_older_block[slot] = plm_block_slot_t'(newer - 1);
    end
  endtask

  // Rows of the arriving block and the tail of the previous one
  task automatic drive_rows(int unsigned period, int unsigned cycle);
    int unsigned lane;
    lane = 0;
    for (int unsigned lane_index = 0; lane_index < Lanes; lane_index++) begin
      arrive_upd[lane_index]  = '0;
      arrive_slot[lane_index] = '0;
    end
    for (int unsigned row = 0; row < PLM_N; row++) begin
      if (period > 0 && row_cycle[row] == cycle + PeriodCycles) begin
        arrive_upd[lane].valid = 1'b1;
        arrive_upd[lane].codeword = PLM_ROW_W'(row);
        arrive_upd[lane].value = arrival[period-1][row];
        arrive_slot[lane] = plm_pair_slot_t'((period - 1) % Slots);
        lane++;
      end
    end
    if (period < periods) begin
      for (int unsigned row = 0; row < PLM_N; row++) begin
        if (row_cycle[row] == cycle) begin
          arrive_upd[lane].valid = 1'b1;
          arrive_upd[lane].codeword = PLM_ROW_W'(row);
          arrive_upd[lane].value = arrival[period][row];
          arrive_slot[lane] = plm_pair_slot_t'(period % Slots);
          lane++;
        end
      end
    end
  endtask

  // Write the store image after the last edge before the boundary
  task automatic write_store(int unsigned period, logic busy);
    $fwrite(trace, "B %0d %0d\n", period, busy);
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      $fwrite(trace, "S %0d %0d", period, slot);
      for (int unsigned codeword = 0; codeword < PLM_N; codeword++) begin
        $fwrite(trace, " %h", shadow[slot][codeword]);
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
    int unsigned issue_latest;
    int unsigned hold_most;
    int unsigned extra_most;
    int unsigned skipped_total;
    int unsigned late_total;
    int unsigned delay_most;
    int unsigned router_most;
    int unsigned flip_most;
    int unsigned store_most;
    logic busy_at_dump;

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
      if (fields != 3 || passes_value > PLM_WIN_PAIRS)
        $fatal(1, "TEST FAILED: bad header of period %0d", period);
      block_code[period] = plm_code_e'(code_value);
      block_marked[period] = marked_value != 0;
      period_passes[period] = PLM_PASSES_W'(passes_value);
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
    boundary = 1'b0;
    forming_pair = '0;
    passes = '0;
    flip_room = '1;
    flip_level = '1;
    level_next = '1;
    stalled = 1'b0;
    room_next = '1;
    errors = 0;
    dump_armed = 1'b0;
    slots_compared = 0;
    slots_busy = 0;
    cycle_count = 0;
    issue_to_retire_least = PeriodCycles;
    decode_to_retire_least = PeriodCycles;
    update_merges = 0;
    bank_overflows = 0;
    store_lag_most = 0;
    store_lag_cycles = 0;
    leftover_wait_cycles = 0;
    leftover_writebacks = 0;
    flip_overflows = 0;
    router_fifo = 0;
    issue_pass = 0;
    for (int unsigned bank = 0; bank < FlipBanks; bank++) flip_fill[bank] = 0;
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned codeword = 0; codeword < PLM_N; codeword++) shadow[slot][codeword] = '0;
    end
    for (int unsigned period = 0; period < MaxPeriods; period++) begin
      pass_end[period] = 0;
      pass_last_issue[period] = 0;
      pass_hold[period] = 0;
      pass_extra[period] = 0;
      pass_skipped[period] = 0;
      pass_late[period] = 0;
      summary_delay[period] = 0;
      summaries[period] = 0;
      router_fifo_most[period] = 0;
      flip_fifo_most[period] = 0;
      store_fifo_most[period] = 0;
    end
    drive_ring(0);
    for (int unsigned lane = 0; lane < Lanes; lane++) arrive_upd[lane] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    running = 1'b1;

    // One block period of 450 cycles for each block, and a period to finish the last pass
    for (int unsigned period = 0; period <= periods; period++) begin
      for (int unsigned cycle = 0; cycle < PeriodCycles; cycle++) begin
        period_now = period;
        cycle_now  = cycle;
        boundary   = cycle == 0 && period < periods;
        if (cycle == 0 && period < periods) begin
          forming_pair = plm_pair_slot_t'(period % Slots);
          passes = period_passes[period];
          drive_ring(period);
        end
        drive_rows(period, cycle);
        stalled = stall_percent != 0 && ($urandom % 100) < stall_percent;
        flip_room = stalled ? '0 : room_next;
        flip_level = level_next;
        dump_armed = period < periods && cycle == PeriodCycles - 1;
        @(negedge clk);
        if (dump_armed) begin
          #1;
          busy_at_dump = 1'b0;
          foreach (inflight[index]) if (inflight[index] == period) busy_at_dump = 1'b1;
          write_store(period, busy_at_dump);
          compare_store(period);
        end
      end
      if (period < periods && (period % 4 == 3 || period == periods - 1)) begin
        $display(
            "period %0d done: pass ended at cycle %0d, %0d hold and %0d extra cycles, %0d skipped",
            period, pass_end[period], pass_hold[period], pass_extra[period], pass_skipped[period]);
      end
    end
    running = 1'b0;

    // Pass statistics
    longest = 0;
    issue_latest = 0;
    hold_most = 0;
    extra_most = 0;
    skipped_total = 0;
    late_total = 0;
    delay_most = 0;
    router_most = 0;
    flip_most = 0;
    store_most = 0;
    for (int unsigned period = 0; period < periods; period++) begin
      $fwrite(trace, "P %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", period, pass_end[period],
              pass_last_issue[period], pass_hold[period], pass_extra[period], pass_skipped[period],
              pass_late[period], summary_delay[period], router_fifo_most[period],
              store_fifo_most[period], flip_fifo_most[period]);
      if (summaries[period] != 1) begin
        report_error($sformatf("period %0d: %0d summaries", period, summaries[period]));
      end
      if (pass_end[period] > longest) longest = pass_end[period];
      if (pass_last_issue[period] > issue_latest) issue_latest = pass_last_issue[period];
      if (pass_hold[period] > hold_most) hold_most = pass_hold[period];
      if (pass_extra[period] > extra_most) extra_most = pass_extra[period];
      if (summary_delay[period] > delay_most) delay_most = summary_delay[period];
      if (router_fifo_most[period] > router_most) router_most = router_fifo_most[period];
      if (flip_fifo_most[period] > flip_most) flip_most = flip_fifo_most[period];
      if (store_fifo_most[period] > store_most) store_most = store_fifo_most[period];
      skipped_total += pass_skipped[period];
      late_total += pass_late[period];
    end
    if (inflight.size() != 0) report_error($sformatf("%0d groups never retired", inflight.size()));
    if (slots_compared == 0) report_error("no store slot compared");
    if (issue_to_retire_least != PLM_STORE_READ_LATENCY + PLM_DEC_LATENCY + dut.ROUTER_LATENCY) begin
      report_error($sformatf(
                   "fewest cycles from issue to retire %0d, the deadline assumes %0d",
                   issue_to_retire_least,
                   PLM_STORE_READ_LATENCY + PLM_DEC_LATENCY + dut.ROUTER_LATENCY
                   ));
    end

    $fwrite(trace, "C read_merged %0d\n", read_merged_lanes);
    $fwrite(trace, "C writeback_rmw %0d\n", writeback_rmw_lanes);
    $fwrite(trace, "C router_hold %0d\n", hold_cycles);
    $fwrite(trace, "C router_extra %0d\n", extra_cycles);
    $fwrite(trace, "C credit_wait %0d\n", credit_waits);
    $fwrite(trace, "C update_merge %0d\n", update_merges);
    $fwrite(trace, "C bank_overflow %0d\n", bank_overflows);
    $fwrite(trace, "C flip_overflow %0d\n", flip_overflows);
    $fwrite(trace, "C store_lag %0d\n", store_lag_cycles);
    $fwrite(trace, "C leftover_wait %0d\n", leftover_wait_cycles);
    $fwrite(trace, "C leftover_writeback %0d\n", leftover_writebacks);
    $fwrite(trace, "END\n");
    $fclose(trace);

    $display("latest pass end at cycle %0d, latest issue at cycle %0d", longest, issue_latest);
    $display("fewest cycles to retire: %0d from the issue, %0d from the decoder output",
             issue_to_retire_least, decode_to_retire_least);
    $display("router at most %0d hold and %0d extra cycles in a pass, %0d and %0d in all",
             hold_most, extra_most, hold_cycles, extra_cycles);
    $display("%0d groups skipped, %0d late passes, summaries at most %0d cycles after the boundary",
             skipped_total, late_total, delay_most);
    $display(
        "deepest router input FIFO %0d of %0d, store bank FIFO %0d of %0d, flip FIFO %0d of %0d",
        router_most, PLM_ROUTER_FIFO_DEPTH, store_most, PLM_UPD_FIFO_DEPTH, flip_most,
        PLM_FLIP_FIFO_DEPTH);
    $display("store banks at most %0d cycles behind one update every %0d cycles, behind in %0d cycles",
             store_lag_most, PLM_STORE_SERVICE, store_lag_cycles);
    $display("leftover updates waited in %0d cycles, %0d of them for a write-back",
             leftover_wait_cycles, leftover_writebacks);
    $display(
        "store RAMs compared with the port traffic in %0d slots, %0d slots with queued updates",
        slots_compared, slots_busy);
    $display("simulation done with %0d errors, trace in %s", errors, trace_path);
    if (errors != 0) $display("TEST FAILED");
    else $display("TEST PASSED");
    $finish;
  end

endmodule
