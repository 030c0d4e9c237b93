// Receive block period control netlist testbench

`timescale 1ns / 1ps

module plm_rx_ctrl_netlist_tb;
  import plm_pkg::*;

  localparam int Slots = 8;
  localparam int BlockBits = 36;
  localparam int PairBits = 9;
  localparam int MaxBlocks = 4096;

  logic                         clk;
  logic                         rst_n;
  plm_rx_info_t                 info;
  logic                         locked;
  logic                         switch_seen;
  logic                         lock_change;
  logic                         slip;
  logic                         disagree;
  logic                         bad_block;
  logic [                  2:0] head;
  logic [Slots*BlockBits-1:0] blocks;
  logic [                  2:0] forming_pair;
  logic [ Slots*PairBits-1:0] pairs;
  plm_rx_stat_t                 stat;

  plm_rx_ctrl dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .info_i        (info),
      .locked_i      (locked),
      .switch_seen_i (switch_seen),
      .lock_change_i (lock_change),
      .slip_i        (slip),
      .disagree_i    (disagree),
      .bad_block_i   (bad_block),
      .head_o        (head),
      .blocks_o      (blocks),
      .forming_pair_o(forming_pair),
      .pairs_o       (pairs),
      .stat_o        (stat)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int random_state;
  int cycle;
  int errors;
  int checks;

  function automatic int draw(input int range);
    return $unsigned($random(random_state)) % range;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 40) $display("MISMATCH cycle %0d %s", cycle, what);
  endtask

  // Blocks taken since the reset, B(0) first
  int   taken;
  int   head_of     [MaxBlocks];
  int   forming_of  [MaxBlocks];
  int   code_of     [MaxBlocks];
  int   count_of    [MaxBlocks];
  int   offset_of   [MaxBlocks];
  int   marked_of   [MaxBlocks];
  int   stamp_first;
  int   started_last;
  int   flush_pending;

  // Expected status, registered from the inputs of the cycle before
  plm_rx_stat_t expected_stat;
  logic         switch_seen_before;
  int           block_seen;

  // Framer model
  int   hunting;
  int   next_start;
  int   next_event;
  int   event_kind;
  int   short_periods;
  int   frame_count;
  int   block_code;
  int   bit_offset;
  int   blocks_locked;

  // Statistics
  int   blocks_checked;
  int   slips;
  int   losses;
  int   flushes;
  int   resets;

  localparam int EventNone = 0;
  localparam int EventSlip = 1;
  localparam int EventLoss = 2;
  localparam int EventLock = 3;

  function automatic logic [BlockBits-1:0] block_field(input int slot);
    return blocks[slot*BlockBits+:BlockBits];
  endfunction

  function automatic logic [PairBits-1:0] pair_field(input int slot);
    return pairs[slot*PairBits+:PairBits];
  endfunction

  // Latest block or pair held by a slot, or -1
  function automatic int block_in(input int slot);
    for (int index = taken - 1; index >= 0 && index >= taken - Slots; index--) begin
      if (head_of[index] == slot) return index;
    end
    return -1;
  endfunction

  function automatic int pair_in(input int slot);
    for (int index = taken - 1; index >= 0 && index >= taken - Slots; index--) begin
      if (forming_of[index] == slot) return index;
    end
    return -1;
  endfunction

  task automatic clear_reference();
    taken = 0;
    started_last = -1;
    flush_pending = 0;
    stamp_first = -1;
    expected_stat = '0;
    switch_seen_before = 1'b0;
    block_seen = 0;
  endtask

  // Take the slots the unit chose for the block that started in the cycle before
  task automatic take_new_slots();
    int index;
    index = taken - 1;
    head_of[index] = int'(head);
    forming_of[index] = int'(forming_pair);
    if (index >= Slots && head_of[index] != head_of[index-Slots]) begin
      fail($sformatf("B(%0d) in block slot %0d, expected slot %0d of B(%0d)", index, head,
                     head_of[index-Slots], index - Slots));
    end
    for (int older = index - 1; older >= 0 && older > index - Slots; older--) begin
      if (head_of[older] == head_of[index]) begin
        fail($sformatf("B(%0d) in block slot %0d, which still holds B(%0d)", index, head, older));
      end
    end
    if (index > 0 && forming_of[index] != (forming_of[index-1] + 1) % Slots) begin
      fail($sformatf("forming pair %0d after %0d, expected the next slot", forming_pair,
                     forming_of[index-1]));
    end
    if (stamp_first < 0) stamp_first = int'(blocks[head_of[index]*BlockBits+9+:8]);
  endtask

  // Compare the block and pair tables and the status with the reference
  task automatic check_outputs();
    logic [BlockBits-1:0] block;
    logic [PairBits-1:0] pair;
    int index;
    int older;
    int expected_skip;

    checks++;
    if (^{head, blocks, forming_pair, pairs, stat} === 1'bx) begin
      fail("unknown output");
      return;
    end
    if (started_last == cycle - 1) take_new_slots();
    if (taken > 0 && (int'(head) != head_of[taken-1] || int'(forming_pair) != forming_of[taken-1]))
    begin
      fail($sformatf("head %0d and forming pair %0d moved without a block start, expected %0d and %0d",
                     head, forming_pair, head_of[taken-1], forming_of[taken-1]));
    end

    // Block slots
    for (int slot = 0; slot < Slots; slot++) begin
      block = block_field(slot);
      index = block_in(slot);
      if (index < 0) begin
        if (block[35]) fail($sformatf("block slot %0d valid before any block reached it", slot));
        continue;
      end
      if (block[35] !== 1'b1 || int'(block[34]) != marked_of[index] ||
          int'(block[33]) != code_of[index] || int'(block[32:17]) != count_of[index] ||
          int'(block[16:9]) != (stamp_first + index) % 256 || int'(block[8:0]) != offset_of[index])
      begin
        fail($sformatf("block slot %0d holds %b/%b/%b/%0d/%0d/%0d, expected B(%0d) 1/%0d/%0d/%0d/%0d/%0d",
                       slot, block[35], block[34], block[33], block[32:17], block[16:9],
                       block[8:0], index, marked_of[index], code_of[index], count_of[index],
                       (stamp_first + index) % 256, offset_of[index]));
      end
    end

    // Pair slots, pair i joins B(i-1) and B(i) in the code of B(i)
    for (int slot = 0; slot < Slots; slot++) begin
      pair = pair_field(slot);
      index = pair_in(slot);
      if (index < 0) begin
        if (pair[8]) fail($sformatf("pair slot %0d valid before any pair reached it", slot));
        continue;
      end
      older = index - 1;
      if (index == taken - Slots) begin
        if (pair[8] || !pair[7]) begin
          fail($sformatf("draining pair %0d in slot %0d: valid %b skip %b, expected invalid and skipped",
                         index, slot, pair[8], pair[7]));
        end
        continue;
      end
      if (older < 0) begin
        if (!pair[7] || int'(pair[6]) != code_of[index] || int'(pair[2:0]) != head_of[index]) begin
          fail($sformatf("pair %0d without an older block: skip %b code %b newer %0d, expected 1/%0d/%0d",
                         index, pair[7], pair[6], pair[2:0], code_of[index], head_of[index]));
        end
        continue;
      end
      expected_skip = marked_of[older] || marked_of[index];
      if (!pair[8] || int'(pair[7]) != expected_skip || int'(pair[6]) != code_of[index] ||
          int'(pair[5:3]) != head_of[older] || int'(pair[2:0]) != head_of[index]) begin
        fail($sformatf("pair slot %0d holds %b/%b/%b/%0d/%0d, expected pair %0d 1/%0d/%0d/%0d/%0d",
                       slot, pair[8], pair[7], pair[6], pair[5:3], pair[2:0], index,
                       expected_skip, code_of[index], head_of[older], head_of[index]));
      end
    end

    // Status, frame count only once a block has started
    if (!block_seen) begin
      if ({stat[25:22], stat[5:0]} !== {expected_stat[25:22], expected_stat[5:0]}) begin
        fail($sformatf("status %b, expected %b before the first block", stat, expected_stat));
      end
    end else if (stat !== expected_stat) begin
      fail($sformatf("status %b, expected %b", stat, expected_stat));
    end
    if (started_last == cycle - 1) blocks_checked++;
  endtask

  // Account for the inputs of this cycle
  task automatic take_inputs();
    int index;
    if (info.valid) begin
      index = taken;
      if (index >= MaxBlocks) $fatal(1, "more than %0d blocks", MaxBlocks);
      if (flush_pending) begin
        for (int flushed = index - 1; flushed >= 0 && flushed > index - Slots; flushed--)
          marked_of[flushed] = 1;
        flushes++;
      end
      flush_pending = 0;
      code_of[index] = int'(info.code);
      count_of[index] = int'(info.frame_count);
      offset_of[index] = int'(info.bit_offset);
      marked_of[index] = int'(info.marked);
      taken++;
      started_last = cycle;
      block_seen = 1;
    end
    if (slip || lock_change) flush_pending = 1;

    // Raise locked with the lock block's start and drop it at the loss
    expected_stat.lock_change = expected_stat.locked ? !locked : info.valid;
    if (!locked) expected_stat.locked = 1'b0;
    else if (info.valid) expected_stat.locked = 1'b1;
    if (info.valid) expected_stat.code = info.code;
    expected_stat.switch_seen = switch_seen;
    expected_stat.code_disagree = expected_stat.code_disagree | disagree;
    if (info.valid) expected_stat.frame_count = info.frame_count;
    expected_stat.block_start = info.valid;
    expected_stat.slip = slip;
    expected_stat.switch_event = switch_seen && !switch_seen_before;
    expected_stat.disagree_event = disagree;
    expected_stat.bad_block = bad_block;
    switch_seen_before = switch_seen;
  endtask

  // Draw the length of the next block period
  function automatic int period_length();
    if (short_periods) return 12 + draw(40);
    return 449 + draw(3) + (draw(4) == 0 ? draw(150) : 0);
  endfunction

  // Plan what comes before the next block start
  task automatic plan_block(input int from);
    int ahead;
    next_start = from + period_length();
    ahead = 2 + draw(7);
    event_kind = EventNone;
    next_event = -1;
    if (blocks_locked >= 2 && draw(100) < 6) begin
      event_kind = EventLoss;
      next_event = next_start + 6;
    end else if (draw(100) < 9) begin
      event_kind = EventSlip;
      next_event = next_start - ahead;
    end
  endtask

  // Drive one cycle of framer traffic
  task automatic drive_cycle();
    info = plm_rx_info_t'(29'($random(random_state)));
    info.valid = 1'b0;
    lock_change = 1'b0;
    slip = 1'b0;
    disagree = draw(100) < 2;
    bad_block = draw(100) < 3;
    if (draw(200) == 0) switch_seen = !switch_seen;

    if (hunting) begin
      if (cycle == next_event) begin
        // Lock, and take the lock block a few cycles later
        lock_change = 1'b1;
        locked = 1'b1;
        hunting = 0;
        frame_count = draw(65536);
        block_code = draw(2);
        bit_offset = draw(512);
        next_start = cycle + 2 + draw(7);
        event_kind = EventLock;
        next_event = -1;
      end
    end else if (cycle == next_event && event_kind == EventLoss) begin
      // Lose lock at the expected start of the fourth bad frame, then hunt
      lock_change = 1'b1;
      locked = 1'b0;
      switch_seen = 1'b0;
      hunting = 1;
      losses++;
      blocks_locked = 0;
      next_event = cycle + (short_periods ? 20 + draw(100) : 200 + draw(800));
      next_start = -1;
    end else if (cycle == next_event && event_kind == EventSlip) begin
      slip = 1'b1;
      slips++;
    end else if (cycle == next_start && event_kind != EventLoss) begin
      info.valid = 1'b1;
      info.marked = event_kind == EventLock || event_kind == EventSlip;
      if (event_kind == EventSlip) bit_offset = (bit_offset + 1 + draw(511)) % 512;
      if (event_kind != EventLock) frame_count = draw(20) == 0 ? draw(65536) : frame_count + 1;
      if (draw(10) == 0) block_code = !block_code;
      info.frame_count = 16'(frame_count);
      info.code = plm_code_e'(block_code);
      info.bit_offset = 9'(bit_offset);
      blocks_locked++;
      plan_block(cycle);
    end
  endtask

  task automatic run_cycle();
    @(negedge clk);
    check_outputs();
    drive_cycle();
    take_inputs();
    cycle++;
  endtask

  // Reset the unit and the framer model together
  task automatic reset_unit(input int length);
    rst_n = 1'b0;
    info = '0;
    locked = 1'b0;
    switch_seen = 1'b0;
    lock_change = 1'b0;
    slip = 1'b0;
    disagree = 1'b0;
    bad_block = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    clear_reference();
    hunting = 1;
    blocks_locked = 0;
    next_start = -1;
    next_event = cycle + 10 + draw(60);
    event_kind = EventNone;
    resets++;
  endtask

  initial begin
    int full_cycles;
    int short_cycles;
    if (!$value$plusargs("seed=%d", random_state)) random_state = 1;
    if (!$value$plusargs("full_cycles=%d", full_cycles)) full_cycles = 6000;
    if (!$value$plusargs("short_cycles=%d", short_cycles)) short_cycles = 16000;
    errors = 0;
    checks = 0;
    cycle = 0;
    blocks_checked = 0;
    slips = 0;
    losses = 0;
    flushes = 0;
    resets = 0;
    short_periods = 0;
    $display("netlist: plm_rx_ctrl, seed %0d", random_state);
    reset_unit(8);

    // Block periods of a real line with a reset among them, then short ones to wrap the stamp
    while (cycle < full_cycles / 2) run_cycle();
    @(negedge clk);
    reset_unit(3);
    $display("netlist: reset at cycle %0d, %0d blocks, %0d errors", cycle, blocks_checked,
             errors);
    while (cycle < full_cycles) run_cycle();
    $display("netlist: %0d cycles with full block periods, %0d blocks, %0d errors", cycle,
             blocks_checked, errors);
    short_periods = 1;
    while (cycle < full_cycles + short_cycles) run_cycle();
    $display("netlist: %0d blocks, %0d slips, %0d losses of lock, %0d flushes, %0d resets",
             blocks_checked, slips, losses, flushes, resets);
    $display("netlist: compared %0d cycles, %0d mismatches", checks, errors);
    if (slips == 0 || losses == 0)
      $display("netlist: the run needs a slip and a loss of lock, take more cycles or another seed");
    if (errors == 0 && blocks_checked > 0 && slips > 0 && losses > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
