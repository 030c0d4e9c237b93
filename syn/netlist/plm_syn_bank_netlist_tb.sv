// Syndrome store bank netlist testbench

`timescale 1ns / 1ps

module plm_syn_bank_netlist_tb;

  localparam int Slots = 8;
  localparam int Rows = 15;
  localparam int Keys = Slots * 16;
  localparam int Ports = 4;
  localparam int StorePorts = 3;
  localparam int OpBits = 48;
  localparam int SynBits = 40;
  localparam int Depth = 16;
  localparam int RoomMark = 9;
  localparam int Inflight = 3;
  localparam int Levels = 6;
  localparam int IssueGap = 3;
  localparam int ArrivalGap = 15;
  localparam int WritebackGap = 3;
  localparam int DecodeCycles = 17;
  localparam int QuietCycles = 4;
  localparam int WaitLimit = 400;
  localparam int MaxWritebacks = 32;
  localparam int Never = -1000000;

  logic                      clk;
  logic                      rst_n;
  logic                      clear;
  logic [               2:0] clear_slot;
  logic                      issue;
  logic [               6:0] issue_key;
  logic [       SynBits-1:0] issue_data;
  logic                      issue_merged;
  logic [        OpBits-1:0] writeback;
  logic                      writeback_plain;
  logic [        OpBits-1:0] arrive;
  logic [  Ports*OpBits-1:0] upd;
  logic                      room;
  logic [        Levels-1:0] level;
  logic [         Slots-1:0] pair_code;
  logic                      summary_draining;
  logic [          Rows-1:0] summary_nonzero;
  logic [         Slots-1:0] slot_idle;
  logic                      idle;

  plm_syn_bank dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .clear_slot_i      (clear_slot),
      .issue_i           (issue),
      .issue_key_i       (issue_key),
      .issue_data_o      (issue_data),
      .issue_merged_o    (issue_merged),
      .writeback_i       (writeback),
      .writeback_plain_i (writeback_plain),
      .arrive_i          (arrive),
      .upd_i             (upd),
      .upd_room_o        (room),
      .upd_level_o       (level),
      .pair_code_i       (pair_code),
      .summary_draining_i(summary_draining),
      .summary_nonzero_o (summary_nonzero),
      .slot_idle_o       (slot_idle),
      .idle_o            (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Key states between a read and the settling of its write-back
  localparam int KeyFree = 0;
  localparam int KeyRead = 1;
  localparam int KeyAdding = 2;
  localparam int KeyPlain = 3;

  // Reference of the stored syndromes, one T4 flag a slot
  logic [SynBits-1:0] reference[Keys];
  logic code_t4[Slots];
  int last_contribution[Keys];
  int slot_touched[Slots];
  int key_state[Keys];
  int key_written_back[Keys];

  // Write-backs waiting for their decode
  int wb_valid[MaxWritebacks];
  int wb_key[MaxWritebacks];
  int wb_due[MaxWritebacks];
  logic wb_plain[MaxWritebacks];
  logic [SynBits-1:0] wb_value[MaxWritebacks];
  logic [SynBits-1:0] wb_delta[MaxWritebacks];

  // Read of the ending cycle, checked in the next
  int read_pending;
  int read_key;
  int read_cycle;
  int read_must_merge;
  int read_must_not_merge;
  int read_decode;
  logic [SynBits-1:0] read_expected;

  // Inputs of the cycle being driven
  int writes;
  int read_now;
  int arrival_key_now;
  int writeback_now;

  // Bounds of the update FIFO fill after each edge, equal while the head is known to move or hold
  int fill_low;
  int fill_high;
  int head_mode;
  localparam int HeadFree = 0;
  localparam int HeadHeld = 1;
  localparam int HeadUnknown = 2;

  // Traffic state
  int cycle;
  int random_state;
  int errors;
  int checks;
  int last_issue;
  int last_arrival;
  int last_writeback;
  int room_seen;
  logic [Slots-1:0] quiet_mask;
  int summary_phase;
  int next_clear;
  int clear_happened;
  int departing;
  int draining;
  logic [Rows-1:0] expected_rows;

  // Traffic mix
  int windows;
  int read_percent;
  int arrival_percent;
  int update_percent;
  int writeback_percent;
  logic [Slots-1:0] active_slots;
  int hot_row;

  // Statistics
  int reads_checked;
  int merged_reads;
  int updates_sent;
  int arrivals_sent;
  int plain_writebacks;
  int added_writebacks;
  int clears;
  int summaries;
  int peak_fill;
  int room_low_cycles;
  int full_prefills;

  // Store marks of the level flags, level 3 is the room mark
  function automatic int level_mark(input int index);
    case (index)
      0: return 0;
      1: return 2;
      2: return 4;
      3: return Depth - RoomMark;
      4: return 10;
      default: return 13;
    endcase
  endfunction

  function automatic int draw(input int range);
    return $unsigned($random(random_state)) % range;
  endfunction

  function automatic logic [SynBits-1:0] random_syn();
    logic [SynBits-1:0] value;
    value = {$random(random_state), 8'($random(random_state))};
    if (value == '0) value[0] = 1'b1;
    return value;
  endfunction

  function automatic int key_of(input int slot, input int row);
    return slot * 16 + row;
  endfunction

  function automatic int slot_of(input int key);
    return key / 16;
  endfunction

  // Zero test under the slot's code, T3 leaves S7 out
  function automatic logic nonzero(input int key);
    if (code_t4[slot_of(key)]) return reference[key] != '0;
    return reference[key][29:0] != '0;
  endfunction

  function automatic logic [Rows-1:0] nonzero_rows(input int slot);
    logic [Rows-1:0] rows;
    for (int row = 0; row < Rows; row++) rows[row] = nonzero(key_of(slot, row));
    return rows;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("MISMATCH cycle %0d %s", cycle, what);
  endtask

  task automatic clear_inputs();
    clear = 1'b0;
    clear_slot = '0;
    issue = 1'b0;
    issue_key = '0;
    writeback = '0;
    writeback_plain = 1'b0;
    arrive = '0;
    upd = '0;
    summary_draining = 1'b0;
    writes = 0;
    read_now = 0;
    arrival_key_now = -1;
    writeback_now = 0;
  endtask

  // Present the inputs of one cycle to the reference
  task automatic send_update(input int key, input logic [SynBits-1:0] value);
    upd[(Ports-1-writes)*OpBits+:OpBits] = {1'b1, 7'(key), value};
    writes++;
    reference[key] ^= value;
    last_contribution[key] = cycle;
    slot_touched[slot_of(key)] = cycle;
    updates_sent++;
  endtask

  task automatic send_arrival(input int key, input logic [SynBits-1:0] value);
    arrive = {1'b1, 7'(key), value};
    arrival_key_now = key;
    reference[key] ^= value;
    last_contribution[key] = cycle;
    slot_touched[slot_of(key)] = cycle;
    last_arrival = cycle;
    arrivals_sent++;
  endtask

  task automatic send_read(input int key, input int decode);
    issue = 1'b1;
    issue_key = 7'(key);
    read_now = 1;
    read_key = key;
    read_decode = decode;
    key_state[key] = KeyRead;
    last_issue = cycle;
  endtask

  task automatic send_writeback(input int index);
    int key;
    key = wb_key[index];
    writeback = {1'b1, 7'(key), wb_value[index]};
    writeback_plain = wb_plain[index];
    writeback_now = 1;
    reference[key] ^= wb_delta[index];
    slot_touched[slot_of(key)] = cycle;
    key_written_back[key] = cycle;
    last_writeback = cycle;
    wb_valid[index] = 0;
    if (wb_plain[index]) plain_writebacks++;
    else added_writebacks++;
  endtask

  task automatic send_clear(input int slot);
    clear = 1'b1;
    clear_slot = 3'(slot);
    for (int row = 0; row < 16; row++) reference[key_of(slot, row)] = '0;
    code_t4[slot] = draw(2);
    pair_code[Slots-1-slot] = code_t4[slot];
    departing = (slot + 2) % Slots;
    draining = (slot + 1) % Slots;
    clear_happened = 1;
    clears++;
  endtask

  function automatic logic room_allows();
    return cycle - room_seen < Inflight;
  endfunction

  // A slot has settled when its flag is high and nothing reached it for a few cycles
  function automatic logic slot_settled(input int slot);
    return slot_idle[slot] === 1'b1 && cycle - slot_touched[slot] >= QuietCycles;
  endfunction

  function automatic logic slot_drained(input int slot);
    for (int row = 0; row < Rows; row++) begin
      if (key_state[key_of(slot, row)] != KeyFree) return 1'b0;
    end
    return slot_settled(slot);
  endfunction

  // Take the edge, then check the outputs of the new cycle
  task automatic step();
    int start;
    int hold_possible;
    if (read_now) begin
      read_pending = 1;
      read_cycle = cycle;
      read_expected = reference[read_key];
      read_must_merge = last_contribution[read_key] >= cycle - 1;
      read_must_not_merge = idle === 1'b1 && last_contribution[read_key] != cycle;
    end

    // Follow the update FIFO fill
    hold_possible = read_now || cycle - last_arrival < QuietCycles ||
        cycle - last_writeback < QuietCycles;
    start = fill_low;
    if (head_mode != HeadHeld && start > 0) fill_low = start - 1;
    fill_low += writes;
    start = fill_high;
    if (start > 0 && (head_mode == HeadFree || (head_mode == HeadUnknown && !hold_possible))) begin
      fill_high = start - 1;
    end
    fill_high += writes;
    if (fill_low > Depth) begin
      fail($sformatf("update FIFO holds at least %0d entries, past its depth", fill_low));
      fill_low = Depth;
    end
    if (fill_high > Depth) fill_high = Depth;
    if (fill_low > peak_fill) peak_fill = fill_low;

    @(posedge clk);
    #1;
    clear_inputs();
    @(negedge clk);
    cycle++;
    check_outputs();
  endtask

  task automatic check_outputs();
    checks++;
    if (^{room, level, slot_idle, idle, summary_nonzero} === 1'bx) begin
      fail($sformatf("unknown control output: room %b level %b slot_idle %b idle %b rows %b", room,
                     level, slot_idle, idle, summary_nonzero));
    end
    if (room === 1'b1) room_seen = cycle;
    else room_low_cycles++;

    // Room flag and level marks
    if (room !== level[3]) fail($sformatf("room %b but level %b", room, level));
    for (int index = 0; index < Levels; index++) begin
      if (index + 1 < Levels && level[index] === 1'b1 && level[index+1] !== 1'b1) begin
        fail($sformatf("levels %b not monotone", level));
      end
      if (fill_high <= level_mark(index) && level[index] !== 1'b1) begin
        fail($sformatf("level %0d low with at most %0d entries (%b)", index, fill_high, level));
      end
      if (fill_low > level_mark(index) && level[index] !== 1'b0) begin
        fail($sformatf("level %0d high with at least %0d entries (%b)", index, fill_low, level));
      end
    end

    // Read of the cycle before
    if (read_pending) check_read();

    // Summary rows, the departing slot first and the draining slot a cycle after the pulse
    if (summary_phase == 2) begin
      expected_rows = nonzero_rows(departing);
      if (summary_nonzero !== expected_rows) begin
        fail($sformatf("departing slot %0d rows %b, expected %b", departing, summary_nonzero,
                       expected_rows));
      end
    end else if (summary_phase == 3) begin
      expected_rows = nonzero_rows(draining);
      if (summary_nonzero !== expected_rows) begin
        fail($sformatf("draining slot %0d rows %b, expected %b", draining, summary_nonzero,
                       expected_rows));
      end
      summaries++;
      summary_phase = 0;
    end

    // Release keys whose write-back has settled
    for (int key = 0; key < Keys; key++) begin
      if ((key_state[key] == KeyAdding || key_state[key] == KeyPlain) &&
          key_written_back[key] != Never && slot_settled(slot_of(key))) begin
        key_state[key] = KeyFree;
        key_written_back[key] = Never;
      end
    end
  endtask

  // Check a read and hand it to the decode model
  task automatic check_read();
    int index;
    logic [SynBits-1:0] delta;
    read_pending = 0;
    reads_checked++;
    if (issue_data !== read_expected) begin
      fail($sformatf("read of slot %0d row %0d from cycle %0d: expected %h, seen %h",
                     slot_of(read_key), read_key % 16, read_cycle, read_expected, issue_data));
    end
    if (issue_merged === 1'b1) merged_reads++;
    if (read_must_merge && issue_merged !== 1'b1) begin
      fail($sformatf("read of slot %0d row %0d not merged after a contribution in cycle %0d",
                     slot_of(read_key), read_key % 16, last_contribution[read_key]));
    end else if (!read_must_merge && read_must_not_merge && issue_merged !== 1'b0) begin
      fail($sformatf("read of slot %0d row %0d merged (%b) in an idle bank", slot_of(read_key),
                     read_key % 16, issue_merged));
    end
    if (issue_merged === 1'bx) fail("unknown merged flag");

    // Correct the entry as a decoder would, plain only when nothing was taken in
    if (!read_decode || draw(100) >= writeback_percent) begin
      key_state[read_key] = KeyFree;
      return;
    end
    index = -1;
    for (int slot = 0; slot < MaxWritebacks; slot++) begin
      if (!wb_valid[slot] && index < 0) index = slot;
    end
    if (index < 0) begin
      key_state[read_key] = KeyFree;
      return;
    end
    delta = random_syn();
    if (draw(2)) delta[29:0] = issue_data[29:0];
    wb_valid[index] = 1;
    wb_key[index] = read_key;
    wb_due[index] = read_cycle + DecodeCycles + draw(8);
    wb_plain[index] = issue_merged !== 1'b1;
    wb_delta[index] = delta;
    wb_value[index] = wb_plain[index] ? issue_data ^ delta : delta;
    key_written_back[read_key] = Never;
    key_state[read_key] = wb_plain[index] ? KeyPlain : KeyAdding;
  endtask

  // Present the oldest write-back that is due
  task automatic drive_writeback();
    int chosen;
    chosen = -1;
    if (cycle - last_writeback < WritebackGap) return;
    for (int index = 0; index < MaxWritebacks; index++) begin
      if (wb_valid[index] && wb_due[index] <= cycle &&
          (chosen < 0 || wb_due[index] < wb_due[chosen])) begin
        chosen = index;
      end
    end
    if (chosen >= 0) send_writeback(chosen);
  endtask

  function automatic int writebacks_waiting();
    int count;
    count = 0;
    for (int index = 0; index < MaxWritebacks; index++) count += wb_valid[index];
    return count;
  endfunction

  // A key can take a contribution unless a plain write-back of it waits or it is being read
  function automatic logic key_open(input int key);
    return !quiet_mask[slot_of(key)] && key_state[key] != KeyPlain &&
        !(read_now && key == read_key);
  endfunction

  // Drive one cycle of random traffic
  task automatic traffic_cycle(input int clear_wanted, input int clear_target);
    int key;
    int count;
    int slot;

    // Clear a settled slot
    if (clear_wanted && slot_drained(clear_target)) send_clear(clear_target);

    drive_writeback();

    // Issue read, at most one in three cycles
    if (cycle - last_issue >= IssueGap && draw(100) < read_percent) begin
      for (int attempt = 0; attempt < 8 && !read_now; attempt++) begin
        key = key_of(draw(Slots), draw(Rows));
        if (!quiet_mask[slot_of(key)] && key_state[key] == KeyFree &&
            !(clear && slot_of(key) == clear_target)) begin
          send_read(key, 1);
        end
      end
    end

    // Arrival, sometimes into the entry being read
    if (cycle - last_arrival >= ArrivalGap && draw(100) < arrival_percent) begin
      if (read_now && draw(4) == 0) key = read_key;
      else key = key_of(draw(Slots), draw(Rows));
      if (!quiet_mask[slot_of(key)] && key_state[key] != KeyPlain &&
          !(clear && slot_of(key) == clear_target)) begin
        send_arrival(key, random_syn());
      end
    end

    // Crossing updates on the lowest ports while the room rule allows
    if (room_allows() && active_slots != '0 && draw(100) < update_percent) begin
      count = 1 + draw(StorePorts);
      for (int index = 0; index < count; index++) begin
        do slot = draw(Slots); while (!active_slots[slot]);
        key = key_of(slot, draw(4) == 0 ? hot_row : draw(Rows));
        if (key_open(key) && !(clear && slot == clear_target)) send_update(key, random_syn());
      end
    end

    // Summary pulse of the store capture
    if (summary_phase == 1 && slot_drained(departing) && slot_drained(draining)) begin
      summary_phase = 2;
    end else if (summary_phase == 2) begin
      summary_draining = 1'b1;
      summary_phase = 3;
    end
    step();
  endtask

  // Run random traffic for a number of cycles, with a boundary in the middle
  task automatic traffic_window(input int cycles, input int boundary);
    int target;
    int cleared;
    int finished;
    next_clear = (next_clear + 1) % Slots;
    target = next_clear;
    cleared = 0;
    active_slots = '0;
    while (active_slots == '0) begin
      active_slots = Slots'($random(random_state)) & Slots'($random(random_state));
    end
    hot_row = draw(Rows);
    finished = 0;
    for (int index = 0; !finished; index++) begin
      int wanted;
      wanted = boundary && !cleared && index >= cycles / 3;
      if (wanted) quiet_mask = Slots'(1) << target;
      traffic_cycle(wanted, target);
      if (clear_happened) begin
        cleared = 1;
        quiet_mask = (Slots'(1) << departing) | (Slots'(1) << draining);
        summary_phase = 1;
        clear_happened = 0;
      end
      if (summary_phase == 0 && cleared) quiet_mask = '0;
      finished = index + 1 >= cycles && (!boundary || (cleared && summary_phase == 0));
      if (!finished && index > cycles + WaitLimit) begin
        fail($sformatf("boundary of slot %0d not completed, summary phase %0d", target,
                       summary_phase));
        summary_phase = 0;
        quiet_mask = '0;
        return;
      end
    end
    quiet_mask = '0;
  endtask

  // Let every write-back and update settle
  task automatic drain(input string what);
    int waited;
    waited = 0;
    while ((writebacks_waiting() != 0 || idle !== 1'b1 || slot_idle !== '1 ||
            cycle - last_writeback < QuietCycles) && waited < WaitLimit) begin
      drive_writeback();
      step();
      waited++;
    end
    if (idle !== 1'b1 || slot_idle !== '1 || writebacks_waiting() != 0) begin
      fail($sformatf("bank not idle %0d cycles after %0s (idle %b, slots %b)", waited, what, idle,
                     slot_idle));
    end
    repeat (QuietCycles) step();
    for (int key = 0; key < Keys; key++) begin
      key_state[key] = KeyFree;
      key_written_back[key] = Never;
    end
  endtask

  // Read one entry with nothing else going on and write back a plain or added correction
  task automatic directed_read(input int key, input int decode);
    send_read(key, decode);
    step();
  endtask

  // Update an entry of an idle bank, read it some cycles later and write it back
  task automatic directed_update(input string name, input int key, input int delay,
                                 input int twice);
    drain(name);
    $display("netlist: directed %0s, slot %0d row %0d, read %0d cycles after the update", name,
             slot_of(key), key % 16, delay);
    send_update(key, random_syn());
    step();
    if (twice) begin
      send_update(key, random_syn());
      step();
    end
    for (int index = 1; index < delay; index++) step();
    writeback_percent = 100;
    directed_read(key, 1);
    if (delay >= 2 && !twice && issue_merged !== 1'b0) begin
      fail($sformatf("directed %0s: read merged after the update was applied", name));
    end
    drain(name);
    directed_read(key, 0);
    step();
  endtask

  // Read an entry in the cycle of its arrival, and again in the next cycle
  task automatic directed_arrival(input int key);
    drain("arrival");
    $display("netlist: directed arrival, slot %0d row %0d read with and after its arrival",
             slot_of(key), key % 16);
    send_arrival(key, random_syn());
    directed_read(key, 0);
    drain("arrival");
    send_arrival(key, random_syn());
    directed_read(key_of(slot_of(key), (key % 16 + 1) % Rows), 0);
    directed_read(key, 1);
    drain("arrival");
    directed_read(key, 0);
    step();
  endtask

  // Hold the FIFO head with reads of its slot, prefill, then write three a cycle as room allows
  task automatic directed_room(input int slot, input int prefill);
    int written;
    int row;
    int peak;
    drain("room mark");
    head_mode = HeadHeld;
    written = 0;
    peak = 0;
    for (int index = 0; index < 24; index++) begin
      int allowed;
      row = draw(Rows);
      send_read(key_of(slot, row), 0);
      allowed = index < 6 ? written < prefill : room_allows();
      for (int port = 0; port < StorePorts && allowed; port++) begin
        int target;
        target = key_of(slot, (row + 1 + draw(Rows - 1)) % Rows);
        if (index < 6 && written >= prefill) break;
        send_update(target, random_syn());
        written++;
      end
      step();
      if (fill_low > peak) peak = fill_low;
    end
    $display("netlist: room mark, prefill %0d, %0d writes behind a held head, peak %0d of %0d",
             prefill, written, peak, Depth);
    if (peak == Depth) full_prefills++;

    // Release the head, so that one entry leaves a cycle
    head_mode = HeadFree;
    for (int index = 0; index < Depth + 4; index++) step();
    head_mode = HeadUnknown;
  endtask

  // Write three a cycle as room allows with the head free
  task automatic directed_dense(input int slot, input int keys, input int cycles);
    int first;
    drain("dense keys");
    $display("netlist: dense writes to %0d keys of slot %0d for %0d cycles", keys, slot, cycles);
    head_mode = HeadFree;
    for (int index = 0; index < cycles; index++) begin
      if (room_allows()) begin
        first = draw(keys);
        for (int port = 0; port < StorePorts && port < keys; port++) begin
          send_update(key_of(slot, (first + port) % keys), random_syn());
        end
      end
      step();
    end
    for (int index = 0; index < Depth + 4; index++) step();
    head_mode = HeadUnknown;
  endtask

  // Read every entry of an idle bank
  task automatic read_all(input string what);
    drain(what);
    $display("netlist: reading all %0d entries %0s", Slots * Rows, what);
    for (int slot = 0; slot < Slots; slot++) begin
      for (int row = 0; row < Rows; row++) directed_read(key_of(slot, row), 0);
    end
    step();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", random_state)) random_state = 1;
    if (!$value$plusargs("windows=%d", windows)) windows = 16;
    $display("netlist: plm_syn_bank main test, seed %0d, %0d traffic windows", random_state,
             windows);
    errors = 0;
    checks = 0;
    cycle = 0;
    reads_checked = 0;
    merged_reads = 0;
    updates_sent = 0;
    arrivals_sent = 0;
    plain_writebacks = 0;
    added_writebacks = 0;
    clears = 0;
    summaries = 0;
    peak_fill = 0;
    room_low_cycles = 0;
    full_prefills = 0;
    read_pending = 0;
    last_issue = Never;
    last_arrival = Never;
    last_writeback = Never;
    room_seen = Never;
    quiet_mask = '0;
    summary_phase = 0;
    departing = -1;
    draining = -1;
    next_clear = 0;
    clear_happened = 0;
    fill_low = 0;
    fill_high = 0;
    head_mode = HeadUnknown;
    read_percent = 50;
    arrival_percent = 50;
    update_percent = 50;
    writeback_percent = 70;
    active_slots = '1;
    hot_row = 0;
    for (int key = 0; key < Keys; key++) begin
      reference[key] = '0;
      last_contribution[key] = Never;
      key_state[key] = KeyFree;
      key_written_back[key] = Never;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      code_t4[slot] = draw(2);
      pair_code[Slots-1-slot] = code_t4[slot];
      slot_touched[slot] = Never;
    end
    for (int index = 0; index < MaxWritebacks; index++) wb_valid[index] = 0;

    // Reset from X, every entry then reads as zero
    clear_inputs();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_outputs();
    read_all("after reset");

    // Directed cases of the store test, on one bank
    directed_update("queued update", key_of(3, 2), 1, 0);
    directed_update("update just applied", key_of(6, 4), 2, 0);
    directed_update("settled entry", key_of(5, 10), 8, 0);
    directed_update("two queued updates", key_of(1, 7), 1, 1);
    directed_arrival(key_of(4, 3));
    for (int prefill = 0; prefill <= RoomMark; prefill++) begin
      directed_room(2 + 2 * (prefill % 3), prefill);
    end
    if (full_prefills == 0) fail("no prefill level filled the update FIFO");
    directed_dense(7, 1, 40);
    directed_dense(0, 6, 40);
    read_all("after the directed cases");

    // Random traffic with a slot clear and a summary every other window
    for (int window = 0; window < windows; window++) begin
      read_percent = 20 + draw(70);
      arrival_percent = 30 + draw(70);
      update_percent = window % 4 == 3 ? 100 : 10 + draw(80);
      writeback_percent = 40 + draw(61);
      traffic_window(300, window % 2 == 1);
      $display({"netlist: window %0d, cycle %0d, %0d reads, %0d updates, %0d arrivals, ",
                "%0d plain and %0d added write-backs, %0d summaries, %0d errors"}, window, cycle,
               reads_checked, updates_sent, arrivals_sent, plain_writebacks, added_writebacks,
               summaries, errors);
    end
    read_all("at the end");

    $display({"netlist: %0d reads (%0d merged), %0d updates, %0d arrivals, ",
              "%0d plain and %0d added write-backs"}, reads_checked, merged_reads, updates_sent,
             arrivals_sent, plain_writebacks, added_writebacks);
    $display("netlist: %0d clears, %0d summaries, peak fill %0d, %0d cycles without room",
             clears, summaries, peak_fill, room_low_cycles);
    $display("netlist: compared %0d cycles, %0d mismatches", checks, errors);
    if (errors == 0 && reads_checked > 0 && summaries > 0 && plain_writebacks > 0 &&
        added_writebacks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
