// Window memory testbench

`include "plm_assert.svh"

module tb_plm_window_mem;

  import plm_pkg::*;
  import plm_wm_pkg::*;
  import plm_rx_decode_pkg::*;

  localparam int unsigned READ_LANES = 4;
  localparam int unsigned BANKS = PLM_FLIP_BANKS;
  localparam int unsigned K = PLM_ROUTE_K;
  localparam int unsigned SLOTS = PLM_BLOCK_SLOTS;
  localparam int unsigned HALFROWS = PLM_WM_HALFROWS;
  localparam int unsigned HALF_BITS = PLM_WM_HALF_BITS;
  localparam int unsigned BYTES = PLM_WM_BYTES;
  localparam int unsigned SLOT_WORDS = PLM_WM_SLOT_WORDS;
  localparam int unsigned BLOCK_CYCLES = PLM_WORDS;
  localparam int unsigned WINDOW_BLOCKS = 6;
  localparam int unsigned DELIVERY_LAG = 4;
  localparam int unsigned DELIVERY_AGE = 7;
  localparam int unsigned OLDEST_CUTOFF = 400;
  localparam int unsigned SETTLE_LIMIT = 5000;
  localparam int unsigned COUNT_FLUSH = 12;
  localparam int unsigned HISTORY = 8;
  localparam int unsigned RECENT = 8;

  typedef logic [HALF_BITS-1:0] half_t;

  typedef struct {
    bit          check;
    bit          delivery;
    half_t       expected;
    int unsigned slot;
    int unsigned halfrow;
    longint      cycle;
  } pending_read_t;

  typedef struct {
    int unsigned slot;
    int unsigned halfrow;
  } place_t;

  typedef enum int unsigned {
    MODE_SCATTER,
    MODE_HALFROW,
    MODE_ROW,
    MODE_COLUMN,
    MODE_DENSE,
    MODE_COUNT
  } flip_mode_e;

  logic clk;
  logic rst_n;

  logic [PLM_WM_SLOT_W-1:0] arrive_slot;
  plm_rx_row_t arrive_row[PLM_RX_ROW_LANES];
  logic [READ_LANES-1:0] read_valid;
  logic [READ_LANES-1:0][PLM_WM_SLOT_W-1:0] read_slot;
  logic [READ_LANES-1:0][PLM_WM_HALFROW_W-1:0] read_halfrow;
  logic [READ_LANES-1:0] read_valid_out;
  logic [READ_LANES-1:0][HALF_BITS-1:0] read_data_out;
  plm_flip_entry_t flip[BANKS][K];
  logic [BANKS-1:0] flip_room;
  logic [SLOTS-1:0] settled;
  logic [PLM_WM_TOTAL_W-1:0] corr_ones;
  logic [PLM_WM_TOTAL_W-1:0] corr_zeros;

  plm_window_mem #(
      .READ_LANES(READ_LANES)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .arrive_slot_i (arrive_slot),
      .arrive_row_i  (arrive_row),
      .read_valid_i  (read_valid),
      .read_slot_i   (read_slot),
      .read_halfrow_i(read_halfrow),
      .read_valid_o  (read_valid_out),
      .read_data_o   (read_data_out),
      .flip_i        (flip),
      .flip_room_o   (flip_room),
      .settled_o     (settled),
      .corr_ones_o   (corr_ones),
      .corr_zeros_o  (corr_zeros)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Scoreboard
  half_t expected[SLOTS][HALFROWS];
  bit known[SLOTS][HALFROWS];
  pending_read_t reads[READ_LANES][$];
  place_t deferred[$];
  place_t probes[$];
  place_t recent[SLOTS][$];
  logic [SLOTS-1:0] settled_seen;
  logic [SLOTS-1:0] flipped_last;
  longint cycle;
  int unsigned errors;
  longint unsigned entries_presented;
  longint unsigned flip_bits;
  longint unsigned ref_ones;
  longint unsigned ref_zeros;
  longint unsigned dut_ones;
  longint unsigned dut_zeros;
  longint unsigned rmw_starts;
  longint unsigned entries_taken;
  longint unsigned room_low;
  longint unsigned held;
  longint unsigned reads_checked;
  longint unsigned reads_unsettled;
  longint unsigned reads_unknown;
  longint unsigned deliveries;
  longint unsigned deliveries_deferred;
  longint unsigned deliveries_checked;
  longint unsigned probes_checked;
  longint unsigned rows_arrived;
  longint unsigned window_cycles;
  longint unsigned window_entries;
  longint unsigned window_starts;

  function automatic int unsigned bank_of(int unsigned slot, int unsigned halfrow);
    return (halfrow + 16 * (slot % 2)) % 32;
  endfunction

  function automatic int unsigned halfrow_in_bank(int unsigned slot, int unsigned bank);
    return 32 * $urandom_range(SLOT_WORDS - 1) + (bank + 32 - 16 * (slot % 2)) % 32;
  endfunction

  function automatic logic [7:0] random_mask(bit single);
    logic [7:0] value;
    if (single) return 8'(1 << $urandom_range(7));
    do value = 8'($urandom); while (value == '0);
    return value;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Stimulus state
  int unsigned history_slot[HISTORY];
  int unsigned history_first[HISTORY];
  int unsigned history_count[HISTORY];
  int unsigned delivery_lanes[$];
  int unsigned redelivery_lanes[$];
  int unsigned probe_lanes[$];
  longint room_seen[BANKS];
  int unsigned used[BANKS];
  flip_mode_e mode;
  int unsigned burst_left;
  int unsigned gap_left;
  int unsigned burst_slot;
  int unsigned burst_halfrow;
  int unsigned burst_byte;
  int unsigned burst_bank[2];
  int unsigned gap_max;
  int unsigned scatter_percent;
  bit late_flips;
  bit flips_on;
  bit arrivals_on;
  bit random_reads;
  bit flood;
  bit measuring;

  // Bank activity for the statistics
  logic [BANKS-1:0] bank_start;
  logic [BANKS-1:0][PLM_WM_FOLD_W-1:0] bank_pop;

  for (genvar bank = 0; bank < BANKS; bank++) begin : gen_activity
    assign bank_start[bank] = u_dut.gen_bank[bank].u_bank.start;
    assign bank_pop[bank]   = u_dut.gen_bank[bank].u_bank.pop;
  end

  // Check returns, then take this cycle's requests, flips and arrivals
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < READ_LANES; lane++) begin
        if (read_valid_out[lane]) begin
          if (reads[lane].size() == 0) begin
            fail($sformatf("lane %0d returned data without a request", lane));
          end else begin
            pending_read_t request;
            request = reads[lane].pop_front();
            if (cycle - request.cycle != PLM_WM_READ_LATENCY)
              fail($sformatf("lane %0d latency %0d", lane, cycle - request.cycle));
            if (request.check) begin
              reads_checked++;
              if (request.delivery) deliveries_checked++;
              if (read_data_out[lane] !== request.expected)
                fail($sformatf(
                     "lane %0d slot %0d half-row %0d: got %h expected %h",
                     lane,
                     request.slot,
                     request.halfrow,
                     read_data_out[lane],
                     request.expected
                     ));
            end
          end
        end
      end

      // A slot that took flips last cycle must not be settled now
      if ((settled & flipped_last) != '0)
        fail($sformatf("settled %b while flips were taken for %b", settled, flipped_last));

      // Probe the latest flips of a slot as soon as it settles
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (settled[slot] && !settled_seen[slot]) begin
          foreach (recent[slot][index]) probes.push_back(recent[slot][index]);
          recent[slot].delete();
        end
      end
      settled_seen = settled;

      for (int lane = 0; lane < READ_LANES; lane++) begin
        if (read_valid[lane]) begin
          pending_read_t request;
          request.slot = read_slot[lane];
          request.halfrow = read_halfrow[lane];
          request.cycle = cycle;
          request.delivery = 1'b0;
          request.expected = expected[request.slot][request.halfrow];
          request.check = settled[request.slot] && known[request.slot][request.halfrow];
          if (!known[request.slot][request.halfrow]) reads_unknown++;
          else if (!settled[request.slot]) reads_unsettled++;
          reads[lane].push_back(request);
        end
      end
      foreach (delivery_lanes[index]) begin
        pending_read_t request;
        request = reads[delivery_lanes[index]].pop_back();
        request.delivery = 1'b1;
        reads[delivery_lanes[index]].push_back(request);
        deliveries++;
        if (!request.check) begin
          place_t place;
          place.slot = request.slot;
          place.halfrow = request.halfrow;
          deferred.push_back(place);
          deliveries_deferred++;
        end
      end
      foreach (redelivery_lanes[index]) begin
        pending_read_t request;
        request = reads[redelivery_lanes[index]].pop_back();
        request.delivery = 1'b1;
        reads[redelivery_lanes[index]].push_back(request);
      end
      foreach (probe_lanes[index]) begin
        if (reads[probe_lanes[index]][$].check) probes_checked++;
      end

      flipped_last = '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (!flip_room[bank]) room_low++;
        for (int port = 0; port < K; port++) begin
          if (flip[bank][port].valid) begin
            int unsigned slot;
            int unsigned halfrow;
            int unsigned first;
            logic [7:0] old_byte;
            logic [7:0] mask;
            place_t place;
            slot = flip[bank][port].block;
            halfrow = flip[bank][port].halfrow;
            first = 8 * flip[bank][port].byte_index;
            mask = flip[bank][port].mask;
            old_byte = expected[slot][halfrow][first+:8];
            ref_ones += $countones(mask & old_byte);
            ref_zeros += $countones(mask & ~old_byte);
            expected[slot][halfrow][first+:8] = old_byte ^ mask;
            flip_bits += $countones(mask);
            entries_presented++;
            flipped_last[slot] = 1'b1;
            place.slot = slot;
            place.halfrow = halfrow;
            recent[slot].push_back(place);
            if (recent[slot].size() > RECENT) void'(recent[slot].pop_front());
          end
        end
      end

      for (int lane = 0; lane < PLM_RX_ROW_LANES; lane++) begin
        if (arrive_row[lane].valid) begin
          for (int half = 0; half < 2; half++) begin
            expected[arrive_slot][2*arrive_row[lane].row+half] =
                arrive_row[lane].bits[half*HALF_BITS+:HALF_BITS];
            known[arrive_slot][2*arrive_row[lane].row+half] = 1'b1;
          end
          rows_arrived++;
        end
      end

      dut_ones += corr_ones;
      dut_zeros += corr_zeros;
      for (int bank = 0; bank < BANKS; bank++) begin
        rmw_starts += bank_start[bank];
        entries_taken += bank_pop[bank];
        if (measuring) begin
          window_starts += bank_start[bank];
          window_entries += bank_pop[bank];
        end
      end
      if (measuring) window_cycles++;
      cycle++;
    end
  end

  function automatic int unsigned window_slot(int unsigned block, int unsigned phase);
    int unsigned age_max;
    age_max = WINDOW_BLOCKS;
    if (!late_flips && phase >= OLDEST_CUTOFF) age_max = WINDOW_BLOCKS - 1;
    return (block + SLOTS - 1 - $urandom_range(age_max - 1)) % SLOTS;
  endfunction

  // Drive the arrival rows of one cycle on the 16-rows-in-15-words cadence
  task automatic drive_arrival(int unsigned block, int unsigned phase, output int unsigned busy[$]);
    int unsigned group;
    int unsigned step;
    int unsigned first_row;
    int unsigned rows;
    int unsigned slot;
    int unsigned entry;
    slot = block % SLOTS;
    group = phase / PLM_CADENCE_WORDS;
    step = phase % PLM_CADENCE_WORDS;
    first_row = group * PLM_CADENCE_ROWS + (step == 0 ? 0 : step + 1);
    rows = step == 0 ? 2 : 1;
    arrive_slot = PLM_WM_SLOT_W'(slot);
    for (int lane = 0; lane < PLM_RX_ROW_LANES; lane++) begin
      arrive_row[lane] = '0;
      if (lane < rows && arrivals_on) begin
        arrive_row[lane].valid = 1'b1;
        arrive_row[lane].row   = PLM_ROW_W'(first_row + lane);
        for (int word = 0; word < PLM_N; word += 32) arrive_row[lane].bits[word+:32] = $urandom;
      end
    end
    entry = cycle % HISTORY;
    history_slot[entry] = slot;
    history_first[entry] = 2 * first_row;
    history_count[entry] = arrivals_on ? 2 * rows : 0;
    busy.delete();
    for (int half = 0; half < history_count[entry]; half++)
      busy.push_back(bank_of(slot, 2 * first_row + half));
  endtask

  function automatic bit bank_free(int unsigned busy[$], int unsigned bank);
    foreach (busy[index]) if (busy[index] == bank) return 1'b0;
    return 1'b1;
  endfunction

  // Deliver the half-rows arrival wrote a few words ago, in the slot seven
  // blocks older, then serve probes, deferred deliveries and random reads
  task automatic drive_reads(int unsigned busy[$]);
    int unsigned lane;
    int unsigned entry;
    int unsigned slot;
    int unsigned halfrow;
    int unsigned bank;
    place_t place;
    read_valid = '0;
    read_slot = '0;
    read_halfrow = '0;
    delivery_lanes.delete();
    redelivery_lanes.delete();
    probe_lanes.delete();
    lane = 0;
    if (cycle >= DELIVERY_LAG) begin
      entry = (cycle - DELIVERY_LAG) % HISTORY;
      slot  = (history_slot[entry] + SLOTS - DELIVERY_AGE) % SLOTS;
      for (int half = 0; half < history_count[entry]; half++) begin
        halfrow = history_first[entry] + half;
        bank = bank_of(slot, halfrow);
        if (!bank_free(busy, bank)) fail("delivery lag collides with arrival");
        read_valid[lane] = 1'b1;
        read_slot[lane] = PLM_WM_SLOT_W'(slot);
        read_halfrow[lane] = PLM_WM_HALFROW_W'(halfrow);
        if (known[slot][halfrow]) delivery_lanes.push_back(lane);
        busy.push_back(bank);
        lane++;
      end
    end

    // Probes and deferred deliveries of settled slots
    for (int attempt = 0; attempt < 2 && lane < READ_LANES; attempt++) begin
      bit from_probe;
      from_probe = probes.size() != 0;
      if (from_probe) place = probes[0];
      else if (deferred.size() != 0) place = deferred[0];
      else break;
      if (!settled[place.slot] && !from_probe) break;
      bank = bank_of(place.slot, place.halfrow);
      if (!bank_free(busy, bank)) break;
      if (from_probe) void'(probes.pop_front());
      else void'(deferred.pop_front());
      read_valid[lane] = 1'b1;
      read_slot[lane] = PLM_WM_SLOT_W'(place.slot);
      read_halfrow[lane] = PLM_WM_HALFROW_W'(place.halfrow);
      if (from_probe) probe_lanes.push_back(lane);
      else redelivery_lanes.push_back(lane);
      busy.push_back(bank);
      lane++;
    end

    if (!random_reads) return;
    for (; lane < READ_LANES; lane++) begin
      if ($urandom_range(1) == 0) continue;
      for (int attempt = 0; attempt < 4; attempt++) begin
        slot = $urandom_range(SLOTS - 1);
        halfrow = $urandom_range(3) == 0 ? $urandom_range(1) : $urandom_range(HALFROWS - 1);
        bank = bank_of(slot, halfrow);
        if (bank_free(busy, bank)) begin
          read_valid[lane] = 1'b1;
          read_slot[lane] = PLM_WM_SLOT_W'(slot);
          read_halfrow[lane] = PLM_WM_HALFROW_W'(halfrow);
          busy.push_back(bank);
          break;
        end
      end
    end
  endtask

  // Place one flip entry on a free port of its bank, if the room contract allows
  // A bank may be written in the cycle its flag is seen high and the cycles up to
  // PLM_ROUTE_INFLIGHT - 1 after.
  function automatic bit write_allowed(int unsigned bank);
    return cycle - room_seen[bank] < longint'(PLM_ROUTE_INFLIGHT);
  endfunction

  task automatic add_entry(int unsigned slot, int unsigned halfrow, int unsigned byte_index,
                           logic [7:0] mask);
    int unsigned bank;
    int unsigned port;
    bank = bank_of(slot, halfrow);
    if (used[bank] >= K) return;
    if (!write_allowed(bank)) begin
      held++;
      return;
    end
    do port = $urandom_range(K - 1); while (flip[bank][port].valid);
    flip[bank][port].valid = 1'b1;
    flip[bank][port].block = PLM_BLOCK_SLOT_W'(slot);
    flip[bank][port].halfrow = PLM_HALFROW_W'(halfrow);
    flip[bank][port].byte_index = PLM_FLIP_BYTE_W'(byte_index);
    flip[bank][port].mask = mask;
    used[bank]++;
  endtask

  // Present the flip entries of one cycle
  task automatic drive_flips(int unsigned block, int unsigned phase);
    int unsigned slot;
    int unsigned halfrow;
    int unsigned row;
    int unsigned column;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (flip_room[bank]) room_seen[bank] = cycle;
      used[bank] = 0;
      for (int port = 0; port < K; port++) flip[bank][port] = '0;
    end
    if (!flips_on) return;

    // Fill every bank the contract allows with scattered single flips
    if (flood) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        for (int port = 0; port < K; port++) begin
          slot = window_slot(block, phase);
          add_entry(slot, halfrow_in_bank(slot, bank), $urandom_range(BYTES - 1), random_mask(1));
        end
      end
      return;
    end

    if (burst_left == 0) begin
      if (gap_left > 0) begin
        gap_left--;
        return;
      end
      mode = flip_mode_e'($urandom_range(MODE_COUNT - 1));
      burst_left = 1 + $urandom_range(59);
      gap_left = $urandom_range(gap_max);
      burst_slot = window_slot(block, phase);
      burst_halfrow = $urandom_range(HALFROWS - 1);
      burst_byte = $urandom_range(BYTES - 2);
      burst_bank[0] = $urandom_range(BANKS - 1);
      burst_bank[1] = (burst_bank[0] + 1 + $urandom_range(BANKS - 2)) % BANKS;
    end
    burst_left--;

    case (mode)
      // One half-row, overlapping masks on two bytes
      MODE_HALFROW: begin
        for (int count = 0; count < K; count++) begin
          if ($urandom_range(7) != 0)
            add_entry(burst_slot, burst_halfrow, burst_byte + $urandom_range(1), random_mask(0));
        end
      end
      // Row parts of up to eight codewords, up to four single flips each
      MODE_ROW: begin
        for (int lane = 0; lane < PLM_NDEC; lane++) begin
          if ($urandom_range(1) == 0) continue;
          slot = window_slot(block, phase);
          row  = $urandom_range(PLM_N - 1);
          for (int count = 0; count < 1 + $urandom_range(3); count++) begin
            column = $urandom_range(PLM_N - 1);
            add_entry(slot, 2 * row + column / HALF_BITS, (column % HALF_BITS) / 8,
                      8'(1 << (column % 8)));
          end
        end
      end
      // Column parts of a group, lane masks on one byte of several rows
      MODE_COLUMN: begin
        slot   = burst_slot;
        column = 8 * $urandom_range(PLM_N / 8 - 1);
        for (int count = 0; count < 8 + $urandom_range(8); count++) begin
          row = $urandom_range(PLM_N - 1);
          add_entry(slot, 2 * row + column / HALF_BITS, (column % HALF_BITS) / 8, random_mask(
                    $urandom_range(2) == 0));
        end
      end
      // Two banks written at K a cycle for as long as they have room
      MODE_DENSE: begin
        for (int index = 0; index < 2; index++) begin
          for (int count = 0; count < K; count++) begin
            slot = window_slot(block, phase);
            add_entry(slot, halfrow_in_bank(slot, burst_bank[index]), $urandom_range(BYTES - 1),
                      random_mask($urandom_range(1) == 0));
          end
        end
      end
      default: ;
    endcase

    // Scattered background in every mode
    for (int bank = 0; bank < BANKS; bank++) begin
      if ($urandom_range(99) >= scatter_percent) continue;
      for (int count = 0; count < 1 + $urandom_range(K - 1); count++) begin
        slot = window_slot(block, phase);
        add_entry(slot, halfrow_in_bank(slot, bank), $urandom_range(BYTES - 1), random_mask(
                  $urandom_range(3) != 0));
      end
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned blocks;
    int unsigned busy[$];
    int unsigned block;
    int unsigned phase;
    int unsigned wait_cycles;
    int unsigned min_rate_tenths;
    bit expect_hold;
    real rate;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 24;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 40;
    if (!$value$plusargs("scatter=%d", scatter_percent)) scatter_percent = 15;
    if (!$value$plusargs("expect_hold=%d", expect_hold)) expect_hold = 1'b0;
    if (!$value$plusargs("flood=%d", flood)) flood = 1'b0;
    if (!$value$plusargs("min_rate=%d", min_rate_tenths)) min_rate_tenths = 0;
    void'($urandom(seed));
    $display("window memory test: seed %0d, %0d blocks, gap_max %0d, scatter %0d %%, flood %0d",
             seed, blocks, gap_max, scatter_percent, flood);

    errors = 0;
    cycle = 0;
    burst_left = 0;
    gap_left = 0;
    flips_on = 1'b0;
    arrivals_on = 1'b1;
    random_reads = !flood;
    measuring = 1'b0;
    settled_seen = '1;
    flipped_last = '0;
    foreach (known[slot, halfrow]) known[slot][halfrow] = 1'b0;
    foreach (room_seen[bank]) room_seen[bank] = -longint'(PLM_ROUTE_INFLIGHT);

    // Reset
    rst_n = 1'b0;
    arrive_slot = '0;
    foreach (arrive_row[lane]) arrive_row[lane] = '0;
    read_valid = '0;
    read_slot = '0;
    read_halfrow = '0;
    foreach (flip[bank, port]) flip[bank][port] = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Run the block stream
    for (block = 0; block < blocks; block++) begin
      flips_on   = block >= DELIVERY_AGE;
      late_flips = block % 4 == 3;
      measuring  = flood && block >= DELIVERY_AGE + 1;
      for (phase = 0; phase < BLOCK_CYCLES; phase++) begin
        @(negedge clk);
        drive_arrival(block, phase, busy);
        drive_reads(busy);
        drive_flips(block, phase);
      end
      if (deferred.size() != 0) begin
        fail($sformatf("%0d delivered half-rows of block %0d never settled", deferred.size(), block
             ));
        deferred.delete();
      end
      $display(
          "block %0d: %0d entries, %0d read-modify-writes, %0d bank cycles without room, %0d deliveries checked, %0d reads checked, %0d errors",
          block, entries_presented, rmw_starts, room_low, deliveries_checked, reads_checked,
          errors);
    end

    // Drain the queues
    flips_on = 1'b0;
    arrivals_on = 1'b0;
    measuring = 1'b0;
    wait_cycles = 0;
    do begin
      @(negedge clk);
      drive_arrival(block, 0, busy);
      drive_reads(busy);
      drive_flips(block, 0);
      wait_cycles++;
    end while ((settled != '1 || flip_room != '1 || deferred.size() != 0 || probes.size() != 0) &&
               wait_cycles < SETTLE_LIMIT);
    if (wait_cycles >= SETTLE_LIMIT) fail("queues did not drain");
    $display("drained after %0d cycles", wait_cycles);
    random_reads = 1'b0;

    // Read back every half-row
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int halfrow = 0; halfrow < HALFROWS; halfrow += READ_LANES) begin
        @(negedge clk);
        for (int lane = 0; lane < READ_LANES; lane++) begin
          read_valid[lane] = 1'b1;
          read_slot[lane] = PLM_WM_SLOT_W'(slot);
          read_halfrow[lane] = PLM_WM_HALFROW_W'(halfrow + lane);
        end
      end
    end
    @(negedge clk);
    read_valid = '0;
    repeat (COUNT_FLUSH) @(negedge clk);
    foreach (reads[lane]) if (reads[lane].size() != 0) fail("reads left without data");

    $display("summary: %0d rows arrived, %0d entries presented with %0d flipped bits, %0d held",
             rows_arrived, entries_presented, flip_bits, held);
    $display("summary: %0d read-modify-writes took %0d entries, %0d bank cycles without room",
             rmw_starts, entries_taken, room_low);
    $display("summary: %0d deliveries, %0d deferred, %0d checked", deliveries, deliveries_deferred,
             deliveries_checked);
    $display("summary: %0d reads checked, %0d probes, %0d unsettled, %0d of unwritten rows",
             reads_checked, probes_checked, reads_unsettled, reads_unknown);
    $display("summary: corrected ones %0d (reference %0d), zeros %0d (reference %0d)", dut_ones,
             ref_ones, dut_zeros, ref_zeros);

    if (window_cycles != 0) begin
      rate = real'(window_entries) / real'(window_cycles);
      $display("capacity: %0.2f entries and %0.2f read-modify-writes a cycle over %0d cycles",
               rate, real'(window_starts) / real'(window_cycles), window_cycles);
      if (rate * 10.0 < real'(min_rate_tenths))
        fail($sformatf("capacity %0.2f below %0.1f", rate, real'(min_rate_tenths) / 10.0));
    end else if (min_rate_tenths != 0) begin
      fail("no capacity window was measured");
    end

    if (entries_presented == 0) fail("no flips were presented");
    if (entries_taken != entries_presented) fail("not every entry was taken");
    if (!flood && rmw_starts >= entries_presented) fail("no entries were folded");
    if (dut_ones != ref_ones) fail("corrected ones differ from the reference");
    if (dut_zeros != ref_zeros) fail("corrected zeros differ from the reference");
    if (reads_checked < 10 * HALFROWS) fail("too few reads were checked");
    if (deliveries_checked != deliveries) fail("not every delivered half-row was checked");
    if (expect_hold && room_low == 0) fail("no room flag ever went low");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
