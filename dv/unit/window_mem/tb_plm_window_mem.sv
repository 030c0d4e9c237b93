// Window memory testbench

`include "plm_assert.svh"

module tb_plm_window_mem;

  import plm_pkg::*;
  import plm_wm_pkg::*;

  localparam int unsigned FLIP_LANES = 8;
  localparam int unsigned READ_LANES = 4;
  localparam int unsigned SLOTS = PLM_BLOCK_SLOTS;
  localparam int unsigned HALFROWS = PLM_WM_HALFROWS;
  localparam int unsigned HALF_BITS = PLM_WM_HALF_BITS;
  localparam int unsigned BLOCK_CYCLES = PLM_WORDS;
  localparam int unsigned WINDOW_BLOCKS = 6;
  localparam int unsigned DELIVERY_LAG = 4;
  localparam int unsigned DELIVERY_AGE = 7;
  localparam int unsigned OLDEST_CUTOFF = 400;
  localparam int unsigned SETTLE_LIMIT = 5000;
  localparam int unsigned HISTORY = 8;

  typedef logic [HALF_BITS-1:0] half_t;

  typedef struct {
    bit          check;
    half_t       expected;
    int unsigned slot;
    int unsigned halfrow;
    longint      cycle;
  } pending_read_t;

  typedef enum int unsigned {
    MODE_SCATTER,
    MODE_HALFROW,
    MODE_BANK,
    MODE_ROW,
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
  logic [FLIP_LANES-1:0] flip_valid;
  logic [FLIP_LANES-1:0][PLM_WM_SLOT_W-1:0] flip_slot;
  logic [FLIP_LANES-1:0][PLM_WM_HALFROW_W-1:0] flip_halfrow;
  logic [FLIP_LANES-1:0][HALF_BITS-1:0] flip_mask;
  logic flip_ready;
  logic [SLOTS-1:0] settled;

  plm_window_mem #(
      .FLIP_LANES(FLIP_LANES),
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
      .flip_valid_i  (flip_valid),
      .flip_slot_i   (flip_slot),
      .flip_halfrow_i(flip_halfrow),
      .flip_mask_i   (flip_mask),
      .flip_ready_o  (flip_ready),
      .settled_o     (settled)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Scoreboard
  half_t expected[SLOTS][HALFROWS];
  bit known[SLOTS][HALFROWS];
  pending_read_t reads[READ_LANES][$];
  longint cycle;
  int unsigned errors;
  longint unsigned flips_accepted;
  longint unsigned flips_presented;
  longint unsigned halfrow_writes;
  longint unsigned freeze_cycles;
  longint unsigned reads_checked;
  longint unsigned reads_unsettled;
  longint unsigned reads_unknown;
  longint unsigned rows_arrived;
  bit flips_taken;

  function automatic int unsigned bank_of(int unsigned slot, int unsigned halfrow);
    return (halfrow + 16 * (slot % 2)) % 32;
  endfunction

  function automatic half_t random_half();
    half_t value;
    for (int word = 0; word < HALF_BITS; word += 32) value[word+:32] = $urandom;
    return value;
  endfunction

  function automatic half_t sparse_mask(int unsigned bits);
    half_t value;
    value = '0;
    for (int count = 0; count < bits; count++) value[$urandom_range(HALF_BITS-1)] = 1'b1;
    return value;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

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

      for (int lane = 0; lane < READ_LANES; lane++) begin
        if (read_valid[lane]) begin
          pending_read_t request;
          request.slot = read_slot[lane];
          request.halfrow = read_halfrow[lane];
          request.cycle = cycle;
          request.expected = expected[request.slot][request.halfrow];
          request.check = settled[request.slot] && known[request.slot][request.halfrow];
          if (!known[request.slot][request.halfrow]) reads_unknown++;
          else if (!settled[request.slot]) reads_unsettled++;
          reads[lane].push_back(request);
        end
      end

      flips_taken = flip_valid != '0 && flip_ready;
      if (flip_valid != '0) begin
        if (flip_ready) begin
          for (int lane = 0; lane < FLIP_LANES; lane++) begin
            if (flip_valid[lane]) begin
              expected[flip_slot[lane]][flip_halfrow[lane]] ^= flip_mask[lane];
              flips_accepted++;
            end
          end
        end else begin
          freeze_cycles++;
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

      halfrow_writes += $countones(u_dut.flip_write);
      cycle++;
    end
  end

  // Stimulus state
  int unsigned history_slot[HISTORY];
  int unsigned history_first[HISTORY];
  int unsigned history_count[HISTORY];
  flip_mode_e mode;
  int unsigned burst_left;
  int unsigned gap_left;
  int unsigned burst_slot;
  int unsigned burst_halfrow;
  int unsigned burst_bank;
  int unsigned gap_max;
  bit late_flips;
  bit flips_on;
  bit arrivals_on;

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

  // Deliver the half-rows arrival wrote a few words ago, in the slot seven
  // blocks older, then fill the free lanes with random reads
  task automatic drive_reads(int unsigned busy[$]);
    int unsigned lane;
    int unsigned entry;
    int unsigned slot;
    int unsigned halfrow;
    int unsigned bank;
    bit clash;
    read_valid = '0;
    read_slot = '0;
    read_halfrow = '0;
    lane = 0;
    if (cycle >= DELIVERY_LAG) begin
      entry = (cycle - DELIVERY_LAG) % HISTORY;
      slot  = (history_slot[entry] + SLOTS - DELIVERY_AGE) % SLOTS;
      for (int half = 0; half < history_count[entry]; half++) begin
        halfrow = history_first[entry] + half;
        bank = bank_of(slot, halfrow);
        foreach (busy[index]) if (busy[index] == bank) fail("delivery lag collides with arrival");
        read_valid[lane] = 1'b1;
        read_slot[lane] = PLM_WM_SLOT_W'(slot);
        read_halfrow[lane] = PLM_WM_HALFROW_W'(halfrow);
        busy.push_back(bank);
        lane++;
      end
    end
    for (; lane < READ_LANES; lane++) begin
      if ($urandom_range(1) == 0) continue;
      for (int attempt = 0; attempt < 4; attempt++) begin
        slot = $urandom_range(SLOTS - 1);
        halfrow = $urandom_range(3) == 0 ? $urandom_range(1) : $urandom_range(HALFROWS - 1);
        bank = bank_of(slot, halfrow);
        clash = 1'b0;
        foreach (busy[index]) if (busy[index] == bank) clash = 1'b1;
        if (!clash) begin
          read_valid[lane] = 1'b1;
          read_slot[lane] = PLM_WM_SLOT_W'(slot);
          read_halfrow[lane] = PLM_WM_HALFROW_W'(halfrow);
          busy.push_back(bank);
          break;
        end
      end
    end
  endtask

  // Present a new set of flips, or hold the last one while the queues are full
  task automatic drive_flips(int unsigned block, int unsigned phase, bit hold);
    int unsigned slot;
    int unsigned halfrow;
    if (hold) return;
    flip_valid = '0;
    if (!flips_on) return;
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
      burst_bank = $urandom_range(PLM_WM_BANKS - 1);
    end
    burst_left--;
    for (int lane = 0; lane < FLIP_LANES; lane++) begin
      slot = window_slot(block, phase);
      case (mode)
        MODE_HALFROW: begin
          slot = burst_slot;
          halfrow = burst_halfrow;
        end
        MODE_BANK: begin
          halfrow = 32 * $urandom_range(PLM_WM_SLOT_WORDS - 1) +
              ((burst_bank + 16 * (slot % 2)) % 32);
        end
        MODE_ROW: begin
          slot = burst_slot;
          halfrow = (burst_halfrow & ~1) + $urandom_range(1);
        end
        default: halfrow = $urandom_range(HALFROWS - 1);
      endcase
      flip_valid[lane] = $urandom_range(7) < (mode == MODE_SCATTER ? 5 : 7);
      flip_slot[lane] = PLM_WM_SLOT_W'(slot);
      flip_halfrow[lane] = PLM_WM_HALFROW_W'(halfrow);
      flip_mask[lane] = mode == MODE_DENSE ? random_half() : sparse_mask(1 + $urandom_range(3));
    end
    flips_presented += $countones(flip_valid);
  endtask

  initial begin
    int unsigned seed;
    int unsigned blocks;
    int unsigned busy[$];
    int unsigned block;
    int unsigned phase;
    int unsigned wait_cycles;
    bit expect_freeze;
    bit hold;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("blocks=%d", blocks)) blocks = 24;
    if (!$value$plusargs("gap_max=%d", gap_max)) gap_max = 40;
    if (!$value$plusargs("expect_freeze=%d", expect_freeze)) expect_freeze = 1'b0;
    void'($urandom(seed));
    $display("window memory test: seed %0d, %0d blocks, gap_max %0d", seed, blocks, gap_max);

    errors = 0;
    cycle = 0;
    burst_left = 0;
    gap_left = 0;
    flips_on = 1'b0;
    arrivals_on = 1'b1;
    foreach (known[slot, halfrow]) known[slot][halfrow] = 1'b0;

    // Reset
    rst_n = 1'b0;
    arrive_slot = '0;
    foreach (arrive_row[lane]) arrive_row[lane] = '0;
    read_valid = '0;
    read_slot = '0;
    read_halfrow = '0;
    flip_valid = '0;
    flip_slot = '0;
    flip_halfrow = '0;
    flip_mask = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Run the block stream
    for (block = 0; block < blocks; block++) begin
      flips_on   = block >= DELIVERY_AGE;
      late_flips = block % 4 == 3;
      for (phase = 0; phase < BLOCK_CYCLES; phase++) begin
        @(negedge clk);
        hold = flip_valid != '0 && !flips_taken;
        drive_arrival(block, phase, busy);
        drive_reads(busy);
        drive_flips(block, phase, hold);
      end
      $display(
          "block %0d: %0d flips accepted, %0d half-row writes, %0d freeze cycles, %0d reads checked, %0d errors",
          block, flips_accepted, halfrow_writes, freeze_cycles, reads_checked, errors);
    end

    // Drain the queues
    flips_on = 1'b0;
    arrivals_on = 1'b0;
    wait_cycles = 0;
    do begin
      @(negedge clk);
      hold = flip_valid != '0 && !flips_taken;
      drive_arrival(block, 0, busy);
      read_valid = '0;
      drive_flips(block, 0, hold);
      wait_cycles++;
    end while ((settled != '1 || flip_valid != '0 || !flip_ready) && wait_cycles < SETTLE_LIMIT);
    if (wait_cycles >= SETTLE_LIMIT) fail("queues did not drain");
    $display("drained after %0d cycles", wait_cycles);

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
    repeat (PLM_WM_READ_LATENCY + 2) @(negedge clk);
    foreach (reads[lane]) if (reads[lane].size() != 0) fail("reads left without data");

    $display("summary: %0d rows arrived, %0d flips presented, %0d accepted, %0d half-row writes",
             rows_arrived, flips_presented, flips_accepted, halfrow_writes);
    $display("summary: %0d freeze cycles, %0d reads checked, %0d unsettled, %0d of unwritten rows",
             freeze_cycles, reads_checked, reads_unsettled, reads_unknown);

    if (flips_accepted == 0) fail("no flips were accepted");
    if (halfrow_writes >= flips_accepted) fail("no flips were merged");
    if (reads_checked < 10 * HALFROWS) fail("too few reads were checked");
    if (expect_freeze && freeze_cycles == 0) fail("the queues never filled");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
