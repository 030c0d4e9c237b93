// Syndrome store testbench

`include "plm_assert.svh"

module tb_plm_syn_store;

  import plm_pkg::*;
  import plm_rx_decode_pkg::*;

  localparam int unsigned Banks = PLM_STORE_BANKS;
  localparam int unsigned Slots = PLM_PAIR_SLOTS;
  localparam int unsigned Codewords = PLM_N;
  localparam int unsigned Groups = PLM_GROUP_CYCLES;
  localparam int unsigned Lanes = PLM_NDEC;
  localparam int unsigned Ports = PLM_STORE_K;
  localparam int unsigned Period = 450;
  localparam int unsigned Deadline = 425;
  localparam int unsigned RowStart = 3;
  localparam int unsigned DecodeLatency = 16;
  localparam int unsigned Credits = PLM_ROUTER_FIFO_DEPTH;
  localparam longint Never = -1000000;

  // Update towards one codeword of one pair slot
  typedef struct packed {
    logic [PLM_PAIR_SLOT_W-1:0] slot;
    logic [PLM_ROW_W-1:0]       codeword;
    plm_syn_t                   value;
  } tb_update_t;

  // Issue read waiting for its data
  typedef struct packed {
    longint                     cycle;
    logic [PLM_PAIR_SLOT_W-1:0] slot;
    logic [PLM_GROUP_W-1:0]     group;
    logic [Lanes-1:0]           must_merge;
    logic                       idle;
    logic                       scheduled;
    logic [Lanes-1:0][39:0]     expected;
  } tb_read_t;

  // Decoded group on its way through the router
  class tb_group;
    longint ready_cycle;
    int unsigned slot;
    int unsigned group;
    bit writeback_sent;
    bit [Lanes-1:0] lane_valid;
    bit [Lanes-1:0] plain;
    plm_syn_t value[Lanes];
    plm_syn_t delta[Lanes];
    tb_update_t updates[$];
  endclass

  logic clk;
  logic rst_n;
  logic boundary;
  plm_pair_slot_t forming_pair;
  logic [Slots-1:0] pair_marked;
  plm_code_e pair_code[Slots];
  plm_syn_upd_t arrive_upd[PLM_RX_ROW_LANES];
  logic issue;
  plm_pair_slot_t issue_slot;
  plm_group_t issue_group;
  logic issue_valid;
  plm_syn_t issue_data[Lanes];
  logic [Lanes-1:0] issue_merged;
  plm_writeback_t writeback;
  plm_bank_op_t upd[Banks][PLM_ROUTE_K];
  logic [Banks-1:0] upd_room;
  logic summary_clear;
  logic summary_taken;
  logic summary_valid;
  logic departing_nonzero;
  logic [PLM_SLOT_CNT_W-1:0] departing_failed;
  logic draining_nonzero;
  logic idle;

  plm_syn_store u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .boundary_i         (boundary),
      .forming_pair_i     (forming_pair),
      .pair_marked_i      (pair_marked),
      .pair_code_i        (pair_code),
      .arrive_upd_i       (arrive_upd),
      .issue_i            (issue),
      .issue_slot_i       (issue_slot),
      .issue_group_i      (issue_group),
      .issue_valid_o      (issue_valid),
      .issue_data_o       (issue_data),
      .issue_merged_o     (issue_merged),
      .writeback_i        (writeback),
      .upd_i              (upd),
      .upd_room_o         (upd_room),
      .upd_level_o        (),
      .summary_clear_i    (summary_clear),
      .summary_taken_o    (summary_taken),
      .summary_valid_o    (summary_valid),
      .departing_nonzero_o(departing_nonzero),
      .departing_failed_o (departing_failed),
      .draining_nonzero_o (draining_nonzero),
      .idle_o             (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Probe the read enables and fill levels of every bank
  logic [Banks-1:0][1:0] probe_read;
  int unsigned probe_fill[Banks];

  for (genvar bank = 0; bank < Banks; bank++) begin : g_probe
    assign probe_read[bank] = u_dut.g_bank[bank].u_bank.read_en;
    assign probe_fill[bank] = 32'(u_dut.g_bank[bank].u_bank.fill_q);
  end

  // Reference syndromes and the cycle of each entry's last contribution
  plm_syn_t reference[Slots][Codewords];
  longint last_contribution[Slots][Codewords];
  plm_code_e code_of[Slots];
  bit marked_of[Slots];

  // Test state
  longint cycle;
  longint unsigned rng_state;
  int unsigned errors;
  tb_read_t reads[$];
  tb_group router[$];
  int unsigned outstanding;
  longint retire_cycle;
  longint room_seen[Banks];
  int unsigned forming;
  int unsigned period_cycle;
  bit arrivals_on;
  int unsigned next_row;
  int unsigned arrival_target;
  bit summary_expected;
  bit summary_known;
  int unsigned summary_departing;
  int unsigned summary_draining;
  int unsigned expected_failed;
  bit expected_departing_nonzero;
  bit expected_draining_nonzero;
  bit summary_taken_last;
  longint boundary_cycle;

  event cycle_checked;

  // FIFO model of the bank a directed case follows, keys in queue order
  int model_bank;
  bit model_held;
  plm_store_key_t model_queue[$];
  bit model_room;
  int unsigned model_peak;
  longint model_low_cycles;

  // Pass state
  bit pass_started;
  int unsigned pass_ages[$];
  int unsigned pass_group;
  bit pair_waiting;

  // Settings
  int unsigned seed;
  int unsigned periods;
  int unsigned density;
  int unsigned correct_percent;
  int unsigned heavy;
  int unsigned newer_percent;
  int unsigned hot_percent;
  int unsigned reset_period;
  string case_name;

  // Statistics
  longint issued_groups;
  longint merged_lanes;
  longint plain_lanes;
  longint xor_lanes;
  longint sent_updates;
  longint summaries;
  longint room_low_cycles;
  int unsigned max_fill;
  longint busy_cycles;
  int measured_macro;
  longint busy_newest[Banks];
  longint busy_other[Banks];

  // Random numbers from a fixed xorshift sequence
  function automatic longint unsigned random64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return int'(random64() % longint'(limit));
  endfunction

  function automatic plm_syn_t random_syn();
    plm_syn_t value;
    value = plm_syn_t'(random64());
    if (value == '0) value.s1 = 10'd1;
    return value;
  endfunction

  // Zero test under a pair code, T3 leaves S7 out
  function automatic bit nonzero(plm_syn_t value, plm_code_e code);
    if (code == PLM_CODE_T4) return value != '0;
    return value.s1 != '0 || value.s3 != '0 || value.s5 != '0;
  endfunction

  function automatic int unsigned slot_of_age(int unsigned age);
    return (forming + Slots - age) % Slots;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // Store layout, taken from the decode package
  function automatic int unsigned bank_of(int unsigned codeword);
    return 32'(plm_store_bank(PLM_ROW_W'(codeword)));
  endfunction

  function automatic int unsigned row_of(int unsigned codeword);
    return 32'(plm_store_row(PLM_ROW_W'(codeword)));
  endfunction

  function automatic int unsigned codeword_at(int unsigned bank, int unsigned row);
    return 32'(plm_store_codeword(PLM_BANK_W'(bank), plm_store_row_t'(row)));
  endfunction

  // Group whose read takes one row of a bank
  function automatic int unsigned group_at(int unsigned bank, int unsigned row);
    return codeword_at(bank, row) / Lanes;
  endfunction

  function automatic bit group_reads(int unsigned group, int unsigned bank);
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      if (bank_of(Lanes * group + lane) == bank) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Present one contribution to the store and to the reference
  function automatic void present_update(int unsigned port, tb_update_t update);
    int unsigned bank;
    bank = bank_of(update.codeword);
    upd[bank][port].valid = 1'b1;
    upd[bank][port].key.slot = update.slot;
    upd[bank][port].key.row = plm_store_row(update.codeword);
    upd[bank][port].value = update.value;
    reference[update.slot][update.codeword] ^= update.value;
    last_contribution[update.slot][update.codeword] = cycle;
    sent_updates++;
  endfunction

  function automatic void present_arrival(int unsigned lane, int unsigned slot, int unsigned row,
                                          plm_syn_t value);
    arrive_upd[lane].valid = 1'b1;
    arrive_upd[lane].codeword = PLM_ROW_W'(row);
    arrive_upd[lane].value = value;
    reference[slot][row] ^= value;
    last_contribution[slot][row] = cycle;
  endfunction

  // Present an issue read and note what it must return
  function automatic void present_issue(int unsigned slot, int unsigned group, bit scheduled);
    tb_read_t read;
    issue = 1'b1;
    issue_slot = plm_pair_slot_t'(slot);
    issue_group = plm_group_t'(group);
    read.cycle = cycle;
    read.slot = PLM_PAIR_SLOT_W'(slot);
    read.group = PLM_GROUP_W'(group);
    read.idle = idle;
    read.scheduled = scheduled;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      read.expected[lane]   = reference[slot][Lanes*group+lane];
      read.must_merge[lane] = last_contribution[slot][Lanes*group+lane] >= cycle - 1;
      if (read.must_merge[lane]) read.idle = 1'b0;
    end
    reads.push_back(read);
    issued_groups++;
  endfunction

  // Present the write-back of a group, a delta of zero lanes is left out
  // Build the write-back of one lane with every other lane idle
  function automatic tb_group lane_group(int unsigned slot, int unsigned group, int unsigned lane,
                                         logic merged);
    tb_group item;
    item = new();
    item.slot = slot;
    item.group = group;
    item.lane_valid = '0;
    item.plain = '0;
    for (int unsigned index = 0; index < Lanes; index++) begin
      item.value[index] = '0;
      item.delta[index] = '0;
    end
    item.lane_valid[lane] = 1'b1;
    item.plain[lane] = !merged;
    return item;
  endfunction

  function automatic void present_writeback(tb_group item);
    writeback.valid = 1'b1;
    writeback.slot = plm_pair_slot_t'(item.slot);
    writeback.group = plm_group_t'(item.group);
    writeback.lane_valid = item.lane_valid;
    writeback.plain = item.plain;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      writeback.value[lane] = item.value[lane];
      if (item.lane_valid[lane]) begin
        reference[item.slot][Lanes*item.group+lane] ^= item.delta[lane];
        if (item.plain[lane]) plain_lanes++;
        else xor_lanes++;
      end
    end
  endfunction

  function automatic void clear_inputs();
    boundary = 1'b0;
    issue = 1'b0;
    issue_slot = '0;
    issue_group = '0;
    writeback = '0;
    for (int unsigned lane = 0; lane < PLM_RX_ROW_LANES; lane++) arrive_upd[lane] = '0;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      for (int unsigned port = 0; port < PLM_ROUTE_K; port++) upd[bank][port] = '0;
    end
  endfunction

  // Decide a decoded lane the way a decoder would leave it
  function automatic tb_group decode(tb_read_t read, plm_syn_t data[Lanes],
                                     logic [Lanes-1:0] merged);
    tb_group item;
    item = new();
    item.ready_cycle = cycle + DecodeLatency;
    item.slot = read.slot;
    item.group = read.group;
    item.lane_valid = '0;
    item.plain = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      int unsigned corrections;
      item.value[lane] = '0;
      item.delta[lane] = '0;
      if (nonzero(data[lane], code_of[read.slot]) && random_below(100) < correct_percent) begin
        item.lane_valid[lane] = 1'b1;
        item.plain[lane] = !merged[lane];
        item.delta[lane] = data[lane];
        if (code_of[read.slot] == PLM_CODE_T3) item.delta[lane].s7 = random_syn().s7;
        item.value[lane] = merged[lane] ? item.delta[lane] : data[lane] ^ item.delta[lane];
        corrections = heavy != 0 ? 1 + random_below(4) : 1 + random_below(100) / 45;
        if (corrections > 4) corrections = 4;
        for (int unsigned index = 0; index < corrections; index++) begin
          tb_update_t update;
          update.slot = random_below(100) < newer_percent ? PLM_PAIR_SLOT_W
              '((read.slot + 1) % Slots) : PLM_PAIR_SLOT_W'((read.slot + Slots - 1) % Slots);
          update.codeword = PLM_ROW_W'(random_below(Codewords));
          if (random_below(100) < hot_percent) begin
            update.codeword = PLM_ROW_W'(codeword_at(5, random_below(PLM_STORE_ROWS)));
          end
          update.value = random_syn();
          item.updates.push_back(update);
        end
      end
    end
    return item;
  endfunction

  // Check the outputs of the cycle that has just begun
  task automatic monitor();
    if (issue_valid) begin
      tb_read_t read;
      if (reads.size() == 0) begin
        fail("issue data without a read");
      end else begin
        read = reads.pop_front();
        if (cycle != read.cycle + PLM_STORE_READ_LATENCY) begin
          fail($sformatf("issue data after %0d cycles", cycle - read.cycle));
        end
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (issue_data[lane] !== plm_syn_t'(read.expected[lane])) begin
            fail($sformatf(
                 "slot %0d group %0d lane %0d read %h, expected %h",
                 read.slot,
                 read.group,
                 lane,
                 issue_data[lane],
                 read.expected[lane]
                 ));
          end
          if (read.must_merge[lane] && !issue_merged[lane]) begin
            fail($sformatf(
                 "slot %0d group %0d lane %0d not merged after a recent update",
                 read.slot,
                 read.group,
                 lane
                 ));
          end
          if (read.idle && issue_merged[lane]) begin
            fail($sformatf(
                 "slot %0d group %0d lane %0d merged in an idle store", read.slot, read.group, lane
                 ));
          end
        end
        merged_lanes += $countones(issue_merged);
        if (read.scheduled) begin
          router.push_back(decode(read, issue_data, issue_merged));
        end
      end
    end else if (reads.size() != 0 && cycle > reads[0].cycle + PLM_STORE_READ_LATENCY) begin
      fail("issue data missing");
      void'(reads.pop_front());
    end

    // Check the summary flag and take the expected summary at the capture
    if (cycle == boundary_cycle + 1 && summary_taken !== 1'b0) begin
      fail("summary_taken_o still high after the boundary");
    end
    if (summary_taken && !summary_taken_last && summary_expected) begin
      int unsigned count;
      count = 0;
      expected_draining_nonzero = 1'b0;
      for (int unsigned codeword = 0; codeword < Codewords; codeword++) begin
        if (nonzero(reference[summary_departing][codeword], code_of[summary_departing])) count++;
        if (nonzero(reference[summary_draining][codeword], code_of[summary_draining])) begin
          expected_draining_nonzero = 1'b1;
        end
      end
      expected_departing_nonzero = count != 0;
      expected_failed = marked_of[summary_departing] ? 0 : count;
      summary_known = 1'b1;
    end
    summary_taken_last = summary_taken;
    if (summary_valid) begin
      if (!summary_known) begin
        fail("summary without a boundary");
      end else begin
        if (departing_failed !== PLM_SLOT_CNT_W'(expected_failed) ||
            departing_nonzero !== expected_departing_nonzero ||
            draining_nonzero !== expected_draining_nonzero) begin
          fail($sformatf(
               "summary %0d %0d %0d, expected %0d %0d %0d",
               departing_failed,
               departing_nonzero,
               draining_nonzero,
               expected_failed,
               expected_departing_nonzero,
               expected_draining_nonzero
               ));
        end
      end
      summaries++;
      summary_expected = 1'b0;
      summary_known = 1'b0;
    end

    // Compare the followed bank with its model
    if (model_bank >= 0) begin
      if (upd_room[model_bank] !== model_room) begin
        fail($sformatf("bank %0d room flag %0d, expected %0d with %0d entries", model_bank,
                       upd_room[model_bank], model_room, model_queue.size()));
      end
      if (probe_fill[model_bank] != model_queue.size()) begin
        fail($sformatf("bank %0d holds %0d entries, expected %0d", model_bank,
                       probe_fill[model_bank], model_queue.size()));
      end
    end

    // Record the room flags and the fill levels
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      if (upd_room[bank]) room_seen[bank] = cycle;
      else room_low_cycles++;
      if (probe_fill[bank] > max_fill) max_fill = probe_fill[bank];
      if (probe_fill[bank] > PLM_UPD_FIFO_DEPTH) fail($sformatf("bank %0d FIFO overfilled", bank));
    end
  endtask

  // Take the inputs of the ending cycle at its clock edge
  initial begin
    forever begin
      @(posedge clk);
      model_cycle();
      if (measured_macro >= 0) begin
        busy_cycles++;
        for (int unsigned bank = 0; bank < Banks; bank++) begin
          busy_newest[bank] += longint'(probe_read[bank][measured_macro]);
          busy_other[bank] += longint'(probe_read[bank][1-measured_macro]);
        end
      end
      measured_macro = -1;
      cycle++;
    end
  end

  // Check the outputs of the new cycle and clear the inputs
  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) monitor();
      clear_inputs();
      ->cycle_checked;
    end
  end

  // End the cycle and wait for its checks
  // The checks run once in their own process, because every inlined copy of them costs minutes
  // of C++ compile time.
  task automatic step();
    @(cycle_checked);
  endtask

  function automatic bit room_allows(int unsigned bank);
    return cycle - room_seen[bank] < PLM_STORE_INFLIGHT;
  endfunction

  // Send the head group's updates, at most K a bank a cycle, and retire it
  function automatic void router_cycle();
    tb_group item;
    tb_update_t left[$];
    int unsigned sent[Banks];
    if (router.size() == 0 || router[0].ready_cycle > cycle) return;
    item = router[0];
    for (int unsigned bank = 0; bank < Banks; bank++) sent[bank] = 0;
    foreach (item.updates[index]) begin
      int unsigned bank;
      bank = bank_of(item.updates[index].codeword);
      if (room_allows(bank) && sent[bank] < Ports) begin
        present_update(sent[bank], item.updates[index]);
        sent[bank]++;
      end else begin
        left.push_back(item.updates[index]);
      end
    end
    item.updates = left;
    if (!item.writeback_sent) begin
      if (item.lane_valid != '0) present_writeback(item);
      item.writeback_sent = 1'b1;
    end
    if (item.updates.size() == 0) begin
      void'(router.pop_front());
      outstanding--;
      retire_cycle = cycle;
    end
  endfunction

  // Present the rows of the arriving block, sixteen in every fifteen cycles
  function automatic void arrival_cycle();
    int unsigned rows;
    if (!arrivals_on) return;
    if (next_row == 0 && period_cycle != RowStart) return;
    rows = (period_cycle + Period - RowStart) % 15 == 14 ? 2 : 1;
    if (next_row == 0) arrival_target = forming;
    for (int unsigned lane = 0; lane < rows; lane++) begin
      present_arrival(lane, arrival_target, next_row, random_syn());
      next_row = (next_row + 1) % Codewords;
    end
  endfunction

  // Start a boundary and expect its summary
  function automatic void boundary_cycle_start();
    if (summary_expected) fail("boundary before the previous summary");
    forming = (forming + 1) % Slots;
    boundary = 1'b1;
    forming_pair = plm_pair_slot_t'(forming);
    for (int unsigned codeword = 0; codeword < Codewords; codeword++) begin
      reference[forming][codeword] = '0;
      last_contribution[forming][codeword] = Never;
    end
    code_of[forming] = plm_code_e'(random_below(2));
    marked_of[forming] = random_below(8) == 0;
    pair_code[forming] = code_of[forming];
    pair_marked[forming] = marked_of[forming];
    summary_departing = (forming + 2) % Slots;
    summary_draining = (forming + 1) % Slots;
    summary_expected = 1'b1;
    summary_known = 1'b0;
    boundary_cycle = cycle;
    pass_started = 1'b0;
    arrivals_on = 1'b1;
  endfunction

  // Issue the pairs of a pass one group a cycle at most, the next pair after the loop empties
  function automatic void schedule_cycle();
    int unsigned slot;
    if (!pass_started) begin
      if (!summary_taken || outstanding != 0 || retire_cycle == cycle) return;
      if (period_cycle >= Deadline) return;
      if (boundary_cycle < 0 || cycle <= boundary_cycle + 1) return;
      pass_started = 1'b1;
      pass_ages.delete();
      for (int age = 2 + random_below(4); age >= 1; age--) pass_ages.push_back(age);
      pass_group   = 0;
      pair_waiting = 1'b0;
    end
    if (pass_ages.size() == 0 || period_cycle >= Deadline) return;
    if (pair_waiting) begin
      if (outstanding != 0 || retire_cycle == cycle) return;
      pair_waiting = 1'b0;
    end
    if (pass_ages[0] == 1) measured_macro = slot_of_age(1) % 2;
    if (outstanding >= Credits || random_below(100) >= density) return;
    slot = slot_of_age(pass_ages[0]);
    present_issue(slot, pass_group, 1'b1);
    outstanding++;
    pass_group++;
    if (pass_group == Groups) begin
      void'(pass_ages.pop_front());
      pass_group   = 0;
      pair_waiting = 1'b1;
    end
  endfunction

  // Run one cycle of random traffic
  function automatic void traffic_cycle();
    summary_clear = outstanding == 0;
    if (period_cycle == 0) boundary_cycle_start();
    arrival_cycle();
    router_cycle();
    schedule_cycle();
    period_cycle = (period_cycle + 1) % Period;
  endfunction

  // Start again from reset, the reference of a reset store is zero
  task automatic apply_reset();
    rst_n = 1'b0;
    clear_inputs();
    summary_clear = 1'b1;
    reads.delete();
    router.delete();
    outstanding = 0;
    retire_cycle = -1;
    forming = 0;
    forming_pair = '0;
    period_cycle = 0;
    arrivals_on = 1'b0;
    next_row = 0;
    summary_expected = 1'b0;
    summary_known = 1'b0;
    summary_taken_last = 1'b1;
    boundary_cycle = -10;
    pass_started = 1'b0;
    pass_ages.delete();
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      code_of[slot] = plm_code_e'(random_below(2));
      marked_of[slot] = 1'b0;
      pair_code[slot] = code_of[slot];
      pair_marked[slot] = 1'b0;
      for (int unsigned codeword = 0; codeword < Codewords; codeword++) begin
        reference[slot][codeword] = '0;
        last_contribution[slot][codeword] = Never;
      end
    end
    for (int unsigned bank = 0; bank < Banks; bank++) room_seen[bank] = Never;
    repeat (3) step();
    rst_n = 1'b1;
    step();
  endtask

  task automatic wait_idle(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!idle || reads.size() != 0) begin
      step();
      waited++;
      if (waited > limit) begin
        fail("store not idle in time");
        return;
      end
    end
  endtask

  // Write back one lane as a decoder would, plain only when nothing was taken in, and read it again
  // The delta clears S1 to S5 and leaves the given S7, so the entry must read back with S1 to S5
  // zero and S7 equal to value.s7 ^ s7.
  task automatic write_back_lane(string name, int unsigned slot, int unsigned group,
                                 int unsigned lane, plm_syn_t value, logic merged,
                                 logic [PLM_M-1:0] s7);
    tb_group item;
    item = lane_group(slot, group, lane, merged);
    item.delta[lane] = value;
    item.delta[lane].s7 = s7;
    item.value[lane] = merged ? item.delta[lane] : value ^ item.delta[lane];
    present_writeback(item);
    step();
    wait_idle(100);

    // Read the entry again
    present_issue(slot, group, 1'b0);
    step();
    step();
    if (issue_data[lane].s1 != '0 || issue_data[lane].s3 != '0 || issue_data[lane].s5 != '0 ||
        issue_data[lane].s7 != (value.s7 ^ s7)) begin
      fail($sformatf("directed %s entry %h after the write-back", name, issue_data[lane]));
    end
    step();
  endtask

  // Issue, then write back one lane and read it again
  task automatic directed_writeback(string name, int unsigned slot, int unsigned group,
                                    int unsigned lane, int unsigned delay);
    tb_update_t update;
    plm_syn_t value;
    logic merged;
    int unsigned codeword;
    codeword = Lanes * group + lane;
    $display("directed %s: slot %0d codeword %0d, update %0d cycles before the read", name, slot,
             codeword, delay);

    // Give the entry a value and let it settle
    update = '{
        slot: PLM_PAIR_SLOT_W'(slot),
        codeword: PLM_ROW_W'(codeword),
        value: random_syn()
    };
    present_update(0, update);
    step();
    wait_idle(100);

    // Queue a second update and read the entry
    if (delay < 100) begin
      update.value = random_syn();
      present_update(0, update);
      for (int unsigned index = 0; index < delay; index++) step();
    end
    present_issue(slot, group, 1'b0);
    step();
    step();
    if (!issue_valid) fail("directed read returned nothing");
    value  = issue_data[lane];
    merged = issue_merged[lane];
    if (merged !== (delay < 2)) fail($sformatf("directed %s merged flag %0d", name, merged));
    step();

    // Write back the corrected lane and read it again
    write_back_lane(name, slot, group, lane, value, merged, random_syn().s7);
  endtask

  // Read an entry while its arrival waits for the read port, then write it back
  // A read of the arrival's bank one cycle earlier keeps the arrival in the bank's arrival register,
  // so the second read must take it from there and report the lane as merged.
  task automatic directed_arrival(int unsigned group, int unsigned lane);
    plm_syn_t value;
    logic merged;
    int unsigned codeword;
    int unsigned blocker;
    codeword = Lanes * group + lane;
    blocker = group_at(bank_of(codeword), (row_of(codeword) + 1) % PLM_STORE_ROWS);
    $display("directed arrival held: slot %0d codeword %0d, blocking group %0d", forming, codeword,
             blocker);
    wait_idle(100);

    // Send the arrival beside a read of the same banks, then read its entry
    present_arrival(0, forming, codeword, random_syn());
    present_issue(forming, blocker, 1'b0);
    step();
    present_issue(forming, group, 1'b0);
    step();
    step();
    if (!issue_valid) fail("directed arrival read returned nothing");
    value  = issue_data[lane];
    merged = issue_merged[lane];
    if (merged !== 1'b1) fail("directed arrival read not merged");
    step();

    // Write the lane back as a decoder would and read it again
    write_back_lane("arrival held", forming, group, lane, value, merged, value.s7);
  endtask

  // Load one bank FIFO at the highest rate the room flag allows while issue reads hold its head
  task automatic directed_burst(int unsigned bank, int unsigned prefill);
    int unsigned row;
    int unsigned blocked;
    int unsigned updates_slot;
    int unsigned issue_slot_index;
    int unsigned peak;
    updates_slot = 2;
    issue_slot_index = 4;
    peak = 0;
    $display("directed burst: bank %0d, prefill %0d", bank, prefill);

    // Prefill with the head blocked, then write while the flag rule allows
    row = 0;
    blocked = 0;
    for (int unsigned index = 0; index < 40; index++) begin
      int unsigned writes;
      writes = 0;
      if (index == 0) begin
        for (int unsigned port = 0; port < Ports && writes < prefill; port++) writes++;
      end
      present_issue(issue_slot_index, group_at(bank, index % PLM_STORE_ROWS), 1'b0);
      for (int unsigned port = 0; port < Ports; port++) begin
        if ((index == 0 && port < writes) || (index > 0 && index < 30 && room_allows(bank))) begin
          present_update(port,
                         '{
                             slot: PLM_PAIR_SLOT_W'(updates_slot),
                             codeword: PLM_ROW_W'(codeword_at(bank, row % PLM_STORE_ROWS)),
                             value: random_syn()
                         });
          row++;
        end
      end
      step();
      if (probe_fill[bank] > peak) peak = probe_fill[bank];
    end
    $display("directed burst: %0d writes, peak fill %0d of %0d", row, peak, PLM_UPD_FIFO_DEPTH);
    if (peak + Ports <= PLM_UPD_FIFO_DEPTH)
      fail("burst did not load the FIFO to its last K entries");
    wait_idle(200);

    // Read the loaded slot back
    for (int unsigned group = 0; group < Groups; group++) begin
      if (group_reads(group, bank)) begin
        present_issue(updates_slot, group, 1'b0);
        step();
      end
    end
    wait_idle(20);
  endtask

  // Read entries of two slots while updates to them queue up in every bank
  task automatic directed_mix(int unsigned cycles);
    $display("directed mix: %0d cycles of reads among queued updates", cycles);
    for (int unsigned index = 0; index < cycles; index++) begin
      bit read;
      int unsigned read_slot;
      int unsigned read_group;

      // Choose the read first, no update may reach its entries in the read cycle
      read = random_below(100) < 60;
      read_slot = 1 + random_below(2);
      read_group = PLM_GROUP_BANKS * random_below(4) + random_below(4);
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (room_allows(bank) && random_below(100) < (bank % 8 == 3 ? 90 : 8)) begin
          int unsigned sent;
          sent = 0;
          for (int unsigned port = 0; port < 1 + random_below(Ports); port++) begin
            int unsigned slot;
            int unsigned codeword;
            slot = 1 + random_below(2);
            codeword = codeword_at(bank, random_below(4));
            if (!(read && slot == read_slot && codeword / Lanes == read_group)) begin
              present_update(sent,
                             '{
                                 slot: PLM_PAIR_SLOT_W'(slot),
                                 codeword: PLM_ROW_W'(codeword),
                                 value: random_syn()
                             });
              sent++;
            end
          end
        end
      end
      if (read) present_issue(read_slot, read_group, 1'b0);
      step();
    end
    wait_idle(500);
  endtask

  // Update towards one row of one slot in one bank
  function automatic tb_update_t bank_update(int unsigned slot, int unsigned row, int unsigned bank,
                                             plm_syn_t value);
    return '{
        slot: PLM_PAIR_SLOT_W'(slot),
        codeword: PLM_ROW_W'(codeword_at(bank, row)),
        value: value
    };
  endfunction

  // Read the group that holds one row of a bank, which keeps that bank's FIFO head in place
  function automatic void hold_read(int unsigned slot, int unsigned bank, int unsigned row);
    present_issue(slot, group_at(bank, row % PLM_STORE_ROWS), 1'b0);
  endfunction

  // Start following one bank FIFO, which must be empty
  function automatic void model_start(int unsigned bank, bit held);
    model_bank = int'(bank);
    model_held = held;
    model_queue.delete();
    model_room = 1'b1;
    model_peak = 0;
    model_low_cycles = 0;
    if (probe_fill[bank] != 0) fail($sformatf("bank %0d FIFO not empty at a case start", bank));
  endfunction

  function automatic void model_stop();
    model_bank = -1;
  endfunction

  // Apply the writes of the ending cycle to the model, then its pop
  // Every write takes a new entry, and the head leaves in every cycle in which no issue read holds
  // it.
  function automatic void model_cycle();
    plm_store_key_t added[$];
    int unsigned start_size;
    int unsigned bank;
    if (model_bank < 0) return;
    bank = model_bank;
    start_size = model_queue.size();
    if (model_held && !(issue && group_reads(32'(issue_group), bank))) begin
      fail("bench slip, head held without a read");
    end
    for (int unsigned port = 0; port < PLM_ROUTE_K; port++) begin
      if (upd[bank][port].valid) begin
        foreach (added[index]) begin
          if (added[index] == upd[bank][port].key) fail("bench slip, one key twice in a cycle");
        end
        added.push_back(upd[bank][port].key);
      end
    end
    if (!model_held && start_size != 0) void'(model_queue.pop_front());
    foreach (added[index]) model_queue.push_back(added[index]);
    if (model_queue.size() > PLM_UPD_FIFO_DEPTH) fail("model FIFO above its depth");
    if (model_queue.size() > model_peak) model_peak = model_queue.size();
    model_room = model_queue.size() + PLM_STORE_ROOM_MARK <= PLM_UPD_FIFO_DEPTH;
    if (!model_room) model_low_cycles++;
  endfunction

  // Start a boundary in a directed case, without the arrival cadence of the traffic
  function automatic void directed_boundary();
    boundary_cycle_start();
    arrivals_on = 1'b0;
  endfunction

  task automatic wait_summary(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (summary_expected) begin
      step();
      waited++;
      if (waited > limit) begin
        fail("no summary in time");
        return;
      end
    end
  endtask

  // Cancel every nonzero entry of a slot with router updates of its own value
  task automatic zero_slot(int unsigned slot);
    int unsigned row_base[Banks];
    bit done;
    wait_idle(200);
    for (int unsigned bank = 0; bank < Banks; bank++) row_base[bank] = 0;
    done = 1'b0;
    while (!done) begin
      done = 1'b1;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        int unsigned sent;
        sent = 0;
        while (room_allows(bank) && sent < Ports && row_base[bank] < PLM_STORE_ROWS) begin
          plm_syn_t value;
          value = reference[slot][codeword_at(bank, row_base[bank])];
          if (value != '0) begin
            present_update(sent, bank_update(slot, row_base[bank], bank, value));
            sent++;
          end
          row_base[bank]++;
        end
        if (row_base[bank] < PLM_STORE_ROWS) done = 1'b0;
      end
      step();
    end
    wait_idle(200);
  endtask

  // Read back every row of one slot in one bank
  task automatic read_bank_rows(int unsigned slot, int unsigned bank);
    wait_idle(300);
    for (int unsigned row = 0; row < PLM_STORE_ROWS; row++) begin
      hold_read(slot, bank, row);
      step();
    end
    wait_idle(20);
  endtask

  // Read an entry with one update in the bank pipeline and the next one queued
  // The first update leaves the empty FIFO in the cycle after its write. The second is written in
  // that cycle with the head's key, so it takes a new entry and waits while the read samples.
  task automatic case_pipeline_update(int unsigned slot, int unsigned codeword);
    int unsigned bank;
    int unsigned fill;
    plm_syn_t value;
    logic merged;
    bank = bank_of(codeword);
    $display("case pipeline update: slot %0d codeword %0d, updates 2 and 1 cycles before the read",
             slot, codeword);
    wait_idle(100);
    present_update(0, '{
        slot: PLM_PAIR_SLOT_W'(slot),
        codeword: PLM_ROW_W'(codeword),
        value: random_syn()
    });
    step();
    present_update(0, '{
        slot: PLM_PAIR_SLOT_W'(slot),
        codeword: PLM_ROW_W'(codeword),
        value: random_syn()
    });
    step();
    fill = probe_fill[bank];
    present_issue(slot, codeword / Lanes, 1'b0);
    step();
    step();
    if (fill != 1) fail($sformatf("pipeline update: %0d entries queued at the read, not 1", fill));
    value  = issue_data[codeword%Lanes];
    merged = issue_merged[codeword%Lanes];
    step();
    write_back_lane("pipeline update", slot, codeword / Lanes, codeword % Lanes, value, merged,
                    random_syn().s7);
  endtask

  // Read an entry of the forming slot with its arrival ahead of a queued update to it
  // The arrival takes the bank pipeline before the FIFO head, so the update still waits when the
  // read comes one cycle later.
  task automatic case_pipeline_arrival(int unsigned codeword, int unsigned delay);
    plm_syn_t value;
    logic merged;
    $display("case pipeline arrival: slot %0d codeword %0d, read %0d cycles after", forming,
             codeword, delay);
    wait_idle(100);
    present_arrival(0, forming, codeword, random_syn());
    present_update(0, '{
        slot: PLM_PAIR_SLOT_W'(forming),
        codeword: PLM_ROW_W'(codeword),
        value: random_syn()
    });
    for (int unsigned index = 0; index < delay; index++) step();
    present_issue(forming, codeword / Lanes, 1'b0);
    step();
    step();
    value  = issue_data[codeword%Lanes];
    merged = issue_merged[codeword%Lanes];
    step();
    write_back_lane("pipeline arrival", forming, codeword / Lanes, codeword % Lanes, value, merged,
                    random_syn().s7);
  endtask

  // Read the last row of a block in the first read after the boundary that made it the newest pair
  // Rows 478 and 479 arrive after the boundary, beside an update of row 478 that waits behind
  // them, and the read comes in the cycle that the summary allows it.
  task automatic case_pipeline_boundary();
    int unsigned previous;
    int unsigned waited;
    int unsigned last;
    previous = forming;
    last = Codewords - 2;
    $display("case pipeline boundary: rows %0d and %0d of slot %0d arrive after the boundary", last,
             last + 1, previous);
    wait_idle(100);

    // Send the rows before the boundary one a cycle
    for (int unsigned row = 0; row < last; row++) begin
      present_arrival(0, previous, row, random_syn());
      step();
    end
    summary_clear = 1'b1;
    directed_boundary();
    step();

    // Send the last rows with an update of one of them
    present_arrival(0, previous, last, random_syn());
    present_arrival(1, previous, last + 1, random_syn());
    present_update(0, '{
        slot: PLM_PAIR_SLOT_W'(previous),
        codeword: PLM_ROW_W'(last),
        value: random_syn()
    });
    step();

    // Read them as soon as the summary has been taken
    waited = 0;
    while (!summary_taken && waited < 100) begin
      step();
      waited++;
    end
    if (!summary_taken) fail("pipeline boundary: no summary");
    $display("case pipeline boundary: read %0d cycles after the last rows", waited + 1);
    present_issue(previous, last / Lanes, 1'b0);
    step();
    step();
    step();
    wait_summary(100);
  endtask

  // Boundary while updates of the departing and draining slots wait at the back of a bank FIFO
  // The draining slot is zero apart from one queued update, and each departing update turns its
  // entry from zero to nonzero or back, so a capture that does not wait differs from the reference.
  task automatic case_summary_queued(int unsigned bank);
    int unsigned departing;
    int unsigned draining;
    int unsigned filler;
    int unsigned fill;
    tb_update_t updates[$];
    departing = (forming + 3) % Slots;
    draining = (forming + 2) % Slots;
    filler = (forming + 5) % Slots;
    $display("case summary queued: bank %0d, departing slot %0d, draining slot %0d", bank,
             departing, draining);
    zero_slot(draining);
    marked_of[departing]   = 1'b0;
    pair_marked[departing] = 1'b0;

    // Fillers first, then the updates of the two summarized slots
    for (int unsigned row = 0; row < 11; row++) begin
      updates.push_back(bank_update(filler, row, bank, random_syn()));
    end
    for (int unsigned row = 11; row < PLM_STORE_ROWS; row++) begin
      plm_syn_t value;
      value = reference[departing][codeword_at(bank, row)];
      if (!nonzero(value, code_of[departing])) value = random_syn();
      updates.push_back(bank_update(departing, row, bank, value));
    end
    updates.push_back(bank_update(draining, 7, bank, random_syn()));

    // Send them as the room rule allows, the last ones in the boundary cycle
    summary_clear = 1'b0;
    while (updates.size() != 0) begin
      int unsigned sent;
      sent = 0;
      while (sent < Ports && updates.size() != 0 && room_allows(bank)) begin
        present_update(sent, updates.pop_front());
        sent++;
      end
      if (updates.size() == 0) directed_boundary();
      step();
    end
    summary_clear = 1'b1;
    fill = probe_fill[bank];
    $display("case summary queued: %0d entries queued when the loop empties", fill);
    if (fill < 5) fail($sformatf("summary queued: only %0d entries queued at the clear", fill));
    wait_summary(500);
  endtask

  // Fill a held bank FIFO with distinct keys from every prefill level, three a cycle as allowed
  // The flag must follow the model, and one level must reach a full FIFO with the writes in flight.
  task automatic case_room_mark(int unsigned bank);
    int unsigned full_levels;
    int unsigned hold_slot;
    full_levels = 0;
    hold_slot   = 6;
    for (int unsigned prefill = 0; prefill <= PLM_STORE_ROOM_MARK; prefill++) begin
      int unsigned written;
      wait_idle(300);
      model_start(bank, 1'b1);
      hold_read(hold_slot, bank, 0);
      step();

      // Prefill, then wait for the flag to settle
      written = 0;
      for (int unsigned index = 0; index < 3 + (prefill + Ports - 1) / Ports; index++) begin
        hold_read(hold_slot, bank, index);
        for (int unsigned port = 0; port < Ports && written < prefill; port++) begin
          present_update(port, bank_update(2 + 2 * (written / PLM_STORE_ROWS),
                                           written % PLM_STORE_ROWS, bank, random_syn()));
          written++;
        end
        step();
      end

      // Write three a cycle while the flag allows
      for (int unsigned index = 0; index < 10; index++) begin
        hold_read(hold_slot, bank, index);
        if (room_allows(bank)) begin
          for (int unsigned port = 0; port < Ports; port++) begin
            present_update(port, bank_update(2 + 2 * (written / PLM_STORE_ROWS),
                                             written % PLM_STORE_ROWS, bank, random_syn()));
            written++;
          end
        end
        step();
      end
      $display("case room mark: bank %0d prefill %0d, %0d writes, peak %0d of %0d", bank, prefill,
               written, model_peak, PLM_UPD_FIFO_DEPTH);
      if (model_peak == PLM_UPD_FIFO_DEPTH) full_levels++;
      model_stop();
      read_bank_rows(2, bank);
      read_bank_rows(4, bank);
    end
    if (full_levels == 0) fail("room mark: no prefill level filled the FIFO");
  endtask

  // Clear each slot in turn with nothing pending for it, then land arrivals on it from row 0
  // From the second turn of the ring each cleared slot holds the arrivals of its last turn.
  task automatic case_slot_clear(int unsigned turns);
    for (int unsigned turn = 0; turn < turns; turn++) begin
      int unsigned cleared;
      int unsigned rows;
      cleared = (forming + 1) % Slots;
      $display("case slot clear: boundary %0d clears slot %0d", turn, cleared);
      wait_idle(300);

      // Queue updates of other slots in a few banks, the boundary with the last of them
      summary_clear = 1'b0;
      for (int unsigned index = 0; index < 4; index++) begin
        for (int unsigned pick = 0; pick < 4; pick++) begin
          int unsigned bank;
          int unsigned row;
          bank = random_below(Banks);
          row  = random_below(PLM_STORE_ROWS);
          if (room_allows(bank) && !upd[bank][0].valid) begin
            present_update(0, bank_update((forming + 2) % Slots, row, bank, random_syn()));
            present_update(1, bank_update((forming + 3) % Slots, row, bank, random_syn()));
            present_update(2, bank_update((forming + 5) % Slots, row, bank, random_syn()));
          end
        end
        if (index == 3) directed_boundary();
        step();
      end
      summary_clear = 1'b1;
      wait_summary(500);

      // Arrivals from row 0, then read the whole slot
      rows = 32 + random_below(32);
      for (int unsigned row = 0; row < rows; row++) begin
        present_arrival(0, forming, row, random_syn());
        step();
      end
      wait_idle(100);
      for (int unsigned group = 0; group < Groups; group++) begin
        present_issue(forming, group, 1'b0);
        step();
      end
      wait_idle(20);
    end
  endtask

  // Queue one update of slot 3 row 0 behind a read of slot 5 that holds the bank pipeline
  task automatic hold_queue_head(int unsigned bank);
    wait_idle(300);
    model_start(bank, 1'b1);
    hold_read(5, bank, 0);
    step();
    hold_read(5, bank, 1);
    present_update(0, bank_update(3, 0, bank, random_syn()));
    step();
  endtask

  // Write a few keys behind a held head many times over, as the room rule allows
  // Every write takes an entry of its own, so the room flag falls once the FIFO reaches its mark
  // and the writes then wait for it.
  task automatic case_repeat_key(int unsigned bank, int unsigned keys, int unsigned cycles);
    $display("case repeat key: bank %0d, %0d keys behind the head for %0d cycles", bank, keys,
             cycles);
    hold_queue_head(bank);
    for (int unsigned index = 0; index < cycles; index++) begin
      hold_read(5, bank, index);
      if (room_allows(bank)) begin
        for (int unsigned key = 0; key < keys; key++) begin
          present_update(key, bank_update(3, 1 + key, bank, random_syn()));
        end
      end
      step();
    end
    hold_read(5, bank, 0);
    step();
    $display("case repeat key: %0d entries, flag low in %0d cycles", model_queue.size(),
             model_low_cycles);
    model_stop();
    read_bank_rows(3, bank);
  endtask

  // Write the head's key again, then keep writing it beside a second key
  task automatic case_head_key(int unsigned bank, bit held, int unsigned cycles);
    if (held) $display("case head key: bank %0d, head held", bank);
    else $display("case head key: bank %0d, head free", bank);
    wait_idle(300);
    model_start(bank, held);
    if (held) hold_read(6, bank, 0);
    step();
    for (int unsigned index = 0; index < cycles; index++) begin
      if (held) hold_read(6, bank, index);
      if (room_allows(bank)) begin
        present_update(0, bank_update(4, 9, bank, random_syn()));
        if (index >= cycles / 2) present_update(1, bank_update(4, 2, bank, random_syn()));
      end
      step();
    end
    if (held) begin
      hold_read(6, bank, 0);
      step();
    end
    $display("case head key: %0d entries at the end", model_queue.size());
    model_stop();
    read_bank_rows(4, bank);
  endtask

  // Read an entry with several writes queued behind a held head, then add its correction
  task automatic case_queued_writeback(int unsigned bank, int unsigned writes);
    int unsigned group;
    int unsigned lane;
    plm_syn_t value;
    logic merged;
    tb_group item;
    group = group_at(bank, 1);
    lane  = codeword_at(bank, 1) % Lanes;
    $display("case queued write-back: bank %0d, %0d writes to slot 3 row 1 behind a held head",
             bank, writes);
    hold_queue_head(bank);
    for (int unsigned index = 0; index < writes; index++) begin
      hold_read(5, bank, index);
      present_update(0, bank_update(3, 1, bank, random_syn()));
      step();
    end

    // Read the entry, still queued behind the head
    present_issue(3, group, 1'b0);
    step();
    hold_read(5, bank, 2);
    step();
    value  = issue_data[lane];
    merged = issue_merged[lane];
    if (merged !== 1'b1) fail("queued write-back: queued entry read without the merged flag");
    if (model_queue.size() != 1 + writes) begin
      fail($sformatf("queued write-back: model holds %0d entries", model_queue.size()));
    end
    model_stop();

    // Add the correction while the entry still waits
    // No read goes beside it, since an issue read in every cycle would keep an addition out of the
    // bank pipeline, which the decode loop never does.
    item = lane_group(3, group, lane, merged);
    item.delta[lane] = value;
    item.value[lane] = merged ? value : '0;
    present_writeback(item);
    step();

    // The entry must read zero once the queue drains
    wait_idle(100);
    present_issue(3, group, 1'b0);
    step();
    step();
    if (issue_data[lane] != '0) begin
      fail($sformatf("queued write-back: entry %h after the write-back, expected zero",
                     issue_data[lane]));
    end
    step();
  endtask

  // Dense writes to a few keys of one bank, three a cycle while the room rule allows
  // The head leaves every cycle. A merging FIFO holds at most one entry a key and one more copy of
  // the head's key, so with six keys or fewer its flag never drops.
  task automatic case_dense_keys(int unsigned bank, int unsigned keys, bit shuffled,
                                 int unsigned cycles);
    int unsigned next;
    int unsigned flag_low;
    int unsigned writes;
    if (shuffled) begin
      $display("case dense keys: bank %0d, %0d keys in random order, %0d cycles", bank, keys,
               cycles);
    end else begin
      $display("case dense keys: bank %0d, %0d keys in turn, %0d cycles", bank, keys, cycles);
    end
    wait_idle(300);
    model_start(bank, 1'b0);
    next = 0;
    flag_low = 0;
    writes = 0;
    for (int unsigned index = 0; index < cycles; index++) begin
      if (room_allows(bank)) begin
        bit used[PLM_STORE_ROWS];
        for (int unsigned row = 0; row < PLM_STORE_ROWS; row++) used[row] = 1'b0;
        for (int unsigned port = 0; port < Ports && port < keys; port++) begin
          int unsigned row;
          if (shuffled) begin
            do row = random_below(keys); while (used[row]);
          end else begin
            row  = next;
            next = (next + 1) % keys;
          end
          used[row] = 1'b1;
          present_update(port, bank_update(2, row, bank, random_syn()));
          writes++;
        end
      end
      step();
      if (!upd_room[bank]) flag_low++;
    end
    $display("case dense keys: %0d writes, peak %0d entries, flag low in %0d cycles", writes,
             model_peak, flag_low);
    model_stop();
    read_bank_rows(2, bank);
  endtask

  // Run one named directed case, then a boundary that must be summarized
  task automatic run_case(string name);
    $display("case %s", name);
    if (name == "pipeline") begin
      case_pipeline_update(3, 8 * 21 + 6);
      case_pipeline_update(4, 8 * 50 + 1);
      for (int unsigned delay = 1; delay <= 3; delay++) begin
        case_pipeline_arrival(32 * delay + 11, delay);
      end
      case_pipeline_boundary();
    end else if (name == "summary_queued") begin
      case_summary_queued(13);
      case_summary_queued(30);
    end else if (name == "room_mark") begin
      case_room_mark(9);
    end else if (name == "slot_clear") begin
      case_slot_clear(2 * Slots);
    end else if (name == "repeat_key") begin
      case_repeat_key(17, 1, 20);
      case_repeat_key(4, 3, 30);
    end else if (name == "head_key") begin
      case_head_key(22, 1'b1, 20);
      case_head_key(7, 1'b0, 20);
    end else if (name == "queued_writeback") begin
      case_queued_writeback(11, 6);
      case_queued_writeback(28, 2);
    end else if (name == "dense_keys") begin
      case_dense_keys(1, 15, 1'b0, 300);
      case_dense_keys(14, 15, 1'b1, 300);
      case_dense_keys(25, 6, 1'b0, 200);
      case_dense_keys(25, 6, 1'b1, 200);
      case_dense_keys(19, 7, 1'b1, 200);
    end else begin
      fail($sformatf("unknown case %s", name));
    end
    wait_idle(500);
    $display("case %s: closing boundary", name);
    summary_clear = 1'b1;
    directed_boundary();
    step();
    wait_summary(500);
  endtask

  // Read every entry of every slot
  task automatic read_all();
    $display("reading every entry");
    wait_idle(2000);
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        present_issue(slot, group, 1'b0);
        step();
      end
    end
    wait_idle(20);
  endtask

  // Run periods of traffic until the loop and the store are empty
  task automatic run_traffic(int unsigned count, int unsigned reset_at);
    $display("directed cases: bank cycles with the room flag low %0d, peak fill %0d",
             room_low_cycles, max_fill);
    room_low_cycles = 0;
    max_fill = 0;
    for (int unsigned period = 0; period < count; period++) begin
      $display("period %0d: forming slot %0d, %0d groups issued, %0d updates so far", period,
               (forming + 1) % Slots, issued_groups, sent_updates);
      for (int unsigned index = 0; index < Period; index++) begin
        traffic_cycle();
        step();
        if (period == reset_at && index == Period / 3) begin
          $display("reset in the middle of the traffic");
          apply_reset();
          break;
        end
      end
    end
    while (outstanding != 0 || summary_expected) begin
      summary_clear = outstanding == 0;
      router_cycle();
      step();
    end
    summary_clear = 1'b1;
    wait_idle(2000);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    if (!$value$plusargs("periods=%d", periods)) periods = case_name == "" ? 12 : 0;
    if (!$value$plusargs("density=%d", density)) density = 70;
    if (!$value$plusargs("correct=%d", correct_percent)) correct_percent = 76;
    if (!$value$plusargs("heavy=%d", heavy)) heavy = 0;
    if (!$value$plusargs("newer=%d", newer_percent)) newer_percent = 50;
    if (!$value$plusargs("hot=%d", hot_percent)) hot_percent = 0;
    if (!$value$plusargs("reset_period=%d", reset_period)) reset_period = 1000;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 17);
    $display(
        "syn_store: seed %0d, %0d periods, density %0d %%, corrected %0d %%, heavy %0d, hot %0d %%",
        seed, periods, density, correct_percent, heavy, hot_percent);
    errors = 0;
    cycle = 0;
    issued_groups = 0;
    merged_lanes = 0;
    plain_lanes = 0;
    xor_lanes = 0;
    sent_updates = 0;
    summaries = 0;
    room_low_cycles = 0;
    max_fill = 0;
    busy_cycles = 0;
    measured_macro = -1;
    model_bank = -1;
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      busy_newest[bank] = 0;
      busy_other[bank]  = 0;
    end
    apply_reset();

    // Directed cases, one named case or the set that runs before the traffic
    if (case_name != "") begin
      run_case(case_name);
    end else begin
      directed_writeback("queued update", 3, 5, 2, 1);
      directed_writeback("update just applied", 6, 17, 4, 2);
      directed_writeback("settled entry", 5, 40, 7, 100);
      directed_arrival(10, 3);
      for (int unsigned prefill = 0; prefill <= Ports; prefill++) begin
        directed_burst(5 + 8 * (prefill % 4), prefill);
      end
      directed_mix(4000);
    end
    read_all();

    // Random traffic
    run_traffic(periods, reset_period);
    read_all();

    $display("groups %0d, merged lanes %0d, plain write-backs %0d, add write-backs %0d",
             issued_groups, merged_lanes, plain_lanes, xor_lanes);
    $display("updates %0d, summaries %0d", sent_updates, summaries);
    $display("random traffic: bank cycles with the room flag low %0d, peak fill %0d",
             room_low_cycles, max_fill);
    if (busy_cycles != 0) begin
      longint newest_max;
      longint other_max;
      longint newest_sum;
      longint other_sum;
      newest_max = 0;
      other_max  = 0;
      newest_sum = 0;
      other_sum  = 0;
      for (int unsigned bank = 0; bank < Banks; bank++) begin
        if (busy_newest[bank] > newest_max) newest_max = busy_newest[bank];
        if (busy_other[bank] > other_max) other_max = busy_other[bank];
        newest_sum += busy_newest[bank];
        other_sum += busy_other[bank];
      end
      $display("read port busy over %0d issue cycles of the newest pair:", busy_cycles);
      $display("  newest pair's macro: mean %.1f %%, worst bank %.1f %%",
               100.0 * newest_sum / (Banks * busy_cycles), 100.0 * newest_max / busy_cycles);
      $display("  other macro:         mean %.1f %%, worst bank %.1f %%",
               100.0 * other_sum / (Banks * busy_cycles), 100.0 * other_max / busy_cycles);
    end
    if (summaries == 0) fail("no summary was checked");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #50_000_000;
    $display("TEST FAILED: time-out");
    $finish;
  end

endmodule
